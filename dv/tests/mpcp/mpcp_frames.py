"""MPCPDU layouts written from the frame formats, independent of the RTL."""

import struct

MAC_CONTROL_DA = bytes.fromhex("0180c2000001")
ETHERTYPE_MPCP = 0x8808
OP_GATE, OP_REPORT, OP_REGISTER_REQ, OP_REGISTER, OP_REGISTER_ACK = 2, 3, 4, 5, 6
LLID_BCAST = 0x7FFF

# Discovery information: capability bits 1 (10 Gb/s) and 0 (1 Gb/s), window or
# attempt bits 5 (10 Gb/s) and 4 (1 Gb/s)
WINDOW_BIT = {0: 1 << 5, 1: 1 << 4}


def mac_bytes(value):
    return value.to_bytes(6, "big")


def header(da, sa, opcode, timestamp):
    return da + sa + struct.pack(">HHI", ETHERTYPE_MPCP, opcode, timestamp & 0xFFFFFFFF)


def gate(sa, start, length, discovery=False, sync_time=0, disc_info=0, timestamp=0):
    flags = 0x09 if discovery else 0x11
    body = struct.pack(">BIH", flags, start & 0xFFFFFFFF, length)
    if discovery:
        body += struct.pack(">HH", sync_time, disc_info)
    return header(MAC_CONTROL_DA, sa, OP_GATE, timestamp) + body


def window_disc_info(programmed, rate):
    """Discovery information of a discovery GATE that opens a window of the rate."""
    return (programmed & ~(WINDOW_BIT[0] | WINDOW_BIT[1])) | WINDOW_BIT[rate]


def unicast_gate(sa, grants, timestamp=0):
    """grants: list of (start, length, force_report)."""
    flags = len(grants)
    for index, (_, _, force) in enumerate(grants):
        flags |= (1 << (4 + index)) if force else 0
    body = bytes([flags])
    for start, length, _ in grants:
        body += struct.pack(">IH", start & 0xFFFFFFFF, length)
    return header(MAC_CONTROL_DA, sa, OP_GATE, timestamp) + body


def register(da, sa, port, flags, sync_time, pending, laser_on, laser_off, timestamp=0):
    body = struct.pack(">HBHBBB", port, flags, sync_time, pending, laser_on, laser_off)
    return header(da, sa, OP_REGISTER, timestamp) + body


def register_req(sa, timestamp, pending=4, disc_info=0x0022, laser_on=8, laser_off=8, flags=1):
    body = struct.pack(">BBHBB", flags, pending, disc_info, laser_on, laser_off)
    return header(MAC_CONTROL_DA, sa, OP_REGISTER_REQ, timestamp) + body


def register_ack(sa, timestamp, port, sync_time, flags=1):
    body = struct.pack(">BHH", flags, port, sync_time)
    return header(MAC_CONTROL_DA, sa, OP_REGISTER_ACK, timestamp) + body


def report(sa, timestamp, sets):
    """sets: list of (bitmap, {queue: length})."""
    body = bytes([len(sets)])
    for bitmap, lengths in sets:
        body += bytes([bitmap])
        for queue in range(8):
            if bitmap & (1 << queue):
                body += struct.pack(">H", lengths[queue])
    return header(MAC_CONTROL_DA, sa, OP_REPORT, timestamp) + body


def report_totals(sets):
    totals = []
    for bitmap, lengths in sets:
        total = sum(lengths[q] for q in range(8) if bitmap & (1 << q))
        totals.append(min(total, 0xFFFF))
    return totals + [0] * (4 - len(totals))


def pad(frame):
    return frame + bytes(max(0, 60 - len(frame)))


def rtt_tq(arrival_tq, arrival_phase, timestamp, delay=0):
    """Nearest TQ to the round trip measured in clocks, 5 clocks a TQ, less the receive delay."""
    clocks = (5 * arrival_tq + arrival_phase - delay - 5 * timestamp) % (5 << 32)
    if clocks >= (5 << 31):
        return 0
    whole, rest = divmod(clocks, 5)
    tq = whole + (1 if 2 * rest > 5 else 0)
    return min(tq, 0xFFFF)
