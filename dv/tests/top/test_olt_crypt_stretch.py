# OLT encryption behind control frames and stretched gaps

import cocotb
from cocotbext.axi import AxiStreamFrame

from encrypted_downstream import (HostQueue, check_whole, line_kind, line_kinds, prepare,
                                  prepare_with_host)
from env.bench import run
from env.cover import cover
from model import crypt as model
from model.gep_model import frames

FRAME_BYTES = 2000
QUANTUM = 2000

# A frame queued this many clocks before the end of the frame ahead of it on
# the line was announced before that frame's last beat left gep_dss
QUEUED_MARGIN = 32

# Lead that keeps every GATE inside its deadline behind a 2,000-byte frame at ratio 16
STRETCHED_LEAD_TQ = 2600

# Clocks by which a frame must be queued before the Start of the host frame ahead
HOLD_MARGIN = 1000


class DataRun:
    """Data frames offered to the ingress, with the clock of each first beat."""

    def __init__(self, bench, board):
        self.bench = bench
        self.board = board
        self.mark = len(bench.ingress_handshakes)
        self.sequences = []

    def offer(self, llid, length):
        body = self.board.frame(llid, length)
        self.sequences.append(self.board.sequence)
        self.bench.need_ingress().send_nowait(AxiStreamFrame(body, tuser=llid))

    def queued(self):
        """First ingress beat of every frame offered, by sequence number."""
        starts = self.bench.ingress_starts(self.mark)
        return dict(zip(self.sequences, starts))


async def wait_lines(bench, mark, data, hosts, limit):
    """Wait until data and host frames have left, then let the last one end."""

    def done():
        kinds = line_kinds(bench, mark)
        return kinds.count("data") + kinds.count("cut") >= data and kinds.count("host") >= hosts

    await bench.wait_for(done, limit, f"{data} data and {hosts} host frames on the line")
    await bench.clocks(200)


def competing(lines, board, queued):
    """Control frames that left between two data frames of a backlogged run.

    The later data frame counts as announced when its first ingress beat came
    at least QUEUED_MARGIN clocks before the earlier one ended on the line.
    Returns the kinds of those control frames and the number of such pairs."""
    records = {record.start_cycle: record for record in board.records}
    between = []
    pairs = 0
    previous = None
    waiting = []
    for line in lines:
        kind = line_kind(line)
        if kind in ("host", "mpcp"):
            waiting.append(kind)
            continue
        record = records.get(line.start_cycle)
        if record is None:
            continue
        first_beat = queued.get(record.sequence)
        if previous is not None and first_beat is not None \
                and first_beat <= previous.end_cycle - QUEUED_MARGIN:
            pairs += 1
            between += waiting
        previous = line
        waiting = []
    return between, pairs


def check_run(bench, board, lines, run_frames, hosts, ratio, what):
    """Every frame decrypted, within the lead limit, and the control frames counted."""
    records = board.check()
    encrypted = [record for record in records if record.action == "encrypt"]
    bench.check(board.outstanding() == 0, f"{what}: {board.outstanding()} data frames never "
                                          "left")
    bench.check(len(encrypted) == len(records) == len(run_frames.sequences),
                f"{what}: {len(encrypted)} frames encrypted and {len(records)} matched of "
                f"{len(run_frames.sequences)} sent")
    hosts.check(lines)
    check_whole(bench, lines, what)
    between, pairs = competing(lines, board, run_frames.queued())
    leads = [record.lead for record in encrypted if record.lead is not None]
    bench.say(f"{what}: {len(encrypted)} encrypted frames checked, longest IV lead "
              f"{max(leads) if leads else None} TQ against {board.lead_limit} TQ for "
              f"{ratio[0]}/{ratio[1]}, {between.count('host')} host frames and "
              f"{between.count('mpcp')} MPCPDUs left between {pairs} pairs of backlogged "
              "data frames")
    return encrypted, between


@cocotb.test()
async def test_host_in_stretched_gap(dut):
    """At 2,640/165 a host frame sent in a stretched gap passes an announced frame."""

    async def body(bench):
        ratio = (2640, 165)
        setup, hosts, host = await prepare_with_host(bench, ratio, FRAME_BYTES,
                                                     quantum=QUANTUM)
        llid = setup.llid

        # Offer three maximum frames back to back
        mark = len(bench.xgmii_tx.frames)
        run_frames = DataRun(bench, setup.board)
        for _ in range(3):
            run_frames.offer(llid, FRAME_BYTES)
        bench.say(f"three {FRAME_BYTES}-byte frames offered to LLID {llid}")

        # Send the host frame in the first frame's stretched gap
        await bench.wait_for(lambda: len(bench.xgmii_tx.frames) > mark, 20000,
                             "the first data frame")
        first = bench.xgmii_tx.frames[mark]
        await bench.clocks(300)
        sent = await hosts.send(llid, host)
        bench.say(f"first data frame from clock {first.start_cycle} to {first.end_cycle}, "
                  f"host frame sent at clock {sent}")
        gap = model.longest_delay_clocks(*ratio)
        await wait_lines(bench, mark, 3, 1, 5 * gap)
        lines = bench.xgmii_tx.frames[mark:]
        bench.check(len(lines) > 1 and sent < lines[1].start_cycle,
                    f"TXQ_SEND at clock {sent} came after the gap of the first data frame")

        # Check the order on the line and the frames themselves
        kinds = [line_kind(line) for line in lines]
        bench.check(kinds == ["data", "data", "host", "data"],
                    f"frames on the line {kinds}, the host frame between the second and "
                    "third data frame expected")
        encrypted, between = check_run(bench, setup.board, lines, run_frames, hosts, ratio,
                                       "host frame in the gap")
        bench.check(between == ["host"], f"control frames ahead of announced data frames "
                                         f"{between}, one host frame expected")
        cover("crypt_olt_host_in_gap", between == ["host"] and len(encrypted) == 3)

    await run(dut, body, watchdog_cycles=250000)


def host_started(bench, mark):
    """True once a host frame has left or is leaving."""
    current = bench.xgmii_tx.frame
    ethertype = frames.ETHERTYPE_SLOW.to_bytes(2, "big")
    if current is not None and bytes(current.data[19:21]) == ethertype:
        return True
    return "host" in line_kinds(bench, mark)


async def host_feeder(bench, hosts, llid, running, pause, short_every):
    """Send host frames one after another while the run lasts.

    Every frame but each short_every-th is a maximum one. Short frames load
    faster over APB, so more host frames meet a short run."""
    number = 0
    while running():
        number += 1
        short = short_every and number % short_every
        length = bench.rng.randint(60, 400) if short else FRAME_BYTES
        await hosts.load_and_send(llid, length)
        await bench.clocks(bench.rng.randint(*pause))


def backlog_sizes(bench, leading, middle, trailing):
    """Maximum frames around a middle of random sizes."""
    sizes = [FRAME_BYTES] * leading
    sizes += [bench.rng.randint(64, FRAME_BYTES) for _ in range(middle)]
    return sizes + [FRAME_BYTES] * trailing


async def competing_run(bench, ratio, links, sizes, lead_tq=None, pause=(0, 2000),
                        short_every=0):
    """Backlogged data frames to one keyed link, with GATEs and host frames competing."""
    setup = await prepare(bench, ratio, links, poll=True, quantum=QUANTUM, lead_tq=lead_tq)
    llids = setup.llids
    llid = setup.llid
    hosts = HostQueue(bench)
    mark = len(bench.xgmii_tx.frames)

    # Open with a host frame so that the data queue is backlogged from the start
    await hosts.load_and_send(llids[-1], FRAME_BYTES)
    await bench.wait_for(lambda: host_started(bench, mark), 20000, "the opening host frame")
    run_frames = DataRun(bench, setup.board)
    for size in sizes:
        run_frames.offer(llid, size)
    bench.say(f"{len(sizes)} data frames of {min(sizes)} to {max(sizes)} bytes offered to "
              f"LLID {llid}, GATEs to {len(llids)} links")

    # Keep host frames coming until the data frames have left
    running = True
    feeder = cocotb.start_soon(host_feeder(bench, hosts, llids[-1], lambda: running,
                                           pause, short_every))
    per_frame = model.longest_delay_clocks(*ratio)
    await bench.wait_for(lambda: line_kinds(bench, mark).count("data") >= len(sizes),
                         3 * per_frame * len(sizes), "the data frames on the line")
    running = False
    await feeder
    await wait_lines(bench, mark, len(sizes), len(hosts.sent), 4 * per_frame)
    await bench.write("CTRL", 0, unit="dba")
    lines = bench.xgmii_tx.frames[mark:]
    what = f"ratio {ratio[0]}/{ratio[1]}"
    return check_run(bench, setup.board, lines, run_frames, hosts, ratio, what)


async def control_frames_pass(bench, ratio, sizes, least_gates, **options):
    """Check that GATEs and host frames passed announced frames in a competing run."""
    encrypted, between = await competing_run(bench, ratio, 3, sizes, **options)
    gates = between.count("mpcp")
    hosts = between.count("host")
    bench.check(gates >= least_gates and hosts >= 2,
                f"{gates} MPCPDUs and {hosts} host frames ahead of announced data frames, "
                f"at least {least_gates} and 2 expected")
    return encrypted, gates, hosts


async def short_host_frames(bench, ratio, point):
    """A long backlog met by GATEs and mostly short host frames."""
    sizes = backlog_sizes(bench, 16, 40, 16)
    _, gates, hosts = await control_frames_pass(bench, ratio, sizes, 4, pause=(0, 600),
                                                short_every=2)
    cover(point, hosts > 0 and gates > 0)


@cocotb.test()
async def test_gates_in_stretched_gaps(dut):
    """At 16/1 GATEs and host frames pass announced frames at frame boundaries."""

    async def body(bench):
        sizes = backlog_sizes(bench, 3, 4, 2)
        encrypted, gates, _ = await control_frames_pass(bench, (16, 1), sizes, 3,
                                                        lead_tq=STRETCHED_LEAD_TQ,
                                                        pause=(4000, 12000))
        cover("crypt_olt_gate_in_gap", gates > 0 and len(encrypted) == len(sizes))

    await run(dut, body, watchdog_cycles=500000)


@cocotb.test()
async def test_control_frames_fec_ratio(dut):
    """At 32/223 GATEs and host frames pass announced frames, within 118 TQ."""
    await run(dut, lambda bench: short_host_frames(bench, (32, 223), "crypt_olt_control_fec"),
              watchdog_cycles=300000)


@cocotb.test()
async def test_control_frames_unstretched(dut):
    """Without the stretch GATEs and host frames pass announced frames, within 104 TQ."""
    await run(dut, lambda bench: short_host_frames(bench, (0, 1), "crypt_olt_control_no_stretch"),
              watchdog_cycles=300000)


@cocotb.test()
async def test_frame_behind_held_host(dut):
    """A frame queued while a selected host frame waits out a stretched gap."""

    async def body(bench):
        ratio = (16, 1)
        setup, hosts, host = await prepare_with_host(bench, ratio, FRAME_BYTES,
                                                     quantum=QUANTUM)
        llid = setup.llid

        # Send the host frame while a lone data frame is on the line
        mark = len(bench.xgmii_tx.frames)
        run_frames = DataRun(bench, setup.board)
        run_frames.offer(llid, FRAME_BYTES)
        await bench.wait_for(lambda: bench.xgmii_tx.frame is not None, 20000,
                             "the first data frame")
        await hosts.send(llid, host)

        # Queue the next data frame in the gap, once the host frame holds the boundary
        await bench.wait_for(lambda: len(bench.xgmii_tx.frames) > mark, 20000,
                             "the end of the first data frame")
        await bench.clocks(100)
        run_frames.offer(llid, FRAME_BYTES)
        bench.say(f"second data frame offered at clock {bench.cycle}, "
                  f"{bench.cycle - bench.xgmii_tx.frames[mark].end_cycle} clocks into the gap")
        await wait_lines(bench, mark, 2, 1, 4 * model.longest_delay_clocks(*ratio))
        lines = bench.xgmii_tx.frames[mark:]
        kinds = [line_kind(line) for line in lines]
        bench.check(kinds == ["data", "host", "data"],
                    f"frames on the line {kinds}, the host frame between the data frames "
                    "expected")

        # Check that the second frame came while the host frame waited for its sof
        queued = run_frames.queued().get(run_frames.sequences[-1])
        held = len(lines) > 1 and queued is not None \
            and lines[0].end_cycle < queued < lines[1].start_cycle - HOLD_MARGIN
        bench.check(held, f"second data frame queued at clock {queued}, not inside the gap "
                          "ahead of the host frame")
        encrypted, _ = check_run(bench, setup.board, lines, run_frames, hosts, ratio,
                                 "frame behind a waiting host frame")
        cover("crypt_olt_behind_held_host", len(encrypted) == 2)

    await run(dut, body, watchdog_cycles=250000)
