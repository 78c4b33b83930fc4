# Host counter table reference model

from collections import deque
from dataclasses import dataclass

EVENTS_BITS = 24
BYTES_BITS = 40
EVENTS_MOD = 1 << EVENTS_BITS
BYTES_MOD = 1 << BYTES_BITS
COUNTER_IDS = 32
GLOBAL_LLID = 0x7FFF
EVENT_FIFO_DEPTH = 4
OVERFLOW_DEPTH = 16


@dataclass(frozen=True)
class Wrap:
    llid: int
    cnt_id: int
    events: bool
    nbytes: bool

    def word(self):
        return (1 << 31) | (self.nbytes << 25) | (self.events << 24) | (self.cnt_id << 16) | self.llid

    @staticmethod
    def decode(word):
        return Wrap((word & 0x7FFF), (word >> 16) & 0x1F, bool(word >> 24 & 1), bool(word >> 25 & 1))


def pack(events, nbytes):
    return (events % EVENTS_MOD) | (nbytes % BYTES_MOD) << EVENTS_BITS


def unpack(word):
    return word % EVENTS_MOD, (word >> EVENTS_BITS) % BYTES_MOD


class CounterTable:
    """Counter words, unit event FIFOs, the round-robin arbiter and the overflow FIFO.

    One call to step() is one pipeline slot. A table access given to step() takes
    the slot ahead of the waiting events, and otherwise the arbiter serves one event.
    """

    def __init__(self, llids, units):
        self.llids = llids
        self.units = sorted(units)
        self.words = {}
        self.fifos = {unit: deque() for unit in self.units}
        self.last_unit = None
        self.overflow = deque()
        self.wrap_flag = False
        self.lost_flag = False
        self.lost_wraps = 0
        self.fifo_overruns = 0
        self.served = []

    # Addressing
    def row(self, llid):
        return llid if llid < self.llids else self.llids

    def report_llid(self, row):
        return row if row < self.llids else GLOBAL_LLID

    def index(self, row, cnt_id):
        return row * COUNTER_IDS + cnt_id

    def valid_index(self, index):
        return 0 <= index < (self.llids + 1) * COUNTER_IDS

    def get(self, row, cnt_id):
        return self.words.get((row, cnt_id), (0, 0))

    # Event side
    def post(self, unit, llid, cnt_id, amount):
        fifo = self.fifos[unit]
        if len(fifo) >= EVENT_FIFO_DEPTH:
            self.fifo_overruns += 1
        fifo.append((unit, llid, cnt_id, amount))

    def pending(self):
        return sum(len(fifo) for fifo in self.fifos.values())

    def arbitrate(self):
        waiting = [unit for unit in self.units if self.fifos[unit]]
        if not waiting:
            return None
        if self.last_unit is not None:
            later = [unit for unit in waiting if unit > self.last_unit]
            if later:
                waiting = later
        self.last_unit = waiting[0]
        return self.fifos[waiting[0]].popleft()

    def step(self, access=None):
        if access is not None:
            return access()
        event = self.arbitrate()
        if event is not None:
            self.count(*event)
        return event

    def drain(self):
        while self.pending():
            self.step()

    def count(self, unit, llid, cnt_id, amount):
        row = self.row(llid)
        events, nbytes = self.get(row, cnt_id)
        events_wrap = events + 1 >= EVENTS_MOD
        bytes_wrap = nbytes + amount >= BYTES_MOD
        self.words[(row, cnt_id)] = ((events + 1) % EVENTS_MOD, (nbytes + amount) % BYTES_MOD)
        self.served.append((unit, row, cnt_id, amount))
        if events_wrap or bytes_wrap:
            self.post_wrap(Wrap(self.report_llid(row), cnt_id, events_wrap, bytes_wrap))

    def post_wrap(self, wrap):
        if len(self.overflow) >= OVERFLOW_DEPTH:
            self.lost_flag = True
            self.lost_wraps += 1
            return
        self.overflow.append(wrap)
        self.wrap_flag = True

    # Software side
    def table_write(self, index, word):
        if not self.valid_index(index):
            return False
        row, cnt_id = divmod(index, COUNTER_IDS)
        self.words[(row, cnt_id)] = unpack(word)
        return True

    def table_read(self, index):
        if not self.valid_index(index):
            return None
        row, cnt_id = divmod(index, COUNTER_IDS)
        return pack(*self.get(row, cnt_id))

    def pop_overflow(self):
        if not self.overflow:
            return 0
        return self.overflow.popleft().word()

    def overflow_level(self):
        return len(self.overflow)


def cut_candidates(start, amounts, write=None):
    """Words a counter can hold around one table access among its own events.

    amounts are the counter's events in service order and start its word before
    them. For a read, entry k is the word seen with the first k events counted.
    For a write, entry k is the final word with the first k events before the write.
    """
    events, nbytes = start
    candidates = []
    if write is None:
        for k in range(len(amounts) + 1):
            candidates.append(pack(events + k, nbytes + sum(amounts[:k])))
    else:
        write_events, write_bytes = write
        for k in range(len(amounts) + 1):
            rest = amounts[k:]
            candidates.append(pack(write_events + len(rest), write_bytes + sum(rest)))
    return candidates
