"""GMII receive packer of gep_rs, against a model of the packer table."""

import random
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.eth import GmiiFrame, GmiiSource

from env.unit_bench import seed
from framing_env import ERROR, IDLE, START, TERM, epon_preamble, fcs, gmii_lane, make_frame

PERIOD_PS = 8000
LANES = 4
WRITE_DELAY = 4
RUNS_MAX = 7
RESET_EDGES = 6
DRAIN_EDGES = 16
CARRIER_CODE = 0x0E


@dataclass(frozen=True)
class Byte:
    """Pin levels that the driver sets after one rising edge."""

    dv: int
    er: int
    data: int
    rst_n: int = 1


@dataclass(frozen=True)
class Sample:
    """Pins and outputs just before one rising edge."""

    rst_n: int
    dv: int
    er: int
    data: int
    valid: int
    word: int
    ctrl: int
    runs: int


@dataclass
class Received:
    """One frame as the written words carry it."""

    edge: int
    first: int
    octets: list
    closed: bool = False


def level(signal):
    value = signal.value
    return int(value) if value.is_resolvable else -1


def lanes_of(data, ctrl):
    return [((data >> (8 * lane)) & 0xFF, (ctrl >> lane) & 1) for lane in range(LANES)]


def pack(octets):
    data = ctrl = 0
    for lane, (byte, is_ctrl) in enumerate(octets):
        data |= byte << (8 * lane)
        ctrl |= is_ctrl << lane
    return data, ctrl


def gmii_frame(length, rng, llid=None):
    """GMII bytes of one frame of the given length (DA to FCS) with its EPON preamble."""
    llid = rng.randrange(1, 0x7FFF) if llid is None else llid
    frame = make_frame(length - 4, rng=rng)
    return [0x55] + epon_preamble(0, llid)[1:] + frame + list(fcs(frame))


def idle(count, rng):
    """RX_DV and RX_ER low, with RXD left random because the packer must ignore it."""
    return [Byte(0, 0, rng.randrange(256)) for _ in range(count)]


def carrier(count, rng):
    codes = (CARRIER_CODE, 0x0F, 0x1F, rng.randrange(256))
    return [Byte(0, 1, rng.choice(codes)) for _ in range(count)]


def frame_bytes(data, errors=()):
    return [Byte(1, int(index in errors), byte) for index, byte in enumerate(data)]


def segments(samples):
    """Each run of edges out of reset, with the edge that released it."""
    found = []
    edge = 1
    while edge < len(samples):
        if samples[edge].rst_n and not samples[edge - 1].rst_n:
            last = edge
            while last + 1 < len(samples) and samples[last + 1].rst_n:
                last += 1
            found.append((edge - 1, last))
            edge = last + 1
        else:
            edge += 1
    return found


def model_writes(samples):
    """Writes that the packer table and the word rules give for a sampled GMII trace.

    The byte taken at the edge that releases reset is lane 0 of the first word and
    decides whether a frame was already in progress. Returns the writes as
    (edge, data, ctrl, runs) and the frame starts as (edge, byte phase on the grid).
    """
    writes = []
    starts = []
    for release, last in segments(samples):
        state = "unseen"
        word_start = release
        octets = []
        runs = 0
        carrier_last = True
        for edge in range(release, last + 1):
            pins = samples[edge]

            # Map the byte to its lane character
            octet, state, opens = gmii_lane(state, pins)

            # Start a new word at a frame's first byte and drop the partial one
            if opens:
                starts.append((edge, edge - word_start))
                octets = []
                word_start = edge
            octets.append(octet)

            # Count a false-carrier run at its first byte
            in_carrier = not pins.dv and pins.er
            if in_carrier and not carrier_last:
                runs = min(runs + 1, RUNS_MAX)
            carrier_last = in_carrier

            # Write on the fourth edge after the lane-0 byte
            if len(octets) == LANES:
                write_edge = word_start + WRITE_DELAY
                if write_edge <= last:
                    writes.append((write_edge, *pack(octets), runs))
                octets = []
                runs = 0
                word_start = edge + 1
    return writes, starts


class PackerBench:
    """GMII drivers, a per-edge monitor and the checks on what the packer wrote."""

    def __init__(self, dut, name):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(f"{seed()}-{name}")
        self.samples = []
        self.source = None
        self.starts = []

    async def start(self):
        dut = self.dut
        dut.gmii_rx_rst_n.value = 0
        dut.gmii_rxd.value = 0
        dut.gmii_rx_dv.value = 0
        dut.gmii_rx_er.value = 0
        cocotb.start_soon(Clock(dut.gmii_rx_clk, PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self.monitor())
        for _ in range(RESET_EDGES):
            await RisingEdge(dut.gmii_rx_clk)
        dut.gmii_rx_rst_n.value = 1
        self.log.info(f"reset released after {RESET_EDGES} edges of gmii_rx_clk")

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.gmii_rx_clk)
            await ReadOnly()
            self.samples.append(Sample(
                rst_n=level(dut.gmii_rx_rst_n), dv=level(dut.gmii_rx_dv),
                er=level(dut.gmii_rx_er), data=level(dut.gmii_rxd),
                valid=level(dut.word_valid), word=level(dut.word_data),
                ctrl=level(dut.word_ctrl), runs=level(dut.word_false_carrier)))

    def gmii_source(self, gap):
        dut = self.dut
        self.source = GmiiSource(dut.gmii_rxd, dut.gmii_rx_er, dut.gmii_rx_dv, dut.gmii_rx_clk)
        self.source.ifg = gap
        return self.source

    async def drive(self, items):
        """Set one Byte on the pins after each rising edge, then leave them idle."""
        dut = self.dut
        for item in items:
            await RisingEdge(dut.gmii_rx_clk)
            dut.gmii_rx_rst_n.value = item.rst_n
            dut.gmii_rx_dv.value = item.dv
            dut.gmii_rx_er.value = item.er
            dut.gmii_rxd.value = item.data
        await RisingEdge(dut.gmii_rx_clk)
        dut.gmii_rx_dv.value = 0
        dut.gmii_rx_er.value = 0

    async def drain(self):
        for _ in range(DRAIN_EDGES):
            await RisingEdge(self.dut.gmii_rx_clk)
        await FallingEdge(self.dut.gmii_rx_clk)
        await ReadOnly()

    # Checks

    def writes(self):
        found = []
        for edge, sample in enumerate(self.samples):
            if sample.valid == 1:
                assert sample.rst_n == 1, f"edge {edge}: write while in reset"
                found.append((edge, sample.word, sample.ctrl, sample.runs))
            else:
                assert sample.valid == 0 or sample.rst_n != 1, f"edge {edge}: word_valid unknown"
        return found

    def check_model(self):
        """Every write, its edge, its lanes and its false-carrier count as the model gives them."""
        got = self.writes()
        want, self.starts = model_writes(self.samples)
        for index, (have, need) in enumerate(zip(got, want)):
            if have != need:
                raise AssertionError(
                    f"write {index}: got edge {have[0]} {have[1]:08x}/{have[2]:x} runs {have[3]}, "
                    f"model edge {need[0]} {need[1]:08x}/{need[2]:x} runs {need[3]}")
        assert len(got) == len(want), f"{len(got)} writes, the model gives {len(want)}"
        self.log.info(f"{len(got)} writes and {len(self.starts)} frame starts match the model")
        return got

    def check_timing(self):
        """Word spacing and the lane-0 to write delay, from the pins alone."""
        got = {edge: (data, ctrl) for edge, data, ctrl, _ in self.writes()}
        rises = 0
        for release, last in segments(self.samples):
            edges = sorted(edge for edge in got if release < edge <= last)

            # Four edges between writes unless the later one opens a frame
            for before, after in zip(edges, edges[1:]):
                first_lane = lanes_of(*got[after])[0]
                opens = first_lane in ((START, 1), (ERROR, 1))
                assert after - before == LANES or (after - before > LANES and opens), (
                    f"writes at edges {before} and {after}")

            # A frame's first byte is written in lane 0 four edges later
            dv = [self.samples[edge].dv for edge in range(release, last + 1)]
            for offset in range(1, len(dv)):
                edge = release + offset
                if not dv[offset] or dv[offset - 1] or edge + WRITE_DELAY > last:
                    continue
                restarts = [edge + step for step in range(1, WRITE_DELAY)
                            if dv[offset + step] and not dv[offset + step - 1]]
                if restarts:
                    continue
                rises += 1
                write = edge + WRITE_DELAY
                assert write in got, f"RX_DV rose at edge {edge}, no write at edge {write}"
                want = (ERROR if self.samples[edge].er else START, 1)
                lane0 = lanes_of(*got[write])[0]
                assert lane0 == want, f"edge {write}: lane 0 {lane0}, expected {want}"
        self.log.info(f"word spacing holds, {rises} frame starts written {WRITE_DELAY} edges later")

    def frames(self):
        """Frames in the written words, per reset segment."""
        by_edge = {edge: (data, ctrl) for edge, data, ctrl, _ in self.writes()}
        found = []
        for release, last in segments(self.samples):
            current = None
            for edge in sorted(e for e in by_edge if release < e <= last):
                for lane, (byte, is_ctrl) in enumerate(lanes_of(*by_edge[edge])):
                    if current is None:
                        if lane == 0 and is_ctrl and byte in (START, ERROR):
                            current = Received(edge, byte, [])
                        else:
                            assert (byte, is_ctrl) == (IDLE, 1), (
                                f"edge {edge} lane {lane}: {byte:#04x}/{is_ctrl} outside a frame")
                    elif is_ctrl and byte == TERM:
                        current.closed = True
                        found.append(current)
                        current = None
                    elif is_ctrl and byte == START:
                        found.append(current)
                        current = Received(edge, byte, [])
                    else:
                        current.octets.append((byte, is_ctrl))
            if current is not None:
                found.append(current)
        return found

    @staticmethod
    def check_frame(got, data, errors=(), label="frame"):
        want_first = ERROR if 0 in errors else START
        want = [(ERROR, 1) if index in errors else (byte, 0)
                for index, byte in enumerate(data) if index > 0]
        assert got.first == want_first, f"{label}: opens with {got.first:#04x}"
        assert got.closed, f"{label}: no Terminate"
        if got.octets != want:
            at = next((i for i, (a, b) in enumerate(zip(got.octets, want)) if a != b),
                      min(len(got.octets), len(want)))
            raise AssertionError(f"{label}: {len(got.octets)} octets, expected {len(want)}, "
                                 f"first difference at {at}")

    def carrier_runs(self):
        """False-carrier runs whose first byte is on an edge out of reset, from the pins."""
        count = 0
        for release, last in segments(self.samples):
            previous = True
            for edge in range(release, last + 1):
                pins = self.samples[edge]
                now = not pins.dv and pins.er
                count += int(now and not previous)
                previous = now
        return count


def phase_lengths(rng, count):
    """Frame lengths from 64 to 1,518 bytes whose remainders by four cycle through 0 to 3."""
    lengths = []
    for index in range(count):
        base = rng.choice([64, 1518, rng.randrange(64, 1519)])
        length = base - base % LANES + index % LANES
        lengths.append(length if length <= 1518 else length - LANES)
    return lengths


@cocotb.test()
async def test_frame_phases(dut):
    """Frames of 64 to 1,518 bytes from GmiiSource, starting at every byte phase of the grid."""
    bench = PackerBench(dut, "phases")
    await bench.start()

    # With a 12-byte gap a frame of length L moves the next start by L modulo 4
    source = bench.gmii_source(12)
    sent = []
    for length in phase_lengths(bench.rng, 24):
        data = gmii_frame(length, bench.rng)
        sent.append(data)
        await source.send(GmiiFrame(data))
    dut._log.info(f"sending {len(sent)} frames of {min(map(len, sent)) - 8} to "
                  f"{max(map(len, sent)) - 8} bytes")
    await source.wait()
    await bench.drain()

    bench.check_model()
    bench.check_timing()
    frames = bench.frames()
    assert len(frames) == len(sent), f"{len(frames)} frames written, {len(sent)} sent"
    for index, (got, data) in enumerate(zip(frames, sent)):
        bench.check_frame(got, data, label=f"frame {index}")
    phases = Counter(phase for _, phase in bench.starts)
    dut._log.info(f"frame starts by byte phase: {dict(sorted(phases.items()))}")
    assert all(phases[phase] >= 3 for phase in range(LANES)), f"phases {phases}"


@cocotb.test()
async def test_back_to_back(dut):
    """Back-to-back frames from GmiiSource with the 12-byte minimum gap, and with 8 bytes."""
    bench = PackerBench(dut, "back_to_back")
    await bench.start()
    source = bench.gmii_source(12)
    sent = []
    for gap in (12, 8):
        source.ifg = gap
        for _ in range(40):
            data = gmii_frame(bench.rng.choice([64, 65, 66, 67, bench.rng.randrange(64, 200)]),
                              bench.rng)
            sent.append(data)
            await source.send(GmiiFrame(data))
        dut._log.info(f"40 frames queued with a gap of {gap} bytes")
        await source.wait()
    await bench.drain()

    bench.check_model()
    bench.check_timing()
    frames = bench.frames()
    assert len(frames) == len(sent), f"{len(frames)} frames written, {len(sent)} sent"
    for index, (got, data) in enumerate(zip(frames, sent)):
        bench.check_frame(got, data, label=f"frame {index}")
    dut._log.info(f"{len(sent)} frames arrive whole")


@cocotb.test()
async def test_error_in_frame(dut):
    """RX_ER inside a frame at every lane, several in one frame, and on the last byte."""
    bench = PackerBench(dut, "error_in_frame")
    await bench.start()
    cases = [(position,) for position in range(1, 13)]
    cases += [(20, 21, 22, 23), (9, 30, 47), (71,)]
    script = idle(9, bench.rng)
    sent = []
    for errors in cases:
        data = gmii_frame(64, bench.rng)
        sent.append((data, errors))
        script += frame_bytes(data, errors) + idle(12 + bench.rng.randrange(LANES), bench.rng)
    dut._log.info(f"driving {len(cases)} frames with RX_ER at byte positions 1 to 71")
    await bench.drive(script)
    await bench.drain()

    bench.check_model()
    bench.check_timing()
    frames = bench.frames()
    assert len(frames) == len(sent), f"{len(frames)} frames written, {len(sent)} sent"
    lanes_hit = set()
    for index, (got, (data, errors)) in enumerate(zip(frames, sent)):
        bench.check_frame(got, data, errors, label=f"frame {index}")
        lanes_hit |= {position % LANES for position in errors}
    assert lanes_hit == set(range(LANES)), f"RX_ER only in lanes {lanes_hit}"
    dut._log.info("Error characters sit in the lanes of their bytes in every frame")


@cocotb.test()
async def test_error_first_byte(dut):
    """RX_ER on the byte at which RX_DV rises gives Error in lane 0 and no Start."""
    bench = PackerBench(dut, "error_first_byte")
    await bench.start()
    cases = [(0,), (0, 1), (0, 5, 6), (0,)]
    script = idle(6, bench.rng)
    sent = []
    for errors in cases:
        data = gmii_frame(bench.rng.randrange(64, 100), bench.rng)
        sent.append((data, errors))
        script += frame_bytes(data, errors) + idle(12 + bench.rng.randrange(LANES), bench.rng)
    await bench.drive(script)
    await bench.drain()

    bench.check_model()
    bench.check_timing()
    frames = bench.frames()
    assert len(frames) == len(sent), f"{len(frames)} frames written, {len(sent)} sent"
    for index, (got, (data, errors)) in enumerate(zip(frames, sent)):
        bench.check_frame(got, data, errors, label=f"frame {index}")
    dut._log.info(f"{len(sent)} frames open with Error and end with Terminate")


@cocotb.test()
async def test_false_carrier(dut):
    """False-carrier runs of one and several bytes, two in one word, and next to frames."""
    bench = PackerBench(dut, "false_carrier")
    await bench.start()
    rng = bench.rng

    # Place each pattern after a 12-byte frame, so lane = (offset from its start) % 4
    def after_frame(pattern):
        return frame_bytes(gmii_frame(64, rng)[:12]) + idle(4, rng) + pattern + idle(8, rng)

    script = idle(5, rng)
    script += after_frame(carrier(1, rng))
    script += after_frame(idle(1, rng) + carrier(1, rng) + idle(2, rng))
    script += after_frame(idle(2, rng) + carrier(9, rng))
    script += after_frame(carrier(1, rng) + idle(1, rng) + carrier(1, rng) + idle(1, rng))
    script += after_frame(idle(1, rng) + carrier(1, rng) + idle(1, rng) + carrier(1, rng))
    script += after_frame(carrier(3, rng) + idle(1, rng))

    # Runs that begin on the Terminate byte and just before a frame's first byte
    data = gmii_frame(64, rng)
    script += frame_bytes(data) + carrier(2, rng) + idle(6, rng)
    script += carrier(1, rng) + idle(1, rng) + frame_bytes(data) + idle(12, rng)
    script += idle(1, rng) + carrier(1, rng) + idle(1, rng) + frame_bytes(data) + idle(12, rng)
    for _ in range(20):
        script += carrier(rng.randrange(1, 6), rng) + idle(rng.randrange(1, 4), rng)
    expected = sum(1 for before, now in zip(script, script[1:])
                   if now.er and not now.dv and not (before.er and not before.dv))
    dut._log.info(f"driving {len(script)} bytes with {expected} false-carrier runs")
    await bench.drive(script)
    await bench.drain()

    writes = bench.check_model()
    bench.check_timing()
    counted = sum(runs for _, _, _, runs in writes)
    assert counted == bench.carrier_runs() == expected, (
        f"words carry {counted} runs, the pins hold {bench.carrier_runs()}, script {expected}")
    doubles = sum(1 for *_, runs in writes if runs == 2)
    assert doubles >= 2, f"only {doubles} words carry two runs"
    dut._log.info(f"{counted} runs counted once each, {doubles} words carry two")


@cocotb.test()
async def test_restart_after_terminate(dut):
    """RX_DV rising again 1 to 4 bytes after a frame, with its Terminate in every lane."""
    bench = PackerBench(dut, "restart")
    await bench.start()
    rng = bench.rng
    script = idle(7, rng)
    cases = []
    for lane in range(LANES):
        for gap in range(1, 5):
            first = gmii_frame(64 + lane, rng)
            second = gmii_frame(64, rng)
            cases.append((lane, gap, first, second))
            script += frame_bytes(first) + idle(gap, rng) + frame_bytes(second) + idle(12, rng)

    # Then RX_DV high on every other byte, which restarts the grid each time
    toggles = []
    for _ in range(12):
        toggles += [Byte(1, 0, rng.randrange(256)), Byte(0, 1, CARRIER_CODE)]
    last = gmii_frame(64, rng)
    script += toggles + idle(2, rng) + frame_bytes(last) + idle(12, rng)
    await bench.drive(script)
    await bench.drain()

    bench.check_model()
    bench.check_timing()
    frames = [frame for frame in bench.frames() if len(frame.octets) > 1]
    kept = 0
    for lane, gap, first, second in cases:
        # The second frame's start drops the first one's Terminate word if it falls inside it
        if lane + gap >= LANES:
            got = frames.pop(0)
            bench.check_frame(got, first, label=f"first frame, Terminate lane {lane}, gap {gap}")
            kept += 1
        else:
            got = frames.pop(0)
            assert not got.closed, f"lane {lane}, gap {gap}: cut frame has a Terminate"
            whole = len(first) - len(first) % LANES - 1
            assert got.octets == [(b, 0) for b in first[1:1 + whole]], (
                f"lane {lane}, gap {gap}: cut frame keeps {len(got.octets)} octets")
        bench.check_frame(frames.pop(0), second, label=f"second frame, lane {lane}, gap {gap}")
    bench.check_frame(frames.pop(0), last, label="frame after the toggling")
    assert not frames, f"{len(frames)} frames more than sent"
    saturated = [runs for *_, runs in bench.writes() if runs == RUNS_MAX]
    assert saturated, "the false-carrier count never saturated"
    dut._log.info(f"{kept} frames kept their Terminate, {len(cases) - kept} lost it to a restart")


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-frame, RX_DV high through release, and a frame at the first edge after it."""
    bench = PackerBench(dut, "reset")
    await bench.start()
    rng = bench.rng

    def in_reset(items):
        return [Byte(item.dv, item.er, item.data, 0) for item in items]

    # Reset in mid-frame with RX_DV held high through release: the rest is ignored
    cut = gmii_frame(200, rng)
    after_cut = gmii_frame(64, rng)
    script = idle(9, rng) + frame_bytes(cut[:50]) + in_reset(frame_bytes(cut[50:58]))
    script += frame_bytes(cut[58:]) + idle(12, rng) + frame_bytes(after_cut) + idle(12, rng)

    # RX_DV rises at the first edge after release: received whole
    first_edge = gmii_frame(64, rng)
    script += in_reset(idle(5, rng)) + frame_bytes(first_edge) + idle(12, rng)

    # RX_DV already high at the release edge: ignored up to its end
    early = gmii_frame(64, rng)
    after_early = gmii_frame(64, rng)
    script += in_reset(idle(4, rng) + frame_bytes(early[:1])) + frame_bytes(early[1:])
    script += idle(12, rng) + frame_bytes(after_early) + idle(12, rng)

    # False carrier at the release edge is not counted, one at the next edge is
    script += in_reset(idle(4, rng) + carrier(1, rng)) + carrier(2, rng) + idle(3, rng)
    script += in_reset(idle(4, rng)) + carrier(1, rng) + idle(20, rng)
    await bench.drive(script)
    await bench.drain()

    writes = bench.check_model()
    bench.check_timing()
    frames = bench.frames()
    labels = ["cut frame", "frame after the cut", "frame at the first edge",
              "frame after the ignored one"]
    assert len(frames) == len(labels), f"{len(frames)} frames, expected {len(labels)}"
    assert frames[0].first == START and not frames[0].closed, "cut frame"
    assert frames[0].octets == [(b, 0) for b in cut[1:48]], "cut frame bytes before reset"
    for got, data, label in zip(frames[1:], (after_cut, first_edge, after_early), labels[1:]):
        bench.check_frame(got, data, label=label)

    # Writes resume four edges after each release
    for release, last in segments(bench.samples):
        first_write = min(edge for edge, *_ in writes if edge > release)
        assert first_write - release in (WRITE_DELAY, WRITE_DELAY + 1), (
            f"release at edge {release}, first write at {first_write}")
    counted = sum(runs for *_, runs in writes)
    assert counted == bench.carrier_runs() == 1, f"{counted} false-carrier runs counted"
    dut._log.info(f"{len(segments(bench.samples))} reset releases, writes resume after each")


@cocotb.test()
async def test_random_stream(dut):
    """Random frames, errors, false carrier, short gaps and resets against the model."""
    bench = PackerBench(dut, "random")
    await bench.start()
    rng = bench.rng
    script = []
    for _ in range(300):
        choice = rng.random()
        if choice < 0.6:
            data = [rng.randrange(256) for _ in range(rng.randrange(1, 90))]
            errors = {i for i in range(len(data)) if rng.random() < 0.03}
            script += frame_bytes(data, errors)
        elif choice < 0.8:
            script += carrier(rng.randrange(1, 8), rng)
        elif choice < 0.83:
            script += [Byte(rng.randrange(2), rng.randrange(2), rng.randrange(256), 0)
                       for _ in range(rng.randrange(1, 6))]
        script += idle(rng.choice([0, 1, 2, 3, 8, 12, 20]), rng)
    dut._log.info(f"driving {len(script)} random bytes")
    await bench.drive(script)
    await bench.drain()

    writes = bench.check_model()
    bench.check_timing()
    bench.frames()
    dut._log.info(f"{len(writes)} words, {len(bench.starts)} frame starts, "
                  f"{len(segments(bench.samples))} reset segments")
