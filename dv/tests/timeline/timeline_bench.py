"""Shared drivers for the allocator, timeline and burst monitor unit tests."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

CLOCK_PS = 3200
TIME_MOD = 1 << 32

UNIT_DBA = 6
UNIT_USCHED = 7
UNIT_USMON = 8


def tq_diff(a, b):
    """Signed modular difference a - b of two TQ times."""
    d = (a - b) % TIME_MOD
    return d - TIME_MOD if d >= TIME_MOD // 2 else d


def val(signal):
    return int(signal.value)


def peek(signal):
    """Value of a datapath signal that may still be unknown, as None."""
    value = signal.value
    return int(value) if value.is_resolvable else None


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


async def start(dut, idle_inputs, watchdog_cycles=400_000):
    """Start the clock, reset the unit and wait for core_ready."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    for name in idle_inputs:
        getattr(dut, name).value = 0
    for name in ("time_hold", "time_load", "time_load_tq", "cfg_valid", "cfg_unit", "cfg_is_table",
                 "cfg_table_id", "cfg_index", "cfg_write", "cfg_wdata"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(5 * CLOCK_PS, unit="ps")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dog = Watchdog(dut, watchdog_cycles)
    for _ in range(5000):
        await RisingEdge(dut.clk)
        if val(dut.core_ready):
            break
    assert val(dut.core_ready), "core_ready never rose"
    dut._log.info("reset done, tables initialised")
    return dog


async def cfg_access(dut, unit, index, write=False, wdata=0, table=None, limit=32):
    """One configuration bus access; returns (rdata, err, cycles to ack)."""
    dut.cfg_unit.value = unit
    dut.cfg_is_table.value = 1 if table is not None else 0
    dut.cfg_table_id.value = table or 0
    dut.cfg_index.value = index
    dut.cfg_write.value = 1 if write else 0
    dut.cfg_wdata.value = wdata
    dut.cfg_valid.value = 1
    for cycle in range(1, limit + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if val(dut.cfg_ack):
            rdata, err = val(dut.cfg_rdata), val(dut.cfg_err)
            await RisingEdge(dut.clk)
            dut.cfg_valid.value = 0
            await RisingEdge(dut.clk)
            return rdata, err, cycle
    raise AssertionError(f"no ack from unit {unit} index {index} in {limit} cycles")


async def reg_write(dut, unit, index, value):
    _, err, _ = await cfg_access(dut, unit, index, write=True, wdata=value)
    assert not err, f"register {index} of unit {unit} refused the write"


async def reg_read(dut, unit, index):
    rdata, err, _ = await cfg_access(dut, unit, index)
    assert not err, f"register {index} of unit {unit} refused the read"
    return rdata & 0xFFFFFFFF


async def load_time(dut, tq):
    """Load local time; it reads tq at phase 0 from the next cycle."""
    await RisingEdge(dut.clk)
    dut.time_load.value = 1
    dut.time_load_tq.value = tq
    await RisingEdge(dut.clk)
    dut.time_load.value = 0


def now_tq(dut):
    return val(dut.now_tq)


async def reset_again(dut, cycles=3):
    """Assert reset in mid-operation and wait for the unit to come back."""
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    dut.rst_n.value = 1
    for _ in range(5000):
        await RisingEdge(dut.clk)
        if val(dut.core_ready):
            return
    raise AssertionError("core_ready never rose after the second reset")
