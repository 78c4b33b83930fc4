"""Host receive and transmit frame queues."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from host_env import (CNT_HOST_RXQ_DROP, IRQ_RXQ_DROP, IRQ_RXQ_READY, IRQ_STATUS, IRQ_TXQ_DONE,
                      RXQ_CTRL, RXQ_DATA, RXQ_INFO, RXQ_LEVEL, TXQ_DATA, TXQ_SEND, TXQ_STATUS,
                      HostEnv)

QUEUE_WORDS = 1024
QUEUE_FRAMES = 16


def words_of(frame):
    padded = frame + bytes(-len(frame) % 4)
    return [int.from_bytes(padded[i:i + 4], "little") for i in range(0, len(padded), 4)]


async def send_rx(dut, frame, llid, err=False, gaps=0.3, cut=False, headless=False):
    """Drive one frame on the receive beats, with random idle cycles inside it."""
    words = words_of(frame)
    for i, word in enumerate(words):
        while random.random() < gaps:
            await RisingEdge(dut.clk)
            dut.rx_valid.value = 0
        last = i == len(words) - 1
        await RisingEdge(dut.clk)
        keep = (1 << (len(frame) - 4 * i)) - 1 if last and len(frame) % 4 else 0xF
        dut.rx_valid.value = 1
        dut.rx_data.value = word
        dut.rx_keep.value = keep
        dut.rx_sof.value = int(i == 0 and not headless)
        dut.rx_eof.value = int(last and not cut)
        dut.rx_err.value = int(last and err)
        dut.rx_llid.value = llid if i == 0 else random.getrandbits(15)
    await RisingEdge(dut.clk)
    dut.rx_valid.value = 0
    dut.rx_sof.value = 0
    dut.rx_eof.value = 0
    dut.rx_err.value = 0


async def read_rx(env):
    info = await env.read(RXQ_INFO)
    if not info >> 31:
        return None
    llid = (info >> 16) & 0x7FFF
    length = info & 0xFFF
    data = b""
    for _ in range((length + 3) // 4):
        data += (await env.read(RXQ_DATA)).to_bytes(4, "little")
    return llid, data[:length]


def random_frame(length=None):
    length = length or random.randint(14, 300)
    return bytes(random.getrandbits(8) for _ in range(length))


@cocotb.test()
async def test_receive_queue(dut):
    env = HostEnv(dut, cycles=3_000_000)
    dut.rst_n.value = 0
    dut.presetn.value = 0
    await ClockCycles(dut.pclk, 3)
    dut.rst_n.value = 1
    dut.presetn.value = 1
    env.log("frame arriving while the core initialises is not taken")
    await ClockCycles(dut.clk, 10)
    await send_rx(dut, random_frame(64), 3)
    await env.wait_ready()
    assert await env.read(RXQ_INFO) == 0

    env.log("frames in and out, some errored")
    drops = {}
    for _ in range(30):
        frame = random_frame()
        llid = random.choice([1, 2, 0x7FFF, env.llids - 1])
        err = random.random() < 0.25
        await send_rx(dut, frame, llid, err=err)
        await ClockCycles(dut.clk, 5)
        if err:
            row = llid if llid < env.llids else env.llids
            events, nbytes = drops.get(row, (0, 0))
            drops[row] = (events + 1, nbytes + len(frame))
            assert await env.read(RXQ_INFO) == 0
        else:
            assert await read_rx(env) == (llid, frame)
    for row, expected in drops.items():
        assert await env.counter_read(row, CNT_HOST_RXQ_DROP) == expected
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_RXQ_READY & 1 and status >> IRQ_RXQ_DROP & 1
    assert await env.read(RXQ_DATA) == 0, "read from an empty queue returns zero"

    env.log("fill the queue without reading: frames that do not fit are dropped")
    await env.write(IRQ_STATUS, 0x7FFF)
    used = frames = 0
    kept = []
    dropped = 0
    for _ in range(24):
        frame = random_frame(random.randint(100, 500))
        need = (len(frame) + 3) // 4
        await send_rx(dut, frame, 7, gaps=0.0)
        if used + need <= QUEUE_WORDS and frames < QUEUE_FRAMES:
            used += need
            frames += 1
            kept.append(frame)
        else:
            dropped += 1
    await ClockCycles(dut.clk, 5)
    level = await env.read(RXQ_LEVEL)
    assert level & 0x7FF == used and (level >> 16) & 0x1F == frames
    assert dropped > 0 and await env.read(IRQ_STATUS) >> IRQ_RXQ_DROP & 1

    env.log("discard the head frame, read the next, read the rest")
    await env.write(RXQ_CTRL, 1)
    kept.pop(0)
    partial = await env.read(RXQ_DATA)
    assert partial == words_of(kept[0])[0]
    await env.write(RXQ_CTRL, 1)
    kept.pop(0)
    for frame in kept:
        assert await read_rx(env) == (7, frame)
    assert await env.read(RXQ_LEVEL) == 0

    env.log("a frame cut short by the next sof is dropped")
    before = await env.counter_read(9, CNT_HOST_RXQ_DROP)
    first = random_frame(40)
    await send_rx(dut, first, 9, cut=True)
    second = random_frame(50)
    await send_rx(dut, second, 9)
    await ClockCycles(dut.clk, 5)
    assert await read_rx(env) == (9, second)
    assert await env.counter_read(9, CNT_HOST_RXQ_DROP) == (before[0] + 1, before[1] + 40)

    env.log("beats outside a frame are ignored")
    await send_rx(dut, random_frame(30), 9, headless=True)
    await ClockCycles(dut.clk, 5)
    assert await env.read(RXQ_LEVEL) == 0
    assert await env.counter_read(9, CNT_HOST_RXQ_DROP) == (before[0] + 1, before[1] + 40)


async def tx_sink(dut, frames, stop, ready_rate=0.6):
    """gep_mac-like sink: ready may drop between frames, never inside one."""
    in_frame = False
    current = b""
    llid = 0
    while not stop["done"]:
        await FallingEdge(dut.clk)
        ready = 1 if in_frame else int(random.random() < ready_rate)
        dut.tx_ready.value = ready
        await RisingEdge(dut.clk)
        valid = int(dut.tx_valid.value)
        if in_frame:
            assert valid, "transmit underrun inside a frame"
        if not (valid and ready):
            continue
        sof = int(dut.tx_sof.value)
        eof = int(dut.tx_eof.value)
        keep = int(dut.tx_keep.value)
        data = int(dut.tx_data.value).to_bytes(4, "little")
        assert sof == (not in_frame), "sof out of place"
        if sof:
            llid = int(dut.tx_llid.value)
            current = b""
        if not eof:
            assert keep == 0xF
        nbytes = bin(keep).count("1")
        assert keep == (1 << nbytes) - 1, "keep must be a run from lane 0"
        current += data[:nbytes]
        in_frame = not eof
        if eof:
            frames.append((llid, current))


async def write_tx(env, frame, llid):
    for word in words_of(frame):
        await env.write(TXQ_DATA, word)
    await env.write(TXQ_SEND, (llid << 16) | len(frame))


@cocotb.test()
async def test_transmit_queue(dut):
    env = HostEnv(dut, cycles=3_000_000)
    await env.reset()
    received = []
    stop = {"done": False}
    cocotb.start_soon(tx_sink(dut, received, stop))

    env.log("frames out with backpressure between frames")
    sent = []
    for _ in range(12):
        frame = random_frame(random.randint(14, 200))
        llid = random.randint(0, 0x7FFF)
        await write_tx(env, frame, llid)
        sent.append((llid, frame))
    await ClockCycles(dut.clk, 400)
    assert received == sent
    assert await env.read(IRQ_STATUS) >> IRQ_TXQ_DONE & 1

    env.log("bad lengths are refused and the open frame is discarded")
    for word in words_of(random_frame(40)):
        await env.write(TXQ_DATA, word)
    assert (await env.read(TXQ_STATUS) >> 16) & 0xFFF == 10
    await env.write(TXQ_SEND, (5 << 16) | 48, error=True)
    assert (await env.read(TXQ_STATUS) >> 16) & 0xFFF == 0
    await env.write(TXQ_DATA, 0x11223344)
    await env.write(TXQ_SEND, (5 << 16) | 4, error=True)
    await env.write(TXQ_SEND, (5 << 16) | 2001, error=True)
    await ClockCycles(dut.clk, 100)
    assert len(received) == len(sent)

    env.log("fill the queue while gep_mac holds ready low")
    stop["done"] = True
    await ClockCycles(dut.clk, 4)
    dut.tx_ready.value = 0
    assert await env.read(TXQ_STATUS) & 0x7FF == QUEUE_WORDS
    big = []
    while True:
        status = await env.read(TXQ_STATUS)
        free = status & 0x7FF
        if free < 125:
            break
        frame = random_frame(500)
        await write_tx(env, frame, 33)
        big.append((33, frame))
    for word in range(free):
        await env.write(TXQ_DATA, word)
    await env.write(TXQ_DATA, 0xDEAD, error=True)
    frame = b"".join(w.to_bytes(4, "little") for w in range(free))
    await env.write(TXQ_SEND, (34 << 16) | len(frame))
    big.append((34, frame))
    received.clear()
    stop["done"] = False
    cocotb.start_soon(tx_sink(dut, received, stop, ready_rate=0.3))
    await ClockCycles(dut.clk, 2000)
    assert received == big
    assert await env.read(TXQ_STATUS) & 0x7FF == QUEUE_WORDS
    stop["done"] = True


async def take_beats(dut, count):
    """Take exactly count beats from the transmit side, as gep_mac would."""
    beats = []
    while len(beats) < count:
        await FallingEdge(dut.clk)
        dut.tx_ready.value = 1
        await RisingEdge(dut.clk)
        if int(dut.tx_valid.value):
            beats.append((int(dut.tx_data.value), int(dut.tx_eof.value)))
    await FallingEdge(dut.clk)
    dut.tx_ready.value = 0
    return beats


@cocotb.test()
async def test_transmit_queue_frame_limit(dut):
    env = HostEnv(dut, cycles=3_000_000)
    await env.reset()
    dut.tx_ready.value = 0
    received = []
    stop = {"done": False}
    for round_, lengths in enumerate([[14] * QUEUE_FRAMES, [15] + [random.randint(14, 64)
                                                                  for _ in range(15)],
                                      [16] + [random.randint(14, 200) for _ in range(15)]]):
        env.log(f"round {round_}: queue 16 frames of {lengths[0]} to {max(lengths)} bytes "
                "with gep_mac holding ready low")
        sent = []
        for index, length in enumerate(lengths):
            frame = random_frame(length)
            await write_tx(env, frame, 40 + index)
            sent.append((40 + index, frame))
        await ClockCycles(dut.clk, 20)

        env.log("a 17th TXQ_SEND is refused and its open frame discarded")
        extra = random_frame(random.randint(14, 16))
        for word in words_of(extra):
            await env.write(TXQ_DATA, word)
        rdata, err, _ = await env.raw_access(TXQ_SEND, True, (60 << 16) | len(extra))
        assert (rdata, err) == (0, 1), f"17th TXQ_SEND ended with err {err}, prdata {rdata:#x}"
        assert (await env.read(TXQ_STATUS) >> 16) & 0xFFF == 0, "open frame kept"

        env.log("the head frame still counts until its last beat is taken")
        head_words = len(words_of(sent[0][1]))
        beats = await take_beats(dut, head_words - 1)
        assert not any(eof for _, eof in beats), "eof before the last word of the head frame"
        for word in words_of(extra):
            await env.write(TXQ_DATA, word)
        _, err, _ = await env.raw_access(TXQ_SEND, True, (60 << 16) | len(extra))
        assert err == 1, "TXQ_SEND taken while the head frame's last beat was still queued"
        beats += await take_beats(dut, 1)
        assert beats[-1][1] == 1, "last beat of the head frame carries no eof"
        assert [data for data, _ in beats] == words_of(sent[0][1])

        env.log("with the head frame gone, one more frame is accepted")
        await ClockCycles(dut.clk, 4)
        for word in words_of(extra):
            await env.write(TXQ_DATA, word)
        await env.write(TXQ_SEND, (60 << 16) | len(extra))
        sent.append((60, extra))

        env.log("the 16 frames in the queue leave in order")
        received.clear()
        stop["done"] = False
        sink = cocotb.start_soon(tx_sink(dut, received, stop))
        await ClockCycles(dut.clk, 1500)
        stop["done"] = True
        await sink
        dut.tx_ready.value = 0
        assert received == sent[1:], f"sent {len(received)} frames of the 16 expected"
        assert await env.read(TXQ_STATUS) & 0x7FF == QUEUE_WORDS
