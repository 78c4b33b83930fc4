"""Drivers and monitors shared by the gep_mpcp unit tests."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from env.unit_bench import cfg_handshake

CNT = {
    "BAD_OPCODE": 14, "STALE": 15, "REG_DROP": 16, "DRIFT": 17, "TIMEOUT": 18,
    "RX": 19, "TX": 20, "DEREG": 29, "REG": 30, "RATE_DROP": 34,
}
IRQ_REGISTERED, IRQ_DEREGISTERED, IRQ_DRIFT, IRQ_REG_DROP = 0, 1, 2, 8

REG = {
    "CTRL": 0x00, "TIME_NOW": 0x01, "TIME_SET": 0x02, "TIME_LOAD": 0x03, "SA_HI": 0x04,
    "SA_LO": 0x05, "TIMEOUT": 0x06, "DRIFT_GUARD": 0x07, "QUARANTINE": 0x08,
    "SYNC_TIME": 0x09, "DISC_INFO": 0x0A, "LASER": 0x0B, "SCAN_INTERVAL": 0x0C,
    "DEREG": 0x0D, "STATUS": 0x0E, "SEED": 0x0F, "REQ_LEN": 0x10, "SYNC_TIME_1G": 0x11,
}

RATE_10G, RATE_1G = 0, 1
TQ_CLOCKS = 5


def val(signal):
    value = signal.value
    try:
        return value.to_unsigned()
    except AttributeError:
        return int(value)


class Env:
    """Clock, reset, configuration bus, frame driver and per-cycle monitors."""

    def __init__(self, dut, olt=True, watchdog=200_000):
        self.dut = dut
        self.olt = olt
        self.cycle = 0
        self.watchdog = watchdog
        self.tx_ready_prob = 1.0
        self.ltim_delay = 3
        self.frames = []          # (cycle of sof, bytes, header dict)
        self.counts = []          # (cycle, id, llid)
        self.irqs = []            # (cycle, vector)
        self.events = []          # (cycle, kind, dict)
        self._beats = []
        self._ack_at = []
        self.rng = random.Random(int(cocotb.RANDOM_SEED))

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3.2, unit="ns").start())
        inputs = ["core_ready", "cfg_valid", "cfg_is_table", "cfg_index", "cfg_write",
                  "cfg_wdata", "rx_valid", "rx_data", "rx_keep", "rx_sof", "rx_eof", "rx_err",
                  "rx_llid", "rx_arrival", "rx_phase", "tx_ready"]
        if self.olt:
            inputs += ["cfg_table_id", "lookup_valid", "lookup_llid", "dba_retired_valid",
                       "dba_retired_llid", "dsq_flushed_valid", "dsq_flushed_llid",
                       "usmon_dereg_valid", "usmon_dereg_llid", "gate_valid", "gate_llid",
                       "gate_start", "gate_length", "gate_deadline", "gate_discovery",
                       "gate_slot", "gate_rate", "ltim_ack", "crypt_any_enabled", "rx_rate",
                       "rx_delay_10g_tq", "rx_delay_10g_phase", "rx_delay_1g_tq",
                       "rx_delay_1g_phase"]
        else:
            inputs += ["time_set_valid", "time_set_tq", "time_set_phase", "exec_valid",
                       "exec_length", "exec_discovery", "exec_force_report", "report_qlen",
                       "report_busy", "onu_dereg"]
        for name in inputs:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await Timer(20, unit="ns")
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._ready_driver())
        await self._initialise("init_done never rose")
        await self.clocks(2)
        self.dut._log.info("reset and initialisation done at cycle %d", self.cycle)

    async def _initialise(self, failure):
        """Wait for the tables to initialise, then raise core_ready."""
        dut = self.dut
        for _ in range(5000):
            await RisingEdge(dut.clk)
            if val(dut.init_done):
                break
        assert val(dut.init_done), failure
        dut.core_ready.value = 1

    async def reset(self, cycles=3):
        """Core reset in the middle of whatever is running, then initialise again."""
        dut = self.dut
        dut.core_ready.value = 0
        dut.rst_n.value = 0
        await self.clocks(cycles)
        dut.rst_n.value = 1
        for name in ("rx_valid", "rx_sof", "rx_eof", "cfg_valid"):
            getattr(dut, name).value = 0
        await self._initialise("init_done never rose after reset")
        self.dut._log.info("core reset released, initialised again at cycle %d", self.cycle)

    async def clocks(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def _ready_driver(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.dut.tx_ready.value = 1 if self.rng.random() < self.tx_ready_prob else 0

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < self.watchdog, "watchdog: test ran too long"
            if self.olt:
                ack = 1 if self.cycle in self._ack_at else 0
                dut.ltim_ack.value = ack
            await ReadOnly()
            cycle = self.cycle
            if val(dut.tx_valid) and val(dut.tx_ready):
                self._collect_beat(cycle)
            if val(dut.cnt_valid):
                llid = val(dut.cnt_llid) if self.olt else 0x7FFF
                self.counts.append((cycle, val(dut.cnt_id), llid))
            irq = val(dut.irq)
            if irq:
                self.irqs.append((cycle, irq))
            if self.olt:
                self._collect_olt(cycle)
            else:
                self._collect_onu(cycle)

    def _collect_beat(self, cycle):
        dut = self.dut
        data = val(dut.tx_data)
        keep = val(dut.tx_keep)
        if val(dut.tx_sof):
            self._beats = []
            self._hdr = {"cycle": cycle, "llid": val(dut.tx_llid), "mpcpdu": val(dut.tx_mpcpdu)}
            if self.olt:
                self._hdr.update(has_deadline=val(dut.tx_has_deadline),
                                 deadline=val(dut.tx_deadline), slot=val(dut.tx_slot))
        for lane in range(4):
            if keep & (1 << lane):
                self._beats.append((data >> (8 * lane)) & 0xFF)
        if val(dut.tx_eof):
            self.frames.append((self._hdr["cycle"], bytes(self._beats), self._hdr))
            self.dut._log.info("tx frame at cycle %d, %d bytes, llid 0x%x",
                               self._hdr["cycle"], len(self._beats), self._hdr["llid"])

    def _collect_olt(self, cycle):
        dut = self.dut
        if val(dut.ltim_valid):
            self.events.append((cycle, "ltim", {
                "llid": val(dut.ltim_llid), "rtt": val(dut.ltim_rtt),
                "laser_on": val(dut.ltim_laser_on), "laser_off": val(dut.ltim_laser_off),
                "rate": val(dut.ltim_rate)}))
            self._ack_at.append(cycle + self.ltim_delay)
        if val(dut.reg_msg_valid):
            registered = val(dut.reg_msg_registered)
            message = {"llid": val(dut.reg_msg_llid), "gen": val(dut.reg_msg_gen),
                       "registered": registered}
            if registered:
                message["rate"] = val(dut.reg_msg_rate)
            self.events.append((cycle, "reg_msg", message))
        if val(dut.qctl_valid):
            self.events.append((cycle, "qctl", {"llid": val(dut.qctl_llid),
                                                "open": val(dut.qctl_open)}))
        if val(dut.report_valid):
            total = val(dut.report_total)
            self.events.append((cycle, "report", {
                "llid": val(dut.report_llid), "gen": val(dut.report_gen),
                "sets": val(dut.report_sets),
                "total": [(total >> (16 * index)) & 0xFFFF for index in range(4)]}))
        if val(dut.lookup_valid):
            self.events.append((cycle, "lookup_req", {"llid": val(dut.lookup_llid)}))
        if val(dut.lookup_rsp_valid):
            self.events.append((cycle, "lookup", {"enabled": val(dut.lookup_rsp_enabled)}))

    def _collect_onu(self, cycle):
        dut = self.dut
        if val(dut.grant_valid):
            self.events.append((cycle, "grant", {
                "start": val(dut.grant_start), "length": val(dut.grant_length),
                "discovery": val(dut.grant_discovery), "force": val(dut.grant_force_report)}))
        if val(dut.ts_valid):
            self.events.append((cycle, "ts", {
                "timestamp": val(dut.ts_timestamp), "arrival": val(dut.ts_arrival),
                "phase": val(dut.ts_phase)}))

    # Queries

    def mark(self):
        """First cycle whose outputs can follow what the test drives now."""
        return self.cycle + 1

    def of_kind(self, kind, since=0):
        return [(c, e) for c, k, e in self.events if k == kind and c >= since]

    def counted(self, name, llid=None, since=0):
        return [c for c, ident, l in self.counts
                if ident == CNT[name] and c >= since and (llid is None or l == llid)]

    def irq_cycles(self, bit, since=0):
        return [c for c, vector in self.irqs if vector & (1 << bit) and c >= since]

    async def wait_for(self, predicate, limit=20_000, what="condition"):
        for _ in range(limit):
            if predicate():
                return
            await self.clocks(1)
        assert predicate(), f"timed out waiting for {what}"

    # Configuration bus

    async def cfg(self, index, write=False, wdata=0, table=False, table_id=0):
        fields = {
            "cfg_is_table": 1 if table else 0,
            "cfg_index": index,
            "cfg_write": 1 if write else 0,
            "cfg_wdata": wdata,
        }
        if self.olt:
            fields["cfg_table_id"] = table_id
        result = await cfg_handshake(self.dut, fields, 64, f"configuration access to {index}")
        await RisingEdge(self.dut.clk)
        return result

    async def write_reg(self, name, value):
        _, err, _ = await self.cfg(REG[name], write=True, wdata=value)
        assert not err, f"write to {name} flagged an error"

    async def read_reg(self, name):
        data, err, _ = await self.cfg(REG[name])
        assert not err, f"read of {name} flagged an error"
        return data

    # Receive frames

    async def set_rx_delays(self, delay_10g, delay_1g):
        """Program the receive delay D of each path, in clocks."""
        dut = self.dut
        for suffix, delay in (("10g", delay_10g), ("1g", delay_1g)):
            tq, phase = divmod(delay, TQ_CLOCKS)
            getattr(dut, f"rx_delay_{suffix}_tq").value = tq
            getattr(dut, f"rx_delay_{suffix}_phase").value = phase
        await RisingEdge(dut.clk)

    async def send_frame(self, frame, llid, arrival=0, phase=0, err=False, gaps=False, rate=0):
        dut = self.dut
        words = [frame[i:i + 4] for i in range(0, len(frame), 4)]
        for index, word in enumerate(words):
            if gaps and index and self.rng.random() < 0.3:
                dut.rx_valid.value = 0
                await RisingEdge(dut.clk)
            dut.rx_valid.value = 1
            dut.rx_data.value = int.from_bytes(word.ljust(4, b"\0"), "little")
            dut.rx_keep.value = (1 << len(word)) - 1
            dut.rx_sof.value = 1 if index == 0 else 0
            dut.rx_eof.value = 1 if index == len(words) - 1 else 0
            dut.rx_err.value = 1 if err and index == len(words) - 1 else 0
            dut.rx_llid.value = llid
            dut.rx_arrival.value = arrival & 0xFFFFFFFF
            dut.rx_phase.value = phase
            if self.olt:
                dut.rx_rate.value = rate
            await RisingEdge(dut.clk)
        dut.rx_valid.value = 0
        dut.rx_sof.value = 0
        dut.rx_eof.value = 0
        dut.rx_err.value = 0
        # The preamble of the next frame leaves at least one idle cycle
        await RisingEdge(dut.clk)

    async def pulse(self, names_values):
        for name, value in names_values.items():
            getattr(self.dut, name).value = value
        await RisingEdge(self.dut.clk)
        for name in names_values:
            if name.endswith("_valid"):
                getattr(self.dut, name).value = 0
