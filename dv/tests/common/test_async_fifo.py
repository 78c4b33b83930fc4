"""Asynchronous FIFO from the GMII receive clock into the core clock."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from env.unit_bench import seed, val

WR_PERIOD_PS = 8000
RD_PERIOD_PS = 3200
DEPTH = 4
GMII_SPACING = 4
CORE_SPACING = 10
RESET_RELEASE_CLOCKS = 2
LATENCY_MIN = 3
LATENCY_MAX = 4


def now_ps():
    return round(get_sim_time("ps"))


class FifoBench:
    """Two free-running clocks, a writer, a reader and an in-order scoreboard."""

    def __init__(self, dut, phase_ps, name):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(f"{seed()}-{name}")
        self.phase_ps = phase_ps
        self.expected = deque()
        self.epoch = 0
        self.sequence = 0
        self.sent = 0
        self.received = 0
        self.accepted = 0
        self.refused = 0
        self.full_seen = 0
        self.latencies = {}
        self.rd_edges = deque(maxlen=16)
        self.errors = []

        # Traffic settings, changed by the tests while running
        self.write_mode = "idle"
        self.write_gap = GMII_SPACING
        self.write_chance = 1.0
        self.ignore_full = False
        self.read_mode = "core"
        self.read_chance = 1.0

    def check(self, cond, msg):
        if not cond:
            self.log.error(msg)
            self.errors.append(msg)

    def finish(self):
        self.log.info(f"{self.accepted} words accepted, {self.received} received, "
                      f"{self.refused} refused, full seen in {self.full_seen} write clocks, "
                      f"latency in read clocks {dict(sorted(self.latencies.items()))}")
        assert not self.errors, f"{len(self.errors)} checks failed, first: {self.errors[0]}"

    async def start(self):
        dut = self.dut
        dut.wr_en.value = 0
        dut.wr_data.value = 0
        dut.wr_ctrl.value = 0
        dut.rd_pop.value = 0
        dut.wr_rst_n.value = 0
        dut.rd_rst_n.value = 0

        # Start the clocks with the read clock shifted by the phase
        self.log.info(f"read clock {self.phase_ps} ps after the write clock")
        cocotb.start_soon(Clock(dut.wr_clk, WR_PERIOD_PS, unit="ps", impl="gpi").start())
        if self.phase_ps:
            await Timer(self.phase_ps, unit="ps")
        cocotb.start_soon(Clock(dut.rd_clk, RD_PERIOD_PS, unit="ps", impl="gpi").start())

        # Release each reset just after its own clock edge
        await Timer(5 * WR_PERIOD_PS, unit="ps")
        await self.release("wr")
        await self.release("rd")
        for _ in range(RESET_RELEASE_CLOCKS + 1):
            await RisingEdge(dut.wr_clk)
        await ReadOnly()
        assert val(dut.wr_full) == 0 and val(dut.rd_valid) == 0, "FIFO not empty after power-up"
        cocotb.start_soon(self.writer())
        cocotb.start_soon(self.reader())
        cocotb.start_soon(self.valid_monitor())
        await RisingEdge(dut.wr_clk)

    # Reset control

    def clear_edges(self, time_ps):
        """Move a time off every clock edge, so no reset change meets an edge."""
        while True:
            wr_offset = time_ps % (WR_PERIOD_PS // 2)
            rd_offset = (time_ps - self.phase_ps) % (RD_PERIOD_PS // 2)
            if min(wr_offset, WR_PERIOD_PS // 2 - wr_offset) > 2 and \
                    min(rd_offset, RD_PERIOD_PS // 2 - rd_offset) > 2:
                return time_ps
            time_ps += 3

    async def assert_reset(self, side):
        """Assert one reset off the clock edges and drop every word not yet read."""
        target = self.clear_edges(now_ps() + 1)
        await Timer(target - now_ps(), unit="ps")
        getattr(self.dut, f"{side}_rst_n").value = 0
        self.epoch += 1
        self.expected.clear()

        # Check that both sides went into reset at once
        await ReadOnly()
        self.check(val(self.dut.rd_valid) == 0, f"{side} reset: rd_valid still high")
        self.check(val(self.dut.wr_full) == 1, f"{side} reset: wr_full low during reset")

    async def release(self, side):
        clock = getattr(self.dut, f"{side}_clk")
        await RisingEdge(clock)
        await Timer(100, unit="ps")
        getattr(self.dut, f"{side}_rst_n").value = 1

    # Writer

    def next_word(self):
        data = (self.rng.getrandbits(16) << 16) | (self.sequence & 0xFFFF)
        self.sequence += 1
        return data, self.rng.getrandbits(4)

    def want_write(self, since_last):
        if self.write_mode == "idle":
            return False
        if self.write_mode == "gmii":
            return since_last >= self.write_gap and self.rng.random() < self.write_chance
        if self.write_mode == "burst":
            return self.rng.random() < self.write_chance
        return True

    async def writer(self):
        dut = self.dut
        since_last = GMII_SPACING
        while True:
            await FallingEdge(dut.wr_clk)
            since_last += 1
            full = val(dut.wr_full)
            self.full_seen += full
            write = self.want_write(since_last) and (self.ignore_full or not full)
            word = self.next_word() if write else (0, 0)
            dut.wr_en.value = int(write)
            dut.wr_data.value = word[0]
            dut.wr_ctrl.value = word[1]
            epoch = self.epoch

            # Check the drop flag against the word offered
            await Timer(1, unit="ps")
            self.check(val(dut.wr_drop) == int(write and full),
                       f"wr_drop {val(dut.wr_drop)} with wr_en {int(write)} wr_full {full}")

            # Count the word at the edge that stores it
            await RisingEdge(dut.wr_clk)
            if not write:
                continue
            since_last = 0
            if full or epoch != self.epoch:
                self.refused += 1
                continue
            self.accepted += 1
            self.expected.append((word, now_ps()))

    # Reader

    def want_pop(self, since_last):
        if self.read_mode == "stall":
            return False
        if self.read_mode == "core":
            return since_last >= CORE_SPACING
        return self.rng.random() < self.read_chance

    async def reader(self):
        dut = self.dut
        since_last = CORE_SPACING
        while True:
            await FallingEdge(dut.rd_clk)
            since_last += 1
            pop = val(dut.rd_valid) == 1 and self.want_pop(since_last)
            dut.rd_pop.value = int(pop)
            if not pop:
                continue
            since_last = 0
            word = (val(dut.rd_data), val(dut.rd_ctrl))
            if not self.expected:
                self.check(False, f"stale or extra word {word[0]:#010x}/{word[1]:x}")
                continue
            (want, _) = self.expected.popleft()
            self.received += 1
            self.check(word == want, f"word {self.received}: got {word[0]:#010x}/{word[1]:x}, "
                                     f"expected {want[0]:#010x}/{want[1]:x}")

    async def valid_monitor(self):
        """Measure read clocks from the storing write edge to rd_valid rising."""
        dut = self.dut
        previous = 0
        while True:
            await RisingEdge(dut.rd_clk)
            self.rd_edges.append(now_ps())
            await ReadOnly()
            valid = val(dut.rd_valid)
            self.check(not valid or self.expected, "rd_valid high with no word written")
            if valid and not previous and self.expected:
                written = self.expected[0][1]
                edges = sum(1 for edge in self.rd_edges if edge > written)
                self.latencies[edges] = self.latencies.get(edges, 0) + 1
                self.check(LATENCY_MIN <= edges <= LATENCY_MAX,
                           f"rd_valid rose {edges} read clocks after the write")
            previous = valid

    # Helpers for the tests

    async def wr_clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.wr_clk)

    async def drain(self, limit=400):
        """Read everything out and check that nothing is left behind."""
        self.write_mode = "idle"
        self.read_mode = "random"
        self.read_chance = 1.0
        await self.wr_clocks(limit)
        self.check(not self.expected, f"{len(self.expected)} words never arrived")
        self.check(val(self.dut.rd_valid) == 0, "rd_valid still high after the drain")

    async def check_capacity(self, what):
        """Fill with the reader stalled and count the words taken before full."""
        self.read_mode = "stall"
        before = self.accepted
        self.write_mode = "burst"
        self.write_chance = 1.0
        await self.wr_clocks(3 * DEPTH + 8)
        self.write_mode = "idle"
        taken = self.accepted - before
        self.check(taken == DEPTH, f"{what}: {taken} words taken before full, expected {DEPTH}")
        self.check(val(self.dut.wr_full) == 1, f"{what}: wr_full low with {taken} words stored")
        await self.drain()


async def gmii_traffic(dut, phase_ps, name):
    bench = FifoBench(dut, phase_ps, name)
    await bench.start()

    # Run the word rate of the GMII path into a core-rate reader
    for chance in (1.0, 0.6, 1.0):
        bench.log.info(f"GMII rate, a word every {GMII_SPACING} write clocks with chance {chance}")
        bench.write_mode = "gmii"
        bench.write_chance = chance
        await bench.wr_clocks(1500)
    bench.check(bench.full_seen == 0,
                f"the FIFO filled {bench.full_seen} times at the GMII rate with depth {DEPTH}")
    await bench.drain()
    bench.check(bench.received > 800, f"only {bench.received} words went through")
    bench.check(LATENCY_MIN in bench.latencies, "no latency was measured")
    bench.finish()


@cocotb.test()
async def test_gmii_rate_random_phase(dut):
    phase = random.Random(seed()).randrange(RD_PERIOD_PS)
    await gmii_traffic(dut, phase, "random")


@cocotb.test()
async def test_gmii_rate_coincident_edges(dut):
    await gmii_traffic(dut, 0, "coincident")


@cocotb.test()
async def test_gmii_rate_read_edge_just_after(dut):
    await gmii_traffic(dut, 1, "after")


@cocotb.test()
async def test_gmii_rate_read_edge_just_before(dut):
    await gmii_traffic(dut, RD_PERIOD_PS // 2 - 1, "before")


@cocotb.test()
async def test_full_rate_bursts(dut):
    bench = FifoBench(dut, random.Random(seed() + 1).randrange(RD_PERIOD_PS), "bursts")
    await bench.start()
    await bench.check_capacity("first fill")

    # Alternate bursts at the write clock rate with reader speeds
    for burst in range(40):
        bench.write_mode = "burst"
        bench.write_chance = 1.0
        bench.read_mode = "random"
        bench.read_chance = bench.rng.choice([1.0, 0.5, 0.2, 0.05])
        length = bench.rng.randint(4, 60)
        if burst % 10 == 0:
            bench.log.info(f"burst {burst}: {length} write clocks, "
                           f"reader pops with chance {bench.read_chance}")
        await bench.wr_clocks(length)
        bench.write_mode = "idle"
        await bench.wr_clocks(bench.rng.randint(0, 12))
    await bench.drain()
    bench.check(bench.full_seen > 0, "the bursts never filled the FIFO")
    bench.check(bench.refused == 0, f"{bench.refused} words refused with full honoured")
    bench.finish()


@cocotb.test()
async def test_write_when_full_is_refused(dut):
    bench = FifoBench(dut, random.Random(seed() + 2).randrange(RD_PERIOD_PS), "overflow")
    await bench.start()

    # Keep writing into a full FIFO with the reader stalled
    bench.log.info("writing every clock into a full FIFO")
    bench.read_mode = "stall"
    bench.write_mode = "burst"
    bench.write_chance = 1.0
    bench.ignore_full = True
    await bench.wr_clocks(30)
    bench.check(bench.accepted == DEPTH, f"{bench.accepted} words stored, expected {DEPTH}")
    bench.check(bench.refused >= 20, f"only {bench.refused} writes were refused")

    # Read the stored words and mix refused writes into traffic
    bench.log.info("draining, then random traffic that ignores wr_full")
    await bench.drain()
    bench.write_chance = 0.8
    bench.write_mode = "burst"
    bench.read_mode = "random"
    bench.read_chance = 0.3
    await bench.wr_clocks(600)
    await bench.drain()
    bench.finish()


async def reset_in_traffic(dut, side, name):
    bench = FifoBench(dut, random.Random(f"{seed()}-{name}").randrange(RD_PERIOD_PS), name)
    await bench.start()
    other = "rd" if side == "wr" else "wr"
    for trial in range(8):
        # Run traffic that keeps words in flight
        bench.write_mode = "burst" if trial % 2 else "gmii"
        bench.write_chance = 0.9
        bench.read_mode = "random"
        bench.read_chance = 0.3
        await bench.wr_clocks(bench.rng.randint(20, 80))
        in_flight = len(bench.expected)

        # Hold the reset while the writer keeps offering words
        bench.ignore_full = True
        await bench.assert_reset(side)
        bench.log.info(f"trial {trial}: {side} reset with {in_flight} words in flight")
        for _ in range(bench.rng.randint(1, 6)):
            await RisingEdge(getattr(dut, f"{side}_clk"))
            await ReadOnly()
            bench.check(val(dut.rd_valid) == 0, f"rd_valid high during the {side} reset")
            bench.check(val(dut.wr_full) == 1, f"wr_full low during the {side} reset")

        # Offer a word in every write clock from the release on
        bench.write_mode = "every"
        await bench.release(side)
        refused = bench.refused
        accepted = bench.accepted
        for _ in range(10):
            await RisingEdge(dut.wr_clk)
            if bench.accepted > accepted:
                break
        held = bench.refused - refused
        first_edges = RESET_RELEASE_CLOCKS
        bench.check(held == first_edges,
                    f"{held} writes refused after the {side} reset ended, expected {first_edges}")

        # Read out and check both sides came back empty
        bench.write_mode = "idle"
        bench.ignore_full = False
        bench.read_mode = "stall"
        await bench.wr_clocks(2)
        await bench.drain()
        await bench.check_capacity(f"after {side} reset")
        bench.check(val(dut.wr_full) == 0, f"wr_full high after the {side} reset and drain")
        bench.check(val(getattr(dut, f"{other}_rst_n")) == 1, "the other reset moved")
    bench.finish()


@cocotb.test()
async def test_write_reset_mid_traffic(dut):
    await reset_in_traffic(dut, "wr", "wr-reset")


@cocotb.test()
async def test_read_reset_mid_traffic(dut):
    await reset_in_traffic(dut, "rd", "rd-reset")
