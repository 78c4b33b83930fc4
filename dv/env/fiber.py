# Fiber and event queue

import heapq
import itertools

from env.burst_pcs import Burst

CLOCK_NS = 3.2
FIBER_NS_PER_KM = 5000.0


def one_way_clocks(km):
    """One-way delay in whole clocks, 5 us per km."""
    return int(round(km * FIBER_NS_PER_KM / CLOCK_NS))


class EventQueue:
    """Callbacks ordered by clock, run by the bench once per clock."""

    def __init__(self):
        self.heap = []
        self.order = itertools.count()

    def at(self, cycle, callback, *args):
        heapq.heappush(self.heap, (cycle, next(self.order), callback, args))

    def run_until(self, cycle):
        while self.heap and self.heap[0][0] <= cycle:
            when, _, callback, args = heapq.heappop(self.heap)
            callback(when, *args)

    @property
    def next_cycle(self):
        return self.heap[0][0] if self.heap else None


class Fiber:
    """Per-ONU delays; every downstream frame reaches every emulator."""

    def __init__(self, events, pcs):
        self.events = events
        self.pcs = pcs
        self.onus = []

    def attach(self, onu, down_clocks, up_clocks):
        onu.down_clocks = down_clocks
        onu.up_clocks = up_clocks
        onu.fiber = self
        self.onus.append(onu)

    def downstream(self, da_cycle, frame, llid, mode, frame_clocks):
        for onu in self.onus:
            self.events.at(da_cycle + onu.down_clocks, onu.receive, frame, llid, mode,
                           frame_clocks)

    def upstream(self, onu, light_on_cycle, words, tag=None):
        burst = Burst(onu, light_on_cycle + onu.up_clocks, words, tag)
        self.pcs.submit(burst)
        return burst
