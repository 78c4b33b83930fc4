# Announced frames passed by control frames

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamFrame

from encrypted_downstream import check_whole, line_kind, line_kinds, prepare, prepare_with_host
from env.bench import CheckFailure, run
from env.cipher import table_access
from env.waits import sample
from model import crypt as model
from model.gep_model import frames

MAXIMUM_BYTES = 2000
HALF_BYTES = 1000
SHORT_BYTES = 60
STRETCH = (16, 1)
UNSTRETCHED = (0, 1)
MPCP_UNIT = 5
LINK_TABLE = 0
IRQ_GATE_LATE = 1 << 7
IRQ_ALL = (1 << 17) - 1

# Clocks from a frame's sof handshake at gep_mac to its Start word at the pins
SOF_TO_START = 2 + model.CRYPT_TX_LATENCY

# Clocks from the eof handshake of a frame of whole words to its Terminate at the pins,
# behind the preamble word and the FCS word
EOF_TO_TERMINATE = SOF_TO_START + 4

# A frame first offered this long before the frame ahead ended on the line was
# announced while that frame was sent
QUEUED_MARGIN = 32

# Longest wait from a frame's eof to a first beat that still counts as a few clocks
FEW_CLOCKS = 16

# 2,048 TQ of the departure bound, and a little more
PAUSE_CLOCKS = 10500
BOUND_CLOCKS = 2048 * 5


def eof_clock(line_start, length):
    """Clock of the eof handshake at gep_mac of a frame whose Start word left at line_start."""
    return line_start - SOF_TO_START + -(-length // 4) - 1


def started(bench, mark):
    """Frames on the line since mark, the one in progress included."""
    return len(bench.xgmii_tx.frames) - mark + (bench.xgmii_tx.frame is not None)


async def until(bench, predicate, limit, what):
    """Wait clock by clock, for events that must be timed exactly."""
    first = bench.cycle
    while not predicate():
        if bench.cycle - first > limit:
            raise CheckFailure(f"timed out after {limit} clocks waiting for {what}")
        await bench.clocks(1)


async def frame_start(bench, mark, number, limit=40000):
    """Start clock of frame number (from 0) on the line since mark."""
    await until(bench, lambda: started(bench, mark) > number, limit, f"line frame {number}")
    lines = bench.xgmii_tx.frames[mark:]
    return lines[number].start_cycle if number < len(lines) else bench.xgmii_tx.frame.start_cycle


async def lines_out(bench, mark, count, limit):
    await bench.wait_for(lambda: len(bench.xgmii_tx.frames) - mark >= count, limit,
                         f"{count} frames on the line")
    await bench.clocks(200)
    return bench.xgmii_tx.frames[mark:]


def offer(bench, board, llid, length):
    """Queue one data frame on the ingress source; returns its body."""
    body = board.frame(llid, length)
    bench.need_ingress().send_nowait(AxiStreamFrame(body, tuser=llid))
    return body


async def drive(bench, body, llid, pause_clocks=0):
    """Drive one frame on the ingress pins, with tvalid low for pause_clocks after beat 0.

    The bench's source must be idle, because both would drive the same pins."""
    dut = bench.dut
    if not bench.need_ingress().idle():
        raise CheckFailure("the ingress source is busy, the frame cannot be driven by hand")
    for offset in range(0, len(body), 4):
        chunk = body[offset:offset + 4]
        if offset == 4 and pause_clocks:
            await FallingEdge(dut.clk)
            dut.s_axis_tvalid.value = 0
            await bench.clocks(pause_clocks)
        await FallingEdge(dut.clk)
        dut.s_axis_tdata.value = int.from_bytes(chunk.ljust(4, b"\0"), "little")
        dut.s_axis_tkeep.value = (1 << len(chunk)) - 1
        dut.s_axis_tlast.value = int(offset + 4 >= len(body))
        dut.s_axis_tuser.value = llid
        dut.s_axis_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if sample(dut.s_axis_tready) == 1:
                break
    await FallingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tlast.value = 0


def check_data(bench, setup, count, what):
    """Every data frame since the last call decrypted, in order and within the lead limit."""
    board = setup.board
    records = board.check()
    actions = [record.action for record in records]
    bench.check(actions == ["encrypt"] * count,
                f"{what}: data frames left as {actions}, {count} encrypted frames expected")
    bench.check(board.outstanding() == 0,
                f"{what}: {board.outstanding()} data frames never left")
    leads = [record.lead for record in records if record.lead is not None]
    bench.say(f"{what}: {len(records)} data frames checked, IV leads {leads} TQ against "
              f"{board.lead_limit} TQ at {setup.ratio[0]}/{setup.ratio[1]}")
    return records


async def frame_then_host(bench, setup, hosts, host):
    """Start P, then queue the loaded host frame H behind it.

    Returns the line mark, P's Start clock and the clock of H's TXQ_SEND."""
    mark = len(bench.xgmii_tx.frames)
    offer(bench, setup.board, setup.llid, MAXIMUM_BYTES)
    start = await frame_start(bench, mark, 0)
    sent = await hosts.send(setup.llid, host)
    return mark, start, sent


def check_order(bench, lines, expected, what):
    kinds = [line_kind(line) for line in lines]
    return bench.check(kinds == expected, f"{what}: frames on the line {kinds}, {expected} "
                                          "expected")


@cocotb.test()
async def test_frame_announced_while_host_waits(dut):
    """A data frame announced while a selected host frame waits out a stretched gap."""

    async def body(bench):
        setup, hosts, host = await prepare_with_host(bench, STRETCH, MAXIMUM_BYTES)
        llid = setup.llid

        # Send P and queue H behind it
        ingress_mark = len(bench.ingress_handshakes)
        mark, start, sent = await frame_then_host(bench, setup, hosts, host)
        eof = eof_clock(start, MAXIMUM_BYTES)
        bench.check(sent < eof, f"host frame queued at clock {sent}, after P's eof at {eof}")

        # Drive D's first beat a few clocks after P's eof
        await bench.clocks(eof + 2 - bench.cycle)
        await drive(bench, setup.board.frame(llid, MAXIMUM_BYTES), llid)
        lines = await lines_out(bench, mark, 3, 4 * model.longest_delay_clocks(*STRETCH))

        # Check the situation, then the frames
        first_beat = bench.ingress_starts(ingress_mark)[1]
        host_sof = lines[1].start_cycle - SOF_TO_START if len(lines) > 1 else None
        bench.say(f"P ended at the pins at clock {lines[0].end_cycle} (eof at {eof}), D's first "
                  f"beat at {first_beat}, {first_beat - eof} clocks after the eof, H's sof at "
                  f"{host_sof}")
        check_order(bench, lines, ["data", "host", "data"], "P, H and D")
        bench.check(lines[0].end_cycle == eof + EOF_TO_TERMINATE,
                    f"P's Terminate at clock {lines[0].end_cycle}, {EOF_TO_TERMINATE} clocks "
                    f"after the eof taken at {eof} expected")
        bench.check(0 < first_beat - eof <= FEW_CLOCKS,
                    f"D's first beat {first_beat - eof} clocks after P's eof, 1 to {FEW_CLOCKS} "
                    "wanted")
        bench.check(host_sof is not None and first_beat < host_sof - FEW_CLOCKS,
                    f"D's first beat at clock {first_beat} does not precede H's sof at "
                    f"{host_sof}, so D was not announced while H waited")
        hosts.check(lines)
        check_data(bench, setup, 2, "P and D")

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_short_frames_read_ahead(dut):
    """Two short frames read during a host frame, then another host frame wins the boundary."""

    async def body(bench):
        setup, hosts, first_host = await prepare_with_host(bench, STRETCH, MAXIMUM_BYTES)
        llid = setup.llid

        # Hold the line with P, and queue both host frames while the first waits for it
        mark, _, _ = await frame_then_host(bench, setup, hosts, first_host)
        second_host = hosts.build(HALF_BYTES)
        await hosts.load(second_host)
        await hosts.send(llid, second_host)
        bench.check(started(bench, mark) == 1, "the first host frame started before the second "
                                               "was queued")

        # Offer D1 and D2 once the first host frame is on the line
        host_start = await frame_start(bench, mark, 1)
        ingress_mark = len(bench.ingress_handshakes)
        for _ in range(2):
            offer(bench, setup.board, llid, SHORT_BYTES)
        lines = await lines_out(bench, mark, 5, 5 * model.longest_delay_clocks(*STRETCH))

        # Check the situation, then the frames
        host_eof = eof_clock(host_start, MAXIMUM_BYTES)
        spans = bench.ingress_spans(ingress_mark)
        last_beats = [last for _, last in spans]
        bench.say(f"first host frame from clock {host_start}, eof at {host_eof}, D1 and D2 "
                  f"taken by the ingress by clocks {last_beats}")
        bench.check(len(last_beats) == 2 and None not in last_beats
                    and max(last_beats) < host_eof,
                    f"D1 and D2 ended at the ingress at clocks {last_beats}, not before the host "
                    f"frame's eof at {host_eof}")
        check_order(bench, lines, ["data", "host", "host", "data", "data"],
                    "P, two host frames, D1 and D2")
        hosts.check(lines)
        check_data(bench, setup, 3, "P, D1 and D2")

    await run(dut, body, watchdog_cycles=200000)


async def link_entry(bench, llid):
    """State and dsq_done of a link entry, or None after a table error."""
    entry, error = await table_access(bench, MPCP_UNIT, LINK_TABLE, llid)
    if error:
        bench.check(False, f"link table read of LLID {llid} ended with an error")
        return None
    return (entry >> 100) & 7, (entry >> 104) & 1


@cocotb.test()
async def test_retirement_while_frame_waits(dut):
    """A link deregistered while its encrypted frame waits behind a host frame."""

    async def body(bench):
        setup, hosts, host = await prepare_with_host(bench, STRETCH, MAXIMUM_BYTES)
        llid = setup.llid

        # Send P, queue H, then D while P is on the line
        mark, _, _ = await frame_then_host(bench, setup, hosts, host)
        ingress_mark = len(bench.ingress_handshakes)
        offer(bench, setup.board, llid, SHORT_BYTES)

        # Deregister the link once H has started
        await frame_start(bench, mark, 1)
        result = await bench.apb.access(bench.regs.address("DEREG", "mpcp"), write=True,
                                        data=llid)
        bench.check(result is not None and not result.error, f"DEREG of LLID {llid}: {result}")
        deregistered = bench.cycle

        # Watch the queue step of the retirement while D waits
        flushed_seen = None
        while started(bench, mark) < 4 and bench.cycle - deregistered < 40000:
            entry = await link_entry(bench, llid)
            if entry and entry[1] and flushed_seen is None:
                flushed_seen = bench.cycle
        lines = await lines_out(bench, mark, 4, 2 * model.longest_delay_clocks(*STRETCH))
        while flushed_seen is None and bench.cycle - deregistered < 40000:
            entry = await link_entry(bench, llid)
            if entry and entry[1]:
                flushed_seen = bench.cycle
            await bench.clocks(200)

        # Check the situation
        spans = bench.ingress_spans(ingress_mark)
        last_beat = spans[0][1] if spans else None
        data_lines = [line for line in lines if line_kind(line) == "data"]
        frame_d = data_lines[1] if len(data_lines) > 1 else None
        bench.say(f"D taken by the ingress by clock {last_beat}, DEREG answered at "
                  f"{deregistered}, D started at "
                  f"{frame_d.start_cycle if frame_d else None}, queue step seen done by "
                  f"{flushed_seen}")
        bench.check(last_beat is not None and frame_d is not None
                    and last_beat < deregistered < frame_d.start_cycle,
                    "the deregistration did not come while D waited")
        check_order(bench, lines, ["data", "host", "mpcp", "data"],
                    "P, H, the deregistering REGISTER and D")
        if len(lines) > 2 and line_kind(lines[2]) == "mpcp":
            register = lines[2].body[:-4]
            port, flags, _ = frames.register_fields(register)
            bench.check(frames.classify(register) == "register" and port == llid and flags == 2,
                        f"MPCPDU after H is {frames.classify(register)} with port {port} and "
                        f"flags {flags}, a deregistering REGISTER for {llid} expected")

        # D leaves encrypted under the old key, and the retirement zeroes the key state
        hosts.check(lines)
        check_data(bench, setup, 2, "P and D")
        bench.check(flushed_seen is not None, f"queue step of LLID {llid} not done within "
                                              "40,000 clocks of the DEREG")
        setup.keys.model.retire(llid)
        await setup.keys.check_state(llid, "after the retirement")

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_host_pause_before_first_words(dut):
    """The host holds tvalid low after a frame's first beat for more than 2,048 TQ."""

    async def body(bench):
        setup = await prepare(bench, UNSTRETCHED)
        llid = setup.llid
        mark = len(bench.xgmii_tx.frames)
        ingress_mark = len(bench.ingress_handshakes)
        bench.say(f"driving a {HALF_BYTES}-byte frame with a {PAUSE_CLOCKS}-clock pause after "
                  "its first beat")
        await drive(bench, setup.board.frame(llid, HALF_BYTES), llid, PAUSE_CLOCKS)
        lines = await lines_out(bench, mark, 1, 4 * model.longest_delay_clocks(*UNSTRETCHED))

        # Check the pause, then the frame
        beats = [cycle for cycle, _ in bench.ingress_handshakes[ingress_mark:]]
        pause = beats[1] - beats[0] - 1 if len(beats) > 1 else None
        bench.say(f"first beat at clock {beats[0] if beats else None}, second at "
                  f"{beats[1] if len(beats) > 1 else None}, a pause of {pause} clocks, frame "
                  f"started at {lines[0].start_cycle}")
        bench.check(pause is not None and pause >= BOUND_CLOCKS,
                    f"ingress pause of {pause} clocks, at least {BOUND_CLOCKS} wanted")
        bench.check(len(beats) > 1 and lines[0].start_cycle > beats[1],
                    f"the paused frame started at clock {lines[0].start_cycle}, before its "
                    "second beat")
        check_order(bench, lines, ["data"], "the paused frame")
        check_data(bench, setup, 1, "paused frame")

    await run(dut, body, watchdog_cycles=100000)


async def watch_late_gates(bench, rises, running):
    """Record every rise of irq, which only GATE_LATE drives, and clear the status bit."""
    dut = bench.dut
    status = bench.regs.address("IRQ_STATUS")
    while running():
        await bench.clocks(1)
        if sample(dut.irq) != 1:
            continue
        rises.append(bench.cycle)
        await bench.apb.access(status, write=True, data=IRQ_GATE_LATE)
        await bench.clocks(4)


@cocotb.test()
async def test_late_gate_ahead_of_frame(dut):
    """At 16/1 with the reset lead, GATEs go late and are discarded ahead of announced frames."""

    async def body(bench):
        setup = await prepare(bench, STRETCH, poll=True)
        llid = setup.llid
        count = 5
        await bench.write("IRQ_STATUS", IRQ_ALL)
        await bench.write("IRQ_ENABLE", IRQ_GATE_LATE)
        late_before = await bench.counter("CNT_DSS_GATE_LATE", llid)

        # Offer a backlog and watch the discards, with no other APB access meanwhile
        mark = len(bench.xgmii_tx.frames)
        ingress_mark = len(bench.ingress_handshakes)
        rises = []
        running = True
        watcher = cocotb.start_soon(watch_late_gates(bench, rises, lambda: running))
        for _ in range(count):
            offer(bench, setup.board, llid, MAXIMUM_BYTES)
        bench.say(f"{count} frames of {MAXIMUM_BYTES} bytes offered to LLID {llid}")
        per_frame = model.longest_delay_clocks(*STRETCH)
        await bench.wait_for(lambda: line_kinds(bench, mark).count("data") >= count,
                             (count + 2) * per_frame, "the data frames on the line")
        running = False
        await watcher
        await bench.write("CTRL", 0, unit="dba")
        await bench.write("IRQ_ENABLE", 0)
        late = await bench.counter("CNT_DSS_GATE_LATE", llid) - late_before
        lines = bench.xgmii_tx.frames[mark:]

        # Find discards between two data frames of the backlog with nothing sent between
        firsts = bench.ingress_starts(ingress_mark)
        data_lines = [(index, line) for index, line in enumerate(lines)
                      if line_kind(line) == "data"]
        passed = 0
        for number in range(1, min(len(data_lines), len(firsts))):
            (index, ahead), (later, line) = data_lines[number - 1], data_lines[number]
            queued = firsts[number] <= ahead.end_cycle - QUEUED_MARGIN
            discards = [cycle for cycle in rises
                        if ahead.end_cycle - FEW_CLOCKS <= cycle <= line.start_cycle]
            bench.say(f"boundary from clock {ahead.end_cycle} to {line.start_cycle}: "
                      f"{len(discards)} GATE_LATE interrupts, {later - index - 1} frames "
                      f"between, next frame {'queued' if queued else 'not queued'}")
            passed += later == index + 1 and queued and bool(discards)
        gates = [line for line in lines if line_kind(line) == "mpcp"]
        bench.say(f"{len(rises)} GATE_LATE interrupts at clocks {rises}, CNT_DSS_GATE_LATE "
                  f"moved by {late}, {len(gates)} MPCPDUs sent, {passed} boundaries with a "
                  "late GATE discarded ahead of an announced frame")
        bench.check(late >= len(rises) > 0, f"{late} late GATEs counted for {len(rises)} "
                                            "interrupts")
        bench.check(passed >= 2, f"only {passed} boundaries with a GATE discarded ahead of an "
                                 "announced frame, at least 2 wanted")
        check_whole(bench, lines, "backlog behind late GATEs")
        check_data(bench, setup, count, "backlog behind late GATEs")

    await run(dut, body, watchdog_cycles=150000)
