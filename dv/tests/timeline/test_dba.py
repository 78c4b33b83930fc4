"""Unit tests of the allocator (gep_dba) at 512 LLIDs."""

import random
from collections import namedtuple

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from timeline_bench import (UNIT_DBA, cfg_access, load_time, now_tq, reg_read, reg_write,
                            reset_again, start, val)
from model.dba import (FRAC, Allocator, Allowance, DbaRegisters, charge, elapsed_since,
                       refill)
from model.mpcp import BCAST_LLID, TIME_MOD, tq_diff
from model.rates import RATE_1G, RATE_10G
from model.timeline import KIND_DISCOVERY, KIND_NORMAL

IDLE_INPUTS = ["report_valid", "report_llid", "report_gen", "report_sets", "report_totals",
               "reg_valid", "reg_llid", "reg_gen", "reg_registered", "reg_rate", "wclose_valid",
               "wclose_llid", "wclose_gen", "grant_ready", "timeline_end", "timeline_on"]

REG_CTRL, REG_DISC_PERIOD, REG_DISC_LEN, REG_REPORT, REG_MAX_FRAME = range(5)
REG_AHEAD_LIMIT, REG_CYCLE, REG_EXCESS, REG_STATUS = range(5, 9)
REG_DISC_RATES, REG_DISC_LEN_1G, REG_REPORT_1G, REG_MAX_FRAME_1G = range(9, 13)
TBL_ALLOWANCE, TBL_SERVICE, TBL_REPORT = range(3)
SVC_RATE_BIT = 112
MESSAGE_SPACING = 8

# A grant as taken by the timeline, with the local time and clock cycle of the handshake and
# the local time of the cycle in which the unit decided to offer it
Seen = namedtuple("Seen", "llid gen length kind now rate cycle offered")


class Bench:
    """Message drivers and a grant and retirement recorder."""

    def __init__(self, dut):
        self.dut = dut
        self.grants = []
        self.disc = []
        self.retired = []
        self.order = []
        self.cycle = 0
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        held = False
        offered = now = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            valid, ready = val(dut.grant_valid), val(dut.grant_ready)
            before, now = now, val(dut.now_tq)
            if valid and not held:
                offered = before
            held = valid and not ready
            if valid and ready:
                grant = Seen(val(dut.grant_llid), val(dut.grant_gen), val(dut.grant_length),
                             val(dut.grant_kind), now, val(dut.grant_rate), self.cycle, offered)
                (self.disc if grant.kind == KIND_DISCOVERY else self.grants).append(grant)
                self.order.append(grant)
            if val(dut.retired_valid):
                self.retired.append(val(dut.retired_llid))

    async def pulse(self, fields, spacing=MESSAGE_SPACING):
        dut = self.dut
        await RisingEdge(dut.clk)
        for name, value in fields.items():
            getattr(dut, name).value = value
        valid = next(name for name in fields if name.endswith("_valid"))
        await RisingEdge(dut.clk)
        getattr(dut, valid).value = 0
        for _ in range(spacing - 1):
            await RisingEdge(dut.clk)

    async def register(self, llid, gen, registered=1, rate=RATE_10G):
        await self.pulse({"reg_valid": 1, "reg_llid": llid, "reg_gen": gen,
                          "reg_registered": registered, "reg_rate": rate})

    async def report(self, llid, gen, totals):
        packed = sum(t << (16 * i) for i, t in enumerate(totals))
        await self.pulse({"report_valid": 1, "report_llid": llid, "report_gen": gen,
                          "report_sets": len(totals), "report_totals": packed}, spacing=1)

    async def wclose(self, llid, gen):
        await self.pulse({"wclose_valid": 1, "wclose_llid": llid, "wclose_gen": gen})

    async def wait_grants(self, count, limit=200_000):
        for _ in range(limit):
            if len(self.grants) >= count:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"only {len(self.grants)} of {count} grants arrived")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)


async def setup(dut, ctrl=1, **regs):
    dog = await start(dut, IDLE_INPUTS)
    bench = Bench(dut)
    await reg_write(dut, UNIT_DBA, REG_CTRL, ctrl)
    names = {"disc_period": REG_DISC_PERIOD, "disc_len": REG_DISC_LEN, "report": REG_REPORT,
             "max_frame": REG_MAX_FRAME, "ahead_limit": REG_AHEAD_LIMIT, "cycle": REG_CYCLE,
             "excess": REG_EXCESS, "disc_rates": REG_DISC_RATES, "disc_len_1g": REG_DISC_LEN_1G,
             "report_1g": REG_REPORT_1G, "max_frame_1g": REG_MAX_FRAME_1G}
    for name, value in regs.items():
        await reg_write(dut, UNIT_DBA, names[name], value)
    dut.grant_ready.value = 1
    return dog, bench, Allocator(DbaRegisters(disc_en=bool(ctrl & 2), **regs))


async def freeze(dut, model, tq):
    """Hold local time at tq, so that every visit sees a known time, and load it in the model."""
    dut.time_hold.value = 1
    await load_time(dut, tq)
    model.time_loaded(tq)


async def run_to(dut, model, target, since=None):
    """Let local time count on to target, or a TQ past it, and hold it there; returns the time.

    The model counts through every TQ from since, by default the time at the call.
    """
    since = now_tq(dut) if since is None else since
    dut.time_hold.value = 0
    while tq_diff(now_tq(dut), target) < 0:
        await RisingEdge(dut.clk)
    dut.time_hold.value = 1
    for _ in range(2):
        await RisingEdge(dut.clk)
    held = now_tq(dut)
    for step in range(1, tq_diff(held, since) + 1):
        model.time_moved((since + step) % TIME_MOD)
    return held


def check_grant(model, grant, now, visits=None):
    """Compare a grant with the model's visit; returns the data part."""
    llid = grant.llid
    link = model.links[llid]
    assert grant.kind == KIND_NORMAL and grant.gen == link.gen, \
        f"grant {grant} has the wrong kind or gen"
    assert not link.outstanding, f"llid {llid} granted twice with a window outstanding"
    visit = model.visit(llid, now)
    assert grant.length == visit.length, \
        f"llid {llid}: grant {grant.length}, model {visit.length} (allowance {visit.allowance}, " \
        f"report {visit.largest_report}, rate {visit.rate})"
    assert grant.rate == visit.rate, f"llid {llid}: grant rate {grant.rate}, link {visit.rate}"
    assert visit.data <= visit.allowance and visit.data <= visit.largest_report, \
        "model grant breaks its own limits"
    if visits is not None:
        visits.append(visit)
    return visit.data


async def admit(dut, bench, model, llid, gen, allowance, now):
    """Program a link's allowance, register it and check its first grant."""
    _, err, _ = await cfg_access(dut, UNIT_DBA, llid, write=True, wdata=allowance.pack(),
                                 table=TBL_ALLOWANCE)
    assert not err, f"allowance write of llid {llid} refused"
    model.register(llid, gen, now)
    model.set_allowance(llid, allowance)
    await bench.register(llid, gen)
    await bench.wait_grants(len(bench.grants) + 1)
    check_grant(model, bench.grants[-1], now)


async def next_grant(dut, bench, model, llid, gen, totals, now, report_gen=None):
    """Report, move time to now, close the window and check the grant that follows."""
    report_gen = gen if report_gen is None else report_gen
    model.report(llid, report_gen, totals)
    await bench.report(llid, report_gen, totals)
    await freeze(dut, model, now)
    await bench.cycles(3)
    model.window_closed(llid, gen)
    count = len(bench.grants)
    await bench.wclose(llid, gen)
    await bench.wait_grants(count + 1)
    return check_grant(model, bench.grants[-1], now)


async def close_windows(dut, bench, model, rng, llids, gens, now, checked):
    """Move time to now, close every window, eight with a stale generation, and wait."""
    await freeze(dut, model, now)
    await bench.cycles(3)
    stale = set(rng.sample(llids, 8))
    for llid in llids:
        gen = (gens[llid] + 3) % 16 if llid in stale else gens[llid]
        model.window_closed(llid, gen)
        await bench.wclose(llid, gen)
    await bench.wait_grants(checked + len(llids) - len(stale))
    await bench.cycles(200)
    assert len(bench.grants) == checked + len(llids) - len(stale), \
        "a link with a stale window-closed message was granted"
    return stale


@cocotb.test()
async def test_reset_values(dut):
    """Registers and the allowance table reset to a working configuration."""
    dog, bench, model = await setup(dut, ctrl=3)
    expect = {REG_DISC_PERIOD: 62500, REG_DISC_LEN: 1024, REG_REPORT: 10, REG_MAX_FRAME: 88,
              REG_AHEAD_LIMIT: 13335, REG_CYCLE: 15625, REG_EXCESS: 15625, REG_DISC_RATES: 0x1,
              REG_DISC_LEN_1G: 1024, REG_REPORT_1G: 52, REG_MAX_FRAME_1G: 825}
    for index, value in expect.items():
        got = await reg_read(dut, UNIT_DBA, index)
        assert got == value, f"register {index} resets to {got}, expected {value}"
    status = await reg_read(dut, UNIT_DBA, REG_STATUS)
    assert status >> 31 and status & 0x3FF == 0, f"status {status:#x} after reset"
    for llid in (0, 300, 511):
        entry, err, cycles = await cfg_access(dut, UNIT_DBA, llid, table=TBL_ALLOWANCE)
        assert not err and cycles <= 16, f"table read took {cycles} cycles"
        assert entry == Allowance().pack(), f"llid {llid} allowance resets to {entry:#x}"
    _, err, _ = await cfg_access(dut, UNIT_DBA, 5, write=True, wdata=1, table=TBL_SERVICE)
    assert err, "write to the read-only service table was accepted"
    dut._log.info("reset values match the register map")
    dog.stop()


@cocotb.test()
async def test_grant_limits(dut):
    """Every grant equals the model's, within report and allowance, one window per link."""
    dog, bench, model = await setup(dut, cycle=3000, excess=2500)
    rng = random.Random(2)
    now = 1000
    await freeze(dut, model, now)
    llids = list(range(512))
    gens = {llid: rng.randrange(16) for llid in llids}
    custom = rng.sample(llids, 64)
    for llid in custom:
        allowance = Allowance(crate=rng.randrange(0x100, 0x3000), prate=rng.randrange(0, 0x3000),
                              gbucket=rng.randrange(50, 4000), pbucket=rng.randrange(0, 4000),
                              max_grant=rng.randrange(60, 3000))
        _, err, _ = await cfg_access(dut, UNIT_DBA, llid, write=True, wdata=allowance.pack(),
                                     table=TBL_ALLOWANCE)
        assert not err
        model.register(llid, gens[llid], now)
        model.set_allowance(llid, allowance)
    dut._log.info("programmed %d custom allowances", len(custom))

    for llid in llids:
        if llid not in model.links:
            model.register(llid, gens[llid], now)
        else:
            model.links[llid].last = now
        await bench.register(llid, gens[llid])
    await bench.wait_grants(len(llids))
    for grant in bench.grants:
        check_grant(model, grant, now)
    dut._log.info("pass 0: %d first grants match the model", len(bench.grants))
    status = await reg_read(dut, UNIT_DBA, REG_STATUS)
    assert status & 0x3FF == 512, f"polling list holds {status & 0x3FF} links"

    checked = len(bench.grants)
    for round_index in range(1, 4):
        for llid in llids:
            sets = rng.randrange(5)
            totals = sorted(rng.randrange(1, 3000) for _ in range(sets))
            gen = gens[llid] if rng.random() > 0.1 else (gens[llid] + 1) % 16
            model.report(llid, gen, totals)
            await bench.report(llid, gen, totals)
        now = (now + rng.randrange(10, 4000)) % TIME_MOD
        stale = await close_windows(dut, bench, model, rng, llids, gens, now, checked)
        for grant in bench.grants[checked:]:
            check_grant(model, grant, now)
        checked = len(bench.grants)
        for llid in stale:
            model.window_closed(llid, gens[llid])
            await bench.wclose(llid, gens[llid])
        await bench.wait_grants(checked + len(stale))
        for grant in bench.grants[checked:]:
            check_grant(model, grant, now)
        checked = len(bench.grants)
        dut._log.info("pass %d at time %d: %d grants match the model", round_index, now, checked)
    dog.stop()


@cocotb.test()
async def test_case2_backlog_gets_allowance(dut):
    """A backlog whose smallest set exceeds the allowance is granted the allowance itself."""
    dog, bench, model = await setup(dut)
    now = 5000
    await freeze(dut, model, now)
    allowance = Allowance(crate=0x1000, prate=0, gbucket=4000, pbucket=0, max_grant=2000)
    await admit(dut, bench, model, 42, 6, allowance, now)
    # Committed rate 1/16: 6.25, 131.25, 25.25, 1275.25 and 378.375 TQ before each grant
    steps = [(100, [3000, 3500]), (2000, [3000, 3500]), (400, [3000, 3500]),
             (20000, [900, 3000]), (50, [3000])]
    hand = [0, 131, 0, 900, 378]
    granted = []
    for advance, totals in steps:
        now += advance
        granted.append(await next_grant(dut, bench, model, 42, 6, totals, now))
    assert granted == hand, f"backlog grants {granted}, hand computation {hand}"
    dut._log.info("backlog grants %s TQ", granted)
    dog.stop()


@cocotb.test()
async def test_discovery_period(dut):
    """Discovery windows open at the programmed period."""
    period = 1000
    dog, bench, model = await setup(dut, ctrl=2, disc_period=period, disc_len=700)
    start_tq = val(dut.now_tq)
    for _ in range(6 * period * 5 + 200):
        await RisingEdge(dut.clk)
    disc = bench.disc
    assert not bench.grants, "a normal grant appeared without registered links"
    assert len(disc) >= 6, f"only {len(disc)} discovery windows in six periods"
    assert tq_diff(disc[0][4], start_tq) <= 2, "the first discovery window did not open at once"
    assert disc[0][2] == 1024, "the first discovery window does not have the reset length"
    for grant in disc[1:]:
        assert grant[0] == BCAST_LLID and grant[2] == 700 and grant[1] == 0, f"bad grant {grant}"
    # The first window waited for grant_ready, so spacing counts from the second
    for first, second in zip(disc[1:], disc[2:]):
        gap = tq_diff(second[4], first[4])
        assert period <= gap <= period + 1, f"discovery windows {gap} TQ apart"
    dut._log.info("%d discovery windows, %d TQ apart", len(disc), period)
    dog.stop()


@cocotb.test()
async def test_r2_run_ahead_and_one_window(dut):
    """No visit while the timeline runs too far ahead, and one window per link (review R2)."""
    limit = 500
    dog, bench, model = await setup(dut, ctrl=1, ahead_limit=limit, disc_period=100)
    now = 20000
    await freeze(dut, model, now)

    # Enable discovery after the load, with the timeline past the limit
    dut.timeline_end.value = now + limit + 1
    await bench.cycles(3)
    await reg_write(dut, UNIT_DBA, REG_CTRL, 3)
    for llid in (3, 4, 5):
        await bench.register(llid, 1)
    await bench.cycles(2000)
    disc_before = len(bench.disc)
    assert not bench.grants, f"granted while the timeline ran {limit + 1} TQ ahead"
    await bench.cycles(1000)
    assert len(bench.disc) == disc_before, "discovery opened while the timeline ran ahead"
    dut.timeline_end.value = now + limit
    await bench.cycles(3000)
    normal = bench.grants
    assert sorted(g[0] for g in normal) == [3, 4, 5], \
        f"links granted {sorted(g[0] for g in normal)} without closing their windows"
    assert len(bench.disc) == disc_before + 1, "discovery opened more than once per period"
    dut.timeline_end.value = now + limit + 1
    await bench.cycles(3)
    count = len(bench.grants)
    await bench.wclose(4, 1)
    await bench.cycles(1000)
    assert len(bench.grants) == count, "granted after the timeline ran ahead again"
    dut.timeline_end.value = now
    await bench.cycles(100)
    assert [g[0] for g in bench.grants[count:]] == [4], "the closed window was not granted again"
    dut._log.info("run-ahead limit of %d TQ holds, one window per link", limit)
    dog.stop()


@cocotb.test()
async def test_timers_across_wrap(dut):
    """Run-ahead limit, elapsed time, excess cycle and discovery period across the 2^32 wrap."""
    limit = 500
    half = TIME_MOD // 2
    dog, bench, model = await setup(dut, ctrl=1, ahead_limit=limit, cycle=300, excess=150)
    allowance = Allowance(crate=0x0400, prate=0x8000, gbucket=100, pbucket=4000, max_grant=3000)
    await cfg_access(dut, UNIT_DBA, 9, write=True, wdata=allowance.pack(), table=TBL_ALLOWANCE)

    async def move(now):
        dut.timeline_end.value = now
        await freeze(dut, model, now)
        await bench.cycles(3)

    async def count_to(target):
        now = await run_to(dut, model, target)
        dut.timeline_end.value = now
        await bench.cycles(3)
        return now

    async def regrant(now, totals):
        model.report(9, 1, totals)
        await bench.report(9, 1, totals)
        model.window_closed(9, 1)
        count = len(bench.grants)
        await bench.wclose(9, 1)
        await bench.wait_grants(count + 1)
        return check_grant(model, bench.grants[-1], now)

    # Load times up to the wrap in steps under 2^31 TQ
    for now in (1 << 30, half + (1 << 29), TIME_MOD - 350):
        await move(now)
    model.register(9, 1, now)
    model.set_allowance(9, allowance)
    await bench.register(9, 1)
    await bench.wait_grants(1)
    check_grant(model, bench.grants[0], now)

    # Count on short of one excess cycle, so the budget is not reloaded
    now = await count_to(TIME_MOD - 100)
    data = await regrant(now, [60, 120, 2500])
    dut._log.info("granted %d TQ at %d, %d TQ of excess left", data, now, model.excess_left)

    # Hold the timeline at leads around the limit and the sign of the lead
    armed = False
    for lead in (limit + 1, limit, half - 1, half, TIME_MOD - 1, limit + 1, 0):
        stop = lead < half and lead > limit
        dut.timeline_end.value = (now + lead) % TIME_MOD
        await bench.cycles(3)
        count = len(bench.grants)
        if not armed:
            model.report(9, 1, [60, 120, 2500])
            await bench.report(9, 1, [60, 120, 2500])
            model.window_closed(9, 1)
            await bench.wclose(9, 1)
            armed = True
        await bench.cycles(300)
        if stop:
            assert len(bench.grants) == count, f"granted with the timeline {lead} TQ ahead"
        else:
            assert len(bench.grants) == count + 1, f"no grant with the timeline {lead} TQ ahead"
            check_grant(model, bench.grants[-1], now)
            armed = False
    dut._log.info("run-ahead limit of %d TQ held across the wrap", limit)

    # Count on across the wrap through three reloads
    now = await count_to(600)
    data = await regrant(now, [60, 120, 2500])
    dut._log.info("granted %d TQ at %d, %d TQ of excess left", data, now, model.excess_left)

    # Refill after a load a step back and after one past the clamp
    for now in (550, 70550):
        await move(now)
        data = await regrant(now, [60, 120, 2500])
        dut._log.info("granted %d TQ at %d, %d TQ of excess left", data, now, model.excess_left)

    # Run local time across the wrap with discovery alone
    period = 200
    await reg_write(dut, UNIT_DBA, REG_CTRL, 0)
    await reg_write(dut, UNIT_DBA, REG_DISC_PERIOD, period)
    dut.timeline_end.value = TIME_MOD - 1000
    dut.time_hold.value = 0
    await load_time(dut, TIME_MOD - 500)
    seen = len(bench.disc)
    await reg_write(dut, UNIT_DBA, REG_CTRL, 2)
    await bench.cycles(6 * period * 5)
    disc = bench.disc[seen:]
    assert len(disc) >= 5, f"only {len(disc)} discovery windows in six periods"
    gaps = [tq_diff(second[4], first[4]) for first, second in zip(disc[1:], disc[2:])]
    assert all(period <= gap <= period + 1 for gap in gaps), f"discovery windows {gaps} TQ apart"
    assert any(second[4] < first[4] for first, second in zip(disc, disc[1:])), \
        "no discovery gap crossed the wrap"
    dut._log.info("%d discovery windows across the wrap, %s TQ apart", len(disc), gaps)
    dog.stop()


@cocotb.test()
async def test_stale_generation(dut):
    """A report of another generation counts as empty."""
    dog, bench, model = await setup(dut)
    now = 100
    await freeze(dut, model, now)
    allowance = Allowance(crate=0x8000, prate=0, gbucket=4000, pbucket=0, max_grant=3000)
    await admit(dut, bench, model, 7, 3, allowance, now)
    for gen in (2, 3, 4):
        now += 2000
        data = await next_grant(dut, bench, model, 7, 3, [200, 400], now, report_gen=gen)
        assert data == (400 if gen == 3 else 0), f"report of gen {gen} gave {data} TQ"
    dut._log.info("reports of generations 2 and 4 counted as empty for generation 3")
    dog.stop()


@cocotb.test()
async def test_retire(dut):
    """A deregistered link leaves the list after its window closes, then is retired."""
    dog, bench, model = await setup(dut)
    await freeze(dut, model, 50)
    for llid in (10, 11, 12):
        await bench.register(llid, 1)
    await bench.wait_grants(3)
    await bench.register(11, 1, registered=0)
    await bench.cycles(500)
    assert not bench.retired, "retired with its window still outstanding"
    await bench.wclose(11, 1)
    await bench.cycles(200)
    assert bench.retired == [11], f"retired {bench.retired}"
    await bench.register(300, 0, registered=0)
    await bench.cycles(20)
    assert bench.retired == [11, 300], "an LLID outside the list was not retired at once"
    status = await reg_read(dut, UNIT_DBA, REG_STATUS)
    assert status & 0x3FF == 2, f"list holds {status & 0x3FF} links after one left"
    count = len(bench.grants)
    for llid in (10, 12):
        await bench.wclose(llid, 1)
    await bench.cycles(300)
    assert sorted(g[0] for g in bench.grants[count:]) == [10, 12], "list broken by the unlink"
    await bench.register(11, 2)
    await bench.cycles(100)
    assert bench.grants[-1][0] == 11 and bench.grants[-1][1] == 2, "reused LLID not linked again"
    dut._log.info("retirement waited for the window and the list stayed whole")
    dog.stop()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset during visits empties the polling list and restores the allowance table."""
    dog, bench, model = await setup(dut)
    await cfg_access(dut, UNIT_DBA, 8, write=True, wdata=Allowance(max_grant=77).pack(),
                     table=TBL_ALLOWANCE)
    for llid in range(8):
        await bench.register(llid, 1)
    dut.grant_ready.value = 0
    await bench.cycles(5)
    await reset_again(dut)
    ctrl, err, cycles = await cfg_access(dut, UNIT_DBA, REG_CTRL)
    assert not err and ctrl == 1 and cycles <= 2, "first register access after reset failed"
    status = await reg_read(dut, UNIT_DBA, REG_STATUS)
    assert status & 0x3FF == 0, "polling list survived reset"
    entry, _, _ = await cfg_access(dut, UNIT_DBA, 8, table=TBL_ALLOWANCE)
    assert entry == Allowance().pack(), "allowance table not re-initialised"
    await reg_write(dut, UNIT_DBA, REG_CTRL, 1)
    count = len(bench.grants)
    dut.grant_ready.value = 1
    await bench.register(5, 2)
    await bench.wait_grants(count + 1)
    assert bench.grants[-1][:2] == (5, 2), "the first registration after reset was not granted"
    dut._log.info("allocator restarted cleanly after a reset in mid-traffic")
    dog.stop()


@cocotb.test()
async def test_table_access(dut):
    """Service and report tables read back the link state, bad table accesses answer err."""
    dog, bench, model = await setup(dut, ctrl=0)

    # Read the read-only tables at reset
    for table in (TBL_SERVICE, TBL_REPORT):
        for llid in (0, 255, 511):
            entry, err, cycles = await cfg_access(dut, UNIT_DBA, llid, table=table)
            assert not err and cycles <= 16, \
                f"table {table} entry {llid}: err {err}, {cycles} cycles"
            assert entry == 0, f"table {table} entry {llid} resets to {entry:#x}"
    dut._log.info("service and report tables read zero at reset")

    # Refuse writes to read-only tables and accesses to unknown tables
    allowance = Allowance(crate=0x0123, prate=0x0456, gbucket=700, pbucket=900, max_grant=300)
    _, err, _ = await cfg_access(dut, UNIT_DBA, 40, write=True, wdata=allowance.pack(),
                                 table=TBL_ALLOWANCE)
    assert not err, "allowance write refused"
    for table in (TBL_SERVICE, TBL_REPORT):
        _, err, cycles = await cfg_access(dut, UNIT_DBA, 40, write=True, wdata=(1 << 64) - 1,
                                          table=table)
        assert err and cycles <= 16, f"write to read-only table {table}: err {err}"
    for table in (3, 15):
        for write in (False, True):
            _, err, cycles = await cfg_access(dut, UNIT_DBA, 40, write=write, wdata=1, table=table)
            what = "write" if write else "read"
            assert err and cycles <= 16, f"{what} of table {table}: err {err}"
    for table in (TBL_SERVICE, TBL_REPORT):
        entry, _, _ = await cfg_access(dut, UNIT_DBA, 40, table=table)
        assert entry == 0, f"table {table} entry 40 changed to {entry:#x} by a refused write"
    entry, _, _ = await cfg_access(dut, UNIT_DBA, 40, table=TBL_ALLOWANCE)
    assert entry == allowance.pack(), f"allowance entry 40 reads {entry:#x} after refused writes"
    dut._log.info("refused writes left every table unchanged")

    # Write the status register and an index outside the map
    registers = range(REG_CTRL, REG_MAX_FRAME_1G + 1)
    before = [await reg_read(dut, UNIT_DBA, index) for index in registers]
    for index in (REG_STATUS, REG_MAX_FRAME_1G + 1, 0x3FF):
        await cfg_access(dut, UNIT_DBA, index, write=True, wdata=0xFFFFFFFF)
    after = [await reg_read(dut, UNIT_DBA, index) for index in registers]
    assert after == before, f"registers {before} became {after} after refused writes"

    # Register a link and report its queues, then read both tables
    await bench.register(40, 3)
    totals = [100, 200, 300, 400]
    await bench.report(40, 3, totals)
    await bench.cycles(50)
    entry, err, _ = await cfg_access(dut, UNIT_DBA, 40, table=TBL_REPORT)
    expected = sum(t << (16 * i) for i, t in enumerate(totals)) | (4 << 64) | (3 << 67)
    assert not err and entry & ((1 << 71) - 1) == expected, \
        f"report entry {entry:#x}, expected {expected:#x}"
    entry, err, _ = await cfg_access(dut, UNIT_DBA, 40, table=TBL_SERVICE)
    generation = (entry >> 97) & 0xF
    linked = (entry >> 110) & 1
    assert not err and generation == 3 and linked, \
        f"service entry {entry:#x}: generation {generation}, linked {linked}"
    dut._log.info("report and service entries of a registered link match its messages")
    dog.stop()


def backlog_kind(model, visit):
    """Classify a visit whose reported totals all exceed its allowance: 'between' when the
    allowance lies between the two maximum frames, so the backlog rule of one rate grants it and
    that of the other does not, else 'backlog' when the rule granted the allowance."""
    report = model.report_entry(visit.llid)
    link = model.links[visit.llid]
    totals = [t for t in report.totals if t > 0] if report.gen == link.gen else []
    if not totals or min(totals) <= visit.allowance:
        return None
    low, high = sorted((model.p.max_frame, model.p.max_frame_1g))
    if low <= visit.allowance < high:
        return "between"
    return "backlog" if visit.data else None


@cocotb.test()
async def test_dual_rate_grants(dut):
    """512 links of both rates: every grant equals the model's, with its rate's REPORT allowance
    and backlog rule."""
    regs = {"cycle": 3000, "excess": 2500, "report": 13, "max_frame": 120, "report_1g": 61,
            "max_frame_1g": 700}
    dog, bench, model = await setup(dut, **regs)
    rng = random.Random(6)

    now = 5000
    await freeze(dut, model, now)
    await bench.cycles(3)
    llids = list(range(512))
    gens = {llid: rng.randrange(16) for llid in llids}
    rates = {llid: RATE_1G if rng.random() < 0.4 else RATE_10G for llid in llids}
    for llid in llids:
        # Put half the maximum grants between the two maximum frames
        if rng.random() < 0.5:
            max_grant = rng.randrange(regs["max_frame"], regs["max_frame_1g"])
        else:
            max_grant = rng.randrange(60, 3000)
        allowance = Allowance(crate=rng.randrange(0x100, 0x3000), prate=rng.randrange(0, 0x3000),
                              gbucket=rng.randrange(50, 4000), pbucket=rng.randrange(0, 4000),
                              max_grant=max_grant)
        _, err, _ = await cfg_access(dut, UNIT_DBA, llid, write=True, wdata=allowance.pack(),
                                     table=TBL_ALLOWANCE)
        assert not err, f"allowance write of llid {llid} refused"
        model.set_allowance(llid, allowance)
    dut._log.info("programmed 512 allowances, %d links at 1 Gb/s",
                  sum(rate == RATE_1G for rate in rates.values()))

    visits = []
    rules = []
    for llid in llids:
        model.register(llid, gens[llid], now, rates[llid])
        await bench.register(llid, gens[llid], rate=rates[llid])
    await bench.wait_grants(len(llids))
    for grant in bench.grants:
        check_grant(model, grant, now, visits)
    first = {rate: {g.length for g in bench.grants if g.rate == rate}
             for rate in (RATE_10G, RATE_1G)}
    assert first == {RATE_10G: {13}, RATE_1G: {61}}, f"first grants carry lengths {first}"
    dut._log.info("pass 0: %d first grants carry the REPORT allowance of their rate",
                  len(bench.grants))

    checked = len(bench.grants)
    for round_index in range(1, 5):
        for llid in llids:
            entry = model.allowance(llid)
            sets = rng.randrange(5)
            if rng.random() < 0.3:
                totals = sorted(rng.randrange(entry.max_grant + 1, entry.max_grant + 3000)
                                for _ in range(max(sets, 1)))
            else:
                totals = sorted(rng.randrange(1, 3000) for _ in range(sets))
            gen = gens[llid] if rng.random() > 0.1 else (gens[llid] + 1) % 16
            model.report(llid, gen, totals)
            await bench.report(llid, gen, totals)
        now = (now + rng.randrange(200, 4000)) % TIME_MOD
        stale = await close_windows(dut, bench, model, rng, llids, gens, now, checked)
        for llid in stale:
            model.window_closed(llid, gens[llid])
            await bench.wclose(llid, gens[llid])
        await bench.wait_grants(checked + len(llids))
        for grant in bench.grants[checked:]:
            check_grant(model, grant, now, visits)
            rules.append((visits[-1], backlog_kind(model, visits[-1])))
        checked = len(bench.grants)
        dut._log.info("pass %d at time %d: %d grants match the model", round_index, now, checked)

    # Require the backlog rule of each rate, and allowances where the two rules differ
    tally = {(rate, kind): sum(v.rate == rate and rule == kind for v, rule in rules)
             for rate in (RATE_10G, RATE_1G) for kind in ("backlog", "between")}
    dut._log.info("backlog and between-frame visits by rate: %s", tally)
    assert all(count >= 3 for count in tally.values()), f"too few rule cases: {tally}"
    between = {rate: {v.data == v.allowance for v, rule in rules if rule == "between" and
                      v.rate == rate} for rate in (RATE_10G, RATE_1G)}
    assert between == {RATE_10G: {True}, RATE_1G: {False}}, \
        f"allowances between the maximum frames granted the allowance by rate: {between}"
    dog.stop()


@cocotb.test()
async def test_registration_rates(dut):
    """Registration messages set a link's rate, which its service entry and grants carry."""
    dog, bench, model = await setup(dut)
    now = 700
    await freeze(dut, model, now)
    links = {20: RATE_10G, 21: RATE_1G, 22: RATE_1G, 23: RATE_10G}

    async def service_rate(llid):
        entry, err, _ = await cfg_access(dut, UNIT_DBA, llid, table=TBL_SERVICE)
        assert not err, f"service read of llid {llid} refused"
        return entry >> SVC_RATE_BIT & 1, entry

    for llid, rate in links.items():
        model.register(llid, 1, now, rate)
        await bench.register(llid, 1, rate=rate)
    await bench.wait_grants(len(links))
    for grant in bench.grants:
        check_grant(model, grant, now)
    seen = {g.llid: (g.rate, g.length) for g in bench.grants}
    expect = {llid: (rate, 52 if rate == RATE_1G else 10) for llid, rate in links.items()}
    assert seen == expect, f"first grants {seen}, expected {expect}"
    for llid, rate in links.items():
        got, entry = await service_rate(llid)
        assert got == rate, f"llid {llid} service entry {entry:#x} holds rate {got}, sent {rate}"
    dut._log.info("registrations at both rates set the service entry and the grant rate")

    # Register two linked LLIDs again at the other rate
    count = len(bench.grants)
    for llid in (21, 23):
        links[llid] ^= 1
        model.register(llid, 2, now, links[llid])
        await bench.register(llid, 2, rate=links[llid])
    await bench.wait_grants(count + 2)
    for grant in bench.grants[count:]:
        check_grant(model, grant, now)
    for llid in (21, 23):
        got, _ = await service_rate(llid)
        assert got == links[llid], f"llid {llid} kept rate {got} after registering again"
    dut._log.info("registering again changed the rate of LLIDs 21 and 23")

    # A deregistration carries a rate that must not change the entry
    await bench.register(20, 1, registered=0, rate=RATE_1G)
    await bench.cycles(20)
    got, entry = await service_rate(20)
    assert got == RATE_10G and entry >> 111 & 1, \
        f"deregistration left service entry {entry:#x} (rate {got})"

    # A reset clears the rate of every entry
    await reset_again(dut)
    for llid in (0, 21, 22, 511):
        got, entry = await service_rate(llid)
        assert entry == 0, f"llid {llid} service entry {entry:#x} after reset"
    dut._log.info("deregistration kept the rate and reset cleared every entry")
    dog.stop()


@cocotb.test()
async def test_dual_rate_registers(dut):
    """The dual-rate registers read back what was written, within their fields."""
    dog, bench, model = await setup(dut, ctrl=0)
    rng = random.Random(11)
    fields = {REG_DISC_RATES: 0x3, REG_DISC_LEN_1G: 0xFFFF, REG_REPORT_1G: 0xFFFF,
              REG_MAX_FRAME_1G: 0xFFFF}
    others = range(REG_CTRL, REG_STATUS + 1)
    before = [await reg_read(dut, UNIT_DBA, index) for index in others]
    for value in [0xFFFFFFFF, 0] + [rng.getrandbits(32) for _ in range(4)]:
        for index in fields:
            await reg_write(dut, UNIT_DBA, index, value)
        for index, mask in fields.items():
            got = await reg_read(dut, UNIT_DBA, index)
            assert got == value & mask, \
                f"register {index} reads {got:#x} after a write of {value:#x}"
    after = [await reg_read(dut, UNIT_DBA, index) for index in others]
    assert after == before, f"registers {before} became {after}"
    _, err, _ = await cfg_access(dut, UNIT_DBA, REG_MAX_FRAME_1G + 1)
    assert err, "a read past the register map was answered without an error"
    dut._log.info("dual-rate registers read back within their fields")
    dog.stop()


def discovery_events(grants):
    """Split discovery grants into the runs that one discovery gives, in consecutive cycles."""
    events = []
    for grant in grants:
        if events and grant.cycle == events[-1][-1].cycle + 1:
            events[-1].append(grant)
        else:
            events.append([grant])
    return events


def check_event(model, event, what):
    """Compare one discovery's grants with the model's, in order."""
    expect = [(g.llid, g.gen, g.length, g.rate) for g in model.discovery(event[0].offered)]
    seen = [(g.llid, g.gen, g.length, g.rate) for g in event]
    assert seen == expect, f"{what}: discovery at {event[0].offered} gave {seen}, model {expect}"


@cocotb.test()
async def test_discovery_rates(dut):
    """Each DISC_RATES value gives its discovery grants in order and length every period."""
    period = 400
    dog, bench, model = await setup(dut, ctrl=0, disc_period=period, disc_len=700,
                                    disc_len_1g=900)
    for mask in (0, 1, 2, 3):
        await reg_write(dut, UNIT_DBA, REG_DISC_RATES, mask)
        model.p.disc_rates = mask
        model.p.disc_en = False
        model.discovery(now_tq(dut))
        model.p.disc_en = True
        seen = len(bench.disc)
        start_tq = now_tq(dut)
        await reg_write(dut, UNIT_DBA, REG_CTRL, 2)
        await bench.cycles(3 * period * 5 + 100)
        await reg_write(dut, UNIT_DBA, REG_CTRL, 0)
        events = discovery_events(bench.disc[seen:])
        if mask == 0:
            assert not events, f"DISC_RATES 0 gave discovery grants {events}"
            assert model.discovery(now_tq(dut)) == [], "the model opens windows for mask 0"
            dut._log.info("DISC_RATES 0: no discovery grant in three periods")
            continue
        assert len(events) >= 3, f"DISC_RATES {mask}: {len(events)} discoveries in three periods"
        assert tq_diff(events[0][0].offered, start_tq) <= 2, \
            f"DISC_RATES {mask}: the first discovery did not follow the enable"
        for event in events:
            check_event(model, event, f"DISC_RATES {mask}")
        gaps = [tq_diff(second[0].offered, first[0].offered)
                for first, second in zip(events, events[1:])]
        assert all(period <= gap <= period + 1 for gap in gaps), \
            f"DISC_RATES {mask}: discoveries {gaps} TQ apart"
        dut._log.info("DISC_RATES %d: %d discoveries of %s, %s TQ apart", mask, len(events),
                      [(g.rate, g.length) for g in events[0]], gaps)
    assert not bench.grants, "a normal grant appeared without registered links"
    dog.stop()


async def wait_offered(dut, bench, kind, rate, limit=20_000):
    """Wait until the unit offers a grant of the kind and rate given."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if val(dut.grant_valid) and val(dut.grant_kind) == kind and val(dut.grant_rate) == rate:
            await RisingEdge(dut.clk)
            return
    raise AssertionError(f"no grant of kind {kind} and rate {rate} in {limit} cycles")


@cocotb.test()
async def test_discovery_pair_run_ahead(dut):
    """The two discovery grants go back to back, and only the first waits for the run-ahead
    limit."""
    limit = 500
    period = 2000
    dog, bench, model = await setup(dut, ctrl=1, ahead_limit=limit, disc_period=period,
                                    disc_rates=3, disc_len=700, disc_len_1g=900)
    now = 50000
    await freeze(dut, model, now)
    dut.timeline_end.value = now
    for llid, rate in ((30, RATE_10G), (31, RATE_1G)):
        model.register(llid, 1, now, rate)
        await bench.register(llid, 1, rate=rate)
    await bench.wait_grants(2)
    for grant in bench.grants:
        check_grant(model, grant, now)

    # Hold the 10 Gb/s grant, then queue messages and run the timeline ahead meanwhile
    dut.grant_ready.value = 0
    model.p.disc_en = False
    model.discovery(now)
    model.p.disc_en = True
    await reg_write(dut, UNIT_DBA, REG_CTRL, 3)
    await wait_offered(dut, bench, KIND_DISCOVERY, RATE_10G)
    for llid in (30, 31):
        model.window_closed(llid, 1)
        await bench.wclose(llid, 1)
    model.register(32, 4, now, RATE_1G)
    await bench.register(32, 4, rate=RATE_1G)
    dut.timeline_end.value = now + limit + 100
    await bench.cycles(20)
    assert val(dut.grant_valid) and val(dut.grant_rate) == RATE_10G, \
        "the held 10 Gb/s discovery grant was withdrawn"
    taken = len(bench.order)
    dut.grant_ready.value = 1
    await bench.cycles(500)
    after = bench.order[taken:]
    assert [(g.kind, g.rate) for g in after] == [(KIND_DISCOVERY, RATE_10G),
                                                 (KIND_DISCOVERY, RATE_1G)], \
        f"grants after the held discovery grant: {after}"
    assert after[1].cycle == after[0].cycle + 1, "the 1 Gb/s discovery grant did not follow at once"
    check_event(model, after, "held pair")
    dut._log.info("1 Gb/s discovery grant followed with the timeline %d TQ ahead", limit + 100)

    # Let the visits run, then make the next discovery wait for the limit
    dut.timeline_end.value = now
    count = len(bench.grants)
    await bench.wait_grants(count + 3)
    for grant in bench.grants[count:]:
        check_grant(model, grant, now)
    assert sorted(g.llid for g in bench.grants[count:]) == [30, 31, 32], "messages were lost"

    # Count on through one period with the timeline past the limit
    taken = len(bench.order)
    dut.timeline_end.value = now + period + limit + 100
    now = await run_to(dut, model, now + period)
    dut.timeline_end.value = now + limit + 1
    await bench.cycles(2000)
    assert len(bench.order) == taken, "a discovery grant ignored the run-ahead limit"
    dut.timeline_end.value = now + limit
    await bench.cycles(100)
    after = bench.order[taken:]
    assert [(g.kind, g.rate) for g in after] == [(KIND_DISCOVERY, RATE_10G),
                                                 (KIND_DISCOVERY, RATE_1G)], \
        f"grants once the timeline fell back: {after}"
    check_event(model, after, "paced pair")
    dut._log.info("the discovery pair waited for the run-ahead limit before its first grant")
    dog.stop()


@cocotb.test()
async def test_disc_rates_mid_period(dut):
    """A write to DISC_RATES takes effect at the next discovery."""
    period = 400
    dog, bench, model = await setup(dut, ctrl=0, disc_period=period, disc_len=700,
                                    disc_len_1g=900)
    model.p.disc_en = False
    model.discovery(now_tq(dut))
    model.p.disc_en = True

    # Let the discovery grant offered at reset, before CTRL was written, drain first
    await bench.cycles(5)

    async def next_event(what, seen=None, timeout=2 * period * 5):
        seen = len(bench.disc) if seen is None else seen
        for _ in range(timeout):
            await RisingEdge(dut.clk)
            if len(bench.disc) > seen:
                break
        else:
            raise AssertionError(f"no discovery for {what}")
        await bench.cycles(5)
        event = discovery_events(bench.disc[seen:])
        assert len(event) == 1, f"{what}: discoveries {event}"
        check_event(model, event[0], what)
        return event[0]

    async def half_period_then_write(mask):
        await bench.cycles(period * 5 // 2)
        await reg_write(dut, UNIT_DBA, REG_DISC_RATES, mask)

    seen = len(bench.disc)
    await reg_write(dut, UNIT_DBA, REG_CTRL, 2)
    events = [await next_event("enable", seen)]
    for mask in (3, 2, 1):
        await half_period_then_write(mask)
        model.p.disc_rates = mask
        events.append(await next_event(f"write of {mask}"))
    gaps = [tq_diff(second[0].offered, first[0].offered)
            for first, second in zip(events, events[1:])]
    assert all(period <= gap <= period + 1 for gap in gaps), f"discoveries {gaps} TQ apart"
    shapes = [[g.rate for g in event] for event in events]
    assert shapes[1:] == [[RATE_10G, RATE_1G], [RATE_1G], [RATE_10G]], \
        f"discoveries after mid-period writes: {shapes}"
    dut._log.info("mid-period writes took effect at the next discovery, period kept: %s", shapes)

    # Clear the mask mid-period, then set it again: the held timer opens a window at once
    await half_period_then_write(0)
    seen = len(bench.disc)
    await bench.cycles(3 * period * 5)
    assert len(bench.disc) == seen, "a discovery opened with DISC_RATES 0"
    model.p.disc_rates = 0
    model.discovery(now_tq(dut))
    model.p.disc_rates = 2
    written = now_tq(dut)
    seen = len(bench.disc)
    await reg_write(dut, UNIT_DBA, REG_DISC_RATES, 2)
    event = await next_event("mask set again", seen)
    assert tq_diff(event[0].offered, written) <= 2, "the held timer did not open a window at once"

    # Clear and set the mask within one period, which the held timer must not wait out
    await bench.cycles(period * 5 // 4)
    await reg_write(dut, UNIT_DBA, REG_DISC_RATES, 0)
    model.p.disc_rates = 0
    model.discovery(now_tq(dut))
    await bench.cycles(period * 5 // 4)
    model.p.disc_rates = 2
    written = now_tq(dut)
    seen = len(bench.disc)
    await reg_write(dut, UNIT_DBA, REG_DISC_RATES, 2)
    event = await next_event("mask set again within the period", seen)
    assert tq_diff(event[0].offered, written) <= 2, \
        "a discovery within the period waited for the timer that DISC_RATES 0 held"

    # A write while the pair is held applies from the discovery after it
    await half_period_then_write(3)
    model.p.disc_rates = 3
    dut.grant_ready.value = 0
    await wait_offered(dut, bench, KIND_DISCOVERY, RATE_10G, limit=period * 5)
    await reg_write(dut, UNIT_DBA, REG_DISC_RATES, 1)
    seen = len(bench.disc)
    dut.grant_ready.value = 1
    await bench.cycles(10)
    pair = discovery_events(bench.disc[seen:])
    assert len(pair) == 1 and [g.rate for g in pair[0]] == [RATE_10G, RATE_1G], \
        f"the held discovery became {pair}"
    check_event(model, pair[0], "held pair")
    model.p.disc_rates = 1
    event = await next_event("after the held pair")
    assert [g.rate for g in event] == [RATE_10G], f"the next discovery gave {event}"

    # Clear DISC_EN while a pair is held: the pair completes and no discovery follows
    await half_period_then_write(3)
    model.p.disc_rates = 3
    dut.grant_ready.value = 0
    await wait_offered(dut, bench, KIND_DISCOVERY, RATE_10G, limit=period * 5)
    await reg_write(dut, UNIT_DBA, REG_CTRL, 0)
    seen = len(bench.disc)
    dut.grant_ready.value = 1
    await bench.cycles(10)
    pair = discovery_events(bench.disc[seen:])
    assert len(pair) == 1 and [g.rate for g in pair[0]] == [RATE_10G, RATE_1G], \
        f"the discovery held across a CTRL write became {pair}"
    check_event(model, pair[0], "pair held across CTRL")
    await bench.cycles(2 * period * 5)
    assert len(bench.disc) == seen + 2, "a discovery opened with DISC_EN clear"
    dut._log.info("a write during a discovery pair took effect at the next discovery")
    dog.stop()


# Local time loaded with the allocator idle, on the unit's own timeline

UNIT_USCHED = 7
US_MAX_RTT = 2
US_NEXT_FREE = 7


@cocotb.test()
async def test_time_load_with_timeline(dut):
    """Discovery and visits go on at once after a load of local time back or forward."""
    limit = 2685
    dog, bench, model = await setup(dut, ctrl=0, ahead_limit=limit, disc_period=3000, disc_len=40)
    await reg_write(dut, UNIT_USCHED, US_MAX_RTT, 100)
    dut.timeline_on.value = 1
    for llid in (3, 4):
        await bench.register(llid, 1)
        await bench.report(llid, 1, [200])
    for step, name in ((-7974, "back"), (7974, "forward"), (-(1 << 23), "back")):
        await reg_write(dut, UNIT_DBA, REG_CTRL, 0)
        await bench.cycles(5 * 3000)
        before = now_tq(dut)
        ahead = tq_diff(val(dut.timeline_placed), before)
        await load_time(dut, (before + step) % TIME_MOD)
        loaded = now_tq(dut)
        next_free = await reg_read(dut, UNIT_USCHED, US_NEXT_FREE)
        dut._log.info("local time loaded %d TQ %s with the timeline %d TQ ahead, NEXT_FREE "
                      "%d TQ ahead of it", abs(step), name, ahead, tq_diff(next_free, loaded))
        disc_seen, grants_seen = len(bench.disc), len(bench.grants)
        for llid in (3, 4):
            await bench.wclose(llid, 1)
        await reg_write(dut, UNIT_DBA, REG_CTRL, 3)
        enabled = now_tq(dut)
        await bench.cycles(5 * 100)
        assert len(bench.disc) > disc_seen, \
            f"no discovery window within 100 TQ of the enable after a load {name}"
        first = bench.disc[disc_seen]
        assert tq_diff(first.now, enabled) <= 5, \
            f"the first discovery grant came {tq_diff(first.now, enabled)} TQ after the enable"
        links = sorted(grant.llid for grant in bench.grants[grants_seen:])
        assert links == [3, 4], f"visits after a load {name} granted {links}"
        dut._log.info("discovery %d TQ and both visits %d TQ after the enable",
                      tq_diff(first.now, enabled), tq_diff(bench.grants[-1].now, enabled))
    dog.stop()


@cocotb.test()
async def test_time_load_restarts_periods(dut):
    """A load of local time reloads the excess budget and restarts the discovery period."""
    cycle, excess, period = 2000, 500, 3000
    dog, bench, model = await setup(dut, ctrl=0, cycle=cycle, excess=excess, disc_period=period,
                                    disc_len=40)
    assert now_tq(dut) < cycle, "CYCLE_TQ was written after its first reload"
    allowance = Allowance(crate=0, prate=0x4000, gbucket=0, pbucket=4000, max_grant=2000)
    links = (5, 6)
    for llid in links:
        _, err, _ = await cfg_access(dut, UNIT_DBA, llid, write=True, wdata=allowance.pack(),
                                     table=TBL_ALLOWANCE)
        assert not err, f"allowance write of llid {llid} refused"
        model.set_allowance(llid, allowance)
        model.report(llid, 1, [6000])
        await bench.report(llid, 1, [6000])
    disc_seen = 0

    def check_discoveries(now, what):
        nonlocal disc_seen
        for event in discovery_events(bench.disc[disc_seen:]):
            start = model.discovery_start
            if start is not None:
                late = tq_diff(event[0].offered, (start + period) % TIME_MOD)
                assert late <= 1, f"{what}: discovery at {event[0].offered}, {late} TQ late"
            check_event(model, event, what)
        disc_seen = len(bench.disc)
        start = model.discovery_start
        assert start is None or tq_diff(now, (start + period) % TIME_MOD) < 2, \
            f"{what}: no discovery by {now}, due at {(start + period) % TIME_MOD}"

    async def load(tq):
        """Load local time and move timeline_end to it in the same cycle."""
        dut.time_hold.value = 1
        await RisingEdge(dut.clk)
        dut.time_load.value = 1
        dut.time_load_tq.value = tq
        dut.timeline_end.value = tq
        await RisingEdge(dut.clk)
        dut.time_load.value = 0
        model.time_loaded(tq)
        await bench.cycles(3)

    async def poll(loaded, steps, what):
        """Count on in steps of a quarter cycle and grant both links at each step."""
        spent = {}
        now = loaded
        for _ in range(steps):
            now = await run_to(dut, model, (now + cycle // 4) % TIME_MOD)
            dut.timeline_end.value = now
            check_discoveries(now, what)
            count = len(bench.grants)
            for llid in links:
                model.window_closed(llid, 1)
                await bench.wclose(llid, 1)
            await bench.wait_grants(count + len(links))
            index = tq_diff(now, loaded) // cycle
            for grant in bench.grants[count:]:
                spent[index] = spent.get(index, 0) + check_grant(model, grant, now)
        full = [spent.get(index, 0) for index in range(tq_diff(now, loaded) // cycle)]
        dut._log.info("%s: %s TQ of data in each cycle after the load", what, full)
        assert all(excess - model.p.max_frame < data <= excess for data in full), \
            f"{what}: {full} TQ of data in the cycles after the load, budget {excess} TQ"
        return now

    # Let the budget reload three times with CTRL clear
    now = await run_to(dut, model, 3 * cycle + 100, since=0)
    dut.timeline_end.value = now
    dut._log.info("local time %d with CTRL clear, budget last reloaded at %d", now,
                  model.cycle_start)

    # Load back with CTRL clear, then enable and register both links
    loaded = (now - 60000) % TIME_MOD
    await load(loaded)
    model.p.disc_en = False
    model.discovery(loaded)
    model.p.disc_en = True
    await reg_write(dut, UNIT_DBA, REG_CTRL, 3)
    for llid in links:
        model.register(llid, 1, loaded)
        await bench.register(llid, 1)
    await bench.wait_grants(len(links))
    for grant in bench.grants:
        check_grant(model, grant, loaded)
    now = await poll(loaded, 11, "load 60,000 TQ back with CTRL clear")

    # Hold a due discovery back with the run-ahead limit up to the next load, whose first cycle
    # lifts the limit
    seen = len(bench.disc)
    dut.timeline_end.value = (now + 2 * model.p.ahead_limit) % TIME_MOD
    now = await run_to(dut, model, (model.discovery_start + period + 100) % TIME_MOD)
    assert len(bench.disc) == seen, "a discovery ignored the run-ahead limit"

    # Load back, then forward, with DISC_EN set
    for step, what in ((-70000, "load 70,000 TQ back with DISC_EN set"),
                       (90000, "load 90,000 TQ forward with DISC_EN set")):
        since = tq_diff(now, model.discovery_start)
        loaded = (now + step) % TIME_MOD
        await load(loaded)
        check_discoveries(loaded, what)
        now = await poll(loaded, 8, what)
        after = tq_diff(model.discovery_start, loaded)
        dut._log.info("%s, %d TQ into the discovery period: next discovery %d TQ after it",
                      what, since, after)
        assert period <= after <= period + 1, \
            f"{what}: the discovery after the load came {after} TQ after it"
    dog.stop()


# Refill over the time between the visit stamps

@cocotb.test()
async def test_refill_between_stamps(dut):
    """Each visit refills for exactly the time between the last-visit stamps of the link."""
    dog, bench, model = await setup(dut, ctrl=1, excess=(1 << 32) - 1)
    rng = random.Random(93)
    llids = [3, 70, 200, 511]
    allowances = {}
    for llid in llids:
        allowances[llid] = Allowance(crate=rng.randrange(0x100, 0x2000),
                                     prate=rng.randrange(0x100, 0x4000),
                                     gbucket=rng.randrange(64, 4000),
                                     pbucket=rng.randrange(64, 65536),
                                     max_grant=rng.randrange(100, 3000))
        await cfg_access(dut, UNIT_DBA, llid, write=True, wdata=allowances[llid].pack(),
                         table=TBL_ALLOWANCE)

    async def service(llid):
        entry, err, _ = await cfg_access(dut, UNIT_DBA, llid, table=TBL_SERVICE)
        assert not err, f"service read of llid {llid} refused"
        return entry & 0xFFFFFFFF, entry >> 32 & 0xFFFFFFFF, entry >> 64 & 0xFFFFFFFF

    entries = {}
    for llid in llids:
        await bench.register(llid, 1)
    await bench.wait_grants(len(llids))
    for llid in llids:
        entries[llid] = await service(llid)
    checked = short = 0
    for round_index in range(12):
        saturated = round_index % 2 == 0
        for llid in rng.sample(llids, len(llids)):
            totals = [rng.randrange(3000, 6000)] if saturated else [rng.randrange(1, 40)]
            await bench.report(llid, 1, totals)
            await bench.cycles(rng.randrange(5, 700))
            count = len(bench.grants)
            await bench.wclose(llid, 1)
            await bench.wait_grants(count + 1)
            grant = bench.grants[-1]
            assert grant.llid == llid, f"granted llid {grant.llid}, closed {llid}"
            gtok, ptok, last = await service(llid)
            old_g, old_p, old_last = entries[llid]
            entry = allowances[llid]
            elapsed = elapsed_since(last, old_last)
            data = grant.length - model.p.report
            expect_g, expect_p, _ = charge(refill(old_g, entry.crate, entry.gbucket, elapsed),
                                           refill(old_p, entry.prate, entry.pbucket, elapsed),
                                           data)
            assert 0 <= tq_diff(grant.now, last) <= 3, \
                f"llid {llid} stamped {last} for a grant taken at {grant.now}"
            assert (gtok, ptok) == (expect_g, expect_p), \
                f"llid {llid}: G {old_g / FRAC:.4f} P {old_p / FRAC:.4f} over the stamps " \
                f"{old_last} to {last} ({elapsed} TQ) at rates {entry.crate} and {entry.prate}, " \
                f"grant of {data} TQ: G {gtok / FRAC:.4f} P {ptok / FRAC:.4f}, expected " \
                f"G {expect_g / FRAC:.4f} P {expect_p / FRAC:.4f}"
            if elapsed < 1000:
                short += 1
            entries[llid] = (gtok, ptok, last)
            checked += 1
    dut._log.info("%d visits refilled over their stamps, %d of them under 1,000 TQ", checked,
                  short)
    dog.stop()
