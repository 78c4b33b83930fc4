# Excess budget and discovery across loads of local time

import random

import cocotb

from model.mpcp import TIME_MOD, TQ_CLOCKS, tq_diff
from olt_bench import (MPCP_TIME_LOAD, MPCP_TIME_NOW, MPCP_TIME_SET, Config, OltBench,
                       TestFailure, seed, space_offsets)

CYCLE = 2000
DISC_PERIOD = 3000
DISC_LEN = 300
MAX_RTT = 400
MAX_GRANT = 2000
EXCESS_RANGE = (300, 600)
LOAD_RANGE = (60000, 120000)

# Committed rate, peak rate, guaranteed bucket, peak bucket and maximum grant
ALLOWANCE = (0, 0x4000, 0, 4000, MAX_GRANT)

IDLE_CLOCKS = 20000
SETTLE_CLOCKS = 20000
QUEUE_BYTES = 60000

# A visit, its placement and the GATE's wait and transmit path, which the
# lead of gep_usched budgets at 147 TQ
PATH_TQ = 150


def settings():
    """Allocator settings of the defect report, with EXCESS_TQ and the load drawn from the seed."""
    rng = random.Random(seed())
    cfg = Config(cycle=CYCLE, excess=rng.randint(*EXCESS_RANGE), disc_period=DISC_PERIOD,
                 disc_len=DISC_LEN, max_rtt=MAX_RTT)
    cfg.max_window = MAX_GRANT + cfg.report_tq + cfg.guards
    return cfg, rng.randint(*LOAD_RANGE)


def disc_slack(cfg):
    """Latest a discovery GATE may leave after its period has elapsed, in TQ.

    Once due, the grant waits while the timeline runs more than AHEAD_LIMIT_TQ
    ahead, which one window placed at the limit stretches by at most the
    largest window. Its GATE then leaves within the queueing and transmit
    path that LEAD_TQ covers.
    """
    return cfg.max_window + cfg.lead


async def saturated_bench(dut, cfg):
    bench = OltBench(dut, cfg)
    # Place both ONUs inside MAX_RTT_TQ
    for km in (0.4, 0.5):
        onu = bench.add_onu(km=km)
        onu.saturate_bytes = QUEUE_BYTES
        onu.top_up()
    space_offsets(bench.onus, 60)
    await bench.bring_up()
    bench.log.info(f"CYCLE_TQ {cfg.cycle}, EXCESS_TQ {cfg.excess}, DISC_PERIOD_TQ "
                   f"{cfg.disc_period}, MAX_RTT_TQ {cfg.max_rtt}, AHEAD_LIMIT_TQ "
                   f"{cfg.ahead_limit}")
    await bench.set_allowance(range(bench.llids), *ALLOWANCE)
    bench.log.info(f"allowance {ALLOWANCE} for all {bench.llids} LLIDs")
    return bench


async def load_time(bench, step):
    """Load local time step TQ away from TIME_NOW and return the clock of the load."""
    now = await bench.mpcp_read(MPCP_TIME_NOW)
    target = (now + step) % TIME_MOD
    bench.log.info(f"TIME_NOW {now:#010x}, loading {target:#010x} ({step:+d} TQ)")
    await bench.mpcp_write(MPCP_TIME_SET, target)
    await bench.mpcp_write(MPCP_TIME_LOAD, 0)
    loaded = bench.cycle
    bench.time_ref = None
    after = await bench.mpcp_read(MPCP_TIME_NOW)
    bench.check(0 <= tq_diff(after, target) <= 20,
                f"TIME_NOW {after:#010x} after loading {target:#010x}")
    return loaded


async def register_both(bench):
    await bench.enable(poll=True, discovery=True)
    bench.log.info(f"POLL_EN and DISC_EN set at clock {bench.cycle}")

    # Wait for both REGISTER_ACKs
    await bench.wait_for(lambda: all(bench.settled(onu) for onu in bench.onus),
                         TQ_CLOCKS * 20000, "registration of both ONUs", step=500)
    bench.log.info(f"both ONUs registered at clock {bench.cycle}, LLIDs "
                   f"{[hex(onu.llid) for onu in bench.onus]}")


def data_part(cfg, gate):
    return gate.grant.length - cfg.guards - cfg.report_tq


async def check_budget(bench, cycles, what):
    """Data granted in each CYCLE_TQ of GATE departures over the next cycles.

    G stays 0 with a committed rate and guaranteed bucket of 0, so every TQ of
    data is charged to the excess budget and one reload grants at most
    EXCESS_TQ. Both links together refill 2 x 0x4000 / 65,536 x CYCLE_TQ =
    1,000 TQ of peak tokens a cycle, more than EXCESS_TQ, so after the
    settling their peak tokens cover the budget. They report far more than
    any allowance, so a visit takes what is left of the budget as long as
    that is at least MAX_FRAME_TQ, and every reload grants more than
    EXCESS_TQ - MAX_FRAME_TQ. A GATE leaves at most PATH_TQ after its visit,
    well under a cycle, so n cycles of departures hold at least n - 2 whole
    reloads and draw on at most n + 2.
    """
    cfg = bench.cfg
    length = TQ_CLOCKS * cfg.cycle
    begin = bench.cycle
    await bench.run_clocks(cycles * length, f"{cycles} cycles of the excess budget {what}")

    # Sum the data parts by cycle of departure
    granted = [0] * cycles
    windows = carrying = 0
    for gate in bench.gates:
        if gate.discovery or not begin <= gate.cycle < begin + cycles * length:
            continue
        data = data_part(cfg, gate)
        granted[(gate.cycle - begin) // length] += data
        windows += 1
        carrying += data > 0
    total = sum(granted)

    # Compare with the budget
    low = (cycles - 2) * (cfg.excess - cfg.max_frame)
    high = (cycles + 2) * cfg.excess
    bench.log.info(f"data granted {what}, per CYCLE_TQ: {granted}")
    share = 100 * total / (cycles * cfg.excess)
    bench.log.info(f"{total} TQ of data in {cycles} cycles, {share:.0f} % of EXCESS_TQ "
                   f"{cfg.excess} a cycle, {windows} GATEs of which {carrying} carry data, "
                   f"expected {low} to {high} TQ")
    bench.check(windows >= cycles, f"{windows} GATEs to the links in {cycles} cycles {what}")
    bench.check(low <= total <= high,
                f"{total} TQ of data granted in {cycles} cycles of {cfg.cycle} TQ {what}, "
                f"expected {low} to {high} TQ for EXCESS_TQ {cfg.excess}")
    return total


def check_discovery(bench, since, until, what):
    """Discovery GATEs between two clocks keep to DISC_PERIOD_TQ."""
    cfg = bench.cfg
    longest = cfg.disc_period + disc_slack(cfg)
    shortest = cfg.disc_period - PATH_TQ
    cycles = [gate.cycle for gate in bench.gates if gate.discovery and since < gate.cycle < until]
    gaps = [(later - earlier) / TQ_CLOCKS for earlier, later in zip([since] + cycles, cycles)]
    tail = (until - (cycles[-1] if cycles else since)) / TQ_CLOCKS
    bench.log.info(f"{len(cycles)} discovery GATEs in {(until - since) / TQ_CLOCKS:.0f} TQ "
                   f"{what}, gaps {[round(gap) for gap in gaps]} TQ, {tail:.0f} TQ after the last")
    bench.check(bool(cycles), f"no discovery GATE in {(until - since) / TQ_CLOCKS:.0f} TQ {what}")

    # Bound the first gap from above only, as a restarted period may open a window at once
    for index, gap in enumerate(gaps):
        bench.check(gap <= longest, f"discovery GATE {gap:.0f} TQ after the previous one "
                                    f"{what}, expected at most {longest} TQ")
        if index:
            bench.check(gap >= shortest, f"discovery GATE {gap:.0f} TQ after the previous one "
                                         f"{what}, expected at least {shortest} TQ")
    bench.check(tail <= longest, f"no discovery GATE in the last {tail:.0f} TQ {what}, expected "
                                 f"one at most every {longest} TQ")


async def issue_sequence(dut, direction):
    """The defect report's run, with a load of direction x X TQ before the enable."""
    cfg, distance = settings()
    bench = await saturated_bench(dut, cfg)

    # Keep CTRL at 0 while the budget is reloaded several times
    await bench.run_clocks(IDLE_CLOCKS, "idle allocator")
    if direction:
        await load_time(bench, direction * distance)
    else:
        bench.log.info("no load of local time")
    enabled = bench.cycle
    await register_both(bench)

    # Settle, then measure
    await bench.run_clocks(SETTLE_CLOCKS, "settling")
    await check_budget(bench, 8, "after the enable")
    check_discovery(bench, enabled, bench.cycle, "since the enable")
    bench.check_steady()
    bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_budget_without_load(dut):
    """Without a load of local time, two saturated links share EXCESS_TQ every CYCLE_TQ."""
    await issue_sequence(dut, 0)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_budget_after_backward_load(dut):
    """After a load 60,000 to 120,000 TQ back, two links share EXCESS_TQ every CYCLE_TQ."""
    await issue_sequence(dut, -1)


async def quiet_point(bench):
    """Wait until every window has closed, early in a discovery period.

    Returns the clock before which the next discovery GATE cannot leave.
    """
    cfg = bench.cfg

    # Let a visit in progress send its GATE
    await bench.clocks(TQ_CLOCKS * PATH_TQ)
    marker = len(bench.gates)
    for _ in range(3):
        # Take the next discovery GATE and the latest close of every window
        await bench.wait_for(lambda: any(gate.discovery for gate in bench.gates[marker:]),
                             TQ_CLOCKS * (cfg.disc_period + disc_slack(cfg)), "a discovery GATE")
        disc = next(gate for gate in bench.gates[marker:] if gate.discovery)
        marker = len(bench.gates)
        closes = [gate.window_cycle + TQ_CLOCKS * (gate.grant.length + cfg.close_margin)
                  for gate in bench.gates if not gate.discovery and gate.window_cycle is not None]
        disc_end = TQ_CLOCKS * (tq_diff(disc.grant.start, disc.ts) + disc.grant.length
                                + cfg.max_rtt + cfg.close_margin)
        quiet = max(closes + [disc.cycle + disc_end]) + TQ_CLOCKS * 20
        next_disc = disc.cycle + TQ_CLOCKS * (cfg.disc_period - PATH_TQ)

        # Keep 400 TQ for the load itself
        if quiet + TQ_CLOCKS * 400 < next_disc:
            await bench.clocks(max(0, quiet - bench.cycle))
            bench.log.info(f"every window closed at clock {bench.cycle}, next discovery GATE "
                           f"not before clock {next_disc}")
            return next_disc
    raise TestFailure("no discovery period left room for a load with every window closed")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_budget_and_discovery_across_loads(dut):
    """A forward load before the enable, then a backward load with DISC_EN held set."""
    cfg, distance = settings()
    bench = await saturated_bench(dut, cfg)

    # Keep CTRL at 0 while the budget is reloaded several times
    await bench.run_clocks(IDLE_CLOCKS, "idle allocator")

    # Forward load with CTRL at 0
    await load_time(bench, distance)
    enabled = bench.cycle
    await register_both(bench)
    await bench.run_clocks(SETTLE_CLOCKS, "settling")
    await check_budget(bench, 6, "after the forward load")
    check_discovery(bench, enabled, bench.cycle, "after the forward load")

    # Stop polling, keep discovery, and load back between two discovery windows
    await bench.enable(poll=False, discovery=True)
    bench.log.info(f"POLL_EN cleared with DISC_EN set at clock {bench.cycle}")
    next_disc = await quiet_point(bench)
    back = random.Random(seed() + 1).randint(*LOAD_RANGE)
    marker = len(bench.gates)
    loaded = await load_time(bench, -back)
    bench.check(loaded < next_disc and not any(gate.discovery for gate in bench.gates[marker:]),
                "a discovery GATE met the load, so the allocator was not idle")
    await bench.enable(poll=True, discovery=True)
    bench.log.info(f"POLL_EN set again at clock {bench.cycle}")

    # Measure the budget and the discovery period after the backward load
    await bench.run_clocks(SETTLE_CLOCKS, "settling")
    await check_budget(bench, 6, "after the backward load")
    check_discovery(bench, loaded, bench.cycle, "after the backward load with DISC_EN set")
    bench.check(all(onu.state == "registered" and not onu.deregistrations for onu in bench.onus),
                "a link did not stay registered across the loads")
    bench.check_steady()
    bench.finish()
