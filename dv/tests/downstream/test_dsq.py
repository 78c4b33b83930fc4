"""Unit tests of the downstream shared buffer (gep_dsq)."""

from itertools import product

import cocotb
from cocotb.triggers import RisingEdge

from dsq_env import (BCAST, CELL_WORDS, CELLS, CNT_DSQ_DROP, CNT_DSQ_FLUSH,
                     CNT_DSQ_RESET_DISCARD, FIRST_WORD_WRITTEN, FLUSH_AFTER_CLOSE,
                     FLUSH_AFTER_WAIT, KEPT_BOUND, MAX_FRAME,
                     REG_BCAST_STATE, TBL_QUEUE, WRITER_BOUND, QueueModel, DsqBench,
                     first_beat_bound, val)
from env.cover import cover


# Bound every test to a few times its normal length. A hang that fires an
# assertion every cycle runs slowly, so a loose bound costs minutes.
async def bench_up(dut, llids=(), watchdog=20000):
    bench = DsqBench(dut)
    await bench.start(watchdog_cycles=watchdog)
    await bench.open_queues(llids)
    return bench


@cocotb.test()
async def test_dsq_smoke(dut):
    """A few frames to two queues and the broadcast queue leave whole and in order."""
    bench = await bench_up(dut, [1, 2])
    for nbytes in (60, 61, 62, 63, 64, 1, 7, 8, 9, 256, 257, 1514, 2000):
        bench.send(1, nbytes)
        bench.send(2 if nbytes % 2 else BCAST, nbytes)
    await bench.drain()
    delivered = bench.score()
    bench.log.info(f"{delivered} frames delivered, {bench.underruns} underrun cycles")
    bench.check(delivered == 26, f"{delivered} of 26 frames delivered")
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining, {CELLS} expected")
    bench.finish()


@cocotb.test()
async def test_dsq_random(dut):
    """Random traffic, backpressure, close, flush and reopen over 16 LLIDs and broadcast."""
    bench = await bench_up(dut, range(16), watchdog=500000)
    rng = bench.rng
    bench.tx_gap = 0.05
    bench.rd_ready_prob = 0.45
    llids = list(range(16)) + [BCAST]
    closed = set()
    close_count = [0]
    for burst in range(12):
        for _ in range(40):
            llid = rng.choice(llids)
            nbytes = rng.choice([rng.randint(1, 64), rng.randint(60, 1518), rng.randint(1500, MAX_FRAME)])
            bench.send(llid, nbytes)
        # Close or reopen a queue while traffic runs
        for _ in range(rng.randint(0, 3)):
            await bench.clocks(rng.randint(50, 400))
            victim = rng.randrange(16)
            bench.qctl(victim, victim in closed)
            close_count[0] += victim not in closed
            if victim in closed:
                closed.discard(victim)
            else:
                closed.add(victim)
        bench.log.info(f"burst {burst}: {len(bench.sent)} sent, {len(bench.received)} received, "
                       f"closed {sorted(closed)}")
        await bench.clocks(rng.randint(200, 1500))
    await bench.drain(limit=600000)
    for victim in sorted(closed):
        bench.qctl(victim, True)
    await bench.clocks(50)
    delivered = bench.score(flushable=set(range(16)))
    drops = sum(1 for e in bench.cnt_events if e[1] == CNT_DSQ_DROP)
    flushes = [e for e in bench.cnt_events if e[1] == CNT_DSQ_FLUSH]
    bench.log.info(f"{len(bench.sent)} frames sent, {delivered} delivered, {drops} dropped, "
                   f"{len(flushes)} flush events, {len(bench.flushed)} flushed messages, "
                   f"{bench.underruns} underrun cycles")
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining, {CELLS} expected")
    bench.check(drops > 0, "no frame met a closed queue (cover point)")
    bench.check(len(flushes) > 0, "no close found frames to flush (cover point)")
    bench.check(len(bench.flushed) == close_count[0], f"{len(bench.flushed)} flushed messages for "
                                                      f"{close_count[0]} closes")
    bench.finish()


@cocotb.test()
async def test_dsq_line_rate(dut):
    """Ingress and egress keep up with the line at minimum and maximum frames across LLID switches."""
    bench = await bench_up(dut, range(4), watchdog=60000)
    for nbytes, count, wire in ((60, 200, 21), (2000, 24, 506)):
        start_sent = len(bench.sent)
        start_rx = len(bench.received)
        for index in range(count):
            bench.send(index % 4 if index % 3 else BCAST, nbytes)
        await bench.drain()
        sent = bench.sent[start_sent:]
        first = bench.first_beat_cycle[sent[0].ident]
        ingress = (sent[-1].sent_at - first + 1) / count
        rx = bench.received[start_rx:]
        egress = (rx[-1][4] - rx[0][3] + 1) / count
        bench.log.info(f"{nbytes}-byte frames: ingress {ingress:.1f} cycles a frame, egress "
                       f"{egress:.1f}, the line needs {wire}")
        bench.check(ingress <= wire, f"ingress takes {ingress:.1f} cycles per {nbytes}-byte frame")
        bench.check(egress <= wire, f"egress takes {egress:.1f} cycles per {nbytes}-byte frame")
        bench.check(len(rx) == count, f"{len(rx)} of {count} frames left")
    bench.check(bench.underruns == 0, f"{bench.underruns} underrun cycles with a steady host "
                                      f"(cycle, beats into the frame) {bench.underrun_at[:4]}")
    bench.score()
    bench.finish()


@cocotb.test()
async def test_dsq_latency(dut):
    """A frame to an empty queue starts on the read port soon after its first beat (cut-through)."""
    bench = await bench_up(dut, [9])
    worst = 0
    for nbytes in (60, 64, 1514, 2000):
        frame = bench.send(9, nbytes)
        await bench.drain()
        got = [r for r in bench.received if r[1] == frame.payload]
        bench.check(len(got) == 1, "the frame did not leave once")
        if got:
            latency = got[0][3] - bench.first_beat_cycle[frame.ident]
            worst = max(worst, latency)
            bench.log.info(f"{nbytes} bytes: first beat in to first beat out {latency} cycles")
    # Budget: 4 admission, 1 message, 1 request, 4 read start, 3 bank read, 1 output register
    bench.check(worst <= 14, f"latency {worst} cycles, the budget is 14")
    bench.finish()


@cocotb.test()
async def test_dsq_cut_through_pause(dut):
    """A host pause inside a frame read cut-through shows as an underrun, and the bytes stay right."""
    bench = await bench_up(dut, [4])
    frame = bench.send(4, 1200)
    bench.tx_pause_at = (frame.ident, 400)
    await bench.clocks(400)
    bench.check(frame.sent_at is None, "the paused frame finished")
    bench.tx_pause_at = None
    await bench.drain()
    bench.check(bench.underruns > 0, "the reader never caught the writer (cover point)")
    bench.check(bench.score() == 1, "the paused frame did not leave")
    bench.finish()


@cocotb.test()
async def test_dsq_thresholds(dut):
    """Drop, XOFF and XON thresholds of an LLID and of the broadcast queue against the cell model."""
    bench = await bench_up(dut, [3], watchdog=30000)
    for llid, (drop, xoff, xon) in ((3, (6, 4, 2)), (BCAST, (5, 3, 1))):
        await bench.set_thresholds(llid, drop, xoff, xon)
        bench.auto_sched = False
        model = QueueModel()
        expect_xoff = []
        expect_drops = 0
        mark_x = len(bench.xoff_events)
        mark_c = len(bench.cnt_events)
        sizes = [600, 600, 1000, 40, 2000, 600, 600, 300, 1200]
        kept = []
        for nbytes in sizes:
            bench.send(llid, nbytes)
            await bench.drain()
            await bench.clocks(10)
            if model.cells < drop:
                model.write(nbytes)
                kept.append(nbytes)
                if not model.xoff and model.cells >= xoff:
                    model.xoff = True
                    expect_xoff.append(1)
            else:
                expect_drops += 1
        drops = [e for e in bench.cnt_events[mark_c:] if e[1] == CNT_DSQ_DROP]
        bench.check(len(drops) == expect_drops, f"LLID {llid:#x}: {len(drops)} drops, model {expect_drops}")
        bench.check(all(e[2] == llid for e in drops), "a drop was counted against another LLID")
        # Read back one frame at a time
        bench.active.clear()
        bench.auto_sched = True
        for nbytes in kept:
            bench.active.append(llid)
            await bench.drain()
            model.read(nbytes)
            if model.xoff and model.cells <= xon:
                model.xoff = False
                expect_xoff.append(0)
            bench.active.clear()
        got = [e[2] for e in bench.xoff_events[mark_x:] if e[1] == llid]
        bench.log.info(f"LLID {llid:#x}: flow control {got}, model {expect_xoff}, {expect_drops} drops")
        bench.check(got == expect_xoff, f"LLID {llid:#x}: flow control {got}, model {expect_xoff}")
        bench.check(1 in got, "XOFF never fired (cover point)")
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining")
    bench.finish()


@cocotb.test()
async def test_dsq_reset_mid_frame(dut):
    """R6: a core reset cuts a frame, the rest of it is discarded and counted once."""
    bench = await bench_up(dut, [2])
    bench.auto_sched = False

    def no_early_ready(b):
        if not val(b.dut.core_ready) and val(b.dut.s_axis_tready):
            b.check(False, f"cycle {b.cycle}: tready high before core_ready")

    bench.on_cycle.append(no_early_ready)
    bench.tx_gap = 0.3
    cut = bench.send(2, 800)
    await bench.wait_for(lambda: bench.tx_pos >= 200, 2000, "the frame to start")
    bench.log.info(f"resetting the core {bench.tx_pos} bytes into an 800-byte frame")
    bench.cnt_events.clear()
    await bench.reset()
    await bench.wait_for(lambda: val(dut.core_ready) == 0, 10, "core_ready to fall")
    await bench.wait_for(lambda: val(dut.core_ready) == 1, 3000, "core_ready after reset")
    await bench.wait_for(lambda: cut.sent_at is not None, 2000, "the cut frame to finish")
    bench.sent.remove(cut)
    bench.tx_gap = 0.0
    closed = bench.send(2, 100)
    await bench.drain()
    await bench.open_queues([2])
    bench.auto_sched = True
    bench.active.clear()
    kept = bench.send(2, 300)
    await bench.drain()
    discards = [e for e in bench.cnt_events if e[1] == CNT_DSQ_RESET_DISCARD]
    drops = [e for e in bench.cnt_events if e[1] == CNT_DSQ_DROP]
    bench.check(len(discards) == 1, f"{len(discards)} reset discards, 1 expected")
    bench.check([(e[2], e[3]) for e in drops] == [(2, len(closed.payload))],
                f"drops after reset {drops}, the frame to the closed queue expected")
    bench.check([r[1] for r in bench.received] == [kept.payload],
                "only the frame after reopening should leave")
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after reset and traffic")
    bench.finish()


@cocotb.test()
async def test_dsq_close_while_busy(dut):
    """Second review case 1: a closed queue is spliced only after its frames in flight finish."""
    bench = await bench_up(dut, [5, 6], watchdog=80000)
    bench.auto_sched = False
    first = bench.send(5, 300)
    queued = bench.send(5, 500)
    await bench.drain()
    bench.tx_gap = 0.6
    writing = bench.send(5, MAX_FRAME)
    await bench.wait_for(lambda: bench.tx_pos >= 40, 3000, "the long frame to start")
    bench.rd_ready_prob = 0.2
    bench.req_pending = 5
    await bench.wait_for(lambda: bench.rx_in_frame, 200, "the read to start")
    bench.qctl(5, False)
    close_cycle = bench.cycle
    bench.log.info(f"closing LLID 5 at cycle {close_cycle} with a frame being written and one being read")
    late = bench.send(5, 200)
    await bench.wait_for(lambda: bench.flushed, 20000, "the flush")
    flush_cycle = bench.flushed[0][0]
    done_cycle = bench.rd_dones[0][0]
    bench.log.info(f"frame written by {writing.sent_at}, read done at {done_cycle}, flushed at {flush_cycle}")
    bench.check(flush_cycle > writing.sent_at, "the flush came before the ingress frame ended")
    bench.check(flush_cycle > done_cycle, "the flush came before the read frame ended")
    bench.rd_ready_prob = 1.0
    bench.tx_gap = 0.0
    await bench.drain()

    # A flush of more than 65,535 bytes is counted in several events
    bench.active.clear()
    big = [bench.send(6, MAX_FRAME) for _ in range(40)]
    await bench.drain()
    bench.qctl(6, False)
    await bench.wait_for(lambda: len(bench.flushed) == 2, 2000, "the second flush")
    await bench.clocks(20)
    flush6 = [e[3] for e in bench.cnt_events if e[1] == CNT_DSQ_FLUSH and e[2] == 6]
    bench.check(sum(flush6) == MAX_FRAME * len(big) and len(flush6) == 2,
                f"flush of LLID 6 counted as {flush6}")
    flush5 = [e[3] for e in bench.cnt_events if e[1] == CNT_DSQ_FLUSH and e[2] == 5]
    bench.check(sum(flush5) == len(queued.payload) + len(writing.payload),
                f"flush of LLID 5 counted as {flush5}")
    bench.check(bench.received and bench.received[0][1] == first.payload, "the frame being read was cut")
    drops = [(e[2], e[3]) for e in bench.cnt_events if e[1] == CNT_DSQ_DROP]
    bench.check(drops == [(5, len(late.payload))], f"drops {drops}, the frame after the close expected")
    bench.score(flushable={5, 6})
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after the flushes")
    bench.finish()


@cocotb.test()
async def test_dsq_open_sends_xon(dut):
    """Second review case 5: every open sends XON, whatever the stored XOFF state."""
    bench = await bench_up(dut, [6])
    bench.auto_sched = False
    bench.check([(e[1], e[2]) for e in bench.xoff_events] == [(6, 0)],
                f"flow control after the first open {bench.xoff_events}, one XON expected")
    bench.xoff_events.clear()
    await bench.set_thresholds(6, 100, 3, 1)
    for _ in range(4):
        bench.send(6, 600)
    await bench.drain()
    bench.check([(e[1], e[2]) for e in bench.xoff_events] == [(6, 1)],
                f"flow control {bench.xoff_events}, one XOFF expected")
    bench.qctl(6, False)
    await bench.wait_for(lambda: bench.flushed, 200, "the flush")
    mark = len(bench.xoff_events)
    await bench.open_queues([6, 7, 6])
    got = [(e[1], e[2]) for e in bench.xoff_events[mark:]]
    bench.check(got == [(6, 0), (7, 0), (6, 0)], f"flow control after opens {got}")
    bench.finish()


@cocotb.test()
async def test_dsq_empty_request(dut):
    """A read of an empty, closed or unknown queue ends at once with no beats."""
    bench = await bench_up(dut, [8])
    bench.auto_sched = False
    for llid in (8, 9, 0x1234, BCAST):
        bench.req_pending = llid
        await bench.wait_for(lambda: bench.outstanding is None and bench.req_pending is None
                             and len(bench.rd_dones) > 0 and bench.rd_dones[-1][1] == llid, 50,
                             f"rd_done of LLID {llid:#x}")
        _, _, nbytes, empty = bench.rd_dones[-1]
        bench.check(nbytes == 0 and empty == 1, f"LLID {llid:#x}: rd_done {bench.rd_dones[-1]}")
    bench.check(not bench.received, "beats left for an empty queue")
    bench.finish()


@cocotb.test()
async def test_dsq_registers(dut):
    """Registers, threshold and queue tables, errors and answer times."""
    bench = await bench_up(dut, [10])
    bench.auto_sched = False
    rdata, err, cycles = await bench.cfg(0)
    bench.check(not err and rdata & 1 and (rdata >> 16) & 0x7FF == CELLS, f"status {rdata:#x}")
    bench.check(cycles <= 2, f"register read answered in {cycles} cycles")
    for reg, reset in ((1, 1024), (2, 2047), (3, 0)):
        rdata, err, _ = await bench.cfg(reg)
        bench.check(not err and rdata == reset, f"register {reg} reads {rdata}, reset {reset}")
        await bench.cfg(reg, write=True, wdata=reset ^ 0x155)
        rdata, _, _ = await bench.cfg(reg)
        bench.check(rdata == reset ^ 0x155, f"register {reg} kept {rdata:#x}")
    rdata, err, cycles = await bench.cfg(10, table=1)
    bench.check(rdata == 1024 | (2047 << 16), f"threshold reset entry {rdata:#x}")
    bench.check(cycles <= 12, f"table read answered in {cycles} cycles")
    await bench.cfg(10, write=True, wdata=500 | (300 << 16) | (100 << 32), table=1)
    rdata, _, _ = await bench.cfg(10, table=1)
    bench.check(rdata == 500 | (300 << 16) | (100 << 32), f"threshold entry read back {rdata:#x}")
    bench.send(10, 100)
    bench.send(10, 300)
    await bench.drain()
    rdata, err, _ = await bench.cfg(10, table=TBL_QUEUE)
    frames = (rdata >> 36) & 0xFFFF
    nbytes = (rdata >> 63) & 0x3FFFF
    bench.check(not err and rdata & 1 and frames == 2 and nbytes == 400,
                f"queue entry {rdata:#x}: open {rdata & 1}, frames {frames}, bytes {nbytes}")
    for index, write, table in ((7, False, None), (10, True, 0), (5000, False, 1), (3, False, 9)):
        _, err, _ = await bench.cfg(index, write=write, table=table)
        bench.check(err, f"index {index} table {table} write {write} was not refused")
    bench.finish()


@cocotb.test()
async def test_dsq_buffer_full(dut):
    """A full buffer drops frames whole instead of stalling, and empties back to 1,024 free cells."""
    bench = await bench_up(dut, [1, 2], watchdog=400000)
    bench.auto_sched = False
    models = {1: QueueModel(), 2: QueueModel()}
    kept = {1: [], 2: []}
    expect_drops = 0
    for index in range(160):
        llid = 1 + index % 2
        nbytes = 2000 if index % 5 else 700
        bench.send(llid, nbytes)
        await bench.drain()
        free = CELLS - sum(m.cells for m in models.values())
        if free >= 9:
            models[llid].write(nbytes)
            kept[llid].append(nbytes)
        else:
            expect_drops += 1
    drops = [e for e in bench.cnt_events if e[1] == CNT_DSQ_DROP]
    free = await bench.free_cells()
    model_free = CELLS - sum(m.cells for m in models.values())
    bench.log.info(f"{len(drops)} frames dropped on a full buffer, model {expect_drops}, "
                   f"{free} cells free, model {model_free}")
    bench.check(len(drops) == expect_drops, f"{len(drops)} drops, the model gives {expect_drops}")
    bench.check(free == model_free, f"{free} cells free, the model gives {model_free}")
    bench.check(expect_drops > 0, "the buffer never filled (cover point)")
    bench.active.clear()
    bench.auto_sched = True
    for llid in (1, 2):
        bench.active.append(llid)
    await bench.drain(limit=400000)
    delivered = bench.score()
    bench.check(delivered == len(kept[1]) + len(kept[2]), f"{delivered} frames left after the fill")
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining")
    bench.finish()


@cocotb.test()
async def test_dsq_qctl_ignored(dut):
    """An open for the broadcast LLID or an LLID past the build's count changes nothing and sends no XON."""
    bench = await bench_up(dut, [3])
    bench.auto_sched = False
    llids = int(dut.LLIDS.value)
    bench.log.info(f"build with {llids} LLIDs")

    # Pause the broadcast queue with one frame
    await bench.set_thresholds(BCAST, 100, 1, 0)
    bench.xoff_events.clear()
    frame = bench.send(BCAST, 300)
    await bench.drain()
    await bench.clocks(10)
    bench.check([(e[1], e[2]) for e in bench.xoff_events] == [(BCAST, 1)],
                f"flow control {bench.xoff_events}, one broadcast XOFF expected")
    state, _, _ = await bench.cfg(REG_BCAST_STATE)
    bench.check(state >> 31 == 1, f"broadcast state {state:#x} shows no XOFF")

    # Open queues that have no entry
    mark = len(bench.xoff_events)
    targets = (BCAST, llids, llids + 1, 0x7FFE, BCAST)
    for llid in targets:
        bench.qctl(llid, True)
    await bench.clocks(len(targets) + 12)
    got = [(e[1], e[2]) for e in bench.xoff_events[mark:]]
    bench.log.info(f"flow control after opens of {[hex(t) for t in targets]}: {got}")
    bench.check(not got, f"opens of the broadcast and unknown LLIDs sent flow control {got}")
    after, _, _ = await bench.cfg(REG_BCAST_STATE)
    bench.check(after == state, f"broadcast state {state:#x} became {after:#x} after the opens")

    # Check the paused broadcast frame still leaves once
    bench.auto_sched = True
    bench.active.append(BCAST)
    await bench.drain()
    bench.check([r[1] for r in bench.received] == [frame.payload], "the broadcast frame did not leave once")
    bench.finish()


@cocotb.test()
async def test_dsq_buffered_start(dut):
    """A whole buffered frame that starts a few words before a cell end leaves without a gap."""
    bench = await bench_up(dut, [5, 6], watchdog=60000)
    bench.auto_sched = False

    # Queue 31-word frames so that frame k starts k words before its first crossing
    count = 12
    for llid in (5, BCAST):
        for _ in range(count):
            bench.send(llid, 248)
    await bench.wait_for(lambda: bench.tx_idle() and not bench.tx_offer, 20000, "the ingress")
    await bench.clocks(20)
    bench.active.clear()

    # Read each frame alone, from an idle read port
    for llid in (5, BCAST):
        for index in range(count):
            mark = bench.underruns
            bench.req_pending = llid
            await bench.wait_for(lambda: bench.outstanding is None and bench.req_pending is None
                                 and not bench.rx_in_frame, 4000, f"frame {index} of LLID {llid:#x}")
            await bench.clocks(30)
            gaps = bench.underruns - mark
            words_left = 32 - (31 * index) % 32
            bench.log.info(f"LLID {llid:#x} frame {index}: {words_left} words before the crossing, "
                           f"{gaps} underrun cycles")
            bench.check(gaps == 0, f"LLID {llid:#x} frame {index} starting {words_left} words before "
                                   f"a cell end left with {gaps} underrun cycles")
    bench.check(bench.score() == 2 * count, "not every buffered frame left")

    # Start a frame still being written far ahead, one word before a cell end
    short = bench.send(6, 248)
    long = bench.send(6, 2000)
    await bench.wait_for(lambda: bench.tx_frame is long and bench.tx_pos >= 400, 4000, "the long frame")
    for frame in (short, long):
        mark = bench.underruns
        bench.req_pending = 6
        await bench.wait_for(lambda: bench.outstanding is None and bench.req_pending is None
                             and not bench.rx_in_frame, 4000, f"the {len(frame.payload)}-byte frame")
        gaps = bench.underruns - mark
        bench.log.info(f"{len(frame.payload)}-byte frame on LLID 6: {gaps} underrun cycles")
        bench.check(gaps == 0, f"the {len(frame.payload)}-byte frame behind the writer left with "
                               f"{gaps} underrun cycles")
    await bench.clocks(30)
    bench.check(bench.score() == 2 * count + 2, "the frames behind the writer did not leave")

    # Check that cut-through frames with a steady host also leave whole
    bench.active.clear()
    bench.auto_sched = True
    mark = bench.underruns
    for nbytes in (248, 1514, 2000):
        bench.send(5, nbytes)
        await bench.drain()
    bench.log.info(f"cut-through frames: {bench.underruns - mark} underrun cycles")
    bench.check(bench.underruns == mark, f"cut-through frames with a steady host underran "
                                         f"{bench.underrun_at[-4:]}")
    bench.check(bench.score() == 2 * count + 5, "not every frame left")
    bench.finish()



@cocotb.test()
async def test_dsq_follow_crossing(dut):
    """A frame read right behind the writer crosses its first cell with no underrun."""
    bench = await bench_up(dut, [7], watchdog=200000)
    pairs = 0
    for llid in (7, BCAST):
        for words_left in (2, 5, 9, 17, 30):
            for delay in range(0, 26):
                # Place the second frame words_left words before a cell end, then offer it delay
                # clocks after the first frame's last beat
                first = bench.send(llid, 8 * (32 - words_left) - bench.rng.randint(0, 7))
                await bench.wait_for(lambda: first.sent_at is not None, 2000, "the first frame")
                await bench.clocks(delay)
                mark = bench.underruns
                second = bench.send(llid, 600)
                await bench.drain()
                pairs += 1
                gaps = bench.underrun_at[mark:]
                bench.check(not gaps, f"LLID {llid:#x}, second frame {words_left} words before a "
                                      f"cell end, offered {delay} clocks after the first: underruns "
                                      f"(cycle, beats into the frame) {gaps[:4]}")
                bench.check(second.sent_at is not None, "the second frame was not taken")
        bench.log.info(f"LLID {llid:#x}: {pairs} pairs read behind the writer, "
                       f"{bench.underruns} underrun cycles so far")
    bench.check(bench.score() == 2 * pairs, "not every frame left")
    bench.finish()


async def read_against_admission(bench, llid, nbytes, delay):
    """Read a queued frame and offer the next frame to its queue `delay` cycles after the request.

    The test plays the scheduler: it asks again one cycle after a rd_done with empty clear, and
    three cycles after a nonempty, as gep_dss does. Returns the first frame's rd_done, the cycle the
    second frame's first beat was accepted, the cycle of the second request and the frames read."""
    first = bench.send(llid, nbytes)
    await bench.wait_for(lambda: first.sent_at is not None, 600, "the first frame")
    await bench.clocks(16 + bench.cycle % 2)
    marks = (len(bench.rd_dones), len(bench.nonempty), len(bench.received))
    race = {}

    def scheduler(b):
        dones = b.rd_dones[marks[0]:]
        if dones and "done" not in race:
            race["done"] = dones[0]
            if not dones[0][3]:
                race["again"] = b.cycle + 1
                b.req_pending = llid
        news = [n for n in b.nonempty[marks[1]:] if n[1] == llid]
        if news and "done" in race and "again" not in race and b.cycle == news[0][0] + 2:
            race["again"] = b.cycle + 1
            b.req_pending = llid

    bench.on_cycle.append(scheduler)
    request = bench.cycle + 1
    bench.req_pending = llid
    second = None
    if delay is not None:
        await bench.clocks(delay)
        second = bench.send(llid, 60)
        await bench.wait_for(lambda: len(bench.received) >= marks[2] + 2, 600, "both frames")
        await bench.wait_for(lambda: len(bench.rd_dones) >= marks[0] + 2, 100, "the second rd_done")
    else:
        await bench.wait_for(lambda: "done" in race and len(bench.received) > marks[2], 600,
                             "the first frame")
    bench.on_cycle.remove(scheduler)
    bench.active.clear()
    accepted = bench.first_beat_cycle[second.ident] if second else None
    return {"request": request, "done": race["done"], "again": race.get("again"),
            "accepted": accepted, "first": first, "second": second,
            "news": [n for n in bench.nonempty[marks[1]:] if n[1] == llid],
            "got": bench.received[marks[2]:], "final": bench.rd_dones[marks[0] + 1:][:1]}


@cocotb.test()
async def test_dsq_read_end_meets_admission(dut):
    """The last word of a frame is read while the next frame to its queue is admitted, at every offset."""
    bench = await bench_up(dut, [6], watchdog=80000)
    bench.auto_sched = False
    offsets = {}
    for llid in (6, BCAST):
        for nbytes in (60, 248, 256):
            # Find when the read of a lone frame ends, then sweep the second frame across it
            alone = await read_against_admission(bench, llid, nbytes, None)
            lead = alone["done"][0] - alone["request"]
            bench.log.info(f"LLID {llid:#x}, {nbytes} bytes: rd_done {lead} cycles after the request")
            for delay in range(lead - 20, lead + 4):
                run = await read_against_admission(bench, llid, nbytes, delay)
                done_cycle, done_llid, done_bytes, empty = run["done"]
                accepted, again = run["accepted"], run["again"]
                offset = accepted - done_cycle
                offsets.setdefault(llid, set()).add(offset)
                bench.check(done_llid == llid and done_bytes == nbytes,
                            f"first rd_done {done_llid:#x}/{done_bytes}, expected {llid:#x}/{nbytes}")

                # A frame whose first beat meets an idle ingress counts from two cycles later
                bench.check(bool(empty) == (offset >= -1),
                            f"LLID {llid:#x}, {nbytes} bytes, second frame in at {offset:+d} from "
                            f"rd_done: empty {empty}")
                if empty:
                    bench.check(len(run["news"]) == 1,
                                f"{len(run['news'])} nonempty messages after a drain, 1 expected")

                # Both frames leave whole and in order, the second one within its bounds
                got = run["got"]
                bench.check([g[1] for g in got] == [run["first"].payload, run["second"].payload],
                            f"LLID {llid:#x}: the two frames did not leave whole and in order")
                if len(got) < 2:
                    continue
                sof = got[1][3]
                kept = offset <= -5
                start_word = ((nbytes + 7) // 8) if kept else 0
                near_end = 32 - start_word % 32 < 6 or start_word == 32
                # A frame can never start before the last beat of the frame ahead of it has left
                bound = max(again + (4 if kept else 8) + (4 if near_end else 0), accepted + 15,
                            got[0][4] + 1)
                bench.log.info(f"LLID {llid:#x}, {nbytes} bytes: second frame in at {offset:+d}, "
                               f"empty {empty}, asked again at +{again - done_cycle}, first beat "
                               f"{sof - again} cycles later, {sof - accepted} after its entry")
                bench.check(sof <= bound, f"LLID {llid:#x}, {nbytes} bytes, offset {offset:+d}: "
                                          f"second frame's first beat {sof - bound} cycles late")
                final = run["final"]
                bench.check(final and final[0][1:] == (llid, 60, 1),
                            f"second rd_done {final}, expected the last frame of LLID {llid:#x}")

    # Cover both sides of the race on every queue
    for llid, seen in offsets.items():
        bench.check({-6, -5, -4, -3, -2, -1, 0, 1} <= seen,
                    f"LLID {llid:#x}: offsets {sorted(seen)} miss the race")
    bench.check(bench.score() == 2 * 3 * 25 + 2 * 3 * 24, "frames were lost")
    bench.finish()


async def request(bench, llid, limit=3000):
    """Ask for one frame of a queue and wait for its rd_done. Returns the cycle the request is
    driven in."""
    mark = len(bench.rd_dones)
    asked = []

    def ask(b):
        b.req_pending = llid
        asked.append(b.cycle + 1)
        b.on_cycle.remove(ask)

    bench.on_cycle.append(ask)
    await bench.wait_for(lambda: len(bench.rd_dones) > mark, limit, f"rd_done of LLID {llid:#x}")
    return asked[0]


def arrival(bench, frame):
    """First and last beat cycles of a frame on the read port, or None before it has left."""
    for _, data, _, sof, last in bench.received:
        if data == frame.payload:
            return sof, last
    return None


@cocotb.test()
async def test_dsq_fresh_head(dut):
    """A queue that has just gone non-empty starts at once from its head, even across another read,
    and a close, a flush or a later nonempty ends that head."""
    bench = await bench_up(dut, [2, 3, 4], watchdog=60000)
    bench.auto_sched = False
    rng = bench.rng
    trials = 16
    for trial in range(trials):
        fresh = rng.choice([3, BCAST])
        nbytes = rng.choice([60, 61, 256, 700, 1514])

        # Fill the fresh queue while a long frame of another queue is read
        long_frame = bench.send(2, 2000)
        await bench.wait_for(lambda: long_frame.sent_at is not None, 1000, "the long frame")
        await bench.clocks(10)
        mark_news = len(bench.nonempty)
        reading = cocotb.start_soon(request(bench, 2))
        await bench.clocks(rng.randint(2, 300))
        short = bench.send(fresh, nbytes)
        await reading
        await bench.wait_for(lambda: short.sent_at is not None and arrival(bench, long_frame),
                             1000, "the long read and the fresh frame")
        news = [n for n in bench.nonempty[mark_news:] if n[1] == fresh]
        bench.check(len(news) == 1, f"{len(news)} nonempty messages for LLID {fresh:#x}")

        # Ask for it once its words are in the RAM
        await bench.clocks(20)
        asked = await request(bench, fresh)
        await bench.wait_for(lambda: arrival(bench, short), 200, "the fresh frame")
        sof = arrival(bench, short)[0]
        bound = max(asked + 4, arrival(bench, long_frame)[1] + 1)
        bench.log.info(f"trial {trial}: LLID {fresh:#x}, {nbytes} bytes, first beat "
                       f"{sof - asked} cycles after the request")
        bench.check(sof <= bound, f"trial {trial}: first beat of a fresh queue {sof - bound} "
                                  f"cycles late")

    # A later nonempty of another queue ends the head, and both frames still leave
    first = bench.send(3, 300)
    second = bench.send(4, 300)
    await bench.wait_for(lambda: second.sent_at is not None, 400, "two fresh frames")
    await bench.clocks(20)
    for llid in (3, 4):
        await request(bench, llid)
    await bench.wait_for(lambda: arrival(bench, second), 200, "both frames")
    bench.check(arrival(bench, first) is not None and arrival(bench, first) < arrival(bench, second),
                "the two fresh frames did not leave in request order")

    # A close and its flush end the head, so a request after them finds the queue empty
    dropped = bench.send(3, 500)
    await bench.wait_for(lambda: dropped.sent_at is not None, 400, "the frame to close")
    mark_flush = len(bench.flushed)
    bench.qctl(3, False)
    await bench.wait_for(lambda: len(bench.flushed) > mark_flush, 200, "flushed")
    received = len(bench.received)
    await request(bench, 3)
    _, _, got_bytes, empty = bench.rd_dones[-1]
    bench.check(got_bytes == 0 and empty == 1, f"request after a flush: rd_done {bench.rd_dones[-1]}")
    await bench.clocks(40)
    bench.check(len(bench.received) == received, "beats left for a flushed queue")

    # The reopened queue starts from its new head
    bench.qctl(3, True)
    await bench.clocks(10)
    again = bench.send(3, 100)
    await bench.wait_for(lambda: again.sent_at is not None, 400, "the frame after reopening")
    await request(bench, 3)
    await bench.wait_for(lambda: arrival(bench, again), 200, "the frame after reopening")
    await bench.drain()
    delivered = bench.score(flushable=(3,))
    bench.check(delivered == 2 * trials + 3, f"{delivered} of {2 * trials + 3} frames delivered")
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining, {CELLS} expected")
    bench.finish()


# Queue entry fields of DSQ_TBL_QUEUE
ENTRY_FIELDS = {"writing": (1, 1), "has_cell": (3, 1), "head_cell": (4, 10), "head_off": (14, 6),
                "tail_cell": (20, 10), "tail_off": (30, 6), "frames": (36, 16), "cells": (52, 11),
                "bytes": (63, 18)}


def entry_fields(entry):
    return {name: (entry >> low) & ((1 << width) - 1) for name, (low, width) in ENTRY_FIELDS.items()}


class ResumeScheduler:
    """Plays gep_dss for one queue. It asks two cycles after a nonempty and one cycle after a
    rd_done that leaves frames, except after the rd_done numbered `hold`, which the test answers."""

    def __init__(self, bench, llid, hold=None):
        self.bench = bench
        self.llid = llid
        self.hold = hold
        self.dones = []
        self.asked = []
        self.ask_at = None
        self.marks = (len(bench.rd_dones), len(bench.nonempty))
        bench.on_cycle.append(self.play)

    def ask(self, bench):
        bench.req_pending = self.llid
        self.asked.append(bench.cycle + 1)

    def play(self, bench):
        now = bench.cycle
        for done in bench.rd_dones[self.marks[0] + len(self.dones):]:
            self.dones.append(done)
            if not done[3] and len(self.dones) != self.hold:
                self.ask(bench)
        for message in bench.nonempty[self.marks[1]:]:
            if message[0] == now and message[1] == self.llid:
                self.ask_at = now + 1
        if now == self.ask_at and bench.outstanding is None and bench.req_pending is None:
            self.ask(bench)

    def stop(self):
        self.bench.on_cycle.remove(self.play)


async def align(bench, phase):
    while bench.cycle % 2 != phase:
        await RisingEdge(bench.dut.clk)


async def cell_end_read(bench, llid, lead, a_words, follow, next_bytes, delay, hold, trim=None):
    """Read frame A up to its rd_done.

    A frame of `lead` words queued ahead places A's start. With `follow` A is read right behind
    the writer, otherwise from the RAM. The next frame B is offered `delay` cycles after A's last
    beat in or after the first request, or right behind A when `delay` is None. With `hold` the
    test makes the request that resumes at B. A's last word carries 8 - `trim` bytes, random
    when `trim` is None."""
    model = QueueModel()
    frames = []
    if lead:
        frames.append(bench.send(llid, 8 * lead))
    if trim is None:
        trim = bench.rng.randint(0, 7)
    frames.append(bench.send(llid, 8 * a_words - trim))
    for frame in frames:
        model.write(len(frame.payload))
    marks = (len(bench.received), bench.underruns)
    run = {"model": model, "frames": frames, "next": None}

    def offer_next():
        if next_bytes:
            run["next"] = bench.send(llid, next_bytes)
            model.write(len(run["next"].payload))

    # Start A's read cut-through or from the RAM
    last_a = frames[-1]
    if follow:
        await align(bench, 0)
        scheduler = ResumeScheduler(bench, llid, hold=len(frames) if hold else None)
        if delay is None:
            offer_next()
        await bench.wait_for(lambda: last_a.sent_at is not None, 2000, "frame A")
        reference = last_a.sent_at
    else:
        await bench.wait_for(lambda: last_a.sent_at is not None, 2000, "frame A")
        await bench.clocks(24)
        await align(bench, 0)
        scheduler = ResumeScheduler(bench, llid, hold=len(frames) if hold else None)
        scheduler.ask(bench)
        reference = scheduler.asked[0]
        if delay is None:
            offer_next()
    if delay is not None:
        await bench.clocks(reference + delay - bench.cycle)
        offer_next()
    run["reference"] = reference

    # Wait for A's rd_done
    await bench.wait_for(lambda: len(scheduler.dones) >= len(frames), 3000, "A's rd_done")
    run["a_done"] = scheduler.dones[len(frames) - 1]
    for frame in frames:
        model.read(len(frame.payload))
    run["scheduler"] = scheduler
    run["marks"] = marks
    return run


async def settled_queue(bench, llid, model, frame, head_off):
    """Let the next frame reach the RAM, then read its queue state and compare it with the model."""
    await bench.wait_for(lambda: frame.sent_at is not None, 2000, "frame B")
    await bench.clocks(24)
    if llid == BCAST:
        state, _, _ = await bench.cfg(REG_BCAST_STATE)
        seen = {"frames": state & 0xFFFF, "cells": (state >> 16) & 0x7FF}
        return seen, seen == {"frames": 1, "cells": model.cells}
    entry, _, _ = await bench.cfg(llid, table=TBL_QUEUE)
    seen = entry_fields(entry)
    matched = (seen["head_off"] == head_off and seen["frames"] == 1
               and seen["cells"] == model.cells and seen["tail_off"] == model.tail_off
               and seen["bytes"] == len(frame.payload) and seen["has_cell"]
               and not seen["writing"])
    return seen, matched


async def resume_in_phase(bench, run, llid, phase):
    """Resume the read in the chosen bank phase and return the cycle of the request."""
    await bench.clocks(8)
    await align(bench, phase)
    asked = bench.cycle + 1
    run["scheduler"].ask(bench)
    await finish_read(bench, run, llid)
    return asked


async def finish_read(bench, run, llid):
    """Wait for B to leave, then check every frame of the run, B's rd_done and the underruns."""
    scheduler = run["scheduler"]
    frames = run["frames"] + ([run["next"]] if run["next"] else [])
    await bench.wait_for(lambda: len(scheduler.dones) >= len(frames), 4000, "B's rd_done")
    await bench.wait_for(lambda: len(bench.received) >= run["marks"][0] + len(frames), 600,
                         "the last frame")
    scheduler.stop()
    got = bench.received[run["marks"][0]:]
    bench.check([g[1] for g in got] == [f.payload for f in frames],
                f"LLID {llid:#x}: {len(got)} frames left, {len(frames)} sent, not whole or not in order")
    gaps = bench.underrun_at[run["marks"][1]:]
    bench.check(not gaps, f"LLID {llid:#x}: underruns with a steady host (cycle, beats into the "
                          f"frame) {gaps[:4]}")
    if run["next"]:
        final = scheduler.dones[len(frames) - 1]
        bench.check(final[1:] == (llid, len(run["next"].payload), 1),
                    f"LLID {llid:#x}: B's rd_done {final}, expected its bytes and empty")
    return got


@cocotb.test()
async def test_dsq_resume_linked(dut):
    """A read resumed at a used-up cell, with the next frame whole in the linked cell, starts
    within 4 cycles."""
    bench = await bench_up(dut, [5], watchdog=300000)
    bench.auto_sched = False
    shapes = ((0, 32), (0, 64), (13, 19), (27, 37))
    trials = list(product((5, BCAST), shapes, (False, True), (60, 257, 2000), (0, 1)))
    reached = 0
    for llid, (lead, a_words), follow, next_bytes, phase in trials:
        run = await cell_end_read(bench, llid, lead, a_words, follow, next_bytes, None, hold=True)
        model, frame = run["model"], run["next"]
        assert model.head_off == 32, "A does not end on the last word of a cell"
        case = (f"LLID {llid:#x}, A {a_words} words from word {lead}, "
                f"{'cut-through' if follow else 'buffered'}, B {len(frame.payload)} bytes, "
                f"phase {phase}")
        if run["a_done"][3]:
            bench.check(False, f"{case}: A's rd_done set empty with B admitted")
            await finish_read(bench, run, llid)
            await bench.drain()
            continue

        # Let B reach the RAM, then compare the queue state with the model
        seen, linked = await settled_queue(bench, llid, model, frame, 32)
        if llid != BCAST:
            linked = linked and seen["tail_cell"] != seen["head_cell"]
        bench.check(linked, f"{case}: queue state {seen}, the model has {model.cells} cells, "
                            f"tail_off {model.tail_off} and one frame behind a used-up cell")

        # Resume the read in the chosen bank phase
        asked = await resume_in_phase(bench, run, llid, phase)
        sof = arrival(bench, frame)
        if sof:
            bench.log.info(f"{case}: first beat {sof[0] - asked} cycles after the request")
            bench.check(sof[0] <= asked + 4, f"{case}: first beat {sof[0] - asked} cycles after "
                                             f"the request, bound 4")
        if linked:
            reached += 1
            cover("dsq_resume_cell_end_linked")
        await bench.drain()
    bench.log.info(f"{reached} of {len(trials)} reads resumed at a used-up cell with the next "
                   f"cell linked")
    bench.check(reached == len(trials), f"only {reached} of {len(trials)} trials reached the case")
    bench.score()
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining, {CELLS} expected")
    bench.finish()


@cocotb.test()
async def test_dsq_resume_unlinked(dut):
    """A read resumed at a used-up cell before the writer can have linked the next cell leaves
    the next frame whole, in order, without an underrun and within its first-beat bound."""
    bench = await bench_up(dut, [5], watchdog=300000)
    bench.auto_sched = False
    reached = {}
    slack = {}
    deciders = {}
    for llid in (5, BCAST):
        for lead, a_words in ((0, 32), (13, 19)):
            for follow in (False, True):
                # Time A's rd_done from the reference with no frame behind it
                trim = bench.rng.randint(0, 7)
                alone = await cell_end_read(bench, llid, lead, a_words, follow, 0, 0, hold=False,
                                            trim=trim)
                await finish_read(bench, alone, llid)
                await bench.drain()
                done_after = alone["a_done"][0] - alone["reference"]
                bench.log.info(f"LLID {llid:#x}, A {a_words} words from word {lead}, "
                               f"{'cut-through' if follow else 'buffered'}: rd_done {done_after} "
                               f"cycles after the reference")

                # Offer B from 14 cycles before to 1 cycle after that rd_done
                for delay in range(max(0, done_after - 14), done_after + 2):
                    next_bytes = (60, 600, 1514)[delay % 3]
                    run = await cell_end_read(bench, llid, lead, a_words, follow, next_bytes,
                                              delay, hold=False, trim=trim)
                    assert run["model"].head_off == 32, "A does not end on the last word of a cell"
                    frame = run["next"]
                    got = await finish_read(bench, run, llid)
                    done_cycle, _, _, empty = run["a_done"]
                    entered = bench.first_beat_cycle.get(frame.ident)
                    resumed = not empty and len(run["scheduler"].asked) > len(run["frames"])
                    asked = run["scheduler"].asked[len(run["frames"])] if resumed else None
                    sof = arrival(bench, frame)
                    if asked is not None and sof:
                        bench.log.info(f"LLID {llid:#x}, follow {follow}, B in at "
                                       f"{entered - done_cycle:+d} from A's rd_done, resumed "
                                       f"{asked - entered} cycles after B's first beat: first beat "
                                       f"{sof[0] - asked} cycles after the request, "
                                       f"{sof[0] - entered} after B's first beat in")

                    # The writer's first word of B reaches the RAM 7 or more cycles after B's
                    # first beat, so a resume up to 5 cycles after it precedes the link
                    if resumed and asked - entered <= 5 and len(got) == len(run["frames"]) + 1:
                        reached.setdefault((llid, follow), set()).add(asked - entered)
                        cover("dsq_resume_cell_end_unlinked")

                    # Check B's first beat against the later of the writer's and the request's bound
                    request = run["scheduler"].asked[len(run["frames"]):][:1]
                    if sof and request and len(got) == len(run["frames"]) + 1:
                        in_ram = done_cycle if follow else run["reference"]
                        written = max(entered, in_ram) + FIRST_WORD_WRITTEN
                        limits = {"writer": written + WRITER_BOUND,
                                  "request": request[0] + first_beat_bound(KEPT_BOUND, CELL_WORDS),
                                  "frame ahead": got[-2][4] + 1}
                        bound = max(limits.values())
                        kind = "resumed" if resumed else "fresh head"
                        key = (llid, follow, kind)
                        slack[key] = min(slack.get(key, bound), bound - sof[0])
                        decider = max(limits, key=limits.get)
                        deciders.setdefault(key, {}).setdefault(decider, 0)
                        deciders[key][decider] += 1
                        bench.check(sof[0] <= bound,
                                    f"LLID {llid:#x}, {'cut-through' if follow else 'buffered'}, "
                                    f"{kind}, B in at {entered - done_cycle:+d} from A's rd_done: "
                                    f"first beat {sof[0] - bound} cycles past its bound")
                    await bench.drain()
    for llid in (5, BCAST):
        for follow in (False, True):
            seen = sorted(reached.get((llid, follow), ()))
            bench.log.info(f"LLID {llid:#x}, follow {follow}: resumed {seen} cycles after B's "
                           f"first beat")
            bench.check({3, 4, 5} <= set(seen), f"LLID {llid:#x}, follow {follow}: reads resumed "
                                                f"{seen} cycles after B's first beat, 3 to 5 "
                                                f"expected")
    for (llid, follow, kind), cycles in sorted(slack.items()):
        bench.log.info(f"LLID {llid:#x}, {'cut-through' if follow else 'buffered'}, {kind}: first "
                       f"beat at least {cycles} cycles inside its bound, set by "
                       f"{deciders[(llid, follow, kind)]}")
    bench.check(len(slack) == 8, f"first beats checked for {sorted(slack)}, every LLID, read "
                                 f"and kind expected")
    bench.score()
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining, {CELLS} expected")
    bench.finish()


def lengths_by_class(words_left, rng):
    """Word counts of a frame that starts words_left words before a cell end: per class (up to 32
    words, 33 to 64, longer), one that ends on the last word of a cell, one that ends a word
    before it and one drawn at random."""
    picks = []
    for low, high in ((1, CELL_WORDS), (CELL_WORDS + 1, 2 * CELL_WORDS),
                      (2 * CELL_WORDS + 1, MAX_FRAME // 8)):
        span = range(low, high + 1)
        at_end = next(n for n in span if (n - words_left) % CELL_WORDS == 0)
        before_end = next(n for n in span if (n - words_left) % CELL_WORDS == CELL_WORDS - 1)
        picks += [(low, high, at_end), (low, high, before_end), (low, high, rng.choice(span))]
    return picks


@cocotb.test()
async def test_dsq_resume_cell_end(dut):
    """A read resumed from a kept position a few words before a cell end, with the next frame
    wholly written, starts within the page's bound for every length of that frame."""
    bench = await bench_up(dut, [5], watchdog=300000)
    bench.auto_sched = False
    rng = bench.rng

    # Plan the trials, with A in one cell or across two
    starts = (1, 5, 6)
    trials = []
    for words_left in starts:
        for index, (low, high, words) in enumerate(lengths_by_class(words_left, rng)):
            shape = (0, CELL_WORDS - words_left) if index % 2 else (13, 51 - words_left)
            for llid, follow, phase in product((5, BCAST), (False, True), (0, 1)):
                trials.append((words_left, (low, high), shape, words, llid, follow, phase))
    bench.log.info(f"{len(trials)} reads resumed {starts} words before a cell end")
    worst = {}
    reached = 0
    for words_left, group, (lead, a_words), words, llid, follow, phase in trials:
        next_bytes = 8 * words - rng.randint(0, 7)
        run = await cell_end_read(bench, llid, lead, a_words, follow, next_bytes, None, hold=True)
        model, frame = run["model"], run["next"]
        assert model.head_off == CELL_WORDS - words_left, "B does not start where planned"
        case = (f"LLID {llid:#x}, B {len(frame.payload)} bytes from {words_left} words before a "
                f"cell end, A {a_words} words from word {lead}, "
                f"{'cut-through' if follow else 'buffered'}, phase {phase}")
        if run["a_done"][3]:
            bench.check(False, f"{case}: A's rd_done set empty with B admitted")
            await finish_read(bench, run, llid)
            await bench.drain()
            continue

        # Let B reach the RAM, then compare the queue state with the model
        seen, matched = await settled_queue(bench, llid, model, frame, model.head_off)
        bench.check(matched, f"{case}: queue state {seen}, the model has {model.cells} cells, "
                             f"head_off {model.head_off}, tail_off {model.tail_off}, one frame")

        # Resume the read in the chosen bank phase
        asked = await resume_in_phase(bench, run, llid, phase)
        bound = first_beat_bound(KEPT_BOUND, words_left)
        sof = arrival(bench, frame)
        if sof:
            took = sof[0] - asked
            key = (words_left, group)
            worst[key] = max(worst.get(key, 0), took)
            bench.log.info(f"{case}: first beat {took} cycles after the request, bound {bound}")
            bench.check(took <= bound, f"{case}: first beat {took} cycles after the request, "
                                       f"bound {bound}")
        if matched:
            reached += 1
            cover("dsq_resume_near_cell_end")
        await bench.drain()

    for (words_left, (low, high)), took in sorted(worst.items()):
        bench.log.info(f"B from {words_left} words before a cell end, {low} to {high} words: "
                       f"first beat at most {took} cycles after the request, bound "
                       f"{first_beat_bound(KEPT_BOUND, words_left)}")
    bench.log.info(f"{reached} of {len(trials)} reads resumed with the queue state of the model")
    bench.check(reached == len(trials), f"only {reached} of {len(trials)} trials reached the case")
    bench.score()
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining, {CELLS} expected")
    bench.finish()


# Cycles for which the tests below hold the read port
HOLD = 3000


def flushes_of(bench, llid, mark=0):
    return [cycle for cycle, flushed in bench.flushed[mark:] if flushed == llid]


async def hold_read(bench, llid, nbytes):
    """Ask for a frame with the read port held, and check the bytes of its rd_done."""
    mark = len(bench.rd_dones)
    await request(bench, llid, limit=400)
    done = bench.rd_dones[mark]
    bench.check(done[1:3] == (llid, nbytes), f"rd_done {done}, {nbytes} bytes of LLID {llid:#x} "
                                             f"expected")
    return done


async def check_flush_after(bench, llid, mark, frame):
    """A flush comes after the frame's write has ended and after its eof beat is taken on rd_beat,
    and within the page's bound of that beat."""
    await bench.wait_for(lambda: flushes_of(bench, llid, mark), 400, f"the flush of LLID {llid:#x}")
    await bench.wait_for(lambda: arrival(bench, frame), 400, f"the frame of LLID {llid:#x}")
    flush = flushes_of(bench, llid, mark)[0]
    eof = arrival(bench, frame)[1]
    bench.log.info(f"LLID {llid:#x}: write ended at {frame.sent_at}, eof beat taken at {eof}, "
                   f"flushed at {flush}")
    bench.check(frame.sent_at < flush, f"LLID {llid:#x}: flushed at {flush}, before the write ended "
                                       f"at {frame.sent_at}")
    bench.check(eof < flush <= eof + FLUSH_AFTER_WAIT,
                f"LLID {llid:#x}: flushed at {flush}, eof beat taken at {eof}, the flush must "
                f"follow within {FLUSH_AFTER_WAIT} cycles")


@cocotb.test()
async def test_dsq_close_held_frame(dut):
    """A queue closed while the beats of its frame are held at rd_beat is flushed only after the
    frame's last beat is taken, and a frame of another queue held there delays no other flush."""
    bench = await bench_up(dut, [5, 6, 7, 8], watchdog=20000)
    bench.auto_sched = False

    # Hold a whole frame of LLID 5 in the output and close its queue
    held = bench.send(5, 56)
    behind = bench.send(5, 300)
    await bench.drain()
    bench.rd_ready_prob = 0.0
    await hold_read(bench, 5, len(held.payload))
    mark = len(bench.flushed)
    bench.qctl(5, False)
    bench.log.info(f"closing LLID 5 at cycle {bench.cycle} with its frame held at rd_beat")
    await bench.clocks(HOLD // 2)

    # Ask for the closed queue, which still holds the frame behind
    done = await hold_read(bench, 5, 0)
    bench.check(done[3] == 1, f"rd_done {done} for the closed queue, empty expected")
    await bench.clocks(HOLD // 2)
    bench.check(not flushes_of(bench, 5, mark), f"LLID 5 flushed at {flushes_of(bench, 5, mark)} "
                                                f"with its frame held at rd_beat")
    bench.rd_ready_prob = 1.0
    await check_flush_after(bench, 5, mark, held)

    # Hold a frame of LLID 6 and one of LLID 7 behind it, with more frames queued
    first = bench.send(6, 24)
    second = bench.send(7, 32)
    queued = [bench.send(7, 200), bench.send(8, 100)]
    await bench.drain()
    bench.rd_ready_prob = 0.0
    await hold_read(bench, 6, len(first.payload))
    await hold_read(bench, 7, len(second.payload))

    # Close LLID 8, with nothing in the output, then LLID 7
    mark = len(bench.flushed)
    bench.qctl(8, False)
    closed8 = bench.cycle + 1
    await bench.clocks(2 * FLUSH_AFTER_CLOSE)
    bench.qctl(7, False)
    await bench.clocks(HOLD)
    got8 = flushes_of(bench, 8, mark)
    bench.log.info(f"LLID 8 closed at {closed8} and flushed at {got8}")
    bench.check(len(got8) == 1 and got8[0] <= closed8 + FLUSH_AFTER_CLOSE,
                f"LLID 8 flushed at {got8}, closed at {closed8} with no frame in flight")
    bench.check(not flushes_of(bench, 7, mark), f"LLID 7 flushed at {flushes_of(bench, 7, mark)} "
                                                f"with its frame held behind another")
    bench.rd_ready_prob = 1.0
    await check_flush_after(bench, 7, mark, second)

    # Check the frames held left whole and the queued ones were flushed
    await bench.clocks(20)
    bench.check([r[1] for r in bench.received] == [held.payload, first.payload, second.payload],
                "the held frames did not leave whole and in order")
    flushed = sorted((e[2], e[3]) for e in bench.cnt_events if e[1] == CNT_DSQ_FLUSH)
    expected = sorted([(5, len(behind.payload))] + [(f.llid, len(f.payload)) for f in queued])
    bench.check(flushed == expected, f"flush counts {flushed}, expected {expected}")
    bench.score(flushable={5, 7, 8})
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after the flushes, {CELLS} expected")
    bench.finish()


@cocotb.test()
async def test_dsq_close_read_and_write_held(dut):
    """A queue closed during a read, or during a write read right behind the writer, is flushed
    only after the last beat of that frame is taken at rd_beat and the write has ended."""
    bench = await bench_up(dut, [5, 6], watchdog=30000)
    bench.auto_sched = False
    cases = (("read", 5, 2000, 0.0), ("write", 6, 600, 0.7))
    for name, llid, nbytes, gap in cases:
        if gap:
            bench.tx_gap = gap
            frame = bench.send(llid, nbytes)
            await bench.wait_for(lambda: bench.nonempty and bench.nonempty[-1][1] == llid, 400,
                                 "the nonempty")
        else:
            frame = bench.send(llid, nbytes)
            await bench.drain()
        behind = bench.send(llid, 100)

        # Read with backpressure and close once the first beat has left
        mark = len(bench.flushed)
        marks = (len(bench.rd_dones), len(bench.received))
        bench.rd_ready_prob = 0.3
        bench.req_pending = llid
        await bench.wait_for(lambda: bench.rx_in_frame, 400, "the first beat")
        bench.qctl(llid, False)
        closed = bench.cycle + 1
        bench.log.info(f"{name} case: closing LLID {llid:#x} at cycle {closed}, "
                       f"{len(bench.rx_beats)} beats out, {bench.tx_pos} bytes written")

        # Hold the read port from the rd_done on
        await bench.wait_for(lambda: len(bench.rd_dones) > marks[0], 4000, "the rd_done")
        bench.rd_ready_prob = 0.0
        bench.check(len(bench.received) == marks[1], f"{name} case: the frame left before its "
                                                      f"rd_done, so no beat was held")
        await bench.clocks(HOLD)
        bench.check(not flushes_of(bench, llid, mark), f"{name} case: flushed at "
                                                       f"{flushes_of(bench, llid, mark)} with "
                                                       f"beats held at rd_beat")
        bench.rd_ready_prob = 1.0
        await check_flush_after(bench, llid, mark, frame)
        bench.tx_gap = 0.0
        await bench.drain()
        bench.check(arrival(bench, behind) is None, f"{name} case: the frame behind the close left")
        await bench.open_queues([llid])

    bench.score(flushable={5, 6})
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after the flushes, {CELLS} expected")
    bench.finish()


@cocotb.test()
async def test_dsq_close_random_held(dut):
    """Random short frames, a read port held for long stretches, and closes and reopens as the MPCP
    engine makes them: no beat of a queue leaves once its flushed is sent."""
    llids = list(range(6))
    bench = await bench_up(dut, llids, watchdog=120000)
    rng = bench.rng
    bench.tx_gap = 0.1
    state = {llid: "open" for llid in llids}
    closes = []
    reopened = {}

    def scheduler_port(b):
        # Alternate held stretches and flow
        if b.cycle % 600 == 0:
            b.rd_ready_prob = 0.0 if rng.random() < 0.5 else 0.6

    bench.on_cycle.append(scheduler_port)
    for burst in range(10):
        for _ in range(24):
            bench.send(rng.choice(llids + [BCAST]), rng.choice([rng.randint(1, 64),
                                                                rng.randint(65, 600)]))
        for _ in range(rng.randint(4, 16)):
            await bench.clocks(rng.randint(20, 120))
            llid = rng.choice(llids)
            if state[llid] == "open":
                bench.qctl(llid, False)
                state[llid] = "closing"
                closes.append((bench.cycle + 1, llid, len(bench.flushed)))
            # Reopen only after the flushed of the last close, as the MPCP engine does
            for other, mode in state.items():
                pending = [c for c in closes if c[1] == other]
                if mode == "closing" and flushes_of(bench, other, pending[-1][2]):
                    bench.qctl(other, True)
                    state[other] = "open"
                    reopened.setdefault(other, []).append(bench.cycle + 1)
        bench.log.info(f"burst {burst}: {len(bench.sent)} sent, {len(bench.received)} received, "
                       f"{len(closes)} closes, {len(bench.flushed)} flushed")
    bench.on_cycle.remove(scheduler_port)
    bench.rd_ready_prob = 1.0
    await bench.drain(limit=60000)

    # Every close is answered once, and no beat of the queue is taken from its flushed on
    held = 0
    for closed, llid, mark in closes:
        got = flushes_of(bench, llid, mark)
        bench.check(got, f"LLID {llid} closed at {closed} was never flushed")
        if not got:
            continue
        flush = got[0]
        late = [(sof, eof) for rx_llid, _, _, sof, eof in bench.received
                if rx_llid == llid and sof <= flush <= eof]
        bench.check(not late, f"LLID {llid} flushed at {flush} inside its frames {late}")
        held += any(rx_llid == llid and closed <= eof < flush
                    for rx_llid, _, _, _, eof in bench.received)
    bench.check(len(bench.flushed) == len(closes), f"{len(bench.flushed)} flushed messages for "
                                                   f"{len(closes)} closes")
    passed = sum(1 for (closed, llid, mark), flushed in zip(closes, bench.flushed)
                 if flushed[1] != llid)
    bench.log.info(f"{len(closes)} closes, {held} of them waited for a frame's beats, "
                   f"the flushed order differs from the close order at {passed} places, {len(bench.received)} frames received")
    bench.check(held > 0, "no flush waited for beats at rd_beat (cover point)")
    bench.check(passed > 0, "no flush passed one that waited (cover point)")
    for llid, mode in state.items():
        if mode != "open":
            bench.qctl(llid, True)
    await bench.clocks(50)
    bench.score(flushable=set(llids))
    free = await bench.free_cells()
    bench.check(free == CELLS, f"{free} cells free after draining, {CELLS} expected")
    bench.finish()
