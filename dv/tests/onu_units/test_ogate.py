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
                "discovery": val(dut.exec_discovery),
                "force": val(dut.exec_force_report),
                "laser": val(dut.laser_en),
                "dereg": val(dut.drift_dereg),
                "irq": val(dut.irq_drift),
                "rs": (val(dut.rs_txd), val(dut.rs_txc)),
                "pins": (val(dut.xgmii_txd), val(dut.xgmii_txc)),
                "grant": (val(dut.grant_start), val(dut.grant_length))
                if val(dut.grant_valid) else None,
                "rst": val(dut.rst_n),
                "delay": val(dut.tx_delay_clocks),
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


@cocotb.test()
async def input_fifo_full(dut):
    """A grant that finds the input FIFO full is dropped, up to the clock after a slot frees."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    regs = HAZARD_REGS
    await program(dut, regs["on"], regs["off"], regs["sync"], regs["delay"], regs["lead"])
    counters = CounterMonitor(dut)
    await set_time(dut, 50_000)

    # Fill the FIFO with grants whose start has passed, so none of them takes a list entry
    def late_burst(base, count):
        first = clocks(base + 2, 0)
        return first, [(first + i, base - 100 + i, 5) for i in range(count)]

    # Present six late grants back to back, then three that would be listed, one a clock
    def plan_edge(base):
        first, burst = late_burst(base, 6)
        return burst + [(first + 6, base + 60, 5), (first + 7, base + 70, 5),
                        (first + 8, base + 80, 5)]

    _, reasons, _ = list_model([(t, s, n, regs) for t, s, n in plan_edge(100)])
    assert sorted(reasons) == ["input FIFO full"] * 2 + ["own time reached"] * 6, \
        f"plan does not reach the full FIFO: {reasons}"
    accepted = await run_hazard(dut, counters, "slot frees", regs, plan_edge)
    assert len(accepted) == 1, f"{len(accepted)} listed, expected the last one only"

    # Present random bursts of late and future grants
    rng = seed_rng(dut)
    fifo_drops = listed = 0
    for trial in range(12):
        gaps = [rng.choice([1, 1, 1, 2, 3]) for _ in range(rng.randint(6, 10))]
        kinds = [rng.random() < 0.7 for _ in gaps]

        def plan_random(base, gaps=gaps, kinds=kinds):
            time, grants, future = clocks(base + 2, 0), [], 0
            for late, gap in zip(kinds, gaps):
                if late:
                    grants.append((time, base - 100, 5))
                else:
                    grants.append((time, base + 80 + 12 * future, 5))
                    future += 1
                time += gap
            return grants

        _, reasons, _ = list_model([(t, s, n, regs) for t, s, n in plan_random(100)])
        accepted = await run_hazard(dut, counters, f"trial {trial}", regs, plan_random)
        fifo_drops += reasons.count("input FIFO full")
        listed += len(accepted)
    assert fifo_drops >= 4 and listed >= 4, \
        f"random trials gave {fifo_drops} FIFO drops and {listed} listed grants"
    dut._log.info(f"random trials: {fifo_drops} grants dropped at the FIFO, {listed} listed")
    dog.stop()


def fifo_decisions(times):
    """Decision clock of each grant presented at the given clocks, None for a full FIFO."""
    decided, out = [], []
    last = None
    for time in times:
        waiting = sum(1 for (t, d) in decided if t < time and d - 3 >= time)
        if waiting >= INPUT_FIFO:
            out.append(None)
            continue
        last = time + 4 if last is None else max(time + 4, last + 3)
        decided.append((time, last))
        out.append(last)
    return out


async def drive_at(dut, clock, name, value):
    """Drive an input from the cycle that has the given local time in clocks."""
    while True:
        await ReadOnly()
        upcoming = clocks(val(dut.now_tq), val(dut.now_phase)) + 1
        assert clock >= upcoming, f"{name} change at {clock} already passed"
        await RisingEdge(dut.clk)
        if clock == upcoming:
            getattr(dut, name).value = value
            return


@cocotb.test()
async def flush_on_link_loss(dut):
    """Losing the link empties the FIFO, the grant being decided and the list, uncounted."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    regs = HAZARD_REGS
    await program(dut, regs["on"], regs["off"], regs["sync"], regs["delay"], regs["lead"])
    counters = CounterMonitor(dut)
    await set_time(dut, 50_000)

    # Drop the link at each clock of a burst of seven grants, with one more in that clock
    for shift in range(12):
        await empty_list(dut)
        drops_before = len(counters.of(CNT_OGATE_GRANT_DROP))
        now = await now_clocks(dut)
        base = now // 5
        first = clocks(base + 2, 0)
        burst = [(first + i, base + 60 + 10 * i, 5) for i in range(7)]
        flush_at = first + 7 + shift
        trace = Trace(dut)
        lower = cocotb.start_soon(drive_at(dut, flush_at, "onu_registered", 0))
        await present_grants(dut, burst + [(flush_at, base + 200, 5)])
        await lower
        await ClockCycles(dut.clk, 20)
        status = await cfg_read(dut, REG_STATUS)
        while await now_clocks(dut) < clocks(base + 300, 0):
            pass
        trace.task.cancel()

        # Count the drops decided before the flush, by the FIFO and decision rules
        decisions = fifo_decisions([t for t, _, _ in burst])
        fifo_full = sum(1 for d in decisions if d is None)
        decided = [(t, s, n, regs) for (t, s, n), d in zip(burst, decisions)
                   if d is not None and d <= flush_at]
        _, reasons, _ = list_model(decided)
        expect = fifo_full + len(reasons)
        events = len(counters.of(CNT_OGATE_GRANT_DROP)) - drops_before
        assert events == expect, f"flush at +{flush_at - first}: {events} drops, rules {expect}"
        assert status & 0x7 == 0, f"flush at +{flush_at - first}: OGATE_STATUS {status:#x}"
        assert not any(row["exec"] or row["laser"] for row in trace.rows), \
            f"flush at +{flush_at - first}: a grant ran after the link was lost"
        dut._log.info(f"flush {flush_at - first} clocks after the first grant: {len(decided)} "
                      f"decided, {events} drops counted, list empty")
        dut.onu_registered.value = 1

    # Take and run a grant normally after the last flush
    accepted = await run_hazard(dut, counters, "after the flushes", regs,
                                lambda base: [(clocks(base + 2, 0), base + 40, 5)])
    assert len(accepted) == 1, "grant after the flushes not listed"
    dog.stop()


async def drive_words(dut, rng):
    """Put a new random data word on rs_tx every clock."""
    while True:
        dut.rs_txd.value = rng.getrandbits(32)
        dut.rs_txc.value = 0
        await RisingEdge(dut.clk)


def check_line(rows, first, last, delay, since, what):
    """Pins from row first to row last carry idle before since + delay, then rs_tx delay rows back."""
    for t in range(first, last):
        if t < since + delay:
            expect = IDLE_WORD
        else:
            expect = rows[t - delay]["rs"]
        assert rows[t]["pins"] == expect, \
            f"{what}: clock {t - since} after it carries {rows[t]['pins']}, expected {expect}"


@cocotb.test()
async def delay_line_restart(dut):
    """The pins carry idle for OGATE_DELAY clocks after a reset and after OGATE_DELAY changes."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    dut.onu_registered.value = 0
    driver = cocotb.start_soon(drive_words(dut, rng))
    trace = Trace(dut)

    # Reset with data in the line and on rs_tx
    await ClockCycles(dut.clk, 300)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 200)
    rows = trace.rows
    since = next(t for t in range(1, len(rows)) if rows[t]["rst"] and not rows[t - 1]["rst"])
    held = [t for t in range(len(rows)) if not rows[t]["rst"]]
    assert all(rows[t]["pins"] == IDLE_WORD for t in held), "pins not idle in reset"
    assert rows[since]["delay"] == 80, f"OGATE_DELAY {rows[since]['delay']} after reset"
    check_line(rows, since, len(rows), 80, since, "reset")
    dut._log.info("after reset: idle for 80 clocks, then the word of the first clock")

    # Change the length under traffic, including a write of the same value and one above 160
    current = 80
    for value in [0, 3, 1, 2, 160, 7, 7, 250, 5, 80]:
        trace = Trace(dut)
        await ClockCycles(dut.clk, current + 20)
        await cfg_write(dut, REG_DELAY, value)
        target = min(value, 160)
        await ClockCycles(dut.clk, target + 40)
        rows = trace.rows
        if target == current:
            check_line(rows, current, len(rows), current, -current, f"rewrite of {value}")
            dut._log.info(f"rewrite of {value}: no gap at the pins")
            continue
        since = next(t for t, row in enumerate(rows) if row["delay"] == target)
        assert since > current, f"change to {value} seen at row {since}"
        check_line(rows, current, since, current, -current, f"before the change to {value}")
        check_line(rows, since, len(rows), target, since, f"change to {value}")
        dut._log.info(f"change from {current} to {value}: idle for {target} clocks, then the "
                      f"word of the first clock")
        current = target
    driver.cancel()
    trace.task.cancel()
    dog.stop()


# Register writes with grants listed
# A write applies to grants that arrive from the eighth cycle after the request, and a listed
# grant keeps the values it was listed with. Grants are released in list order, at most one a
# clock, so a grant whose own release time has passed behind an unreleased one leaves one clock
# after it, as the later of two equal starts does.

WRITE_REACH = 8
REG_INDEX = {"on": REG_LASER_ON, "off": REG_LASER_OFF, "sync": REG_SYNC, "delay": REG_DELAY,
             "lead": REG_TX_LEAD}


def list_model(presented):
    """Outcome of grants presented as (local time, start, length, regs), clock by clock.

    Returns the listed grants with their release clocks, the drop reasons in order and the
    releases as (clock, length).
    """
    listed, reasons, decisions = [], [], []
    last_decision = None
    for seq, (time, start, length, regs) in enumerate(presented):
        waiting = sum(1 for (t, d) in decisions if t < time and d - 3 >= time)
        if waiting >= INPUT_FIFO:
            reasons.append("input FIFO full")
            continue
        decision = time + 4 if last_decision is None else max(time + 4, last_decision + 3)
        last_decision = decision
        decisions.append((time, decision))
        grant = grant_times(regs, start, length)
        grant.update(seq=seq, decision=decision, released=None)
        listed.append(grant)

    # Step through the clocks, releases first, then the decisions of that clock
    accepted = []
    pending = sorted(listed, key=lambda g: g["decision"])
    horizon = max([g["decision"] for g in listed] + [0]) + 1
    clock = min([g["decision"] for g in listed], default=0)
    while pending or clock <= horizon or any(g["released"] is None for g in accepted):
        order = sorted(accepted, key=lambda g: (g["start"], g["seq"]))
        head = next((g for g in order if g["released"] is None), None)
        if head is not None:
            ahead = [g["released"] for g in order[:order.index(head)]]
            if head["release"] <= clock and all(r < clock for r in ahead):
                head["released"] = clock
        while pending and pending[0]["decision"] == clock:
            grant = pending.pop(0)
            present = [g for g in accepted if g["released"] is None
                       or max(g["laser_off"], g["released"] + 1) > clock]
            released = [g for g in present if g["released"] is not None]
            if len(present) >= LIST_DEPTH:
                reasons.append("list full")
            elif grant["laser_on"] <= clock or grant["release"] <= clock:
                reasons.append("own time reached")
            elif any(g["start"] > grant["start"] for g in released):
                reasons.append("released grant starts after it")
            else:
                accepted.append(grant)
        clock += 1
        assert clock < horizon + 100_000, "model did not settle"
    execs = sorted((g["released"], g["length"]) for g in accepted)
    return accepted, reasons, execs


async def drive_plan(dut, schedule):
    """Drive grants (local time, 'grant', start, length) and register writes (local time,
    'write', index, value) in the cycles that have those local times. Returns the write acks.
    """
    pending = sorted(schedule, key=lambda item: item[0])
    acks = []
    write_open = None
    while pending or write_open is not None:
        await ReadOnly()
        upcoming = clocks(val(dut.now_tq), val(dut.now_phase)) + 1
        if write_open is not None and val(dut.cfg_ack):
            acks.append((write_open, upcoming - 1 - write_open, val(dut.cfg_err)))
            write_open = "done"
        assert not pending or pending[0][0] >= upcoming, \
            f"event at {pending[0][0]} already passed"
        await RisingEdge(dut.clk)
        if write_open == "done":
            dut.cfg_valid.value = 0
            write_open = None
        dut.grant_valid.value = 0
        while pending and pending[0][0] == upcoming:
            time, kind, first, second = pending.pop(0)
            if kind == "grant":
                dut.grant_valid.value = 1
                dut.grant_start.value = first % TIME_MOD
                dut.grant_length.value = second
                dut.grant_discovery.value = 0
                dut.grant_force_report.value = 0
            else:
                assert write_open is None, "two register writes overlap"
                dut.cfg_is_table.value = 0
                dut.cfg_index.value = first
                dut.cfg_write.value = 1
                dut.cfg_wdata.value = second
                dut.cfg_valid.value = 1
                write_open = time
    await RisingEdge(dut.clk)
    dut.grant_valid.value = 0
    return acks


async def run_change(dut, counters, name, old, change, plan):
    """Program old, then run plan(base) -> (write time, grants as (time, start, length, when)).

    when is "old" for a grant presented before the write, "new" for one presented from the
    eighth cycle after it and "either" in between, where the specification fixes no value.
    Every outcome is compared with list_model. Returns the model's listed grants and reasons.
    """
    field, value = change
    new = dict(old, **{field: value})
    await program(dut, old["on"], old["off"], old["sync"], old["delay"], old["lead"])
    await empty_list(dut)
    drops_before = len(counters.of(CNT_OGATE_GRANT_DROP))
    now = await now_clocks(dut)
    write_time, grants = plan(now // 5)
    for time, _, _, when in grants:
        if when == "old":
            assert time < write_time, f"{name}: old grant presented after the write"
        if when == "new":
            assert time >= write_time + WRITE_REACH, f"{name}: new grant presented too early"
    schedule = [(t, "grant", s, length) for t, s, length, _ in grants]
    schedule.append((write_time, "write", REG_INDEX[field], value))
    trace = Trace(dut)
    acks = await drive_plan(dut, schedule)
    latest = max(max(t, clocks(s + length, 0)) for t, s, length, _ in grants)
    while await now_clocks(dut) < latest + 60:
        pass
    trace.task.cancel()
    rows = trace.rows
    assert acks == [(write_time, 1, 0)], f"{name}: write answered as {acks}"

    # Outcomes that the rules allow, one per choice of values for undecided grants
    choices = [[]]
    for _, _, _, when in sorted(grants):
        options = {"old": [old], "new": [new], "either": [old, new]}[when]
        choices = [c + [r] for c in choices for r in options]
    outcomes = []
    for regs in choices:
        presented = [(t, s, length, r) for (t, s, length, _), r in zip(sorted(grants), regs)]
        label = ", ".join("old" if r is old else "new" for r in regs)
        outcomes.append((*list_model(presented), label))

    execs = [(row["now"], row["length"]) for row in rows if row["exec"]]
    laser = [(row["now"], row["laser"]) for row in rows]
    events = len(counters.of(CNT_OGATE_GRANT_DROP)) - drops_before
    status = (await cfg_read(dut, REG_STATUS)) & 0x7
    mismatches = []
    for accepted, reasons, expect_exec, label in outcomes:
        expect_laser = [(now, int(any(g["laser_on"] <= now < g["laser_off"] for g in accepted)))
                        for now, _ in laser]
        wrong = []
        if execs != expect_exec:
            wrong.append(f"releases {execs}, specification {expect_exec}")
        bad = [(now, on) for (now, on), (_, want) in zip(laser, expect_laser) if on != want]
        if bad:
            wrong.append(f"laser differs from the specification at {len(bad)} clocks, first "
                         f"{bad[0][1]} at {bad[0][0]}")
        if events != len(reasons):
            wrong.append(f"{events} drop events, specification {len(reasons)} ({reasons})")
        if not wrong:
            break
        mismatches.append("; ".join(wrong))
    else:
        raise AssertionError(f"{name}: " + " | or | ".join(mismatches))

    # Every grant either released once or counted
    assert len(execs) + events == len(grants), \
        f"{name}: {len(execs)} released and {events} dropped of {len(grants)} grants"
    assert status == 0, f"{name}: {status} grants still listed after the last laser-off"
    dut._log.info(f"{name}: write at {write_time}, releases {execs}, {events} dropped "
                  f"({', '.join(reasons) or 'none'}), grants took the {label} values")
    return accepted, reasons


CHANGE_BASE = {"on": 1, "off": 1, "sync": 0, "delay": 40, "lead": 2}
CHANGES = [
    ("delay", CHANGE_BASE, 1),
    ("on", CHANGE_BASE, 6),
    ("sync", CHANGE_BASE, 5),
    ("lead", dict(CHANGE_BASE, delay=2, lead=40), 1),
    ("off", CHANGE_BASE, 2),
]


@cocotb.test()
async def change_reorders_list(dut):
    """A write with grants listed lets a later grant sort before a released one, or ahead of
    an earlier grant whose release then comes late."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    counters = CounterMonitor(dut)
    seen = set()
    late = 0
    for field, old, value in CHANGES:
        for shift in range(-4, 5):
            def plan(base, old=old, shift=shift):
                # Two grants listed with the old values, none released at the write
                first, second = base + 40, base + 75
                release = grant_times(old, first, 30)["release"]
                grants = [(clocks(base + 2, 0), first, 30, "old"),
                          (clocks(base + 3, 0), second, 10, "old")]
                # A new grant just before the first, decided around its release
                grants.append((release - 4 + shift, first - 2, 2, "new"))
                # A new grant just before the second whose release may come after it
                grants.append((release - 4 + shift + 10, second - 3, 3, "new"))
                return clocks(base + 8, 0), grants
            name = f"{field} {old[field]} to {value}, shift {shift:+d}"
            accepted, reasons = await run_change(dut, counters, name, old, (field, value), plan)
            seen.update(reasons)
            late += sum(1 for g in accepted if g["released"] > g["release"])
    assert "released grant starts after it" in seen, \
        f"no grant was dropped for sorting before a released one ({seen})"
    assert late > 0, "no grant was released late"
    dut._log.info(f"drop reasons seen: {sorted(seen)}, {late} late releases")
    dog.stop()


@cocotb.test()
async def write_meets_release_and_arrival(dut):
    """A write in the cycle of a release or a laser-off leaves the listed grant as it was; a
    grant from the eighth cycle after the write takes the new value."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    counters = CounterMonitor(dut)
    for field, old, value in CHANGES:
        # Write around the release and around the laser-off of a listed grant
        for event in ("release", "laser_off"):
            for shift in (-1, 0, 1):
                def plan(base, old=old, event=event, shift=shift):
                    first = base + 40
                    write = grant_times(old, first, 30)[event] + shift
                    grants = [(clocks(base + 2, 0), first, 30, "old"),
                              (write + WRITE_REACH, first + 40, 10, "new")]
                    return write, grants
                name = f"{field} {old[field]} to {value}, write at {event} {shift:+d}"
                await run_change(dut, counters, name, old, (field, value), plan)

        # A grant that arrives with the write may take either value, one from the eighth
        # cycle after it takes the new one
        def plan(base, old=old):
            write = clocks(base + 10, 2)
            grants = [(clocks(base + 2, 0), base + 40, 12, "old"),
                      (write, base + 60, 10, "either"),
                      (write + WRITE_REACH, base + 75, 10, "new")]
            return write, grants
        await run_change(dut, counters, f"{field} {old[field]} to {value}, grant with the write",
                         old, (field, value), plan)
    dog.stop()


@cocotb.test()
async def exec_kind_flag_and_length(dut):
    """grant_exec carries the grant's kind and force-report flag, and a length of zero once the
    guards reach the grant length."""
    rng = seed_rng(dut)
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    on, off, sync, delay, lead = 10, 6, 20, 50, 12
    await program(dut, on, off, sync, delay, lead)
    guards = on + sync + off
    lengths = [guards - 6, guards - 1, guards, guards + 1, rng.randint(guards + 2, 400)]
    lengths += [rng.choice([1, guards, rng.randint(guards + 1, 200)]) for _ in range(7)]
    flags = [(rng.getrandbits(1), rng.getrandbits(1)) for _ in lengths]
    flags[:4] = [(0, 0), (0, 1), (1, 0), (1, 1)]
    now = await now_clocks(dut)
    base = now // 5 + 200
    trace = Trace(dut)
    start_tq = base
    starts = []
    for number, (length, (discovery, force)) in enumerate(zip(lengths, flags)):
        # Keep three grants listed at most, so that none finds the list full
        if number >= 3:
            while await now_clocks(dut) < clocks(starts[number - 3] + lengths[number - 3], 0) + 5:
                pass
        dut.grant_valid.value = 1
        dut.grant_start.value = start_tq % TIME_MOD
        dut.grant_length.value = length
        dut.grant_discovery.value = discovery
        dut.grant_force_report.value = force
        await RisingEdge(dut.clk)
        dut.grant_valid.value = 0
        await ClockCycles(dut.clk, 4)
        starts.append(start_tq)
        start_tq += length + 40
    while await now_clocks(dut) < clocks(start_tq, 0) + 20:
        pass
    trace.task.cancel()
    execs = [(row["now"], row["length"], row["discovery"], row["force"])
             for row in trace.rows if row["exec"]]
    expect = [(clocks(s + on + sync, 0) - delay - lead, max(0, length - guards), discovery, force)
              for s, length, (discovery, force) in zip(starts, lengths, flags)]
    assert execs == expect, f"releases {execs}, specification {expect}"
    dut._log.info(f"{len(execs)} releases carry their length, kind and flag: {execs}")
    dog.stop()


@cocotb.test()
async def laser_force_and_status(dut):
    """LASER_FORCE holds the laser on with nothing listed, and OGATE_STATUS bit 8 follows laser_en."""
    dog = await start(dut, INPUTS)
    await idle_tx(dut)
    dut.onu_registered.value = 1
    on, off, sync, delay, lead = 4, 4, 8, 10, 2

    # Force the laser on with the detector off and no grant listed
    for ctrl, want in ((0x4, 1), (0x0, 0), (0x5, 1), (0x1, 0)):
        await program(dut, on, off, sync, delay, lead, ctrl=ctrl)
        await ClockCycles(dut.clk, 10)
        trace = Trace(dut)
        await ClockCycles(dut.clk, 100)
        trace.task.cancel()
        levels = {row["laser"] for row in trace.rows}
        assert levels == {want}, f"OGATE_CTRL {ctrl:#x}: laser {levels}, expected {want}"
        status = await cfg_read(dut, REG_STATUS)
        assert (status >> 8) & 1 == want, f"OGATE_CTRL {ctrl:#x}: OGATE_STATUS {status:#x}"
        dut._log.info(f"OGATE_CTRL {ctrl:#x}: laser held at {want}, status {status:#x}")

    # Read the laser bit inside and outside one grant's laser window
    now = await now_clocks(dut)
    start_tq = now // 5 + 40
    await send_grant(dut, start_tq, 60)
    inside = outside = 0
    while await now_clocks(dut) < clocks(start_tq + 70, 0):
        status = await cfg_read(dut, REG_STATUS)
        await ReadOnly()
        laser = val(dut.laser_en)
        here = clocks(val(dut.now_tq), val(dut.now_phase))
        await RisingEdge(dut.clk)
        # Skip reads within two clocks of a laser edge, where the sample point is not fixed
        window = (clocks(start_tq, 0), clocks(start_tq + 60 - off, 0))
        if any(abs(here - edge) <= 2 for edge in window):
            continue
        assert (status >> 8) & 1 == laser, f"OGATE_STATUS {status:#x} with laser_en {laser}"
        inside += laser
        outside += 1 - laser
    assert inside and outside, f"reads inside {inside} and outside {outside} the window"
    dut._log.info(f"laser bit read {inside} times inside and {outside} times outside the window")
    dog.stop()
