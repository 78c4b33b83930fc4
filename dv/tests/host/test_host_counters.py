"""Counter events from several units, wraps and the overflow FIFO against a Python model."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from host_env import (BYTES_W, CNT_OVF, CNT_OVF_LEVEL, EVENTS_W, IRQ_CNT_OVF_LOST, IRQ_CNT_WRAP,
                      IRQ_STATUS, UNITS, HostEnv)

EVENTS_MOD = 1 << EVENTS_W
BYTES_MOD = 1 << BYTES_W


class CounterModel:
    """Reference counters: one 24-bit event field and one 40-bit byte field per counter."""

    def __init__(self, llids):
        self.llids = llids
        self.words = {}
        self.overflows = Counter()
        self.queues = {unit: [] for unit in range(UNITS)}
        self.last = None

    def push(self, unit, llid, cnt_id, amount):
        self.queues[unit].append((llid, cnt_id, amount))

    def arbitrate(self):
        """Serve one event: the first waiting unit after the one served last."""
        waiting = [unit for unit in range(UNITS) if self.queues[unit]]
        if not waiting:
            return
        later = [unit for unit in waiting if self.last is not None and unit > self.last]
        unit = (later or waiting)[0]
        self.last = unit
        self.count(*self.queues[unit].pop(0))

    def drain(self):
        while any(self.queues.values()):
            self.arbitrate()

    def row(self, llid):
        return llid if llid < self.llids else self.llids

    def load(self, row, cnt_id, events, nbytes):
        self.words[(row, cnt_id)] = (events, nbytes)

    def count(self, llid, cnt_id, amount):
        row = self.row(llid)
        events, nbytes = self.words.get((row, cnt_id), (0, 0))
        events_wrap = events + 1 >= EVENTS_MOD
        bytes_wrap = nbytes + amount >= BYTES_MOD
        self.words[(row, cnt_id)] = ((events + 1) % EVENTS_MOD, (nbytes + amount) % BYTES_MOD)
        if events_wrap or bytes_wrap:
            report_llid = row if row < self.llids else 0x7FFF
            self.overflows[(report_llid, cnt_id, int(events_wrap), int(bytes_wrap))] += 1


async def drive_events(env, model, plan_cycles, llid_pool, id_pool, rate=0.6):
    """Each unit sends at most one event every UNITS cycles, so no FIFO can overflow."""
    dut = env.dut
    units = sorted(u for u in env.present if u != 0)
    last = {u: -UNITS for u in units}
    sent = 0
    for cycle in range(plan_cycles):
        await RisingEdge(dut.clk)
        model.arbitrate()
        valid = ids = llids = amounts = 0
        for unit in units:
            if cycle - last[unit] >= UNITS and random.random() < rate:
                last[unit] = cycle
                llid = random.choice(llid_pool)
                cnt_id = random.choice(id_pool)
                amount = random.choice([0, random.randint(1, 65535), 65535])
                valid |= 1 << unit
                ids |= cnt_id << (6 * unit)
                llids |= llid << (15 * unit)
                amounts |= amount << (16 * unit)
                model.push(unit, llid, cnt_id, amount)
                sent += 1
        dut.evt_valid.value = valid
        dut.evt_id.value = ids
        dut.evt_llid.value = llids
        dut.evt_amount.value = amounts
    await RisingEdge(dut.clk)
    dut.evt_valid.value = 0
    model.drain()
    await ClockCycles(dut.clk, 40)
    return sent


async def drain_overflows(env):
    entries = Counter()
    while True:
        value = await env.read(CNT_OVF)
        if not value >> 31:
            break
        entries[(value & 0x7FFF, (value >> 16) & 0x1F, (value >> 24) & 1, (value >> 25) & 1)] += 1
    return entries


@cocotb.test()
async def test_counters_model(dut):
    env = HostEnv(dut, cycles=2_000_000)
    await env.reset()
    model = CounterModel(env.llids)
    llid_pool = [0, 1, env.llids - 1, env.llids, 0x7FFF, random.randint(2, env.llids - 2)]
    id_pool = [0, 7, 13, 26, 31]

    env.log("counter table reads zero after initialisation")
    for row in [0, env.llids]:
        for cnt_id in [0, 31]:
            assert await env.counter_read(row, cnt_id) == (0, 0)

    for phase, preload_llids in enumerate([2, 4]):
        await run_phase(env, model, llid_pool[:preload_llids], llid_pool, id_pool, phase)


async def run_phase(env, model, preload_pool, llid_pool, id_pool, phase):
    env.log(f"phase {phase}: preload counters close to both wraps")
    for llid in preload_pool:
        for cnt_id in id_pool[:3]:
            row = model.row(llid)
            events = EVENTS_MOD - random.randint(1, 3)
            nbytes = BYTES_MOD - random.randint(1, 200000)
            await env.counter_write(row, cnt_id, events, nbytes)
            model.load(row, cnt_id, events, nbytes)
    model.overflows.clear()
    await env.write(IRQ_STATUS, 0x7FFF)

    env.log("events from every unit, many on the same counters")
    sent = await drive_events(env, model, 600, llid_pool, id_pool)
    env.log(f"{sent} events sent, {sum(model.overflows.values())} wraps expected")

    env.log("compare every counter touched with the model")
    for (row, cnt_id), expected in sorted(model.words.items()):
        got = await env.counter_read(row, cnt_id)
        assert got == expected, f"row {row} id {cnt_id}: got {got} expected {expected}"

    env.log("compare the overflow FIFO with the model")
    level = await env.read(CNT_OVF_LEVEL)
    expected_count = sum(model.overflows.values())
    assert expected_count > 0, "the test must produce wraps"
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_WRAP & 1
    if expected_count <= 16:
        entries = await drain_overflows(env)
        assert entries == model.overflows, f"got {entries}, expected {model.overflows}"
        assert level == expected_count
        assert not status >> IRQ_CNT_OVF_LOST & 1
    else:
        env.log(f"{expected_count - 16} wraps lost to a full FIFO")
        assert level == 16
        entries = await drain_overflows(env)
        assert sum(entries.values()) == 16
        assert not entries - model.overflows, "overflow entry that the model did not post"
        assert status >> IRQ_CNT_OVF_LOST & 1
    assert await env.read(CNT_OVF) == 0


@cocotb.test()
async def test_counters_back_to_back(dut):
    env = HostEnv(dut, cycles=1_000_000)
    await env.reset()
    model = CounterModel(env.llids)
    env.log("all units hit one counter in the same cycles")
    sent = await drive_events(env, model, 400, [5], [9], rate=1.0)
    assert await env.counter_read(5, 9) == model.words[(5, 9)]
    env.log(f"{sent} events counted once each")

    env.log("software reads while events flow")
    task = cocotb.start_soon(drive_events(env, model, 800, [3, 4], [1, 2], rate=0.8))
    for _ in range(6):
        events, _ = await env.counter_read(3, 1)
        assert events <= model.words.get((3, 1), (0, 0))[0]
    await task
    for key in [(3, 1), (3, 2), (4, 1), (4, 2)]:
        assert await env.counter_read(*key) == model.words.get(key, (0, 0))

    env.log("out-of-range index fails")
    err, _ = await env.table_read(0, 0, (env.llids + 1) * 32)
    assert err == 1
