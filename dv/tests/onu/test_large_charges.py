# MPCPDU and host frame charges near 4,096 bytes

import cocotb

from grant_fit import TAIL, grant_room
from model.gep_model import frames
from onu_env import ONU_MAC, Olt, flush, frame_tq, register, run_onu

LLID = 0x0021
OVERHEAD = 128
MPCP_BYTES = 4000
HOST_BYTES = 4067
HOST_FRAME_BYTES = 86

# gep_mpcp may present its REPORT a few clocks after the grant starts
PRESENT_TQ = 4


def kinds_of(lines):
    return [kind for _, _, _, kind, _ in lines]


async def queue_host_frame(bench, frame, llid):
    padded = frame + bytes(-len(frame) % 4)
    for offset in range(0, len(padded), 4):
        await bench.write("TXQ_DATA", int.from_bytes(padded[offset:offset + 4], "little"))
    await bench.write("TXQ_SEND", (llid << 16) | len(frame))


@cocotb.test()
async def test_report_charge_past_4096_bytes(dut):
    """A REPORT charged as 4,000 bytes plus 128 waits through grants shorter than its charge."""

    async def body(bench):
        olt = Olt(bench)
        await register(bench, olt, LLID)
        await flush(bench, olt, LLID)
        await bench.write("ORPT_OVERHEAD", OVERHEAD)
        await bench.write("ORPT_MPCP_BYTES", MPCP_BYTES)
        charge = frame_tq(MPCP_BYTES, overhead=OVERHEAD)
        bench.say(f"ORPT_OVERHEAD {OVERHEAD}, ORPT_MPCP_BYTES {MPCP_BYTES}: REPORT charged "
                  f"{charge} TQ, needs {charge + TAIL} TQ with ORPT_TAIL")

        # Hold the REPORT in grants without room for its charge
        for room in (40, 72, 150, charge + TAIL - 1):
            lines = await grant_room(bench, olt, LLID, room)
            bench.check(not lines, f"grant of {room} TQ after the guards carried "
                                   f"{kinds_of(lines)}, expected nothing because the REPORT "
                                   f"is charged {charge} TQ and needs {charge + TAIL} TQ")

        # Send it in one with room
        room = charge + TAIL + PRESENT_TQ
        lines = await grant_room(bench, olt, LLID, room)
        bench.check(kinds_of(lines) == ["report"],
                    f"grant of {room} TQ after the guards carried {kinds_of(lines)}, expected "
                    f"the REPORT that waited")

        # Hold it in a grant of 4 TQ with both fields at their largest sum
        await bench.write("ORPT_OVERHEAD", 210)
        await bench.write("ORPT_MPCP_BYTES", 4095)
        charge = frame_tq(4095, overhead=210)
        lines = await grant_room(bench, olt, LLID, 4)
        bench.check(not lines, f"grant of 4 TQ after the guards carried {kinds_of(lines)}, "
                               f"expected nothing because the REPORT is charged {charge} TQ "
                               f"with ORPT_MPCP_BYTES 4,095 and ORPT_OVERHEAD 210")

    await run_onu(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_host_charge_past_4096_bytes(dut):
    """A host frame charged as 4,067 bytes plus 128 waits through grants shorter than its charge."""

    async def body(bench):
        olt = Olt(bench)
        await register(bench, olt, LLID)
        await flush(bench, olt, LLID)
        await bench.write("ORPT_OVERHEAD", OVERHEAD)
        await bench.write("ORPT_HOST_BYTES", HOST_BYTES)
        report = frame_tq(89, overhead=OVERHEAD)
        charge = frame_tq(HOST_BYTES, overhead=OVERHEAD)
        host = frames.slow_frame(HOST_FRAME_BYTES, sa=frames.mac_text(ONU_MAC))
        await queue_host_frame(bench, host, LLID)
        await bench.clocks(200)
        bench.say(f"ORPT_OVERHEAD {OVERHEAD}, ORPT_HOST_BYTES {HOST_BYTES}: host frame of "
                  f"{len(host)} bytes charged {charge} TQ, REPORT {report} TQ")

        # Hold the host frame in grants without room for its charge
        early = 0
        for room in (92, 150, charge + TAIL - 1):
            lines = await grant_room(bench, olt, LLID, room)
            slow = [line for line, _, _, kind, _ in lines if kind == "slow"]
            early += len(slow)
            bench.check(not slow, f"grant of {room} TQ after the guards carried the host frame "
                                  f"(Start at clock {slow[0].start_cycle if slow else None}), "
                                  f"expected it to wait because it is charged {charge} TQ and "
                                  f"needs {charge + TAIL} TQ")

        # Send it behind the REPORT in one with room
        room = report + charge + TAIL + PRESENT_TQ
        lines = await grant_room(bench, olt, LLID, room)
        sent = [body for _, _, _, kind, body in lines if kind == "slow"]
        bench.check(early or sent == [host], f"grant of {room} TQ after the guards carried "
                                    f"{kinds_of(lines)}, expected the REPORT and the "
                                    f"{len(host)}-byte host frame")

    await run_onu(dut, body, watchdog_cycles=150000)
