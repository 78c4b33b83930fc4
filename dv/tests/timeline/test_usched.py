"""Unit tests of the upstream timeline (gep_usched) at 512 LLIDs and 20 km."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from timeline_bench import (UNIT_USCHED, cfg_access, load_time, peek, reg_read, reg_write,
                            reset_again, start, val)
from model.mpcp import BCAST_LLID, TIME_MOD, tq_diff
from model.timeline import KIND_DISCOVERY, KIND_NORMAL, PlacementModel, PlacementParams

IDLE_INPUTS = ["grant_valid", "grant_llid", "grant_gen", "grant_length", "grant_kind",
               "gate_ready", "ltim_valid", "ltim_llid", "ltim_rtt", "ltim_laser_on",
               "ltim_laser_off", "ring_rd_en", "ring_rd_slot", "ring_head"]

RTT_20KM = 12500
RTT_2KM = 1250

REG_LEAD, REG_SYNC, REG_MAX_RTT, REG_ONU_PROC, REG_GATE, REG_BURST_LEAD, REG_DISC_LASER = range(7)
REG_NEXT_FREE, REG_RING = 7, 8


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
            })

    async def write_ltim(self, llid, rtt, laser_on, laser_off):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.ltim_valid.value = 1
        dut.ltim_llid.value = llid
        dut.ltim_rtt.value = rtt
        dut.ltim_laser_on.value = laser_on
        dut.ltim_laser_off.value = laser_off
        await RisingEdge(dut.clk)
        dut.ltim_valid.value = 0
        await ReadOnly()
        assert val(dut.ltim_ack), "ltim_ack did not follow the write by one cycle"
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not val(dut.ltim_ack), "ltim_ack is longer than one cycle"
        self.ltim[llid] = (rtt, laser_on, laser_off)
        await RisingEdge(dut.clk)

    async def grant(self, llid, gen, length, kind=KIND_NORMAL, limit=20_000):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.grant_valid.value = 1
        dut.grant_llid.value = llid
        dut.grant_gen.value = gen
        dut.grant_length.value = length
        dut.grant_kind.value = kind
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

    async def read_ring(self, slot):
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
            rtt, laser_on, laser_off = self.ltim.get(llid, (0, 32, 32))
            expect = model.place(sample, llid, gen, length, kind, rtt, laser_on, laser_off)
            q_llid, q_gen, q_start, q_len, q_deadline, q_kind, q_slot = qrec["gate"]
            assert (q_llid, q_gen, q_kind) == (llid, gen, kind), "GATE names the wrong grant"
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
    params = PlacementParams(**regs)
    for index, name in ((REG_LEAD, "lead"), (REG_SYNC, "sync"), (REG_MAX_RTT, "max_rtt"),
                        (REG_ONU_PROC, "onu_proc"), (REG_GATE, "gate"),
                        (REG_BURST_LEAD, "burst_lead")):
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
    expect = {REG_LEAD: 185, REG_SYNC: 32, REG_MAX_RTT: RTT_20KM, REG_ONU_PROC: 64, REG_GATE: 5,
              REG_BURST_LEAD: 64, REG_DISC_LASER: 32 | 32 << 16}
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
    worst_wait = 4 * 25 + 442 + 4 + 8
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
    assert not err and lead == 185 and cycles <= 2, "first register access after reset failed"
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
    registers = [index for index in range(REG_LEAD, REG_RING + 1) if index != REG_NEXT_FREE]
    before = [await reg_read(dut, UNIT_USCHED, index) for index in registers]
    next_free = await reg_read(dut, UNIT_USCHED, REG_NEXT_FREE)
    for index in (REG_NEXT_FREE, REG_RING, REG_RING + 1, 0x3FF):
        await cfg_access(dut, UNIT_USCHED, index, write=True, wdata=0xFFFFFFFF)
    after = [await reg_read(dut, UNIT_USCHED, index) for index in registers]
    assert after == before, f"registers {before} became {after} after refused writes"
    moved = (await reg_read(dut, UNIT_USCHED, REG_NEXT_FREE) - next_free) % TIME_MOD
    assert moved < 1000, f"NEXT_FREE moved by {moved} TQ across the refused writes"
    dut._log.info("writes outside the writable registers changed nothing")
    dog.stop()
