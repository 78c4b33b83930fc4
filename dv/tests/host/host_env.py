"""Testbench environment for gep_host: clocks, resets, APB, and unit models."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbHost

from env.unit_bench import seed

CLK_NS = 3.2
PCLK_NS = 10.0
UNITS = 13
IRQ_W = 12

# Host window, byte offsets (host interface specification, host registers)
HOST_ID = 0x000
HOST_BUILD = 0x004
HOST_READY = 0x008
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
TBL_CTRL = 0x020
TBL_INDEX = 0x024
TBL_STATUS = 0x028
TBL_DATA = [0x030, 0x034, 0x038, 0x03C]
CNT_OVF = 0x040
CNT_OVF_LEVEL = 0x044
CNT_LOST = 0x04C
RXQ_INFO = 0x050
RXQ_DATA = 0x054
RXQ_CTRL = 0x058
RXQ_LEVEL = 0x05C
TXQ_DATA = 0x060
TXQ_SEND = 0x064
TXQ_STATUS = 0x068
MDIO_CTRL = 0x070
MDIO_DATA = 0x074
MDIO_RDATA = 0x078
MDIO_STATUS = 0x07C
MDIO_DIV = 0x080

HOST_ID_VALUE = 0x47450100
OLT_UNITS = set(range(10)) | {12}
ONU_UNITS = {0, 1, 2, 5, 9, 10, 11, 12}

IRQ_CNT_WRAP = 3
IRQ_RXQ_READY = 4
IRQ_TXQ_DONE = 5
IRQ_MDIO_DONE = 6
IRQ_CNT_OVF_LOST = 12
IRQ_CNT_EVT_LOST = 15
IRQ_RXQ_DROP = 13
IRQ_TBL_DONE = 14
IRQ_CRYPT = 16

CNT_HOST_RXQ_DROP = 26
EVENTS_W = 24
BYTES_W = 40


def unit_addr(unit, offset):
    return (unit << 12) | offset


class ApbError(Exception):
    pass


class CfgResponder:
    """Register and table model of the units on the configuration bus."""

    def __init__(self, dut, present, delay=(1, 2), idle_wait=False):
        self.dut = dut
        self.idle_wait = idle_wait
        self.present = present
        self.delay = delay
        self.regs = {}
        self.tables = {}
        self.requests = []
        self.error_units = set()
        self.hold = False
        self.last_valid = 0
        self.withdrawn = 0
        dut.rsp_ack.value = 0
        dut.rsp_err.value = 0
        dut.rsp_rdata.value = 0
        dut.rsp_unit.value = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            # Sleep through idle stretches instead of sampling every cycle
            if self.idle_wait and str(dut.cfg_valid.value) != "1":
                await RisingEdge(dut.cfg_valid)
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid = int(dut.cfg_valid.value)
            if not valid:
                self.last_valid = 0
                continue
            assert not self.last_valid, "configuration request without a gap cycle"
            unit = int(dut.cfg_unit.value)
            req = dict(unit=unit, is_table=int(dut.cfg_is_table.value),
                       table=int(dut.cfg_table_id.value), index=int(dut.cfg_index.value),
                       write=int(dut.cfg_write.value), wdata=int(dut.cfg_wdata.value))
            self.requests.append(req)
            assert unit in self.present, f"request to absent unit {unit}"
            await RisingEdge(dut.clk)
            wait = random.randint(*self.delay) - 1
            for _ in range(wait):
                await RisingEdge(dut.clk)
            while self.hold:
                await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            # A request withdrawn by the host's timeout gets no ack
            if not int(dut.cfg_valid.value):
                self.withdrawn += 1
                continue
            rdata = 0
            if req["is_table"]:
                key = (unit, req["table"], req["index"])
                if req["write"]:
                    self.tables[key] = req["wdata"]
                else:
                    rdata = self.tables.get(key, 0)
            else:
                key = (unit, req["index"])
                if req["write"]:
                    self.regs[key] = req["wdata"] & 0xFFFFFFFF
                else:
                    rdata = self.regs.get(key, 0)
            dut.rsp_unit.value = unit
            dut.rsp_ack.value = 1
            dut.rsp_err.value = 1 if unit in self.error_units else 0
            dut.rsp_rdata.value = rdata
            await RisingEdge(dut.clk)
            dut.rsp_ack.value = 0
            dut.rsp_err.value = 0
            dut.rsp_rdata.value = 0
            self.last_valid = 1
            await ReadOnly()
            self.last_valid = int(dut.cfg_valid.value)


class HostEnv:
    def __init__(self, dut, cycles=400000, pclk_ns=PCLK_NS, cfg_idle_wait=False):
        self.dut = dut
        self.pclk_ns = pclk_ns
        random.seed(seed())
        self.variant = int(dut.VARIANT.value) if hasattr(dut, "VARIANT") else 0
        self.llids = 512 if self.variant == 0 else 64
        self.present = OLT_UNITS if self.variant == 0 else ONU_UNITS
        cocotb.start_soon(self.watchdog(cycles))
        cocotb.start_soon(self.start_clocks())
        dut.units_ready.value = 1
        dut.mdio_i.value = 1
        dut.evt_valid.value = 0
        dut.evt_id.value = 0
        dut.evt_llid.value = 0
        dut.evt_amount.value = 0
        dut.irq_flat.value = 0
        dut.irq_crypt.value = 0
        dut.rx_valid.value = 0
        dut.rx_data.value = 0
        dut.rx_keep.value = 0
        dut.rx_sof.value = 0
        dut.rx_eof.value = 0
        dut.rx_err.value = 0
        dut.rx_llid.value = 0
        dut.tx_ready.value = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        self.apb = ApbHost(ApbBus.from_entity(dut), dut.pclk, timeout_max=100000)
        self.apb.log.setLevel(logging.WARNING)
        self.cfg = CfgResponder(dut, self.present, idle_wait=cfg_idle_wait)

    async def start_clocks(self):
        # Give both resets a falling edge before the first clock edge, so that
        # flops starting from random values are reset asynchronously
        dut = self.dut
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        cocotb.start_soon(Clock(dut.pclk, self.pclk_ns, unit="ns").start())

    async def watchdog(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        raise AssertionError(f"watchdog: test still running after {cycles} clk cycles")

    def log(self, text):
        self.dut._log.info(text)

    async def reset(self):
        self.log("reset both domains")
        self.dut.rst_n.value = 0
        self.dut.presetn.value = 0
        await ClockCycles(self.dut.pclk, 5)
        self.dut.rst_n.value = 1
        self.dut.presetn.value = 1
        await self.wait_ready()

    async def wait_ready(self):
        while not int(self.dut.core_ready.value):
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.pclk, 4)
        self.log("core ready")

    async def write(self, addr, data, strb=-1, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def read(self, addr, error=False):
        value = await self.apb.read(addr, error_expected=error)
        return int.from_bytes(value, "little")

    async def raw_access(self, addr, write=False, data=0, strb=0xF, max_cycles=100000):
        """One APB access driven directly; returns (rdata, pslverr, wait_states)."""
        dut = self.dut
        await FallingEdge(dut.pclk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.paddr.value = addr
        dut.pwrite.value = 1 if write else 0
        dut.pwdata.value = data
        dut.pstrb.value = strb if write else 0
        await RisingEdge(dut.pclk)
        await FallingEdge(dut.pclk)
        dut.penable.value = 1
        waits = 0

        # Look at pready mid-cycle, as the next rising edge will sample it
        while not int(dut.pready.value):
            await FallingEdge(dut.pclk)
            waits += 1
            assert waits < max_cycles, f"APB access to {addr:#06x} never completed"
        rdata = int(dut.prdata.value)
        err = int(dut.pslverr.value)
        await RisingEdge(dut.pclk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        return rdata, err, waits

    def idle_bus(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0

    # Indirect table access
    async def table_write(self, unit, table, index, words):
        for i, word in enumerate(words):
            await self.write(TBL_DATA[i], word)
        await self.write(TBL_INDEX, index)
        await self.write(TBL_CTRL, (1 << 31) | (1 << 16) | (table << 8) | unit)
        return await self.table_wait()

    async def table_read(self, unit, table, index):
        await self.write(TBL_INDEX, index)
        await self.write(TBL_CTRL, (1 << 31) | (table << 8) | unit)
        err = await self.table_wait()
        words = [await self.read(TBL_DATA[i]) for i in range(4)]
        return err, words

    async def table_wait(self):
        for _ in range(1000):
            status = await self.read(TBL_STATUS)
            if not status & 1:
                return (status >> 1) & 1
        raise AssertionError("table access never completed")

    async def counter_read(self, row, cnt_id):
        err, words = await self.table_read(0, 0, row * 32 + cnt_id)
        assert err == 0, "counter read failed"
        word = words[0] | (words[1] << 32)
        return word & ((1 << EVENTS_W) - 1), word >> EVENTS_W

    async def counter_write(self, row, cnt_id, events, nbytes):
        word = (events & ((1 << EVENTS_W) - 1)) | ((nbytes & ((1 << BYTES_W) - 1)) << EVENTS_W)
        err = await self.table_write(0, 0, row * 32 + cnt_id, [word & 0xFFFFFFFF, word >> 32, 0, 0])
        assert err == 0, "counter write failed"

    async def counter_word(self, index):
        """One counter table word through TBL_DATA0 and TBL_DATA1, as (error, word)."""
        await self.write(TBL_INDEX, index)
        await self.write(TBL_CTRL, 1 << 31)
        err = await self.table_wait()
        if err:
            return err, None
        low = await self.read(TBL_DATA[0])
        high = await self.read(TBL_DATA[1])
        return 0, low | high << 32

    async def counter_load(self, index, word):
        """Write one counter table word, as error."""
        return await self.table_write(0, 0, index, [word & 0xFFFFFFFF, word >> 32, 0, 0])
