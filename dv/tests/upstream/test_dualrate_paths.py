# Strobe leads, realigned frames and 1 Gb/s RTT at the OLT top level

from fractions import Fraction

import cocotb
from cocotb.triggers import ValueChange

from env.burst_pcs import fcs
from env.cover import cover
from env.gmii_pcs import GmiiBurst
from env.onu_emulator import ETHERTYPE_TEST
from model.gep_model.rs import crc8
from model.mpcp import TQ_CLOCKS, tq_diff
from model.rates import RATE_1G, RATE_10G, rate_gap
from olt_bench import (CNT, DBA_DISC_PERIOD, DBA_DISC_RATES, MON_MISS_LIMIT, U_DBA, U_HOST,
                       U_USCHED, U_USMON, US_BURST_LEAD, US_BURST_LEAD_1G, US_MAX_RTT, Config,
                       OltBench, space_offsets)

RATE_NAME = {RATE_10G: "10G", RATE_1G: "1G"}
ONE_G_ALLOWANCE = (0x1000, 0x2000, 4096, 4096, 1024)

# A forced strobe fires within these cycles of the previous strobe, or of the clock in
# which its window was placed if that is later (timeline page)
FORCED_AFTER_STROBE = 3
FORCED_AFTER_PLACE = 8


def paths_config(**kw):
    settings = dict(disc_rates=0x3, laser_on=1, laser_off=1, max_rtt=1400, disc_len=256,
                    disc_len_1g=400, disc_period=8000, burst_lead=40, burst_lead_1g=210)
    settings.update(kw)
    return Config(**settings)


async def paths_bench(dut, tens, ones, cfg, saturate=(0, 6000)):
    """Bench with 10 Gb/s ONUs at the distances in tens and 1 Gb/s ONUs at those in ones."""
    bench = OltBench(dut, cfg, dual_rate=True)
    for km in tens:
        onu = bench.add_onu(km=km)
        onu.saturate_bytes = saturate[0]
    for km in ones:
        onu = bench.add_onu(km=km, rate=RATE_1G)
        onu.saturate_bytes = saturate[1]
    for onu in bench.onus:
        onu.register_wait = 5000
        onu.thresholds = [600, 300]
        onu.top_up()
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_10G], slot=60)
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_1G], slot=150)
    return bench


async def register(bench):
    await bench.bring_up()
    await bench.register_all(limit=200000, onus=bench.onus)
    ones = [onu.llid for onu in bench.onus if onu.rate == RATE_1G]
    bench.log.info(f"maximum grant {ONE_G_ALLOWANCE[4]} TQ for the 1 Gb/s LLIDs {ones}")
    await bench.set_allowance(ones, *ONE_G_ALLOWANCE)


async def counter_entry(bench, name, llid=None):
    """Events and bytes of one counter, global row when llid is None."""
    row = bench.llids if llid is None else llid
    entry = await bench.table_access(U_HOST, 0, row * 32 + CNT[name])
    return entry & 0xFFFFFF, (entry >> 24) & ((1 << 40) - 1)


# Burst-start strobe

class StrobeWatch:
    """Records every change of burst_rate, which may change only with a strobe."""

    def __init__(self, bench):
        self.bench = bench
        self.changes = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        signal = self.bench.dut.burst_rate
        while True:
            await ValueChange(signal)
            self.changes.append(self.bench.cycle + 1)

    def check(self, since):
        strobes = {cycle for cycle, _ in self.bench.burst_rates}
        stray = [cycle for cycle in self.changes if cycle > since and cycle not in strobes]
        self.bench.check(not stray, f"burst_rate changed without a strobe at clocks {stray[:5]}")
        return len([cycle for cycle in self.changes if cycle > since])


async def link_rtts(bench):
    return {onu.llid: (await bench.link_entry(onu.llid))["rtt"] for onu in bench.onus
            if onu.llid is not None}


def windows(bench, rtts, until):
    """Windows in placement order: A and end in clocks, rate, latest placement clock, label."""
    cfg = bench.cfg
    out = []
    for gate in bench.gates:
        if gate.grant is None:
            continue
        if gate.discovery:
            rtt = 0
        elif gate.llid in rtts:
            rtt = rtts[gate.llid]
        else:
            continue
        start = gate.cycle + TQ_CLOCKS * tq_diff((gate.grant.start + rtt) % (1 << 32), gate.ts)
        if start >= until:
            continue
        length = gate.grant.length
        if gate.discovery:
            length += getattr(gate, "max_rtt", cfg.max_rtt)

        # A is at least LEAD_TQ + RTT + 1 TQ ahead of the local time sampled three clocks
        # before the placement, which comes before the GATE
        placed = min(start - TQ_CLOCKS * (cfg.lead + rtt) + 2, gate.cycle)
        label = "discovery" if gate.discovery else f"LLID {gate.llid:#x}"
        out.append((start, start + TQ_CLOCKS * length, gate.rate, placed, label))
    return out


def check_strobes(bench, wins, since):
    """Match every window to its strobe in order and check the strobe's clock and rate.

    A strobe fires its rate's lead before A and never earlier. A forced strobe,
    whose time falls at or before the previous strobe or too soon after its
    placement, fires no later than FORCED_AFTER_STROBE cycles after the previous
    strobe, or FORCED_AFTER_PLACE cycles after the latest clock at which its
    window can have been placed if that is later.
    """
    strobes = bench.burst_rates
    kinds = {"exact": 0, "forced": 0, "chained": 0, "at once": 0}
    faults = []
    if len(strobes) < len(wins):
        faults.append(f"{len(wins)} windows and only {len(strobes)} strobes")
    previous = None
    for index, (start, _, rate, placed, label) in enumerate(wins):
        if index >= len(strobes):
            break
        seen, seen_rate = strobes[index]
        nominal = start - bench.cfg.burst_lead_at(rate)
        low = nominal if previous is None else max(nominal, previous[0] + 1)
        high = max(nominal, placed + FORCED_AFTER_PLACE)
        if previous is not None:
            high = max(high, previous[0] + FORCED_AFTER_STROBE)
        if previous is not None and nominal <= previous[0]:
            kind = "chained" if previous[1] in ("forced", "chained") else "forced"
        elif nominal < placed + FORCED_AFTER_PLACE:
            kind = "at once"
        else:
            kind = "exact"
        previous = (seen, kind)
        if start < since:
            continue
        if not low <= seen <= high or seen_rate != rate:
            faults.append(f"window {index} of {label} at {RATE_NAME[rate]} with A at clock "
                          f"{start}: strobe at {seen} with rate {seen_rate}, expected "
                          f"{low} to {high} with rate {rate} ({kind}, nominal {nominal})")
        kinds[kind] += 1
    for fault in faults[:5]:
        bench.fail(fault)
    bench.log.info(f"{sum(kinds.values())} windows matched to strobes: {kinds}, "
                   f"{len(faults)} faults")
    return kinds


def adjacent_switches(wins, since):
    """Rate changes between consecutive windows, and those at the smallest gap."""
    pairs = {"10G to 1G": 0, "1G to 10G": 0}
    tight = dict(pairs)
    for (_, end, rate, _, _), (second, _, next_rate, _, _) in zip(wins, wins[1:]):
        if rate != next_rate and second >= since:
            name = f"{RATE_NAME[rate]} to {RATE_NAME[next_rate]}"
            pairs[name] += 1
            if second - end == TQ_CLOCKS * rate_gap(rate, next_rate):
                tight[name] += 1
    return pairs, tight


async def drain(bench, rtts):
    """Stop the allocator and wait until every placed window has passed the receiver."""
    await bench.enable(poll=False, discovery=False)
    await bench.clocks(200)
    ends = [end for _, end, _, _, _ in windows(bench, rtts, 1 << 62)]
    last = max(ends) if ends else bench.cycle
    await bench.wait_for(lambda: bench.cycle > last + 2000, 100000, "the last windows to pass")


async def empty_reports(bench):
    """Empty every queue and poll until each link has had a GATE since."""
    bench.log.info("emptying every queue and polling until each link is granted again")
    for onu in bench.onus:
        onu.saturate_bytes = 0
        onu.queue.clear()
    first = len(bench.gates)
    llids = {onu.llid for onu in bench.onus}
    await bench.wait_for(lambda: llids <= {gate.llid for gate in bench.gates[first:]}, 40000,
                         "a GATE to every link after its queue was emptied")


async def set_leads(bench, ten, one):
    bench.cfg.burst_lead, bench.cfg.burst_lead_1g = ten, one
    bench.receiver.leads = (ten, one)
    await bench.unit_write(U_USCHED, US_BURST_LEAD, ten)
    await bench.unit_write(U_USCHED, US_BURST_LEAD_1G, one)
    bench.log.info(f"strobe leads {ten} clocks at 10 Gb/s and {one} clocks at 1 Gb/s")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_unequal_strobe_leads(dut):
    """Strobes of back-to-back windows of both rates with unequal leads, forced and late ones."""
    # Place the 1 Gb/s ONUs 1.3 km nearer. With short windows a 1 Gb/s link then gets
    # its next window about 910 TQ after its last one and a 10 Gb/s link 1,530 TQ after,
    # so within two rounds the 1 Gb/s windows catch up and queue back to back behind the
    # 10 Gb/s pair, as the chained strobes of the second run need
    bench = await paths_bench(dut, [2.0, 2.01], [0.7, 0.72], paths_config())
    watch = StrobeWatch(bench)
    await register(bench)
    rtts = await link_rtts(bench)

    # Leads 170 clocks apart, within five times the shortest window: every strobe exact
    since = bench.cycle
    await bench.enable(poll=True, discovery=True)
    await bench.run_clocks(45000, "polling with leads of 40 and 210 clocks")
    wins = windows(bench, rtts, bench.cycle - 2000)
    kinds = check_strobes(bench, wins, since)
    pairs, tight = adjacent_switches(wins, since)
    bench.log.info(f"rate changes between consecutive windows {pairs}, back to back {tight}")
    bench.check(all(tight.values()), f"no back-to-back windows of each rate change: {tight}")
    total = sum(kinds.values())
    bench.check(kinds["exact"] == total and total >= 10,
                f"strobes with leads inside the rule: {kinds}")
    discovery = [win for win in wins if win[4] == "discovery" and win[0] >= since]
    bench.check({win[2] for win in discovery} == {RATE_10G, RATE_1G},
                f"discovery windows in the run: {discovery}")
    bench.log.info(f"burst_rate changed {watch.check(since)} times, each with a strobe")
    cover("paths_strobe_exact_both_rates", kinds["exact"] >= 10)

    # Empty the queues while every strobe is exact. The 1 Gb/s bursts behind forced
    # strobes below are lost with their REPORTs, and the allocator keeps granting the
    # last REPORT it received, so that REPORT must be empty for the windows to be short
    await empty_reports(bench)
    await drain(bench, rtts)
    for llid in rtts:
        totals = await bench.table_access(U_DBA, 2, llid) & ((1 << 64) - 1)
        bench.check(totals == 0, f"LLID {llid:#x}: queue-set totals {totals:#x} in the report "
                                 f"table after its queue was emptied")

    # A 1 Gb/s lead 1,060 clocks longer, past short 10 Gb/s windows: forced strobes, and
    # chained ones behind them once the 1 Gb/s windows are short too. The receiver model
    # then switches late, so misses are expected and must not deregister
    await bench.unit_write(U_USMON, MON_MISS_LIMIT, 0)
    await set_leads(bench, 40, 1100)
    bench.collisions_expected = True
    since = bench.cycle
    await bench.enable(poll=True, discovery=False)
    await bench.run_clocks(30000, "polling with leads of 40 and 1,100 clocks")
    wins = windows(bench, rtts, bench.cycle - 2000)
    kinds = check_strobes(bench, wins, since)
    bench.check(kinds["forced"] >= 1, f"no strobe was forced behind the previous one: {kinds}")
    bench.log.info(f"burst_rate changed {watch.check(since)} times, each with a strobe")
    cover("paths_strobe_forced", kinds["forced"] >= 1)
    bench.check(kinds["chained"] >= 1, f"no strobe was forced behind a forced one: {kinds}")
    cover("paths_strobe_chained", kinds["chained"] >= 1)
    await drain(bench, rtts)

    # 1 Gb/s discovery windows on an idle timeline, A only LEAD_TQ ahead: placed with less
    # than the 1 Gb/s lead of 1,100 clocks, so they strobe at once. A short MAX_RTT_TQ lets
    # each window end before the next period, so none waits behind the one before
    for onu in bench.onus:
        onu.discovery_enabled = False
    for gate in bench.gates:
        gate.max_rtt = bench.cfg.max_rtt
    bench.cfg.max_rtt = 200
    await bench.unit_write(U_USCHED, US_MAX_RTT, bench.cfg.max_rtt)
    await bench.unit_write(U_DBA, DBA_DISC_RATES, 0x2)
    await bench.unit_write(U_DBA, DBA_DISC_PERIOD, 1000)
    since = bench.cycle
    await bench.enable(poll=False, discovery=True)
    count = len(bench.disc_gates)
    await bench.wait_for(lambda: len(bench.disc_gates) >= count + 3, 60000,
                         "three 1 Gb/s discovery GATEs")
    await bench.enable(poll=False, discovery=False)
    await bench.clocks(TQ_CLOCKS * (bench.cfg.lead + 100))
    wins = windows(bench, rtts, bench.cycle - 100)
    kinds = check_strobes(bench, wins, since)
    bench.check(kinds["at once"] >= 3 and all(win[2] == RATE_1G for win in wins
                                              if win[0] >= since),
                f"1 Gb/s discovery windows placed inside the lead: {kinds}")
    bench.log.info(f"burst_rate changed {watch.check(since)} times, each with a strobe")
    cover("paths_strobe_at_once", kinds["at once"] >= 3)

    # One strobe for every window of the run and no other
    wins = windows(bench, rtts, 1 << 62)
    bench.check(len(bench.burst_rates) == len(wins),
                f"{len(bench.burst_rates)} strobes for {len(wins)} windows")
    await bench.check_counters_zero(["DSS_GATE_LATE"], list(rtts))
    bench.finish()


# Realigned 1 Gb/s frames

def preamble_variant(name, llid, frame):
    """GMII bytes of one frame with a preamble the receive rules accept, and the frame
    that the egress must then carry."""
    mode_llid = [llid >> 8 & 0x7F, llid & 0xFF]
    if name == "b":
        # One preamble byte lost in the PCS, SLD in byte 2
        pre = [0x55, 0xD5, 0x55, 0x55] + mode_llid
        return bytes(pre + [crc8(bytes(pre[1:6]))]) + frame + fcs(frame), frame
    if name == "g":
        pre = [0x55, 0x01, 0xD5, 0x0D, 0x55] + mode_llid
    elif name == "h":
        # 0xD5 in byte 4 is the SFD to the MAC, so the frame starts at byte 5
        pre = [0x55, 0x55, 0xD5, 0xD5, 0x00] + mode_llid
        whole = bytes([0x00, 0x55, 0x55, 0xD5]) + frame
        return bytes(pre + [crc8(bytes(pre[2:7]))]) + frame + fcs(whole), whole
    else:
        pre = [0x55, 0x55, 0xD5, 0x55, 0x55] + mode_llid
    return bytes(pre + [crc8(bytes(pre[2:7]))]) + frame + fcs(frame), frame


VARIANTS = ("a", "b", "g", "h")
PREAMBLE_BYTES = {"a": 8, "b": 7, "g": 8, "h": 8}


class VariantOnu:
    """Gives planned data frames of one 1 Gb/s emulator their preamble variant."""

    def __init__(self, onu):
        self.onu = onu
        self.plan = {}
        self.expected = []
        self.original = onu.lay_frame
        onu.lay_frame = self.lay_frame

    def queue(self, name, size):
        self.onu.add_frame(size)
        frame, _, tag = self.onu.queue[-1]
        self.plan[tag] = name
        _, egress = preamble_variant(name, self.onu.llid, frame)
        self.expected.append((tag, name, egress))

    def lay_frame(self, lanes, data, error_byte=None):
        name = None
        if data[20:22] == ETHERTYPE_TEST.to_bytes(2, "big"):
            name = self.plan.get(bytes(data[22:27]))
        if name is not None:
            data, _ = preamble_variant(name, self.onu.llid, bytes(data[8:-4]))
        self.original(lanes, data, error_byte)


class RiseRecorder:
    """Records every GMII edge at which RX_DV rises, where the packer starts a word."""

    def __init__(self, bench):
        self.one = bench.receiver.one
        self.original = self.one.byte_at
        self.one.byte_at = self.byte_at
        self.rises = []
        self.valid = 0

    def byte_at(self, index):
        value = self.original(index)
        if value[1] and not self.valid:
            self.rises.append(index)
        self.valid = value[1]
        return value

    def phase(self, edge):
        """Lane of the idle word grid at which a frame starting at this edge falls."""
        if edge not in self.rises:
            return None
        position = self.rises.index(edge)
        if position == 0:
            return None
        return (edge - self.rises[position - 1]) % 4


def frame_starts(bench, onu):
    """GMII start edge of every data frame of the ONU's 1 Gb/s bursts, by tag."""
    one = bench.receiver.one
    starts = {}
    for burst in bench.receiver.one.bursts:
        if burst.source is not onu or not isinstance(burst, GmiiBurst):
            continue
        first = one.light_edge(burst.arrival)
        for offset, kind, tag in getattr(burst, "starts", []):
            if kind == "data":
                starts[tag] = first + offset
    return starts


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_realigned_frames(dut):
    """1 Gb/s frames at each byte phase of the word with every accepted preamble, on the egress."""
    bench = await paths_bench(dut, [2.0], [2.0], paths_config(burst_lead_1g=64),
                              saturate=(0, 0))
    rises = RiseRecorder(bench)
    await register(bench)
    onu = bench.onus[1]
    variants = VariantOnu(onu)
    await bench.enable(poll=True, discovery=False)
    await bench.run_clocks(5000, "polling before the planned frames")
    llid = onu.llid
    names = ["MAC_RX_DATA", "USQ_DELIVERED", "MAC_RX_FCS_ERR", "MAC_RX_RUNT", "MAC_RX_OVERSIZE",
             "USQ_DROP", "RS_LLID_DISCARD"]
    globals_ = ["RS_SLD_DISCARD", "RS_CRC8_DISCARD", "RS_RX_CUT"]
    before = {name: await counter_entry(bench, name, llid) for name in names}
    before.update({name: await counter_entry(bench, name) for name in globals_})
    egress_start = len(bench.egress)

    # Size each frame so that the next one of its burst starts at the lane wanted
    wanted = [(name, lane) for name in VARIANTS for lane in range(4)]
    seen = {}
    for round_number in range(4):
        missing = [combo for combo in wanted if combo not in seen] if seen else wanted
        if not missing:
            break
        plan = list(missing) + list(missing)
        bench.log.info(f"round {round_number}: {len(plan)} frames for {len(missing)} "
                       f"preamble and lane pairs")
        for (name, _), (_, lane) in zip(plan, plan[1:] + plan[:1]):
            size = 64 + 4 * bench.rng.randrange(12)
            size += (lane - PREAMBLE_BYTES[name] - size) % 4
            variants.queue(name, size)
        await bench.wait_for(lambda: not onu.queue, 200000, "the planned frames to leave")
        await bench.clocks(8000)

        # Measure the lane of every planned frame from the GMII edges
        starts = frame_starts(bench, onu)
        for tag, name, _ in variants.expected:
            lane = rises.phase(starts[tag]) if tag in starts else None
            if lane is not None:
                seen.setdefault((name, lane), []).append(tag)
    bench.log.info("frames by preamble and lane: " + ", ".join(
        f"{name}{lane}:{len(seen.get((name, lane), []))}" for name, lane in wanted))
    bench.check(all(combo in seen for combo in wanted),
                f"pairs never reached: {[combo for combo in wanted if combo not in seen]}")

    # Every planned frame on the egress, whole, on its LLID, in order
    got = [(user, error, data) for _, user, error, data in bench.egress[egress_start:]]
    want = [egress for _, _, egress in variants.expected]
    bench.check(len(got) == len(want), f"{len(got)} frames on the egress, {len(want)} sent")
    for index, ((user, error, data), (tag, name, egress)) in enumerate(zip(got, variants.expected)):
        bench.check(user == llid and not error and data == egress,
                    f"frame {index} (preamble {name}, {len(egress)} bytes): egress LLID "
                    f"{user:#x}, error {error}, {len(data)} bytes, "
                    f"{'equal' if data == egress else 'different'}")
    intact = [(name, egress) for (user, error, data), (_, name, egress)
              in zip(got, variants.expected) if user == llid and not error and data == egress]
    cover("paths_gmii_lanes_and_preambles",
          all(combo in seen for combo in wanted) and len(intact) == len(want))

    # Counters of the planned frames
    after = {name: await counter_entry(bench, name, llid) for name in names}
    after.update({name: await counter_entry(bench, name) for name in globals_})
    change = {name: (after[name][0] - before[name][0], after[name][1] - before[name][1])
              for name in after}
    bench.log.info(f"counter changes (events, bytes): {change}")
    length = sum(len(egress) + 4 for egress in want)
    bench.check(change["MAC_RX_DATA"] == (len(want), length),
                f"CNT_MAC_RX_DATA {change['MAC_RX_DATA']}, expected ({len(want)}, {length})")
    delivered = (len(want), sum(len(egress) for egress in want))
    bench.check(change["USQ_DELIVERED"] == delivered,
                f"CNT_USQ_DELIVERED {change['USQ_DELIVERED']}, expected {delivered}")
    for name in names[2:] + globals_:
        bench.check(change[name][0] == 0, f"CNT_{name} counted {change[name][0]}")
    bench.finish()


# 1 Gb/s RTT over fiber lengths one clock apart

async def rtt_steps(dut, phase):
    """1 Gb/s links at 0 and 2 km, each group four fiber lengths one clock apart.

    Two 10 Gb/s links with fiber RTTs of 0.4 and 0.6 TQ over whole TQ go with
    them, whose RTT rounds the other way if the bench's time reference were a
    clock off, so they vouch for the reference that the 1 Gb/s model uses.
    """
    cfg = paths_config(disc_len_1g=1024, gmii_phase=phase)
    distances = [0.0] * 4 + [2.0] * 4
    bench = await paths_bench(dut, [2.0, 2.0], distances, cfg, saturate=(0, 0))
    for index, onu in enumerate(bench.onus[:2]):
        onu.up_clocks += 2 + index
    for index, onu in enumerate(bench.onus[2:]):
        onu.up_clocks += index % 4
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_10G], slot=60)
    space_offsets([onu for onu in bench.onus if onu.rate == RATE_1G], slot=150)
    distances = [2.0, 2.0] + distances
    await bench.bring_up()
    try:
        await bench.register_all(limit=120000, onus=bench.onus)
    except AssertionError as error:
        bench.fail(str(error))
        for index, onu in enumerate(bench.onus):
            bench.log.info(f"onu {index} at {RATE_NAME[onu.rate]}, {onu.up_clocks} clocks up: "
                           f"state {onu.state}, {onu.register_reqs} REGISTER_REQs, "
                           f"{len(onu.registers)} REGISTERs")
        stale = await bench.counter("MPCP_STALE")
        bench.log.info(f"CNT_MPCP_STALE {stale} in the global row, REGISTER_REQs with an RTT "
                       f"out of range")

    # Each RTT within 1 TQ of the fiber and equal to the model of the receive path
    worst = 0.0
    for index, onu in enumerate(bench.onus):
        if onu.llid is None:
            continue
        entry = await bench.link_entry(onu.llid)
        fiber = (onu.down_clocks + onu.up_clocks) / TQ_CLOCKS
        model = bench.rtt_model_tq(onu)
        error = entry["rtt"] - fiber
        if onu.rate == RATE_1G:
            worst = max(worst, abs(error))
        bench.log.info(f"onu {index} at {RATE_NAME[onu.rate]}, {onu.down_clocks} + "
                       f"{onu.up_clocks} clocks of fiber: RTT {entry['rtt']} TQ, fiber "
                       f"{fiber:.2f} TQ, model {model}, error {error:+.2f} TQ")
        bench.check(entry["rate"] == onu.rate, f"onu {index}: link rate bit {entry['rate']}")
        bench.check(abs(error) < 1, f"onu {index}: RTT {entry['rtt']} TQ is {error:+.2f} TQ "
                                    f"off the fiber's {fiber:.2f}")
        bench.check(entry["rtt"] == model, f"onu {index}: RTT {entry['rtt']} TQ, the model "
                                           f"of the receive path gives {model}")
    bench.log.info(f"largest 1 Gb/s RTT error {worst:.2f} TQ with GMII edges "
                   f"{float(phase * 3.2):.1f} ns after clk edges")
    await bench.check_counters_zero(["MPCP_RATE_DROP"], [])
    bench.finish()
    return worst


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_rtt_1g_steps_early_phase(dut):
    """1 Gb/s RTT within 1 TQ over fiber lengths one clock apart, GMII edges 0.2 ns late."""
    worst = await rtt_steps(dut, Fraction(1, 16))
    cover("paths_rtt_1g_steps_early", worst < 1)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_rtt_1g_steps_late_phase(dut):
    """1 Gb/s RTT within 1 TQ over fiber lengths one clock apart, GMII edges 1.4 ns late."""
    worst = await rtt_steps(dut, Fraction(7, 16))
    cover("paths_rtt_1g_steps_late", worst < 1)
