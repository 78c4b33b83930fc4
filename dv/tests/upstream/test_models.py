# Model and emulator self-checks

import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from env.burst_pcs import ERROR_WORD, IDLE_WORD, Burst, BurstPcs, fcs, frame_words  # noqa: E402
from env.fiber import EventQueue, Fiber, one_way_clocks  # noqa: E402
from env.onu_emulator import OnuEmulator  # noqa: E402
from model import mpcp  # noqa: E402
from model.dba import (Allocator, Allowance, DbaRegisters, grant_is_legal,  # noqa: E402
                       pick_total)
from model.mpcp import TIME_MOD, TQ_CLOCKS  # noqa: E402
from model.timeline import Guards, Timeline, overlaps  # noqa: E402


def parse_stream(words, first_cycle):
    """Frames in a word stream: (Start clock, llid, frame bytes, errored)."""
    frames = []
    state = None
    for offset, (data, ctrl) in enumerate(words):
        for lane in range(4):
            byte = (data >> (8 * lane)) & 0xFF
            is_ctrl = (ctrl >> lane) & 1
            if state is None:
                if lane == 0 and is_ctrl and byte == 0xFB:
                    state = [first_cycle + offset, bytearray([0x55]), False]
                continue
            if is_ctrl:
                if byte == 0xFD:
                    raw = bytes(state[1])
                    llid = ((raw[5] & 0x7F) << 8) | raw[6]
                    good = fcs(raw[8:-4]) == raw[-4:]
                    frames.append((state[0], llid, raw[8:-4], state[2] or not good))
                    state = None
                    break
                state[2] = True
            else:
                state[1].append(byte)
    return frames


def olt_gate(olt_clocks, start, length, discovery=False):
    pdu = mpcp.Mpcpdu(opcode=mpcp.OP_GATE, timestamp=olt_clocks // TQ_CLOCKS,
                      grants=[mpcp.Grant(start, length, True)], discovery=discovery,
                      sync_time=32, disc_info=mpcp.DISC_INFO_10G)
    return mpcp.encode(pdu)


def setup(km=2.0, down=None, up=None, base_tq=TIME_MOD - 3000):
    events = EventQueue()
    pcs = BurstPcs(lock_clocks=140, noise=0)
    fiber = Fiber(events, pcs)
    onu = OnuEmulator(0, bytes.fromhex("020000010000"), random.Random(3))
    fiber.attach(onu, one_way_clocks(km) if down is None else down,
                 one_way_clocks(km) if up is None else up)
    return events, pcs, fiber, onu, TQ_CLOCKS * base_tq


def run_pcs(pcs, begin, end):
    return [pcs.word_at(c) for c in range(begin, end)]


def test_mpcpdu_round_trip():
    gate = mpcp.Mpcpdu(opcode=mpcp.OP_GATE, timestamp=0xFFFFFFFF,
                       grants=[mpcp.Grant(0x10, 53, True), mpcp.Grant(0x99, 7)])
    back = mpcp.decode(mpcp.encode(gate))
    assert back.grants == gate.grants and back.timestamp == 0xFFFFFFFF
    raw = mpcp.encode(gate)
    assert raw[20] == 0x12 | 0x10 and len(raw) == 60
    report = mpcp.Mpcpdu(opcode=mpcp.OP_REPORT, queue_sets=[[1, None, 3] + [None] * 5, [9] + [None] * 7])
    assert mpcp.queue_set_totals(mpcp.decode(mpcp.encode(report))) == [4, 9]
    reg = mpcp.Mpcpdu(opcode=mpcp.OP_REGISTER, port=0x1FF, flags=3, sync_time=32,
                      echoed_pending=4, laser_on=8, laser_off=9)
    raw = mpcp.encode(reg)
    assert raw[20:28] == bytes([0x01, 0xFF, 3, 0, 32, 4, 8, 9])


def test_rtt_rounding():
    for clocks in range(0, 40):
        measured = mpcp.rtt_tq((1000 + clocks // 5) % TIME_MOD, clocks % 5, 1000)
        assert abs(TQ_CLOCKS * measured - clocks) <= 2
    assert mpcp.rtt_tq(3, 4, TIME_MOD - 2) == 6


def test_timeline_no_overlap():
    line = Timeline(Guards(8, 32, 8), lead=185, max_rtt=12500)
    rng = random.Random(5)
    now = TIME_MOD - 5000
    placed = []
    for _ in range(300):
        now = (now + rng.randint(0, 40)) % TIME_MOD
        rtt = rng.randint(0, 12500)
        window = line.place(rng.randint(0, 511), rng.randint(5, 500), rtt, now)
        assert mpcp.tq_diff(window.arrival, now) >= 185 + rtt
        assert (window.start + rtt) % TIME_MOD == window.arrival
        placed.append(window)
    for a, b in zip(placed, placed[1:]):
        assert not overlaps(a.arrival, a.gate_length, b.arrival, b.gate_length)


def test_allocator_rules():
    assert pick_total([100, 300, 600], 400, 88) == 300
    assert pick_total([5000], 512, 88) == 512
    assert pick_total([5000], 60, 88) == 0
    assert grant_is_legal(512, [5000], 512, 88)
    assert not grant_is_legal(300, [100, 250], 512, 88)
    model = Allocator(DbaRegisters(report=5))
    model.set_allowance(3, Allowance(crate=0x0800, prate=0x0800, max_grant=512))
    model.register(3, 1, 0)
    model.report(3, 1, [200, 700])
    grant = model.visit(3, 3300)
    assert grant.data == 200 and grant.length == 205
    assert model.visit(3, 3400) is None
    model.window_closed(3, 1)
    assert model.visit(3, 3500).data == 0
    model.window_closed(3, 1)
    assert model.visit(3, 12000).data == 200
    model.report(3, 0, [10])
    model.window_closed(3, 1)
    assert model.visit(3, 20000).data == 0


def test_discovery_and_register_req_timing():
    events, pcs, fiber, onu, olt = setup(km=2.0, base_tq=TIME_MOD - 100)
    start = (olt // TQ_CLOCKS + 400) % TIME_MOD
    onu.forced_offset = 0
    fiber.downstream(1000, olt_gate(olt, start, 1100, discovery=True), mpcp.BCAST_LLID, 1, 16)
    events.run_until(1000 + onu.down_clocks)
    assert onu.state == "requested"
    words = run_pcs(pcs, 0, 20000)
    frames = parse_stream(words, 0)
    assert len(frames) == 1
    cycle, llid, frame, errored = frames[0]
    assert llid == mpcp.BCAST_LLID and not errored
    pdu = mpcp.decode(frame)
    assert pdu.opcode == mpcp.OP_REGISTER_REQ and pdu.flags == 1

    # RTT as the OLT would measure it, OLT clock = olt + (cycle - 1000)
    da = cycle + 2
    arrival = olt + da - 1000
    rtt = mpcp.rtt_tq((arrival // TQ_CLOCKS) % TIME_MOD, arrival % TQ_CLOCKS, pdu.timestamp)
    assert rtt * TQ_CLOCKS == 2 * one_way_clocks(2.0)
    light = 1000 + onu.down_clocks + TQ_CLOCKS * 400 + onu.up_clocks
    assert cycle == light + TQ_CLOCKS * (8 + 32) + 3


def test_data_burst_fits_grant():
    events, pcs, fiber, onu, olt = setup(down=6000, up=6003)
    onu.state = "registered"
    onu.llid = 7
    onu.sync_time = 32
    onu.saturate_bytes = 30000
    onu.thresholds = [400]
    onu.top_up()
    total = onu.report_sets()[0]
    assert 300 < total <= 400
    start = (olt // TQ_CLOCKS + 2000) % TIME_MOD
    length = total + 5 + 48
    fiber.downstream(100, olt_gate(olt, start, length), 7, 0, 16)
    events.run_until(100 + 6000)
    words = run_pcs(pcs, 0, 30000)
    frames = parse_stream(words, 0)
    kinds = [mpcp.decode(f[2]).opcode if mpcp.decode(f[2]) else "data" for f in frames]
    assert kinds[-1] == mpcp.OP_REPORT and kinds.count("data") >= 4
    assert not any(f[3] for f in frames)
    window = 100 + TQ_CLOCKS * (start - olt // TQ_CLOCKS) + 6000 + 6003
    assert frames[0][0] == window + TQ_CLOCKS * 40
    last_word = max(i for i, w in enumerate(words) if w != IDLE_WORD)
    assert last_word < window + TQ_CLOCKS * (length - 8)
    report = mpcp.decode(frames[-1][2])
    arrival = olt + frames[-1][0] + 2 - 100
    rtt = mpcp.rtt_tq((arrival // TQ_CLOCKS) % TIME_MOD, arrival % TQ_CLOCKS, report.timestamp)
    assert rtt == (6000 + 6003 + 2) // TQ_CLOCKS
    assert pcs.lost_frame_bytes == 0


def test_collision_and_lock():
    events, pcs, fiber, onu, olt = setup()
    other = OnuEmulator(1, bytes.fromhex("020000010001"), random.Random(4))
    fiber.attach(other, onu.down_clocks, onu.up_clocks)
    start = (olt // TQ_CLOCKS + 400) % TIME_MOD
    onu.forced_offset = other.forced_offset = 10
    fiber.downstream(0, olt_gate(olt, start, 1100, discovery=True), mpcp.BCAST_LLID, 1, 16)
    events.run_until(20000)
    words = run_pcs(pcs, 0, 30000)
    assert ERROR_WORD in words and pcs.collisions == 2
    assert all(f[3] for f in parse_stream(words, 0))

    # Data inside the lock time is lost
    pcs2 = BurstPcs(lock_clocks=140, noise=0)
    pcs2.submit(Burst(None, 100, frame_words(bytes(60), 1)))
    run_pcs(pcs2, 0, 300)
    assert pcs2.lost_frame_bytes > 0


def test_lost_frames_of_a_train():
    """The frames a burst loses match what a receiver parses from the pins."""
    frame = bytes(60)
    words = frame_words(frame, 1)
    for lead, lock in ((60, 40), (0, 50)):
        pcs = BurstPcs(lock_clocks=lock, noise=0)
        train = Burst(None, 1000, [IDLE_WORD] * lead + words * 6)
        pcs.submit(train)
        pcs.submit(Burst(None, 1000 + lead + 2 * len(words) + 10, [IDLE_WORD] * 3))
        starts = [1000 + lead + index * len(words) for index in range(6)]
        whole = [start for start, _, _, errored in parse_stream(run_pcs(pcs, 0, 2000), 0)
                 if not errored]
        assert whole == [start for start in starts if not train.frame_lost(start, 64)]
        assert train.frame_lost(starts[2], 64) and not train.frame_lost(starts[3], 64)
        assert train.frame_lost(starts[0], 64) == (lock > lead)
