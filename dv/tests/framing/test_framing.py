"""Directed tests of gep_mac and gep_rs, expected values computed independently."""

import shutil
import struct
import subprocess
import tempfile
from pathlib import Path

import cocotb
from cocotb.triggers import with_timeout

from framing_env import (
    CNT_MAC_RX_DATA, CNT_MAC_RX_FCS_ERR, CNT_MAC_RX_OVERSIZE, CNT_MAC_RX_RUNT,
    CNT_MAC_TX_DATA, CNT_MAC_TX_UNDERRUN, CNT_RS_CRC8_DISCARD, CNT_RS_LLID_DISCARD,
    CNT_RS_SLD_DISCARD, ERROR, IDLE, LLID_BCAST, MAC_IPG_DEN, MAC_IPG_NUM, MAC_MAX_FRAME,
    MAC_TX_TIMING, RS_BURST_GAP, RS_RX_LATENCY, START, TERM, UNIT_MAC, UNIT_RS, FramingEnv,
    crc8, epon_preamble, fcs, llid_bytes, make_frame, rx_burst,
)

TIMEOUT_US = 400
RS_LATENCY = 9
CASES = Path(__file__).resolve().parents[1] / "cases" / "sld_patterns.txt"


def olt_only(dut):
    return int(dut.VARIANT.value) == 0


def expected_tx_octets(frame, llid, mode):
    """The frame as it must appear at the XGMII transmit pins."""
    padded = list(frame) + [0] * max(0, 60 - len(frame))
    octets = [(START, 1)] + [(b, 0) for b in epon_preamble(mode, llid)[1:]]
    octets += [(b, 0) for b in padded + list(fcs(padded))]
    octets.append((TERM, 1))
    while len(octets) % 4:
        octets.append((IDLE, 1))
    return octets


def check_tx_frames(env, sent, olt=True):
    wire = env.tx_wire_frames()
    assert len(wire) == len(sent), f"{len(wire)} frames on the wire, {len(sent)} sent"
    sofs = [cyc for cyc, beat in env.handshakes if beat["sof"]]
    for index, ((frame, llid), got) in enumerate(zip(sent, wire)):
        mode = int(olt and llid == LLID_BCAST)
        want = expected_tx_octets(frame, llid, mode)
        if got["octets"] != want:
            at = next((i for i, (a, b) in enumerate(zip(got["octets"], want)) if a != b),
                      min(len(want), len(got["octets"])))
            raise AssertionError(
                f"frame {index} ({len(frame)} bytes, LLID {llid:#x}) differs from byte {at}: "
                f"got {got['octets'][at:at + 8]}, want {want[at:at + 8]}")
        assert got["start"] == sofs[index] + 2, (
            f"frame {index}: Start at cycle {got['start']}, sof handshake at {sofs[index]}")


@cocotb.test()
async def test_registers(dut):
    """Register resets, read-back, read-only and error answers."""
    env = FramingEnv(dut)
    await env.start()
    checks = [
        (UNIT_RS, RS_BURST_GAP, 128), (UNIT_RS, RS_RX_LATENCY, RS_LATENCY),
        (UNIT_MAC, MAC_MAX_FRAME, 2000), (UNIT_MAC, MAC_IPG_NUM, 0), (UNIT_MAC, MAC_IPG_DEN, 1),
    ]
    for unit, offset, reset in checks:
        value, err = await env.cfg(unit, offset)
        dut._log.info(f"unit {unit} offset {offset:#05x} reads {value}")
        assert (value, err) == (reset, 0), f"unit {unit} offset {offset:#x}: {value}, err {err}"
    for unit, offset in ((UNIT_RS, RS_BURST_GAP), (UNIT_MAC, MAC_MAX_FRAME),
                         (UNIT_MAC, MAC_IPG_NUM), (UNIT_MAC, MAC_IPG_DEN)):
        await env.cfg(unit, offset, write=True, wdata=0x1234)
        value, err = await env.cfg(unit, offset)
        assert (value, err) == (0x1234, 0), f"unit {unit} offset {offset:#x} read back {value:#x}"
    unknown = [(UNIT_RS, 0x010), (UNIT_MAC, 0x010)]
    if olt_only(dut):
        # GMII side held in reset by the environment
        checks = [(UNIT_RS, 0x008, 32), (UNIT_RS, 0x00C, 0b10)]
        for unit, offset, reset in checks:
            value, err = await env.cfg(unit, offset)
            assert (value, err) == (reset, 0), f"unit {unit} offset {offset:#x}: {value}, err {err}"
        await env.cfg(UNIT_RS, 0x008, write=True, wdata=0x4321)
        await env.cfg(UNIT_RS, 0x00C, write=True, wdata=0x1)
        assert await env.cfg(UNIT_RS, 0x008) == (0x4321, 0), "RS_BURST_GAP_1G read back"
        assert await env.cfg(UNIT_RS, 0x00C) == (0b10, 0), "RS_RX_PATH took a write"
    else:
        unknown += [(UNIT_RS, 0x008), (UNIT_RS, 0x00C)]
    for unit, offset in unknown:
        _, err = await env.cfg(unit, offset)
        assert err == 1, f"unit {unit} offset {offset:#x} answered without an error"
        _, err = await env.cfg(unit, 0, table=True)
        assert err == 1, f"unit {unit} table access answered without an error"
    # OLT: D = 4, so the hold phase is 1 and the offset one TQ
    value, _ = await env.cfg(UNIT_MAC, MAC_TX_TIMING)
    delay = 4 + int(dut.tx_delay_clocks.value)
    want = ((5 - delay % 5) % 5) << 16 | (delay // 5 + int(delay % 5 != 0))
    assert value == want, f"MAC_TX_TIMING {value:#x}, expected {want:#x}"


@cocotb.test()
async def test_tx_frames(dut):
    """Preamble, mode, LLID, CRC-8, padding, FCS, gap and Start latency."""
    env = FramingEnv(dut)
    await env.start()
    olt = olt_only(dut)
    sent = []
    lengths = [14, 17, 59, 60, 61, 62, 63, 64, 65, 127, 1514, 1997]
    lengths += [env.rng.randrange(14, 300) for _ in range(20)]
    for length in lengths:
        llid = env.rng.choice([1, 5, 0x123, LLID_BCAST])
        frame = make_frame(length, rng=env.rng)
        env.send(frame, llid=llid)
        sent.append((frame, llid))
    dut._log.info(f"sending {len(sent)} frames back to back")
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    check_tx_frames(env, sent, olt)

    # Gap: exactly three idle words while no stretch is programmed
    wire = env.tx_wire_frames()
    for index, frame in enumerate(wire[1:], 1):
        assert frame["idle_before"] == 3, f"frame {index}: {frame['idle_before']} idle words"
        tail = wire[index - 1]["octets"]
        idle_bytes = sum(1 for b, c in tail[tail.index((TERM, 1)):] if (b, c) == (IDLE, 1))
        assert idle_bytes + 4 * frame["idle_before"] >= 12, f"frame {index}: gap under 12 bytes"

    # One data counter event per frame with the bytes from DA to FCS
    events = [(ident, llid, amount) for _, ident, llid, amount in env.mac_cnt]
    want = [(CNT_MAC_TX_DATA, llid, max(60, len(f)) + 4) for f, llid in sent]
    assert events == want, f"counter events {events[:4]}..., expected {want[:4]}..."
    dut._log.info(f"{len(sent)} frames match, Start two clocks after sof")


@cocotb.test()
async def test_ipg_stretch(dut):
    """Extra idle words from the running accumulator."""
    env = FramingEnv(dut)
    await env.start()
    num, den = 32, 223
    await env.cfg(UNIT_MAC, MAC_IPG_NUM, write=True, wdata=num)
    await env.cfg(UNIT_MAC, MAC_IPG_DEN, write=True, wdata=den)
    sent = []
    for _ in range(40):
        frame = make_frame(env.rng.randrange(20, 1500), rng=env.rng)
        env.send(frame, llid=3)
        sent.append((frame, 3))
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    check_tx_frames(env, sent, olt_only(dut))
    wire = env.tx_wire_frames()
    acc = 0
    for index, (frame, _) in enumerate(sent[:-1]):
        acc += (max(60, len(frame)) + 4) * num
        extra = acc // (4 * den)
        acc -= extra * 4 * den
        got = wire[index + 1]["idle_before"]
        assert got == 3 + extra, f"after frame {index}: {got} idle words, expected {3 + extra}"
    dut._log.info("idle words follow the accumulator rule for 39 gaps")


async def run_timestamps(dut, tx_delay, start_tq):
    env = FramingEnv(dut)
    await env.start(tx_delay=tx_delay)
    dut.time_load_tq.value = start_tq
    dut.time_load_phase.value = 2
    dut.time_load.value = 1
    await env.wait(1)
    dut.time_load.value = 0
    sent = []
    for index in range(12):
        mpcpdu = index % 3 != 2
        frame = make_frame(60 if mpcpdu else env.rng.randrange(60, 200),
                           ethertype=0x8808 if mpcpdu else 0x0800, rng=env.rng)
        env.send(frame, llid=LLID_BCAST if index % 2 else 7, mpcpdu=int(mpcpdu))
        sent.append((frame, mpcpdu))
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    wire = env.tx_wire_frames()
    assert len(wire) == len(sent), f"{len(wire)} frames on the wire, {len(sent)} sent"
    for index, ((frame, mpcpdu), got) in enumerate(zip(sent, wire)):
        da_cycle = got["cycles"][8]
        payload = [b for b, _ in got["octets"][8:]]
        if not mpcpdu:
            assert payload[:len(frame)] == frame, f"data frame {index} altered"
            continue
        pins = da_cycle + tx_delay
        tq, phase = env.time_at(pins)
        stamp = int.from_bytes(bytes(payload[16:20]), "big")
        dut._log.info(f"MPCPDU {index}: DA at pins in cycle {pins}, time {tq}.{phase}, "
                      f"stamp {stamp}")
        assert phase == 0, f"MPCPDU {index}: DA leaves at phase {phase}"
        assert stamp == tq, f"MPCPDU {index}: stamp {stamp}, time at the pins {tq}"
        stamped = frame[:16] + list(stamp.to_bytes(4, "big")) + frame[20:]
        assert payload[:64] == stamped + list(fcs(stamped)), f"MPCPDU {index}: FCS or payload"
        sof = [cyc for cyc, beat in env.handshakes if beat["sof"]][index]
        assert 0 <= da_cycle - 4 - sof <= 0, f"MPCPDU {index}: DA {da_cycle}, sof {sof}"


@cocotb.test()
async def test_timestamp_olt_delay(dut):
    """Timestamps equal local time at the pins, across the 2^32 wrap."""
    await run_timestamps(dut, tx_delay=0, start_tq=0xFFFFFFFD)


@cocotb.test()
async def test_timestamp_delay_line(dut):
    """Timestamps with a transmit delay line of 37 clocks."""
    await run_timestamps(dut, tx_delay=37, start_tq=1000)


@cocotb.test()
async def test_tx_underrun(dut):
    """A missing beat ends the frame with Error and Terminate, the rest is dropped."""
    env = FramingEnv(dut)
    await env.start()
    first = make_frame(100, rng=env.rng)
    second = make_frame(80, rng=env.rng)
    env.send(first, llid=9, hold=(6,))
    env.send(second, llid=9)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    wire = env.tx_wire_frames()
    assert len(wire) == 2, f"{len(wire)} frames on the wire"
    octets = wire[0]["octets"]
    want = [(b, 0) for b in first[:24]] + [(ERROR, 1), (TERM, 1), (IDLE, 1), (IDLE, 1)]
    assert octets[8:] == want, f"cut frame ends {[hex(b) for b, _ in octets[-8:]]}"
    assert wire[1]["octets"] == expected_tx_octets(second, 9, 0), "frame after underrun"
    events = [(ident, llid) for _, ident, llid, _ in env.mac_cnt]
    assert events == [(CNT_MAC_TX_UNDERRUN, 9), (CNT_MAC_TX_DATA, 9)], f"events {events}"
    assert len(env.irqs) == 1, f"{len(env.irqs)} error interrupts"
    dut._log.info("underrun frame cut after 24 bytes and counted")


def load_sld_cases():
    cases = []
    for line in CASES.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, outcome, *tokens = line.split()
        cases.append((name, outcome, tokens))
    return cases


def build_preamble(tokens, mode, llid):
    """Fill LL LL and CC of a pattern; CC covers the five bytes from the SLD position."""
    ll = llid_bytes(mode, llid)
    out = []
    lls = iter(ll)
    for token in tokens:
        if token == "LL":
            out.append(next(lls))
        elif token == "CC":
            out.append(None)
        else:
            out.append(int(token, 16))
    cc = out.index(None)
    out[cc] = crc8(out[cc - 5:cc])
    return out


@cocotb.test()
async def test_rx_sld_patterns(dut):
    """The SLD patterns of the Clause 65 suite, restored preamble and delivered frame."""
    env = FramingEnv(dut, )
    await env.start(link_enabled=1 << 4, onu_llid=4, onu_registered=1)
    cases = load_sld_cases()
    expected = []
    for name, outcome, tokens in cases:
        preamble = build_preamble(tokens, 0, 4)
        frame = make_frame(80, rng=env.rng)
        if name == "h":
            # The MAC takes byte 4 as the SFD, so the FCS covers bytes 5 to 8 as restored
            frame = [preamble[4], 0x55, 0x55, 0xD5] + frame
            body = frame[4:]
            octets = rx_burst(preamble, body)
            octets[-5:-1] = [(b, 0) for b in fcs(frame)]
        else:
            octets = rx_burst(preamble, frame)
        env.receive(octets, idle_after=30)
        expected.append((name, outcome, preamble, frame))
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")

    starts = [(cyc, data, meta) for cyc, data, ctrl, meta in env.macw
              if ctrl & 1 and data & 0xFF == START]
    accepted = [e for e in expected if e[1] == "accept"]
    assert len(starts) == len(accepted), f"{len(starts)} frames passed up"
    for (name, _, preamble, _), (cyc, data, meta) in zip(accepted, starts):
        second = [d for c, d, _, _ in env.macw if c == cyc + 1][0]
        got = list(data.to_bytes(4, "little")) + list(second.to_bytes(4, "little"))
        realigned = len(preamble) == 7
        want = [START, 0x55 if realigned else preamble[1], 0x55,
                preamble[2] if realigned else preamble[3],
                preamble[3] if realigned else preamble[4], 0x55, 0x55, 0xD5]
        dut._log.info(f"case {name}: restored {' '.join(f'{b:02x}' for b in got)}")
        assert got == want, f"case {name}: restored {got}, expected {want}"
        assert meta["realigned"] == int(realigned), f"case {name}: realigned flag"
    frames = env.rx_frames()
    assert len(frames) == len(accepted), f"{len(frames)} frames delivered"
    for (name, _, _, frame), got in zip(accepted, frames):
        assert got["bytes"] == frame and got["err"] == 0, f"case {name}: delivered frame"
    discards = [ident for _, ident, _ in env.rs_cnt]
    assert discards == [CNT_RS_SLD_DISCARD] * (len(expected) - len(accepted)), discards


@cocotb.test()
async def test_rx_crc8_and_latency(dut):
    """CRC-8 mismatch discards, fixed latency of every word through gep_rs."""
    env = FramingEnv(dut)
    await env.start(link_enabled=1 << 4, onu_llid=4, onu_registered=1)
    good = epon_preamble(0, 4)
    bad = list(good)
    bad[7] ^= 0x10
    env.receive(rx_burst(bad, make_frame(70, rng=env.rng)), idle_after=20)
    base = len(env.rx_sent) + len(env.rx_words)
    env.receive(rx_burst(good, make_frame(70, rng=env.rng)), idle_after=20)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    assert [i for _, i, _ in env.rs_cnt] == [CNT_RS_CRC8_DISCARD], f"events {env.rs_cnt}"
    start_in = [c for c, d, k in env.rx_sent if k & 1 and d & 0xFF == START]
    start_out = [c for c, d, k, _ in env.macw if k & 1 and d & 0xFF == START]
    assert len(start_out) == 1 and start_out[0] - start_in[1] == RS_LATENCY, (
        f"Start in at {start_in}, out at {start_out}")
    sent = {c: (d, k) for c, d, k in env.rx_sent}
    out = {c: (d, k) for c, d, k, _ in env.macw}
    for offset in range(2, 20):
        assert out[start_out[0] + offset] == sent[start_in[1] + offset], f"word {offset}"
    dut._log.info(f"bad CRC-8 discarded, body words {RS_LATENCY} clocks late (base {base})")


@cocotb.test()
async def test_rx_llid_filter(dut):
    """LLID parsing cases of the Clause 65 suite for the build under test."""
    env = FramingEnv(dut)
    olt = olt_only(dut)
    await env.start(link_enabled=1 << 5, onu_llid=5, onu_registered=1)
    if olt:
        cases = [(0, LLID_BCAST, 1), (1, LLID_BCAST, 1), (0, 5, 1), (1, 5, 1),
                 (0, 9, 0), (1, 9, 0), (0, 200, 0)]
    else:
        cases = [(0, 5, 1), (0, 6, 0), (1, 5, 0), (1, 6, 1), (1, LLID_BCAST, 1),
                 (0, LLID_BCAST, 0)]
    for mode, llid, _ in cases:
        env.receive(rx_burst(epon_preamble(mode, llid), make_frame(64, rng=env.rng)),
                    idle_after=40)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    assert len(env.bursts) == len(cases), f"{len(env.bursts)} burst events"
    for (mode, llid, accept), burst in zip(cases, env.bursts):
        assert (burst["llid"], burst["accepted"]) == (llid, accept), (
            f"mode {mode} LLID {llid:#x}: burst event {burst}")
    frames = env.rx_frames()
    assert [f["first"]["llid"] for f in frames] == [c[1] for c in cases if c[2]]
    want = [(CNT_RS_LLID_DISCARD, llid if olt else LLID_BCAST)
            for _, llid, accept in cases if not accept]
    assert [(i, l) for _, i, l in env.rs_cnt] == want, f"events {env.rs_cnt}"
    assert not env.mac_cnt or all(i == CNT_MAC_RX_DATA for _, i, _, _ in env.mac_cnt)
    dut._log.info(f"{len(cases)} LLID cases as the suite states")


@cocotb.test()
async def test_rx_checks_and_classifier(dut):
    """FCS, runt and oversize checks, classifier and arrival time."""
    env = FramingEnv(dut)
    await env.start(link_enabled=1 << 2, onu_llid=2, onu_registered=1)
    await env.cfg(UNIT_MAC, MAC_MAX_FRAME, write=True, wdata=300)
    pre = epon_preamble(0, 2)
    plan = [
        ("mpcp", make_frame(60, 0x8808, env.rng), True, 0, None),
        ("host", make_frame(110, 0x8809, env.rng), True, 0, None),
        ("data", make_frame(200, 0x0800, env.rng), True, 0, CNT_MAC_RX_DATA),
        ("data", make_frame(77, 0x0800, env.rng), False, 1, CNT_MAC_RX_FCS_ERR),
        ("data", make_frame(40, 0x0800, env.rng), True, 1, CNT_MAC_RX_RUNT),
        ("data", make_frame(296, 0x0800, env.rng), True, 0, CNT_MAC_RX_DATA),
        ("data", make_frame(400, 0x0800, env.rng), True, 1, CNT_MAC_RX_OVERSIZE),
        ("mpcp", make_frame(61, 0x8808, env.rng), True, 0, None),
    ]
    firsts = []
    for _, frame, good, _, _ in plan:
        firsts.append(len(env.rx_sent) + len(env.rx_words))
        env.receive(rx_burst(pre, frame, good_fcs=good), idle_after=12 + env.rng.randrange(6))
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames()
    assert len(frames) == len(plan), f"{len(frames)} frames delivered"
    start_cycles = [c for c, d, k in env.rx_sent if k & 1 and d & 0xFF == START]
    for index, ((dest, frame, _, err, _), got) in enumerate(zip(plan, frames)):
        assert got["dest"] == dest, f"frame {index}: went to {got['dest']}"
        assert got["err"] == err, f"frame {index}: err {got['err']}"
        if not err:
            assert got["bytes"] == frame, f"frame {index}: payload"
        tq, phase = env.time_at(start_cycles[index] + 2)
        first = got["first"]
        assert (first["arrival"], first["phase"]) == (tq, phase), (
            f"frame {index}: arrival {first['arrival']}.{first['phase']}, DA at {tq}.{phase}")
        burst = env.bursts[index]
        assert (burst["arrival"], burst["phase"]) == (tq, phase), f"frame {index}: burst event"
    want = [(ident, 2, len(frame) + 4 if ident == CNT_MAC_RX_DATA else 0)
            for _, frame, _, _, ident in plan if ident is not None]
    got = [(i, l, a) for _, i, l, a in env.mac_cnt]
    got = [(i, l, a if i == CNT_MAC_RX_DATA else 0) for i, l, a in got]
    assert got == want, f"counter events {got}, expected {want}"
    dut._log.info("classifier, size checks and arrival times match")


@cocotb.test()
async def test_rx_realigned_arrival(dut):
    """A lost preamble byte: realigned frame, DA arrival one clock earlier."""
    env = FramingEnv(dut)
    await env.start(link_enabled=1 << 3, onu_llid=3, onu_registered=1)
    body = [0xD5, 0x55, 0x55] + llid_bytes(0, 3)
    preamble = [START] + body + [crc8(body)]
    frame = make_frame(90, rng=env.rng)
    env.receive(rx_burst(preamble, frame), idle_after=30)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames()
    assert len(frames) == 1 and frames[0]["bytes"] == frame, "realigned frame"
    start = [c for c, d, k in env.rx_sent if k & 1 and d & 0xFF == START][0]
    tq, phase = env.time_at(start + 1)
    first = frames[0]["first"]
    assert (first["arrival"], first["phase"]) == (tq, phase), (
        f"arrival {first['arrival']}.{first['phase']}, DA at {tq}.{phase}")


@cocotb.test()
async def test_burst_first(dut):
    """burst_first set when the idle run exceeds BURST_GAP."""
    env = FramingEnv(dut)
    await env.start(link_enabled=1 << 1, onu_llid=1, onu_registered=1)
    await env.cfg(UNIT_RS, RS_BURST_GAP, write=True, wdata=20)
    pre = epon_preamble(0, 1)
    gaps = [10, 19, 20, 21, 50, 3]
    env.queue_idle(5)
    for gap in gaps:
        env.receive(rx_burst(pre, make_frame(64, rng=env.rng)), idle_after=0)
        env.queue_idle(gap)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    # The run counts whole words strictly between the ending word and the Start word
    want = [1] + [int(gap > 20) for gap in gaps[:-1]]
    got = [b["first"] for b in env.bursts]
    assert got == want, f"burst_first {got}, expected {want}"


@cocotb.test()
async def test_loopback(dut):
    """Transmit looped to receive: frames come back whole with their LLID."""
    env = FramingEnv(dut)
    olt = olt_only(dut)
    await env.start(link_enabled=1 << 6, onu_llid=6, onu_registered=1)
    env.loopback = True
    llid = LLID_BCAST if olt else 6
    sent = []
    for _ in range(10):
        frame = make_frame(env.rng.randrange(60, 400), rng=env.rng)
        env.send(frame, llid=llid)
        sent.append(frame)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames()
    assert [f["bytes"] for f in frames] == sent, "looped frames differ"
    assert all(f["first"]["llid"] == llid and f["err"] == 0 for f in frames)
    dut._log.info(f"{len(sent)} frames looped back intact")


@cocotb.test()
async def test_tx_errored_frame(dut):
    """A frame whose eof beat carries err ends in Error and is not counted."""
    env = FramingEnv(dut)
    await env.start()
    first = make_frame(90, rng=env.rng)
    second = make_frame(64, rng=env.rng)
    env.send(first, llid=4, err=True)
    env.send(second, llid=4)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    wire = env.tx_wire_frames()
    assert len(wire) == 2, f"{len(wire)} frames on the wire"
    octets = wire[0]["octets"]
    want = [(b, 0) for b in first[:88]] + [(ERROR, 1), (TERM, 1), (IDLE, 1), (IDLE, 1)]
    assert octets[8:] == want, f"errored frame ends {octets[-8:]}"
    assert wire[1]["octets"] == expected_tx_octets(second, 4, 0), "frame after the errored one"
    events = [(ident, llid) for _, ident, llid, _ in env.mac_cnt]
    assert events == [(CNT_MAC_TX_DATA, 4)], f"events {events}"
    assert not env.irqs, "errored frame raised the underrun interrupt"


@cocotb.test()
async def test_tx_crc8_tshark(dut):
    """The EPON dissector of tshark accepts every transmitted CRC-8 and FCS."""
    env = FramingEnv(dut)
    await env.start()
    olt = olt_only(dut)
    llids = [0, 1, 0x55, 0x1FF, 0x2AA, 0x7FFE, LLID_BCAST]
    for llid in llids:
        env.send(make_frame(env.rng.randrange(60, 200), rng=env.rng), llid=llid)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    wire = env.tx_wire_frames()
    assert len(wire) == len(llids), f"{len(wire)} frames on the wire"
    tshark = shutil.which("tshark")
    assert tshark, "tshark is not installed, so the CRC-8 cannot be checked"
    with tempfile.TemporaryDirectory() as folder:
        path = Path(folder) / "tx.pcap"
        with open(path, "wb") as out:
            out.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 259))
            for frame in wire:
                octets = [b for b, c in frame["octets"] if not c]
                packet = bytes([0x55] + octets)
                out.write(struct.pack("<IIII", 0, 0, len(packet), len(packet)) + packet)
        fields = ["-T", "fields", "-e", "epon.llid", "-e", "epon.mode",
                  "-e", "epon.checksum.status", "-e", "eth.fcs.status"]
        options = ["-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE"]
        result = subprocess.run([tshark, "-r", str(path), *options, *fields],
                                capture_output=True, text=True, check=True)
    rows = [line.split("\t") for line in result.stdout.splitlines()]
    dut._log.info(f"tshark: {rows}")
    assert len(rows) == len(llids), f"tshark decoded {len(rows)} frames"
    for llid, row in zip(llids, rows):
        mode = int(olt and llid == LLID_BCAST)
        assert int(row[0], 0) == llid and row[1] in (str(mode), str(bool(mode))), (
            f"LLID {llid:#x}: {row}")
        assert row[2] == "1" and row[3] == "1", f"LLID {llid:#x}: CRC-8 or FCS status {row}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Core reset in mid-frame both ways; idle while not ready, clean frames after."""
    env = FramingEnv(dut)
    await env.start(link_enabled=1 << 2, onu_llid=2, onu_registered=1)
    pre = epon_preamble(0, 2)
    env.send(make_frame(600, rng=env.rng), llid=2)
    env.receive(rx_burst(pre, make_frame(600, rng=env.rng)), idle_after=10)
    await env.wait(60)
    dut.rst_n.value = 0
    dut.core_ready.value = 0
    env.tx_frames.clear()
    env.tx_beats = None
    env.rx_words.clear()
    await env.wait(5)
    dut.rst_n.value = 1
    reset_cycle = env.cycle
    await env.wait(10)
    assert all(c > reset_cycle or d == 0x07070707 for c, d, k in env.txw if c > reset_cycle - 5)
    assert all(not beat["sof"] or cyc < reset_cycle - 5 for cyc, beat in env.handshakes)
    dut.core_ready.value = 1
    await env.wait(2)
    after = env.cycle
    sent = [make_frame(env.rng.randrange(60, 300), rng=env.rng) for _ in range(4)]
    for frame in sent:
        env.send(frame, llid=2)
        env.receive(rx_burst(pre, frame), idle_after=12)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    wire = [f for f in env.tx_wire_frames() if f["start"] > after]
    assert [f["octets"] for f in wire] == [expected_tx_octets(f, 2, 0) for f in sent]
    frames = env.rx_frames(since=after)
    assert [f["bytes"] for f in frames] == sent and all(f["err"] == 0 for f in frames)
    dut._log.info("frames after the reset are intact in both directions")


@cocotb.test()
async def test_rx_noise_between_bursts(dut):
    """Noise, error characters and idle between bursts pass nothing up and count nothing."""
    env = FramingEnv(dut)
    await env.start(link_enabled=1 << 2, onu_llid=2, onu_registered=1)
    pre = epon_preamble(0, 2)
    sent = []
    for _ in range(3):
        for _ in range(env.rng.randrange(5, 30)):
            kind = env.rng.randrange(3)
            if kind == 0:
                env.rx_words.append((env.rng.randrange(1 << 32), 0))
            elif kind == 1:
                env.rx_words.append((0xFEFEFEFE, 0xF))
            else:
                env.rx_words.append((0x07070707, 0xF))
        frame = make_frame(env.rng.randrange(64, 200), rng=env.rng)
        env.receive(rx_burst(pre, frame), idle_after=2)
        sent.append(frame)
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames()
    assert [f["bytes"] for f in frames] == sent, "frames around the noise"
    assert not env.rs_cnt, f"gep_rs counted noise: {env.rs_cnt}"
    assert [i for _, i, _, _ in env.mac_cnt] == [CNT_MAC_RX_DATA] * 3, env.mac_cnt
    outside = [d for c, d, k, _ in env.macw if k == 0xF and d != 0x07070707
               and (d & 0xFF) != TERM and ((d >> 8) & 0xFF) != TERM
               and ((d >> 16) & 0xFF) != TERM and ((d >> 24) & 0xFF) != TERM]
    assert not outside, f"control words other than idle and Terminate passed up: {outside[:3]}"


def code_preamble(byte4, byte5, mode, llid):
    """An EPON preamble carrying the given bytes 4 and 5, with its CRC-8."""
    body = [0xD5, byte4, byte5] + llid_bytes(mode, llid)
    return [START, 0x55] + body + [crc8(body)]


async def run_preamble_code(dut, decrypt_en):
    env = FramingEnv(dut)
    await env.start(link_enabled=1 << 4, onu_llid=4, onu_registered=1, decrypt_en=decrypt_en)
    # Bytes 4 and 5 of a clear frame, codes 10 and 11 (one with 0xD5 in byte 4) and code 00
    cases = [(0x55, 0x55), (0x12, 0x85), (0xD5, 0xD5), (0x34, 0xC0), (0x3C, 0x22)]
    sent = []
    for byte4, byte5 in cases:
        frame = make_frame(72, rng=env.rng)
        env.receive(rx_burst(code_preamble(byte4, byte5, 0, 4), frame), idle_after=20)
        sent.append((byte4, byte5, frame))
    await with_timeout(env.wait_idle(), TIMEOUT_US, "us")

    starts = [(cyc, data, meta) for cyc, data, ctrl, meta in env.macw
              if ctrl & 1 and data & 0xFF == START]
    assert len(starts) == len(cases), f"{len(starts)} frames passed up"
    for (byte4, byte5, _), (cyc, data, meta) in zip(sent, starts):
        second = [d for c, d, _, _ in env.macw if c == cyc + 1][0]
        restore = decrypt_en and byte5 >> 7
        up4, up5 = (0x55, 0x55) if restore else (byte4, byte5)
        got = list(data.to_bytes(4, "little")) + list(second.to_bytes(4, "little"))
        assert got == [START, 0x55, 0x55, up4, up5, 0x55, 0x55, 0xD5], \
            f"bytes {byte4:02x} {byte5:02x}: passed up {got}"
        assert meta["pre45"] == byte5 << 8 | byte4, f"sideband {meta['pre45']:#06x}"
        dut._log.info("bytes %02x %02x passed up as %02x %02x", byte4, byte5, up4, up5)
    frames = env.rx_frames()
    assert len(frames) == len(sent), f"{len(frames)} frames delivered"
    for (byte4, byte5, frame), got in zip(sent, frames):
        if byte4 == 0xD5 and not decrypt_en:
            # Unrestored, the MAC takes byte 4 as the SFD and the FCS then fails
            assert got["bytes"][:4 + len(frame)] == [byte5, 0x55, 0x55, 0xD5] + frame
            assert got["err"] == 1, "frame cut at byte 4 delivered without error"
            dut._log.info("0xD5 in byte 4 taken as the SFD while decryption is off")
        else:
            assert got["bytes"] == frame and got["err"] == 0, f"bytes {byte4:02x} {byte5:02x}"


@cocotb.test()
async def test_rx_preamble_code(dut):
    """Decryption enabled: codes 10 and 11 restored to 0x55, sideband as received."""
    await run_preamble_code(dut, 1)


@cocotb.test()
async def test_rx_preamble_code_off(dut):
    """Decryption disabled: preamble bytes 4 and 5 passed up unaltered, as the suite states."""
    await run_preamble_code(dut, 0)


@cocotb.test()
async def test_gmii_select(dut):
    """After a 1 Gb/s select the OLT takes the GMII frame and the ONU the XGMII one."""
    from gmii_env import RATE_1G, GmiiEnv, gmii_frame, gmii_preamble

    env = GmiiEnv(dut)
    await env.start(link_enabled=1 << 6, onu_llid=6, onu_registered=1)
    await env.release_gmii()
    await env.wait(10)
    await env.select(RATE_1G)
    gmii = make_frame(90, rng=env.rng)
    xgmii = make_frame(120, rng=env.rng)
    env.send_gmii(gmii_frame(gmii_preamble(0, 6), gmii), idle_after=40)
    env.receive(rx_burst(epon_preamble(0, 6), xgmii), idle_after=40)
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    frames = [f["bytes"] for f in env.rx_frames()]
    want = [gmii] if olt_only(dut) else [xgmii]
    assert frames == want, f"{len(frames)} frames, expected the {'GMII' if olt_only(dut) else 'XGMII'} one"
    if not olt_only(dut):
        assert all(v for _, v in env.mac_valid), "the ONU cleared mac_rx_valid"
    dut._log.info(f"select took {'GMII' if olt_only(dut) else 'XGMII'} as the build requires")
