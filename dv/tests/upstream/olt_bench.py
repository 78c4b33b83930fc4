# OLT upstream testbench

import os
import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from env.burst_pcs import BurstPcs, fcs
from env.cover import cover
from env.fiber import EventQueue, Fiber, one_way_clocks
from env.gmii_pcs import DualRateReceiver
from env.onu_emulator import OnuEmulator
from env.regmap import counter_ids
from env.waits import rising_edges, sample
from model.gep_model.rs import crc8
from model import mpcp
from model.dba import Allowance, TokenRange, grant_is_legal
from model.mpcp import CLOCK_MOD, TQ_CLOCKS, clock_diff, tq_diff
from model.rates import GMII_PERIOD, RATE_1G, RATE_10G, arrival_clocks

CLK_NS = 3.2
CLOCK_PS = 3200
PCLK_NS = 6.4
GMII_NS = 8

# Unit windows
U_HOST, U_MPCP, U_DBA, U_USCHED, U_USMON = 0, 5, 6, 7, 8

# Host registers
HOST_BUILD = 0x004
HOST_READY = 0x008
IRQ_STATUS = 0x010
TBL_CTRL = 0x020
TBL_INDEX = 0x024
TBL_STATUS = 0x028
TBL_DATA = 0x030

# gep_mpcp registers, word addresses
MPCP_CTRL, MPCP_TIME_NOW, MPCP_TIME_SET, MPCP_TIME_LOAD = 0x00, 0x01, 0x02, 0x03
MPCP_SA_HI, MPCP_SA_LO, MPCP_TIMEOUT, MPCP_DRIFT_GUARD = 0x04, 0x05, 0x06, 0x07
MPCP_QUARANTINE, MPCP_SYNC_TIME, MPCP_LASER, MPCP_DEREG = 0x08, 0x09, 0x0B, 0x0D
MPCP_STATUS = 0x0E

# gep_dba registers, byte offsets
DBA_CTRL, DBA_DISC_PERIOD, DBA_DISC_LEN, DBA_REPORT_TQ = 0x00, 0x04, 0x08, 0x0C
DBA_MAX_FRAME, DBA_AHEAD_LIMIT, DBA_CYCLE, DBA_EXCESS = 0x10, 0x14, 0x18, 0x1C

# gep_usched registers, byte offsets
US_LEAD, US_SYNC, US_MAX_RTT, US_ONU_PROC, US_GATE_TQ = 0x00, 0x04, 0x08, 0x0C, 0x10
US_BURST_LEAD, US_DISC_LASER = 0x14, 0x18

# gep_usmon registers, byte offsets
MON_TOL, MON_CLOSE_MARGIN, MON_MISS_LIMIT = 0x00, 0x04, 0x08

# Dual-rate registers, byte offsets in the units of gep_rs, gep_mpcp, gep_dba and gep_usched
U_RS = 1
RS_BURST_GAP_1G, RS_RX_PATH = 0x008, 0x00C
MPCP_DISC_INFO, MPCP_SYNC_TIME_1G = 0x0A, 0x11
DBA_DISC_RATES, DBA_DISC_LEN_1G, DBA_REPORT_1G, DBA_MAX_FRAME_1G = 0x24, 0x28, 0x2C, 0x30
US_SYNC_1G, US_BURST_LEAD_1G, US_RX_DELAY_10G, US_RX_DELAY_1G = 0x24, 0x28, 0x2C, 0x30

# Counter ids
CNT = {name[4:]: value for name, value in counter_ids().items()}
IRQ_REGISTERED, IRQ_DEREGISTERED, IRQ_DRIFT, IRQ_GATE_LATE, IRQ_BURST_MISS = 0, 1, 2, 7, 9

LINK_FREE, LINK_PENDING, LINK_REGISTERED, LINK_RETIRING, LINK_QUARANTINE = 0, 1, 2, 3, 4

OLT_MAC = bytes.fromhex("02000000aa01")


class TestFailure(AssertionError):
    pass


def seed():
    return int(os.environ.get("GEP_SEED", "1"))


class Config:
    """Timeline and allocator settings that a test programs."""

    def __init__(self, **kw):
        self.laser_on = 8
        self.laser_off = 8
        self.sync = 32
        self.lead = 216
        self.onu_proc = 64
        self.gate_tq = 5
        self.max_rtt = 2000
        self.disc_laser_on = 32
        self.disc_laser_off = 32
        self.disc_period = 8000
        self.disc_len = 2048
        self.report_tq = 5
        self.max_frame = 88
        self.cycle = 15625
        self.excess = 15625
        self.burst_lead = 36
        self.tol = 8
        self.close_margin = 16
        self.miss_limit = 8
        self.drift_guard = 16
        self.timeout = 3125000
        self.quarantine = 6250000
        self.max_window = 614

        # Dual-rate settings, at their reset values
        self.sync_1g = 53
        self.report_1g = 52
        self.max_frame_1g = 825
        self.disc_len_1g = None
        self.disc_rates = 0x1
        self.burst_lead_1g = 36
        self.rx_delay_10g = 0
        self.rx_delay_1g = 653
        self.gmii_phase = Fraction(1, 16)
        self.__dict__.update(kw)
        if self.disc_len_1g is None:
            self.disc_len_1g = self.disc_len

    @property
    def guards(self):
        return self.laser_on + self.sync + self.laser_off

    def sync_at(self, rate):
        return self.sync_1g if rate == RATE_1G else self.sync

    def guards_at(self, rate):
        return self.laser_on + self.sync_at(rate) + self.laser_off

    def report_at(self, rate):
        return self.report_1g if rate == RATE_1G else self.report_tq

    def burst_lead_at(self, rate):
        return self.burst_lead_1g if rate == RATE_1G else self.burst_lead

    @property
    def ahead_limit(self):
        return self.lead + self.max_rtt + self.max_window

    @property
    def disc_window(self):
        """Discovery window in the timeline, guards and the largest RTT included."""
        return self.disc_laser_on + self.sync + self.disc_len + self.disc_laser_off + self.max_rtt

    def poll_gap(self, links):
        """Longest wait in clocks between two GATEs to one link while links are polled.

        The link's own window is placed at most the ahead limit away and closes
        after its close margin. The allocator then stops while the timeline runs
        more than the ahead limit past local time, which one discovery window
        and one window of every other link can extend. 100 TQ cover the
        pipelines."""
        wait = (self.ahead_limit + self.max_window + self.close_margin + self.disc_window
                + links * self.max_window + 100)
        return TQ_CLOCKS * wait


class GateRecord:
    def __init__(self, cycle, llid, pdu, window_cycle, rtt_model, rate=RATE_10G):
        self.rate = rate
        self.cycle = cycle
        self.llid = llid
        self.ts = pdu.timestamp
        self.discovery = pdu.discovery
        self.grant = pdu.grants[0] if pdu.grants else None
        self.count = len(pdu.grants)
        self.window_cycle = window_cycle
        self.rtt_model = rtt_model


class OltBench:
    """Clocks, APB, XGMII on both sides, ONU emulators and the checks."""

    def __init__(self, dut, cfg=None, log=None, dual_rate=False):
        self.dut = dut
        self.cfg = cfg or Config()
        self.log = log or dut._log
        self.rng = random.Random(seed())
        self.cycle = 0
        self.events = EventQueue()
        self.receiver = None
        self.gmii_edge = 0
        self.bench_origin = None
        self.gmii_driven = None
        self.gmii_actions = {}
        self.burst_rates = []
        if dual_rate:
            cfg = self.cfg
            self.receiver = DualRateReceiver(
                leads=(cfg.burst_lead, cfg.burst_lead_1g), phase=cfg.gmii_phase,
                lock_clocks=(TQ_CLOCKS * cfg.sync - 20, TQ_CLOCKS * cfg.sync_1g - 20),
                rng=self.rng)
            self.pcs = self.receiver.ten
            self.fiber = Fiber(self.events, self.receiver)
        else:
            self.pcs = BurstPcs(lock_clocks=TQ_CLOCKS * self.cfg.sync - 20, rng=self.rng)
            self.fiber = Fiber(self.events, self.pcs)
        self.onus = []
        self.llids = 512
        self.errors = []
        self.max_errors = 20

        # Downstream record
        self.mpcpdus = []
        self.gates = []
        self.registers = []
        self.time_ref = None
        self.timestamp_checks = 0
        self.burst_starts = []
        self.egress = []
        self.undefined_tx = 0
        self.tx_state = None
        self.rx_last = None
        self.loop_running = False
        self.llid_owner = {}
        self.allowances = {}
        self.configured = False
        self.ingress_frames = 0
        self.collisions_expected = False
        self.disc_info = 0x0003
        self.disc_gates = []

    # Errors

    def fail(self, text):
        self.log.error(text)
        self.errors.append(text)
        if len(self.errors) >= self.max_errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def check(self, condition, text):
        if not condition:
            self.fail(text)
        return condition

    def finish(self):
        for onu in self.onus:
            for seen in onu.late_grants:
                self.fail(f"onu {onu.index}: grant start {seen.start:#x} reached the ONU "
                          f"{seen.light_on - seen.end_cycle} clocks before it, under the "
                          f"processing allowance")
        for first, second, cycle in self.pcs.collision_pairs:
            if self.collisions_expected:
                break
            if first.tag.discovery and second.tag.discovery:
                continue
            self.fail(f"bursts of onu {first.source.index} (grant {first.tag.start:#x}) and onu "
                      f"{second.source.index} (grant {second.tag.start:#x}) overlapped at "
                      f"clock {cycle}")
        if self.receiver is not None and not self.collisions_expected:
            for first, second, edge in self.receiver.one.collision_pairs:
                if first.tag.discovery and second.tag.discovery:
                    continue
                self.fail(f"1 Gb/s bursts of onu {first.source.index} and onu "
                          f"{second.source.index} overlapped at GMII edge {edge}")
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")

    # Start-up

    async def start(self):
        dut = self.dut

        # Give both resets a falling edge before the first clock, because a
        # simulator that starts flops from random values may begin with them low
        dut.clk.value = 0
        dut.pclk.value = 0
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns", impl="gpi").start())
        cocotb.start_soon(Clock(dut.pclk, PCLK_NS, unit="ns", impl="gpi").start())
        dut.xgmii_rxd.value = 0x07070707
        dut.xgmii_rxc.value = 0xF
        dut.s_axis_tdata.value = 0
        dut.s_axis_tkeep.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tvalid.value = 0
        dut.m_axis_tready.value = 1
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0xF
        dut.pprot.value = 0
        dut.mdio_i.value = 1
        if self.receiver is not None:
            dut.gmii_rx_rst_n.value = 0
            dut.gmii_rxd.value = 0
            dut.gmii_rx_dv.value = 0
            dut.gmii_rx_er.value = 0
            dut.gmii_rx_clk.value = 0
            cocotb.start_soon(self.gmii_clock())
        for _ in range(10):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.presetn.value = 1
        if self.receiver is not None:
            dut.gmii_rx_rst_n.value = 1
        cocotb.start_soon(self.loop())
        await self.wait_ready()

    async def gmii_clock(self):
        """gmii_rx_clk with rising edge k at bench clock phase + 2.5k.

        Bench clock n is the clk edge that samples the word driven in bench
        cycle n, so the edges fall 0.2 ns or 1.4 ns after clk edges and the
        PCS model's grid holds in simulated time.
        """
        dut = self.dut
        period = GMII_NS * 1000

        # Wait for bench clock 0, because the clock loop starts some clocks after clk does
        while self.bench_origin is None:
            await FallingEdge(dut.clk)
        origin = self.bench_origin + int(self.cfg.gmii_phase * CLOCK_PS)
        now = int(get_sim_time(unit="ps"))
        first = max(0, -(-(now - origin) // period))
        wait = origin + first * period - now
        if wait:
            await Timer(wait, unit="ps")
        cocotb.start_soon(Clock(dut.gmii_rx_clk, GMII_NS, unit="ns", impl="gpi").start())
        self.gmii_edge = int(first)
        await self.gmii_loop()

    async def gmii_loop(self):
        """Drive each GMII byte half a period ahead of the edge that takes it."""
        dut = self.dut
        one = self.receiver.one
        falling = FallingEdge(dut.gmii_rx_clk)
        rxd, dv, er = dut.gmii_rxd, dut.gmii_rx_dv, dut.gmii_rx_er
        driven = (0, 0, 0)
        while True:
            await falling
            self.gmii_edge += 1
            action = self.gmii_actions.pop(self.gmii_edge, None)
            if action is not None:
                action(self.gmii_edge)
            value = one.byte_at(self.gmii_edge)
            if value != driven:
                if value[0] != driven[0]:
                    rxd.value = value[0]
                if value[1] != driven[1]:
                    dv.value = value[1]
                if value[2] != driven[2]:
                    er.value = value[2]
                driven = value
            self.gmii_driven = value

    def at_gmii_edge(self, edge, action):
        """Call action(edge) at the falling edge just before rising edge edge."""
        if edge <= self.gmii_edge:
            raise TestFailure(f"GMII edge {edge} has passed, the loop is at {self.gmii_edge}")
        self.gmii_actions[edge] = action

    async def wait_ready(self, limit=40000):
        self.log.info("waiting for core ready")
        start = self.cycle
        while True:
            value = await self.apb_read(HOST_READY, allow_error=True)
            if value is not None and value & 1:
                build = await self.apb_read(HOST_BUILD)
                self.llids = build >> 16
                self.log.info(f"core ready after {self.cycle - start} clocks, "
                              f"{self.llids} LLIDs")
                return
            if self.cycle - start > limit:
                shown = "unknown" if value is None else f"{value:#x}"
                raise TestFailure(f"core not ready {limit} clocks after reset: HOST_READY reads "
                                  f"{shown}")
            await self.clocks(200)

    async def clocks(self, count):
        await rising_edges(self.dut.clk, count, CLOCK_PS)

    async def wait_for(self, predicate, limit, what, step=100):
        """Cycle watchdog: wait until predicate() holds or fail after limit clocks."""
        start = self.cycle
        next_report = start + 100000
        while not predicate():
            if self.cycle - start > limit:
                raise TestFailure(f"timed out after {limit} clocks waiting for {what}")
            if self.cycle >= next_report:
                self.log.info(f"  ... clock {self.cycle}, still waiting for {what}")
                next_report += 100000
            await self.clocks(step)
        return self.cycle - start

    # APB

    async def apb(self, addr, write, data=0, allow_error=False, limit=20000):
        dut = self.dut
        await FallingEdge(dut.pclk)
        dut.paddr.value = addr
        dut.pwrite.value = 1 if write else 0
        dut.pwdata.value = data & 0xFFFFFFFF
        dut.pstrb.value = 0xF
        dut.psel.value = 1
        dut.penable.value = 0
        await FallingEdge(dut.pclk)
        dut.penable.value = 1
        waited = 0
        while True:
            await ReadOnly()
            ready = dut.pready.value
            if ready.is_resolvable and int(ready) == 1:
                rdata = dut.prdata.value
                err = dut.pslverr.value
                break
            waited += 1
            if waited > limit:
                raise TestFailure(f"APB {'write' if write else 'read'} of {addr:#06x} got no "
                                  f"PREADY in {limit} pclk cycles")
            await FallingEdge(dut.pclk)
        await RisingEdge(dut.pclk)
        await FallingEdge(dut.pclk)
        dut.psel.value = 0
        dut.penable.value = 0
        slverr = err.is_resolvable and int(err) == 1
        if slverr or not err.is_resolvable:
            if allow_error:
                return None
            raise TestFailure(f"APB {'write' if write else 'read'} of {addr:#06x} ended "
                              f"with PSLVERR")
        if write:
            return 0
        if not rdata.is_resolvable:
            if allow_error:
                return None
            raise TestFailure(f"APB read of {addr:#06x} returned {rdata}")
        return int(rdata)

    async def apb_read(self, addr, allow_error=False):
        return await self.apb(addr, False, allow_error=allow_error)

    async def apb_write(self, addr, data):
        await self.apb(addr, True, data)

    async def unit_write(self, unit, offset, data):
        await self.apb_write((unit << 12) | offset, data)

    async def unit_read(self, unit, offset):
        return await self.apb_read((unit << 12) | offset)

    async def mpcp_write(self, word, data):
        await self.unit_write(U_MPCP, 4 * word, data)

    async def mpcp_read(self, word):
        return await self.unit_read(U_MPCP, 4 * word)

    async def table_access(self, unit, table, index, write=False, data=0):
        if write:
            for i in range(4):
                await self.apb_write(TBL_DATA + 4 * i, (data >> (32 * i)) & 0xFFFFFFFF)
        await self.apb_write(TBL_INDEX, index)
        await self.apb_write(TBL_CTRL, (1 << 31) | ((1 if write else 0) << 16)
                             | (table << 8) | unit)
        for _ in range(200):
            status = await self.apb_read(TBL_STATUS)
            if not status & 1:
                break
        else:
            raise TestFailure(f"table access unit {unit} table {table} index {index} "
                              f"still busy")
        if status & 2:
            raise TestFailure(f"table access unit {unit} table {table} index {index} "
                              f"ended with an error")
        if write:
            return 0
        value = 0
        for i in range(4):
            value |= (await self.apb_read(TBL_DATA + 4 * i)) << (32 * i)
        return value

    async def link_entry(self, llid):
        entry = await self.table_access(U_MPCP, 0, llid)
        return {
            "last": entry & 0xFFFFFFFF,
            "rtt": (entry >> 32) & 0xFFFF,
            "mac": ((entry >> 48) & ((1 << 48) - 1)).to_bytes(6, "big"),
            "gen": (entry >> 96) & 0xF,
            "state": (entry >> 100) & 0x7,
            "rate": (entry >> 105) & 0x1,
        }

    async def counter(self, name, llid=None):
        llids = self.llids
        row = llids if llid is None or llid >= llids else llid
        entry = await self.table_access(U_HOST, 0, row * 32 + CNT[name])
        return entry & 0xFFFFFF

    async def counter_sum(self, name, rows):
        total = await self.counter(name, None)
        for llid in rows:
            if llid < self.llids:
                total += await self.counter(name, llid)
        return total

    # Configuration

    async def configure(self):
        cfg = self.cfg
        self.log.info("programming MPCP, allocator, timeline and burst monitor")
        await self.unit_write(U_DBA, DBA_CTRL, 0)
        await self.mpcp_write(MPCP_SA_HI, int.from_bytes(OLT_MAC[0:2], "big"))
        await self.mpcp_write(MPCP_SA_LO, int.from_bytes(OLT_MAC[2:6], "big"))
        await self.mpcp_write(MPCP_SYNC_TIME, cfg.sync)
        await self.mpcp_write(MPCP_LASER, cfg.laser_on | (cfg.laser_off << 8))
        await self.mpcp_write(MPCP_DRIFT_GUARD, cfg.drift_guard)
        await self.mpcp_write(MPCP_TIMEOUT, cfg.timeout)
        await self.mpcp_write(MPCP_QUARANTINE, cfg.quarantine)
        await self.unit_write(U_USCHED, US_LEAD, cfg.lead)
        await self.unit_write(U_USCHED, US_SYNC, cfg.sync)
        await self.unit_write(U_USCHED, US_MAX_RTT, cfg.max_rtt)
        await self.unit_write(U_USCHED, US_ONU_PROC, cfg.onu_proc)
        await self.unit_write(U_USCHED, US_GATE_TQ, cfg.gate_tq)
        await self.unit_write(U_USCHED, US_BURST_LEAD, cfg.burst_lead)
        await self.unit_write(U_USCHED, US_DISC_LASER, cfg.disc_laser_on | (cfg.disc_laser_off << 16))
        await self.unit_write(U_USMON, MON_TOL, cfg.tol)
        await self.unit_write(U_USMON, MON_CLOSE_MARGIN, cfg.close_margin)
        await self.unit_write(U_USMON, MON_MISS_LIMIT, cfg.miss_limit)
        await self.unit_write(U_DBA, DBA_DISC_PERIOD, cfg.disc_period)
        await self.unit_write(U_DBA, DBA_DISC_LEN, cfg.disc_len)
        await self.unit_write(U_DBA, DBA_REPORT_TQ, cfg.report_tq)
        await self.unit_write(U_DBA, DBA_MAX_FRAME, cfg.max_frame)
        await self.unit_write(U_DBA, DBA_AHEAD_LIMIT, cfg.ahead_limit)
        await self.unit_write(U_DBA, DBA_CYCLE, cfg.cycle)
        await self.unit_write(U_DBA, DBA_EXCESS, cfg.excess)
        if self.receiver is not None:
            await self.configure_dual_rate()

        # Let frames already queued leave before the checks start
        await self.clocks(3000)
        self.configured = True

    async def configure_dual_rate(self):
        cfg = self.cfg
        self.log.info(f"programming both rates, DISC_RATES {cfg.disc_rates:#x}, 1 Gb/s D "
                      f"{cfg.rx_delay_1g} clocks, GMII edges {float(cfg.gmii_phase * 3.2):.1f} ns "
                      f"after clk edges")
        await self.mpcp_write(MPCP_SYNC_TIME_1G, cfg.sync_1g)
        await self.unit_write(U_USCHED, US_SYNC_1G, cfg.sync_1g)
        await self.unit_write(U_USCHED, US_BURST_LEAD_1G, cfg.burst_lead_1g)
        await self.unit_write(U_USCHED, US_RX_DELAY_10G, cfg.rx_delay_10g)
        await self.unit_write(U_USCHED, US_RX_DELAY_1G, cfg.rx_delay_1g)
        await self.unit_write(U_DBA, DBA_DISC_LEN_1G, cfg.disc_len_1g)
        await self.unit_write(U_DBA, DBA_REPORT_1G, cfg.report_1g)
        await self.unit_write(U_DBA, DBA_MAX_FRAME_1G, cfg.max_frame_1g)
        await self.unit_write(U_DBA, DBA_DISC_RATES, cfg.disc_rates)
        self.disc_info = await self.mpcp_read(MPCP_DISC_INFO) & 0xFFFF
        self.check(self.disc_info == 0x0003, f"DISC_INFO reads {self.disc_info:#06x}, reset "
                                             f"value 0x0003")

    async def set_allowance(self, llids, committed, peak, g_bucket, p_bucket, max_grant):
        value = (committed | (peak << 16) | (g_bucket << 32) | (p_bucket << 48)
                 | (max_grant << 64))
        for llid in llids:
            await self.table_access(U_DBA, 0, llid, write=True, data=value)
            self.allowances[llid] = Allowance(committed, peak, g_bucket, p_bucket, max_grant)

    async def enable(self, poll=True, discovery=True):
        await self.unit_write(U_DBA, DBA_CTRL, (1 if poll else 0) | (2 if discovery else 0))

    # ONUs

    def add_onu(self, km=2.0, down=None, up=None, **kw):
        index = len(self.onus)
        mac = bytes([0x02, 0x00, 0x00, 0x01, index >> 8, index & 0xFF])
        laser = {"laser_on": self.cfg.laser_on, "laser_off": self.cfg.laser_off}
        laser.update(kw)
        onu = OnuEmulator(index, mac, random.Random(self.rng.getrandbits(32)), self.log, **laser)
        down = one_way_clocks(km) if down is None else down
        up = one_way_clocks(km) if up is None else up
        self.fiber.attach(onu, down, up)
        self.onus.append(onu)
        return onu

    def rtt_model_tq(self, onu):
        if self.rate_of(onu) == RATE_1G and self.time_ref is not None:
            # Count the GMII edge phase from an OLT TQ boundary, where the DA leaves the ONU
            boundary = (self.time_ref[0] - self.time_ref[1]) % TQ_CLOCKS
            phase = (self.cfg.gmii_phase - boundary) % GMII_PERIOD
            arrival = arrival_clocks(RATE_1G, onu.down_clocks + onu.up_clocks, phase)
            return mpcp.rtt_tq(arrival // TQ_CLOCKS, arrival % TQ_CLOCKS, 0, self.cfg.rx_delay_1g)
        return (onu.down_clocks + onu.up_clocks + 2) // TQ_CLOCKS

    def onu_by_llid(self, llid):
        return self.llid_owner.get(llid)

    def onu_by_mac(self, mac):
        for onu in self.onus:
            if onu.mac == mac:
                return onu
        return None

    def settled(self, onu):
        """Registered, with its REGISTER_ACK past the OLT's receiver for a while."""
        return (onu.state == "registered" and onu.registered_at is not None
                and self.cycle > onu.registered_at + 2000)

    def registered(self):
        return [onu for onu in self.onus if onu.state == "registered"]

    # Clock loop

    async def loop(self):
        dut = self.dut
        self.loop_running = True
        falling = FallingEdge(dut.clk)
        xgmii_txd, xgmii_txc = dut.xgmii_txd, dut.xgmii_txc
        burst_start, tvalid = dut.burst_start, dut.m_axis_tvalid
        receiver = self.receiver
        burst_rate = dut.burst_rate if receiver is not None else None
        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle
            if self.bench_origin is None:
                self.bench_origin = int(get_sim_time(unit="ps")) - CLOCK_PS // 2 * (2 * cycle - 1)

            # Sample the transmit pins
            data = sample(xgmii_txd)
            ctrl = sample(xgmii_txc)
            if data is not None and ctrl is not None:
                if self.tx_state is not None or ctrl != 0xF or data != 0x07070707:
                    self.tx_word(cycle, data, ctrl)
            else:
                self.undefined_tx += 1

            # Drive the receive word of this clock, which the design samples at the next edge
            word = self.pcs.word_at(cycle)
            if word != self.rx_last:
                self.rx_last = word
                dut.xgmii_rxd.value = word[0]
                dut.xgmii_rxc.value = word[1]

            # Strobe and egress
            if sample(burst_start):
                self.burst_starts.append(cycle)
                if receiver is not None:
                    rate = sample(burst_rate)
                    if rate is None:
                        self.fail(f"clock {cycle}: burst_rate is X with burst_start")
                        rate = RATE_10G
                    self.burst_rates.append((cycle, rate))
                    receiver.strobe(cycle, rate)
            if sample(tvalid):
                self.egress_beat(cycle)

            if self.events.heap and self.events.heap[0][0] <= cycle:
                self.events.run_until(cycle)
            if cycle % 50000 == 0:
                (receiver or self.pcs).prune(cycle)

    # Downstream parsing

    def tx_word(self, cycle, data, ctrl):
        lanes = [((data >> (8 * i)) & 0xFF, (ctrl >> i) & 1) for i in range(4)]
        if self.tx_state is None:
            if lanes[0] == (0xFB, 1):
                self.tx_state = {"start": cycle, "bytes": bytearray([0x55]), "error": False}
                lanes = lanes[1:]
            else:
                return
        state = self.tx_state
        for byte, is_ctrl in lanes:
            if is_ctrl:
                if byte == 0xFD:
                    self.tx_state = None
                    self.tx_frame(state)
                    return
                if byte == 0xFE:
                    state["error"] = True
                    continue
                state["error"] = True
                continue
            state["bytes"].append(byte)

    def tx_frame(self, state):
        raw = bytes(state["bytes"])
        start = state["start"]
        if state["error"] or len(raw) < 8 + 64:
            llid = ((raw[5] & 0x7F) << 8) | raw[6] if len(raw) >= 8 else None
            self.fail(f"downstream frame of {len(raw)} bytes to LLID {llid} at clock {start}"
                      f"{' ended by an error character' if state['error'] else ''}")
            return
        pre, frame, crc = raw[:8], raw[8:-4], raw[-4:]
        self.check(pre[2] == 0xD5, f"downstream SLD {pre[2]:#04x} at clock {start}")
        self.check(crc8(pre[2:7]) == pre[7], f"downstream CRC-8 wrong at clock {start}")
        self.check(fcs(frame) == crc, f"downstream FCS wrong at clock {start}")
        mode = pre[5] >> 7
        llid = ((pre[5] & 0x7F) << 8) | pre[6]
        da_cycle = start + 2
        clocks = (len(raw) + 3) // 4
        pdu = mpcp.decode(frame)
        if not self.configured:
            if pdu is not None and self.time_ref is None:
                self.time_ref = (da_cycle, TQ_CLOCKS * pdu.timestamp)
            return
        if pdu is not None:
            self.on_mpcpdu(da_cycle, llid, mode, pdu, frame)
        self.fiber.downstream(da_cycle, frame, llid, mode, clocks)

    def olt_clocks(self, cycle):
        """OLT local time in clocks at a pin clock, from the time reference."""
        ref_cycle, ref_clocks = self.time_ref
        return (ref_clocks + cycle - ref_cycle) % CLOCK_MOD

    def on_mpcpdu(self, cycle, llid, mode, pdu, frame):
        self.mpcpdus.append((cycle, llid, mode, pdu))

        # Check the timestamp against the clock count
        if self.time_ref is None:
            self.time_ref = (cycle, TQ_CLOCKS * pdu.timestamp)
            self.log.info(f"time reference: timestamp {pdu.timestamp:#010x} at clock {cycle}")
        else:
            error = clock_diff(TQ_CLOCKS * pdu.timestamp, self.olt_clocks(cycle))
            self.timestamp_checks += 1
            self.check(error == 0, f"timestamp {pdu.timestamp:#010x} at clock {cycle} is "
                                   f"{error} clocks off the local time "
                                   f"{self.olt_clocks(cycle) / TQ_CLOCKS:.1f} TQ")
        self.check(pdu.sa == OLT_MAC, f"MPCPDU SA {pdu.sa.hex()} at clock {cycle}")

        if pdu.opcode == mpcp.OP_GATE:
            self.on_gate(cycle, llid, mode, pdu)
        elif pdu.opcode == mpcp.OP_REGISTER:
            self.check(llid == mpcp.BCAST_LLID and mode == 1,
                       f"REGISTER sent with LLID {llid:#x} mode {mode}")
            self.registers.append((cycle, pdu))
            onu = self.onu_by_mac(pdu.da)
            if pdu.flags == mpcp.REG_ACK:
                self.check(pdu.port not in self.llid_owner,
                           f"LLID {pdu.port:#x} assigned while still owned")
                self.llid_owner[pdu.port] = onu
                want = self.cfg.sync_at(self.rate_of(onu))
                self.check(pdu.sync_time == want,
                           f"REGISTER sync time {pdu.sync_time}, expected {want}")
            elif pdu.flags == mpcp.REG_DEREGISTER:
                self.llid_owner.pop(pdu.port, None)
        else:
            self.fail(f"OLT sent opcode {pdu.opcode:#06x}")

    def on_gate(self, cycle, llid, mode, pdu):
        cfg = self.cfg
        rate = RATE_10G
        if pdu.discovery:
            self.check(llid == mpcp.BCAST_LLID and mode == 1,
                       f"discovery GATE with LLID {llid:#x} mode {mode}")
            rtt = 0
            if self.receiver is not None:
                rate = self.check_disc_info(cycle, pdu)
        else:
            self.check(mode == 0 and llid != mpcp.BCAST_LLID,
                       f"normal GATE with LLID {llid:#x} mode {mode}")
            onu = self.onu_by_llid(llid)
            rtt = self.rtt_model_tq(onu) if onu else None
            rate = self.rate_of(onu)
        if not self.check(len(pdu.grants) == 1, f"GATE with {len(pdu.grants)} grants"):
            return
        grant = pdu.grants[0]
        window_cycle = None
        if rtt is not None:
            window_cycle = cycle + TQ_CLOCKS * tq_diff((grant.start + rtt) % mpcp.TIME_MOD,
                                                       pdu.timestamp)
        record = GateRecord(cycle, llid, pdu, window_cycle, rtt, rate)
        self.gates.append(record)

        # Deadline: the GATE leaves by start - ONU_PROC - GATE
        slack = tq_diff(grant.start, pdu.timestamp) - cfg.onu_proc - cfg.gate_tq
        self.check(slack >= 0, f"GATE to {llid:#x} left {-slack} TQ after its deadline "
                               f"(start {grant.start:#x}, timestamp {pdu.timestamp:#x})")
        if pdu.discovery:
            self.log.info(f"clock {cycle}: discovery GATE, start {grant.start:#010x}, "
                          f"length {grant.length} TQ, {tq_diff(grant.start, pdu.timestamp)} TQ "
                          f"ahead")
            disc_len = cfg.disc_len_1g if rate == RATE_1G else cfg.disc_len
            want = cfg.disc_laser_on + cfg.sync_at(rate) + disc_len + cfg.disc_laser_off
            self.check(grant.length == want, f"discovery GATE length {grant.length}, "
                                             f"expected {want}")
        else:
            self.check(grant.length >= cfg.guards_at(rate) + cfg.report_at(rate),
                       f"GATE to {llid:#x} of {grant.length} TQ is shorter than its guards "
                       f"and REPORT allowance")

    def rate_of(self, onu):
        return getattr(onu, "rate", RATE_10G) if onu is not None else RATE_10G

    def check_disc_info(self, cycle, pdu):
        """Rate of a discovery GATE, from its window bit, with its sync time and capability bits."""
        info = pdu.disc_info
        window = info & mpcp.DISC_WINDOW_BITS
        self.check(window in (mpcp.DISC_INFO_1G, mpcp.DISC_INFO_10G),
                   f"discovery GATE at clock {cycle} carries {info:#06x}, not one window bit")
        rate = RATE_1G if window == mpcp.DISC_INFO_1G else RATE_10G
        want = mpcp.window_disc_info(self.disc_info, rate)
        self.check(info == want, f"discovery GATE at clock {cycle} carries {info:#06x}, "
                                 f"expected {want:#06x}")
        self.check(pdu.sync_time == self.cfg.sync_at(rate),
                   f"discovery GATE of rate {rate} with sync time {pdu.sync_time}")
        self.disc_gates.append((cycle, rate))
        return rate

    # Egress

    def egress_beat(self, cycle):
        dut = self.dut
        data = int(dut.m_axis_tdata.value)
        keep = int(dut.m_axis_tkeep.value)
        last = int(dut.m_axis_tlast.value)
        user = int(dut.m_axis_tuser.value)
        state = getattr(self, "egress_state", None)
        if state is None:
            state = self.egress_state = bytearray()
        for i in range(4):
            if keep & (1 << i):
                state.append((data >> (8 * i)) & 0xFF)
        if last:
            self.egress.append((cycle, user & 0x7FFF, bool(user >> 15), bytes(state)))
            self.egress_state = None

    # Checks over the whole run

    def window_intervals(self):
        """Windows at the receiver in clocks, guards included."""
        out = []
        for gate in self.gates:
            if gate.window_cycle is None:
                continue
            length = gate.grant.length + (self.cfg.max_rtt if gate.discovery else 0)
            out.append((gate.window_cycle, gate.window_cycle + TQ_CLOCKS * length, gate))
        return out

    def check_no_overlap(self):
        intervals = sorted(self.window_intervals(), key=lambda item: item[0])
        latest = None
        for start, end, gate in intervals:
            if latest is not None and start < latest[1]:
                self.fail(f"window of {gate.llid:#x} at clock {start} overlaps the window "
                          f"of {latest[2].llid:#x} ending at clock {latest[1]}")
            if latest is None or end > latest[1]:
                latest = (start, end, gate)
        return len(intervals)

    def check_one_outstanding(self):
        """A link's next GATE leaves only after its previous window ended."""
        last = {}
        count = 0
        for gate in self.gates:
            if gate.discovery or gate.window_cycle is None:
                continue
            previous = last.get(gate.llid)
            if previous is not None:
                end = previous.window_cycle + TQ_CLOCKS * previous.grant.length
                count += 1
                self.check(gate.cycle > end,
                           f"GATE to {gate.llid:#x} at clock {gate.cycle} before its previous "
                           f"window ended at clock {end}")
            last[gate.llid] = gate
        return count

    def check_burst_strobes(self):
        """burst_start leads the start of every window by BURST_LEAD_CYC."""
        strobes = set(self.burst_starts)
        missing = 0
        for start, _, gate in self.window_intervals():
            if gate.discovery or gate.rtt_model is None:
                continue
            if start + TQ_CLOCKS * 20 > self.cycle:
                continue
            lead = self.cfg.burst_lead_at(gate.rate)
            if start - lead not in strobes:
                missing += 1
                if missing <= 3:
                    self.fail(f"no burst_start {lead} clocks before the window "
                              f"of {gate.llid:#x} at clock {start}")
        return missing

    # Common sequences

    async def bring_up(self, allowance_llids=range(0), allowance=None):
        await self.start()
        await self.configure()
        if allowance is not None:
            self.log.info(f"allowance {allowance} for {len(allowance_llids)} LLIDs")
            await self.set_allowance(allowance_llids, *allowance)

    def admit(self, onus, batch):
        """Let only the first batch of unregistered ONUs answer discovery."""
        waiting = [onu for onu in onus if onu.state != "registered"]
        for position, onu in enumerate(waiting):
            onu.discovery_enabled = position < batch

    async def register_all(self, limit=600000, onus=None, batch=None):
        onus = self.onus if onus is None else onus
        self.log.info(f"enabling polling and discovery for {len(onus)} ONUs")
        await self.enable()
        last = -1

        def done():
            nonlocal last
            if batch:
                self.admit(onus, batch)
            count = sum(1 for onu in onus if self.settled(onu))
            if count != last:
                self.log.info(f"clock {self.cycle}: {count} of {len(onus)} ONUs registered, "
                              f"{len(self.gates)} GATEs, {len(self.registers)} REGISTERs")
                last = count
            return count == len(onus)

        await self.wait_for(done, limit, f"registration of {len(onus)} ONUs", step=500)

    async def run_clocks(self, count, what="traffic"):
        self.log.info(f"running {count} clocks of {what}")
        end = self.cycle + count
        while self.cycle < end:
            await self.clocks(min(20000, end - self.cycle))
            self.log.info(f"  clock {self.cycle}: {len(self.gates)} GATEs, "
                          f"{self.timestamp_checks} timestamps checked, "
                          f"{sum(len(o.sent) for o in self.onus)} frames sent upstream")

    async def check_rtts(self, onus=None, limit=1.0):
        """Measured RTT from the link table against the fiber model."""
        worst = 0.0
        for onu in onus or self.registered():
            entry = await self.link_entry(onu.llid)
            fiber = (onu.down_clocks + onu.up_clocks) / TQ_CLOCKS
            error = entry["rtt"] - fiber
            worst = max(worst, abs(error))
            self.log.info(f"onu {onu.index} llid {onu.llid:#x}: RTT {entry['rtt']} TQ, fiber "
                          f"{fiber:.1f} TQ, error {error:+.1f} TQ, state {entry['state']}")
            phase = (onu.down_clocks + onu.up_clocks) % TQ_CLOCKS
            cover(f"up_rtt_phase_{phase}", abs(error) < limit)
            self.check(abs(error) < limit, f"onu {onu.index}: RTT {entry['rtt']} TQ is "
                                           f"{error:+.1f} TQ off the fiber's {fiber:.1f}")
            self.check(entry["state"] == LINK_REGISTERED,
                       f"onu {onu.index}: link state {entry['state']}, expected registered")
            self.check(entry["mac"] == onu.mac, f"onu {onu.index}: link MAC {entry['mac'].hex()}")
        return worst

    async def check_counters_zero(self, names, llids):
        for name in names:
            total = await self.counter_sum(name, llids)
            self.log.info(f"{name}: {total}")
            self.check(total == 0, f"{name} counted {total}")

    def check_steady(self):
        windows = self.check_no_overlap()
        paced = self.check_one_outstanding()
        self.check_burst_strobes()
        self.check(self.pcs.lost_frame_bytes == 0,
                   f"{self.pcs.lost_frame_bytes} frame bytes sent during the receiver lock time")
        self.log.info(f"{windows} windows without overlap, {paced} GATEs paced one per window, "
                      f"{self.timestamp_checks} timestamps exact")
        self.check(self.timestamp_checks > 0, "no timestamp was checked")

    def data_sent(self, onus=None):
        return [f for onu in (onus or self.onus) for f in onu.sent if f.kind == "data"]

    def check_delivery(self, settle_cycle):
        """Every data frame that reached the OLT before settle_cycle left on the egress."""
        delivered = {frame[3][14:19] for frame in self.egress if not frame[2]}
        missing = [f for f in self.data_sent() if f.arrival < settle_cycle
                   and f.tag not in delivered and not f.lost]
        self.check(not missing, f"{len(missing)} upstream frames never left the egress, "
                                f"first from onu {missing[0].onu} at clock {missing[0].arrival}"
                   if missing else "")
        return len(delivered)

    # Downstream load

    async def downstream_load(self, llids, size=1518):
        """Back-to-back frames on the ingress to the given LLIDs."""
        dut = self.dut
        while True:
            targets = [llid for llid in llids() if llid is not None]
            if not targets:
                await self.clocks(100)
                continue
            llid = self.rng.choice(targets)
            frame = bytes.fromhex("02aa000000ff") + OLT_MAC + b"\x88\xb6" + bytes(size - 18)
            for offset in range(0, len(frame), 4):
                chunk = frame[offset:offset + 4]
                await FallingEdge(dut.clk)
                dut.s_axis_tdata.value = int.from_bytes(chunk.ljust(4, b"\0"), "little")
                dut.s_axis_tkeep.value = (1 << len(chunk)) - 1
                dut.s_axis_tlast.value = 1 if offset + 4 >= len(frame) else 0
                dut.s_axis_tuser.value = llid
                dut.s_axis_tvalid.value = 1
                while True:
                    await RisingEdge(dut.clk)
                    ready = dut.s_axis_tready.value
                    if ready.is_resolvable and int(ready):
                        break
            await FallingEdge(dut.clk)
            dut.s_axis_tvalid.value = 0
            self.ingress_frames += 1

    def measure_efficiency(self, begin, end):
        """Granted time and the frames with their gaps in windows starting in [begin, end)."""
        cfg = self.cfg
        granted = guarded = windows = 0
        spans = set()
        llids = {onu.llid for onu in self.onus}
        for gate in self.gates:
            if gate.discovery or gate.window_cycle is None or gate.llid not in llids:
                continue
            if not begin <= gate.window_cycle < end:
                continue
            windows += 1
            guarded += gate.grant.length
            granted += gate.grant.length - cfg.guards
            spans.add((gate.llid, gate.grant.start))
        used = sum(sent.clocks for onu in self.onus for sent in onu.sent
                   if sent.kind in ("data", "report") and (sent.llid, sent.grant_start) in spans)
        return windows, granted, guarded, used / TQ_CLOCKS

    def check_grants(self, max_grant, allowance=None):
        """Every data part is one that the allocator model gives for the link's REPORT.

        The bench does not see the local time of a visit. It lies between the
        end of the link's previous window at the receiver, taken 1 TQ early for
        the RTT rounding, and the departure of the GATE, or between the arrival
        of the REGISTER_REQ and the first GATE. The excess budget lies between
        EXCESS_TQ less the data granted in one CYCLE_TQ and EXCESS_TQ.
        """
        cfg = self.cfg
        reports = {}
        for onu in self.onus:
            for sent in onu.sent:
                if sent.kind == "report":
                    reports.setdefault(sent.llid, []).append(
                        (sent.arrival + 2, mpcp.queue_set_totals(sent.pdu)))
        normal = [gate for gate in self.gates
                  if not gate.discovery and gate.window_cycle is not None]
        parts = [(gate, gate.grant.length - cfg.guards - cfg.report_tq) for gate in normal]

        # Collect the registration of every LLID
        registered = []
        for cycle, pdu in self.registers:
            onu = self.onu_by_mac(pdu.da)
            if pdu.flags != mpcp.REG_ACK or onu is None:
                continue
            requests = [sent.arrival for sent in onu.sent
                        if sent.kind == "register_req" and sent.arrival <= cycle]
            if requests:
                earliest = self.olt_clocks(max(requests)) // TQ_CLOCKS
                registered.append((cycle, pdu.port, earliest))

        checked = 0
        widths = []
        links = {}
        for gate, data in parts:
            self.check(data >= 0, f"GATE to {gate.llid:#x} of {gate.grant.length} TQ has no "
                                  f"room for its REPORT")
            entry = (allowance if allowance is not None
                     else self.allowances.get(gate.llid, Allowance()))

            # Restart the link's tokens at its registration
            link = links.get(gate.llid)
            since = link["gate"].cycle if link else -1
            joined = [item for item in registered
                      if item[1] == gate.llid and since < item[0] < gate.cycle]
            if joined:
                tokens = TokenRange(entry, cfg.max_frame)
                tokens.register(joined[-1][2], gate.ts)
                link = links[gate.llid] = {"tokens": tokens, "gate": None,
                                           "joined": joined[-1][0]}
                earliest = joined[-1][2]
            elif link is None:
                continue
            else:
                before = link["gate"]
                earliest = (before.grant.start + before.rtt_model + before.grant.length
                            - 1) % mpcp.TIME_MOD
            before = link["gate"]
            link["gate"] = gate

            # Take the last REPORT that reached the table before the visit
            if before is None:
                totals = []
            else:
                window_end = before.window_cycle + TQ_CLOCKS * before.grant.length
                seen = [totals for arrival, totals in reports.get(gate.llid, [])
                        if link["joined"] < arrival <= window_end]
                totals = seen[-1] if seen else []

            # Bound the excess left by everything granted within one cycle
            spent = sum(other_data for other, other_data in parts if other is not gate
                        and tq_diff(other.ts, earliest - cfg.cycle) > 0
                        and tq_diff(other.ts, gate.ts + cfg.ahead_limit) <= 0)
            excess = (max(0, cfg.excess - spent), cfg.excess)
            possible, (low, high) = link["tokens"].visit(earliest, gate.ts, excess, totals,
                                                         max(0, data))
            checked += 1
            widths.append(high - low)
            self.check(grant_is_legal(data, totals, max_grant, cfg.max_frame),
                       f"GATE to {gate.llid:#x} at clock {gate.cycle} grants {data} TQ of data "
                       f"after a REPORT of {totals}")
            self.check(possible, f"GATE to {gate.llid:#x} at clock {gate.cycle} grants {data} TQ "
                                 f"of data, the model gives none of that for a REPORT of "
                                 f"{totals} and an allowance of {low} to {high} TQ")
        if widths:
            widths.sort()
            self.log.info(f"{checked} data parts checked against the allocator model, allowance "
                          f"range {widths[len(widths) // 2]} TQ wide in the median, "
                          f"{widths[-1]} TQ at most")
        return checked


def space_offsets(onus, slot, first=20):
    """Discovery offsets that keep the REGISTER_REQs of one window apart at the receiver."""
    at = first
    for onu in sorted(onus, key=lambda item: item.down_clocks + item.up_clocks):
        rtt = (onu.down_clocks + onu.up_clocks) // TQ_CLOCKS
        at = max(at, rtt + first)
        onu.forced_offset = at - rtt
        at += slot
