# Model OLT against the ONU emulators

import logging
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model.dba import Allowance  # noqa: E402
from model.mpcp import TIME_MOD, TQ_CLOCKS  # noqa: E402
from model_olt import ModelOlt  # noqa: E402
from olt_bench import OLT_MAC, Config, OltBench  # noqa: E402

log = logging.getLogger("loopback")


def run(bench, olt, cycles, batch=None, start=1):
    word = (0x07070707, 0xF)
    for cycle in range(start, start + cycles):
        if batch and cycle % 1000 == 0:
            bench.admit(bench.onus, batch)
        bench.cycle = cycle
        tx = olt.step(cycle, word)
        if bench.tx_state is not None or tx != (0x07070707, 0xF):
            bench.tx_word(cycle, *tx)
        word = bench.pcs.word_at(cycle + 1)
        if bench.events.heap and bench.events.heap[0][0] <= cycle:
            bench.events.run_until(cycle)
    bench.burst_starts = list(olt.strobes)


def build(count, base_tq=0, **kw):
    cfg = Config(**kw)
    bench = OltBench(None, cfg, log)
    bench.configured = True
    bench.pcs.noise = 0.002
    for i in range(count):
        onu = bench.add_onu(km=2.0 + 0.07 * i)
        onu.saturate_bytes = 12000
        onu.thresholds = [400, 250, 100]
        onu.top_up()
    return bench, ModelOlt(cfg, OLT_MAC, base_tq=base_tq)


def test_loopback_registration_and_polling():
    bench, olt = build(8)
    run(bench, olt, 400000)
    registered = [o for o in bench.onus if o.state == "registered"]
    assert len(registered) == 8, [o.state for o in bench.onus]
    bench.check_no_overlap()
    assert bench.check_one_outstanding() > 50
    assert bench.check_burst_strobes() >= 0
    for onu in registered:
        rtt = olt.links[onu.llid]["rtt"]
        assert abs(rtt - (onu.down_clocks + onu.up_clocks) / TQ_CLOCKS) < 0.5
    assert bench.timestamp_checks > 100
    assert bench.pcs.lost_frame_bytes == 0
    assert not bench.errors, bench.errors[:3]
    for onu in bench.onus:
        assert not onu.late_grants


def test_loopback_wrap():
    bench, olt = build(3, base_tq=TIME_MOD - 20000)
    run(bench, olt, 300000)
    assert all(o.state == "registered" for o in bench.onus)
    starts = [g.grant.start for g in bench.gates]
    assert min(starts) < 0x10000 and max(starts) > 0xFFFF0000
    bench.check_no_overlap()
    assert not bench.errors, bench.errors[:3]


def test_loopback_efficiency():
    bench, olt = build(0, cycle=15625, disc_period=14000, disc_len=6000)
    olt.allowance = Allowance(crate=0x0800, prate=0x0800, max_grant=435)
    for i in range(32):
        onu = bench.add_onu(km=2.0 + 0.003 * i)
        onu.saturate_bytes = 12000
        onu.thresholds = [435, 395, 335]
        onu.top_up()
    run(bench, olt, 900000, batch=8)
    assert all(o.state == "registered" for o in bench.onus), \
        sum(o.state == "registered" for o in bench.onus)
    olt.cfg.disc_period = 1 << 30
    begin = bench.cycle + 80000
    run(bench, olt, 300000, start=bench.cycle + 1)
    windows, granted, guarded, used = bench.measure_efficiency(begin, bench.cycle - 10000)
    log.info(f"{windows} windows, {100 * used / granted:.2f} %, {100 * used / guarded:.2f} %")
    assert windows > 32 and used / granted >= 0.93
    assert bench.check_grants(435, olt.allowance) > 32
    assert not bench.errors, bench.errors[:3]


def test_loopback_catches_faults():
    expected = {"timestamp": "timestamp", "overlap": "overlaps", "rtt": "window"}
    for fault, words in expected.items():
        bench, olt = build(4)
        bench.max_errors = 10 ** 6
        olt.fault = fault
        run(bench, olt, 300000)
        bench.check_no_overlap()
        if fault == "rtt":
            bench.check_burst_strobes()
        assert any(words in e for e in bench.errors), (fault, bench.errors[:3])


def test_loopback_poll_gap():
    bench, olt = build(3)
    run(bench, olt, 300000)
    assert all(o.state == "registered" for o in bench.onus)
    limit = bench.cfg.poll_gap(len(bench.onus))
    worst = 0
    for onu in bench.onus:
        cycles = [g.cycle for g in bench.gates if g.llid == onu.llid and not g.discovery]
        assert len(cycles) > 10
        worst = max(worst, max(later - earlier for earlier, later in zip(cycles, cycles[1:])))
    log.info(f"longest wait between two GATEs to one link: {worst} clocks, bound {limit}")
    assert worst <= limit
    assert not bench.errors, bench.errors[:3]
