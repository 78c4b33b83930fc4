"""Counter table of gep_host against the counter table model."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from host_env import (CLK_NS, CNT_LOST, CNT_OVF, CNT_OVF_LEVEL, HOST_BUILD, IRQ_CNT_EVT_LOST,
                      IRQ_CNT_OVF_LOST, IRQ_CNT_WRAP, IRQ_STATUS, TBL_CTRL, TBL_DATA, TBL_INDEX,
                      HostEnv)
from model.counters import (COUNTER_IDS, EVENTS_MOD, BYTES_MOD, GLOBAL_IDS, GLOBAL_LLID,
                            LAST_COUNTED_ID, LOST_MAX,
                            OVERFLOW_DEPTH, SLOT_CYCLES, CounterTable, Wrap, access_outcomes, pack,
                            unpack)

IRQ_ALL = 0x1FFFF
UNIT_CRYPT = 12
SETTLE = 128
GO = 1 << 31
WRITE = 1 << 16

# Events presented this many cycles before a table access starts have entered
# ahead of it, which holds while a stream keeps each FIFO to two events
ACCESS_MARGIN = 12

# Line-rate events of each unit as (events, period in clk), from the event rate table
LINE_RATE = {1: (1, 21), 2: (2, 21), 3: (1, 20), 4: (1, 21), 5: (2, 21), 6: (0, 21),
             7: (0, 21), 8: (1, 21), 9: (2, 21), 10: (2, 21), 11: (1, 15), 12: (1, 21)}

# Events per clk that the specification gives for line-rate traffic of a whole build
BUILD_RATE = {0: 0.38, 1: 0.35}

# Longest wait of an event for its issue slot with every FIFO full, per build
ENTRY_WORST = {0: 107, 1: 80}


def clk_cycle():
    """Number of the clk cycle in progress, counted from the first rising edge at 2 ns."""
    return int((get_sim_time("ps") - 2000) // round(CLK_NS * 1000))


class EventDriver:
    """Drives the unit event ports cycle by cycle and mirrors every event into the models.

    One model runs for each phase of the issue slots, because the specification
    does not tie the phase to anything seen at the ports.
    """

    def __init__(self, env, models):
        self.env = env
        self.dut = env.dut
        self.models = models
        self.units = [unit for unit in sorted(env.present) if unit != 0]
        self.sent = 0
        self.log = []

    @property
    def model(self):
        return self.models[0]

    async def run(self, schedule, allow_loss=False):
        dut = self.dut
        for posts in schedule:
            await RisingEdge(dut.clk)
            cycle = clk_cycle()
            for model in self.models:
                model.tick(cycle)
            self.drive(posts, cycle)
        await RisingEdge(dut.clk)
        dut.evt_valid.value = 0
        for model in self.models:
            model.drain()
            if not allow_loss:
                assert model.lost_events == 0, "stimulus overruns a unit FIFO in the model"
        await ClockCycles(dut.clk, SETTLE)

    def drive(self, posts, cycle):
        valid = ids = llids = amounts = 0
        for unit, llid, cnt_id, amount in posts:
            assert not valid >> unit & 1, "two events from one unit in one cycle"
            valid |= 1 << unit
            ids |= cnt_id << (6 * unit)
            llids |= llid << (15 * unit)
            amounts |= amount << (16 * unit)
            if unit != 0:
                for model in self.models:
                    model.post(unit, llid, cnt_id, amount)
                self.log.append((cycle, unit, self.model.row(llid, cnt_id), cnt_id, amount))
                self.sent += 1
        self.dut.evt_valid.value = valid
        self.dut.evt_id.value = ids
        self.dut.evt_llid.value = llids
        self.dut.evt_amount.value = amounts

    def preload(self, index, word):
        for model in self.models:
            model.table_write(index, word)

    def set_word(self, key, value):
        for model in self.models:
            model.words[key] = value


def random_amount():
    return random.choice([0, 65535, random.randint(1, 65535), random.randint(1, 65535)])


def random_llid(llids):
    draw = random.random()
    if draw < 0.80:
        return random.randrange(llids)
    if draw < 0.88:
        return llids - 1
    if draw < 0.94:
        return GLOBAL_LLID
    return random.randint(llids, GLOBAL_LLID - 1)


def llid_of_row(model, row):
    return row if row < model.llids else GLOBAL_LLID


async def compare_words(env, model, keys, what):
    env.log(f"compare {len(keys)} counters: {what}")
    for row, cnt_id in keys:
        err, word = await env.counter_word(model.index(row, cnt_id))
        expected = pack(*model.get(row, cnt_id))
        assert err == 0, f"row {row} id {cnt_id}: table read failed"
        assert word == expected, (f"{what}: row {row} id {cnt_id} reads {unpack(word)}, "
                                  f"model {unpack(expected)}")


async def compare_all(env, model):
    env.log(f"read back all {model.index_limit()} counters")
    mismatches = []
    for index in range(model.index_limit()):
        row, cnt_id = model.key(index)
        err, word = await env.counter_word(index)
        expected = pack(*model.get(row, cnt_id))
        if err or word != expected:
            mismatches.append((row, cnt_id, err, word and unpack(word), unpack(expected)))
        if index % 2048 == 2047:
            env.log(f"  {index + 1} counters read, {len(mismatches)} mismatches")
    assert not mismatches, (f"{len(mismatches)} mismatches, first (row, id, error, read, model): "
                            f"{mismatches[:8]}")


async def compare_overflow(env, driver, count=None):
    """Pop count entries (all when None) from CNT_OVF and check them in order.

    The models whose order differs are dropped, so the slot phase found here
    holds for the rest of the test.
    """
    level = await env.read(CNT_OVF_LEVEL)
    levels = [model.overflow_level() for model in driver.models]
    assert level in levels, f"CNT_OVF_LEVEL {level}, model {' or '.join(map(str, levels))}"
    pops = level if count is None else count
    seen = [await env.read(CNT_OVF) for _ in range(pops)]
    matching = []
    for model in driver.models:
        if model.overflow_level() != level:
            continue
        expected = [model.pop_overflow() for _ in range(pops)]
        if expected == seen:
            matching.append(model)
    if not matching:
        env.log("CNT_OVF read: " + ", ".join(str(Wrap.decode(word)) for word in seen))
        raise AssertionError("CNT_OVF entries differ from the model order at both slot phases")
    driver.models[:] = matching
    env.log(f"{pops} CNT_OVF entries in model order at slot phase "
            + " or ".join(str(model.phase) for model in matching))
    if count is None:
        assert await env.read(CNT_OVF) == 0, "CNT_OVF not zero with the FIFO empty"
        assert await env.read(CNT_OVF_LEVEL) == 0


async def check_no_loss(env, driver):
    env.log("no event was dropped")
    lost = await env.read(CNT_LOST)
    assert lost == 0, f"CNT_LOST reads {lost:#x}"
    status = await env.read(IRQ_STATUS)
    assert not status >> IRQ_CNT_EVT_LOST & 1, "CNT_EVT_LOST set"


async def preload(env, driver, row, cnt_id, events, nbytes):
    index = driver.model.index(row, cnt_id)
    word = pack(events, nbytes)
    assert await env.counter_load(index, word) == 0
    driver.preload(index, word)


async def start(dut, cycles):
    env = HostEnv(dut, cycles=cycles, cfg_idle_wait=True)
    await env.reset()
    units = [unit for unit in env.present if unit != 0]
    models = [CounterTable(env.llids, units, phase) for phase in range(SLOT_CYCLES)]
    await env.write(IRQ_STATUS, IRQ_ALL)
    return env, EventDriver(env, models)


def rounds(driver, count, pick, jitter=0):
    """Every unit posts once per round, all in the same cycle, at the pipeline rate."""
    gap = SLOT_CYCLES * len(driver.units) + 2
    next_post = {unit: 0 for unit in driver.units}
    for cycle in range(count * gap):
        posts = []
        for unit in driver.units:
            if cycle >= next_post[unit]:
                posts.append((unit, *pick(unit)))
                next_post[unit] = cycle + gap + random.randint(0, jitter)
        yield posts


def line_rate(driver, cycles, pick, keep=1.0, skip=()):
    """Every unit at its line-rate figure, each period starting in the same cycle."""
    for cycle in range(cycles):
        posts = []
        for unit in driver.units:
            if unit in skip:
                continue
            events, period = LINE_RATE[unit]
            if cycle % period < events and random.random() < keep:
                posts.append((unit, *pick(unit)))
        yield posts


@cocotb.test()
async def test_counters_full_rate(dut):
    """Every unit at its line rate in the same cycles, then the whole table read back."""
    env, driver = await start(dut, cycles=8_000_000)
    model = driver.model

    env.log("preload counters close to both wraps")
    near_wrap = []
    while len(near_wrap) < OVERFLOW_DEPTH // 2:
        key = (random.choice([random.randrange(env.llids), env.llids - 1, env.llids]),
               random.randrange(COUNTER_IDS))
        if key not in near_wrap:
            near_wrap.append(key)
            await preload(env, driver, *key, EVENTS_MOD - random.randint(1, 20),
                          BYTES_MOD - random.randint(1, 2_000_000))
    assert await env.read(CNT_OVF_LEVEL) == 0, "a table write posted an overflow entry"

    def pick(unit):
        if random.random() < 0.01:
            row, cnt_id = random.choice(near_wrap)
            return llid_of_row(model, row), cnt_id, random_amount()
        return random_llid(env.llids), random.randrange(COUNTER_IDS), random_amount()

    # Leave gep_crypt out: its figures added to all the others pass the pipeline
    # rate, which the specification's event rates allow for
    skip = (UNIT_CRYPT,)
    rate = sum(events / period for unit, (events, period) in LINE_RATE.items()
               if unit in driver.units and unit not in skip)
    cycles = 70_000
    env.log(f"{len(driver.units) - len(skip)} units at their line rates, {rate:.3f} event "
            f"per clk, for {cycles} cycles")
    await driver.run(line_rate(driver, cycles, pick, skip=skip))
    wraps = model.overflow_level()
    env.log(f"{driver.sent} events sent, {wraps} wraps expected")
    assert model.lost_wraps == 0 and wraps > 0

    await compare_overflow(env, driver)
    model = driver.model
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_WRAP & 1, "CNT_WRAP not set"
    assert not status >> IRQ_CNT_OVF_LOST & 1, "CNT_OVF_LOST set with the FIFO never full"
    await check_no_loss(env, driver)

    keep = BUILD_RATE[env.variant] / rate
    env.log(f"the build's line rate of {BUILD_RATE[env.variant]} event per clk while software "
            "reads counters")
    first_log = len(driver.log)
    snapshot = dict(model.words)
    reads = []
    task = cocotb.start_soon(driver.run(line_rate(driver, 12_000, pick, keep)))
    while not task.done():
        key = (model.row(random_llid(env.llids)), random.randrange(COUNTER_IDS))
        go_cycle = clk_cycle()
        err, word = await env.counter_word(model.index(*key))
        assert err == 0
        reads.append((key, go_cycle, clk_cycle(), word))
    await task
    margin = ENTRY_WORST[env.variant]
    for key, go_cycle, done_cycle, word in reads:
        check_read(driver.log[first_log:], key, snapshot.get(key, (0, 0)), go_cycle - margin,
                   done_cycle, word)
    env.log(f"{len(reads)} reads during traffic agree with the model")
    await check_no_loss(env, driver)
    await compare_all(env, model)


def check_read(log, key, before, entered, done_cycle, word):
    """A read during traffic returns the counter after some prefix of each unit's events.

    Events presented before cycle entered have entered ahead of the read.
    """
    streams = {}
    for cycle, unit, row, cnt_id, amount in log:
        if (row, cnt_id) == key and entered <= cycle <= done_cycle:
            streams.setdefault(unit, []).append(amount)
    earlier = [entry for entry in log if entry[2:4] == key and entry[0] < entered]
    start_events = before[0] + len(earlier)
    start_bytes = before[1] + sum(entry[4] for entry in earlier)
    outcomes = access_outcomes((start_events, start_bytes), list(streams.values()))
    assert word in outcomes, (f"read of row {key[0]} id {key[1]} gives {unpack(word)}, "
                              f"not the counter after any order of {streams}")


@cocotb.test()
async def test_counters_back_to_back(dut):
    """Back-to-back events on one counter and on counters that share a store or address."""
    env, driver = await start(dut, cycles=3_000_000)
    model = driver.model
    units = driver.units
    llids = env.llids
    row = random.randrange(1, llids // 2)

    env.log("one unit on one counter in every issue slot")
    unit = random.choice(units)
    await driver.run([[(unit, row, 9, random_amount())] if cycle % 2 == 0 else []
                      for cycle in range(600)])
    await compare_words(env, model, [(row, 9)], "one unit")

    env.log("two units take turns on one counter")
    pair = random.sample(units, 2)
    await driver.run([[(pair[cycle // 2 % 2], row, 10, random_amount())] if cycle % 2 == 0
                      else [] for cycle in range(600)])
    await compare_words(env, model, [(row, 10)], "two units")

    env.log("every unit on one counter in the same cycle")
    await driver.run(rounds(driver, 40, lambda unit: (row, 11, random_amount())))
    await compare_words(env, model, [(row, 11)], "every unit")

    env.log("every unit sends a burst of four on one counter")
    schedule = []
    for _ in range(8):
        for _ in range(4):
            schedule.append([(each, row, 12, random_amount()) for each in units])
        schedule += [[] for _ in range(4 * SLOT_CYCLES * len(units) + 8)]
    await driver.run(schedule)
    await compare_words(env, model, [(row, 12)], "bursts of four")

    far = row + 64 if row + 64 < llids else row
    pools = {
        "ids two apart": [(row, 0), (row, 2)],
        "neighbouring ids": [(row, 4), (row, 5)],
        "four ids in a row": [(row, 16 + i) for i in range(4)],
        "same id in neighbouring rows": [(row, 20), (row + 1, 20)],
        "same id 64 rows apart, one macro depth": [(row, 21), (far, 21)],
        "last row and global row": [(llids - 1, 31), (llids, 31), (llids - 1, 30), (llids, 30)],
        "global row and row 0 at the same word": [(0, 3), (llids, 3), (0, 4), (llids, 4)],
        "first rows": [(0, 0), (0, 1), (1, 0)],
    }
    for name, pool in pools.items():
        env.log(f"{name}: one unit, then random units, one event per issue slot or a pair "
                "in a row")
        unit = random.choice(units)
        schedule = []
        for source in ("one", "random"):
            while len(schedule) < (600 if source == "one" else 1200):
                pattern = random.choice([[1, 0], [1, 0], [1, 1, 0, 0], [1, 0, 0]])
                for post in pattern:
                    if not post:
                        schedule.append([])
                        continue
                    key = random.choice(pool)
                    sender = unit if source == "one" else random.choice(units)
                    schedule.append([(sender, llid_of_row(model, key[0]), key[1],
                                      random_amount())])
        await driver.run(schedule)
        await compare_words(env, model, pool, name)

    env.log("random units over all the pools, one event per issue slot")
    keys = sorted({key for pool in pools.values() for key in pool})
    schedule = []
    for cycle in range(3000):
        key = random.choice(keys)
        schedule.append([(random.choice(units), llid_of_row(model, key[0]), key[1],
                          random_amount())] if cycle % 2 == 0 else [])
    await driver.run(schedule)
    await compare_words(env, model, keys + [(row, i) for i in range(9, 13)], "all pools")
    assert model.overflow_level() == 0
    assert await env.read(CNT_OVF_LEVEL) == 0
    await check_no_loss(env, driver)
    env.log(f"{driver.sent} events counted once each")


def stream(mode, units, target, neighbour, cycles, model):
    first, second = random.sample(units, 2)
    target_llid = llid_of_row(model, target[0])
    neighbour_llid = llid_of_row(model, neighbour[0])
    offset = random.randrange(2)
    for cycle in range(cycles):
        step = (cycle + offset) % 4
        if mode == "same" and step % 2 == 0:
            yield [(first, target_llid, target[1], random.randint(1, 65535))]
        elif mode == "mixed" and step == 0:
            yield [(first, target_llid, target[1], random.randint(1, 65535))]
        elif mode == "mixed" and step == 2:
            yield [(second, neighbour_llid, neighbour[1], random.randint(1, 65535))]
        elif mode == "neighbour" and step % 2 == 0:
            yield [(first, neighbour_llid, neighbour[1], random.randint(1, 65535))]
        else:
            yield []


@cocotb.test()
async def test_counters_software_meets_events(dut):
    """Table reads and writes in the middle of event streams on the same and nearby counters."""
    env, driver = await start(dut, cycles=3_000_000)
    model = driver.model
    units = driver.units
    positions = []
    cases = [(kind, mode) for kind in ("read", "write") for mode in ("same", "mixed", "neighbour")]
    for iteration in range(48):
        kind, mode = cases[iteration % len(cases)]
        target = (random.choice([random.randrange(env.llids), env.llids - 1, env.llids]),
                  random.randrange(COUNTER_IDS))
        index = model.index(*target)
        offset = random.choice([1, 2, 3, COUNTER_IDS, 2 * COUNTER_IDS, -1, -2])
        if not model.valid_index(index + offset):
            offset = -offset
        neighbour = model.key(index + offset)

        start_word = pack(random.randrange(1 << 20), random.randrange(1 << 36))
        assert await env.counter_load(index, start_word) == 0
        driver.preload(index, start_word)
        start_value = model.get(*target)
        write_word = pack(random.randrange(1 << 20), random.randrange(1 << 36))
        if kind == "write":
            for i, data in enumerate([write_word & 0xFFFFFFFF, write_word >> 32, 0, 0]):
                await env.write(TBL_DATA[i], data)
        await env.write(TBL_INDEX, index)

        lead = random.randint(4, 48)
        first_log = len(driver.log)
        task = cocotb.start_soon(driver.run(stream(mode, units, target, neighbour, lead + 120,
                                                   model)))
        await ClockCycles(dut.clk, lead)
        go_cycle = clk_cycle()
        await env.write(TBL_CTRL, GO | (WRITE if kind == "write" else 0))
        assert await env.table_wait() == 0
        done_cycle = clk_cycle()
        assert not task.done(), "stream ended before the access completed"
        await task

        target_events = [entry for entry in driver.log[first_log:] if entry[2:4] == target]
        before = [entry for entry in target_events if entry[0] < go_cycle - ACCESS_MARGIN]
        during = [entry for entry in target_events
                  if go_cycle - ACCESS_MARGIN <= entry[0] <= done_cycle]
        after = [entry for entry in target_events if entry[0] > done_cycle]
        what = f"{kind} of row {target[0]} id {target[1]} with {mode} stream"
        amounts = [entry[4] for entry in during]

        if kind == "read":
            seen = await env.read(TBL_DATA[0]) | await env.read(TBL_DATA[1]) << 32
            base = (start_value[0] + len(before), start_value[1] + sum(e[4] for e in before))
            outcomes = access_outcomes(base, [amounts])
            assert seen in outcomes, (f"{what}: read {unpack(seen)} is not the counter after "
                                      f"any of the {len(amounts)} events around the access")
            position = outcomes[seen][0][0]
        else:
            err, final = await env.counter_word(index)
            assert err == 0
            written = unpack(write_word)
            base = (written[0] + len(after), written[1] + sum(e[4] for e in after))
            outcomes = access_outcomes(None, [amounts], write=base)
            assert final in outcomes, (f"{what}: final {unpack(final)} is not the written word "
                                       f"plus the events after any position among the "
                                       f"{len(amounts)} around the access")
            position = outcomes[final][0][0]
            driver.set_word(target, unpack(final))
        positions.append(f"{kind} {mode} {position}/{len(amounts)}")
        await compare_words(env, model, [target, neighbour], what)
    await check_no_loss(env, driver)
    env.log("access position among the events around it: " + ", ".join(positions))


@cocotb.test()
async def test_counters_wraps_and_overflow_fifo(dut):
    """Wraps of both fields, CNT_OVF order, CNT_OVF_LEVEL and loss with the FIFO full."""
    env, driver = await start(dut, cycles=2_000_000)
    units = driver.units
    llids = env.llids
    rows = random.sample(range(llids - 1), 8)

    env.log("one wrap of each kind from units in the same cycle")
    await preload(env, driver, rows[0], 3, EVENTS_MOD - 1, 100)
    await preload(env, driver, rows[1], 7, 10, BYTES_MOD - 5)
    await preload(env, driver, llids, 0, EVENTS_MOD - 1, BYTES_MOD - 1)
    await preload(env, driver, llids - 1, 31, EVENTS_MOD - 2, BYTES_MOD - 65536)
    await preload(env, driver, llids, 5, EVENTS_MOD - 1, 0)
    await preload(env, driver, rows[2], 8, EVENTS_MOD - 2, 0)
    assert await env.read(CNT_OVF_LEVEL) == 0, "a table write posted an overflow entry"
    events = [
        (rows[0], 3, 0),
        (rows[1], 7, 5),
        (GLOBAL_LLID, 0, 1),
        (llids - 1, 31, 65535),
        (llids, 5, 0),
        (rows[2], 8, 0),
    ]
    order = random.sample(units, len(events))
    schedule = [[(unit, *event) for unit, event in zip(order, events)]]
    schedule += [[] for _ in range(SLOT_CYCLES * len(events) + 4)]
    schedule.append([(units[0], llids - 1, 31, 1), (units[1], random.randint(llids, 0x7FFE), 5, 0),
                     (units[2], rows[2], 8, 0)])
    await driver.run(schedule)
    env.log(f"{driver.model.overflow_level()} wraps expected")
    assert driver.model.overflow_level() == 6
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_WRAP & 1 and not status >> IRQ_CNT_OVF_LOST & 1
    await compare_overflow(env, driver)
    await compare_words(env, driver.model, [(rows[0], 3), (rows[1], 7), (llids, 0),
                                            (llids - 1, 31), (llids, 5), (rows[2], 8)],
                        "wrapped counters")

    env.log("back-to-back wraps on one counter")
    await env.write(IRQ_STATUS, IRQ_ALL)
    await preload(env, driver, rows[3], 12, EVENTS_MOD - 3, BYTES_MOD - 100000)
    await preload(env, driver, rows[4], 13, EVENTS_MOD - 2, 0)
    unit = random.choice(units)
    schedule = [[(unit, rows[3], 12, 65535)] for _ in range(4)]
    schedule += [[] for _ in range(8)]
    schedule += [[(unit, rows[4], 13, 0)] for _ in range(3)]
    schedule += [[] for _ in range(8)]
    schedule += [[(unit, rows[3], 12, 65535)] for _ in range(2)]
    await driver.run(schedule)
    assert driver.model.overflow_level() == 3
    await compare_overflow(env, driver)
    await compare_words(env, driver.model, [(rows[3], 12), (rows[4], 13)], "back-to-back wraps")

    env.log("fill the overflow FIFO and lose the wraps that follow")
    await env.write(IRQ_STATUS, IRQ_ALL)
    filler = (rows[5], 1)
    keys = []
    while len(keys) < OVERFLOW_DEPTH + 6:
        key = (random.randrange(llids + 1), random.randrange(COUNTER_IDS))
        if key not in keys and key != filler:
            keys.append(key)
            await preload(env, driver, *key, EVENTS_MOD - 1, random.randrange(BYTES_MOD))
    pending = list(keys[:OVERFLOW_DEPTH + 4])

    def pick(unit):
        row, cnt_id = pending.pop(0) if pending else filler
        return llid_of_row(driver.model, row), cnt_id, 0

    await driver.run(rounds(driver, (OVERFLOW_DEPTH + 4) // len(units) + 1, pick))
    env.log(f"{driver.model.lost_wraps} wraps lost in the model")
    assert driver.model.lost_wraps == 4 and driver.model.overflow_level() == OVERFLOW_DEPTH
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_OVF_LOST & 1, "CNT_OVF_LOST not set"
    assert status >> IRQ_CNT_WRAP & 1, "CNT_WRAP not set"
    await compare_overflow(env, driver, count=3)

    env.log("wraps are taken again once entries are popped")
    await env.write(IRQ_STATUS, IRQ_ALL)
    remaining = keys[OVERFLOW_DEPTH + 4:]
    await driver.run([[(units[i], llid_of_row(driver.model, key[0]), key[1], 0)]
                      for i, key in enumerate(remaining)])
    assert driver.model.overflow_level() == OVERFLOW_DEPTH - 1
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_WRAP & 1, "CNT_WRAP not set"
    assert not status >> IRQ_CNT_OVF_LOST & 1, "CNT_OVF_LOST set with room in the FIFO"
    await compare_overflow(env, driver)
    await compare_words(env, driver.model, keys, "counters that wrapped, lost entries included")
    await check_no_loss(env, driver)


@cocotb.test()
async def test_counters_global_and_last_rows(dut):
    """The last LLID row, the global row and the table bounds."""
    env, driver = await start(dut, cycles=2_000_000)
    model = driver.model
    llids = env.llids
    build = await env.read(HOST_BUILD)
    assert build >> 16 == llids, f"HOST_BUILD gives {build >> 16} LLIDs"

    env.log("events to the last row and to every kind of LLID of the global row")
    global_llids = [llids, llids + 1, 0x7FFE, GLOBAL_LLID, random.randint(llids + 2, 0x7FFD)]

    def pick(unit):
        llid = random.choice([llids - 1] + global_llids)
        return llid, random.randrange(COUNTER_IDS), random_amount()

    await driver.run(rounds(driver, 120, pick))
    keys = [(row, cnt_id) for row in (llids - 1, llids) for cnt_id in range(COUNTER_IDS)]
    await compare_words(env, model, keys, "last and global rows")
    touched = {(row, cnt_id) for _, _, row, cnt_id, _ in driver.log}
    assert touched <= set(keys)

    env.log("events on the unit 0 entry of cnt_evt are not counted")
    schedule = [[(0, random.choice([0, 1, llids - 1, GLOBAL_LLID]), random.randrange(COUNTER_IDS),
                  random_amount())] for _ in range(64)]
    await driver.run(schedule)
    await compare_words(env, model, [(row, cnt_id) for row in (0, 1, llids)
                                     for cnt_id in range(COUNTER_IDS)], "rows 0, 1 and global")

    env.log("a counter read loads zero into TBL_DATA2 and TBL_DATA3")
    for i in (2, 3):
        await env.write(TBL_DATA[i], 0xA5A5A5A5)
    await env.counter_word(model.index(llids, 7))
    assert await env.read(TBL_DATA[2]) == 0 and await env.read(TBL_DATA[3]) == 0

    env.log("indexes past the global row fail and change nothing")
    first_bad = model.index_limit()
    for index in (first_bad, first_bad + 1, first_bad + 31, 0xFFFF):
        err, _ = await env.counter_word(index)
        assert err == 1, f"read of index {index:#x} did not fail"
        assert await env.counter_load(index, pack(0x123456, 0x9876543210)) == 1, \
            f"write of index {index:#x} did not fail"
    assert await env.counter_word(first_bad - 1) == (0, pack(*model.get(llids, GLOBAL_IDS - 1)))
    await compare_words(env, model, [(row, cnt_id) for row in (0, llids - 1, llids)
                                     for cnt_id in range(COUNTER_IDS)], "rows after failed writes")
    await check_no_loss(env, driver)


@cocotb.test()
async def test_counters_model(dut):
    """Random events close to both wraps, twice, with the overflow FIFO read between."""
    env, driver = await start(dut, cycles=2_000_000)
    model = driver.model
    llid_pool = [0, 1, env.llids - 1, env.llids, GLOBAL_LLID, random.randint(2, env.llids - 2)]
    id_pool = [0, 7, 13, 26, 31]

    env.log("counter table reads zero after initialisation")
    await compare_words(env, model, [(row, cnt_id) for row in (0, env.llids) for cnt_id in (0, 31)],
                        "after initialisation")

    for phase, preload_llids in enumerate([2, 4]):
        env.log(f"phase {phase}: preload counters close to both wraps")
        for llid in llid_pool[:preload_llids]:
            for cnt_id in id_pool[:3]:
                await preload(env, driver, model.row(llid), cnt_id,
                              EVENTS_MOD - random.randint(1, 3),
                              BYTES_MOD - random.randint(1, 200000))
        await env.write(IRQ_STATUS, IRQ_ALL)
        lost_before = model.lost_wraps

        def pick(unit):
            return random.choice(llid_pool), random.choice(id_pool), random_amount()

        await driver.run(rounds(driver, 50, pick, jitter=6))
        model = driver.model
        lost = model.lost_wraps - lost_before
        env.log(f"{driver.sent} events sent, {model.overflow_level()} wraps queued, {lost} lost")
        assert model.overflow_level() > 0, "the phase must produce wraps"
        keys = sorted({(model.row(llid), cnt_id) for llid in llid_pool for cnt_id in id_pool})
        await compare_words(env, model, keys, "every counter of the pools")
        status = await env.read(IRQ_STATUS)
        assert status >> IRQ_CNT_WRAP & 1
        assert (status >> IRQ_CNT_OVF_LOST & 1) == (lost > 0)
        await compare_overflow(env, driver)
        model = driver.model


async def overload_counts(env, driver, keys, sent, amount):
    """Counter words of an overload, checked for whole events, and synced into the models."""
    total = 0
    for key in keys:
        err, word = await env.counter_word(driver.model.index(*key))
        assert err == 0
        events, nbytes = unpack(word)
        assert events <= sent[key], f"row {key[0]} id {key[1]} counted {events} of {sent[key]}"
        assert nbytes == events * amount, f"row {key[0]} id {key[1]}: bytes {nbytes} for " \
            f"{events} events of {amount}"
        driver.set_word(key, (events, nbytes))
        total += events
    for model in driver.models:
        model.read_lost()
    return total


@cocotb.test()
async def test_counters_lost_events(dut):
    """Events dropped at full unit FIFOs are counted in CNT_LOST and in no counter."""
    env, driver = await start(dut, cycles=3_000_000)
    units = driver.units
    llids = env.llids
    amount = 1000
    keys = random.sample([(row, cnt_id) for row in (0, 5, llids - 1, llids)
                          for cnt_id in range(COUNTER_IDS)], 4)

    env.log("one unit sends an event every clk")
    unit = random.choice(units)
    cycles = 400
    await driver.run([[(unit, llid_of_row(driver.model, keys[0][0]), keys[0][1], amount)]
                      for _ in range(cycles)], allow_loss=True)
    predicted = sorted({model.lost_events for model in driver.models})
    counted = await overload_counts(env, driver, keys[:1], {keys[0]: cycles}, amount)
    lost = await env.read(CNT_LOST)
    env.log(f"{counted} counted and {lost & LOST_MAX} lost of {cycles}, model loses {predicted}")
    assert counted + (lost & LOST_MAX) == cycles, "an event was neither counted nor lost"
    assert lost >> 16 == 1 << unit, f"CNT_LOST units {lost >> 16:#x}, expected unit {unit}"
    assert cycles // SLOT_CYCLES + 2 <= counted <= cycles // SLOT_CYCLES + 6, \
        "counted events do not fit one issue slot every two clk and a four-entry FIFO"
    assert await env.read(IRQ_STATUS) >> IRQ_CNT_EVT_LOST & 1, "CNT_EVT_LOST not set"
    assert await env.read(CNT_LOST) == 0, "CNT_LOST not cleared by its read"
    await env.write(IRQ_STATUS, IRQ_ALL)
    assert not await env.read(IRQ_STATUS) >> IRQ_CNT_EVT_LOST & 1

    env.log("two units every clk and a third at its line rate")
    first, second, slow = random.sample(units, 3)
    sent = {key: 0 for key in keys[:3]}
    for key in sent:
        assert await env.counter_load(driver.model.index(*key), 0) == 0
        driver.set_word(key, (0, 0))
    schedule = []
    for cycle in range(600):
        posts = [(first, llid_of_row(driver.model, keys[0][0]), keys[0][1], amount),
                 (second, llid_of_row(driver.model, keys[1][0]), keys[1][1], amount)]
        sent[keys[0]] += 1
        sent[keys[1]] += 1
        if cycle % 21 == 0:
            posts.append((slow, llid_of_row(driver.model, keys[2][0]), keys[2][1], amount))
            sent[keys[2]] += 1
        schedule.append(posts)
    await driver.run(schedule, allow_loss=True)
    counted = await overload_counts(env, driver, keys[:3], sent, amount)
    lost = await env.read(CNT_LOST)
    env.log(f"{counted} counted and {lost & LOST_MAX} lost of {sum(sent.values())}")
    assert driver.model.get(*keys[2])[0] == sent[keys[2]], "the unit at line rate lost events"
    assert counted + (lost & LOST_MAX) == sum(sent.values()), \
        "an event was neither counted nor lost"
    assert lost >> 16 == (1 << first) | (1 << second), f"CNT_LOST units {lost >> 16:#x}"

    env.log("software reads CNT_LOST while one unit keeps dropping")
    cycles = 4000
    for key in keys[:1]:
        assert await env.counter_load(driver.model.index(*key), 0) == 0
        driver.set_word(key, (0, 0))
    task = cocotb.start_soon(driver.run(
        [[(unit, llid_of_row(driver.model, keys[0][0]), keys[0][1], amount)]
         for _ in range(cycles)], allow_loss=True))
    readings = []
    while not task.done():
        readings.append(await env.read(CNT_LOST))
    await task
    readings.append(await env.read(CNT_LOST))
    counted = await overload_counts(env, driver, keys[:1], {keys[0]: cycles}, amount)
    dropped = sum(reading & LOST_MAX for reading in readings)
    env.log(f"{len(readings)} readings add up to {dropped} lost, {counted} counted")
    assert counted + dropped == cycles, "a drop was missed or counted twice across the reads"
    for reading in readings:
        assert reading >> 16 in (0, 1 << unit), f"CNT_LOST units {reading >> 16:#x}"
        assert (reading >> 16 != 0) == (reading & LOST_MAX != 0), f"CNT_LOST {reading:#x}"

    env.log("every unit sends an event every clk")
    sent = {}
    schedule = []
    for cycle in range(400):
        posts = []
        for index, each in enumerate(units):
            key = (index % 2, each)
            posts.append((each, key[0], key[1], amount))
            sent[key] = sent.get(key, 0) + 1
        schedule.append(posts)
    for key in sent:
        assert await env.counter_load(driver.model.index(*key), 0) == 0
        driver.set_word(key, (0, 0))
    await driver.run(schedule, allow_loss=True)
    counted = await overload_counts(env, driver, list(sent), sent, amount)
    lost = await env.read(CNT_LOST)
    assert counted + (lost & LOST_MAX) == sum(sent.values())
    assert lost >> 16 == sum(1 << each for each in units), f"CNT_LOST units {lost >> 16:#x}"

    env.log("CNT_LOST saturates while every unit drops")
    cycles = (LOST_MAX + 5000) // (len(units) - 1) + 1
    keys = [(llids - 1, each) for each in units]
    for key in keys:
        assert await env.counter_load(driver.model.index(*key), 0) == 0
        driver.set_word(key, (0, 0))
    await driver.run([[(each, llids - 1, each, amount) for each in units] for _ in range(cycles)],
                     allow_loss=True)
    counted = await overload_counts(env, driver, keys, {key: cycles for key in keys}, amount)
    lost = await env.read(CNT_LOST)
    env.log(f"{counted} counted of {cycles * len(units)}, CNT_LOST {lost:#x}")
    assert lost == LOST_MAX | sum(1 << (16 + each) for each in units), f"CNT_LOST {lost:#x}"
    slots = cycles // SLOT_CYCLES
    assert slots <= counted <= slots + 4 * len(units) + 4, \
        "counted events do not fit one issue slot every two clk"


@cocotb.test()
async def test_counters_core_reset(dut):
    """A core reset in mid-traffic clears the table, and events before init_done are ignored."""
    env, driver = await start(dut, cycles=2_000_000)
    llids = env.llids
    units = driver.units
    keys = [(random.randrange(llids + 1), random.randrange(COUNTER_IDS)) for _ in range(24)]
    keys += [(0, 0), (llids - 1, 31), (llids, 0), (llids, 31)]
    for key in keys:
        await preload(env, driver, *key, EVENTS_MOD - 1, BYTES_MOD - 1)

    def post_random():
        posts = []
        for unit in units:
            if random.random() < 0.04:
                row, cnt_id = random.choice(keys)
                posts.append((unit, llid_of_row(driver.model, row), cnt_id, random_amount()))
        driver.drive(posts, clk_cycle())

    env.log("core reset in mid-traffic, events continue through the initialisation")
    for _ in range(300):
        await RisingEdge(dut.clk)
        post_random()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 20)
    dut.rst_n.value = 1
    released = clk_cycle()
    ignored = driver.sent
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.init_done.value):
            break
        await FallingEdge(dut.clk)
        post_random()
    walk = clk_cycle() - released
    await FallingEdge(dut.clk)
    dut.evt_valid.value = 0
    ignored = driver.sent - ignored
    env.log(f"init_done {walk} clk after the reset, {ignored} events during initialisation")
    assert llids * COUNTER_IDS <= walk <= llids * COUNTER_IDS + 8, \
        f"initialisation took {walk} clk for {llids * COUNTER_IDS} words"
    await env.wait_ready()

    models = [CounterTable(llids, units, phase) for phase in range(SLOT_CYCLES)]
    driver.models[:] = models
    await compare_words(env, driver.model, keys, "cleared by the reset")
    assert await env.read(CNT_OVF_LEVEL) == 0
    assert await env.read(CNT_OVF) == 0
    assert await env.read(CNT_LOST) == 0, "events before init_done counted as lost"
    status = await env.read(IRQ_STATUS)
    assert not status & (1 << IRQ_CNT_WRAP | 1 << IRQ_CNT_OVF_LOST | 1 << IRQ_CNT_EVT_LOST), \
        f"IRQ_STATUS {status:#x} after the reset"

    env.log("events after initialisation are counted")

    def pick(unit):
        row, cnt_id = random.choice(keys)
        return llid_of_row(driver.model, row), cnt_id, random_amount()

    await driver.run(rounds(driver, 40, pick))
    await compare_words(env, driver.model, sorted(set(keys)), "after the reset")
    await check_no_loss(env, driver)


GLOBAL_COUNTED = range(COUNTER_IDS, LAST_COUNTED_ID + 1)
GLOBAL_SPARE = range(LAST_COUNTED_ID + 1, GLOBAL_IDS)


@cocotb.test()
async def test_counters_global_ids(dut):
    """Ids 32 to 34 from any LLID count in the global row, and ids 35 to 63 read as written."""
    env, driver = await start(dut, cycles=3_000_000)
    model = driver.model
    llids = env.llids
    global_keys = [(llids, cnt_id) for cnt_id in range(GLOBAL_IDS)]

    env.log("the global row reads zero after initialisation, ids 0 to 63")
    await compare_words(env, model, global_keys, "global row after initialisation")

    env.log("preload the spare ids 35 to 63 and read them back")
    for cnt_id in GLOBAL_SPARE:
        await preload(env, driver, llids, cnt_id, random.randrange(EVENTS_MOD),
                      random.randrange(BYTES_MOD))
    await compare_words(env, model, global_keys, "spare ids as written")

    env.log("events of ids 32 to 63 from every kind of LLID")
    sources = [0, 1, random.randrange(2, llids - 1), llids - 1, llids, GLOBAL_LLID]

    def pick(unit):
        cnt_id = random.choice(list(GLOBAL_COUNTED) * 3 + list(GLOBAL_SPARE)[:6])
        return random.choice(sources), cnt_id, random_amount()

    await driver.run(rounds(driver, 60, pick))
    model = driver.model
    counted = sum(1 for _, _, _, cnt_id, _ in driver.log if cnt_id in GLOBAL_COUNTED)
    env.log(f"{driver.sent} events sent, {counted} of counted global ids")
    assert {row for _, _, row, cnt_id, _ in driver.log if cnt_id >= COUNTER_IDS} == {llids}
    await compare_words(env, model, global_keys, "global row after events")
    for cnt_id in GLOBAL_COUNTED:
        events, _ = model.get(llids, cnt_id)
        assert events > 0, f"no event of id {cnt_id} was counted"

    env.log("the LLID rows of the sending LLIDs are untouched")
    await compare_words(env, model, [(row, cnt_id) for row in sources if row < llids
                                     for cnt_id in (0, 1, 2, 31)], "LLID rows")

    env.log("read and write back every global id through its table index")
    for cnt_id in range(COUNTER_IDS, GLOBAL_IDS):
        index = llids * COUNTER_IDS + cnt_id
        assert model.key(index) == (llids, cnt_id)
        word = pack(random.randrange(EVENTS_MOD), random.randrange(BYTES_MOD))
        assert await env.counter_load(index, word) == 0, f"write of global id {cnt_id} failed"
        driver.preload(index, word)
        assert await env.counter_word(index) == (0, word), f"global id {cnt_id} read back wrong"

    env.log("indexes past global id 63 fail")
    for index in (llids * COUNTER_IDS + GLOBAL_IDS, llids * COUNTER_IDS + GLOBAL_IDS + 1, 0xFFFF):
        assert not model.valid_index(index)
        err, _ = await env.counter_word(index)
        assert err == 1, f"read of index {index:#x} did not fail"
        assert await env.counter_load(index, pack(1, 1)) == 1, f"write of index {index:#x} passed"
    await compare_words(env, model, global_keys, "global row after failed accesses")
    await check_no_loss(env, driver)


@cocotb.test()
async def test_counters_global_id_wraps(dut):
    """Wraps of counters with ids 32 to 34 post their 6-bit id and the global LLID."""
    env, driver = await start(dut, cycles=2_000_000)
    llids = env.llids
    units = driver.units
    await preload(env, driver, llids, 32, EVENTS_MOD - 1, 10)
    await preload(env, driver, llids, 33, 5, BYTES_MOD - 3)
    await preload(env, driver, llids, 34, EVENTS_MOD - 2, BYTES_MOD - 70000)
    await preload(env, driver, llids, 40, EVENTS_MOD - 1, BYTES_MOD - 1)
    events = [(random.randrange(llids), 32, 0), (llids - 1, 33, 3), (GLOBAL_LLID, 34, 65535),
              (random.randrange(llids), 34, 65535), (0, 40, 5)]
    order = random.sample(units, len(events))
    schedule = [[(unit, *event) for unit, event in zip(order, events)]]
    await driver.run(schedule)
    model = driver.model
    env.log(f"{model.overflow_level()} wraps expected")
    assert model.overflow_level() == 3
    wraps = list(model.overflow)
    assert all(wrap.llid == GLOBAL_LLID and wrap.cnt_id >= COUNTER_IDS for wrap in wraps)
    assert {wrap.cnt_id for wrap in wraps} == {32, 33, 34}
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_WRAP & 1, "CNT_WRAP not set"
    await compare_overflow(env, driver)
    await compare_words(env, driver.model, [(llids, cnt_id) for cnt_id in (32, 33, 34, 40)],
                        "wrapped global counters")
    await check_no_loss(env, driver)


@cocotb.test()
async def test_counters_global_row_init(dut):
    """A core reset clears all 64 words of the global row."""
    env, driver = await start(dut, cycles=2_000_000)
    llids = env.llids
    for cnt_id in range(GLOBAL_IDS):
        await preload(env, driver, llids, cnt_id, random.randrange(1, EVENTS_MOD),
                      random.randrange(BYTES_MOD))
    await compare_words(env, driver.model, [(llids, cnt_id) for cnt_id in range(GLOBAL_IDS)],
                        "global row preloaded")

    env.log("core reset, then the walk")
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    dut.rst_n.value = 1
    released = clk_cycle()
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.init_done.value):
            break
    walk = clk_cycle() - released
    env.log(f"init_done {walk} clk after the reset")
    assert walk >= GLOBAL_IDS, "the walk ended before it could clear the global row"
    await env.wait_ready()
    models = [CounterTable(llids, driver.units, phase) for phase in range(SLOT_CYCLES)]
    driver.models[:] = models
    await compare_words(env, driver.model, [(llids, cnt_id) for cnt_id in range(GLOBAL_IDS)],
                        "global row after the walk")
