# 1 Gb/s PCS, receiver and ONU emulator checks

import logging
import random
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from env.burst_pcs import IDLE_WORD, frame_words  # noqa: E402
from env.fiber import EventQueue, Fiber  # noqa: E402
from env.gmii_pcs import (COLLISION_BYTE, DualRateReceiver, GmiiBurst, GmiiPcs,  # noqa: E402
                          edge_clock, edge_index, fec_parity, frame_line_bytes,
                          frame_line_clocks, gmii_frame)
from env.onu_emulator import GrantSeen, OnuEmulator  # noqa: E402
from model import mpcp  # noqa: E402
from model.dba import DbaRegisters  # noqa: E402
from model.rates import RATE_1G, RATE_10G, RX_DELAYS, arrival_1g  # noqa: E402

log = logging.getLogger("gmii_models")

PHASES = (Fraction(1, 16), Fraction(7, 16))     # 0.2 ns and 1.4 ns after a clk edge
CLOCK_NS = Fraction(16, 5)


def drive(pcs, first, count):
    return [pcs.byte_at(index) for index in range(first, first + count)]


def frame_bytes(size, fill=0x5A):
    return bytes.fromhex("02aa00000001020000010001") + b"\x88\xb5" + bytes([fill]) * (size - 18)


def test_byte_timing_both_phases():
    for phase in PHASES:
        # Every edge sits 0.2 ns or 1.4 ns after a rising or falling clk edge
        for index in range(8):
            after = (edge_clock(index, phase) * CLOCK_NS) % (CLOCK_NS / 2)
            assert after == phase * CLOCK_NS and after in (Fraction(1, 5), Fraction(7, 5))

        # A byte lit at t is on the first edge at or after t + 640 clocks
        for light in (Fraction(1000), Fraction(1001), Fraction(2001, 2), Fraction(10003, 10)):
            pcs = GmiiPcs(phase)
            burst = GmiiBurst(None, light, [(0x55, 0), (0xD5, 0), (0x11, 1), None])
            pcs.submit(burst)
            first = edge_index(light + 640, phase)
            wait = edge_clock(first, phase) - light - 640
            assert 0 <= wait < Fraction(5, 2)
            assert drive(pcs, first - 1, 5) == [(0, 0, 0), (0x55, 1, 0), (0xD5, 1, 0),
                                                (0x11, 1, 1), (0, 0, 0)]
            log.info("phase %s: light %s on the edge at %s, %s clocks after t + P", phase,
                     float(light), float(edge_clock(first, phase)), float(wait))


def test_fec_stretch():
    # 64 and 1,518-byte frames: one and seven started codewords of 239 bytes
    assert (fec_parity(8 + 64), fec_parity(8 + 1518)) == (16, 112)
    assert fec_parity(239) == 16 and fec_parity(240) == 32
    assert frame_line_bytes(64) == 8 + 64 + 16 + 12 == 100
    assert frame_line_bytes(1518) == 8 + 1518 + 112 + 12 == 1650

    # 2 bytes a TQ gives the gep_dba page's 52 and 825 TQ
    registers = DbaRegisters()
    assert frame_line_clocks(64) / 5 + 2 == registers.report_1g == 52
    assert frame_line_clocks(1518) / 5 == registers.max_frame_1g == 825

    # On the GMII the frames of a burst are 16 bytes per codeword shorter than on the line
    pcs = GmiiPcs(PHASES[0])
    lanes = [None] * 10
    starts = []
    for size in (64, 1518, 64):
        data = gmii_frame(frame_bytes(size), 5)
        starts.append(len(lanes))
        lanes += [(byte, 0) for byte in data] + [None] * (fec_parity(len(data)) + 12)
    pcs.submit(GmiiBurst(None, 0, lanes))
    first = edge_index(640, PHASES[0])
    seen = drive(pcs, first, len(lanes) + 4)
    runs = []
    for index, (_, dv, _) in enumerate(seen):
        if dv and (index == 0 or not seen[index - 1][1]):
            runs.append([index, 0])
        if dv:
            runs[-1][1] += 1
    assert [run[1] for run in runs] == [8 + 64, 8 + 1518, 8 + 64]
    assert [run[0] for run in runs] == starts

    # The gap after a 1,518-byte frame is 124 bytes, 31 words, under RS_BURST_GAP_1G of 32
    gap = runs[2][0] - (runs[1][0] + runs[1][1])
    assert gap == 12 + 112 and gap // 4 == 31
    log.info("GMII runs %s, gap after 1,518 bytes %d bytes", runs, gap)


def test_receive_delay_budget():
    # D = P / 3.2 ns + 13 = 640 + 10 + 1 + 2
    assert 2048 / 3.2 == 640 and RX_DELAYS[RATE_1G] == 640 + 13 == 653

    # Worked example: edges at 0.25 + 2.5k, fiber RTT 4,999.25 clocks
    phase = Fraction(1, 4)
    pcs = GmiiPcs(phase)
    light = Fraction(499925, 100)
    pcs.submit(GmiiBurst(None, light, [(0x02, 0)]))
    index = edge_index(light + 640, phase)
    assert edge_clock(index, phase) == Fraction(564025, 100)
    assert pcs.byte_at(index) == (0x02, 1, 0)
    write = edge_clock(index, phase) + 10
    assert write == Fraction(565025, 100)
    core_edge = int(write) + 1
    assert core_edge == 5651 and core_edge + 1 == 5652 == arrival_1g(light, phase)
    assert mpcp.rtt_tq(5652 // 5, 5652 % 5, 0, 653) == 1000

    # Sweep the fiber in steps under 8 ns at both phases: error at most 0.8 TQ
    worst = 0
    for phase in PHASES:
        fiber = Fraction(0)
        while fiber < 6500:
            pcs = GmiiPcs(phase)
            pcs.submit(GmiiBurst(None, fiber, [(0x02, 0)]))
            edge = edge_clock(edge_index(fiber + 640, phase), phase)
            assert pcs.byte_at(edge_index(fiber + 640, phase))[1] == 1
            arrival = int(edge + 10) + 1 + 1
            rtt = mpcp.rtt_tq(arrival // 5, arrival % 5, 0, 653)
            worst = max(worst, abs(5 * rtt - fiber) / 5)
            fiber += Fraction(7, 3)
    assert worst <= Fraction(4, 5)
    log.info("RTT error at most %.2f TQ through the PCS model", float(worst))


def test_overlap_and_noise():
    pcs = GmiiPcs(PHASES[1], noise=0.5, rng=random.Random(3))
    first = GmiiBurst("a", 1000, [(0x55, 0)] * 20)
    second = GmiiBurst("b", 1030, [(0x66, 0)] * 20)
    pcs.submit(first)
    pcs.submit(second)

    # 1,030 to 1,050 are lit by both: RX_ER with RX_DV
    start = edge_index(1640, PHASES[1])
    seen = drive(pcs, start - 30, 80)
    collided = [value for value in seen if value == COLLISION_BYTE]
    assert first.collided and second.collided and pcs.collisions == 2
    assert len(collided) == 8
    assert sum(1 for value in seen if value == (0x55, 1, 0)) == 12
    assert sum(1 for value in seen if value == (0x66, 1, 0)) == 12

    # Noise between bursts never carries RX_DV or RX_ER
    noise = seen[:30] + seen[65:]
    assert all(dv == 0 and er == 0 for _, dv, er in noise)
    assert any(rxd for rxd, _, _ in noise)


def test_routing_by_rate():
    receiver = DualRateReceiver(leads=(64, 64), phase=PHASES[0], lock_clocks=(0, 0), noise=0.3,
                                gmii_noise=0.3, rng=random.Random(5))

    # Windows at 10 Gb/s from 1,000, 1 Gb/s from 3,000, 10 Gb/s from 6,000
    for strobe, rate in ((936, RATE_10G), (2936, RATE_1G), (5936, RATE_10G)):
        receiver.strobe(strobe, rate)
    assert receiver.route_at(2999) == RATE_10G and receiver.route_at(3000) == RATE_1G
    assert receiver.route_at(5999) == RATE_1G and receiver.route_at(6000) == RATE_10G

    # A 1 Gb/s burst in its window reaches the GMII, one in a 10 Gb/s window reaches nothing
    good = GmiiBurst("good", 3100, [(0x55, 0)] * 40)
    wrong = GmiiBurst("wrong", 1100, [(0x55, 0)] * 40)
    receiver.submit(good)
    receiver.submit(wrong)

    # A 10 Gb/s burst in the 1 Gb/s window reaches nothing, one at 6,100 is delivered
    frame = frame_words(frame_bytes(60), 3)
    receiver.submit(_burst(receiver, 4000, frame))
    receiver.submit(_burst(receiver, 6100, frame))
    words = {cycle: receiver.ten.word_at(cycle) for cycle in range(900, 7000)}
    starts = [cycle for cycle, (data, ctrl) in words.items() if ctrl & 1 and data & 0xFF == 0xFB]
    assert starts == [6100]
    assert receiver.ten.misrouted_words == len(frame)

    # Noise on the XGMII path never holds a Start
    assert all(not (ctrl & 1 and data & 0xFF == 0xFB) for cycle, (data, ctrl) in words.items()
               if cycle != 6100)

    one = receiver.one
    edges = [one.byte_at(index) for index in range(edge_index(1500, PHASES[0]),
                                                   edge_index(7500, PHASES[0]))]
    assert sum(1 for value in edges if value[1]) == 40
    assert wrong.misrouted_bytes == 40 and good.misrouted_bytes == 0
    assert all(er == 0 for _, _, er in edges)

    # 1 Gb/s light from 95 to 115 over a 10 Gb/s burst garbles it on the 10 Gb/s PCS
    receiver = DualRateReceiver(lock_clocks=(0, 0), noise=0, gmii_noise=0)
    receiver.submit(GmiiBurst("over", 95, [None] * 8))
    receiver.submit(_burst(receiver, 100, frame))
    words = [receiver.ten.word_at(cycle) for cycle in range(90, 100 + len(frame))]
    assert words[10:25] == [(0xFEFEFEFE, 0xF)] * 15 and words[25:] == frame[15:]


def _burst(receiver, arrival, words):
    from env.burst_pcs import Burst
    return Burst("ten", arrival, list(words))


class Seen:
    def __init__(self, start, length):
        self.start, self.length = start, length


def onu_pair(rate, disc_info=None, up=3125):
    events = EventQueue()
    receiver = DualRateReceiver(lock_clocks=(0, 0), noise=0, gmii_noise=0)
    fiber = Fiber(events, receiver)
    onu = OnuEmulator(1, bytes.fromhex("020000010001"), random.Random(2), laser_on=8,
                      laser_off=8, rate=rate, disc_info=disc_info)
    fiber.attach(onu, 3125, up)
    onu.forced_offset = 10
    receiver.strobe(-10**6, rate)
    return onu, receiver


def discovery_gate(rate):
    info = mpcp.window_disc_info(0x0003, rate)
    return mpcp.Mpcpdu(opcode=mpcp.OP_GATE, timestamp=1000, grants=[mpcp.Grant(3000, 2048)],
                       discovery=True, sync_time=53 if rate == RATE_1G else 32, disc_info=info)


def test_onu_answers_its_rate():
    outcomes = {}
    for rate, disc_info, expect in ((RATE_1G, None, 0x0011), (RATE_1G, 0x0013, 0x0013),
                                    (RATE_10G, None, 0x0022)):
        for window in (RATE_10G, RATE_1G):
            onu, receiver = onu_pair(rate, disc_info)
            frame = mpcp.encode(discovery_gate(window))
            onu.receive(0, frame, mpcp.BCAST_LLID, 1, 20)
            requests = [sent for sent in onu.sent if sent.kind == "register_req"]
            outcomes[(rate, disc_info, window)] = len(requests)
            if window != rate:
                assert not requests and onu.state == "idle"
                continue
            assert len(requests) == 1 and requests[0].pdu.disc_info == expect
            assert onu.sync_time == (53 if rate == RATE_1G else 32)
    log.info("REGISTER_REQs by ONU rate and window rate %s", outcomes)

    # A GATE without window bits, as release 1.1 sent, is still answered at 10 Gb/s
    onu, _ = onu_pair(RATE_10G)
    gate = discovery_gate(RATE_10G)
    gate.disc_info = 0
    onu.receive(0, mpcp.encode(gate), mpcp.BCAST_LLID, 1, 20)
    assert onu.register_reqs == 1


def test_onu_1g_burst_layout():
    for up in (3125, 3126, 3127):
        onu, receiver = onu_pair(RATE_1G, up=up)
        onu.receive(0, mpcp.encode(discovery_gate(RATE_1G)), mpcp.BCAST_LLID, 1, 20)
        burst = onu.last_burst
        request = onu.sent[-1]

        # Laser-on and sync at 2 bytes a TQ, then the DA on a TQ boundary of local time
        offset = burst.starts[0][0]
        assert offset >= 2 * (8 + 53)
        da_local = onu.local_clocks(burst.arrival - up) + Fraction(5, 2) * (offset + 8)
        assert da_local % 5 == 0 and request.pdu.timestamp == da_local // 5

        # The DA leaves at local 5 x timestamp and its light reaches the receiver up later
        da_light = burst.arrival + Fraction(5, 2) * (offset + 8)
        assert da_light == onu.cycle_of(5 * request.pdu.timestamp, 0) + up

        # Timestamps, after the OLT's D, give the fiber RTT within the budget
        arrival = arrival_1g(3125 + up, PHASES[0])
        rtt = mpcp.rtt_tq(arrival // 5, arrival % 5, 0, 653)
        assert abs(5 * rtt - (3125 + up)) <= 4

        # The GMII carries the preamble and the REGISTER_REQ with its FCS, 72 bytes
        first = receiver.one.light_edge(burst.arrival)
        seen = drive(receiver.one, first, len(burst.lanes))
        data = bytes(rxd for rxd, dv, _ in seen if dv)
        assert len(data) == 72 and data[:3] == b"\x55\x55\xd5"
        pdu = mpcp.decode(data[8:])
        assert pdu.opcode == mpcp.OP_REGISTER_REQ and pdu.disc_info == 0x0011


def test_onu_1g_data_and_report():
    onu, receiver = onu_pair(RATE_1G)
    onu.state, onu.llid, onu.sync_time = "registered", 7, 53
    onu.offset = 0
    for size in (64, 1518, 300):
        onu.add_frame(size)

    # REPORT totals in TQ of 1 Gb/s line time: 50, 825 and 8 + 300 + 32 + 12 = 352 bytes
    assert onu.report_sets() == [-(-(100 + 1650 + 352) * 5 // 2 // 5)]
    onu.thresholds = [900]
    assert onu.report_sets()[0] == (100 + 1650) // 2

    # A grant that fits all three frames and the REPORT
    length = 8 + 53 + 50 + 825 + 176 + 52 + 8
    seen = GrantSeen(1, 7, 1000, length, False, 0, 0, 5000)
    onu.send_data(seen)
    burst = onu.last_burst
    kinds = [kind for _, kind, _ in burst.starts]
    assert kinds == ["data", "data", "data", "report"]
    assert len(burst.lanes) <= 2 * (length - 8)

    # A frame with a byte marked in error carries RX_ER on that byte alone
    onu.add_frame(64)
    onu.error_byte = 30
    onu.send_data(GrantSeen(1, 7, 2000, 200, False, 0, 0, 20000))
    burst = onu.last_burst
    first = receiver.one.light_edge(burst.arrival) + burst.starts[0][0]
    seen = drive(receiver.one, first, 72)
    assert [index for index, (_, dv, er) in enumerate(seen) if er] == [30]
    assert all(dv for _, dv, _ in seen)


def test_wrong_rate_burst_reaches_nothing():
    onu, receiver = onu_pair(RATE_1G)
    onu.state, onu.llid, onu.sync_time = "registered", 7, 53
    onu.offset = 0
    onu.add_frame(64)
    onu.wrong_rate_bursts = 1
    receiver.strobe(5000 - 36, RATE_1G)
    onu.send_data(GrantSeen(1, 7, 1000, 200, False, 0, 0, 5000 - 3125))
    burst = onu.last_burst
    assert getattr(burst, "rate", RATE_10G) == RATE_10G
    assert all(sent.lost for sent in onu.sent)
    words = [receiver.ten.word_at(cycle) for cycle in range(4990, 5000 + len(burst.words))]
    assert all(word == IDLE_WORD for word in words)
    assert receiver.ten.misrouted_words == len(burst.words)
