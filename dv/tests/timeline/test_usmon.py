"""Unit tests of the burst monitor (gep_usmon) at 512 LLIDs."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from timeline_bench import (UNIT_USMON, cfg_access, load_time, reg_read, reg_write, reset_again,
                            start, val)
from model.monitor import MonitorModel, MonitorParams, RingWindow
from model.mpcp import BCAST_LLID, CLOCK_MOD, TQ_CLOCKS, clock_diff, tq_add, tq_diff
from model.rates import RATE_10G, RATE_1G, rate_gap
from model.timeline import KIND_DISCOVERY, KIND_NORMAL

IDLE_INPUTS = ["win_push", "win_arrival", "win_length", "win_llid", "win_gen", "win_kind",
               "win_rate", "burst_valid", "burst_llid", "burst_arrival", "burst_phase",
               "burst_first", "reg_valid", "reg_llid", "reg_gen", "reg_registered", "late_valid",
               "late_slot", "late_llid", "rx_delay_10g", "rx_delay_1g", "dereg_hold"]

REG_TOL, REG_MARGIN, REG_MISS_LIMIT, REG_STATUS = range(4)
CNT_NAMES = {22: "early", 23: "late", 24: "missing", 25: "foreign"}


class Bench:
    """Window ring, burst and message drivers, and an event recorder."""

    def __init__(self, dut, model):
        self.dut = dut
        self.model = model
        self.windows = []
        self.due = []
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
            now = TQ_CLOCKS * val(dut.now_tq) + val(dut.now_phase)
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

    async def push(self, llid, gen, arrival, length, kind=KIND_NORMAL, rate=RATE_10G):
        dut = self.dut
        window = RingWindow(slot=len(self.windows) % 256, llid=llid, gen=gen, kind=kind,
                            arrival=arrival, length=length, rate=rate)
        self.windows.append(window)
        self.due.append(self.model.close_clock(window))
        await RisingEdge(dut.clk)
        dut.win_push.value = 1
        dut.win_arrival.value = arrival
        dut.win_length.value = length
        dut.win_llid.value = llid
        dut.win_gen.value = gen
        dut.win_kind.value = kind
        dut.win_rate.value = rate
        await RisingEdge(dut.clk)
        dut.win_push.value = 0
        return window

    def clock(self):
        return TQ_CLOCKS * val(self.dut.now_tq) + val(self.dut.now_phase)

    async def wait_until(self, tq):
        while tq_diff(val(self.dut.now_tq), tq) < 0:
            await RisingEdge(self.dut.clk)

    async def wait_clock(self, clock):
        while clock_diff(self.clock(), clock) < 0:
            await RisingEdge(self.dut.clk)

    async def set_delays(self, delay_10g, delay_1g):
        """Program both receive delays while no window is watched."""
        dut = self.dut
        dut.rx_delay_10g.value = delay_10g
        dut.rx_delay_1g.value = delay_1g
        self.model.p.rx_delay_10g = delay_10g
        self.model.p.rx_delay_1g = delay_1g
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut._log.info("receive delays %d and %d clocks", delay_10g, delay_1g)

    async def burst(self, window, llid, arrival, first=1, phase=0):
        """Deliver a frame a few cycles after it arrived, and judge it in the model."""
        await self.burst_at(window, llid, TQ_CLOCKS * arrival + phase, first)

    async def burst_at(self, window, llid, clock, first=1):
        """Deliver a frame whose DA reached gep_rs at the clock given."""
        dut = self.dut
        clock %= CLOCK_MOD
        arrival, phase = divmod(clock, TQ_CLOCKS)
        await self.wait_clock(clock + TQ_CLOCKS)
        dut.burst_valid.value = 1
        dut.burst_llid.value = llid
        dut.burst_arrival.value = arrival
        dut.burst_phase.value = phase
        dut.burst_first.value = first
        await RisingEdge(dut.clk)
        dut.burst_valid.value = 0
        if first:
            self.close_before(self.clock())
            self.model.burst(window, llid, arrival, phase)

    def close_before(self, clock):
        """Close in the model every window whose close time has passed by the clock."""
        while self.closed < len(self.windows):
            window = self.windows[self.closed]
            if clock_diff(clock, self.model.close_clock(window)) <= 0:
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
        for window in self.windows:
            await self.wait_clock(self.model.close_clock(window) + 2 * TQ_CLOCKS)
        for _ in range(40):
            await RisingEdge(self.dut.clk)
        for window in self.windows[self.closed:]:
            self.model.close(window)
        self.closed = len(self.windows)
        assert sorted(self.events) == sorted(self.model.events), \
            f"counted {sorted(self.events)}, model {sorted(self.model.events)}"
        assert [c[:2] for c in self.closes] == self.model.closes, \
            f"closed {[c[:2] for c in self.closes]}, model {self.model.closes}"
        normal = [(w, due) for w, due in zip(self.windows, self.due) if w.kind == KIND_NORMAL]
        for (window, due), close in zip(normal, self.closes):
            late = clock_diff(close[2], due)
            assert 0 <= late <= TQ_CLOCKS, \
                f"window of llid {window.llid} closed {late} clocks after its due"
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
    await bench.register(6, 1)
    base = val(dut.now_tq) + 200
    disc = await bench.push(BCAST_LLID, 0, base, 600, KIND_DISCOVERY)
    normal = await bench.push(5, 1, base + 900, 100)
    empty_disc = await bench.push(BCAST_LLID, 0, base + 1200, 300, KIND_DISCOVERY)
    for offset in (10, 150, 151, 420):
        await bench.burst(disc, BCAST_LLID, tq_add(disc.arrival, offset))
    await bench.burst(disc, 6, tq_add(disc.arrival, 500))
    await bench.burst(normal, 5, normal.arrival)
    await bench.finish()
    assert ("foreign", 6) in bench.events, "unicast burst in a discovery window not foreign"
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


# Clocks from a window's moved arrival to the edges of its tolerance
def tolerance_edges(tol):
    """Offsets in clocks that are good at both ends and just outside them."""
    span = TQ_CLOCKS * tol
    return {"early": -span - 1, "good_first": -span, "good_last": span + TQ_CLOCKS - 1,
            "late": span + TQ_CLOCKS}


def distinct_run(rng, llids, count):
    """LLIDs drawn at random with no LLID twice in a row."""
    run = []
    while len(run) < count:
        llid = rng.choice(llids)
        if not run or llid != run[-1]:
            run.append(llid)
    return run


async def place(bench, plan, start, guard=60):
    """Push windows back to back in ring order, with the rate-change gap where it applies.

    plan holds (llid, gen, length, rate, kind) tuples.
    """
    windows = []
    at = start
    previous = None
    for llid, gen, length, rate, kind in plan:
        if previous is not None:
            at = tq_add(previous.end, guard + rate_gap(previous.rate, rate, bench.model.p.delays))
        window = await bench.push(llid, gen, at, length, kind, rate)
        windows.append(window)
        previous = window
    return windows


def receive_clock(bench, window, offset):
    """Clock at which a burst whose moved arrival lies offset clocks from the window reaches gep_rs."""
    return (TQ_CLOCKS * window.arrival + bench.model.delay(window) + offset) % CLOCK_MOD


async def deliver(bench, bursts):
    """Deliver (window, llid, clock) bursts in the order they reach gep_rs."""
    base = bench.clock()
    for window, llid, clock in sorted(bursts, key=lambda burst: clock_diff(burst[2], base)):
        await bench.burst_at(window, llid, clock)


@cocotb.test()
async def test_rate_outcomes(dut):
    """Each row of the outcome table with both rates, at the reset delays."""
    dog, bench, model = await setup(dut)
    await bench.set_delays(0, 653)
    for llid in range(1, 10):
        await bench.register(llid, 3)
    edges = tolerance_edges(model.p.tol)
    normal = KIND_NORMAL
    plan = [
        (1, 3, 100, RATE_1G, normal),             # 0 good on time
        (2, 3, 100, RATE_1G, normal),             # 1 good at the early edge
        (3, 3, 100, RATE_1G, normal),             # 2 early by one clock
        (4, 3, 100, RATE_1G, normal),             # 3 good at the late edge
        (5, 3, 100, RATE_1G, normal),             # 4 late by one clock
        (6, 3, 100, RATE_1G, normal),             # 5 burst on the unselected path
        (7, 3, 100, RATE_1G, normal),             # 6 burst at the wrong rate
        (8, 3, 100, RATE_10G, normal),            # 7 10 Gb/s window among them
        (1, 3, 100, RATE_1G, normal),             # 8 another LLID's burst
        (BCAST_LLID, 0, 400, RATE_1G, KIND_DISCOVERY),  # 9 1 Gb/s discovery
        (2, 3, 100, RATE_1G, normal),             # 10 overrunning 1 Gb/s burst
        (3, 3, 100, RATE_10G, normal),            # 11 its first frames garbled
        (4, 3, 100, RATE_10G, normal),            # 12 all of it garbled
    ]
    drift = [0, 3, 7, 9, 12, -9]
    plan += [(9, 3, 100, RATE_1G, normal) for _ in drift]

    # Judge a 1 Gb/s burst with no window in the ring as foreign
    await bench.burst_at(None, 1, bench.clock() + 653)

    windows = await place(bench, plan, val(dut.now_tq) + 300)
    dut._log.info("pushed %d windows of both rates", len(windows))

    bursts = [
        (windows[0], 1, receive_clock(bench, windows[0], 0)),
        (windows[1], 2, receive_clock(bench, windows[1], edges["good_first"])),
        (windows[2], 3, receive_clock(bench, windows[2], edges["early"])),
        (windows[3], 4, receive_clock(bench, windows[3], edges["good_last"])),
        (windows[4], 5, receive_clock(bench, windows[4], edges["late"])),
        (windows[7], 8, receive_clock(bench, windows[7], 2)),
        (windows[8], 2, receive_clock(bench, windows[8], 0)),
        (windows[10], 2, receive_clock(bench, windows[10], 7)),
        (windows[11], 3, receive_clock(bench, windows[11], TQ_CLOCKS * 20 + 3)),
    ]
    for offset in (0, 101, 333, 1500):
        bursts.append((windows[9], BCAST_LLID, receive_clock(bench, windows[9], offset)))
    bursts.append((windows[9], 5, receive_clock(bench, windows[9], 1800)))
    for window, offset in zip(windows[13:], drift):
        bursts.append((window, 9, receive_clock(bench, window, TQ_CLOCKS * offset + 2)))

    # Bursts that reach neither PCS give no outcome in the model and are not delivered
    model.burst(windows[6], 7, windows[6].arrival, rate=RATE_10G)
    await deliver(bench, bursts)
    await bench.finish()

    expected = {("foreign", 1), ("early", 3), ("late", 5), ("missing", 6), ("missing", 7),
                ("foreign", 2), ("late", 3), ("missing", 4), ("foreign", 5)}
    seen = set(bench.events)
    for event in expected:
        assert event in seen, f"outcome {event} not counted"
    assert ("early", 2) not in seen and ("late", 4) not in seen, "tolerance edge misjudged"
    assert bench.events.count(("late", 9)) == 2 and bench.events.count(("early", 9)) == 1, \
        f"drifting link counted {[e for e in bench.events if e[1] == 9]}"
    assert ("foreign", BCAST_LLID) not in seen, "a 1 Gb/s discovery burst was foreign"
    dut._log.info("outcomes with both rates: %s", sorted(bench.events))
    dog.stop()


@cocotb.test()
async def test_mixed_rate_close_order(dut):
    """Windows of mixed rates, packed as the timeline places them, close in ring order."""
    dog, bench, model = await setup(dut)
    await bench.set_delays(0, 653)
    rng = random.Random(11)
    llids = rng.sample(range(512), 16)
    for llid in llids:
        await bench.register(llid, 1)
    plan = []
    for llid in distinct_run(rng, llids, 40):
        plan.append((llid, 1, rng.randrange(40, 160), rng.choice((RATE_10G, RATE_1G)),
                     KIND_NORMAL))
    windows = await place(bench, plan, val(dut.now_tq) + 300, guard=4)
    changes = sum(a.rate != b.rate for a, b in zip(windows, windows[1:]))
    dut._log.info("%d windows with %d rate changes", len(windows), changes)
    bursts = []
    for window in windows:
        if rng.random() < 0.8:
            offset = rng.randrange(-TQ_CLOCKS * 12, TQ_CLOCKS * 12)
            bursts.append((window, window.llid, receive_clock(bench, window, offset)))
    await deliver(bench, bursts)
    await bench.finish()
    assert len(bench.closes) == len(windows), "not every window closed"
    dog.stop()


@cocotb.test()
async def test_rate_delays_with_borrow(dut):
    """Tolerance edges of both rates at delays whose remaining clocks take a borrow."""
    dog, bench, model = await setup(dut)
    llids = [100, 200, 300, 400, 511]
    for llid in llids:
        await bench.register(llid, 6)
    edges = tolerance_edges(model.p.tol)
    for delay_10g, delay_1g in ((0, 653), (3, 651), (9, 654), (4, 660), (1, 9)):
        await bench.set_delays(delay_10g, delay_1g)
        plan = []
        for rate in (RATE_10G, RATE_1G):
            for _ in edges:
                plan.append((llids[len(plan) % len(llids)], 6, 80, rate, KIND_NORMAL))
        windows = await place(bench, plan, val(dut.now_tq) + 300, guard=30)
        bursts = []
        for index, window in enumerate(windows):
            name = list(edges)[index % len(edges)]
            bursts.append((window, window.llid, receive_clock(bench, window, edges[name])))
        await deliver(bench, bursts)
        await bench.finish()
        dut._log.info("delays %d and %d: %s so far", delay_10g, delay_1g,
                      sorted(set(bench.events)))
    kinds = [event[0] for event in bench.events]
    assert kinds.count("early") == kinds.count("late") == 10, f"counted {sorted(bench.events)}"
    dog.stop()


@cocotb.test()
async def test_rate_time_wrap(dut):
    """Windows of both rates across the 2^32 TQ wrap are judged and closed."""
    dog, bench, model = await setup(dut)
    await bench.set_delays(7, 653)
    for llid in (21, 22, 23):
        await bench.register(llid, 2)
    await load_time(dut, (1 << 32) - 700)
    plan = [(21 + index % 3, 2, 120, (RATE_1G, RATE_10G)[index % 2], KIND_NORMAL)
            for index in range(10)]
    windows = await place(bench, plan, (1 << 32) - 450, guard=8)
    assert any(w.arrival > w.end for w in windows) or \
        windows[0].arrival > windows[-1].arrival, "no window spans the wrap"
    edges = tolerance_edges(model.p.tol)
    bursts = []
    for index, window in enumerate(windows):
        if index == 4:
            continue
        name = list(edges)[index % len(edges)]
        bursts.append((window, window.llid, receive_clock(bench, window, edges[name])))
    await deliver(bench, bursts)
    await bench.finish()
    assert ("missing", windows[4].llid) in bench.events
    dut._log.info("across the wrap: %s", sorted(bench.events))
    dog.stop()


@cocotb.test()
async def test_rate_random_traffic(dut):
    """Random windows of both rates, random delays and arrival phases over 512 LLIDs."""
    dog, bench, model = await setup(dut, tol=5, margin=12, miss_limit=4)
    rng = random.Random(23)
    await bench.set_delays(rng.randrange(10), rng.randrange(640, 670))
    llids = rng.sample(range(512), 24)
    for llid in llids:
        await bench.register(llid, rng.randrange(16))
    plan = []
    for llid in distinct_run(rng, llids, 60):
        gen = model.links[llid][1] if rng.random() > 0.1 else rng.randrange(16)
        plan.append((llid, gen, rng.randrange(40, 200), rng.choice((RATE_10G, RATE_1G)),
                     KIND_NORMAL))
    windows = await place(bench, plan, val(dut.now_tq) + 300, guard=rng.randrange(40, 80))
    bursts = []
    for index, window in enumerate(windows):
        choice = rng.random()
        if choice < 0.15:
            continue
        # Keep a foreign burst off the LLID of the next window, which would judge it
        following = windows[index + 1].llid if index + 1 < len(windows) else None
        others = [llid for llid in llids if llid not in (window.llid, following)]
        llid = rng.choice(others) if choice < 0.25 else window.llid
        offset = rng.randrange(-TQ_CLOCKS * 30, TQ_CLOCKS * min(window.length, 30))
        bursts.append((window, llid, receive_clock(bench, window, offset)))
    await deliver(bench, bursts)
    await bench.finish()
    dut._log.info("%d windows, %d events, %d deregistrations", len(windows), len(bench.events),
                  len(bench.deregs))
    dog.stop()


@cocotb.test()
async def test_next_window_during_discovery(dut):
    """A burst of the next window's LLID during a discovery window is judged against that window."""
    dog, bench, model = await setup(dut)
    await bench.register(5, 1)
    base = val(dut.now_tq) + 200
    disc = await bench.push(BCAST_LLID, 0, base, 600, KIND_DISCOVERY)
    normal = await bench.push(5, 1, base + 700, 100)
    await bench.burst(disc, BCAST_LLID, tq_add(disc.arrival, 20))
    await bench.burst(normal, 5, tq_add(disc.arrival, 100))
    await bench.burst(normal, 5, tq_add(disc.arrival, 140), first=0)
    await bench.finish()
    assert ("early", 5) in bench.events and ("foreign", 5) not in bench.events, bench.events
    assert ("missing", 5) not in bench.events, "the next window was left unserved"
    dut._log.info("burst 600 TQ ahead of the next window counted early, window served")
    dog.stop()


@cocotb.test()
async def test_dereg_held_back(dut):
    """A deregistration that gep_mpcp cannot take is sent at the next miss."""
    dog, bench, model = await setup(dut, miss_limit=2)
    await bench.register(9, 2)
    base = val(dut.now_tq) + 200
    windows = [await bench.push(9, 2, base + 300 * index, 100) for index in range(3)]
    await bench.wait_until(tq_add(windows[0].arrival, 200))
    dut.dereg_hold.value = 1
    while len(bench.closes) < 2:
        await RisingEdge(dut.clk)
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert not bench.deregs and not bench.irqs, "deregistration sent while gep_mpcp had no room"
    entry, _, _ = await cfg_access(dut, UNIT_USMON, 9, table=0)
    assert entry & 0xFF == 1, f"miss count {entry & 0xFF} after a held deregistration, expected 1"
    dut._log.info("second miss at the limit held back, miss count kept at 1")
    dut.dereg_hold.value = 0
    while len(bench.closes) < 3:
        await RisingEdge(dut.clk)
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert bench.deregs == [9] and bench.irqs == 1, f"deregistered {bench.deregs}"
    assert [name for name, _ in bench.events] == ["missing"] * 3, bench.events
    entry, _, _ = await cfg_access(dut, UNIT_USMON, 9, table=0)
    assert entry & 0xFF == 0, f"miss count {entry & 0xFF} after the deregistration"
    dut._log.info("deregistration sent at the third miss")
    dog.stop()
