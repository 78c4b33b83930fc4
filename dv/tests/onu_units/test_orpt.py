"""ONU priority queues: REPORT values against a model, admission, packing inside grants."""

import collections

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from onu_bench import (CNT_ORPT_DROP, LLID_BCAST, CounterMonitor, cfg_read, cfg_write,
                       frame_beats, seed_rng, start, val)

INPUTS = ["time_load", "time_load_tq", "cfg_valid", "cfg_is_table", "cfg_index", "cfg_write",
          "cfg_wdata", "s_axis_tdata", "s_axis_tkeep", "s_axis_tlast", "s_axis_tuser",
          "s_axis_tvalid", "exec_valid", "exec_length", "exec_discovery", "onu_llid",
          "mpcp_data", "mpcp_keep", "mpcp_sof", "mpcp_eof", "mpcp_llid", "mpcp_valid",
          "host_data", "host_keep", "host_sof", "host_eof", "host_valid", "mac_ready"]

REG_STRETCH, REG_OVERHEAD, REG_TAIL, REG_MPCP_BYTES, REG_HOST_BYTES, REG_MPCP_WAIT = range(6)
REG_THRESHOLD = 8
REG_QUEUE = 16
QUEUES, SETS = 8, 4
REGION_WORDS = 1024
CNT_DSQ_RESET_DISCARD = 11
RING_FRAMES = 128
ONU_LLID = 0x123
TIME_MOD = 1 << 32
CLOCK_MOD = 5 * TIME_MOD


class Model:
    """Queues, admission and REPORT values as the specification states them."""

    def __init__(self):
        self.queues = [collections.deque() for _ in range(QUEUES)]
        self.stretch = 3748
        self.overhead = 24
        self.tail = 2
        self.mpcp_bytes = 89
        self.host_bytes = 1514
        self.thresholds = [2000, 4000, 6000, 65535]

    def tq(self, length):
        wire = max(length, 60) + self.overhead
        return -(-(wire * self.stretch) // 65536)

    def charge(self, frame, host=None):
        """Length in TQ that the unit charges for a frame it sent."""
        if frame["mpcpdu"]:
            return self.tq(self.mpcp_bytes)
        if host is not None and frame["data"] == host:
            return self.tq(self.host_bytes)
        return self.tq(len(frame["data"]))

    def admit(self, queue, payload):
        words = sum((len(p) + 7) // 8 for p in self.queues[queue])
        if (len(payload) > 2000 or words + (len(payload) + 7) // 8 > REGION_WORDS
                or len(self.queues[queue]) >= RING_FRAMES):
            return False
        self.queues[queue].append(payload)
        return True

    def report(self, queue, qset):
        total_bytes = total_tq = 0
        for payload in self.queues[queue]:
            if total_bytes + len(payload) > self.thresholds[qset]:
                break
            total_bytes += len(payload)
            total_tq += self.tq(len(payload))
        return total_tq


async def send_axis(dut, rng, payload, queue, gap_prob=0.1):
    for data, keep, _, last in frame_beats(payload):
        while rng.random() < gap_prob:
            dut.s_axis_tvalid.value = 0
            await RisingEdge(dut.clk)
        dut.s_axis_tvalid.value = 1
        dut.s_axis_tdata.value = data
        dut.s_axis_tkeep.value = keep
        dut.s_axis_tlast.value = 1 if last else 0
        dut.s_axis_tuser.value = queue
        while True:
            await ReadOnly()
            ready = val(dut.s_axis_tready)
            await RisingEdge(dut.clk)
            if ready:
                break
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tlast.value = 0


async def close_ingress(dut, rng, beats=1):
    """End the frame that a reset may have cut; the ingress takes and discards it."""
    tail = bytes(rng.getrandbits(8) for _ in range(4 * beats - rng.randrange(4)))
    dut._log.info(f"closing the ingress with {beats} beats")
    await send_axis(dut, rng, tail, rng.randrange(QUEUES))


async def start_open(dut, rng, watchdog_cycles=200_000):
    """Reset, then close the ingress so the next frame is the first one queued."""
    dog = await start(dut, INPUTS, watchdog_cycles=watchdog_cycles)
    await close_ingress(dut, rng)
    return dog


async def send_source(dut, prefix, rng, payload, llid=0):
    """Stream one frame on the MPCP or host port without gaps once it is taken."""
    for data, keep, first, last in frame_beats(payload):
        getattr(dut, f"{prefix}_valid").value = 1
        getattr(dut, f"{prefix}_data").value = data
        getattr(dut, f"{prefix}_keep").value = keep
        getattr(dut, f"{prefix}_sof").value = 1 if first else 0
        getattr(dut, f"{prefix}_eof").value = 1 if last else 0
        if prefix == "mpcp":
            dut.mpcp_llid.value = llid
        while True:
            await ReadOnly()
            ready = val(getattr(dut, f"{prefix}_ready"))
            await RisingEdge(dut.clk)
            if ready:
                break
    getattr(dut, f"{prefix}_valid").value = 0
    del rng


def read_report(dut):
    flat = val(dut.report_qlen)
    return [[(flat >> (16 * (s * QUEUES + q))) & 0xFFFF for q in range(QUEUES)]
            for s in range(SETS)]


async def settle(dut, limit=2000):
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if val(dut.report_busy) == 0 and val(dut.s_axis_tready):
            await RisingEdge(dut.clk)
            return
    raise AssertionError("REPORT values did not settle")


async def compare_report(dut, model, label):
    await settle(dut)
    await ReadOnly()
    got = read_report(dut)
    expect = [[model.report(q, s) for q in range(QUEUES)] for s in range(SETS)]
    await RisingEdge(dut.clk)
    assert got == expect, f"{label}: REPORT {got}, model {expect}"
    dut._log.info(f"{label}: 32 REPORT values match")


def mac_words(length):
    """Words that gep_mac sends for a frame up to the one that holds the Terminate."""
    return 3 + (max(length, 60) + 4) // 4


class MacSink:
    """gep_mac stand-in: ready between frames after a gap, never dropped inside a frame.

    With ipg set to (IPG_NUM, IPG_DEN) the gap is the one of the MAC page: the next sof is taken
    no earlier than the Start word after three idle words and the accumulator's extra words.
    Otherwise it is 2 to 6 cycles."""

    def __init__(self, dut, rng, ipg=None):
        self.dut = dut
        self.rng = rng
        self.ipg = ipg
        self.accumulator = 0
        self.frames = []
        self.partial = None
        self.gap = 0
        self.valid_cycles = []
        cocotb.start_soon(self._run())

    def stretched_gap(self, frame):
        """Cycles from the eof handshake to the next sof that gep_mac takes."""
        num, den = self.ipg
        self.accumulator += (max(len(frame["data"]), 60) + 4) * num
        extra = self.accumulator // (4 * den)
        self.accumulator -= extra * 4 * den
        next_sof = frame["start"] + mac_words(len(frame["data"])) + 3 + extra
        return next_sof - frame["end"] - 1

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            ready = self.partial is not None or self.gap == 0
            if self.gap:
                self.gap -= 1
            dut.mac_ready.value = 1 if ready else 0
            await ReadOnly()
            if not val(dut.rst_n):
                # A frame cut by the reset is gep_mac's to close
                self.partial = None
                self.gap = 0
                continue
            now = val(dut.now_tq) * 5 + val(dut.now_phase)
            if val(dut.mac_valid):
                self.valid_cycles.append(now)
            if not (ready and val(dut.mac_valid)):
                assert self.partial is None or not ready, "underrun inside a frame"
                continue
            keep = val(dut.mac_keep)
            data = val(dut.mac_data).to_bytes(4, "little")[:bin(keep).count("1")]
            if val(dut.mac_sof):
                assert self.partial is None, "sof inside a frame"
                self.partial = {"start": now, "data": bytearray(), "llid": val(dut.mac_llid),
                                "mpcpdu": val(dut.mac_mpcpdu)}
            assert self.partial is not None, "beat outside a frame"
            self.partial["data"] += data
            if val(dut.mac_eof):
                self.partial["end"] = now
                self.partial["data"] = bytes(self.partial["data"])
                self.frames.append(self.partial)
                self.gap = self.stretched_gap(self.partial) if self.ipg else self.rng.randint(2, 6)
                self.partial = None


async def fill_queues(dut, rng, model, counters, count, low=60, high=1514):
    expected_drops = []
    earlier = len(counters.of(CNT_ORPT_DROP))
    for _ in range(count):
        queue = rng.randrange(QUEUES)
        payload = bytes(rng.getrandbits(8) for _ in range(rng.randint(low, high)))
        if not model.admit(queue, payload):
            expected_drops.append((CNT_ORPT_DROP, LLID_BCAST, len(payload)))
        await send_axis(dut, rng, payload, queue)
    await settle(dut)
    assert counters.of(CNT_ORPT_DROP)[earlier:] == expected_drops, \
        "drop events differ from the model"
    return expected_drops


def unwrap(clock, origin):
    """A local time in clocks as a plain number near origin, across the 2^32 TQ wrap."""
    d = (clock - origin) % CLOCK_MOD
    return origin + (d - CLOCK_MOD if d >= CLOCK_MOD // 2 else d)


async def run_grant(dut, rng, model, sink, length, mpcp=None, host=None, discovery=False,
                    at=None):
    """Release one grant, at local clock at when given, and check what was packed into it."""
    await RisingEdge(dut.clk)
    await ReadOnly()
    if at is not None:
        while (val(dut.now_tq) * 5 + val(dut.now_phase) + 1) % CLOCK_MOD != at % CLOCK_MOD:
            await RisingEdge(dut.clk)
            await ReadOnly()
    exec_tq, exec_phase = val(dut.now_tq), val(dut.now_phase)
    await RisingEdge(dut.clk)
    dut.exec_valid.value = 1
    dut.exec_length.value = length
    dut.exec_discovery.value = 1 if discovery else 0
    await RisingEdge(dut.clk)
    dut.exec_valid.value = 0
    # The grant was taken in the cycle after the sample
    exec_phase += 1
    if exec_phase == 5:
        exec_tq, exec_phase = (exec_tq + 1) % TIME_MOD, 0
    end_tq, end_phase = exec_tq + length, exec_phase
    end_clock = end_tq * 5 + end_phase
    first = len(sink.frames)
    tasks = []
    if mpcp is not None:
        await ClockCycles(dut.clk, 5)
        tasks.append(cocotb.start_soon(send_source(dut, "mpcp", rng, mpcp, llid=LLID_BCAST)))
    if host is not None:
        tasks.append(cocotb.start_soon(send_source(dut, "host", rng, host)))
    origin = exec_tq * 5 + exec_phase
    while unwrap(val(dut.now_tq) * 5 + val(dut.now_phase), origin) < end_clock + 40:
        await RisingEdge(dut.clk)
    for task in tasks:
        task.cancel()
    dut.mpcp_valid.value = 0
    dut.host_valid.value = 0
    sent = sink.frames[first:]
    for frame in sent:
        frame["start"] = unwrap(frame["start"], origin)
        frame["end"] = unwrap(frame["end"], origin)
        assert frame["start"] >= origin, "frame started before the grant"
    # Walk the frames in order against the model
    ready = None
    for position, frame in enumerate(sent):
        start_clock = frame["start"]
        charge = model.charge(frame, host)
        if ready is not None:
            assert (end_clock - ready) // 5 >= charge + model.tail, \
                f"frame of {charge} TQ started with {(end_clock - ready) // 5} TQ left after " \
                f"the previous frame's charge"
        left = (end_clock - max(start_clock, ready if ready is not None else start_clock)) // 5
        # Earliest start of the next frame, one clock before this sof plus this charge
        ready = start_clock - 1 + 5 * charge
        if frame["mpcpdu"]:
            assert frame["data"] == mpcp and position == 0, "MPCPDU not first"
            continue
        assert not discovery, "data or host frame inside a discovery grant"
        if host is not None and frame["data"] == host:
            assert frame["llid"] == ONU_LLID
            continue
        queue = next((q for q in range(QUEUES)
                      if model.queues[q] and model.queues[q][0] == frame["data"]), None)
        assert queue is not None, "frame is not the head of any queue"
        tq = model.tq(len(frame["data"]))
        assert start_clock + 5 * tq <= end_clock, \
            f"frame of {tq} TQ at {start_clock} runs past the grant end {end_clock}"
        for higher in range(queue):
            if model.queues[higher]:
                head_tq = model.tq(len(model.queues[higher][0]))
                assert head_tq + model.tail > left, \
                    f"queue {queue} sent while queue {higher} had a fitting head"
        assert frame["llid"] == ONU_LLID
        model.queues[queue].popleft()
    return sent


@cocotb.test()
async def report_values_random(dut):
    """REPORT values follow the model for random frame mixes and thresholds."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=600_000)
    dut.onu_llid.value = ONU_LLID
    counters = CounterMonitor(dut)
    sink = MacSink(dut, rng)
    model = Model()
    await compare_report(dut, model, "empty")
    for round_number in range(3):
        model.thresholds = [rng.randint(100, 3000), rng.randint(1000, 6000),
                            rng.randint(2000, 9000), rng.choice([65535, rng.randint(3000, 9000)])]
        for qset, value in enumerate(model.thresholds):
            await cfg_write(dut, REG_THRESHOLD + qset, value)
        await compare_report(dut, model, f"round {round_number} thresholds")
        await fill_queues(dut, rng, model, counters, 30, low=40, high=1600)
        await compare_report(dut, model, f"round {round_number} after ingress")
        await run_grant(dut, rng, model, sink, rng.randint(100, 600))
        await compare_report(dut, model, f"round {round_number} after a grant")
    for queue in range(QUEUES):
        status = await cfg_read(dut, REG_QUEUE + queue)
        assert status & 0xFF == len(model.queues[queue]), f"queue {queue} frame count"
        words = sum((len(p) + 7) // 8 for p in model.queues[queue])
        assert (status >> 16) & 0x7FF == words, f"queue {queue} word count"
    dog.stop()


@cocotb.test()
async def admission_drops(dut):
    """A frame that does not fit its region or its ring is dropped whole and counted."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=600_000)
    counters = CounterMonitor(dut)
    model = Model()
    big = [bytes(rng.getrandbits(8) for _ in range(1000)) for _ in range(10)]
    for payload in big:
        model.admit(3, payload)
        await send_axis(dut, rng, payload, 3, gap_prob=0.0)
    small = [bytes([n % 256]) * 40 for n in range(RING_FRAMES + 3)]
    for payload in small:
        model.admit(5, payload)
        await send_axis(dut, rng, payload, 5, gap_prob=0.0)
    oversize = bytes(2100)
    model.admit(0, oversize)
    await send_axis(dut, rng, oversize, 0, gap_prob=0.0)
    await settle(dut)
    drops = counters.of(CNT_ORPT_DROP)
    assert drops == [(CNT_ORPT_DROP, LLID_BCAST, 1000)] * 2 + [(CNT_ORPT_DROP, LLID_BCAST, 40)] * 3 \
        + [(CNT_ORPT_DROP, LLID_BCAST, 2100)], f"drops {drops}"
    assert len(model.queues[3]) == 8 and len(model.queues[5]) == RING_FRAMES
    await compare_report(dut, model, "full queues")
    dog.stop()


@cocotb.test()
async def packing_and_priority(dut):
    """Grants carry the MPCPDU first, then host frames, then data by priority, never past the end."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=800_000)
    dut.onu_llid.value = ONU_LLID
    counters = CounterMonitor(dut)
    sink = MacSink(dut, rng)
    model = Model()
    await fill_queues(dut, rng, model, counters, 60, low=60, high=1514)
    total = 0
    for grant in range(12):
        if grant % 4 == 3:
            await fill_queues(dut, rng, model, counters, 15, low=60, high=1514)
        length = rng.randint(40, 900)
        heads = [model.tq(len(model.queues[q][0])) for q in range(QUEUES) if model.queues[q]]
        mpcp = bytes([0x01, 0x80, 0xC2, 0, 0, 1]) + bytes(rng.getrandbits(8) for _ in range(54)) \
            if rng.random() < 0.7 else None
        host = bytes(rng.getrandbits(8) for _ in range(rng.randint(64, 200))) \
            if rng.random() < 0.3 else None
        sent = await run_grant(dut, rng, model, sink, length, mpcp=mpcp, host=host)
        kinds = ["mpcp" if f["mpcpdu"] else ("host" if f["data"] == host else "data") for f in sent]
        # Margin for the MPCPDU wait and the MPCPDU, and for the host frame's charge if it went
        margin = 25 + (model.tq(model.host_bytes) if "host" in kinds else 0)
        could_fit = any(head + model.tail + margin <= length for head in heads)
        order = {"mpcp": 0, "host": 1, "data": 2}
        assert [order[k] for k in kinds] == sorted(order[k] for k in kinds), f"order {kinds}"
        if mpcp is not None and length > 20:
            assert kinds and kinds[0] == "mpcp", "MPCPDU did not go first"
        if could_fit:
            assert "data" in kinds, "a head frame fitted the grant but none was sent"
        total += len(sent)
        dut._log.info(f"grant {grant}: {length} TQ carried {kinds.count('data')} data frames")
    assert total > 12, "grants carried too little"
    # Discovery grant: MPCPDU only
    mpcp = bytes(60)
    sent = await run_grant(dut, rng, model, sink, 200, mpcp=mpcp, host=bytes(80), discovery=True)
    assert [f["mpcpdu"] for f in sent] == [1], "discovery grant must carry the MPCPDU alone"
    # Nothing is offered between grants
    before = len(sink.valid_cycles)
    await ClockCycles(dut.clk, 200)
    assert len(sink.valid_cycles) == before, "mac_valid outside a grant"
    dog.stop()


@cocotb.test()
async def grant_over_boundary(dut):
    """Grants that run across a multiple of 2^16 TQ still end their frames before the end."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=800_000)
    dut.onu_llid.value = ONU_LLID
    counters = CounterMonitor(dut)
    sink = MacSink(dut, rng)
    model = Model()
    carried = 0
    # End most grants a few TQ past the boundary, where the room is small before it
    for boundary, after in [(1 << 16, 8), (5 << 16, 30), (0x7FFF << 16, 60),
                            (0xABCD << 16, None)]:
        # Load the local time shortly before the boundary
        await fill_queues(dut, rng, model, counters, 30, low=60, high=1514)
        length = rng.randint(300, 900)
        before = length - after if after is not None else rng.randint(20, length - 20)
        await RisingEdge(dut.clk)
        dut.time_load.value = 1
        dut.time_load_tq.value = boundary - before
        await RisingEdge(dut.clk)
        dut.time_load.value = 0
        await ClockCycles(dut.clk, 3)

        # Run a grant across it
        sent = await run_grant(dut, rng, model, sink, length)
        data = sum(1 for frame in sent if not frame["mpcpdu"])
        assert data > 0, f"grant of {length} TQ across {boundary:#x} carried no frame"
        carried += data
        dut._log.info(f"grant of {length} TQ across {boundary:#x}, {before} TQ before it: "
                      f"{data} data frames")
    assert carried > 8, "grants across the boundaries carried too little"
    dog.stop()


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset while frames enter and leave empties the queues; the bus answers at once after it."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=400_000)
    dut.onu_llid.value = ONU_LLID
    counters = CounterMonitor(dut)
    sink = MacSink(dut, rng)
    model = Model()
    await fill_queues(dut, rng, model, counters, 12, low=200, high=1000)
    dut.exec_valid.value = 1
    dut.exec_length.value = 2000
    await RisingEdge(dut.clk)
    dut.exec_valid.value = 0
    ingress = cocotb.start_soon(send_axis(dut, rng, bytes(1400), 2))
    for _ in range(5000):
        await RisingEdge(dut.clk)
        if sink.partial is not None and len(sink.partial["data"]) > 100:
            break
    assert sink.partial is not None, "no frame in progress"
    dut._log.info("reset with a frame leaving and one arriving")
    ingress.cancel()
    dut.rst_n.value = 0
    dut.core_ready.value = 0
    dut.s_axis_tvalid.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert val(dut.mac_valid) == 0 and val(dut.s_axis_tready) == 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    value = await cfg_read(dut, REG_TAIL)
    assert value == 2, "register access in the first cycle after reset"
    for _ in range(10):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert val(dut.s_axis_tready) == 0, "ingress open before core_ready"
    await RisingEdge(dut.clk)
    dut.core_ready.value = 1

    # Finish the cut frame, which the ingress must drop and count once
    discards = len(counters.of(CNT_DSQ_RESET_DISCARD))
    await close_ingress(dut, rng, beats=rng.randint(2, 60))
    await compare_report(dut, Model(), "after reset")
    assert counters.of(CNT_DSQ_RESET_DISCARD)[discards:] == [
        (CNT_DSQ_RESET_DISCARD, LLID_BCAST, 0)], "cut frame not counted once"
    for queue in range(QUEUES):
        assert await cfg_read(dut, REG_QUEUE + queue) == 0, f"queue {queue} not empty"

    # Traffic resumes
    model = Model()
    await fill_queues(dut, rng, model, counters, 6, low=100, high=300)
    await compare_report(dut, model, "traffic after reset")
    await run_grant(dut, rng, model, sink, 600)
    assert not any(model.queues), "frames left behind after the reset"
    dog.stop()


@cocotb.test()
async def ingress_commit_gap(dut):
    """s_axis_tready drops for 5 to 9 cycles after every last beat while the frame commits."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng)
    gaps = []
    for number in range(12):
        payload = bytes(rng.getrandbits(8) for _ in range(rng.randint(40, 300)))
        await send_axis(dut, rng, payload, number % QUEUES, gap_prob=0.0)
        low = 0
        while True:
            await ReadOnly()
            if val(dut.s_axis_tready):
                break
            low += 1
            await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        gaps.append(low)
    dut._log.info(f"tready low after each last beat: {gaps}")
    assert all(5 <= gap <= 9 for gap in gaps), f"commit gaps {gaps}"
    dog.stop()


@cocotb.test()
async def reset_discard(dut):
    """After reset every beat up to and including the first TLAST is dropped and counted once."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS, watchdog_cycles=400_000)
    dut.onu_llid.value = ONU_LLID
    counters = CounterMonitor(dut)
    sink = MacSink(dut, rng)

    # Tail of a frame from before the reset, then the first real frames right behind it
    model = Model()
    await close_ingress(dut, rng, beats=rng.randint(1, 40))
    await compare_report(dut, model, "closing beats discarded")
    for queue in range(QUEUES):
        assert await cfg_read(dut, REG_QUEUE + queue) == 0, f"queue {queue} holds the tail"
    assert counters.of(CNT_DSQ_RESET_DISCARD) == [(CNT_DSQ_RESET_DISCARD, LLID_BCAST, 0)], \
        f"discard events {counters.of(CNT_DSQ_RESET_DISCARD)}"
    assert not counters.of(CNT_ORPT_DROP), "the discarded tail was counted as a drop"

    # A one-beat frame is a frame once the ingress is open
    single = bytes(rng.getrandbits(8) for _ in range(4))
    model.admit(0, single)
    await send_axis(dut, rng, single, 0, gap_prob=0.0)
    await fill_queues(dut, rng, model, counters, 8, low=60, high=800)
    await compare_report(dut, model, "frames after the discard")
    sent = await run_grant(dut, rng, model, sink, 3000)
    assert not any(model.queues), "frames left behind"
    assert any(f["data"] == single for f in sent), "one-beat frame not sent"
    assert len(counters.of(CNT_DSQ_RESET_DISCARD)) == 1, "more than one discard counted"
    dut._log.info(f"tail discarded once, {len(sent)} frames sent after it")
    dog.stop()


@cocotb.test()
async def registers(dut):
    """Every register resets, reads back, and unknown accesses answer with an error."""
    from onu_bench import cfg_access
    dog = await start(dut, INPUTS)
    resets = {REG_STRETCH: 3748, REG_OVERHEAD: 24, REG_TAIL: 2, REG_MPCP_BYTES: 89,
              REG_HOST_BYTES: 1514, REG_MPCP_WAIT: 16, REG_THRESHOLD: 2000,
              REG_THRESHOLD + 1: 4000, REG_THRESHOLD + 2: 6000, REG_THRESHOLD + 3: 65535}
    for index, value in resets.items():
        assert await cfg_read(dut, index) == value, f"register {index} reset value"
    for index in resets:
        value = 7 + index
        await cfg_write(dut, index, value)
        assert await cfg_read(dut, index) == value, f"register {index} read back"
    # Busy bits clear within one pass of the boundary engine over the empty queues
    await ClockCycles(dut.clk, 40)
    assert await cfg_read(dut, 24) == 0
    for index, table in ((6, False), (12, False), (25, False), (0x400, False), (0, True)):
        _, err, cycles = await cfg_access(dut, index, table=table)
        assert err and cycles <= 2, f"access {index} table {table} must fail"
    dog.stop()


def unused_heads(model, sent, origin, end_clock, slack):
    """Head frames that would still have fitted after the last frame of a grant."""
    last = max([max(frame["end"], frame["start"] - 1 + 5 * model.charge(frame))
                for frame in sent], default=origin)
    room = end_clock - last
    return [(q, model.tq(len(model.queues[q][0]))) for q in range(QUEUES)
            if model.queues[q] and 5 * (model.tq(len(model.queues[q][0])) + model.tail) + slack
            <= room]


@cocotb.test()
async def grant_over_wrap(dut):
    """Grants across the 2^32 TQ wrap of local time pack frames as they do elsewhere."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=900_000)
    dut.onu_llid.value = ONU_LLID
    counters = CounterMonitor(dut)
    sink = MacSink(dut, rng)
    model = Model()
    # Slack for the gap of the gep_mac stand-in and the unit's own decision latency
    slack = 60
    length = rng.randint(300, 900)
    cases = [
        ("ends 8 TQ past the wrap", None, 0, 8),
        ("ends 30 TQ past the wrap", None, 0, 30),
        ("ends 60 TQ past the wrap", None, 2, 60),
        ("starts at the wrap", 0, 0, None),
        ("starts in the last clock before the wrap", TIME_MOD - 1, 4, None),
        ("ends at the wrap", TIME_MOD - length, 0, None),
    ]
    carried = 0
    for name, pulse_tq, pulse_phase, after in cases:
        await fill_queues(dut, rng, model, counters, 25, low=60, high=1514)
        await compare_report(dut, model, f"{name}, before the grant")
        grant_length = length if pulse_tq is not None else rng.randint(300, 900)
        if pulse_tq is None:
            pulse_tq = TIME_MOD - grant_length + after
        pulse = (pulse_tq % TIME_MOD) * 5 + pulse_phase

        # Load the local time shortly before the pulse
        await RisingEdge(dut.clk)
        dut.time_load.value = 1
        dut.time_load_tq.value = (pulse_tq - 20) % TIME_MOD
        await RisingEdge(dut.clk)
        dut.time_load.value = 0

        # Run the grant and check it against the model
        sent = await run_grant(dut, rng, model, sink, grant_length, at=pulse)
        end_clock = pulse + 5 * grant_length
        assert pulse < 5 or end_clock >= 5 * TIME_MOD, f"{name}: the grant does not reach the wrap"
        data = sum(1 for frame in sent if not frame["mpcpdu"])
        assert data > 0, f"{name}: grant of {grant_length} TQ carried no frame"
        left = unused_heads(model, sent, pulse, end_clock, slack)
        assert not left, f"{name}: head frames {left} (queue, TQ) still fitted after the last frame"
        await compare_report(dut, model, f"{name}, after the grant")
        carried += data
        dut._log.info(f"{name}: grant of {grant_length} TQ from {pulse_tq % TIME_MOD:#x} phase "
                      f"{pulse_phase} carried {data} data frames")
    assert carried > 12, "grants across the wrap carried too little"
    dog.stop()


async def pulse_grant(dut, sink, length):
    """Release one grant and return its origin in clocks and the frames sent inside it."""
    await ReadOnly()
    origin = (val(dut.now_tq) * 5 + val(dut.now_phase) + 1) % CLOCK_MOD
    await RisingEdge(dut.clk)
    first = len(sink.frames)
    dut.exec_valid.value = 1
    dut.exec_length.value = length
    dut.exec_discovery.value = 0
    await RisingEdge(dut.clk)
    dut.exec_valid.value = 0
    while unwrap(val(dut.now_tq) * 5 + val(dut.now_phase), origin) < origin + 5 * length + 60:
        await RisingEdge(dut.clk)
    sent = sink.frames[first:]
    for frame in sent:
        frame["start"] = unwrap(frame["start"], origin)
        frame["end"] = unwrap(frame["end"], origin)
    return origin, sent


@cocotb.test()
async def mpcp_wait_and_charges(dut):
    """Data waits ORPT_MPCP_WAIT cycles after the pulse; MPCPDUs and host frames start only when
    their charged length fits, whatever their real length."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=400_000)
    dut.onu_llid.value = ONU_LLID
    counters = CounterMonitor(dut)
    sink = MacSink(dut, rng)
    model = Model()

    # Reserved cycles at the start of every grant
    for wait in (0, 7, 16, 31):
        await cfg_write(dut, REG_MPCP_WAIT, wait)
        small = bytes(rng.getrandbits(8) for _ in range(60))
        model.admit(0, small)
        await send_axis(dut, rng, small, 0, gap_prob=0.0)
        await settle(dut)
        origin, sent = await pulse_grant(dut, sink, 100)
        assert [f["data"] for f in sent] == [small], f"wait {wait}: sent {len(sent)} frames"
        model.queues[0].popleft()
        delay = sent[0]["start"] - origin
        dut._log.info(f"wait {wait}: first data sof {delay} clocks after the pulse")
        assert delay > wait, f"wait {wait}: data frame started {delay} clocks after the pulse"
    await cfg_write(dut, REG_MPCP_WAIT, 16)

    # Charged lengths: T of the charge plus ORPT_TAIL must fit, short grants carry nothing
    def charge(nbytes):
        return model.tq(nbytes) + model.tail

    mpcp = bytes([0x01, 0x80, 0xC2, 0, 0, 1]) + bytes(rng.getrandbits(8) for _ in range(54))
    host = bytes(rng.getrandbits(8) for _ in range(100))
    cases = [("mpcp", 89, charge(89) - 3, charge(89) + 12),
             ("mpcp", 89, charge(89) - 1, charge(89)),
             ("mpcp", 400, charge(400) - 3, charge(400) + 12),
             ("host", 1514, charge(1514) - 10, charge(1514) + 20),
             ("host", 100, charge(100) - 3, charge(100) + 12)]
    for source, charged, short, long in cases:
        await cfg_write(dut, REG_MPCP_BYTES if source == "mpcp" else REG_HOST_BYTES, charged)
        payload = mpcp if source == "mpcp" else host
        task = cocotb.start_soon(send_source(dut, source, rng, payload, llid=LLID_BCAST))
        _, sent = await pulse_grant(dut, sink, short)
        assert not sent, f"{source} charged {charged} bytes ({charge(charged)} TQ with the " \
                         f"tail) sent in a grant of {short} TQ"
        _, sent = await pulse_grant(dut, sink, long)
        assert [f["data"] for f in sent] == [payload], \
            f"{source} charged {charged} bytes not sent alone in a grant of {long} TQ"
        assert task.done(), f"{source} frame still waiting after it was sent"
        dut._log.info(f"{source} charged {charged} bytes: held in {short} TQ, sent in {long} TQ")
    assert not counters.of(CNT_ORPT_DROP)
    dog.stop()


@cocotb.test()
async def charge_full_range(dut):
    """MPCPDU, host and data frames are held by their charge over the whole range of the byte
    counts, the overhead and the stretch; nothing wraps."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=300_000)
    dut.onu_llid.value = ONU_LLID
    counters = CounterMonitor(dut)
    sink = MacSink(dut, rng)
    model = Model()
    mpcp = bytes([0x01, 0x80, 0xC2, 0, 0, 1]) + bytes(rng.getrandbits(8) for _ in range(54))
    host = bytes(rng.getrandbits(8) for _ in range(86))
    # Without the MPCPDU wait the first decision sees exactly the grant's length
    await cfg_write(dut, REG_MPCP_WAIT, 0)

    # Fixed charges, held in short grants and one TQ short of the fit
    cases = [("mpcp", 3748, 128, 4000, [40, 72, 150]),
             ("host", 3748, 128, 4067, [40, 92, 150]),
             ("mpcp", 3748, 210, 4095, [4]),
             ("mpcp", 65535, 255, 4095, [])]
    for source, stretch, overhead, charged, shorts in cases:
        model.stretch, model.overhead = stretch, overhead
        await cfg_write(dut, REG_STRETCH, stretch)
        await cfg_write(dut, REG_OVERHEAD, overhead)
        await cfg_write(dut, REG_MPCP_BYTES if source == "mpcp" else REG_HOST_BYTES, charged)
        fit = model.tq(charged) + model.tail
        dut._log.info(f"{source} charged {charged} bytes, overhead {overhead}, stretch "
                      f"{stretch}: {model.tq(charged)} TQ, fits a grant of {fit} TQ")
        payload = mpcp if source == "mpcp" else host
        task = cocotb.start_soon(send_source(dut, source, rng, payload, llid=LLID_BCAST))
        for length in shorts + [fit - 1]:
            _, sent = await pulse_grant(dut, sink, length)
            assert not sent, f"{source} of {model.tq(charged)} TQ sent in a grant of {length} TQ"
        _, sent = await pulse_grant(dut, sink, fit)
        assert [f["data"] for f in sent] == [payload], \
            f"{source} of {model.tq(charged)} TQ not sent alone in a grant of {fit} TQ"
        assert task.done(), f"{source} frame still waiting after it was sent"
        dut._log.info(f"{source}: held in {shorts + [fit - 1]} TQ, sent in {fit} TQ")

    # Largest data frame with the largest overhead
    model.stretch, model.overhead = 3748, 255
    await cfg_write(dut, REG_STRETCH, model.stretch)
    await cfg_write(dut, REG_OVERHEAD, model.overhead)
    frame = bytes(rng.getrandbits(8) for _ in range(2000))
    model.admit(0, frame)
    await send_axis(dut, rng, frame, 0, gap_prob=0.0)
    await settle(dut)
    fit = model.tq(len(frame)) + model.tail
    _, sent = await pulse_grant(dut, sink, fit - 1)
    assert not sent, f"data frame of {model.tq(len(frame))} TQ sent in a grant of {fit - 1} TQ"
    _, sent = await pulse_grant(dut, sink, fit)
    assert [f["data"] for f in sent] == [frame], f"data frame not sent in a grant of {fit} TQ"
    dut._log.info(f"data frame of 2000 bytes: held in {fit - 1} TQ, sent in {fit} TQ")
    assert not counters.of(CNT_ORPT_DROP)
    dog.stop()


@cocotb.test()
async def fec_gap_fit(dut):
    """With the FEC gap of gep_mac a frame starts only when the previous frame's charge leaves
    room for it, and every frame ends by the end of the grant."""
    rng = seed_rng(dut)
    dog = await start_open(dut, rng, watchdog_cycles=300_000)
    dut.onu_llid.value = ONU_LLID
    sink = MacSink(dut, rng, ipg=(32, 223))
    model = Model()
    mpcp_wait = 16
    first = bytes(rng.getrandbits(8) for _ in range(1915))
    second = bytes(rng.getrandbits(8) for _ in range(220))
    first_tq, second_tq = model.tq(len(first)), model.tq(len(second))
    total = first_tq + second_tq
    dut._log.info(f"charges {first_tq} and {second_tq} TQ, grants from {total - 16} TQ")

    # Sweep the grant one TQ at a time until the second frame has gone in three grants
    both = 0
    length = total - 16
    while both < 3:
        assert length < total + 40, "the second frame never followed the first"
        for queue, payload in ((0, first), (1, second)):
            if not model.queues[queue]:
                model.admit(queue, payload)
                await send_axis(dut, rng, payload, queue, gap_prob=0.0)
        await settle(dut)
        origin, sent = await pulse_grant(dut, sink, length)
        end_clock = origin + 5 * length

        # Every frame's Terminate leaves before the end of the grant
        for frame in sent:
            last_word = frame["start"] + mac_words(len(frame["data"])) - 1
            assert last_word < end_clock, \
                f"grant of {length} TQ: frame of {len(frame['data'])} bytes ends at clock " \
                f"{last_word}, {last_word - end_clock + 1} clocks past the end {end_clock}"

        # The first data decision comes once the MPCPDU wait is over
        data = [frame["data"] for frame in sent]
        first_fits = 5 * length - mpcp_wait >= 5 * (first_tq + model.tail)
        assert (first in data) == first_fits, \
            f"grant of {length} TQ: first frame sent {first in data}, expected {first_fits}"
        if first_fits:
            start = sent[data.index(first)]["start"]
            room = (end_clock - (start - 1 + 5 * first_tq)) // 5
            expect = room >= second_tq + model.tail
            assert (second in data) == expect, \
                f"grant of {length} TQ: second frame sent {second in data} with {room} TQ " \
                f"left after the first frame's charge"
            both += expect
        else:
            assert data == [second], f"grant of {length} TQ: the second frame did not go alone"
        for payload in data:
            model.queues[0 if payload == first else 1].popleft()
        dut._log.info(f"grant of {length} TQ: {[len(payload) for payload in data]} bytes sent")
        length += 1
    dog.stop()
