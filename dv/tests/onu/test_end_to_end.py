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
from env.regmap import RegisterMap
from env.waits import rising_edges, sample
from model.gep_model import frames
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

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed())
        self.cycle = 0
        self.reset_seen = False
        self.failures = []
        self.olt = Port(dut, "olt", self.log)
        self.onus = [Port(dut, f"onu{index}", self.log) for index in range(2)]
        self.delays = [one_way_clocks(km) for km in DISTANCES_KM]
        self.down = [deque([IDLE_WORD] * (delay - 1)) for delay in self.delays]
        self.pcs = BurstPcs(lock_clocks=LOCK_CLOCKS, noise=0.0, rng=self.rng)
        self.dark_words = [0, 0]
        self.bursts = [0, 0]
        self.lit = [False, False]
        self.upstream_kinds = [[], []]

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
                    self.pcs.submit(Burst(index, cycle + self.delays[index], [up]))
                elif up != IDLE_WORD:
                    self.dark_words[index] += 1
                self.lit[index] = lit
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
    await Timer(1, "ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    cocotb.start_soon(Clock(dut.pclk, PCLK_NS, unit="ns", impl="gpi").start())
    cocotb.start_soon(network.run_fiber())
    await ClockCycles(dut.clk, 20)
    dut.rst_n.value = 1
    dut.presetn.value = 1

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


async def configure(network, rtt_max_tq):
    olt = network.olt
    await olt.write("SA_HI", (OLT_MAC[0] << 8) | OLT_MAC[1], unit="mpcp")
    await olt.write("SA_LO", int.from_bytes(OLT_MAC[2:], "big"), unit="mpcp")
    await olt.write("LASER", (LASER_OFF << 8) | LASER_ON, unit="mpcp")
    await olt.write("SYNC_TIME", SYNC_TIME, unit="mpcp")
    await olt.write("SYNC_TQ", SYNC_TIME)
    max_rtt = rtt_max_tq + 64
    await olt.write("MAX_RTT_TQ", max_rtt)
    await olt.write("AHEAD_LIMIT_TQ", 185 + max_rtt + 614)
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

    # Restart discovery so that the first window comes at once
    control = olt.regs.address("CTRL", "dba")
    await olt.apb.write(control, (1).to_bytes(4, "little"))
    await olt.apb.write(control, (3).to_bytes(4, "little"))
    network.say(f"configured, largest RTT {max_rtt} TQ")


@cocotb.test()
async def test_end_to_end(dut):
    """Discovery, registration, RTT, polling and data both ways through the fiber."""
    network = Network(dut)
    rtts = [2 * delay for delay in network.delays]

    async def body():
        await start(network)
        await configure(network, max(rtts) // TQ_CLOCKS + 1)

        # Both ONUs discover and register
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
        collisions = network.pcs.collisions

        # Compare each measured RTT with the fiber
        for index, llid in enumerate(llids):
            entry, status = await network.olt.table_read(5, 0, llid)
            rtt = (entry >> 32) & 0xFFFF
            model = rtts[index] / TQ_CLOCKS
            network.check(not status & 2 and abs(rtt - model) <= 1,
                          f"ONU {index} at {DISTANCES_KM[index]} km: RTT {rtt} TQ, fiber "
                          f"{model} TQ")
            network.say(f"ONU {index}: RTT {rtt} TQ, fiber {model} TQ")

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

    try:
        await with_timeout(body(), 700000 * CLOCK_NS, "ns")
    except SimTimeoutError:
        network.failures.append("watchdog: no completion within 700,000 clocks")
    except AssertionError as error:
        network.failures.append(str(error))
    if network.failures:
        raise AssertionError(f"{len(network.failures)} checks failed, first: "
                             f"{network.failures[0]}")
    network.say("all checks passed")
