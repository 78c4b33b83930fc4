# OLT downstream path tests

import cocotb
from cocotbext.axi import AxiStreamFrame

from env.bench import BROADCAST_LLID, run
from env.cover import cover
from env.downstream import Downstream
from env.responder import register_links
from model.gep_model import frames

FEC_NUM = 32
FEC_DEN = 223
LATENCY_TARGET = 24
UNICAST_LINKS = 16

# Worst latency of each latency test run in this module, for the summary line
worst_latency = {}


async def quiet_upstream(bench):
    """Stop discovery and polling so that no MPCPDU shares the line."""
    await bench.write("CTRL", 0, unit="dba")


async def set_stretch(bench, numerator, denominator):
    await bench.write("MAC_IPG_NUM", numerator)
    await bench.write("MAC_IPG_DEN", denominator)


async def drain(bench, limit=200000, idle_clocks=600):
    """Wait until the transmitter has been idle for a while."""
    await bench.wait_for(lambda: bench.xgmii_tx.frame is None and bench.need_ingress().idle()
                         and bench.xgmii_tx.idle_words > idle_clocks, limit, "downstream drain")


def runs(cycles):
    """Compress clock numbers into (first, length) runs."""
    result = []
    for cycle in cycles:
        if result and cycle == result[-1][0] + result[-1][1]:
            result[-1][1] += 1
        else:
            result.append([cycle, 1])
    return [tuple(run) for run in result]


def tag_of(line):
    body = line.body
    return frames.frame_tag(body) if len(body) >= 20 else None


def pauses(rng, busy=0.7, shortest=10, longest=60):
    """Ingress pause pattern: runs of valid beats broken by long gaps."""
    while True:
        for _ in range(rng.randint(5, 80)):
            yield False
        if rng.random() < busy:
            for _ in range(rng.randint(shortest, longest)):
                yield True


@cocotb.test()
async def test_random_frames(dut):
    """Random 64 to 1518-byte frames to several LLIDs and broadcast, byte for byte."""

    async def body(bench):
        # Program the stretch while the line is idle, so the accumulator starts from zero
        await quiet_upstream(bench)
        await bench.clocks(2000)
        await drain(bench)
        await set_stretch(bench, FEC_NUM, FEC_DEN)
        bench.xgmii_tx.clear()
        responder, llids = await register_links(bench, 3)
        scoreboard = Downstream(bench, FEC_NUM, FEC_DEN)
        targets = llids + [BROADCAST_LLID]
        count = 80
        bench.say(f"sending {count} frames to LLIDs {targets}")
        for index in range(count):
            llid = bench.rng.choice(targets)
            await scoreboard.send(llid, bench.rng.randint(60, 1514))
            if index % 20 == 19:
                bench.say(f"{index + 1} frames given to the ingress")
        await drain(bench)
        complete, cut, missing = scoreboard.check()
        bench.say(f"{len(complete)} frames matched the model, {len(missing)} missing")
        bench.check(not missing, f"{len(missing)} frames never left, first {missing[:3]}")
        for llid in targets:
            bench.check(any(tag[0] == llid & 0xFFFF for tag in complete),
                        f"no frame to LLID {llid:#x} (cover point)")
            cover("olt_ds_llid_served", any(tag[0] == llid & 0xFFFF for tag in complete))

    await run(dut, body, watchdog_cycles=500000)


@cocotb.test()
async def test_latency(dut):
    """First AXI beat to XGMII Start on an empty queue, at most 24 clocks."""

    async def body(bench):
        await quiet_upstream(bench)
        await bench.clocks(2000)
        scoreboard = Downstream(bench)
        bench.xgmii_tx.clear()
        samples = []
        for trial in range(12):
            mark_in = len(bench.ingress_handshakes)
            mark_out = len(bench.xgmii_tx.frames)
            await scoreboard.send(BROADCAST_LLID, bench.rng.choice([60, 200, 1514]))
            await bench.wait_for(lambda: len(bench.xgmii_tx.frames) > mark_out, 5000,
                                 f"latency trial {trial}")
            first_beat = bench.ingress_handshakes[mark_in][0]
            start = bench.xgmii_tx.frames[mark_out].start_cycle
            samples.append(start - first_beat)
            await bench.clocks(300)
        worst = max(samples)
        worst_latency["broadcast"] = worst
        bench.record("downstream_latency_clocks_worst", worst)
        cover("olt_ds_latency_sampled", len(samples) >= 12)
        bench.say(f"downstream latency in clocks: {samples}, worst {worst}, "
                  f"target {LATENCY_TARGET}")
        bench.check(worst <= LATENCY_TARGET, f"downstream latency {worst} clocks exceeds "
                                             f"the target of {LATENCY_TARGET}")
        complete, _, missing = scoreboard.check()
        bench.check(not missing, f"{len(missing)} latency frames missing, first {missing[:3]}")

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_line_rate(dut):
    """Back-to-back minimum then maximum frames leave with exactly the stretched gap."""

    async def body(bench):
        await quiet_upstream(bench)
        await set_stretch(bench, FEC_NUM, FEC_DEN)
        await bench.clocks(2000)
        scoreboard = Downstream(bench, FEC_NUM, FEC_DEN)
        bench.xgmii_tx.clear()
        plan = [60] * 150 + [1514] * 30 + [60, 1514] * 10
        bench.say(f"offering {len(plan)} frames back to back")
        for length in plan:
            scoreboard.next_frame(BROADCAST_LLID, length)
        mark = len(bench.ingress_handshakes)
        for (llid, sequence), frame in list(scoreboard.sent.items()):
            bench.need_ingress().send_nowait(AxiStreamFrame(frame, tuser=BROADCAST_LLID))
        await drain(bench, limit=300000)

        # Find the first ingress beat of every frame
        queued = dict(zip(scoreboard.sent, bench.ingress_starts(mark)))

        lines = bench.xgmii_tx.frames
        complete, cut, missing = scoreboard.check(lines, exact_gaps=queued)
        bench.check(not missing, f"{len(missing)} frames missing at line rate, first {missing[:3]}")
        cover("olt_ds_back_to_back", not missing and len(complete) == len(scoreboard.sent))
        if len(lines) > 1:
            used = lines[-1].end_cycle - lines[0].start_cycle + 1
            bench.record("line_rate_clocks", f"{used} for {len(lines)} frames")

    await run(dut, body, watchdog_cycles=400000)


@cocotb.test()
async def test_underrun(dut):
    """Gaps in tvalid inside cut-through frames end them with an Error and are counted."""

    async def body(bench):
        await quiet_upstream(bench)
        await bench.clocks(2000)
        scoreboard = Downstream(bench)
        bench.xgmii_tx.clear()
        before = await bench.counter("CNT_MAC_TX_UNDERRUN")
        bench.need_ingress().set_pause_generator(pauses(bench.rng))
        count = 40
        bench.say(f"sending {count} frames with random tvalid gaps")
        for index in range(count):
            await scoreboard.send(BROADCAST_LLID, bench.rng.randint(300, 1514))
            await bench.clocks(bench.rng.randint(0, 200))
        await drain(bench, limit=300000)
        bench.need_ingress().set_pause_generator(None)
        bench.need_ingress().pause = False
        complete, cut, missing = scoreboard.check(allow_underrun=True)
        after = await bench.counter("CNT_MAC_TX_UNDERRUN")
        bench.say(f"{len(complete)} frames whole, {len(cut)} cut by an underrun")
        bench.check(after - before == len(cut), f"CNT_MAC_TX_UNDERRUN moved by {after - before}, "
                                                f"{len(cut)} frames were cut on the line")
        bench.check(len(cut) > 0, "no underrun happened (cover point)")
        cover("olt_ds_underrun", len(cut) > 0)
        bench.check(not missing, f"{len(missing)} frames never reached the line, "
                                 f"first {missing[:3]}")

        # Send clean frames after the underruns
        mark = len(bench.xgmii_tx.frames)
        for _ in range(5):
            await scoreboard.send(BROADCAST_LLID, bench.rng.randint(60, 1514))
        await drain(bench)
        tail = bench.xgmii_tx.frames[mark:]
        bench.check(len(tail) == 5 and not any(line.error for line in tail),
                    "frames after the underruns are not all whole")

    await run(dut, body, watchdog_cycles=400000)


@cocotb.test()
async def test_drops_xoff(dut):
    """Drop, XOFF and XON thresholds of the broadcast queue behind a 2 Gb/s shaper."""

    async def body(bench):
        await quiet_upstream(bench)
        rate = 4096
        inverse = -(-(1 << 18) // rate)
        await bench.table(4, 0, BROADCAST_LLID, write=True,
                          data=2000 | (rate << 16) | (inverse << 32) | (4000 << 48))
        await bench.write("DSQ_BCAST_DROP", 24)
        await bench.write("DSQ_BCAST_XOFF", 12)
        await bench.write("DSQ_BCAST_XON", 4)
        scoreboard = Downstream(bench)
        bench.xgmii_tx.clear()
        drops_before = await bench.counter("CNT_DSQ_DROP")
        count = 30
        bench.say(f"offering {count} frames of 1000 bytes to a 2 Gb/s broadcast shaper")
        for _ in range(count):
            await scoreboard.send(BROADCAST_LLID, 1000)
        await drain(bench, limit=100000, idle_clocks=3000)
        complete, cut, missing = scoreboard.check()
        drops = await bench.counter("CNT_DSQ_DROP") - drops_before
        bench.say(f"{len(complete)} frames sent, {len(cut)} cut, {drops} dropped, "
                  f"xoff events {[(c, s) for c, l, s in bench.xoff_events]}, "
                  f"ingress stalls (first clock, length) {runs(bench.ingress_stalls)}")
        for line in bench.xgmii_tx.frames:
            if line.error:
                bench.say(f"frame {tag_of(line)} cut on the line from clock {line.start_cycle} "
                          f"to {line.end_cycle}, {len(line.data) - 7} bytes before the Error")
        bench.check(len(complete) + drops == count,
                    f"{len(complete)} sent and {drops} dropped of {count} offered")
        bench.check(len(missing) == drops, f"{len(missing)} frames missing, {drops} counted")
        bench.check(drops > 0, "no frame was dropped at the threshold (cover point)")
        cover("olt_ds_drop_threshold", drops > 0)
        states = [state for _, llid, state in bench.xoff_events if llid == BROADCAST_LLID]
        cover("olt_ds_xoff", 1 in states)
        cover("olt_ds_xon", 0 in states)
        bench.check(states[:1] == [1], f"first flow-control event {states[:1]}, XOFF expected")
        bench.check(all(a != b for a, b in zip(states, states[1:])),
                    f"XOFF and XON do not alternate: {states}")
        bench.check(states[-1:] == [0], "the queue drained without a final XON")
        kept = [tag[1] for tag in complete]
        bench.check(kept == sorted(kept), "frames left out of order")

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_closed_queue(dut):
    """Frames to an LLID that never registered are dropped and counted."""

    async def body(bench):
        await quiet_upstream(bench)
        scoreboard = Downstream(bench)
        bench.xgmii_tx.clear()
        llid = 7
        before = await bench.counter("CNT_DSQ_DROP", llid)
        for _ in range(3):
            await scoreboard.send(llid, bench.rng.randint(60, 600))
        await scoreboard.send(BROADCAST_LLID, 100)
        await drain(bench)
        after = await bench.counter("CNT_DSQ_DROP", llid)
        complete, _, missing = scoreboard.check()
        bench.check(after - before == 3, f"CNT_DSQ_DROP of LLID {llid} moved by {after - before}")
        cover("olt_ds_closed_queue", after - before == 3)
        bench.check([tag[0] for tag in complete] == [BROADCAST_LLID],
                    f"frames sent: {complete}, only the broadcast one expected")

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_latency_unicast(dut):
    """First AXI beat to XGMII Start on an empty unicast queue of 16 links, at most 24 clocks."""

    async def body(bench):
        _, llids = await register_links(bench, UNICAST_LINKS, limit=400000)
        bench.check(len(set(llids)) == UNICAST_LINKS, f"registered LLIDs {llids}")

        # Stop the allocator and let the last GATEs leave, so that only the
        # measured frames use the line and the broadcast queue stays idle
        await quiet_upstream(bench)
        await bench.clocks(2000)
        await drain(bench)
        scoreboard = Downstream(bench)
        bench.xgmii_tx.clear()

        samples = {}
        sizes = [60, 200, 1514]
        bench.say(f"measuring {len(sizes) * len(llids)} frames to empty unicast queues of "
                  f"LLIDs {llids}, sizes {sizes}")
        plan = [(llid, sizes[(index + turn) % len(sizes)])
                for turn in range(len(sizes)) for index, llid in enumerate(llids)]
        for trial, (llid, size) in enumerate(plan):
            mark_in = len(bench.ingress_handshakes)
            mark_out = len(bench.xgmii_tx.frames)
            await scoreboard.send(llid, size)
            await bench.wait_for(lambda: len(bench.xgmii_tx.frames) > mark_out, 5000,
                                 f"unicast latency trial {trial}")
            await bench.clocks(300)
            line = bench.xgmii_tx.frames[mark_out]
            tag = tag_of(line)
            if bench.check(tag == (llid, scoreboard.sequence),
                           f"trial {trial}: the first frame on the line carries tag {tag}, "
                           f"the measured frame is {(llid, scoreboard.sequence)}"):
                latency = line.start_cycle - bench.ingress_handshakes[mark_in][0]
                samples.setdefault(size, []).append((llid, latency))

        for size, values in samples.items():
            bench.say(f"{size}-byte frames, latency in clocks by LLID: "
                      f"{', '.join(f'{llid}: {clocks}' for llid, clocks in values)}")
        measured = [clocks for values in samples.values() for _, clocks in values]
        bench.check(len(measured) == len(plan), f"{len(measured)} of {len(plan)} trials measured")
        if measured:
            worst = max(measured)
            worst_latency["unicast"] = worst
            bench.record("downstream_latency_unicast_clocks_worst", worst)
            bench.check(worst <= LATENCY_TARGET, f"unicast downstream latency {worst} clocks "
                                                 f"exceeds the target of {LATENCY_TARGET}")
        broadcast = worst_latency.get("broadcast")
        bench.say(f"downstream latency, worst of each test: broadcast "
                  f"{'not measured in this run' if broadcast is None else f'{broadcast} clocks'}"
                  f", unicast {worst_latency.get('unicast')} clocks, target {LATENCY_TARGET}")
        complete, _, missing = scoreboard.check()
        bench.check(not missing, f"{len(missing)} unicast frames missing, first {missing[:3]}")

    await run(dut, body, watchdog_cycles=700000)
