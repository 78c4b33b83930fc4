"""Unit tests of the burst monitor (gep_usmon) at 512 LLIDs."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from timeline_bench import (UNIT_USMON, cfg_access, reg_read, reg_write, reset_again, start,
                            val)
from model.monitor import MonitorModel, MonitorParams, RingWindow
from model.mpcp import BCAST_LLID, tq_add, tq_diff
from model.timeline import KIND_DISCOVERY, KIND_NORMAL

IDLE_INPUTS = ["win_push", "win_arrival", "win_length", "win_llid", "win_gen", "win_kind",
               "burst_valid", "burst_llid", "burst_arrival", "burst_first", "reg_valid",
               "reg_llid", "reg_gen", "reg_registered", "late_valid", "late_slot", "late_llid"]

REG_TOL, REG_MARGIN, REG_MISS_LIMIT, REG_STATUS = range(4)
CNT_NAMES = {22: "early", 23: "late", 24: "missing", 25: "foreign"}


class Bench:
    """Window ring, burst and message drivers, and an event recorder."""

    def __init__(self, dut, model):
        self.dut = dut
        self.model = model
        self.windows = []
        self.closed = 0
        self.events = []
        self.closes = []
        self.deregs = []
        self.irqs = 0
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = val(dut.now_tq)
            if val(dut.cnt_valid):
                name = CNT_NAMES.get(val(dut.cnt_id), f"id{val(dut.cnt_id)}")
                self.events.append((name, val(dut.cnt_llid)))
            if val(dut.wclose_valid):
                self.closes.append((val(dut.wclose_llid), val(dut.wclose_gen), now))
            if val(dut.dereg_valid):
                assert val(dut.irq_burst_miss), "dereg without IRQ_BURST_MISS"
                self.deregs.append(val(dut.dereg_llid))
            if val(dut.irq_burst_miss):
                self.irqs += 1

    async def push(self, llid, gen, arrival, length, kind=KIND_NORMAL):
        dut = self.dut
        window = RingWindow(slot=len(self.windows) % 256, llid=llid, gen=gen, kind=kind,
                              arrival=arrival, length=length)
        self.windows.append(window)
        await RisingEdge(dut.clk)
        dut.win_push.value = 1
        dut.win_arrival.value = arrival
        dut.win_length.value = length
        dut.win_llid.value = llid
        dut.win_gen.value = gen
        dut.win_kind.value = kind
        await RisingEdge(dut.clk)
        dut.win_push.value = 0
        return window

    async def wait_until(self, tq):
        while tq_diff(val(self.dut.now_tq), tq) < 0:
            await RisingEdge(self.dut.clk)

    async def burst(self, window, llid, arrival, first=1):
        """Deliver a frame a few cycles after it arrived, and judge it in the model."""
        dut = self.dut
        await self.wait_until(tq_add(arrival, 1))
        dut.burst_valid.value = 1
        dut.burst_llid.value = llid
        dut.burst_arrival.value = arrival
        dut.burst_first.value = first
        await RisingEdge(dut.clk)
        dut.burst_valid.value = 0
        if first:
            self.close_before(arrival)
            self.model.burst(window, llid, arrival)

    def close_before(self, tq):
        """Close in the model every window whose close time has passed by tq."""
        p = self.model.p
        while self.closed < len(self.windows):
            window = self.windows[self.closed]
            if tq_diff(tq, tq_add(window.end, max(p.margin, p.tol))) <= 0:
                break
            self.model.close(window)
            self.closed += 1

    async def register(self, llid, gen, registered=1):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.reg_valid.value = 1
        dut.reg_llid.value = llid
        dut.reg_gen.value = gen
        dut.reg_registered.value = registered
        await RisingEdge(dut.clk)
        dut.reg_valid.value = 0
        self.model.register(llid, gen, bool(registered))
        for _ in range(4):
            await RisingEdge(dut.clk)

    async def withdraw(self, window):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.late_valid.value = 1
        dut.late_slot.value = window.slot
        dut.late_llid.value = window.llid
        await RisingEdge(dut.clk)
        dut.late_valid.value = 0
        window.withdrawn = True

    async def finish(self):
        """Let every window close, then compare with the model."""
        p = self.model.p
        for window in self.windows:
            await self.wait_until(tq_add(window.end, max(p.margin, p.tol) + 2))
        for _ in range(40):
            await RisingEdge(self.dut.clk)
        for window in self.windows[self.closed:]:
            self.model.close(window)
        self.closed = len(self.windows)
        assert sorted(self.events) == sorted(self.model.events), \
            f"counted {sorted(self.events)}, model {sorted(self.model.events)}"
        assert [c[:2] for c in self.closes] == self.model.closes, \
            f"closed {[c[:2] for c in self.closes]}, model {self.model.closes}"
        normal = [w for w in self.windows if w.kind == KIND_NORMAL]
        for window, close in zip(normal, self.closes):
            due = tq_add(window.end, max(p.margin, p.tol))
            late = tq_diff(close[2], due)
            assert 0 <= late <= 1, f"window of llid {window.llid} closed {late} TQ after its due"
        assert self.deregs == self.model.deregs, f"deregistered {self.deregs}, model {self.model.deregs}"
        assert val(self.dut.ring_head) == val(self.dut.ring_tail), "ring slots left in use"



async def setup(dut, **regs):
    dog = await start(dut, IDLE_INPUTS)
    params = MonitorParams(**regs)
    for index, name in ((REG_TOL, "tol"), (REG_MARGIN, "margin"), (REG_MISS_LIMIT, "miss_limit")):
        if name in regs:
            await reg_write(dut, UNIT_USMON, index, regs[name])
    model = MonitorModel(params)
    return dog, Bench(dut, model), model


@cocotb.test()
async def test_reset_values(dut):
    """Registers and the miss table reset to working values."""
    dog, bench, model = await setup(dut)
    for index, value in ((REG_TOL, 8), (REG_MARGIN, 16), (REG_MISS_LIMIT, 8)):
        got = await reg_read(dut, UNIT_USMON, index)
        assert got == value, f"register {index} resets to {got}, expected {value}"
    for llid in (0, 511):
        entry, err, cycles = await cfg_access(dut, UNIT_USMON, llid, table=0)
        assert not err and entry == 0 and cycles <= 12, f"miss entry {entry:#x} in {cycles} cycles"
    _, err, _ = await cfg_access(dut, UNIT_USMON, 3, write=True, wdata=1, table=0)
    assert err, "write to the read-only miss table was accepted"
    dut._log.info("reset values match the register map")
    dog.stop()


@cocotb.test()
async def test_outcomes(dut):
    """Good, early, late, foreign and missing bursts are told apart."""
    dog, bench, model = await setup(dut)
    for llid in range(1, 7):
        await bench.register(llid, 5)
    await bench.burst(None, 3, val(dut.now_tq))
    base = val(dut.now_tq) + 200
    plan = [(1, 0), (2, -50), (3, 30), (4, None), (5, 8), (6, -8), (1, 9), (2, -9)]
    windows = []
    for index, (llid, _) in enumerate(plan):
        windows.append(await bench.push(llid, 5, base + 400 * index, 150))
    dut._log.info("pushed %d windows", len(windows))
    for window, (llid, offset) in zip(windows, plan):
        if llid == 4:
            await bench.burst(window, 6, tq_add(window.arrival, 2))
            continue
        await bench.burst(window, llid, tq_add(window.arrival, offset))
        if llid == 5:
            await bench.burst(window, llid, tq_add(window.arrival, 40))
            await bench.burst(window, llid, tq_add(window.arrival, 60), first=0)
    await bench.finish()
    status = await reg_read(dut, UNIT_USMON, REG_STATUS)
    assert status & 0xFF == len(windows), "ring head in the status register is wrong"
    dut._log.info("events %s", sorted(bench.events))
    dog.stop()


@cocotb.test()
async def test_discovery_windows(dut):
    """A discovery window accepts any number of bursts from 0x7FFF and is never missing."""
    dog, bench, model = await setup(dut)
    await bench.register(5, 1)
    base = val(dut.now_tq) + 200
    disc = await bench.push(BCAST_LLID, 0, base, 600, KIND_DISCOVERY)
    normal = await bench.push(5, 1, base + 900, 100)
    empty_disc = await bench.push(BCAST_LLID, 0, base + 1200, 300, KIND_DISCOVERY)
    for offset in (10, 150, 151, 420):
        await bench.burst(disc, BCAST_LLID, tq_add(disc.arrival, offset))
    await bench.burst(disc, 5, tq_add(disc.arrival, 500))
    await bench.burst(normal, 5, normal.arrival)
    await bench.finish()
    assert ("foreign", 5) in bench.events, "unicast burst in a discovery window not foreign"
    assert len(bench.closes) == 1, "discovery windows sent window-closed messages"
    dut._log.info("discovery windows accepted %d bursts", 4)
    dog.stop()


@cocotb.test()
async def test_deregister_at_limit(dut):
    """Consecutive misses up to the limit deregister the link, a good burst resets the count."""
    dog, bench, model = await setup(dut, miss_limit=3)
    await bench.register(9, 2)
    await bench.register(10, 2)
    base = val(dut.now_tq) + 200
    # None marks a missing window
    plan = [None, None, 0, None, 40, None, None, None, None]
    windows = []
    for index, offset in enumerate(plan):
        windows.append(await bench.push(9, 2, base + 300 * index, 100))
    windows.append(await bench.push(10, 2, base + 300 * len(plan), 100))
    for window, offset in zip(windows, plan):
        if offset is not None:
            await bench.burst(window, 9, tq_add(window.arrival, offset))
    await bench.finish()
    assert bench.deregs == [9], f"deregistered {bench.deregs}"
    assert bench.irqs == 1, f"{bench.irqs} burst-miss interrupts"
    entry, _, _ = await cfg_access(dut, UNIT_USMON, 9, table=0)
    # Two misses follow the deregistration, counted from zero again
    assert entry & 0xFF == model.links[9][2] == 2, f"miss count {entry & 0xFF} after the limit"
    assert (entry >> 8) & 0xF == 2 and entry >> 12 & 1, f"miss entry {entry:#x}"
    dut._log.info("deregistered after %d consecutive misses", 3)
    dog.stop()


@cocotb.test()
async def test_generation_filter(dut):
    """Windows of another generation are never counted, and registration restarts the count."""
    dog, bench, model = await setup(dut, miss_limit=3)
    await bench.register(12, 2)
    base = val(dut.now_tq) + 200
    stale = [await bench.push(12, 1, base + 300 * i, 100) for i in range(4)]
    await bench.burst(stale[1], 12, tq_add(stale[1].arrival, -60))
    current = [await bench.push(12, 2, base + 1500 + 300 * i, 100) for i in range(2)]
    await bench.finish()
    assert not bench.deregs and ("missing", 12) in bench.events
    await bench.register(12, 3)
    base = val(dut.now_tq) + 200
    for i in range(2):
        await bench.push(12, 3, base + 300 * i, 100)
    await bench.register(20, 4)
    await bench.register(20, 4, registered=0)
    for i in range(3):
        await bench.push(20, 4, base + 700 + 300 * i, 100)
    await bench.finish()
    assert not bench.deregs, "a restarted or deregistered link was deregistered"
    dut._log.info("stale generations filtered: %s", sorted(bench.events))
    dog.stop()


@cocotb.test()
async def test_withdrawn_windows(dut):
    """A window withdrawn by a late GATE closes without counting, but still closes."""
    dog, bench, model = await setup(dut)
    for llid in (30, 31, 32):
        await bench.register(llid, 7)
    base = val(dut.now_tq) + 300
    windows = [await bench.push(30 + i % 3, 7, base + 300 * i, 100) for i in range(8)]
    await bench.withdraw(windows[0])
    await bench.withdraw(windows[5])
    await bench.burst(windows[2], 32, windows[2].arrival)
    await bench.burst(windows[5], 32, windows[5].arrival)
    await bench.finish()
    assert ("foreign", 32) in bench.events, "burst in a withdrawn window not foreign"
    assert len(bench.closes) == 8, "withdrawn windows did not close"
    dut._log.info("withdrawn windows closed quietly")
    dog.stop()


@cocotb.test()
async def test_random_traffic(dut):
    """Random windows and bursts over 512 LLIDs against the model."""
    dog, bench, model = await setup(dut, tol=5, margin=12, miss_limit=4)
    rng = random.Random(7)
    llids = rng.sample(range(512), 24)
    for llid in llids:
        await bench.register(llid, rng.randrange(16))
    at = val(dut.now_tq) + 300
    windows = []
    for _ in range(60):
        llid = rng.choice(llids)
        gen = model.links[llid][1] if rng.random() > 0.1 else rng.randrange(16)
        length = rng.randrange(40, 200)
        windows.append(await bench.push(llid, gen, at, length))
        at += length + rng.randrange(60, 150)
    for window in windows:
        choice = rng.random()
        if choice < 0.15:
            continue
        if choice < 0.25:
            await bench.burst(window, rng.choice(llids), tq_add(window.arrival, 1))
            continue
        offset = rng.randrange(-40, min(window.length, 40))
        await bench.burst(window, window.llid, tq_add(window.arrival, offset))
    await bench.finish()
    dut._log.info("%d windows, %d events, %d deregistrations", len(windows), len(bench.events),
                  len(bench.deregs))
    dog.stop()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset with windows open clears the miss table, and monitoring restarts."""
    dog, bench, model = await setup(dut, miss_limit=2)
    await bench.register(40, 1)
    base = val(dut.now_tq) + 100
    for i in range(3):
        await bench.push(40, 1, base + 200 * i, 100)
    await bench.wait_until(base + 50)
    await reset_again(dut)
    limit, err, cycles = await cfg_access(dut, UNIT_USMON, REG_MISS_LIMIT)
    assert not err and limit == 8 and cycles <= 2, "first register access after reset failed"
    entry, _, _ = await cfg_access(dut, UNIT_USMON, 40, table=0)
    assert entry == 0, "miss table survived reset"
    assert val(dut.ring_head) == 0, "ring head survived reset"
    fresh = Bench(dut, MonitorModel(MonitorParams()))
    await fresh.register(40, 2)
    base = val(dut.now_tq) + 100
    window = await fresh.push(40, 2, base, 100)
    await fresh.burst(window, 40, tq_add(base, 30))
    await fresh.finish()
    dut._log.info("monitor restarted cleanly after a reset with windows open")
    dog.stop()


@cocotb.test()
async def test_read_only_writes(dut):
    """Writes to the status register or outside the register map change no register."""
    dog, bench, model = await setup(dut)
    before = {index: await reg_read(dut, UNIT_USMON, index)
              for index in (REG_TOL, REG_MARGIN, REG_MISS_LIMIT, REG_STATUS)}
    for index in (REG_STATUS, REG_STATUS + 1, 0x3FF):
        await cfg_access(dut, UNIT_USMON, index, write=True, wdata=0xFFFFFFFF)
    after = {index: await reg_read(dut, UNIT_USMON, index) for index in before}
    assert after == before, f"registers {before} became {after} after refused writes"
    dut._log.info("writes outside the writable registers changed nothing")
    dog.stop()
