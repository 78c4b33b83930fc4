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
        self.beats_left = 0
        self.beat_index = 0
        self.done_delay = []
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

        # Frame beats
        if self.serving is not None and self.beats_left > 0:
            llid, nbytes = self.serving
            total = (nbytes + 3) // 4
            index = total - self.beats_left
            last = self.beats_left == 1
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
        if val(dut.rd_req_valid):
            self.req_seen.append(now)
        if val(dut.rd_req_valid) and self.req_ready:
            llid = val(dut.rd_req_llid)
            self.requests.append((now, llid))
            queue = self.queues.get(llid, [])
            if queue:
                nbytes = queue[0]
                self.serving = (llid, nbytes)
                self.beats_left = (nbytes + 3) // 4
            else:
                self.done_delay.append((now + 2, llid, 0, 1))
        if val(dut.rd_valid) and val(dut.rd_ready):
            self.beats_left -= 1
            if self.beats_left == 0:
                llid, nbytes = self.serving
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
        if val(dut.mac_valid) and self.mac_ready:
            data = val(dut.mac_data)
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
        if val(dut.gate_late_valid):
            self.gate_late.append((now, val(dut.gate_late_slot), val(dut.gate_late_llid)))
        if val(dut.cnt_valid):
            self.cnt_events.append((now, val(dut.cnt_id), val(dut.cnt_llid)))
        if val(dut.irq_gate_late):
            self.irqs.append(now)
        for hook in self.on_cycle:
            hook(self)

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
