"""OLT upstream buffer: store and forward, rewind, drop when full, null beat after reset."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from onu_bench import (CNT_USQ_DELIVERED, CNT_USQ_DROP, AxisSink, CounterMonitor, cfg_read,
                       cfg_access, frame_beats, random_frame, reset, seed_rng, start, val)

INPUTS = ["cfg_valid", "cfg_is_table", "cfg_index", "cfg_write", "cfg_wdata", "rx_valid",
          "rx_data", "rx_keep", "rx_sof", "rx_eof", "rx_err", "rx_llid", "m_axis_tready"]

DEPTH_WORDS = 8192
ADMIT_WORDS = 252
REG_ADMIT, REG_LEVEL, REG_FRAMES, REG_STATUS = 0, 1, 2, 3


def frame_words(length):
    """Words a stored frame takes: one header and its data words."""
    return 1 + (length + 7) // 8


async def send_frame(dut, rng, payload, llid, err=False, gap_prob=0.0, ipg=3, with_sof=True):
    """Drive one frame on rx_beat, with random gaps inside it and an idle gap after it."""
    beats = frame_beats(payload)
    for index, (data, keep, sof, eof) in enumerate(beats):
        while gap_prob and rng.random() < gap_prob:
            dut.rx_valid.value = 0
            await RisingEdge(dut.clk)
        dut.rx_valid.value = 1
        dut.rx_data.value = data
        dut.rx_keep.value = keep
        dut.rx_sof.value = 1 if (sof and with_sof) else 0
        dut.rx_eof.value = 1 if eof else 0
        dut.rx_err.value = 1 if (eof and err) else 0
        dut.rx_llid.value = llid if sof else rng.getrandbits(15)
        await RisingEdge(dut.clk)
    dut.rx_valid.value = 0
    dut.rx_sof.value = 0
    dut.rx_eof.value = 0
    dut.rx_err.value = 0
    await ClockCycles(dut.clk, ipg)


async def wait_frames(dut, sink, count, limit=200_000):
    for _ in range(limit):
        if len(sink.frames) >= count:
            return
        await RisingEdge(dut.clk)
    raise AssertionError(f"only {len(sink.frames)} of {count} frames left the egress")


def check_null_first(sink):
    first = sink.frames[0]
    assert first["null"] and first["err"] == 1 and first["llid"] == 0x7FFF, \
        f"first transfer after reset is not the null beat: {first}"


@cocotb.test()
async def store_and_forward_backpressure(dut):
    """Random frames with gaps and random tready arrive whole and in order."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    sink = AxisSink(dut, rng, ready_prob=0.6)
    counters = CounterMonitor(dut)
    sent = []
    for number in range(60):
        payload = random_frame(rng, 60, 600)
        llid = rng.randrange(512)
        sent.append((payload, llid))
        await send_frame(dut, rng, payload, llid, gap_prob=0.2, ipg=rng.randint(3, 8))
        if number % 20 == 0:
            dut._log.info(f"sent {number + 1} frames")
    await wait_frames(dut, sink, len(sent) + 1)
    await ClockCycles(dut.clk, 20)
    check_null_first(sink)
    got = sink.frames[1:]
    assert len(got) == len(sent), f"{len(got)} frames out, {len(sent)} in"
    for number, ((payload, llid), frame) in enumerate(zip(sent, got)):
        assert frame["data"] == payload, f"frame {number}: data differs"
        assert frame["llid"] == llid and frame["err"] == 0, f"frame {number}: TUSER {frame}"
    delivered = counters.of(CNT_USQ_DELIVERED)
    assert delivered == [(CNT_USQ_DELIVERED, llid, len(p)) for p, llid in sent], \
        "delivered counter events differ from the frames sent"
    assert not counters.of(CNT_USQ_DROP)
    assert await cfg_read(dut, REG_LEVEL) == 0
    assert await cfg_read(dut, REG_FRAMES) == 0
    dut._log.info(f"{len(sent)} frames passed with {sink.stalls} stalled beats")
    dog.stop()


@cocotb.test()
async def errored_frames_rewound(dut):
    """Frames with err on their last beat vanish and leave no words behind."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    sink = AxisSink(dut, rng, ready_prob=0.8)
    counters = CounterMonitor(dut)
    good = []
    for number in range(50):
        payload = random_frame(rng, 60, 400)
        llid = rng.randrange(512)
        bad = rng.random() < 0.4
        if not bad:
            good.append((payload, llid))
        await send_frame(dut, rng, payload, llid, err=bad, gap_prob=0.1)
    await wait_frames(dut, sink, len(good) + 1)
    await ClockCycles(dut.clk, 50)
    got = sink.frames[1:]
    assert [(f["data"], f["llid"]) for f in got] == good, "good frames differ after rewinds"
    assert not counters.of(CNT_USQ_DROP), "errored frames must not count as drops"
    assert await cfg_read(dut, REG_LEVEL) == 0, "rewound frames left words in the buffer"
    dut._log.info(f"{len(good)} good frames out of 50, buffer empty")
    dog.stop()


@cocotb.test()
async def drop_when_full(dut):
    """With tready held low, frames beyond the buffer are dropped whole and counted."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    sink = AxisSink(dut, rng, ready_prob=1.0)
    sink.hold = True
    counters = CounterMonitor(dut)
    length = 990
    sent = []
    # Model admission: a frame needs ADMIT_WORDS free words at its first beat
    used = 0
    expect_kept, expect_dropped = [], []
    for number in range(70):
        payload = random_frame(rng, length, length)
        llid = rng.randrange(512)
        sent.append((payload, llid))
        free = DEPTH_WORDS - used
        # Keep clear of the few words the egress prefetch frees
        assert abs(free - ADMIT_WORDS) > 8, "frame size puts admission on a knife edge"
        if free >= ADMIT_WORDS:
            used += frame_words(length)
            expect_kept.append((payload, llid))
        else:
            expect_dropped.append((CNT_USQ_DROP, llid, length))
        await send_frame(dut, rng, payload, llid, gap_prob=0.0)
    dut._log.info(f"model keeps {len(expect_kept)} frames, drops {len(expect_dropped)}")
    await ClockCycles(dut.clk, 20)
    assert counters.of(CNT_USQ_DROP) == expect_dropped, "drop events differ from the model"
    sink.hold = False
    await wait_frames(dut, sink, len(expect_kept) + 1)
    await ClockCycles(dut.clk, 50)
    got = [(f["data"], f["llid"]) for f in sink.frames[1:]]
    assert got == expect_kept, "kept frames differ from the model"
    # Space is back: one more frame passes
    payload = random_frame(rng, 100, 100)
    await send_frame(dut, rng, payload, 7)
    await wait_frames(dut, sink, len(expect_kept) + 2)
    assert sink.frames[-1]["data"] == payload
    dog.stop()


@cocotb.test()
async def null_beat_after_reset(dut):
    """No valid before core_ready, then a null beat first, also after a reset mid-frame."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    sink = AxisSink(dut, rng, ready_prob=0.7)
    await ClockCycles(dut.clk, 10)
    assert len(sink.frames) == 1, "expected exactly the null beat"
    check_null_first(sink)

    # Reset in the middle of a frame being delivered
    slow = [(random_frame(rng, 800, 1200), rng.randrange(512)) for _ in range(4)]
    sink.ready_prob = 0.3
    for payload, llid in slow:
        await send_frame(dut, rng, payload, llid)
    for _ in range(20_000):
        await RisingEdge(dut.clk)
        if len(sink.partial) > 100:
            break
    assert len(sink.partial) > 100, "no frame was in progress"
    dut._log.info("reset with a frame half delivered")
    dut.rst_n.value = 0
    cut = bytes(sink.partial)
    await ClockCycles(dut.clk, 2)
    assert val(dut.m_axis_tvalid) == 0, "tvalid high in reset"
    sink.partial = bytearray()
    sink.llids = set()
    frames_before = len(sink.frames)
    dut.core_ready.value = 0
    dut.rst_n.value = 1
    for _ in range(30):
        await RisingEdge(dut.clk)
        assert val(dut.m_axis_tvalid) == 0, "tvalid high before core_ready"
    dut.core_ready.value = 1
    sink.ready_prob = 1.0
    # Beats of a frame already in progress at core_ready are discarded
    tail = random_frame(rng, 200, 200)
    await send_frame(dut, rng, tail, 3, with_sof=False)
    fresh = random_frame(rng, 300, 300)
    await send_frame(dut, rng, fresh, 9)
    await wait_frames(dut, sink, frames_before + 2)
    await ClockCycles(dut.clk, 20)
    after = sink.frames[frames_before:]
    assert after[0]["null"] and after[0]["err"] == 1, f"no null beat after the reset: {after[0]}"
    assert [f["data"] for f in after[1:]] == [fresh], "the cut frame's tail was not discarded"
    assert len(cut) > 100
    # Register access in the first cycle after reset
    rdata, err, cycles = await cfg_access(dut, REG_ADMIT)
    assert rdata == ADMIT_WORDS and not err and cycles <= 2
    _, err, _ = await cfg_access(dut, 40)
    assert err, "unknown register must answer with an error"
    dog.stop()


@cocotb.test()
async def register_access_after_reset(dut):
    """A register access in the first cycle after reset is answered within two cycles."""
    dog = await start(dut, INPUTS)
    dut.rst_n.value = 0
    dut.core_ready.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    rdata, err, cycles = await cfg_access(dut, REG_ADMIT)
    assert (rdata, err) == (ADMIT_WORDS, 0) and cycles <= 2, (rdata, err, cycles)
    status = await cfg_read(dut, REG_STATUS)
    assert status & 1, "null beat must be pending after reset"
    _, err, _ = await cfg_access(dut, REG_ADMIT, table=True)
    assert err, "table access must answer with an error"
    dog.stop()


@cocotb.test()
async def overflow_after_admission(dut):
    """A frame longer than USQ_ADMIT allows is rewound when the buffer runs out, and counted."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    sink = AxisSink(dut, rng, ready_prob=1.0)
    sink.hold = True
    counters = CounterMonitor(dut)
    admit = 20
    await cfg_access(dut, REG_ADMIT, write=True, wdata=admit)
    # Fill the buffer to just above the admission level with 400-byte frames
    length = 400
    used = 0
    kept = []
    while DEPTH_WORDS - used - frame_words(length) >= admit + 8:
        payload = random_frame(rng, length, length)
        kept.append(payload)
        used += frame_words(length)
        await send_frame(dut, rng, payload, 1)
    free = DEPTH_WORDS - used
    dut._log.info(f"{len(kept)} frames stored, {free} words free")
    # This frame is admitted but needs more words than are free
    big = random_frame(rng, 8 * free + 200, 8 * free + 200)
    await send_frame(dut, rng, big, 2)
    await ClockCycles(dut.clk, 10)
    assert counters.of(CNT_USQ_DROP) == [(CNT_USQ_DROP, 2, len(big))]
    status = await cfg_read(dut, REG_STATUS)
    assert status & 0x6 == 0, "frame state not closed after the overflow"
    sink.hold = False
    await wait_frames(dut, sink, len(kept) + 1)
    # The rewound space is reused by the next frame
    small = random_frame(rng, 64, 64)
    await send_frame(dut, rng, small, 3)
    await wait_frames(dut, sink, len(kept) + 2)
    await ClockCycles(dut.clk, 20)
    assert [f["data"] for f in sink.frames[1:]] == kept + [small]
    assert await cfg_read(dut, REG_LEVEL) == 0
    dog.stop()
