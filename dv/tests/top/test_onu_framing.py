# ONU preamble, CRC-8 and LLID tests

import cocotb

from env.bench import BROADCAST_LLID, build_dir, run
from env.cover import cover
from env.olt_emulator import OltEmulator
from env.pcap import PcapWriter
from framing_checks import check_discards, check_dissector, run_sld_cases
from model.gep_model import frames, rs

ONU_MAC = bytes.fromhex("020e00000009")
ASSIGNED_LLID = 5


async def set_mac(bench):
    await bench.write("SA_HI", (ONU_MAC[0] << 8) | ONU_MAC[1], unit="mpcp")
    await bench.write("SA_LO", int.from_bytes(ONU_MAC[2:6], "big"), unit="mpcp")


async def register_onu(bench, olt):
    """Discovery, REGISTER and the first GATE, as an OLT would run them."""
    await set_mac(bench)
    bench.say("sending a discovery GATE")
    start, length = await olt.discovery_gate()
    await olt.wait_upstream("register_req", 5 * (start + length - olt.now()) + 4000)
    bench.say("REGISTER_REQ seen, sending REGISTER")
    await olt.register(frames.mac_text(ONU_MAC), ASSIGNED_LLID)
    await bench.clocks(200)
    await olt.gate(ASSIGNED_LLID)
    await olt.wait_upstream("register_ack", 5 * 800)
    await bench.clocks(400)
    status = await bench.read("STATUS", unit="mpcp")
    bench.check(status & 1 and (status >> 16) & 0x7FFF == ASSIGNED_LLID,
                f"ONU STATUS {status:#x} after registration, LLID {ASSIGNED_LLID} expected")


@cocotb.test()
async def test_onu_transmit_mode_llid(dut):
    """REGISTER_REQ, REGISTER_ACK, REPORT and data leave with mode 0 and the right LLID."""

    async def body(bench):
        olt = OltEmulator(bench)
        await register_onu(bench, olt)

        # Queue data, then grant a long window
        sent = {}
        for sequence in range(3):
            frame = frames.data_frame(100 + 50 * sequence, bench.rng, ASSIGNED_LLID, sequence)
            sent[frames.frame_tag(frame)] = frame
            await bench.send(frame, 0)
        await bench.clocks(200)
        await olt.gate(ASSIGNED_LLID, length=2000)
        await bench.clocks(5 * 2400)

        # Check every upstream frame against the ONU rows
        pcap = PcapWriter(build_dir() / "onu_upstream.pcap")
        rows = {"register_req": BROADCAST_LLID, "register_ack": ASSIGNED_LLID,
                "report": ASSIGNED_LLID, "data": ASSIGNED_LLID}
        seen = {}
        model_rows = []
        for line, mode, llid, kind, frame in olt.upstream:
            expected_llid = rows.get(kind)
            if expected_llid is None:
                bench.check(False, f"unexpected upstream frame kind {kind}")
                continue
            expected = rs.xgmii_preamble(0, expected_llid)
            bench.check(line.preamble == expected,
                        f"{kind}: preamble {line.preamble.hex(' ')}, model {expected.hex(' ')}")
            bench.check(frames.fcs_ok(line.body), f"{kind}: FCS wrong")
            if kind == "data":
                source = sent.pop(frames.frame_tag(frame), None)
                bench.check(source is not None and frames.pad(source) == frame,
                            f"upstream data frame of {len(frame)} bytes at cycle "
                            f"{line.start_cycle} matches no frame given to the ingress "
                            f"(starts {frame[:16].hex()})")
            seen[kind] = seen.get(kind, 0) + 1
            cover(f"onu_tx_{kind}", kind in rows)
            pcap.write(line.sld_on, line.start_cycle)
            model_rows.append((mode, llid))
        pcap.close()
        bench.say(f"upstream frames by kind: {seen}")
        bench.check(not sent, f"{len(sent)} data frames never left the ONU")
        for kind in rows:
            bench.check(seen.get(kind, 0) > 0, f"no {kind} frame was sent (cover point)")
        check_dissector(bench, pcap, model_rows)

    await run(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_onu_llid_parsing(dut):
    """The five ONU LLID cases: the suite's four and mode 1 with 0x7FFF."""

    async def body(bench):
        olt = OltEmulator(bench)
        other = 9

        # Check the rule while unregistered
        model = rs.RsReceiver(rs.ONU)
        for number, (mode, llid) in enumerate([(0, ASSIGNED_LLID), (1, ASSIGNED_LLID)], 1):
            frame = frames.data_frame(120, bench.rng, llid, 50 + number)
            accepted = model.accepts(mode, llid)
            bench.say(f"unregistered case {number}: mode {mode}, LLID {llid:#x}")
            ok = await bench.expect_upstream(rs.preamble(mode, llid) + frames.wire_frame(frame),
                                             frame if accepted else None, llid,
                                             what=f"unregistered case {number}")
            cover(f"onu_llid_unregistered_mode_{mode}", ok)

        await register_onu(bench, olt)
        model = rs.RsReceiver(rs.ONU, onu_llid=ASSIGNED_LLID, onu_registered=True)
        cases = [(1, 0, ASSIGNED_LLID), (3, 0, other), (4, 1, ASSIGNED_LLID), (5, 1, other),
                 (6, 1, BROADCAST_LLID)]
        for number, mode, llid in cases:
            accepted = model.accepts(mode, llid)
            frame = frames.data_frame(bench.rng.randint(60, 400), bench.rng, llid, number)
            before = await bench.counter("CNT_RS_LLID_DISCARD")
            bench.say(f"ONU LLID case {number}: mode {mode}, LLID {llid:#x}, "
                      f"{'accept' if accepted else 'discard'}")
            await bench.expect_upstream(rs.preamble(mode, llid) + frames.wire_frame(frame),
                                        frame if accepted else None, llid,
                                        what=f"ONU LLID case {number}")
            after = await bench.counter("CNT_RS_LLID_DISCARD")
            bench.check(after - before == (not accepted),
                        f"ONU LLID case {number}: CNT_RS_LLID_DISCARD moved by {after - before}")
            cover(f"onu_llid_case_{number}", after - before == (not accepted))

    await run(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_onu_sld_parsing(dut):
    """The eight SLD patterns on the ONU's receive side."""

    async def body(bench):
        discards, _ = await run_sld_cases(bench, "ONU SLD")
        await check_discards(bench, "CNT_RS_SLD_DISCARD", discards)

    await run(dut, body, watchdog_cycles=120000)


@cocotb.test()
async def test_onu_crc8_checking(dut):
    """A corrupted CRC-8 is discarded and counted on the ONU."""

    async def body(bench):
        discards = 0
        for trial in range(6):
            frame = frames.data_frame(bench.rng.randint(60, 200), bench.rng, BROADCAST_LLID, trial)
            line = bytearray(rs.preamble(1, BROADCAST_LLID) + frames.wire_frame(frame))
            good = trial % 2 == 0
            if not good:
                line[7] ^= 1 << bench.rng.randrange(8)
            ok = await bench.expect_upstream(bytes(line), frame if good else None, BROADCAST_LLID,
                                             what=f"ONU CRC-8 trial {trial}")
            cover("onu_crc8_good" if good else "onu_crc8_corrupted", ok)
            discards += not good
        await check_discards(bench, "CNT_RS_CRC8_DISCARD", discards)

    await run(dut, body, watchdog_cycles=100000)
