# OLT lone queue gap tests

import cocotb
from cocotbext.axi import AxiStreamFrame

from env.bench import run
from env.downstream import DECISION_CLOCKS, Downstream
from env.responder import register_links
from model.gep_model import frames, ipg

# Quanta and frame lengths (DA through FCS), below and at or above the frame
SMALL_PAIRS = [(3, 1681), (33, 1042), (36, 1246), (33, 1488), (31, 1518)]
CONTROL_PAIRS = [(2000, 1681), (2000, 1042), (1518, 1518)]
FRAMES_PER_RUN = 24
RANDOM_PAIRS = 2
SHORTEST = 64
LONGEST = 2000

# Two links: the first runs empty while the second still holds most of its frames
FIRST_LINK_FRAMES = 6
SECOND_LINK_FRAMES = 24
SURVIVOR_GAPS_WANTED = 8

# Hold the line after the first frame until this many frames are in the buffer.
# The ingress is never slower than the line, so every later frame stays ahead.
# The hold must stay well inside the 2,048 TQ that gep_crypt allows from a
# frame's announcement to its departure.
HOLD_FRAMES = 3
HOLD_WORDS = 4000

# Least gap with MAC_IPG_NUM at 0, the three idle words that follow the
# Terminate word with no extra words from the stretch
MIN_GAP = ipg.IpgStretch(0, 1).min_idle_words(LONGEST)


async def quiet_links(bench, count):
    """Register links, then stop the allocator so that no MPCPDU shares the line."""
    _, llids = await register_links(bench, count)
    bench.check(len(set(llids)) == count and None not in llids, f"registered LLIDs {llids}")
    await bench.write("CTRL", 0, unit="dba")
    await bench.clocks(2000)
    await drain(bench)
    return llids


async def drain(bench, limit=400000, idle_clocks=600):
    await bench.wait_for(lambda: bench.xgmii_tx.frame is None and bench.need_ingress().idle()
                         and bench.xgmii_tx.idle_words > idle_clocks, limit, "downstream drain")


async def set_quantum(bench, llid, quantum):
    # Rate, inverse rate and bucket 0 keep the shaper off
    await bench.table(4, 0, llid, write=True, data=quantum)
    entry = await bench.table(4, 0, llid)
    bench.check(entry & 0xFFFF == quantum and entry >> 16 == 0,
                f"shaping entry of LLID {llid} reads {entry:#x}, quantum {quantum} written")


def frames_in(bench, mark):
    return sum(last for _, last in bench.ingress_handshakes[mark:])


def spread(gaps):
    if not gaps:
        return "none"
    return (f"{min(gaps)} to {max(gaps)}, mean {sum(gaps) / len(gaps):.1f}, "
            f"{sum(gap == MIN_GAP for gap in gaps)} of {len(gaps)} at {MIN_GAP}")


async def backlog_run(bench, name, plan):
    """Queue the planned (llid, length) frames behind a held line, then release it.

    Returns the line frames as (tag, line) and the first ingress beat of every tag."""
    await drain(bench)

    # Stretch the gap after the first frame to hold the line, then end it by clearing MAC_IPG_NUM
    longest = max(length for _, length in plan)
    shortest = min(length for _, length in plan)
    hold = -(-4 * HOLD_WORDS // shortest)
    await bench.write("MAC_IPG_NUM", 0)
    await bench.write("MAC_IPG_DEN", 1)
    await bench.write("MAC_IPG_NUM", hold)
    bench.xgmii_tx.clear()
    scoreboard = Downstream(bench)
    mark = len(bench.ingress_handshakes)
    for llid, length in plan:
        body = scoreboard.next_frame(llid, length - 4)
        bench.need_ingress().send_nowait(AxiStreamFrame(body, tuser=llid))
    bench.say(f"{name}: {len(plan)} frames of {shortest} to {longest} bytes queued, "
              f"line held by MAC_IPG_NUM {hold}")
    await bench.wait_for(lambda: frames_in(bench, mark) >= HOLD_FRAMES, 4 * HOLD_WORDS,
                         f"{name}: the ingress to take {HOLD_FRAMES} frames")
    await bench.clocks(DECISION_CLOCKS)
    held = len(bench.xgmii_tx.frames) + (bench.xgmii_tx.frame is not None)
    released = bench.cycle
    await bench.write("MAC_IPG_NUM", 0)
    bench.check(held == 1,
                f"{name}: {held} frames left before the release, the stretched gap did not "
                f"hold the line after the first")

    # Wait for every frame, allowing a gap of one clock per byte
    limit = len(plan) * (2 * longest + 600)
    while len(bench.xgmii_tx.frames) < len(plan) and bench.cycle - released < limit:
        await bench.clocks(64)
    await drain(bench)

    # Check bytes, order and count
    complete, cut, missing = scoreboard.check()
    bench.check(not missing, f"{name}: {len(missing)} frames never left, first {missing[:3]}")
    bench.check(not cut, f"{name}: {len(cut)} frames cut on the line, first {cut[:3]}")
    lines = bench.xgmii_tx.frames
    tags = [frames.frame_tag(line.body) if len(line.body) >= 20 else None for line in lines]
    bench.check(tags == complete and len(lines) == len(plan),
                f"{name}: {len(lines)} frames on the line, {len(complete)} of them matched "
                f"the {len(plan)} sent")
    bench.say(f"{name}: {len(complete)} frames intact and in order, released at clock "
              f"{released}")
    queued = dict(zip(scoreboard.sent, bench.ingress_starts(mark)))
    return list(zip(tags, lines)), queued


def measured_gaps(bench, name, line_frames, queued):
    """Idle words before each line frame from the third on.

    The gap before the second frame is the held one, or the transition to a
    lone LLID. Each measured frame must have reached the ingress one
    scheduling decision before the earliest end of its gap, or the bench did
    not keep the queue backlogged."""
    gaps = []
    late = []
    for index in range(2, len(line_frames)):
        tag, line = line_frames[index]
        previous = line_frames[index - 1][1]
        earliest = previous.end_cycle + MIN_GAP + 1
        if queued.get(tag, earliest) > earliest - DECISION_CLOCKS:
            late.append(tag)
        gaps.append(line.idle_before)
    bench.check(not late, f"{name}: frames {late[:3]} reached the ingress too late to be "
                          f"backlogged, the bench is at fault")
    return gaps


async def lone_pair(bench, llid, quantum, length):
    name = f"q {quantum} F {length}"
    await set_quantum(bench, llid, quantum)
    line_frames, queued = await backlog_run(bench, name, [(llid, length)] * FRAMES_PER_RUN)
    gaps = measured_gaps(bench, name, line_frames, queued)
    bench.say(f"{name}: idle words between frames {gaps}")
    bench.say(f"{name}: {spread(gaps)}")
    wrong = [gap for gap in gaps if gap != MIN_GAP]
    bench.check(len(gaps) == FRAMES_PER_RUN - 2 and not wrong,
                f"{name}: {len(wrong)} of {len(gaps)} gaps of a lone backlogged queue differ "
                f"from {MIN_GAP} idle words ({spread(gaps)})")


@cocotb.test()
async def test_lone_queue_small_quanta(dut):
    """A lone backlogged LLID with quanta below its frame length leaves at the minimum gap."""

    async def body(bench):
        llids = await quiet_links(bench, 1)
        pairs = list(SMALL_PAIRS)
        # Draw quanta of at most a 32nd of the frame, so that a deficit repaid
        # slowly would show in the gap
        for _ in range(RANDOM_PAIRS):
            length = bench.rng.randint(SHORTEST, LONGEST)
            pairs.append((bench.rng.randint(0, length // 32), length))
        bench.say(f"quantum and frame length pairs {pairs}, minimum gap {MIN_GAP} idle words")
        for quantum, length in pairs:
            await lone_pair(bench, llids[0], quantum, length)

    await run(dut, body, watchdog_cycles=1500000)


@cocotb.test()
async def test_lone_queue_control(dut):
    """Control: quanta at or above the frame length leave at the minimum gap."""

    async def body(bench):
        llids = await quiet_links(bench, 1)
        bench.say(f"control pairs {CONTROL_PAIRS}, minimum gap {MIN_GAP} idle words")
        for quantum, length in CONTROL_PAIRS:
            await lone_pair(bench, llids[0], quantum, length)

    await run(dut, body, watchdog_cycles=600000)


async def survivor_run(bench, llids, quanta, length):
    name = f"q {quanta[0]} and {quanta[1]} F {length}"
    for llid, quantum in zip(llids, quanta):
        await set_quantum(bench, llid, quantum)
    plan = []
    for index in range(SECOND_LINK_FRAMES):
        if index < FIRST_LINK_FRAMES:
            plan.append((llids[0], length))
        plan.append((llids[1], length))
    line_frames, queued = await backlog_run(bench, name, plan)

    # Find the link that ran empty first and the frames its partner sent alone
    last = {}
    for index, (tag, _) in enumerate(line_frames):
        if tag is not None:
            last[tag[0]] = index
    emptied = min(last, key=last.get)
    alone = last[emptied] + 1
    survivor = line_frames[alone:]
    order = [tag[0] if tag else None for tag, _ in line_frames]
    bench.say(f"{name}: LLID {emptied} sent its last frame as frame {alone} of "
              f"{len(line_frames)}, order {order}")
    shared = [line.idle_before for _, line in line_frames[2:alone]]
    bench.say(f"{name}: idle words while both were backlogged {shared}")

    # Skip the survivor's first frame alone, which may wait while its visits repay
    # its debt one quantum a turn with no bound on the wait. Its later visits are
    # the only ones listed, so each later frame must follow at the minimum gap.
    gaps = measured_gaps(bench, name, line_frames[alone - 1:], queued)
    transition = line_frames[alone][1].idle_before if alone < len(line_frames) else None
    bench.say(f"{name}: idle words before the survivor's first frame alone {transition}, "
              f"between its later frames {gaps}")
    bench.say(f"{name}: {spread(gaps)}")
    bench.check(len(survivor) >= SURVIVOR_GAPS_WANTED + 1,
                f"{name}: only {len(survivor)} frames left alone, the plan did not leave a "
                f"long enough run")
    wrong = [gap for gap in gaps if gap != MIN_GAP]
    bench.check(not wrong, f"{name}: {len(wrong)} of {len(gaps)} gaps after the other LLID ran "
                           f"empty differ from {MIN_GAP} idle words ({spread(gaps)})")


@cocotb.test()
async def test_lone_queue_after_other_empties(dut):
    """Two LLIDs backlogged at small quanta, one runs empty, the other goes on at the minimum gap."""

    async def body(bench):
        llids = await quiet_links(bench, 2)
        length = bench.rng.randint(512, LONGEST)
        low = bench.rng.randint(1, length // 16)
        runs = [((33, 33), 1042), ((bench.rng.randint(low, 2 * low), low), length)]
        bench.say(f"LLIDs {llids}, quanta and frame lengths {runs}, minimum gap {MIN_GAP} "
                  f"idle words")
        for quanta, frame_length in runs:
            await survivor_run(bench, llids, quanta, frame_length)

    await run(dut, body, watchdog_cycles=800000)
