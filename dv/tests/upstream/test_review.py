# Design review cases

import cocotb

from env.cover import cover
from model import mpcp
from model.mpcp import TIME_MOD, TQ_CLOCKS, tq_diff
from olt_bench import (LINK_FREE, LINK_QUARANTINE, MPCP_CTRL, MPCP_DEREG,
                       MPCP_TIME_LOAD, MPCP_TIME_SET, Config, OltBench)

LLIDS = range(64)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_r2_one_outstanding(dut):
    """R2: one saturated ONU alone gets one window at a time, sized from its last REPORT."""
    bench = OltBench(dut, Config())
    onu = bench.add_onu(km=2.0)
    onu.saturate_bytes = 200000
    onu.thresholds = [400, 250, 100]
    onu.top_up()
    await bench.bring_up()
    await bench.register_all(limit=400000)
    await bench.enable(poll=True, discovery=False)
    run = 80000
    await bench.run_clocks(run, "saturated polling of one link")
    paced = bench.check_one_outstanding()
    checked = bench.check_grants(512)
    bench.log.info(f"{paced} GATEs paced, {checked} grants checked against their REPORTs")

    # One window per round trip: lead, RTT, largest window and close margin
    cfg = bench.cfg
    round_trip = cfg.lead + bench.rtt_model_tq(onu) + cfg.guards + cfg.report_tq + 512
    least = run // (TQ_CLOCKS * (round_trip + cfg.close_margin)) // 2
    bench.check(paced >= least, f"only {paced} windows granted, expected at least {least}")
    ahead = max(tq_diff(g.grant.start, g.ts) for g in bench.gates if g.llid == onu.llid)
    limit = bench.cfg.lead + bench.cfg.ahead_limit
    bench.check(ahead <= limit, f"a GATE starts {ahead} TQ ahead of its departure")
    bench.check(not onu.late_grants, "the ONU missed grants")
    bench.check_steady()
    bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_r4_new_owner_clean(dut):
    """R4: after retirement the ONU's next registration inherits no report or window."""
    bench = OltBench(dut, Config(quarantine=4000))
    onu = bench.add_onu(km=2.0)
    other = bench.add_onu(km=1.0)
    onu.saturate_bytes = 200000
    onu.thresholds = []
    onu.top_up()
    await bench.bring_up()
    await bench.register_all(limit=400000)
    await bench.run_clocks(10000, "polling")
    old = onu.llid
    await bench.mpcp_write(MPCP_DEREG, old)
    dereg_cycle = bench.cycle
    await bench.wait_for(lambda: onu.state == "registered" and onu.llid != old, 600000,
                         "re-registration")
    new = onu.llid
    bench.log.info(f"retired LLID {old:#x}, registered again as {new:#x}")
    await bench.run_clocks(20000, "polling of the new owner")
    stale = [g for g in bench.gates if g.llid == old and g.cycle > dereg_cycle + 2000]
    bench.check(not stale, f"{len(stale)} GATEs to the retired LLID")
    first = [g for g in bench.gates if g.llid == new and not g.discovery]
    if bench.check(len(first) >= 2, "the new owner was not polled"):
        data = first[0].grant.length - bench.cfg.guards - bench.cfg.report_tq
        bench.check(data == 0, f"first grant of the new owner carries {data} TQ of data")
    await bench.check_counters_zero(["USMON_MISSING", "USMON_EARLY", "USMON_LATE"], [new])
    entry = await bench.link_entry(old)
    bench.log.info(f"old LLID state {entry['state']}")
    bench.check(entry["state"] in (LINK_FREE, LINK_QUARANTINE),
                f"old LLID in state {entry['state']}")
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_r7_aged_times(dut):
    """R7: after every stored time ages by 2^30 TQ, windows are placed near now."""
    bench = OltBench(dut, Config())
    for i in range(3):
        onu = bench.add_onu(km=2.0)
        onu.saturate_bytes = 8000
        onu.thresholds = [300]
        onu.top_up()
    await bench.bring_up()
    await bench.register_all(limit=400000)
    await bench.run_clocks(10000, "polling")

    # Drain the windows in flight, then age every stored time by 2^30 TQ
    await bench.mpcp_write(MPCP_CTRL, 0x1)
    await bench.enable(poll=False, discovery=False)
    await bench.run_clocks(20000, "draining")
    now = (bench.olt_clocks(bench.cycle) // TQ_CLOCKS) % TIME_MOD
    await bench.mpcp_write(MPCP_TIME_SET, (now + (1 << 30)) % TIME_MOD)
    await bench.mpcp_write(MPCP_TIME_LOAD, 0)
    jump = bench.cycle
    bench.time_ref = None
    await bench.enable(poll=True, discovery=False)
    await bench.wait_for(lambda: bench.time_ref is not None, 100000, "an MPCPDU after the jump")
    run = 80000
    await bench.run_clocks(run, "polling after the jump")
    after = [g for g in bench.gates if g.cycle > jump + 2000 and not g.discovery]
    worst = max((tq_diff(g.grant.start, g.ts) for g in after), default=0)
    bench.log.info(f"{len(after)} GATEs after the jump, largest start lead {worst} TQ")
    bench.check(worst <= bench.cfg.ahead_limit + bench.cfg.lead,
                f"a window was placed {worst} TQ ahead of its GATE")

    # Every link keeps one window per round trip, within a factor of two
    cfg = bench.cfg
    for onu in bench.onus:
        round_trip = cfg.lead + bench.rtt_model_tq(onu) + cfg.guards + cfg.report_tq + 512
        least = run // (TQ_CLOCKS * (round_trip + cfg.close_margin)) // 2
        count = sum(1 for g in after if g.llid == onu.llid)
        bench.check(count >= least, f"onu {onu.index} got {count} windows after the jump, "
                                    f"expected at least {least}")
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_r9_gate_deadlines(dut):
    """R9: with full downstream load every GATE leaves before its deadline."""
    bench = OltBench(dut, Config())
    bench.max_errors = 1000
    for i in range(8):
        onu = bench.add_onu(km=2.0 + 0.1 * i)
        onu.saturate_bytes = 8000
        onu.thresholds = [300, 100]
        onu.top_up()
    await bench.bring_up()
    await bench.register_all(limit=500000)
    cocotb.start_soon(bench.downstream_load(lambda: [o.llid for o in bench.registered()]))
    await bench.run_clocks(80000, "polling under downstream load")
    bench.log.info(f"{bench.ingress_frames} downstream frames offered")
    bench.check(bench.ingress_frames > 50, "the downstream load did not flow")
    late = await bench.counter_sum("DSS_GATE_LATE", LLIDS[:16])
    bench.check(late == 0, f"CNT_DSS_GATE_LATE counted {late}")
    bench.check_steady()
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_case2_deep_queue(dut):
    """Case 2: one queue with a 64 KiB backlog above the allowance still gets data grants."""
    bench = OltBench(dut, Config())
    onu = bench.add_onu(km=2.0)
    onu.saturate_bytes = 65536
    onu.thresholds = []
    onu.top_up()
    await bench.bring_up()
    await bench.register_all(limit=400000)
    await bench.run_clocks(60000, "polling of the deep queue")
    reported = [mpcp.queue_set_totals(f.pdu) for f in onu.sent if f.kind == "report"]
    bench.log.info(f"reported totals {reported[:3]}")
    data = [g.grant.length - bench.cfg.guards - bench.cfg.report_tq
            for g in bench.gates if g.llid == onu.llid]
    granted = [d for d in data if d > 0]
    bench.log.info(f"{len(data)} GATEs, {len(granted)} with data, data parts {granted[:5]}")
    bench.check(len(granted) >= 3, "the deep queue got no data grants")
    bench.check(all(d >= bench.cfg.max_frame for d in granted),
                "a data grant below one maximum frame")
    sent = len(bench.data_sent())
    bench.check(sent > 0, "no data frame was sent")
    cover("up_starvation_rule", len(granted) >= 3 and min(granted) >= bench.cfg.max_frame)
    bench.check_grants(512)
    bench.check_delivery(bench.cycle - 20000)
    bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_case3_dereg_quarantine(dut):
    """Case 3: a deregistered ONU is told, and its LLID waits out the quarantine."""
    quarantine = 20000
    bench = OltBench(dut, Config(quarantine=quarantine))
    onu = bench.add_onu(km=2.0)
    bench.add_onu(km=2.5)
    await bench.bring_up()
    await bench.register_all(limit=400000)
    await bench.run_clocks(5000, "polling")
    llid = onu.llid
    onu.discovery_enabled = False
    await bench.mpcp_write(MPCP_DEREG, llid)
    await bench.wait_for(lambda: onu.deregistrations, 50000, "the deregistering REGISTER")
    cycle, port = onu.deregistrations[0]
    bench.log.info(f"deregistering REGISTER for {port:#x} reached the ONU at clock {cycle}")
    bench.check(onu.state == "idle", "the ONU did not leave registration")

    # Follow the retired entry through quarantine
    states = []
    entered = None
    freed = None
    while bench.cycle < cycle + TQ_CLOCKS * quarantine * 2 + 100000:
        entry = await bench.link_entry(llid)
        states.append(entry["state"])
        if entry["state"] == LINK_QUARANTINE and entered is None:
            entered = bench.cycle
        if entry["state"] == LINK_FREE and entered is not None:
            freed = bench.cycle
            break
        await bench.clocks(2000)
    bench.log.info(f"states {sorted(set(states))}, quarantine from {entered} to {freed}")
    if bench.check(entered is not None and freed is not None, "the LLID never went through "
                                                              "quarantine to free"):
        held = (freed - entered) / TQ_CLOCKS
        bench.log.info(f"quarantine held for about {held:.0f} TQ")
        bench.check(quarantine - 1000 <= held <= quarantine + 3000,
                    f"quarantine lasted {held:.0f} TQ of {quarantine}")
    reuse = [c for c, r in bench.registers if r.flags == mpcp.REG_ACK and r.port == llid
             and c > cycle and (freed is None or c < freed)]
    bench.check(not reuse, "the LLID was assigned during its quarantine")
    cover("up_quarantine_expiry", freed is not None and not reuse)
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_case4_lock_time(dut):
    """Case 4: no frame byte arrives while the receiver locks, and every frame arrives."""
    bench = OltBench(dut, Config())
    for i in range(6):
        onu = bench.add_onu(km=2.0 + 0.2 * i)
        onu.saturate_bytes = 10000
        onu.thresholds = [300, 150]
        onu.top_up()
    await bench.bring_up()
    await bench.register_all(limit=400000)
    await bench.run_clocks(40000, "polling")
    bench.log.info(f"frame bytes lost in lock time: {bench.pcs.lost_frame_bytes}")
    bench.check_steady()
    delivered = bench.check_delivery(bench.cycle - 20000)
    bench.log.info(f"{delivered} frames delivered")
    bench.check(delivered > 0, "no upstream frame delivered")

    # Check that the lock model itself catches an ONU skipping the sync time
    rogue = bench.onus[0]
    rogue.skip_sync = True
    bench.collisions_expected = True
    sent = len(rogue.sent)
    await bench.wait_for(lambda: len(rogue.sent) > sent and bench.cycle > rogue.sent[-1].arrival,
                         200000, "a burst of the rogue ONU")
    bench.check(bench.pcs.lost_frame_bytes > 0, "the lock model lost nothing from a rogue ONU")
    bench.finish()
