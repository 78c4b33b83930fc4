"""Dual-rate receive path of gep_rs and gep_mac against a model of the GMII side and the select."""

from pathlib import Path

import cocotb
from cocotb.triggers import with_timeout

from dualrate_env import (
    CLK_PS, CNT_RS_FALSE_CARRIER, CNT_RS_RX_CUT, CUT_WORD, GMII_PS, INFINITE, LANES, RATE_10G,
    RATE_1G,
    RS_BURST_GAP_1G, RS_RX_PATH, RX_LATENCY, DualRateEnv, Expect, frame_line, gmii_carrier,
    gmii_frame, gmii_idle, lanes, mac_body, model_packer, pack,
)
from framing_env import (
    CNT_MAC_RX_DATA, CNT_MAC_RX_FCS_ERR, CNT_MAC_RX_RUNT, CNT_RS_SLD_DISCARD, LLID_BCAST, RS_BURST_GAP, RS_RX_LATENCY, START,
    UNIT_RS, crc8, epon_preamble, fcs, llid_bytes, make_frame, rx_burst,
)
from model.gep_model.rs import ACCEPT, LLID_REJECT, SLD_DISCARD

TIMEOUT_US = 2000
CASES = Path(__file__).resolve().parents[1] / "cases" / "sld_patterns.txt"
GAP_BYTES = 12
TAIL = 40


def sld_cases():
    cases = []
    for line in CASES.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, outcome, *tokens = line.split()
            cases.append((name, outcome, tokens))
    return cases


def fill_pattern(tokens, mode, llid):
    """Preamble bytes of a pattern with LL LL and the CRC-8 filled in."""
    ll = iter(llid_bytes(mode, llid))
    out = [next(ll) if t == "LL" else None if t == "CC" else int(t, 16) for t in tokens]
    cc = out.index(None)
    out[cc] = crc8(out[cc - 5:cc])
    return out


def gmii_preamble(mode, llid):
    """The EPON preamble as the GMII carries it, byte 1 being 0x55."""
    return [0x55] + epon_preamble(mode, llid)[1:]


def realigned_preamble(mode, llid):
    body = [0xD5, 0x55, 0x55] + llid_bytes(mode, llid)
    return [0x55] + body + [crc8(body)]


async def bench(dut, offset=200, enabled=()):
    env = DualRateEnv(dut, offset)
    mask = sum(1 << llid for llid in enabled)
    await env.start(link_enabled=mask)
    return env


def window(env):
    return env.cycle - TAIL


def check_all(env, dut, label, enabled=(), gaps=(128, 32), since=0, until=None, run=INFINITE):
    expect = Expect(env, since, window(env) if until is None else until, enabled=enabled,
                    gaps=gaps, run=run)
    expect.check_words(dut._log, label)
    expect.check_meta(dut._log, label)
    expect.check_counters(dut._log, label)
    expect.check_mac(dut._log, label)
    return expect


def outcomes(expect):
    return [f.outcome for f in expect.frames]


def valid_starts(env, since=0):
    """Clocks with a Start word on mac_rx while mac_rx_valid is set."""
    return [c for c in sorted(env.valid) if c >= since and env.valid[c] == 1
            and env.rxc[c] is not None and env.rxc[c] & 1 and env.rxd[c] & 0xFF == START]


def cut_words(env, since=0, until=None):
    until = env.cycle if until is None else until
    return [c for c in sorted(env.valid) if since <= c < until and env.valid[c] == 1
            and (env.rxd[c], env.rxc[c]) == CUT_WORD]


def rs_ids(env, ident, since=0, until=None):
    until = env.cycle if until is None else until
    return [c for c, i, _ in env.rs_cnt if i == ident and since <= c < until]


def first_edge_after(env, time_ps):
    """Index of the first GMII edge after a time."""
    return -(-(time_ps + 1 - env.edges[0][0]) // GMII_PS)


def release_edge(env, cycle):
    """Index of the first GMII edge after the one at which the GMII side leaves a reset that
    an action in the given cycle releases."""
    return first_edge_after(env, env.r0 + CLK_PS * cycle + CLK_PS // 2) + 2


def queue_at_edge(env, index, items):
    """Queue GMII bytes so that the first is sampled at the edge of the given index."""
    position = len(env.edges) + len(env.gmii_bytes)
    assert index >= position, f"edge {index} is already queued or past (at {position})"
    env.gmii(gmii_idle(index - position) + items)


async def select(env, rate, settle=4):
    env.pulse(rate)
    await env.wait(settle)


async def read_path(env):
    value, err = await env.cfg(UNIT_RS, RS_RX_PATH)
    assert err == 0, "RS_RX_PATH answered with an error"
    return value


# Preamble and LLID cases of the interoperability suite on the GMII path

@cocotb.test()
async def test_gmii_sld_patterns(dut):
    """The eight malformed-preamble patterns on the 1 Gb/s path."""
    env = await bench(dut, 200, enabled=(4,))
    await select(env, RATE_1G)
    cases = sld_cases()
    want = []
    for name, outcome, tokens in cases:
        preamble = fill_pattern(tokens, 0, 4)
        frame = make_frame(80, rng=env.rng)
        if name == "h":
            # The MAC takes byte 4 as the SFD, so the FCS covers restored bytes 5 to 8 and on
            whole = [preamble[4], 0x55, 0x55, 0xD5] + frame
            line = list(preamble) + frame + list(fcs(whole))
        else:
            line = frame_line(preamble, frame)
        env.gmii(gmii_frame(line) + gmii_idle(GAP_BYTES + env.rng.randrange(8), env.rng))
        want.append(ACCEPT if outcome == "accept" else SLD_DISCARD)
    dut._log.info(f"driving {len(cases)} preamble patterns on the GMII")
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "SLD patterns", enabled=(4,))
    assert outcomes(expect) == want, f"model outcomes {outcomes(expect)}, suite {want}"
    starts = valid_starts(env)
    assert len(starts) == want.count(ACCEPT), f"{len(starts)} Start words passed up"
    assert all(env.meta[c]["rate"] == RATE_1G for c in starts), "meta_rate of a 1 Gb/s frame"
    discards = rs_ids(env, CNT_RS_SLD_DISCARD)
    assert len(discards) == want.count(SLD_DISCARD), f"{len(discards)} SLD discards counted"


@cocotb.test()
async def test_gmii_llid_filter(dut):
    """The OLT's seven LLID-parsing cases on the 1 Gb/s path."""
    env = await bench(dut, 1400, enabled=(5,))
    await select(env, RATE_1G)
    cases = [(0, LLID_BCAST, 1), (1, LLID_BCAST, 1), (0, 5, 1), (1, 5, 1),
             (0, 9, 0), (1, 9, 0), (0, 200, 0)]
    for mode, llid, _ in cases:
        line = frame_line(gmii_preamble(mode, llid), make_frame(64, rng=env.rng))
        env.gmii(gmii_frame(line) + gmii_idle(30, env.rng))
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "LLID cases", enabled=(5,))
    want = [ACCEPT if accept else LLID_REJECT for _, _, accept in cases]
    assert outcomes(expect) == want, f"model outcomes {outcomes(expect)}, suite {want}"
    got = [(b["llid"], b["accepted"]) for b in env.bursts]
    assert got == [(llid, accept) for _, llid, accept in cases], f"burst events {got}"
    rejects = [(i, l) for _, i, l in env.rs_cnt]
    assert rejects == [(2, llid) for _, llid, accept in cases if not accept], rejects


# Packer cases through the whole receive path

@cocotb.test()
async def test_gmii_length_phases(dut):
    """Frames ending in every lane, the Terminate in lane 0 of the next word among them."""
    env = await bench(dut, 200, enabled=(3, 7))
    await select(env, RATE_1G)
    lanes_seen = set()
    for index in range(16):
        length = 64 + index % LANES + 4 * env.rng.randrange(3)
        llid = env.rng.choice([3, 7, LLID_BCAST])
        preamble = realigned_preamble(0, llid) if index % 5 == 4 else gmii_preamble(0, llid)
        line = frame_line(preamble, make_frame(length - 4, rng=env.rng))
        lanes_seen.add((len(line) - 1) % LANES)
        env.gmii(gmii_frame(line) + gmii_idle(GAP_BYTES + env.rng.randrange(5), env.rng))
    assert lanes_seen == set(range(LANES)), f"last bytes only in lanes {lanes_seen}"
    dut._log.info("16 frames queued, last bytes in every lane, 3 of them realigned")
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "length phases", enabled=(3, 7))
    assert outcomes(expect) == [ACCEPT] * 16, f"model outcomes {outcomes(expect)}"
    assert len(env.rx_frames()) == 16, f"{len(env.rx_frames())} frames delivered"


@cocotb.test()
async def test_gmii_rx_er(dut):
    """RX_ER in the preamble, after it, and on the first byte of a frame."""
    env = await bench(dut, 1400, enabled=(6,))
    await select(env, RATE_1G)
    plan = []
    for position in range(1, 8):
        plan.append(([position], SLD_DISCARD))
    for position in (20, 72, 85, 98, 83):
        plan.append(([position], ACCEPT))
    plan += [([0], None), ([0, 1, 30], None)]
    for errors, _ in plan:
        line = frame_line(gmii_preamble(0, 6), make_frame(90, rng=env.rng))
        env.gmii(gmii_frame(line, errors) + gmii_idle(20, env.rng))
    good = frame_line(gmii_preamble(0, 6), make_frame(70, rng=env.rng))
    env.gmii(gmii_frame(good) + gmii_idle(20, env.rng))
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "RX_ER", enabled=(6,))
    want = [o for _, o in plan if o is not None] + [ACCEPT]
    assert outcomes(expect) == want, f"model outcomes {outcomes(expect)}, expected {want}"
    delivered = env.rx_frames()
    assert [f["err"] for f in delivered] == [1, 1, 1, 1, 1, 0], (
        f"err of delivered frames {[f['err'] for f in delivered]}")

    # An Error 12 bytes after the SFD ends a runt, which the runt row counts first
    ids = [i for _, i, _, _ in env.mac_cnt]
    assert ids == [CNT_MAC_RX_RUNT] + [CNT_MAC_RX_FCS_ERR] * 4 + [CNT_MAC_RX_DATA], ids
    assert len(rs_ids(env, CNT_RS_SLD_DISCARD)) == 7, "SLD discards for RX_ER in the preamble"
    assert len(env.bursts) == 6, f"{len(env.bursts)} burst events, noise frames must give none"


@cocotb.test()
async def test_gmii_false_carrier(dut):
    """One CNT_RS_FALSE_CARRIER per run, two runs in one word, on both selected paths."""
    env = await bench(dut, 200, enabled=(2,))
    await select(env, RATE_1G)
    patterns = [
        gmii_carrier(1), gmii_carrier(6), gmii_carrier(1) + gmii_idle(1) + gmii_carrier(1),
        gmii_carrier(2) + gmii_idle(1) + gmii_carrier(1), gmii_carrier(1) + gmii_idle(2),
    ]
    runs = 0
    for rate in (RATE_1G, RATE_10G):
        if rate == RATE_10G:
            await env.wait_gmii()
            await select(env, RATE_10G)
        for pattern in patterns:
            # Put each pattern at the start of a word: the frame starts the grid
            line = frame_line(gmii_preamble(0, 2), make_frame(64, rng=env.rng))
            pad = -(len(line) + 1) % LANES + 2 * LANES
            env.gmii(gmii_frame(line) + gmii_idle(1 + pad) + pattern + gmii_idle(12))
            runs += sum(1 for before, now in zip([None] + pattern, pattern)
                        if now.er and (before is None or not before.er))
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "false carrier", enabled=(2,))
    words = [w for w in expect.packed if w.runs]
    assert sum(len(w.runs) for w in words) == runs, "model and stimulus disagree on the runs"
    assert sum(1 for w in words if len(w.runs) == 2) == 4, "two-run words in the model"
    counted = rs_ids(env, CNT_RS_FALSE_CARRIER)
    assert len(counted) == runs, f"{len(counted)} false-carrier events, {runs} runs"
    assert all(l == LLID_BCAST for _, i, l in env.rs_cnt if i == CNT_RS_FALSE_CARRIER)
    dut._log.info(f"{runs} runs counted once each, half of them with the 10 Gb/s path selected")


# Receive select

@cocotb.test()
async def test_select_unselected_path(dut):
    """Frames on the path that is not selected never reach mac_rx."""
    env = await bench(dut, 1400, enabled=(1, 2))

    # 10 Gb/s selected, frames on both paths
    for _ in range(4):
        env.gmii(gmii_frame(frame_line(gmii_preamble(0, 2), make_frame(64, rng=env.rng)))
                 + gmii_idle(20, env.rng))
    for _ in range(6):
        env.receive(rx_burst(epon_preamble(0, 1), make_frame(64, rng=env.rng)), idle_after=60)
    await env.wait_gmii()
    await env.wait(40)
    first = len(env.bursts)
    assert [b["llid"] for b in env.bursts] == [1] * 6, f"bursts {env.bursts}"

    # 1 Gb/s selected, frames on both paths
    await select(env, RATE_1G)
    for _ in range(4):
        env.gmii(gmii_frame(frame_line(gmii_preamble(0, 2), make_frame(64, rng=env.rng)))
                 + gmii_idle(20, env.rng))
    for _ in range(20):
        env.receive(rx_burst(epon_preamble(0, 1), make_frame(64, rng=env.rng)), idle_after=30)
    await with_timeout(env.drain(), TIMEOUT_US, "us")
    later = env.bursts[first:]
    assert [b["llid"] for b in later] == [2] * 4, f"bursts after the switch {later}"
    starts = valid_starts(env)
    rates = [env.meta[c]["rate"] for c in starts]
    assert rates == [RATE_10G] * 6 + [RATE_1G] * 4, f"meta_rate of the Start words {rates}"
    check_all(env, dut, "unselected path", enabled=(1, 2))


def pin_of_word(env, start_edge, word):
    """Pin-equivalent clock of a word of the grid that a frame started at an edge."""
    return env.pin_clock(env.edge_time(start_edge + LANES * word + 4))


@cocotb.test()
async def test_select_switch_idle(dut):
    """Switches both ways between frames, at the exact word boundary, and a pulse that names
    the selected path."""
    env = await bench(dut, 200, enabled=(1, 2))

    # 10 Gb/s frames, then a switch to 1 Gb/s that takes a word at exactly its clock. The runs
    # on both sides of the switch stay under both limits, so only the switch marks the frame.
    await env.wait(20)
    line = frame_line(gmii_preamble(0, 2), make_frame(64, rng=env.rng))
    start = env.gmii(gmii_frame(line) + gmii_idle(40))
    switch = up = pin_of_word(env, start, 25)
    for lead in (80, 40):
        env.at(switch - lead, lambda: env.receive(
            rx_burst(epon_preamble(0, 1), make_frame(64, rng=env.rng)), idle_after=10))
    env.pulse(RATE_1G, switch)
    for _ in range(2):
        env.gmii(gmii_frame(frame_line(gmii_preamble(0, 2), make_frame(64, rng=env.rng)))
                 + gmii_idle(16))
    env.gmii(gmii_idle(24))
    await env.wait_gmii()
    await env.wait(60)
    dut._log.info(f"switched to 1 Gb/s in clock {switch}, two 10 Gb/s and two 1 Gb/s frames")

    # A pulse naming the selected path inside a frame and between frames changes nothing
    line = frame_line(gmii_preamble(0, 2), make_frame(200, rng=env.rng))
    start = env.gmii(gmii_frame(line) + gmii_idle(16))
    env.pulse(RATE_1G, pin_of_word(env, start, 10))
    env.gmii(gmii_frame(frame_line(gmii_preamble(0, 2), make_frame(64, rng=env.rng)))
             + gmii_idle(300))
    await env.wait_gmii()

    # Back to 10 Gb/s one clock after a 1 Gb/s word's clock, so that word is still taken, and a
    # pulse naming 10 Gb/s inside the next frame
    start = len(env.edges) + 4
    queue_at_edge(env, start, gmii_frame(frame_line(gmii_preamble(0, 2),
                                                    make_frame(64, rng=env.rng)))
                  + gmii_idle(80))
    switch = down = pin_of_word(env, start, 30) + 1
    env.pulse(RATE_10G, switch)
    env.at(switch + 20, lambda: env.receive(rx_burst(epon_preamble(0, 1),
                                                    make_frame(64, rng=env.rng)),
                                            idle_after=10))
    env.at(switch + 140, lambda: env.receive(rx_burst(epon_preamble(0, 1),
                                                     make_frame(64, rng=env.rng)),
                                             idle_after=40))
    env.pulse(RATE_10G, switch + 28)
    dut._log.info(f"switching back to 10 Gb/s in clock {switch}")
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "switches between frames", enabled=(1, 2))
    ones = [t.pin for t in expect.taken if t.path == RATE_1G]
    assert ones[0] == up and max(ones) == down - 1, "the switches miss the word boundaries"
    firsts = [(b["llid"], b["first"]) for b in env.bursts]
    dut._log.info(f"burst events (LLID, first): {firsts}")
    want = [(1, 1), (1, 0), (2, 1), (2, 0), (2, 0), (2, 0), (2, 1), (1, 1), (1, 0)]
    assert [(f.result.llid, f.first) for f in expect.passed()] == want, "model burst_first"
    assert firsts == want, f"burst_first {firsts}, expected {want}"
    assert not rs_ids(env, CNT_RS_RX_CUT), "a switch between frames counted a cut"
    assert not cut_words(env), "a switch between frames put an Error on mac_rx"


@cocotb.test()
async def test_select_cut(dut):
    """A switch with a frame in progress: FE 07 07 07, CNT_RS_RX_CUT, and the SLD discard of a
    frame cut before its second word."""
    env = await bench(dut, 1400, enabled=(1, 2))

    # Set the grid of 1 Gb/s words with a frame that the select discards
    env.gmii(gmii_frame(frame_line(gmii_preamble(0, 2), make_frame(64, rng=env.rng)))
             + gmii_idle(20))
    await env.wait_gmii()

    # 10 Gb/s frame cut well after its preamble, then one cut after its Start word
    def xgmii_frame(length):
        return rx_burst(epon_preamble(0, 1), make_frame(length, rng=env.rng))

    base = env.cycle + 10
    env.at(base, lambda: env.receive(xgmii_frame(200), idle_after=0))
    env.pulse(RATE_1G, base + 30)
    await env.wait(200)
    env.pulse(RATE_10G)
    await env.wait(40)
    base = env.cycle + 10
    env.at(base, lambda: env.receive(xgmii_frame(200), idle_after=0))
    env.pulse(RATE_1G, base + 1)
    await env.wait(200)

    # 1 Gb/s frame cut well after its preamble, then one cut after its Start word
    for word in (20, 0):
        start = len(env.edges) + 8
        line = frame_line(gmii_preamble(0, 2), make_frame(200, rng=env.rng))
        queue_at_edge(env, start, gmii_frame(line) + gmii_idle(30))
        env.pulse(RATE_10G, pin_of_word(env, start, word) + 3)
        await env.wait_gmii()
        await env.wait(60)
        env.pulse(RATE_1G)
        await env.wait(60)
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "cuts", enabled=(1, 2))
    cuts = [c for q, r, c in expect.changes if c]
    assert len(cuts) == 4, f"the model finds {len(cuts)} cuts"
    assert outcomes(expect) == [ACCEPT, SLD_DISCARD, ACCEPT, SLD_DISCARD], outcomes(expect)
    # The short cuts are discarded whole, so only the two long ones show their Error word
    assert len(cut_words(env)) == 2, f"{len(cut_words(env))} FE 07 07 07 words on mac_rx"
    assert len(rs_ids(env, CNT_RS_RX_CUT)) == 4, "CNT_RS_RX_CUT events"
    assert len(rs_ids(env, CNT_RS_SLD_DISCARD)) == 2, "SLD discards of the short cuts"
    delivered = env.rx_frames()
    assert [f["err"] for f in delivered] == [1, 1], f"cut frames delivered {delivered}"


@cocotb.test()
async def test_burst_gap_1g(dut):
    """RS_BURST_GAP_1G against the 1 Gb/s run, with RS_BURST_GAP set apart."""
    env = await bench(dut, 200, enabled=(3,))
    value, err = await env.cfg(UNIT_RS, RS_BURST_GAP_1G)
    assert (value, err) == (32, 0), f"RS_BURST_GAP_1G reads {value}, err {err}"
    value, err = await env.cfg(UNIT_RS, RS_BURST_GAP)
    assert (value, err) == (128, 0), f"RS_BURST_GAP reads {value}, err {err}"
    await env.cfg(UNIT_RS, RS_BURST_GAP_1G, write=True, wdata=6)
    await env.cfg(UNIT_RS, RS_BURST_GAP, write=True, wdata=2)
    value, _ = await env.cfg(UNIT_RS, RS_BURST_GAP_1G)
    assert value == 6, f"RS_BURST_GAP_1G reads back {value}"
    await select(env, RATE_1G)

    # Gaps in whole words between the Terminate word and the Start word, some unaligned
    length = 72
    terminate_word = length // LANES
    plan = [(4, 0), (5, 0), (6, 0), (7, 0), (6, 3), (7, 1), (3, 2), (40, 0)]
    for gap, skew in plan:
        line = frame_line(gmii_preamble(0, 3), make_frame(length - 12, rng=env.rng))
        assert len(line) == length
        idle = LANES * (terminate_word + 1 + gap) - length + skew
        env.gmii(gmii_frame(line) + gmii_idle(idle, env.rng))
    env.gmii(gmii_frame(frame_line(gmii_preamble(0, 3), make_frame(64, rng=env.rng))))
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "1 Gb/s burst gap", enabled=(3,), gaps=(2, 6))
    want = [1] + [int(gap > 6) for gap, _ in plan]
    model = [f.first for f in expect.passed()]
    assert model == want, f"model burst_first {model}, planned {want}"
    got = [b["first"] for b in env.bursts]
    assert got == want, f"burst_first {got}, expected {want}"


# Timing

async def run_timing(dut, offset):
    env = await bench(dut, offset, enabled=(4,))
    value, _ = await env.cfg(UNIT_RS, RS_RX_LATENCY)
    assert value == RX_LATENCY, f"RS_RX_LATENCY reads {value}"
    await select(env, RATE_1G)
    for index in range(12):
        preamble = realigned_preamble(0, 4) if index % 3 == 1 else gmii_preamble(0, 4)
        line = frame_line(preamble, make_frame(env.rng.randrange(64, 140), rng=env.rng))
        env.gmii(gmii_frame(line) + gmii_idle(GAP_BYTES + env.rng.randrange(6), env.rng))
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, f"1 Gb/s timing at {offset} ps", enabled=(4,))

    # Word spacing on mac_rx from the pins alone
    packed = [w for w in model_packer(env) if w.certain and w.pin + RX_LATENCY < window(env)]
    first = packed[0].pin + RX_LATENCY - 1
    valid = [c for c in range(first, window(env)) if env.valid.get(c) == 1]
    assert len(valid) == len(packed), f"{len(valid)} valid clocks for {len(packed)} words"
    for lane0, word in ((env.cycle_of(w.time_ps - 4 * GMII_PS), w) for w in packed):
        assert word.pin - lane0 in (11, 12), f"pin clock {word.pin}, lane-0 edge in {lane0}"
    starts = valid_starts(env)
    assert len(starts) == 12, f"{len(starts)} Start words"
    for clock in starts:
        assert env.valid.get(clock + 1) == 1, f"Start word at {clock}, no second word after it"
        following = [c for c in valid if c > clock + 1][:3]
        spacing = [b - a for a, b in zip([clock + 1] + following, following)]
        assert spacing == [10, 10, 10], f"words after the Start at {clock} spaced {spacing}"

    # A word leaves on rx_beat two clocks after the third valid word behind it
    beats = {b["cycle"]: b for b in env.rx_beats}
    checked = 0
    for frame in expect.passed():
        if frame.result.realigned:
            continue
        # Take the words before the last beat, whose data are the frame's own bytes
        payload = len(mac_body(frame)[0])
        for index, slot in enumerate(frame.slots[2:], 2):
            if LANES * (index - 1) >= payload:
                break
            later = valid[valid.index(slot) + 3]
            beat = beats.get(later + 2)
            assert beat is not None and not beat["eof"] and beat["data"] == env.rxd[slot], (
                f"word at clock {slot}: no beat with its data at clock {later + 2}")
            checked += 1
    dut._log.info(f"{len(valid)} words, Start and second word adjacent, arrival checked, "
                  f"{checked} beats two clocks after the third valid word behind them")


@cocotb.test()
async def test_timing_1g_early_phase(dut):
    """1 Gb/s words RX_LATENCY after their pin clock, arrival of the DA, edges 0.2 ns after clk."""
    await run_timing(dut, 200)


@cocotb.test()
async def test_timing_1g_late_phase(dut):
    """The same with gmii_rx_clk edges 1.4 ns after clk."""
    await run_timing(dut, 1400)


@cocotb.test()
async def test_timing_10g_unchanged(dut):
    """Every 10 Gb/s word RX_LATENCY after the pins while the GMII carries traffic, before and
    after a visit to the 1 Gb/s path."""
    env = await bench(dut, 1400, enabled=(1, 2))

    def traffic():
        for _ in range(6):
            preamble = env.rng.choice([epon_preamble(0, 1), epon_preamble(0, 9)])
            env.receive(rx_burst(preamble, make_frame(env.rng.randrange(64, 200), rng=env.rng)),
                        idle_after=env.rng.randrange(3, 12))
        for _ in range(3):
            env.gmii(gmii_carrier(2) + gmii_idle(8) + gmii_frame(frame_line(
                gmii_preamble(0, 2), make_frame(64, rng=env.rng))) + gmii_idle(16))

    traffic()
    await env.wait_gmii()
    await env.wait(30)
    await select(env, RATE_1G, settle=100)
    await select(env, RATE_10G, settle=30)
    traffic()
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "10 Gb/s timing", enabled=(1, 2))
    starts = valid_starts(env)
    pins = [c for c, d, k in env.rx_sent if k & 1 and d & 0xFF == START]
    passed = [f.words[0].pin for f in expect.passed() if f.path == RATE_10G]
    assert [p + RX_LATENCY for p in passed] == [s for s in starts if env.meta[s]["rate"] == 0]
    assert len(passed) == 12 and len(pins) == 12, f"{len(passed)} of {len(pins)} frames"
    gaps = [c for c in range(RX_LATENCY, window(env)) if env.valid.get(c) != 1]
    visit = [p + RX_LATENCY for p in range(*expect.changes[0][:1], expect.changes[1][0])]
    assert set(gaps) <= set(visit), f"mac_rx_valid low in 10 Gb/s clocks {sorted(set(gaps) - set(visit))[:4]}"
    dut._log.info(f"mac_rx_valid set in every 10 Gb/s clock, low in {len(gaps)} of the visit")


# Resets

@cocotb.test()
async def test_gmii_reset_mid_frame(dut):
    """A GMII reset alone in mid-frame: cut and counted, RS_RX_PATH, the 10 Gb/s path goes on,
    and a frame at the first edge after the reset ends."""
    env = await bench(dut, 200, enabled=(1, 2))
    assert await read_path(env) == 0, "RS_RX_PATH after reset"
    await select(env, RATE_1G, settle=10)
    assert await read_path(env) == 1, "RS_RX_PATH with the 1 Gb/s path selected"

    # Cut a long frame with a GMII reset, its bytes ending while the reset is held
    line = frame_line(gmii_preamble(0, 2), make_frame(300, rng=env.rng))
    start = env.gmii(gmii_frame(line[:128]))
    assert_at = pin_of_word(env, start, 30)
    env.gmii_reset(assert_at, 40)
    sent = make_frame(120, rng=env.rng)
    env.at(assert_at + 2, lambda: env.send(sent, llid=5))
    await env.wait(assert_at - env.cycle + 8)
    path = await read_path(env)
    assert path == 0b11, f"RS_RX_PATH during the GMII reset reads {path:#x}"

    # A frame whose RX_DV rises on the first edge after the reset ends
    again = frame_line(gmii_preamble(0, 2), make_frame(100, rng=env.rng))
    queue_at_edge(env, release_edge(env, assert_at + 40), gmii_frame(again) + gmii_idle(40))
    await env.wait_gmii()
    await env.wait(30)
    path = await read_path(env)
    assert path == 0b01, f"RS_RX_PATH after the GMII reset reads {path:#x}"

    # The 10 Gb/s path goes on through another GMII reset
    await select(env, RATE_10G, settle=10)
    env.gmii_reset(env.cycle + 5, 30)
    for _ in range(3):
        env.receive(rx_burst(epon_preamble(0, 1), make_frame(64, rng=env.rng)), idle_after=6)
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    cuts = cut_words(env)
    dut._log.info(f"FE 07 07 07 at clocks {cuts}, GMII reset asserted in clock {assert_at}")
    assert len(cuts) == 1, f"{len(cuts)} cut words on mac_rx"
    assert assert_at + RX_LATENCY - 1 <= cuts[0] <= assert_at + 3 + RX_LATENCY, (
        f"cut word at {cuts[0]}, reset asserted in clock {assert_at}")
    counted = rs_ids(env, CNT_RS_RX_CUT)
    assert len(counted) == 1, f"CNT_RS_RX_CUT events in clocks {counted}"
    frames = env.rx_frames()
    assert [f["err"] for f in frames] == [1, 0, 0, 0, 0], f"err of frames {[f['err'] for f in frames]}"
    assert frames[1]["bytes"] == again[8:-4], "frame at the first edge after the reset"
    assert [f["first"]["llid"] for f in frames] == [2, 2, 1, 1, 1]
    fcs_errors = [c for c, i, _, _ in env.mac_cnt if i == CNT_MAC_RX_FCS_ERR]
    assert len(fcs_errors) == 1, f"{len(fcs_errors)} FCS errors for the cut frame"

    # The words that reached mac_rx before the cut are the frame's own
    body = [(START, 1)] + [(0x55, 0)] * 6 + [(0xD5, 0)] + [(b, 0) for b in line[8:]]
    got = [lanes(env.rxd[c], env.rxc[c]) for c in sorted(env.valid)
           if env.valid[c] == 1 and c < cuts[0] and c >= valid_starts(env)[0]]
    flat = [o for word in got for o in word]
    assert flat == body[:len(flat)] and len(flat) >= 4 * 28, (
        f"{len(flat)} bytes on mac_rx before the cut differ from the frame's")
    wire = env.tx_wire_frames()
    assert len(wire) == 1 and wire[0]["start"] > assert_at, "no frame sent during the GMII reset"
    tx_bytes = [b for b, c in wire[0]["octets"][8:] if not c][:len(sent)]
    assert tx_bytes == sent, "frame sent during the GMII reset differs"
    # The pages do not say whether a GMII reset sets the run to infinite, so leave it open
    check_all(env, dut, "after the GMII reset", enabled=(1, 2), since=assert_at + 41, run=None)


@cocotb.test()
async def test_core_reset_fifo(dut):
    """A core reset with a 1 Gb/s frame in the FIFO loses it without a count, and a frame at
    the first edge after core_ready is received whole."""
    env = await bench(dut, 1400, enabled=(2,))
    await select(env, RATE_1G, settle=10)
    line = frame_line(gmii_preamble(0, 2), make_frame(200, rng=env.rng))
    start = env.gmii(gmii_frame(line) + gmii_idle(20))
    reset_at = pin_of_word(env, start, 12) - 1
    env.core_reset(reset_at, 6, 12)
    await env.wait(reset_at + 6 - env.cycle + 2)
    path = await read_path(env)
    assert path == 0b10, f"RS_RX_PATH before core_ready reads {path:#x}"
    await env.wait(reset_at + 18 - env.cycle + 1)
    env.pulse(RATE_1G)
    again = frame_line(gmii_preamble(0, 2), make_frame(90, rng=env.rng))
    env.gmii(gmii_frame(again) + gmii_idle(30))
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    assert not rs_ids(env, CNT_RS_RX_CUT), "the core reset counted a cut"
    frames = env.rx_frames(since=reset_at)
    assert [f["bytes"] for f in frames] == [again[8:-4]], "frames after the core reset"
    later = [b for b in env.bursts if b["cycle"] > reset_at]
    assert [b["first"] for b in later] == [1], f"burst events after the core reset {later}"
    since = reset_at + 6 + 12 + 2
    check_all(env, dut, "after the core reset", enabled=(2,), since=since)


@cocotb.test()
async def test_first_edge_after_reset(dut):
    """RX_DV rising on the first edge after each reset ends, and RX_DV already high at the
    release."""
    env = await bench(dut, 200, enabled=(2,))
    await select(env, RATE_1G, settle=10)

    # GMII reset with RX_DV high through its release, then one that rises on the first edge
    env.gmii_reset(env.cycle + 4, 30)
    await env.wait(6)
    early = frame_line(gmii_preamble(0, 2), make_frame(120, rng=env.rng))
    env.gmii(gmii_frame(early) + gmii_idle(40))
    await env.wait_gmii()
    await env.wait(20)
    assert_at = env.cycle + 4
    env.gmii_reset(assert_at, 30)
    whole = frame_line(gmii_preamble(0, 2), make_frame(80, rng=env.rng))
    queue_at_edge(env, release_edge(env, assert_at + 30), gmii_frame(whole) + gmii_idle(40))
    await env.wait_gmii()

    # Core reset, then a frame on the first edge after core_ready
    cycle = env.cycle + 10
    env.core_reset(cycle, 5, 8)
    env.pulse(RATE_1G, cycle + 14)
    after = frame_line(gmii_preamble(0, 2), make_frame(80, rng=env.rng))
    queue_at_edge(env, release_edge(env, cycle + 13), gmii_frame(after) + gmii_idle(40))
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    frames = env.rx_frames()
    got = [f["bytes"] for f in frames]
    assert got == [whole[8:-4], after[8:-4]], f"{len(got)} frames delivered, expected 2"
    assert all(f["err"] == 0 for f in frames), "errored frame after a reset"
    assert not env.rs_cnt, f"gep_rs counted {env.rs_cnt}"
    check_all(env, dut, "first edges after resets", enabled=(2,), since=cycle + 5 + 8 + 2)


@cocotb.test()
async def test_select_meets_gmii_reset(dut):
    """An rx_sel pulse around the arrival of a GMII reset at the core side, one clock apart:
    the frame in progress is ended once and counted once."""
    env = await bench(dut, 1400, enabled=(2,))
    for offset in range(-2, 7):
        await select(env, RATE_1G, settle=20)
        since = env.cycle
        line = frame_line(gmii_preamble(0, 2), make_frame(160, rng=env.rng))
        start = env.gmii(gmii_frame(line) + gmii_idle(20))
        reset_at = pin_of_word(env, start, 24)
        env.gmii_reset(reset_at, 20)
        env.pulse(RATE_10G, reset_at + offset)
        await env.wait_gmii()
        await env.wait(60)
        until = env.cycle
        cuts = cut_words(env, since, until)
        counted = rs_ids(env, CNT_RS_RX_CUT, since, until)
        dut._log.info(f"pulse {offset:+d} clocks from the reset: cut words {cuts}, "
                      f"events {counted}")
        assert len(cuts) == 1, f"pulse {offset:+d}: {len(cuts)} cut words on mac_rx"
        assert len(counted) == 1, f"pulse {offset:+d}: {len(counted)} CNT_RS_RX_CUT events"
        frames = env.rx_frames(since=since)
        assert [f["err"] for f in frames] == [1], f"pulse {offset:+d}: frames {frames}"
    fcs_errors = [c for c, i, _, _ in env.mac_cnt if i == CNT_MAC_RX_FCS_ERR]
    assert len(fcs_errors) == 9, f"{len(fcs_errors)} FCS errors for 9 cut frames"


# Random windows

def random_frame(env, rate):
    """One frame of either path with a random LLID, preamble fault, FCS or RX_ER."""
    rng = env.rng
    llid = rng.choice([1, 2, 3, 9, LLID_BCAST])
    frame = make_frame(rng.randrange(64, 260), rng=rng)
    if rng.random() < 0.15:
        preamble = realigned_preamble(0, llid)
    else:
        preamble = gmii_preamble(rng.randrange(2), llid)
    if rng.random() < 0.1:
        preamble[-1] ^= 0x21
    line = frame_line(preamble, frame, good_fcs=rng.random() > 0.1)
    if rate == RATE_1G:
        errors = [rng.randrange(len(line))] if rng.random() < 0.1 else []
        return gmii_frame(line, errors), len(line)
    octets = [(START, 1)] + [(b, 0) for b in line[1:]] + [(0xFD, 1)]
    return octets, len(line)


def noise(env, rate):
    rng = env.rng
    if rate == RATE_1G:
        return gmii_carrier(rng.randrange(1, 4)) + gmii_idle(rng.randrange(6, 20), rng)
    return [(rng.randrange(256), rng.randrange(2)) for _ in range(4 * rng.randrange(1, 6))]


@cocotb.test()
async def test_random_windows(dut):
    """Random windows of both rates: frames on the selected path, noise on the other, and
    switches that sometimes cut the last frame of a window."""
    env = await bench(dut, 1400, enabled=(1, 2, 3))
    rng = env.rng
    cuts = 0
    for index in range(14):
        rate = rng.choice([RATE_10G, RATE_1G])
        other = RATE_1G - rate
        await env.wait_gmii()
        await env.wait(30)
        q = env.pulse(rate, env.cycle + 2)

        # Noise on the other path, ending well inside a window that no switch cuts
        cut = rng.random() < 0.35
        for _ in range(0 if cut else rng.randrange(3)):
            if other == RATE_1G:
                env.gmii(noise(env, other))
            else:
                env.rx_words.extend(
                    [pack(item) for item in zip(*[iter(noise(env, other))] * LANES)])

        # Frames on the selected path after the sync time, the last one maybe cut
        count = rng.randrange(1, 4)
        free = q + 20
        for number in range(count):
            octets, length = random_frame(env, rate)
            last = number == count - 1
            if rate == RATE_1G:
                start = max(len(env.edges) + len(env.gmii_bytes),
                            first_edge_after(env, env.r0 + CLK_PS * free))
                queue_at_edge(env, start, octets + gmii_idle(rng.randrange(12, 40), rng))
                if last and cut:
                    env.pulse(other, pin_of_word(env, start, rng.randrange(length // 4))
                              + rng.randrange(10))
            else:
                at = max(free, env.cycle + 2 + len(env.rx_words))
                gap = rng.randrange(3, 30)
                env.at(at, lambda o=octets, g=gap: env.receive(o, idle_after=g))
                free = at + -(-len(octets) // LANES) + gap
                if last and cut:
                    env.pulse(other, at + rng.randrange(1, length // 4 + 1))
        cuts += int(cut)
        dut._log.info(f"window {index}: {count} frames at "
                      f"{'1 Gb/s' if rate else '10 Gb/s'} from clock {q}"
                      f"{', last one cut' if cut else ''}")
    await with_timeout(env.drain(), TIMEOUT_US, "us")

    expect = check_all(env, dut, "random windows", enabled=(1, 2, 3))
    made = sum(1 for _, _, c in expect.changes if c)
    counted = rs_ids(env, CNT_RS_RX_CUT)
    assert len(counted) == made, f"{len(counted)} cuts counted, the model gives {made}"
    kinds = {f.outcome for f in expect.frames}
    dut._log.info(f"{len(expect.frames)} frames ({sorted(kinds)}), {made} of {cuts} planned "
                  f"cuts caught a frame in progress")
