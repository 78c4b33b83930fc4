# Top-level bench for both builds

import logging
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource
from cocotbext.eth import XgmiiFrame, XgmiiSource

from env.apb import ApbPort
from env.regmap import RegisterMap, counter_ids
from env.waits import rising_edges, sample
from env.xgmii import XgmiiMonitor

CLOCK_NS = 3.2
CLOCK_PS = 3200
PCLK_NS = 10.0
BROADCAST_LLID = 0x7FFF
EGRESS_ERROR = 1 << 15


class CheckFailure(AssertionError):
    pass


def seed():
    return int(os.environ.get("GEP_SEED", "1"))


def build_dir():
    return Path(os.environ.get("COCOTB_RESULTS_FILE", "results.xml")).resolve().parent


class EgressBeat:
    __slots__ = ("cycle", "data", "keep", "last", "user")

    def __init__(self, cycle, data, keep, last, user):
        self.cycle = cycle
        self.data = data
        self.keep = keep
        self.last = last
        self.user = user


class _NoEgress:
    """Stands in for the sink when the egress port is unknown; tready stays high."""

    pause = False

    def set_pause_generator(self, generator=None):
        pass


class Bench:
    """Clocks, resets, XGMII, AXI4-Stream and APB around gep_olt or gep_onu."""

    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        self.log = logging.getLogger(f"cocotb.{dut._name}.bench")
        self.log.setLevel(logging.INFO)
        self.rng = random.Random(seed())
        self.variant = "onu" if "onu" in dut._name else "olt"
        self.cycle = 0
        self.failures = []
        self.regs = RegisterMap()
        self.counter_id = counter_ids()
        try:
            self.llids = int(dut.LLIDS.value)
        except (AttributeError, ValueError, TypeError):
            self.llids = 512 if self.variant == "olt" else 64

        # Ports
        self.xgmii_rx = XgmiiSource(dut.xgmii_rxd, dut.xgmii_rxc, dut.clk)
        self.xgmii_tx = XgmiiMonitor(dut.xgmii_txd, dut.xgmii_txc)
        self.ingress = None
        self.egress = None
        self.apb = ApbPort(dut)
        for name in ("cocotb.gep_olt.s_axis", "cocotb.gep_olt.m_axis", "cocotb.gep_onu.s_axis",
                     "cocotb.gep_onu.m_axis"):
            logging.getLogger(name).setLevel(logging.WARNING)
        logging.getLogger("cocotb.gep_olt.xgmii_rxd").setLevel(logging.WARNING)
        logging.getLogger("cocotb.gep_onu.xgmii_rxd").setLevel(logging.WARNING)
        self.ingress_handshakes = []
        self.ingress_stalls = []
        self.egress_beats = []
        self.xoff_events = []
        self.has_xoff = hasattr(dut, "xoff_valid")

    def say(self, text):
        self.log.info("[%d] %s", self.cycle, text)

    def record(self, name, value):
        """Append a measured figure to the run's measurement file."""
        with open(build_dir() / "measurements.txt", "a") as out:
            out.write(f"{name} {value} seed {seed()}\n")
        self.say(f"measured {name}: {value}")

    def check(self, condition, text):
        """Record a failed check and go on, so one run reports every mismatch."""
        if not condition:
            self.failures.append(f"cycle {self.cycle}: {text}")
            self.log.error("[%d] CHECK FAILED: %s", self.cycle, text)
        return condition

    def finish(self):
        problems = list(self.xgmii_tx.problems[:10])
        for text in problems:
            self.check(False, f"XGMII: {text}")
        if self.failures:
            raise CheckFailure(f"{len(self.failures)} checks failed, first: {self.failures[0]}")
        self.say("all checks passed")

    # Clocks and monitors

    async def _sample(self):
        """Count clocks and sample every monitored port in one place, so that
        all recorded cycles share one count."""
        dut = self.dut
        reset_seen = False
        edge = RisingEdge(dut.clk)
        s_tvalid, s_tready, s_tlast = dut.s_axis_tvalid, dut.s_axis_tready, dut.s_axis_tlast
        m_tvalid, m_tready, rst_n = dut.m_axis_tvalid, dut.m_axis_tready, dut.rst_n
        xoff_valid = dut.xoff_valid if self.has_xoff else None
        while True:
            await edge
            self.cycle += 1
            # Skip the ports until an edge has seen the reset, because the flops start random
            if not reset_seen:
                reset_seen = sample(rst_n) == 0
                continue
            self.xgmii_tx.sample(self.cycle)
            if sample(s_tvalid) == 1:
                if sample(s_tready) == 1:
                    self.ingress_handshakes.append((self.cycle, int(s_tlast.value)))
                else:
                    self.ingress_stalls.append(self.cycle)
            if self.has_xoff and sample(xoff_valid) == 1:
                self.xoff_events.append((self.cycle, self.known(dut.xoff_llid),
                                         self.known(dut.xoff_state)))
            if sample(m_tvalid) == 1 and sample(m_tready) == 1:
                self.egress_beats.append(EgressBeat(
                    self.cycle, self.known(dut.m_axis_tdata), self.known(dut.m_axis_tkeep) or 0,
                    self.known(dut.m_axis_tlast) or 0, self.known(dut.m_axis_tuser) or 0))

    def known(self, signal):
        """Value of a signal sampled with a valid, or None with a failed check if unknown."""
        value = signal.value
        if value.is_resolvable:
            return int(value)
        if len(self.failures) < 50:
            self.check(False, f"{signal._name} is X or Z while its valid is high")
        return None

    def drive_inputs(self):
        """Drive every input to its idle value, resets asserted."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.presetn.value = 0
        dut.mdio_i.value = 1
        dut.s_axis_tvalid.value = 0
        dut.m_axis_tready.value = 1
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, name).value = 0

        # Hold the OLT's GMII side in reset with its clock stopped, because these
        # tests use the 10 Gb/s upstream only and a floating GMII reset leaves
        # the FIFO of a netlist unknown
        if hasattr(dut, "gmii_rx_rst_n"):
            for name in ("gmii_rx_rst_n", "gmii_rx_clk", "gmii_rxd", "gmii_rx_dv", "gmii_rx_er"):
                getattr(dut, name).value = 0

    async def start(self):
        dut = self.dut

        # Drive every input before the clocks start
        self.drive_inputs()
        await Timer(1, "ns")

        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
        cocotb.start_soon(Clock(dut.pclk, PCLK_NS, unit="ns", impl="gpi").start())
        cocotb.start_soon(self._sample())
        self.say(f"{self.variant} build, {self.llids} LLIDs, seed {seed()}")

    async def reset(self, ready_limit=40000):
        """Both resets, then wait until the core reports ready."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await ClockCycles(dut.clk, 20)
        dut.presetn.value = 1
        dut.rst_n.value = 1
        await self.wait_ready(ready_limit)

    async def wait_ready(self, limit=40000):
        address = self.regs.address("HOST_READY")
        first = self.cycle
        result = None
        while self.cycle - first < limit:
            result = await self.apb.access(address)
            if result and result.error is False and result.data is not None and result.data & 1:
                self.say(f"core ready after {self.cycle - first} clocks")
                await self.attach_streams()
                return self.cycle - first
            await ClockCycles(self.dut.clk, 64)
        raise CheckFailure(f"core not ready within {limit} clocks of reset, last HOST_READY "
                           f"access {result}")

    async def attach_streams(self):
        """Start the AXI4-Stream models once the ports carry known values.

        A port that still shows X fails the test but leaves the other port
        usable, so the rest of the test still runs."""
        dut = self.dut
        await RisingEdge(dut.clk)
        if self.ingress is None:
            if dut.s_axis_tready.value.is_resolvable:
                self.ingress = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk)
            else:
                self.check(False, "s_axis_tready is X or Z after the core is ready")
        if self.egress is None:
            if dut.m_axis_tvalid.value.is_resolvable:
                self.egress = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk)
            else:
                self.check(False, "m_axis_tvalid is X or Z after the core is ready")
                self.egress = _NoEgress()

    async def close_ingress(self):
        """Send the one-beat frame that the ingress discards after every core reset.

        The ingress cannot tell a frame start from the middle of a frame cut by
        the reset, so it drops everything up to the first TLAST after
        initialization. A host closes that window with a frame of its own."""
        if self.ingress is None:
            return
        mark = len(self.ingress_handshakes)
        user = BROADCAST_LLID if self.variant == "olt" else 0
        await self.ingress.send(AxiStreamFrame(b"\x00" * 4, tuser=user))
        await self.wait_for(lambda: len(self.ingress_handshakes) > mark, 2000,
                            "the ingress to take the closing beat")
        self.say("closing beat taken by the ingress")

    def ingress_spans(self, mark):
        """Clocks of the first and last ingress beat of every frame since mark."""
        spans = []
        previous_last = True
        for cycle, last in self.ingress_handshakes[mark:]:
            if previous_last:
                spans.append([cycle, None])
            if last:
                spans[-1][1] = cycle
            previous_last = last
        return spans

    def ingress_starts(self, mark):
        """Clocks of the first ingress beat of every frame since mark."""
        return [first for first, _ in self.ingress_spans(mark)]

    async def clocks(self, count):
        await rising_edges(self.dut.clk, count, CLOCK_PS)

    async def wait_for(self, predicate, limit, what):
        first = self.cycle
        while not predicate():
            if self.cycle - first > limit:
                raise CheckFailure(f"timed out after {limit} clocks waiting for {what}")
            await rising_edges(self.dut.clk, 16, CLOCK_PS)

    # Registers, tables and counters

    async def write(self, name, data, unit=None):
        await self.apb.write(self.regs.address(name, unit), data)

    async def read(self, name, unit=None):
        return await self.apb.read(self.regs.address(name, unit))

    async def table(self, unit, table_id, index, write=False, data=0, words=4):
        """Indirect table access through the host; returns the entry (words read)."""
        if write:
            for word in range(4):
                await self.write(f"TBL_DATA{word}", (data >> (32 * word)) & 0xFFFFFFFF)
        await self.write("TBL_INDEX", index)
        await self.write("TBL_CTRL", (unit & 0xF) | ((table_id & 0xF) << 8)
                         | (int(write) << 16) | (1 << 31))
        for _ in range(200):
            status = await self.read("TBL_STATUS")
            if not status & 1:
                break
        else:
            raise CheckFailure(f"table access unit {unit} table {table_id} stays busy")
        if status & 2:
            raise CheckFailure(f"table access unit {unit} table {table_id} index {index} "
                               "ended with an error")
        if write:
            return data
        entry = 0
        for word in range(words):
            entry |= (await self.read(f"TBL_DATA{word}")) << (32 * word)
        return entry

    def counter_row(self, llid):
        return llid if llid < self.llids else self.llids

    async def counter(self, name, llid=BROADCAST_LLID):
        """Event count of one counter, bits 23:0 of its word."""
        index = self.counter_row(llid) * 32 + self.counter_id[name]
        return (await self.table(0, 0, index, words=1)) & 0xFFFFFF

    async def counter_bytes(self, name, llid=BROADCAST_LLID):
        index = self.counter_row(llid) * 32 + self.counter_id[name]
        return ((await self.table(0, 0, index, words=2)) >> 24) & ((1 << 40) - 1)

    async def counters(self, names, llids=(BROADCAST_LLID,)):
        values = {}
        for llid in llids:
            for name in names:
                values[(name, llid)] = await self.counter(name, llid)
        return values

    # Upstream injection

    async def inject(self, line_bytes, controls=None, wait=True):
        """Send one frame on the XGMII receive side; line_bytes start at byte 1 (0x55)."""
        frame = XgmiiFrame(bytearray(line_bytes), list(controls) if controls else None)
        await self.xgmii_rx.send(frame)
        if wait:
            await self.xgmii_rx.wait()

    # Downstream ingress

    async def expect_upstream(self, line, expected, llid, settle=None, what="frame"):
        """Inject one frame and check what reaches the egress.

        expected is the frame the host must see (DA to payload), or None when
        the frame must not reach the egress."""
        mark = len(self.egress_beats)
        await self.inject(line)
        await self.clocks(settle or (len(line) // 4 + 200))
        seen = self.egress_frames(mark)
        if expected is None:
            return self.check(not seen, f"{what}: discarded frame reached the egress "
                                        f"({len(seen)} frames)")
        if not self.check(len(seen) == 1, f"{what}: {len(seen)} egress frames, expected 1"):
            return False
        data, user, _ = seen[0]
        ok = self.check(data == expected, f"{what}: egress data differs from the model "
                                          f"({len(data)} bytes seen, {len(expected)} expected)")
        ok &= self.check(user & 0x7FFF == llid, f"{what}: TUSER LLID {user & 0x7FFF:#x}, "
                                                f"expected {llid:#x}")
        ok &= self.check(not user & EGRESS_ERROR, f"{what}: error bit set on a good frame")
        return ok

    def need_ingress(self):
        if self.ingress is None:
            raise CheckFailure("the AXI4-Stream ingress cannot be driven (tready unknown)")
        return self.ingress

    async def send(self, body, llid):
        await self.need_ingress().send(AxiStreamFrame(body, tuser=llid))

    def egress_frames(self, since=0, keep_null=False):
        """Whole egress frames from the beat monitor: (data, user of the last beat, beats).

        A lone null beat (no byte, TLAST, error) is left out unless asked for,
        because every core reset produces one."""
        frames = []
        current = bytearray()
        beats = []
        for beat in self.egress_beats[since:]:
            beats.append(beat)
            if beat.data is not None:
                for lane in range(4):
                    if beat.keep >> lane & 1:
                        current.append((beat.data >> (8 * lane)) & 0xFF)
            if beat.last:
                null = len(beats) == 1 and beat.keep == 0 and beat.user & EGRESS_ERROR
                if keep_null or not null:
                    frames.append((bytes(current), beat.user, beats))
                current = bytearray()
                beats = []
        return frames


async def run(dut, body, watchdog_cycles, reset=True):
    """Run a test body under a cycle watchdog and report the bench's checks."""
    bench = Bench(dut, watchdog_cycles)
    await bench.start()

    async def main():
        if reset:
            await bench.reset()
            await bench.close_ingress()
        await body(bench)

    try:
        await with_timeout(main(), watchdog_cycles * CLOCK_NS, "ns")
    except SimTimeoutError:
        bench.failures.append(f"watchdog: no completion within {watchdog_cycles} clocks")
    except CheckFailure as failure:
        bench.failures.append(str(failure))
    bench.finish()
    return bench
