# Upstream efficiency

import cocotb

from env.gmii_pcs import CLOCKS_PER_BYTE, fec_parity
from model.mpcp import TQ_CLOCKS
from model.rates import RATE_1G, RATE_10G
from olt_bench import Config, OltBench, space_offsets

ONUS = 32
MAX_GRANT = 470
COMMITTED = 0x0A00
TARGET = 0.93

# Both rates: 24 links at 10 Gb/s and 8 at 1 Gb/s, each with its own maximum grant
TENS = 24
ONES = 8
RATE_NAME = {RATE_10G: "10G", RATE_1G: "1G"}
MAX_GRANT_AT = {RATE_10G: 300, RATE_1G: 1000}
ALLOWANCE_AT = {RATE_10G: (COMMITTED, COMMITTED, 2048, 2048, MAX_GRANT_AT[RATE_10G]),
                RATE_1G: (0x1200, 0x1200, 4096, 4096, MAX_GRANT_AT[RATE_1G])}
THRESHOLDS_AT = {RATE_10G: [300, 260, 220], RATE_1G: [1000, 900, 825]}


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_upstream_efficiency(dut):
    """32 saturated LLIDs with a 250 us cycle: at least 93 % of granted time carries frames."""
    cfg = Config(disc_period=14000, disc_len=10000, cycle=15625, excess=15625)
    bench = OltBench(dut, cfg)
    for i in range(ONUS):
        onu = bench.add_onu(km=2.0 + 0.003 * i)
        onu.saturate_bytes = 12000
        onu.thresholds = [MAX_GRANT, MAX_GRANT - 40, MAX_GRANT - 80]
        onu.top_up()
    await bench.bring_up(allowance_llids=range(ONUS + 8),
                         allowance=(COMMITTED, COMMITTED, 2048, 2048, MAX_GRANT))
    await bench.register_all(limit=1500000, batch=16)

    # Let polling settle, then measure a few cycles
    await bench.enable(poll=True, discovery=False)
    await bench.run_clocks(TQ_CLOCKS * cfg.cycle, "settling")
    begin = bench.cycle
    await bench.run_clocks(3 * TQ_CLOCKS * cfg.cycle, "measured cycles")
    end = bench.cycle - TQ_CLOCKS * 2000

    windows, granted, guarded, used_tq = bench.measure_efficiency(begin, end)
    if not bench.check(windows > 0, "no window in the measured interval"):
        bench.finish()
    efficiency = used_tq / granted
    with_guards = used_tq / guarded
    cycle_us = (end - begin) * 3.2e-3 / max(1, windows / ONUS)
    bench.log.info(f"{windows} windows, granted {granted} TQ, frames and gaps {used_tq:.0f} TQ")
    bench.log.info(f"upstream efficiency {100 * efficiency:.2f} % of granted time "
                   f"(target {100 * TARGET:.0f} %), {100 * with_guards:.2f} % with guard bands, "
                   f"polling cycle about {cycle_us:.0f} us")
    bench.check(efficiency >= TARGET, f"efficiency {100 * efficiency:.2f} % under "
                                      f"{100 * TARGET:.0f} %")
    bench.check(windows >= 2 * ONUS, f"only {windows} windows in three cycles")
    bench.check(225 <= cycle_us <= 275, f"polling cycle of {cycle_us:.0f} us, not about 250 us")
    bench.check_steady()
    bench.check_delivery(bench.cycle - 20000)
    bench.finish()


def measure_both_rates(bench, begin, end):
    """Granted time and frames with their gaps, by rate, in windows starting in [begin, end).

    Granted time is the GATE length less laser-on, laser-off and the sync
    time of the window's rate. A rate-change gap lies outside every GATE, so
    it is never granted. A 1 Gb/s frame counts its line time at 2 bytes a TQ,
    preamble, frame, FEC parity and 12-byte gap, because the parity takes the
    place of idle between frames on the 1 Gb/s line. The parity alone is also
    returned, so that the ratio without it can be shown, with the LLIDs served.
    """
    cfg = bench.cfg
    rates = {onu.llid: onu.rate for onu in bench.onus}
    totals = {rate: {"windows": 0, "granted": 0, "guarded": 0, "used": 0.0, "parity": 0.0}
              for rate in (RATE_10G, RATE_1G)}
    spans = {}
    for gate in bench.gates:
        if gate.discovery or gate.window_cycle is None or gate.llid not in rates:
            continue
        if not begin <= gate.window_cycle < end:
            continue
        rate = rates[gate.llid]
        totals[rate]["windows"] += 1
        totals[rate]["granted"] += gate.grant.length - cfg.guards_at(rate)
        totals[rate]["guarded"] += gate.grant.length
        spans[(gate.llid, gate.grant.start)] = rate
    for onu in bench.onus:
        for sent in onu.sent:
            rate = spans.get((sent.llid, sent.grant_start))
            if rate is None or sent.kind not in ("data", "report"):
                continue
            totals[rate]["used"] += float(sent.clocks) / TQ_CLOCKS
            if rate == RATE_1G:
                parity = fec_parity(8 + sent.size) * CLOCKS_PER_BYTE
                totals[rate]["parity"] += float(parity) / TQ_CLOCKS
    return totals, {llid for llid, _ in spans}


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_upstream_efficiency_both_rates(dut):
    """24 saturated LLIDs at 10 Gb/s and 8 at 1 Gb/s with a 250 us cycle: at least 93 %."""
    cfg = Config(disc_rates=0x3, disc_period=20000, disc_len=60 * TENS + 100,
                 disc_len_1g=150 * ONES + 200, cycle=15625, excess=15625, max_window=1300)
    bench = OltBench(dut, cfg, dual_rate=True)
    for i in range(TENS + ONES):
        rate = RATE_10G if i < TENS else RATE_1G
        onu = bench.add_onu(km=2.0 + 0.003 * i, rate=rate)
        onu.register_wait = 5000
        onu.saturate_bytes = 12000
        onu.thresholds = THRESHOLDS_AT[rate]
        onu.top_up()
    for rate, slot in ((RATE_10G, 60), (RATE_1G, 150)):
        space_offsets([onu for onu in bench.onus if onu.rate == rate], slot)

    # Register both rates in one discovery pair, then give each link the allowance of its rate
    await bench.bring_up()
    await bench.register_all(limit=300000)
    await bench.enable(poll=True, discovery=False)
    for rate in (RATE_10G, RATE_1G):
        llids = [onu.llid for onu in bench.onus if onu.rate == rate]
        bench.log.info(f"allowance {ALLOWANCE_AT[rate]} for the {RATE_NAME[rate]} LLIDs")
        await bench.set_allowance(llids, *ALLOWANCE_AT[rate])

    # Let polling settle, then measure two cycles
    await bench.run_clocks(TQ_CLOCKS * cfg.cycle, "settling")
    begin = bench.cycle
    await bench.run_clocks(2 * TQ_CLOCKS * cfg.cycle, "measured cycles")
    end = bench.cycle - TQ_CLOCKS * 2000

    totals, served = measure_both_rates(bench, begin, end)
    rates = [totals[RATE_10G], totals[RATE_1G]]
    windows = sum(item["windows"] for item in rates)
    granted = sum(item["granted"] for item in rates)
    guarded = sum(item["guarded"] for item in rates)
    used = sum(item["used"] for item in rates)
    parity = totals[RATE_1G]["parity"]
    if not bench.check(windows > 0 and granted > 0, "no window in the measured interval"):
        bench.finish()
    for rate in (RATE_10G, RATE_1G):
        item = totals[rate]
        share = item["used"] / item["granted"] if item["granted"] else 0.0
        bench.log.info(f"{RATE_NAME[rate]}: {item['windows']} windows, granted "
                       f"{item['granted']} TQ, frames and gaps {item['used']:.0f} TQ, "
                       f"{100 * share:.2f} %")
    efficiency = used / granted
    cycle_us = (end - begin) * 3.2e-3 / max(1, windows / (TENS + ONES))
    bench.log.info(f"upstream efficiency {100 * efficiency:.2f} % of granted time (target "
                   f"{100 * TARGET:.0f} %), {100 * (used - parity) / granted:.2f} % without the "
                   f"1 Gb/s FEC parity, {100 * used / guarded:.2f} % with guard bands, polling "
                   f"cycle about {cycle_us:.0f} us")
    bench.check(efficiency >= TARGET, f"efficiency {100 * efficiency:.2f} % under "
                                      f"{100 * TARGET:.0f} %")
    idle = [onu.index for onu in bench.onus if onu.llid not in served]
    bench.check(not idle, f"ONUs {idle} had no window in the measured cycles")
    bench.check(225 <= cycle_us <= 275, f"polling cycle of {cycle_us:.0f} us, not about 250 us")
    bench.check_steady()
    lost = bench.receiver.one.lost_frame_bytes
    bench.check(lost == 0, f"{lost} 1 Gb/s frame bytes sent during the receiver lock time")
    bench.check_delivery(bench.cycle - 20000)
    cuts = await bench.counter("RS_RX_CUT")
    bench.check(cuts == 0, f"CNT_RS_RX_CUT {cuts}")
    bench.finish()
