"""Unit tests of the upstream timeline (gep_usched) at 512 LLIDs and 20 km."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from timeline_bench import (UNIT_USCHED, cfg_access, load_time, peek, reg_read, reg_write,
                            reset_again, start, val)
from model.mpcp import BCAST_LLID, CLOCK_MOD, TIME_MOD, TQ_CLOCKS, clock_diff, tq_add, tq_diff
from model.rates import RATE_1G, RATE_10G, delay_parts
from model.timeline import (KIND_DISCOVERY, KIND_NORMAL, PlacementModel, PlacementParams,
                            fiber_faults)

IDLE_INPUTS = ["grant_valid", "grant_llid", "grant_gen", "grant_length", "grant_kind",
               "gate_ready", "ltim_valid", "ltim_llid", "ltim_rtt", "ltim_laser_on",
               "ltim_laser_off", "ltim_rate", "grant_rate", "ring_rd_en", "ring_rd_slot",
               "ring_head"]

RTT_20KM = 12500
RTT_2KM = 1250
LEAD_RESET = 216

REG_LEAD, REG_SYNC, REG_MAX_RTT, REG_ONU_PROC, REG_GATE, REG_BURST_LEAD, REG_DISC_LASER = range(7)
REG_NEXT_FREE, REG_RING = 7, 8
REG_SYNC_1G, REG_BURST_LEAD_1G, REG_RX_DELAY_10G, REG_RX_DELAY_1G = 9, 10, 11, 12


class Bench:
    """Drives grants and link timing, and records every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.trace = []
        self.ltim = {}
        self.gate_ready_level = 1
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.trace.append({
                "now": val(dut.now_tq), "phase": val(dut.now_phase),
                "grant": val(dut.grant_valid) and val(dut.grant_ready),
                "grant_fields": (val(dut.grant_llid), val(dut.grant_gen), val(dut.grant_length),
                                 val(dut.grant_kind)),
                "grant_ready": val(dut.grant_ready),
                "gate_valid": val(dut.gate_valid), "gate_ready": val(dut.gate_ready),
                "gate": (peek(dut.gate_llid), peek(dut.gate_gen), peek(dut.gate_start),
                         peek(dut.gate_length), peek(dut.gate_deadline), peek(dut.gate_kind),
                         peek(dut.gate_slot)),
                "strobe": val(dut.burst_start), "end": val(dut.timeline_end),
                "ltim_valid": val(dut.ltim_valid), "ltim_ack": val(dut.ltim_ack),
                "grant_rate": val(dut.grant_rate), "gate_rate": peek(dut.gate_rate),
                "burst_rate": val(dut.burst_rate), "rx_sel": val(dut.rx_sel_valid),
                "rx_rate": val(dut.rx_sel_rate),
            })

    async def write_ltim(self, llid, rtt, laser_on, laser_off, rate=RATE_10G):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.ltim_valid.value = 1
        dut.ltim_llid.value = llid
        dut.ltim_rtt.value = rtt
        dut.ltim_laser_on.value = laser_on
        dut.ltim_laser_off.value = laser_off
        dut.ltim_rate.value = rate
        await RisingEdge(dut.clk)
        dut.ltim_valid.value = 0
        await ReadOnly()
        assert val(dut.ltim_ack), "ltim_ack did not follow the write by one cycle"
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not val(dut.ltim_ack), "ltim_ack is longer than one cycle"
        self.ltim[llid] = (rtt, laser_on, laser_off, rate)
        await RisingEdge(dut.clk)

    async def grant(self, llid, gen, length, kind=KIND_NORMAL, limit=20_000, rate=RATE_10G):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.grant_valid.value = 1
        dut.grant_llid.value = llid
        dut.grant_gen.value = gen
        dut.grant_length.value = length
        dut.grant_kind.value = kind
        dut.grant_rate.value = rate
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if self.trace and self.trace[-1]["grant"]:
                break
        else:
            raise AssertionError("grant never accepted")
        dut.grant_valid.value = 0

    async def settle(self, cycles=12):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def read_ring(self, slot, with_rate=False):
        """Read one ring entry and check the two-cycle latency."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.ring_rd_en.value = 1
        dut.ring_rd_slot.value = slot
        await RisingEdge(dut.clk)
        dut.ring_rd_en.value = 0
        await RisingEdge(dut.clk)
        await ReadOnly()
        entry = (val(dut.ring_rd_arrival), val(dut.ring_rd_length), val(dut.ring_rd_llid),
                 val(dut.ring_rd_gen), val(dut.ring_rd_kind))
        if with_rate:
            entry += (val(dut.ring_rd_rate),)
        await RisingEdge(dut.clk)
        return entry

    def placements(self):
        """Accepted grants paired with the first cycle of each GATE request."""
        grants = [(i, r) for i, r in enumerate(self.trace) if r["grant"]]
        gates = []
        for i, r in enumerate(self.trace):
            prev = self.trace[i - 1] if i else None
            held = prev is not None and prev["gate_valid"] and not prev["gate_ready"]
            if r["gate_valid"] and not held:
                gates.append((i, r))
        return grants, gates

    def check(self, model, ring=None):
        """Compare every placement with the reference model."""
        grants, gates = self.placements()
        assert len(grants) == len(gates), f"{len(grants)} grants but {len(gates)} GATE requests"
        previous_end = None
        results = []
        cycle = 0
        for (gi, grec), (qi, qrec) in zip(grants, gates):
            llid, gen, length, kind = grec["grant_fields"]
            # Follow local time cycle by cycle up to the placement
            for rec in self.trace[cycle:gi + 3]:
                if model.pull_up(rec["now"]):
                    previous_end = None
            cycle = gi + 4
            sample = (self.trace[gi + 2]["now"] + 1) % TIME_MOD
            rtt, laser_on, laser_off, link_rate = (self.ltim.get(llid, (0, 32, 32)) + (RATE_10G,))[:4]
            rate = grec["grant_rate"] if kind == KIND_DISCOVERY else link_rate
            expect = model.place(sample, llid, gen, length, kind, rtt, laser_on, laser_off, rate)
            q_llid, q_gen, q_start, q_len, q_deadline, q_kind, q_slot = qrec["gate"]
            assert (q_llid, q_gen, q_kind) == (llid, gen, kind), "GATE names the wrong grant"
            assert qrec["gate_rate"] == rate, f"llid {llid}: GATE rate {qrec['gate_rate']}, model {rate}"
            assert q_start == expect.start, \
                f"llid {llid} rtt {rtt}: start {q_start:#x}, model {expect.start:#x}"
            assert q_len == expect.gate_length, \
                f"llid {llid}: GATE length {q_len}, model {expect.gate_length}"
            assert q_deadline == expect.deadline, \
                f"llid {llid}: deadline {q_deadline:#x}, model {expect.deadline:#x}"
            room = tq_diff(q_deadline, qrec["now"])
            floor = model.p.lead - model.p.onu_proc - model.p.gate
            assert room >= floor, f"GATE presented with {room} TQ to its deadline, below {floor}"
            if previous_end is not None:
                gap = tq_diff(expect.win_start, previous_end)
                assert gap >= 0, f"window of llid {llid} overlaps the previous one by {-gap} TQ"
            previous_end = expect.end
            results.append((q_slot, expect, qi))
        return results


async def setup(dut, **regs):
    dog = await start(dut, IDLE_INPUTS)
    bench = Bench(dut)
    params = PlacementParams(**{"lead": LEAD_RESET, **regs})
    for index, name in ((REG_LEAD, "lead"), (REG_SYNC, "sync"), (REG_MAX_RTT, "max_rtt"),
                        (REG_ONU_PROC, "onu_proc"), (REG_GATE, "gate"),
                        (REG_BURST_LEAD, "burst_lead"), (REG_SYNC_1G, "sync_1g"),
                        (REG_BURST_LEAD_1G, "burst_lead_1g"), (REG_RX_DELAY_10G, "rx_delay_10g"),
                        (REG_RX_DELAY_1G, "rx_delay_1g")):
        if name in regs:
            await reg_write(dut, UNIT_USCHED, index, regs[name])
    if "disc_on" in regs or "disc_off" in regs:
        await reg_write(dut, UNIT_USCHED, REG_DISC_LASER, params.disc_on | params.disc_off << 16)
    dut.gate_ready.value = 1
    return dog, bench, params


@cocotb.test()
async def test_reset_values(dut):
    """Registers and the link-timing table come out of reset with working values."""
    dog, bench, params = await setup(dut)
    expect = {REG_LEAD: LEAD_RESET, REG_SYNC: 32, REG_MAX_RTT: RTT_20KM, REG_ONU_PROC: 64, REG_GATE: 5,
              REG_BURST_LEAD: 36, REG_DISC_LASER: 32 | 32 << 16}
    for index, value in expect.items():
        got = await reg_read(dut, UNIT_USCHED, index)
        assert got == value, f"register {index} resets to {got}, expected {value}"
    for llid in (0, 257, 511):
        entry, err, cycles = await cfg_access(dut, UNIT_USCHED, llid, table=0)
        assert not err and cycles <= 4, f"table read took {cycles} cycles"
        assert entry == (0 | 32 << 16 | 32 << 32), f"llid {llid} link timing resets to {entry:#x}"
    _, err, _ = await cfg_access(dut, UNIT_USCHED, 512, table=0)
    assert err, "read past the last LLID was not refused"
    _, err, _ = await cfg_access(dut, UNIT_USCHED, 0, table=1)
    assert err, "unknown table was not refused"
    dut._log.info("reset values match the register map")
    dog.stop()


@cocotb.test()
async def test_case4_gate_length_and_rtt(dut):
    """A - RTT and the guard-inclusive GATE length for RTTs from 0 to 20 km."""
    dog, bench, params = await setup(dut)
    rng = random.Random(4)
    rtts = [0, 1, 625, RTT_2KM, 3125, 6250, 9375, RTT_20KM - 1, RTT_20KM]
    rtts += [rng.randrange(RTT_20KM + 1) for _ in range(23)]
    llids = rng.sample(range(512), len(rtts))
    for llid, rtt in zip(llids, rtts):
        await bench.write_ltim(llid, rtt, rng.randrange(1, 33), rng.randrange(1, 33))
    dut._log.info("link timing written for %d LLIDs", len(llids))
    for index, llid in enumerate(llids):
        await bench.grant(llid, rng.randrange(16), rng.randrange(5, 600))
        if index % 3 == 0:
            await bench.settle(rng.randrange(200, 3000))
    await bench.settle()
    model = PlacementModel(params)
    results = bench.check(model)
    for slot, expect, _ in results:
        entry = await bench.read_ring(slot)
        assert entry == (expect.arrival, expect.ring_length, expect.llid, expect.gen, expect.kind), \
            f"ring slot {slot} holds {entry}, model {expect}"
    assert val(dut.timeline_end) == model.next_free, "timeline_end is not the model's next_free"
    dut._log.info("%d windows match the model for RTTs 0 to %d TQ", len(results), RTT_20KM)
    dog.stop()


@cocotb.test()
async def test_wrap_no_overlap(dut):
    """Back-to-back windows never overlap, guards included, across the 2^32 wrap."""
    dog, bench, params = await setup(dut)
    rng = random.Random(32)
    llids = rng.sample(range(512), 40)
    for llid in llids:
        await bench.write_ltim(llid, rng.randrange(RTT_20KM + 1), rng.randrange(64),
                               rng.randrange(64))
    # Load in two steps so that next_free falls behind each time and follows
    await load_time(dut, 0x8000_0000)
    await bench.settle(3)
    await load_time(dut, TIME_MOD - 20000)
    dut._log.info("local time loaded 20000 TQ before the wrap")
    for _ in range(120):
        await bench.grant(rng.choice(llids), rng.randrange(16), rng.randrange(1, 400))
        if rng.random() < 0.1:
            await bench.settle(rng.randrange(100, 2000))
    await bench.settle()
    model = PlacementModel(params)
    results = bench.check(model)
    starts = [expect.win_start for _, expect, _ in results]
    assert any(s < 0x1000_0000 for s in starts) and any(s > 0xF000_0000 for s in starts), \
        "the windows did not straddle the wrap"
    dut._log.info("%d windows placed across the wrap without overlap", len(results))
    dog.stop()


@cocotb.test()
async def test_r7_pull_up(dut):
    """next_free follows local time when time runs far ahead of it (review R7)."""
    dog, bench, params = await setup(dut)
    await bench.write_ltim(9, RTT_2KM, 16, 16)
    for _ in range(8):
        await bench.grant(9, 1, 500)
    await bench.settle()
    before = val(dut.timeline_end)
    now = val(dut.now_tq)
    assert tq_diff(before, now) > 1000, "the timeline did not run ahead of local time"
    await load_time(dut, (now + 0x7000_0000) % TIME_MOD)
    await bench.settle(3)
    now = val(dut.now_tq)
    assert abs(tq_diff(val(dut.timeline_end), now)) <= 1, \
        "next_free was not pulled up to local time after it fell behind"
    await bench.grant(9, 1, 100)
    await bench.settle()
    await load_time(dut, (val(dut.now_tq) + 0xC000_0000) % TIME_MOD)
    await bench.settle(3)
    now = val(dut.now_tq)
    assert abs(tq_diff(val(dut.timeline_end), now)) <= 1, \
        "next_free left 2^30 TQ ahead after a backward load of local time"
    await bench.grant(9, 1, 100)
    await bench.settle()
    bench.check(PlacementModel(params))
    dut._log.info("next_free pulled up in both directions and the next windows follow the model")
    dog.stop()


@cocotb.test()
async def test_r9_deadline_lead(dut):
    """Every GATE request leaves room to its deadline, also after the worst wait (review R9)."""
    dog, bench, params = await setup(dut)
    rng = random.Random(9)
    for llid in range(0, 512, 64):
        await bench.write_ltim(llid, rng.choice([0, RTT_2KM, RTT_20KM]), 32, 32)
    # The worst wait behind a full MPCP FIFO and a maximum frame, in clock cycles
    worst_wait = 4 * 25 + 579 + 4 + 8
    for round_index in range(16):
        dut.gate_ready.value = 0
        await bench.grant(rng.randrange(0, 512, 64), 3, rng.randrange(5, 700))
        for _ in range(rng.choice([0, worst_wait // 2, worst_wait])):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not val(dut.grant_ready), "grant_ready high while a GATE request waits"
        await RisingEdge(dut.clk)
        dut.gate_ready.value = 1
        await bench.settle(rng.randrange(2, 1500))
    accepted = [r for r in bench.trace if r["gate_valid"] and r["gate_ready"]]
    for rec in accepted:
        assert tq_diff(rec["gate"][4], rec["now"]) >= 0, \
            f"GATE accepted at {rec['now']:#x} after its deadline {rec['gate'][4]:#x}"
    bench.check(PlacementModel(params))
    dut._log.info("16 GATE requests met their deadlines with waits up to %d cycles", worst_wait)
    dog.stop()


@cocotb.test()
async def test_ring_full(dut):
    """grant_ready falls when 255 windows are in the ring and rises when a slot is freed."""
    dog, bench, params = await setup(dut, max_rtt=100)
    for _ in range(255):
        await bench.grant(3, 0, 5)
    await bench.settle()
    assert val(dut.ring_tail) == 255, "ring tail did not reach 255"
    assert not val(dut.grant_ready), "grant_ready high with 255 windows in the ring"
    dut.ring_head.value = 1
    await bench.settle(3)
    assert val(dut.grant_ready), "grant_ready stayed low after a slot was freed"
    await bench.grant(3, 0, 5)
    await bench.settle()
    assert val(dut.ring_tail) == 0, "ring tail did not wrap to 0"
    bench.check(PlacementModel(params))
    dut._log.info("ring back-pressure holds at 255 windows")
    dog.stop()


@cocotb.test()
async def test_discovery_and_strobe(dut):
    """Discovery windows span the largest RTT, and every window gets its burst strobe."""
    dog, bench, params = await setup(dut, burst_lead=37, disc_on=20, disc_off=24, max_rtt=3000)
    rng = random.Random(11)
    for llid in (5, 6, 7):
        await bench.write_ltim(llid, rng.randrange(RTT_20KM + 1), 10, 12)
    await bench.grant(BCAST_LLID, 0, 400, KIND_DISCOVERY)
    for _ in range(6):
        await bench.grant(rng.choice((5, 6, 7)), 2, rng.randrange(5, 300))
    await bench.grant(BCAST_LLID, 0, 200, KIND_DISCOVERY)
    await bench.settle()
    model = PlacementModel(params)
    results = bench.check(model)
    for slot, expect, _ in results:
        if expect.kind == KIND_DISCOVERY:
            entry = await bench.read_ring(slot)
            assert entry[1] == expect.ring_length, "discovery ring length misses the largest RTT"
            assert expect.start == expect.win_start, "discovery GATE start is not A"
    last_end = model.next_free
    while tq_diff(val(dut.now_tq), last_end) < 0:
        await RisingEdge(dut.clk)
    strobes = [r for r in bench.trace if r["strobe"]]
    assert len(strobes) == len(results), f"{len(strobes)} strobes for {len(results)} windows"
    for rec, (_, expect, _) in zip(strobes, results):
        cycles = 5 * tq_diff(expect.win_start, rec["now"]) - rec["phase"]
        assert cycles == params.burst_lead, \
            f"strobe {cycles} cycles before the window, programmed {params.burst_lead}"
    dut._log.info("%d windows, discovery included, each strobed %d cycles ahead",
                  len(results), params.burst_lead)
    dog.stop()


@cocotb.test()
async def test_ltim_table_and_forwarding(dut):
    """Link-timing writes are acknowledged, read back, and reach a placement in flight."""
    dog, bench, params = await setup(dut)
    await bench.write_ltim(100, 777, 11, 13)
    entry, err, _ = await cfg_access(dut, UNIT_USCHED, 100, table=0)
    assert not err and entry == (777 | 11 << 16 | 13 << 32), f"table holds {entry:#x}"
    _, err, _ = await cfg_access(dut, UNIT_USCHED, 101, write=True, wdata=5 | 6 << 16 | 7 << 32,
                                 table=0)
    assert not err
    entry, _, _ = await cfg_access(dut, UNIT_USCHED, 101, table=0)
    assert entry == (5 | 6 << 16 | 7 << 32), "software write to the link-timing table was lost"
    bench.ltim[101] = (5, 6, 7)
    # Write the link timing in the cycle its grant is accepted
    await RisingEdge(dut.clk)
    dut.grant_valid.value = 1
    dut.grant_llid.value = 100
    dut.grant_gen.value = 1
    dut.grant_length.value = 50
    dut.grant_kind.value = KIND_NORMAL
    dut.ltim_valid.value = 1
    dut.ltim_llid.value = 100
    dut.ltim_rtt.value = 4000
    dut.ltim_laser_on.value = 3
    dut.ltim_laser_off.value = 4
    await RisingEdge(dut.clk)
    dut.grant_valid.value = 0
    dut.ltim_valid.value = 0
    await bench.settle()
    assert any(r["grant"] and r["ltim_valid"] for r in bench.trace[-14:]), \
        "grant was not accepted in the cycle of the write"
    bench.ltim[100] = (4000, 3, 4)
    await bench.grant(101, 1, 50)
    await bench.settle()
    bench.check(PlacementModel(params))
    dut._log.info("link timing forwarded into the placement that met it")
    dog.stop()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset during placements empties the timeline, and the first access after it works."""
    dog, bench, params = await setup(dut)
    await bench.write_ltim(17, RTT_20KM, 8, 8)
    for _ in range(5):
        await bench.grant(17, 1, 300)
    dut.gate_ready.value = 0
    dut.grant_valid.value = 1
    await bench.settle(3)
    dut.rst_n.value = 0
    dut.grant_valid.value = 0
    await reset_again(dut)
    lead, err, cycles = await cfg_access(dut, UNIT_USCHED, REG_LEAD)
    assert not err and lead == LEAD_RESET and cycles <= 2, "first register access after reset failed"
    assert not val(dut.gate_valid) and val(dut.ring_tail) == 0, "GATE or ring survived reset"
    entry, _, _ = await cfg_access(dut, UNIT_USCHED, 17, table=0)
    assert entry == (0 | 32 << 16 | 32 << 32), "link timing not re-initialised"
    dut.gate_ready.value = 1
    bench.trace.clear()
    bench.ltim.clear()
    await bench.grant(17, 1, 300)
    await bench.settle()
    bench.check(PlacementModel(params))
    dut._log.info("timeline restarted cleanly after a reset in mid-traffic")
    dog.stop()


@cocotb.test()
async def test_read_only_writes(dut):
    """Writes to the read-only registers or outside the register map change no register."""
    dog, bench, params = await setup(dut)

    # Leave out NEXT_FREE, which follows local time while no window is placed
    registers = [index for index in range(REG_LEAD, REG_RX_DELAY_1G + 1) if index != REG_NEXT_FREE]
    before = [await reg_read(dut, UNIT_USCHED, index) for index in registers]
    next_free = await reg_read(dut, UNIT_USCHED, REG_NEXT_FREE)
    for index in (REG_NEXT_FREE, REG_RING, REG_RX_DELAY_1G + 1, 0x3FF):
        await cfg_access(dut, UNIT_USCHED, index, write=True, wdata=0xFFFFFFFF)
    after = [await reg_read(dut, UNIT_USCHED, index) for index in registers]
    assert after == before, f"registers {before} became {after} after refused writes"
    moved = (await reg_read(dut, UNIT_USCHED, REG_NEXT_FREE) - next_free) % TIME_MOD
    assert moved < 1000, f"NEXT_FREE moved by {moved} TQ across the refused writes"
    dut._log.info("writes outside the writable registers changed nothing")
    dog.stop()


# Dual-rate upstream


def clock_of(rec):
    """Local time of a trace record in clocks, modulo 5 x 2^32."""
    return (TQ_CLOCKS * rec["now"] + rec["phase"]) % CLOCK_MOD


def observed_spans(bench, results, params):
    """(A, end, rate) of every placed window as its GATE request gives it."""
    spans = []
    for _, expect, qi in results:
        q_llid, _, q_start, q_len, _, q_kind, _ = bench.trace[qi]["gate"]
        if q_kind == KIND_DISCOVERY:
            win_start, occupied = q_start, q_len + params.max_rtt
        else:
            win_start, occupied = tq_add(q_start, bench.ltim[q_llid][0]), q_len
        spans.append((win_start, tq_add(win_start, occupied), bench.trace[qi]["gate_rate"]))
    return spans


async def wait_for_clock(bench, clock, slack=20):
    """Run until local time is past the clock given."""
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        now_clock = (TQ_CLOCKS * val(dut.now_tq) + val(dut.now_phase)) % CLOCK_MOD
        diff = (now_clock - clock) % CLOCK_MOD
        if slack < diff < CLOCK_MOD // 2:
            break
    await RisingEdge(dut.clk)


def check_pulses(bench, results):
    """Every window's receive select and strobe, in ring order at the model's clocks."""
    selects = [(clock_of(r), r["rx_rate"]) for r in bench.trace if r["rx_sel"]]
    expect = [(e.rx_select, e.rate) for _, e, _ in results]
    assert len(selects) == len(expect), f"{len(selects)} receive selects for {len(expect)} windows"
    for index, (got, want) in enumerate(zip(selects, expect)):
        assert got == want, f"window {index}: receive select (clock, rate) {got}, model {want}"
    strobes = [(clock_of(r), r["burst_rate"]) for r in bench.trace if r["strobe"]]
    expect = [(e.strobe, e.rate) for _, e, _ in results]
    assert len(strobes) == len(expect), f"{len(strobes)} strobes for {len(expect)} windows"
    for index, (got, want) in enumerate(zip(strobes, expect)):
        assert got == want, f"window {index}: strobe (clock, burst_rate) {got}, model {want}"

    # burst_rate changes only with a strobe
    for before, after in zip(bench.trace, bench.trace[1:]):
        if after["burst_rate"] != before["burst_rate"]:
            assert after["strobe"], "burst_rate changed without a strobe"
    return len(selects)


async def place_mix(bench, rng, llids, count, disc_share=0.06, pause_share=0.15):
    """Grant a random mix of normal and discovery windows of both rates."""
    for _ in range(count):
        if rng.random() < disc_share:
            await bench.grant(BCAST_LLID, 0, rng.randrange(5, 100), KIND_DISCOVERY,
                              rate=rng.choice((RATE_10G, RATE_1G)))
        else:
            await bench.grant(rng.choice(llids), rng.randrange(16), rng.randrange(1, 120))
        if rng.random() < pause_share:
            await bench.settle(rng.randrange(50, 3000))
    await bench.settle()


@cocotb.test()
async def test_dual_rate_registers(dut):
    """The dual-rate registers and bit 48 of the link timing reset, write and read back."""
    dog, bench, params = await setup(dut)
    expect = {REG_SYNC_1G: 53, REG_BURST_LEAD_1G: 36, REG_RX_DELAY_10G: 0, REG_RX_DELAY_1G: 653}
    for index, value in expect.items():
        got = await reg_read(dut, UNIT_USCHED, index)
        assert got == value, f"register {index} resets to {got}, expected {value}"
    assert val(dut.burst_rate) == RATE_10G, "burst_rate is not 10 Gb/s after reset"
    assert (val(dut.rx_delay_1g_clocks), val(dut.rx_delay_1g_tq), val(dut.rx_delay_1g_phase)) == \
        (653, 130, 3), "rx_delay does not carry the reset value of the 1 Gb/s D"
    assert (val(dut.rx_delay_10g_clocks), val(dut.rx_delay_10g_tq),
            val(dut.rx_delay_10g_phase)) == (0, 0, 0), "rx_delay of 10 Gb/s is not 0"
    dut._log.info("dual-rate registers reset to the host page values")

    rng = random.Random(48)
    for _ in range(4):
        values = {REG_SYNC_1G: rng.randrange(1 << 16), REG_BURST_LEAD_1G: rng.randrange(1 << 16),
                  REG_RX_DELAY_10G: rng.randrange(1 << 14), REG_RX_DELAY_1G: rng.randrange(1 << 14)}
        for index, value in values.items():
            width = 14 if index in (REG_RX_DELAY_10G, REG_RX_DELAY_1G) else 16
            await reg_write(dut, UNIT_USCHED, index, value | rng.randrange(1 << (32 - width)) << width)
        for index, value in values.items():
            got = await reg_read(dut, UNIT_USCHED, index)
            assert got == value, f"register {index} reads {got:#x} after writing {value:#x}"
    dut._log.info("dual-rate registers read back their fields")

    # Bit 48 of the link timing, from reset, from ltim and from software
    for llid in (0, 300, 511):
        entry, err, _ = await cfg_access(dut, UNIT_USCHED, llid, table=0)
        assert not err and entry >> 48 == 0, f"llid {llid} resets to rate {entry >> 48}"
    await bench.write_ltim(300, 1234, 7, 9, RATE_1G)
    entry, _, _ = await cfg_access(dut, UNIT_USCHED, 300, table=0)
    assert entry == (1234 | 7 << 16 | 9 << 32 | 1 << 48), f"ltim.rate not written: {entry:#x}"
    word = 11 | 12 << 16 | 13 << 32 | 1 << 48
    await cfg_access(dut, UNIT_USCHED, 301, write=True, wdata=word, table=0)
    entry, _, _ = await cfg_access(dut, UNIT_USCHED, 301, table=0)
    assert entry == word, f"software write of the rate bit read back as {entry:#x}"
    await cfg_access(dut, UNIT_USCHED, 301, write=True, wdata=word & ~(1 << 48), table=0)
    entry, _, _ = await cfg_access(dut, UNIT_USCHED, 301, table=0)
    assert entry == word & ~(1 << 48), "rate bit did not clear"
    dut._log.info("bit 48 of the link timing follows ltim.rate and software")
    dog.stop()


@cocotb.test()
async def test_rx_delay_split(dut):
    """rx_delay gives D as whole TQ and remaining clocks three clocks after each write."""
    dog, bench, params = await setup(dut)
    rng = random.Random(5)
    sweep = [0, 1, 4, 5, 6, 9, 10, 653, 654, 655, 656, 657, 4095, 8191, 16379, 16380, 16383]
    sweep += [rng.randrange(1 << 14) for _ in range(20)]
    for index, delay in enumerate(sweep):
        other = sweep[-1 - index]
        await reg_write(dut, UNIT_USCHED, REG_RX_DELAY_10G, delay)
        await reg_write(dut, UNIT_USCHED, REG_RX_DELAY_1G, other)
        for _ in range(3):
            await RisingEdge(dut.clk)
        await ReadOnly()
        for name, value in (("10g", delay), ("1g", other)):
            got = (val(getattr(dut, f"rx_delay_{name}_clocks")), val(getattr(dut, f"rx_delay_{name}_tq")),
                   val(getattr(dut, f"rx_delay_{name}_phase")))
            want = (value,) + tuple(delay_parts(value))
            assert got == want, f"D {value} at {name}: rx_delay {got}, expected {want}"
        await RisingEdge(dut.clk)

    # Time the update from the cycle the write is taken
    await RisingEdge(dut.clk)
    dut.cfg_valid.value = 1
    dut.cfg_unit.value = UNIT_USCHED
    dut.cfg_is_table.value = 0
    dut.cfg_index.value = REG_RX_DELAY_1G
    dut.cfg_write.value = 1
    dut.cfg_wdata.value = 16383
    taken = None
    for cycle in range(40):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if taken is None and val(dut.cfg_ack):
            taken = cycle
        if val(dut.rx_delay_1g_clocks) == 16383:
            changed = cycle
            break
        if taken is not None:
            await RisingEdge(dut.clk)
            dut.cfg_valid.value = 0
    else:
        raise AssertionError("rx_delay never took the new D")
    await RisingEdge(dut.clk)
    dut.cfg_valid.value = 0
    assert (val(dut.rx_delay_1g_tq), val(dut.rx_delay_1g_phase)) == (3276, 3)
    dut._log.info("swept %d values of D; the split follows %d cycles after the acknowledge",
                  len(sweep), changed - taken)
    assert changed - taken <= 3, f"rx_delay took {changed - taken} cycles after the acknowledge"

    # Check that the receive select of each rate follows A by the D now written
    params.rx_delay_10g, params.rx_delay_1g = 1203, 657
    await reg_write(dut, UNIT_USCHED, REG_RX_DELAY_10G, params.rx_delay_10g)
    await reg_write(dut, UNIT_USCHED, REG_RX_DELAY_1G, params.rx_delay_1g)
    await bench.write_ltim(3, RTT_2KM, 4, 4, RATE_10G)
    await bench.write_ltim(4, RTT_2KM, 4, 4, RATE_1G)
    for llid in (3, 4, 3, 4):
        await bench.grant(llid, 0, 40)
    await bench.settle()
    results = bench.check(PlacementModel(params))
    await wait_for_clock(bench, results[-1][1].rx_select)
    pulses = check_pulses(bench, results)
    dut._log.info("%d receive selects at A + D with D of %d and %d clocks", pulses,
                  params.rx_delay_10g, params.rx_delay_1g)
    dog.stop()


@cocotb.test()
async def test_rate_change_gap(dut):
    """Per-rate sync time and length, and the gap after a window of the other rate."""
    dog, bench, params = await setup(dut, lead=400, sync=20, sync_1g=53)
    await bench.write_ltim(10, RTT_20KM, 8, 6, RATE_10G)
    await bench.write_ltim(11, RTT_2KM, 12, 9, RATE_1G)
    await bench.write_ltim(12, 300, 3, 4, RATE_1G)
    sequence = [10, 11, 10, 10, 11, 12, 10, 11, 11, 10]
    for llid in sequence:
        await bench.grant(llid, 1, 700)
    await bench.grant(BCAST_LLID, 0, 100, KIND_DISCOVERY, rate=RATE_1G)
    await bench.grant(BCAST_LLID, 0, 100, KIND_DISCOVERY, rate=RATE_10G)
    await bench.settle()
    model = PlacementModel(params)
    results = bench.check(model)
    spans = observed_spans(bench, results, params)
    gaps = []
    for (start, end, rate), (next_start, _, next_rate) in zip(spans, spans[1:]):
        gaps.append((rate, next_rate, tq_diff(next_start, end)))
    assert (RATE_1G, RATE_10G, 131) in gaps, f"no 131 TQ gap after a 1 Gb/s window: {gaps}"
    assert (RATE_10G, RATE_1G, 0) in gaps and (RATE_1G, RATE_1G, 0) in gaps, f"gaps {gaps}"
    for slot, expect, _ in results:
        entry = await bench.read_ring(slot, with_rate=True)
        assert entry == (expect.arrival, expect.ring_length, expect.llid, expect.gen, expect.kind,
                         expect.rate), f"ring slot {slot} holds {entry}, model {expect}"
    assert not fiber_faults(spans, params.delays), "placement invariant broken"
    await wait_for_clock(bench, results[-1][1].rx_select)
    check_pulses(bench, results)
    dut._log.info("gaps at reset D: %s", gaps)

    # Make the 10 Gb/s D the larger, so the gap moves to the other change
    await reg_write(dut, UNIT_USCHED, REG_RX_DELAY_10G, 700)
    await reg_write(dut, UNIT_USCHED, REG_RX_DELAY_1G, 653)
    params.rx_delay_10g = 700
    await bench.settle(8)
    bench.trace.clear()
    for llid in (10, 11, 10, 12):
        await bench.grant(llid, 2, 500)
    await bench.settle()
    results = bench.check(model)
    spans = observed_spans(bench, results, params)
    gaps = [(r, n, tq_diff(b, e)) for (_, e, r), (b, _, n) in zip(spans, spans[1:])]
    assert gaps == [(RATE_10G, RATE_1G, 10), (RATE_1G, RATE_10G, 0), (RATE_10G, RATE_1G, 10)], \
        f"gaps with D of 700 and 653 clocks: {gaps}"
    assert not fiber_faults(spans, params.delays), "placement invariant broken"
    await wait_for_clock(bench, results[-1][1].rx_select)
    check_pulses(bench, results)
    dut._log.info("gaps with the 10 Gb/s D larger: %s", gaps)
    dog.stop()


async def run_mix(dut, seed, regs, count, wrap=False):
    """512 LLIDs up to 20 km with random rates and guards, checked against the model."""
    regs.setdefault("max_rtt", 1500)
    dog, bench, params = await setup(dut, **regs)
    rng = random.Random(seed)
    llids = rng.sample(range(512), 96)
    for llid in llids:
        await bench.write_ltim(llid, rng.randrange(RTT_20KM + 1), rng.randrange(1, 40),
                               rng.randrange(1, 40), rng.choice((RATE_10G, RATE_1G)))
    dut._log.info("link timing written for %d LLIDs of both rates", len(llids))
    if wrap:
        await load_time(dut, 0x8000_0000)
        await bench.settle(3)
        await load_time(dut, TIME_MOD - 30000)
        dut._log.info("local time loaded 30000 TQ before the wrap")
    await place_mix(bench, rng, llids, count)
    model = PlacementModel(params)
    results = bench.check(model)
    spans = observed_spans(bench, results, params)
    faults = fiber_faults(spans, params.delays)
    assert not faults, f"placement invariants broken: {faults[:4]}"
    changes = sum(1 for a, b in zip(spans, spans[1:]) if a[2] != b[2])
    assert changes > count // 8, f"only {changes} rate changes in {count} windows"
    gapped = sum(1 for _, e, _ in results if e.gap)
    for slot, expect, _ in results[-40:]:
        entry = await bench.read_ring(slot, with_rate=True)
        assert entry == (expect.arrival, expect.ring_length, expect.llid, expect.gen, expect.kind,
                         expect.rate), f"ring slot {slot} holds {entry}, model {expect}"

    assert val(dut.timeline_end) == model.next_free, "timeline_end is not the model's next_free"

    # Free every slot, as withdrawn windows would be, before their selects come
    dut.ring_head.value = val(dut.ring_tail)
    await wait_for_clock(bench, results[-1][1].rx_select)
    pulses = check_pulses(bench, results)
    dut._log.info("%d windows, %d rate changes, %d gaps, %d receive selects and strobes",
                  len(results), changes, gapped, pulses)
    dog.stop()
    return bench, results


@cocotb.test()
async def test_dual_rate_mix(dut):
    """Mixed rates, guards and discovery windows of both rates at 512 LLIDs and 20 km."""
    await run_mix(dut, 77, {"sync": 24, "sync_1g": 53, "burst_lead": 64, "burst_lead_1g": 90},
                  160)


@cocotb.test()
async def test_dual_rate_invariants(dut):
    """Both placement invariants over random D and guards, the 10 Gb/s D the larger."""
    await run_mix(dut, 91, {"sync": 3, "sync_1g": 40, "lead": LEAD_RESET, "rx_delay_10g": 1203,
                            "rx_delay_1g": 17, "burst_lead": 30, "burst_lead_1g": 30}, 160)


@cocotb.test()
async def test_dual_rate_wrap(dut):
    """Windows of both rates, receive selects and strobes across the 2^32 TQ wrap."""
    bench, results = await run_mix(dut, 232, {"rx_delay_10g": 333}, 140, wrap=True)
    starts = [expect.win_start for _, expect, _ in results]
    assert any(s < 0x1000_0000 for s in starts) and any(s > 0xF000_0000 for s in starts), \
        "the windows did not straddle the wrap"
    rates = {expect.rate for _, expect, _ in results if expect.win_start > 0xF000_0000}
    assert rates == {RATE_10G, RATE_1G}, "both rates did not come before the wrap"


@cocotb.test()
async def test_strobe_order_two_leads(dut):
    """burst_rate, and a strobe due before the previous one fires in the cycle after it."""
    dog, bench, params = await setup(dut, burst_lead=20, burst_lead_1g=400, sync=1, sync_1g=1,
                                     rx_delay_1g=0)
    await bench.write_ltim(1, 100, 1, 1, RATE_10G)
    await bench.write_ltim(2, 100, 1, 1, RATE_1G)
    for llid in (1, 2, 1, 2, 1, 2, 1, 2):
        await bench.grant(llid, 0, 30)
    await bench.settle()
    model = PlacementModel(params)
    results = bench.check(model)
    await wait_for_clock(bench, results[-1][1].rx_select)
    check_pulses(bench, results)
    forced = sum(1 for (_, a, _), (_, b, _) in zip(results, results[1:])
                 if b.strobe == (a.strobe + 1) % CLOCK_MOD)
    assert forced >= 3, f"only {forced} strobes were forced behind the previous one"
    dut._log.info("%d strobes in window order, %d of them forced one cycle behind", len(results),
                  forced)
    dog.stop()


# Timeline after a load of local time

@cocotb.test()
async def test_time_load_moves_timeline(dut):
    """next_free takes the loaded time, back or forward, and windows follow the new time."""
    dog, bench, params = await setup(dut)
    await bench.write_ltim(9, RTT_2KM, 16, 16)
    for step, name in ((-7974, "back"), (7974, "forward"), (-(1 << 23), "back")):
        for _ in range(20):
            await bench.grant(9, 1, 1000)
        await bench.settle()
        now = val(dut.now_tq)
        ahead = tq_diff(val(dut.timeline_end), now)
        assert ahead > 10000, f"the timeline ran only {ahead} TQ ahead before the load"
        loaded = (now + step) % TIME_MOD
        await load_time(dut, loaded)
        await bench.settle(2)
        now = val(dut.now_tq)
        left = tq_diff(val(dut.timeline_end), now)
        dut._log.info("loaded %d TQ %s with the timeline %d TQ ahead: next_free now %d TQ ahead",
                      abs(step), name, ahead, left)
        assert 0 <= left <= 1, \
            f"next_free is {left} TQ from local time after a load {abs(step)} TQ {name}"

        # The next window is placed against the loaded time alone
        bench.trace.clear()
        model = PlacementModel(params)
        model.next_free = loaded
        await bench.grant(9, 1, 100)
        await bench.settle()
        bench.check(model)
        assert val(dut.timeline_end) == model.next_free, "timeline_end is not the model's"
    dog.stop()


# Strobes forced late

STROBE_AFTER_STROBE = 3
STROBE_AFTER_PLACE = 8


def check_strobe_bound(bench, results, lead_of):
    """Every strobe against its time and the forced-strobe bound of the timeline page.

    Returns the number of forced strobes that followed a forced one."""
    trace = bench.trace
    base = clock_of(trace[0])
    for index, rec in enumerate(trace):
        assert clock_of(rec) == (base + index) % CLOCK_MOD, "local time did not run freely"
    fires = [i for i, r in enumerate(trace) if r["strobe"]]
    assert len(fires) == len(results), f"{len(fires)} strobes for {len(results)} windows"
    previous = None
    forced_before = False
    chained = 0
    worst = 0
    for fire, (_, expect, first) in zip(fires, results):
        nominal = (TQ_CLOCKS * expect.win_start - lead_of(expect.rate) - base) % CLOCK_MOD
        if nominal > CLOCK_MOD // 2:
            nominal -= CLOCK_MOD
        placed = first - 1
        low = nominal if previous is None else max(nominal, previous + 1)
        high = max(nominal, placed + STROBE_AFTER_PLACE)
        if previous is not None:
            high = max(high, previous + STROBE_AFTER_STROBE)
        forced = previous is not None and nominal <= previous
        if forced and forced_before:
            chained += 1
        if fire > nominal:
            worst = max(worst, fire - max(placed, previous if previous is not None else placed))
        assert low <= fire <= high, \
            f"strobe of the window at A {expect.win_start:#x} rate {expect.rate} in cycle " \
            f"{fire}, expected {low} to {high} (nominal {nominal}, previous strobe {previous}, " \
            f"placed {placed})"
        previous = fire
        forced_before = forced
    return chained, worst


@cocotb.test()
async def test_strobe_chain_bound(dut):
    """A long run of strobes forced late, and windows placed inside their lead, keep the bound."""
    dog, bench, params = await setup(dut, lead=250, burst_lead=20, burst_lead_1g=1500, sync=1,
                                     sync_1g=1,
                                     rx_delay_1g=0)
    await bench.write_ltim(1, 2000, 1, 1, RATE_10G)
    await bench.write_ltim(2, 2000, 1, 1, RATE_1G)
    await bench.write_ltim(3, 0, 1, 1, RATE_1G)
    bench.trace.clear()

    # Short 1 Gb/s windows behind 10 Gb/s ones, all due by the first forced strobe
    for llid in [1] * 6 + [2] * 40 + [1] * 6 + [2] * 12 + [1] * 4:
        await bench.grant(llid, 0, 5)
    await bench.settle(16000)
    dut._log.info("68 windows placed 2,250 TQ ahead and strobed")

    # 1 Gb/s windows at zero RTT, placed less than the 1 Gb/s lead ahead, some back to back
    rng = random.Random(17)
    for llid in (3, 3, 3, 3, 3, 3, 3, 3):
        await bench.grant(llid, 0, 5)
        await bench.settle(rng.randrange(0, 40))
    await bench.settle(2000)
    results = bench.check(PlacementModel(params))
    lead_of = params.strobe_lead
    chained, worst = check_strobe_bound(bench, results, lead_of)
    dut._log.info("%d strobes forced behind a forced one, latest %d cycles after the previous "
                  "strobe or the placement", chained, worst)
    assert chained >= 30, f"only {chained} strobes were forced behind a forced one"
    dog.stop()


# Strobes at the reset values

LASER_FLOOR = 8


@cocotb.test()
async def test_reset_leads_keep_previous_burst(dut):
    """At the reset values no strobe comes before the previous window's last data."""
    dog, bench, params = await setup(dut)

    # Write link timing as gep_mpcp does with the reset LASER floor
    links = {40: (RTT_2KM, 8, RATE_10G), 41: (625, 8, RATE_1G), 42: (300, 12, RATE_10G),
             43: (0, 10, RATE_1G)}
    for llid, (rtt, laser_on, rate) in links.items():
        await bench.write_ltim(llid, rtt, laser_on, LASER_FLOOR, rate)

    # Open with the farthest link, so every later window follows the previous one
    rng = random.Random(85)
    sequence = [40] + [rng.choice(list(links)) for _ in range(31)]
    grants = [(llid, rng.randrange(5, 120)) for llid in sequence]
    for llid, length in grants:
        await bench.grant(llid, 1, length)
    await bench.settle()
    results = bench.check(PlacementModel(params))
    windows = [expect for _, expect, _ in results]
    dut._log.info("%d windows placed with every register at its reset value", len(windows))

    # Check that every window after the first is placed back to back
    pairs = {}
    for previous, window in zip(windows, windows[1:]):
        assert tq_diff(window.win_start, previous.end) == window.gap, \
            f"window at A {window.win_start:#x} is not placed right after the previous one"
        key = (previous.rate, window.rate)
        pairs[key] = pairs.get(key, 0) + 1
    assert len(pairs) == 4 and min(pairs.values()) >= 3, f"rate pairs {pairs}"

    # Find the data span of every window at the receiver, in clocks
    spans = []
    for (llid, length), window in zip(grants, windows):
        _, laser_on, rate = links[llid]
        first = tq_add(window.win_start, laser_on + params.sync_tq(rate))
        spans.append((TQ_CLOCKS * first % CLOCK_MOD,
                      TQ_CLOCKS * tq_add(first, length) % CLOCK_MOD))
    await wait_for_clock(bench, spans[-1][0])

    # Check each strobe against the previous data and its own first data
    strobes = [clock_of(rec) for rec in bench.trace if rec["strobe"]]
    assert len(strobes) == len(windows), f"{len(strobes)} strobes for {len(windows)} windows"
    margins = []
    for index, strobe in enumerate(strobes):
        first_data = spans[index][0]
        assert clock_diff(first_data, strobe) > 0, \
            f"window {index}: strobe at clock {strobe}, not before its first data at {first_data}"
        if index:
            last_data = spans[index - 1][1]
            margin = clock_diff(strobe, last_data)
            assert margin >= 0, \
                f"window {index}: strobe at clock {strobe}, {-margin} clocks before the last " \
                f"data of the previous window at {last_data}"
            margins.append(margin)
    dut._log.info("%d strobes, none before the previous window's data ended (least margin %d "
                  "clocks), rate pairs %s", len(strobes), min(margins), pairs)
    dog.stop()
