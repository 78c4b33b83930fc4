# Allocator reference model

from dataclasses import dataclass, field

from model.mpcp import BCAST_LLID, TIME_MOD, tq_diff
from model.rates import RATE_1G, RATE_10G, RATES
from model.timeline import KIND_DISCOVERY, KIND_NORMAL

FRAC = 1 << 16                     # tokens are 16.16 fixed point, rates 0.16
ELAPSED_MAX = 0xFFFF               # largest elapsed time a visit refills for


@dataclass
class Allowance:
    """Allowance table entry, with its reset values."""
    crate: int = 0x0400
    prate: int = 0x0C00
    gbucket: int = 2048
    pbucket: int = 2048
    max_grant: int = 512

    def pack(self):
        return (self.crate | self.prate << 16 | self.gbucket << 32 | self.pbucket << 48
                | self.max_grant << 64)


@dataclass
class DbaRegisters:
    """Register values of the allocator, at their reset values."""
    report: int = 10
    max_frame: int = 88
    disc_period: int = 62500
    disc_len: int = 1024
    ahead_limit: int = 13335
    cycle: int = 15625
    excess: int = 15625
    disc_en: bool = False
    disc_rates: int = 0x1
    disc_len_1g: int = 1024
    report_1g: int = 52
    max_frame_1g: int = 825

    def report_tq(self, rate):
        return self.report_1g if rate == RATE_1G else self.report

    def max_frame_tq(self, rate):
        return self.max_frame_1g if rate == RATE_1G else self.max_frame

    def disc_len_tq(self, rate):
        return self.disc_len_1g if rate == RATE_1G else self.disc_len


@dataclass
class Service:
    """Service table entry of a linked LLID."""
    gen: int
    gtok: int = 0
    ptok: int = 0
    last: int = 0
    outstanding: bool = False
    leaving: bool = False
    rate: int = RATE_10G


@dataclass
class Report:
    """Report table entry."""
    gen: int = 0
    totals: list = field(default_factory=list)


@dataclass
class Grant:
    llid: int
    gen: int
    length: int                    # data plus the REPORT allowance
    data: int
    allowance: int
    largest_report: int
    rate: int = RATE_10G
    kind: int = KIND_NORMAL


def elapsed_since(now, last):
    elapsed = tq_diff(now, last)
    return ELAPSED_MAX if elapsed < 0 or elapsed > ELAPSED_MAX else elapsed


def refill(tokens, rate, bucket, elapsed):
    return min(tokens + rate * elapsed, bucket * FRAC)


def allowance_tq(gtok, ptok, excess_left, max_grant):
    return min(max_grant, gtok // FRAC + min(ptok // FRAC, excess_left))


def pick_total(totals, allowance, max_frame):
    """Largest queue-set total within the allowance, with the starvation rule."""
    fitting = [t for t in totals if 0 < t <= allowance]
    if fitting:
        return max(fitting)
    if any(t > allowance for t in totals) and allowance >= max_frame:
        return allowance
    return 0


def charge(gtok, ptok, data):
    """Tokens after a data part, guaranteed first, as (gtok, ptok, peak used)."""
    gused = min(data, gtok // FRAC)
    pused = data - gused
    return gtok - gused * FRAC, ptok - pused * FRAC, pused


def grant_is_legal(data, totals, max_grant, max_frame_tq):
    """Whether a data part can follow from a report under any allowance."""
    if data == 0:
        return True
    if data > max_grant:
        return False
    if data in totals:
        return True
    if all(t > data for t in totals if t > 0) and any(t > 0 for t in totals):
        return data >= max_frame_tq
    return False


class Allocator:
    """Polling list, tokens, excess budget and grant sizing of gep_dba."""

    def __init__(self, registers=None):
        self.p = registers or DbaRegisters()
        self.allowances = {}
        self.reports = {}
        self.links = {}
        self.ring = []
        self.visited = None
        self.retired = []
        self.excess_left = self.p.excess
        self.cycle_start = 0
        self.discovery_start = None

    # Tables

    def allowance(self, llid):
        return self.allowances.get(llid) or Allowance()

    def set_allowance(self, llid, allowance):
        self.allowances[llid] = allowance

    def report_entry(self, llid):
        return self.reports.get(llid) or Report()

    # Messages

    def register(self, llid, gen, now, rate=RATE_10G):
        if llid not in self.ring:
            behind = self.visited in self.ring
            place = self.ring.index(self.visited) + 1 if behind else len(self.ring)
            self.ring.insert(place, llid)
        self.links[llid] = Service(gen=gen, last=now, rate=rate)

    def deregister(self, llid):
        if llid in self.links:
            self.links[llid].leaving = True
        else:
            self.retired.append(llid)

    def report(self, llid, gen, totals):
        self.reports[llid] = Report(gen, list(totals))

    def window_closed(self, llid, gen):
        link = self.links.get(llid)
        if link is not None and gen == link.gen:
            link.outstanding = False

    def time_moved(self, now):
        """Local time counted on to now, with a call at every TQ it passed."""
        if tq_diff(now, self.cycle_start) >= self.p.cycle:
            self.excess_left = self.p.excess
            self.cycle_start = now

    def time_loaded(self, now):
        """Local time loaded with now, back or forward."""
        self.excess_left = self.p.excess
        self.cycle_start = now
        if self.discovery_start is not None:
            self.discovery_start = now

    # Visits

    def visit(self, llid, now):
        """Grant of one visit, or None when the link is passed by or retired."""
        link = self.links[llid]
        if link.outstanding:
            return None
        if link.leaving:
            self.unlink(llid)
            return None
        entry = self.allowance(llid)
        elapsed = elapsed_since(now, link.last)
        gtok = refill(link.gtok, entry.crate, entry.gbucket, elapsed)
        ptok = refill(link.ptok, entry.prate, entry.pbucket, elapsed)
        allowance = allowance_tq(gtok, ptok, self.excess_left, entry.max_grant)
        report = self.report_entry(llid)
        totals = report.totals if report.gen == link.gen else []
        data = pick_total(totals, allowance, self.p.max_frame_tq(link.rate))

        # Charge and write the service entry back
        link.gtok, link.ptok, pused = charge(gtok, ptok, data)
        self.excess_left -= pused
        link.last = now
        link.outstanding = True
        return Grant(llid, link.gen, data + self.p.report_tq(link.rate), data, allowance,
                     max(totals, default=0), link.rate)

    def unlink(self, llid):
        index = self.ring.index(llid)
        if self.visited == llid:
            self.visited = self.ring[index - 1] if len(self.ring) > 1 else None
        self.ring.pop(index)
        del self.links[llid]
        self.retired.append(llid)

    # Discovery and pacing

    def paced(self, timeline_end, now):
        """Whether the run-ahead limit stops the engine."""
        lead = (timeline_end - now) % TIME_MOD
        return self.p.ahead_limit < lead < 1 << 31

    def discovery(self, now):
        """Discovery grants due at a visit boundary, 10 Gb/s first, none if not due."""
        rates = [rate for rate in RATES if self.p.disc_rates >> rate & 1]
        if not self.p.disc_en or not rates:
            self.discovery_start = None
            return []
        started = self.discovery_start
        if started is not None and tq_diff(now, started) < self.p.disc_period:
            return []
        self.discovery_start = now
        return [Grant(BCAST_LLID, 0, self.p.disc_len_tq(rate), 0, 0, 0, rate, KIND_DISCOVERY)
                for rate in rates]

    def next_visit(self, now):
        """Visit links in polling order until one is granted, None if none is."""
        for _ in range(len(self.ring)):
            if not self.ring:
                break
            start = self.ring.index(self.visited) + 1 if self.visited in self.ring else 0
            llid = self.ring[start % len(self.ring)]
            self.visited = llid
            grant = self.visit(llid, now)
            if grant is not None:
                return grant
        return None


class TokenRange:
    """One link's tokens as ranges, for a bench that knows visit times only as ranges.

    A data part passes when the visit rules give it for some allowance that the
    time and excess ranges allow.
    """

    def __init__(self, entry, max_frame):
        self.entry = entry
        self.max_frame = max_frame
        self.gtok = (0, 0)
        self.ptok = (0, 0)
        self.last = None

    def register(self, earliest, latest):
        self.gtok = (0, 0)
        self.ptok = (0, 0)
        self.last = (earliest, latest)

    def elapsed(self, earliest, latest):
        shortest = max(0, tq_diff(earliest, self.last[1]))
        longest = tq_diff(latest, self.last[0])
        if longest < 0:
            return 0, ELAPSED_MAX
        return min(shortest, ELAPSED_MAX), min(longest, ELAPSED_MAX)

    def allowances(self, earliest, latest, excess):
        """Smallest and largest allowance of a visit in [earliest, latest]."""
        entry = self.entry
        shortest, longest = self.elapsed(earliest, latest)
        self.gtok = (refill(self.gtok[0], entry.crate, entry.gbucket, shortest),
                     refill(self.gtok[1], entry.crate, entry.gbucket, longest))
        self.ptok = (refill(self.ptok[0], entry.prate, entry.pbucket, shortest),
                     refill(self.ptok[1], entry.prate, entry.pbucket, longest))
        self.last = (earliest, latest)
        return (allowance_tq(self.gtok[0], self.ptok[0], excess[0], entry.max_grant),
                allowance_tq(self.gtok[1], self.ptok[1], excess[1], entry.max_grant))

    def visit(self, earliest, latest, excess, totals, data):
        """Whether the model can give data, and the allowance range it was judged in."""
        low, high = self.allowances(earliest, latest, excess)
        possible = any(pick_total(totals, allowance, self.max_frame) == data
                       for allowance in range(low, high + 1))

        # Charge the data part seen, since the next visit refills from it
        charged = data * FRAC
        glow, ghigh = self.gtok
        self.gtok = (glow - charged if glow >= charged else 0,
                     max(ghigh - charged, min(ghigh, FRAC - 1 if glow < charged else 0)))
        plow = self.ptok[0] - (data - min(data, glow // FRAC)) * FRAC
        phigh = self.ptok[1] - (data - min(data, ghigh // FRAC)) * FRAC
        self.ptok = (max(0, plow), max(0, phigh))
        return possible, (low, high)
