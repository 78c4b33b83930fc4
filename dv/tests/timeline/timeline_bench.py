"""Shared drivers for the allocator, timeline and burst monitor unit tests."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from env.unit_bench import CLOCK_PS, Watchdog, cfg_handshake, peek, val

UNIT_DBA = 6
UNIT_USCHED = 7
UNIT_USMON = 8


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
    fields = {
        "cfg_unit": unit,
        "cfg_is_table": 1 if table is not None else 0,
        "cfg_table_id": table or 0,
        "cfg_index": index,
        "cfg_write": 1 if write else 0,
        "cfg_wdata": wdata,
    }
    result = await cfg_handshake(dut, fields, limit, f"unit {unit} index {index}")
    await RisingEdge(dut.clk)
    return result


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
