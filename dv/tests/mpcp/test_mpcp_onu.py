"""Directed tests of gep_mpcp in ONU mode."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import mpcp_frames as mf
from mpcp_env import CNT, Env, IRQ_DEREGISTERED, IRQ_REGISTERED, REG, val

ONU_MAC = 0x020000000042
OLT_MAC = 0x0A0B0C0D0E0F
REQ_LEN = 8


async def setup(dut):
    env = Env(dut, olt=False)
    await env.start()
    await env.write_reg("SA_HI", ONU_MAC >> 32)
    await env.write_reg("SA_LO", ONU_MAC & 0xFFFFFFFF)
    await env.write_reg("LASER", (5 << 8) | 9)
    return env


async def grant_exec(env, length, discovery=False, force=False):
    dut = env.dut
    dut.exec_valid.value = 1
    dut.exec_length.value = length
    dut.exec_discovery.value = 1 if discovery else 0
    dut.exec_force_report.value = 1 if force else 0
    await RisingEdge(dut.clk)
    dut.exec_valid.value = 0
    await ReadOnly()
    cycle = env.cycle
    await RisingEdge(dut.clk)
    return cycle


async def deliver(env, frame, llid):
    now = val(env.dut.now_tq)
    await env.send_frame(mf.pad(frame), llid, arrival=now, phase=2)


async def discover_and_register(env, port=5, sync=40):
    """Discovery GATE, REGISTER_REQ inside the window, REGISTER ack."""
    dut = env.dut
    olt = mf.mac_bytes(OLT_MAC)
    mark = env.mark()
    await deliver(env, mf.gate(olt, 0x1000, 200, discovery=True, sync_time=sync,
                               disc_info=0x20), mf.LLID_BCAST)
    await env.wait_for(lambda: env.of_kind("grant", mark), what="discovery grant")
    grant = env.of_kind("grant", mark)[0][1]
    assert grant == {"start": 0x1000, "length": 200, "discovery": 1, "force": 0}, grant
    frames_before = len(env.frames)
    exec_cycle = await grant_exec(env, 200, discovery=True)
    await env.wait_for(lambda: len(env.frames) > frames_before, limit=2000, what="REGISTER_REQ")
    sof_cycle, frame, hdr = env.frames[-1]
    expected = mf.register_req(mf.mac_bytes(ONU_MAC), 0, pending=4, disc_info=0x22,
                               laser_on=9, laser_off=5)
    assert frame == expected, f"REGISTER_REQ {frame.hex()} != {expected.hex()}"
    assert hdr["llid"] == mf.LLID_BCAST and hdr["mpcpdu"] == 1
    offset = sof_cycle - exec_cycle
    assert offset <= 5 * (200 - REQ_LEN) + 12, f"REGISTER_REQ {offset} cycles into the window"
    dut._log.info("REGISTER_REQ %d cycles after the discovery grant started", offset)

    # A REGISTER to another ONU changes nothing
    await deliver(env, mf.register(mf.mac_bytes(0x020000000099), olt, 9, 3, sync, 4, 9, 5),
                  mf.LLID_BCAST)
    await env.clocks(5)
    assert not val(dut.onu_registered)
    mark = env.mark()
    await deliver(env, mf.register(mf.mac_bytes(ONU_MAC), olt, port, 3, sync, 4, 9, 5),
                  mf.LLID_BCAST)
    await env.wait_for(lambda: val(dut.onu_registered), limit=10, what="registration")
    assert val(dut.onu_llid) == port
    assert env.irq_cycles(IRQ_REGISTERED, mark)
    dut._log.info("registered with LLID %d", port)


def pack_qlen(qlen):
    """Flatten REPORT values as onu_report.qlen holds them, set-major."""
    flat = 0
    for set_index in range(4):
        for queue in range(8):
            flat |= qlen[set_index][queue] << (16 * (8 * set_index + queue))
    return flat


@cocotb.test()
async def test_onu_registration_and_ack(dut):
    """Discovery, REGISTER_REQ, REGISTER, then REGISTER_ACK and REPORT at the first grant."""
    env = await setup(dut)
    rng = random.Random(7)
    assert val(dut.onu_llid) == mf.LLID_BCAST and not val(dut.onu_registered)
    await discover_and_register(env, port=5, sync=40)

    # Unicast GATE with two grants gives two onu_grant messages
    olt = mf.mac_bytes(OLT_MAC)
    mark = env.mark()
    grants = [(0x2000, 100, True), (0x3000, 50, False)]
    await deliver(env, mf.unicast_gate(olt, grants), 5)
    await env.clocks(8)
    seen = [e for _, e in env.of_kind("grant", mark)]
    assert seen == [{"start": s, "length": l, "discovery": 0, "force": int(f)}
                    for s, l, f in grants], seen
    dut._log.info("two grants from one GATE")

    # First grant: REGISTER_ACK, then REPORT within 16 cycles
    # Every set lists all eight queues whatever the busy bits say
    qlen = [[rng.randrange(0, 65536) for _ in range(8)] for _ in range(4)]
    dut.report_qlen.value = pack_qlen(qlen)
    dut.report_busy.value = 0b10100110
    frames_before = len(env.frames)
    exec_cycle = await grant_exec(env, 100, force=True)
    await env.wait_for(lambda: len(env.frames) >= frames_before + 2, what="ACK and REPORT")
    (_, ack, ack_hdr), (report_cycle, report, report_hdr) = env.frames[frames_before:]
    assert ack == mf.register_ack(mf.mac_bytes(ONU_MAC), 0, 5, 40), ack.hex()
    sets = [(0xFF, {q: qlen[s][q] for q in range(8)}) for s in range(4)]
    assert report == mf.report(mf.mac_bytes(ONU_MAC), 0, sets), report.hex()
    assert len(report) == 89, f"REPORT of {len(report)} bytes"
    assert ack_hdr["llid"] == 5 and report_hdr["llid"] == 5
    assert report_cycle - exec_cycle <= 16, f"REPORT {report_cycle - exec_cycle} cycles late"
    dut._log.info("REGISTER_ACK and REPORT sent, REPORT %d cycles after grant_exec",
                  report_cycle - exec_cycle)

    # Every later grant gives a REPORT only, empty queues listed as zero
    qlen = [[rng.choice([0, rng.randrange(1, 65536)]) for _ in range(8)] for _ in range(4)]
    qlen[0] = [0] * 8
    dut.report_qlen.value = pack_qlen(qlen)
    dut.report_busy.value = 0xFF
    frames_before = len(env.frames)
    exec_cycle = await grant_exec(env, 100)
    await env.wait_for(lambda: len(env.frames) > frames_before, what="REPORT")
    report_cycle, report, _ = env.frames[-1]
    sets = [(0xFF, {q: qlen[s][q] for q in range(8)}) for s in range(4)]
    assert report == mf.report(mf.mac_bytes(ONU_MAC), 0, sets), report.hex()
    totals = [min(sum(values), 0xFFFF) for values in qlen]
    assert mf.report_totals(sets) == totals, "queue-set totals differ from the sums"
    assert report_cycle - exec_cycle <= 16
    assert len(env.frames) == frames_before + 1
    dut._log.info("REPORT with empty queues listed, totals %s", totals)


@cocotb.test()
async def test_onu_timestamps(dut):
    """Every MPCPDU gives a ts_evt, and time_set loads local time."""
    env = await setup(dut)
    mark = env.mark()
    olt = mf.mac_bytes(OLT_MAC)
    for index, (llid, frame) in enumerate([
            (mf.LLID_BCAST, mf.gate(olt, 1, 2, discovery=True, timestamp=0xFFFFFFF0)),
            (3, mf.unicast_gate(olt, [(1, 2, False)], timestamp=0x1234)),
            (mf.LLID_BCAST, mf.register(mf.mac_bytes(1), olt, 1, 3, 0, 0, 0, 0, timestamp=7))]):
        await env.send_frame(mf.pad(frame), llid, arrival=1000 + index, phase=index)
    await env.clocks(4)
    seen = [e for _, e in env.of_kind("ts", mark)]
    assert seen == [{"timestamp": 0xFFFFFFF0, "arrival": 1000, "phase": 0},
                    {"timestamp": 0x1234, "arrival": 1001, "phase": 1},
                    {"timestamp": 7, "arrival": 1002, "phase": 2}], seen
    dut.time_set_valid.value = 1
    dut.time_set_tq.value = 0xFFFFFFFF
    dut.time_set_phase.value = 0
    await RisingEdge(dut.clk)
    dut.time_set_valid.value = 0
    await ReadOnly()
    assert (val(dut.now_tq), val(dut.now_phase)) == (0xFFFFFFFF, 0)
    for _ in range(5):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert (val(dut.now_tq), val(dut.now_phase)) == (0, 0)
    dut._log.info("ts_evt for three MPCPDUs and a time load across the wrap")


@cocotb.test()
async def test_onu_deregistration_case3(dut):
    """Review case 3: deregistering REGISTER, stale port ignored, unicast-only timeout restart."""
    env = await setup(dut)
    olt = mf.mac_bytes(OLT_MAC)
    await discover_and_register(env, port=5)

    # A second REGISTER, answering a repeated REGISTER_REQ, is ignored
    await deliver(env, mf.register(mf.mac_bytes(ONU_MAC), olt, 11, 3, 0, 4, 0, 0),
                  mf.LLID_BCAST)
    await env.clocks(4)
    assert val(dut.onu_registered) and val(dut.onu_llid) == 5, "second REGISTER taken"

    # A deregistration of an earlier LLID of this ONU is ignored
    await deliver(env, mf.register(mf.mac_bytes(ONU_MAC), olt, 6, 2, 0, 0, 0, 0), mf.LLID_BCAST)
    await env.clocks(4)
    assert val(dut.onu_registered), "deregistered by a REGISTER for another port"
    mark = env.mark()
    await deliver(env, mf.register(mf.mac_bytes(ONU_MAC), olt, 5, 2, 0, 0, 0, 0), mf.LLID_BCAST)
    await env.wait_for(lambda: not val(dut.onu_registered), limit=10, what="deregistration")
    assert val(dut.onu_llid) == mf.LLID_BCAST
    assert env.irq_cycles(IRQ_DEREGISTERED, mark)
    dut._log.info("deregistering REGISTER honoured for the own port only")

    # Broadcast MPCPDUs do not restart the timeout, unicast ones do
    await env.write_reg("TIMEOUT", 40)
    await discover_and_register(env, port=7)
    for _ in range(6):
        await env.clocks(60)
        await deliver(env, mf.unicast_gate(olt, [(1, 2, False)]), 7)
    assert val(dut.onu_registered), "timed out with unicast GATEs arriving"
    mark = env.mark()
    start_tq = val(dut.now_tq)
    while val(dut.onu_registered):
        await deliver(env, mf.gate(olt, 1, 2, discovery=True), mf.LLID_BCAST)
        await env.clocks(20)
        assert val(dut.now_tq) - start_tq < 80, "broadcast GATEs kept the link alive"
    assert env.counted("TIMEOUT", since=mark)
    dut._log.info("timeout after %d TQ of broadcast-only traffic", val(dut.now_tq) - start_tq)

    # onu_dereg from gep_ogate deregisters at once
    await env.write_reg("TIMEOUT", 100000)
    await discover_and_register(env, port=9)
    dut.onu_dereg.value = 1
    await RisingEdge(dut.clk)
    dut.onu_dereg.value = 0
    await env.clocks(2)
    assert not val(dut.onu_registered)
    dut._log.info("onu_dereg deregistered the link")


@cocotb.test()
async def test_onu_short_window_and_nack(dut):
    """A window shorter than REQ_LEN is skipped, and a NACK returns the ONU to discovery."""
    env = await setup(dut)
    await grant_exec(env, REQ_LEN - 1, discovery=True)
    await env.clocks(5 * REQ_LEN + 20)
    assert not env.frames, "REGISTER_REQ sent into a window that is too short"
    await grant_exec(env, REQ_LEN, discovery=True)
    await env.wait_for(lambda: env.frames, limit=100, what="REGISTER_REQ")
    olt = mf.mac_bytes(OLT_MAC)
    await deliver(env, mf.register(mf.mac_bytes(ONU_MAC), olt, 5, 4, 0, 0, 0, 0), mf.LLID_BCAST)
    await env.clocks(4)
    data = await env.read_reg("STATUS")
    assert data & 0x7 == 0 and not val(dut.onu_registered)
    dut._log.info("short window skipped, NACK handled")


@cocotb.test()
async def test_onu_discovery_rates(dut):
    """Only a discovery GATE that opens a 10 Gb/s window gives a grant or a count."""
    env = await setup(dut)
    olt = mf.mac_bytes(OLT_MAC)

    # 1 Gb/s window, and discovery information with neither window bit
    for disc_info in (0x0013, 0x0003, 0xFFDF):
        mark = env.mark()
        await deliver(env, mf.gate(olt, 0x1000, 200, discovery=True, sync_time=53,
                                   disc_info=disc_info), mf.LLID_BCAST)
        await env.clocks(20)
        assert not env.of_kind("grant", mark), f"grant from DISC_INFO {disc_info:#06x}"
        assert not [c for c, _, _ in env.counts if c >= mark], env.counts
        assert len(env.of_kind("ts", mark)) == 1
        dut._log.info("discovery GATE with DISC_INFO %#06x ignored", disc_info)

    # 10 Gb/s window, also from an OLT that names both windows
    for disc_info in (0x0023, 0x0033):
        mark = env.mark()
        await deliver(env, mf.gate(olt, 0x2000, 300, discovery=True, sync_time=32,
                                   disc_info=disc_info), mf.LLID_BCAST)
        await env.clocks(20)
        grants = [e for _, e in env.of_kind("grant", mark)]
        assert grants == [{"start": 0x2000, "length": 300, "discovery": 1, "force": 0}], grants
        assert [ident for c, ident, _ in env.counts if c >= mark] == [CNT["RX"]]
        dut._log.info("discovery GATE with DISC_INFO %#06x answered", disc_info)

    # The REGISTER_REQ carries 0x0022
    frames_before = len(env.frames)
    await grant_exec(env, 300, discovery=True)
    await env.wait_for(lambda: len(env.frames) > frames_before, limit=2000, what="REGISTER_REQ")
    frame = env.frames[-1][1]
    assert frame == mf.register_req(mf.mac_bytes(ONU_MAC), 0, pending=4, disc_info=0x0022,
                                    laser_on=9, laser_off=5), frame.hex()

    # Registered: 1 Gb/s discovery GATEs do not restart the timeout
    olt_sync = 40
    await deliver(env, mf.register(mf.mac_bytes(ONU_MAC), olt, 6, 3, olt_sync, 4, 9, 5),
                  mf.LLID_BCAST)
    await env.wait_for(lambda: val(dut.onu_registered), limit=10, what="registration")
    await env.write_reg("TIMEOUT", 40)
    mark = env.mark()
    start_tq = val(dut.now_tq)
    while val(dut.onu_registered):
        await deliver(env, mf.gate(olt, 1, 2, discovery=True, disc_info=0x0013), mf.LLID_BCAST)
        await env.clocks(20)
        assert val(dut.now_tq) - start_tq < 80, "1 Gb/s discovery GATEs kept the link alive"
    assert env.counted("TIMEOUT", since=mark) and not env.of_kind("grant", mark)
    dut._log.info("timeout after %d TQ of 1 Gb/s discovery GATEs", val(dut.now_tq) - start_tq)


@cocotb.test()
async def test_onu_disc_info_read_only(dut):
    """DISC_INFO reads 0x0022 and refuses writes, and SYNC_TIME_1G is unknown in the ONU."""
    env = await setup(dut)
    data, err, _ = await env.cfg(REG["DISC_INFO"])
    assert not err and data == 0x0022, (data, err)
    _, err, _ = await env.cfg(REG["DISC_INFO"], write=True, wdata=0x0013)
    assert err, "DISC_INFO write accepted"
    data, err, _ = await env.cfg(REG["DISC_INFO"])
    assert not err and data == 0x0022, f"DISC_INFO {data:#x} after a refused write"
    for write in (False, True):
        _, err, _ = await env.cfg(REG["SYNC_TIME_1G"], write=write, wdata=53)
        assert err, f"SYNC_TIME_1G {'write' if write else 'read'} answered without error"
    dut._log.info("DISC_INFO read only at 0x0022, SYNC_TIME_1G unknown")


@cocotb.test()
async def test_onu_unknown_read_no_data(dut):
    """A read of SYNC_TIME_1G, unknown in the ONU, ends with an error and no data."""
    env = await setup(dut)
    data, err, _ = await env.cfg(REG["SYNC_TIME_1G"])
    dut._log.info("SYNC_TIME_1G read: err %d, data %#x", err, data)
    assert err and data == 0, f"read of an unknown address answered err {err}, data {data:#x}"
    data, err, _ = await env.cfg(0x1F)
    assert err and data == 0, f"read of word 0x1F answered err {err}, data {data:#x}"
    dut._log.info("unknown addresses answered with an error and zero data")
