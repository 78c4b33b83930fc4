"""Host registers, unit windows, indirect tables and interrupts."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from host_env import (HOST_BUILD, HOST_ID, HOST_ID_VALUE, HOST_READY, IRQ_CRYPT, IRQ_ENABLE,
                      IRQ_STATUS, IRQ_TBL_DONE, IRQ_W, MDIO_DATA, MDIO_DIV, TBL_CTRL, TBL_DATA, TBL_INDEX,
                      TBL_STATUS, TXQ_DATA, TXQ_SEND, UNITS, HostEnv, unit_addr)


@cocotb.test()
async def test_id_and_build(dut):
    env = HostEnv(dut)
    await env.reset()
    env.log("check the identification registers")
    assert await env.read(HOST_ID) == HOST_ID_VALUE
    build = await env.read(HOST_BUILD)
    assert build & 1 == env.variant
    assert build >> 16 == env.llids
    assert await env.read(HOST_READY) == 1
    env.log("writes to read-only registers are ignored")
    await env.write(HOST_ID, 0)
    assert await env.read(HOST_ID) == HOST_ID_VALUE


@cocotb.test()
async def test_read_write_and_strobes(dut):
    env = HostEnv(dut)
    await env.reset()
    model = {IRQ_ENABLE: (0, 0x1FFFF), TBL_INDEX: (0, 0xFFFF), MDIO_DATA: (0, 0xFFFF)}
    for addr in TBL_DATA:
        model[addr] = (0, 0xFFFFFFFF)
    env.log("random writes with random byte strobes")
    for _ in range(60):
        addr = random.choice(list(model))
        value = random.getrandbits(32)
        strb = random.randint(0, 15)
        old, mask = model[addr]
        byte_mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        model[addr] = (((old & ~byte_mask) | (value & byte_mask)) & mask, mask)
        await env.write(addr, value, strb=strb)
        if random.random() < 0.5:
            assert await env.read(addr) == model[addr][0], f"register {addr:#x}"
    for addr, (value, _) in model.items():
        assert await env.read(addr) == value, f"register {addr:#x}"

    env.log("MDC divider clamps below 125 clocks")
    for written, expected in [(0, 125), (10, 125), (124, 125), (125, 125), (126, 126), (4095, 4095),
                              (0x1000, 4095), (0xFFFF_FFFF, 4095)]:
        await env.write(MDIO_DIV, written)
        assert await env.read(MDIO_DIV) == expected
    await env.write(MDIO_DIV, 0x0000_0203, strb=0b0001)
    assert await env.read(MDIO_DIV) == 0xF03, "low byte merged with the stored high bits"

    env.log("unknown host offsets answer PSLVERR")
    for offset in [0x00C, 0x018, 0x02C, 0x048, 0x084, 0xFFC]:
        await env.write(offset, 1, error=True)
        await env.read(offset, error=True)


@cocotb.test()
async def test_unit_windows(dut):
    env = HostEnv(dut)
    await env.reset()
    for unit in range(1, 16):
        index = random.randint(0, 1023)
        addr = unit_addr(unit, index * 4)
        value = random.getrandbits(32)
        before = len(env.cfg.requests)
        if unit in env.present:
            env.log(f"unit {unit}: register write and read on the configuration bus")
            await env.write(addr, value)
            assert await env.read(addr) == value
            write_req, read_req = env.cfg.requests[before:before + 2]
            assert write_req == dict(unit=unit, is_table=0, table=0, index=index, write=1,
                                     wdata=value)
            assert read_req["write"] == 0 and read_req["index"] == index
            env.log(f"unit {unit}: partial strobes are refused")
            await env.write(addr, value ^ 1, strb=0x3, error=True)
            assert len(env.cfg.requests) == before + 2
        else:
            env.log(f"unit {unit}: absent in this build")
            await env.write(addr, value, error=True)
            await env.read(addr, error=True)
            assert len(env.cfg.requests) == before

    env.log("unit error answers PSLVERR")
    unit = 1
    env.cfg.error_units.add(unit)
    await env.read(unit_addr(unit, 0x10), error=True)
    env.cfg.error_units.clear()

    env.log("a unit that never answers times out with PSLVERR")
    env.cfg.hold = True
    rdata, err, waits = await env.raw_access(unit_addr(2, 0x20))
    await ClockCycles(dut.clk, 2)
    env.cfg.hold = False
    assert err == 1 and waits > 4096 * 3.2 / 10 - 10
    await ClockCycles(dut.clk, 4)
    assert env.cfg.withdrawn == 1
    await ClockCycles(dut.clk, 10)
    await env.write(unit_addr(2, 0x20), 5)
    assert await env.read(unit_addr(2, 0x20)) == 5


@cocotb.test()
async def test_indirect_tables(dut):
    env = HostEnv(dut)
    await env.reset()
    for unit in [1, 2, 5, 9]:
        table = random.randint(0, 15)
        index = random.randint(0, env.llids - 1)
        words = [random.getrandbits(32) for _ in range(4)]
        env.log(f"unit {unit} table {table} entry {index}: write then read")
        assert await env.table_write(unit, table, index, words) == 0
        req = env.cfg.requests[-1]
        assert req == dict(unit=unit, is_table=1, table=table, index=index, write=1,
                           wdata=sum(w << (32 * i) for i, w in enumerate(words)))
        for addr in TBL_DATA:
            await env.write(addr, 0)
        err, back = await env.table_read(unit, table, index)
        assert err == 0 and back == words

    env.log("table access to an absent unit and unknown host tables fail")
    absent = 3 if env.variant else 10
    assert await env.table_write(absent, 0, 0, [1, 2, 3, 4]) == 1
    err, _ = await env.table_read(0, 5, 0)
    assert err == 1

    env.log("unit error is reported in TBL_STATUS")
    env.cfg.error_units.add(5)
    err, _ = await env.table_read(5, 1, 7)
    assert err == 1
    env.cfg.error_units.clear()

    env.log("TBL registers are locked while busy")
    env.cfg.hold = True
    await env.write(TBL_INDEX, 3)
    await env.write(TBL_CTRL, (1 << 31) | (2 << 8) | 1)
    assert await env.read(TBL_STATUS) & 1
    await env.write(TBL_INDEX, 9, error=True)
    await env.write(TBL_DATA[0], 9, error=True)
    await env.write(TBL_CTRL, (1 << 31) | 1, error=True)
    env.cfg.hold = False
    assert await env.table_wait() == 0
    assert await env.read(TBL_INDEX) == 3

    env.log("a unit register access waits for the table access in flight")
    env.cfg.hold = True
    await env.write(TBL_CTRL, (1 << 31) | (2 << 8) | 1)
    task = cocotb.start_soon(env.write(unit_addr(1, 0x40), 0x55))
    await ClockCycles(dut.clk, 200)
    assert not task.done()
    env.cfg.hold = False
    await task
    assert env.cfg.requests[-2]["is_table"] == 1 and env.cfg.requests[-1]["is_table"] == 0
    assert await env.read(IRQ_STATUS) >> IRQ_TBL_DONE & 1



@cocotb.test()
async def test_error_answers_carry_no_data(dut):
    env = HostEnv(dut)
    await env.reset()

    async def expect_error(addr, write=False, data=0, strb=0xF, what=""):
        rdata, err, _ = await env.raw_access(addr, write, data, strb)
        assert (rdata, err) == (0, 1), f"{what}: err {err}, prdata {rdata:#010x}"

    env.log("unknown offsets of several units, answered with error and read data")
    for unit, offset in [(1, 0x3F0), (2, 0x104), (5, 0x044), (9, 0x200), (12, 0x0FC)]:
        env.cfg.regs[(unit, offset // 4)] = 0x35 if unit == 5 else 0xC0DE0000 | offset
        env.cfg.error_units.add(unit)
        await expect_error(unit_addr(unit, offset), what=f"unit {unit} read {offset:#x}")
        await expect_error(unit_addr(unit, offset), True, 0xA5A5A5A5,
                           what=f"unit {unit} write {offset:#x}")
        env.cfg.error_units.clear()

    env.log("refused writes and accesses the host answers itself")
    await expect_error(unit_addr(1, 0x10), True, 0x12345678, strb=0x3, what="partial strobe")
    absent = 3 if env.variant else 10
    await expect_error(unit_addr(absent, 0x10), what="absent unit read")
    await expect_error(unit_addr(absent, 0x10), True, 0x5A5A5A5A, what="absent unit write")
    await expect_error(0x00C, what="unknown host offset read")
    await expect_error(0x018, True, 0xFFFFFFFF, what="unknown host offset write")
    await env.write(TXQ_DATA, 0x11223344)
    await expect_error(TXQ_SEND, True, (5 << 16) | 64, what="TXQ_SEND with a wrong length")
    env.cfg.hold = True
    await env.write(TBL_CTRL, (1 << 31) | (2 << 8) | 1)
    await expect_error(TBL_INDEX, True, 0xFFFF, what="TBL_INDEX while busy")
    env.cfg.hold = False
    assert await env.table_wait() == 0
    env.log("every error answer carried prdata 0")


@cocotb.test()
async def test_table_timeout(dut):
    env = HostEnv(dut)
    await env.reset()
    env.log("a table access that the unit never answers ends with the error bit")
    env.cfg.hold = True
    err, _ = await env.table_read(5, 1, 7)
    env.cfg.hold = False
    assert err == 1
    await ClockCycles(dut.clk, 4)
    assert env.cfg.withdrawn == 1

    env.log("the next table access is answered normally")
    words = [random.getrandbits(32) for _ in range(4)]
    assert await env.table_write(5, 1, 7, words) == 0
    err, back = await env.table_read(5, 1, 7)
    assert err == 0 and back == words

@cocotb.test()
async def test_interrupts(dut):
    env = HostEnv(dut)
    await env.reset()
    await env.write(IRQ_STATUS, 0xFFFF)
    assert await env.read(IRQ_STATUS) == 0
    expected = 0
    env.log("pulse unit interrupt events and check the status bits")
    for _ in range(8):
        unit = random.randint(1, UNITS - 1)
        bits = random.getrandbits(IRQ_W)
        await RisingEdge(dut.clk)
        dut.irq_flat.value = bits << (IRQ_W * unit)
        await RisingEdge(dut.clk)
        dut.irq_flat.value = 0
        expected |= bits
    await ClockCycles(dut.clk, 4)
    assert await env.read(IRQ_STATUS) == expected
    assert int(dut.irq.value) == 0, "irq high with nothing enabled"

    env.log("enable bits one at a time")
    for bit in range(IRQ_W):
        await env.write(IRQ_ENABLE, 1 << bit)
        await ClockCycles(dut.clk, 3)
        assert int(dut.irq.value) == (expected >> bit & 1), f"irq for bit {bit}"

    env.log("write one to clear, with a partial strobe")
    await env.write(IRQ_ENABLE, 0xFFFF)
    await env.write(IRQ_STATUS, 0xFFFF_FFFF, strb=0b0001)
    expected &= ~0xFF
    assert await env.read(IRQ_STATUS) == expected
    await env.write(IRQ_STATUS, expected)
    assert await env.read(IRQ_STATUS) == 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 0

    env.log("gep_crypt's interrupt pulse sets bit 16")
    await FallingEdge(dut.clk)
    dut.irq_crypt.value = 1
    await FallingEdge(dut.clk)
    dut.irq_crypt.value = 0
    await ClockCycles(dut.clk, 4)
    assert await env.read(IRQ_STATUS) == 1 << IRQ_CRYPT
    await env.write(IRQ_ENABLE, 1 << IRQ_CRYPT)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1, "irq for the CRYPT bit"
    await env.write(IRQ_STATUS, 1 << IRQ_CRYPT)
    assert await env.read(IRQ_STATUS) == 0

    env.log("the host's own unit slot is ignored")
    dut.irq_flat.value = 0xFFF
    await RisingEdge(dut.clk)
    dut.irq_flat.value = 0
    await ClockCycles(dut.clk, 4)
    assert await env.read(IRQ_STATUS) == 0


@cocotb.test()
async def test_event_wins_over_clear(dut):
    env = HostEnv(dut)
    await env.reset()
    bridge = dut.u_host.u_bridge
    dispatch = 2  # third state of the bridge: the cycle before host_start
    for trial in range(4):
        env.log(f"trial {trial}: unit event in the cycle that its bit is cleared")
        # Drive the pulse between clk edges, since pclk edges can fall on clk edges
        await FallingEdge(dut.clk)
        dut.irq_flat.value = 1 << (IRQ_W * 2)
        await FallingEdge(dut.clk)
        dut.irq_flat.value = 0
        await ClockCycles(dut.clk, 3)
        assert await env.read(IRQ_STATUS) & 1
        task = cocotb.start_soon(env.write(IRQ_STATUS, 1))
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(bridge.state.value) == dispatch and int(bridge.access_index.value) == 4:
                break
        await FallingEdge(dut.clk)
        if trial % 2 == 0:
            dut.irq_flat.value = 1 << (IRQ_W * 2)
        await RisingEdge(dut.clk)
        dut.irq_flat.value = 0
        await task
        status = await env.read(IRQ_STATUS)
        assert status & 1 == (1 if trial % 2 == 0 else 0), f"status {status:#x}"
        await env.write(IRQ_STATUS, 0xFFFF)


# Registers of the dual-rate upstream as (unit, byte offset, name), from the register table
DUAL_RATE_REGS = [(1, 0x008, "RS_BURST_GAP_1G"), (1, 0x00C, "RS_RX_PATH"), (5, 0x028, "DISC_INFO"),
                  (5, 0x044, "SYNC_TIME_1G"), (6, 0x024, "DISC_RATES"),
                  (6, 0x028, "DISC_LEN_1G_TQ"), (6, 0x02C, "REPORT_1G_TQ"),
                  (6, 0x030, "MAX_FRAME_1G_TQ"), (7, 0x024, "SYNC_1G_TQ"),
                  (7, 0x028, "BURST_LEAD_1G_CYC"), (7, 0x02C, "RX_DELAY_10G"),
                  (7, 0x030, "RX_DELAY_1G")]


@cocotb.test()
async def test_dual_rate_offsets(dut):
    """The bridge routes every dual-rate register to its unit, and refuses units 6 and 7 on the ONU."""
    env = HostEnv(dut)
    await env.reset()
    olt_only = {6, 7}
    for unit, offset, name in DUAL_RATE_REGS:
        addr = unit_addr(unit, offset)
        value = random.getrandbits(16)
        before = len(env.cfg.requests)
        if env.variant == 1 and unit in olt_only:
            env.log(f"{name}: unit {unit} is absent in the ONU build")
            await env.write(addr, value, error=True)
            await env.read(addr, error=True)
            assert len(env.cfg.requests) == before, f"{name} reached the configuration bus"
            continue
        env.log(f"{name}: unit {unit} word {offset // 4:#x}")
        await env.write(addr, value)
        assert await env.read(addr) == value, f"{name} did not read back through the bridge"
        write_req, read_req = env.cfg.requests[before:before + 2]
        assert write_req == dict(unit=unit, is_table=0, table=0, index=offset // 4, write=1,
                                 wdata=value), f"{name} write routed as {write_req}"
        assert read_req["unit"] == unit and read_req["index"] == offset // 4 \
            and read_req["write"] == 0, f"{name} read routed as {read_req}"
    env.log("every dual-rate offset routed as the register table gives")
