"""Directed tests of gep_mpcp in OLT mode."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import mpcp_frames as mf
from mpcp_env import (CNT, Env, IRQ_DEREGISTERED, IRQ_DRIFT, IRQ_REG_DROP, IRQ_REGISTERED,
                      RATE_10G, RATE_1G, REG, TQ_CLOCKS, val)

OLT_MAC = 0x0A0B0C0D0E0F
LLIDS = 64
SYNC_TIME = 40

# Discovery information of a REGISTER_REQ from an ONU of each rate
REQ_DISC_INFO = {RATE_10G: 0x0022, RATE_1G: 0x0011}


def onu_mac(index):
    return 0x020000000100 + index


async def setup(dut, **kwargs):
    env = Env(dut, olt=True, **kwargs)
    await env.start()
    await env.write_reg("SA_HI", OLT_MAC >> 32)
    await env.write_reg("SA_LO", OLT_MAC & 0xFFFFFFFF)
    await env.write_reg("SYNC_TIME", SYNC_TIME)
    return env


def timed_arrival(timestamp, clocks):
    """Arrival TQ and phase of a DA that reaches the pins clocks after its timestamp."""
    tq, phase = divmod(TQ_CLOCKS * timestamp + clocks, TQ_CLOCKS)
    return tq & 0xFFFFFFFF, phase


def check_interrupts(env):
    """Every interrupt pulse of the run came with the counter event it pulses with."""
    pairs = ((IRQ_REGISTERED, ("REG",)), (IRQ_DEREGISTERED, ("DEREG",)),
             (IRQ_DRIFT, ("DRIFT",)), (IRQ_REG_DROP, ("REG_DROP", "RATE_DROP")))
    for bit, names in pairs:
        pulses = env.irq_cycles(bit)
        counts = sorted(c for name in names for c in env.counted(name))
        assert len(pulses) == len(counts), \
            f"interrupt bit {bit} pulsed at {pulses}, its counters {names} at {counts}"
    env.dut._log.info("every interrupt pulse came with its counter event")


async def register_onu(env, index, rtt=100, laser=(8, 8), ack=True, rate=RATE_10G, delay=0):
    """Run one ONU through REGISTER_REQ and REGISTER_ACK; return its LLID and generation.

    The DA reaches the pins rtt TQ and the receive delay of the path after its timestamp.
    """
    now = val(env.dut.now_tq)
    timestamp = now - rtt
    arrival, phase = timed_arrival(timestamp, TQ_CLOCKS * rtt + delay)
    start = env.mark()
    frame = mf.pad(mf.register_req(mf.mac_bytes(onu_mac(index)), timestamp,
                                   disc_info=REQ_DISC_INFO[rate], laser_on=laser[0],
                                   laser_off=laser[1]))
    await env.send_frame(frame, mf.LLID_BCAST, arrival=arrival, phase=phase, rate=rate)
    registrations = lambda: [e for _, e in env.of_kind("reg_msg", start) if e["registered"]]
    await env.wait_for(registrations, what="reg_msg")
    msg = registrations()[0]
    assert msg["registered"] == 1 and msg["rate"] == rate, msg
    if ack:
        llid = msg["llid"]
        now = val(env.dut.now_tq)
        arrival, phase = timed_arrival(now - rtt, TQ_CLOCKS * rtt + delay)
        ack_frame = mf.pad(mf.register_ack(mf.mac_bytes(onu_mac(index)), now - rtt, llid,
                                           SYNC_TIME))
        mark = env.mark()
        await env.send_frame(ack_frame, llid, arrival=arrival, phase=phase, rate=rate)
        await env.wait_for(lambda: env.counted("REG", llid, mark), what="registration count")
    return msg["llid"], msg["gen"]


async def send_report(env, llid, sets, rtt=100, phase=0, gaps=False, rate=RATE_10G, delay=0):
    now = val(env.dut.now_tq)
    arrival, phase = timed_arrival(now - rtt, TQ_CLOCKS * rtt + phase + delay)
    frame = mf.pad(mf.report(mf.mac_bytes(onu_mac(llid)), now - rtt, sets))
    await env.send_frame(frame, llid, arrival=arrival, phase=phase, gaps=gaps, rate=rate)


@cocotb.test()
async def test_local_time_and_load(dut):
    """now counts one TQ every five clocks and loads from TIME_SET and TIME_LOAD."""
    env = await setup(dut)
    await RisingEdge(dut.clk)
    await ReadOnly()
    tq, phase = val(dut.now_tq), val(dut.now_phase)
    for _ in range(23):
        await RisingEdge(dut.clk)
        phase += 1
        if phase == 5:
            phase, tq = 0, tq + 1
        await ReadOnly()
        assert (val(dut.now_tq), val(dut.now_phase)) == (tq, phase)
    dut._log.info("time counts at one TQ per five clocks")

    # Load just below the wrap
    await RisingEdge(dut.clk)
    await env.write_reg("TIME_SET", 0xFFFFFFFE)
    dut.cfg_valid.value = 1
    dut.cfg_is_table.value = 0
    dut.cfg_index.value = 0x03
    dut.cfg_write.value = 1
    dut.cfg_wdata.value = 3
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert val(dut.cfg_ack)
    await RisingEdge(dut.clk)
    dut.cfg_valid.value = 0
    await ReadOnly()
    tq, phase = 0xFFFFFFFE, 3
    assert (val(dut.now_tq), val(dut.now_phase)) == (tq, phase), "load did not land next cycle"
    for _ in range(12):
        await RisingEdge(dut.clk)
        phase += 1
        if phase == 5:
            phase, tq = 0, (tq + 1) & 0xFFFFFFFF
        await ReadOnly()
        assert (val(dut.now_tq), val(dut.now_phase)) == (tq, phase)
    assert tq < 2, "the check did not cross the wrap"
    dut._log.info("load and wrap at 2^32 checked")


@cocotb.test()
async def test_time_load_refused_while_encrypted(dut):
    """A time load answers with an error and has no effect while a queue is encrypted."""
    env = await setup(dut)
    await env.write_reg("TIME_SET", 0x8000_0000)
    dut.crypt_any_enabled.value = 1
    before = val(dut.now_tq)
    _, err, _ = await env.cfg(REG["TIME_LOAD"], write=True, wdata=0)
    await env.clocks(2)
    after = val(dut.now_tq)
    assert err, "time load accepted while encryption is enabled"
    assert after - before < 20 and after < 0x8000_0000, f"time moved from {before} to {after}"
    dut._log.info("time load refused with encryption enabled, time still %d", after)

    # Accepted once no queue is encrypted
    dut.crypt_any_enabled.value = 0
    _, err, _ = await env.cfg(REG["TIME_LOAD"], write=True, wdata=0)
    await env.clocks(1)
    assert not err and val(dut.now_tq) >= 0x8000_0000, "time load refused without encryption"
    dut._log.info("time load accepted with encryption disabled")


@cocotb.test()
async def test_gate_builder(dut):
    """GATE and discovery GATE bytes, header fields and back-pressure on gate_req."""
    env = await setup(dut)
    await env.write_reg("DISC_INFO", 0x0020)
    env.tx_ready_prob = 0.0
    requests = [
        dict(llid=3, start=0x12345678, length=300, deadline=0xFFFFFFF0, discovery=0, slot=7),
        dict(llid=0, start=0xFFFFFFFF, length=2000, deadline=0x100, discovery=1, slot=8),
        dict(llid=9, start=5, length=64, deadline=77, discovery=0, slot=9),
        dict(llid=15, start=0x80000000, length=1, deadline=0x80000000, discovery=0, slot=10),
        dict(llid=1, start=99, length=99, deadline=99, discovery=0, slot=11),
    ]
    accepted = 0
    for request in requests:
        dut.gate_valid.value = 1
        dut.gate_llid.value = request["llid"]
        dut.gate_start.value = request["start"]
        dut.gate_length.value = request["length"]
        dut.gate_deadline.value = request["deadline"]
        dut.gate_discovery.value = request["discovery"]
        dut.gate_slot.value = request["slot"]
        for _ in range(20):
            await ReadOnly()
            ready = val(dut.gate_ready)
            await RisingEdge(dut.clk)
            if ready:
                accepted += 1
                break
        else:
            break
    dut.gate_valid.value = 0
    assert accepted == 4, f"{accepted} GATEs taken with the queue of four full"
    dut._log.info("gate_req_ready fell with four frames queued")
    env.tx_ready_prob = 0.6
    await env.wait_for(lambda: len(env.frames) == 4, what="four GATEs")
    env.tx_ready_prob = 1.0
    dut.gate_valid.value = 1
    request = requests[4]
    await ReadOnly()
    await RisingEdge(dut.clk)
    dut.gate_valid.value = 0
    await env.wait_for(lambda: len(env.frames) == 5, what="fifth GATE")

    sa = mf.mac_bytes(OLT_MAC)
    for (cycle, frame, hdr), request in zip(env.frames, requests):
        expected = mf.gate(sa, request["start"], request["length"],
                           discovery=bool(request["discovery"]), sync_time=SYNC_TIME,
                           disc_info=0x0020)
        assert frame == expected, f"GATE bytes {frame.hex()} != {expected.hex()}"
        assert hdr["llid"] == (mf.LLID_BCAST if request["discovery"] else request["llid"])
        assert hdr["mpcpdu"] == 1 and hdr["has_deadline"] == 1
        assert hdr["deadline"] == request["deadline"] and hdr["slot"] == request["slot"]
    assert len(env.counted("TX")) == 5
    dut._log.info("five GATEs match the reference layout")


@cocotb.test()
async def test_rtt_rounding_r5(dut):
    """R5: RTT in clocks rounded to the nearest TQ, for every arrival phase."""
    env = await setup(dut)
    await env.write_reg("QUARANTINE", 1)
    await env.write_reg("SCAN_INTERVAL", 4)
    index = 0
    for delta in (0, 1, 1250, 12499):
        for phase in range(5):
            now = val(dut.now_tq)
            timestamp = (now - delta) & 0xFFFFFFFF
            mark = env.mark()
            frame = mf.pad(mf.register_req(mf.mac_bytes(onu_mac(index)), timestamp))
            await env.send_frame(frame, mf.LLID_BCAST, arrival=now, phase=phase)
            await env.wait_for(lambda: env.of_kind("ltim", mark), what="ltim")
            ltim = env.of_kind("ltim", mark)[0][1]
            expected = mf.rtt_tq(now, phase, timestamp)
            assert ltim["rtt"] == expected, \
                f"delta {delta} phase {phase}: RTT {ltim['rtt']} expected {expected}"
            llid = ltim["llid"]
            await env.write_reg("DEREG", llid)
            await env.pulse({"dba_retired_valid": 1, "dba_retired_llid": llid})
            await env.pulse({"dsq_flushed_valid": 1, "dsq_flushed_llid": llid})
            index += 1
    dut._log.info("RTT rounding checked at 4 distances and 5 phases")


@cocotb.test()
async def test_registration_sequence_r3(dut):
    """R3: LLID enabled at assignment, ltim and REGISTER before reg_msg, reg_msg after ltim_ack."""
    env = await setup(dut)
    env.ltim_delay = 40
    await env.write_reg("LASER", (6 << 8) | 12)
    mark = env.mark()
    now = val(dut.now_tq)
    frame = mf.pad(mf.register_req(mf.mac_bytes(onu_mac(1)), now - 700, pending=4,
                                   laser_on=10, laser_off=9))
    await env.send_frame(frame, mf.LLID_BCAST, arrival=now, phase=1)
    await env.wait_for(lambda: env.of_kind("ltim", mark), what="ltim")
    ltim_cycle, ltim = env.of_kind("ltim", mark)[0]
    llid = ltim["llid"]
    assert (ltim["rtt"], ltim["laser_on"], ltim["laser_off"]) == (700, 12, 9)

    # RS filter passes the new LLID before the REGISTER_ACK
    dut.lookup_valid.value = 1
    dut.lookup_llid.value = llid
    await RisingEdge(dut.clk)
    dut.lookup_valid.value = 0
    await env.clocks(6)
    assert env.of_kind("lookup", ltim_cycle)[-1][1]["enabled"] == 1, "new LLID not enabled"

    await env.wait_for(lambda: env.of_kind("reg_msg", mark), what="reg_msg")
    reg_cycle, reg = env.of_kind("reg_msg", mark)[0]
    assert reg == {"llid": llid, "gen": 1, "registered": 1, "rate": 0}
    assert reg_cycle >= ltim_cycle + env.ltim_delay, "reg_msg before ltim_ack"
    qctl_cycle, qctl = env.of_kind("qctl", mark)[0]
    assert qctl == {"llid": llid, "open": 1} and qctl_cycle < reg_cycle
    await env.wait_for(lambda: env.frames, what="REGISTER")
    register_cycle, frame, hdr = env.frames[0]
    expected = mf.register(mf.mac_bytes(onu_mac(1)), mf.mac_bytes(OLT_MAC), llid, 3,
                           SYNC_TIME, 4, 12, 9)
    assert frame == expected, f"REGISTER {frame.hex()} != {expected.hex()}"
    assert hdr["llid"] == mf.LLID_BCAST and hdr["has_deadline"] == 0
    assert register_cycle < reg_cycle
    dut._log.info("ltim at %d, REGISTER at %d, reg_msg at %d", ltim_cycle, register_cycle,
                  reg_cycle)

    # REGISTER_ACK completes, REPORT reaches the allocator
    mark = env.mark()
    now = val(dut.now_tq)
    await env.send_frame(mf.pad(mf.register_ack(mf.mac_bytes(onu_mac(1)), now - 700, llid,
                                                SYNC_TIME)), llid, arrival=now, phase=1)
    await env.wait_for(lambda: env.counted("REG", llid, mark), what="CNT_MPCP_REG")
    assert env.irq_cycles(IRQ_REGISTERED, mark)
    sets = [(0b10000101, {0: 100, 2: 2000, 7: 65535}), (0, {}), (0b00000010, {1: 7})]
    await send_report(env, llid, sets, rtt=700, gaps=True)
    await env.wait_for(lambda: env.of_kind("report", mark), what="report")
    report = env.of_kind("report", mark)[0][1]
    assert report["llid"] == llid and report["gen"] == 1 and report["sets"] == 3
    assert report["total"] == mf.report_totals(sets), report
    dut._log.info("registration sequence and REPORT totals checked")


async def watch_issues(env, log):
    """Record which link-pipeline source issues in each cycle (white-box probe)."""
    source = env.dut.u_mpcp.g_olt.u_link.u_src
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if val(source.issue):
            log.append((env.cycle, val(source.grant)))


async def stale_case(env, offset, issues, rate=RATE_10G, delay=0):
    """Register a link, then deregister it with the REPORT's last beat offset cycles later.

    Returns whether the REPORT passed, whether it was counted stale, and the
    cycles from the deregistration's issue to the REPORT's issue.
    """
    llid, _ = await register_onu(env, 40 + offset, rate=rate, delay=delay)
    await env.clocks(20)
    mark = env.mark()
    now = val(env.dut.now_tq)
    arrival, phase = timed_arrival(now - 100, TQ_CLOCKS * 100 + delay)
    frame = mf.pad(mf.report(mf.mac_bytes(onu_mac(llid)), now - 100, [(1, {0: 50})]))
    words = (len(frame) + 3) // 4
    dereg_at = words - 1 - offset

    async def dereg():
        await env.clocks(max(dereg_at, 0))
        await env.pulse({"usmon_dereg_valid": 1, "usmon_dereg_llid": llid})

    if dereg_at >= 0:
        cocotb.start_soon(dereg())
    await env.send_frame(frame, llid, arrival=arrival, phase=phase, rate=rate)
    if dereg_at < 0:
        await env.clocks(-dereg_at - 2)
        await env.pulse({"usmon_dereg_valid": 1, "usmon_dereg_llid": llid})
    await env.clocks(30)
    passed = bool(env.of_kind("report", mark))
    stale = bool(env.counted("STALE", llid, mark))
    report_issue = [c for c, grant in issues if c >= mark and grant == 1 << 0]
    dereg_issue = [c for c, grant in issues if c >= mark and grant == 1 << 2]
    assert len(report_issue) == 1 and len(dereg_issue) == 1, (report_issue, dereg_issue)
    await env.pulse({"dba_retired_valid": 1, "dba_retired_llid": llid})
    await env.pulse({"dsq_flushed_valid": 1, "dsq_flushed_llid": llid})
    return passed, stale, report_issue[0] - dereg_issue[0]


@cocotb.test()
async def test_stale_report_after_dereg(dut):
    """A REPORT issued one cycle after a deregistration on its LLID is dropped and counted."""
    env = await setup(dut)
    await env.write_reg("SCAN_INTERVAL", 0xFFFF)
    issues = []
    cocotb.start_soon(watch_issues(env, issues))
    distances = set()
    for offset in range(-7, 3):
        passed, stale, distance = await stale_case(env, offset, issues)
        distances.add(distance)
        dut._log.info("REPORT issued %+d cycles from the deregistration: passed %s stale %s",
                      distance, passed, stale)
        if distance > 0:
            assert not passed and stale, f"REPORT {distance} cycles after passed"
        else:
            assert passed and not stale, f"REPORT {-distance} cycles ahead was dropped"
    assert 1 in distances and -1 in distances, distances
    dut._log.info("REPORTs from %d to %+d cycles around a deregistration checked",
                  min(distances), max(distances))


@cocotb.test()
async def test_back_to_back_events(dut):
    """Events on one LLID in consecutive cycles see each other's writes (forwarding)."""
    env = await setup(dut)
    await env.write_reg("SCAN_INTERVAL", 0xFFFF)
    llid, _ = await register_onu(env, 2)
    mark = env.mark()
    # Deregistration and both retirement messages in consecutive cycles
    dut.usmon_dereg_valid.value = 1
    dut.usmon_dereg_llid.value = llid
    await RisingEdge(dut.clk)
    dut.usmon_dereg_valid.value = 0
    dut.dba_retired_valid.value = 1
    dut.dba_retired_llid.value = llid
    await RisingEdge(dut.clk)
    dut.dba_retired_valid.value = 0
    dut.dsq_flushed_valid.value = 1
    dut.dsq_flushed_llid.value = llid
    await RisingEdge(dut.clk)
    dut.dsq_flushed_valid.value = 0
    await env.clocks(10)
    data, err, _ = await env.cfg(llid, table=True, table_id=0)
    state = (data >> 100) & 0x7
    assert not err and state == 4, f"state {state} after back-to-back retirement, expected 4"
    assert (data >> 103) & 0x3 == 0
    dut._log.info("deregistration and both retirement messages in three cycles: quarantine")
    assert len(env.counted("DEREG", llid, mark)) == 1


@cocotb.test()
async def test_retirement_r4_and_ring_exhaustion(dut):
    """R4: an LLID returns to the ring only after both messages and the quarantine."""
    env = await setup(dut, watchdog=400_000)
    quarantine = 400
    await env.write_reg("QUARANTINE", quarantine)
    await env.write_reg("SCAN_INTERVAL", 4)
    llids = []
    for index in range(LLIDS):
        llid, _ = await register_onu(env, index, ack=False)
        llids.append(llid)
    assert sorted(llids) == list(range(LLIDS)), llids
    assert (await env.read_reg("STATUS")) & 0x3FF == 0

    # Ring exhausted: the next REGISTER_REQ is dropped and counted
    mark = env.mark()
    now = val(dut.now_tq)
    await env.send_frame(mf.pad(mf.register_req(mf.mac_bytes(onu_mac(99)), now)),
                         mf.LLID_BCAST, arrival=now)
    await env.wait_for(lambda: env.counted("REG_DROP", since=mark), what="REG_DROP")
    assert env.irq_cycles(IRQ_REG_DROP, mark) and not env.of_kind("ltim", mark)
    dut._log.info("REGISTER_REQ with an empty ring dropped")

    victim = llids[5]
    await env.write_reg("DEREG", victim)
    await env.wait_for(lambda: env.of_kind("reg_msg", mark), what="deregistration")
    assert env.of_kind("reg_msg", mark)[0][1]["registered"] == 0
    assert env.of_kind("qctl", mark)[0][1] == {"llid": victim, "open": 0}
    assert env.irq_cycles(IRQ_DEREGISTERED, mark)
    await env.wait_for(lambda: len(env.frames) > LLIDS, what="deregistering REGISTER")
    frame = env.frames[-1][1]
    assert frame == mf.register(mf.mac_bytes(onu_mac(5)), mf.mac_bytes(OLT_MAC), victim, 2,
                                SYNC_TIME, 0, 0, 0), frame.hex()
    dut._log.info("deregistering REGISTER sent")

    # Only one retirement message: the LLID stays out
    await env.pulse({"dba_retired_valid": 1, "dba_retired_llid": victim})
    await env.clocks(5 * quarantine + 500)
    assert (await env.read_reg("STATUS")) & 0x3FF == 0, "LLID freed without dsq_flushed"
    dut._log.info("LLID held with dba_retired alone")

    await env.pulse({"dsq_flushed_valid": 1, "dsq_flushed_llid": victim})
    start_tq = val(dut.now_tq)
    while (await env.read_reg("STATUS")) & 0x3FF == 0:
        assert val(dut.now_tq) - start_tq <= quarantine + 100, "quarantine never ended"
    waited = val(dut.now_tq) - start_tq
    assert waited > quarantine, f"LLID back on the ring after {waited} TQ"
    dut._log.info("LLID back on the ring %d TQ after the second message", waited)
    mark = env.mark()
    llid, gen = await register_onu(env, 77, ack=False)
    assert llid == victim and gen == 2
    dut._log.info("LLID %d reused with generation %d", llid, gen)


@cocotb.test()
async def test_timeout_and_drift(dut):
    """MPCP timeout, a missing REGISTER_ACK, and drift with and without deregistration."""
    env = await setup(dut)
    await env.write_reg("TIMEOUT", 300)
    await env.write_reg("SCAN_INTERVAL", 4)
    silent, _ = await register_onu(env, 1)
    unacked, _ = await register_onu(env, 2, ack=False)
    mark = env.mark()
    await env.wait_for(lambda: env.counted("TIMEOUT", silent, mark)
                       and env.counted("TIMEOUT", unacked, mark), what="timeouts")
    assert len(env.of_kind("reg_msg", mark)) == 2
    dut._log.info("silent and unacknowledged links timed out")

    await env.write_reg("TIMEOUT", 100000)
    await env.write_reg("DRIFT_GUARD", 10)
    llid, _ = await register_onu(env, 3, rtt=500)
    mark = env.mark()
    await send_report(env, llid, [(1, {0: 10})], rtt=510)
    await env.clocks(20)
    assert env.of_kind("report", mark) and not env.counted("DRIFT", llid, mark)
    await env.write_reg("CTRL", 0x2)
    await send_report(env, llid, [(1, {0: 10})], rtt=511)
    await env.clocks(20)
    assert len(env.of_kind("report", mark)) == 2 and env.counted("DRIFT", llid, mark)
    assert env.irq_cycles(IRQ_DRIFT, mark) and not env.of_kind("reg_msg", mark)
    dut._log.info("drift counted without deregistration")
    await env.write_reg("CTRL", 0x3)
    await send_report(env, llid, [(1, {0: 10})], rtt=489)
    await env.wait_for(lambda: env.of_kind("reg_msg", mark), what="drift deregistration")
    assert env.of_kind("reg_msg", mark)[0][1]["registered"] == 0
    assert len(env.of_kind("report", mark)) == 2
    dut._log.info("drift deregistered the link")


RTT_LIMIT = 12500  # largest supported RTT in TQ (20 km)


def signed_rtt(arrival_tq, arrival_phase, timestamp, delay=0):
    """RTT in clocks less the receive delay, rounded to the nearest TQ, keeping the sign."""
    clocks = (5 * arrival_tq + arrival_phase - delay - 5 * timestamp) % (5 << 32)
    if clocks >= (5 << 31):
        clocks -= 5 << 32
    return (clocks + 2) // 5


async def link_entry(env, llid):
    data, err, _ = await env.cfg(llid, table=True, table_id=0)
    assert not err
    return {"last": data & 0xFFFFFFFF, "rtt": (data >> 32) & 0xFFFF, "state": (data >> 100) & 7}


@cocotb.test()
async def test_rtt_out_of_range(dut):
    """MPCPDUs that measure an RTT below 0 or above 20 km are dropped and counted as stale."""
    env = await setup(dut)
    await env.write_reg("SCAN_INTERVAL", 0xFFFF)

    # REGISTER_REQ at and beyond both ends of the range
    cases = [(RTT_LIMIT, 2), (RTT_LIMIT, 3), (RTT_LIMIT + 1, 0), (0, 0), (-1, 3), (-1, 2),
             (0x40000000, 0), (0xC0000000, 4)]
    for index, (delta, phase) in enumerate(cases):
        now = val(dut.now_tq)
        timestamp = (now - delta) & 0xFFFFFFFF
        rtt = signed_rtt(now, phase, timestamp)
        accept = 0 <= rtt <= RTT_LIMIT
        mark = env.mark()
        frame = mf.pad(mf.register_req(mf.mac_bytes(onu_mac(index)), timestamp))
        await env.send_frame(frame, mf.LLID_BCAST, arrival=now, phase=phase)
        await env.clocks(40)
        ltims = env.of_kind("ltim", mark)
        stale = env.counted("STALE", mf.LLID_BCAST, mark)
        dut._log.info(f"REGISTER_REQ {delta} TQ back at phase {phase}: RTT {rtt}, "
                      f"{len(ltims)} ltim, {len(stale)} stale")
        assert not env.counted("REG_DROP", None, mark)
        if accept:
            assert len(ltims) == 1 and ltims[0][1]["rtt"] == rtt and not stale, (ltims, stale)
            llid = ltims[0][1]["llid"]
            await env.write_reg("DEREG", llid)
            await env.pulse({"dba_retired_valid": 1, "dba_retired_llid": llid})
            await env.pulse({"dsq_flushed_valid": 1, "dsq_flushed_llid": llid})
        else:
            assert not ltims and len(stale) == 1, (ltims, stale)

    # REGISTER_ACK from an older time base leaves the link pending
    llid, _ = await register_onu(env, 20, rtt=300, ack=False)
    mark = env.mark()
    now = val(dut.now_tq)
    await env.send_frame(mf.pad(mf.register_ack(mf.mac_bytes(onu_mac(20)), now - 0x20000000,
                                                llid, SYNC_TIME)), llid, arrival=now)
    await env.clocks(40)
    assert len(env.counted("STALE", llid, mark)) == 1 and not env.counted("REG", llid, mark)
    assert (await link_entry(env, llid))["state"] == 1
    now = val(dut.now_tq)
    await env.send_frame(mf.pad(mf.register_ack(mf.mac_bytes(onu_mac(20)), now - 300,
                                                llid, SYNC_TIME)), llid, arrival=now)
    await env.wait_for(lambda: env.counted("REG", llid, mark), what="CNT_MPCP_REG")
    dut._log.info("out-of-range REGISTER_ACK dropped, the next one registered the link")

    # REPORTs out of range: no report, no drift, last not refreshed
    before = await link_entry(env, llid)
    for rtt in (RTT_LIMIT + 1, 0x40000000, -20):
        mark = env.mark()
        await send_report(env, llid, [(1, {0: 10})], rtt=rtt)
        await env.clocks(40)
        assert not env.of_kind("report", mark), f"REPORT {rtt} TQ back passed"
        assert len(env.counted("STALE", llid, mark)) == 1
        assert not env.counted("DRIFT", llid, mark) and not env.irq_cycles(IRQ_DRIFT, mark)
    after = await link_entry(env, llid)
    assert after == before, f"link entry changed: {before} -> {after}"
    mark = env.mark()
    await send_report(env, llid, [(1, {0: 10})], rtt=300)
    await env.wait_for(lambda: env.of_kind("report", mark), what="report")
    assert not env.counted("STALE", llid, mark)
    dut._log.info("out-of-range REPORTs dropped and counted, an in-range REPORT passed")


@cocotb.test()
async def test_lookup_and_tables(dut):
    """RS lookup at fixed latency, table access, unknown opcode and register errors."""
    env = await setup(dut)
    llid, _ = await register_onu(env, 4)
    for target, enabled in ((llid, 1), ((llid + 1) % LLIDS, 0), (mf.LLID_BCAST, 1), (200, 0)):
        mark = env.mark()
        dut.lookup_valid.value = 1
        dut.lookup_llid.value = target
        await RisingEdge(dut.clk)
        dut.lookup_valid.value = 0
        await env.clocks(8)
        rsp = env.of_kind("lookup", mark)
        req = env.of_kind("lookup_req", mark)
        assert len(rsp) == 1 and len(req) == 1 and rsp[0][0] - req[0][0] == 4, (req, rsp)
        assert rsp[0][1]["enabled"] == enabled, (target, rsp)
    dut._log.info("lookup answered exactly 4 cycles after each request")

    data, err, waited = await env.cfg(llid, table=True, table_id=0)
    assert not err and waited <= 16
    assert (data >> 48) & 0xFFFFFFFFFFFF == onu_mac(4) and (data >> 100) & 7 == 2
    entry = (0x7 << 96) | (0x123 << 32) | 0x55
    _, err, _ = await env.cfg(9, write=True, wdata=entry, table=True, table_id=0)
    data, err2, _ = await env.cfg(9, table=True, table_id=0)
    assert not err and not err2 and data == entry
    _, err, _ = await env.cfg(3, table=True, table_id=1)
    assert not err
    _, err, _ = await env.cfg(3, write=True, table=True, table_id=1)
    assert err
    _, err, _ = await env.cfg(0x3F)
    assert err
    _, err, _ = await env.cfg(0x01, write=True, wdata=5)
    assert err
    dut._log.info("table and register errors checked")

    mark = env.mark()
    now = val(dut.now_tq)
    await env.send_frame(mf.pad(mf.gate(mf.mac_bytes(1), 0, 10)), llid, arrival=now)
    await env.send_frame(mf.pad(mf.report(mf.mac_bytes(1), now, [(1, {0: 1})])), llid,
                         arrival=now, err=True)
    await env.clocks(10)
    assert env.counted("BAD_OPCODE", llid, mark) and not env.of_kind("report", mark)
    dut._log.info("GATE at the OLT counted as a bad opcode, errored REPORT ignored")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Core reset during a REPORT and a registration: every link is free again."""
    env = await setup(dut)
    llid, _ = await register_onu(env, 6)
    now = val(dut.now_tq)
    report = cocotb.start_soon(env.send_frame(
        mf.pad(mf.report(mf.mac_bytes(onu_mac(6)), now - 100, [(1, {0: 9})])), llid,
        arrival=now))
    await env.clocks(6)
    await env.reset()
    report.cancel()
    await RisingEdge(dut.clk)

    # First cycle after initialisation: a register access answers at once
    data, err, waited = await env.cfg(0x0E)
    assert not err and waited == 1 and data & 0x3FF == LLIDS, (data, err, waited)
    data, err, _ = await env.cfg(llid, table=True, table_id=0)
    assert not err and data == 0, f"link entry {data:#x} survived the reset"
    await env.write_reg("SA_HI", OLT_MAC >> 32)
    await env.write_reg("SA_LO", OLT_MAC & 0xFFFFFFFF)
    await env.write_reg("SYNC_TIME", SYNC_TIME)
    mark = env.mark()
    await send_report(env, llid, [(1, {0: 9})])
    await env.clocks(20)
    assert not env.of_kind("report", mark) and env.counted("STALE", llid, mark)
    dut._log.info("REPORT after the reset counted as stale")
    new_llid, gen = await register_onu(env, 7)
    assert new_llid == 0 and gen == 1, (new_llid, gen)
    dut._log.info("registration works again after the reset")

    # Check that neither reset release raised an interrupt of its own
    check_interrupts(env)


@cocotb.test()
async def test_table_read_from_reset(dut):
    """A link-table read held from the release of reset is answered once the table is written."""
    env = Env(dut, olt=True)
    cocotb.start_soon(Clock(dut.clk, 3.2, unit="ns").start())
    for name in ("core_ready", "cfg_valid", "cfg_is_table", "cfg_table_id", "cfg_index",
                 "cfg_write", "cfg_wdata", "rx_valid", "rx_data", "rx_keep", "rx_sof", "rx_eof",
                 "rx_err", "rx_llid", "rx_arrival", "rx_phase", "tx_ready", "lookup_valid",
                 "lookup_llid", "dba_retired_valid", "dba_retired_llid", "dsq_flushed_valid",
                 "dsq_flushed_llid", "usmon_dereg_valid", "usmon_dereg_llid", "gate_valid",
                 "gate_llid", "gate_start", "gate_length", "gate_deadline", "gate_discovery",
                 "gate_slot", "gate_rate", "ltim_ack", "crypt_any_enabled", "rx_rate",
                 "rx_delay_10g_tq", "rx_delay_10g_phase", "rx_delay_1g_tq", "rx_delay_1g_phase"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(20, unit="ns")
    await RisingEdge(dut.clk)

    # Release reset with the read already on the bus
    dut.rst_n.value = 1
    dut.cfg_is_table.value = 1
    dut.cfg_table_id.value = 0
    dut.cfg_index.value = 5
    dut.cfg_valid.value = 1
    cocotb.start_soon(env._monitor())
    cocotb.start_soon(env._ready_driver())

    # Wait for the ack, raising core_ready after init_done
    limit = LLIDS + 16
    answer = None
    init_cycle = None
    for waited in range(1, 4 * limit):
        await RisingEdge(dut.clk)
        if init_cycle is not None:
            dut.core_ready.value = 1
        await ReadOnly()
        if init_cycle is None and val(dut.init_done):
            init_cycle = waited
        if val(dut.cfg_ack):
            answer = (val(dut.cfg_rdata), val(dut.cfg_err), waited)
            break
    await RisingEdge(dut.clk)
    dut.cfg_valid.value = 0
    dut._log.info(f"init_done after {init_cycle} cycles, table read answered: {answer}")
    assert answer is not None, f"table read held from reset not answered in {4 * limit} cycles"
    data, err, waited = answer
    assert not err, "table read after reset flagged an error"
    assert data == 0, f"link entry 5 reads {data:#x} after reset, 0 expected"
    assert waited <= limit, f"table read answered after {waited} cycles, {limit} allowed"


# Dual-rate upstream

RESET_DELAY_1G = 653  # reset value of the 1 Gb/s receive delay in clocks
FIBER_20KM = TQ_CLOCKS * RTT_LIMIT


async def retire(env, llid):
    """Deregister a link and give both retirement messages, so its LLID can return."""
    await env.write_reg("DEREG", llid)
    await env.pulse({"dba_retired_valid": 1, "dba_retired_llid": llid})
    await env.pulse({"dsq_flushed_valid": 1, "dsq_flushed_llid": llid})


async def wait_free_llid(env):
    while (await env.read_reg("STATUS")) & 0x3FF == 0:
        await env.clocks(20)


async def issue_gate(env, llid=0, start=0, length=0, deadline=0, discovery=0, slot=0,
                     rate=RATE_10G):
    """Present one gate_req until it is taken."""
    dut = env.dut
    dut.gate_valid.value = 1
    dut.gate_llid.value = llid
    dut.gate_start.value = start
    dut.gate_length.value = length
    dut.gate_deadline.value = deadline
    dut.gate_discovery.value = discovery
    dut.gate_slot.value = slot
    dut.gate_rate.value = rate
    for _ in range(50):
        await ReadOnly()
        ready = val(dut.gate_ready)
        await RisingEdge(dut.clk)
        if ready:
            break
    else:
        raise AssertionError("gate_req never taken")
    dut.gate_valid.value = 0


def drops(env, since):
    """Every drop count of a REGISTER_REQ since a cycle, in order."""
    names = ("RATE_DROP", "STALE", "REG_DROP")
    return sorted((c, name) for name in names for c in env.counted(name, since=since))


@cocotb.test()
async def test_rtt_both_rates(dut):
    """RTT of both paths less their receive delay, at 0 and 20 km and at the range limits."""
    env = await setup(dut)
    await env.write_reg("QUARANTINE", 1)
    await env.write_reg("SCAN_INTERVAL", 4)

    # (path, 10 Gb/s D, 1 Gb/s D), the reset values first
    settings = [(RATE_10G, 0, RESET_DELAY_1G), (RATE_10G, 12, RESET_DELAY_1G),
                (RATE_1G, 0, RESET_DELAY_1G), (RATE_1G, 7, 651), (RATE_1G, 0, 1004)]

    # (fiber clocks, extra clocks) at 0 km and at 20 km, each side of both limits
    spots = [(0, -3), (0, -2), (0, 0), (0, 2), (FIBER_20KM, 0), (FIBER_20KM, 2),
             (FIBER_20KM, 3), (FIBER_20KM, 4)]
    borrows = 0
    index = 0
    for rate, delay_10g, delay_1g in settings:
        await env.set_rx_delays(delay_10g, delay_1g)
        delay = delay_1g if rate == RATE_1G else delay_10g
        for fiber, extra in spots:
            await wait_free_llid(env)
            timestamp = (val(dut.now_tq) - 13_000) & 0xFFFFFFFF
            arrival, phase = timed_arrival(timestamp, fiber + delay + extra)
            borrows += phase < delay % TQ_CLOCKS
            rtt = signed_rtt(arrival, phase, timestamp, delay)
            expected = mf.rtt_tq(arrival, phase, timestamp, delay)
            accept = 0 <= rtt <= RTT_LIMIT
            mark = env.mark()
            frame = mf.pad(mf.register_req(mf.mac_bytes(onu_mac(index)), timestamp,
                                           disc_info=REQ_DISC_INFO[rate]))
            await env.send_frame(frame, mf.LLID_BCAST, arrival=arrival, phase=phase, rate=rate)
            await env.clocks(30)
            ltims = env.of_kind("ltim", mark)
            dut._log.info(f"path {rate} D {delay} fiber {fiber} {extra:+d}: arrival "
                          f"{arrival}.{phase}, RTT {rtt}, ltim {[e for _, e in ltims]}")
            assert not env.counted("RATE_DROP", since=mark)
            if accept:
                assert len(ltims) == 1, ltims
                assert ltims[0][1]["rtt"] == expected == rtt, (ltims, expected)
                assert ltims[0][1]["rate"] == rate
                assert not env.counted("STALE", since=mark)
                llid = ltims[0][1]["llid"]
                await env.wait_for(lambda: env.of_kind("reg_msg", mark), what="reg_msg")
                assert env.of_kind("reg_msg", mark)[0][1]["rate"] == rate
                await retire(env, llid)
            else:
                assert not ltims and len(env.counted("STALE", mf.LLID_BCAST, mark)) == 1
            index += 1
    assert borrows >= 10, f"only {borrows} arrivals borrowed a TQ"
    dut._log.info("RTT checked at %d arrivals, %d of them with a phase borrow", index, borrows)


# Every row of the REGISTER_REQ outcome table: (path, discovery information, accepted)
RATE_CHECK_ROWS = [
    (RATE_10G, 0x0022, True),
    (RATE_10G, 0xFFEF, True),
    (RATE_10G, 0x0023, True),
    (RATE_1G, 0x0011, True),
    (RATE_1G, 0x0013, True),
    (RATE_10G, 0x0020, False),
    (RATE_10G, 0x0021, False),
    (RATE_10G, 0x0032, False),
    (RATE_10G, 0x0011, False),
    (RATE_1G, 0x0031, False),
    (RATE_1G, 0x0033, False),
    (RATE_1G, 0x0012, False),
    (RATE_1G, 0x0003, False),
    (RATE_1G, 0x0022, False),
]


@cocotb.test()
async def test_register_req_rate_check(dut):
    """Every outcome of the REGISTER_REQ rate check, with the rate kept in the link entry."""
    env = await setup(dut)
    await env.write_reg("QUARANTINE", 1)
    await env.write_reg("SCAN_INTERVAL", 4)
    await env.set_rx_delays(0, RESET_DELAY_1G)
    delays = {RATE_10G: 0, RATE_1G: RESET_DELAY_1G}
    for index, (rate, disc_info, accepted) in enumerate(RATE_CHECK_ROWS):
        while (await env.read_reg("STATUS")) & 0x3FF != LLIDS:
            await env.clocks(20)
        timestamp = (val(dut.now_tq) - 300) & 0xFFFFFFFF
        arrival, phase = timed_arrival(timestamp, 300 * TQ_CLOCKS + delays[rate])
        mark = env.mark()
        frame = mf.pad(mf.register_req(mf.mac_bytes(onu_mac(index)), timestamp,
                                       disc_info=disc_info))
        await env.send_frame(frame, mf.LLID_BCAST, arrival=arrival, phase=phase, rate=rate)
        await env.clocks(40)
        ltims = env.of_kind("ltim", mark)
        sent = mf.mac_bytes(onu_mac(index))
        registers = [f for c, f, _ in env.frames if c >= mark and f[:6] == sent]
        dut._log.info(f"path {rate} DISC_INFO {disc_info:#06x}: {len(ltims)} ltim, "
                      f"drops {drops(env, mark)}")
        if accepted:
            assert len(ltims) == 1 and ltims[0][1]["rtt"] == 300 and ltims[0][1]["rate"] == rate
            assert not drops(env, mark) and not env.irq_cycles(IRQ_REG_DROP, mark)
            assert len(registers) == 1 and registers[0][22] == 3, registers
            llid = ltims[0][1]["llid"]
            entry, err, _ = await env.cfg(llid, table=True, table_id=0)
            assert not err and (entry >> 105) & 1 == rate, f"link entry {entry:#x}"
            await retire(env, llid)
        else:
            assert not ltims, ltims
            assert [name for _, name in drops(env, mark)] == ["RATE_DROP"]
            assert env.counted("RATE_DROP", mf.LLID_BCAST, mark)
            assert len(env.irq_cycles(IRQ_REG_DROP, mark)) == 1
            assert not registers, "REGISTER sent for a rate drop"
            assert (await env.read_reg("STATUS")) & 0x3FF == LLIDS, "rate drop took an LLID"
    dut._log.info("%d rows of the REGISTER_REQ outcome table checked", len(RATE_CHECK_ROWS))


@cocotb.test()
async def test_rate_check_order(dut):
    """Rate check, then RTT range, then free LLID: a REGISTER_REQ is counted once, by the first."""
    env = await setup(dut)
    await env.set_rx_delays(0, RESET_DELAY_1G)
    delays = {RATE_10G: 0, RATE_1G: RESET_DELAY_1G}

    async def request(index, rate, disc_info, rtt):
        timestamp = (val(dut.now_tq) - 1000) & 0xFFFFFFFF
        arrival, phase = timed_arrival(timestamp, rtt * TQ_CLOCKS + delays[rate])
        mark = env.mark()
        frame = mf.pad(mf.register_req(mf.mac_bytes(onu_mac(index)), timestamp,
                                       disc_info=disc_info))
        await env.send_frame(frame, mf.LLID_BCAST, arrival=arrival, phase=phase, rate=rate)
        await env.clocks(40)
        counted = [name for _, name in drops(env, mark)]
        dut._log.info(f"path {rate} DISC_INFO {disc_info:#06x} RTT {rtt}: {counted}, "
                      f"{len(env.of_kind('ltim', mark))} ltim")
        return counted, env.of_kind("ltim", mark)

    # Rate check and RTT range both failing
    for rate, disc_info, rtt in ((RATE_10G, 0x0020, RTT_LIMIT + 1), (RATE_1G, 0x0022, -5),
                                 (RATE_10G, 0x0013, 40_000)):
        counted, ltims = await request(90, rate, disc_info, rtt)
        assert counted == ["RATE_DROP"] and not ltims

    # RTT range alone
    counted, ltims = await request(91, RATE_1G, 0x0011, RTT_LIMIT + 1)
    assert counted == ["STALE"] and not ltims

    # Empty ring: each REGISTER_REQ is counted by its first failing check
    for index in range(LLIDS):
        await register_onu(env, index, ack=False, rate=index % 2, delay=delays[index % 2])
    assert (await env.read_reg("STATUS")) & 0x3FF == 0
    for rate, disc_info, rtt, expected in ((RATE_10G, 0x0020, 100, "RATE_DROP"),
                                           (RATE_1G, 0x0031, -3, "RATE_DROP"),
                                           (RATE_10G, 0x0022, RTT_LIMIT + 5, "STALE"),
                                           (RATE_1G, 0x0011, 100, "REG_DROP"),
                                           (RATE_10G, 0x0022, 100, "REG_DROP")):
        mark = env.mark()
        counted, ltims = await request(92, rate, disc_info, rtt)
        assert counted == [expected] and not ltims, counted
        irq = len(env.irq_cycles(IRQ_REG_DROP, mark))
        assert irq == (0 if expected == "STALE" else 1), f"{irq} REG_DROP interrupts"
    dut._log.info("check order confirmed with and without a free LLID")


@cocotb.test()
async def test_discovery_gate_rates(dut):
    """Discovery GATEs carry the sync time and window bit of their rate, the rest as programmed."""
    env = await setup(dut)
    assert await env.read_reg("DISC_INFO") == 0x0003
    assert await env.read_reg("SYNC_TIME_1G") == 53
    sa = mf.mac_bytes(OLT_MAC)
    expected = []

    # Reset values: 0x0023 in a 10 Gb/s window, 0x0013 in a 1 Gb/s window
    await issue_gate(env, start=0x1000, length=600, deadline=0x50, discovery=1, slot=1,
                     rate=RATE_10G)
    expected.append(mf.gate(sa, 0x1000, 600, discovery=True, sync_time=SYNC_TIME,
                            disc_info=0x0023))
    await issue_gate(env, start=0x1300, length=1024, deadline=0x60, discovery=1, slot=2,
                     rate=RATE_1G)
    expected.append(mf.gate(sa, 0x1300, 1024, discovery=True, sync_time=53, disc_info=0x0013))

    # The registers are read as a frame leaves, so let these go first
    await env.wait_for(lambda: len(env.frames) == len(expected), what="GATEs")

    # Programmed values, with the window bits written set and written clear
    await env.write_reg("SYNC_TIME_1G", 77)
    assert await env.read_reg("SYNC_TIME_1G") == 77
    for programmed, info_10g, info_1g in ((0x5A35, 0x5A25, 0x5A15), (0xA5CE, 0xA5EE, 0xA5DE)):
        await env.write_reg("DISC_INFO", programmed)
        assert await env.read_reg("DISC_INFO") == programmed
        assert mf.window_disc_info(programmed, RATE_10G) == info_10g
        assert mf.window_disc_info(programmed, RATE_1G) == info_1g
        await issue_gate(env, start=7, length=8, deadline=9, discovery=1, slot=3, rate=RATE_1G)
        expected.append(mf.gate(sa, 7, 8, discovery=True, sync_time=77, disc_info=info_1g))
        await issue_gate(env, start=5, length=6, deadline=7, discovery=1, slot=4, rate=RATE_10G)
        expected.append(mf.gate(sa, 5, 6, discovery=True, sync_time=SYNC_TIME,
                                disc_info=info_10g))
        await env.wait_for(lambda: len(env.frames) == len(expected), what="GATEs")

    # A normal GATE does not change with the rate
    await issue_gate(env, llid=3, start=0x2000, length=90, deadline=0x70, slot=5, rate=RATE_1G)
    expected.append(mf.gate(sa, 0x2000, 90))
    await env.wait_for(lambda: len(env.frames) == len(expected), what="GATEs")
    await env.clocks(20)
    assert len(env.frames) == len(expected)
    for (_, frame, hdr), want in zip(env.frames, expected):
        assert frame == want, f"GATE {frame.hex()} != {want.hex()}"
        assert len(frame) == (31 if len(want) == 31 else 27)
    dut._log.info("%d GATEs of both rates match the reference layout", len(expected))


@cocotb.test()
async def test_register_sync_time_per_rate(dut):
    """REGISTER, ltim and reg_msg of a link carry its rate, and the sync time of that rate."""
    env = await setup(dut)
    await env.write_reg("SCAN_INTERVAL", 0xFFFF)
    await env.write_reg("SYNC_TIME_1G", 61)
    await env.set_rx_delays(0, RESET_DELAY_1G)
    sync = {RATE_10G: SYNC_TIME, RATE_1G: 61}
    links = {}
    for index, rate in ((1, RATE_1G), (2, RATE_10G), (3, RATE_1G)):
        mark = env.mark()
        frames = len(env.frames)
        llid, _ = await register_onu(env, index, rtt=250, rate=rate,
                                     delay=RESET_DELAY_1G if rate else 0)
        ltim = env.of_kind("ltim", mark)[0][1]
        reg = [e for _, e in env.of_kind("reg_msg", mark) if e["registered"]][0]
        assert ltim["llid"] == llid and ltim["rate"] == rate and ltim["rtt"] == 250, ltim
        assert reg["rate"] == rate, reg
        register = env.frames[frames][1]
        assert register == mf.register(mf.mac_bytes(onu_mac(index)), mf.mac_bytes(OLT_MAC), llid,
                                       3, sync[rate], 4, 8, 8), register.hex()
        entry, err, _ = await env.cfg(llid, table=True, table_id=0)
        assert not err and (entry >> 105) & 1 == rate and (entry >> 100) & 7 == 2
        links[llid] = (index, rate)
        dut._log.info("link %d at rate %d: REGISTER with sync time %d", llid, rate, sync[rate])

    # Deregistering REGISTERs carry the sync time of the link too
    for llid, (index, rate) in links.items():
        frames = len(env.frames)
        await env.write_reg("DEREG", llid)
        await env.wait_for(lambda: len(env.frames) > frames, what="deregistering REGISTER")
        register = env.frames[frames][1]
        assert register == mf.register(mf.mac_bytes(onu_mac(index)), mf.mac_bytes(OLT_MAC), llid,
                                       2, sync[rate], 0, 0, 0), register.hex()
    dut._log.info("deregistering REGISTERs carry the sync time of each link's rate")


@cocotb.test()
async def test_stale_report_after_dereg_1g(dut):
    """A REPORT from a 1 Gb/s link issued one cycle after its deregistration is stale."""
    env = await setup(dut)
    await env.write_reg("SCAN_INTERVAL", 0xFFFF)
    await env.set_rx_delays(0, RESET_DELAY_1G)
    issues = []
    cocotb.start_soon(watch_issues(env, issues))
    distances = set()
    for offset in range(-4, 3):
        passed, stale, distance = await stale_case(env, offset, issues, rate=RATE_1G,
                                                   delay=RESET_DELAY_1G)
        distances.add(distance)
        dut._log.info("1 Gb/s REPORT issued %+d cycles from the deregistration: passed %s "
                      "stale %s", distance, passed, stale)
        if distance > 0:
            assert not passed and stale, f"REPORT {distance} cycles after passed"
        else:
            assert passed and not stale, f"REPORT {-distance} cycles ahead was dropped"
    assert 1 in distances and -1 in distances, distances


@cocotb.test()
async def test_drift_1g(dut):
    """A 1 Gb/s link drifts against DRIFT_GUARD in fiber time, as a 10 Gb/s one does."""
    env = await setup(dut)
    await env.write_reg("SCAN_INTERVAL", 0xFFFF)
    await env.write_reg("DRIFT_GUARD", 10)
    await env.set_rx_delays(4, RESET_DELAY_1G)
    llid, _ = await register_onu(env, 5, rtt=500, rate=RATE_1G, delay=RESET_DELAY_1G)
    mark = env.mark()
    await send_report(env, llid, [(1, {0: 10})], rtt=510, rate=RATE_1G, delay=RESET_DELAY_1G)
    await send_report(env, llid, [(1, {0: 10})], rtt=490, rate=RATE_1G, delay=RESET_DELAY_1G)
    await env.clocks(20)
    assert len(env.of_kind("report", mark)) == 2 and not env.counted("DRIFT", llid, mark)
    dut._log.info("1 Gb/s REPORTs 10 TQ either side of the stored RTT are no drift")

    await env.write_reg("CTRL", 0x2)
    await send_report(env, llid, [(1, {0: 10})], rtt=511, rate=RATE_1G, delay=RESET_DELAY_1G)
    await env.clocks(20)
    assert len(env.of_kind("report", mark)) == 3 and len(env.counted("DRIFT", llid, mark)) == 1
    assert env.irq_cycles(IRQ_DRIFT, mark) and not env.of_kind("reg_msg", mark)
    entry, _, _ = await env.cfg(llid, table=True, table_id=0)
    assert (entry >> 32) & 0xFFFF == 500, "stored RTT changed on drift"
    dut._log.info("1 Gb/s drift counted without deregistration")

    await env.write_reg("CTRL", 0x3)
    await send_report(env, llid, [(1, {0: 10})], rtt=489, rate=RATE_1G, delay=RESET_DELAY_1G)
    await env.wait_for(lambda: env.of_kind("reg_msg", mark), what="drift deregistration")
    assert env.of_kind("reg_msg", mark)[0][1]["registered"] == 0
    assert len(env.of_kind("report", mark)) == 3 and len(env.counted("DRIFT", llid, mark)) == 2
    dut._log.info("1 Gb/s drift deregistered the link")


async def answer_retirements(env, answered):
    """Answer each deregistration as gep_dba and gep_dsq would, at most one every three cycles."""
    dut = env.dut
    seen = 0
    while True:
        deregs = [e["llid"] for _, e in env.of_kind("reg_msg") if not e["registered"]]
        if seen == len(deregs):
            await env.clocks(1)
            continue
        llid = deregs[seen]
        seen += 1
        dut.dba_retired_valid.value = 1
        dut.dba_retired_llid.value = llid
        dut.dsq_flushed_valid.value = 1
        dut.dsq_flushed_llid.value = llid
        await env.clocks(1)
        dut.dba_retired_valid.value = 0
        dut.dsq_flushed_valid.value = 0
        answered.append(llid)
        await env.clocks(2)


async def send_usmon_deregs(env, llids, spacing, refused):
    """Present usmon_dereg for each LLID in a cycle after usmon_dereg_ready was seen high."""
    dut = env.dut
    for llid in llids:
        while True:
            await ReadOnly()
            ready = val(dut.usmon_dereg_ready)
            await RisingEdge(dut.clk)
            if ready:
                break
            if llid not in refused:
                refused.append(llid)
        dut.usmon_dereg_valid.value = 1
        dut.usmon_dereg_llid.value = llid
        await RisingEdge(dut.clk)
        dut.usmon_dereg_valid.value = 0
        await env.clocks(spacing)


@cocotb.test()
async def test_dereg_burst(dut):
    """DEREG writes and usmon_dereg for 40 links while the REGISTERs are held back.

    Every DEREG write either deregisters its link or is refused with an error and
    retried, usmon_dereg waits for its ready, and every link retires exactly once.
    """
    env = await setup(dut, watchdog=100_000)
    await env.write_reg("SCAN_INTERVAL", 0xFFFF)
    links = []
    for index in range(40):
        llid, _ = await register_onu(env, index)
        links.append(llid)
    dut._log.info("%d links registered", len(links))
    answered = []
    cocotb.start_soon(answer_retirements(env, answered))

    # Hold the line and write DEREG for 26 links about 20 clocks apart
    env.tx_ready_prob = 0.0
    mark = env.mark()
    by_write = links[:26]
    by_usmon = links[26:]
    refused = []
    for llid in by_write:
        start = env.cycle
        _, err, _ = await env.cfg(REG["DEREG"], write=True, wdata=llid)
        if err:
            refused.append(llid)
        await env.clocks(max(0, 20 - (env.cycle - start)))
    dut._log.info("DEREG written for %d links with the line held, %d refused: %s",
                  len(by_write), len(refused), refused)
    assert refused, "every DEREG accepted although the message queue cannot take them all"

    # Deregister the others through usmon_dereg, still held
    usmon_waited = []
    usmon_task = cocotb.start_soon(send_usmon_deregs(env, by_usmon, 18, usmon_waited))
    await env.clocks(1600)
    assert usmon_waited, "usmon_dereg_ready never fell while the message queue was full"
    dut._log.info("usmon_dereg held back for LLID %d with the line held", usmon_waited[0])

    # Release the line and retry the refused writes
    env.tx_ready_prob = 1.0
    attempts = 0
    while refused:
        attempts += 1
        assert attempts < 200, f"DEREG still refused for {refused}"
        llid = refused[0]
        _, err, _ = await env.cfg(REG["DEREG"], write=True, wdata=llid)
        if not err:
            refused.pop(0)
        await env.clocks(20)
    await usmon_task
    dut._log.info("refused writes retried, %d attempts; usmon_dereg waited for %d links",
                  attempts, len(usmon_waited))

    # Every link deregistered once and retired
    def deregistered():
        return [e["llid"] for _, e in env.of_kind("reg_msg", mark) if not e["registered"]]
    await env.wait_for(lambda: len(deregistered()) >= len(links) and len(answered) >= len(links),
                       limit=5000, what="deregistration of every link")
    await env.clocks(50)
    assert sorted(deregistered()) == sorted(links), f"deregistered {sorted(deregistered())}"
    for llid in links:
        assert len(env.counted("DEREG", llid, mark)) == 1, f"LLID {llid} counted DEREG " \
            f"{len(env.counted('DEREG', llid, mark))} times"
        frames = [f for c, f, _ in env.frames if c >= mark and f[12:16] == bytes(
            [0x88, 0x08, 0x00, mf.OP_REGISTER]) and int.from_bytes(f[20:22], "big") == llid]
        assert len(frames) == 1 and frames[0][22] == 2, f"deregistering REGISTERs of {llid}"
        entry = await link_entry(env, llid)
        assert entry["state"] == 4, f"LLID {llid} in state {entry['state']}, expected quarantine"
    check_interrupts(env)
    dut._log.info("all %d links deregistered once, sent their REGISTER and reached quarantine",
                  len(links))


@cocotb.test()
async def test_register_ack_registered_link(dut):
    """A REGISTER_ACK to a registered link refreshes last only, whatever port it echoes."""
    env = await setup(dut)
    await env.write_reg("SCAN_INTERVAL", 0xFFFF)
    rtt = 100
    links = []
    for index in range(3):
        llid, _ = await register_onu(env, index, rtt=rtt)
        links.append(llid)
    victim, other = links[1], links[2]
    before = await link_entry(env, victim)
    await env.clocks(200)

    # Echo another port, then send a NACK, both in step with the RTT
    mark = env.mark()
    for port, flags in ((other, 1), (victim, 0)):
        now = val(dut.now_tq)
        arrival, phase = timed_arrival(now - rtt, TQ_CLOCKS * rtt)
        frame = mf.pad(mf.register_ack(mf.mac_bytes(onu_mac(1)), now - rtt, port, SYNC_TIME,
                                       flags=flags))
        sent = val(dut.now_tq)
        await env.send_frame(frame, victim, arrival=arrival, phase=phase)
        await env.clocks(400)
        entry = await link_entry(env, victim)
        assert entry["state"] == 2, f"state {entry['state']} after a REGISTER_ACK with port " \
            f"{port} and flags {flags}, expected registered"
        assert sent <= entry["last"] <= sent + 20 and entry["last"] > before["last"], \
            f"last {entry['last']} not refreshed near {sent}"
        dut._log.info("REGISTER_ACK with port %d, flags %d: still registered, last %d",
                      port, flags, entry["last"])
    assert not env.counted("DEREG", since=mark), "registered link deregistered"
    assert not [e for _, e in env.of_kind("reg_msg", mark) if not e["registered"]]
    assert len(env.counted("RX", victim, mark)) == 2
    assert not env.irq_cycles(IRQ_DEREGISTERED, mark)

    # A pending link is still deregistered by a wrong port or a NACK
    for index, (port_of, flags) in enumerate(((lambda llid: other, 1), (lambda llid: llid, 0))):
        llid, _ = await register_onu(env, 10 + index, rtt=rtt, ack=False)
        mark = env.mark()
        now = val(dut.now_tq)
        arrival, phase = timed_arrival(now - rtt, TQ_CLOCKS * rtt)
        frame = mf.pad(mf.register_ack(mf.mac_bytes(onu_mac(10 + index)), now - rtt,
                                       port_of(llid), SYNC_TIME, flags=flags))
        await env.send_frame(frame, llid, arrival=arrival, phase=phase)
        await env.wait_for(lambda: env.counted("DEREG", llid, mark), limit=2000,
                           what="deregistration of the pending link")
        entry = await link_entry(env, llid)
        assert entry["state"] == 3 and not env.counted("REG", llid, mark), entry
        dut._log.info("pending link %d deregistered by port %d, flags %d",
                      llid, port_of(llid), flags)
    check_interrupts(env)
