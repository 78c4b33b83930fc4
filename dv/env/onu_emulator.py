# ONU emulator

from collections import deque
from dataclasses import dataclass

from env.burst_pcs import IDLE_WORD, frame_clocks, frame_words
from env.gmii_pcs import (BYTES_PER_TQ, CLOCKS_PER_BYTE, GmiiBurst, fec_parity, frame_line_clocks,
                          gmii_frame)
from model import mpcp
from model.mpcp import CLOCK_MOD, TQ_CLOCKS, Mpcpdu, clock_diff
from model.rates import RATE_1G, RATE_10G

ETHERTYPE_TEST = 0x88B5
REPORT_CAP = 0xFFFF


@dataclass
class SentFrame:
    onu: int
    llid: int
    kind: str            # data, report, register_req, register_ack
    size: int            # bytes with FCS
    clocks: int          # clocks with preamble and gap
    depart: int          # clock at which the Start left the ONU
    arrival: int         # clock at which the Start reaches the OLT
    tag: bytes = b""
    pdu: Mpcpdu = None
    grant_start: int = 0
    grant_length: int = 0
    lost: bool = False   # sent at the wrong rate, so no PCS takes it
    data: bytes = b""    # data frame from the DA, no FCS


@dataclass
class GrantSeen:
    onu: int
    llid: int
    start: int
    length: int
    discovery: bool
    da_cycle: int        # DA arrival at the ONU
    end_cycle: int       # GATE fully received at the ONU
    light_on: int        # clock at which the grant begins at the ONU
    used: bool = False


class OnuEmulator:
    """One ONU: loop-timed clock, discovery, registration, REPORTs and bursts."""

    def __init__(self, index, mac, rng, log=None, laser_on=8, laser_off=8,
                 pending_grants=4, processing_clocks=200, max_backoff=3, rate=RATE_10G,
                 disc_info=None):
        self.index = index
        self.rate = rate
        if disc_info is None:
            disc_info = mpcp.DISC_CAP_1G | mpcp.DISC_INFO_1G if rate == RATE_1G else mpcp.ONU_DISC_INFO
        self.disc_info = disc_info
        self.answer_rate = rate
        self.mac = mac
        self.rng = rng
        self.log = log
        self.laser_on = laser_on
        self.laser_off = laser_off
        self.pending_grants = pending_grants
        self.processing_clocks = processing_clocks
        self.max_backoff = max_backoff
        self.fiber = None
        self.down_clocks = 0
        self.up_clocks = 0

        # Clock and link state
        self.offset = None
        self.drift_clocks = 0
        self.state = "idle"
        self.llid = None
        self.sync_time = 0
        self.backoff = 0
        self.silent = False
        self.burst_shift = deque()
        self.forced_offset = None
        self.olt_sa = None
        self.discovery_enabled = True

        # Upstream queue 0
        self.queue = deque()
        self.sequence = 0
        self.saturate_bytes = 0
        self.thresholds = []
        self.gap_bytes = 12

        # Records
        self.sent = []
        self.grants = []
        self.registers = []
        self.register_reqs = 0
        self.late_grants = []
        self.received = []
        self.deregistrations = []
        self.ignore_deregister = False
        self.registered_at = None
        self.skip_sync = False
        self.wrong_rate_bursts = 0
        self.error_byte = None
        self.last_burst = None
        self.report_train = False
        self.register_wait = None
        self.request_light = None

    # Clock

    def local_clocks(self, cycle):
        return (cycle + self.offset + self.drift_clocks) % CLOCK_MOD

    def cycle_of(self, local_clocks, now):
        return now + clock_diff(local_clocks, self.local_clocks(now))

    def shift_clock(self, clocks):
        self.drift_clocks += clocks

    # Queue

    def add_frame(self, size):
        self.sequence += 1
        tag = bytes([self.index & 0xFF]) + self.sequence.to_bytes(4, "big")
        body_len = size - 4 - 14
        payload = (tag * (body_len // len(tag) + 1))[:body_len]
        frame = (bytes.fromhex("02aa00000001") + self.mac + ETHERTYPE_TEST.to_bytes(2, "big")
                 + payload)
        self.queue.append((frame, size, tag))

    def top_up(self):
        queued = sum(item[1] for item in self.queue)
        while queued < self.saturate_bytes:
            size = self.rng.randint(64, 1518)
            self.add_frame(size)
            queued += size

    def frame_tq_clocks(self, size):
        if self.rate == RATE_1G:
            return frame_line_clocks(size, self.gap_bytes)
        return frame_clocks(size, self.gap_bytes)

    def answers(self, disc_info):
        """Whether a discovery GATE opens a window that this ONU answers.

        A 10 Gb/s ONU passes by only a GATE that names a 1 Gb/s window alone,
        so a GATE of release 1.1 without the window bits is still answered.
        """
        one = bool(disc_info & mpcp.DISC_INFO_1G)
        ten = bool(disc_info & mpcp.DISC_INFO_10G)
        if self.answer_rate == RATE_1G:
            return one
        return ten or not one

    def report_sets(self):
        """Queue-set totals in TQ of whole frames up to each threshold."""
        sets = []
        limits = list(self.thresholds)[:3] + [REPORT_CAP]
        for limit in limits:
            clocks = 0
            for _, size, _ in self.queue:
                more = self.frame_tq_clocks(size)
                if -(-(clocks + more) // TQ_CLOCKS) > limit:
                    break
                clocks += more
            sets.append(-(-clocks // TQ_CLOCKS))
        return sets

    # Downstream

    def receive(self, cycle, frame, llid, mode, clocks):
        """A frame whose DA reaches the ONU at this clock."""
        own = self.llid is not None and self.state in ("acking", "registered")
        if mode == 0:
            if not own or llid != self.llid:
                return
        elif own and llid == self.llid:
            return
        pdu = mpcp.decode(frame)
        if pdu is None:
            return
        self.received.append((cycle, llid, pdu))

        # Adopt the timestamp, phase 0 at the DA
        self.offset = (TQ_CLOCKS * pdu.timestamp - cycle) % CLOCK_MOD
        end_cycle = cycle + clocks
        if pdu.opcode == mpcp.OP_GATE:
            self.on_gate(cycle, end_cycle, llid, pdu)
        elif pdu.opcode == mpcp.OP_REGISTER and pdu.da == self.mac:
            self.on_register(cycle, pdu)

    def on_register(self, cycle, pdu):
        self.registers.append((cycle, pdu))
        if pdu.flags == mpcp.REG_ACK and self.state == "requested":
            self.llid = pdu.port
            self.sync_time = pdu.sync_time
            self.laser_on = max(self.laser_on, pdu.laser_on)
            self.laser_off = max(self.laser_off, pdu.laser_off)
            self.state = "acking"
            self.say(f"REGISTER llid {pdu.port:#x}")
        elif pdu.flags == mpcp.REG_DEREGISTER and pdu.port == self.llid:
            self.deregistrations.append((cycle, pdu.port))
            if self.ignore_deregister:
                return
            self.say(f"deregistered from llid {pdu.port:#x}")
            self.state = "idle"
            self.llid = None
        elif pdu.flags == mpcp.REG_ACK:
            self.say(f"REGISTER for llid {pdu.port:#x} ignored in state {self.state}")
        elif pdu.flags == mpcp.REG_NACK:
            self.state = "idle"
            self.backoff = self.rng.randint(0, self.max_backoff)

    def on_gate(self, cycle, end_cycle, llid, pdu):
        for grant in pdu.grants:
            light_on = self.cycle_of(TQ_CLOCKS * grant.start, cycle)
            seen = GrantSeen(self.index, llid, grant.start, grant.length, pdu.discovery,
                             cycle, end_cycle, light_on)
            if pdu.discovery:
                self.on_discovery(seen, pdu)
                continue
            self.grants.append(seen)
            if light_on < end_cycle + self.processing_clocks:
                self.late_grants.append(seen)
                continue
            if self.silent:
                continue
            if self.state == "acking":
                self.send_register_ack(seen)
            elif self.state == "registered":
                self.send_data(seen)

    def on_discovery(self, seen, pdu):
        if not self.discovery_enabled or not self.answers(pdu.disc_info):
            return

        # With register_wait set, a GATE that comes before the REGISTER could is no sign of loss
        if (self.state == "requested" and self.register_wait is not None
                and seen.da_cycle < self.request_light + self.up_clocks + self.down_clocks
                + self.register_wait):
            return
        if self.state == "requested":
            self.state = "idle"
            self.backoff = self.rng.randint(1, self.max_backoff)
        if self.state != "idle":
            return
        if self.backoff:
            self.backoff -= 1
            return
        self.sync_time = pdu.sync_time
        request = Mpcpdu(opcode=mpcp.OP_REGISTER_REQ, sa=self.mac, flags=mpcp.REQ_REGISTER,
                         pending_grants=self.pending_grants, disc_info=self.disc_info,
                         laser_on=self.laser_on, laser_off=self.laser_off)
        need = self.laser_on + self.sync_time + self.laser_off
        need += -(-self.frame_tq_clocks(64) // TQ_CLOCKS) if self.rate == RATE_1G else 5
        room = max(0, seen.length - need)
        offset = self.forced_offset if self.forced_offset is not None else self.rng.randint(0, room)
        light_on = seen.light_on + TQ_CLOCKS * offset
        if light_on < seen.end_cycle + self.processing_clocks:
            self.late_grants.append(seen)
            return
        self.state = "requested"
        self.request_light = light_on
        self.register_reqs += 1
        self.burst(seen, light_on, [("register_req", request)], mpcp.BCAST_LLID)

    # Upstream

    def send_register_ack(self, seen):
        ack = Mpcpdu(opcode=mpcp.OP_REGISTER_ACK, sa=self.mac, flags=1, port=self.llid,
                     sync_time=self.sync_time)
        self.state = "registered"
        self.registered_at = seen.light_on + self.up_clocks
        items = [("register_ack", ack)]
        room = TQ_CLOCKS * (seen.length - self.laser_on - self.sync_time - self.laser_off)
        if room >= 2 * (self.frame_tq_clocks(64) + TQ_CLOCKS - 1):
            items.append(("report", self.make_report()))
        self.burst(seen, seen.light_on, items, self.llid)

    def send_data(self, seen):
        report_clocks = self.frame_tq_clocks(64) + TQ_CLOCKS - 1
        room = TQ_CLOCKS * (seen.length - self.laser_on - self.sync_time - self.laser_off)
        room -= report_clocks
        items = []
        used = 0
        if self.report_train:
            # Fill the window with REPORTs alone
            while used + 2 * report_clocks <= room:
                used += report_clocks
                items.append(("report", self.make_report()))
        while self.queue and not self.report_train:
            frame, size, tag = self.queue[0]
            clocks = self.frame_tq_clocks(size)
            if used + clocks > room:
                break
            self.queue.popleft()
            used += clocks
            items.append(("data", (frame, size, tag)))

        # Refill a saturated source before reporting, as new frames keep arriving
        self.top_up()
        items.append(("report", self.make_report()))
        self.burst(seen, seen.light_on, items, self.llid)

    def send_unsolicited(self, cycle, reports):
        """A burst of REPORTs outside any grant, laser on at this clock; returns the burst."""
        seen = GrantSeen(self.index, self.llid, 0, 0xFFFF, False, cycle, cycle, cycle)
        return self.burst(seen, cycle, [("report", self.make_report()) for _ in range(reports)],
                          self.llid)

    def make_report(self):
        sets = self.report_sets()
        return Mpcpdu(opcode=mpcp.OP_REPORT, sa=self.mac,
                      queue_sets=[[value] + [None] * 7 for value in sets])

    def burst(self, seen, light_on, items, llid):
        """Lay out a burst: laser-on and sync idle, frames, then darkness."""
        shift = self.burst_shift.popleft() if self.burst_shift else 0
        light_on += shift
        rate = self.rate
        self.sending_lost = False
        if self.wrong_rate_bursts:
            self.wrong_rate_bursts -= 1
            rate = RATE_10G if rate == RATE_1G else RATE_1G
            self.sending_lost = True
            self.say(f"burst at the wrong rate, light on at clock {light_on}")
        if rate == RATE_1G:
            return self.burst_1g(seen, light_on, items, llid)
        guard = self.laser_on + (0 if self.skip_sync else self.sync_time)
        words = [IDLE_WORD] * (TQ_CLOCKS * guard)
        base_local = self.local_clocks(light_on)
        for kind, item in items:
            if kind == "data":
                frame, size, tag = item
                depart = light_on + len(words)
                words += frame_words(frame, llid, 0, gap_bytes=self.gap_bytes)
                self.record(kind, llid, size, depart, tag, None, seen, frame)
                continue

            # Hold the MPCPDU until its DA leaves at phase 0
            while (base_local + len(words) + 2) % TQ_CLOCKS:
                words.append(IDLE_WORD)
            depart = light_on + len(words)
            item.timestamp = ((base_local + len(words) + 2) // TQ_CLOCKS) % (1 << 32)
            item.sa = self.mac
            if kind == "register_req":
                item.da = mpcp.MAC_CONTROL_DA
            frame = mpcp.encode(item)
            words += frame_words(frame, llid, 0, gap_bytes=self.gap_bytes)
            self.record(kind, llid, 64, depart, b"", item, seen)
        limit = TQ_CLOCKS * (seen.length - self.laser_off)
        if len(words) > limit and kind != "register_req":
            self.say(f"burst of {len(words)} clocks overruns its grant of {seen.length} TQ")
        self.last_burst = self.fiber.upstream(self, light_on, words, tag=seen)
        return self.last_burst

    def burst_1g(self, seen, light_on, items, llid):
        """A 1 Gb/s burst as line bytes, 2 a TQ, with each frame's FEC parity after it.

        The gap after a frame holds its parity and the 12-byte gap, so the
        decoder hands the frame over whole and RX_DV stays low through both.
        """
        guard = self.laser_on + (0 if self.skip_sync else self.sync_time)
        lanes = [None] * (BYTES_PER_TQ * guard)
        base_local = self.local_clocks(light_on)
        starts = []
        for kind, item in items:
            if kind == "data":
                frame, size, tag = item
                depart = light_on + CLOCKS_PER_BYTE * len(lanes)
                starts.append((len(lanes), kind, tag))
                self.lay_frame(lanes, gmii_frame(frame, llid), self.error_byte)
                self.error_byte = None
                self.record(kind, llid, size, depart, tag, None, seen, frame)
                continue

            # Hold the MPCPDU until its DA, byte 8, leaves at a TQ boundary
            for _ in range(2):
                if (base_local + CLOCKS_PER_BYTE * (len(lanes) + 8)) % TQ_CLOCKS == 0:
                    break
                lanes.append(None)
            else:
                self.say(f"local clock {base_local} leaves no byte on a TQ boundary")
            depart = light_on + CLOCKS_PER_BYTE * len(lanes)
            da_local = base_local + CLOCKS_PER_BYTE * (len(lanes) + 8)
            item.timestamp = int(da_local // TQ_CLOCKS) % (1 << 32)
            item.sa = self.mac
            if kind == "register_req":
                item.da = mpcp.MAC_CONTROL_DA
            starts.append((len(lanes), kind, b""))
            self.lay_frame(lanes, gmii_frame(mpcp.encode(item), llid))
            self.record(kind, llid, 64, depart, b"", item, seen)
        limit = BYTES_PER_TQ * (seen.length - self.laser_off)
        if len(lanes) > limit and kind != "register_req":
            self.say(f"burst of {len(lanes)} bytes overruns its grant of {seen.length} TQ")
        burst = GmiiBurst(self, light_on + self.up_clocks, lanes, tag=seen)
        burst.starts = starts
        self.fiber.pcs.submit(burst)
        self.last_burst = burst
        return burst

    def lay_frame(self, lanes, data, error_byte=None):
        """Append one frame's bytes, then its parity and gap as light without RX_DV."""
        for offset, byte in enumerate(data):
            lanes.append((byte, 1 if offset == error_byte else 0))
        lanes.extend([None] * (fec_parity(len(data)) + self.gap_bytes))

    def record(self, kind, llid, size, depart, tag, pdu, seen, data=b""):
        self.sent.append(SentFrame(self.index, llid, kind, size,
                                   self.frame_tq_clocks(size), depart, depart + self.up_clocks,
                                   tag, pdu, seen.start, seen.length,
                                   getattr(self, "sending_lost", False), data))

    def say(self, text):
        if self.log:
            self.log.info(f"onu {self.index}: {text}")
