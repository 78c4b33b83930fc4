# OLT preamble, CRC-8 and LLID tests

import cocotb

from env.bench import BROADCAST_LLID, build_dir, run
from env.cover import cover
from env.pcap import PcapWriter
from env.responder import register_links
from framing_checks import check_discards, check_dissector, run_sld_cases
from model.gep_model import frames, rs

EXPECTED_ROWS = {
    "discovery_gate": "broadcast",
    "register": "broadcast",
    "gate": "unicast",
    "unicast_data": "unicast",
    "broadcast_data": "broadcast",
}


def check_preamble(bench, line, kind, llid):
    """Compare the eight preamble bytes with the model's for this frame kind."""
    mode = rs.transmit_mode(rs.OLT, llid)
    expected = rs.xgmii_preamble(mode, llid)
    seen = line.preamble
    ok = bench.check(seen == expected, f"{kind}: preamble {seen.hex(' ')}, "
                                       f"model {expected.hex(' ')}")
    ok &= bench.check(frames.fcs_ok(line.body), f"{kind}: FCS wrong")
    return ok


async def enable_link(bench, llid):
    """Make an LLID registered in the link table, which enables it for the RS filter."""
    state_registered = 2
    await bench.table(5, 0, llid, write=True, data=state_registered << 100)


async def disable_link(bench, llid):
    await bench.table(5, 0, llid, write=True, data=0)


@cocotb.test()
async def test_transmit_mode_llid(dut):
    """Preamble, mode and LLID of every OLT frame kind, CRC-8 checked by the model and tshark."""

    async def body(bench):
        responder, llids = await register_links(bench, 1)
        llid = llids[0]

        # Send unicast and broadcast data
        bench.say("sending unicast and broadcast data")
        for sequence in range(4):
            await bench.send(frames.data_frame(64 + 37 * sequence, bench.rng, llid, sequence), llid)
            await bench.send(frames.data_frame(80 + 29 * sequence, bench.rng, BROADCAST_LLID,
                                               sequence), BROADCAST_LLID)
        await bench.clocks(4000)

        # Check every captured frame
        pcap = PcapWriter(build_dir() / "olt_downstream.pcap")
        seen = {}
        model_rows = []
        for line in bench.xgmii_tx.frames:
            if line.error:
                bench.check(False, f"frame at cycle {line.start_cycle} ended with an error")
                continue
            result = rs.RsReceiver(rs.OLT).receive(line.data)
            kind = frames.classify(line.body[:-4])
            if kind == "data":
                kind = "broadcast_data" if result.llid == BROADCAST_LLID else "unicast_data"
            expected_llid = BROADCAST_LLID if EXPECTED_ROWS.get(kind) == "broadcast" else llid
            check_preamble(bench, line, kind, expected_llid)
            seen[kind] = seen.get(kind, 0) + 1
            cover(f"olt_tx_{kind}", kind in EXPECTED_ROWS)
            pcap.write(line.sld_on, line.start_cycle)
            model_rows.append((result.mode, result.llid))
        pcap.close()
        bench.say(f"frames by kind: {seen}")
        for kind in EXPECTED_ROWS:
            bench.check(seen.get(kind, 0) > 0, f"no {kind} frame was sent (cover point)")

        # Check the capture with the EPON dissector
        check_dissector(bench, pcap, model_rows)

    await run(dut, body, watchdog_cycles=400000)


@cocotb.test()
async def test_sld_parsing(dut):
    """The eight SLD patterns on the receive side, seen at the egress and in the counters."""

    async def body(bench):
        # The counter table starts from zero after the reset, so totals are compared at the end
        discards, results = await run_sld_cases(bench, "SLD")
        for case, outcome, result in results:
            bench.check(result.outcome == (rs.ACCEPT if outcome == "accept" else rs.SLD_DISCARD),
                        f"case {case}: model says {result.outcome}, table says {outcome}")

        # Discard a control character inside the preamble
        frame = frames.data_frame(100, bench.rng, BROADCAST_LLID, 99)
        line = bytearray(rs.preamble(1, BROADCAST_LLID) + frames.wire_frame(frame))
        controls = [0] * len(line)
        controls[3] = 1
        line[3] = 0xFE
        bench.say("control character in preamble byte 4, expecting discard")
        mark = len(bench.egress_beats)
        await bench.inject(line, controls)
        await bench.clocks(300)
        bench.check(not bench.egress_frames(mark), "control character in the preamble: "
                                                   "frame reached the egress")
        discards += 1

        await check_discards(bench, "CNT_RS_SLD_DISCARD", discards)
        for name in ("CNT_RS_CRC8_DISCARD", "CNT_RS_LLID_DISCARD", "CNT_MAC_RX_FCS_ERR"):
            value = await bench.counter(name)
            bench.check(value == 0, f"{name} reads {value}, no such event was caused")

    await run(dut, body, watchdog_cycles=120000)


@cocotb.test()
async def test_crc8_checking(dut):
    """Good CRC-8 values are accepted and every corrupted one is discarded and counted."""

    async def body(bench):
        discards = 0
        for trial in range(12):
            frame = frames.data_frame(bench.rng.randint(60, 200), bench.rng, BROADCAST_LLID, trial)
            line = bytearray(rs.preamble(1, BROADCAST_LLID) + frames.wire_frame(frame))
            good = trial % 3 == 0
            if trial % 3 == 1:
                line[7] ^= 1 << bench.rng.randrange(8)
            elif trial % 3 == 2:
                line[3 + bench.rng.randrange(4)] ^= 1 << bench.rng.randrange(8)
            result = rs.RsReceiver(rs.OLT).receive(line[1:])
            expected = rs.ACCEPT if good else rs.CRC8_DISCARD
            if not bench.check(result.outcome == expected,
                               f"model gives {result.outcome} for trial {trial}"):
                continue
            bench.say(f"CRC-8 trial {trial}: preamble {bytes(line[:8]).hex(' ')}, "
                      f"{'good' if good else 'corrupted'}")
            ok = await bench.expect_upstream(bytes(line), frame if good else None, BROADCAST_LLID,
                                             what=f"CRC-8 trial {trial}")
            kinds = ["good", "byte_corrupted", "covered_byte_corrupted"]
            cover(f"olt_crc8_{kinds[trial % 3]}", ok)
            discards += not good
        await check_discards(bench, "CNT_RS_CRC8_DISCARD", discards)

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_llid_parsing(dut):
    """The seven OLT LLID cases: the suite's six and an LLID beyond the link table."""

    async def body(bench):
        enabled = 3
        disabled = 5
        beyond = 0x7FFE
        await enable_link(bench, enabled)
        await disable_link(bench, disabled)
        model = rs.RsReceiver(rs.OLT, bench.llids, enabled=[enabled])
        cases = [
            (1, 0, BROADCAST_LLID), (2, 1, BROADCAST_LLID), (3, 0, enabled), (4, 1, enabled),
            (5, 0, disabled), (6, 1, disabled), (7, 1, beyond),
        ]
        for number, mode, llid in cases:
            accepted = model.accepts(mode, llid)
            frame = frames.data_frame(bench.rng.randint(60, 400), bench.rng, llid, number)
            line = rs.preamble(mode, llid) + frames.wire_frame(frame)
            before = await bench.counter("CNT_RS_LLID_DISCARD", llid)
            bench.say(f"LLID case {number}: mode {mode}, LLID {llid:#x}, "
                      f"{'accept' if accepted else 'discard'}")
            await bench.expect_upstream(line, frame if accepted else None, llid,
                                        what=f"LLID case {number}")
            after = await bench.counter("CNT_RS_LLID_DISCARD", llid)
            bench.check(after - before == (not accepted),
                        f"LLID case {number}: CNT_RS_LLID_DISCARD moved by {after - before}")
            cover(f"olt_llid_case_{number}", after - before == (not accepted))

    await run(dut, body, watchdog_cycles=150000)
