# Encryption under a mix of downstream sources

from dataclasses import dataclass, field

import cocotb
from cocotbext.axi import AxiStreamFrame

from encrypted_downstream import HostQueue, quiet_line, set_ratio
from env.bench import BROADCAST_LLID, run
from env.cipher import TIME_MOD, TQ_CLOCKS, CryptScoreboard, OltKeys, TimeBase, new_key
from env.downstream import DECISION_CLOCKS
from env.responder import Onu, register_quick
from model import crypt as model
from model.gep_model import frames

MIX_LINKS = 4
LATE_MAC = bytes([0x02, 0x0E, 0x00, 0x00, 0x01, 0x00])
FRAME_SIZES = (64, 2000)
HOST_SIZES = (14, 2000)
HOST_HEAD = bytes.fromhex("0180c2000002" "02000000000a" "8809" "03")
TXQ_FREE_MASK = 0x7FF
TXQ_FRAMES = 16
CTRL_POLL_AND_DISCOVERY = 3
MPCP_KINDS = ("gate", "discovery_gate", "register", "mpcp")
MIN_MPCP_CONTESTS = 5
MIN_HOST_CONTESTS = 2
IDLE_MARGIN = 600
DRAIN_CLOCKS = 200000
BURST_BACKLOG = 4
SHORT_AHEAD_TQ = 1500
CLOSE_MARGIN_TQ = 300
GATE_CLOCKS = 25
BURST_TAIL_CLOCKS = 6000


@dataclass
class MixPlan:
    clocks: int             # length of the mixed traffic
    backlog: int            # data frames given to the ingress and not yet on the line
    data_pause: int         # longest pause of the data source
    host_pause: int         # longest wait before and after a TXQ_SEND
    broadcast_encrypted: bool
    watchdog: int


PLANS = {
    (0, 1): MixPlan(60000, 8, 2000, 600, True, 250000),
    (32, 223): MixPlan(60000, 8, 2000, 600, False, 250000),
    (8, 1): MixPlan(90000, 3, 6000, 6000, True, 350000),
    (16, 1): MixPlan(100000, 3, 8000, 8000, False, 400000),
}


@dataclass
class Contest:
    """Control frames that left between two data frames while the later one waited."""

    record: object
    kinds: list
    span: int               # clocks from the Terminate before them to the data frame's Start


@dataclass
class Survey:
    between: dict = field(default_factory=dict)     # kind -> frames between two data frames
    contests: list = field(default_factory=list)

    def won_by(self, kinds):
        return [contest for contest in self.contests if set(contest.kinds) & set(kinds)]

    def longest(self):
        return max(self.contests, key=lambda contest: contest.span, default=None)


def line_kind(line):
    """data for every frame of gep_dsq, else the kind of the clear control frame."""
    if len(line.data) < 7 + 16:
        return "short"
    if line.error or line.data[3] >> 6 != model.CODE_CLEAR:
        return "data"
    return frames.classify(line.body[:-4])


class HostFrames(HostQueue):
    """Host frames of any length, each sent once the queue has room for it."""

    def __init__(self, bench):
        super().__init__(bench)
        self.left = 0
        bench.xgmii_tx.listeners.append(self.on_frame)

    def on_frame(self, line):
        if line_kind(line) == "slow":
            self.left += 1

    def build(self, length):
        self.number = len(self.sent)
        body = HOST_HEAD + self.number.to_bytes(4, "big")
        body += bytes(self.bench.rng.getrandbits(8) for _ in range(max(0, length - len(body))))
        return body[:length]

    async def queue(self, llid, length, hold):
        """Write one frame, wait hold clocks, then send it; waits for room first."""
        bench = self.bench
        words = -(-length // 4)
        while True:
            free = (await bench.read("TXQ_STATUS")) & TXQ_FREE_MASK
            if free >= words and len(self.sent) - self.left < TXQ_FRAMES - 1:
                break
            await bench.clocks(400)

        # Write the words, then hold the frame open for a while
        body = self.build(length)
        await self.load(body)
        await bench.clocks(hold)
        if await self.write("TXQ_SEND", (llid << 16) | length,
                            f"TXQ_SEND of host frame {self.number} ({length} bytes to LLID "
                            f"{llid:#x})"):
            self.sent.append((llid, body))


def check_mpcpdus(bench, lines, what):
    """Every MPCPDU on the line ends with a Terminate and a good FCS."""
    mpcpdus = [line for line in lines if line_kind(line) in MPCP_KINDS]
    bad = [line.start_cycle for line in mpcpdus if line.error or not frames.fcs_ok(line.body)]
    bench.check(not bad, f"{what}: MPCPDUs at clocks {bad[:5]} cut or with a bad FCS")
    return len(mpcpdus)


def survey(lines, records, ingress_first):
    """Count the control frames between data frames and the ones that passed waiting data."""
    result = Survey()
    by_start = {record.start_cycle: record for record in records}
    previous_end = None
    between = []
    for line in lines:
        kind = line_kind(line)
        if kind != "data":
            between.append((kind, line))
            continue
        record = by_start.get(line.start_cycle)
        if between and previous_end is not None:
            for other, _ in between:
                result.between[other] = result.between.get(other, 0) + 1
            queued = ingress_first.get(record.sequence) if record else None
            if queued is not None and queued + DECISION_CLOCKS <= between[0][1].start_cycle:
                result.contests.append(Contest(record, [other for other, _ in between],
                                               line.start_cycle - previous_end))
        previous_end = line.end_cycle
        between = []
    return result


def ingress_first_beats(bench, mark, sequences):
    """Clock of the first ingress beat of each data frame, by sequence number."""
    return dict(zip(sequences, bench.ingress_starts(mark)))


def report_leads(bench, board, bound, name):
    """Log and record the largest IV lead of the run."""
    found = [record for record in board.records if record.lead is not None]
    if not bench.check(found, "no encrypted frame to measure an IV lead on"):
        return None
    record = max(found, key=lambda item: item.lead)
    bench.record(name, record.lead)
    bench.say(f"largest IV lead {record.lead} TQ (frame {record.sequence} of LLID "
              f"{record.llid:#x} at clock {record.start_cycle}), bound {bound} TQ")
    return record.lead


async def feed(bench, board, targets, plan, running, order):
    """Offer data frames of random sizes, keeping at most plan.backlog on their way."""
    ingress = bench.need_ingress()
    while running():
        board.check()
        if board.outstanding() >= plan.backlog:
            await bench.clocks(50)
            continue
        llid = bench.rng.choice(targets)
        body = board.frame(llid, bench.rng.randint(*FRAME_SIZES))
        order.append(board.sequence)
        ingress.send_nowait(AxiStreamFrame(body, tuser=llid))
        if bench.rng.random() < 0.1:
            await bench.clocks(bench.rng.randint(50, plan.data_pause))
        else:
            await bench.clocks(bench.rng.randint(1, 40))


async def switch_over(bench, keys, llid):
    """Switch to the loaded slot, then load a fresh key into the slot left."""
    queue = keys.model.queues[keys.queue(llid)]
    old = queue.active
    accepted, answer = await keys.command(llid, model.OP_SWITCH, 1 - old)
    await keys.write_key(llid, old, new_key(bench.rng))
    bench.say(f"LLID {llid:#x} switched to slot {1 - old} (answer at clock {answer}), slot {old} "
              "loaded again")
    return accepted


async def control(bench, keys, host, responder, encrypted, host_targets, plan, first):
    """Run host frames, key switch-overs and a late registration on the one APB port."""
    rng = bench.rng
    events = [(first + int(plan.clocks * rng.uniform(0.2, 0.6)), "switch", llid)
              for llid in encrypted]
    events.append((first + int(plan.clocks * rng.uniform(0.65, 0.8)), "switch",
                   rng.choice(encrypted)))
    events.append((first + plan.clocks // 10, "join", None))
    events.append((first + plan.clocks * 6 // 10, "dereg", None))
    events.sort(key=lambda event: event[0])
    late = Onu(LATE_MAC)
    done = {"switch": 0, "join": 0, "dereg": 0}

    async def run_due(everything=False):
        while events and (everything or events[0][0] <= bench.cycle):
            _, what, llid = events.pop(0)
            if what == "switch":
                done[what] += await switch_over(bench, keys, llid)
            elif what == "join":
                responder.onus.append(late)
                done[what] += 1
                bench.say("a late ONU waits for discovery")
            elif late.llid is not None:
                result = await bench.apb.access(bench.regs.address("DEREG", "mpcp"),
                                                write=True, data=late.llid)
                accepted = result is not None and not result.error
                done[what] += accepted
                bench.say(f"DEREG of the late ONU's LLID {late.llid:#x}: "
                          f"{'taken' if accepted else 'refused'}")
            else:
                bench.say("the late ONU has no LLID yet, no DEREG")

    while bench.cycle < first + plan.clocks:
        await run_due()
        length = rng.randint(*HOST_SIZES) if rng.random() < 0.5 else rng.randint(1800, 2000)
        await host.queue(rng.choice(host_targets), length, rng.randint(0, plan.host_pause))
        await bench.clocks(rng.randint(0, plan.host_pause))
    await run_due(everything=True)
    return done


def check_queues(bench, keys, records, encrypted, clear):
    """Every queue encrypted or clear as set, and each one's keys in activation order."""
    switched = []
    for llid in encrypted + clear:
        mine = [record for record in records if record.llid == llid]
        expected = "encrypt" if llid in encrypted else "clear"
        wrong = [record.sequence for record in mine if record.action != expected]
        bench.check(not wrong, f"LLID {llid:#x}: frames {wrong} not {expected}")
        if llid not in encrypted:
            continue
        activations = [a for a in keys.activations if a.queue == keys.queue(llid)]
        order = [next((n for n, a in enumerate(activations) if a.key == record.key), -1)
                 for record in mine if record.action == "encrypt"]
        bench.check(order == sorted(order), f"LLID {llid:#x}: keys in line order {order}, an "
                                            "older key after a newer one")
        if len(set(order)) > 1:
            switched.append(llid)
    return switched


def check_survey(bench, result, what):
    """Log the control frames between data frames and check that they competed."""
    mpcp = result.won_by(MPCP_KINDS)
    host = result.won_by(("slow",))
    longest = result.longest()
    bench.say(f"{what}: frames between two data frames {result.between}, "
              f"{len(result.contests)} runs passed a waiting data frame, {len(mpcp)} with an "
              f"MPCPDU and {len(host)} with a host frame")
    if longest:
        bench.say(f"{what}: longest such run {len(longest.kinds)} frames ({longest.kinds[:6]}"
                  f"{'...' if len(longest.kinds) > 6 else ''}) over {longest.span} clocks before "
                  f"frame {longest.record.sequence} of LLID {longest.record.llid:#x}")
    bench.check(len(mpcp) >= MIN_MPCP_CONTESTS,
                f"{what}: only {len(mpcp)} MPCPDU runs passed a waiting data frame, at least "
                f"{MIN_MPCP_CONTESTS} expected")
    bench.check(len(host) >= MIN_HOST_CONTESTS,
                f"{what}: only {len(host)} host frames passed a waiting data frame, at least "
                f"{MIN_HOST_CONTESTS} expected")


async def mix(bench, ratio):
    plan = PLANS[ratio]
    numerator, denominator = ratio
    what = f"stretch {numerator}/{denominator}"
    bound = model.longest_delay_tq(numerator, denominator)
    time = TimeBase(bench)
    responder, llids = await register_quick(bench, MIX_LINKS)

    # Program the stretch and the keys with the line quiet
    await bench.write("CTRL", 0, unit="dba")
    await quiet_line(bench, DRAIN_CLOCKS)
    await set_ratio(bench, ratio)
    keys = OltKeys(bench, time)
    board = CryptScoreboard(bench, keys, time, lead_limit=bound)
    encrypted = llids[:3] + ([BROADCAST_LLID] if plan.broadcast_encrypted else [])
    clear = llids[3:] + ([] if plan.broadcast_encrypted else [BROADCAST_LLID])
    for llid in encrypted:
        slot = bench.rng.randrange(2)
        await keys.install(llid, slot)
        await keys.write_key(llid, 1 - slot, new_key(bench.rng))
    bench.say(f"{what}: queues {[hex(llid) for llid in encrypted]} encrypted with both slots "
              f"loaded, {[hex(llid) for llid in clear]} clear, IV lead bound {bound} TQ")

    # Run data, host frames and MPCPDUs together
    host = HostFrames(bench)
    line_mark = len(bench.xgmii_tx.frames)
    ingress_mark = len(bench.ingress_handshakes)
    order = []
    running = True
    await bench.write("CTRL", CTRL_POLL_AND_DISCOVERY, unit="dba")
    first = bench.cycle
    feeder = cocotb.start_soon(feed(bench, board, encrypted + clear, plan, lambda: running,
                                    order))
    done = await control(bench, keys, host, responder, encrypted, llids + [BROADCAST_LLID],
                         plan, first)
    running = False
    await feeder
    bench.say(f"{what}: traffic stopped after {bench.cycle - first} clocks, {len(order)} data "
              f"and {len(host.sent)} host frames given, events {done}")

    # Drain with an idle run longer than any stretched gap, so nothing is left queued
    await bench.write("CTRL", 0, unit="dba")
    await quiet_line(bench, plan.watchdog,
                     IDLE_MARGIN + model.longest_stretch_words(numerator, denominator))
    board.check()
    lines = bench.xgmii_tx.frames[line_mark:]
    bench.check(board.outstanding() == 0, f"{board.outstanding()} data frames never left")
    hosts = host.check(lines)
    check_mpcpdus(bench, lines, what)
    switched = check_queues(bench, keys, board.records, encrypted, clear)
    encrypted_count = sum(1 for record in board.records if record.action == "encrypt")
    kinds = {}
    for line in lines:
        kind = line_kind(line)
        kinds[kind] = kinds.get(kind, 0) + 1
    bench.say(f"{what}: {encrypted_count} encrypted and "
              f"{len(board.records) - encrypted_count} clear data frames checked, {hosts} host "
              f"frames, line frames by kind {kinds}")
    bench.check(done["switch"] == len(encrypted) + 1, f"{done['switch']} switch-overs accepted, "
                                                      f"{len(encrypted) + 1} planned")
    bench.check(switched, "no queue carried frames under two keys")
    bench.say(f"{what}: queues {[hex(llid) for llid in switched]} carried frames under more "
              "than one key")
    for kind in ("gate", "discovery_gate", "register"):
        bench.check(kinds.get(kind, 0) > 0, f"{what}: no {kind} on the line during the mix")

    # Count the control frames that passed waiting data, and the leads
    result = survey(lines, board.records, ingress_first_beats(bench, ingress_mark, order))
    check_survey(bench, result, what)
    report_leads(bench, board, bound, f"crypt_iv_lead_tq_largest_{numerator}_{denominator}")
    ivs = sum(len(values) for values in board.ivs.values())
    bench.say(f"{what}: {ivs} IV times, none repeated under one key")


@cocotb.test()
async def test_mix_stretch_0(dut):
    """Encrypted, clear and host frames and MPCPDUs mixed without the gap stretch."""
    await run(dut, lambda bench: mix(bench, (0, 1)), watchdog_cycles=PLANS[(0, 1)].watchdog)


@cocotb.test()
async def test_mix_stretch_fec(dut):
    """The same mix at the FEC stretch of 32/223."""
    await run(dut, lambda bench: mix(bench, (32, 223)),
              watchdog_cycles=PLANS[(32, 223)].watchdog)


@cocotb.test()
async def test_mix_stretch_8(dut):
    """The same mix at a stretch of 8/1."""
    await run(dut, lambda bench: mix(bench, (8, 1)), watchdog_cycles=PLANS[(8, 1)].watchdog)


@cocotb.test()
async def test_mix_stretch_16(dut):
    """The same mix at a stretch of 16/1, the largest allowed with encryption on."""
    await run(dut, lambda bench: mix(bench, (16, 1)), watchdog_cycles=PLANS[(16, 1)].watchdog)


class WindowEnds:
    """Latest end, in OLT time, of the windows granted by the GATEs on the line."""

    def __init__(self, bench):
        self.latest = None
        bench.xgmii_tx.listeners.append(self.on_frame)

    def on_frame(self, line):
        if line_kind(line) not in ("gate", "discovery_gate"):
            return
        grants, _ = frames.gate_grants(line.body[:-4])
        for start, length in grants:
            end = (start + length) % TIME_MOD
            if self.latest is None or (end - self.latest) % TIME_MOD < 1 << 31:
                self.latest = end


async def keep_backlog(bench, board, llid, running, order):
    """Keep BURST_BACKLOG maximum frames of one queue on their way."""
    ingress = bench.need_ingress()
    while running():
        board.check()
        if board.outstanding() < BURST_BACKLOG:
            body = board.frame(llid, FRAME_SIZES[1])
            order.append(board.sequence)
            ingress.send_nowait(AxiStreamFrame(body, tuser=llid))
        await bench.clocks(50)


@cocotb.test()
async def test_gate_burst_ahead_of_data(dut):
    """A GATE for every LLID of the build in one burst, while encrypted frames wait."""

    async def body(bench):
        bound = model.longest_delay_tq(0, 1)
        time = TimeBase(bench)
        windows = WindowEnds(bench)

        # Register every LLID of the build with a short run-ahead
        ahead = await bench.read("AHEAD_LIMIT_TQ", unit="dba")
        await bench.write("AHEAD_LIMIT_TQ", SHORT_AHEAD_TQ, unit="dba")
        responder, llids = await register_quick(bench, bench.llids)

        # Stop the allocator and let every window close
        await bench.write("CTRL", 0, unit="dba")
        await quiet_line(bench, DRAIN_CLOCKS)
        if not bench.check(windows.latest is not None, "no GATE seen during registration"):
            return
        wait = (windows.latest + CLOSE_MARGIN_TQ - time.at(bench.cycle)) % TIME_MOD
        if wait < 1 << 31:
            bench.say(f"waiting {wait} TQ for the last window to close")
            await bench.clocks(wait * TQ_CLOCKS)
        await bench.write("AHEAD_LIMIT_TQ", ahead, unit="dba")

        # Keep an encrypted queue backlogged with maximum frames
        keys = OltKeys(bench, time)
        board = CryptScoreboard(bench, keys, time, lead_limit=bound)
        target = llids[0]
        await keys.install(target, 0)
        await keys.write_key(target, 1, new_key(bench.rng))
        line_mark = len(bench.xgmii_tx.frames)
        ingress_mark = len(bench.ingress_handshakes)
        order = []
        running = True
        feeder = cocotb.start_soon(keep_backlog(bench, board, target, lambda: running, order))
        await bench.wait_for(lambda: len(board.records) >= 3, 20000, "three data frames")

        # Let the allocator grant every link at once, with a discovery window first
        await bench.write("CTRL", CTRL_POLL_AND_DISCOVERY, unit="dba")
        bench.say(f"polling and discovery enabled with {len(llids)} links and no window "
                  f"outstanding, LLID {target:#x} backlogged with {FRAME_SIZES[1]}-byte frames")
        await bench.clocks((len(llids) + 2) * GATE_CLOCKS + BURST_TAIL_CLOCKS)
        running = False
        await feeder
        await bench.write("CTRL", 0, unit="dba")
        await quiet_line(bench, DRAIN_CLOCKS)
        board.check()

        # Check the frames and that the burst passed a waiting frame
        lines = bench.xgmii_tx.frames[line_mark:]
        bench.check(board.outstanding() == 0, f"{board.outstanding()} data frames never left")
        bench.check(all(record.action == "encrypt" for record in board.records),
                    "a frame of the encrypted queue left clear or blanked")
        gates = sum(1 for line in lines if line_kind(line) == "gate")
        check_mpcpdus(bench, lines, "burst")
        result = survey(lines, board.records, ingress_first_beats(bench, ingress_mark, order))
        longest = result.longest()
        bench.say(f"{len(board.records)} encrypted frames checked, {gates} GATEs for "
                  f"{len(llids)} links, frames between two data frames {result.between}")
        if not bench.check(longest is not None, "no MPCPDU passed a waiting data frame"):
            return
        mpcpdus = sum(1 for kind in longest.kinds if kind in MPCP_KINDS)
        bench.say(f"longest run ahead of a waiting frame: {mpcpdus} MPCPDUs of "
                  f"{len(longest.kinds)} frames over {longest.span} clocks "
                  f"({-(-longest.span // TQ_CLOCKS)} TQ)")
        bench.record("crypt_gate_burst_mpcpdus", mpcpdus)
        bench.check(longest.span >= bound * TQ_CLOCKS,
                    f"the longest run of MPCPDUs ahead of a waiting data frame lasted "
                    f"{longest.span} clocks, less than the {bound} TQ of the bound, so the case "
                    "did not reach its situation")
        report_leads(bench, board, bound, "crypt_iv_lead_tq_largest_gate_burst")
        ivs = sum(len(values) for values in board.ivs.values())
        bench.say(f"{ivs} IV times, none repeated under one key")

    await run(dut, body, watchdog_cycles=400000)
