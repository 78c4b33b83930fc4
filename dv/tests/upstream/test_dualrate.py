# Dual-rate upstream at the OLT top level

from fractions import Fraction

import cocotb

from env.cover import cover
from env.gmii_pcs import FALSE_CARRIER, GmiiBurst, edge_clock
from model import mpcp
from model.mpcp import CLOCK_MOD, TIME_MOD, TQ_CLOCKS, tq_add, tq_diff
from model.rates import RATE_1G, RATE_10G, RX_DELAYS, rate_gap
from model.timeline import fiber_faults
from olt_bench import (DBA_DISC_PERIOD, LINK_REGISTERED, MPCP_DEREG, MPCP_TIME_LOAD,
                       MPCP_TIME_SET, RS_RX_PATH, U_DBA, U_RS, Config, OltBench)

LLIDS = range(64)
RATE_NAME = {RATE_10G: "10G", RATE_1G: "1G"}
ONE_G_ALLOWANCE = (0x1000, 0x2000, 4096, 4096, 1024)

# GMII edges 1.4 ns after clk edges, the other end of the crossing term
LATE_PHASE = Fraction(7, 16)

# Clocks of polling after the 2^32 TQ wrap, about three polling cycles of the wrap case
WRAP_AFTER = 30000


def dual_config(**kw):
    settings = dict(disc_rates=0x3, laser_on=1, laser_off=1, disc_len=1024, disc_len_1g=1200)
    settings.update(kw)
    return Config(**settings)


def space_offsets(onus, slot=150, first=20):
    """Discovery offsets that keep every REGISTER_REQ of a window apart at the receiver."""
    at = first
    for onu in sorted(onus, key=lambda item: item.down_clocks + item.up_clocks):
        rtt = (onu.down_clocks + onu.up_clocks) // TQ_CLOCKS
        at = max(at, rtt + first)
        onu.forced_offset = at - rtt
        at += slot


async def dual_bench(dut, tens, ones, cfg=None, saturate=6000):
    """Bench with 10 Gb/s ONUs at the distances in tens and 1 Gb/s ONUs at those in ones."""
    bench = OltBench(dut, cfg or dual_config(), dual_rate=True)
    for km in tens:
        bench.add_onu(km=km)
    for km in ones:
        bench.add_onu(km=km, rate=RATE_1G)
    for onu in bench.onus:
        onu.register_wait = 5000
        onu.saturate_bytes = saturate
        onu.thresholds = [600, 300]
        onu.top_up()
    return bench


async def register(bench, onus, limit=600000):
    """Bring the bench up, register the ONUs and give the 1 Gb/s links a maximum frame."""
    await bench.bring_up()
    await bench.register_all(limit=limit, onus=onus)
    ones = [onu.llid for onu in onus if onu.rate == RATE_1G]
    bench.log.info(f"maximum grant {ONE_G_ALLOWANCE[4]} TQ for the 1 Gb/s LLIDs {ones}")
    await bench.set_allowance(ones, *ONE_G_ALLOWANCE)


async def check_links(bench, onus):
    """Link rate, state and RTT of each ONU, 1 Gb/s RTTs against the PCS and D model."""
    worst = 0.0
    for onu in onus:
        entry = await bench.link_entry(onu.llid)
        fiber = (onu.down_clocks + onu.up_clocks) / TQ_CLOCKS
        model = bench.rtt_model_tq(onu)
        error = entry["rtt"] - fiber
        worst = max(worst, abs(error)) if onu.rate == RATE_1G else worst
        bench.log.info(f"onu {onu.index} {RATE_NAME[onu.rate]} llid {onu.llid:#x}: RTT "
                       f"{entry['rtt']} TQ, model {model}, fiber {fiber:.2f}, error "
                       f"{error:+.2f} TQ, rate bit {entry['rate']}")
        bench.check(entry["state"] == LINK_REGISTERED, f"onu {onu.index}: link state "
                                                       f"{entry['state']}")
        bench.check(entry["rate"] == onu.rate, f"onu {onu.index}: link rate bit {entry['rate']}"
                                               f", expected {onu.rate}")
        bench.check(abs(error) < 1, f"onu {onu.index}: RTT {entry['rtt']} TQ is {error:+.2f} TQ "
                                    f"off the fiber")
        bench.check(entry["rtt"] == model, f"onu {onu.index}: RTT {entry['rtt']} TQ, the "
                                           f"model of the receive path gives {model}")
        cover(f"dual_rtt_{RATE_NAME[onu.rate].lower()}", abs(error) < 1)
    return worst


def timeline_spans(bench, rtts):
    """Windows at the receiver in TQ of OLT time, with their rates, in placement order."""
    spans = []
    for gate in bench.gates:
        if gate.grant is None:
            continue
        if gate.discovery:
            start = gate.grant.start
            length = gate.grant.length + bench.cfg.max_rtt
        elif gate.llid in rtts:
            start = tq_add(gate.grant.start, rtts[gate.llid])
            length = gate.grant.length
        else:
            continue
        spans.append((start, tq_add(start, length), gate.rate))
    # Sort against a start taken beforehand, because the list reads empty while it sorts
    if spans:
        first = spans[0][0]
        spans.sort(key=lambda span: tq_diff(span[0], first))
    return spans


def check_egress(bench, onus, settle):
    """Every frame on the egress is one that an ONU sent, whole, on its LLID, in order."""
    sent = {}
    for onu in onus:
        for frame in onu.sent:
            if frame.kind == "data":
                sent[frame.tag] = (onu, frame)
    delivered = {RATE_10G: 0, RATE_1G: 0}
    order = {}
    for cycle, llid, error, data in bench.egress:
        if error or not data:
            continue
        item = sent.get(data[14:19])
        if not bench.check(item is not None, f"egress frame of {len(data)} bytes on LLID "
                                             f"{llid:#x} at clock {cycle} was never sent"):
            continue
        onu, frame = item
        bench.check(llid == frame.llid, f"frame of onu {onu.index} left on LLID {llid:#x}, "
                                        f"sent on {frame.llid:#x}")
        bench.check(data == frame.data, f"frame of onu {onu.index} at clock {cycle} differs "
                                        f"from the one sent")
        bench.check(order.get(onu.index, -1) < onu.sent.index(frame),
                    f"frame of onu {onu.index} at clock {cycle} left out of order")
        order[onu.index] = onu.sent.index(frame)
        delivered[onu.rate] += 1
    tags = {data[14:19] for _, _, error, data in bench.egress if not error}
    missing = [frame for _, frame in sent.values() if frame.arrival < settle and not frame.lost
               and frame.tag not in tags]
    bench.check(not missing, f"{len(missing)} frames never left the egress, first from onu "
                             f"{missing[0].onu} at clock {float(missing[0].arrival):.1f}"
                if missing else "")
    return delivered


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_register_and_traffic(dut):
    """Both rates register, RTTs hold, bad REGISTER_REQs are dropped, traffic of both rates."""
    tens = [2.0 + 0.01 * i for i in range(8)]
    ones = [2.0, 2.0, 0.0, 0.5, 1.0, 2.5, 3.0, 2.0]

    # Keep the discovery windows just long enough for the spaced REGISTER_REQs, because the two
    # windows of each period otherwise leave little of the timeline for polling
    bench = await dual_bench(dut, tens, ones, dual_config(disc_len=768, disc_len_1g=768))
    good = list(bench.onus)

    # Spread the 1 Gb/s fiber lengths by whole clocks inside one 8 ns byte time
    for onu, extra in zip(good[8:], (0, 1, 2, 0, 3, 0, 1, 4)):
        onu.up_clocks += extra
    good[15].disc_info = 0x0013

    # REGISTER_REQs that the rate check drops, and one burst at the wrong rate
    release = bench.add_onu(km=2.0, disc_info=mpcp.DISC_INFO_10G)
    other = bench.add_onu(km=2.0, rate=RATE_1G, disc_info=0x0023)
    wrong = bench.add_onu(km=2.0, rate=RATE_1G)
    for onu in (release, other, wrong):
        onu.register_wait = 5000
    wrong.answer_rate = RATE_10G
    space_offsets([onu for onu in bench.onus if onu.answer_rate == RATE_10G], slot=60)
    space_offsets([onu for onu in bench.onus if onu.answer_rate == RATE_1G], slot=150)
    wrong.forced_offset = 60 * 10 + 40

    # Two 1 Gb/s REGISTER_REQs collide in one window, then take their own slots two windows on
    pair = good[8], good[9]
    spare = pair[1].forced_offset
    pair[1].forced_offset = pair[0].forced_offset
    for onu in pair:
        onu.max_backoff = 1

    await bench.bring_up()
    await bench.enable()
    await bench.wait_for(lambda: all(onu.register_reqs >= 1 for onu in pair), 300000,
                         "the colliding 1 Gb/s REGISTER_REQs")
    pair[1].forced_offset = spare

    # Stop discovery once every ONU has its REGISTER, so that polling gets the whole timeline
    start = bench.cycle
    await bench.wait_for(lambda: all(onu.state in ("acking", "registered") for onu in good),
                         600000, f"a REGISTER for each of the {len(good)} ONUs", step=500)
    await bench.enable(poll=True, discovery=False)
    await bench.wait_for(lambda: all(bench.settled(onu) for onu in good),
                         600000 - (bench.cycle - start), f"registration of {len(good)} ONUs",
                         step=500)
    bench.log.info(f"clock {bench.cycle}: {len(good)} ONUs registered")
    ones_llids = [onu.llid for onu in good if onu.rate == RATE_1G]
    await bench.set_allowance(ones_llids, *ONE_G_ALLOWANCE)

    # Collision, rate drops and the wrong-rate REGISTER_REQ
    collided = [item for item in bench.receiver.one.collision_pairs
                if {item[0].source, item[1].source} == set(pair)]
    bench.check(collided, "the two 1 Gb/s REGISTER_REQs did not overlap")
    bench.check(all(onu.register_reqs >= 2 for onu in pair),
                f"REGISTER_REQs of the colliding pair: {[onu.register_reqs for onu in pair]}")
    cover("dual_register_collision_1g", bool(collided))
    for onu in (release, other, wrong):
        onu.discovery_enabled = False
    requests = [frame for onu in (release, other) for frame in onu.sent]
    await bench.wait_for(lambda: all(frame.arrival + 3000 < bench.cycle for frame in requests),
                         100000, "the last REGISTER_REQs of the rate-check cases")
    drops = await bench.counter("MPCP_RATE_DROP")
    expected = len(requests)
    bench.log.info(f"CNT_MPCP_RATE_DROP {drops}: {release.register_reqs} REGISTER_REQs with "
                   f"0x0020 and {other.register_reqs} with 0x0023 on the 1 Gb/s path, "
                   f"{wrong.register_reqs} sent at 1 Gb/s into 10 Gb/s windows")
    bench.check(release.register_reqs >= 1 and other.register_reqs >= 1 and
                wrong.register_reqs >= 1, "a rate-check case sent no REGISTER_REQ")
    bench.check(drops == expected, f"CNT_MPCP_RATE_DROP {drops}, expected {expected}")
    for onu in (release, other, wrong):
        bench.check(onu.state != "registered" and not onu.registers,
                    f"onu {onu.index} got a REGISTER")
    cover("dual_rate_drop", drops == expected and drops > 0)
    await bench.enable(poll=True, discovery=False)

    # Discovery GATEs of both rates, each with its own window bit
    rates = {rate for _, rate in bench.disc_gates}
    bench.check(rates == {RATE_10G, RATE_1G}, f"discovery GATEs of rates {rates}")

    # Traffic of both rates
    await bench.run_clocks(140000, "traffic of both rates")
    settle = bench.cycle - 10000

    # Links, RTT, timeline and strobes
    worst = await check_links(bench, good)
    bench.log.info(f"largest 1 Gb/s RTT error {worst:.2f} TQ")
    rtts = {onu.llid: (await bench.link_entry(onu.llid))["rtt"] for onu in good}
    spans = timeline_spans(bench, rtts)
    faults = fiber_faults(spans)
    bench.check(not faults, f"{len(faults)} windows break a placement invariant, first "
                            f"{faults[0] if faults else ''}")
    switches = {"10G to 1G": [], "1G to 10G": []}
    for (_, end, rate), (start, _, next_rate) in zip(spans, spans[1:]):
        if rate != next_rate:
            name = f"{RATE_NAME[rate]} to {RATE_NAME[next_rate]}"
            switches[name].append(tq_diff(start, end))
    for name, gaps in switches.items():
        tight = sum(1 for gap in gaps if gap == rate_gap(*(
            (RATE_10G, RATE_1G) if name.startswith("10G") else (RATE_1G, RATE_10G))))
        bench.log.info(f"{len(gaps)} switches {name}, {tight} at the smallest gap, smallest "
                       f"{min(gaps) if gaps else None} TQ")
        bench.check(gaps and tight, f"no switch {name} between back-to-back windows")
        cover(f"dual_switch_{name.replace(' ', '_').lower()}", bool(tight))
    check_strobe_rates(bench, rtts)
    bench.check_steady()

    # Frames of both rates on the egress, and no cut or monitor event
    delivered = check_egress(bench, good, settle)
    bench.log.info(f"egress frames by rate {delivered}")
    # Leave out the ONU that answers 10 Gb/s windows at 1 Gb/s, because it takes the shorter
    # 10 Gb/s sync time and its bursts reach no PCS
    lost = one_lost(bench, [wrong])
    bench.log.info(f"1 Gb/s frame bytes in the lock time: {lost}, and "
                   f"{one_lost(bench) - lost} of the ONU answering 10 Gb/s windows")
    bench.check(lost == 0, f"{lost} 1 Gb/s frame bytes in the lock time")
    bench.check(delivered[RATE_1G] >= 20 and delivered[RATE_10G] >= 20,
                f"too few frames delivered: {delivered}")
    await bench.check_counters_zero(["RS_RX_CUT", "RS_FALSE_CARRIER"], [])
    await bench.check_counters_zero(["USMON_EARLY", "USMON_LATE", "USMON_MISSING",
                                     "DSS_GATE_LATE", "MAC_RX_FCS_ERR"],
                                    [onu.llid for onu in good])
    bench.finish()


def one_lost(bench, excluded=()):
    one = bench.receiver.one
    return one.lost_frame_bytes - sum(one.lost_by_source.get(onu, 0) for onu in excluded)


def check_strobe_rates(bench, rtts):
    """burst_rate at each strobe is the rate of the window that the strobe announces."""
    by_cycle = dict(bench.burst_rates)
    checked = 0
    for gate in bench.gates:
        if gate.discovery or gate.llid not in rtts or gate.window_cycle is None:
            continue
        strobe = gate.window_cycle - bench.cfg.burst_lead_at(gate.rate)
        if strobe > bench.cycle - 100:
            continue
        rate = by_cycle.get(strobe)
        if rate is None:
            continue
        checked += 1
        bench.check(rate == gate.rate, f"burst_rate {rate} at the strobe of the window of "
                                       f"{gate.llid:#x} at clock {gate.window_cycle}")
    bench.log.info(f"burst_rate checked at {checked} strobes")
    bench.check(checked > 20, f"only {checked} strobes matched a window")


async def fault_bench(dut, cfg=None, settle=15000):
    """Two 10 Gb/s and three 1 Gb/s links at 2 km, registered, with traffic."""
    bench = await dual_bench(dut, [2.0, 2.01], [2.0, 2.02, 2.05],
                             cfg or dual_config(laser_on=8, laser_off=8, gmii_phase=LATE_PHASE))
    for onu in bench.onus:
        onu.thresholds = [1000, 500]
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_10G], slot=60)
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_1G], slot=150)
    await register(bench, bench.onus)
    await bench.enable(poll=True, discovery=False)
    if settle:
        await bench.run_clocks(settle, "polling")
    return bench


async def next_burst(bench, onu, test, limit=200000, what="a suitable burst"):
    """Wait for the next burst of the ONU for which test(burst) holds."""
    seen = onu.last_burst
    found = []

    def ready():
        nonlocal seen
        if onu.last_burst is not seen:
            seen = onu.last_burst
            if test(seen):
                found.append(seen)
        return bool(found)

    await bench.wait_for(ready, limit, what, step=20)
    return found[0]


async def quiet_edges(bench, count, tries=200):
    """First of count GMII edges that no burst lights, close enough that no new burst can."""
    one = bench.receiver.one
    for _ in range(tries):
        start = bench.gmii_edge + 20
        while start < bench.gmii_edge + 300 - count:
            busy = [index for index in range(start, start + count) if index in one.owners]
            if not busy:
                return start
            start = busy[-1] + 1
        await bench.clocks(500)
    raise AssertionError(f"no {count} quiet GMII edges found in {tries} tries")


def window_close(bench, onu, burst):
    """Clock at which the monitor closes the 1 Gb/s window of a burst."""
    cfg = bench.cfg
    seen = burst.tag
    margin = max(cfg.close_margin, cfg.tol)
    return int(seen.light_on + onu.up_clocks + TQ_CLOCKS * (seen.length + margin)
               + RX_DELAYS[RATE_1G])


async def window_closed(bench, onu, burst, what):
    """Wait until a burst has passed gep_rs and the monitor has closed its 1 Gb/s window."""
    end = max(int(burst.end) + RX_DELAYS[RATE_1G], window_close(bench, onu, burst)) + 100
    bench.log.info(f"{what}: light at the receiver from clock {int(burst.arrival)} to "
                   f"{int(burst.end)}, waiting for clock {end}")
    await bench.wait_for(lambda: bench.cycle > end, 100000, what)


def data_starts(burst):
    return [offset for offset, kind, _ in burst.starts if kind == "data"]


async def counters(bench, names, llids):
    return {name: await bench.counter_sum(name, llids) for name in names}


async def deltas(bench, before, llids):
    after = await counters(bench, before, llids)
    return {name: after[name] - before[name] for name in before}


async def step_counts(bench, before, llids):
    """Counts now and their change since before, so that the next step starts from them."""
    after = await counters(bench, before, llids)
    return after, {name: after[name] - before[name] for name in before}


def check_after(bench, cycle, what):
    """The event that the next step counts must come after this step's counts were read."""
    bench.check(cycle > bench.cycle + 20, f"{what} at clock {cycle}, before the counter reads "
                                          f"of the previous step ended at clock {bench.cycle}")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_receive_faults(dut):
    """False carrier, RX_ER in a frame, a wrong-rate burst, early and late bursts, an overrun."""
    bench = await fault_bench(dut, settle=0)
    victim = bench.onus[2]
    llid = victim.llid
    one = bench.receiver.one
    names = ["RS_FALSE_CARRIER", "RS_RX_CUT", "MAC_RX_FCS_ERR", "MAC_RX_RUNT", "RS_SLD_DISCARD",
             "USMON_EARLY", "USMON_LATE", "USMON_MISSING"]

    # False carrier: three runs between bursts, one byte, three bytes and with RXD 0x0E
    before = await counters(bench, names, [llid])
    start = await quiet_edges(bench, 180)
    for offset, length in ((0, 1), (40, 3), (90, 2)):
        for index in range(start + offset, start + offset + length):
            one.force(index, FALSE_CARRIER if offset == 90 else index & 0xFF, 0, 1)

    # RX_ER with RX_DV rising, which has no Start and is noise
    for index in range(start + 150, start + 170):
        one.force(index, 0x55, 1, 1 if index == start + 150 else 0)
    await bench.clocks(1000)
    before, change = await step_counts(bench, before, [llid])
    bench.log.info(f"after three false-carrier runs and a frame started with RX_ER: {change}")
    bench.check(change["RS_FALSE_CARRIER"] == 3, f"CNT_RS_FALSE_CARRIER counted "
                                                 f"{change['RS_FALSE_CARRIER']}, expected 3")
    bench.check(change["RS_SLD_DISCARD"] == 0, f"a frame that starts with RX_ER was counted "
                                               f"as a discard")
    cover("dual_false_carrier", change["RS_FALSE_CARRIER"] == 3)

    # RX_ER inside the first data frame of a burst, after the preamble
    error_byte = 100
    victim.error_byte = error_byte
    burst = await next_burst(bench, victim, lambda b: data_starts(b), what="a 1 Gb/s data burst")
    victim.error_byte = None
    marked = next(frame for frame in victim.sent if frame.kind == "data"
                  and frame.grant_start == burst.tag.start)

    # Send the next burst at the wrong rate, which reaches nothing until its window closes
    victim.wrong_rate_bursts = 1
    wrong = cocotb.start_soon(next_burst(bench, victim, lambda b: True,
                                         what="the wrong-rate burst"))

    # The frame ends at the Error with the bytes before it, and the first matching row of
    # the MAC's receive checks counts it
    hit = error_byte < 8 + marked.size
    length = error_byte - 8 if hit else marked.size
    expect = {"MAC_RX_FCS_ERR": int(hit and length >= 64), "MAC_RX_RUNT": int(hit and length < 64)}
    marked.lost = hit
    await window_closed(bench, victim, burst, "the burst with RX_ER")
    before, change = await step_counts(bench, before, [llid])
    bench.log.info(f"after RX_ER in byte {error_byte} of a frame of {marked.size} bytes: {change}")
    for name, count in expect.items():
        bench.check(change[name] == count, f"CNT_{name} counted {change[name]}, expected {count}")
    delivered = any(data[14:19] == marked.tag for _, _, _, data in bench.egress)
    bench.check(delivered != hit, f"the frame {'with' if hit else 'without'} RX_ER "
                                  f"{'left' if delivered else 'did not leave'} the egress")
    cover("dual_rx_er_in_frame", hit and change["MAC_RX_FCS_ERR"] == 1)

    # A burst at the wrong rate: its window closes missing
    burst = await wrong
    check_after(bench, window_close(bench, victim, burst), "the wrong-rate window closes")
    shift = TQ_CLOCKS * (bench.cfg.tol + 12)
    victim.burst_shift.extend([-shift, 0, 0, shift])
    bench.collisions_expected = True
    early = cocotb.start_soon(next_burst(bench, victim, lambda b: True, what="the early burst"))
    await window_closed(bench, victim, burst, "the wrong-rate burst")
    before, change = await step_counts(bench, before, [llid])
    bench.log.info(f"after a 10 Gb/s burst in a 1 Gb/s window: {change}")
    bench.check(change["USMON_MISSING"] == 1, f"CNT_USMON_MISSING counted "
                                              f"{change['USMON_MISSING']}, expected 1")
    bench.check(change["USMON_EARLY"] == 0 and change["USMON_LATE"] == 0,
                f"the wrong-rate burst was judged: {change}")
    cover("dual_wrong_rate_missing", change["USMON_MISSING"] == 1)

    # Early and late 1 Gb/s bursts, moved by TOL_TQ + 12 TQ
    burst = await early
    check_after(bench, int(burst.arrival) + RX_DELAYS[RATE_1G], "the early burst reaches gep_rs")
    await bench.wait_for(lambda: not victim.burst_shift, 200000, "the shifted bursts")
    await window_closed(bench, victim, victim.last_burst, "the late burst")
    before, change = await step_counts(bench, before, [llid])
    bench.log.info(f"after an early and a late 1 Gb/s burst: {change}")
    bench.check(change["USMON_EARLY"] == 1, f"CNT_USMON_EARLY {change['USMON_EARLY']}")
    bench.check(change["USMON_LATE"] == 1, f"CNT_USMON_LATE {change['USMON_LATE']}")

    # 1 Gb/s bursts that run past their window, cut where a 10 Gb/s window follows
    before = await counters(bench, ["RS_RX_CUT"], [])
    expected, unsure, cut_tags, last_switch = await overrun(bench)
    await bench.wait_for(lambda: bench.cycle > last_switch + 100, 100000, "the last switch")
    change = await deltas(bench, before, [])
    bench.log.info(f"after 1 Gb/s bursts 131 TQ late: {change}, {expected} cuts expected, "
                   f"{unsure} too close to call")
    bench.check(expected >= 1, "no late burst ran into a 10 Gb/s window")
    bench.check(expected <= change["RS_RX_CUT"] <= expected + unsure,
                f"CNT_RS_RX_CUT {change['RS_RX_CUT']}, expected {expected} to "
                f"{expected + unsure}")
    tags = {data[14:19] for _, _, _, data in bench.egress}
    bench.check(not any(tag in tags for tag in cut_tags if tag), "a cut frame left the egress")
    cover("dual_overrun_cut", expected >= 1 and change["RS_RX_CUT"] >= expected)
    bench.finish()


def pin_clock(one, edge):
    """Clock at which the word taking this GMII byte stands for the pins, nominally."""
    return edge_clock(edge, one.phase) + 11


def before_10g(bench):
    """The 1 Gb/s ONU whose last window was followed by a 10 Gb/s one, if any."""
    normal = [gate for gate in bench.gates if not gate.discovery]
    for first, second in reversed(list(zip(normal, normal[1:]))):
        onu = bench.onu_by_llid(first.llid)
        if first.rate == RATE_1G and second.rate == RATE_10G and onu is not None:
            return onu
    return None


async def overrun(bench, attempts=6, late=131):
    """Send bursts late so that their tails run past the window; return the expected cuts.

    Each attempt moves the next burst of the 1 Gb/s ONU that a 10 Gb/s window
    followed last. A tail frame is cut when it is in progress at gep_rs at the
    receive select of the next window and that window is of 10 Gb/s. Cases
    within 15 clocks of the select are left out of the count.
    """
    one = bench.receiver.one
    expected = unsure = 0
    cut_tags = []
    last_switch = 0
    for attempt in range(attempts):
        victim = before_10g(bench) or bench.onus[-1]
        victim.burst_shift.append(TQ_CLOCKS * late)
        burst = await next_burst(bench, victim, lambda b: isinstance(b, GmiiBurst),
                                 what="a late 1 Gb/s burst")
        mine = next(index for index, gate in enumerate(bench.gates)
                    if gate.llid == victim.llid and gate.grant.start == burst.tag.start)
        await bench.wait_for(lambda: len(bench.gates) > mine + 1, 100000, "the next window")
        after = bench.gates[mine + 1]
        if after.discovery or after.window_cycle is None:
            continue
        switch = after.window_cycle + RX_DELAYS[after.rate] if after.rate == RATE_10G else None
        if switch is not None:
            last_switch = max(last_switch, switch)
        first = one.light_edge(burst.arrival)
        for offset, kind, tag in burst.starts:
            length = next(index for index in range(offset, len(burst.lanes))
                          if burst.lanes[index] is None) - offset
            begin = pin_clock(one, first + offset)
            end = pin_clock(one, first + offset + length + 4)
            if switch is None or end < switch - 15 or begin > switch + 15:
                continue
            if begin < switch - 15 and end > switch + 15:
                expected += 1
                cut_tags.append(tag)
                for frame in victim.sent:
                    if frame.tag == tag and frame.kind == "data":
                        frame.lost = True
            else:
                unsure += 1
        bench.log.info(f"late burst {attempt} of {victim.llid:#x}: next window {after.llid:#x} of "
                       f"{RATE_NAME[after.rate]}, {expected} cuts expected so far")
    return expected, unsure, cut_tags, last_switch


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_resets_and_link_faults(dut):
    """GMII reset alone mid-frame, REPORT after deregistration, drift, core reset at 1 Gb/s."""
    bench = await fault_bench(dut)
    victim = bench.onus[3]
    one = bench.receiver.one
    dut_handle = bench.dut

    # Reset the GMII side in the first frame and release it for the second to start at the
    # first edge that is taken whole
    before = await counters(bench, ["RS_RX_CUT", "MAC_RX_FCS_ERR", "RS_SLD_DISCARD"], [])
    burst = await next_burst(bench, victim, lambda b: len(data_starts(b)) >= 2,
                             what="a 1 Gb/s burst with two data frames")
    first_edge = one.light_edge(burst.arrival)
    frame_one, frame_two = (first_edge + offset for offset in data_starts(burst)[:2])
    frames = [frame for frame in victim.sent if frame.kind == "data"
              and frame.grant_start == burst.tag.start]
    cut, whole = frames[0], frames[1]
    cut.lost = True
    path = []

    def assert_reset(edge):
        dut_handle.gmii_rx_rst_n.value = 0

    def release_reset(edge):
        dut_handle.gmii_rx_rst_n.value = 1

    # Assert inside the first frame, at least 72 bytes long, and release before edge
    # frame_two - 2, so the GMII side is out of reset at frame_two - 1
    bench.at_gmii_edge(frame_one + 60, assert_reset)
    bench.at_gmii_edge(frame_two - 2, release_reset)
    bench.log.info(f"GMII reset from edge {frame_one + 60} to {frame_two - 2}, frames at edges "
                   f"{frame_one} and {frame_two}")
    await bench.wait_for(lambda: bench.gmii_edge > frame_one + 62, 20000, "the GMII reset",
                         step=1)
    path.append(await bench.unit_read(U_RS, RS_RX_PATH))
    await bench.wait_for(lambda: bench.gmii_edge > frame_two + 50, 20000, "the GMII release")
    path.append(await bench.unit_read(U_RS, RS_RX_PATH))
    await bench.clocks(10000)
    change = await deltas(bench, before, [])
    bench.log.info(f"RS_RX_PATH {path[0]:#x} in the reset and {path[1]:#x} after it, {change}")
    bench.check(path[0] & 2 and path[0] & 1, f"RS_RX_PATH {path[0]:#x} during the GMII reset")
    bench.check(path[1] & 2 == 0, f"RS_RX_PATH {path[1]:#x} after the GMII reset")
    bench.check(change["RS_RX_CUT"] == 1, f"CNT_RS_RX_CUT {change['RS_RX_CUT']}, expected 1")
    tags = {data[14:19]: data for _, _, error, data in bench.egress if not error}
    bench.check(cut.tag not in tags, "the frame cut by the GMII reset left the egress")
    bench.check(tags.get(whole.tag) == whole.data, "the frame that starts at the first edge "
                                                   "after the GMII reset did not leave whole")
    cover("dual_gmii_reset_mid_frame", change["RS_RX_CUT"] == 1)
    cover("dual_gmii_first_edge_frame", tags.get(whole.tag) == whole.data)
    check_egress(bench, bench.onus, bench.cycle - 5000)

    # A train of REPORTs in a 1 Gb/s window straddles a software deregistration
    await report_after_dereg(bench, bench.onus[4])

    # A 1 Gb/s link drifts past DRIFT_GUARD and is deregistered
    drifter = bench.onus[2]
    llid = drifter.llid
    drift = await bench.counter("MPCP_DRIFT", llid)
    drifter.shift_clock(TQ_CLOCKS * (bench.cfg.drift_guard + 4))
    bench.collisions_expected = True
    await bench.wait_for(lambda: drifter.deregistrations, 100000, "the deregistering REGISTER")
    # Read the row of the LLID that the ONU held, as the emulator forgets it on deregistration
    drift = await bench.counter("MPCP_DRIFT", llid) - drift
    bench.check(drift >= 1, "CNT_MPCP_DRIFT did not count the 1 Gb/s drift")
    cover("dual_drift_1g", drift >= 1)

    # Core reset with a 1 Gb/s frame in the FIFO
    await core_reset_in_frame(bench, bench.onus[3])
    bench.finish()


async def report_after_dereg(bench, victim):
    llid = victim.llid
    victim.report_train = True
    victim.ignore_deregister = True
    names = ["MPCP_RX", "MPCP_STALE", "RS_LLID_DISCARD"]
    burst = await next_burst(bench, victim, lambda b: len(b.starts) >= 6,
                             what="a 1 Gb/s window of REPORTs")
    reports = [frame for frame in victim.sent if frame.kind == "report"
               and frame.grant_start == burst.tag.start]

    # Read the counters once the earlier bursts have passed gep_rs and before the train gets
    # there, because a burst laid out before the train can still be in flight
    delay = RX_DELAYS[RATE_1G]
    earlier = [frame for frame in victim.sent if frame.grant_start != burst.tag.start]
    await bench.wait_for(lambda: all(frame.arrival + delay + 100 < bench.cycle
                                     for frame in earlier), 20000, "the bursts ahead of the train")
    before = {name: await bench.counter(name, llid) for name in names}
    bench.check(bench.cycle < reports[0].arrival + delay,
                f"counters read at clock {bench.cycle}, after the first REPORT of the train")

    # Aim the write 80 clocks after the middle REPORT's start reaches gep_rs
    middle = reports[len(reports) // 2]
    aim = int(middle.arrival) + RX_DELAYS[RATE_1G] + 80
    victim.silent = True
    await bench.wait_for(lambda: bench.cycle >= aim - 60, 100000, "the REPORT train", step=1)
    await bench.mpcp_write(MPCP_DEREG, llid)
    bench.log.info(f"deregistered LLID {llid:#x} at clock {bench.cycle}, REPORTs at gep_rs "
                   f"from {int(reports[0].arrival) + 653} to {int(reports[-1].arrival) + 653}")
    await bench.clocks(20000)
    change = {name: await bench.counter(name, llid) - before[name] for name in names}
    bench.log.info(f"{len(reports)} REPORTs: {change}")
    bench.check(1 <= change["MPCP_STALE"] <= change["MPCP_RX"],
                f"{change['MPCP_STALE']} stale of {change['MPCP_RX']} received")
    bench.check(change["MPCP_RX"] + change["RS_LLID_DISCARD"] == len(reports),
                f"{change['MPCP_RX']} received and {change['RS_LLID_DISCARD']} filtered of "
                f"{len(reports)} REPORTs")
    late = [gate for gate in bench.gates if gate.llid == llid and gate.cycle > bench.cycle - 15000]
    bench.check(not late, f"{len(late)} GATEs to LLID {llid:#x} after its deregistration")
    cover("dual_report_after_dereg_1g", change["MPCP_STALE"] >= 1)


async def core_reset_in_frame(bench, victim):
    dut = bench.dut
    one = bench.receiver.one
    burst = await next_burst(bench, victim, lambda b: data_starts(b),
                             what="a 1 Gb/s data burst before the core reset")
    edge = one.light_edge(burst.arrival) + data_starts(burst)[0] + 40
    hit = []
    bench.at_gmii_edge(edge, lambda index: hit.append(bench.cycle))
    await bench.wait_for(lambda: hit, 20000, "the 1 Gb/s frame before the core reset", step=1)
    before = len(bench.egress)
    dut.rst_n.value = 0
    bench.egress_state = None

    # Stop checking MPCPDUs, which leave with reset values after the core reset
    bench.configured = False
    bench.time_ref = None
    bench.log.info(f"core reset at clock {bench.cycle}, GMII byte {edge} of a frame in flight")
    await bench.clocks(20)
    dut.rst_n.value = 1
    await bench.wait_ready()

    # Pulse the GMII reset, then start false carrier at the first edge taken after it
    release = bench.gmii_edge + 40
    bench.at_gmii_edge(release - 10, lambda index: setattr(dut.gmii_rx_rst_n, "value", 0))
    bench.at_gmii_edge(release, lambda index: setattr(dut.gmii_rx_rst_n, "value", 1))
    one.force(release + 2, FALSE_CARRIER, 0, 1)
    one.force(release + 3, FALSE_CARRIER, 0, 1)
    await bench.clocks(2000)
    path = await bench.unit_read(U_RS, RS_RX_PATH)
    carrier = await bench.counter("RS_FALSE_CARRIER")
    cut = await bench.counter("RS_RX_CUT")
    after = bench.egress[before:]
    bench.log.info(f"after the core reset: RS_RX_PATH {path:#x}, CNT_RS_FALSE_CARRIER {carrier}, "
                   f"CNT_RS_RX_CUT {cut}, {len(after)} egress transfers")
    bench.check(path == 0, f"RS_RX_PATH {path:#x} after the core reset")
    bench.check(cut == 0, f"CNT_RS_RX_CUT {cut} after the core reset, the lost frame counts none")
    bench.check(carrier == 1, f"CNT_RS_FALSE_CARRIER {carrier}, the run at the first edge after "
                              f"the GMII side left reset must count once")
    bench.check(after and after[0][2] and not after[0][3], "the first egress transfer after the "
                                                           "core reset is not a null beat")
    bench.check(len(after) <= 1, f"{len(after) - 1} frames left the egress after the core reset")
    cover("dual_core_reset_1g_in_fifo", cut == 0 and carrier == 1)


async def load_time(bench, tq):
    await bench.mpcp_write(MPCP_TIME_SET, tq)
    await bench.mpcp_write(MPCP_TIME_LOAD, 0)
    bench.time_ref = None
    await bench.wait_for(lambda: bench.time_ref is not None, 100000, "an MPCPDU after the load")
    bench.gates = [gate for gate in bench.gates if gate.cycle >= bench.time_ref[0]]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_time_wrap_both_rates(dut):
    """Links of both rates are granted across the 2^32 TQ wrap."""
    bench = await dual_bench(dut, [2.0, 2.01], [2.0, 2.03],
                             dual_config(laser_on=8, laser_off=8, disc_len_1g=1024,
                                         gmii_phase=LATE_PHASE))
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_10G], slot=60)
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_1G], slot=150)
    for onu in bench.onus:
        onu.discovery_enabled = False
    await bench.bring_up()
    await bench.unit_write(U_DBA, DBA_DISC_PERIOD, 2000)
    await bench.enable(poll=False, discovery=True)
    await bench.wait_for(lambda: bench.time_ref is not None, 100000, "the first MPCPDU")

    # Step towards the wrap so that no stored time looks more than 2^31 old
    for _ in range(3):
        now = bench.olt_clocks(bench.cycle) // TQ_CLOCKS
        await load_time(bench, (now + (1 << 30)) % TIME_MOD)
    await load_time(bench, TIME_MOD - 30000)
    wrap = bench.time_ref[0] + CLOCK_MOD - bench.time_ref[1]
    bench.log.info(f"local time wraps at clock {wrap}")
    await bench.unit_write(U_DBA, DBA_DISC_PERIOD, bench.cfg.disc_period)
    await bench.clocks(max(onu.down_clocks for onu in bench.onus) + 2000)
    for onu in bench.onus:
        onu.discovery_enabled = True
    await bench.register_all(limit=400000)
    await bench.set_allowance([onu.llid for onu in bench.onus if onu.rate == RATE_1G],
                              *ONE_G_ALLOWANCE)
    await bench.enable(poll=True, discovery=False)
    await bench.run_clocks(wrap + WRAP_AFTER - bench.cycle, "polling across the wrap")

    wrapped = {RATE_10G: [False, False], RATE_1G: [False, False]}
    for gate in bench.gates:
        if gate.discovery:
            continue
        wrapped[gate.rate][0] |= gate.grant.start > 0xFF000000
        wrapped[gate.rate][1] |= gate.grant.start < 0x01000000
    bench.log.info(f"grant starts before and after the wrap by rate {wrapped}")
    for rate, sides in wrapped.items():
        bench.check(all(sides), f"no {RATE_NAME[rate]} grant start on both sides of the wrap")
        cover(f"dual_wrap_{RATE_NAME[rate].lower()}", all(sides))
    bench.check_steady()
    await check_links(bench, bench.onus)
    await bench.check_counters_zero(["USMON_EARLY", "USMON_LATE", "USMON_MISSING",
                                     "DSS_GATE_LATE"], LLIDS[:8])
    await bench.check_counters_zero(["RS_RX_CUT"], [])
    check_egress(bench, bench.onus, bench.cycle - 20000)
    bench.finish()
