# Upstream corner cases

import cocotb

from env.cover import cover
from model import mpcp
from model.mpcp import TIME_MOD, TQ_CLOCKS
from olt_bench import (IRQ_DRIFT, IRQ_STATUS, LINK_REGISTERED, MPCP_CTRL, MPCP_DEREG,
                       MPCP_TIME_LOAD, MPCP_TIME_SET, Config, OltBench)

LLIDS = range(64)


async def registered_bench(dut, count, cfg=None, saturate=8000, **kw):
    bench = OltBench(dut, cfg or Config())
    for i in range(count):
        onu = bench.add_onu(km=2.0 + 0.05 * i, **kw)
        onu.saturate_bytes = saturate
        onu.thresholds = [300, 150]
        onu.top_up()
    await bench.bring_up()
    return bench


async def load_time(bench, tq):
    """Load the OLT time and move the testbench reference to the next timestamp."""
    bench.log.info(f"loading local time {tq:#010x}")
    await bench.mpcp_write(MPCP_TIME_SET, tq)
    await bench.mpcp_write(MPCP_TIME_LOAD, 0)
    loaded_at = bench.cycle
    bench.time_ref = None
    await bench.wait_for(lambda: bench.time_ref is not None, 100000, "an MPCPDU after the load")
    ref_cycle, ref_clocks = bench.time_ref

    # Forget windows placed in the old time base
    bench.gates = [gate for gate in bench.gates if gate.cycle >= ref_cycle]
    elapsed = (ref_clocks - TQ_CLOCKS * tq) % (TQ_CLOCKS * TIME_MOD)
    before = elapsed - (ref_cycle - loaded_at)
    bench.log.info(f"the load took effect {before} clocks before the TIME_LOAD write completed")
    bench.check(0 <= before <= 300, f"the load took effect {before} clocks before the "
                                    f"TIME_LOAD write completed, outside 0 to 300")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_time_wrap(dut):
    """Timestamps and grant starts wrap at 2^32 TQ without a gap or an error."""
    bench = await registered_bench(dut, 4)

    # Step towards the wrap so that no stored time ever looks more than 2^31 old
    for onu in bench.onus:
        onu.discovery_enabled = False
    await bench.enable(poll=False, discovery=True)
    await bench.wait_for(lambda: bench.time_ref is not None, 100000, "the first MPCPDU")
    for step in range(3):
        now = bench.olt_clocks(bench.cycle) // TQ_CLOCKS
        await load_time(bench, (now + (1 << 30)) % TIME_MOD)
    await load_time(bench, TIME_MOD - 30000)

    # Let the GATEs of the old time bases pass the ONUs before they listen
    await bench.clocks(max(onu.down_clocks for onu in bench.onus) + 2000)
    for onu in bench.onus:
        onu.discovery_enabled = True
    await bench.register_all(limit=400000)
    await bench.run_clocks(150000, "polling across the wrap")
    starts = [g.grant.start for g in bench.gates]
    wrapped_ts = any(ts < 0x1000000 for _, _, _, ts in
                     [(c, l, m, p.timestamp) for c, l, m, p in bench.mpcpdus])
    wrapped_start = any(s < 0x1000000 for s in starts) and any(s > 0xFF000000 for s in starts)
    bench.check(wrapped_ts, "no timestamp after the wrap was seen")
    bench.check(wrapped_start, "no grant start on both sides of the wrap was seen")
    cover("up_timestamp_wrap", wrapped_ts)
    cover("up_grant_start_wrap", wrapped_start)
    bench.check_steady()
    await bench.check_counters_zero(["USMON_EARLY", "USMON_LATE", "USMON_MISSING",
                                     "DSS_GATE_LATE"], LLIDS[:8])
    bench.check_delivery(bench.cycle - 20000)
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_report_after_dereg(dut):
    """A REPORT from a link deregistered just before it is dropped, counted, never granted."""
    bench = await registered_bench(dut, 2)
    await bench.register_all(limit=400000)
    await bench.run_clocks(10000, "polling")
    victim = bench.onus[0]
    llid = victim.llid
    victim.ignore_deregister = True
    victim.silent = True
    await bench.run_clocks(3000, "draining the victim's windows")
    rx_before = await bench.counter("MPCP_RX", llid)
    stale_before = await bench.counter("MPCP_STALE", llid)
    filtered_before = await bench.counter("RS_LLID_DISCARD", llid)
    before = {name: await bench.counter_sum(name, [llid])
              for name in ("RS_SLD_DISCARD", "RS_CRC8_DISCARD", "MAC_RX_FCS_ERR")}

    # Aim a train of REPORTs across the moment the deregistration lands
    reports = 24
    guard = TQ_CLOCKS * (victim.laser_on + victim.sync_time)
    train = victim.send_unsolicited(bench.cycle + 100 - victim.up_clocks - guard, reports)
    await bench.clocks(250)
    await bench.mpcp_write(MPCP_DEREG, llid)
    dereg_cycle = bench.cycle
    bench.log.info(f"deregistered LLID {llid:#x} by software at clock {dereg_cycle}, REPORTs "
                   f"arriving from clock {victim.sent[-reports].arrival} to "
                   f"{victim.sent[-1].arrival}")
    await bench.run_clocks(20000, "after the deregistration")

    # Account for every REPORT of the train
    others = {name: await bench.counter_sum(name, [llid]) - before[name]
              for name in ("RS_SLD_DISCARD", "RS_CRC8_DISCARD", "MAC_RX_FCS_ERR")}
    bench.log.info(f"other discards: {others}")
    rx = await bench.counter("MPCP_RX", llid) - rx_before
    stale = await bench.counter("MPCP_STALE", llid) - stale_before
    filtered = await bench.counter("RS_LLID_DISCARD", llid) - filtered_before
    bench.log.info(f"{reports} REPORTs: {rx} received by MPCP, {stale} counted stale, "
                   f"{filtered} rejected by the RS filter")

    # Leave out the REPORTs that the burst-mode PCS model garbled, because the
    # unscheduled train may overlap another ONU's window
    lost = [sent for sent in victim.sent[-reports:] if train.frame_lost(sent.arrival, sent.size)]
    whole = reports - len(lost)
    bench.log.info(f"the PCS model garbled {len(lost)} REPORTs of the train"
                   + (f", arriving at clocks {[sent.arrival for sent in lost]}" if lost else ""))

    # The REPORT in flight when the link closed reaches MPCP and must count as
    # stale. A stale REPORT was received without error, so CNT_MPCP_RX holds it too.
    bench.check(1 <= stale <= rx, f"{stale} REPORTs counted stale of {rx} received, at least "
                                  f"one expected to meet the deregistration inside MPCP")
    cover("up_report_after_dereg", stale >= 1)
    bench.check(rx + filtered == whole,
                f"{rx} received and {filtered} filtered of {whole} REPORTs that arrived whole "
                f"({len(lost)} garbled)")
    late = [g for g in bench.gates if g.llid == llid and g.cycle > dereg_cycle + 2000]
    bench.check(not late, f"{len(late)} GATEs to LLID {llid:#x} after its deregistration")
    dereg = [r for _, r in bench.registers if r.flags == mpcp.REG_DEREGISTER and r.port == llid]
    bench.check(len(dereg) == 1, f"{len(dereg)} deregistering REGISTERs for {llid:#x}")
    entry = await bench.link_entry(llid)
    bench.check(entry["state"] != LINK_REGISTERED, f"link state {entry['state']}")
    bench.collisions_expected = True
    bench.finish()


async def collide(dut, overlap):
    cfg = Config(disc_period=6000, disc_len=512)
    bench = OltBench(dut, cfg)
    first = bench.add_onu(km=2.0)
    second = bench.add_onu(km=2.0)
    step = 0 if overlap else 120
    first.forced_offset = 100
    second.forced_offset = 100 + step
    await bench.bring_up()
    await bench.enable()
    await bench.wait_for(lambda: first.register_reqs >= 1 and second.register_reqs >= 1,
                         300000, "REGISTER_REQs in one discovery window")
    first.forced_offset = None
    second.forced_offset = None
    await bench.register_all(limit=600000)
    return bench, first, second


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_register_collision(dut):
    """Overlapping REGISTER_REQs are both lost, both retry and both register."""
    bench, first, second = await collide(dut, overlap=True)
    bench.collisions_expected = True
    bench.check(bench.pcs.collisions >= 2, "the two REGISTER_REQs did not overlap")
    cover("up_register_collision", bench.pcs.collisions >= 2)
    bench.check(first.register_reqs >= 2 and second.register_reqs >= 2,
                f"REGISTER_REQs sent: {first.register_reqs} and {second.register_reqs}")
    first_registers = [c for c, r in bench.registers if r.flags == mpcp.REG_ACK]
    disc = [g.cycle for g in bench.gates if g.discovery]
    bench.check(len(disc) >= 2 and all(c > disc[0] + 1000 for c in first_registers),
                "a REGISTER answered a collided REGISTER_REQ")
    bench.check(first.llid != second.llid, "both ONUs got one LLID")
    await bench.check_rtts()
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_register_no_collision(dut):
    """Two REGISTER_REQs apart in one discovery window both register."""
    bench, first, second = await collide(dut, overlap=False)
    bench.check(bench.pcs.collisions == 0, "the REGISTER_REQs overlapped")
    bench.check(first.register_reqs == 1 and second.register_reqs == 1,
                f"REGISTER_REQs sent: {first.register_reqs} and {second.register_reqs}")
    await bench.check_rtts()
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_burst_outside_window(dut):
    """An early and a late burst are counted by the burst monitor."""
    bench = await registered_bench(dut, 2)
    await bench.register_all(limit=400000)
    await bench.run_clocks(10000, "polling")
    onu = bench.onus[1]
    early = await bench.counter("USMON_EARLY", onu.llid)
    late = await bench.counter("USMON_LATE", onu.llid)
    shift = TQ_CLOCKS * (bench.cfg.tol + 12)
    onu.burst_shift.extend([-shift, 0, 0, shift])
    bench.collisions_expected = True
    await bench.enable(poll=True, discovery=False)
    await bench.wait_for(lambda: not onu.burst_shift, 200000, "the shifted bursts")
    await bench.run_clocks(20000, "the windows to close")
    early = await bench.counter("USMON_EARLY", onu.llid) - early
    late = await bench.counter("USMON_LATE", onu.llid) - late
    bench.log.info(f"burst monitor counted {early} early and {late} late bursts")
    bench.check(early == 1, f"CNT_USMON_EARLY counted {early}, expected 1")
    bench.check(late == 1, f"CNT_USMON_LATE counted {late}, expected 1")
    cover("up_early_burst", early == 1)
    cover("up_late_burst", late == 1)
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_drift(dut):
    """Drift past the guard is counted, interrupts and deregisters the link."""
    bench = await registered_bench(dut, 3)
    await bench.register_all(limit=400000)
    await bench.run_clocks(10000, "polling")
    await bench.apb_write(IRQ_STATUS, 0xFFFFFFFF)
    onu = bench.onus[2]
    llid = onu.llid
    drift_before = await bench.counter("MPCP_DRIFT", llid)
    shift = TQ_CLOCKS * (bench.cfg.drift_guard + 4)
    bench.log.info(f"onu {onu.index} moves its clock by {shift} clocks")
    onu.shift_clock(shift)
    bench.collisions_expected = True
    await bench.wait_for(lambda: onu.deregistrations, 100000, "the deregistering REGISTER")
    drift = await bench.counter("MPCP_DRIFT", llid) - drift_before
    status = await bench.apb_read(IRQ_STATUS)
    entry = await bench.link_entry(llid)
    bench.log.info(f"drift counted {drift}, IRQ_STATUS {status:#x}, link state {entry['state']}")
    bench.check(drift >= 1, "CNT_MPCP_DRIFT did not count")
    bench.check(status & (1 << IRQ_DRIFT), "IRQ_STATUS drift bit not set")
    bench.check(entry["state"] != LINK_REGISTERED, "link still registered after drift")
    cover("up_drift_deregistered", drift >= 1 and entry["state"] != LINK_REGISTERED)
    ctrl = await bench.mpcp_read(MPCP_CTRL)
    bench.check(ctrl & 1, f"MPCP CTRL {ctrl:#x}: deregister on drift not enabled at reset")

    # Others keep polling, two more GATEs each, none later than the longest
    # wait that the pacing rules allow
    others = bench.onus[:2]
    since = bench.cycle
    limit = bench.cfg.poll_gap(len(bench.onus))

    def gates_since(other):
        return [g.cycle for g in bench.gates if g.llid == other.llid and g.cycle > since]

    bench.log.info(f"polling without the drifted ONU, at most {limit} clocks between GATEs")
    await bench.wait_for(lambda: all(len(gates_since(other)) >= 2 for other in others)
                         or bench.cycle > since + 2 * limit, 3 * limit, "polling")
    for other in others:
        cycles = [since] + gates_since(other)[:2]
        gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
        bench.log.info(f"onu {other.index}: GATEs at clocks {cycles[1:]}, gaps {gaps}")
        bench.check(len(gaps) == 2 and max(gaps) <= limit,
                    f"onu {other.index} no longer polled: GATEs at clocks {cycles[1:]} after "
                    f"clock {since}, at most {limit} clocks apart expected")
    bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_drift_kept_registered(dut):
    """With deregister on drift cleared the drift is counted and the link stays."""
    bench = await registered_bench(dut, 2)
    await bench.mpcp_write(MPCP_CTRL, 0x2)
    await bench.register_all(limit=400000)
    await bench.run_clocks(10000, "polling")
    onu = bench.onus[1]
    onu.shift_clock(TQ_CLOCKS * (bench.cfg.drift_guard + 4))
    bench.collisions_expected = True

    # Poll until two windows of the drifted link have passed, so that its REPORT was judged
    shifted = bench.cycle
    await bench.wait_for(lambda: sum(1 for gate in bench.gates if gate.llid == onu.llid
                                     and not gate.discovery and gate.window_cycle is not None
                                     and shifted < gate.window_cycle < bench.cycle - 2000) >= 2,
                         120000, "two windows of the drifted link")
    drift = await bench.counter("MPCP_DRIFT", onu.llid)
    entry = await bench.link_entry(onu.llid)
    bench.check(drift >= 1, "CNT_MPCP_DRIFT did not count")
    bench.check(entry["state"] == LINK_REGISTERED, f"link state {entry['state']}")
    bench.check(not onu.deregistrations, "the link was deregistered")
    cover("up_drift_kept", drift >= 1 and entry["state"] == LINK_REGISTERED)
    fiber = (onu.down_clocks + onu.up_clocks) / TQ_CLOCKS
    bench.check(abs(entry["rtt"] - fiber) < 1, f"stored RTT {entry['rtt']} changed on drift")
    bench.finish()
