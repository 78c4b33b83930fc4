# Allocator reference model

from dataclasses import dataclass, field

from model.mpcp import tq_diff

FRAC = 1 << 16                     # tokens are 16.16 fixed point, rates 0.16
ELAPSED_MAX = 0xFFFF               # largest elapsed time a visit refills for


@dataclass
class DbaParams:
    report_allowance: int = 8      # TQ added to every grant for the REPORT
    max_grant: int = 4000          # TQ of data per grant
    max_frame_tq: int = 78         # one 1,518-byte frame with preamble and gap
    cycle_tq: int = 15625          # 250 us


@dataclass
class LinkService:
    gen: int = 0
    committed_rate: float = 0.0    # TQ of grant per TQ of time
    peak_rate: float = 0.0
    committed_bucket: int = 0
    peak_bucket: int = 0
    committed_tokens: float = 0.0
    peak_tokens: float = 0.0
    last_visit: int = 0
    outstanding: bool = False
    report_gen: int = -1
    report_totals: list = field(default_factory=list)
    max_grant: int = None


@dataclass
class DbaGrant:
    llid: int
    gen: int
    data: int                      # TQ sized from the report
    length: int                    # data plus the REPORT allowance


def pick_total(totals, allowance, max_frame_tq):
    """Largest queue-set total within the allowance, with the starvation rule.

    When every reported total is above the allowance the allowance itself is
    granted once it holds a maximum frame, so a deep queue is still served.
    """
    fitting = [t for t in totals if 0 < t <= allowance]
    if fitting:
        return max(fitting)
    if any(t > allowance for t in totals) and allowance >= max_frame_tq:
        return allowance
    return 0


class DbaModel:
    """Limited-service interleaved polling over the registered links."""

    def __init__(self, params=None):
        self.params = params or DbaParams()
        self.links = {}
        self.order = []
        self.cursor = 0
        self.cycle_used = 0
        self.cycle_start = 0

    # Link events

    def register(self, llid, gen, now, **allowance):
        link = LinkService(gen=gen, last_visit=now, **allowance)
        link.committed_tokens = link.committed_bucket
        link.peak_tokens = link.peak_bucket
        self.links[llid] = link
        if llid not in self.order:
            self.order.append(llid)

    def deregister(self, llid):
        self.links.pop(llid, None)
        if llid in self.order:
            self.order.remove(llid)

    def report(self, llid, gen, totals):
        link = self.links.get(llid)
        if link is None or link.gen != gen:
            return False
        link.report_gen = gen
        link.report_totals = list(totals)
        return True

    def window_closed(self, llid, gen):
        link = self.links.get(llid)
        if link is not None and link.gen == gen:
            link.outstanding = False

    # Visit

    def refill(self, link, now):
        elapsed = max(0, tq_diff(now, link.last_visit))
        link.committed_tokens = min(link.committed_bucket,
                                    link.committed_tokens + link.committed_rate * elapsed)
        link.peak_tokens = min(link.peak_bucket, link.peak_tokens + link.peak_rate * elapsed)
        link.last_visit = now

    def allowance(self, link, excess_left):
        cap = link.max_grant if link.max_grant is not None else self.params.max_grant
        extra = min(link.peak_tokens, max(0, excess_left))
        return int(min(link.committed_tokens + extra, cap))

    def visit(self, llid, now):
        link = self.links.get(llid)
        if link is None or link.outstanding:
            return None
        if tq_diff(now, self.cycle_start) >= self.params.cycle_tq:
            self.cycle_start = now
            self.cycle_used = 0
        self.refill(link, now)
        excess_left = self.params.cycle_tq - self.cycle_used
        totals = link.report_totals if link.report_gen == link.gen else []
        data = pick_total(totals, self.allowance(link, excess_left), self.params.max_frame_tq)

        # Charge committed tokens first, then peak
        from_committed = min(data, link.committed_tokens)
        link.committed_tokens -= from_committed
        link.peak_tokens -= data - from_committed
        link.report_totals = []
        link.outstanding = True
        length = data + self.params.report_allowance
        self.cycle_used += length
        return DbaGrant(llid, link.gen, data, length)

    def next_visit(self, now):
        """Visit links in polling order until one grants; None if none can."""
        for _ in range(len(self.order)):
            llid = self.order[self.cursor % len(self.order)]
            self.cursor += 1
            grant = self.visit(llid, now)
            if grant is not None:
                return grant
        return None


def grant_is_legal(data, totals, max_grant, max_frame_tq):
    """Whether a granted data length can follow from a report.

    Either a reported total no larger than the maximum grant, nothing, or the
    starvation rule's allowance when no total fits.
    """
    if data == 0:
        return True
    if data > max_grant:
        return False
    if data in totals:
        return True
    if all(t > data for t in totals if t > 0) and any(t > 0 for t in totals):
        return data >= max_frame_tq
    return False


# Register-exact rules of one visit, in the unit's own fixed point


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
    ahead_limit: int = 13304
    cycle: int = 15625
    excess: int = 15625


@dataclass
class LinkTokens:
    gen: int
    gtok: int = 0
    ptok: int = 0
    last: int = 0
    outstanding: bool = False
    leaving: bool = False
    report_gen: int = 0
    totals: list = field(default_factory=list)
    allowance: Allowance = field(default_factory=Allowance)


class TokenAllocator:
    """Per-link tokens, excess budget and grant sizing of one visit."""

    def __init__(self, registers=None):
        self.p = registers or DbaRegisters()
        self.links = {}
        self.excess_left = self.p.excess
        self.cycle_start = 0

    def register(self, llid, gen, now):
        allowance = self.links[llid].allowance if llid in self.links else Allowance()
        self.links[llid] = LinkTokens(gen=gen, last=now, allowance=allowance)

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
        data = pick_total(totals, allowance, self.p.max_frame)
        gused = min(data, gwhole)
        pused = data - gused
        link.gtok = gtok - gused * FRAC
        link.ptok = ptok - pused * FRAC
        self.excess_left -= pused
        link.last = now
        link.outstanding = True
        return data + self.p.report, data, allowance, max(totals, default=0)
