# Frame builders

import random
import struct
import zlib

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

MIN_FRAME = 64
MAX_FRAME = 1518
MIN_BODY = MIN_FRAME - 4
ETHERTYPE_MPCP = 0x8808
ETHERTYPE_SLOW = 0x8809
ETHERTYPE_TEST = 0x88B5
MAC_CONTROL_DA = "01:80:c2:00:00:01"
BROADCAST_DA = "ff:ff:ff:ff:ff:ff"

OP_GATE = 0x0002
OP_REPORT = 0x0003
OP_REGISTER_REQ = 0x0004
OP_REGISTER = 0x0005
OP_REGISTER_ACK = 0x0006


def fcs(body):
    return struct.pack("<I", zlib.crc32(body))


def pad(body):
    """Pad a frame (DA to payload) to the minimum without FCS."""
    return bytes(body) + bytes(max(0, MIN_BODY - len(body)))


def wire_frame(body):
    """Frame as the MAC sends it: padded, FCS appended."""
    padded = pad(body)
    return padded + fcs(padded)


def fcs_ok(frame):
    return len(frame) >= 4 and fcs(frame[:-4]) == bytes(frame[-4:])


def mac_text(mac):
    return ":".join(f"{byte:02x}" for byte in mac)


def data_frame(length, rng=None, llid=0, sequence=0, da=None, sa="02:00:00:00:00:01",
               vlan=None):
    """Data frame of length bytes from the DA to the end of the payload (no FCS).

    The payload opens with the LLID and a sequence number so that a frame
    found at the far end can be traced back to its source."""
    rng = rng or random.Random(sequence)
    da = da or f"02:00:00:00:{(llid >> 8) & 0xff:02x}:{llid & 0xff:02x}"
    packet = Ether(dst=da, src=sa, type=ETHERTYPE_TEST)
    if vlan is not None:
        packet = Ether(dst=da, src=sa) / Dot1Q(vlan=vlan, type=ETHERTYPE_TEST)
    header = len(bytes(packet))
    tag = struct.pack(">HI", llid & 0xFFFF, sequence & 0xFFFFFFFF)
    fill = max(0, length - header - len(tag))
    payload = tag + bytes(rng.getrandbits(8) for _ in range(fill))
    frame = bytes(packet / Raw(payload))
    return frame[:length]


def frame_tag(frame):
    """LLID and sequence number written by data_frame."""
    offset = 18 if frame[12:14] == b"\x81\x00" else 14
    if len(frame) < offset + 6:
        return None
    return struct.unpack(">HI", frame[offset:offset + 6])


def mpcpdu(opcode, body, da=MAC_CONTROL_DA, sa="02:00:00:00:00:01", timestamp=0):
    """MPCPDU from the DA to the end of the body, padded to 60 bytes."""
    head = Ether(dst=da, src=sa, type=ETHERTYPE_MPCP)
    frame = bytes(head) + struct.pack(">HI", opcode, timestamp & 0xFFFFFFFF) + bytes(body)
    return pad(frame)


def register_req(sa, timestamp=0, flags=1, pending=4, disc_info=0x0022, laser_on=8,
                 laser_off=8):
    body = struct.pack(">BBHBB", flags, pending, disc_info, laser_on, laser_off)
    return mpcpdu(OP_REGISTER_REQ, body, sa=sa, timestamp=timestamp)


def register_ack(sa, port, sync_time, timestamp=0, flags=1):
    body = struct.pack(">BHH", flags, port, sync_time)
    return mpcpdu(OP_REGISTER_ACK, body, sa=sa, timestamp=timestamp)


def report(sa, sets=((0,),), timestamp=0):
    body = bytes([len(sets)])
    for values in sets:
        body += bytes([(1 << len(values)) - 1])
        for value in values:
            body += struct.pack(">H", value)
    return mpcpdu(OP_REPORT, body, sa=sa, timestamp=timestamp)


def slow_frame(length=64, sa="02:00:00:00:00:01"):
    head = Ether(dst="01:80:c2:00:00:02", src=sa, type=ETHERTYPE_SLOW)
    return pad(bytes(head) + bytes([0x03]) + bytes(max(0, length - 15)))


def classify(frame):
    """Kind of a downstream frame: gate, discovery_gate, register, mpcp, slow or data."""
    if len(frame) < 16:
        return "runt"
    ethertype = struct.unpack(">H", frame[12:14])[0]
    if ethertype == ETHERTYPE_SLOW:
        return "slow"
    if ethertype != ETHERTYPE_MPCP:
        return "data"
    opcode = struct.unpack(">H", frame[14:16])[0]
    if opcode == OP_GATE:
        return "discovery_gate" if len(frame) > 20 and frame[20] & 0x08 else "gate"
    if opcode == OP_REGISTER:
        return "register"
    return {OP_REPORT: "report", OP_REGISTER_REQ: "register_req",
            OP_REGISTER_ACK: "register_ack"}.get(opcode, "mpcp")


def register_fields(frame):
    """Assigned port, flags and sync time of a REGISTER."""
    port, flags, sync_time = struct.unpack(">HBH", frame[20:25])
    return port, flags, sync_time


def gate_grants(frame):
    """Grants (start, length) of a GATE, and for a discovery GATE its sync time."""
    flags = frame[20]
    grants = []
    offset = 21
    for _ in range(flags & 0x7):
        grants.append(struct.unpack(">IH", frame[offset:offset + 6]))
        offset += 6
    sync_time = None
    if flags & 0x08:
        sync_time = struct.unpack(">H", frame[offset:offset + 2])[0]
    return grants, sync_time


def timestamp(frame):
    return struct.unpack(">I", frame[16:20])[0]
