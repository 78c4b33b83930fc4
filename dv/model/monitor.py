# Burst monitor reference model

from dataclasses import dataclass

from model.mpcp import BCAST_LLID, CLOCK_MOD, TQ_CLOCKS, clock_diff, move_back, tq_add, tq_diff
from model.rates import RATE_10G, RX_DELAYS
from model.timeline import KIND_DISCOVERY, KIND_NORMAL


@dataclass
class MonitorParams:
    tol: int = 8
    margin: int = 16
    miss_limit: int = 8
    rx_delay_10g: int = 0
    rx_delay_1g: int = 653

    @property
    def delays(self):
        return (self.rx_delay_10g, self.rx_delay_1g)


@dataclass
class RingWindow:
    """One entry of the window ring, as the monitor sees it."""
    slot: int
    llid: int
    gen: int
    kind: int
    arrival: int
    length: int
    withdrawn: bool = False
    served: bool = False
    rate: int = RATE_10G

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

    def delay(self, window):
        return self.p.delays[window.rate]

    def current_until(self, window):
        """Clock of local time after which the window is no longer current."""
        return (TQ_CLOCKS * tq_add(window.end, self.p.tol) + self.delay(window)) % CLOCK_MOD

    def close_clock(self, window):
        """Clock of local time at which the window closes."""
        due = tq_add(window.end, max(self.p.margin, self.p.tol))
        return (TQ_CLOCKS * due + self.delay(window)) % CLOCK_MOD

    def burst(self, window, llid, arrival, phase=0, rate=None):
        """First frame of a burst judged against the window it belongs to.

        The arrival is at gep_rs. A burst whose rate is given and is not its
        window's reaches neither PCS, so it gives no outcome.
        """
        if window is not None and rate is not None and rate != window.rate:
            return
        if window is None or window.withdrawn:
            self.events.append(("foreign", llid))
            return
        if window.kind == KIND_DISCOVERY:
            if llid != BCAST_LLID:
                self.events.append(("foreign", llid))
            return
        if llid != window.llid:
            self.events.append(("foreign", llid))
            return
        if window.served:
            return
        window.served = True
        moved, _ = move_back(arrival, phase, self.delay(window))
        diff = tq_diff(moved, window.arrival)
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


class ReceivePath:
    """Path of the receiver and of gep_rs at each clock, from the placed windows.

    The receiver routes light to the PCS of a window's rate from the window's
    start A, and gep_rs selects that rate's path from A + D.
    """

    def __init__(self, delays=RX_DELAYS):
        self.delays = delays
        self.switches = []

    def add(self, win_start, rate):
        start = TQ_CLOCKS * win_start % CLOCK_MOD
        self.switches.append((start, (start + self.delays[rate]) % CLOCK_MOD, rate))

    def rate_at(self, clock, column):
        for switch in reversed(self.switches):
            if clock_diff(clock, switch[column]) >= 0:
                return switch[2]
        return RATE_10G

    def routed(self, clock):
        return self.rate_at(clock, 0)

    def selected(self, clock):
        return self.rate_at(clock, 1)

    def seen(self, rate, clock):
        """Whether a burst of the rate whose DA reaches the receiver at the clock gets through."""
        return self.routed(clock) == rate and self.selected(clock + self.delays[rate]) == rate
