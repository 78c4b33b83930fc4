# OLT and two ONUs through the fiber model

import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from env.bench import BROADCAST_LLID, EGRESS_ERROR, seed
from env.burst_pcs import IDLE_WORD, Burst, BurstPcs
from env.fiber import one_way_clocks
from env.gmii_pcs import RoutedBurstPcs
from env.regmap import RegisterMap, counter_ids
from env.waits import rising_edges, sample
from env.xgmii import XgmiiMonitor
from model import mpcp
from model.gep_model import frames
from model.rates import RATE_1G, RATE_10G
from onu_env import LASER_OFF, LASER_ON, SYNC_TIME, TX_LEAD

CLOCK_NS = 3.2
CLOCK_PS = 3200
PCLK_NS = 10.0
TQ_CLOCKS = 5

# Short spans keep the run inside its wall-clock budget
DISTANCES_KM = (0.5, 2.0)
ONU_MACS = (bytes.fromhex("020e00000101"), bytes.fromhex("020e00000202"))
OLT_MAC = bytes.fromhex("02000000aa01")
LOCK_CLOCKS = TQ_CLOCKS * SYNC_TIME - 20

# Dual-rate registers of the OLT, unit and byte offset
DISC_RATES = (6, 0x24)
BURST_LEAD_CYC = (7, 0x14)
BURST_LEAD_1G_CYC = (7, 0x28)
OLT_DISC_INFO = 0x0003
ONU_DISC_INFO = 0x0022
SYNC_1G = 53
GMII_NS = 8
GMII_PHASE_PS = 200
RATE_DROP_ID = counter_ids()["CNT_MPCP_RATE_DROP"]


class Port:
    """APB, ingress and egress of one build inside the wrapper."""

    def __init__(self, dut, name, log):
        self.name = name
        self.log = log
        self.dut = dut
        self.apb = ApbMaster(ApbBus.from_prefix(dut, name), dut.pclk, timeout_max=4000)
        self.apb.log.setLevel(logging.WARNING)
        self.ingress = None
        self.egress = []
        self.partial = bytearray()
        self.regs = RegisterMap()

    def signal(self, suffix):
        return getattr(self.dut, f"{self.name}_{suffix}")

    def egress_signals(self):
        """Handles of the egress port, looked up once for the per-clock sampling."""
        names = ("tvalid", "tdata", "tkeep", "tlast", "tuser")
        self.tvalid, self.tdata, self.tkeep, self.tlast, self.tuser = (
            self.signal(f"m_axis_{name}") for name in names)

    def attach(self):
        logging.getLogger(f"cocotb.{self.dut._name}.{self.name}_s_axis").setLevel(logging.WARNING)
        self.ingress = AxiStreamSource(AxiStreamBus.from_prefix(self.dut, f"{self.name}_s_axis"),
                                       self.dut.clk)

    def sample_egress(self):
        if sample(self.tvalid) != 1:
            return
        data = int(self.tdata.value)
        keep = int(self.tkeep.value)
        for lane in range(4):
            if keep >> lane & 1:
                self.partial.append((data >> (8 * lane)) & 0xFF)
        if self.tlast.value == 1:
            self.egress.append((bytes(self.partial), int(self.tuser.value)))
            self.partial = bytearray()

    async def write(self, name, value, unit=None):
        await self.apb.write(self.regs.address(name, unit), (value & 0xFFFFFFFF).to_bytes(4, "little"))

    async def read(self, name, unit=None):
        data = await self.apb.read(self.regs.address(name, unit))
        return int.from_bytes(data, "little")

    async def table_read(self, unit, table_id, index):
        await self.write("TBL_INDEX", index)
        await self.write("TBL_CTRL", unit | (table_id << 8) | (1 << 31))
        for _ in range(100):
            status = await self.read("TBL_STATUS")
            if not status & 1:
                break
        entry = 0
        for word in range(4):
            entry |= await self.read(f"TBL_DATA{word}") << (32 * word)
        return entry, status

    def data_frames(self):
        """Egress frames without the null beats of a core reset."""
        return [(data, user) for data, user in self.egress if data or not user & EGRESS_ERROR]


class Network:
    """Fiber, burst-mode PCS and per-clock sampling of the three builds."""

    def __init__(self, dut, dual_rate=False):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed())
        self.dual_rate = dual_rate
        self.cycle = 0
        self.reset_seen = False
        self.failures = []
        self.olt = Port(dut, "olt", self.log)
        self.onus = [Port(dut, f"onu{index}", self.log) for index in range(2)]
        self.delays = [one_way_clocks(km) for km in DISTANCES_KM]
        self.down = [deque([IDLE_WORD] * (delay - 1)) for delay in self.delays]
        if dual_rate:
            self.pcs = RoutedBurstPcs(self.route_at, lambda clock: False,
                                      lock_clocks=LOCK_CLOCKS, noise=0.0, rng=self.rng)
        else:
            self.pcs = BurstPcs(lock_clocks=LOCK_CLOCKS, noise=0.0, rng=self.rng)
        self.dark_words = [0, 0]
        self.bursts = [0, 0]
        self.lit = [False, False]
        self.upstream_kinds = [[], []]

        # Discovery GATEs, strobes and upstream bursts of the dual-rate case
        self.leads = (36, 36)
        self.max_rtt = 0
        self.switches = [(-10**9, RATE_10G)]
        self.strobes = []
        self.disc_gates = []
        self.burst_spans = [[], []]
        self.register_reqs = []
        self.down_monitor = XgmiiMonitor(None, None, "OLT transmit")
        self.down_monitor.listeners.append(self.downstream_frame)
        self.up_monitors = []
        for index in range(2):
            monitor = XgmiiMonitor(None, None, f"ONU {index} transmit")
            monitor.listeners.append(
                lambda frame, index=index: self.upstream_frame(index, frame))
            self.up_monitors.append(monitor)

    def route_at(self, cycle):
        """Rate of the PCS that the receiver model feeds at this clock."""
        for start, rate in reversed(self.switches):
            if cycle >= start:
                return rate
        return RATE_10G

    def downstream_frame(self, frame):
        pdu = mpcp.decode(frame.body)
        if pdu is None or pdu.opcode != mpcp.OP_GATE or not pdu.discovery:
            return
        window_bits = pdu.disc_info & mpcp.DISC_WINDOW_BITS
        rate = RATE_1G if window_bits == mpcp.DISC_INFO_1G else RATE_10G
        self.check(window_bits in (mpcp.DISC_INFO_1G, mpcp.DISC_INFO_10G),
                   f"discovery GATE with discovery information {pdu.disc_info:#06x}")
        want = mpcp.window_disc_info(OLT_DISC_INFO, rate)
        self.check(pdu.disc_info == want, f"discovery GATE of rate {rate} carries "
                                          f"{pdu.disc_info:#06x}, expected {want:#06x}")
        sync = SYNC_1G if rate == RATE_1G else SYNC_TIME
        self.check(pdu.sync_time == sync, f"discovery GATE of rate {rate} with sync time "
                                          f"{pdu.sync_time}, expected {sync}")

        # Place the window at the receiver from the DA clock and the timestamp
        da_cycle = frame.start_cycle + 2
        grant = pdu.grants[0]
        start = da_cycle + TQ_CLOCKS * mpcp.tq_diff(grant.start, pdu.timestamp)
        end = start + TQ_CLOCKS * (grant.length + self.max_rtt)
        self.disc_gates.append((da_cycle, rate, start, end))
        self.say(f"discovery GATE of {'1 Gb/s' if rate else '10 Gb/s'}, window at the "
                 f"receiver from clock {start} to {end}")

    def upstream_frame(self, index, frame):
        pdu = mpcp.decode(frame.body)
        if pdu is None or pdu.opcode != mpcp.OP_REGISTER_REQ:
            return
        arrival = frame.start_cycle + 2 + self.delays[index]
        self.register_reqs.append((index, arrival, pdu.disc_info))
        self.say(f"ONU {index} REGISTER_REQ with {pdu.disc_info:#06x} reaches the receiver at "
                 f"clock {arrival}")

    def say(self, text):
        self.log.info("[%d] %s", self.cycle, text)

    def check(self, condition, text):
        if not condition:
            self.failures.append(f"cycle {self.cycle}: {text}")
            self.log.error("[%d] CHECK FAILED: %s", self.cycle, text)
        return condition

    async def run_fiber(self):
        dut = self.dut
        olt_txd, olt_txc, rst_n = dut.olt_xgmii_txd, dut.olt_xgmii_txc, dut.rst_n
        strobe, strobe_rate = dut.olt_burst_start, dut.olt_burst_rate
        ports = [self.olt] + self.onus
        for port in ports:
            port.egress_signals()
        onu_pins = [(index, *(onu.signal(name) for name in ("xgmii_rxd", "xgmii_rxc", "laser_en",
                                                             "xgmii_txd", "xgmii_txc")))
                    for index, onu in enumerate(self.onus)]

        # Write a receive word only when it changes, because nothing else drives these inputs
        driven = {}

        def drive(signal, value):
            if driven.get(signal) != value:
                driven[signal] = value
                signal.value = value

        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle

            # Carry the downstream line to both ONUs
            txd, txc = sample(olt_txd), sample(olt_txc)
            if txd is None:
                word = IDLE_WORD
            elif txc is None:
                raise ValueError(f"X or Z on the OLT transmit control beside data {txd:#010x}")
            else:
                word = (txd, txc)
            if self.dual_rate:
                self.down_monitor.word(cycle, *word)
            for index, rxd, rxc, _, _, _ in onu_pins:
                line = self.down[index]
                line.append(word)
                data, ctrl = line.popleft()
                drive(rxd, data)
                drive(rxc, ctrl)

            # Send lit upstream words into the burst-mode receiver
            for index, _, _, laser_en, onu_txd, onu_txc in onu_pins:
                lit = sample(laser_en) == 1
                txd, txc = sample(onu_txd), sample(onu_txc)
                up = (txd, txc) if txd is not None and txc is not None else (0xFEFEFEFE, 0xF)
                if lit:
                    if not self.lit[index]:
                        self.bursts[index] += 1
                        if self.dual_rate:
                            self.burst_spans[index].append([cycle + self.delays[index], None])
                    self.pcs.submit(Burst(index, cycle + self.delays[index], [up]))
                    if self.dual_rate:
                        self.up_monitors[index].word(cycle, *up)
                elif up != IDLE_WORD:
                    self.dark_words[index] += 1
                if self.dual_rate and self.lit[index] and not lit:
                    self.burst_spans[index][-1][1] = cycle + self.delays[index]
                self.lit[index] = lit
            if self.dual_rate and sample(strobe) == 1:
                rate = sample(strobe_rate)
                self.strobes.append((cycle, rate))
                if rate is None:
                    self.check(False, "burst_rate is X or Z with burst_start")
                else:
                    self.switches.append((cycle + self.leads[rate], rate))
            data, ctrl = self.pcs.word_at(cycle + 1)
            drive(dut.olt_xgmii_rxd, data)
            drive(dut.olt_xgmii_rxc, ctrl)

            # Collect egress frames once an edge has seen the reset, because the flops start random
            if not self.reset_seen:
                self.reset_seen = sample(rst_n) == 0
                continue
            for port in ports:
                port.sample_egress()

    async def wait_for(self, predicate, limit, what):
        first = self.cycle
        while not predicate():
            if self.cycle - first > limit:
                raise AssertionError(f"timed out after {limit} clocks waiting for {what}")
            await rising_edges(self.dut.clk, 64, CLOCK_PS)


async def start(network):
    dut = network.dut
    dut.rst_n.value = 0
    dut.presetn.value = 0
    for port in [network.olt] + network.onus:
        for name, value in (("s_axis_tvalid", 0), ("m_axis_tready", 1), ("mdio_i", 1),
                            ("xgmii_rxd", 0x07070707), ("xgmii_rxc", 0xF), ("psel", 0),
                            ("penable", 0)):
            port.signal(name).value = value
    if network.dual_rate:
        for name, value in (("gmii_rx_clk", 0), ("gmii_rx_rst_n", 0), ("gmii_rxd", 0),
                            ("gmii_rx_dv", 0), ("gmii_rx_er", 0)):
            network.olt.signal(name).value = value
    await Timer(1, "ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    cocotb.start_soon(Clock(dut.pclk, PCLK_NS, unit="ns", impl="gpi").start())
    if network.dual_rate:
        # Keep the idle GMII clock's edges 0.2 ns after clk edges, away from them
        await Timer(GMII_PHASE_PS, "ps")
        cocotb.start_soon(Clock(dut.olt_gmii_rx_clk, GMII_NS, unit="ns", impl="gpi").start())
    cocotb.start_soon(network.run_fiber())
    await ClockCycles(dut.clk, 20)
    dut.rst_n.value = 1
    dut.presetn.value = 1
    if network.dual_rate:
        dut.olt_gmii_rx_rst_n.value = 1

    # Wait for every build, then close each ingress
    for port in [network.olt] + network.onus:
        for _ in range(400):
            if (await port.read("HOST_READY")) & 1:
                break
            await ClockCycles(dut.clk, 64)
        else:
            raise AssertionError(f"{port.name} never ready")
        port.attach()
    for port, user in [(network.olt, BROADCAST_LLID)] + [(onu, 0) for onu in network.onus]:
        await port.ingress.send(AxiStreamFrame(bytes(4), tuser=user))
        await port.ingress.wait()
    network.say("all three builds ready")


async def configure(network, rtt_max_tq, disc_rates=None):
    olt = network.olt
    await olt.write("SA_HI", (OLT_MAC[0] << 8) | OLT_MAC[1], unit="mpcp")
    await olt.write("SA_LO", int.from_bytes(OLT_MAC[2:], "big"), unit="mpcp")
    await olt.write("LASER", (LASER_OFF << 8) | LASER_ON, unit="mpcp")
    await olt.write("SYNC_TIME", SYNC_TIME, unit="mpcp")
    await olt.write("SYNC_TQ", SYNC_TIME)
    max_rtt = rtt_max_tq + 64
    network.max_rtt = max_rtt
    await olt.write("MAX_RTT_TQ", max_rtt)
    await olt.write("AHEAD_LIMIT_TQ", 216 + max_rtt + 614)
    await olt.write("DISC_PERIOD_TQ", 4000)
    await olt.write("DISC_LEN_TQ", 256)
    for index, onu in enumerate(network.onus):
        mac = ONU_MACS[index]
        await onu.write("SA_HI", (mac[0] << 8) | mac[1], unit="mpcp")
        await onu.write("SA_LO", int.from_bytes(mac[2:], "big"), unit="mpcp")
        await onu.write("SEED", 0x1234 + 0x4321 * index, unit="mpcp")
        await onu.write("LASER", (LASER_OFF << 8) | LASER_ON, unit="mpcp")
        await onu.write("OGATE_LASER_ON", LASER_ON)
        await onu.write("OGATE_LASER_OFF", LASER_OFF)
        await onu.write("OGATE_SYNC", SYNC_TIME)
        await onu.write("OGATE_TX_LEAD", TX_LEAD)

    # Open the first discovery period with the rates asked for
    if disc_rates is not None:
        leads = []
        for unit, offset in (BURST_LEAD_CYC, BURST_LEAD_1G_CYC):
            leads.append(int.from_bytes(await olt.apb.read((unit << 12) | offset), "little"))
        network.leads = tuple(leads)
        unit, offset = DISC_RATES
        await olt.apb.write((unit << 12) | offset, disc_rates.to_bytes(4, "little"))
        network.say(f"DISC_RATES {disc_rates:#x}, strobe leads {network.leads} clocks")

    # Restart discovery so that the first window comes at once
    control = olt.regs.address("CTRL", "dba")
    await olt.apb.write(control, (1).to_bytes(4, "little"))
    await olt.apb.write(control, (3).to_bytes(4, "little"))
    network.say(f"configured, largest RTT {max_rtt} TQ")


async def register(network):
    """Wait until both ONUs are registered and return their LLIDs."""
    dut = network.dut
    llids = [None, None]

    async def registered():
        for index, onu in enumerate(network.onus):
            status = await onu.read("STATUS", unit="mpcp")
            if status & 1 and (status >> 1) & 3 == 3:
                llids[index] = (status >> 16) & 0x7FFF
        return None not in llids

    first = network.cycle
    while not await registered():
        if network.cycle - first > 400000:
            raise AssertionError(f"registration incomplete after 400,000 clocks, LLIDs "
                                 f"{llids}, collisions {network.pcs.collisions}, bursts "
                                 f"{network.bursts}")
        await rising_edges(dut.clk, 2000, CLOCK_PS)
    network.say(f"both registered as LLIDs {llids}, {network.pcs.collisions} collided bursts")
    network.check(llids[0] != llids[1], f"both ONUs got LLID {llids[0]}")
    return llids


async def check_rtts(network, llids, rtts):
    """Compare each measured RTT with the fiber and return the link entries."""
    entries = []
    for index, llid in enumerate(llids):
        entry, status = await network.olt.table_read(5, 0, llid)
        rtt = (entry >> 32) & 0xFFFF
        model = rtts[index] / TQ_CLOCKS
        network.check(not status & 2 and abs(rtt - model) <= 1,
                      f"ONU {index} at {DISTANCES_KM[index]} km: RTT {rtt} TQ, fiber "
                      f"{model} TQ")
        network.say(f"ONU {index}: RTT {rtt} TQ, fiber {model} TQ")
        entries.append(entry)
    return entries


async def carry_traffic(network, llids, collisions):
    """Frames both ways after registration, checked byte for byte."""

    # Send broadcast and unicast frames downstream
    sent_down = [[], []]
    for number in range(12):
        target = number % 3
        llid = BROADCAST_LLID if target == 2 else llids[target]
        frame = frames.data_frame(network.rng.randint(60, 1500), network.rng, llid, number)
        await network.olt.ingress.send(AxiStreamFrame(frame, tuser=llid))
        for index in range(2):
            if target in (2, index):
                sent_down[index].append((frame, llid))

    # Queue frames upstream in both ONUs
    sent_up = [[], []]
    for number in range(8):
        for index, onu in enumerate(network.onus):
            frame = frames.data_frame(network.rng.randint(60, 1500), network.rng,
                                      llids[index], 100 + number)
            priority = network.rng.randrange(8)
            await onu.ingress.send(AxiStreamFrame(frame, tuser=priority))
            sent_up[index].append((frame, priority))

    # Let polling carry the frames
    def upstream_done():
        got = [data for data, _ in network.olt.data_frames()]
        return all(any(frame == data for data in got) for queue in sent_up for frame, _ in queue)

    try:
        await network.wait_for(upstream_done, 150000, "upstream frames at the OLT egress")
    except AssertionError as error:
        network.check(False, str(error))

    # Check the downstream frames byte for byte
    for index, onu in enumerate(network.onus):
        got = onu.data_frames()
        network.check(len(got) == len(sent_down[index]) and all(
            data == frame and user == llid
            for (data, user), (frame, llid) in zip(got, sent_down[index])),
            f"ONU {index} egress: {len(got)} frames, {len(sent_down[index])} expected, "
            f"first mismatch {next(((len(d), hex(u)) for (d, u), (f, l) in zip(got, sent_down[index]) if d != f or u != l), None)}")
        network.say(f"ONU {index}: {len(got)} downstream frames")

    # Check the upstream frames byte for byte and by LLID, in order within each priority,
    # because strict priority may send a later frame of a higher priority first
    got = network.olt.data_frames()
    for index in range(2):
        mine = [data for data, user in got if user & 0x7FFF == llids[index]]
        network.check(sorted(mine) == sorted(frame for frame, _ in sent_up[index]),
                      f"OLT egress from ONU {index}: {len(mine)} frames "
                      f"({[len(f) for f in mine][:10]}), sent {len(sent_up[index])} "
                      f"({[len(f) for f, _ in sent_up[index]][:10]})")
        for priority in range(8):
            queue = [frame for frame, level in sent_up[index] if level == priority]
            network.check([data for data in mine if data in queue] == queue,
                          f"OLT egress from ONU {index}: priority {priority} out of order")
    stray = [hex(user) for _, user in got if user & 0x7FFF not in llids]
    network.check(not stray, f"OLT egress frames with unknown TUSER {stray}")
    network.say(f"OLT egress: {len(got)} upstream frames")

    # Steady polling without collisions, dark data or words lost in the lock time
    network.check(network.pcs.collisions == collisions,
                  f"{network.pcs.collisions - collisions} bursts collided after registration")
    network.check(not any(network.dark_words),
                  f"ONUs sent {network.dark_words} non-idle words with the laser off")
    network.check(not network.pcs.lost_bursts,
                  f"{len(network.pcs.lost_bursts)} bursts lost {network.pcs.lost_frame_bytes} "
                  "frame bytes inside the receiver lock time")
    network.say(f"bursts per ONU {network.bursts}")
    for index, onu in enumerate(network.onus):
        status = await onu.read("STATUS", unit="mpcp")
        network.check(status & 1, f"ONU {index} lost its registration (STATUS {status:#x})")


async def watched(network, body, clocks):
    """Run the body under a cycle watchdog and raise the first failed check."""
    try:
        await with_timeout(body(), clocks * CLOCK_NS, "ns")
    except SimTimeoutError:
        network.failures.append(f"watchdog: no completion within {clocks:,} clocks")
    except AssertionError as error:
        network.failures.append(str(error))
    if network.failures:
        raise AssertionError(f"{len(network.failures)} checks failed, first: "
                             f"{network.failures[0]}")
    network.say("all checks passed")


@cocotb.test()
async def test_end_to_end(dut):
    """Discovery, registration, RTT, polling and data both ways through the fiber."""
    network = Network(dut)
    rtts = [2 * delay for delay in network.delays]

    async def body():
        await start(network)
        await configure(network, max(rtts) // TQ_CLOCKS + 1)
        llids = await register(network)
        collisions = network.pcs.collisions
        await check_rtts(network, llids, rtts)
        await carry_traffic(network, llids, collisions)

    await watched(network, body, 700000)


def overlaps(span, start, end):
    return span[0] < end and (span[1] is None or span[1] > start)


async def olt_counter(network, counter_id):
    """A counter of the OLT's global row, whose index is LLIDS * 32 + id."""
    llids = (await network.olt.read("HOST_BUILD")) >> 16
    entry, status = await network.olt.table_read(0, 0, llids * 32 + counter_id)
    network.check(not status & 2, f"counter {counter_id} read ended with an error")
    return entry & 0xFFFFFF


@cocotb.test()
async def test_end_to_end_both_rates(dut):
    """Both discovery rates, the 1 Gb/s window first, and a 10 Gb/s ONU build that ignores it."""
    network = Network(dut, dual_rate=True)
    rtts = [2 * delay for delay in network.delays]

    async def body():
        await start(network)

        # Open the first period with the 1 Gb/s window alone, then both rates
        await configure(network, max(rtts) // TQ_CLOCKS + 1, disc_rates=0x2)
        await network.wait_for(lambda: network.disc_gates, 40000, "the first discovery GATE")
        unit, offset = DISC_RATES
        await network.olt.apb.write((unit << 12) | offset, (0x3).to_bytes(4, "little"))
        first = network.disc_gates[0]
        network.check(first[1] == RATE_1G, "the first discovery GATE opened a 10 Gb/s window")
        network.say("DISC_RATES 0x3 from the next period on")

        llids = await register(network)
        collisions = network.pcs.collisions
        entries = await check_rtts(network, llids, rtts)
        for index, entry in enumerate(entries):
            rate = (entry >> 105) & 1
            network.check(rate == RATE_10G, f"ONU {index} registered with link rate {rate}")

        # Every REGISTER_REQ at 10 Gb/s, inside a 10 Gb/s discovery window
        rates = [rate for _, rate, _, _ in network.disc_gates]
        network.check(RATE_10G in rates and rates.count(RATE_1G) >= 2,
                      f"discovery windows of rates {rates}")
        network.check(network.register_reqs, "no REGISTER_REQ seen on the upstream")
        for index, arrival, info in network.register_reqs:
            network.check(info == ONU_DISC_INFO, f"ONU {index} REGISTER_REQ carries {info:#06x}")
            inside = [rate for _, rate, begin, end in network.disc_gates
                      if begin <= arrival < end]
            network.check(inside == [RATE_10G], f"ONU {index} REGISTER_REQ at clock {arrival} "
                                                f"falls in discovery windows of rates {inside}")

        await carry_traffic(network, llids, collisions)

        # No light from either ONU in any 1 Gb/s discovery window
        ones = [(begin, end) for _, rate, begin, end in network.disc_gates if rate == RATE_1G
                and end < network.cycle]
        for index, spans in enumerate(network.burst_spans):
            hits = [span for span in spans for begin, end in ones if overlaps(span, begin, end)]
            network.check(not hits, f"ONU {index} bursts at the receiver in 1 Gb/s discovery "
                                    f"windows: {hits[:3]}")
        network.say(f"{len(ones)} 1 Gb/s discovery windows without ONU light")

        # Each discovery window strobed with its rate
        strobed = 0
        for _, rate, begin, _ in network.disc_gates:
            if begin > network.cycle - 100:
                continue
            strobed += 1
            lead = network.leads[rate]
            near = [(cycle, seen) for cycle, seen in network.strobes
                    if abs(cycle - (begin - lead)) <= 2]
            network.check(near and all(seen == rate for _, seen in near),
                          f"discovery window of rate {rate} at clock {begin}: strobes {near} "
                          f"near clock {begin - lead}")
        network.say(f"{strobed} discovery windows strobed with their rate")
        network.check(not network.pcs.misrouted_words,
                      f"{network.pcs.misrouted_words} upstream words reached the receiver while "
                      "it was set to 1 Gb/s")

        # Nothing for the OLT's rate check to drop
        drops = await olt_counter(network, RATE_DROP_ID)
        network.say(f"CNT_MPCP_RATE_DROP {drops}")
        network.check(drops == 0, f"CNT_MPCP_RATE_DROP counted {drops}")

    await watched(network, body, 700000)
