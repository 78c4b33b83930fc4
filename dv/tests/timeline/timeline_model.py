"""Reference model of the allocator, timeline and burst monitor rules, in TQ."""

from dataclasses import dataclass, field

TIME_MOD = 1 << 32
LLID_BCAST = 0x7FFF
KIND_NORMAL = 0
KIND_DISCOVERY = 1


def tq_add(a, b):
    return (a + b) % TIME_MOD


def tq_diff(a, b):
    d = (a - b) % TIME_MOD
    return d - TIME_MOD if d >= TIME_MOD // 2 else d


# Timeline


@dataclass
class TimelineParams:
    lead: int = 185
    sync: int = 32
    max_rtt: int = 12500
    onu_proc: int = 64
    gate: int = 5
    burst_lead: int = 64
    disc_on: int = 32
    disc_off: int = 32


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


class TimelineModel:
    """A = max(next_free, now + lead + RTT), windows back to back with guards."""

    def __init__(self, params=None):
        self.p = params or TimelineParams()
        self.next_free = 0

    def pull_up(self, now):
        """Follow local time; True when next_free was pulled back from far ahead."""
        ahead = tq_diff(self.next_free, now)
        if ahead < 0 or ahead >= (1 << 24):
            self.next_free = now
        return ahead >= (1 << 24)

    def place(self, now, llid, gen, length, kind, rtt=0, laser_on=0, laser_off=0):
        p = self.p
        if kind == KIND_DISCOVERY:
            rtt, laser_on, laser_off, extra = 0, p.disc_on, p.disc_off, p.max_rtt
        else:
            extra = 0
        cand = tq_add(now, p.lead + rtt)
        win_start = cand if tq_diff(cand, self.next_free) > 0 else self.next_free
        guard = laser_on + p.sync
        end = tq_add(win_start, guard + length + extra + laser_off)
        start = (win_start - rtt) % TIME_MOD
        placed = Placement(llid=llid, gen=gen, kind=kind, win_start=win_start,
                           arrival=tq_add(win_start, guard), ring_length=length + extra,
                           start=start, gate_length=guard + length + laser_off,
                           deadline=(start - p.onu_proc - p.gate) % TIME_MOD, end=end)
        self.next_free = end
        return placed


# Allocator

FRAC = 1 << 16
ELAPSED_MAX = 0xFFFF


@dataclass
class Allowance:
    crate: int = 0x0400
    prate: int = 0x0C00
    gbucket: int = 2048
    pbucket: int = 2048
    max_grant: int = 512

    def pack(self):
        return (self.crate | self.prate << 16 | self.gbucket << 32 | self.pbucket << 48
                | self.max_grant << 64)


@dataclass
class LinkState:
    gen: int
    gtok: int = 0
    ptok: int = 0
    last: int = 0
    outstanding: bool = False
    leaving: bool = False
    report_gen: int = 0
    totals: list = field(default_factory=list)
    allowance: Allowance = field(default_factory=Allowance)


@dataclass
class DbaParams:
    report: int = 10
    max_frame: int = 88
    disc_period: int = 62500
    disc_len: int = 1024
    ahead_limit: int = 13304
    cycle: int = 15625
    excess: int = 15625


def largest_fit(totals, allowance, max_frame):
    """Largest reported total within the allowance, with the backlog rule."""
    fitting = [t for t in totals if 0 < t <= allowance]
    if fitting:
        return max(fitting)
    if any(totals) and allowance >= max_frame:
        return allowance
    return 0


class DbaModel:
    """Per-link tokens, excess budget and grant sizing of one visit."""

    def __init__(self, params=None):
        self.p = params or DbaParams()
        self.links = {}
        self.excess_left = self.p.excess
        self.cycle_start = 0

    def register(self, llid, gen, now):
        allowance = self.links[llid].allowance if llid in self.links else Allowance()
        self.links[llid] = LinkState(gen=gen, last=now, allowance=allowance)

    def set_allowance(self, llid, allowance):
        if llid in self.links:
            self.links[llid].allowance = allowance

    def report(self, llid, gen, totals):
        link = self.links[llid]
        link.report_gen = gen
        link.totals = list(totals)

    def window_closed(self, llid, gen):
        link = self.links[llid]
        if gen == link.gen:
            link.outstanding = False

    def time_moved(self, now):
        if tq_diff(now, self.cycle_start) >= self.p.cycle:
            self.excess_left = self.p.excess
            self.cycle_start = now

    def visit(self, llid, now):
        """Grant of one visit, as (length, data, allowance, largest report)."""
        link = self.links[llid]
        elapsed = tq_diff(now, link.last)
        if elapsed < 0 or elapsed > ELAPSED_MAX:
            elapsed = ELAPSED_MAX
        a = link.allowance
        gtok = min(link.gtok + a.crate * elapsed, a.gbucket * FRAC)
        ptok = min(link.ptok + a.prate * elapsed, a.pbucket * FRAC)
        gwhole, pwhole = gtok // FRAC, ptok // FRAC
        allowance = min(a.max_grant, gwhole + min(pwhole, self.excess_left))
        totals = link.totals if link.report_gen == link.gen else []
        data = largest_fit(totals, allowance, self.p.max_frame)
        gused = min(data, gwhole)
        pused = data - gused
        link.gtok = gtok - gused * FRAC
        link.ptok = ptok - pused * FRAC
        self.excess_left -= pused
        link.last = now
        link.outstanding = True
        return data + self.p.report, data, allowance, max(totals, default=0)


# Burst monitor


@dataclass
class MonitorParams:
    tol: int = 8
    margin: int = 16
    miss_limit: int = 8


@dataclass
class Window:
    slot: int
    llid: int
    gen: int
    kind: int
    arrival: int
    length: int
    withdrawn: bool = False
    served: bool = False

    @property
    def end(self):
        return tq_add(self.arrival, self.length)


class MonitorModel:
    """Outcome of first frames and window closes against the window list."""

    def __init__(self, params=None):
        self.p = params or MonitorParams()
        self.links = {}     # llid -> [registered, gen, misses]
        self.events = []    # (kind, llid)
        self.closes = []    # (llid, gen)
        self.deregs = []

    def register(self, llid, gen, registered=True):
        self.links[llid] = [registered, gen, 0]

    def current(self, llid, gen):
        entry = self.links.get(llid)
        return entry is not None and entry[0] and entry[1] == gen

    def burst(self, window, llid, arrival):
        """First frame of a burst judged against the window it belongs to."""
        if window is None or window.withdrawn:
            self.events.append(("foreign", llid))
            return
        if window.kind == KIND_DISCOVERY:
            if llid != LLID_BCAST:
                self.events.append(("foreign", llid))
            return
        if llid != window.llid:
            self.events.append(("foreign", llid))
            return
        if window.served:
            return
        window.served = True
        diff = tq_diff(arrival, window.arrival)
        if not self.current(llid, window.gen):
            return
        if diff < -self.p.tol:
            self.events.append(("early", llid))
        elif diff > self.p.tol:
            self.events.append(("late", llid))
        else:
            self.links[llid][2] = 0

    def close(self, window):
        if window.kind != KIND_NORMAL:
            return
        self.closes.append((window.llid, window.gen))
        if window.served or window.withdrawn or not self.current(window.llid, window.gen):
            return
        self.events.append(("missing", window.llid))
        entry = self.links[window.llid]
        entry[2] += 1
        if self.p.miss_limit and entry[2] >= self.p.miss_limit:
            self.deregs.append(window.llid)
            entry[2] = 0
