# Grant ends with the FEC gap stretch

import cocotb

from grant_fit import TAIL, grant_room
from model.gep_model import frames
from onu_env import Olt, flush, frame_tq, register, run_onu

LLID = 0x0022
FIRST_BYTES = 1915
SECOND_BYTES = 220

# Room beyond both charges, the REPORT's and the tail by which the second frame must have gone
SPARE_TQ = 40

# First room of each round against the sum of both charges
START_OFFSETS = (-4, -2, 0)


@cocotb.test()
async def test_frames_end_by_laser_off_with_fec_gap(dut):
    """With IPG_NUM 32 and IPG_DEN 223, every frame ends by the laser-off time of its grant,
    and the short frame queued behind a long one still leaves in a grant of its own."""

    async def body(bench):
        olt = Olt(bench)
        await register(bench, olt, LLID)
        await flush(bench, olt, LLID)
        await bench.write("MAC_IPG_NUM", 32)
        await bench.write("MAC_IPG_DEN", 223)

        charges = (frame_tq(FIRST_BYTES), frame_tq(SECOND_BYTES))
        report = frame_tq(89)
        bench.say(f"frames of {FIRST_BYTES} and {SECOND_BYTES} bytes charged {charges[0]} and "
                  f"{charges[1]} TQ, the REPORT {report} TQ")

        # Start each round where the long frame fits by the charges and the short one does not
        for number, offset in enumerate(START_OFFSETS):
            await sweep(bench, olt, sum(charges) + offset, report + sum(charges) + TAIL + SPARE_TQ,
                        number)

    await run_onu(dut, body, watchdog_cycles=250000)


async def sweep(bench, olt, room, last, number):
    """Queue a long frame and a short one behind it in queue 0, then grow the grant one TQ at a
    time from room until the short one has gone."""
    first = frames.data_frame(FIRST_BYTES, bench.rng, LLID, 2 * number)
    second = frames.data_frame(SECOND_BYTES, bench.rng, LLID, 2 * number + 1)
    await bench.send(first, 0)
    await bench.send(second, 0)
    await bench.ingress.wait()
    await bench.clocks(400)
    bench.say(f"round {number}: frames queued, grants from {room} TQ after the guards")
    sent = []
    while room <= last and second not in sent:
        lines = await grant_room(bench, olt, LLID, room)
        for line, _, _, kind, body in lines:
            if kind != "data":
                continue
            if bench.check(body in (first, second),
                           f"grant of {room} TQ: data frame of {len(body)} bytes was never "
                           f"queued in this round"):
                sent.append(body)
                bench.say(f"grant of {room} TQ: {len(body)}-byte frame from clock "
                          f"{line.start_cycle} to {line.end_cycle}, {line.idle_before} idle "
                          f"words before it")
        room += 1
    bench.check(sent == [first, second],
                f"round {number}: frames sent {[len(body) for body in sent]} bytes by a grant "
                f"of {room - 1} TQ after the guards, expected {FIRST_BYTES} then {SECOND_BYTES}")
