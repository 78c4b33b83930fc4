"""Testbench and reference model for the downstream shared buffer."""

from cocotb.triggers import RisingEdge, Timer

from env.unit_bench import CLOCK_PS, CycleBench, val
from env.waits import Handles

BCAST = 0x7FFF
CELLS = 1024
CELL_WORDS = 32
MAX_FRAME = 2000

CNT_DSQ_DROP = 9
CNT_DSQ_FLUSH = 10
CNT_DSQ_RESET_DISCARD = 11

REG_STATUS = 0
REG_BCAST_DROP = 1
REG_BCAST_XOFF = 2
REG_BCAST_XON = 3
REG_BCAST_STATE = 4
TBL_QUEUE = 0
TBL_THRESH = 1

# First-beat bounds of the buffer page, in cycles
KEPT_BOUND = 4
NEAR_END_WORDS = 6
NEAR_END_EXTRA = 4
WRITER_BOUND = 5

# Flush bounds of the buffer page, in cycles: from the last event that a flush waits for, and from
# a close that waits for nothing
FLUSH_AFTER_WAIT = 8
FLUSH_AFTER_CLOSE = 12

# The write enable of a bank is no port, so the bench takes the latest cycle that the latency
# table allows for a frame's first word: 8 cycles after the first beat meets an idle ingress.
FIRST_WORD_WRITTEN = 8

INPUTS = ("cfg_valid", "cfg_is_table", "cfg_table_id", "cfg_index", "cfg_write",
          "cfg_wdata", "s_axis_tdata", "s_axis_tkeep", "s_axis_tlast", "s_axis_tuser",
          "s_axis_tvalid", "qctl_valid", "qctl_llid", "qctl_open", "rd_req_llid",
          "rd_req_valid", "rd_ready")


class QueueModel:
    """Cells, frames and XOFF state of one queue, from the buffer's packing rules."""

    def __init__(self):
        self.open = False
        self.frames = 0
        self.cells = 0
        self.head_off = 0
        self.tail_off = 0
        self.xoff = False

    def write(self, nbytes):
        words = (nbytes + 7) // 8
        if self.cells == 0:
            self.cells, self.head_off, self.tail_off = 1, 0, 0
        for _ in range(words):
            if self.tail_off == CELL_WORDS:
                self.cells += 1
                self.tail_off = 0
            self.tail_off += 1
        self.frames += 1

    def read(self, nbytes):
        words = (nbytes + 7) // 8
        for _ in range(words):
            if self.head_off == CELL_WORDS:
                self.cells -= 1
                self.head_off = 0
            self.head_off += 1
        self.frames -= 1
        if self.frames == 0:
            self.cells = 0


def first_beat_bound(base, words_left):
    """Cycles from a request to the first beat of a frame whose words are all in the RAM and whose
    first word lies words_left words before the end of its cell."""
    return base + (NEAR_END_EXTRA if words_left < NEAR_END_WORDS else 0)


class Frame:
    counter = 0

    def __init__(self, llid, payload):
        Frame.counter += 1
        self.ident = Frame.counter
        self.llid = llid
        self.payload = payload
        self.sent_at = None


def make_payload(rng, nbytes, ident):
    """Random bytes with the frame number up front, so every frame is unique."""
    head = ident.to_bytes(4, "little")
    body = bytes(rng.getrandbits(8) for _ in range(max(0, nbytes - 4)))
    return (head + body)[:nbytes]


class DsqBench(CycleBench):
    """Clock-by-clock drivers and monitors around tb_dsq."""

    def __init__(self, dut, rng=None):
        super().__init__(dut, rng)
        # Ingress
        self.tx_frames = []
        self.tx_frame = None
        self.tx_pos = 0
        self.tx_gap = 0.0
        self.tx_offer = False
        self.tx_pause_at = None
        self.sent = []
        self.accepted_beats = 0
        self.first_beat_cycle = {}
        # Egress
        self.rd_ready_prob = 1.0
        self.rd_ready = 1
        self.rx_beats = []
        self.received = []
        self.rx_in_frame = False
        self.underruns = 0
        self.underrun_at = []
        self.sof_cycle = {}
        # Scheduler model
        self.auto_sched = True
        self.active = []
        self.req_pending = None
        self.req_valid = 0
        self.outstanding = None
        self.rd_dones = []
        # Events
        self.cnt_events = []
        self.xoff_events = []
        self.flushed = []
        self.nonempty = []
        self.qctl_queue = []
        self.on_cycle = []
        self.driven = {}
        self.pins = Handles(dut)

    async def start(self, watchdog_cycles=200000, flush_reset=True):
        await self.power_up(INPUTS, watchdog_cycles)
        if flush_reset:
            await self.flush_reset_discard()

    async def flush_reset_discard(self):
        """Send the one-beat frame that the ingress throws away after reset."""
        marker = Frame(0, b"\xee")
        self.tx_frames.insert(0, marker)
        await self.wait_for(lambda: marker.sent_at is not None, 2000, "the discard frame")
        self.sent.remove(marker)
        await self.clocks(4)
        discards = [e for e in self.cnt_events if e[1] == CNT_DSQ_RESET_DISCARD]
        self.check(len(discards) == 1, f"{len(discards)} reset discards counted, 1 expected")
        self.cnt_events.clear()

    async def reset(self, cycles=3):
        """Core reset in the middle of whatever runs."""
        self.dut.rst_n.value = 0
        await Timer(cycles * CLOCK_PS, unit="ps")
        self.dut.rst_n.value = 1

    # Stimulus

    def send(self, llid, nbytes=None, payload=None):
        if payload is None:
            frame = Frame(llid, b"")
            frame.payload = make_payload(self.rng, nbytes, frame.ident)
        else:
            frame = Frame(llid, payload)
        self.tx_frames.append(frame)
        return frame

    def qctl(self, llid, is_open):
        self.qctl_queue.append((llid, 1 if is_open else 0))

    def tx_idle(self):
        return self.tx_frame is None and not self.tx_frames

    def drive(self, name, value):
        """Write an input only when its value changes, because a write is slow."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.pins, name).value = value

    def _drive(self):
        drive = self.drive
        # Ingress beats hold until taken
        if not self.tx_offer:
            if self.tx_frame is None and self.tx_frames:
                self.tx_frame = self.tx_frames.pop(0)
                self.tx_pos = 0
            if self.tx_frame is not None and self.tx_pause_at != (self.tx_frame.ident, self.tx_pos):
                if self.rng.random() >= self.tx_gap:
                    self.tx_offer = True
        if self.tx_offer:
            chunk = self.tx_frame.payload[self.tx_pos:self.tx_pos + 4]
            drive("s_axis_tdata", int.from_bytes(chunk.ljust(4, b"\0"), "little"))
            drive("s_axis_tkeep", (1 << len(chunk)) - 1)
            drive("s_axis_tlast", 1 if self.tx_pos + 4 >= len(self.tx_frame.payload) else 0)
            drive("s_axis_tuser", self.tx_frame.llid)
            drive("s_axis_tvalid", 1)
        else:
            drive("s_axis_tvalid", 0)

        # Egress backpressure
        self.rd_ready = 1 if self.rng.random() < self.rd_ready_prob else 0
        drive("rd_ready", self.rd_ready)

        # One read request at a time, round robin over non-empty queues
        if self.auto_sched and self.req_pending is None and self.outstanding is None and self.active:
            self.req_pending = self.active.pop(0)
        drive("rd_req_valid", 1 if self.req_pending is not None else 0)
        drive("rd_req_llid", self.req_pending if self.req_pending is not None else 0)

        if self.qctl_queue:
            llid, is_open = self.qctl_queue.pop(0)
            drive("qctl_valid", 1)
            drive("qctl_llid", llid)
            drive("qctl_open", is_open)
        else:
            drive("qctl_valid", 0)

    def _sample(self):
        dut = self.pins
        now = self.cycle
        if self.tx_offer and val(dut.s_axis_tready):
            if self.tx_pos == 0:
                self.first_beat_cycle[self.tx_frame.ident] = now
            self.tx_pos += 4
            self.accepted_beats += 1
            self.tx_offer = False
            if self.tx_pos >= len(self.tx_frame.payload):
                self.tx_frame.sent_at = now
                self.sent.append(self.tx_frame)
                self.tx_frame = None

        if val(dut.rd_valid) and self.rd_ready:
            beat = (val(dut.rd_data), val(dut.rd_keep), val(dut.rd_sof), val(dut.rd_eof),
                    val(dut.rd_err), val(dut.rd_llid))
            self.check(val(dut.rd_mpcpdu) == 0, "a data beat is marked as an MPCPDU")
            if beat[2]:
                self.check(not self.rx_in_frame, f"cycle {now}: sof inside a frame")
                self.rx_in_frame = True
                self.rx_beats = []
                self.rx_sof_cycle = now
            self.check(self.rx_in_frame, f"cycle {now}: beat outside a frame")
            self.rx_beats.append(beat)
            if beat[3]:
                self.rx_in_frame = False
                data = b"".join((b[0]).to_bytes(4, "little")[:bin(b[1]).count("1")]
                                for b in self.rx_beats)
                self.received.append((self.rx_beats[0][5], data, beat[4], self.rx_sof_cycle, now))
        elif self.rx_in_frame and not val(dut.rd_valid):
            self.underruns += 1
            self.log.debug("cycle %d: underrun after %d beats", now, len(self.rx_beats))
            self.underrun_at.append((now, len(self.rx_beats)))

        if self.req_pending is not None and val(dut.rd_req_ready):
            self.outstanding = self.req_pending
            self.req_pending = None

        if val(dut.rd_done_valid):
            llid, nbytes, empty = val(dut.rd_done_llid), val(dut.rd_done_bytes), val(dut.rd_done_empty)
            self.rd_dones.append((now, llid, nbytes, empty))
            self.check(self.outstanding == llid,
                       f"cycle {now}: rd_done for LLID {llid:#x}, request was {self.outstanding}")
            self.outstanding = None
            if not empty and llid not in self.active:
                self.active.append(llid)
        if val(dut.nonempty_valid):
            llid = val(dut.nonempty_llid)
            self.nonempty.append((now, llid))
            if llid not in self.active and self.outstanding != llid and self.req_pending != llid:
                self.active.append(llid)
        if val(dut.cnt_valid):
            self.cnt_events.append((now, val(dut.cnt_id), val(dut.cnt_llid), val(dut.cnt_amount)))
        if val(dut.xoff_valid):
            self.xoff_events.append((now, val(dut.xoff_llid), val(dut.xoff_state)))
        if val(dut.flushed_valid):
            self.flushed.append((now, val(dut.flushed_llid)))
        for hook in self.on_cycle:
            hook(self)

    # Configuration bus

    async def set_thresholds(self, llid, drop, xoff, xon):
        if llid == BCAST:
            for reg, value in ((REG_BCAST_DROP, drop), (REG_BCAST_XOFF, xoff), (REG_BCAST_XON, xon)):
                _, err, _ = await self.cfg(reg, write=True, wdata=value)
                self.check(not err, f"broadcast threshold register {reg} refused")
        else:
            data = drop | (xoff << 16) | (xon << 32)
            _, err, _ = await self.cfg(llid, write=True, wdata=data, table=TBL_THRESH)
            self.check(not err, f"threshold write of LLID {llid} refused")

    async def free_cells(self):
        rdata, err, _ = await self.cfg(REG_STATUS)
        self.check(not err, "status read refused")
        return (rdata >> 16) & 0x7FF

    async def open_queues(self, llids):
        for llid in llids:
            self.qctl(llid, True)
        await self.clocks(len(llids) + 8)

    async def drain(self, limit=200000):
        """Wait until everything offered has left or been accounted for."""
        quiet = 0
        for _ in range(limit):
            busy = (not self.tx_idle() or self.tx_offer or (self.active and self.auto_sched)
                    or self.outstanding is not None
                    or self.req_pending is not None or self.rx_in_frame)
            quiet = 0 if busy else quiet + 1
            if quiet > 60:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"the buffer did not drain in {limit} cycles")

    # Scoreboard

    def score(self, flushable=()):
        """Every frame sent leaves once, unaltered and in order, or is counted as dropped or flushed."""
        by_llid = {}
        for frame in self.sent:
            by_llid.setdefault(frame.llid, []).append(frame)
        drops = {}
        flushed_bytes = {}
        for _, cid, llid, amount in self.cnt_events:
            if cid == CNT_DSQ_DROP:
                drops.setdefault(llid, []).append(amount)
            elif cid == CNT_DSQ_FLUSH:
                flushed_bytes[llid] = flushed_bytes.get(llid, 0) + amount
        got = {}
        for llid, data, err, _, _ in self.received:
            got.setdefault(llid, []).append((data, err))
        delivered = 0
        for llid in set(by_llid) | set(got) | set(drops) | set(flushed_bytes):
            frames = by_llid.get(llid, [])
            index = {f.payload: i for i, f in enumerate(frames)}
            positions = []
            for data, err in got.get(llid, []):
                pos = index.get(data)
                self.check(pos is not None, f"LLID {llid:#x}: a frame of {len(data)} bytes left "
                                            f"that was never sent or was altered")
                self.check(not err, f"LLID {llid:#x}: a whole frame left with the error bit")
                if pos is not None:
                    positions.append(pos)
            self.check(positions == sorted(set(positions)),
                       f"LLID {llid:#x}: frames left out of order or twice")
            delivered += len(positions)
            left = [f for i, f in enumerate(frames) if i not in set(positions)]
            remaining = sorted(len(f.payload) for f in left)
            for amount in drops.get(llid, []):
                if amount in remaining:
                    remaining.remove(amount)
                else:
                    self.check(False, f"LLID {llid:#x}: a drop of {amount} bytes matches no frame")
            flushed = flushed_bytes.get(llid, 0)
            self.check(sum(remaining) == flushed,
                       f"LLID {llid:#x}: {len(remaining)} frames ({sum(remaining)} bytes) "
                       f"unaccounted, {flushed} bytes counted as flushed")
            if flushed:
                self.check(llid in flushable, f"LLID {llid:#x} was flushed without a close")
        return delivered
