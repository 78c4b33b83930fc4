# Encryption reference model

import zlib
from collections import deque
from dataclasses import dataclass, field

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

BCAST_LLID = 0x7FFF
TIME_MOD = 1 << 32
SPAN_START = 12
BLOCK_BYTES = 16

CODE_RESERVED = 0
CODE_CLEAR = 1
CODE_KEY0 = 2
CODE_KEY1 = 3
PRE45_CLEAR = 0x5555
IV_CARRIED_BITS = 14
IV_MARGIN = 1024

MAX_LIFETIME = 1 << 31
SWEEP_CLOCKS = 64
SWEEP_IRQ_EXTRA = 96
EXPIRY_FIFO_DEPTH = 8
LOST_MAX = 0xFF
RETIRE_CLOCKS = 28
CFG_CLOCKS = 56
FIND_IRQ_TQ = 50
CRYPT_TX_LATENCY = 7
CRYPT_RX_DELAY = 13

# OLT register word indexes and tables
REG_STATUS = 0
REG_LIFETIME = 1
REG_CMD = 2
REG_EXPIRED = 3
REG_EXP_LOST = 4
TBL_KEY = 0
TBL_KEY_STATE = 1

OP_DISABLE = 0
OP_ENABLE = 1
OP_SWITCH = 2
OP_REFUSED = 3

# ONU register word indexes
REG_ONU_CTRL = 1
REG_ONU_LAST = 2
REG_ONU_KEYS = 4
ONU_KEY_SLOTS = (("unicast", 0), ("unicast", 1), ("broadcast", 0), ("broadcast", 1))

CTRL_DECRYPT = 1 << 0


# AES and keystream

def aes_block(key, block):
    """AES-128 encryption of one 16-byte block, FIPS-197 byte order."""
    encryptor = Cipher(algorithms.AES(bytes(key)), modes.ECB()).encryptor()
    return encryptor.update(bytes(block)) + encryptor.finalize()


def counter_block(iv_time, llid, key_index, block_index):
    block = bytearray(BLOCK_BYTES)
    block[0:4] = (iv_time % TIME_MOD).to_bytes(4, "big")
    block[4:6] = (llid & 0x7FFF).to_bytes(2, "big")
    block[6] = key_index & 1
    block[14:16] = (block_index & 0xFFFF).to_bytes(2, "big")
    return bytes(block)


def keystream(key, iv_time, llid, key_index, length):
    """The first length bytes of a frame's keystream."""
    out = bytearray()
    block_index = 0
    while len(out) < length:
        out += aes_block(key, counter_block(iv_time, llid, key_index, block_index))
        block_index += 1
    return bytes(out[:length])


def xor_span(frame, key, iv_time, llid, key_index):
    """Frame from the DA through the FCS, with bytes 12 on XORed with the keystream."""
    frame = bytes(frame)
    span = frame[SPAN_START:]
    stream = keystream(key, iv_time, llid, key_index, len(span))
    return frame[:SPAN_START] + bytes(a ^ b for a, b in zip(span, stream))


def fcs_ok(frame):
    frame = bytes(frame)
    return zlib.crc32(frame[:-4]).to_bytes(4, "little") == frame[-4:]


def blank_span(frame):
    frame = bytes(frame)
    return frame[:SPAN_START] + bytes(len(frame) - SPAN_START)


# Preamble bytes 4 and 5 (byte 5 in bits 15:8)

def pre45_encode(code, iv_time):
    return ((code & 3) << 14) | (iv_time & 0x3FFF)


def pre45_code(pre45):
    return (pre45 >> 14) & 3


def rebuild_iv(carried, local_tq):
    """IV time with low bits carried in the window t - 2^14 + 1,025 to t + 1,024."""
    top = local_tq + IV_MARGIN
    return (top - ((top - carried) % (1 << IV_CARRIED_BITS))) % TIME_MOD


def age(now, since):
    return (now - since) % TIME_MOD


# Longest lead of an announcement

TQ_CLOCKS = 5
LONGEST_FRAME_BYTES = 2004      # DA through FCS of a 2,000-byte frame
MIN_IDLE_WORDS = 3
START_TO_DA_CLOCKS = 3 + CRYPT_TX_LATENCY


def longest_stretch_words(ipg_num, ipg_den, length=LONGEST_FRAME_BYTES):
    """Largest E after a frame of length bytes, with the accumulator at its largest remainder."""
    if not ipg_num or not ipg_den:
        return 0
    step = 4 * ipg_den
    return (step - 1 + length * ipg_num) // step


def longest_delay_clocks(ipg_num, ipg_den):
    """Clocks from a live announcement to its frame's DA at the XGMII pins.

    The worst announcement comes in the clock after the sof handshake of a
    maximum frame, because a control frame that starts in the clock of the
    announcement cancels it."""
    words = (8 + LONGEST_FRAME_BYTES) // 4 + 1
    terminate = words - 1
    start = terminate + MIN_IDLE_WORDS + longest_stretch_words(ipg_num, ipg_den) + 1
    return start + START_TO_DA_CLOCKS


def longest_delay_tq(ipg_num, ipg_den):
    """Longest delay in TQ from a data frame's IV time to the TQ in which its DA leaves."""
    return -(-longest_delay_clocks(ipg_num, ipg_den) // TQ_CLOCKS)


# OLT key state

@dataclass
class Queue:
    enabled: bool = False
    active: int = 0
    activated: tuple = (0, 0)   # earliest and latest TQ at which the command ran
    expired: bool = False
    loaded: list = field(default_factory=lambda: [False, False])
    keys: list = field(default_factory=lambda: [bytes(16), bytes(16)])
    cleared: bool = True        # as after a reset or retirement, every field zero


@dataclass
class TxDecision:
    """What the OLT does with one announced frame."""

    queue: int
    llid: int
    iv_time: int
    action: str           # clear, encrypt, blank or cancelled
    key: bytes = bytes(16)
    key_index: int = 0
    either: bool = False  # expiry falls inside the activation window, either outcome stands
    offered: int = 0      # earliest TQ at which the announcement could be taken
    prior: object = None  # TQ of the announcement taken before it
    taken: object = None  # a cancelled announcement had been taken
    met_take: bool = False  # its cancel acted in the clock of its take

    @property
    def pre45(self):
        if self.action == "encrypt":
            return pre45_encode(CODE_KEY0 + self.key_index, self.iv_time)
        return PRE45_CLEAR

    def frame_out(self, frame):
        if self.action == "encrypt":
            return xor_span(frame, self.key, self.iv_time, self.llid, self.key_index)
        if self.action == "blank":
            return blank_span(frame)
        return bytes(frame)


class OltCrypt:
    """Key table, key state, commands, expiry and retirement of the OLT."""

    def __init__(self, llids):
        self.llids = llids
        self.reset()

    def reset(self):
        self.queues = [Queue() for _ in range(self.llids + 1)]
        self.lifetime = MAX_LIFETIME
        self.fifo = deque()
        self.lost = 0
        self.lost_total = 0
        self.pushed = []
        self.last_taken = None
        self.youngest = None
        self.cancel_clock = None

    def queue_of(self, llid):
        return self.llids if llid == BCAST_LLID else llid

    # Announcements

    def take_time(self, tq):
        """TQ at which an announcement offered in TQ tq is taken, one per TQ."""
        # A held announcement runs at most a few TQ ahead, so a larger lead is a step of the time
        if self.last_taken is not None and age(self.last_taken, tq) < 16:
            tq = (self.last_taken + 1) % TIME_MOD
        self.last_taken = tq
        return tq

    def announce(self, llid, tq, phase=None, decide=True):
        """Take an announcement made at TQ tq and phase; decide its frame now or through decide()."""
        offered = tq
        if phase is not None and self.cancel_clock == (tq, phase):
            # An announcement in the clock of a cancel is taken a clock later at the earliest
            offered = (tq + 1) % TIME_MOD if phase == 4 else tq
        prior = self.last_taken
        iv_time = self.take_time(offered)
        queue = self.queue_of(llid)
        decision = TxDecision(queue, llid, iv_time, "clear", offered=offered, prior=prior)
        self.youngest = decision
        if decide:
            self.decide(decision)
        return decision

    def decide(self, decision):
        """Read the key state of a taken announcement, unless it was cancelled first."""
        state = self.queues[decision.queue]
        if decision.action == "cancelled" or not state.enabled:
            return decision
        found = self.check_age(decision.queue, decision.iv_time)
        decision.key = state.keys[state.active]
        decision.key_index = state.active
        if found is None:
            decision.either = True
        decision.action = "blank" if state.expired else "encrypt"
        return decision

    def cancel(self, tq, phase):
        """Cancel in the clock at TQ tq and phase. Returns the announcement it cancels."""
        self.cancel_clock = (tq, phase)
        target, self.youngest = self.youngest, None
        if target is None:
            return None
        target.action = "cancelled"

        # Act a clock later, and give back the TQ of one still held
        effect = ((tq + 1) % TIME_MOD, 0) if phase == 4 else (tq, phase + 1)
        if target.iv_time == target.offered:
            target.taken = True
        elif effect == (target.iv_time, 0):
            # A cancel from phase 4 meets the take of the held announcement and wins, freeing its TQ
            target.taken = False
            target.met_take = True
        else:
            target.taken = effect[0] == target.iv_time or age(target.iv_time, effect[0]) >= 16
        if target.taken is False:
            self.last_taken = target.prior
        return target

    def check_age(self, queue, now):
        """Mark an expired key. True or False, or None where the activation window straddles it."""
        state = self.queues[queue]
        if not state.enabled:
            return False
        if state.expired:
            return True
        early, late = state.activated
        oldest = age(now, early) >= self.lifetime
        youngest = age(now, late) >= self.lifetime
        if youngest:
            self.expire(queue)
            return True
        return None if oldest else False

    def expire(self, queue):
        self.queues[queue].expired = True
        if len(self.fifo) < EXPIRY_FIFO_DEPTH:
            self.fifo.append(queue)
            self.pushed.append(queue)
        else:
            self.lost = min(self.lost + 1, LOST_MAX)
            self.lost_total += 1

    def sweep(self, now):
        """Expire every key whose age has reached the lifetime, as the sweep would."""
        for queue in range(self.llids + 1):
            self.check_age(queue, now)

    # Configuration accesses, each returning (ok, read data)

    def key_write(self, index, key):
        queue, slot = index >> 1, index & 1
        if queue > self.llids:
            return False, 0
        state = self.queues[queue]
        if state.enabled and state.active == slot:
            return False, 0
        state.keys[slot] = bytes(key)
        state.loaded[slot] = True
        return True, 0

    def key_read(self, index):
        return (index >> 1) <= self.llids, 0

    def key_state(self, queue):
        state = self.queues[queue]
        return (state.activated[0] | (int(state.enabled) << 32) | (state.active << 33)
                | (int(state.expired) << 34) | (int(state.loaded[0]) << 35)
                | (int(state.loaded[1]) << 36))

    def command(self, queue, op, slot, now, now_late=None):
        now_late = now if now_late is None else now_late
        if queue > self.llids or op == OP_REFUSED:
            return False, 0
        state = self.queues[queue]
        if op == OP_DISABLE:
            state.enabled = False
            return True, 0
        if op == OP_ENABLE and state.enabled:
            return False, 0
        if op == OP_SWITCH and not state.enabled:
            return False, 0
        if not state.loaded[slot]:
            return False, 0
        state.enabled = True
        state.cleared = False
        state.active = slot
        state.loaded[slot] = False
        state.expired = False
        state.activated = (now % TIME_MOD, now_late % TIME_MOD)
        return True, 0

    def command_word(self, queue, op, slot=0):
        return (queue & 0x3FF) | ((op & 3) << 16) | ((slot & 1) << 20)

    def write_lifetime(self, value):
        if value == 0 or value > MAX_LIFETIME:
            return False, 0
        self.lifetime = value
        return True, 0

    def read_register(self, index):
        if index == REG_STATUS:
            return True, 1 | (self.enabled_count() << 16)
        if index == REG_LIFETIME:
            return True, self.lifetime
        if index == REG_EXPIRED:
            return True, ((1 << 31) | self.fifo.popleft()) if self.fifo else 0
        if index == REG_EXP_LOST:
            lost, self.lost = self.lost, 0
            return True, lost
        return index == REG_CMD, 0

    def write_register(self, index, value, now=0, now_late=None):
        if index == REG_LIFETIME:
            return self.write_lifetime(value)
        if index == REG_CMD:
            return self.command(value & 0x3FF, (value >> 16) & 3, (value >> 20) & 1, now, now_late)
        return False, 0

    def enabled_count(self):
        return sum(1 for state in self.queues if state.enabled)

    def any_enabled(self):
        return self.enabled_count() > 0

    def retire(self, llid):
        self.queues[self.queue_of(llid)] = Queue()


# ONU decryption

@dataclass
class RxDecision:
    action: str           # pass, decrypt or discard
    frame: bytes
    pre45: int
    key_class: str = ""
    key_index: int = 0
    iv_time: int = 0
    irq: bool = False


class OnuCrypt:
    """ONU registers, keys and the decryption rules."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ctrl = 0
        self.keys = {slot: bytearray(16) for slot in ONU_KEY_SLOTS}
        self.last = {"unicast": None, "broadcast": None}

    def enabled(self, key_class, index):
        bit = (1 if key_class == "unicast" else 3) + index
        return bool((self.ctrl >> bit) & 1)

    def write_register(self, index, value):
        if index == REG_ONU_CTRL:
            self.ctrl = value & 0x1F
        elif REG_ONU_KEYS <= index < REG_ONU_KEYS + 16:
            slot, word = divmod(index - REG_ONU_KEYS, 4)
            self.keys[ONU_KEY_SLOTS[slot]][4 * word:4 * word + 4] = (value & 0xFFFFFFFF).to_bytes(4, "big")
        else:
            return False, 0
        return True, 0

    def read_register(self, index):
        if index == 0:
            return True, 1
        if index == REG_ONU_CTRL:
            return True, self.ctrl
        if index == REG_ONU_LAST:
            value = 0
            for shift, key_class in ((0, "unicast"), (8, "broadcast")):
                if self.last[key_class] is not None:
                    value |= (self.last[key_class] | 2) << shift
            return True, value
        return REG_ONU_KEYS <= index < REG_ONU_KEYS + 16, 0

    def set_key(self, key_class, index, key):
        self.keys[(key_class, index)][:] = bytes(key)

    def deregister(self):
        self.ctrl &= ~0x6

    def receive(self, frame, pre45, mode, llid, local_tq, rejected=False):
        frame = bytes(frame)
        if not (self.ctrl & CTRL_DECRYPT) or rejected:
            return RxDecision("pass", frame, pre45)
        code = pre45_code(pre45)
        if code == CODE_CLEAR:
            return RxDecision("pass", frame, pre45)
        if code == CODE_RESERVED:
            return RxDecision("discard", b"", pre45)
        key_class = "broadcast" if mode else "unicast"
        index = code - CODE_KEY0
        if not self.enabled(key_class, index):
            return RxDecision("discard", b"", pre45, key_class, index)
        iv_time = rebuild_iv(pre45 & 0x3FFF, local_tq)
        out = xor_span(frame, self.keys[(key_class, index)], iv_time, llid, index)
        irq = self.last[key_class] != index
        self.last[key_class] = index
        return RxDecision("decrypt", out, PRE45_CLEAR, key_class, index, iv_time, irq)
