# Host counter table reference model

from collections import deque
from dataclasses import dataclass
from itertools import product

EVENTS_BITS = 24
BYTES_BITS = 40
EVENTS_MOD = 1 << EVENTS_BITS
BYTES_MOD = 1 << BYTES_BITS
COUNTER_IDS = 32
GLOBAL_IDS = 64
LAST_COUNTED_ID = 34
GLOBAL_LLID = 0x7FFF
EVENT_FIFO_DEPTH = 4
OVERFLOW_DEPTH = 16
SLOT_CYCLES = 2
LOST_MAX = 0xFFFF


@dataclass(frozen=True)
class Wrap:
    llid: int
    cnt_id: int
    events: bool
    nbytes: bool

    def word(self):
        flags = self.nbytes << 25 | self.events << 24
        return 1 << 31 | flags | self.cnt_id << 16 | self.llid

    @staticmethod
    def decode(word):
        return Wrap(word & 0x7FFF, word >> 16 & 0x3F, bool(word >> 24 & 1), bool(word >> 25 & 1))


def pack(events, nbytes):
    return (events % EVENTS_MOD) | (nbytes % BYTES_MOD) << EVENTS_BITS


def unpack(word):
    return word % EVENTS_MOD, (word >> EVENTS_BITS) % BYTES_MOD


class CounterTable:
    """Counter words, unit event FIFOs, the round-robin arbiter and the overflow FIFO.

    tick() is called once per clk cycle with its number, before the events
    presented in that cycle are posted. Every cycle whose number modulo
    SLOT_CYCLES equals phase is an issue slot, in which a table access given to
    tick() wins over the waiting events.
    """

    def __init__(self, llids, units, phase=0):
        self.llids = llids
        self.units = sorted(units)
        self.phase = phase
        self.words = {}
        self.fifos = {unit: deque() for unit in self.units}
        self.last_unit = None
        self.overflow = deque()
        self.wrap_flag = False
        self.lost_flag = False
        self.lost_wraps = 0
        self.lost_events = 0
        self.lost_units = set()

    # Addressing
    def row(self, llid, cnt_id=0):
        """Row of an event: its LLID's, or the global row for other LLIDs and global ids."""
        return llid if llid < self.llids and cnt_id < COUNTER_IDS else self.llids

    def report_llid(self, row):
        return row if row < self.llids else GLOBAL_LLID

    def index(self, row, cnt_id):
        return row * COUNTER_IDS + cnt_id

    def index_limit(self):
        return self.llids * COUNTER_IDS + GLOBAL_IDS

    def valid_index(self, index):
        return 0 <= index < self.index_limit()

    def key(self, index):
        """(row, id) of a table index, the global row taking ids 0 to 63."""
        if index < self.llids * COUNTER_IDS:
            return divmod(index, COUNTER_IDS)
        return self.llids, index - self.llids * COUNTER_IDS

    def keys(self):
        return [self.key(index) for index in range(self.index_limit())]

    def get(self, row, cnt_id):
        return self.words.get((row, cnt_id), (0, 0))

    # Event side
    def post(self, unit, llid, cnt_id, amount):
        if cnt_id > LAST_COUNTED_ID:
            return True
        fifo = self.fifos[unit]
        if len(fifo) >= EVENT_FIFO_DEPTH:
            self.lost_events += 1
            self.lost_units.add(unit)
            return False
        fifo.append((unit, llid, cnt_id, amount))
        return True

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

    def tick(self, cycle, access=None):
        if cycle % SLOT_CYCLES != self.phase:
            return None
        if access is not None:
            return access()
        event = self.arbitrate()
        if event is not None:
            self.count(*event)
        return event

    def drain(self):
        while self.pending():
            self.tick(self.phase)

    def count(self, unit, llid, cnt_id, amount):
        row = self.row(llid, cnt_id)
        events, nbytes = self.get(row, cnt_id)
        events_wrap = events + 1 >= EVENTS_MOD
        bytes_wrap = nbytes + amount >= BYTES_MOD
        self.words[(row, cnt_id)] = ((events + 1) % EVENTS_MOD, (nbytes + amount) % BYTES_MOD)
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
        self.words[self.key(index)] = unpack(word)
        return True

    def table_read(self, index):
        if not self.valid_index(index):
            return None
        return pack(*self.get(*self.key(index)))

    def read_lost(self):
        word = min(self.lost_events, LOST_MAX)
        for unit in self.lost_units:
            word |= 1 << (16 + unit)
        self.lost_events = 0
        self.lost_units = set()
        return word

    def pop_overflow(self):
        if not self.overflow:
            return 0
        return self.overflow.popleft().word()

    def overflow_level(self):
        return len(self.overflow)


def access_outcomes(start, streams, write=None):
    """Words a counter can hold around one table access among its own events.

    streams holds one list of amounts per unit, in that unit's order, so any
    prefix of each list can have entered ahead of the access. start is the word
    before the first of them. A read returns start plus the prefixes, and a
    write leaves the written word plus everything after the prefixes. The
    result maps each word to the prefix lengths that give it.
    """
    outcomes = {}
    for cuts in product(*(range(len(amounts) + 1) for amounts in streams)):
        if write is None:
            events, nbytes = start
            taken = [amounts[:cut] for amounts, cut in zip(streams, cuts)]
        else:
            events, nbytes = write
            taken = [amounts[cut:] for amounts, cut in zip(streams, cuts)]
        count = sum(len(part) for part in taken)
        total = sum(sum(part) for part in taken)
        outcomes.setdefault(pack(events + count, nbytes + total), []).append(cuts)
    return outcomes
