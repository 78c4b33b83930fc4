"""ONU grant execution: time sync, drift, grant list, execution timing, delay line and laser."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from onu_bench import (CNT_OGATE_GRANT_DROP, LLID_BCAST, TIME_MOD, CounterMonitor, cfg_read,
                       cfg_write, seed_rng, start, val)

INPUTS = ["time_load", "time_load_tq", "time_load_phase", "cfg_valid", "cfg_is_table",
          "cfg_index", "cfg_write", "cfg_wdata", "ts_valid", "ts_timestamp", "ts_arrival",
          "ts_arrival_phase", "grant_valid", "grant_start", "grant_length", "grant_discovery",
          "grant_force_report", "onu_registered", "rs_txd", "rs_txc"]

REG_CTRL, REG_GUARD, REG_LASER_ON, REG_LASER_OFF, REG_SYNC = 0, 1, 2, 3, 4
REG_DELAY, REG_TX_LEAD, REG_IDLE_RUN, REG_STATUS, REG_DRIFT = 5, 6, 7, 8, 9
CLOCK_MOD = TIME_MOD * 5
IDLE_WORD = (0x07070707, 0xF)


def clocks(tq, phase):
    return (tq * 5 + phase) % CLOCK_MOD


def clock_diff(a, b):
    d = (a - b) % CLOCK_MOD
    return d - CLOCK_MOD if d >= CLOCK_MOD // 2 else d


class Trace:
    """Record the unit's outputs every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.rows = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.rows.append({
                "now": clocks(val(dut.now_tq), val(dut.now_phase)),
                "exec": val(dut.exec_valid),
                "length": val(dut.exec_length),
                "laser": val(dut.laser_en),
                "dereg": val(dut.drift_dereg),
                "irq": val(dut.irq_drift),
                "rs": (val(dut.rs_txd), val(dut.rs_txc)),
                "pins": (val(dut.xgmii_txd), val(dut.xgmii_txc)),
                "grant": (val(dut.grant_start), val(dut.grant_length))
                if val(dut.grant_valid) else None,
            })


async def set_time(dut, tq, phase=0):
    await RisingEdge(dut.clk)
    dut.time_load.value = 1
    dut.time_load_tq.value = tq % TIME_MOD
    dut.time_load_phase.value = phase
    await RisingEdge(dut.clk)
    dut.time_load.value = 0


async def now_clocks(dut):
    await ReadOnly()
    value = clocks(val(dut.now_tq), val(dut.now_phase))
    await RisingEdge(dut.clk)
    return value


async def idle_tx(dut):
    dut.rs_txd.value = IDLE_WORD[0]
    dut.rs_txc.value = IDLE_WORD[1]


@cocotb.test()
async def time_sync_and_drift(dut):
    """Every timestamp loads the local time exactly; drift beyond the guard deregisters."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    guard = 8
    await cfg_write(dut, REG_GUARD, guard)
    cases = [(0xFFFFFFF0, 3), (1000, 0), (123456, 4)]
    cases += [(rng.getrandbits(32), rng.randrange(5)) for _ in range(31)]
    drifts = [(8, 0), (9, 0), (-8, 0), (-8, 1), (-9, 0), (0, 4), (3, 2), (-2, 1), (40, 0)]
    drifts += [(rng.randint(-12, 12), rng.randrange(5)) for _ in range(25)]
    for number, ((base, phase), (offset, arr_phase)) in enumerate(zip(cases, drifts)):
        registered = number != 8
        dut.onu_registered.value = 1 if registered else 0
        await set_time(dut, base, phase)
        await ClockCycles(dut.clk, rng.randint(10, 60))
        # Drive the event at every phase against every arrival phase
        event_phase = number % 5
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if val(dut.now_phase) == (event_phase + 4) % 5:
                break
        now = clocks(val(dut.now_tq), val(dut.now_phase))
        await RisingEdge(dut.clk)
        now += 1  # the time in the cycle the event is driven
        back = rng.randint(20, 300)
        arrival_clock = (now - back) // 5 * 5 + arr_phase
        if arrival_clock > now - 5:
            arrival_clock -= 5
        arrival = (arrival_clock // 5) % TIME_MOD
        timestamp = (arrival + offset) % TIME_MOD
        dut.ts_valid.value = 1
        dut.ts_timestamp.value = timestamp
        dut.ts_arrival.value = arrival
        dut.ts_arrival_phase.value = arr_phase
        await ReadOnly()
        event_now = clocks(val(dut.now_tq), val(dut.now_phase))
        assert event_now == now % CLOCK_MOD and val(dut.now_phase) == event_phase
        await RisingEdge(dut.clk)
        dut.ts_valid.value = 0
        dereg = irq = 0
        for _ in range(8):
            await ReadOnly()
            dereg |= val(dut.drift_dereg)
            irq |= val(dut.irq_drift)
            await RisingEdge(dut.clk)
        await ReadOnly()
        later = clocks(val(dut.now_tq), val(dut.now_phase))
        # Model: {timestamp, 0} plus the clocks since the arrival
        expect = (clocks(timestamp, 0) + (event_now - arrival_clock) + 9) % CLOCK_MOD
        assert later == expect, f"case {number}: local time {later}, model {expect}"
        drift_clocks = 5 * offset - arr_phase
        beyond = abs(drift_clocks) > 5 * guard and registered
        assert dereg == int(beyond) and irq == int(beyond), \
            f"case {number}: drift {drift_clocks} clocks, dereg {dereg}, irq {irq}"
        await RisingEdge(dut.clk)
        drift = await cfg_read(dut, REG_DRIFT)
        assert drift == offset % TIME_MOD
        dut._log.info(f"case {number}: time {later} ok, drift {drift_clocks} clocks, dereg {dereg}")
    dog.stop()


async def program(dut, on, off, sync, delay, lead, ctrl=0x1, idle_run=8):
    await cfg_write(dut, REG_LASER_ON, on)
    await cfg_write(dut, REG_LASER_OFF, off)
    await cfg_write(dut, REG_SYNC, sync)
    await cfg_write(dut, REG_DELAY, delay)
    await cfg_write(dut, REG_TX_LEAD, lead)
    await cfg_write(dut, REG_IDLE_RUN, idle_run)
    await cfg_write(dut, REG_CTRL, ctrl)


async def send_grant(dut, start_tq, length, discovery=False):
    dut.grant_valid.value = 1
    dut.grant_start.value = start_tq % TIME_MOD
    dut.grant_length.value = length
    dut.grant_discovery.value = 1 if discovery else 0
    dut.grant_force_report.value = 0
    await RisingEdge(dut.clk)
    dut.grant_valid.value = 0


def edges(rows, key):
    """Clocks of local time at which a signal rose and fell."""
    rises, falls = [], []
    for before, after in zip(rows, rows[1:]):
        if not before[key] and after[key]:
            rises.append(after["now"])
        if before[key] and not after[key]:
            falls.append(after["now"])
    return rises, falls


@cocotb.test()
async def grant_order_and_timing(dut):
    """Grants run in start order: laser at start, release after laser-on and sync, off early."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    counters = CounterMonitor(dut)
    on, off, sync, delay, lead = 10, 6, 20, 50, 12
    await program(dut, on, off, sync, delay, lead, ctrl=0x1)
    base = TIME_MOD - 300  # starts wrap past 2^32
    await set_time(dut, base)
    trace = Trace(dut)
    starts = [base + 100 + i * 200 for i in range(4)]
    lengths = [rng.randint(60, 150) for _ in starts]
    order = list(range(4))
    rng.shuffle(order)
    for index in order:
        await send_grant(dut, starts[index], lengths[index])
        await ClockCycles(dut.clk, rng.randint(0, 3))
    # A fifth grant finds the list full
    await ClockCycles(dut.clk, 10)
    await send_grant(dut, base + 2000, 80)
    assert (await cfg_read(dut, REG_STATUS)) & 0x7 == 4
    await ClockCycles(dut.clk, 5 * 1000)
    # A grant whose start has passed is dropped
    now = await now_clocks(dut)
    await send_grant(dut, now // 5 - 10, 80)
    await ClockCycles(dut.clk, 10)
    rows = trace.rows
    execs = [(row["now"], row["length"]) for row in rows if row["exec"]]
    expect_exec = [((clocks(s, 0) + (on + sync) * 5 - delay - lead) % CLOCK_MOD,
                    max(0, length - on - sync - off)) for s, length in zip(starts, lengths)]
    assert execs == expect_exec, f"releases {execs}, model {expect_exec}"
    rises, falls = edges(rows, "laser")
    assert rises == [clocks(s, 0) for s in starts], f"laser on at {rises}"
    assert falls == [clocks(s + length - off, 0) for s, length in zip(starts, lengths)], \
        f"laser off at {falls}"
    drops = counters.of(CNT_OGATE_GRANT_DROP)
    assert drops == [(CNT_OGATE_GRANT_DROP, LLID_BCAST, 0)] * 2, f"drop events {drops}"
    assert (await cfg_read(dut, REG_STATUS)) & 0x7 == 0
    dut._log.info(f"{len(execs)} grants released on time, 2 dropped")

    # Deregistration empties the list
    now = await now_clocks(dut)
    await send_grant(dut, now // 5 + 400, 100)
    await ClockCycles(dut.clk, 5)
    assert (await cfg_read(dut, REG_STATUS)) & 0x7 == 1
    dut.onu_registered.value = 0
    await ClockCycles(dut.clk, 3)
    assert (await cfg_read(dut, REG_STATUS)) & 0x7 == 0
    dog.stop()


@cocotb.test()
async def delay_line_and_detector(dut):
    """The pins carry rs_tx exactly OGATE_DELAY clocks later; the detector covers the data."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    for delay in [0, 1, 2, 3, 7, 80, 160]:
        idle_run = rng.randint(0, 12)
        await program(dut, 16, 16, 0, delay, 16, ctrl=0x2, idle_run=idle_run)
        assert val(dut.tx_delay_clocks) == delay
        await ClockCycles(dut.clk, 200)
        trace = Trace(dut)
        # Idle, a burst of data, idle again
        quiet = rng.randint(5, 20)
        burst = rng.randint(20, 60)
        for _ in range(quiet):
            await RisingEdge(dut.clk)
        for _ in range(burst):
            dut.rs_txd.value = rng.getrandbits(32)
            dut.rs_txc.value = rng.choice([0, 0, 0, 1])
            await RisingEdge(dut.clk)
        await idle_tx(dut)
        await ClockCycles(dut.clk, delay + idle_run + 20)
        trace.task.cancel()
        rows = trace.rows
        for t in range(delay, len(rows)):
            assert rows[t]["pins"] == rows[t - delay]["rs"], f"delay {delay}: cycle {t} differs"
        first = next(t for t, row in enumerate(rows) if row["rs"] != IDLE_WORD)
        last = max(t for t, row in enumerate(rows) if row["rs"] != IDLE_WORD)
        laser = [t for t, row in enumerate(rows) if row["laser"]]
        final = max(last + 1, last + delay + idle_run)
        assert laser == list(range(first + 1, final + 1)), \
            f"delay {delay}: laser from {laser[:1]} to {laser[-1:]}, data {first}..{last}"
        if delay >= 1:
            for row in rows:
                assert row["laser"] or row["pins"] == IDLE_WORD, "data at the pins without laser"
        dut._log.info(f"delay {delay}, idle run {idle_run}: line and laser match")
    await cfg_write(dut, REG_DELAY, 200)
    assert await cfg_read(dut, REG_DELAY) == 160
    dog.stop()


@cocotb.test()
async def reset_with_grants_pending(dut):
    """A reset drops the grant list, turns the laser off and idles the pins at once."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    await program(dut, 10, 6, 20, 40, 12, ctrl=0x3)
    now = await now_clocks(dut)
    for number in range(3):
        await send_grant(dut, now // 5 + 30 + 100 * number, 80)
    await ClockCycles(dut.clk, 5 * 40)
    dut.rs_txd.value = 0x12345678
    dut.rs_txc.value = 0
    await ClockCycles(dut.clk, 60)
    await ReadOnly()
    assert val(dut.laser_en) == 1
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert val(dut.laser_en) == 0, "laser on in reset"
    assert (val(dut.xgmii_txd), val(dut.xgmii_txc)) == IDLE_WORD, "pins not idle in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    value = await cfg_read(dut, REG_DELAY)
    assert value == 80, "register access in the first cycle after reset"
    await idle_tx(dut)
    dut.core_ready.value = 1
    assert (await cfg_read(dut, REG_STATUS)) & 0x7 == 0, "grants survived the reset"
    trace = Trace(dut)
    await ClockCycles(dut.clk, 5 * 400)
    assert not any(row["exec"] for row in trace.rows), "a grant from before the reset ran"
    del rng
    dog.stop()


@cocotb.test()
async def register_reset_values(dut):
    """Every register reads its documented reset value before any write."""
    # Hold the transmit path idle through reset so that the detector keeps the laser off
    await idle_tx(dut)
    dog = await start(dut, [name for name in INPUTS if not name.startswith("rs_tx")])

    # Reset values of the register table
    documented = [
        (REG_CTRL, "OGATE_CTRL", 0x7, 0x3),
        (REG_GUARD, "OGATE_GUARD", 0xFFFF, 8),
        (REG_LASER_ON, "OGATE_LASER_ON", 0xFFFF, 16),
        (REG_LASER_OFF, "OGATE_LASER_OFF", 0xFFFF, 16),
        (REG_SYNC, "OGATE_SYNC", 0xFFFF, 0),
        (REG_DELAY, "OGATE_DELAY", 0xFF, 80),
        (REG_TX_LEAD, "OGATE_TX_LEAD", 0xFF, 2),
        (REG_IDLE_RUN, "OGATE_IDLE_RUN", 0xFF, 8),
        (REG_STATUS, "OGATE_STATUS", 0x107, 0),
        (REG_DRIFT, "OGATE_DRIFT", 0xFFFFFFFF, 0),
    ]

    # Read each one back
    wrong = []
    for index, name, mask, reset_value in documented:
        value = await cfg_read(dut, index) & mask
        dut._log.info(f"{name} reads {value:#x}, documented reset {reset_value:#x}")
        if value != reset_value:
            wrong.append(f"{name} {value:#x} (reset {reset_value:#x})")
    assert not wrong, "registers off their reset values: " + ", ".join(wrong)
    dog.stop()


# Grant list hazards
# The expected outcome of every grant follows the specification's acceptance rule: each grant
# is decided four clocks after onu_grant presents it, or three clocks after the decision of the
# grant ahead of it in the input FIFO, against the list as it stands at that instant.

HAZARD_REGS = {"on": 1, "off": 1, "sync": 0, "delay": 1, "lead": 2}
LIST_DEPTH = 4
INPUT_FIFO = 4


def grant_times(regs, start, length):
    """Local times in clocks of one grant's events."""
    advance = regs["delay"] + regs["lead"]
    return {
        "start": start,
        "laser_on": clocks(start, 0),
        "release": clocks(start + regs["on"] + regs["sync"], 0) - advance,
        "laser_off": clocks(start + length - regs["off"], 0),
        "length": max(0, length - regs["on"] - regs["sync"] - regs["off"]),
    }


def expect_grants(regs, presented):
    """Accepted grants and the drop count for grants presented as (local time, start, length)."""
    listed, drops, decided = [], 0, []
    last_decision = None
    for time, start, length in presented:
        waiting = sum(1 for (t, d) in decided if t < time and d - 3 >= time)
        if waiting >= INPUT_FIFO:
            drops += 1
            continue
        decision = time + 4 if last_decision is None else max(time + 4, last_decision + 3)
        last_decision = decision
        decided.append((time, decision))
        grant = grant_times(regs, start, length)
        present = [g for g in listed if max(g["laser_off"], g["release"] + 1) > decision]
        released = [g for g in present if g["release"] <= decision]
        accept = (len(present) < LIST_DEPTH and grant["laser_on"] > decision
                  and grant["release"] > decision
                  and all(g["start"] <= start for g in released))
        if accept:
            listed.append(grant)
        else:
            drops += 1
    return listed, drops


async def present_grants(dut, schedule):
    """Drive each (local time, start, length) grant in the cycle that has that local time."""
    pending = sorted(schedule)
    while pending:
        await ReadOnly()
        upcoming = clocks(val(dut.now_tq), val(dut.now_phase)) + 1
        assert pending[0][0] >= upcoming, f"grant time {pending[0][0]} already passed"
        await RisingEdge(dut.clk)
        if pending[0][0] == upcoming:
            _, start, length = pending.pop(0)
            dut.grant_valid.value = 1
            dut.grant_start.value = start % TIME_MOD
            dut.grant_length.value = length
            dut.grant_discovery.value = 0
            dut.grant_force_report.value = 0
        else:
            dut.grant_valid.value = 0
    await RisingEdge(dut.clk)
    dut.grant_valid.value = 0


async def empty_list(dut):
    """Drop the link for a few cycles, which empties the list and the input FIFO."""
    dut.onu_registered.value = 0
    await ClockCycles(dut.clk, 3)
    dut.onu_registered.value = 1
    await ClockCycles(dut.clk, 2)


async def run_hazard(dut, counters, name, regs, plan):
    """Present grants planned from the current local time and compare with the specification.

    plan(now_tq) returns the grants as (local time, start, length). Returns the accepted grants.
    """
    await empty_list(dut)
    drops_before = len(counters.of(CNT_OGATE_GRANT_DROP))
    now = await now_clocks(dut)
    schedule = plan(now // 5)
    trace = Trace(dut)
    await present_grants(dut, schedule)
    latest = max(max(t, clocks(s + length, 0)) for t, s, length in schedule)
    while await now_clocks(dut) < latest + 40:
        pass
    trace.task.cancel()
    rows = trace.rows
    presented = [(row["now"], *row["grant"]) for row in rows if row["grant"]]
    assert [p[0] for p in presented] == [g[0] for g in sorted(schedule)], \
        f"{name}: grants presented at {presented}, planned {sorted(schedule)}"
    accepted, drops = expect_grants(regs, sorted(schedule))

    # Releases, the later of two equal starts one clock after the earlier
    execs = [(row["now"], row["length"]) for row in rows if row["exec"]]
    expect_exec = []
    for release, length in sorted((g["release"], g["length"]) for g in accepted):
        if expect_exec and release <= expect_exec[-1][0]:
            release = expect_exec[-1][0] + 1
        expect_exec.append((release, length))
    assert execs == expect_exec, f"{name}: releases {execs}, specification {expect_exec}"

    # Laser, clock by clock
    for row in rows:
        on = any(g["laser_on"] <= row["now"] < g["laser_off"] for g in accepted)
        assert row["laser"] == int(on), \
            f"{name}: laser {row['laser']} at {row['now']}, specification {int(on)}"

    # Drops
    events = len(counters.of(CNT_OGATE_GRANT_DROP)) - drops_before
    assert events == drops, f"{name}: {events} drop events, specification {drops}"
    dut._log.info(f"{name}: {len(accepted)} accepted, {drops} dropped, releases {execs}")
    return accepted


@cocotb.test()
async def insert_meets_release(dut):
    """A grant inserted in the cycle that releases the grant ahead of it leaves both on time."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    regs = HAZARD_REGS
    await program(dut, regs["on"], regs["off"], regs["sync"], regs["delay"], regs["lead"])
    counters = CounterMonitor(dut)
    accepted_total = 0
    for shift in range(-5, 5):
        for later in (True, False):
            def plan(base, shift=shift, later=later):
                first = base + 20
                release = grant_times(regs, first, 6)["release"]
                # Decide the second grant around the first one's release
                second = first + 10 if later else first - 4
                return [(clocks(base + 2, 0), first, 6), (release - 4 + shift, second, 3)]
            name = f"shift {shift:+d}, {'behind' if later else 'ahead'}"
            accepted = await run_hazard(dut, counters, name, regs, plan)
            accepted_total += len(accepted)
    assert accepted_total > 20, "too few grants accepted to exercise the release"
    dog.stop()


@cocotb.test()
async def insert_ahead_of_due_head(dut):
    """A grant that sorts ahead of the head, decided up to and past the head's release."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    regs = HAZARD_REGS
    await program(dut, regs["on"], regs["off"], regs["sync"], regs["delay"], regs["lead"])
    counters = CounterMonitor(dut)
    outcomes = set()
    for shift in range(-22, 3):
        def plan(base, shift=shift):
            head = base + 30
            release = grant_times(regs, head, 6)["release"]
            return [(clocks(base + 2, 0), head, 6), (release - 4 + shift, head - 3, 3)]
        accepted = await run_hazard(dut, counters, f"shift {shift:+d}", regs, plan)
        outcomes.add(len(accepted))
    assert outcomes == {1, 2}, f"the sweep should both insert at the head and drop, saw {outcomes}"
    dog.stop()


@cocotb.test()
async def retire_meets_insert(dut):
    """A grant decided around the head's laser-off, placed behind or between listed grants."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    regs = HAZARD_REGS
    await program(dut, regs["on"], regs["off"], regs["sync"], regs["delay"], regs["lead"])
    counters = CounterMonitor(dut)
    for listed, place in ((LIST_DEPTH, "behind"), (LIST_DEPTH, "between"), (2, "between")):
        outcomes = set()
        for shift in range(-4, 4):
            def plan(base, shift=shift, listed=listed, place=place):
                starts = [base + 30 + 6 * i for i in range(listed)]
                grants = [(clocks(base + 2 + i, 0), s, 3) for i, s in enumerate(starts)]
                laser_off = grant_times(regs, starts[0], 3)["laser_off"]
                start = starts[-1] + 6 if place == "behind" else starts[0] + 3
                return grants + [(laser_off - 4 + shift, start, 3)]
            name = f"{listed} listed, {place}, shift {shift:+d}"
            accepted = await run_hazard(dut, counters, name, regs, plan)
            outcomes.add(len(accepted))
        expect = {listed, listed + 1} if listed == LIST_DEPTH else {listed + 1}
        assert outcomes == expect, f"{listed} listed: accepted counts {outcomes}, expected {expect}"
    dog.stop()


@cocotb.test()
async def equal_starts(dut):
    """Two grants with one start are both listed and released on consecutive clocks."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    regs = HAZARD_REGS
    await program(dut, regs["on"], regs["off"], regs["sync"], regs["delay"], regs["lead"])
    counters = CounterMonitor(dut)
    for gap in (1, 5):
        def plan(base, gap=gap):
            return [(clocks(base + 2, 0), base + 30, 4), (clocks(base + 2, 0) + gap, base + 30, 6)]
        accepted = await run_hazard(dut, counters, f"gap {gap}", regs, plan)
        assert len(accepted) == 2, f"gap {gap}: {len(accepted)} listed"
    dog.stop()


@cocotb.test()
async def full_list(dut):
    """Grants presented back to back fill the list; the next one is dropped until one retires."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    regs = HAZARD_REGS
    await program(dut, regs["on"], regs["off"], regs["sync"], regs["delay"], regs["lead"])
    counters = CounterMonitor(dut)

    def plan(base):
        burst = [(clocks(base + 2, 0) + i, base + 40 + 5 * i, 3) for i in range(LIST_DEPTH + 2)]
        first_off = grant_times(regs, base + 40, 3)["laser_off"]
        return burst + [(first_off + 2, base + 80, 3)]

    accepted = await run_hazard(dut, counters, "back to back", regs, plan)
    assert len(accepted) == LIST_DEPTH + 1, f"accepted {len(accepted)}"

    # The status register counts the listed grants
    await empty_list(dut)
    now = await now_clocks(dut)
    for i in range(LIST_DEPTH + 1):
        await send_grant(dut, now // 5 + 100 + 5 * i, 3)
    await ClockCycles(dut.clk, 30)
    assert (await cfg_read(dut, REG_STATUS)) & 0x7 == LIST_DEPTH
    dog.stop()
