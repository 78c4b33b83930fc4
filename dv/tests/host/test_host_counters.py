"""Counter table of gep_host against the counter table model."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from host_env import (CNT_OVF, CNT_OVF_LEVEL, HOST_BUILD, IRQ_CNT_OVF_LOST, IRQ_CNT_WRAP,
                      IRQ_STATUS, TBL_CTRL, TBL_DATA, TBL_INDEX, HostEnv)
from model.counters import (BYTES_MOD, COUNTER_IDS, EVENTS_MOD, GLOBAL_LLID, OVERFLOW_DEPTH,
                            CounterTable, Wrap, cut_candidates, pack, unpack)

SAFE_GAP = 12
SETTLE = 64
GO = 1 << 31
WRITE = 1 << 16

# Events posted this many cycles before a table access starts are counted before it
ACCESS_MARGIN = 24


class EventDriver:
    """Drives the unit event ports cycle by cycle and mirrors every event into the model."""

    def __init__(self, env, model):
        self.env = env
        self.dut = env.dut
        self.model = model
        self.units = [unit for unit in sorted(env.present) if unit != 0]
        self.cycle = 0
        self.sent = 0
        self.log = []

    async def run(self, schedule):
        dut = self.dut
        for posts in schedule:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.model.step()
            self.drive(posts)
        await RisingEdge(dut.clk)
        self.cycle += 1
        dut.evt_valid.value = 0
        self.model.drain()
        assert self.model.fifo_overruns == 0, "stimulus broke the event rate rule"
        await ClockCycles(dut.clk, SETTLE)
        self.cycle += SETTLE

    def drive(self, posts):
        valid = ids = llids = amounts = 0
        for unit, llid, cnt_id, amount in posts:
            assert not valid >> unit & 1, "two events from one unit in one cycle"
            valid |= 1 << unit
            ids |= cnt_id << (6 * unit)
            llids |= llid << (15 * unit)
            amounts |= amount << (16 * unit)
            if unit != 0:
                self.model.post(unit, llid, cnt_id, amount)
                self.log.append((self.cycle, unit, self.model.row(llid), cnt_id, amount))
                self.sent += 1
        self.dut.evt_valid.value = valid
        self.dut.evt_id.value = ids
        self.dut.evt_llid.value = llids
        self.dut.evt_amount.value = amounts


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
        assert word == expected, (f"row {row} id {cnt_id}: read {unpack(word)}, "
                                  f"model {unpack(expected)}")


async def compare_all(env, model):
    rows = model.llids + 1
    env.log(f"read back all {rows * COUNTER_IDS} counters")
    mismatches = []
    for index in range(rows * COUNTER_IDS):
        row, cnt_id = divmod(index, COUNTER_IDS)
        err, word = await env.counter_word(index)
        expected = pack(*model.get(row, cnt_id))
        if err or word != expected:
            mismatches.append((row, cnt_id, err, word and unpack(word), unpack(expected)))
        if index % 2048 == 2047:
            env.log(f"  {index + 1} counters read, {len(mismatches)} mismatches")
    assert not mismatches, f"{len(mismatches)} mismatches, first (row, id, err, read, model): " \
        f"{mismatches[:8]}"


async def compare_overflow(env, model, count=None):
    """Pop count entries (all when None) from CNT_OVF and check them in order."""
    level = await env.read(CNT_OVF_LEVEL)
    assert level == model.overflow_level(), f"CNT_OVF_LEVEL {level}, model {model.overflow_level()}"
    pops = model.overflow_level() if count is None else count
    for position in range(pops):
        got = await env.read(CNT_OVF)
        expected = model.pop_overflow()
        assert got == expected, (f"CNT_OVF entry {position}: read {Wrap.decode(got)} "
                                 f"({got:#x}), model {Wrap.decode(expected)} ({expected:#x})")
    if count is None:
        assert await env.read(CNT_OVF) == 0, "CNT_OVF not zero with the FIFO empty"
        assert await env.read(CNT_OVF_LEVEL) == 0


async def preload(env, model, row, cnt_id, events, nbytes):
    word = pack(events, nbytes)
    assert await env.counter_load(model.index(row, cnt_id), word) == 0
    model.table_write(model.index(row, cnt_id), word)


async def start(dut, cycles):
    env = HostEnv(dut, cycles=cycles, cfg_idle_wait=True)
    await env.reset()
    model = CounterTable(env.llids, [unit for unit in env.present if unit != 0])
    await env.write(IRQ_STATUS, 0x7FFF)
    return env, model, EventDriver(env, model)


def safe_rounds(driver, rounds, pick, jitter=0):
    """Every unit posts once per round of SAFE_GAP cycles, all units in the same cycle."""
    next_post = {unit: 0 for unit in driver.units}
    for cycle in range(rounds * SAFE_GAP):
        posts = []
        for unit in driver.units:
            if cycle >= next_post[unit]:
                posts.append((unit, *pick(unit)))
                next_post[unit] = cycle + SAFE_GAP + random.randint(0, jitter)
        yield posts


@cocotb.test()
async def test_counters_full_rate(dut):
    """Every unit at the safe rate in the same cycles, then the whole table read back."""
    env, model, driver = await start(dut, cycles=6_000_000)

    env.log("preload counters close to both wraps")
    near_wrap = []
    while len(near_wrap) < OVERFLOW_DEPTH // 2:
        key = (random.choice([random.randrange(env.llids), env.llids - 1, env.llids]),
               random.randrange(COUNTER_IDS))
        if key not in near_wrap:
            near_wrap.append(key)
            await preload(env, model, *key, EVENTS_MOD - random.randint(1, 20),
                          BYTES_MOD - random.randint(1, 2_000_000))
    assert await env.read(CNT_OVF_LEVEL) == 0, "a table write posted an overflow entry"

    def pick(unit):
        if random.random() < 0.01:
            row, cnt_id = random.choice(near_wrap)
            return llid_of_row(model, row), cnt_id, random_amount()
        return random_llid(env.llids), random.randrange(COUNTER_IDS), random_amount()

    rounds = 4000
    env.log(f"{len(driver.units)} units post together every {SAFE_GAP} cycles for {rounds} rounds")
    await driver.run(safe_rounds(driver, rounds // 2, pick))
    env.log(f"{driver.sent} events so far, now with random gaps of {SAFE_GAP} cycles or more")
    await driver.run(safe_rounds(driver, rounds // 2, pick, jitter=3))
    wraps = model.overflow_level()
    env.log(f"{driver.sent} events sent, {wraps} wraps expected")
    assert model.lost_wraps == 0 and wraps > 0

    await compare_overflow(env, model)
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_WRAP & 1, "CNT_WRAP not set"
    assert not status >> IRQ_CNT_OVF_LOST & 1, "CNT_OVF_LOST set with the FIFO never full"
    await compare_all(env, model)


@cocotb.test()
async def test_counters_back_to_back(dut):
    """Back-to-back events on one counter and on counters next to each other in the table."""
    env, model, driver = await start(dut, cycles=2_000_000)
    units = driver.units
    llids = env.llids
    row = random.randrange(1, llids - 3)

    env.log("one unit on one counter every cycle")
    unit = random.choice(units)
    await driver.run([[(unit, row, 9, random_amount())] for _ in range(300)])
    await compare_words(env, model, [(row, 9)], "one unit")

    env.log("two units alternate on one counter")
    pair = random.sample(units, 2)
    await driver.run([[(pair[cycle % 2], row, 10, random_amount())] for cycle in range(300)])
    await compare_words(env, model, [(row, 10)], "two units")

    env.log("every unit on one counter in the same cycle, one event per cycle in total")
    schedule = []
    for _ in range(60):
        schedule.append([(each, row, 11, random_amount()) for each in units])
        schedule += [[] for _ in range(len(units) - 1)]
    await driver.run(schedule)
    await compare_words(env, model, [(row, 11)], "every unit")

    env.log("every unit sends a burst of four on one counter")
    schedule = []
    for _ in range(8):
        for _ in range(4):
            schedule.append([(each, row, 12, random_amount()) for each in units])
        schedule += [[] for _ in range(4 * len(units) + 8)]
    await driver.run(schedule)
    await compare_words(env, model, [(row, 12)], "bursts of four")

    pools = {
        "ids two apart": [(row, 0), (row, 2)],
        "neighbouring ids": [(row, 4), (row, 5)],
        "four ids in a row": [(row, 16 + i) for i in range(4)],
        "same id in neighbouring rows": [(row, 20), (row + 1, 20)],
        "same id two rows apart": [(row, 21), (row + 2, 21)],
        "table indexes 32 and 64 apart": [(row, 22), (row + 1, 22), (row + 2, 22)],
        "last row and global row": [(llids - 1, 31), (llids, 31), (llids - 1, 30), (llids, 30)],
        "first row": [(0, 0), (0, 1), (1, 0)],
    }
    for name, pool in pools.items():
        env.log(f"one event per cycle on {name}, from one unit and then from random units")
        unit = random.choice(units)
        schedule = []
        for cycle in range(200):
            key = random.choice(pool)
            schedule.append([(unit, llid_of_row(model, key[0]), key[1], random_amount())])
        for cycle in range(200):
            key = random.choice(pool)
            schedule.append([(random.choice(units), llid_of_row(model, key[0]), key[1],
                              random_amount())])
        await driver.run(schedule)
        await compare_words(env, model, pool, name)

    env.log("all units on the pools together, one event per cycle in total")
    keys = sorted({key for pool in pools.values() for key in pool})
    schedule = []
    for cycle in range(1500):
        key = random.choice(keys)
        schedule.append([(random.choice(units), llid_of_row(model, key[0]), key[1],
                          random_amount())])
    await driver.run(schedule)
    await compare_words(env, model, keys + [(row, i) for i in range(9, 13)], "all pools")
    assert model.overflow_level() == 0
    assert await env.read(CNT_OVF_LEVEL) == 0
    env.log(f"{driver.sent} events counted once each")


def stream(mode, units, target, neighbour, cycles, model):
    first, second = random.sample(units, 2)
    target_llid = llid_of_row(model, target[0])
    neighbour_llid = llid_of_row(model, neighbour[0])
    for cycle in range(cycles):
        if mode == "same":
            yield [(first, target_llid, target[1], random.randint(1, 65535))]
        elif mode == "mixed":
            if cycle % 2:
                yield [(second, neighbour_llid, neighbour[1], random.randint(1, 65535))]
            else:
                yield [(first, target_llid, target[1], random.randint(1, 65535))]
        else:
            yield [(first, neighbour_llid, neighbour[1], random.randint(1, 65535))]


def find_cut(candidates, word, low, high, what):
    matches = [k for k, candidate in enumerate(candidates) if candidate == word]
    assert matches, f"{what}: read {unpack(word)} matches no order of the access among " \
        f"{len(candidates) - 1} events"
    assert len(matches) == 1
    cut = matches[0]
    assert low <= cut <= high, f"{what}: access taken after event {cut}, outside {low} to {high}"
    return cut


@cocotb.test()
async def test_counters_software_meets_events(dut):
    """Table reads and writes in the middle of event streams on the same and nearby counters."""
    env, model, driver = await start(dut, cycles=3_000_000)
    units = driver.units
    cuts = []
    cases = [(kind, mode) for kind in ("read", "write") for mode in ("same", "mixed", "neighbour")]
    for iteration in range(36):
        kind, mode = cases[iteration % len(cases)]
        target = (random.choice([random.randrange(env.llids), env.llids - 1, env.llids]),
                  random.randrange(COUNTER_IDS))
        index = model.index(*target)
        offset = random.choice([1, 2, 3, COUNTER_IDS, 2 * COUNTER_IDS, -1, -2])
        if not model.valid_index(index + offset):
            offset = -offset
        neighbour = divmod(index + offset, COUNTER_IDS)

        start_word = pack(random.randrange(1 << 20), random.randrange(1 << 36))
        assert await env.counter_load(index, start_word) == 0
        model.table_write(index, start_word)
        start_value = model.get(*target)
        write_word = pack(random.randrange(1 << 20), random.randrange(1 << 36))
        if kind == "write":
            for i in range(4):
                await env.write(TBL_DATA[i], [write_word & 0xFFFFFFFF, write_word >> 32, 0, 0][i])
        await env.write(TBL_INDEX, index)

        lead = random.randint(4, 48)
        first_log = len(driver.log)
        task = cocotb.start_soon(driver.run(stream(mode, units, target, neighbour, lead + 110,
                                                   model)))
        await ClockCycles(dut.clk, lead)
        go_cycle = driver.cycle
        await env.write(TBL_CTRL, GO | (WRITE if kind == "write" else 0))
        assert await env.table_wait() == 0
        done_cycle = driver.cycle
        await task
        assert done_cycle < driver.cycle - SETTLE, "stream ended before the access completed"

        target_events = [entry for entry in driver.log[first_log:] if entry[2:4] == target]
        amounts = [entry[4] for entry in target_events]
        low = sum(1 for entry in target_events if entry[0] < go_cycle - ACCESS_MARGIN)
        high = sum(1 for entry in target_events if entry[0] <= done_cycle)
        what = f"{kind} of row {target[0]} id {target[1]} with {mode} stream"

        if kind == "read":
            seen = await env.read(TBL_DATA[0]) | await env.read(TBL_DATA[1]) << 32
            cut = find_cut(cut_candidates(start_value, amounts), seen, low, high, what)
        else:
            err, final = await env.counter_word(index)
            assert err == 0
            candidates = cut_candidates(start_value, amounts, write=unpack(write_word))
            cut = find_cut(candidates, final, low, high, what)
            model.words[target] = unpack(final)
        cuts.append((kind, mode, cut - low, len(amounts)))
        await compare_words(env, model, [target, neighbour], what)
    env.log("access position after the first event that may follow it, per case: " +
            ", ".join(f"{kind} {mode} {cut}/{total}" for kind, mode, cut, total in cuts))


@cocotb.test()
async def test_counters_wraps_and_overflow_fifo(dut):
    """Wraps of both fields, CNT_OVF order, CNT_OVF_LEVEL and loss with the FIFO full."""
    env, model, driver = await start(dut, cycles=2_000_000)
    units = driver.units
    llids = env.llids
    rows = random.sample(range(llids - 1), 8)

    env.log("one wrap of each kind from units in the same cycle")
    await preload(env, model, rows[0], 3, EVENTS_MOD - 1, 100)
    await preload(env, model, rows[1], 7, 10, BYTES_MOD - 5)
    await preload(env, model, llids, 0, EVENTS_MOD - 1, BYTES_MOD - 1)
    await preload(env, model, llids - 1, 31, EVENTS_MOD - 2, BYTES_MOD - 65536)
    await preload(env, model, llids, 5, EVENTS_MOD - 1, 0)
    await preload(env, model, rows[2], 8, EVENTS_MOD - 2, 0)
    assert await env.read(CNT_OVF_LEVEL) == 0, "a table write posted an overflow entry"
    events = [
        (rows[0], 3, 0),               # events field alone
        (rows[1], 7, 5),               # bytes field to exactly 2^40
        (GLOBAL_LLID, 0, 1),           # both fields in one event
        (llids - 1, 31, 65535),        # both fields one below their wrap
        (llids, 5, 0),                 # global row through the LLID count
        (rows[2], 8, 0),               # events field one below its wrap
    ]
    order = random.sample(units, len(events)) if len(units) >= len(events) else None
    if order is None:
        schedule = [[(units[i % len(units)], *event)] for i, event in enumerate(events)]
    else:
        schedule = [[(unit, *event) for unit, event in zip(order, events)]]
    schedule += [[] for _ in range(SAFE_GAP)]
    schedule.append([(units[0], llids - 1, 31, 1), (units[1], random.randint(llids, 0x7FFE), 5, 0),
                     (units[2 % len(units)], rows[2], 8, 0)])
    await driver.run(schedule)
    env.log(f"{model.overflow_level()} wraps expected")
    assert model.overflow_level() == 6
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_WRAP & 1 and not status >> IRQ_CNT_OVF_LOST & 1
    await compare_overflow(env, model)
    await compare_words(env, model, [(rows[0], 3), (rows[1], 7), (llids, 0), (llids - 1, 31),
                                     (llids, 5), (rows[2], 8)], "wrapped counters")

    env.log("back-to-back wraps on one counter")
    await env.write(IRQ_STATUS, 0x7FFF)
    await preload(env, model, rows[3], 12, EVENTS_MOD - 3, BYTES_MOD - 100000)
    await preload(env, model, rows[4], 13, EVENTS_MOD - 2, 0)
    unit = random.choice(units)
    schedule = [[(unit, rows[3], 12, 65535)] for _ in range(4)]
    schedule += [[(unit, rows[4], 13, 0)] for _ in range(3)]
    schedule += [[(unit, rows[3], 12, 65535)] for _ in range(2)]
    await driver.run(schedule)
    assert model.overflow_level() == 3
    await compare_overflow(env, model)
    await compare_words(env, model, [(rows[3], 12), (rows[4], 13)], "back-to-back wraps")

    env.log("fill the overflow FIFO and lose the wraps that follow")
    await env.write(IRQ_STATUS, 0x7FFF)
    filler = (rows[5], 1)
    keys = []
    while len(keys) < OVERFLOW_DEPTH + 6:
        key = (random.randrange(llids + 1), random.randrange(COUNTER_IDS))
        if key not in keys and key != filler:
            keys.append(key)
            await preload(env, model, *key, EVENTS_MOD - 1, random.randrange(BYTES_MOD))
    pending = list(keys[:OVERFLOW_DEPTH + 4])

    def pick(unit):
        row, cnt_id = pending.pop(0) if pending else filler
        return llid_of_row(model, row), cnt_id, 0

    await driver.run(safe_rounds(driver, (OVERFLOW_DEPTH + 4) // len(units) + 2, pick))
    env.log(f"{model.lost_wraps} wraps lost in the model")
    assert model.lost_wraps == 4 and model.overflow_level() == OVERFLOW_DEPTH
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_OVF_LOST & 1, "CNT_OVF_LOST not set"
    assert status >> IRQ_CNT_WRAP & 1, "CNT_WRAP not set"
    await compare_overflow(env, model, count=3)

    env.log("wraps are taken again once entries are popped")
    await env.write(IRQ_STATUS, 0x7FFF)
    remaining = keys[OVERFLOW_DEPTH + 4:]
    await driver.run([[(units[i], llid_of_row(model, key[0]), key[1], 0)]
                      for i, key in enumerate(remaining)])
    assert model.overflow_level() == OVERFLOW_DEPTH - 1
    status = await env.read(IRQ_STATUS)
    assert status >> IRQ_CNT_WRAP & 1, "CNT_WRAP not set"
    assert not status >> IRQ_CNT_OVF_LOST & 1, "CNT_OVF_LOST set with room in the FIFO"
    await compare_overflow(env, model)
    await compare_words(env, model, keys, "counters that wrapped")


@cocotb.test()
async def test_counters_global_and_last_rows(dut):
    """The last LLID row, the global row and the table bounds."""
    env, model, driver = await start(dut, cycles=2_000_000)
    llids = env.llids
    build = await env.read(HOST_BUILD)
    assert build >> 16 == llids, f"HOST_BUILD gives {build >> 16} LLIDs"

    env.log("events to the last row and to every LLID of the global row")
    global_llids = [llids, llids + 1, 0x7FFE, GLOBAL_LLID, random.randint(llids + 2, 0x7FFD)]

    def pick(unit):
        llid = random.choice([llids - 1] + global_llids)
        return llid, random.randrange(COUNTER_IDS), random_amount()

    await driver.run(safe_rounds(driver, 120, pick))
    keys = [(row, cnt_id) for row in (llids - 1, llids) for cnt_id in range(COUNTER_IDS)]
    await compare_words(env, model, keys, "last and global rows")
    touched = {(row, cnt_id) for _, _, row, cnt_id, _ in driver.log}
    assert touched <= set(keys)

    env.log("unit 0 events are not counted")
    schedule = [[(0, random.choice([0, 1, llids - 1, GLOBAL_LLID]), random.randrange(COUNTER_IDS),
                  random_amount())] for _ in range(64)]
    await driver.run(schedule)
    await compare_words(env, model, [(row, cnt_id) for row in (0, 1)
                                     for cnt_id in range(COUNTER_IDS)], "rows 0 and 1")

    env.log("a counter read loads zero into TBL_DATA2 and TBL_DATA3")
    for i in (2, 3):
        await env.write(TBL_DATA[i], 0xA5A5A5A5)
    await env.counter_word(model.index(llids, 7))
    assert await env.read(TBL_DATA[2]) == 0 and await env.read(TBL_DATA[3]) == 0

    env.log("indexes past the global row fail and change nothing")
    first_bad = (llids + 1) * COUNTER_IDS
    for index in (first_bad, first_bad + 1, first_bad + 31, 0xFFFF):
        err, _ = await env.counter_word(index)
        assert err == 1, f"read of index {index:#x} did not fail"
        assert await env.counter_load(index, pack(0x123456, 0x9876543210)) == 1, \
            f"write of index {index:#x} did not fail"
    assert await env.counter_word(first_bad - 1) == (0, pack(*model.get(llids, 31)))
    await compare_words(env, model, [(row, cnt_id) for row in (0, llids - 1, llids)
                                     for cnt_id in range(COUNTER_IDS)], "rows after failed writes")


@cocotb.test()
async def test_counters_model(dut):
    """Random events close to both wraps, twice, with the overflow FIFO read between."""
    env, model, driver = await start(dut, cycles=2_000_000)
    llid_pool = [0, 1, env.llids - 1, env.llids, GLOBAL_LLID, random.randint(2, env.llids - 2)]
    id_pool = [0, 7, 13, 26, 31]

    env.log("counter table reads zero after initialisation")
    await compare_words(env, model, [(row, cnt_id) for row in (0, env.llids) for cnt_id in (0, 31)],
                        "after initialisation")

    for phase, preload_llids in enumerate([2, 4]):
        env.log(f"phase {phase}: preload counters close to both wraps")
        for llid in llid_pool[:preload_llids]:
            for cnt_id in id_pool[:3]:
                await preload(env, model, model.row(llid), cnt_id,
                              EVENTS_MOD - random.randint(1, 3),
                              BYTES_MOD - random.randint(1, 200000))
        await env.write(IRQ_STATUS, 0x7FFF)
        lost_before = model.lost_wraps

        def pick(unit):
            return random.choice(llid_pool), random.choice(id_pool), random_amount()

        await driver.run(safe_rounds(driver, 50, pick, jitter=6))
        lost = model.lost_wraps - lost_before
        env.log(f"{driver.sent} events sent, {model.overflow_level()} wraps queued, {lost} lost")
        assert model.overflow_level() > 0, "the phase must produce wraps"
        keys = sorted({(model.row(llid), cnt_id) for llid in llid_pool for cnt_id in id_pool})
        await compare_words(env, model, keys, "every counter of the pools")
        status = await env.read(IRQ_STATUS)
        assert status >> IRQ_CNT_WRAP & 1
        assert (status >> IRQ_CNT_OVF_LOST & 1) == (lost > 0)
        await compare_overflow(env, model)
