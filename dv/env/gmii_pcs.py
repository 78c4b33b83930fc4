# 1 Gb/s burst PCS and dual-rate receiver models

import math
import random
from fractions import Fraction

from env.burst_pcs import ERROR_WORD, IDLE_WORD, BurstPcs, fcs
from model.gep_model.rs import xgmii_preamble
from model.rates import GMII_PERIOD, PCS_1G_LATENCY, RATE_1G, RATE_10G

PREAMBLE_FIRST = 0x55
FEC_DATA = 239
FEC_PARITY = 16
GAP_BYTES = 12
BYTES_PER_TQ = 2
CLOCKS_PER_BYTE = GMII_PERIOD
IDLE_BYTE = (0x00, 0, 0)          # RXD, RX_DV, RX_ER
COLLISION_BYTE = (0x55, 1, 1)
FALSE_CARRIER = 0x0E


def fec_parity(line_bytes):
    """Parity bytes of RS(255,239) for a frame of this many bytes."""
    return FEC_PARITY * -(-line_bytes // FEC_DATA)


def frame_line_bytes(size, gap_bytes=GAP_BYTES):
    """Line bytes of one frame with FCS: preamble, frame, parity and gap."""
    return 8 + size + fec_parity(8 + size) + gap_bytes


def frame_line_clocks(size, gap_bytes=GAP_BYTES):
    return frame_line_bytes(size, gap_bytes) * CLOCKS_PER_BYTE


def gmii_preamble(mode, llid, realigned=False):
    """Preamble as it leaves the 1 Gb/s PCS, the byte at which RX_DV rises first."""
    pre = bytes([PREAMBLE_FIRST]) + xgmii_preamble(mode, llid)[1:]
    return pre[1:] if realigned else pre


def gmii_frame(frame, llid, mode=0, with_fcs=True, realigned=False):
    """GMII bytes of one frame (DA first, FCS added unless told)."""
    body = frame + fcs(frame) if with_fcs else frame
    return gmii_preamble(mode, llid, realigned) + body


def edge_index(clock, phase):
    """Index k of the first gmii_rx_clk rising edge, at phase + 2.5k, at or after clock."""
    return math.ceil((Fraction(clock) - phase) / GMII_PERIOD)


def edge_clock(index, phase):
    return phase + GMII_PERIOD * index


class GmiiBurst:
    """One 1 Gb/s burst as light at the receiver, one entry per line byte.

    An entry is None for light without a GMII byte (laser-on idle, sync,
    parity, gap) or (RXD, RX_ER) for a byte that the PCS hands over with
    RX_DV.
    """

    rate = RATE_1G

    def __init__(self, source, arrival, lanes, tag=None):
        self.source = source
        self.arrival = Fraction(arrival)     # clock at the receiver, light on
        self.lanes = lanes
        self.tag = tag
        self.collided = False
        self.lost_frame_bytes = 0
        self.misrouted_bytes = 0

    @property
    def end(self):
        return self.arrival + CLOCKS_PER_BYTE * len(self.lanes)

    def lit(self, clock):
        return self.arrival <= clock < self.end


class GmiiPcs:
    """1000BASE-PX receive PCS: RS(255,239) decoder of fixed latency on GMII.

    A byte whose first bit reached the receiver at clock t goes to the first
    gmii_rx_clk edge at or after t + latency. Where two 1 Gb/s bursts are lit
    at once the edges carry RX_ER with RX_DV. After darkness the receiver
    needs lock_clocks, and bytes in that time are lost and counted.
    """

    def __init__(self, phase=Fraction(1, 16), latency=PCS_1G_LATENCY, lock_clocks=0,
                 noise=0.0, rng=None, route=None):
        self.phase = Fraction(phase)
        self.latency = latency
        self.lock_clocks = lock_clocks
        self.noise = noise
        self.rng = rng or random.Random(1)
        self.route = route or (lambda clock: RATE_1G)
        self.bursts = []
        self.slots = {}
        self.owners = {}
        self.collisions = 0
        self.collision_pairs = []
        self.lost_frame_bytes = 0
        self.lost_by_source = {}
        self.misrouted_bytes = 0
        self.forced = {}
        self.foreign_light = None

    def light_edge(self, clock):
        """GMII edge that carries light which reached the receiver at this clock."""
        return edge_index(Fraction(clock) + self.latency, self.phase)

    def light_clock(self, index):
        """Earliest receiver clock of the light that goes to this edge."""
        return edge_clock(index, self.phase) - self.latency

    def submit(self, burst):
        self.bursts.append(burst)
        first = self.light_edge(burst.arrival)
        lock_end = burst.arrival + self.lock_clocks
        for offset, lane in enumerate(burst.lanes):
            index = first + offset
            other = self.owners.get(index)
            if other is not None and other is not burst:
                if not other.collided or not burst.collided:
                    self.collision_pairs.append((other, burst, index))
                for victim in (other, burst):
                    if not victim.collided:
                        victim.collided = True
                        self.collisions += 1
                self.slots[index] = COLLISION_BYTE
                continue
            self.owners[index] = burst
            if lane is None:
                continue
            if burst.arrival + CLOCKS_PER_BYTE * offset < lock_end:
                self.lost_frame_bytes += 1
                burst.lost_frame_bytes += 1
                self.lost_by_source[burst.source] = self.lost_by_source.get(burst.source, 0) + 1
                continue
            self.slots[index] = (lane[0], 1, lane[1])

    def force(self, index, rxd, dv, er):
        """Drive one edge as given, whatever the bursts hold (false carrier, noise)."""
        self.forced[index] = (rxd, dv, er)

    def byte_at(self, index):
        """(RXD, RX_DV, RX_ER) for the rising edge of this index."""
        if index in self.forced:
            self.owners.pop(index, None)
            self.slots.pop(index, None)
            return self.forced.pop(index)
        slot = self.slots.pop(index, None)
        owner = self.owners.pop(index, None)
        light = self.light_clock(index)
        if self.route(light) != RATE_1G:
            if slot is not None and slot[1] and owner is not None and slot != COLLISION_BYTE:
                owner.misrouted_bytes += 1
                self.misrouted_bytes += 1
            return self.noise_byte()
        if owner is not None and self.foreign_light and self.foreign_light(light):
            return COLLISION_BYTE
        if slot is None:
            return self.noise_byte()
        return slot

    def noise_byte(self):
        if self.noise and self.rng.random() < self.noise:
            return (self.rng.getrandbits(8), 0, 0)
        return IDLE_BYTE

    def lit(self, clock):
        return any(burst.lit(clock) for burst in self.bursts)

    def prune(self, clock):
        self.bursts = [b for b in self.bursts if b.end + 100000 > clock]


class RoutedBurstPcs(BurstPcs):
    """10 Gb/s PCS behind the dual-rate receiver.

    Light routed to the other PCS is lost here, and light of a 1 Gb/s burst
    routed here garbles the clocks it shares with a 10 Gb/s burst.
    """

    def __init__(self, route, foreign_light, **kw):
        super().__init__(**kw)
        self.route = route
        self.foreign_light = foreign_light
        self.misrouted_words = 0
        self.misrouted_bursts = []

    def word_at(self, cycle):
        if self.route(cycle) == RATE_10G:
            slot = self.slots.get(cycle)
            if slot is not None and self.foreign_light(cycle):
                self.slots[cycle] = (slot[0], ERROR_WORD)
            return super().word_at(cycle)
        slot = self.slots.pop(cycle, None)
        if slot is not None and slot[0] is not None:
            self.misrouted_words += 1
            if slot[0] not in self.misrouted_bursts:
                self.misrouted_bursts.append(slot[0])
        if self.noise and self.rng.random() < self.noise:
            return self.rng.getrandbits(32), 0
        return IDLE_WORD


class DualRateReceiver:
    """Routes light to the PCS of the rate on burst_rate at each strobe.

    The route changes at the window's start, which is the strobe clock plus
    the strobe lead of that rate, so a burst at the wrong rate reaches
    neither path. Before the first strobe the 10 Gb/s PCS gets the light.
    """

    def __init__(self, leads=(36, 36), phase=Fraction(1, 16), lock_clocks=(140, 245),
                 noise=0.002, gmii_noise=0.01, rng=None, latency=PCS_1G_LATENCY):
        self.leads = leads
        self.switches = [(-10**9, RATE_10G)]
        self.spans = {RATE_10G: [], RATE_1G: []}
        self.ten = RoutedBurstPcs(self.route_at, self.lit_1g, lock_clocks=lock_clocks[0],
                                  noise=noise, rng=rng)
        self.one = GmiiPcs(phase, latency, lock_clocks[1], gmii_noise, rng, self.route_at)
        self.one.foreign_light = self.lit_10g

    def strobe(self, cycle, rate):
        self.switches.append((cycle + self.leads[rate], rate))

    def route_at(self, clock):
        for start, rate in reversed(self.switches):
            if clock >= start:
                return rate
        return RATE_10G

    @staticmethod
    def lit(spans, clock):
        # Queries come in rising clock order, so spans long past are dropped
        while spans and spans[0][1] < clock - 100000:
            spans.pop(0)
        return any(start <= clock < end for start, end in spans)

    def lit_1g(self, clock):
        return self.lit(self.spans[RATE_1G], clock)

    def lit_10g(self, clock):
        return self.lit(self.spans[RATE_10G], clock)

    def submit(self, burst):
        rate = getattr(burst, "rate", RATE_10G)
        self.spans[rate].append((burst.arrival, burst.end))
        self.spans[rate].sort()
        if rate == RATE_1G:
            self.one.submit(burst)
        else:
            self.ten.submit(burst)

    def prune(self, clock):
        self.ten.prune(clock)
        self.one.prune(clock)
        if len(self.switches) > 64:
            self.switches = self.switches[-32:]
