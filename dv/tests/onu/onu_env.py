# ONU top-level testbench

from cocotb.triggers import RisingEdge, SimTimeoutError, with_timeout

from env.bench import CLOCK_NS, Bench, CheckFailure, EgressBeat
from env.olt_emulator import OltEmulator
from env.waits import Handles, sample
from model import mpcp
from model.gep_model import frames, rs

TQ_CLOCKS = 5
ONU_MAC = bytes.fromhex("020e000000a7")
QUEUES = 8
SETS = 4

# Settings that the OLT would give in REGISTER and the discovery GATE
LASER_ON = 16
LASER_OFF = 16
SYNC_TIME = 32
IDLE_RUN = 8

# Clocks from the sof handshake at gep_mac to the Start word out of gep_rs
TX_LEAD = 2

# Queue length rule of the priority queues
STRETCH = 3748
OVERHEAD = 24
THRESHOLDS = (2000, 4000, 6000, 65535)


def frame_tq(size, stretch=STRETCH, overhead=OVERHEAD):
    """Length in TQ that the ONU reports for a frame of size bytes (DA to payload)."""
    return -(-((max(size, 60) + overhead) * stretch) // (1 << 16))


class QueueModel:
    """Frames given to the ingress, by priority, minus the frames seen upstream."""

    def __init__(self):
        self.queues = [[] for _ in range(QUEUES)]

    def add(self, priority, frame):
        self.queues[priority].append(frame)

    def remove(self, frame):
        for queue in self.queues:
            if queue and queue[0] == frame:
                queue.pop(0)
                return True
        return False

    def find(self, frame):
        for priority, queue in enumerate(self.queues):
            if frame in queue:
                return priority, queue.index(frame)
        return None

    def qlen(self, threshold):
        values = []
        for queue in self.queues:
            total = used = 0
            for frame in queue:
                if used + len(frame) > threshold:
                    break
                used += len(frame)
                total += frame_tq(len(frame))
            values.append(total)
        return values

    def report(self):
        return [self.qlen(limit) for limit in THRESHOLDS]

    def empty(self):
        return not any(self.queues)


class OnuBench(Bench):
    """The shared bench plus laser, receive Start and dark-transmit sampling."""

    def __init__(self, dut, watchdog_cycles):
        super().__init__(dut, watchdog_cycles)
        self.laser = 0
        self.laser_edges = []
        self.rx_starts = []
        self.dark_words = []
        self.in_reset = []

    async def _sample(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        pins = Handles(dut)
        while True:
            await edge
            self.cycle += 1
            self.xgmii_tx.sample(self.cycle)
            if sample(pins.s_axis_tvalid) == 1:
                if sample(pins.s_axis_tready) == 1:
                    self.ingress_handshakes.append((self.cycle, int(dut.s_axis_tlast.value)))
                else:
                    self.ingress_stalls.append(self.cycle)
            if sample(pins.m_axis_tvalid) == 1 and sample(pins.m_axis_tready) == 1:
                self.egress_beats.append(EgressBeat(
                    self.cycle, self.known(dut.m_axis_tdata), self.known(dut.m_axis_tkeep) or 0,
                    self.known(dut.m_axis_tlast) or 0, self.known(dut.m_axis_tuser) or 0))

            # Laser edges and light-less transmit words
            laser = sample(pins.laser_en)
            if laser != self.laser:
                self.laser_edges.append((self.cycle, laser))
                self.laser = laser
            txd, txc = sample(pins.xgmii_txd), sample(pins.xgmii_txc)
            word = None if txd is None or txc is None else (txd, txc)
            if word is not None:
                if word != (0x07070707, 0xF) and laser != 1 and len(self.dark_words) < 20:
                    self.dark_words.append((self.cycle, word))

            # Receive Start words, to place every injected DA in clocks
            rxd, rxc = sample(pins.xgmii_rxd), sample(pins.xgmii_rxc)
            if rxd is not None and rxc is not None and rxc & 1 and rxd & 0xFF == 0xFB:
                self.rx_starts.append(self.cycle)

            # Port state while the core reset is low
            if sample(pins.rst_n) == 0:
                self.in_reset.append((self.cycle, str(dut.s_axis_tready.value),
                                      str(dut.m_axis_tvalid.value), word, laser))

    def laser_rise_near(self, cycle, window):
        return [c for c, v in self.laser_edges if v == 1 and cycle - window <= c <= cycle + window]

    def laser_fall_after(self, cycle):
        return next((c for c, v in self.laser_edges if v == 0 and c > cycle), None)

    def finish(self):
        for cycle, word in self.dark_words[:5]:
            self.check(False, f"non-idle word {word[1]:x}/{word[0]:08x} at the transmit pins in "
                              f"clock {cycle} with the laser off")
        super().finish()


class Olt(OltEmulator):
    """OLT emulator that also records where each injected DA landed in clocks."""

    def __init__(self, bench):
        super().__init__(bench)
        self.sent = []
        self.windows = []

    async def send_mpcpdu(self, build, llid):
        bench = self.bench
        mark = len(bench.rx_starts)
        timestamp = await super().send_mpcpdu(build, llid)
        if len(bench.rx_starts) <= mark:
            raise CheckFailure("injected MPCPDU never reached the receive pins")
        # Take the DA clock from the pins, not from the emulator's intent
        da_cycle = bench.rx_starts[mark] + 2
        self.sent.append((da_cycle, timestamp, llid))
        return timestamp

    async def discovery_gate(self, start_after=300, length=2000, sync_time=SYNC_TIME):
        start, length = await super().discovery_gate(start_after, length, sync_time)
        self.windows.append(("discovery", start, length))
        return start, length

    async def gate(self, llid, start_after=300, length=400):
        start, length = await super().gate(llid, start_after, length)
        self.windows.append(("normal", start, length))
        return start, length

    async def deregister(self, onu_mac, port):
        await self.register(onu_mac, port, flags=mpcp.REG_DEREGISTER)

    def local_clocks(self, cycle):
        """ONU local time in clocks at a bench clock, from the last timestamp before it."""
        reference = [(da, ts) for da, ts, _ in self.sent if da <= cycle]
        if not reference:
            return None
        da, ts = reference[-1]
        return (TQ_CLOCKS * ts + cycle - da) % mpcp.CLOCK_MOD

    def frames_since(self, mark):
        return self.upstream[mark:]


def mpcp_timestamp_checks(bench, olt, since=0):
    """Every upstream MPCPDU carries the local time at which its DA left the pins."""
    checked = 0
    for line, _, _, kind, body in olt.upstream[since:]:
        if frames.classify(body) not in ("report", "register_req", "register_ack", "mpcp"):
            continue
        da_cycle = line.start_cycle + 2
        local = olt.local_clocks(da_cycle)
        if local is None:
            bench.check(False, f"{kind} at clock {line.start_cycle} sent before any timestamp")
            continue
        stamp = frames.timestamp(body)
        bench.check(local % TQ_CLOCKS == 0,
                    f"{kind}: DA left at clock {da_cycle}, phase {local % TQ_CLOCKS}, not 0")
        bench.check(stamp == local // TQ_CLOCKS,
                    f"{kind}: timestamp {stamp}, local time at the DA {local // TQ_CLOCKS} TQ "
                    f"phase {local % TQ_CLOCKS} (error {stamp - local // TQ_CLOCKS} TQ)")
        checked += 1
    return checked


def grant_checks(bench, olt, start, length, lines, on=LASER_ON, sync=SYNC_TIME, off=LASER_OFF,
                 what="grant"):
    """Laser and frame placement of one grant (second review case 4)."""
    base = olt.local_clocks(TQ_CLOCKS * start)
    shift = TQ_CLOCKS * start - base if base is not None else 0
    laser_on = TQ_CLOCKS * start + shift
    first_data = laser_on + TQ_CLOCKS * (on + sync)
    laser_off = laser_on + TQ_CLOCKS * (length - off)
    for line in lines:
        bench.check(line.start_cycle >= first_data,
                    f"{what} at TQ {start}: frame Start at clock {line.start_cycle}, "
                    f"{first_data - line.start_cycle} clocks before laser-on plus sync ends")
        bench.check(line.end_cycle < laser_off,
                    f"{what} at TQ {start}: frame ends at clock {line.end_cycle}, laser-off time "
                    f"begins at {laser_off}")
    rises = bench.laser_rise_near(laser_on, TQ_CLOCKS * 20)
    if not bench.check(rises == [laser_on], f"{what} at TQ {start}: laser_en rose at {rises}, "
                                            f"expected clock {laser_on}"):
        return
    fall = bench.laser_fall_after(rises[0])
    last = max([line.end_cycle for line in lines], default=0)
    latest = max(laser_off, last + IDLE_RUN + 1) + 1
    bench.check(fall is not None and laser_off <= fall <= latest,
                f"{what} at TQ {start}: laser_en fell at {fall}, expected from {laser_off} "
                f"to {latest}")


def lines_in(olt, start, length, mark=0):
    low = TQ_CLOCKS * start - TQ_CLOCKS * 50
    high = TQ_CLOCKS * (start + length) + TQ_CLOCKS * 50
    return [item for item in olt.upstream[mark:] if low <= item[0].start_cycle < high]


def report_values(body):
    """Queue-set values of a REPORT, queues not in the bitmap read as 0."""
    pdu = mpcp.decode(body)
    return [[value or 0 for value in qset] for qset in pdu.queue_sets]


async def program_onu(bench, tx_lead=TX_LEAD):
    await bench.write("SA_HI", (ONU_MAC[0] << 8) | ONU_MAC[1], unit="mpcp")
    await bench.write("SA_LO", int.from_bytes(ONU_MAC[2:6], "big"), unit="mpcp")
    await bench.write("LASER", (LASER_OFF << 8) | LASER_ON, unit="mpcp")
    await bench.write("OGATE_LASER_ON", LASER_ON)
    await bench.write("OGATE_LASER_OFF", LASER_OFF)
    await bench.write("OGATE_SYNC", SYNC_TIME)
    await bench.write("OGATE_IDLE_RUN", IDLE_RUN)
    if tx_lead is not None:
        await bench.write("OGATE_TX_LEAD", tx_lead)


async def discover(bench, olt, llid, length=600):
    """Discovery GATE, REGISTER_REQ check and REGISTER; returns the REGISTER_REQ line."""
    mark = len(olt.upstream)
    start, length = await olt.discovery_gate(start_after=300, length=length)
    bench.say(f"discovery GATE for TQ {start}, {length} TQ")
    await bench.wait_for(lambda: any(k == "register_req" for _, _, _, k, _ in olt.upstream[mark:]),
                         TQ_CLOCKS * (start + length - olt.now()) + 4000, "REGISTER_REQ")
    line, mode, req_llid, _, body = next(item for item in olt.upstream[mark:]
                                         if item[3] == "register_req")
    pdu = mpcp.decode(body)
    bench.say(f"REGISTER_REQ at clock {line.start_cycle}")
    bench.check(mode == 0 and req_llid == rs.BROADCAST_LLID,
                f"REGISTER_REQ with mode {mode} LLID {req_llid:#x}, expected mode 0 LLID 0x7fff")
    bench.check(frames.fcs_ok(line.body), "REGISTER_REQ FCS wrong")
    bench.check(pdu.da == mpcp.MAC_CONTROL_DA and pdu.sa == ONU_MAC,
                f"REGISTER_REQ DA {pdu.da.hex()} SA {pdu.sa.hex()}")
    bench.check((pdu.flags, pdu.pending_grants, pdu.disc_info, pdu.laser_on, pdu.laser_off)
                == (1, 4, 0x0022, LASER_ON, LASER_OFF),
                f"REGISTER_REQ flags {pdu.flags}, pending {pdu.pending_grants}, discovery "
                f"information {pdu.disc_info:#x}, laser {pdu.laser_on}/{pdu.laser_off}")
    await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 200)
    grant_checks(bench, olt, start, length, [line], what="discovery window")
    await olt.register(frames.mac_text(ONU_MAC), llid, sync_time=SYNC_TIME,
                       laser_on=LASER_ON, laser_off=LASER_OFF)
    await bench.clocks(100)
    status = await bench.read("STATUS", unit="mpcp")
    bench.check(status & 1 and (status >> 1) & 3 == 2 and (status >> 16) & 0x7FFF == llid,
                f"STATUS {status:#x} after REGISTER, expected registered, state 2, LLID {llid:#x}")
    return line


async def register(bench, olt, llid, tx_lead=TX_LEAD):
    """Discovery, REGISTER and the REGISTER_ACK grant."""
    await program_onu(bench, tx_lead)
    await discover(bench, olt, llid)
    mark = len(olt.upstream)
    start, length = await olt.gate(llid, length=200)
    await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 200)
    lines = lines_in(olt, start, length, mark)
    kinds = [kind for _, _, _, kind, _ in lines if kind != "data"]
    bench.check(kinds == ["register_ack", "report"],
                f"REGISTER_ACK grant carried MPCPDUs {kinds}, expected REGISTER_ACK then REPORT")
    for line, mode, frame_llid, kind, body in lines:
        bench.check(mode == 0 and frame_llid == llid,
                    f"{kind} with mode {mode} LLID {frame_llid:#x}, expected mode 0 LLID {llid:#x}")
        if kind == "register_ack":
            pdu = mpcp.decode(body)
            bench.check((pdu.flags, pdu.port, pdu.sync_time) == (1, llid, SYNC_TIME),
                        f"REGISTER_ACK flags {pdu.flags} port {pdu.port:#x} sync "
                        f"{pdu.sync_time}")
    grant_checks(bench, olt, start, length, [item[0] for item in lines],
                 what="REGISTER_ACK grant")
    status = await bench.read("STATUS", unit="mpcp")
    bench.check(status & 1 and (status >> 1) & 3 == 3 and (status >> 16) & 0x7FFF == llid,
                f"STATUS {status:#x} after REGISTER_ACK, expected state 3 with LLID {llid:#x}")
    bench.say(f"registered as LLID {llid:#x}")


async def flush(bench, olt, llid, length=1500):
    """Grant a long window so that nothing is left in the queues; returns its data frames."""
    mark = len(olt.upstream)
    start, length = await olt.gate(llid, length=length)
    await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 200)
    return [body for _, _, _, kind, body in olt.upstream[mark:] if kind == "data"]


async def run_onu(dut, body, watchdog_cycles, reset=True):
    """Run a test body on the ONU bench under a cycle watchdog."""
    bench = OnuBench(dut, watchdog_cycles)
    await bench.start()

    async def main():
        if reset:
            await bench.reset()
            await bench.close_ingress()
        await body(bench)

    try:
        await with_timeout(main(), watchdog_cycles * CLOCK_NS, "ns")
    except SimTimeoutError:
        bench.failures.append(f"watchdog: no completion within {watchdog_cycles} clocks")
    except CheckFailure as failure:
        bench.failures.append(str(failure))
    bench.finish()
    return bench
