# Upstream rates and the 1 Gb/s receive path

import math
from fractions import Fraction

RATE_10G = 0
RATE_1G = 1
RATES = (RATE_10G, RATE_1G)

TQ_CLOCKS = 5

# Receive delay D of each rate in clocks, reset values
RX_DELAY_10G = 0
RX_DELAY_1G = 653
RX_DELAYS = (RX_DELAY_10G, RX_DELAY_1G)

# 1 Gb/s path in clocks of 3.2 ns
GMII_PERIOD = Fraction(5, 2)
PCS_1G_LATENCY = 640
PACKER_WRITE = 4 * GMII_PERIOD
PIN_AFTER_CORE_EDGE = 1
LANE3_ARRIVAL = 8


def delay_parts(delay):
    """D as whole TQ and the remaining clocks, as rx_delay carries it."""
    return divmod(delay, TQ_CLOCKS)


def rate_gap(earlier_rate, later_rate, delays=RX_DELAYS):
    """Rate-change gap in TQ before a window of later_rate after one of earlier_rate."""
    excess = delays[earlier_rate] - delays[later_rate]
    return -(-excess // TQ_CLOCKS) if excess > 0 else 0


def gmii_edge(clock, phase):
    """First gmii_rx_clk rising edge at or after clock, with edges at phase + 2.5k."""
    clock, phase = Fraction(clock), Fraction(phase)
    return phase + GMII_PERIOD * math.ceil((clock - phase) / GMII_PERIOD)


def arrival_1g(da_at_receiver, gmii_phase, pcs_latency=PCS_1G_LATENCY, realigned=False):
    """Pin-equivalent clock of a 1 Gb/s DA whose first bit reached the receiver at the clock given.

    A realigned frame (SLD in byte 2) has its DA in lane 3, so its word's lane 0
    was taken three bytes earlier and the arrival is the word's plus 8 clocks.
    """
    lane0 = Fraction(da_at_receiver) - (3 * GMII_PERIOD if realigned else 0)
    edge = gmii_edge(lane0 + pcs_latency, gmii_phase)
    write = edge + PACKER_WRITE

    # Take the first clk edge strictly after the write, then the select stage
    core_edge = math.floor(write) + 1
    return core_edge + PIN_AFTER_CORE_EDGE + (LANE3_ARRIVAL if realigned else 0)


def arrival_clocks(rate, fiber_rtt, gmii_phase=Fraction(1, 16), realigned=False):
    """Arrival clock of a DA sent at a TQ boundary, counted from that boundary.

    The 10 Gb/s PCS model has no latency, so its arrival is the fiber RTT, which
    must then be a whole number of clocks.
    """
    if rate == RATE_10G:
        return fiber_rtt
    return arrival_1g(fiber_rtt, gmii_phase, realigned=realigned)
