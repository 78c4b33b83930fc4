# Dual-rate model self-checks

import logging
import random
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import mpcp  # noqa: E402
from model.dba import Allocator, Allowance, DbaRegisters  # noqa: E402
from model.monitor import MonitorModel, MonitorParams, ReceivePath, RingWindow  # noqa: E402
from model.mpcp import (BCAST_LLID, TIME_MOD, Mpcpdu, MpcpRegisters, OltRegistration,  # noqa: E402
                        clock_diff)
from model.rates import (RATE_1G, RATE_10G, RX_DELAYS, arrival_1g, arrival_clocks,  # noqa: E402
                         delay_parts, rate_gap)
from model.timeline import (KIND_DISCOVERY, KIND_NORMAL, Guards, PlacementModel,  # noqa: E402
                            PlacementParams, Timeline, fiber_faults)

log = logging.getLogger("dualrate")

GMII_PHASES = (Fraction(1, 16), Fraction(7, 16))     # 0.2 ns and 1.4 ns after a clk edge


def register_req(disc_info, timestamp=0, sa=bytes.fromhex("020000000001")):
    return Mpcpdu(opcode=mpcp.OP_REGISTER_REQ, timestamp=timestamp, sa=sa, flags=1,
                  pending_grants=4, disc_info=disc_info, laser_on=8, laser_off=8)


def spans(placements):
    return [(p.win_start, p.end, p.rate) for p in placements]


def test_receive_delay_reset_values():
    # 1 Gb/s D: PCS 640, packer 10, select 1, middle of the variable terms 2
    assert RX_DELAYS == (0, 640 + 10 + 1 + 2)
    assert PlacementParams().delays == RX_DELAYS
    assert MonitorParams().delays == RX_DELAYS

    # Split as rx_delay carries it, 653 = 5 x 130 + 3
    assert delay_parts(653) == (130, 3)
    assert delay_parts(0) == (0, 0)
    log.info("D reset values %s clocks", RX_DELAYS)


def test_rate_change_gap():
    # ceil(653 / 5) = 131 TQ after a 1 Gb/s window, none the other way
    assert rate_gap(RATE_1G, RATE_10G) == 131
    assert rate_gap(RATE_10G, RATE_1G) == 0
    assert rate_gap(RATE_1G, RATE_1G) == 0
    assert rate_gap(RATE_10G, RATE_10G) == 0

    # ceil((653 - 100) / 5) = ceil(110.6) = 111, ceil((700 - 653) / 5) = ceil(9.4) = 10
    assert rate_gap(RATE_1G, RATE_10G, (100, 653)) == 111
    assert rate_gap(RATE_10G, RATE_1G, (700, 653)) == 10
    assert rate_gap(RATE_1G, RATE_10G, (700, 653)) == 0

    # Whole TQ differences need no rounding, 650 / 5 = 130
    assert rate_gap(RATE_1G, RATE_10G, (3, 653)) == 130
    log.info("rate-change gap 131 TQ at the reset values")


def test_mixed_rate_placement():
    model = PlacementModel(PlacementParams(lead=185))
    model.pull_up(1000)

    # 10 Gb/s, L 100, RTT 200, lasers 8: A = 1000 + 185 + 200, end = A + 8 + 32 + 100 + 8
    first = model.place(1000, 1, 1, 100, KIND_NORMAL, 200, 8, 8, RATE_10G)
    assert (first.win_start, first.arrival, first.end) == (1385, 1425, 1533)
    assert (first.start, first.gate_length, first.deadline) == (1185, 148, 1116)
    assert (first.gap, first.rx_select, first.strobe) == (0, 6925, 6889)

    # 1 Gb/s behind it: no gap, sync 53, A = 1533, end = 1533 + 8 + 53 + 300 + 8
    second = model.place(1000, 2, 1, 300, KIND_NORMAL, 100, 8, 8, RATE_1G)
    assert (second.win_start, second.arrival, second.end) == (1533, 1594, 1902)
    assert (second.start, second.gate_length, second.rate) == (1433, 369, RATE_1G)
    assert (second.gap, second.rx_select, second.strobe) == (0, 5 * 1533 + 653, 5 * 1533 - 36)

    # 10 Gb/s after 1 Gb/s: A = 1902 + 131, its select 10,165 is 2 clocks after 5 x 1902 + 653
    third = model.place(1000, 3, 1, 50, KIND_NORMAL, 0, 8, 8, RATE_10G)
    assert (third.gap, third.win_start, third.arrival, third.end) == (131, 2033, 2073, 2131)
    assert third.rx_select == 10165 and third.rx_select - (5 * 1902 + 653) == 2

    # 1 Gb/s discovery: lasers 32, sync 53, ring length 1,024 + 12,500
    disc = model.place(1000, BCAST_LLID, 0, 1024, KIND_DISCOVERY, rate=RATE_1G)
    assert (disc.win_start, disc.arrival, disc.start) == (2131, 2216, 2131)
    assert (disc.gate_length, disc.ring_length) == (32 + 53 + 1024 + 32, 13524)
    assert disc.end == 2131 + 32 + 53 + 1024 + 12500 + 32 == 15772

    # 10 Gb/s discovery after it: gap 131, gate 32 + 32 + 1,024 + 32
    disc10 = model.place(1000, BCAST_LLID, 0, 1024, KIND_DISCOVERY, rate=RATE_10G)
    assert (disc10.gap, disc10.win_start, disc10.gate_length) == (131, 15903, 1120)
    assert disc10.end == 15903 + 32 + 32 + 1024 + 12500 + 32

    placed = [first, second, third, disc, disc10]
    assert fiber_faults(spans(placed)) == []
    log.info("five mixed windows placed at %s", [p.win_start for p in placed])


def test_gap_against_lead_and_reset_rate():
    # A gap behind a pulled-up next_free is hidden by the lead: A = 10,000 + 185
    model = PlacementModel(PlacementParams(lead=185))
    model.pull_up(0)
    model.place(0, 1, 1, 10, KIND_NORMAL, 0, 8, 8, RATE_1G)
    model.pull_up(10000)
    later = model.place(10000, 2, 1, 10, KIND_NORMAL, 0, 8, 8, RATE_10G)
    assert (later.gap, later.win_start) == (131, 10185)

    # After reset the last rate is 10 Gb/s, so a larger 10 Gb/s D spaces the first 1 Gb/s window
    model = PlacementModel(PlacementParams(rx_delay_10g=700))
    model.next_free = 5000
    model.pull_up(1000)
    first = model.place(1000, 1, 1, 10, KIND_NORMAL, 0, 8, 8, RATE_1G)
    assert (first.gap, first.win_start) == (10, 5010)


def test_strobe_order_with_unequal_leads():
    model = PlacementModel(PlacementParams(burst_lead_1g=2000, lead=185))
    model.pull_up(1000)
    first = model.place(1000, 1, 1, 100, KIND_NORMAL, 200, 8, 8, RATE_10G)
    second = model.place(1000, 2, 1, 300, KIND_NORMAL, 100, 8, 8, RATE_1G)
    third = model.place(1000, 3, 1, 50, KIND_NORMAL, 0, 8, 8, RATE_10G)

    # 5 x 1533 - 2000 = 5665 falls before 6889, so it fires one cycle after
    assert first.strobe == 5 * 1385 - 36 == 6889
    assert second.strobe == 6890
    assert third.strobe == 5 * 2033 - 36


def test_mixed_rate_sequence_never_overlaps():
    rng = random.Random(11)
    now = TIME_MOD - 200000
    good = PlacementModel()
    blind = PlacementModel(PlacementParams(rx_delay_1g=0))
    good.next_free = blind.next_free = now
    placed = {"good": [], "blind": []}
    changes = 0
    last = RATE_10G
    for _ in range(3000):
        now = (now + rng.randint(0, 400)) % TIME_MOD

        # Hold the grants back to the reset run-ahead limit, as the allocator does
        ahead = mpcp.tq_diff(good.next_free, now)
        if ahead > DbaRegisters().ahead_limit:
            now = (now + ahead - DbaRegisters().ahead_limit) % TIME_MOD
        rate = rng.choice((RATE_10G, RATE_1G))
        kind = KIND_DISCOVERY if rng.random() < 0.03 else KIND_NORMAL
        args = (BCAST_LLID if kind == KIND_DISCOVERY else rng.randint(0, 511), 1,
                rng.randint(10, 900), kind, rng.randint(0, 12500), rng.randint(1, 40),
                rng.randint(1, 40), rate)
        changes += last == RATE_1G and rate == RATE_10G
        last = rate
        for name, model in (("good", good), ("blind", blind)):
            model.pull_up(now)
            window = model.place(now, *args)
            if kind == KIND_NORMAL:
                assert mpcp.tq_diff(window.win_start, now) >= PlacementParams().lead + args[4]
            placed[name].append(window)

    # Both invariants, and receive selects and strobes in strictly rising clocks
    assert fiber_faults(spans(placed["good"])) == []
    for earlier, later in zip(placed["good"], placed["good"][1:]):
        assert clock_diff(later.rx_select, earlier.rx_select) > 0
        assert clock_diff(later.strobe, earlier.strobe) > 0
    starts = [p.win_start for p in placed["good"]]
    assert min(starts) < 0x10000 and max(starts) > 0xFFFF0000

    # A timeline that ignores the 1 Gb/s D must fail the drain invariant
    blind_faults = fiber_faults(spans(placed["blind"]))
    assert blind_faults and all(kind == "drain" for kind, _, _ in blind_faults)

    # An overlap slipped into a good sequence is caught
    broken = spans(placed["good"])
    start, end, _ = broken[10]
    broken[11] = ((end - 1) % TIME_MOD, broken[11][1], broken[11][2])
    assert ("overlap", start, (end - 1) % TIME_MOD) in fiber_faults(broken)
    log.info("3000 windows with %d changes to 10 Gb/s after 1 Gb/s, %d drain faults without D",
             changes, len(blind_faults))


def test_simple_timeline_rates():
    line = Timeline(Guards(8, 32, 8, 53), lead=185, max_rtt=12500)
    line.next_free = 1000
    first = line.place(1, 100, 200, 1000, rate=RATE_10G)
    second = line.place(2, 300, 100, 1000, rate=RATE_1G)
    third = line.place(3, 50, 0, 1000, rate=RATE_10G)
    assert (first.arrival, first.gate_length) == (1385, 148)
    assert (second.arrival, second.gate_length, second.rate) == (1533, 369, RATE_1G)
    assert (third.gap, third.arrival) == (131, 1902 + 131)


def test_rtt_in_fiber_time():
    # Worked example: arrival at clock 5,652 is TQ 1,130 phase 2, less 653 is 4,999 clocks
    assert mpcp.move_back(1130, 2, 653) == (999, 4)
    assert mpcp.rtt_tq(1130, 2, 0, 653) == 1000
    base = TIME_MOD - 500
    assert mpcp.rtt_tq((base + 1130) % TIME_MOD, 2, base, 653) == 1000

    # Borrow and no borrow: phase 3 less 3 clocks, phase 4 less 3 clocks
    assert mpcp.move_back(1130, 3, 653) == (1000, 0)
    assert mpcp.move_back(1130, 4, 653) == (1000, 1)
    assert mpcp.move_back(100, 0, 653) == ((100 - 131) % TIME_MOD, 2)

    # D of 0 gives the release 1.1 rule, d plus 1 at phase 3 or 4
    for phase, extra in ((0, 0), (1, 0), (2, 0), (3, 1), (4, 1)):
        assert mpcp.rtt_tq(5000, phase, 1000, 0) == 4000 + extra

    # Pin edges of the worked example: GMII edge 5,640.25, write 5,650.25, clk edge 5,651
    assert arrival_1g(Fraction(499925, 100), Fraction(1, 4)) == 5652
    log.info("fiber RTT 4,999.25 clocks measures 1,000 TQ")


def test_rtt_sweep_1g():
    # Fiber RTT 0 to 62,500 clocks (0 to 20 km) in steps of 2.3 clocks, 7.36 ns
    worst = {False: 0, True: 0}
    span = {False: [0, 0], True: [0, 0]}
    step = Fraction(23, 10)
    points = 0
    for phase in GMII_PHASES:
        for realigned in (False, True):
            fiber = Fraction(0)
            while fiber <= 62500:
                arrival = arrival_1g(fiber, phase, realigned=realigned)
                error = arrival - 653 - fiber
                span[realigned] = [min(span[realigned][0], error), max(span[realigned][1], error)]
                rtt = mpcp.rtt_tq(arrival // 5, arrival % 5, 0, 653)
                worst[realigned] = max(worst[realigned], abs(5 * rtt - fiber) / 5)
                points += 1
                fiber += step

    # Arrival less D within -2 to +1.5 clocks, half a clock later when realigned
    assert -2 <= span[False][0] and span[False][1] <= Fraction(3, 2)
    assert Fraction(-3, 2) <= span[True][0] and span[True][1] <= 2

    # RTT error at most 0.8 TQ, the budget, and under the 1 TQ target
    assert worst[False] <= Fraction(4, 5) and worst[True] <= Fraction(4, 5)
    log.info("%d points, RTT error at most %.2f TQ (%.2f TQ realigned), arrival less D "
             "%.2f to %.2f clocks", points, float(worst[False]), float(worst[True]),
             float(span[False][0]), float(span[False][1]))


def test_rtt_ten_points_at_three_distances():
    # Ten RTTs one clock apart at 0, 10 and 20 km, at both GMII phases
    for first in (0, 31250, 62491):
        for phase in GMII_PHASES:
            for fiber in range(first, first + 10):
                arrival = arrival_clocks(RATE_1G, fiber, phase)
                rtt = mpcp.rtt_tq(arrival // 5, arrival % 5, 0, RX_DELAYS[RATE_1G])
                assert abs(5 * rtt - fiber) <= 4, (fiber, phase, rtt)
                assert mpcp.rtt_in_range(rtt)

                # 10 Gb/s on the same fiber rounds whole clocks only, at most 0.4 TQ
                arrival = arrival_clocks(RATE_10G, fiber)
                rtt = mpcp.rtt_tq(arrival // 5, arrival % 5, 0, RX_DELAYS[RATE_10G])
                assert abs(5 * rtt - fiber) <= 2


def test_rate_check_table():
    accepted = {RATE_10G: {0x22, 0x23}, RATE_1G: {0x11, 0x13}}

    # Rows of the outcome table
    rows = [(RATE_10G, 0x0022, True), (RATE_10G, 0x0023, True), (RATE_1G, 0x0011, True),
            (RATE_1G, 0x0013, True), (RATE_10G, 0x0020, False), (RATE_10G, 0x0032, False),
            (RATE_1G, 0x0033, False), (RATE_1G, 0x0010, False), (RATE_1G, 0x0001, False)]
    for rate, value, passes in rows:
        assert mpcp.rate_check(value, rate) == passes, (rate, hex(value))

    # Every value of bits 0, 1, 4 and 5, with the other bits ignored
    for bits in range(16):
        value = (bits & 3) | (bits >> 2) << 4
        for rate in (RATE_10G, RATE_1G):
            passes = value in accepted[rate]
            assert mpcp.rate_check(value, rate) == passes
            assert mpcp.rate_check(value | 0xFFCC, rate) == passes

    # The ONU build's 0x0022 passes on the 10 Gb/s path only
    assert mpcp.ONU_DISC_INFO == 0x0022
    assert mpcp.rate_check(0x0022, RATE_10G) and not mpcp.rate_check(0x0022, RATE_1G)


def test_register_req_outcomes():
    olt = OltRegistration(llids=2)

    # 1 Gb/s link at 12,499 TQ: pins at 62,495 + 653 clocks, TQ 12,629 phase 3
    assert olt.register_req(register_req(0x0011), RATE_1G, 12629, 3) == "accepted"
    link = olt.links[0]
    assert (link.rate, link.rtt, link.gen) == (RATE_1G, 12499, 1)
    assert olt.sent[-1].sync_time == 53 and olt.sent[-1].port == 0

    # Same pins on the 10 Gb/s path: 12,630 TQ is out of range
    assert olt.register_req(register_req(0x0022), RATE_10G, 12629, 3) == "CNT_MPCP_STALE"

    # Rate first: a failing REQ out of range counts one rate drop only
    assert olt.register_req(register_req(0x0020), RATE_10G, 12629, 3) == "CNT_MPCP_RATE_DROP"
    assert olt.counts["CNT_MPCP_STALE"] == 1 and olt.counts["CNT_MPCP_RATE_DROP"] == 1

    # 10 Gb/s link at 200 TQ gets the 10 Gb/s sync time
    assert olt.register_req(register_req(0x0022, 100), RATE_10G, 300, 0) == "accepted"
    assert (olt.links[1].rate, olt.links[1].rtt, olt.sent[-1].sync_time) == (RATE_10G, 200, 32)

    # No LLID left: a rate failure still counts as a rate drop, a good REQ as a REG_DROP
    assert olt.register_req(register_req(0x0013), RATE_10G, 300, 0) == "CNT_MPCP_RATE_DROP"
    assert olt.register_req(register_req(0x0013), RATE_1G, 300, 0) == "CNT_MPCP_REG_DROP"
    assert dict(olt.counts) == {"CNT_MPCP_STALE": 1, "CNT_MPCP_RATE_DROP": 2,
                                "CNT_MPCP_REG_DROP": 1}
    assert len(olt.sent) == 2
    log.info("outcomes counted %s", dict(olt.counts))


def test_discovery_gates():
    olt = OltRegistration()
    ten = olt.discovery_gate(RATE_10G, 5000, 1120)
    one = olt.discovery_gate(RATE_1G, 20000, 1141)
    assert (ten.disc_info, ten.sync_time) == (0x0023, 32)
    assert (one.disc_info, one.sync_time) == (0x0013, 53)
    back = mpcp.decode(mpcp.encode(one))
    assert back.discovery and (back.disc_info, back.sync_time) == (0x0013, 53)

    # Bits 5 and 4 of DISC_INFO are replaced, every other bit is sent as programmed
    olt = OltRegistration(MpcpRegisters(disc_info=0x0F33, sync_time=40, sync_time_1g=60))
    assert olt.discovery_gate(RATE_10G, 0, 100).disc_info == 0x0F23
    assert olt.discovery_gate(RATE_1G, 0, 100).disc_info == 0x0F13
    assert olt.discovery_gate(RATE_1G, 0, 100).sync_time == 60

    # The ONU build answers 10 Gb/s windows only
    assert mpcp.onu_answers(0x0023) and mpcp.onu_answers(0x0F23)
    assert not mpcp.onu_answers(0x0013) and not mpcp.onu_answers(0x0003)


def test_discovery_windows_per_mask():
    expect = {0x0: [], 0x1: [(RATE_10G, 700)], 0x2: [(RATE_1G, 900)],
              0x3: [(RATE_10G, 700), (RATE_1G, 900)]}
    for mask, windows in expect.items():
        dba = Allocator(DbaRegisters(disc_en=True, disc_rates=mask, disc_len=700,
                                     disc_len_1g=900))
        grants = dba.discovery(100)
        assert [(g.rate, g.length) for g in grants] == windows, hex(mask)
        assert all((g.llid, g.gen, g.kind) == (BCAST_LLID, 0, KIND_DISCOVERY) for g in grants)

    # Next pair one period later, none before
    dba = Allocator(DbaRegisters(disc_en=True, disc_rates=0x3))
    dba.discovery(100)
    assert dba.discovery(100 + 62499) == []
    assert [g.rate for g in dba.discovery(100 + 62500)] == [RATE_10G, RATE_1G]

    # Period across the 2^32 wrap
    dba = Allocator(DbaRegisters(disc_en=True, disc_rates=0x2))
    dba.discovery(TIME_MOD - 100)
    assert dba.discovery(62399) == []
    assert len(dba.discovery(62400)) == 1

    # Disabled or an empty mask holds the timer, so discovery follows the enable at once
    dba = Allocator(DbaRegisters(disc_rates=0x3, disc_en=False))
    assert dba.discovery(100) == []
    dba.p.disc_en = True
    dba.p.disc_rates = 0
    assert dba.discovery(200) == []
    dba.p.disc_rates = 0x3
    assert len(dba.discovery(300)) == 2


def test_discovery_pair_placed_back_to_back():
    dba = Allocator(DbaRegisters(disc_en=True, disc_rates=0x3))
    model = PlacementModel(PlacementParams(lead=185))
    model.pull_up(1000)
    placed = [model.place(1000, g.llid, g.gen, g.length, g.kind, rate=g.rate)
              for g in dba.discovery(1000)]

    # 10 Gb/s window first, its end is the 1 Gb/s start with no gap
    assert placed[0].win_start == 1185
    assert placed[0].end == 1185 + 32 + 32 + 1024 + 12500 + 32 == placed[1].win_start
    assert placed[1].gap == 0 and placed[1].gate_length == 32 + 53 + 1024 + 32


def test_pacing_limit():
    dba = Allocator(DbaRegisters(ahead_limit=13304))
    assert not dba.paced(13304, 0)
    assert dba.paced(13305, 0)
    assert dba.paced((1 << 31) - 1, 0)
    assert not dba.paced(1 << 31, 0)
    assert not dba.paced(TIME_MOD - 5, 0)


def test_per_rate_report_and_max_frame():
    # REPORT 64 + 8 + 12 = 84 bytes and one codeword of 16, (84 + 16) / 2 = 50, plus 2 TQ
    # Maximum frame 1,518 + 8 + 12 = 1,538 bytes and 7 codewords, (1,538 + 112) / 2 = 825 TQ
    registers = DbaRegisters()
    assert registers.report_1g == (84 + 16) // 2 + 2 == 52
    assert -(-1538 // 239) == 7 and registers.max_frame_1g == (1538 + 7 * 16) // 2 == 825
    assert (registers.report_tq(RATE_10G), registers.max_frame_tq(RATE_10G)) == (10, 88)

    # Tokens at half the line rate for 4,000 TQ: 2,000 TQ each, allowance min(900, 4,000)
    dba = Allocator()
    wide = Allowance(crate=0x8000, prate=0x8000, max_grant=900)
    narrow = Allowance(crate=0x8000, prate=0x8000, max_grant=800)
    links = {1: (RATE_10G, wide), 2: (RATE_1G, wide), 3: (RATE_10G, narrow),
             4: (RATE_1G, narrow), 5: (RATE_1G, wide)}
    for llid, (rate, allowance) in links.items():
        dba.set_allowance(llid, allowance)
        dba.register(llid, 1, 0, rate)
        dba.report(llid, 1, [300] if llid == 5 else [5000])

    # Backlog rule against 88 TQ at 10 Gb/s and 825 TQ at 1 Gb/s
    grants = {llid: dba.visit(llid, 4000) for llid in links}
    assert (grants[1].data, grants[1].length, grants[1].rate) == (900, 910, RATE_10G)
    assert (grants[2].data, grants[2].length, grants[2].rate) == (900, 952, RATE_1G)
    assert (grants[3].data, grants[3].length) == (800, 810)
    assert (grants[4].data, grants[4].length) == (0, 52)
    assert (grants[5].data, grants[5].length) == (300, 352)


def test_monitor_moves_arrival_by_window_delay():
    model = MonitorModel()
    model.register(5, 1)
    window = {}
    for slot, arrival in enumerate((2000, 4000, 6000, 8000)):
        window[arrival] = RingWindow(slot, 5, 1, KIND_NORMAL, arrival, 300, rate=RATE_1G)
    window[9000] = RingWindow(4, 5, 1, KIND_NORMAL, 9000, 300)

    # 10,653 - 653 = 10,000, good; 20,698 - 653 = 20,045 is TQ 4,009, late
    model.burst(window[2000], 5, 2130, 3)
    model.burst(window[4000], 5, 4139, 3)

    # 30,692 - 653 = 30,039 is TQ 6,007, good; 40,608 - 653 = 39,955 is TQ 7,991, early
    model.burst(window[6000], 5, 6138, 2)
    model.burst(window[8000], 5, 8121, 3)

    # A 10 Gb/s window adds no D, so 130 TQ after it is late
    model.burst(window[9000], 5, 9130, 3)
    assert model.events == [("late", 5), ("early", 5), ("late", 5)]

    # Current until 5 x 2,308 + 653, closed at 5 x 2,316 + 653
    assert model.current_until(window[2000]) == 12193
    assert model.close_clock(window[2000]) == 12233
    assert model.close_clock(window[9000]) == 5 * 9316
    for item in window.values():
        model.close(item)
    assert model.closes == [(5, 1)] * 5 and model.links[5][2] == 0


def test_monitor_wrong_rate_and_discovery():
    model = MonitorModel()
    model.register(6, 1)
    slow = RingWindow(0, 6, 1, KIND_NORMAL, 1000, 200, rate=RATE_1G)
    fast = RingWindow(1, 6, 1, KIND_NORMAL, 2000, 200)
    disc = RingWindow(2, BCAST_LLID, 0, KIND_DISCOVERY, 3000, 13524, rate=RATE_1G)

    # A burst at the wrong rate is seen nowhere, both windows close missing
    model.burst(slow, 6, 1130, 3, rate=RATE_10G)
    model.burst(fast, 6, 2000, 0, rate=RATE_1G)
    model.close(slow)
    model.close(fast)
    assert model.events == [("missing", 6), ("missing", 6)] and model.links[6][2] == 2

    # A 1 Gb/s discovery window takes any number of broadcast bursts
    for offset in (0, 40, 900):
        model.burst(disc, BCAST_LLID, 3130 + offset, 3, rate=RATE_1G)
    model.burst(disc, 9, 4000, 0, rate=RATE_1G)
    model.close(disc)
    assert model.events[2:] == [("foreign", 9)]


def test_receive_path():
    path = ReceivePath()
    path.add(1000, RATE_10G)
    path.add(1200, RATE_1G)
    path.add(1700, RATE_10G)

    # Light at 5,500 goes to the 10 Gb/s PCS, from 6,000 to the 1 Gb/s one
    assert not path.seen(RATE_1G, 5500) and path.seen(RATE_10G, 5500)
    assert path.seen(RATE_1G, 6100) and not path.seen(RATE_10G, 6100)

    # gep_rs selects 1 Gb/s at 6,000 + 653, and 10 Gb/s again at 8,500
    assert path.selected(6652) == RATE_10G and path.selected(6653) == RATE_1G
    assert path.selected(8499) == RATE_1G and path.selected(8500) == RATE_10G

    # A 1 Gb/s burst lit at 8,600 reaches the 10 Gb/s PCS and is lost
    assert path.routed(8600) == RATE_10G and not path.seen(RATE_1G, 8600)

    # One lit at 8,000 is routed to the 1 Gb/s PCS, but gep_rs is back on 10 Gb/s at 8,653
    assert path.routed(8000) == RATE_1G and not path.seen(RATE_1G, 8000)

    # Before any window the receiver and gep_rs are on 10 Gb/s
    assert ReceivePath().seen(RATE_10G, 0) and not ReceivePath().seen(RATE_1G, 0)
