# Allocator pacing after a backward load of local time

import cocotb

from model import mpcp
from model.mpcp import TIME_MOD, TQ_CLOCKS, tq_diff
from olt_bench import MPCP_TIME_LOAD, MPCP_TIME_NOW, MPCP_TIME_SET, Config, OltBench

BACK_TQ = 7974

# A visit, the placement and one GATE through gep_mpcp and gep_mac take well under 100 TQ
REACTION_TQ = 100


def cycle_at(gate, tq):
    """Pin clock at which OLT time reaches tq, from a GATE's timestamp."""
    return gate.cycle + TQ_CLOCKS * tq_diff(tq, gate.ts)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_discovery_right_after_backward_load(dut):
    """Discovery and the first visit of a new link follow the enable after a load 7,974 TQ back."""

    # Use an AHEAD_LIMIT_TQ of 185 + 2,000 + 500 = 2,685 TQ
    cfg = Config(max_window=500, lead=185)
    bench = OltBench(dut, cfg)
    onu = bench.add_onu(km=2.0)
    await bench.bring_up()
    bench.check(cfg.ahead_limit == 2685, f"AHEAD_LIMIT_TQ {cfg.ahead_limit}, expected 2,685")

    # Load the time back with the allocator idle
    now = await bench.mpcp_read(MPCP_TIME_NOW)
    target = (now - BACK_TQ) % TIME_MOD
    bench.log.info(f"TIME_NOW {now:#010x}, loading {target:#010x} ({BACK_TQ} TQ back)")
    await bench.mpcp_write(MPCP_TIME_SET, target)
    await bench.mpcp_write(MPCP_TIME_LOAD, 0)
    bench.time_ref = None
    after = await bench.mpcp_read(MPCP_TIME_NOW)
    bench.check(0 <= tq_diff(after, target) <= 20,
                f"TIME_NOW {after:#010x} after loading {target:#010x}")

    # Enable polling and discovery
    await bench.enable(poll=True, discovery=True)
    enabled = bench.cycle
    bench.log.info(f"POLL_EN and DISC_EN set at clock {enabled}")

    def first_discovery():
        return next((g for g in bench.gates if g.discovery and g.cycle > enabled), None)

    await bench.wait_for(lambda: first_discovery() is not None, TQ_CLOCKS * 2 * BACK_TQ,
                         "the first discovery GATE")
    gate = first_discovery()
    delay = (gate.cycle - enabled) / TQ_CLOCKS
    lead = tq_diff(gate.grant.start, gate.ts)
    bench.log.info(f"first discovery GATE at clock {gate.cycle}, {delay:.0f} TQ after the "
                   f"enable, start {lead} TQ ahead of its timestamp")
    bench.check(delay <= REACTION_TQ,
                f"first discovery GATE left {delay:.0f} TQ after the enable, expected within "
                f"{REACTION_TQ} TQ (DISC_EN starts the period at once)")
    bench.check(lead <= cfg.ahead_limit + cfg.lead,
                f"discovery window starts {lead} TQ ahead of its GATE, expected at most "
                f"AHEAD_LIMIT_TQ + LEAD_TQ = {cfg.ahead_limit + cfg.lead} TQ")

    # Register one link through that window
    await bench.wait_for(lambda: bench.settled(onu), TQ_CLOCKS * 12000, "registration")
    register = next((cycle for cycle, pdu in bench.registers
                     if pdu.flags == mpcp.REG_ACK and pdu.port == onu.llid), None)
    first = next((g for g in bench.gates if g.llid == onu.llid and not g.discovery), None)
    if bench.check(register is not None and first is not None,
                   "no REGISTER or no GATE for the new link"):
        # Visits resume once the discovery window's end is within AHEAD_LIMIT_TQ
        window_end = (gate.grant.start + gate.grant.length + cfg.max_rtt) % TIME_MOD
        paced = cycle_at(gate, (window_end - cfg.ahead_limit) % TIME_MOD)
        due = max(register, paced)
        late = (first.cycle - due) / TQ_CLOCKS
        bench.log.info(f"REGISTER at clock {register}, pacing allows visits from clock {paced}, "
                       f"first GATE to {onu.llid:#x} at clock {first.cycle}")
        bench.check(late <= REACTION_TQ,
                    f"first GATE to the new link left {late:.0f} TQ after the REGISTER and "
                    f"the pacing allowed it, expected within {REACTION_TQ} TQ")
    await bench.run_clocks(4000, "polling")
    bench.check(onu.state == "registered" and not onu.deregistrations,
                f"the link did not stay registered (state {onu.state})")
    bench.finish()
