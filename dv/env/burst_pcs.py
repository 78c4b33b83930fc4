# Burst-mode PCS model

import random
import zlib

from model.gep_model.rs import xgmii_preamble

IDLE = 0x07
START = 0xFB
TERM = 0xFD
ERROR = 0xFE
IDLE_WORD = (0x07070707, 0xF)
ERROR_WORD = (0xFEFEFEFE, 0xF)


def fcs(frame):
    return zlib.crc32(frame).to_bytes(4, "little")


def pack_word(lanes):
    """Four (byte, is_control) lanes to a (data, ctrl) word, lane 0 low."""
    data = ctrl = 0
    for i, (byte, is_ctrl) in enumerate(lanes):
        data |= byte << (8 * i)
        ctrl |= (1 if is_ctrl else 0) << i
    return data, ctrl


def frame_words(frame, llid, mode=0, with_fcs=True, gap_bytes=12):
    """XGMII words of one frame (DA first, no FCS) with its gap after it."""
    body = frame + fcs(frame) if with_fcs else frame
    pre = xgmii_preamble(mode, llid)
    lanes = [(START, True)] + [(b, False) for b in pre[1:]] + [(b, False) for b in body]
    lanes.append((TERM, True))
    idle_after = max(0, gap_bytes - 1)
    lanes += [(IDLE, True)] * idle_after
    while len(lanes) % 4:
        lanes.append((IDLE, True))
    return [pack_word(lanes[i:i + 4]) for i in range(0, len(lanes), 4)]


def frame_span(frame_bytes_with_fcs):
    """Words from the Start to the Terminate of one frame."""
    return (8 + frame_bytes_with_fcs + 1 + 3) // 4


def frame_clocks(frame_bytes_with_fcs, gap_bytes=12):
    """Clocks one frame with its gap takes in a burst."""
    lanes = 8 + frame_bytes_with_fcs + max(1, gap_bytes)
    return (lanes + 3) // 4


def word_has_frame_byte(word):
    data, ctrl = word
    for i in range(4):
        if not ctrl & (1 << i):
            return True
        if (data >> (8 * i)) & 0xFF in (START, TERM):
            return True
    return False


class Burst:
    def __init__(self, source, arrival, words, tag=None):
        self.source = source
        self.arrival = arrival          # clock at the OLT receiver, light on
        self.words = words
        self.tag = tag
        self.collided = False
        self.lost_frame_bytes = 0
        self.lost_cycles = set()

    def frame_lost(self, arrival, frame_bytes_with_fcs):
        """A frame starting at this clock lost a word to a collision or to the lock time."""
        return any(cycle in self.lost_cycles
                   for cycle in range(arrival, arrival + frame_span(frame_bytes_with_fcs)))

    @property
    def end(self):
        return self.arrival + len(self.words)


class BurstPcs:
    """Joins bursts onto one receive stream.

    Light from two bursts in one clock garbles both, so those clocks carry
    error characters. Each burst that starts after darkness costs the receiver
    lock_clocks before it delivers bytes, and anything sent then is lost.
    """

    def __init__(self, lock_clocks=40, noise=0.002, rng=None, log=None):
        self.lock_clocks = lock_clocks
        self.noise = noise
        self.rng = rng or random.Random(1)
        self.log = log
        self.slots = {}
        self.bursts = []
        self.collisions = 0
        self.collision_pairs = []
        self.lost_frame_bytes = 0
        self.lost_bursts = []
        self.locked_until = -1
        self.light_until = -1

    def submit(self, burst):
        self.bursts.append(burst)
        for offset, word in enumerate(burst.words):
            cycle = burst.arrival + offset
            other = self.slots.get(cycle)
            if other is None:
                self.slots[cycle] = (burst, word)
                continue
            if other[0] is not None and not burst.collided:
                self.collision_pairs.append((other[0], burst, cycle))
            for victim in (other[0], burst):
                if victim is None:
                    continue
                victim.lost_cycles.add(cycle)
                if not victim.collided:
                    victim.collided = True
                    self.collisions += 1
            self.slots[cycle] = (None, ERROR_WORD)

    def word_at(self, cycle):
        """Word on the receive pins at this clock."""
        slot = self.slots.pop(cycle, None)
        if slot is None:
            if self.noise and self.rng.random() < self.noise:
                if self.rng.random() < 0.5:
                    return ERROR_WORD
                return self.rng.getrandbits(32), 0
            return IDLE_WORD
        burst, word = slot
        if cycle > self.light_until:
            self.locked_until = cycle + self.lock_clocks
        self.light_until = cycle + 1
        if cycle < self.locked_until:
            if word_has_frame_byte(word):
                self.lost_frame_bytes += 4
                if burst is not None:
                    burst.lost_frame_bytes += 4
                    burst.lost_cycles.add(cycle)
                    if burst not in self.lost_bursts:
                        self.lost_bursts.append(burst)
            return IDLE_WORD
        return word

    def prune(self, cycle):
        self.bursts = [b for b in self.bursts if b.end + 100000 > cycle]
