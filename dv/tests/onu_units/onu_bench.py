"""Shared drivers and monitors for the usq, ogate and orpt unit tests."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from env.unit_bench import CLOCK_PS, TIME_MOD, Watchdog, cfg_handshake, seed, val

CNT_USQ_DROP = 12
CNT_USQ_DELIVERED = 13
CNT_ORPT_DROP = 27
CNT_ONU_EGRESS_DROP = 28
CNT_OGATE_GRANT_DROP = 31
LLID_BCAST = 0x7FFF


def seed_rng(dut):
    value = seed()
    dut._log.info(f"seed {value}")
    return random.Random(value)


async def reset(dut, inputs, ready_delay=4):
    """Hold reset, clear the inputs, release and raise core_ready after init_done."""
    for name in inputs:
        getattr(dut, name).value = 0
    dut.core_ready.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    for _ in range(100):
        await RisingEdge(dut.clk)
        if val(dut.init_done):
            break
    assert val(dut.init_done), "init_done never rose"
    await ClockCycles(dut.clk, ready_delay)
    dut.core_ready.value = 1
    await RisingEdge(dut.clk)


async def start(dut, inputs, watchdog_cycles=200_000):
    dut.rst_n.value = 0
    dut.core_ready.value = 0
    await Timer(CLOCK_PS // 2, unit="ps")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
    await Timer(1, unit="ps")
    dog = Watchdog(dut, watchdog_cycles)
    await reset(dut, inputs)
    dut._log.info("reset done")
    return dog


async def cfg_access(dut, index, write=False, wdata=0, table=False, limit=8):
    """One register access on the configuration bus; returns (rdata, err, cycles)."""
    fields = {
        "cfg_is_table": 1 if table else 0,
        "cfg_index": index,
        "cfg_write": 1 if write else 0,
        "cfg_wdata": wdata,
    }
    result = await cfg_handshake(dut, fields, limit, f"register {index}")
    await RisingEdge(dut.clk)
    return result


async def cfg_write(dut, index, value):
    _, err, _ = await cfg_access(dut, index, write=True, wdata=value)
    assert not err, f"write to register {index} failed"


async def cfg_read(dut, index):
    rdata, err, _ = await cfg_access(dut, index)
    assert not err, f"read of register {index} failed"
    return rdata


class CounterMonitor:
    """Collect counter events as (id, llid, amount)."""

    def __init__(self, dut):
        self.dut = dut
        self.events = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if self.dut.rst_n.value.is_resolvable and val(self.dut.rst_n) and val(self.dut.cnt_valid):
                self.events.append((val(self.dut.cnt_id), val(self.dut.cnt_llid),
                                    val(self.dut.cnt_amount)))

    def of(self, ident):
        return [e for e in self.events if e[0] == ident]


def frame_beats(payload):
    """Split a frame into (data, keep, sof, eof) beats, lane 0 first."""
    beats = []
    for pos in range(0, len(payload), 4):
        chunk = payload[pos:pos + 4]
        data = int.from_bytes(chunk.ljust(4, b"\0"), "little")
        keep = (1 << len(chunk)) - 1
        beats.append((data, keep, pos == 0, pos + 4 >= len(payload)))
    return beats


def random_frame(rng, low=60, high=1514):
    return bytes(rng.getrandbits(8) for _ in range(rng.randint(low, high)))


class AxisSink:
    """AXI4-Stream sink with random backpressure; frames as dicts."""

    def __init__(self, dut, rng, ready_prob=1.0, prefix="m_axis"):
        self.dut = dut
        self.rng = rng
        self.ready_prob = ready_prob
        self.prefix = prefix
        self.hold = False
        self.frames = []
        self.partial = bytearray()
        self.llids = set()
        self.stalls = 0
        cocotb.start_soon(self._run())

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            ready = (not self.hold) and self.rng.random() < self.ready_prob
            self.sig("tready").value = 1 if ready else 0
            await ReadOnly()
            if not (val(self.dut.rst_n) and val(self.sig("tvalid"))):
                continue
            if not ready:
                self.stalls += 1
                continue
            keep = val(self.sig("tkeep"))
            data = val(self.sig("tdata"))
            user = val(self.sig("tuser"))
            nbytes = bin(keep).count("1")
            assert keep in (0, 1, 3, 7, 15), f"keep {keep:#x} is not contiguous from lane 0"
            self.partial += data.to_bytes(4, "little")[:nbytes]
            self.llids.add(user & 0x7FFF)
            if val(self.sig("tlast")):
                assert len(self.llids) == 1, f"LLID changed inside a frame: {self.llids}"
                self.frames.append({"data": bytes(self.partial), "err": user >> 15,
                                    "llid": user & 0x7FFF, "null": keep == 0 and len(self.partial) == 0})
                self.partial = bytearray()
                self.llids = set()
