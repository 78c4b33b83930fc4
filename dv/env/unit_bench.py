"""Unit testbench base."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

CLOCK_PS = 3200
TIME_MOD = 1 << 32


def val(signal):
    return int(signal.value)


def peek(signal):
    """Value of a datapath signal that may still be unknown, as None."""
    value = signal.value
    return int(value) if value.is_resolvable else None


def seed():
    return int(os.environ.get("GEP_SEED", "1"))


def tq_diff(a, b):
    """Signed modular difference a - b of two TQ times."""
    d = (a - b) % TIME_MOD
    return d - TIME_MOD if d >= TIME_MOD // 2 else d


class Watchdog:
    """Fail the test if it runs past a cycle budget."""

    def __init__(self, dut, cycles):
        self.task = cocotb.start_soon(self._run(dut, cycles))

    @staticmethod
    async def _run(dut, cycles):
        await ClockCycles(dut.clk, cycles)
        raise AssertionError(f"watchdog: test ran past {cycles} cycles")

    def stop(self):
        self.task.cancel()


async def cfg_handshake(dut, fields, limit, what):
    """Hold one configuration request until its ack; returns (rdata, err, cycles to ack)."""
    for name, value in fields.items():
        getattr(dut, name).value = value
    dut.cfg_valid.value = 1

    # Wait for the ack, then drop valid on the next edge
    for cycle in range(1, limit + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if val(dut.cfg_ack):
            rdata, err = val(dut.cfg_rdata), val(dut.cfg_err)
            await RisingEdge(dut.clk)
            dut.cfg_valid.value = 0
            return rdata, err, cycle
    raise AssertionError(f"no ack for {what} in {limit} cycles")


class CycleBench:
    """Clock, reset and a watchdog-guarded loop that calls _drive and _sample every cycle."""

    def __init__(self, dut, rng=None):
        self.dut = dut
        self.log = dut._log
        self.rng = rng or random.Random(seed())
        self.cycle = 0
        self.errors = []
        self.watchdog_limit = 0

    def check(self, cond, msg):
        if not cond:
            self.log.error(msg)
            self.errors.append(msg)

    def finish(self):
        assert not self.errors, f"{len(self.errors)} checks failed, first: {self.errors[0]}"

    def _drive(self):
        pass

    def _sample(self):
        pass

    async def power_up(self, idle_inputs, watchdog_cycles):
        """Start the clock, reset with every input idle, run the loop and wait for core_ready."""
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi").start())
        for name in idle_inputs:
            getattr(dut, name).value = 0

        # Reset
        dut.rst_n.value = 0
        await Timer(4 * CLOCK_PS, unit="ps")
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

        # Run the cycle loop
        self.watchdog_limit = watchdog_cycles
        cocotb.start_soon(self._loop())
        await self.wait_for(lambda: val(dut.core_ready) == 1, 3000, "core_ready")
        self.log.info(f"core ready after {self.cycle} cycles")

    async def wait_for(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out after {limit} cycles waiting for {what}")

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > self.watchdog_limit:
                raise AssertionError(f"watchdog: test ran past {self.watchdog_limit} cycles")
            self._drive()
            await ReadOnly()
            self._sample()

    async def cfg(self, index, write=False, wdata=0, table=None, limit=40):
        await RisingEdge(self.dut.clk)
        fields = {
            "cfg_is_table": 1 if table is not None else 0,
            "cfg_table_id": table or 0,
            "cfg_index": index,
            "cfg_write": 1 if write else 0,
            "cfg_wdata": wdata,
        }
        return await cfg_handshake(self.dut, fields, limit, f"configuration index {index}")
