"""GMII receive driver and the receive select beside the framing environment."""

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from framing_env import FramingEnv, crc8, fcs, llid_bytes

GMII_NS = 8
CLK_PS = 3200
RS_BURST_GAP_1G = 0x008
RS_RX_PATH = 0x00C
CNT_RS_RX_CUT = 32
CNT_RS_FALSE_CARRIER = 33
RATE_10G, RATE_1G = 0, 1

# Words from the edge that takes a word's lane-0 byte to its write
WRITE_PS = 4 * GMII_NS * 1000


def gmii_preamble(mode, llid, realigned=False):
    """Preamble bytes on the GMII, the first of which becomes the Start character."""
    body = [0xD5, 0x55, 0x55] + llid_bytes(mode, llid)
    lead = [0x55] if realigned else [0x55, 0x55]
    return lead + body + [crc8(body)]


def gmii_frame(preamble, frame, good_fcs=True):
    """Bytes of one GMII frame, (byte, rx_dv, rx_er) each."""
    body = list(frame) + list(fcs(frame))
    if not good_fcs:
        body[-1] ^= 0xFF
    return [(b, 1, 0) for b in list(preamble) + body]


class GmiiEnv(FramingEnv):
    """FramingEnv with a GMII source, the receive select and clock edge times."""

    def __init__(self, dut):
        super().__init__(dut)
        self.gmii = deque()
        self.gmii_sent = []
        self.rise_ps = {}
        self.mac_valid = []

    async def start(self, phase_ps=200, **kwargs):
        await super().start(**kwargs)
        cocotb.start_soon(self._edges())
        cocotb.start_soon(self._valid())
        await RisingEdge(self.dut.clk)
        await Timer(phase_ps, unit="ps")
        cocotb.start_soon(Clock(self.dut.gmii_rx_clk, GMII_NS, unit="ns").start())
        cocotb.start_soon(self._drive_gmii())
        self.dut._log.info(f"GMII clock {phase_ps} ps after a clk edge, seed {self.seed}")

    async def _edges(self):
        # A rising edge falls inside the cycle numbered before it, so it starts the next
        while True:
            await RisingEdge(self.dut.clk)
            self.rise_ps[self.cycle + 1] = get_sim_time("ps")

    async def _valid(self):
        while True:
            await FallingEdge(self.dut.clk)
            await Timer(1, unit="ps")
            self.mac_valid.append((self.cycle, int(self.dut.mac_rx_valid.value)))

    async def _drive_gmii(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.gmii_rx_clk)
            byte, dv, er = self.gmii.popleft() if self.gmii else (0, 0, 0)
            dut.gmii_rxd.value = byte
            dut.gmii_rx_dv.value = dv
            dut.gmii_rx_er.value = er
            taken = get_sim_time("ps") + GMII_NS * 500
            self.gmii_sent.append((taken, byte, dv, er))

    def send_gmii(self, octets, idle_after=12):
        """Queue GMII bytes and return the index of the first in gmii_sent order."""
        first = len(self.gmii_sent) + len(self.gmii)
        self.gmii.extend(octets)
        self.gmii.extend([(0, 0, 0)] * idle_after)
        return first

    async def release_gmii(self):
        await FallingEdge(self.dut.gmii_rx_clk)
        self.dut.gmii_rx_rst_n.value = 1

    async def select(self, rate):
        """One rx_sel pulse, returning its cycle."""
        await FallingEdge(self.dut.clk)
        self.dut.rx_sel_valid.value = 1
        self.dut.rx_sel_rate.value = rate
        cycle = self.cycle
        await FallingEdge(self.dut.clk)
        self.dut.rx_sel_valid.value = 0
        return cycle

    def pin_cycle(self, byte_index):
        """Pin-equivalent cycle of the word whose lane 0 is the given GMII byte."""
        written = self.gmii_sent[byte_index][0] + WRITE_PS
        first = min(c for c, t in self.rise_ps.items() if t > written)
        return first + 1

    async def wait_gmii_idle(self, drain=120):
        while self.gmii or self.rx_words:
            await FallingEdge(self.dut.clk)
        await self.wait(drain)
