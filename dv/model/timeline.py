# Upstream timeline reference model

from dataclasses import dataclass

from model.mpcp import CLOCK_MOD, TIME_MOD, TQ_CLOCKS, clock_diff, tq_add, tq_diff
from model.rates import RATE_1G, RATE_10G, RX_DELAYS, rate_gap

# Window kinds as the grant and the window ring carry them
KIND_NORMAL = 0
KIND_DISCOVERY = 1


@dataclass
class Guards:
    laser_on: int = 8
    sync: int = 16
    laser_off: int = 8
    sync_1g: int = 53

    @property
    def total(self):
        return self.laser_on + self.sync + self.laser_off

    def total_at(self, rate):
        sync = self.sync_1g if rate == RATE_1G else self.sync
        return self.laser_on + sync + self.laser_off


@dataclass
class Window:
    llid: int
    arrival: int        # OLT time at the receiver when the laser turns on
    start: int          # ONU time in the GATE
    gate_length: int    # guards included
    granted: int        # guards excluded
    kind: str = "normal"
    rate: int = RATE_10G
    gap: int = 0        # rate-change gap in front of the window

    @property
    def end(self):
        return tq_add(self.arrival, self.gate_length)

    @property
    def data_arrival(self):
        """First TQ at which frames may arrive, after laser-on and sync."""
        return self.arrival


class Timeline:
    """Window placement A = max(next_free, now + lead + RTT)."""

    def __init__(self, guards=None, lead=2000, max_rtt=12500, delays=RX_DELAYS):
        self.guards = guards or Guards()
        self.lead = lead
        self.max_rtt = max_rtt
        self.delays = delays
        self.next_free = 0
        self.last_rate = RATE_10G
        self.windows = []

    def pull_up(self, now):
        if tq_diff(self.next_free, now) < 0:
            self.next_free = now

    def place(self, llid, granted, rtt, now, kind="normal", rate=RATE_10G):
        self.pull_up(now)
        gap = rate_gap(self.last_rate, rate, self.delays)
        earliest = tq_add(now, self.lead + rtt)
        free = tq_add(self.next_free, gap)
        arrival = earliest if tq_diff(earliest, free) > 0 else free
        gate_length = granted + self.guards.total_at(rate)
        occupied = gate_length + (self.max_rtt if kind == "discovery" else 0)
        window = Window(llid, arrival, (arrival - rtt) % TIME_MOD, gate_length, granted, kind,
                        rate, gap)
        self.next_free = tq_add(arrival, occupied)
        self.last_rate = rate
        self.windows.append(window)
        return window


def overlaps(first_start, first_length, second_start, second_length):
    """Whether two modular intervals [start, start + length) share a TQ."""
    return (tq_diff(second_start, first_start) < first_length
            and tq_diff(first_start, second_start) < second_length)


def find_overlaps(intervals):
    """Pairs of overlapping (start, length, tag) intervals, in start order."""
    ordered = sorted(intervals, key=lambda item: item[0])
    found = []
    for i in range(1, len(ordered)):
        for j in range(max(0, i - 4), i):
            a, b = ordered[j], ordered[i]
            if overlaps(a[0], a[1], b[0], b[1]):
                found.append((a, b))
    return found


def fiber_faults(spans, delays=RX_DELAYS):
    """Consecutive (start, end, rate) windows that break either placement invariant.

    Each window must start no earlier than the previous one ends, in fiber time,
    and its start plus its D no earlier than the previous end plus that one's D.
    """
    faults = []
    for (start, end, rate), (next_start, _, next_rate) in zip(spans, spans[1:]):
        if tq_diff(next_start, end) < 0:
            faults.append(("overlap", start, next_start))
        drained = TQ_CLOCKS * end + delays[rate]
        if clock_diff(TQ_CLOCKS * next_start + delays[next_rate], drained) < 0:
            faults.append(("drain", start, next_start))
    return faults


# Register-exact placement of one grant, as the unit places it


@dataclass
class PlacementParams:
    lead: int = 216
    sync: int = 32
    max_rtt: int = 12500
    onu_proc: int = 64
    gate: int = 5
    burst_lead: int = 36
    disc_on: int = 32
    disc_off: int = 32
    sync_1g: int = 53
    burst_lead_1g: int = 36
    rx_delay_10g: int = 0
    rx_delay_1g: int = 653

    @property
    def delays(self):
        return (self.rx_delay_10g, self.rx_delay_1g)

    def sync_tq(self, rate):
        return self.sync_1g if rate == RATE_1G else self.sync

    def strobe_lead(self, rate):
        return self.burst_lead_1g if rate == RATE_1G else self.burst_lead


@dataclass
class Placement:
    llid: int
    gen: int
    kind: int
    win_start: int      # A
    arrival: int        # first data TQ
    ring_length: int
    start: int          # GATE start, ONU time
    gate_length: int
    deadline: int
    end: int            # next_free after the window
    rate: int = RATE_10G
    gap: int = 0
    rx_select: int = 0  # clock of the receive select, 5A + D
    strobe: int = 0     # clock of burst_start


class PlacementModel:
    """A = max(next_free, now + lead + RTT), windows back to back with guards."""

    def __init__(self, params=None):
        self.p = params or PlacementParams()
        self.next_free = 0
        self.last_rate = RATE_10G
        self.last_strobe = None

    def pull_up(self, now):
        """Follow local time; True when next_free was pulled back from far ahead."""
        ahead = tq_diff(self.next_free, now)
        if ahead < 0 or ahead >= (1 << 24):
            self.next_free = now
        return ahead >= (1 << 24)

    def place(self, now, llid, gen, length, kind, rtt=0, laser_on=0, laser_off=0,
              rate=RATE_10G):
        p = self.p
        if kind == KIND_DISCOVERY:
            rtt, laser_on, laser_off, extra = 0, p.disc_on, p.disc_off, p.max_rtt
        else:
            extra = 0
        gap = rate_gap(self.last_rate, rate, p.delays)
        cand = tq_add(now, p.lead + rtt)
        free = tq_add(self.next_free, gap)
        win_start = cand if tq_diff(cand, free) > 0 else free
        guard = laser_on + p.sync_tq(rate)
        end = tq_add(win_start, guard + length + extra + laser_off)
        start = (win_start - rtt) % TIME_MOD

        # Strobe in window order, one cycle after the previous one at the earliest
        strobe = (TQ_CLOCKS * win_start - p.strobe_lead(rate)) % CLOCK_MOD
        if self.last_strobe is not None and clock_diff(strobe, self.last_strobe) <= 0:
            strobe = (self.last_strobe + 1) % CLOCK_MOD

        placed = Placement(llid=llid, gen=gen, kind=kind, win_start=win_start,
                           arrival=tq_add(win_start, guard), ring_length=length + extra,
                           start=start, gate_length=guard + length + laser_off,
                           deadline=(start - p.onu_proc - p.gate) % TIME_MOD, end=end,
                           rate=rate, gap=gap,
                           rx_select=(TQ_CLOCKS * win_start + p.delays[rate]) % CLOCK_MOD,
                           strobe=strobe)
        self.next_free = end
        self.last_rate = rate
        self.last_strobe = strobe
        return placed
