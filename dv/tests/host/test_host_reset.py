"""Core reset and APB reset, alone, in mid-access and just before an access."""

import math
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from host_env import (HOST_ID, HOST_ID_VALUE, HOST_READY, IRQ_ENABLE, IRQ_STATUS, IRQ_W,
                      TXQ_DATA, TXQ_SEND, HostEnv, unit_addr)


async def wait_request(env, count):
    while len(env.cfg.requests) < count:
        await RisingEdge(env.dut.clk)


@cocotb.test()
async def test_core_reset_answers_at_once(dut):
    env = HostEnv(dut)
    await env.reset()
    await env.write(IRQ_ENABLE, 0x155)

    env.log("core in reset: PSLVERR without waiting for the core")
    dut.rst_n.value = 0
    await ClockCycles(dut.pclk, 4)
    for addr, write in [(IRQ_ENABLE, False), (IRQ_ENABLE, True), (unit_addr(1, 0x8), False),
                        (unit_addr(2, 0x8), True)]:
        _, err, waits = await env.raw_access(addr, write, 0xA5)
        assert err == 1 and waits == 0, f"{addr:#x}: err {err} after {waits} wait states"
    rdata, err, waits = await env.raw_access(HOST_ID)
    assert (rdata, err, waits) == (HOST_ID_VALUE, 0, 0)
    rdata, err, _ = await env.raw_access(HOST_READY)
    assert (rdata, err) == (0, 0)

    env.log("access in the first cycle after the core reset ends")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    _, err, waits = await env.raw_access(IRQ_ENABLE)
    assert err == 1 and waits <= 3

    env.log("core initialised but other units still busy")
    dut.units_ready.value = 0
    while not int(dut.init_done.value):
        await RisingEdge(dut.clk)
    await ClockCycles(dut.pclk, 10)
    _, err, _ = await env.raw_access(unit_addr(1, 0))
    assert err == 1
    dut.units_ready.value = 1

    env.log("access in the first cycle after core ready is seen")
    while True:
        rdata, err, _ = await env.raw_access(HOST_READY)
        if rdata:
            break
    rdata, err, _ = await env.raw_access(IRQ_ENABLE)
    assert (rdata, err) == (0, 0), "host registers are back at reset values"
    await env.write(unit_addr(1, 0x10), 77)
    assert await env.read(unit_addr(1, 0x10)) == 77


@cocotb.test()
async def test_core_reset_mid_access(dut):
    env = HostEnv(dut)
    await env.reset()
    for trial in range(6):
        delay = random.randint(0, 30)
        env.log(f"trial {trial}: core reset {delay} clk cycles into a held unit access")
        env.cfg.hold = True
        before = len(env.cfg.requests)
        task = cocotb.start_soon(env.raw_access(unit_addr(5, 0x100), True, trial))
        await wait_request(env, before + 1)
        await ClockCycles(dut.clk, delay)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        start = cocotb.utils.get_sim_time("ns")
        _, err, _ = await task
        took = cocotb.utils.get_sim_time("ns") - start
        assert err == 1, "aborted access must end with PSLVERR"
        assert took < 8 * 10.0, f"abort took {took} ns"
        env.cfg.hold = False
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await env.wait_ready()
        assert len(env.cfg.requests) == before + 1, "the aborted request was replayed"
        await env.write(unit_addr(5, 0x104), trial + 100)
        assert await env.read(unit_addr(5, 0x104)) == trial + 100
        assert len(env.cfg.requests) == before + 3


@cocotb.test()
async def test_core_reset_slow_pclk(dut):
    # The reset and the initialisation can end before the APB side sees them,
    # so the core side must fail the stale request and never serve it
    env = HostEnv(dut, cycles=2_000_000, pclk_ns=40_000.0)
    await env.reset()
    env.log("core reset in mid-access with pclk slower than the table initialisation")
    env.cfg.hold = True
    before = len(env.cfg.requests)
    task = cocotb.start_soon(env.raw_access(unit_addr(1, 0x10), True, 0x99))
    await wait_request(env, before + 1)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    env.cfg.hold = False
    dut.rst_n.value = 1
    _, err, _ = await task
    assert err == 1
    await env.wait_ready()
    await ClockCycles(dut.pclk, 4)
    assert len(env.cfg.requests) == before + 1, "the aborted request was replayed"
    await env.write(unit_addr(1, 0x14), 5)
    assert len(env.cfg.requests) == before + 2


@cocotb.test()
async def test_core_reset_unseen_by_apb(dut):
    # Fit the reset and the table initialisation between two pclk edges, so
    # that only the core side can notice the reset
    pclk_ns = 64_001.0
    env = HostEnv(dut, cycles=2_000_000, pclk_ns=pclk_ns)
    await env.reset()
    env.cfg.regs[(1, 4)] = 0x5A5A0004

    # Record core ready as the APB side samples it
    ready_at_pclk = []

    async def sample_ready():
        while True:
            await RisingEdge(dut.pclk)
            await ReadOnly()
            ready_at_pclk.append(int(dut.core_ready.value))

    env.log("core reset shorter than one pclk period during a held unit read")
    env.cfg.hold = True
    before = len(env.cfg.requests)
    task = cocotb.start_soon(env.raw_access(unit_addr(1, 0x10), False))
    await wait_request(env, before + 1)
    monitor = cocotb.start_soon(sample_ready())
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    start = cocotb.utils.get_sim_time("ns")
    await ClockCycles(dut.clk, 1)
    env.cfg.hold = False
    await ClockCycles(dut.clk, 1)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    length = cocotb.utils.get_sim_time("ns") - start
    assert length < pclk_ns, f"core reset of {length} ns is not shorter than one pclk period"

    # Bound the abort at four pclk cycles from the reset
    for _ in range(4):
        await RisingEdge(dut.pclk)
    await ReadOnly()
    monitor.cancel()
    assert all(ready_at_pclk), "APB side saw core ready low, the case is not exercised"
    assert task.done(), "interrupted access did not end within four pclk cycles"
    rdata, err, _ = task.result()
    assert (rdata, err) == (0, 1), f"interrupted access gave rdata {rdata:#x} err {err}"

    env.log("next accesses complete normally")
    await env.wait_ready()
    assert len(env.cfg.requests) == before + 1, "the aborted request was replayed"
    rdata, err, _ = await env.raw_access(unit_addr(1, 0x10), False)
    assert (rdata, err) == (0x5A5A0004, 0), f"read after the reset gave {rdata:#x} err {err}"
    _, err, _ = await env.raw_access(unit_addr(1, 0x14), True, 0x1234)
    assert err == 0, "write after the reset failed"
    assert env.cfg.regs.get((1, 5)) == 0x1234, "write after the reset not performed"
    assert len(env.cfg.requests) == before + 3


@cocotb.test()
async def test_apb_reset_mid_access(dut):
    env = HostEnv(dut)
    await env.reset()
    for unit, index in [(1, 1), (1, 2), (2, 3), (9, 4)]:
        env.cfg.regs[(unit, index)] = 0x1000 + index
    for trial in range(10):
        delay = random.randint(0, 12)
        release = random.choice(["during", "after"])
        env.log(f"trial {trial}: APB reset {delay} pclk cycles into an access, "
                f"unit answers {release} the reset")
        env.cfg.hold = True
        task = cocotb.start_soon(env.raw_access(unit_addr(1, 4), False))
        await ClockCycles(dut.pclk, delay)
        await FallingEdge(dut.pclk)
        dut.presetn.value = 0
        task.cancel()
        env.idle_bus()

        # Core keeps running during the APB reset
        bits = random.getrandbits(IRQ_W) | 1
        await RisingEdge(dut.clk)
        dut.irq_flat.value = bits << IRQ_W
        await RisingEdge(dut.clk)
        dut.irq_flat.value = 0

        if release == "during":
            env.cfg.hold = False
        await ClockCycles(dut.pclk, 3)
        await FallingEdge(dut.pclk)
        dut.presetn.value = 1

        # Access in the first cycle after the APB reset ends
        if release == "after":
            task = cocotb.start_soon(env.raw_access(unit_addr(9, 16), False))
            await ClockCycles(dut.pclk, 20)
            env.cfg.hold = False
            rdata, err, _ = await task
        else:
            rdata, err, _ = await env.raw_access(unit_addr(9, 16), False)
        assert (rdata, err) == (0x1004, 0), f"got {rdata:#x} err {err}: stale acknowledge taken"
        assert await env.read(IRQ_STATUS) & bits == bits, "core lost events during APB reset"
        await env.write(IRQ_STATUS, 0x7FFF)
        assert await env.read(unit_addr(2, 12)) == 0x1003
        assert await env.read(unit_addr(1, 8)) == 0x1002

    env.log("transmit frames leave while the APB side is in reset")
    dut.tx_ready.value = 0
    for frame in range(3):
        for word in range(16):
            await env.write(TXQ_DATA, frame << 8 | word)
        await env.write(TXQ_SEND, (frame << 16) | 64)
    await FallingEdge(dut.pclk)
    dut.presetn.value = 0
    beats = []
    dut.tx_ready.value = 1
    for _ in range(100):
        await RisingEdge(dut.clk)
        if int(dut.tx_valid.value):
            beats.append(int(dut.tx_data.value))
    dut.tx_ready.value = 0
    assert beats == [frame << 8 | word for frame in range(3) for word in range(16)]
    await FallingEdge(dut.pclk)
    dut.presetn.value = 1

    env.log("APB reset with no access in flight, then an access in its first cycle")
    await FallingEdge(dut.pclk)
    dut.presetn.value = 0
    await ClockCycles(dut.pclk, 2)
    await FallingEdge(dut.pclk)
    dut.presetn.value = 1
    rdata, err, _ = await env.raw_access(HOST_ID)
    assert (rdata, err) == (HOST_ID_VALUE, 0)
    await env.write(IRQ_ENABLE, 0x3)
    assert await env.read(IRQ_ENABLE) == 0x3


async def reset_meets_answer(dut, ratio):
    """Assert a core reset at every clock of the last two pclk cycles before the APB side
    takes a unit's answer, for a read and for a write."""
    clk_ns = 3.2
    pclk_ns = round(clk_ns * ratio, 2)
    env = HostEnv(dut, cycles=1_000_000, pclk_ns=pclk_ns, cfg_idle_wait=True)
    env.cfg.delay = (2, 2)
    await env.reset()
    unit, index = 5, 0x044 // 4

    async def access(write, data):
        """Start an access and return its task and the clk count at which the unit sees it."""
        before = len(env.cfg.requests)
        task = cocotb.start_soon(env.raw_access(unit_addr(unit, index * 4), write, data))
        await wait_request(env, before + 1)
        return task

    async def take_clock(write):
        """Clocks from the request reaching the unit to pready, without a reset."""
        task = await access(write, 0x600DF00D)
        clocks = 0
        while not int(dut.pready.value):
            await RisingEdge(dut.clk)
            clocks += 1
        await task
        return clocks

    for write in (False, True):
        kind = "write" if write else "read"
        take = max([await take_clock(write) for _ in range(3)])
        window = range(max(0, take - 2 - math.ceil(2 * ratio)), take + 1)
        # Try the middle clock alone in the OLT build. The bridge is the same in both builds, and
        # every trial waits for the counter table, 2,048 clocks in the ONU and 16,384 in the OLT.
        if env.variant == 0:
            middle = (window.start + window.stop) // 2
            window = range(middle, middle + 1)
        env.log(f"pclk {pclk_ns} ns: {kind} answer taken {take} clocks after the request, "
                f"core reset at clocks {window.start} to {window.stop - 1}")
        for trial, delay in enumerate(window):
            length = 1 + trial % 8
            value = 0x5A000000 | ratio_tag(ratio) << 16 | write << 8 | trial
            if not write:
                env.cfg.regs[(unit, index)] = value
            else:
                env.cfg.regs.pop((unit, index), None)
            before = len(env.cfg.requests)
            task = await access(write, value)
            await ClockCycles(dut.clk, delay)
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            await ClockCycles(dut.clk, length)
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            rdata, err, _ = await task
            performed = env.cfg.regs.get((unit, index)) == value
            env.log(f"  {kind} with a {length}-clock reset at clock {delay}: err {err}, "
                    f"prdata {rdata:#010x}")
            if write:
                assert (rdata, err) == (0, 1) or (rdata, err, performed) == (0, 0, True), \
                    f"{kind}, reset at {delay}: err {err}, prdata {rdata:#x}, performed {performed}"
            else:
                assert (rdata, err) in [(0, 1), (value, 0)], \
                    f"{kind}, reset at {delay}: err {err}, prdata {rdata:#x}, register {value:#x}"
            await env.wait_ready()
            assert len(env.cfg.requests) == before + 1, "the request was executed again"
            env.cfg.regs[(unit, index)] = value ^ 0xFFFF
            rdata, err, _ = await env.raw_access(unit_addr(unit, index * 4))
            assert (rdata, err) == (value ^ 0xFFFF, 0), f"next read gave {rdata:#x} err {err}"


def ratio_tag(ratio):
    return int(ratio * 10) & 0xFF


@cocotb.test()
async def test_core_reset_meets_answer_pclk_1x(dut):
    await reset_meets_answer(dut, 1.0)


@cocotb.test()
async def test_core_reset_meets_answer_pclk_2_3x(dut):
    await reset_meets_answer(dut, 2.3)


@cocotb.test()
async def test_core_reset_meets_answer_pclk_3_8x(dut):
    await reset_meets_answer(dut, 3.8)
