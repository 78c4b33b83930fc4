"""Directed tests of the 1 Gb/s receive path through gep_rs and gep_mac."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, with_timeout

from framing_env import (
    CNT_MAC_RX_DATA, CNT_MAC_RX_FCS_ERR, CNT_RS_SLD_DISCARD, LLID_BCAST, RS_BURST_GAP, START,
    UNIT_RS, make_frame, rx_burst, epon_preamble,
)
from gmii_env import (
    CNT_RS_FALSE_CARRIER, CNT_RS_RX_CUT, RATE_10G, RATE_1G, RS_BURST_GAP_1G, RS_RX_PATH,
    GmiiEnv, gmii_frame, gmii_preamble,
)

TIMEOUT_US = 600
RX_LATENCY = 9
LATE_LANE = 8
LLID = 3


async def started(dut, phase_ps=200):
    env = GmiiEnv(dut)
    await env.start(phase_ps=phase_ps, link_enabled=1 << LLID)
    await env.release_gmii()
    await env.wait(10)
    return env


def valid_words(env, since=-1):
    valid = dict(env.mac_valid)
    return [(c, d, k, m) for c, d, k, m in env.macw if c > since and valid.get(c)]


def cut_events(env):
    return [(c, l) for c, i, l in env.rs_cnt if i == CNT_RS_RX_CUT]


async def check_1g_frames(dut, phase_ps):
    env = await started(dut, phase_ps)
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path == 0, f"RS_RX_PATH {path:#x} after reset"
    await env.select(RATE_1G)
    await env.wait(2)
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path == 1, f"RS_RX_PATH {path:#x} after the select"

    plan = [("data", False, make_frame(64, rng=env.rng)),
            ("mpcp", False, make_frame(60, 0x8808, env.rng)),
            ("data", True, make_frame(97, rng=env.rng)),
            ("host", False, make_frame(110, 0x8809, env.rng)),
            ("data", False, make_frame(301, rng=env.rng))]
    firsts = []
    for _, realigned, frame in plan:
        firsts.append(env.send_gmii(gmii_frame(gmii_preamble(0, LLID, realigned), frame),
                                    idle_after=env.rng.randrange(12, 40)))
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")

    frames = env.rx_frames()
    assert len(frames) == len(plan), f"{len(frames)} frames delivered"
    starts = [(c, m) for c, d, k, m in valid_words(env) if k & 1 and d & 0xFF == START]
    for index, ((dest, realigned, frame), got) in enumerate(zip(plan, frames)):
        assert got["bytes"] == frame and got["err"] == 0, f"frame {index}: delivered bytes"
        assert got["dest"] == dest, f"frame {index}: went to {got['dest']}"
        # The DA is lane 0 of word 2, or lane 3 of word 1 for a realigned frame
        word = firsts[index] + (4 if realigned else 8)
        pins = env.pin_cycle(word) + (LATE_LANE if realigned else 0)
        tq, phase = env.time_at(pins)
        first = got["first"]
        assert (first["arrival"], first["phase"]) == (tq, phase), (
            f"frame {index}: arrival {first['arrival']}.{first['phase']}, DA at {tq}.{phase}")
        burst = env.bursts[index]
        assert (burst["arrival"], burst["phase"]) == (tq, phase), f"frame {index}: burst"
        # Start word 18 clocks after its own pin clock, the second word right behind it
        start_pins = env.pin_cycle(firsts[index])
        cycle, meta = starts[index]
        assert cycle == start_pins + 2 * RX_LATENCY, (
            f"frame {index}: Start left at {cycle}, pins at {start_pins}")
        assert dict(env.mac_valid)[cycle + 1] == 1, f"frame {index}: second word not next"
        assert meta["realigned"] == int(realigned), f"frame {index}: realigned flag"
        dut._log.info(f"frame {index}: {len(frame)} bytes to {dest}, arrival {tq}.{phase}")

    # Every later word keeps RX_LATENCY after its own pin clock
    last = firsts[-1]
    words = [(c, d, k) for c, d, k, _ in valid_words(env, starts[-1][0] + 1)]
    for offset in range(2, 20):
        pins = env.pin_cycle(last + 4 * offset)
        assert words[offset - 2][0] == pins + RX_LATENCY, f"word {offset} at {words[offset - 2][0]}"
    spacing = [b - a for (a, *_), (b, *_) in zip(words, words[1:20])]
    assert all(gap in (9, 10, 11) for gap in spacing), f"word spacing {spacing}"
    assert int(dut.meta_rate.value) == RATE_1G, "meta rate of a 1 Gb/s frame"
    want = [CNT_MAC_RX_DATA] * 3
    assert [i for _, i, _, _ in env.mac_cnt] == want, f"MAC counts {env.mac_cnt}"
    assert not env.rs_cnt, f"gep_rs counted {env.rs_cnt}"


@cocotb.test()
async def test_gmii_frames(dut):
    """1 Gb/s frames through to rx_beat with the arrival of their DA word."""
    await check_1g_frames(dut, 200)


@cocotb.test()
async def test_gmii_frames_late_phase(dut):
    """The same frames with the GMII edges 1.4 ns after a clk edge."""
    await check_1g_frames(dut, 1400)


@cocotb.test()
async def test_gmii_unselected(dut):
    """Words of the path that is not selected are discarded on both paths."""
    env = await started(dut)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), make_frame(80, rng=env.rng)))
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    assert not env.rx_beats and not env.bursts, "a GMII frame passed while 10 Gb/s was selected"
    assert all(v for c, v in env.mac_valid if c > 10), "a 10 Gb/s clock without a word"
    await env.select(RATE_1G)
    env.receive(rx_burst(epon_preamble(0, LLID), make_frame(80, rng=env.rng)), idle_after=20)
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    assert not env.rx_beats and not env.bursts, "an XGMII frame passed while 1 Gb/s was selected"
    dut._log.info("unselected words discarded on both paths")


async def run_switch(dut, start_rate, in_progress):
    env = await started(dut)
    if start_rate == RATE_1G:
        await env.select(RATE_1G)
    await env.cfg(UNIT_RS, RS_BURST_GAP, write=True, wdata=4000)
    await env.cfg(UNIT_RS, RS_BURST_GAP_1G, write=True, wdata=4000)
    old = make_frame(300, rng=env.rng)
    new = make_frame(120, rng=env.rng)

    # A frame on the path being left, then a pulse inside it or after it
    if start_rate == RATE_10G:
        env.receive(rx_burst(epon_preamble(0, LLID), old), idle_after=100)
        await env.wait(30 if in_progress else 150)
    else:
        env.send_gmii(gmii_frame(gmii_preamble(0, LLID), old), idle_after=40)
        await env.wait(300 if in_progress else 1200)
    switched = await env.select(RATE_1G - start_rate)

    # Then a frame on the new path
    if start_rate == RATE_10G:
        env.gmii.clear()
        env.send_gmii(gmii_frame(gmii_preamble(0, LLID), new), idle_after=40)
    else:
        env.rx_words.clear()
        env.queue_idle(20)
        env.receive(rx_burst(epon_preamble(0, LLID), new), idle_after=40)
    await with_timeout(env.wait_gmii_idle(drain=200), TIMEOUT_US, "us")

    frames = env.rx_frames()
    assert len(frames) == 2, f"{len(frames)} frames delivered"
    assert frames[1]["bytes"] == new and frames[1]["err"] == 0, "frame on the new path"
    assert [b["first"] for b in env.bursts] == [1, 1], f"burst_first {env.bursts}"
    cuts = cut_events(env)
    if in_progress:
        assert frames[0]["err"] == 1, "the cut frame did not end with an error"
        assert len(cuts) == 1 and cuts[0][1] == LLID_BCAST, f"cut events {cuts}"
        fcs_errs = [(i, l) for _, i, l, _ in env.mac_cnt if i == CNT_MAC_RX_FCS_ERR]
        assert fcs_errs == [(CNT_MAC_RX_FCS_ERR, LLID)], f"MAC counts {env.mac_cnt}"
        # The cut replaces the first word taken from the new path
        cut_words = [c for c, d, k, _ in valid_words(env, switched)
                     if k == 0xF and d == 0x070707FE]
        assert cut_words, "no FE 07 07 07 word reached gep_mac"
    else:
        assert frames[0]["bytes"] == old and frames[0]["err"] == 0, "frame before the switch"
        assert not cuts, f"cut counted without a frame in progress: {cuts}"
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path & 1 == RATE_1G - start_rate, f"RS_RX_PATH {path:#x}"
    dut._log.info(f"switch from rate {start_rate}, frame in progress {in_progress}: "
                  f"{len(cuts)} cut")


@cocotb.test()
async def test_switch_to_1g_idle(dut):
    """10 Gb/s to 1 Gb/s between frames: nothing cut, both frames whole."""
    await run_switch(dut, RATE_10G, False)


@cocotb.test()
async def test_switch_to_1g_cut(dut):
    """10 Gb/s to 1 Gb/s inside a frame: the frame ends with an Error, one cut."""
    await run_switch(dut, RATE_10G, True)


@cocotb.test()
async def test_switch_to_10g_idle(dut):
    """1 Gb/s to 10 Gb/s between frames: nothing cut, both frames whole."""
    await run_switch(dut, RATE_1G, False)


@cocotb.test()
async def test_switch_to_10g_cut(dut):
    """1 Gb/s to 10 Gb/s inside a frame: the frame ends with an Error, one cut."""
    await run_switch(dut, RATE_1G, True)


@cocotb.test()
async def test_burst_gap_1g(dut):
    """burst_first of 1 Gb/s frames against RS_BURST_GAP_1G, counted in words."""
    env = await started(dut)
    value, err = await env.cfg(UNIT_RS, RS_BURST_GAP_1G)
    assert (value, err) == (32, 0), f"RS_BURST_GAP_1G reset {value}, err {err}"
    await env.cfg(UNIT_RS, RS_BURST_GAP_1G, write=True, wdata=6)
    await env.select(RATE_1G)
    # Preamble, 60 bytes and the FCS fill 18 words, so the Terminate opens word 18
    frame = make_frame(60, rng=env.rng)
    gaps = [5, 6, 7, 2, 20]
    for gap in gaps:
        env.send_gmii(gmii_frame(gmii_preamble(0, LLID), frame), idle_after=4 * gap + 4)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), frame))
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    want = [1] + [int(gap > 6) for gap in gaps]
    got = [b["first"] for b in env.bursts]
    assert got == want, f"burst_first {got}, expected {want}"
    dut._log.info(f"burst_first {got} with RS_BURST_GAP_1G 6")


@cocotb.test()
async def test_false_carrier(dut):
    """One CNT_RS_FALSE_CARRIER per run of RX_ER without RX_DV, on either path."""
    env = await started(dut)
    # Align the word grid with an unselected frame, then two runs that start in one word
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), make_frame(60, rng=env.rng)), 8)
    env.send_gmii([(0x0E, 0, 1), (0, 0, 0), (0x0E, 0, 1)], idle_after=9)
    runs = 2
    for length in (1, 3, 9):
        env.send_gmii([(0x0E, 0, 1)] * length, idle_after=9)
        runs += 1
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    await env.select(RATE_1G)
    env.send_gmii([(0xFF, 0, 1)] * 2, idle_after=9)
    runs += 1
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    events = [(c, l) for c, i, l in env.rs_cnt if i == CNT_RS_FALSE_CARRIER]
    assert len(events) == runs and all(l == LLID_BCAST for _, l in events), f"events {events}"
    assert events[1][0] - events[0][0] == 1, "two runs of one word not in consecutive clocks"
    assert len(env.rs_cnt) == runs, f"other gep_rs events {env.rs_cnt}"
    assert not env.rx_beats, "false carrier passed a beat"
    dut._log.info(f"{runs} false-carrier runs counted")


async def gmii_reset(env, cycles):
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.gmii_rx_rst_n.value = 0
    at = env.cycle
    await env.wait(cycles)
    await env.release_gmii()
    return at


@cocotb.test()
async def test_gmii_reset_mid_frame(dut):
    """GMII reset inside a 1 Gb/s frame: one cut, the 10 Gb/s path goes on."""
    env = await started(dut)
    await env.select(RATE_1G)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), make_frame(400, rng=env.rng)))
    await env.wait(600)
    dut.gmii_rx_rst_n.value = 0
    env.gmii.clear()
    await env.wait(4)
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path == 0b11, f"RS_RX_PATH {path:#x} in GMII reset"

    # The 10 Gb/s path receives while the GMII side is held
    await env.select(RATE_10G)
    ten = make_frame(90, rng=env.rng)
    env.receive(rx_burst(epon_preamble(0, LLID), ten), idle_after=30)
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames()
    assert len(frames) == 2 and frames[0]["err"] == 1, f"{len(frames)} frames, first not cut"
    assert frames[1]["bytes"] == ten and frames[1]["err"] == 0, "10 Gb/s frame in GMII reset"
    assert len(cut_events(env)) == 1, f"cut events {cut_events(env)}"

    # A frame whose RX_DV rises at the first edge after the release is whole
    await env.select(RATE_1G)
    one = make_frame(70, rng=env.rng)
    await FallingEdge(dut.gmii_rx_clk)
    dut.gmii_rx_rst_n.value = 1
    await FallingEdge(dut.gmii_rx_clk)
    await FallingEdge(dut.gmii_rx_clk)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), one), idle_after=20)
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames()
    assert len(frames) == 3 and frames[2]["bytes"] == one, "first frame after the release"
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path == 1, f"RS_RX_PATH {path:#x} after the release"
    dut._log.info("GMII reset cut one frame, the 10 Gb/s path and the next frame intact")


@cocotb.test()
async def test_gmii_reset_keeps_1g(dut):
    """GMII reset inside a 1 Gb/s frame with the 1 Gb/s path kept: the frame ends at once."""
    env = await started(dut)
    await env.select(RATE_1G)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), make_frame(400, rng=env.rng)))
    await env.wait(600)
    await FallingEdge(dut.clk)
    dut.gmii_rx_rst_n.value = 0
    reset_cycle = env.cycle
    env.gmii.clear()
    await env.wait(60)
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path == 0b11, f"RS_RX_PATH {path:#x} in GMII reset"

    # The Error word, then idle with the qualifier set in every clock of the reset
    words = valid_words(env, reset_cycle)
    cuts = [c for c, d, k, _ in words if k == 0xF and d == 0x070707FE]
    assert len(cuts) == 1, f"cut words at {cuts}"
    cut = cuts[0]
    assert reset_cycle + RX_LATENCY - 1 <= cut <= reset_cycle + RX_LATENCY, (
        f"cut word at {cut}, reset in clock {reset_cycle}")
    held = [(c, d, k) for c, d, k, _ in words if cut < c <= cut + 40]
    assert [c for c, _, _ in held] == list(range(cut + 1, cut + 41)), "a clock without a word"
    assert all((d, k) == (0x07070707, 0xF) for _, d, k in held), "a word other than idle"

    # The eof beat follows the third valid word behind it by two clocks, and its count passes
    # the empty event queue within four
    frames = env.rx_frames()
    assert len(frames) == 1 and frames[0]["err"] == 1, f"{len(frames)} frames, first not cut"
    eof = frames[0]["beats"][-1]["cycle"]
    assert eof == cut + 3, f"eof beat at {eof}, cut word at {cut}"
    counted = [(c, i, l) for c, i, l, _ in env.mac_cnt]
    assert len(counted) == 1 and counted[0][1:] == (CNT_MAC_RX_FCS_ERR, LLID), f"{counted}"
    assert eof < counted[0][0] <= eof + 4, f"count at {counted[0][0]}, eof at {eof}"
    assert len(cut_events(env)) == 1, f"cut events {cut_events(env)}"
    dut._log.info(f"cut word at {cut}, eof at {eof}, counted at {counted[0][0]}")

    # A frame after the release is received whole
    await env.release_gmii()
    one = make_frame(80, rng=env.rng)
    await env.wait(4)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), one), idle_after=20)
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames()
    assert len(frames) == 2 and frames[1]["bytes"] == one and frames[1]["err"] == 0, (
        "frame after the release")
    assert len(cut_events(env)) == 1, f"cut events {cut_events(env)}"


@cocotb.test()
async def test_gmii_reset_frame_unseen(dut):
    """A frame already in progress when the GMII side leaves reset is ignored."""
    env = await started(dut)
    await env.select(RATE_1G)
    dut.gmii_rx_rst_n.value = 0
    await env.wait(10)
    octets = gmii_frame(gmii_preamble(0, LLID), make_frame(120, rng=env.rng))
    env.send_gmii(octets, idle_after=20)
    await env.wait(40)
    dut.gmii_rx_rst_n.value = 1
    after = make_frame(64, rng=env.rng)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), after), idle_after=20)
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames()
    assert [f["bytes"] for f in frames] == [after], f"{len(frames)} frames delivered"
    assert not env.rs_cnt, f"gep_rs counted {env.rs_cnt}"
    dut._log.info("frame in progress at the release ignored, the next one whole")


@cocotb.test()
async def test_core_reset_holds_gmii(dut):
    """Core reset: the 10 Gb/s path is selected again and GMII waits for core_ready."""
    env = await started(dut)
    await env.select(RATE_1G)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), make_frame(300, rng=env.rng)))
    await env.wait(400)
    dut.rst_n.value = 0
    dut.core_ready.value = 0
    reset_cycle = env.cycle
    await env.wait(4)
    dut.rst_n.value = 1
    await env.wait(4)
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path == 0b10, f"RS_RX_PATH {path:#x} before core_ready"
    env.gmii.clear()
    await env.select(RATE_1G)
    # A frame sent before core_ready is lost without a count
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), make_frame(64, rng=env.rng)), 4)
    await with_timeout(env.wait_gmii_idle(drain=20), TIMEOUT_US, "us")
    # The GMII side leaves reset at the second edge with core_ready high, and a
    # frame whose RX_DV rises at the next edge is received whole
    dut.core_ready.value = 1
    await RisingEdge(dut.gmii_rx_clk)
    await RisingEdge(dut.gmii_rx_clk)
    one = make_frame(80, rng=env.rng)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), one), idle_after=20)
    await env.wait(12)
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path == 1, f"RS_RX_PATH {path:#x} after core_ready"
    await with_timeout(env.wait_gmii_idle(), TIMEOUT_US, "us")
    frames = env.rx_frames(since=reset_cycle)
    assert [f["bytes"] for f in frames] == [one], f"{len(frames)} frames after the reset"
    assert not cut_events(env), f"core reset counted a cut {cut_events(env)}"
    dut._log.info("core reset dropped the GMII words without a count")


@cocotb.test()
async def test_select_meets_gmii_reset(dut):
    """A select pulse and the GMII reset in one clock end the frame once."""
    env = await started(dut)
    await env.select(RATE_1G)
    env.send_gmii(gmii_frame(gmii_preamble(0, LLID), make_frame(300, rng=env.rng)))
    await env.wait(500)
    await FallingEdge(dut.clk)
    dut.gmii_rx_rst_n.value = 0
    dut.rx_sel_valid.value = 1
    dut.rx_sel_rate.value = RATE_10G
    await FallingEdge(dut.clk)
    dut.rx_sel_valid.value = 0
    env.gmii.clear()
    await env.wait(200)
    frames = env.rx_frames()
    assert len(frames) == 1 and frames[0]["err"] == 1, "frame not ended with an error"
    assert len(cut_events(env)) == 1, f"cut events {cut_events(env)}"
    assert [i for _, i, _, _ in env.mac_cnt] == [CNT_MAC_RX_FCS_ERR], f"{env.mac_cnt}"
    path, _ = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert path == 0b10, f"RS_RX_PATH {path:#x}"
    dut._log.info("one cut for the pulse and the reset together")


@cocotb.test()
async def test_cut_held_start(dut):
    """A 1 Gb/s frame cut after its Start word only: SLD discard and one cut."""
    env = await started(dut)
    await env.select(RATE_1G)
    octets = gmii_frame(gmii_preamble(0, LLID), make_frame(64, rng=env.rng))
    first = env.send_gmii(octets[:5], idle_after=0)
    env.gmii.extend([(0x55, 1, 0)] * 40)
    while len(env.gmii_sent) < first + 1:
        await FallingEdge(dut.clk)
    # Reset arrives after the Start word is taken and before the second word
    start_pins = None
    while start_pins is None:
        await FallingEdge(dut.clk)
        try:
            start_pins = env.pin_cycle(first)
        except ValueError:
            pass
    while env.cycle < start_pins + 3:
        await FallingEdge(dut.clk)
    dut.gmii_rx_rst_n.value = 0
    env.gmii.clear()
    await env.wait(100)
    ids = sorted(i for _, i, _ in env.rs_cnt)
    assert ids == [CNT_RS_SLD_DISCARD, CNT_RS_RX_CUT], f"events {env.rs_cnt}"
    assert not env.rx_beats, "a beat passed from the cut frame"
    dut._log.info("held Start word cut: SLD discard and one cut")
