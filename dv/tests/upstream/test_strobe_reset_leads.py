# Burst-start strobe at the reset strobe leads

from bisect import bisect_right
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from env.gmii_pcs import edge_clock
from env.waits import sample
from model import mpcp
from model.mpcp import TQ_CLOCKS
from model.rates import GMII_PERIOD, PCS_1G_LATENCY, RATE_1G, RATE_10G, rate_gap
from olt_bench import (DBA_DISC_RATES, MPCP_SA_HI, MPCP_SA_LO, OLT_MAC, U_DBA, U_USCHED,
                       US_BURST_LEAD, US_BURST_LEAD_1G, US_MAX_RTT, Config, OltBench,
                       space_offsets)

RATE_NAME = {RATE_10G: "10G", RATE_1G: "1G"}
XGMII_START = 0xFB

# Smallest target laser times of LASER at its reset value 0x0808, and DISC_LASER off
LASER_ON_RESET = 8
LASER_OFF_RESET = 8
DISC_OFF_RESET = 32

# A link waits from the end of its window for the close margin, the messages, the
# visit and the placement (about 10 TQ), LEAD_TQ and its RTT before its next window
# starts, and a 1 Gb/s link also for its receive delay of 131 TQ. The other links'
# windows must span more than that, or the timeline runs dry between windows.
WAIT_TQ = 16 + 10 + 216
WAIT_1G_TQ = 131

# Fiber of 0.2 to 1 km keeps that wait short, so that two links fill the timeline with
# windows of at most about 1,100 TQ
FIBER_KM = (0.2, 1.0)

# Largest RTT of 2 km, which covers that fiber and shortens the discovery windows
MAX_RTT_TQ = 1250

# Bench settings equal to the reset values of the unit pages, MAX_RTT_TQ aside, so that
# the bench's own checks of GATE lengths, sync times and window spans hold
RESET_SETTINGS = dict(laser_on=LASER_ON_RESET, laser_off=LASER_OFF_RESET, sync=32, lead=216,
                      onu_proc=64, gate_tq=5, max_rtt=MAX_RTT_TQ, disc_laser_on=32,
                      disc_laser_off=DISC_OFF_RESET, disc_period=62500, disc_len=1024,
                      report_tq=10, max_frame=88, cycle=15625, excess=15625, tol=8,
                      close_margin=16, miss_limit=8, drift_guard=16, timeout=3125000,
                      quarantine=6250000, max_window=619, sync_1g=53, report_1g=52,
                      max_frame_1g=825, disc_len_1g=1024, rx_delay_10g=0, rx_delay_1g=653)

# Short frames, so that most bursts end within one frame of their laser-off
FRAME_SIZES = (64, 128)

# A burst is tight when its last data ends within this many clocks of its laser-off,
# where any strobe lead more than 20 clocks past the rule reaches into it
TIGHT_CLOCKS = 20


@dataclass
class Frame:
    begin: object       # earliest clock at which its light can have reached the receiver
    clear: object       # latest clock at which its light can have left the receiver
    first: object       # clock of its first word or byte at the pins
    last: object        # clock of its last word or byte at the pins
    rate: int


@dataclass
class Window:
    start: int
    end: int
    rate: int
    label: str
    laser_off: int
    frames: list = field(default_factory=list)

    def latest(self):
        return max(self.frames, key=lambda frame: frame.clear) if self.frames else None

    def earliest(self):
        return min(self.frames, key=lambda frame: frame.begin) if self.frames else None


class ReceivePins:
    """Frames on xgmii_rx and on the GMII, with their light at the receiver in clocks.

    The 10 Gb/s PCS model has no latency, which is the reset value of RX_DELAY_10G,
    so a word is on xgmii_rx in the clock its light reaches the receiver. The
    1 Gb/s PCS model hands a byte whose light reached the receiver at t to the
    first gmii_rx_clk edge at or after t + 640 clocks, and a byte lasts 2.5
    clocks on the line, so the edge bounds its light from both sides.
    """

    def __init__(self, bench, gmii=False):
        self.bench = bench
        self.frames = []
        cocotb.start_soon(self.watch_xgmii())
        if gmii:
            cocotb.start_soon(self.watch_gmii())

    async def watch_xgmii(self):
        bench = self.bench
        rxd, rxc = bench.dut.xgmii_rxd, bench.dut.xgmii_rxc
        edge = RisingEdge(bench.dut.clk)
        first = None
        while True:
            await edge
            data = sample(rxd)
            ctrl = sample(rxc)
            if data is None or ctrl is None:
                continue
            cycle = bench.cycle

            # End a frame at the first word after its Start that holds a control character
            if first is not None and ctrl:
                self.frames.append(Frame(first, cycle + 1, first, cycle, RATE_10G))
                first = None
            if first is None and ctrl & 1 and data & 0xFF == XGMII_START:
                first = cycle

    async def watch_gmii(self):
        bench = self.bench
        dv = bench.dut.gmii_rx_dv
        edge = RisingEdge(bench.dut.gmii_rx_clk)
        phase = bench.cfg.gmii_phase
        first = last = None
        while True:
            await edge
            index = bench.gmii_edge

            # Take a frame from the rise of RX_DV to its last byte
            if sample(dv):
                if first is None:
                    first = index
                last = index
                continue
            if first is not None:
                head = edge_clock(first, phase)
                tail = edge_clock(last, phase)
                self.frames.append(Frame(head - PCS_1G_LATENCY - GMII_PERIOD,
                                         tail - PCS_1G_LATENCY + GMII_PERIOD, head, tail,
                                         RATE_1G))
                first = None


def reset_config():
    return Config(**RESET_SETTINGS)


def max_grant(links, rate, span):
    """Largest grant that keeps the other links' windows longer than span TQ in all."""
    cfg = reset_config()
    guards = cfg.guards_at(rate) + cfg.report_at(rate)
    grant = -(-span // (links - 1)) - guards

    # Keep clear of the maximum frame of the rate, below which the backlog rule grants nothing
    if rate == RATE_1G:
        return max(grant, cfg.max_frame_1g + 75)
    return max(grant, 2 * cfg.max_frame)


def keep_full(onu, bench):
    """Refill the ONU's queue with short frames whenever it sends a burst."""

    def top_up():
        queued = sum(item[1] for item in onu.queue)
        while queued < onu.saturate_bytes:
            size = bench.rng.randint(*FRAME_SIZES)
            onu.add_frame(size)
            queued += size

    onu.top_up = top_up
    top_up()


def add_onus(bench, rates):
    """One ONU per rate given, advertising a random laser-off of 0 to 8 TQ."""

    # Place the ONUs at random distances
    for rate in rates:
        km = round(bench.rng.uniform(*FIBER_KM), 3)
        onu = bench.add_onu(km=km, rate=rate, laser_off=bench.rng.randint(0, LASER_OFF_RESET))
        onu.advertised_off = onu.laser_off

    # Size the grants from the longest wait
    rtt = max(onu.down_clocks + onu.up_clocks for onu in bench.onus) // TQ_CLOCKS
    wait = WAIT_TQ + rtt + (WAIT_1G_TQ if RATE_1G in rates else 0)
    span = -(-5 * wait // 4)
    for onu in bench.onus:
        onu.grant = max_grant(len(rates), onu.rate, span)

        # Report the whole queue in one set, so every grant is the allowance itself
        onu.thresholds = []
        onu.saturate_bytes = 40 * onu.grant
        keep_full(onu, bench)
        bench.log.info(f"onu {onu.index} at {RATE_NAME[onu.rate]}: {onu.down_clocks} + "
                       f"{onu.up_clocks} clocks of fiber, laser-off {onu.laser_off} TQ "
                       f"advertised, maximum grant {onu.grant} TQ")
    for rate, slot in ((RATE_10G, 60), (RATE_1G, 150)):
        space_offsets([onu for onu in bench.onus if onu.rate == rate], slot)


async def bring_up(bench, dual_rate):
    """Register every ONU and saturate the timeline, with the strobe leads, LEAD_TQ and
    LASER at their reset values.

    The test writes only these registers and tables and leaves every other register at its
    reset value:

    * gep_mpcp SA_HI and SA_LO, because the bench checks the source address of
      every MPCPDU
    * gep_usched MAX_RTT_TQ, so that registration waits behind discovery windows of
      about 2,400 TQ rather than 13,600 TQ
    * gep_dba CTRL, to open discovery for the registration and close it again
    * gep_dba DISC_RATES in the mixed-rate case, to open the 1 Gb/s discovery window
    * the gep_dba allowance of every registered link, because the reset rates and
      maximum grant of 512 TQ leave the timeline idle between windows
    """
    await bench.start()

    # Read both strobe leads, which the test leaves alone
    leads = [await bench.unit_read(U_USCHED, offset) & 0xFFFF
             for offset in (US_BURST_LEAD, US_BURST_LEAD_1G)]
    bench.log.info(f"strobe leads at reset: {leads[0]} clocks at 10 Gb/s, {leads[1]} clocks "
                   f"at 1 Gb/s")
    bench.cfg.burst_lead, bench.cfg.burst_lead_1g = leads
    if bench.receiver is not None:
        # The receiver model switches its path at each window's start, which it finds
        # from the strobe and the lead
        bench.receiver.leads = tuple(leads)

    # Program the source address, the largest RTT and the discovery rates
    await bench.mpcp_write(MPCP_SA_HI, int.from_bytes(OLT_MAC[0:2], "big"))
    await bench.mpcp_write(MPCP_SA_LO, int.from_bytes(OLT_MAC[2:6], "big"))
    await bench.unit_write(U_USCHED, US_MAX_RTT, MAX_RTT_TQ)
    if dual_rate:
        await bench.unit_write(U_DBA, DBA_DISC_RATES, 0x3)
    await bench.clocks(3000)
    bench.configured = True

    # Register in one discovery period, then close discovery
    await bench.register_all(limit=400000)
    await bench.enable(poll=True, discovery=False)

    # Check the target laser times of every REGISTER
    for onu in bench.onus:
        granted = [pdu for _, pdu in onu.registers if pdu.flags == mpcp.REG_ACK]
        if not bench.check(granted, f"onu {onu.index}: no REGISTER"):
            continue
        pdu = granted[-1]
        want = (LASER_ON_RESET, max(onu.advertised_off, LASER_OFF_RESET))
        bench.check((pdu.laser_on, pdu.laser_off) == want,
                    f"onu {onu.index}: REGISTER with laser times {pdu.laser_on} and "
                    f"{pdu.laser_off} TQ, expected {want[0]} and {want[1]}")

    # Give every link the full line rate up to its maximum grant
    for onu in bench.onus:
        await bench.set_allowance([onu.llid], 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, onu.grant)
    bench.log.info(f"clock {bench.cycle}: {len(bench.onus)} links registered and saturated")


def placed_windows(bench):
    """Windows at the receiver from the GATEs, in start order, with their laser-off."""
    cfg = bench.cfg
    laser_off = {pdu.port: pdu.laser_off for _, pdu in bench.registers
                 if pdu.flags == mpcp.REG_ACK}
    windows = []
    for gate in bench.gates:
        if not bench.check(gate.window_cycle is not None,
                           f"GATE to {gate.llid:#x} at clock {gate.cycle} of no known link"):
            continue
        length = gate.grant.length
        if gate.discovery:
            length += cfg.max_rtt
            label, off = f"{RATE_NAME[gate.rate]} discovery", DISC_OFF_RESET
        else:
            label, off = f"{RATE_NAME[gate.rate]} LLID {gate.llid:#x}", laser_off[gate.llid]
        windows.append(Window(gate.window_cycle, gate.window_cycle + TQ_CLOCKS * length,
                              gate.rate, label, off))
    windows.sort(key=lambda window: window.start)
    return windows


def describe_end(frame):
    if frame.rate == RATE_10G:
        return f"on xgmii_rx until clock {frame.last}"
    return (f"on the GMII until the edge at clock {float(frame.last):.1f}, at the receiver "
            f"until clock {float(frame.clear):.1f} at the latest")


def describe_start(frame):
    if frame.rate == RATE_10G:
        return f"on xgmii_rx from clock {frame.first}"
    return (f"on the GMII from the edge at clock {float(frame.first):.1f}, at the receiver "
            f"from clock {float(frame.begin):.1f} at the earliest")


def overrun(frame, strobe):
    """Clocks from the strobe to the last data word, or to the end of the last byte's light."""
    return float(frame.last - strobe if frame.rate == RATE_10G else frame.clear - strobe)


def clocks(count):
    return f"{count:g} clock" if count == 1 else f"{count:g} clocks"


def check_strobes(bench, pins, until):
    """Pair every window with its strobe in order and check the strobe against the data.

    Each strobe must come after the last data of every earlier burst and before
    the first data of its own. Returns the counts of what was checked.
    """
    windows = placed_windows(bench)
    strobes = bench.burst_starts

    # Expect one strobe for every window that has started and none more
    bench.check(len(strobes) <= len(windows),
                f"{len(strobes)} strobes for {len(windows)} windows")
    due = [window for window in windows if window.start < bench.cycle - 200]
    bench.check(len(strobes) >= len(due),
                f"{len(due)} windows have started and only {len(strobes)} strobes fired")

    # Give every frame to the window in which its light began
    starts = [window.start for window in windows]
    stray = 0
    for frame in pins.frames:
        position = bisect_right(starts, frame.begin) - 1
        if position < 0:
            stray += 1
            continue
        windows[position].frames.append(frame)
    bench.check(stray == 0, f"{stray} frames reached the receiver before the first window")

    counts = {"strobes": 0, "after data": 0, "bursts": 0, "back to back": 0, "tight": 0}
    pairs = {}
    margins = {}
    early = []
    previous = None
    for index, window in enumerate(windows[:len(strobes)]):
        if window.end > until:
            break
        strobe = strobes[index]
        counts["strobes"] += 1

        # Check the strobe against the last data of every earlier burst
        if previous is not None:
            counts["after data"] += 1
            if previous[1].clear > strobe:
                early.append((strobe, window, previous))

        # Check it against the first data of its own burst
        first = window.earliest()
        if first is not None:
            counts["bursts"] += 1
            bench.check(strobe < first.begin,
                        f"strobe at clock {strobe} for the {window.label} window at clock "
                        f"{window.start}, after its own first frame {describe_start(first)}")

        # Count back-to-back pairs and bursts that run up to their laser-off
        if index and windows[index - 1].frames:
            before = windows[index - 1]
            gap = window.start - before.end
            if gap == TQ_CLOCKS * rate_gap(before.rate, window.rate):
                counts["back to back"] += 1
                name = f"{RATE_NAME[before.rate]} to {RATE_NAME[window.rate]}"
                pairs[name] = pairs.get(name, 0) + 1
                if "discovery" not in before.label:
                    margins.setdefault(name, []).append(float(strobe - before.latest().clear))
                tail = before.end - TQ_CLOCKS * before.laser_off - before.latest().clear
                normal = "discovery" not in before.label
                if normal and before.rate == RATE_10G and tail <= TIGHT_CLOCKS:
                    counts["tight"] += 1

        latest = window.latest()
        if latest is not None and (previous is None or latest.clear > previous[1].clear):
            previous = (window, latest)

    # Report every early strobe, then fail once
    for strobe, window, (owner, frame) in early:
        bench.log.error(f"strobe at clock {strobe} for the {window.label} window at clock "
                        f"{window.start}: data of the previous burst ({owner.label}) "
                        f"{describe_end(frame)}, {clocks(overrun(frame, strobe))} after the "
                        f"strobe")
    if early:
        spread = sorted(overrun(frame, strobe) for strobe, _, (_, frame) in early)
        bench.fail(f"{len(early)} of {counts['after data']} strobes fired before the last "
                   f"data of the previous burst, which came {spread[0]:g} to {spread[-1]:g} "
                   f"clocks after the strobe")
    bench.log.info(f"checked {counts}, back to back by rates {pairs}, {len(pins.frames)} "
                   f"frames at the pins")
    for name, spans in sorted(margins.items()):
        bench.log.info(f"{name}: strobes of back-to-back windows came {min(spans):.1f} to "
                       f"{max(spans):.1f} clocks after the light of the previous burst's "
                       f"last data left the receiver")
    return counts, pairs


async def run_strobes(bench, count, what):
    """Run until count more strobes have fired, reporting progress."""
    first = len(bench.burst_starts)
    begin = bench.cycle
    bench.log.info(f"clock {bench.cycle}: running {what} until {count} more strobes")
    while len(bench.burst_starts) < first + count:
        await bench.run_clocks(10000, what)
        if bench.cycle - begin > 1500000:
            bench.fail(f"only {len(bench.burst_starts) - first} strobes in {what}")
            break

    # Let the last bursts reach the pins
    await bench.clocks(4000)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_strobe_after_previous_burst(dut):
    """Two to four saturated 10 Gb/s links at the reset strobe leads: no strobe before the
    last data of the previous burst."""
    bench = OltBench(dut, reset_config())
    links = bench.rng.randint(2, 4)
    add_onus(bench, [RATE_10G] * links)
    pins = ReceivePins(bench)

    # Register and saturate every link, then let the windows run back to back
    await bring_up(bench, dual_rate=False)
    await run_strobes(bench, 22, "back-to-back windows")

    # Check every strobe, and that enough of them followed a burst directly
    counts, pairs = check_strobes(bench, pins, bench.cycle - 2000)
    bench.check(counts["back to back"] >= 16,
                f"only {counts['back to back']} strobes checked after a burst directly "
                f"before their window")
    bench.check(counts["tight"] >= 2, f"only {counts['tight']} bursts ran within "
                                      f"{TIGHT_CLOCKS} clocks of their laser-off")
    bench.check(bench.pcs.lost_frame_bytes == 0,
                f"{bench.pcs.lost_frame_bytes} frame bytes sent in the receiver's lock time")
    await bench.check_counters_zero(["DSS_GATE_LATE", "MPCP_DEREG"],
                                    [onu.llid for onu in bench.onus])
    bench.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_strobe_after_previous_burst_both_rates(dut):
    """Two saturated 10 Gb/s links and one or two at 1 Gb/s at the reset strobe leads: no
    strobe before the last data of the previous burst on either receive path."""
    bench = OltBench(dut, reset_config(), dual_rate=True)
    ones = bench.rng.randint(1, 2)
    add_onus(bench, [RATE_10G, RATE_10G] + [RATE_1G] * ones)
    pins = ReceivePins(bench, gmii=True)

    # Register and saturate every link, then let the windows run back to back
    await bring_up(bench, dual_rate=True)
    await run_strobes(bench, 30, "back-to-back windows of both rates")

    # Check every strobe, and that enough of them followed a burst of the other rate
    counts, pairs = check_strobes(bench, pins, bench.cycle - 2000)
    for name in ("10G to 1G", "1G to 10G"):
        bench.check(pairs.get(name, 0) >= 4, f"only {pairs.get(name, 0)} back-to-back pairs "
                                             f"{name}")
    bench.check(counts["tight"] >= 2, f"only {counts['tight']} bursts ran within "
                                      f"{TIGHT_CLOCKS} clocks of their laser-off")
    lost = bench.pcs.lost_frame_bytes + bench.receiver.one.lost_frame_bytes
    bench.check(lost == 0, f"{lost} frame bytes sent in the receiver's lock time")
    await bench.check_counters_zero(["DSS_GATE_LATE", "MPCP_DEREG"],
                                    [onu.llid for onu in bench.onus])
    await bench.check_counters_zero(["RS_RX_CUT"], [])
    bench.finish()
