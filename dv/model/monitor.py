# Burst monitor reference model

from dataclasses import dataclass

from model.mpcp import BCAST_LLID, tq_add, tq_diff
from model.timeline import KIND_DISCOVERY, KIND_NORMAL


@dataclass
class MonitorParams:
    tol: int = 8
    margin: int = 16
    miss_limit: int = 8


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
            if llid != BCAST_LLID:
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
