# OLT downstream queue refill tests

import cocotb
from cocotb.triggers import FallingEdge
from cocotbext.axi import AxiStreamFrame

from env.bench import BROADCAST_LLID, CheckFailure, run
from env.cover import cover
from env.downstream import DECISION_CLOCKS, ERROR_CHARACTER, Downstream
from env.responder import register_links
from model.gep_model import frames, ipg

FEC = (32, 223)
NO_STRETCH = (0, 1)
LATENCY_TARGET = 24
CELL_WORDS = 32
SHORT_LIMIT = 300

# First beat of the next frame against the end of the previous frame's minimum
# gap, in clocks, for frames that follow a frame read as it was written and
# for frames that follow a short frame written behind a long one
CHAIN_OFFSETS = range(-32, 5)
PAIR_OFFSETS = range(-40, 5)


async def quiet_upstream(bench):
    await bench.write("CTRL", 0, unit="dba")


async def drain(bench, limit=200000, idle_clocks=600):
    await bench.wait_for(lambda: bench.xgmii_tx.frame is None and bench.need_ingress().idle()
                         and bench.xgmii_tx.idle_words > idle_clocks, limit, "downstream drain")


async def set_stretch(bench, stretch):
    # Write the numerator as 0 first, which clears the accumulator, so the model starts at 0
    numerator, denominator = stretch
    await bench.write("MAC_IPG_NUM", 0)
    await bench.write("MAC_IPG_DEN", denominator)
    await bench.write("MAC_IPG_NUM", numerator)


async def quiet_links(bench, count):
    """Register links, then stop the allocator so that no MPCPDU shares the line."""
    _, llids = await register_links(bench, count)
    bench.check(len(set(llids)) == count and None not in llids, f"registered LLIDs {llids}")
    await quiet_upstream(bench)
    await bench.clocks(2000)
    await drain(bench)
    return llids


def near_cell_end(rng, low, high):
    """Length after which a frame packed behind it starts 1 to 6 words before a cell end."""
    while True:
        words = rng.randrange(low // 8, high // 8 + 1)
        if words % CELL_WORDS >= CELL_WORDS - 6:
            length = 8 * words - rng.randint(0, 7)
            if low <= length <= high:
                return length


def any_length(rng, low, high):
    return near_cell_end(rng, low, high) if rng.random() < 0.5 else rng.randint(low, high)


def chain_plan(rng, llids):
    """Each frame waits for the previous one to be read, then enters at an offset."""
    offsets = list(CHAIN_OFFSETS)
    rng.shuffle(offsets)
    plan = [(llids[0], any_length(rng, 200, 1514), None)]
    for index, offset in enumerate(offsets, start=1):
        plan.append((llids[index % len(llids)], any_length(rng, 200, 1514), offset))
    return plan


def pair_plan(rng, llids):
    """A long frame with a short one queued behind it, the next long frame at an offset."""
    offsets = list(PAIR_OFFSETS)
    rng.shuffle(offsets)
    plan = []
    for offset in [None] + offsets:
        index = len(plan)
        plan.append((llids[index % len(llids)], rng.randint(600, 1514), offset))
        plan.append((llids[(index + 1) % len(llids)], any_length(rng, 60, SHORT_LIMIT), None))
    return plan


def line_starts(bench):
    starts = [line.start_cycle for line in bench.xgmii_tx.frames]
    if bench.xgmii_tx.frame is not None:
        starts.append(bench.xgmii_tx.frame.start_cycle)
    return starts


def gap_end(starts, given):
    """Clock of the earliest Start after the last frame given, from the Starts seen
    and, for frames not yet on the line, from the gap they are owed."""
    if not starts:
        return None
    earliest = None
    for index, (wire, extra) in enumerate(given):
        if index < len(starts):
            start = starts[index]
        elif earliest is not None:
            start = earliest
        else:
            return None
        earliest = start + ipg.frame_words(wire) - 1 + ipg.MIN_IDLE_WORDS + extra + 1
    return earliest


async def wait_offset(bench, given, offset, limit=20000):
    """Return at the falling edge two clocks before the planned first beat.

    The source drives a frame queued there at the next edge, so the first beat
    is taken at the edge after it when tready is high."""
    first = bench.cycle
    while True:
        await FallingEdge(bench.dut.clk)
        earliest = gap_end(line_starts(bench), given)
        if earliest is not None and bench.cycle >= earliest + offset - 2:
            return
        if bench.cycle - first > limit:
            raise CheckFailure(f"the line did not reach frame {len(given)} within {limit} clocks")


async def play(bench, scoreboard, plan, stretch):
    """Give each planned frame to the ingress at its time, then wait for the line to drain."""
    given = []
    placement = ipg.IpgStretch(*stretch)
    for llid, length, offset in plan:
        body = scoreboard.next_frame(llid, length)
        if offset is not None:
            await wait_offset(bench, given, offset)
        bench.need_ingress().send_nowait(AxiStreamFrame(body, tuser=llid))
        wire = len(frames.wire_frame(body))
        given.append((wire, placement.after_frame(wire)))
    await drain(bench, limit=400000)


def describe(bench, name, scoreboard, spans, wanted):
    """Say where each wanted line frame came from, for the failure report."""
    entries = dict(zip(scoreboard.sent, spans))
    lines = bench.xgmii_tx.frames
    for index, line in enumerate(lines):
        if not wanted(line):
            continue
        tag = frames.frame_tag(line.body) if len(line.body) >= 20 else None
        previous = lines[index - 1] if index else None
        before = frames.frame_tag(previous.body) if previous and len(previous.body) >= 20 \
            else None
        first, last = entries.get(tag, (None, None))
        length = len(scoreboard.sent[tag]) if tag in scoreboard.sent else None
        bench.say(f"{name}: frame {tag} of {length} bytes, ingress beats {first} to {last}, "
                  f"Start {line.start_cycle} after {line.idle_before} idle words, end in "
                  f"clock {line.end_cycle} after {len(line.data) - 7} bytes; previous frame "
                  f"{before} of {len(scoreboard.sent.get(before, b''))} bytes, ingress "
                  f"{entries.get(before)}, line {previous.start_cycle if previous else None} "
                  f"to {previous.end_cycle if previous else None}")


def offsets_seen(bench, scoreboard, queued, stretch):
    """Offset of every frame's first beat from the end of the previous frame's
    minimum gap, with its idle words over that minimum, its latency and whether
    the frame before it was cut by an underrun."""
    model = ipg.IpgStretch(*stretch)
    result = []
    previous = None
    for line in bench.xgmii_tx.frames:
        tag = frames.frame_tag(line.body) if len(line.body) >= 20 else None
        if previous is not None and tag in queued:
            least = ipg.MIN_IDLE_WORDS + previous[1]
            earliest = previous[0] + least + 1
            result.append((tag, queued[tag] - earliest, line.idle_before - least,
                           line.start_cycle - queued[tag], previous[2]))
        length = len(line.data) - 7
        cut = line.error and line.ended_by == ERROR_CHARACTER
        if cut:
            length = ipg.underrun_length(length // 4)
        previous = (line.end_cycle, model.after_frame(length), cut)
    return result


async def refill_phase(bench, name, llids, stretch, plans):
    """Run the planned frames at one stretch and check them against the rules."""
    await drain(bench)
    await set_stretch(bench, stretch)
    bench.xgmii_tx.clear()
    scoreboard = Downstream(bench, *stretch)
    mark = len(bench.ingress_handshakes)
    plan = [entry for make in plans for entry in make(bench.rng, llids)]
    bench.say(f"{name}: {len(plan)} frames to LLIDs {llids}, stretch {stretch[0]}/{stretch[1]}")
    await play(bench, scoreboard, plan, stretch)

    # Check bytes, order, the least gap and the exact gap of early frames
    spans = bench.ingress_spans(mark)
    queued = dict(zip(scoreboard.sent, [first for first, _ in spans]))
    complete, cut, missing = scoreboard.check(exact_gaps=queued, allow_underrun=True)
    describe(bench, name, scoreboard, spans, lambda line: line.error)
    bench.say(f"{name}: {len(complete)} frames matched the model, {len(cut)} cut, "
              f"{len(missing)} missing")
    bench.check(not missing, f"{name}: {len(missing)} frames never left, first {missing[:3]}")
    bench.check(not cut, f"{name}: {len(cut)} frames cut on the line, first {cut[:3]}")

    # Report the gap by offset and check the latency behind an ended gap
    samples = offsets_seen(bench, scoreboard, queued, stretch)
    table = {}
    for tag, offset, excess, latency, after_cut in samples:
        table.setdefault(offset, []).append(excess)

        # Skip a frame behind a cut one, whose remaining beats are still read and discarded
        if offset >= 0 and not after_cut:
            bench.check(latency <= LATENCY_TARGET,
                        f"{name}: frame {tag} entered {offset} clocks after the gap ended "
                        f"and started {latency} clocks after its first beat, target "
                        f"{LATENCY_TARGET}")
    bench.say(f"{name}: idle words over the minimum by offset of the first beat: "
              + ", ".join(f"{offset}: {sorted(set(table[offset]))}" for offset in sorted(table)))
    early = [sample for sample in samples if sample[1] <= -DECISION_CLOCKS]
    late = [sample for sample in samples if sample[1] > -DECISION_CLOCKS]
    wrong = [sample for sample in early if sample[2] != 0]
    wrong_tags = {sample[0] for sample in wrong}
    describe(bench, name, scoreboard, spans,
             lambda line: len(line.body) >= 20 and frames.frame_tag(line.body) in wrong_tags)
    bench.say(f"{name}: {len(early)} frames entered in time for the least gap, "
              f"{len(wrong)} of them left later, {len(late)} entered later")
    bench.check(len(early) >= 5 and len(late) >= 5,
                f"{name}: the offsets did not cover both sides of the decision limit "
                f"({len(early)} early, {len(late)} later)")
    if late:
        bench.record(f"refill_{name}_latest_start_clocks",
                     max(sample[3] for sample in late))
    return early, late


@cocotb.test()
async def test_refill_unicast_fec(dut):
    """One unicast queue drains and refills around the end of the FEC-stretched gap."""

    async def body(bench):
        llids = await quiet_links(bench, 1)
        early, _ = await refill_phase(bench, "unicast_fec", llids, FEC, [chain_plan, pair_plan])
        cover("olt_ds_refill_unicast_fec", len(early) >= 5)

    await run(dut, body, watchdog_cycles=700000)


@cocotb.test()
async def test_refill_unicast_no_stretch(dut):
    """One unicast queue drains and refills around the end of the 3-word gap."""

    async def body(bench):
        llids = await quiet_links(bench, 1)
        early, _ = await refill_phase(bench, "unicast_none", llids, NO_STRETCH,
                                      [chain_plan, pair_plan])
        cover("olt_ds_refill_unicast_zero", len(early) >= 5)

    await run(dut, body, watchdog_cycles=700000)


@cocotb.test()
async def test_refill_broadcast_fec(dut):
    """The broadcast queue drains and refills around the end of the FEC-stretched gap."""

    async def body(bench):
        await quiet_upstream(bench)
        await bench.clocks(2000)
        early, _ = await refill_phase(bench, "broadcast_fec", [BROADCAST_LLID], FEC,
                                      [chain_plan, pair_plan])
        cover("olt_ds_refill_broadcast_fec", len(early) >= 5)

    await run(dut, body, watchdog_cycles=400000)


@cocotb.test()
async def test_refill_broadcast_no_stretch(dut):
    """The broadcast queue drains and refills around the end of the 3-word gap."""

    async def body(bench):
        await quiet_upstream(bench)
        await bench.clocks(2000)
        early, _ = await refill_phase(bench, "broadcast_none", [BROADCAST_LLID], NO_STRETCH,
                                      [chain_plan, pair_plan])
        cover("olt_ds_refill_broadcast_zero", len(early) >= 5)

    await run(dut, body, watchdog_cycles=400000)


@cocotb.test()
async def test_refill_two_links_fec(dut):
    """Two unicast LLIDs take turns around the end of the FEC-stretched gap."""

    async def body(bench):
        llids = await quiet_links(bench, 2)
        early, _ = await refill_phase(bench, "alternating_fec", llids, FEC,
                                      [chain_plan, pair_plan])
        cover("olt_ds_refill_two_links_fec", len(early) >= 5)

    await run(dut, body, watchdog_cycles=700000)


@cocotb.test()
async def test_refill_two_links_no_stretch(dut):
    """Two unicast LLIDs take turns around the end of the 3-word gap."""

    async def body(bench):
        llids = await quiet_links(bench, 2)
        early, _ = await refill_phase(bench, "alternating_none", llids, NO_STRETCH,
                                      [chain_plan, pair_plan])
        cover("olt_ds_refill_two_links_zero", len(early) >= 5)

    await run(dut, body, watchdog_cycles=700000)


@cocotb.test()
async def test_back_to_back_no_stretch(dut):
    """Back-to-back frames of one unicast queue and of broadcast leave 3 idle words apart."""

    async def body(bench):
        llids = await quiet_links(bench, 1)
        for name, llid in (("unicast", llids[0]), ("broadcast", BROADCAST_LLID)):
            await drain(bench)
            await set_stretch(bench, NO_STRETCH)
            bench.xgmii_tx.clear()
            scoreboard = Downstream(bench, *NO_STRETCH)
            rng = bench.rng
            lengths = [60] * 60 + [1514] * 10 + [near_cell_end(rng, 60, 1514) for _ in range(30)] \
                + [rng.choice([60, near_cell_end(rng, 60, SHORT_LIMIT), 1514]) for _ in range(40)]
            bench.say(f"{name}: offering {len(lengths)} frames to LLID {llid:#x} back to back")
            mark = len(bench.ingress_handshakes)
            for length in lengths:
                body = scoreboard.next_frame(llid, length)
                bench.need_ingress().send_nowait(AxiStreamFrame(body, tuser=llid))
            await drain(bench, limit=300000)
            queued = dict(zip(scoreboard.sent, bench.ingress_starts(mark)))
            complete, cut, missing = scoreboard.check(exact_gaps=queued)
            bench.say(f"{name}: {len(complete)} frames matched the model, "
                      f"{len(missing)} missing")
            bench.check(not missing, f"{name}: {len(missing)} frames never left, "
                                     f"first {missing[:3]}")
            bench.check(not cut, f"{name}: {len(cut)} frames cut on the line")
            gaps = [line.idle_before for line in bench.xgmii_tx.frames[1:]]
            bench.say(f"{name}: idle words between frames, from {min(gaps)} to {max(gaps)}")
            cover("olt_ds_back_to_back_zero",
                  not missing and len(complete) == len(lengths))

    await run(dut, body, watchdog_cycles=700000)
