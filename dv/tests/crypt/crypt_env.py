"""Testbench for gep_crypt: XGMII word drivers, configuration bus and the encryption model."""

import zlib
from dataclasses import dataclass, field

from cocotb.triggers import Event, RisingEdge, Timer

from env.unit_bench import CLOCK_PS, CycleBench, val
from model import crypt
from model.crypt import TIME_MOD, OltCrypt, OnuCrypt

START = 0xFB
TERM = 0xFD
ERROR = 0xFE
IDLE = 0x07
IDLE_WORD = (0x07070707, 0xF)
PREAMBLE = [START, 0x55, 0x55, 0x55, 0x55, 0x55, 0x55, 0xD5]
CNT_CRYPT_BLANKED = 27
CNT_CRYPT_DISCARD = 21
ANN_LEAD = 10
UNDERRUN_END = (ERROR, TERM)
CONTEXTS = 4
CONTEXT_SLACK = 2

OLT_INPUTS = ("cfg_valid", "cfg_is_table", "cfg_table_id", "cfg_index", "cfg_write", "cfg_wdata",
              "ann_valid", "ann_llid", "cancel_valid", "cancel_llid", "tx_in_llid", "tx_in_is_data",
              "retire_valid", "retire_llid", "rx_in_llid", "rx_in_mode", "rx_in_burst_first", "rx_in_rejected",
              "rx_in_realigned", "rx_in_pre45", "registered")

FIPS_KEY = bytes.fromhex("000102030405060708090a0b0c0d0e0f")


def make_frame(rng, length, da=None, ethertype=0x88B5):
    """Frame from the DA through the FCS, length bytes in all."""
    da = da if da is not None else bytes([0x02]) + rng.randbytes(5)
    sa = bytes([0x02, 0x00, 0x5E]) + rng.randbytes(3)
    body = da + sa + ethertype.to_bytes(2, "big") + rng.randbytes(length - 18)
    return body + zlib.crc32(body).to_bytes(4, "little")


def frame_lanes(frame, preamble=PREAMBLE, end=(TERM,)):
    """(byte, is_control) lanes from the Start through the end characters, padded with idle."""
    lanes = [(preamble[0], True)] + [(b, False) for b in preamble[1:]]
    lanes += [(b, False) for b in frame] + [(b, True) for b in end]
    while len(lanes) % 4:
        lanes.append((IDLE, True))
    return lanes


def pack(lanes):
    words = []
    for i in range(0, len(lanes), 4):
        data = ctrl = 0
        for lane, (byte, is_ctrl) in enumerate(lanes[i:i + 4]):
            data |= byte << (8 * lane)
            ctrl |= int(is_ctrl) << lane
        words.append((data, ctrl))
    return words


def gap_words(frame_len, gap_bytes=12):
    """Idle words after the Terminate word so that the gap is at least gap_bytes."""
    idle_in_last = 3 - ((8 + frame_len) % 4)
    needed = gap_bytes - 1 - idle_in_last
    return max(0, -(-needed // 4))


def word_str(word):
    return f"{word[0]:08x}/{word[1]:x}"


@dataclass
class TxFrame:
    frame: bytes
    llid: int
    is_data: bool
    words: list
    start: int = 0
    ann_cycle: int = None
    decision: object = None
    options: list = field(default_factory=list)
    expected: list = None


@dataclass
class Access:
    index: int
    write: bool
    wdata: int
    table: object
    expect_err: object = None
    start: int = 0
    start_tq: int = 0
    done: Event = field(default_factory=Event)
    err: int = 0
    rdata: int = 0
    cycles: int = 0


class CryptBench(CycleBench):
    """Common drivers: local time, configuration accesses with their model, reset."""

    limit = crypt.CFG_CLOCKS

    def __init__(self, dut, tq=0x1000):
        super().__init__(dut)
        self.tq0 = tq
        self.cycle0 = 0
        self.accesses = []
        self.answered = []
        self.current = None
        self.idle_after = 0
        self.irqs = []
        self.cnt_events = []
        self.in_reset = False
        self.last_answer = None
        self.bus_idle = []

    def check(self, cond, msg):
        if cond:
            return
        self.errors.append(msg)
        if len(self.errors) <= 40:
            self.log.error(msg)
        elif len(self.errors) == 41:
            self.log.error("further check failures are counted but not shown")

    def tq_at(self, cycle):
        return (self.tq0 + (cycle - self.cycle0) // 5) % TIME_MOD

    def phase_at(self, cycle):
        return (cycle - self.cycle0) % 5

    @property
    def tq(self):
        return self.tq_at(self.cycle)

    def set_time(self, tq):
        """Restart the local time at tq, phase 0, from the next cycle."""
        self.tq0 = tq
        self.cycle0 = self.cycle + 1

    async def start(self, watchdog_cycles=200000):
        self.dut.now_tq.value = self.tq0
        self.dut.now_phase.value = 0
        self.dut.registered.value = 1
        self.dut.tx_in_data.value = IDLE_WORD[0]
        self.dut.tx_in_ctrl.value = IDLE_WORD[1]
        self.dut.rx_in_data.value = IDLE_WORD[0]
        self.dut.rx_in_ctrl.value = IDLE_WORD[1]
        self.dut.tx_in_pre45.value = crypt.PRE45_CLEAR
        await self.power_up([n for n in OLT_INPUTS if n not in ("registered", "rx_in_pre45")],
                            watchdog_cycles)
        self.llids = int(self.dut.LLIDS.value)

    # Configuration bus

    async def access(self, index, write=False, wdata=0, table=None, expect_err=None):
        """One configuration access, checked against the model when it is answered."""
        request = Access(index, write, wdata, table, expect_err)
        self.accesses.append(request)
        await request.done.wait()
        return request

    async def reg_write(self, index, value, expect_err=None):
        return await self.access(index, True, value, None, expect_err)

    async def reg_read(self, index, expect_err=None):
        return await self.access(index, False, 0, None, expect_err)

    def _drive_cfg(self):
        dut = self.dut
        if self.current is not None:
            return
        dut.cfg_valid.value = 0
        if self.idle_after > 0:
            self.idle_after -= 1
            return
        if not self.accesses:
            return
        request = self.accesses.pop(0)
        if self.last_answer is not None:
            self.bus_idle.append((self.cycle, self.cycle - self.last_answer - 1))
        request.start = self.cycle
        request.start_tq = self.tq
        dut.cfg_valid.value = 1
        dut.cfg_is_table.value = 0 if request.table is None else 1
        dut.cfg_table_id.value = request.table or 0
        dut.cfg_index.value = request.index
        dut.cfg_write.value = int(request.write)
        dut.cfg_wdata.value = request.wdata
        self.current = request

    def _sample_cfg(self):
        """Returns the access answered in this cycle, if any."""
        request = self.current
        if request is None or self.in_reset:
            return None
        request.cycles = self.cycle - request.start
        if not val(self.dut.cfg_ack):
            self.check(request.cycles < 4 * self.limit,
                       f"cycle {self.cycle}: access to index {request.index} unanswered "
                       f"after {request.cycles} clocks")
            if request.cycles >= 4 * self.limit:
                self.current = None
                request.err = None
                request.done.set()
            return None
        request.err = val(self.dut.cfg_err)
        request.rdata = val(self.dut.cfg_rdata)
        self.answered.append(request)
        self.check(request.cycles <= self.limit,
                   f"access to index {request.index} answered after {request.cycles} clocks, "
                   f"bound {self.limit}")
        if request.expect_err is not None:
            self.check(request.err == int(request.expect_err),
                       f"cycle {self.cycle}: {self.describe(request)} err {request.err}, "
                       f"expected {int(request.expect_err)}")
        self.current = None
        self.last_answer = self.cycle

        # Drop valid for exactly one clock, the least the bus allows between two requests
        self.idle_after = 1
        return request

    def describe(self, request):
        kind = f"table {request.table}" if request.table is not None else "register"
        rw = f"write {request.wdata:#x}" if request.write else "read"
        return f"{kind} index {request.index} {rw}"

    def _sample_common(self):
        if val(self.dut.irq_crypt):
            self.irqs.append((self.cycle, self.tq))
        if val(self.dut.cnt_valid):
            self.cnt_events.append((self.cycle, val(self.dut.cnt_id), val(self.dut.cnt_llid)))

    async def core_reset(self, clocks=3, first=None):
        """Pull rst_n low for a few clocks, then offer first in the first cycle after it."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(CLOCK_PS // 4, unit="ps")
        self.in_reset = True
        dut.rst_n.value = 0
        self.log.info(f"core reset at cycle {self.cycle}")
        for _ in range(clocks):
            await RisingEdge(dut.clk)
        await Timer(CLOCK_PS // 4, unit="ps")
        dut.rst_n.value = 1
        self.in_reset = False
        self.current = None
        self.idle_after = 0
        self.last_answer = None
        self.reset_release = self.cycle
        self._after_reset()
        if first is not None:
            first.start, first.start_tq = self.cycle, self.tq
            dut.cfg_valid.value = 1
            dut.cfg_is_table.value = 0 if first.table is None else 1
            dut.cfg_table_id.value = first.table or 0
            dut.cfg_index.value = first.index
            dut.cfg_write.value = int(first.write)
            dut.cfg_wdata.value = first.wdata
            self.current = first
        await self.wait_for(lambda: val(dut.init_done) == 1, 4 * (self.llids + 1) + 64,
                            "init_done after the core reset")
        self.init_clocks = self.cycle - self.reset_release
        self.log.info(f"init_done {self.init_clocks} clocks after the reset")
        return first

    def _after_reset(self):
        pass


class OltBench(CryptBench):
    """Transmit stimulus with announcements, the model of key state, and the output check."""

    def __init__(self, dut, tq=0x1000):
        super().__init__(dut, tq)
        self.plan = {}
        self.anns = {}
        self.next_free = 0
        self.inputs = {}
        self.frames = []
        self.model = None
        self.retires = []
        self.retire_current = None
        self.last_retire_ack = None
        self.retire_idle = []
        self.out_frame = None
        self.awaiting = []
        self.idle_until_start = None
        self.checked_words = 0
        self.lead = ANN_LEAD
        self.init_ok = True
        self.ann_now = None
        self.last_ann = -1
        self.ann_floor = 0
        self.cancels = {}
        self.cancel_now = None
        self.cancelled = []
        self.deferred = None
        self.held = {}
        self.contexts = []

    async def start(self, watchdog_cycles=200000):
        self.model = OltCrypt(int(self.dut.LLIDS.value))
        await super().start(watchdog_cycles)
        # Round the clock bound down to whole TQ, which still covers it from phase 0
        self.sweep_tq = ((self.llids + 1) * crypt.SWEEP_CLOCKS + crypt.SWEEP_IRQ_EXTRA) // 5
        self.log.info(f"OLT gep_crypt at {self.llids} LLIDs, sweep bound {self.sweep_tq} TQ")

    # Stimulus

    def send(self, frame, llid, is_data=True, gap_bytes=12, lead=None, exact=False, end=(TERM,),
             ann_at=None):
        """Queue a frame on tx_in at the next free word, announced lead clocks ahead or at ann_at."""
        lead = self.lead if lead is None else lead
        first = max(self.next_free, self.cycle + lead + 3)
        if ann_at is not None:
            first = max(self.next_free, ann_at + lead)
            lead = first - ann_at
            self.check(self.open_contexts(ann_at) < CONTEXTS,
                       f"test plan: announcement at cycle {ann_at} finds every context in use")
        elif is_data:
            # Announce in frame order, not before the last cancel, and off phase 4 unless a test asks
            first = max(first, self.ann_floor + lead)
            lead = max(self.lead, min(lead, first - self.last_ann - 1))
            if not exact and self.phase_at(first - lead) == 4:
                lead += 1 if lead == self.lead and first - lead > self.ann_floor else -1

            # Hold the frame back while every context may be in use, because the take would wait
            while self.open_contexts(first - lead) >= CONTEXTS:
                first += 1
                if not exact and self.phase_at(first - lead) == 4:
                    first += 1
        words = pack(frame_lanes(frame, end=end))
        item = TxFrame(bytes(frame), llid, is_data, words, start=first)
        item.end = end
        for index, word in enumerate(words):
            self.plan[first + index] = (word, item, index)
        if is_data:
            item.ann_cycle = first - lead
            self.check(item.ann_cycle > self.last_ann, f"announcement at cycle {item.ann_cycle} out of order")
            self.anns[item.ann_cycle] = item
            self.last_ann = item.ann_cycle
            release = first + len(words) - 1 + crypt.CRYPT_TX_LATENCY + CONTEXT_SLACK
            self.contexts.append((item.ann_cycle, release))
        else:
            item.expected = words
        self.next_free = first + len(words) + gap_words(len(frame), gap_bytes)
        self.frames.append(item)
        return item

    def announce_cancelled(self, llid, age, gap=1, at=None):
        """Announce llid with no frame behind it and cancel the announcement age clocks later."""
        if at is None:
            at = max(self.last_ann + gap, self.cycle + 3, self.ann_floor)

            # Leave a context for an announcement in the clock of the cancel as well
            while self.open_contexts(at) >= CONTEXTS - 1:
                at += 1
        self.check(at > self.last_ann and at >= self.ann_floor,
                   f"test plan: announcement at cycle {at} out of order")
        self.check(self.open_contexts(at) < CONTEXTS,
                   f"test plan: announcement at cycle {at} finds every context in use")
        item = TxFrame(b"", llid, True, [])
        item.end = (TERM,)
        item.ann_cycle = at
        self.anns[at] = item
        self.last_ann = at
        self.cancelled.append(item)
        self.plan_cancel(llid, at + age)
        item.cancel_cycle = at + age
        self.contexts.append((at, item.cancel_cycle + CONTEXT_SLACK))
        return item

    def plan_cancel(self, llid, cycle):
        """Cancel the youngest announcement, which must be one of llid, in the given cycle."""
        self.check(cycle not in self.cancels and cycle > self.cycle + 1,
                   f"test plan: cancel at cycle {cycle} not placeable")
        self.cancels[cycle] = llid
        self.ann_floor = max(self.ann_floor, cycle)

    def open_contexts(self, cycle):
        """Announcements before cycle whose contexts may still be open in it."""
        self.contexts = [entry for entry in self.contexts if entry[1] > self.cycle]
        return sum(1 for announced, release in self.contexts if announced < cycle < release)

    async def drain(self, extra=12):
        def drained():
            pending = self.plan or self.anns or self.cancels
            held = self.deferred is not None and self.deferred[:2] != (None, None)
            planned = max(self.next_free, self.last_ann, self.ann_floor)
            return not pending and not held and self.cycle > planned + extra

        # Wait for planned announcements and cancels as well as words, because a cancel may come last
        await self.wait_for(drained, 400000, "the transmit plan to drain")

    async def retire(self, llid):
        self.retires.append(llid)
        await self.wait_for(lambda: not self.retires and self.retire_current is None, 100,
                            f"retirement of LLID {llid}")

    def _drive(self):
        dut = self.dut
        dut.now_tq.value = self.tq
        dut.now_phase.value = self.phase_at(self.cycle)
        self._drive_cfg()

        # Word and sideband
        entry = self.plan.pop(self.cycle, None)
        if entry is None:
            word, item, index = IDLE_WORD, None, 0
        else:
            word, item, index = entry
        dut.tx_in_data.value = word[0]
        dut.tx_in_ctrl.value = word[1]
        if item is not None and index == 0:
            dut.tx_in_llid.value = item.llid
            dut.tx_in_is_data.value = int(item.is_data)
            dut.tx_in_pre45.value = crypt.PRE45_CLEAR
        self.inputs[self.cycle] = (word, item, index)

        # Announcement
        ann = self.anns.pop(self.cycle, None)
        dut.ann_valid.value = 1 if ann is not None else 0
        if ann is not None:
            dut.ann_llid.value = ann.llid
        self.ann_now = ann

        # Cancel
        cancel = self.cancels.pop(self.cycle, None)
        dut.cancel_valid.value = int(cancel is not None)
        if cancel is not None:
            dut.cancel_llid.value = cancel
        self.cancel_now = cancel

        # Retirement request
        dut.retire_valid.value = 0
        if self.retire_current is None and self.retires:
            llid = self.retires.pop(0)
            if self.last_retire_ack is not None:
                self.retire_idle.append((self.cycle, self.cycle - self.last_retire_ack - 1))
            self.retire_current = (llid, self.cycle)
            dut.retire_valid.value = 1
            dut.retire_llid.value = llid

    def _sample(self):
        if self.in_reset:
            return
        self._sample_common()
        answered = self._sample_cfg()
        if answered is not None:
            answered.done.set()
            if not self.init_ok:
                self.check(answered.err == 1, f"cycle {self.cycle}: {self.describe(answered)} "
                                              f"accepted before init_done")
                answered = None
        self.init_ok = bool(val(self.dut.init_done))

        # Apply an access answered in this clock before the announcement made a clock earlier,
        # because the tables were written in that clock
        if answered is not None:
            self._apply(answered, self.model)

        # Take announcements and cancels a clock after they are made, with their own time
        deferred = self.deferred
        self.deferred = (self.cancel_now, self.ann_now, self.tq, self.phase_at(self.cycle))
        if deferred is not None:
            cancel, ann, tq, phase = deferred
            if cancel is not None:
                self._cancel(cancel, tq=tq, phase=phase)
            if ann is not None:
                self._announce(ann, tq=tq, phase=phase)

        # Decide a held announcement as if it was made in phase 0 of the TQ that takes it
        for item in self.held.pop(self.cycle, []):
            self._decide(item)
        self._sample_retire()
        self._match_irq()
        self._sweep()
        self._check_output()

    def _after_reset(self):
        self.model.reset()
        self.anns.clear()
        self.cancels.clear()
        self.last_ann = self.cycle
        self.retires.clear()
        self.retire_current = None
        self.last_retire_ack = None
        self.idle_until_start = self.cycle
        self.init_ok = False
        self.awaiting.clear()
        self.deferred = None
        self.held.clear()
        self.contexts.clear()

    # Model side

    def _cancel(self, llid, tq, phase):
        target = self.model.cancel(tq, phase)
        self.check(target is not None and target.llid == llid,
                   f"cycle {self.cycle}: cancel for LLID {llid:#x} finds no announcement of it")
        if target is None:
            return
        for item in self.cancelled:
            if item.decision is target:
                item.cancel_seen = self.cycle
        self.log.info(f"cycle {self.cycle}: announcement to LLID {llid:#x} at IV {target.iv_time:#x} "
                      f"cancelled, {'taken' if target.taken else 'still held'}"
                      f"{' in the clock of its take' if target.met_take else ''}")

    def _announce(self, item, tq, phase):
        item.decision = self.model.announce(item.llid, tq, phase, decide=False)
        held = (item.decision.iv_time - tq) % TIME_MOD
        if held == 0:
            self._decide(item)
            return

        # Decide in the clock after phase 0 of the TQ that takes it
        due = self.cycle + 5 * held - phase
        self.held.setdefault(due, []).append(item)

    def _decide(self, item):
        before = len(self.model.pushed), self.model.lost_total
        decision = self.model.decide(item.decision)
        self._note_expiry(before, decision.iv_time, crypt.FIND_IRQ_TQ)
        item.options = [decision]
        if decision.either:
            item.options.append(crypt.TxDecision(decision.queue, item.llid, decision.iv_time,
                                                 "blank"))
        item.expected = expected_words(item.frame, decision, item.end)

    def _note_expiry(self, before, tq, slack=0):
        """Await one interrupt for each event the model pushed or lost."""
        pushed, lost = before
        events = len(self.model.pushed) - pushed + self.model.lost_total - lost
        for _ in range(events):
            self.awaiting.append((tq + slack) % TIME_MOD)
        self.awaiting.sort(key=lambda due: (due - tq) % TIME_MOD)

    def _match_irq(self):
        """Pair each CRYPT interrupt with an expiry event of the model."""
        now = self.tq
        if self.awaiting and 0 < crypt.age(now, self.awaiting[0]) < crypt.MAX_LIFETIME:
            self.check(False, f"cycle {self.cycle}: no CRYPT interrupt by TQ {self.awaiting[0]:#x} "
                              f"for an expiry event")
            self.awaiting.pop(0)
        if not val(self.dut.irq_crypt):
            return
        if self.awaiting:
            self.awaiting.pop(0)
            return
        # The sweep found a key that the model holds as due but not yet expired
        model = self.model
        due = [q for q, state in enumerate(model.queues) if state.enabled and not state.expired
               and crypt.age(now, state.activated[0]) >= model.lifetime]
        if due:
            before = len(model.pushed), model.lost_total
            model.expire(min(due, key=lambda q: model.queues[q].activated[0]))
            self._note_expiry(before, now)
            self.awaiting.pop(0)
        else:
            self.check(False, f"cycle {self.cycle}: CRYPT interrupt with no expiry due")

    def _apply(self, request, model, check=True):
        """Run an answered access through the model and compare the answer."""
        late = self.tq
        if request.table == crypt.TBL_KEY:
            if request.write:
                ok, rdata = model.key_write(request.index, request.wdata.to_bytes(16, "big"))
            else:
                ok, rdata = model.key_read(request.index)
        elif request.table == crypt.TBL_KEY_STATE:
            if request.write:
                ok, rdata = False, 0
            elif request.index <= self.llids:
                ok, rdata = True, model.key_state(request.index)
            else:
                return
        elif request.table is not None:
            return
        elif request.write:
            ok, rdata = model.write_register(request.index, request.wdata, request.start_tq, late)
        else:
            ok, rdata = model.read_register(request.index)
        if not check:
            return
        self.check(request.err == int(not ok),
                   f"cycle {self.cycle}: {self.describe(request)} answered err {request.err}, "
                   f"model {'accepts' if ok else 'refuses'} it")
        if request.write or request.err:
            return
        got = request.rdata
        if request.table == crypt.TBL_KEY_STATE:
            self._check_key_state(request, model)
            return
        if request.table is None:
            got &= 0xFFFFFFFF
        self.check(got == rdata,
                       f"cycle {self.cycle}: {self.describe(request)} gave {request.rdata:#x}, "
                       f"model {rdata:#x}")

    def _check_key_state(self, request, model):
        state = model.queues[request.index]
        got = request.rdata
        fields = (got >> 32) & 0x1F
        want = model.key_state(request.index) >> 32
        # The active index of a disabled queue is left open, its expired flag stays
        mask = 0x1F if state.enabled or state.cleared else 0x1D
        # The sweep may already have found a key that has reached its lifetime
        if state.enabled and not state.expired and crypt.age(self.tq, state.activated[0]) >= model.lifetime:
            mask &= ~0x4
        self.check(fields & mask == want & mask,
                   f"cycle {self.cycle}: key state of queue {request.index} bits 36:32 "
                   f"{fields:05b}, model {want:05b}")
        if state.enabled:
            early, late = state.activated
            activated = got & 0xFFFFFFFF
            self.check(crypt.age(activated, early) <= crypt.age(late, early),
                       f"cycle {self.cycle}: activation time {activated:#x} of queue "
                       f"{request.index} outside {early:#x} to {late:#x}")

    def _sample_retire(self):
        dut = self.dut
        if self.retire_current is None:
            self.check(not val(dut.retire_ack_valid), f"cycle {self.cycle}: retire_ack without a request")
            return
        llid, cycle = self.retire_current
        if val(dut.retire_ack_valid):
            self.check(val(dut.retire_ack_llid) == llid,
                       f"retire_ack for LLID {val(dut.retire_ack_llid)}, request for {llid}")
            self.check(self.cycle - cycle <= crypt.RETIRE_CLOCKS,
                       f"retire_ack after {self.cycle - cycle} clocks, bound {crypt.RETIRE_CLOCKS}")
            self.model.retire(llid)
            self.retire_current = None
            self.last_retire_ack = self.cycle
        elif self.cycle - cycle > 4 * crypt.RETIRE_CLOCKS:
            self.check(False, f"no retire_ack for LLID {llid}")
            self.retire_current = None

    def _sweep(self):
        """Expire in the model every key the sweep must have found by now."""
        now = self.tq
        model = self.model
        for queue, state in enumerate(model.queues):
            if state.enabled and not state.expired:
                # Count from the latest activation time the command allows
                if crypt.age(now, state.activated[1]) >= model.lifetime + self.sweep_tq:
                    before = len(model.pushed), model.lost_total
                    model.check_age(queue, now)
                    due = (state.activated[1] + model.lifetime + self.sweep_tq) % TIME_MOD
                    self._note_expiry(before, due)

    # Output check

    def _check_output(self):
        dut = self.dut
        got = (val(dut.tx_out_data), val(dut.tx_out_ctrl))
        source = self.inputs.pop(self.cycle - crypt.CRYPT_TX_LATENCY, None)
        if source is None:
            return
        word, item, index = source
        if self.idle_until_start is not None:
            if item is not None and index == 0 and self.cycle - crypt.CRYPT_TX_LATENCY >= self.idle_until_start:
                self.idle_until_start = None
            else:
                self.check(got == IDLE_WORD, f"cycle {self.cycle}: {word_str(got)} after the core "
                                             f"reset, idle expected until the next Start")
                return
        self.checked_words += 1
        if item is None:
            self.check(got == IDLE_WORD, f"cycle {self.cycle}: {word_str(got)} where idle went in")
            return
        if item.expected is None:
            self.check(False, f"cycle {self.cycle}: frame to LLID {item.llid} has no decision, "
                              f"its announcement was never made")
            return
        if index == 0 and len(item.options) > 1:
            self._choose(item)
        self.check(got == item.expected[index],
                   f"cycle {self.cycle}: word {index} of the frame to LLID {item.llid:#x} "
                   f"({item.decision.action if item.decision else 'clear'}) is {word_str(got)}, "
                   f"expected {word_str(item.expected[index])}")
        if index == 0:
            self._check_meta(item)

    def _choose(self, item):
        """Take the allowed outcome whose preamble code the frame carries."""
        pre45 = val(self.dut.tx_out_pre45)
        for option in item.options:
            if option.pre45 == pre45:
                item.decision = option
                item.expected = expected_words(item.frame, option, item.end)
                return

    def _check_meta(self, item):
        dut = self.dut
        llid, is_data, pre45 = val(dut.tx_out_llid), val(dut.tx_out_is_data), val(dut.tx_out_pre45)
        self.check(llid == item.llid and is_data == int(item.is_data),
                   f"cycle {self.cycle}: tx_out_meta LLID {llid:#x} data {is_data}, "
                   f"expected {item.llid:#x} {int(item.is_data)}")
        allowed = [o.pre45 for o in item.options] if item.decision else [crypt.PRE45_CLEAR]
        self.check(pre45 in allowed, f"cycle {self.cycle}: tx_out_meta pre45 {pre45:#06x} for the "
                                     f"frame to LLID {item.llid:#x}, expected "
                                     f"{' or '.join(f'{p:#06x}' for p in allowed)}")

    # End of test

    def finish(self):
        self._check_counters()
        self._check_irqs()
        self.log.info(f"{self.checked_words} output words checked, "
                      f"{sum(1 for f in self.frames if f.decision and f.decision.action == 'encrypt')} "
                      f"frames encrypted, "
                      f"{sum(1 for f in self.frames if f.decision and f.decision.action == 'blank')} "
                      f"blanked")
        super().finish()

    def _check_counters(self):
        blanked = {}
        for item in self.frames:
            if item.decision is not None and item.decision.action == "blank":
                row = item.llid if item.llid < self.llids else "global"
                blanked[row] = blanked.get(row, 0) + 1
        counted = {}
        for cycle, ident, llid in self.cnt_events:
            self.check(ident == CNT_CRYPT_BLANKED, f"cycle {cycle}: counter event id {ident}")
            row = llid if llid < self.llids else "global"
            counted[row] = counted.get(row, 0) + 1
        self.check(counted == blanked, f"blanked-frame counts per row {counted}, model {blanked}")

    def _check_irqs(self):
        self.check(not self.awaiting, f"{len(self.awaiting)} expiry events without a CRYPT interrupt")
        self.log.info(f"{len(self.irqs)} CRYPT interrupts, {len(self.model.pushed)} expiry events "
                      f"pushed and {self.model.lost_total} lost")


def expected_words(frame, decision, end=(TERM,)):
    out = decision.frame_out(frame)
    if decision.action == "blank":
        end = tuple(ERROR if b == TERM else b for b in end)
    return pack(frame_lanes(out, end=end))


class OnuBench(CryptBench):
    """Receive stimulus as gep_rs hands it over, and the decryption check."""

    def __init__(self, dut, tq=0x1000):
        super().__init__(dut, tq)
        self.plan = {}
        self.next_free = 0
        self.inputs = {}
        self.frames = []
        self.model = OnuCrypt()
        self.discards = {}
        self.irq_frames = []
        self.checked_words = 0
        self.words = {}
        self.undecided = {}

    async def start(self, watchdog_cycles=200000):
        await super().start(watchdog_cycles)
        self.log.info("ONU gep_crypt")

    def send(self, frame, llid, mode, pre45, rejected=False, realigned=False, gap_bytes=12,
             end=(TERM,)):
        first = max(self.next_free, self.cycle + 3)
        item = TxFrame(bytes(frame), llid, False, [], start=first)
        item.end = end
        item.mode, item.pre45, item.rejected, item.realigned = mode, pre45, rejected, realigned
        item.burst_first = self.rng.random() < 0.3
        self.plan[first] = item
        self.next_free = first + len(pack(frame_lanes(frame, end=end))) + gap_words(len(frame), gap_bytes)
        self.frames.append(item)
        return item

    async def drain(self, extra=8):
        await self.wait_for(lambda: not self.plan and not self.words and
                            self.cycle > self.next_free + crypt.CRYPT_RX_DELAY + extra, 400000,
                            "the receive plan to drain")

    def _drive(self):
        dut = self.dut
        dut.now_tq.value = self.tq
        dut.now_phase.value = self.phase_at(self.cycle)
        self._drive_cfg()

        # Start a frame: decide it now, with the keys as they are when its Start arrives
        item = self.plan.pop(self.cycle, None)
        if item is not None:
            self._start_frame(item)
        entry = self.words.pop(self.cycle, None)
        if entry is None:
            word, item, index = IDLE_WORD, None, 0
        else:
            word, item, index = entry
        dut.rx_in_data.value = word[0]
        dut.rx_in_ctrl.value = word[1]
        if item is not None and index == 0:
            dut.rx_in_llid.value = item.llid
            dut.rx_in_mode.value = item.mode
            dut.rx_in_burst_first.value = int(item.burst_first)
            dut.rx_in_rejected.value = int(item.rejected)
            dut.rx_in_realigned.value = int(item.realigned)
            dut.rx_in_pre45.value = item.pre45
        self.inputs[self.cycle] = (word, item, index)

    def _start_frame(self, item):
        code = crypt.pre45_code(item.pre45)
        restore = val(self.dut.decrypt_en) and code in (crypt.CODE_KEY0, crypt.CODE_KEY1)
        byte4, byte5 = (0x55, 0x55) if restore else (item.pre45 & 0xFF, item.pre45 >> 8)
        preamble = [START, 0x55, 0x55, byte4, byte5, 0x55, 0x55, 0xD5]
        item.words = pack(frame_lanes(item.frame, preamble, item.end))
        for index, word in enumerate(item.words):
            self.words[self.cycle + index] = (word, item, index)
        # Local TQ in the clock in which the Start word enters
        item.arrival = self.tq
        item.preamble = preamble

        # Decide after the next clock's access, because a write answered then applies to it
        self.undecided.setdefault(self.cycle + 1, []).append(item)

    def _decide(self, item, model):
        decision = model.receive(item.frame, item.pre45, item.mode, item.llid, item.arrival,
                                 item.rejected)
        if decision.action == "discard":
            decision.words = [IDLE_WORD] * len(item.words)
        else:
            decision.words = pack(frame_lanes(decision.frame, item.preamble, item.end))
        return decision

    def _settle(self, item, decision):
        """Count the outcome the frame took."""
        item.decision = decision
        item.expected = decision.words
        if decision.action == "discard":
            row = self.row(item.llid)
            self.discards[row] = self.discards.get(row, 0) + 1
        if decision.irq:
            self.irq_frames.append(item.start)

    def row(self, llid):
        return llid if llid < self.llids else "global"

    def _sample(self):
        if self.in_reset:
            return
        self._sample_common()
        answered = self._sample_cfg()
        if answered is not None:
            answered.done.set()
            self._apply(answered)
        for cycle in [c for c in self.undecided if c <= self.cycle]:
            for item in self.undecided.pop(cycle):
                item.decision = self._decide(item, self.model)
                item.options = [item.decision]
        self._check_output()

    def _apply(self, request):
        model = self.model
        if getattr(request, "after_reset", False):
            return
        if request.table is not None:
            ok = False
        elif request.write:
            ok, _ = model.write_register(request.index, request.wdata & 0xFFFFFFFF)
        else:
            ok, rdata = model.read_register(request.index)
            if not request.err:
                self.check(request.rdata & 0xFFFFFFFF == rdata,
                           f"cycle {self.cycle}: ONU register {request.index} read {request.rdata:#x}, "
                           f"model {rdata:#x}")
        self.check(request.err == int(not ok), f"cycle {self.cycle}: {self.describe(request)} "
                                               f"answered err {request.err}")

    def _check_output(self):
        dut = self.dut
        got = (val(dut.rx_out_data), val(dut.rx_out_ctrl))
        source = self.inputs.pop(self.cycle - crypt.CRYPT_RX_DELAY, None)
        if source is None:
            return
        self.checked_words += 1
        word, item, index = source
        if item is None:
            self.check(got == IDLE_WORD, f"cycle {self.cycle}: {word_str(got)} where idle went in")
            return
        if item.expected is None:
            matching = [o for o in item.options if o.words[index] == got]
            self.check(bool(matching),
                       f"cycle {self.cycle}: word {index} of the frame to LLID {item.llid:#x} mode "
                       f"{item.mode} pre45 {item.pre45:#06x} ({item.decision.action}) is "
                       f"{word_str(got)}, expected {word_str(item.decision.words[index])}")
            item.options = matching or item.options[:1]
            item.decision = item.options[0]
            if len(item.options) == 1 or index == len(item.words) - 1:
                self._settle(item, item.options[0])
        else:
            self.check(got == item.expected[index],
                       f"cycle {self.cycle}: word {index} of the frame to LLID {item.llid:#x} mode "
                       f"{item.mode} pre45 {item.pre45:#06x} ({item.decision.action}) is "
                       f"{word_str(got)}, expected {word_str(item.expected[index])}")
        if index == 0 and item.decision.action != "discard":
            meta = (val(dut.rx_out_llid), val(dut.rx_out_mode), val(dut.rx_out_rejected),
                    val(dut.rx_out_realigned), val(dut.rx_out_burst_first))
            want = (item.llid, item.mode, int(item.rejected), int(item.realigned),
                    int(item.burst_first))
            self.check(meta == want, f"cycle {self.cycle}: rx_out_meta {meta}, expected {want}")
            pre45 = val(dut.rx_out_pre45)
            allowed = {item.pre45}
            if item.decision.action == "decrypt":
                allowed.add(crypt.PRE45_CLEAR)
            self.check(pre45 in allowed, f"cycle {self.cycle}: rx_out_meta pre45 {pre45:#06x}, "
                                         f"expected {item.pre45:#06x}")

    def finish(self):
        counted = {}
        for cycle, ident, llid in self.cnt_events:
            self.check(ident == CNT_CRYPT_DISCARD, f"cycle {cycle}: counter event id {ident}")
            row = self.row(llid)
            counted[row] = counted.get(row, 0) + 1
        self.check(counted == self.discards, f"discard counts per LLID {counted}, model {self.discards}")
        self.check(len(self.irqs) == len(self.irq_frames),
                   f"{len(self.irqs)} CRYPT interrupts, model {len(self.irq_frames)}")
        for start, (pulse, _) in zip(self.irq_frames, self.irqs):
            self.check(start <= pulse <= start + crypt.CRYPT_RX_DELAY + 400,
                       f"interrupt at cycle {pulse} for the frame that entered at {start}")
        self.log.info(f"{self.checked_words} output words checked, "
                      + ", ".join(f"{sum(1 for f in self.frames if f.decision and f.decision.action == a)} {a}"
                                  for a in ("pass", "decrypt", "discard")))
        super().finish()

    # Register helpers

    async def set_key(self, key_class, index, key):
        slot = crypt.ONU_KEY_SLOTS.index((key_class, index))
        for word in range(4):
            await self.reg_write(crypt.REG_ONU_KEYS + 4 * slot + word,
                                 int.from_bytes(key[4 * word:4 * word + 4], "big"), expect_err=False)
