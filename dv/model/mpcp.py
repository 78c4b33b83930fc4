# MPCP reference model

import struct
from collections import Counter, deque
from dataclasses import dataclass, field

from model.rates import RATE_1G, RATE_10G, RX_DELAYS, delay_parts

TQ_CLOCKS = 5
TIME_MOD = 1 << 32
CLOCK_MOD = TQ_CLOCKS << 32
BCAST_LLID = 0x7FFF
MPCP_ETYPE = 0x8808
MAC_CONTROL_DA = bytes.fromhex("0180c2000001")
MPCPDU_BYTES = 60

OP_GATE = 0x0002
OP_REPORT = 0x0003
OP_REGISTER_REQ = 0x0004
OP_REGISTER = 0x0005
OP_REGISTER_ACK = 0x0006

REQ_REGISTER = 1
REQ_DEREGISTER = 3
REG_REREGISTER = 1
REG_DEREGISTER = 2
REG_ACK = 3
REG_NACK = 4

# Discovery information bits, GATE and REGISTER_REQ alike
DISC_CAP_1G = 1 << 0
DISC_CAP_10G = 1 << 1
DISC_INFO_1G = 1 << 4
DISC_INFO_10G = 1 << 5
DISC_WINDOW_BITS = DISC_INFO_1G | DISC_INFO_10G
CAPABILITY_BIT = {RATE_10G: DISC_CAP_10G, RATE_1G: DISC_CAP_1G}
ATTEMPT_BIT = {RATE_10G: DISC_INFO_10G, RATE_1G: DISC_INFO_1G}
ONU_DISC_INFO = DISC_CAP_10G | DISC_INFO_10G


def tq_add(a, b):
    return (a + b) % TIME_MOD


def tq_diff(a, b):
    """Signed modular difference a - b of two 32-bit TQ values."""
    d = (a - b) % TIME_MOD
    return d - TIME_MOD if d >= TIME_MOD // 2 else d


def clock_diff(a, b):
    """Signed modular difference of two times counted in clocks."""
    d = (a - b) % CLOCK_MOD
    return d - CLOCK_MOD if d >= CLOCK_MOD // 2 else d


def rtt_clocks(arrival_tq, arrival_phase, timestamp):
    return clock_diff(TQ_CLOCKS * arrival_tq + arrival_phase, TQ_CLOCKS * timestamp)


def move_back(tq, phase, delay):
    """Time less a delay in clocks, as whole TQ and then clocks with a borrow."""
    whole, rest = delay_parts(delay)
    tq -= whole
    phase -= rest
    if phase < 0:
        phase += TQ_CLOCKS
        tq -= 1
    return tq % TIME_MOD, phase


def rtt_tq(arrival_tq, arrival_phase, timestamp, delay=0):
    """RTT as the OLT measures it: arrival less D, in clocks, rounded to the nearest TQ."""
    arrival_tq, arrival_phase = move_back(arrival_tq, arrival_phase, delay)
    clocks = rtt_clocks(arrival_tq, arrival_phase, timestamp)
    return (clocks + TQ_CLOCKS // 2) // TQ_CLOCKS


def rtt_in_range(rtt, max_rtt=12500):
    return 0 <= rtt <= max_rtt


def fiber_clocks_one_way(km):
    """One-way fiber delay in clocks, 5 us per km, 3.2 ns clock."""
    return km * 5000.0 / 3.2


def fiber_rtt_clocks(km):
    return 2 * fiber_clocks_one_way(km)


def window_disc_info(disc_info, rate):
    """Discovery information of a discovery GATE that opens a window of the rate."""
    return (disc_info & ~DISC_WINDOW_BITS) | ATTEMPT_BIT[rate]


def rate_check(disc_info, rate):
    """Whether a REGISTER_REQ that came on the path of the rate passes the rate check."""
    other = RATE_1G if rate == RATE_10G else RATE_10G
    wanted = CAPABILITY_BIT[rate] | ATTEMPT_BIT[rate]
    return disc_info & wanted == wanted and not disc_info & ATTEMPT_BIT[other]


def onu_answers(disc_info):
    """Whether the ONU build answers a discovery GATE, 10 Gb/s windows only."""
    return bool(disc_info & DISC_INFO_10G)


@dataclass
class Grant:
    start: int
    length: int
    force_report: bool = False


@dataclass
class Mpcpdu:
    opcode: int
    timestamp: int = 0
    da: bytes = MAC_CONTROL_DA
    sa: bytes = bytes(6)
    # GATE
    grants: list = field(default_factory=list)
    discovery: bool = False
    sync_time: int = 0
    disc_info: int = 0
    # REPORT: list of queue sets, each a list of eight values or None
    queue_sets: list = field(default_factory=list)
    # REGISTER_REQ, REGISTER, REGISTER_ACK
    flags: int = 0
    pending_grants: int = 0
    laser_on: int = 0
    laser_off: int = 0
    port: int = 0
    echoed_pending: int = 0


def _pad(body):
    if len(body) > MPCPDU_BYTES:
        raise ValueError(f"MPCPDU of {len(body)} bytes")
    return body + bytes(MPCPDU_BYTES - len(body))


def encode(pdu):
    """Frame bytes from the DA to the end of the padded payload, no FCS."""
    head = pdu.da + pdu.sa + struct.pack(">HHI", MPCP_ETYPE, pdu.opcode, pdu.timestamp % TIME_MOD)
    if pdu.opcode == OP_GATE:
        count = len(pdu.grants)
        if not 1 <= count <= 4 and not pdu.discovery:
            raise ValueError("GATE needs one to four grants")
        flags = count & 0x7
        flags |= 0x8 if pdu.discovery else 0
        for i, grant in enumerate(pdu.grants):
            flags |= (1 << (4 + i)) if grant.force_report else 0
        body = bytes([flags])
        for grant in pdu.grants:
            body += struct.pack(">IH", grant.start % TIME_MOD, grant.length)
        if pdu.discovery:
            body += struct.pack(">HH", pdu.sync_time, pdu.disc_info)
    elif pdu.opcode == OP_REPORT:
        body = bytes([len(pdu.queue_sets)])
        for qset in pdu.queue_sets:
            bitmap = 0
            values = b""
            for q, value in enumerate(qset):
                if value is not None:
                    bitmap |= 1 << q
                    values += struct.pack(">H", value)
            body += bytes([bitmap]) + values
    elif pdu.opcode == OP_REGISTER_REQ:
        body = struct.pack(">BBHBB", pdu.flags, pdu.pending_grants, pdu.disc_info,
                           pdu.laser_on, pdu.laser_off)
    elif pdu.opcode == OP_REGISTER:
        body = struct.pack(">HBHBBB", pdu.port, pdu.flags, pdu.sync_time,
                           pdu.echoed_pending, pdu.laser_on, pdu.laser_off)
    elif pdu.opcode == OP_REGISTER_ACK:
        body = struct.pack(">BHH", pdu.flags, pdu.port, pdu.sync_time)
    else:
        raise ValueError(f"opcode {pdu.opcode:#06x}")
    return _pad(head + body)


def decode(frame):
    """Parse frame bytes (DA first, FCS optional); None if not an MPCPDU."""
    if len(frame) < 20:
        return None
    etype, opcode, timestamp = struct.unpack(">HHI", frame[12:20])
    if etype != MPCP_ETYPE:
        return None
    pdu = Mpcpdu(opcode=opcode, timestamp=timestamp, da=bytes(frame[0:6]), sa=bytes(frame[6:12]))
    body = bytes(frame[20:]) + bytes(64)
    if opcode == OP_GATE:
        flags = body[0]
        count = flags & 0x7
        pdu.discovery = bool(flags & 0x8)
        pos = 1
        for i in range(count):
            start, length = struct.unpack(">IH", body[pos:pos + 6])
            pdu.grants.append(Grant(start, length, bool(flags & (1 << (4 + i)))))
            pos += 6
        if pdu.discovery:
            pdu.sync_time, pdu.disc_info = struct.unpack(">HH", body[pos:pos + 4])
    elif opcode == OP_REPORT:
        sets = body[0]
        pos = 1
        for _ in range(sets):
            bitmap = body[pos]
            pos += 1
            qset = [None] * 8
            for q in range(8):
                if bitmap & (1 << q):
                    qset[q] = struct.unpack(">H", body[pos:pos + 2])[0]
                    pos += 2
            pdu.queue_sets.append(qset)
    elif opcode == OP_REGISTER_REQ:
        (pdu.flags, pdu.pending_grants, pdu.disc_info,
         pdu.laser_on, pdu.laser_off) = struct.unpack(">BBHBB", body[0:6])
    elif opcode == OP_REGISTER:
        (pdu.port, pdu.flags, pdu.sync_time, pdu.echoed_pending,
         pdu.laser_on, pdu.laser_off) = struct.unpack(">HBHBBB", body[0:8])
    elif opcode == OP_REGISTER_ACK:
        pdu.flags, pdu.port, pdu.sync_time = struct.unpack(">BHH", body[0:5])
    return pdu


def queue_set_totals(pdu):
    """Totals of a REPORT's queue sets, set 0 first."""
    return [sum(v for v in qset if v is not None) for qset in pdu.queue_sets]


class TimeCounter:
    """Local time kept as a count of clocks; tq and phase derive from it."""

    def __init__(self, tq=0, phase=0):
        self.clocks = TQ_CLOCKS * tq + phase

    def load(self, tq, phase=0):
        self.clocks = (TQ_CLOCKS * tq + phase) % CLOCK_MOD

    def advance(self, clocks=1):
        self.clocks = (self.clocks + clocks) % CLOCK_MOD

    @property
    def tq(self):
        return self.clocks // TQ_CLOCKS

    @property
    def phase(self):
        return self.clocks % TQ_CLOCKS


# OLT registration with link rates


@dataclass
class MpcpRegisters:
    sync_time: int = 32
    sync_time_1g: int = 53
    disc_info: int = 0x0003
    laser_on: int = 8
    laser_off: int = 8
    max_rtt: int = 12500

    def sync(self, rate):
        return self.sync_time_1g if rate == RATE_1G else self.sync_time


@dataclass
class Link:
    llid: int
    gen: int
    mac: bytes
    rtt: int
    rate: int
    state: str = "pending"


class OltRegistration:
    """Discovery GATEs, REGISTER_REQ checks and link rates of the OLT's gep_mpcp."""

    def __init__(self, registers=None, llids=512, delays=RX_DELAYS):
        self.p = registers or MpcpRegisters()
        self.delays = delays
        self.free = deque(range(llids))
        self.gens = {}
        self.links = {}
        self.counts = Counter()
        self.sent = []

    def discovery_gate(self, rate, start, length):
        info = window_disc_info(self.p.disc_info, rate)
        return Mpcpdu(opcode=OP_GATE, grants=[Grant(start, length)], discovery=True,
                      sync_time=self.p.sync(rate), disc_info=info)

    def register_req(self, pdu, rate, arrival_tq, arrival_phase):
        """Outcome of a REGISTER_REQ on the path of the rate: "accepted" or its counter."""
        if not rate_check(pdu.disc_info, rate):
            return self.drop("CNT_MPCP_RATE_DROP")
        rtt = rtt_tq(arrival_tq, arrival_phase, pdu.timestamp, self.delays[rate])
        if not rtt_in_range(rtt, self.p.max_rtt):
            return self.drop("CNT_MPCP_STALE")
        if not self.free:
            return self.drop("CNT_MPCP_REG_DROP")

        # Take an LLID and queue the REGISTER with the sync time of the rate
        llid = self.free.popleft()
        gen = (self.gens.get(llid, 0) + 1) % 16
        self.gens[llid] = gen
        self.links[llid] = Link(llid, gen, pdu.sa, rtt, rate)
        self.sent.append(Mpcpdu(opcode=OP_REGISTER, da=pdu.sa, port=llid, flags=REG_ACK,
                                sync_time=self.p.sync(rate), echoed_pending=pdu.pending_grants,
                                laser_on=max(pdu.laser_on, self.p.laser_on),
                                laser_off=max(pdu.laser_off, self.p.laser_off)))
        return "accepted"

    def drop(self, counter):
        self.counts[counter] += 1
        return counter
