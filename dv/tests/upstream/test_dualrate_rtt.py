# RTT of both rates at the OLT top level

from fractions import Fraction

import cocotb

from env.cover import cover
from env.fiber import one_way_clocks
from model.mpcp import TQ_CLOCKS
from model.rates import PCS_1G_LATENCY, RATE_1G, RATE_10G, gmii_edge
from olt_bench import LINK_REGISTERED, Config, OltBench, space_offsets

RATE_NAME = {RATE_10G: "10G", RATE_1G: "1G"}

# GMII edges 0.2 ns and 1.4 ns after clk edges, the two ends of the crossing term
EARLY_PHASE = Fraction(1, 16)
LATE_PHASE = Fraction(7, 16)

# Sweep start in fiber RTT clocks at 0, 10 and 20 km. The 20 km sweep ends at
# 12,500 TQ, the largest RTT in range, so it counts down from there.
SWEEP_KM = (0, 10, 20)
SWEEP_STARTS = (0, 2 * one_way_clocks(10.0), 2 * one_way_clocks(20.0) - 9)
SWEEP_POINTS = 10

# Single 1 Gb/s links between the sweeps, and the 10 Gb/s links beside them
SPREAD_KM = (2.0, 5.0, 15.0)
TEN_RTTS = (0, 3, 2 * one_way_clocks(2.0), 2 * one_way_clocks(10.0) + 2,
            2 * one_way_clocks(20.0) - 1)

# Slots in TQ that keep REGISTER_REQs of one window apart at the receiver
SLOT_10G = 60
SLOT_1G = 150


def rtt_config(phase):
    return Config(disc_rates=0x3, max_rtt=12500, max_window=700, disc_period=200000,
                  disc_len=SLOT_10G * len(TEN_RTTS) + 200, disc_len_1g=SLOT_1G * SWEEP_POINTS + 200,
                  gmii_phase=phase)


def add_link(bench, rtt, rate, sweep=None):
    """ONU with the given fiber RTT in clocks, split as evenly as whole clocks allow."""
    down = rtt // 2
    onu = bench.add_onu(down=down, up=rtt - down, rate=rate)
    onu.register_wait = 5000
    onu.sweep = sweep
    return onu


async def register_links(bench, limit):
    """Wait until every ONU is registered, or report the ones that are not."""
    start = bench.cycle
    last = -1
    report = start
    while True:
        count = sum(1 for onu in bench.onus if bench.settled(onu))
        if count != last or bench.cycle >= report:
            bench.log.info(f"clock {bench.cycle}: {count} of {len(bench.onus)} ONUs registered, "
                           f"{len(bench.registers)} REGISTERs")
            last = count
            report = bench.cycle + 50000
        if count == len(bench.onus):
            return
        if bench.cycle - start > limit:
            for onu in bench.onus:
                if not bench.settled(onu):
                    bench.fail(f"onu {onu.index} ({RATE_NAME[onu.rate]}, fiber RTT "
                               f"{onu.down_clocks + onu.up_clocks} clocks) not registered "
                               f"after {limit} clocks, state {onu.state}, "
                               f"{onu.register_reqs} REGISTER_REQs")
            return
        await bench.clocks(1000)


def byte_wait(onu, phase):
    """Clocks from the DA's arrival plus P to the GMII edge that takes it."""
    arrival = onu.down_clocks + onu.up_clocks + PCS_1G_LATENCY
    return gmii_edge(arrival, phase) - arrival


async def check_rtts(bench, phase):
    """Stored RTT of every registered link against the fiber and the receive-path model."""
    worst = {RATE_10G: 0.0, RATE_1G: 0.0}
    waits = set()
    sweeps = {}
    for onu in bench.onus:
        if onu.llid is None or not bench.settled(onu):
            continue
        entry = await bench.link_entry(onu.llid)
        fiber_clocks = onu.down_clocks + onu.up_clocks
        fiber = fiber_clocks / TQ_CLOCKS
        model = bench.rtt_model_tq(onu)
        error = entry["rtt"] - fiber
        worst[onu.rate] = max(worst[onu.rate], abs(error))
        wait = ""
        if onu.rate == RATE_1G:
            boundary = (bench.time_ref[0] - bench.time_ref[1]) % TQ_CLOCKS
            byte = byte_wait(onu, phase - boundary)
            waits.add(byte)
            wait = f", DA waits {float(byte):.2f} clocks for its GMII edge"
        bench.log.info(f"onu {onu.index} {RATE_NAME[onu.rate]} llid {onu.llid:#x}: fiber "
                       f"{fiber_clocks} clocks ({fiber:.1f} TQ), RTT {entry['rtt']} TQ, model "
                       f"{model}, error {error:+.2f} TQ{wait}")
        bench.check(abs(error) < 1, f"onu {onu.index} {RATE_NAME[onu.rate]}: RTT {entry['rtt']} "
                                    f"TQ is {error:+.2f} TQ off the fiber's {fiber:.1f}")
        bench.check(entry["rtt"] == model, f"onu {onu.index} {RATE_NAME[onu.rate]}: RTT "
                                           f"{entry['rtt']} TQ, the receive-path model gives "
                                           f"{model}")
        bench.check(entry["state"] == LINK_REGISTERED, f"onu {onu.index}: link state "
                                                       f"{entry['state']}")
        bench.check(entry["rate"] == onu.rate, f"onu {onu.index}: link rate bit {entry['rate']}, "
                                               f"expected {onu.rate}")
        cover(f"dual_rtt_{RATE_NAME[onu.rate].lower()}", abs(error) < 1)
        if onu.sweep is not None:
            sweeps.setdefault(onu.sweep, []).append(abs(error) < 1 and entry["rtt"] == model)
    bench.log.info(f"largest RTT error {worst[RATE_1G]:.2f} TQ at 1 Gb/s and "
                   f"{worst[RATE_10G]:.2f} TQ at 10 Gb/s, 1 Gb/s DAs at {len(waits)} positions "
                   f"inside a GMII byte")
    for km, results in sorted(sweeps.items()):
        bench.log.info(f"sweep at {km} km: {sum(results)} of {len(results)} RTTs right")
        cover(f"dual_rtt_sweep_{km}km", len(results) == SWEEP_POINTS and all(results))


async def rtt_sweep(dut, phase):
    bench = OltBench(dut, rtt_config(phase), dual_rate=True)
    bench.max_errors = 200

    # Add ten 1 Gb/s links one clock apart at each sweep distance, then the spread
    for km, first in zip(SWEEP_KM, SWEEP_STARTS):
        for step in range(SWEEP_POINTS):
            add_link(bench, first + step, RATE_1G, sweep=km)
    for km in SPREAD_KM:
        add_link(bench, 2 * one_way_clocks(km), RATE_1G)
    for rtt in TEN_RTTS:
        add_link(bench, rtt, RATE_10G)
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_1G], SLOT_1G)
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_10G], SLOT_10G)
    ones = sum(1 for onu in bench.onus if onu.rate == RATE_1G)
    bench.log.info(f"{ones} links at 1 Gb/s and {len(bench.onus) - ones} at 10 Gb/s, GMII edges "
                   f"{float(phase * 3.2):.1f} ns after clk edges")

    # Register every link in one discovery pair
    await bench.bring_up()
    await bench.enable()
    await register_links(bench, limit=240000)
    await bench.enable(poll=True, discovery=False)

    # Poll briefly so that every window is placed with the stored RTT
    await bench.run_clocks(20000, "polling")
    await check_rtts(bench, phase)
    llids = [onu.llid for onu in bench.onus if onu.llid is not None]
    await bench.check_counters_zero(["USMON_EARLY", "USMON_LATE", "USMON_MISSING"], llids)
    await bench.check_counters_zero(["MPCP_STALE", "MPCP_REG_DROP", "MPCP_RATE_DROP"], [])
    bench.check_steady()
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_rtt_sweep_early_phase(dut):
    """RTT of both rates from 0 to 20 km, the 1 Gb/s fiber swept by clocks, GMII 0.2 ns late."""
    await rtt_sweep(dut, EARLY_PHASE)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_rtt_sweep_late_phase(dut):
    """RTT of both rates from 0 to 20 km, the 1 Gb/s fiber swept by clocks, GMII 1.4 ns late."""
    await rtt_sweep(dut, LATE_PHASE)
