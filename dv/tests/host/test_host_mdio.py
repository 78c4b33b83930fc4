"""Clause 45 MDIO master against a Python MMD model."""

import random

import cocotb
from cocotb.triggers import ClockCycles, Edge, FallingEdge, RisingEdge, Timer

from host_env import (CLK_NS, IRQ_MDIO_DONE, IRQ_STATUS, MDIO_CTRL, MDIO_DATA, MDIO_DIV,
                      MDIO_RDATA, MDIO_STATUS, HostEnv)

OP_ADDRESS = 0b00
OP_WRITE = 0b01
OP_READ_INC = 0b10
OP_READ = 0b11
MIN_PERIOD_PS = 400_000
CLK_PS = round(CLK_NS * 1000)


class MmdModel:
    """One Clause 45 port: decodes frames at MDC rising edges and answers reads."""

    def __init__(self, dut, prtad):
        self.dut = dut
        self.prtad = prtad
        self.regs = {}
        self.address = {}
        self.frames = []
        self.periods = []
        self.high_times = []
        dut.mdio_i.value = 1
        cocotb.start_soon(self.run())
        cocotb.start_soon(self.check_edges())
        cocotb.start_soon(self.measure_high())

    async def check_edges(self):
        """The master may change MDIO only while MDC is low."""
        dut = self.dut
        while True:
            await Edge(dut.mdio_o)
            if int(dut.mdio_oe.value):
                assert int(dut.mdc.value) == 0, "MDIO changed while MDC was high"

    async def measure_high(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.mdc)
            rise = round(cocotb.utils.get_sim_time("ps"))
            await FallingEdge(dut.mdc)
            self.high_times.append(round(cocotb.utils.get_sim_time("ps")) - rise)

    async def drive(self, value):
        await Timer(random.randint(10, 290), unit="ns")
        self.dut.mdio_i.value = value

    async def sample(self):
        await RisingEdge(self.dut.mdc)
        now = round(cocotb.utils.get_sim_time("ps"))
        bit = int(self.dut.mdio_o.value) if int(self.dut.mdio_oe.value) else None
        return now, bit

    async def run(self):
        dut = self.dut
        while True:
            # Preamble: at least 32 ones, then ST = 00
            ones = 0
            while True:
                _, bit = await self.sample()
                if bit == 1:
                    ones += 1
                elif bit == 0 and ones >= 32:
                    break
                else:
                    ones = 0
            times = []
            fields = []
            for _ in range(13):
                now, bit = await self.sample()
                times.append(now)
                assert bit is not None, "master released MDIO before the turnaround"
                fields.append(bit)
            st1 = fields[0]
            assert st1 == 0, "ST must be 00 for Clause 45"
            op = fields[1] << 1 | fields[2]
            prtad = int("".join(map(str, fields[3:8])), 2)
            devad = int("".join(map(str, fields[8:13])), 2)
            selected = prtad == self.prtad
            reading = op in (OP_READ, OP_READ_INC)

            # Turnaround and data
            ta = []
            data = 0
            value = 0
            if reading and selected:
                addr = self.address.get(devad, 0)
                value = self.regs.get((devad, addr), 0)
            for index in range(18):
                # After the edge of bit 45 + index, drive bit 46 + index
                if reading and selected:
                    if index == 1:
                        cocotb.start_soon(self.drive(0))
                    elif index >= 2:
                        cocotb.start_soon(self.drive((value >> (17 - index)) & 1))
                now, bit = await self.sample()
                times.append(now)
                if index < 2:
                    ta.append(bit)
                else:
                    if reading:
                        assert bit is None, "master drove MDIO during read data"
                    else:
                        data = data << 1 | bit
            if reading and selected:
                cocotb.start_soon(self.drive(1))
            if reading:
                assert ta == [None, None], f"read turnaround driven by the master: {ta}"
            else:
                assert ta == [1, 0], f"write turnaround {ta}"

            # Measure MDC periods inside the frame
            for a, b in zip(times, times[1:]):
                self.periods.append(b - a)

            if selected:
                if op == OP_ADDRESS:
                    self.address[devad] = data
                elif op == OP_WRITE:
                    self.regs[(devad, self.address.get(devad, 0))] = data
                elif op == OP_READ_INC:
                    self.address[devad] = (self.address.get(devad, 0) + 1) & 0xFFFF
            self.frames.append((op, prtad, devad, data if not reading else value))


async def frame(env, op, prtad, devad, data=0):
    if op in (OP_ADDRESS, OP_WRITE):
        await env.write(MDIO_DATA, data)
    await env.write(MDIO_CTRL, (1 << 31) | (op << 16) | (prtad << 8) | devad)
    while await env.read(MDIO_STATUS) & 1:
        await ClockCycles(env.dut.clk, 50)
    return await env.read(MDIO_RDATA)


@cocotb.test()
async def test_mdio_frames(dut):
    env = HostEnv(dut, cycles=3_000_000)
    await env.reset()
    mmd = MmdModel(dut, prtad=3)

    env.log("MDC divider below the minimum is clamped to 125 clocks")
    await env.write(MDIO_DIV, 10)
    assert await env.read(MDIO_DIV) == 125

    env.log("address, write and read frames")
    await frame(env, OP_ADDRESS, 3, 1, 0x1234)
    await frame(env, OP_WRITE, 3, 1, 0xBEEF)
    await frame(env, OP_ADDRESS, 3, 1, 0x1235)
    await frame(env, OP_WRITE, 3, 1, 0xCAFE)
    await frame(env, OP_ADDRESS, 3, 1, 0x1234)
    assert await frame(env, OP_READ, 3, 1) == 0xBEEF
    assert mmd.regs == {(1, 0x1234): 0xBEEF, (1, 0x1235): 0xCAFE}
    assert await env.read(IRQ_STATUS) >> IRQ_MDIO_DONE & 1

    env.log("post-read-increment reads walk the address")
    assert await frame(env, OP_READ_INC, 3, 1) == 0xBEEF
    assert await frame(env, OP_READ_INC, 3, 1) == 0xCAFE
    assert mmd.address[1] == 0x1236
    assert await frame(env, OP_READ, 3, 1) == 0

    env.log("another port does not answer, the bus reads ones")
    assert await frame(env, OP_READ, 7, 1) == 0xFFFF

    assert mmd.frames[:4] == [(OP_ADDRESS, 3, 1, 0x1234), (OP_WRITE, 3, 1, 0xBEEF),
                              (OP_ADDRESS, 3, 1, 0x1235), (OP_WRITE, 3, 1, 0xCAFE)]
    assert set(mmd.periods) == {125 * CLK_PS}, set(mmd.periods)
    assert min(mmd.periods) >= MIN_PERIOD_PS
    assert set(mmd.high_times) == {(125 - 125 // 2) * CLK_PS}, set(mmd.high_times)

    env.log("an odd divider above the minimum")
    mmd.periods.clear()
    mmd.high_times.clear()
    await env.write(MDIO_DIV, 201)
    await frame(env, OP_ADDRESS, 3, 2, 0x0007)
    assert set(mmd.periods) == {201 * CLK_PS}, set(mmd.periods)
    assert set(mmd.high_times) == {(201 - 201 // 2) * CLK_PS}, set(mmd.high_times)

    env.log("go while busy is ignored")
    count = len(mmd.frames)
    await env.write(MDIO_DATA, 0x55)
    await env.write(MDIO_CTRL, (1 << 31) | (OP_WRITE << 16) | (3 << 8) | 2)
    await env.write(MDIO_CTRL, (1 << 31) | (OP_ADDRESS << 16) | (3 << 8) | 2)
    while await env.read(MDIO_STATUS) & 1:
        await ClockCycles(dut.clk, 50)
    await ClockCycles(dut.clk, 300)
    assert len(mmd.frames) == count + 1
    assert mmd.regs[(2, 7)] == 0x55
