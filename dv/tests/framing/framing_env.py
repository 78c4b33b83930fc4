"""Cycle-level environment for the gep_mac and gep_rs wrapper (tb_mac_rs)."""

import random
import zlib
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from env.unit_bench import seed
from model.gep_model.rs import crc8

CLK_NS = 3.2

UNIT_RS = 1
UNIT_MAC = 2

RS_BURST_GAP = 0x000
RS_RX_LATENCY = 0x004
MAC_MAX_FRAME = 0x000
MAC_IPG_NUM = 0x004
MAC_IPG_DEN = 0x008
MAC_TX_TIMING = 0x00C

CNT_RS_SLD_DISCARD = 0
CNT_RS_CRC8_DISCARD = 1
CNT_RS_LLID_DISCARD = 2
CNT_MAC_RX_FCS_ERR = 3
CNT_MAC_RX_RUNT = 4
CNT_MAC_RX_OVERSIZE = 5
CNT_MAC_TX_UNDERRUN = 6
CNT_MAC_TX_DATA = 7
CNT_MAC_RX_DATA = 8

LLID_BCAST = 0x7FFF
START, TERM, ERROR, IDLE = 0xFB, 0xFD, 0xFE, 0x07


def fcs(frame):
    return zlib.crc32(bytes(frame)).to_bytes(4, "little")


def llid_bytes(mode, llid):
    return [(mode << 7) | (llid >> 8), llid & 0xFF]


def epon_preamble(mode, llid):
    """Bytes 1 to 8 as gep_rs sends them (byte 1 is the Start character)."""
    body = [0xD5, 0x55, 0x55] + llid_bytes(mode, llid)
    return [START, 0x55] + body + [crc8(body)]


def make_frame(length, ethertype=0x0800, rng=random):
    """A frame from DA to the end of the payload."""
    frame = [0x00, 0x11, 0x22, 0x33, 0x44, 0x55, 0x02, 0x00, 0x00, 0x00, 0x00, 0x01]
    frame += [ethertype >> 8, ethertype & 0xFF]
    frame += [rng.randrange(256) for _ in range(max(0, length - 14))]
    return frame[:length]


def wire_words(octets):
    """Pack (byte, is_control) pairs into XGMII words, filling with idle."""
    octets = list(octets)
    while len(octets) % 4:
        octets.append((IDLE, 1))
    words = []
    for index in range(0, len(octets), 4):
        data = ctrl = 0
        for lane in range(4):
            byte, is_ctrl = octets[index + lane]
            data |= byte << (8 * lane)
            ctrl |= is_ctrl << lane
        words.append((data, ctrl))
    return words


def gmii_lane(state, pins):
    """Lane character of one GMII byte, the next packer state, and whether a frame opens."""
    if state == "idle" and pins.dv:
        return (ERROR if pins.er else START, 1), "frame", True
    if state == "frame" and pins.dv:
        return ((ERROR, 1) if pins.er else (pins.data, 0)), state, False
    if state == "frame":
        return (TERM, 1), "idle", False
    return (IDLE, 1), (state if pins.dv else "idle"), False


def rx_burst(preamble, frame, good_fcs=True):
    """Octets of one received frame: preamble as given (byte 1 becomes Start)."""
    body = list(frame) + list(fcs(frame))
    if not good_fcs:
        body[-1] ^= 0xFF
    octets = [(START, 1)] + [(b, 0) for b in preamble[1:]] + [(b, 0) for b in body]
    octets.append((TERM, 1))
    return octets


def drive_idle_inputs(dut, link_enabled, onu_llid, onu_registered, tx_delay, decrypt_en):
    """Drive every input of the wrapper to its idle value, the GMII side in reset."""
    for name, value in (
        ("rst_n", 0), ("core_ready", 0), ("cfg_valid", 0), ("cfg_unit", 0),
        ("cfg_is_table", 0), ("cfg_index", 0), ("cfg_write", 0), ("cfg_wdata", 0),
        ("time_load", 0), ("time_load_tq", 0), ("time_load_phase", 0),
        ("tx_delay_clocks", tx_delay), ("tx_data", 0), ("tx_keep", 0), ("tx_sof", 0),
        ("tx_eof", 0), ("tx_err", 0), ("tx_llid", 0), ("tx_mpcpdu", 0), ("tx_valid", 0),
        ("xgmii_rxd", 0x07070707), ("xgmii_rxc", 0xF), ("link_enabled", link_enabled),
        ("onu_llid", onu_llid), ("onu_registered", onu_registered),
        ("decrypt_en", decrypt_en), ("gmii_rx_clk", 0), ("gmii_rx_rst_n", 0),
        ("gmii_rxd", 0), ("gmii_rx_dv", 0), ("gmii_rx_er", 0), ("rx_sel_valid", 0),
        ("rx_sel_rate", 0),
    ):
        getattr(dut, name).value = value


class FramingEnv:
    """Drives and samples every port once per clock, at the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.now = {}
        self.txw = []
        self.macw = []
        self.rx_beats = []
        self.rs_cnt = []
        self.mac_cnt = []
        self.bursts = []
        self.irqs = []
        self.handshakes = []
        self.rx_words = deque()
        self.rx_sent = []
        self.tx_frames = deque()
        self.tx_beats = None
        self.tx_index = 0
        self.tx_hold = set()
        self.loopback = False
        self.seed = seed()
        self.rng = random.Random(self.seed)

    async def start(self, link_enabled=0, onu_llid=LLID_BCAST, onu_registered=0, tx_delay=0,
                    decrypt_en=0):
        dut = self.dut
        drive_idle_inputs(dut, link_enabled, onu_llid, onu_registered, tx_delay, decrypt_en)
        # Give reset a falling edge before the clock starts, which also arms the
        # assertions that the wrapper holds off while flops carry random values
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(8):
            await RisingEdge(dut.clk)
        assert int(dut.rs_init_done.value) == 1, "gep_rs did not finish initialization"
        assert int(dut.mac_init_done.value) == 1, "gep_mac did not finish initialization"
        dut.core_ready.value = 1
        await FallingEdge(dut.clk)
        cocotb.start_soon(self._tick())

    # Configuration bus

    async def cfg(self, unit, offset, write=False, wdata=0, table=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.cfg_valid.value = 1
        dut.cfg_unit.value = unit
        dut.cfg_is_table.value = int(table)
        dut.cfg_index.value = offset >> 2
        dut.cfg_write.value = int(write)
        dut.cfg_wdata.value = wdata
        for _ in range(4):
            await FallingEdge(dut.clk)
            if int(dut.cfg_ack.value):
                rdata, err = int(dut.cfg_rdata.value), int(dut.cfg_err.value)
                dut.cfg_valid.value = 0
                await FallingEdge(dut.clk)
                return rdata, err
        raise AssertionError(f"no ack from unit {unit} offset {offset:#x} within 4 clocks")

    # Per-clock sampling and driving

    def _sample(self):
        dut = self.dut
        cyc = self.cycle
        self.now[cyc] = (int(dut.now_tq.value), int(dut.now_phase.value))
        self.txw.append((cyc, int(dut.xgmii_txd.value), int(dut.xgmii_txc.value)))
        meta = dict(llid=int(dut.meta_llid.value), mode=int(dut.meta_mode.value),
                    burst_first=int(dut.meta_burst_first.value),
                    rejected=int(dut.meta_rejected.value),
                    realigned=int(dut.meta_realigned.value),
                    pre45=int(dut.meta_pre45.value))
        self.macw.append((cyc, int(dut.mac_rxd.value), int(dut.mac_rxc.value), meta))
        dests = [int(dut.rx_mpcp_valid.value), int(dut.rx_host_valid.value),
                 int(dut.rx_data_valid.value)]
        if any(dests):
            assert sum(dests) == 1, f"cycle {cyc}: more than one receive destination"
            self.rx_beats.append(dict(
                cycle=cyc, dest=["mpcp", "host", "data"][dests.index(1)],
                data=int(dut.rx_data.value), keep=int(dut.rx_keep.value),
                sof=int(dut.rx_sof.value), eof=int(dut.rx_eof.value), err=int(dut.rx_err.value),
                llid=int(dut.rx_llid.value), arrival=int(dut.rx_arrival.value),
                phase=int(dut.rx_phase.value)))
        if int(dut.rs_cnt_valid.value):
            self.rs_cnt.append((cyc, int(dut.rs_cnt_id.value), int(dut.rs_cnt_llid.value)))
        if int(dut.mac_cnt_valid.value):
            self.mac_cnt.append((cyc, int(dut.mac_cnt_id.value), int(dut.mac_cnt_llid.value),
                                 int(dut.mac_cnt_amount.value)))
        if int(dut.burst_valid.value):
            self.bursts.append(dict(cycle=cyc, llid=int(dut.burst_llid.value),
                                    arrival=int(dut.burst_arrival.value),
                                    phase=int(dut.burst_phase.value),
                                    first=int(dut.burst_first.value),
                                    accepted=int(dut.burst_accepted.value)))
        if int(dut.mac_irq_error.value):
            self.irqs.append(cyc)
        if int(dut.tx_valid.value) and int(dut.tx_ready.value):
            self.handshakes.append((cyc, self.tx_beats[self.tx_index]))
            self.tx_index += 1
            if self.tx_index == len(self.tx_beats):
                self.tx_beats = None

    def _drive_tx(self):
        dut = self.dut
        if self.tx_beats is None and self.tx_frames:
            frame = self.tx_frames.popleft()
            self.tx_beats = frame["beats"]
            self.tx_index = 0
            self.tx_hold = set(frame.get("hold", ()))
        if self.tx_beats is None or self.tx_index in self.tx_hold:
            self.tx_hold.discard(self.tx_index)
            dut.tx_valid.value = 0
            return
        beat = self.tx_beats[self.tx_index]
        dut.tx_data.value = beat["data"]
        dut.tx_keep.value = beat["keep"]
        dut.tx_sof.value = beat["sof"]
        dut.tx_eof.value = beat["eof"]
        dut.tx_err.value = beat["err"]
        dut.tx_llid.value = beat["llid"]
        dut.tx_mpcpdu.value = beat["mpcpdu"]
        dut.tx_valid.value = 1

    def _drive_rx(self):
        dut = self.dut
        if self.loopback and self.txw:
            data, ctrl = self.txw[-1][1], self.txw[-1][2]
        elif self.rx_words:
            data, ctrl = self.rx_words.popleft()
        else:
            data, ctrl = 0x07070707, 0xF
        dut.xgmii_rxd.value = data
        dut.xgmii_rxc.value = ctrl
        self.rx_sent.append((self.cycle, data, ctrl))

    async def _tick(self):
        # Inputs set at a falling edge are taken at the next rising edge, so they
        # belong to the same clock as the outputs sampled just after them
        while True:
            self._drive_tx()
            self._drive_rx()
            await ReadOnly()
            self._sample()
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def wait_idle(self, limit=20000):
        """Wait until every queued frame and word has left, plus a drain time."""
        for _ in range(limit):
            if not self.tx_frames and self.tx_beats is None and not self.rx_words:
                break
            await FallingEdge(self.dut.clk)
        else:
            raise AssertionError(f"stimulus still pending after {limit} clocks")
        await self.wait(80)

    # Stimulus

    def send(self, frame, llid=1, mpcpdu=0, hold=(), err=False):
        beats = []
        for index in range(0, len(frame), 4):
            chunk = frame[index:index + 4]
            data = sum(b << (8 * lane) for lane, b in enumerate(chunk))
            beats.append(dict(data=data, keep=(1 << len(chunk)) - 1, sof=int(index == 0),
                              eof=int(index + 4 >= len(frame)), err=0, llid=llid,
                              mpcpdu=mpcpdu))
        beats[-1]["err"] = int(err)
        self.tx_frames.append(dict(beats=beats, hold=hold))

    def receive(self, octets, idle_after=8):
        first = len(self.rx_words)
        words = wire_words(octets)
        self.rx_words.extend(words)
        self.rx_words.extend([(0x07070707, 0xF)] * idle_after)
        return first

    def queue_idle(self, count):
        self.rx_words.extend([(0x07070707, 0xF)] * count)

    # Views of what was sampled

    def tx_wire_frames(self):
        """Split the transmit words into frames: list of dicts with octets and cycles."""
        frames = []
        current = None
        idle_run = 0
        for cyc, data, ctrl in self.txw:
            octets = [((data >> (8 * lane)) & 0xFF, (ctrl >> lane) & 1) for lane in range(4)]
            if current is None:
                if octets[0] == (START, 1):
                    current = dict(start=cyc, octets=[], cycles=[], idle_before=idle_run)
                elif all(o == (IDLE, 1) for o in octets):
                    idle_run += 1
                    continue
                else:
                    raise AssertionError(f"cycle {cyc}: stray word {data:08x}/{ctrl:x}")
            current["octets"] += octets
            current["cycles"] += [cyc] * 4
            if current is not None and any(c for (_, c) in octets) and len(current["octets"]) > 4:
                current["end"] = cyc
                frames.append(current)
                current = None
                idle_run = 0
        return frames

    def rx_frames(self, since=-1):
        """Group receive beats after a given cycle into frames."""
        frames = []
        current = None
        for beat in (b for b in self.rx_beats if b["cycle"] > since):
            if beat["sof"]:
                assert current is None, f"cycle {beat['cycle']}: sof inside a frame"
                current = dict(beats=[], bytes=[], first=beat)
            assert current is not None, f"cycle {beat['cycle']}: beat outside a frame"
            current["beats"].append(beat)
            for lane in range(4):
                if (beat["keep"] >> lane) & 1:
                    current["bytes"].append((beat["data"] >> (8 * lane)) & 0xFF)
            if beat["eof"]:
                current["err"] = beat["err"]
                current["dest"] = beat["dest"]
                frames.append(current)
                current = None
        return frames

    def time_at(self, cycle):
        return self.now[cycle]
