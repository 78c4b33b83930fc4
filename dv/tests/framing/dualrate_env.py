"""Dual-rate receive bench and model for the gep_mac and gep_rs wrapper."""

import math
from collections import deque, namedtuple

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from framing_env import (
    CLK_NS, CNT_MAC_RX_DATA, CNT_MAC_RX_FCS_ERR, CNT_MAC_RX_OVERSIZE, CNT_MAC_RX_RUNT,
    CNT_RS_CRC8_DISCARD, CNT_RS_LLID_DISCARD,
    CNT_RS_SLD_DISCARD, ERROR, IDLE, LLID_BCAST, START, TERM, FramingEnv, drive_idle_inputs, fcs,
)
from model.gep_model.rs import ACCEPT, CRC8_DISCARD, LLID_REJECT, OLT, SLD_DISCARD, RsReceiver

CLK_PS = round(CLK_NS * 1000)
GMII_PS = 8000
RATE_10G = 0
RATE_1G = 1
RX_LATENCY = 9
MAX_FRAME = 2000
LANES = 4
PACKER_WRITE_EDGES = 4
RESET_EDGES = 2
INFINITE = float("inf")
IDLE_WORD = (0x07070707, 0xF)
CUT_WORD = (0x070707FE, 0xF)

CNT_RS_RX_CUT = 32
CNT_RS_FALSE_CARRIER = 33

RS_BURST_GAP_1G = 0x008
RS_RX_PATH = 0x00C

Byte = namedtuple("Byte", "dv er data")


def now_ps():
    return round(get_sim_time("ps"))


def peek(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


# GMII byte streams

def gmii_idle(count, rng=None):
    """Normal inter-frame bytes, RXD left random where a generator is given."""
    return [Byte(0, 0, rng.randrange(256) if rng else 0) for _ in range(count)]


def gmii_carrier(count):
    """False carrier, RXD = 0x0E as Clause 35 encodes it."""
    return [Byte(0, 1, 0x0E) for _ in range(count)]


def gmii_frame(line, errors=()):
    """One frame from its first preamble byte (the one that becomes the Start) to the FCS."""
    return [Byte(1, int(index in errors), byte) for index, byte in enumerate(line)]


def frame_line(preamble, frame, good_fcs=True):
    """Line bytes of one frame: the preamble (byte 1 first), the frame and its FCS."""
    body = list(frame) + list(fcs(frame))
    if not good_fcs:
        body[-1] ^= 0xFF
    return list(preamble) + body


def lanes(data, ctrl):
    return [((data >> (8 * lane)) & 0xFF, (ctrl >> lane) & 1) for lane in range(LANES)]


def pack(octets):
    data = ctrl = 0
    for lane, (byte, is_ctrl) in enumerate(octets):
        data |= byte << (8 * lane)
        ctrl |= is_ctrl << lane
    return data, ctrl


def word_text(word):
    if word is None:
        return "none"
    return f"{word[0]:08x}/{word[1]:x}"


class DualRateEnv(FramingEnv):
    """Both receive paths of tb_mac_rs: XGMII words, a GMII byte source and the receive select.

    gmii_rx_clk has a rising edge gmii_offset_ps after a clk rising edge, so every
    GMII edge sits 0.2 ns, 1.4 ns, 1.8 ns or 3.0 ns after a clk edge and never on one.
    """

    def __init__(self, dut, gmii_offset_ps=200):
        super().__init__(dut)
        assert gmii_offset_ps in (200, 1400), "the GMII clock runs at one of the two phases"
        self.gmii_offset_ps = gmii_offset_ps
        self.r0 = None
        self.valid = {}
        self.rxd = {}
        self.rxc = {}
        self.meta = {}
        self.edges = []
        self.gmii_bytes = deque()
        self.actions = {}
        self.pulses = []
        self.levels = {"gmii_rx_rst_n": [(0, 0)], "rst_n": [(0, 0)], "core_ready": [(0, 0)]}
        self.core_resets = []

    async def start(self, link_enabled=0, onu_llid=LLID_BCAST, onu_registered=0, tx_delay=0,
                    decrypt_en=0):
        dut = self.dut
        drive_idle_inputs(dut, link_enabled, onu_llid, onu_registered, tx_delay, decrypt_en)

        # Arm the assertions with a falling reset edge before the clocks start
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        await Timer(self.gmii_offset_ps, unit="ps")
        cocotb.start_soon(Clock(dut.gmii_rx_clk, GMII_PS, unit="ps").start())
        cocotb.start_soon(self._gmii_driver())
        dut._log.info(f"gmii_rx_clk rises {self.gmii_offset_ps} ps after a clk edge")

        # Release the core reset, then the GMII reset, then report the core ready
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self._level("rst_n", 1)
        for _ in range(8):
            await FallingEdge(dut.clk)
        assert peek(dut.rs_init_done) == 1, "gep_rs did not finish initialization"
        assert peek(dut.mac_init_done) == 1, "gep_mac did not finish initialization"
        self._level("gmii_rx_rst_n", 1)
        await FallingEdge(dut.clk)
        self._level("core_ready", 1)
        ready = now_ps()
        await FallingEdge(dut.clk)
        cocotb.start_soon(self._tick())

        # Wait until the GMII side is out of reset, so the first byte queued is taken
        while not self.edges or self.edges[-1][0] <= ready + RESET_EDGES * GMII_PS:
            await FallingEdge(dut.clk)

    def _level(self, name, value):
        getattr(self.dut, name).value = value
        self.levels[name].append((now_ps(), value))

    # Scheduled actions, run at the falling edge of their cycle before the inputs are set

    def at(self, cycle, action):
        assert cycle > self.cycle, f"cycle {cycle} is already past (now {self.cycle})"
        self.actions.setdefault(cycle, []).append(action)

    def pulse(self, rate, cycle=None):
        """An rx_sel pulse naming a path, in the given cycle or the next one."""
        cycle = self.cycle + 1 if cycle is None else cycle

        def fire():
            self.dut.rx_sel_valid.value = 1
            self.dut.rx_sel_rate.value = rate
            self.pulses.append((self.cycle, rate))

        def clear():
            self.dut.rx_sel_valid.value = 0

        self.at(cycle, fire)
        self.at(cycle + 1, clear)
        return cycle

    def gmii_reset(self, cycle, length):
        """Assert gmii_rx_rst_n in the given cycle and release it length cycles later."""
        self.at(cycle, lambda: self._level("gmii_rx_rst_n", 0))
        self.at(cycle + length, lambda: self._level("gmii_rx_rst_n", 1))

    def core_reset(self, cycle, length, ready_after):
        """Core reset for length cycles, then core_ready ready_after cycles after the release."""

        def enter():
            self._level("rst_n", 0)
            self._level("core_ready", 0)
            self.core_resets.append(self.cycle)
            self.rx_words.clear()
            self.tx_frames.clear()
            self.tx_beats = None

        self.at(cycle, enter)
        self.at(cycle + length, lambda: self._level("rst_n", 1))
        self.at(cycle + length + ready_after, lambda: self._level("core_ready", 1))

    # Drivers and sampling

    async def _gmii_driver(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.gmii_rx_clk)
            item = self.gmii_bytes.popleft() if self.gmii_bytes else Byte(0, 0, 0)
            dut.gmii_rx_dv.value = item.dv
            dut.gmii_rx_er.value = item.er
            dut.gmii_rxd.value = item.data
            self.edges.append((now_ps() + GMII_PS // 2, item))

    def gmii(self, items):
        """Queue GMII bytes; returns the index of the first one in the byte stream."""
        first = len(self.edges) + len(self.gmii_bytes)
        self.gmii_bytes.extend(items)
        return first

    async def _tick(self):
        while True:
            if self.r0 is None:
                self.r0 = now_ps() - CLK_PS // 2
            for action in self.actions.pop(self.cycle, []):
                action()
            self._drive_tx()
            self._drive_rx()
            await ReadOnly()
            self._sample()
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    def _sample(self):
        dut = self.dut
        cyc = self.cycle
        self.now[cyc] = (peek(dut.now_tq), peek(dut.now_phase))
        self.txw.append((cyc, peek(dut.xgmii_txd), peek(dut.xgmii_txc)))
        valid = peek(dut.mac_rx_valid)
        self.valid[cyc] = valid
        self.rxd[cyc] = peek(dut.mac_rxd)
        self.rxc[cyc] = peek(dut.mac_rxc)
        self.meta[cyc] = dict(llid=peek(dut.meta_llid), mode=peek(dut.meta_mode),
                              burst_first=peek(dut.meta_burst_first),
                              rejected=peek(dut.meta_rejected),
                              realigned=peek(dut.meta_realigned),
                              pre45=peek(dut.meta_pre45), rate=peek(dut.meta_rate))
        dests = [peek(dut.rx_mpcp_valid), peek(dut.rx_host_valid), peek(dut.rx_data_valid)]
        assert None not in dests, f"cycle {cyc}: receive valid unknown"
        if any(dests):
            assert sum(dests) == 1, f"cycle {cyc}: more than one receive destination"
            self.rx_beats.append(dict(
                cycle=cyc, dest=["mpcp", "host", "data"][dests.index(1)],
                data=peek(dut.rx_data), keep=peek(dut.rx_keep), sof=peek(dut.rx_sof),
                eof=peek(dut.rx_eof), err=peek(dut.rx_err), llid=peek(dut.rx_llid),
                arrival=peek(dut.rx_arrival), phase=peek(dut.rx_phase)))
        if peek(dut.rs_cnt_valid):
            self.rs_cnt.append((cyc, peek(dut.rs_cnt_id), peek(dut.rs_cnt_llid)))
        if peek(dut.mac_cnt_valid):
            self.mac_cnt.append((cyc, peek(dut.mac_cnt_id), peek(dut.mac_cnt_llid),
                                 peek(dut.mac_cnt_amount)))
        if peek(dut.burst_valid):
            self.bursts.append(dict(cycle=cyc, llid=peek(dut.burst_llid),
                                    arrival=peek(dut.burst_arrival),
                                    phase=peek(dut.burst_phase),
                                    first=peek(dut.burst_first),
                                    accepted=peek(dut.burst_accepted)))
        if self.tx_beats is not None and peek(dut.tx_valid) and peek(dut.tx_ready):
            self.handshakes.append((cyc, self.tx_beats[self.tx_index]))
            self.tx_index += 1
            if self.tx_index == len(self.tx_beats):
                self.tx_beats = None

    async def wait_gmii(self, limit=100000):
        """Wait until every queued GMII byte and XGMII word has been driven."""
        for _ in range(limit):
            if not self.gmii_bytes and not self.rx_words and not self.actions:
                break
            await FallingEdge(self.dut.clk)
        else:
            raise AssertionError(f"stimulus still pending after {limit} clocks")

    async def drain(self, cycles=120):
        await self.wait_gmii()
        await self.wait(cycles)

    # Times

    def cycle_of(self, time_ps):
        """The clk cycle whose rising edge is the last one at or before the given time."""
        return (time_ps - self.r0) // CLK_PS

    def edge_time(self, index):
        return self.edges[0][0] + GMII_PS * index

    def level_at(self, name, time_ps):
        value = 0
        for when, level in self.levels[name]:
            if when <= time_ps:
                value = level
        return value

    def gmii_up(self, time_ps):
        return all(self.level_at(name, time_ps) for name in ("gmii_rx_rst_n", "rst_n",
                                                              "core_ready"))

    def release_before(self, time_ps):
        """Latest time at or before time_ps at which the GMII side's reset inputs all went high."""
        changes = sorted(t for name in self.levels for t, _ in self.levels[name] if t <= time_ps)
        latest = 0
        for when in changes:
            if self.gmii_up(when) and not self.gmii_up(when - 1):
                latest = when
        return latest

    def pin_clock(self, write_ps):
        """Pin-equivalent clock of a 1 Gb/s word written at a GMII edge."""
        first_edge = math.floor((write_ps - self.r0) / CLK_PS) + 1
        return first_edge + 1


# Model of the GMII side

class Packed:
    """One word that the packer writes."""

    def __init__(self, edge, time_ps, data, ctrl, runs, certain):
        self.edge = edge
        self.time_ps = time_ps
        self.data = data
        self.ctrl = ctrl
        self.runs = runs
        self.certain = certain
        self.pin = None

    @property
    def word(self):
        return (self.data, self.ctrl)


def edge_states(env):
    """For every recorded GMII edge: 'reset', 'last' (the edge at which the side leaves reset)
    or 'run'."""
    states = []
    count = 0
    release = None
    for time_ps, _ in env.edges:
        if not env.gmii_up(time_ps):
            states.append("reset")
            release = None
            continue
        here = env.release_before(time_ps)
        if here != release:
            release = here
            count = 0
        count += 1
        states.append("reset" if count < RESET_EDGES else "last" if count == RESET_EDGES
                      else "run")
    return states


def model_packer(env):
    """Words the packer writes, from the recorded GMII edges and the reset levels."""
    words = []
    states = edge_states(env)
    frame_starts = []
    state = None
    seen_dv = 1
    octets, runs = [], []
    word_start = 0
    certain = False
    carrier_last = True
    for index, ((time_ps, pins), where) in enumerate(zip(env.edges, states)):
        if where != "run":
            state = None
            if where == "last":
                seen_dv = pins.dv
                carrier_last = bool(pins.er and not pins.dv)
            continue
        if state is None:
            state = "unseen" if seen_dv else "idle"
            octets, runs = [], []
            word_start = index
            certain = False

        # Map the byte to its lane character
        opens = False
        if state == "idle" and pins.dv:
            opens = True
            octet = (ERROR if pins.er else START, 1)
            state = "frame"
        elif state == "frame" and pins.dv:
            octet = (ERROR, 1) if pins.er else (pins.data, 0)
        elif state == "frame":
            octet = (TERM, 1)
            state = "idle"
        else:
            octet = (IDLE, 1)
            if not pins.dv:
                state = "idle"

        # Start a new word at a frame's first byte and drop the partial one
        if opens:
            assert not runs, f"edge {index}: a false-carrier run starts in a dropped word"
            octets = []
            word_start = index
            certain = True
            frame_starts.append(index)
        octets.append(octet)
        carrier = bool(pins.er and not pins.dv)
        if carrier and not carrier_last:
            runs.append(index)
        carrier_last = carrier

        # Write on the fourth edge after the lane-0 byte while out of reset
        if len(octets) == LANES:
            write = word_start + PACKER_WRITE_EDGES
            if write < len(states) and states[write] == "run":
                packed = Packed(write, env.edge_time(write), *pack(octets), runs, certain)
                packed.pin = env.pin_clock(packed.time_ps)
                words.append(packed)
            octets, runs = [], []
            word_start = index + 1
    return words


def grid_spans(env, packed):
    """Pin clocks from each release of the GMII side to its first frame, where the pages leave
    the grid of idle words open."""
    spans = []
    for index, where in enumerate(edge_states(env)):
        if where == "last":
            first = env.pin_clock(env.edge_time(index + PACKER_WRITE_EDGES)) - 3
            later = [w.pin for w in packed if w.certain and w.edge > index]
            spans.append((first, min(later, default=first + 10 ** 6)))
    return spans


# Model of the select stage and of the shared datapath

class Taken:
    """One word at the select stage."""

    def __init__(self, pin, path, word, certain=True, cut=False):
        self.pin = pin
        self.path = path
        self.word = word
        self.certain = certain
        self.cut = cut

    def is_start(self):
        return not self.cut and self.word[1] & 1 and self.word[0] & 0xFF == START


def reset_effects(env, packed):
    """Drop the words that a GMII or core reset empties from the FIFO: every word written before
    the reset that would have reached the select stage in the clock of the reset or later."""
    asserts = []
    for name in ("gmii_rx_rst_n", "rst_n"):
        levels = env.levels[name]
        asserts += [t for (t, v), (_, before) in zip(levels[1:], levels) if v == 0 and before]
    kept = []
    for word in packed:
        caught = [env.cycle_of(t) for t in asserts if word.time_ps < t]
        if any(word.pin + 1 >= a for a in caught):
            continue
        kept.append(word)
    return kept


def core_side_resets(env):
    """Select-stage clocks (first, last) in which the GMII side reads as in reset at the core
    side: from the clock in which a reset input falls to the clock before the second clk edge
    after the GMII side leaves reset, or to the end of the record."""
    changes = sorted(t for name in env.levels for t, _ in env.levels[name])
    falls = [t for t in changes if t and not env.gmii_up(t) and env.gmii_up(t - 1)]
    spans = []
    start = 0
    for index, where in enumerate(edge_states(env)):
        if where != "last":
            continue
        last_ps = env.edges[index][0]
        before = [t for t in falls if t <= last_ps]
        first = env.cycle_of(before[-1]) if before else 0
        if spans and first == spans[-1][0]:
            continue
        spans.append((first, env.cycle_of(last_ps) + 1))
        start = last_ps
    later = [t for t in falls if t > start]
    if later:
        spans.append((env.cycle_of(later[0]), math.inf))
    return spans


def path_at(env, cycle):
    """Path selected for words whose pin-equivalent clock is the given one."""
    reset = max([c for c in env.core_resets if c <= cycle], default=-1)
    rate = RATE_10G
    for q, named in sorted(env.pulses):
        if reset < q <= cycle:
            rate = named
    return rate


def model_select(env, since, until, packed):
    """Words taken into the shared datapath with pin-equivalent clocks in [since, until), the
    changes of path, and the pins of the Error words placed by a GMII reset."""
    pulses = sorted((q, rate) for q, rate in env.pulses if since < q < until)
    streams = [(c, RATE_10G, (d, k), True, False) for c, d, k in env.rx_sent if since <= c < until]
    streams += [(w.pin, RATE_1G, w.word, w.certain, False) for w in packed
                if since <= w.pin < until]

    # The 1 Gb/s path carries idle in every clock while its GMII side is in reset
    for first, last in core_side_resets(env):
        for pin in range(max(first - 1, since), min(last, until)):
            streams.append((pin, RATE_1G, IDLE_WORD, True, pin == first - 1))
    streams.sort(key=lambda item: item[0])

    taken = []
    changes = []
    reset_cuts = []
    path = path_at(env, since)
    open_frame = False
    cut_pending = False
    pending = list(pulses)
    for pin, source, word, certain, arrival in streams:
        # Apply every pulse at or before this word's pin-equivalent clock
        while pending and pending[0][0] <= pin:
            q, rate = pending.pop(0)
            if rate != path:
                changes.append((q, rate, open_frame))
                cut_pending = open_frame
                open_frame = False
                path = rate
        if source != path:
            continue
        if arrival and open_frame:
            taken.append(Taken(pin, path, CUT_WORD, certain, cut=True))
            reset_cuts.append(pin)
            open_frame = False
            continue
        if cut_pending:
            taken.append(Taken(pin, path, CUT_WORD, certain, cut=True))
            cut_pending = False
            continue
        item = Taken(pin, path, word, certain)
        taken.append(item)

        # Track a frame in progress at the select stage
        octs = lanes(*word)
        if item.is_start():
            open_frame = not any(c for _, c in octs[1:])
        elif open_frame and any(c for _, c in octs):
            open_frame = False
    return taken, changes, reset_cuts


class Frame:
    """One frame at the select stage, with what gep_rs and gep_mac must make of it."""

    def __init__(self, index, words):
        self.index = index
        self.words = words
        self.result = None
        self.outcome = None
        self.first = None
        self.slots = []
        self.out = []
        self.path = words[0].path


def model_frames(taken, llids=64, enabled=()):
    """Frames in the taken words, each classified by the receive rules."""
    receiver = RsReceiver(OLT, llids=llids, enabled=enabled)
    frames = []
    index = 0
    while index < len(taken):
        if not taken[index].is_start():
            index += 1
            continue
        end = index + 1
        while end < len(taken) and not any(c for _, c in lanes(*taken[end].word)):
            end += 1
        words = taken[index:end + 1]
        frame = Frame(index, words)
        octets = [o for w in words for o in lanes(*w.word)][1:]
        line = [b for b, _ in octets]
        controls = [bool(c) for _, c in octets]
        frame.result = receiver.receive(line, controls)
        frame.outcome = frame.result.outcome
        if frame.outcome in (ACCEPT, LLID_REJECT):
            head = 7 - int(frame.result.realigned)
            out = [(START, 1)] + [(b, 0) for b in frame.result.restored[1:]] + octets[head:]
            while len(out) % LANES:
                out.append((IDLE, 1))
            words_out = [pack(out[i:i + LANES]) for i in range(0, len(out), LANES)]
            last = next((i for i, w in enumerate(words_out) if i and w[1]), len(words_out) - 1)
            frame.out = words_out[:last + 1]
        frames.append(frame)
        index = end + 1 if end < len(taken) else end
    return frames


def slot_of(taken, index):
    """mac_rx clock of a taken word, with a 1 Gb/s Start word sent just before the second."""
    item = taken[index]
    if item.path == RATE_1G and item.is_start():
        if index + 1 < len(taken) and taken[index + 1].path == RATE_1G:
            return taken[index + 1].pin + RX_LATENCY - 1
        return None
    return item.pin + RX_LATENCY


def mark_bursts(taken, frames, changes, gaps, run=INFINITE):
    """burst_first of each passed-up frame from the runs of words between them.

    A run of None is not known, and the frames it reaches are left unmarked (None).
    """
    passed = {f.index: f for f in frames if f.outcome in (ACCEPT, LLID_REJECT)}
    ends = {f.index + len(f.words) - 1 for f in passed.values()}
    change_pins = [q for q, _, _ in changes]
    inside = False
    for index, item in enumerate(taken):
        while change_pins and change_pins[0] <= item.pin:
            change_pins.pop(0)
            run = INFINITE
            inside = False
        if index in passed:
            passed[index].first = None if run is None else int(run > gaps[item.path])
            inside = True
            if index in ends:
                run, inside = 0, False
            continue
        if inside:
            if index in ends:
                run, inside = 0, False
            continue
        if run is not None:
            run += 1


class Expect:
    """Expected words on mac_rx, counter events and delivered frames over a window."""

    def __init__(self, env, since, until, packed=None, enabled=(), gaps=(128, 32),
                 run=INFINITE):
        self.env = env
        self.since = since
        self.until = until
        self.packed = reset_effects(env, model_packer(env) if packed is None else packed)
        self.spans = grid_spans(env, self.packed)
        self.taken, self.changes, self.reset_cuts = model_select(env, since, until, self.packed)
        self.frames = model_frames(self.taken, enabled=enabled)
        mark_bursts(self.taken, self.frames, self.changes, gaps, run)
        self.slots = {}
        self.optional = {}
        self.groups = []
        self.meta = {}
        self._place()

    def _place(self):
        for first, last in self.spans:
            for clock in range(first + RX_LATENCY, last + RX_LATENCY):
                self.optional[clock] = IDLE_WORD
        taken = self.taken
        frame_at = {f.index: f for f in self.frames}
        index = 0
        while index < len(taken):
            frame = frame_at.get(index)
            if frame is None or not frame.out:
                # Idle in place of noise, gaps and discarded frames
                slot = slot_of(taken, index)
                item = taken[index]
                second = frame.words[1] if frame is not None and len(frame.words) > 1 else None
                if frame is not None and (item.path == RATE_1G or second is None
                                          or second.path != item.path):
                    # A held Start word leaves in one of two clocks, or not at all when cut
                    group = [item.pin + RX_LATENCY]
                    if second is not None:
                        group.append(second.pin + RX_LATENCY - 1)
                    for choice in group:
                        self.optional[choice] = IDLE_WORD
                    self.groups.append((f"discarded Start word at pin {item.pin}", group))
                elif slot is None:
                    pass
                elif not item.certain:
                    # The grid after a reset is not known, so allow a word anywhere near
                    for shift in range(-3, 13):
                        self.optional[slot + shift] = IDLE_WORD
                else:
                    self.slots[slot] = IDLE_WORD
                index += 1
                continue
            for offset, word in enumerate(frame.out):
                at = index + offset
                if at >= len(taken):
                    raise AssertionError(f"frame at pin {taken[index].pin} runs past the window")
                slot = slot_of(taken, at)
                assert slot is not None, f"pin {taken[at].pin}: Start word without a second"
                frame.slots.append(slot)
                if taken[at].certain:
                    self.slots[slot] = word
                else:
                    for shift in range(-3, 4):
                        self.optional[slot + shift] = word
            self.meta[frame.slots[0]] = frame
            index += len(frame.out)

    # Checks

    def context(self, clock):
        """mac_rx and the model around a clock, for a failure message."""
        env = self.env
        rows = []
        for c in range(clock - 3, clock + 4):
            seen = word_text((env.rxd.get(c), env.rxc.get(c))) if env.valid.get(c) else "-"
            want = word_text(self.slots[c]) if c in self.slots else (
                "optional" if c in self.optional else "-")
            rows.append(f"{c}: seen {seen} model {want}")
        near = [f"{t.path}@{t.pin}{'c' if t.cut else ''}{'' if t.certain else '?'}"
                for t in self.taken if abs(t.pin + RX_LATENCY - clock) <= 12]
        return "; ".join(rows) + f"; taken words (path@pin) {near}"

    def check_words(self, log, label):
        """Every mac_rx_valid cycle and its word against the model."""
        env = self.env
        first = min(self.slots, default=self.since)
        lo = self.since + RX_LATENCY
        hi = self.until + RX_LATENCY
        missing = [s for s in sorted(self.slots) if lo <= s < hi and env.valid.get(s) != 1]
        assert not missing, (f"{label}: mac_rx_valid low in {len(missing)} expected clocks, "
                             f"first {missing[0]} (want {word_text(self.slots[missing[0]])}); "
                             f"{self.context(missing[0])}")
        extra = [c for c in range(lo, hi) if env.valid.get(c) == 1
                 and c not in self.slots and c not in self.optional]
        assert not extra, (f"{label}: mac_rx_valid in {len(extra)} clocks with no word, first "
                           f"{extra[0]}; {self.context(extra[0])}")
        unknown = [c for c in range(lo, hi) if env.valid.get(c) is None]
        assert not unknown, f"{label}: mac_rx_valid unknown in clock {unknown[0]}"
        for slot in sorted(self.slots):
            if not lo <= slot < hi:
                continue
            got = (env.rxd[slot], env.rxc[slot])
            assert got == self.slots[slot], (
                f"{label}: clock {slot}: mac_rx {word_text(got)}, model "
                f"{word_text(self.slots[slot])}; {self.context(slot)}")
        for slot, word in self.optional.items():
            if lo <= slot < hi and env.valid.get(slot) == 1 and slot not in self.slots:
                got = (env.rxd[slot], env.rxc[slot])
                assert got == word, (f"{label}: clock {slot}: mac_rx {word_text(got)}, model "
                                     f"{word_text(word)}; {self.context(slot)}")
        for what, group in self.groups:
            hits = [c for c in group if env.valid.get(c) == 1]
            enough = len(hits) == 1 or len(group) == 1 or not all(lo <= c < hi for c in group)
            assert len(hits) <= 1 and enough, (
                f"{label}: {what}: mac_rx_valid in clocks {hits} of {group}")
        log.info(f"{label}: {len(self.slots)} words on mac_rx match the model "
                 f"(first at clock {first})")

    def check_meta(self, log, label):
        env = self.env
        for slot, frame in sorted(self.meta.items()):
            got = env.meta[slot]
            result = frame.result
            want = dict(llid=result.llid, mode=result.mode,
                        burst_first=got["burst_first"] if frame.first is None else frame.first,
                        rejected=int(frame.outcome == LLID_REJECT),
                        realigned=int(result.realigned),
                        pre45=result.restored[4] << 8 | result.restored[3], rate=frame.path)
            assert got == want, f"{label}: Start word at clock {slot}: meta {got}, model {want}"
        log.info(f"{label}: sideband of {len(self.meta)} frames matches")

    def passed(self):
        return [f for f in self.frames if f.out]

    def rs_events(self):
        """Expected gep_rs counter events as (id, llid, earliest, latest)."""
        events = []
        for frame in self.frames:
            start = frame.words[0]
            if frame.outcome in (SLD_DISCARD, CRC8_DISCARD):
                ident = CNT_RS_SLD_DISCARD if frame.outcome == SLD_DISCARD else CNT_RS_CRC8_DISCARD
                latest = frame.words[1].pin if len(frame.words) > 1 else start.pin
                events.append((ident, LLID_BCAST, start.pin + RX_LATENCY, latest + RX_LATENCY))
            elif frame.outcome == LLID_REJECT:
                events.append((CNT_RS_LLID_DISCARD, frame.result.llid, frame.slots[0],
                               frame.slots[0]))
        for q, rate, cut in self.changes:
            if cut:
                slot = next(t.pin for t in self.taken if t.cut and t.pin >= q) + RX_LATENCY
                events.append((CNT_RS_RX_CUT, LLID_BCAST, q, slot + 4))
        for pin in self.reset_cuts:
            events.append((CNT_RS_RX_CUT, LLID_BCAST, pin, pin + RX_LATENCY + 4))
        for word in self.packed:
            if self.since <= word.pin < self.until:
                for order, _ in enumerate(word.runs):
                    events.append((CNT_RS_FALSE_CARRIER, LLID_BCAST, word.pin - 1 + order,
                                   word.pin + 4 + order))
        return events

    def check_counters(self, log, label, extra=()):
        """gep_rs counter events in the window against the model, each in its clock range."""
        want = sorted(list(self.rs_events()) + list(extra), key=lambda e: (e[2], e[0]))
        lo = self.since
        hi = self.until + RX_LATENCY + 20
        got = [(c, i, l) for c, i, l in self.env.rs_cnt if lo <= c < hi]
        unmatched = list(got)
        for ident, llid, earliest, latest in want:
            hit = next((g for g in unmatched if g[1] == ident and g[2] == llid
                        and earliest <= g[0] <= latest), None)
            assert hit is not None, (
                f"{label}: no counter event {ident} for LLID {llid:#x} in clocks {earliest} to "
                f"{latest}; events seen {got}")
            unmatched.remove(hit)
        assert not unmatched, f"{label}: counter events the model does not give: {unmatched}"
        runs = [w for w in self.packed if len(w.runs) == 2 and lo <= w.pin < self.until]
        for word in runs:
            clocks = sorted(c for c, i, _ in got if i == CNT_RS_FALSE_CARRIER
                            and word.pin - 1 <= c <= word.pin + 5)
            assert any(b - a == 1 for a, b in zip(clocks, clocks[1:])), (
                f"{label}: two runs in the word at pin {word.pin}, events in clocks {clocks}")
        log.info(f"{label}: {len(want)} gep_rs counter events as the model gives")

    def arrival_pin(self, frame):
        """Clock whose time is the frame's arrival."""
        # An SFD in byte 4 puts the DA in lane 0 of the second word
        early = frame.result.restored[3] == 0xD5
        if frame.path == RATE_10G:
            return frame.words[0].pin + (1 if frame.result.realigned or early else 2)
        if early:
            return frame.words[1].pin
        if frame.result.realigned:
            return frame.words[1].pin + 8
        return frame.words[2].pin

    def check_mac(self, log, label):
        """Burst events, delivered frames and gep_mac counters of the passed-up frames."""
        env = self.env
        passed = self.passed()
        lo = self.since + RX_LATENCY
        hi = self.until + RX_LATENCY + 12
        bursts = [b for b in env.bursts if lo <= b["cycle"] < hi]
        assert len(bursts) == len(passed), (
            f"{label}: {len(bursts)} burst events, model gives {len(passed)}")
        delivered, tail = frames_from(env, lo, hi + 8)
        accepted = [f for f in passed if f.outcome == ACCEPT]
        assert len(delivered) == len(accepted), (
            f"{label}: {len(delivered)} frames delivered, model gives {len(accepted)}")
        want_cnt = []
        for frame, burst in zip(passed, bursts):
            llid = frame.result.llid
            first = burst["first"] if frame.first is None else frame.first
            assert (burst["llid"], burst["accepted"], burst["first"]) == (
                llid, int(frame.outcome == ACCEPT), first), (
                f"{label}: burst event {burst}, model LLID {llid:#x} "
                f"accepted {int(frame.outcome == ACCEPT)} first {frame.first}")
            pin = self.arrival_pin(frame)
            want = env.time_at(pin)
            assert (burst["arrival"], burst["phase"]) == want, (
                f"{label}: LLID {llid:#x} arrival {burst['arrival']}.{burst['phase']}, "
                f"time at clock {pin} is {want[0]}.{want[1]}")
        for frame, got in zip(accepted, delivered):
            body, (ident, amount) = mac_body(frame)
            llid = frame.result.llid
            if ident == CNT_MAC_RX_DATA:
                assert got["err"] == 0 and got["bytes"] == body, (
                    f"{label}: LLID {llid:#x}: delivered {len(got['bytes'])} bytes err "
                    f"{got['err']}, model {len(body)} bytes")
            else:
                assert got["err"] == 1, f"{label}: LLID {llid:#x}: errored frame without err"
            want_cnt.append((ident, llid, amount))
            pin = self.arrival_pin(frame)
            first = got["first"]
            want = env.time_at(pin)
            assert (first["arrival"], first["phase"]) == want, (
                f"{label}: LLID {llid:#x}: rx arrival {first['arrival']}.{first['phase']}, "
                f"time at clock {pin} is {want[0]}.{want[1]}")

        # Leave out the counter event of a frame that began before the window, its first after
        # that frame's eof
        events = [e for e in env.mac_cnt if lo <= e[0] < hi + 8]
        if tail is not None:
            events.remove(next(e for e in events if e[0] >= tail))
        got_cnt = [(i, l, a if i == CNT_MAC_RX_DATA else None) for c, i, l, a in events]
        assert got_cnt == want_cnt, f"{label}: gep_mac counters {got_cnt}, model {want_cnt}"
        log.info(f"{label}: {len(passed)} frames passed up, {len(accepted)} delivered, "
                 f"{len(want_cnt)} gep_mac counter events")


def frames_from(env, since, until):
    """Frames delivered from the first sof at or after since, and the clock of the eof of a
    frame whose sof came earlier (or None)."""
    frames = []
    current = None
    tail = None
    for beat in env.rx_beats:
        if not since <= beat["cycle"] < until:
            continue
        if current is None and not beat["sof"]:
            assert not frames, f"cycle {beat['cycle']}: beat outside a frame"
            tail = beat["cycle"] if beat["eof"] else tail
            continue
        if beat["sof"]:
            assert current is None, f"cycle {beat['cycle']}: sof inside a frame"
            current = dict(beats=[], bytes=[], first=beat)
        current["beats"].append(beat)
        current["bytes"] += [(beat["data"] >> (8 * lane)) & 0xFF
                             for lane in range(LANES) if (beat["keep"] >> lane) & 1]
        if beat["eof"]:
            current["err"] = beat["err"]
            frames.append(current)
            current = None
    return frames, tail


def mac_body(frame, max_frame=MAX_FRAME):
    """Payload that gep_mac delivers for a passed-up frame, and its counter event as (id, amount)
    by the first matching row of the receive checks."""
    out = [o for w in frame.out for o in lanes(*w)]
    sfd = 4 if out[3] == (0xD5, 0) else 8
    body = []
    for byte, is_ctrl in out[sfd:]:
        if is_ctrl:
            break
        body.append(byte)
    length = len(body)
    if length > max_frame:
        return body[:-4], (CNT_MAC_RX_OVERSIZE, None)
    if length < 64:
        return body[:-4], (CNT_MAC_RX_RUNT, None)
    if byte != TERM or bytes(body[-4:]) != fcs(body[:-4]):
        return body[:-4], (CNT_MAC_RX_FCS_ERR, None)
    return body[:-4], (CNT_MAC_RX_DATA, length)
