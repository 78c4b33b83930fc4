"""Testbench for the downstream scheduler, with a stand-in for the buffer."""

from env.unit_bench import CycleBench, val

BCAST = 0x7FFF
CNT_DSS_GATE_LATE = 21
TBL_SHAPING = 0
TBL_SERVICE = 1
TBL_LINKS = 2
REG_STATUS = 0
REG_CAL_SHIFT = 1
REG_SWEEP_INTERVAL = 2

# An MPCPDU's DA leaves 3 TQ after its sof handshake in the OLT build, and that is its timestamp
STAMP_TQ = 3

TAG_DATA = 0xDA
TAG_HOST = 0x40
TAG_MPCP = 0x3C

INPUTS = ("cfg_valid", "cfg_is_table", "cfg_table_id", "cfg_index", "cfg_write",
          "cfg_wdata", "nonempty_valid", "nonempty_llid", "rd_req_ready", "rd_data",
          "rd_keep", "rd_sof", "rd_eof", "rd_llid", "rd_valid", "rd_done_valid",
          "rd_done_llid", "rd_done_bytes", "rd_done_empty", "mpcp_data", "mpcp_keep",
          "mpcp_sof", "mpcp_eof", "mpcp_llid", "mpcp_has_deadline", "mpcp_deadline",
          "mpcp_slot", "mpcp_valid", "host_data", "host_keep", "host_sof", "host_eof",
          "host_valid", "mac_ready")


def shaping_word(quantum=2000, rate=0, bucket=0):
    """Shaping entry; the inverse rate is ceil(2^18 / rate) in 1/256 TQ per byte."""
    inverse = -(-(1 << 18) // rate) if rate else 0
    return quantum | (rate << 16) | (inverse << 32) | (bucket << 48)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


class Cycle:
    def __init__(self, **fields):
        self.__dict__.update(fields)


class Sent:
    def __init__(self, kind, llid, nbytes, start, extra=None):
        self.kind = kind
        self.llid = llid
        self.nbytes = nbytes
        self.start = start
        self.end = None
        self.extra = extra
        self.data_flags = []


class DssBench(CycleBench):
    """Clock-by-clock drivers: local time, a buffer stand-in, control sources and a MAC sink."""

    def __init__(self, dut, rng=None):
        super().__init__(dut, rng)
        self.tq = 0x1000
        self.phase = 0
        self.load_to = None
        self.loads = []
        # Buffer stand-in
        self.queues = {}
        self.feed = None
        self.ne_pending = []
        self.serving = None
        self.reads = []
        self.done_delay = []
        # The buffer offers a first beat 3 cycles after its request at the earliest. With
        # done_after set, rd_done comes that many cycles after the request, ahead of the beats.
        self.first_beat_delay = 3
        self.first_beat_delays = []
        self.empty_delay = 2
        self.done_after = None
        self.cancels = []
        self.tracing = False
        self.trace = []
        self.requests = []
        self.req_ready = 0
        # Control sources
        self.mpcp_frames = []
        self.mpcp_cur = None
        self.mpcp_offers = []
        self.deadlines = {}
        self.host_frames = []
        self.host_cur = None
        self.host_offers = []
        # MAC sink
        self.mac_ready_prob = 1.0
        self.mac_gap = 5
        self.mac_gap_left = 0
        self.mac_ready = 0
        self.out = []
        self.out_cur = None
        self.mac_shown = []
        self.sof_shown = False
        self.gate_late = []
        self.cnt_events = []
        self.irqs = []
        self.nonempty_sent = []
        self.req_seen = []
        self.done_sent = []
        self.announcements = []
        self.gates_sent = []
        self.on_cycle = []

    def finish(self):
        self.check(not self.gate_late or self.allow_late, f"GATE discarded in a normal test: {self.gate_late}")
        for cycle, slot, tq, deadline in self.gates_sent:
            slack = ((deadline - tq - STAMP_TQ + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
            self.check(slack >= 0, f"cycle {cycle}: the GATE of slot {slot} left at {tq + STAMP_TQ:#x}, "
                                   f"{-slack} TQ after its deadline {deadline:#x}")
        discarded = [slot for _, slot, _ in self.gate_late]
        counted = [event for event in self.cnt_events if event[1] == CNT_DSS_GATE_LATE]
        self.check(len(counted) == len(discarded) and len(self.irqs) == len(discarded),
                   f"{len(discarded)} GATEs discarded, {len(counted)} counted, {len(self.irqs)} interrupts")
        super().finish()

    def load_time(self, tq):
        """Load local time in the next clock, as TIME_SET and TIME_LOAD do, phase 0."""
        self.load_to = tq & 0xFFFFFFFF

    allow_late = False

    async def start(self, watchdog_cycles=300000):
        self.dut.now_tq.value = self.tq
        self.dut.now_phase.value = 0
        self.dut.now_loaded.value = 0
        await self.power_up(INPUTS, watchdog_cycles)
        self.llids = int(self.dut.LLIDS.value)

    # Stimulus

    def add(self, llid, nbytes):
        queue = self.queues.setdefault(llid, [])
        in_flight = self.serving is not None and self.serving[0] == llid
        if not queue and not in_flight:
            self.ne_pending.append(llid)
        queue.append(nbytes)

    def mpcp(self, nbytes=60, llid=1, deadline=None, slot=0):
        self.mpcp_frames.append((nbytes, llid, deadline, slot))
        self.deadlines[slot] = deadline

    def host(self, nbytes=64):
        self.host_frames.append(nbytes)

    def _beat_word(self, tag, index, ident):
        return (tag << 24) | ((ident & 0xFFF) << 12) | (index & 0xFFF)

    def _drive(self):
        dut = self.dut
        # Local time, five clocks a TQ
        self.phase += 1
        if self.phase == 5:
            self.phase = 0
            self.tq = (self.tq + 1) & 0xFFFFFFFF
        if self.load_to is not None:
            self.tq = self.load_to
            self.phase = 0
            self.load_to = None
            self.loads.append(self.cycle)
            dut.now_loaded.value = 1
        else:
            dut.now_loaded.value = 0
        dut.now_tq.value = self.tq
        dut.now_phase.value = self.phase

        # Non-empty messages, one a cycle
        if self.ne_pending:
            llid = self.ne_pending.pop(0)
            dut.nonempty_valid.value = 1
            dut.nonempty_llid.value = llid
            self.nonempty_sent.append((self.cycle, llid))
        else:
            dut.nonempty_valid.value = 0

        # Read requests are taken while no frame is being sent
        self.req_ready = 1 if self.serving is None and not self.done_delay else 0
        dut.rd_req_ready.value = self.req_ready

        # Frame beats, in the order of the requests
        head = self.reads[0] if self.reads else None
        if head is not None and self.cycle >= head["first"]:
            llid, nbytes = head["llid"], head["nbytes"]
            total = (nbytes + 3) // 4
            index = total - head["left"]
            last = head["left"] == 1
            dut.rd_data.value = self._beat_word(TAG_DATA, index, llid)
            dut.rd_keep.value = ((1 << (nbytes - 4 * index)) - 1) if last else 0xF
            dut.rd_sof.value = 1 if index == 0 else 0
            dut.rd_eof.value = 1 if last else 0
            dut.rd_llid.value = llid
            dut.rd_valid.value = 1
        else:
            dut.rd_valid.value = 0

        # Frame done, or an empty queue answered
        if self.done_delay and self.done_delay[0][0] <= self.cycle:
            _, llid, nbytes, empty = self.done_delay.pop(0)
            if empty is None:
                # An early rd_done ends the read here, ahead of its beats
                self.queues[llid].pop(0)
                if self.feed:
                    self.feed(self, llid)
                empty = 0 if self.queues[llid] else 1
                self.serving = None
            self.done_sent.append((self.cycle, llid, nbytes, empty))
            dut.rd_done_valid.value = 1
            dut.rd_done_llid.value = llid
            dut.rd_done_bytes.value = nbytes
            dut.rd_done_empty.value = empty
        else:
            dut.rd_done_valid.value = 0

        # Control frames hold until taken
        if self.mpcp_cur is None and self.mpcp_frames:
            nbytes, llid, deadline, slot = self.mpcp_frames.pop(0)
            self.mpcp_cur = [nbytes, llid, deadline, slot, 0, self.cycle]
            self.mpcp_offers.append(self.cycle)
        if self.mpcp_cur is not None:
            nbytes, llid, deadline, slot, index, _ = self.mpcp_cur
            total = (nbytes + 3) // 4
            dut.mpcp_data.value = self._beat_word(TAG_MPCP, index, slot)
            dut.mpcp_keep.value = 0xF
            dut.mpcp_sof.value = 1 if index == 0 else 0
            dut.mpcp_eof.value = 1 if index == total - 1 else 0
            dut.mpcp_llid.value = llid
            dut.mpcp_has_deadline.value = 1 if deadline is not None else 0
            dut.mpcp_deadline.value = (deadline or 0) & 0xFFFFFFFF
            dut.mpcp_slot.value = slot
            dut.mpcp_valid.value = 1
        else:
            dut.mpcp_valid.value = 0
        if self.host_cur is None and self.host_frames:
            self.host_cur = [self.host_frames.pop(0), 0, self.cycle]
            self.host_offers.append(self.cycle)
        if self.host_cur is not None:
            nbytes, index, _ = self.host_cur
            total = (nbytes + 3) // 4
            dut.host_data.value = self._beat_word(TAG_HOST, index, 0)
            dut.host_keep.value = 0xF
            dut.host_sof.value = 1 if index == 0 else 0
            dut.host_eof.value = 1 if index == total - 1 else 0
            dut.host_valid.value = 1
        else:
            dut.host_valid.value = 0

        # MAC takes beats with a gap after each frame
        if self.mac_gap_left > 0:
            self.mac_gap_left -= 1
            self.mac_ready = 0
        elif self.out_cur is not None:
            self.mac_ready = 1
        else:
            self.mac_ready = 1 if self.rng.random() < self.mac_ready_prob else 0
        dut.mac_ready.value = self.mac_ready

    def _sample(self):
        dut = self.dut
        now = self.cycle
        if self.tracing:
            self._trace(now)
        if val(dut.rd_req_valid):
            self.req_seen.append(now)
        if val(dut.rd_req_valid) and self.req_ready:
            llid = val(dut.rd_req_llid)
            self.requests.append((now, llid))
            queue = self.queues.get(llid, [])
            if queue:
                nbytes = queue[0]
                self.serving = (llid, nbytes)
                delay = self.first_beat_delays.pop(0) if self.first_beat_delays else self.first_beat_delay
                self.reads.append({"llid": llid, "nbytes": nbytes, "left": (nbytes + 3) // 4,
                                   "first": now + delay, "request": now})
                if self.done_after is not None:
                    self.done_delay.append((now + self.done_after, llid, nbytes, None))
            else:
                self.done_delay.append((now + self.empty_delay, llid, 0, 1))
        if val(dut.rd_valid) and val(dut.rd_ready):
            head = self.reads[0]
            head["left"] -= 1
            if head["left"] == 0:
                self.reads.pop(0)
                if self.done_after is None:
                    llid, nbytes = head["llid"], head["nbytes"]
                    self.queues[llid].pop(0)
                    if self.feed:
                        self.feed(self, llid)
                    self.done_delay.append((now + 1, llid, nbytes, 0 if self.queues[llid] else 1))
                    self.serving = None
        if self.mpcp_cur is not None and val(dut.mpcp_valid) and val(dut.mpcp_ready):
            self.mpcp_cur[4] += 1
            if self.mpcp_cur[4] == (self.mpcp_cur[0] + 3) // 4:
                self.mpcp_cur = None
        if self.host_cur is not None and val(dut.host_valid) and val(dut.host_ready):
            self.host_cur[1] += 1
            if self.host_cur[1] == (self.host_cur[0] + 3) // 4:
                self.host_cur = None
        # First cycle in which each frame's sof is offered to the MAC, the clock after its selection
        if not (val(dut.mac_valid) and val(dut.mac_sof)):
            self.sof_shown = False
        elif not self.sof_shown:
            self.mac_shown.append((now, val(dut.mac_data_frame)))
            self.sof_shown = True
        if val(dut.mac_valid) and self.mac_ready:
            data = val(dut.mac_data)
            if val(dut.mac_sof):
                self.sof_shown = False
            if val(dut.mac_sof):
                self.check(self.out_cur is None, f"cycle {now}: sof inside a frame on the MAC side")
                tag = data >> 24
                kind = {TAG_DATA: "data", TAG_HOST: "host", TAG_MPCP: "mpcp"}.get(tag, "?")
                self.out_cur = Sent(kind, val(dut.mac_llid), 0, now, (data >> 12) & 0xFFF)
                if kind == "mpcp" and self.mpcp_cur is not None and self.mpcp_cur[2] is not None:
                    self.gates_sent.append((now, self.mpcp_cur[3], self.tq, self.mpcp_cur[2] & 0xFFFFFFFF))
            self.check(self.out_cur is not None, f"cycle {now}: beat outside a frame on the MAC side")
            if self.out_cur is not None:
                self.out_cur.nbytes += bin(val(dut.mac_keep)).count("1")
                self.out_cur.data_flags.append(val(dut.mac_data_frame))
                if val(dut.mac_eof):
                    self.out_cur.end = now
                    self.out.append(self.out_cur)
                    self.out_cur = None
                    self.mac_gap_left = self.mac_gap
        if val(dut.crypt_ann_valid):
            self.announcements.append((now, val(dut.crypt_ann_llid)))
        if val(dut.crypt_cancel_valid):
            self.cancels.append((now, val(dut.crypt_cancel_llid)))
        if val(dut.gate_late_valid):
            self.gate_late.append((now, val(dut.gate_late_slot), val(dut.gate_late_llid)))
        if val(dut.cnt_valid):
            self.cnt_events.append((now, val(dut.cnt_id), val(dut.cnt_llid)))
        if val(dut.irq_gate_late):
            self.irqs.append(now)
        for hook in self.on_cycle:
            hook(self)

    def _trace(self, now):
        """Keep what the announcement rules look at, one entry a cycle."""
        dut = self.dut
        mac_take = val(dut.mac_valid) and self.mac_ready
        self.trace.append(Cycle(
            cycle=now,
            core_ready=val(dut.core_ready),
            take=val(dut.rd_req_llid) if val(dut.rd_req_valid) and self.req_ready else None,
            empty_read=val(dut.rd_done_valid) and val(dut.rd_done_bytes) == 0,
            first_beat=val(dut.rd_valid) and val(dut.rd_sof),
            first_llid=val(dut.rd_llid),
            mpcp_valid=val(dut.mpcp_valid),
            host_valid=val(dut.host_valid),
            mpcp_end=val(dut.mpcp_valid) and val(dut.mpcp_ready) and val(dut.mpcp_eof),
            host_end=val(dut.host_valid) and val(dut.host_ready) and val(dut.host_eof),
            data_end=val(dut.rd_valid) and val(dut.rd_ready) and val(dut.rd_eof),
            gate_late=val(dut.gate_late_valid),
            control_start=mac_take and val(dut.mac_sof) and not val(dut.mac_data_frame),
            data_shown=val(dut.mac_valid) and val(dut.mac_sof) and val(dut.mac_data_frame),
            data_start=mac_take and val(dut.mac_sof) and val(dut.mac_data_frame),
            mac_llid=val(dut.mac_llid),
            ann=val(dut.crypt_ann_llid) if val(dut.crypt_ann_valid) else None,
            cancel=val(dut.crypt_cancel_llid) if val(dut.crypt_cancel_valid) else None))

    # Configuration bus

    async def shape(self, llid, quantum=2000, rate=0, bucket=0):
        _, err, _ = await self.cfg(llid, write=True, wdata=shaping_word(quantum, rate, bucket),
                                   table=TBL_SHAPING)
        self.check(not err, f"shaping write of LLID {llid:#x} refused")

    async def service(self, llid):
        rdata, err, _ = await self.cfg(llid, table=TBL_SERVICE)
        self.check(not err, f"service read of LLID {llid:#x} refused")
        return (signed(rdata & 0xFFFFFF, 24), signed((rdata >> 24) & 0xFFFFFFFF, 32),
                (rdata >> 56) & 0xFFFFFFFF)

    def data_out(self):
        return [(s.llid, s.nbytes) for s in self.out if s.kind == "data"]


class DrrModel:
    """Post-charged deficit round robin over saturated queues, from the documented rule.

    A visit adds the quantum (0 taken as 1) to the deficit, or to 0 when the deficit is positive,
    and requests frames while the deficit is positive, so a visit that starts in debt sends none.
    An LLID alone in the list never waits on its deficit: where the rule would make it wait, the
    deficit is set to the quantum and the visit goes on. Every visit is kept in `visits` as the
    LLID and the frames it sent.
    """

    def __init__(self, quanta, order):
        self.quanta = {llid: max(quantum, 1) for llid, quantum in quanta.items()}
        self.order = list(order)
        self.deficit = {llid: 0 for llid in order}
        self.visits = []

    def _start(self, llid):
        self.deficit[llid] = min(self.deficit[llid], 0) + self.quanta[llid]
        self._renew(llid)

    def _renew(self, llid):
        # Set a lone LLID's used-up deficit to the quantum
        if self.deficit[llid] <= 0 and not self.order:
            self.deficit[llid] = self.quanta[llid]

    def run(self, lengths, count):
        pos = {llid: 0 for llid in self.order}
        served = []
        while len(served) < count:
            llid = self.order.pop(0)
            self._start(llid)
            frames = []
            while self.deficit[llid] > 0 and len(served) < count:
                nbytes = lengths[llid][pos[llid]]
                pos[llid] += 1
                served.append((llid, nbytes))
                frames.append(nbytes)
                self.deficit[llid] -= nbytes
                self._renew(llid)
            self.visits.append((llid, frames))
            self.order.append(llid)
        return served[:count]

    def run_finite(self, queues):
        """Serve finite queues until all are empty; an emptied queue leaves the list."""
        queues = {llid: list(frames) for llid, frames in queues.items()}
        served = []
        while self.order:
            llid = self.order.pop(0)
            self._start(llid)
            frames = []
            while queues[llid] and self.deficit[llid] > 0:
                nbytes = queues[llid].pop(0)
                served.append((llid, nbytes))
                frames.append(nbytes)
                self.deficit[llid] -= nbytes
                if queues[llid]:
                    self._renew(llid)
            self.visits.append((llid, frames))
            if queues[llid]:
                self.order.append(llid)
            else:
                self.deficit[llid] = 0
        return served

    def continues(self):
        """For every frame served, whether it follows the frame before in the same visit."""
        flags = []
        for _, frames in self.visits:
            flags += [index > 0 for index in range(len(frames))]
        return flags


# A data frame is selected no earlier than this many clocks after its announcement, so that its
# Start word reaches gep_crypt 5 clocks after it: one clock to the sof handshake at the earliest
# and one through gep_mac's output register
ANNOUNCE_LEAD = 5
SELECT_TO_START = 2
SELECT_AGE = ANNOUNCE_LEAD - SELECT_TO_START
FIRST_BEAT_WAIT = 16


class AnnouncementModel:
    """The announcement rules of gep_dss replayed over a bench trace.

    The requests taken, the gep_dsq answers, the control sources and the MAC handshakes are taken
    from the trace. From them the model decides, clock by clock, when a frame is announced, when
    an announcement is cancelled and when a data frame may be selected, and the run is compared
    with those decisions. The selection follows the source order MPCP, host, data at a frame
    boundary, and a GATE counts as discarded where gate_late follows its selection.
    """

    def __init__(self, trace):
        self.trace = trace
        self.announced = []
        self.cancelled = []
        self.selected = []
        self.errors = []
        self.causes = {"empty": 0, "start": 0, "timeout": 0}

    def error(self, cycle, text):
        self.errors.append(f"cycle {cycle}: {text}")

    def run(self):
        sel = "idle"
        frame = None
        due = None
        for index, now in enumerate(self.trace):
            cycle = now.cycle
            following = self.trace[index + 1] if index + 1 < len(self.trace) else None
            cancels = []
            anns = []

            # A cancel decided in the clock before
            if due is not None:
                cancels.append(due)
                due = None

            # One request waits for its selection at a time
            if now.take is not None and frame is not None and not now.empty_read:
                self.error(cycle, f"request for {now.take:#x} taken while {frame['llid']:#x} waits")

            # Empty read: cancel at once if live, and the frame is gone
            if now.empty_read and frame is not None:
                if frame["live"]:
                    cancels.append(frame["llid"])
                    self.causes["empty"] += 1
                frame = None

            # Announce the frame whose read is taken
            if now.take is not None:
                frame = {"llid": now.take, "live": True, "at": cycle, "offered": False}
                anns.append(now.take)

            boundary = sel == "idle" and now.core_ready
            alone = boundary and not now.mpcp_valid and not now.host_valid and now.first_beat
            if frame is not None and sel != "data" and now.first_beat and cycle > frame["at"]:
                frame["offered"] = True

            # Announce a cancelled frame again once its first beat waits alone
            if frame is not None and not frame["live"] and now.take is None and alone \
                    and not now.empty_read:
                frame.update(live=True, at=cycle)
                anns.append(frame["llid"])

            # A control frame start, or the first clock of a late GATE's discard, cancels a live
            # announcement, or one made in its clock
            started = now.control_start or now.gate_late
            timeout = (frame is not None and frame["live"] and cycle - frame["at"] == FIRST_BEAT_WAIT
                       and not frame["offered"] and not now.empty_read)
            if frame is not None and frame["live"] and (started or timeout):
                due = frame["llid"]
                frame["live"] = False
                self.causes["start" if started else "timeout"] += 1

            # Select a data frame only at its lead
            select = (alone and frame is not None and frame["live"]
                      and cycle - frame["at"] >= SELECT_AGE)
            if select:
                if now.first_llid != frame["llid"]:
                    self.error(cycle, f"frame of {now.first_llid:#x} offered under {frame['llid']:#x}")
                self.selected.append((cycle, frame["llid"]))
                frame = None

            for llid in anns:
                self.announced.append((cycle, llid))
            for llid in cancels:
                self.cancelled.append((cycle, llid))

            # Follow the selection register
            if sel == "idle":
                if now.core_ready and now.mpcp_valid:
                    late = following is not None and following.gate_late
                    sel = "discard" if late else "mpcp"
                elif now.core_ready and now.host_valid:
                    sel = "host"
                elif select:
                    sel = "data"
            elif sel == "mpcp":
                if following is not None and following.gate_late:
                    sel = "discard"
                elif now.mpcp_end:
                    sel = "idle"
            elif sel == "discard" and now.mpcp_end:
                sel = "idle"
            elif sel == "host" and now.host_end:
                sel = "idle"
            elif sel == "data" and now.data_end:
                sel = "idle"
        return self

    def observed(self):
        announced = [(t.cycle, t.ann) for t in self.trace if t.ann is not None]
        cancelled = [(t.cycle, t.cancel) for t in self.trace if t.cancel is not None]
        shown = [t.cycle - 1 for t, before in zip(self.trace[1:], self.trace)
                 if t.data_shown and not before.data_shown]
        return announced, cancelled, shown

    def compare(self, bench):
        """Check the run against the model and log what it saw."""
        announced, cancelled, shown = self.observed()
        for error in self.errors:
            bench.check(False, error)
        for name, got, want in (("announcements", announced, self.announced),
                                ("cancels", cancelled, self.cancelled),
                                ("data selections", shown, [cycle for cycle, _ in self.selected])):
            first = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), None)
            if first is None and len(got) != len(want):
                first = min(len(got), len(want))
            bench.check(first is None, f"{name} depart from the rules at entry {first}: got "
                                       f"{got[first:first + 3] if first is not None else ''}, the rules give "
                                       f"{want[first:first + 3] if first is not None else ''}")
        bench.log.info(f"{len(announced)} announcements, {len(cancelled)} cancels "
                       f"({self.causes}), {len(shown)} data selections, as the rules give")


def crypt_view(trace):
    """Replay the announcements and cancels as gep_crypt takes them, and pair the data frames with
    them in order. A cancel takes the youngest announcement not cancelled and not yet met by its
    frame, made before the cancel's clock. Returns the faults found."""
    held = []
    errors = []
    must_cancel = []
    for now in trace:
        cycle = now.cycle
        if now.cancel is not None:
            target = next((entry for entry in reversed(held) if not entry["cancelled"]
                           and entry["at"] < cycle), None)
            if target is None:
                errors.append(f"cycle {cycle}: cancel of {now.cancel:#x} with no announcement to cancel")
            elif target["llid"] != now.cancel:
                errors.append(f"cycle {cycle}: cancel of {now.cancel:#x} meets the announcement of "
                              f"{target['llid']:#x}")
            else:
                target["cancelled"] = True
        for entry in must_cancel:
            if not entry["cancelled"]:
                errors.append(f"cycle {cycle}: the announcement of {entry['llid']:#x} made at "
                              f"{entry['at']} was passed by a control frame and not cancelled")
        must_cancel = []
        if now.ann is not None:
            held.append({"at": cycle, "llid": now.ann, "cancelled": False})
        if now.control_start or now.gate_late:
            must_cancel = [entry for entry in held if not entry["cancelled"]]
        if now.data_start:
            live = [entry for entry in held if not entry["cancelled"]]
            if not live:
                errors.append(f"cycle {cycle}: data frame of {now.mac_llid:#x} with no announcement")
                continue
            entry = live[0]
            lead = cycle + 1 - entry["at"]
            if entry["llid"] != now.mac_llid:
                errors.append(f"cycle {cycle}: data frame of {now.mac_llid:#x} meets the announcement "
                              f"of {entry['llid']:#x}")
            if lead < ANNOUNCE_LEAD:
                errors.append(f"cycle {cycle}: Start word {lead} clocks after its announcement at "
                              f"gep_crypt, {ANNOUNCE_LEAD} needed")
            del held[:held.index(entry) + 1]
    return errors


def check_announcements(bench):
    """Check a traced run against the announcement rules and against gep_crypt's view of it."""
    model = AnnouncementModel(bench.trace).run()
    model.compare(bench)
    for error in crypt_view(bench.trace)[:5]:
        bench.check(False, error)
    return model
