# ONU build top-level tests

import struct

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiStreamFrame

from env.bench import BROADCAST_LLID, EGRESS_ERROR
from env.cover import cover
from env.olt_emulator import OLT_MAC
from model.gep_model import frames, rs
from onu_env import (LASER_OFF, LASER_ON, ONU_MAC, SETS, SYNC_TIME, TQ_CLOCKS, Olt, QueueModel,
                     discover, flush, frame_tq, grant_checks, lines_in, mpcp_timestamp_checks,
                     program_onu, register, report_values, run_onu)

LLID = 0x0015
TIME_MOD = 1 << 32
IRQ_DEREGISTERED = 1


def upstream_data(olt, mark=0):
    return [(line, body) for line, _, _, kind, body in olt.upstream[mark:] if kind == "data"]


@cocotb.test()
async def test_discovery_and_registration(dut):
    """REGISTER_REQ inside the discovery window, REGISTER, then REGISTER_ACK in the next grant."""

    async def body(bench):
        olt = Olt(bench)

        # Keep the reset value of OGATE_TX_LEAD here, and the MAC's own latency elsewhere
        await register(bench, olt, LLID, tx_lead=None)

        # Run a few more grants for the timestamp and laser checks
        for length in (120, 300, 90):
            mark = len(olt.upstream)
            start, length = await olt.gate(LLID, start_after=400, length=length)
            await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 200)
            lines = lines_in(olt, start, length, mark)
            kinds = [kind for _, _, _, kind, _ in lines]
            bench.check(kinds == ["report"], f"grant of {length} TQ carried {kinds}, "
                                             "expected one REPORT")
            cover("onu_report_in_grant", kinds == ["report"])
            grant_checks(bench, olt, start, length, [item[0] for item in lines])
        checked = mpcp_timestamp_checks(bench, olt)
        bench.check(checked >= 5, f"only {checked} upstream MPCPDUs to check")
        bench.say(f"{checked} upstream timestamps checked")

    await run_onu(dut, body, watchdog_cycles=200000)


@cocotb.test()
async def test_reports_and_grants(dut):
    """REPORT values follow the queued frames; data leaves only inside grants, by priority."""

    async def body(bench):
        olt = Olt(bench)
        await register(bench, olt, LLID)
        flushed = await flush(bench, olt, LLID)
        bench.say(f"queues flushed, {len(flushed)} frames were left from start-up")

        # Fill the eight queues
        # Keep every queue well inside its 8 KiB region, so nothing is dropped
        model = QueueModel()
        for sequence in range(40):
            size = bench.rng.choice([60, 64, 100, 300, 700, 1200, 1514,
                                     bench.rng.randint(60, 1514)])
            room = [q for q in range(8) if sum(map(len, model.queues[q])) + size <= 6000]
            priority = bench.rng.choice(room)
            frame = frames.data_frame(size, bench.rng, priority, sequence)
            model.add(priority, frame)
            await bench.send(frame, priority)
        await bench.ingress.wait()
        await bench.clocks(400)
        bench.say(f"40 frames queued, model REPORT set 3 {model.report()[3]}")

        # Grant windows of assorted sizes until every frame has left
        mark = len(olt.upstream)
        grants = 0
        while not model.empty() and grants < 20:
            grant_mark = len(olt.upstream)
            expected = model.report()
            length = bench.rng.choice([80, 200, 450, 900])
            start, length = await olt.gate(LLID, start_after=400, length=length)
            await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 300)
            grants += 1
            lines = lines_in(olt, start, length, grant_mark)
            grant_checks(bench, olt, start, length, [item[0] for item in lines])
            reports = [body for _, _, _, kind, body in lines if kind == "report"]
            if bench.check(len(reports) == 1, f"grant {grants}: {len(reports)} REPORTs"):
                seen = report_values(reports[0])
                bench.check(len(seen) == SETS and seen == expected,
                            f"grant {grants}: REPORT {seen} (bytes 20 on: "
                            f"{reports[0][20:40].hex()}), model {expected}")
                cover("onu_report_queued", seen == expected and any(expected))

            # Check order, priority and bytes of every data frame
            for line, _, frame_llid, kind, body in lines:
                if kind != "data":
                    continue
                source = next((f for q in model.queues for f in q if frames.pad(f) == body),
                              None)
                if not bench.check(source is not None and frames.fcs_ok(line.body),
                                   f"grant {grants}: upstream frame of {len(body)} bytes matches "
                                   "no queued frame or has a bad FCS"):
                    continue
                priority, position = model.find(source)
                bench.check(position == 0, f"grant {grants}: frame {position} of queue "
                                           f"{priority} left before the head")
                for higher in range(priority):
                    head = model.queues[higher][0] if model.queues[higher] else None
                    bench.check(head is None or frame_tq(len(head)) > frame_tq(len(source)),
                                f"grant {grants}: queue {priority} sent while queue {higher} "
                                f"held a head frame that fits ({len(head or b'')} bytes)")
                bench.check(frame_llid == LLID, f"data frame with LLID {frame_llid:#x}")
                model.remove(source)
            bench.say(f"grant {grants} of {length} TQ: "
                      f"{sum(1 for item in lines if item[3] == 'data')} data frames")
        bench.check(model.empty(), f"{sum(map(len, model.queues))} frames never left the ONU")
        checked = mpcp_timestamp_checks(bench, olt, mark)
        bench.say(f"{grants} grants, {checked} timestamps checked")

    await run_onu(dut, body, watchdog_cycles=600000)


@cocotb.test()
async def test_report_after_grant_without_room(dut):
    """A grant with no room for the REPORT sends nothing, and the next grant carries one REPORT
    with its own values, never the one built for the grant without room."""

    async def body(bench):
        olt = Olt(bench)
        guards = LASER_ON + SYNC_TIME + LASER_OFF
        model = QueueModel()
        sequence = 0

        async def fill(count):
            nonlocal sequence
            for _ in range(count):
                size = bench.rng.choice([60, 200, 700, 1514, bench.rng.randint(60, 1514)])
                room = [q for q in range(8) if sum(map(len, model.queues[q])) + size <= 6000]
                priority = bench.rng.choice(room)
                frame = frames.data_frame(size, bench.rng, priority, 1000 + sequence)
                sequence += 1
                model.add(priority, frame)
                await bench.send(frame, priority)
            await bench.ingress.wait()
            await bench.clocks(400)

        async def grant(length, what):
            """One grant; returns its upstream lines after the laser and placement checks."""
            mark = len(olt.upstream)
            start, length = await olt.gate(LLID, start_after=300, length=length)
            await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 300)
            lines = lines_in(olt, start, length, mark)
            grant_checks(bench, olt, start, length, [item[0] for item in lines], what=what)
            return lines

        def take_data(lines, what):
            """Match the data frames of a grant to the model's queue heads and remove them."""
            count = 0
            for line, _, frame_llid, kind, body in lines:
                if kind != "data":
                    continue
                source = next((f for q in model.queues for f in q if frames.pad(f) == body), None)
                if not bench.check(source is not None and frames.fcs_ok(line.body),
                                   f"{what}: frame of {len(body)} bytes matches no queued frame "
                                   "or has a bad FCS"):
                    continue
                bench.check(model.find(source)[1] == 0, f"{what}: frame left before its head")
                bench.check(frame_llid == LLID, f"{what}: data frame LLID {frame_llid:#x}")
                model.remove(source)
                count += 1
            return count

        def no_room(lines, length, what):
            kinds = [(kind, line.start_cycle) for line, _, _, kind, _ in lines]
            bench.check(not kinds, f"{what} ({length} TQ from clock {TQ_CLOCKS * olt.windows[-1][1]}"
                                   f", guards {guards} TQ) carried {kinds}")

        def one_report(lines, expected, stale, what):
            reports = [body for _, _, _, kind, body in lines if kind == "report"]
            if not bench.check(len(reports) == 1, f"{what}: {len(reports)} REPORTs"):
                return
            seen = report_values(reports[0])
            bench.check(seen == expected, f"{what}: REPORT {seen}, model at its release {expected}")
            if stale is not None:
                bench.check(seen != stale, f"{what}: REPORT carries the values of the grant "
                                           "without room")

        # Hold back the REGISTER_ACK with a grant without room
        await program_onu(bench)
        await discover(bench, olt, LLID)
        await fill(4)
        stale = model.report()
        lines = await grant(guards, "REGISTER_ACK grant without room")
        no_room(lines, guards, "REGISTER_ACK grant without room")
        await fill(3)
        bench.check(model.report() != stale, "the frames added do not change the REPORT")
        expected = model.report()
        lines = await grant(200, "grant after the REGISTER_ACK grant")
        kinds = [kind for _, _, _, kind, _ in lines if kind != "data"]
        bench.check(kinds == ["register_ack", "report"],
                    f"grant after the REGISTER_ACK grant without room carried MPCPDUs {kinds}, "
                    "expected REGISTER_ACK then REPORT")
        one_report(lines, expected, stale, "grant after the REGISTER_ACK grant")
        take_data(lines, "grant after the REGISTER_ACK grant")
        status = await bench.read("STATUS", unit="mpcp")
        bench.check(status & 1 and (status >> 1) & 3 == 3,
                    f"STATUS {status:#x} after the delayed REGISTER_ACK, expected state 3")
        bench.say("REGISTER_ACK and REPORT waited for the grant with room")

        # Run grants without room, alone and two in a row, each followed by two with room
        plans = [[guards], [guards - 20], [guards + 5], [guards, guards + 8]]
        for plan in plans:
            await fill(3)
            stale = None
            for length in plan:
                stale = model.report()
                lines = await grant(length, f"grant of {length} TQ")
                no_room(lines, length, f"grant of {length} TQ")
                await fill(2)
            bench.check(model.report() != stale, "the frames added do not change the REPORT")
            for number, length in enumerate((150, 120)):
                what = f"grant {number + 1} of {length} TQ after {plan}"
                expected = model.report()
                lines = await grant(length, what)
                kinds = [kind for _, _, _, kind, _ in lines if kind != "data"]
                bench.check(kinds == ["report"], f"{what}: MPCPDUs {kinds}, expected one REPORT")
                one_report(lines, expected, stale if number == 0 else None, what)
                sent = take_data(lines, what)
                bench.say(f"{what}: MPCPDUs {kinds}, {sent} data frames")

        # Keep a minimum frame waiting through a grant of 8 TQ after the guards
        # Data may start only after ORPT_MPCP_WAIT, and less than its length with the tail is
        # left by then.
        while not model.empty():
            lines = await grant(1500, "flush")
            bench.check(take_data(lines, "flush"), "flush grant sent no data")
        small = frames.data_frame(60, bench.rng, 0, 2000)
        model.add(0, small)
        await bench.send(small, 0)
        await bench.ingress.wait()
        await bench.clocks(400)
        lines = await grant(guards + 8, "grant of 8 TQ after the guards")
        no_room(lines, guards + 8, "grant of 8 TQ after the guards with a 60-byte frame queued")
        expected = model.report()
        lines = await grant(120, "grant after it")
        kinds = [kind for _, _, _, kind, _ in lines]
        bench.check(kinds == ["report", "data"], f"grant after it carried {kinds}, expected the "
                                                 "REPORT and the 60-byte frame")
        one_report(lines, expected, None, "grant after it")
        take_data(lines, "grant after it")
        bench.say("a 60-byte frame waited through a grant of 8 TQ after the guards")
        checked = mpcp_timestamp_checks(bench, olt)
        bench.say(f"{checked} upstream timestamps checked")

    await run_onu(dut, body, watchdog_cycles=400000)


@cocotb.test()
async def test_deregistering_register(dut):
    """A deregistering REGISTER for another port is ignored, one for the own port is obeyed."""

    async def body(bench):
        olt = Olt(bench)
        await register(bench, olt, LLID)
        mac = frames.mac_text(ONU_MAC)

        # Ignore a deregistration of another port
        await olt.deregister(mac, LLID + 1)
        await bench.clocks(200)
        status = await bench.read("STATUS", unit="mpcp")
        bench.check(status & 1 and (status >> 16) & 0x7FFF == LLID,
                    f"STATUS {status:#x} after a deregistering REGISTER for another port")
        cover("onu_dereg_other_port", status & 1 and (status >> 16) & 0x7FFF == LLID)
        mark = len(olt.upstream)
        start, length = await olt.gate(LLID, length=120)
        await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 200)
        bench.check([k for _, _, _, k, _ in olt.upstream[mark:]] == ["report"],
                    "no REPORT after a deregistration of another port")

        # Obey one for the own port
        await olt.deregister(mac, LLID)
        await bench.clocks(200)
        status = await bench.read("STATUS", unit="mpcp")
        bench.check(not status & 1 and (status >> 16) & 0x7FFF == BROADCAST_LLID,
                    f"STATUS {status:#x} after the deregistering REGISTER, expected "
                    "unregistered with LLID 0x7fff")
        cover("onu_dereg_own_port", not status & 1)
        mark = len(olt.upstream)
        start, length = await olt.gate(LLID, length=120)
        await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 200)
        bench.check(not olt.upstream[mark:], "a deregistered ONU answered a GATE to its old LLID")
        bench.say("deregistered by REGISTER")

        # Register again with another LLID
        await register(bench, olt, LLID + 7)
        mpcp_timestamp_checks(bench, olt)

    await run_onu(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_mpcp_timeout_case3(dut):
    """Unicast MPCPDUs alone restart the MPCP timeout; broadcast ones never do."""

    async def body(bench):
        olt = Olt(bench)
        timeout = 3000
        await bench.write("TIMEOUT", timeout, unit="mpcp")
        await bench.write("IRQ_ENABLE", 1 << IRQ_DEREGISTERED)
        await register(bench, olt, LLID)
        await bench.write("IRQ_STATUS", 0xFFFF)

        # Keep the link with unicast GATEs for three timeouts
        first = bench.cycle
        while bench.cycle - first < 3 * TQ_CLOCKS * timeout:
            await olt.gate(LLID, start_after=300, length=64)
            await bench.clocks(TQ_CLOCKS * timeout // 3)
            bench.check(not dut.irq.value, "deregistered while unicast GATEs arrive")
        status = await bench.read("STATUS", unit="mpcp")
        bench.check(status & 1, f"STATUS {status:#x}: link lost under unicast GATEs")
        cover("onu_link_kept_by_gates", status & 1)
        bench.say("link kept for three timeouts by unicast GATEs")

        # Only discovery GATEs from now on
        await olt.gate(LLID, start_after=300, length=64)
        last_unicast = olt.sent[-1][0]
        expected = last_unicast + TQ_CLOCKS * timeout
        fired = None
        while bench.cycle < expected + 4000 and fired is None:
            await olt.discovery_gate(start_after=200, length=100)
            for _ in range(TQ_CLOCKS * timeout // 5 // 16):
                if dut.irq.value == 1:
                    fired = bench.cycle
                    break
                await ClockCycles(dut.clk, 16)
        bench.check(fired is not None and expected - 40 <= fired <= expected + 80,
                    f"timeout deregistration at clock {fired}, expected about {expected} "
                    f"({timeout} TQ after the last unicast DA at {last_unicast})")
        status = await bench.read("STATUS", unit="mpcp")
        bench.check(not status & 1, f"STATUS {status:#x} after the timeout")
        cover("onu_timeout_dereg", fired is not None and not status & 1)
        bench.say(f"timeout deregistration {None if fired is None else fired - expected} "
                  "clocks from the model")

    await run_onu(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_egress_delivery(dut):
    """Downstream frames for the own LLID and broadcast reach the egress with TUSER = LLID."""

    async def body(bench):
        olt = Olt(bench)
        await register(bench, olt, LLID)
        model = rs.RsReceiver(rs.ONU, onu_llid=LLID, onu_registered=True)
        cases = [(0, LLID), (1, BROADCAST_LLID), (0, LLID + 1), (1, LLID + 1), (1, LLID)]
        mark = len(bench.egress_beats)
        expected = []
        for number in range(30):
            mode, llid = bench.rng.choice(cases)
            frame = frames.data_frame(bench.rng.randint(60, 1514), bench.rng, llid, number)
            if model.accepts(mode, llid):
                expected.append((frame, llid))
            await bench.inject(rs.preamble(mode, llid) + frames.wire_frame(frame))
            if number % 7 == 3:
                await olt.gate(LLID, start_after=200, length=64)
        await bench.clocks(2000)
        seen = bench.egress_frames(mark)
        bench.check(len(seen) == len(expected),
                    f"{len(seen)} egress frames, model {len(expected)}")
        for index, ((data, user, _), (frame, llid)) in enumerate(zip(seen, expected)):
            bench.check(data == frame, f"egress frame {index}: {len(data)} bytes differ from "
                                       f"the {len(frame)}-byte frame sent")
            bench.check(user & 0x7FFF == llid and not user & EGRESS_ERROR,
                        f"egress frame {index}: TUSER {user:#x}, expected LLID {llid:#x}")
        bench.say(f"{len(seen)} of 30 frames delivered, model {len(expected)}")
        for (data, user, _), (frame, llid) in zip(seen, expected):
            cover("onu_egress_broadcast" if llid == BROADCAST_LLID else "onu_egress_own",
                  data == frame)

    await run_onu(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_core_reset_mid_traffic(dut):
    """Core reset in mid-frame on both streams, then an access in the first cycle after it."""

    async def body(bench):
        olt = Olt(bench)
        await register(bench, olt, LLID)
        await flush(bench, olt, LLID)

        # Start a long frame each way
        dut.m_axis_tready.value = 1
        ingress_cut = frames.data_frame(1500, bench.rng, 0, 900)
        downstream_cut = frames.data_frame(1500, bench.rng, LLID, 901)
        egress_mark = len(bench.egress_beats)
        await bench.inject(rs.preamble(0, LLID) + frames.wire_frame(downstream_cut), wait=False)
        send_task = cocotb.start_soon(bench.ingress.send(AxiStreamFrame(ingress_cut, tuser=0)))
        await bench.wait_for(lambda: len(bench.egress_beats) - egress_mark > 40, 2000,
                             "the egress to be in mid-frame")
        bench.check(bench.ingress_handshakes and not bench.ingress_handshakes[-1][1],
                    "ingress not in mid-frame at the reset")
        cut = bench.ingress_handshakes and not bench.ingress_handshakes[-1][1]
        cover("onu_reset_mid_frame", cut)
        beats_in = len(bench.egress_beats) - egress_mark

        # Hold the core reset alone
        bench.say(f"core reset with {beats_in} egress beats out")
        dut.rst_n.value = 0
        reset_mark = len(bench.in_reset)
        egress_cut = len(bench.egress_beats)
        await ClockCycles(dut.clk, 40)
        held = bench.in_reset[reset_mark:]
        bench.check(all(ready == "0" and valid == "0" and word == (0x07070707, 0xF)
                        and laser == 0 for _, ready, valid, word, laser in held[2:]),
                    "tready, tvalid, XGMII idle or laser not quiet in reset: "
                    f"{[row for row in held[2:] if row[1:] != ('0', '0', (0x07070707, 0xF), 0)][:3]}")

        # Access in the first cycle after the reset ends
        await FallingEdge(dut.pclk)
        dut.rst_n.value = 1
        early = await bench.apb.access(bench.regs.address("STATUS", "mpcp"),
                                       on_falling_edge=True)
        bench.check(early is not None and early.error and early.waits == 0,
                    f"access in the first cycle after the core reset: {early}, expected "
                    "PSLVERR without wait states")
        ident = await bench.apb.access(bench.regs.address("HOST_ID"))
        bench.check(ident.data == 0x47450100 and not ident.error, f"HOST_ID during init {ident}")

        # Access in the first cycle the core is ready
        while True:
            ready = await bench.apb.access(bench.regs.address("HOST_READY"))
            if ready.data is not None and ready.data & 1:
                break
        first = await bench.apb.access(bench.regs.address("SA_HI", "mpcp"), write=True,
                                       data=0x1234)
        back = await bench.apb.access(bench.regs.address("SA_HI", "mpcp"))
        bench.check(not first.error and back.data == 0x1234,
                    f"first access after ready {first}, read back {back}")
        status = await bench.read("STATUS", unit="mpcp")
        bench.check(not status & 1, f"STATUS {status:#x}: registration survived a core reset")
        bench.say("core ready again")

        # Egress opens with a null beat and nothing of the cut frame
        await send_task
        await bench.clocks(200)
        after = bench.egress_beats[egress_cut:]
        bench.check(after and after[0].keep == 0 and after[0].last
                    and after[0].user == EGRESS_ERROR | BROADCAST_LLID,
                    "first egress transfer after the reset is not a null beat: "
                    f"{[(b.keep, b.last, hex(b.user)) for b in after[:2]]}")
        bench.check(len(after) == 1, f"{len(after) - 1} egress beats of the cut frame after "
                                     "the null beat")
        cover("onu_reset_null_beat", after and after[0].keep == 0 and after[0].last)

        # New traffic both ways
        fresh = frames.data_frame(300, bench.rng, 0, 902)
        await bench.send(fresh, 0)
        down = frames.data_frame(200, bench.rng, BROADCAST_LLID, 903)
        mark = len(bench.egress_beats)
        await bench.inject(rs.preamble(1, BROADCAST_LLID) + frames.wire_frame(down))
        await bench.clocks(300)
        seen = bench.egress_frames(mark)
        bench.check([d for d, _, _ in seen] == [down], "broadcast frame after the reset "
                                                        f"delivered as {len(seen)} frames")
        await bench.ingress.wait()
        upstream_mark = len(olt.upstream)
        await register(bench, olt, LLID)
        await flush(bench, olt, LLID)
        sent = [body for _, body in upstream_data(olt, upstream_mark)]
        bench.check(sent == [frames.pad(fresh)],
                    f"upstream after the reset: {[len(f) for f in sent]} byte frames, expected "
                    f"only the {len(fresh)}-byte frame sent after it (the tail of the cut frame "
                    "and the frame it ends must be discarded)")

    await run_onu(dut, body, watchdog_cycles=400000)


class WrapOlt(Olt):
    """OLT emulator whose time on the wire runs offset TQ ahead of the bench's.

    Starts and clocks stay in bench TQ for the shared checks; only the timestamps and grant
    starts in the MPCPDUs carry the offset, which the test may move while no grant is listed.
    """

    def __init__(self, bench, offset):
        super().__init__(bench)
        self.offsets = [(0, offset)]

    def offset(self, cycle=None):
        cycle = self.bench.cycle if cycle is None else cycle
        return [value for since, value in self.offsets if since <= cycle][-1]

    def wire(self, tq):
        return (tq + self.offset()) % TIME_MOD

    async def send_mpcpdu(self, build, llid):
        return await super().send_mpcpdu(lambda tq: build(self.wire(tq)), llid)

    async def discovery_gate(self, start_after=300, length=2000, sync_time=SYNC_TIME):
        start = self.now() + start_after

        def build(timestamp):
            body = bytes([0x09]) + struct.pack(">IHHH", self.wire(start), length, sync_time,
                                               0x0020)
            return frames.mpcpdu(frames.OP_GATE, body, sa=OLT_MAC, timestamp=timestamp)

        await self.send_mpcpdu(build, BROADCAST_LLID)
        self.windows.append(("discovery", start, length))
        return start, length

    async def gate(self, llid, start_after=300, length=400):
        start = self.now() + start_after

        def build(timestamp):
            body = bytes([0x11]) + struct.pack(">IH", self.wire(start), length)
            return frames.mpcpdu(frames.OP_GATE, body, sa=OLT_MAC, timestamp=timestamp)

        await self.send_mpcpdu(build, llid)
        self.windows.append(("normal", start, length))
        return start, length


def wire_timestamp_checks(bench, olt, since=0):
    """Upstream MPCPDU timestamps against the ONU's time on the wire; returns them."""
    stamps = []
    for line, _, _, kind, body in olt.upstream[since:]:
        if kind not in ("report", "register_req", "register_ack"):
            continue
        da_cycle = line.start_cycle + 2
        local = olt.local_clocks(da_cycle)
        if not bench.check(local is not None, f"{kind} at clock {da_cycle} before any timestamp"):
            continue
        expect = (local // TQ_CLOCKS + olt.offset(da_cycle)) % TIME_MOD
        stamp = frames.timestamp(body)
        bench.check(local % TQ_CLOCKS == 0, f"{kind}: DA left at phase {local % TQ_CLOCKS}")
        bench.check(stamp == expect, f"{kind}: timestamp {stamp:#x}, local time at the DA "
                                     f"{expect:#x}")
        stamps.append(stamp)
    return stamps


@cocotb.test()
async def test_time_wrap(dut):
    """Grants, REPORTs and timestamps across the 2^32 TQ wrap of local time."""

    async def body(bench):
        # Put the wrap shortly after the registration and the first filling of the queues
        wrap_at = 12_000
        olt = WrapOlt(bench, TIME_MOD - wrap_at)
        await register(bench, olt, LLID)
        await flush(bench, olt, LLID)
        model = QueueModel()
        sequence = 0

        async def fill(count):
            nonlocal sequence
            for _ in range(count):
                size = bench.rng.choice([60, 64, 300, 700, 1514, bench.rng.randint(60, 1514)])
                room = [q for q in range(8) if sum(map(len, model.queues[q])) + size <= 6000]
                priority = bench.rng.choice(room)
                frame = frames.data_frame(size, bench.rng, priority, sequence)
                sequence += 1
                model.add(priority, frame)
                await bench.send(frame, priority)
            await bench.ingress.wait()
            await bench.clocks(400)

        async def grants_at(plan):
            """Grants at bench TQ starts, GATEs sent ahead: laser, placement, REPORT, frames."""
            mark = len(olt.upstream)
            placed = []
            for start, length, what in plan:
                ahead = start - olt.now()
                bench.check(ahead >= 100, f"{what}: only {ahead} TQ left to send its GATE")
                placed.append((*await olt.gate(LLID, start_after=ahead, length=length), what))
            last_start, last_length, _ = placed[-1]
            await bench.clocks(TQ_CLOCKS * (last_start + last_length - olt.now()) + 300)
            sent = 0
            for start, length, what in placed:
                # Take the lines of this grant alone, because the grants touch
                lines = [item for item in olt.upstream[mark:]
                         if TQ_CLOCKS * start <= item[0].start_cycle
                         < TQ_CLOCKS * (start + length)]
                expected = model.report()
                grant_checks(bench, olt, start, length, [item[0] for item in lines], what=what)
                reports = [body for _, _, _, kind, body in lines if kind == "report"]
                if bench.check(len(reports) == 1, f"{what}: {len(reports)} REPORTs"):
                    seen = report_values(reports[0])
                    bench.check(seen == expected, f"{what}: REPORT {seen}, model {expected}")
                count = 0
                for line, _, frame_llid, kind, body in lines:
                    if kind != "data":
                        continue
                    source = next((f for q in model.queues for f in q if frames.pad(f) == body),
                                  None)
                    if not bench.check(source is not None and frames.fcs_ok(line.body),
                                       f"{what}: frame of {len(body)} bytes matches no queued "
                                       "frame or has a bad FCS"):
                        continue
                    bench.check(model.find(source)[1] == 0, f"{what}: frame left before its head")
                    bench.check(frame_llid == LLID, f"{what}: data frame LLID {frame_llid:#x}")
                    model.remove(source)
                    count += 1
                sent += count
                bench.say(f"{what}: start {olt.wire(start):#x}, {length} TQ, {count} data frames")

            # Nothing leaves outside the grants
            for line, _, _, kind, _ in olt.upstream[mark:]:
                inside = any(TQ_CLOCKS * start <= line.start_cycle < TQ_CLOCKS * (start + length)
                             for start, length, _ in placed)
                bench.check(inside, f"{kind} at clock {line.start_cycle} outside every grant")
            return sent

        async def wait_until(tq):
            left = tq - olt.now()
            bench.check(left > 0, f"bench time {olt.now()} already past TQ {tq}")
            await bench.clocks(TQ_CLOCKS * max(left, 0))

        # First wrap: one grant ends at it, the next starts at it
        await fill(24)
        mark = len(olt.upstream)
        await wait_until(wrap_at - 1000)
        carried = await grants_at([(wrap_at - 400, 400, "grant ending at the wrap"),
                                   (wrap_at, 300, "grant starting at the wrap")])

        # Move the wire time back before the wrap, with drift deregistration off for the jump
        await bench.write("OGATE_CTRL", 0x2)
        second = olt.now() + 6000
        olt.offsets.append((bench.cycle, TIME_MOD - second))
        left = sorted(frames.pad(f) for q in model.queues for f in q)
        flushed = await flush(bench, olt, LLID)
        bench.check(sorted(flushed) == left, f"{len(flushed)} frames flushed after the jump, "
                                             f"{len(left)} were queued")
        for queue in model.queues:
            queue.clear()
        await bench.write("OGATE_CTRL", 0x3)

        # Second wrap: a grant across it, REPORT timestamp near it
        await fill(16)
        await wait_until(second - 800)
        carried += await grants_at([(second - 250, 500, "grant across the wrap"),
                                    (second + 300, 300, "grant after the wrap")])
        stamps = wire_timestamp_checks(bench, olt, mark)
        before = sum(1 for s in stamps if s >= TIME_MOD - 2000)
        after = sum(1 for s in stamps if s < 2000)
        bench.check(before >= 2 and after >= 2,
                    f"REPORT timestamps {[hex(s) for s in stamps]} do not straddle the wrap")
        bench.check(carried >= 6, f"only {carried} data frames in the grants at the wrap")
        status = await bench.read("STATUS", unit="mpcp")
        bench.check(status & 1, f"STATUS {status:#x}: link lost at the wrap")
        bench.say(f"{len(stamps)} timestamps checked, {before} before the wrap and {after} "
                  f"after it, {carried} data frames")

    await run_onu(dut, body, watchdog_cycles=400000)
