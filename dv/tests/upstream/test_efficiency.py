# Upstream efficiency

import cocotb

from model.mpcp import TQ_CLOCKS
from olt_bench import Config, OltBench

ONUS = 32
MAX_GRANT = 470
COMMITTED = 0x0A00
TARGET = 0.93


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
