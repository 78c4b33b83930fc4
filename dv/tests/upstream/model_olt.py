# OLT upstream control model

from collections import deque

from env.burst_pcs import IDLE_WORD, fcs, frame_words
from model import mpcp
from model.dba import Allocator, Allowance, DbaRegisters
from model.mpcp import CLOCK_MOD, TIME_MOD, TQ_CLOCKS, Mpcpdu, tq_diff
from model.timeline import Guards, Timeline


class StreamParser:
    """Frames from a stream of XGMII words, one word a clock."""

    def __init__(self, on_frame):
        self.on_frame = on_frame
        self.state = None

    def word(self, cycle, data, ctrl):
        for lane in range(4):
            byte = (data >> (8 * lane)) & 0xFF
            is_ctrl = (ctrl >> lane) & 1
            if self.state is None:
                if lane == 0 and is_ctrl and byte == 0xFB:
                    self.state = [cycle, bytearray([0x55]), False]
                continue
            if is_ctrl:
                if byte == 0xFD:
                    start, raw, errored = self.state
                    self.state = None
                    raw = bytes(raw)
                    if len(raw) >= 72:
                        llid = ((raw[5] & 0x7F) << 8) | raw[6]
                        good = not errored and fcs(raw[8:-4]) == raw[-4:]
                        self.on_frame(start, llid, raw[8:-4], good)
                    return
                if byte != 0x07:
                    self.state[2] = True
            else:
                self.state[1].append(byte)


class ModelOlt:
    """Discovery, registration, polling and the timeline of the OLT, per clock."""

    def __init__(self, cfg, mac, base_tq=0, allowance=None):
        self.cfg = cfg
        self.mac = mac
        self.base = TQ_CLOCKS * base_tq
        guards = Guards(cfg.laser_on, cfg.sync, cfg.laser_off)
        self.timeline = Timeline(guards, lead=cfg.lead, max_rtt=cfg.max_rtt)
        self.timeline.next_free = base_tq % TIME_MOD
        self.dba = Allocator(DbaRegisters(report=cfg.report_tq, max_frame=cfg.max_frame,
                                          cycle=cfg.cycle, excess=cfg.excess))
        self.allowance = allowance or Allowance()
        self.tx = deque()
        self.words = deque()
        self.parser = StreamParser(self.rx_frame)
        self.next_llid = 0
        self.links = {}
        self.open_windows = []
        self.last_discovery = None
        self.cycle = 0
        self.strobes = []
        self.fault = None

    def now_clocks(self, cycle):
        return (self.base + cycle) % CLOCK_MOD

    def now(self, cycle):
        return self.now_clocks(cycle) // TQ_CLOCKS

    # Transmit

    def send(self, pdu, llid, mode):
        self.tx.append((pdu, llid, mode))

    def next_tx_word(self, cycle):
        if not self.words and self.tx:
            # Hold the frame until its DA leaves at phase 0
            if (self.now_clocks(cycle) + 2) % TQ_CLOCKS == 0:
                pdu, llid, mode = self.tx.popleft()
                pdu.timestamp = ((self.now_clocks(cycle) + 2) // TQ_CLOCKS) % TIME_MOD
                if self.fault == "timestamp" and cycle > 200000:
                    pdu.timestamp += 1
                pdu.sa = self.mac
                self.words.extend(frame_words(mpcp.encode(pdu), llid, mode))
        return self.words.popleft() if self.words else IDLE_WORD

    # Receive

    def rx_frame(self, start, llid, frame, good):
        if not good:
            return
        pdu = mpcp.decode(frame)
        if pdu is None:
            return
        arrival = self.now_clocks(start + 2)
        rtt = mpcp.rtt_tq(arrival // TQ_CLOCKS, arrival % TQ_CLOCKS, pdu.timestamp)
        if pdu.opcode == mpcp.OP_REGISTER_REQ and llid == mpcp.BCAST_LLID:
            new = self.next_llid
            self.next_llid += 1
            if self.fault == "rtt":
                rtt += 2
            self.links[new] = {"rtt": rtt, "gen": 1, "mac": pdu.sa, "state": "pending"}
            self.send(Mpcpdu(opcode=mpcp.OP_REGISTER, da=pdu.sa, port=new, flags=mpcp.REG_ACK,
                             sync_time=self.cfg.sync, echoed_pending=pdu.pending_grants,
                             laser_on=self.cfg.laser_on, laser_off=self.cfg.laser_off),
                      mpcp.BCAST_LLID, 1)
            self.dba.set_allowance(new, self.allowance)
            self.dba.register(new, 1, self.now(self.cycle))
        elif pdu.opcode == mpcp.OP_REGISTER_ACK and llid in self.links:
            self.links[llid]["state"] = "registered"
        elif pdu.opcode == mpcp.OP_REPORT and llid in self.links:
            self.dba.report(llid, self.links[llid]["gen"], mpcp.queue_set_totals(pdu))

    # Scheduling

    def step(self, cycle, rx_word):
        self.cycle = cycle
        self.parser.word(cycle, *rx_word)
        now = self.now(cycle)
        if self.now_clocks(cycle) % TQ_CLOCKS == 0:
            self.schedule(now)
        return self.next_tx_word(cycle)

    def strobe(self, arrival):
        lead = TQ_CLOCKS * arrival - self.cfg.burst_lead - self.now_clocks(self.cycle)
        self.strobes.append(self.cycle + mpcp.clock_diff(lead % CLOCK_MOD, 0))

    def schedule(self, now):
        cfg = self.cfg
        self.dba.time_moved(now)
        for window in list(self.open_windows):
            if tq_diff(now, (window.arrival + window.gate_length + cfg.close_margin) % TIME_MOD) > 0:
                self.open_windows.remove(window)
                if window.kind == "normal":
                    self.dba.window_closed(window.llid, self.links[window.llid]["gen"])
        if len(self.tx) >= 2:
            return
        if tq_diff(self.timeline.next_free, now) > cfg.ahead_limit:
            return
        if self.last_discovery is None or tq_diff(now, self.last_discovery) >= cfg.disc_period:
            self.last_discovery = now
            window = self.timeline.place(None, cfg.disc_len, 0, now, kind="discovery")
            window.gate_length = cfg.disc_laser_on + cfg.sync + cfg.disc_len + cfg.disc_laser_off
            self.timeline.next_free = (window.arrival + window.gate_length + cfg.max_rtt) % TIME_MOD
            self.strobe(window.arrival)
            self.send(Mpcpdu(opcode=mpcp.OP_GATE, grants=[mpcp.Grant(window.start,
                                                                     window.gate_length)],
                             discovery=True, sync_time=cfg.sync, disc_info=mpcp.DISC_INFO_10G),
                      mpcp.BCAST_LLID, 1)
            return
        grant = self.dba.next_visit(now)
        if grant is None:
            return
        window = self.timeline.place(grant.llid, grant.length, self.links[grant.llid]["rtt"], now)
        if self.fault == "overlap" and self.cycle > 200000:
            self.timeline.next_free = (self.timeline.next_free - 10) % TIME_MOD
        self.open_windows.append(window)
        self.strobe(window.arrival)
        self.send(Mpcpdu(opcode=mpcp.OP_GATE, grants=[mpcp.Grant(window.start, window.gate_length,
                                                                 True)]), grant.llid, 0)
