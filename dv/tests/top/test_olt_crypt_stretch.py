# OLT encryption behind control frames and stretched gaps

import cocotb
from cocotbext.axi import AxiStreamFrame

from env.bench import run
from env.cipher import CryptScoreboard, OltKeys, TimeBase
from env.cover import cover
from env.responder import register_quick
from model import crypt as model
from model.gep_model import frames, rs

FRAME_BYTES = 2000
DSS_UNIT = 4
SHAPING_TABLE = 0
QUANTUM = 2000
POLL_ONLY = 1
HOST_DA = bytes.fromhex("0180c2000002")
HOST_SA = bytes.fromhex("020e000000aa")
OAM_SUBTYPE = 0x03

# A frame queued this many clocks before the end of the frame ahead of it on
# the line was announced before that frame's last beat left gep_dss
QUEUED_MARGIN = 32

# Lead that keeps every GATE inside its deadline behind a 2,000-byte frame at ratio 16
STRETCHED_LEAD_TQ = 2600

# Clocks by which a frame must be queued before the Start of the host frame ahead
HOLD_MARGIN = 1000


def line_kind(line):
    """data, host, mpcp or cut, from the key code and the EtherType."""
    if line.error:
        return "cut"
    if len(line.data) < 7 + 16 or line.data[3] >> 6 != model.CODE_CLEAR:
        return "data"
    kind = frames.classify(line.body[:-4])
    if kind == "data":
        return "data"
    return "host" if kind == "slow" else "mpcp"


def line_llid(line):
    return ((line.data[4] & 0x7F) << 8) | line.data[5]


class HostFrames:
    """Frames written to the host transmit queue, in TXQ_SEND order."""

    def __init__(self, bench):
        self.bench = bench
        self.sent = []
        self.number = 0

    def build(self, length=FRAME_BYTES):
        self.number += 1
        head = HOST_DA + HOST_SA + frames.ETHERTYPE_SLOW.to_bytes(2, "big")
        head += bytes([OAM_SUBTYPE]) + self.number.to_bytes(4, "big")
        fill = bytes(self.bench.rng.getrandbits(8) for _ in range(length - len(head)))
        return head + fill

    async def load(self, body):
        """Write the words of one frame to TXQ_DATA, byte 0 in bits 7:0."""
        bench = self.bench
        address = bench.regs.address("TXQ_DATA")
        padded = body + bytes(-len(body) % 4)
        for offset in range(0, len(padded), 4):
            result = await bench.apb.access(address, write=True,
                                            data=int.from_bytes(padded[offset:offset + 4],
                                                                "little"))
            bench.check(result is not None and not result.error,
                        f"TXQ_DATA word {offset // 4} of host frame {self.number}: {result}")

    async def send(self, llid, body):
        bench = self.bench
        result = await bench.apb.access(bench.regs.address("TXQ_SEND"), write=True,
                                        data=(llid << 16) | len(body))
        bench.check(result is not None and not result.error,
                    f"TXQ_SEND of a {len(body)}-byte host frame: {result}")
        self.sent.append((llid, body))
        bench.say(f"host frame {len(self.sent)} of {len(body)} bytes sent to LLID {llid}")

    async def load_and_send(self, llid, length=FRAME_BYTES):
        body = self.build(length)
        await self.load(body)
        await self.send(llid, body)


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


async def quiet_line(bench, idle_words=600, limit=60000):
    await bench.wait_for(lambda: bench.xgmii_tx.frame is None and bench.need_ingress().idle()
                         and bench.xgmii_tx.idle_words > idle_words, limit, "a quiet line")


async def set_ratio(bench, ratio):
    """Clear the accumulator, then program the ratio, with the line quiet."""
    await bench.write("MAC_IPG_NUM", 0)
    await bench.write("MAC_IPG_DEN", ratio[1])
    await bench.write("MAC_IPG_NUM", ratio[0])


async def prepare(bench, links, ratio, poll=False, lead_tq=None):
    """Register links, key the first one and program the ratio with the line quiet."""
    time = TimeBase(bench)
    responder, llids = await register_quick(bench, links)
    await bench.write("CTRL", 0, unit="dba")
    await bench.clocks(1000)
    await quiet_line(bench)
    if time.tq is None:
        await time.read()
    keys = OltKeys(bench, time)
    limit = model.longest_delay_tq(*ratio)
    board = CryptScoreboard(bench, keys, time, lead_limit=limit)
    await keys.install(llids[0], 0)
    await bench.table(DSS_UNIT, SHAPING_TABLE, llids[0], write=True, data=QUANTUM)
    await set_ratio(bench, ratio)
    if lead_tq is not None:
        await bench.write("LEAD_TQ", lead_tq, unit="usched")
    if poll:
        await bench.write("CTRL", POLL_ONLY, unit="dba")
    bench.say(f"LLID {llids[0]} keyed, ratio {ratio[0]}/{ratio[1]}, IV lead limit {limit} TQ, "
              f"polling {'on' if poll else 'off'}")
    return responder, llids, keys, board


async def wait_lines(bench, mark, data, hosts, limit):
    """Wait until data and host frames have left, then let the last one end."""

    def done():
        kinds = [line_kind(line) for line in bench.xgmii_tx.frames[mark:]]
        return kinds.count("data") + kinds.count("cut") >= data and kinds.count("host") >= hosts

    await bench.wait_for(done, limit, f"{data} data and {hosts} host frames on the line")
    await bench.clocks(200)


def check_hosts(bench, lines, host_frames):
    """Host frames leave clear, whole and in TXQ_SEND order."""
    seen = [line for line in lines if line_kind(line) == "host"]
    bench.check(len(seen) == len(host_frames.sent),
                f"{len(seen)} host frames on the line, {len(host_frames.sent)} sent")
    for number, (line, (llid, body)) in enumerate(zip(seen, host_frames.sent), 1):
        bench.check(line.body == frames.wire_frame(body),
                    f"host frame {number} at clock {line.start_cycle} differs from the frame "
                    "written to TXQ_DATA")
        mode = line.data[4] >> 7
        bench.check(line_llid(line) == llid and mode == rs.transmit_mode(rs.OLT, llid),
                    f"host frame {number} carries mode {mode} and LLID {line_llid(line):#x}, "
                    f"LLID {llid:#x} expected")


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


def check_run(bench, board, lines, run_frames, host_frames, ratio, what):
    """Every frame decrypted, within the lead limit, and the control frames counted."""
    records = board.check()
    encrypted = [record for record in records if record.action == "encrypt"]
    bench.check(board.outstanding() == 0, f"{what}: {board.outstanding()} data frames never "
                                          "left")
    bench.check(len(encrypted) == len(records) == len(run_frames.sequences),
                f"{what}: {len(encrypted)} frames encrypted and {len(records)} matched of "
                f"{len(run_frames.sequences)} sent")
    check_hosts(bench, lines, host_frames)
    cut = [line.start_cycle for line in lines if line_kind(line) == "cut"]
    bench.check(not cut, f"{what}: frames cut on the line at clocks {cut}")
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
        _, llids, _, board = await prepare(bench, 1, ratio)
        llid = llids[0]
        host_frames = HostFrames(bench)
        host = host_frames.build()
        await host_frames.load(host)

        # Offer three maximum frames back to back
        mark = len(bench.xgmii_tx.frames)
        run_frames = DataRun(bench, board)
        for _ in range(3):
            run_frames.offer(llid, FRAME_BYTES)
        bench.say(f"three {FRAME_BYTES}-byte frames offered to LLID {llid}")

        # Send the host frame in the first frame's stretched gap
        await bench.wait_for(lambda: len(bench.xgmii_tx.frames) > mark, 20000,
                             "the first data frame")
        first = bench.xgmii_tx.frames[mark]
        await bench.clocks(300)
        await host_frames.send(llid, host)
        sent = bench.cycle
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
        encrypted, between = check_run(bench, board, lines, run_frames, host_frames, ratio,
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
    return any(line_kind(line) == "host" for line in bench.xgmii_tx.frames[mark:])


async def host_feeder(bench, host_frames, llid, running, pause, short_every):
    """Send host frames one after another while the run lasts.

    Every frame but each short_every-th is a maximum one. Short frames load
    faster over APB, so more host frames meet a short run."""
    number = 0
    while running():
        number += 1
        short = short_every and number % short_every
        length = bench.rng.randint(60, 400) if short else FRAME_BYTES
        await host_frames.load_and_send(llid, length)
        await bench.clocks(bench.rng.randint(*pause))


async def competing_run(bench, ratio, links, sizes, lead_tq=None, pause=(0, 2000),
                        short_every=0):
    """Backlogged data frames to one keyed link, with GATEs and host frames competing."""
    _, llids, _, board = await prepare(bench, links, ratio, poll=True, lead_tq=lead_tq)
    llid = llids[0]
    host_frames = HostFrames(bench)
    mark = len(bench.xgmii_tx.frames)

    # Open with a host frame so that the data queue is backlogged from the start
    opener = host_frames.build()
    await host_frames.load(opener)
    await host_frames.send(llids[-1], opener)
    await bench.wait_for(lambda: host_started(bench, mark), 20000, "the opening host frame")
    run_frames = DataRun(bench, board)
    for size in sizes:
        run_frames.offer(llid, size)
    bench.say(f"{len(sizes)} data frames of {min(sizes)} to {max(sizes)} bytes offered to "
              f"LLID {llid}, GATEs to {len(llids)} links")

    # Keep host frames coming until the data frames have left
    running = True
    feeder = cocotb.start_soon(host_feeder(bench, host_frames, llids[-1], lambda: running,
                                           pause, short_every))
    per_frame = model.longest_delay_clocks(*ratio)
    await bench.wait_for(lambda: [line_kind(line) for line in bench.xgmii_tx.frames[mark:]]
                         .count("data") >= len(sizes), 3 * per_frame * len(sizes),
                         "the data frames on the line")
    running = False
    await feeder
    await wait_lines(bench, mark, len(sizes), len(host_frames.sent), 4 * per_frame)
    await bench.write("CTRL", 0, unit="dba")
    lines = bench.xgmii_tx.frames[mark:]
    what = f"ratio {ratio[0]}/{ratio[1]}"
    encrypted, between = check_run(bench, board, lines, run_frames, host_frames, ratio, what)
    return encrypted, between


@cocotb.test()
async def test_gates_in_stretched_gaps(dut):
    """At 16/1 GATEs and host frames pass announced frames at frame boundaries."""

    async def body(bench):
        ratio = (16, 1)
        sizes = [FRAME_BYTES] * 3 + [bench.rng.randint(64, FRAME_BYTES) for _ in range(4)]
        sizes += [FRAME_BYTES] * 2
        encrypted, between = await competing_run(bench, ratio, 3, sizes,
                                                 lead_tq=STRETCHED_LEAD_TQ,
                                                 pause=(4000, 12000))
        gates = between.count("mpcp")
        hosts = between.count("host")
        bench.check(gates >= 3 and hosts >= 2,
                    f"{gates} MPCPDUs and {hosts} host frames ahead of announced data frames, "
                    "at least 3 and 2 expected")
        cover("crypt_olt_gate_in_gap", gates > 0 and len(encrypted) == len(sizes))

    await run(dut, body, watchdog_cycles=500000)


@cocotb.test()
async def test_control_frames_fec_ratio(dut):
    """At 32/223 GATEs and host frames pass announced frames, within 118 TQ."""

    async def body(bench):
        ratio = (32, 223)
        sizes = [FRAME_BYTES] * 16 + [bench.rng.randint(64, FRAME_BYTES) for _ in range(40)]
        sizes += [FRAME_BYTES] * 16
        encrypted, between = await competing_run(bench, ratio, 3, sizes, pause=(0, 600),
                                                 short_every=2)
        gates = between.count("mpcp")
        hosts = between.count("host")
        bench.check(gates >= 4 and hosts >= 2,
                    f"{gates} MPCPDUs and {hosts} host frames ahead of announced data frames, "
                    "at least 4 and 2 expected")
        cover("crypt_olt_control_fec", hosts > 0 and gates > 0)

    await run(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_control_frames_unstretched(dut):
    """Without the stretch GATEs and host frames pass announced frames, within 104 TQ."""

    async def body(bench):
        ratio = (0, 1)
        sizes = [FRAME_BYTES] * 16 + [bench.rng.randint(64, FRAME_BYTES) for _ in range(40)]
        sizes += [FRAME_BYTES] * 16
        encrypted, between = await competing_run(bench, ratio, 3, sizes, pause=(0, 600),
                                                 short_every=2)
        gates = between.count("mpcp")
        hosts = between.count("host")
        bench.check(gates >= 4 and hosts >= 2,
                    f"{gates} MPCPDUs and {hosts} host frames ahead of announced data frames, "
                    "at least 4 and 2 expected")
        cover("crypt_olt_control_no_stretch", hosts > 0 and gates > 0)

    await run(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_frame_behind_held_host(dut):
    """A frame queued while a selected host frame waits out a stretched gap."""

    async def body(bench):
        ratio = (16, 1)
        _, llids, _, board = await prepare(bench, 1, ratio)
        llid = llids[0]
        host_frames = HostFrames(bench)
        host = host_frames.build()
        await host_frames.load(host)

        # Send the host frame while a lone data frame is on the line
        mark = len(bench.xgmii_tx.frames)
        run_frames = DataRun(bench, board)
        run_frames.offer(llid, FRAME_BYTES)
        await bench.wait_for(lambda: bench.xgmii_tx.frame is not None, 20000,
                             "the first data frame")
        await host_frames.send(llid, host)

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
        encrypted, _ = check_run(bench, board, lines, run_frames, host_frames, ratio,
                                 "frame behind a waiting host frame")
        cover("crypt_olt_behind_held_host", len(encrypted) == 2)

    await run(dut, body, watchdog_cycles=250000)
