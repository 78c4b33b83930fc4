"""ONU downstream egress: cut-through, error marking, truncation and drop, null beat."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from onu_bench import (CNT_ONU_EGRESS_DROP, CNT_USQ_DELIVERED, AxisSink, CounterMonitor,
                       cfg_read, random_frame, seed_rng, start, val)
from test_usq import INPUTS, send_frame, wait_frames

SKID_DEPTH = 8
ADMIT_FREE = 4
REG_LEVEL = 1


@cocotb.test()
async def cut_through_order(dut):
    """Frames stream through in order; the first beat leaves a few cycles after it arrives."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    sink = AxisSink(dut, rng, ready_prob=1.0)
    counters = CounterMonitor(dut)
    await ClockCycles(dut.clk, 4)
    sent = []
    for _ in range(30):
        payload = random_frame(rng, 60, 400)
        llid = rng.randrange(64)
        bad = rng.random() < 0.2
        sent.append((payload, llid, bad))
        await send_frame(dut, rng, payload, llid, err=bad, gap_prob=0.1)
    await wait_frames(dut, sink, len(sent) + 1)
    assert sink.frames[0]["null"], "first transfer is not the null beat"
    got = sink.frames[1:]
    for number, ((payload, llid, bad), frame) in enumerate(zip(sent, got)):
        assert frame["data"] == payload and frame["llid"] == llid, f"frame {number} differs"
        assert frame["err"] == int(bad), f"frame {number}: error bit {frame['err']}, sent {bad}"
    good = [(CNT_USQ_DELIVERED, llid, len(p)) for p, llid, bad in sent if not bad]
    assert counters.of(CNT_USQ_DELIVERED) == good
    assert not counters.of(CNT_ONU_EGRESS_DROP)

    # Latency: one frame on an idle egress
    payload = random_frame(rng, 64, 64)
    task = cocotb.start_soon(send_frame(dut, rng, payload, 5))
    first_in = None
    for cycle in range(40):
        await RisingEdge(dut.clk)
        if first_in is None and val(dut.rx_valid):
            first_in = cycle
        if val(dut.m_axis_tvalid):
            break
    await task
    assert first_in is not None and cycle - first_in <= 2, f"cut-through latency {cycle - first_in}"
    dut._log.info(f"cut-through latency {cycle - first_in} cycles")
    dog.stop()


@cocotb.test()
async def skid_full_truncates_and_drops(dut):
    """Held tready: the first frame is cut in the last skid entry, the next is dropped whole."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    sink = AxisSink(dut, rng, ready_prob=1.0)
    counters = CounterMonitor(dut)
    await ClockCycles(dut.clk, 4)
    sink.hold = True
    first = random_frame(rng, 100, 100)
    second = random_frame(rng, 80, 80)
    await send_frame(dut, rng, first, 11)
    await send_frame(dut, rng, second, 12)
    assert await cfg_read(dut, REG_LEVEL) == SKID_DEPTH
    sink.hold = False
    await wait_frames(dut, sink, 2)
    await ClockCycles(dut.clk, 20)
    cut = sink.frames[1]
    assert cut["err"] == 1 and cut["data"] == first[:4 * SKID_DEPTH], "truncated frame wrong"
    assert len(sink.frames) == 2, "the second frame must be dropped whole"
    assert counters.of(CNT_ONU_EGRESS_DROP) == [(CNT_ONU_EGRESS_DROP, 11, 100),
                                                (CNT_ONU_EGRESS_DROP, 12, 80)]
    assert not counters.of(CNT_USQ_DELIVERED)
    dog.stop()


@cocotb.test()
async def random_backpressure_accounting(dut):
    """Every good frame leaves intact, or leaves marked and counted, or is counted as dropped."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    sink = AxisSink(dut, rng, ready_prob=0.85)
    counters = CounterMonitor(dut)
    await ClockCycles(dut.clk, 4)
    sent = []
    for number in range(80):
        payload = random_frame(rng, 60, 200)
        sent.append((payload, number % 64))
        sink.hold = rng.random() < 0.15
        await send_frame(dut, rng, payload, number % 64, gap_prob=0.05)
    sink.hold = False
    await ClockCycles(dut.clk, 200)
    got = sink.frames[1:]
    dropped = counters.of(CNT_ONU_EGRESS_DROP)
    delivered = counters.of(CNT_USQ_DELIVERED)
    # Walk the sent frames against what came out
    out_index = 0
    drop_index = 0
    intact = 0
    for payload, llid in sent:
        frame = got[out_index] if out_index < len(got) else None
        if frame is not None and frame["llid"] == llid and payload.startswith(frame["data"]):
            out_index += 1
            if frame["err"] == 0:
                assert frame["data"] == payload, "good frame cut short without the error bit"
                intact += 1
                continue
            assert len(frame["data"]) < len(payload) or frame["data"] == payload
        assert drop_index < len(dropped) and dropped[drop_index] == (CNT_ONU_EGRESS_DROP, llid,
                                                                     len(payload)), \
            f"frame of LLID {llid} neither delivered intact nor counted"
        drop_index += 1
    assert out_index == len(got), "frames left the egress that were never sent"
    assert drop_index == len(dropped) and len(delivered) == intact
    dut._log.info(f"{intact} intact, {len(dropped)} dropped or cut of {len(sent)}")
    assert intact > 20 and dropped, "the mix did not exercise both outcomes"
    dog.stop()


@cocotb.test()
async def registers(dut):
    """Register reset values, a write and read back, and errors for unknown accesses."""
    from onu_bench import cfg_access, cfg_write
    dog = await start(dut, INPUTS)
    assert await cfg_read(dut, 0) == ADMIT_FREE
    assert await cfg_read(dut, 2) == 0
    await cfg_write(dut, 0, 6)
    assert await cfg_read(dut, 0) == 6
    status = await cfg_read(dut, 3)
    assert status & 0x6 == 0
    for index, table in ((4, False), (0x400, False), (0, True)):
        _, err, cycles = await cfg_access(dut, index, table=table)
        assert err and cycles <= 2, f"access {index} table {table} must fail"
    dog.stop()
