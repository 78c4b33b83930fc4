# Downstream scheduling across a load of the local time

import cocotb

from env.bench import BROADCAST_LLID, run
from env.downstream import Downstream

TQ_CLOCKS = 5
TIME_MOD = 1 << 32
LATENCY_TARGET = 24
CAL_SHIFT = 6
CAL_SLOTS_MAX = 30
DSS_UNIT = 4
SHAPING_TABLE = 0
BACKWARD_LOAD = 14502
FORWARD_LOAD = 148214


async def quiet_line(bench):
    """Stop the allocator and wait until the line is idle."""
    await bench.write("CTRL", 0, unit="dba")
    await bench.clocks(2000)
    await bench.wait_for(lambda: bench.xgmii_tx.frame is None
                         and bench.xgmii_tx.idle_words > 600, 20000, "an idle line")


async def load_time(bench, step):
    """Load the local time step TQ away from its present value, phase 0."""
    before = await bench.read("TIME_NOW", unit="mpcp")
    target = (before + step) % TIME_MOD
    await bench.write("TIME_SET", target, unit="mpcp")
    await bench.write("TIME_LOAD", 0, unit="mpcp")
    after = await bench.read("TIME_NOW", unit="mpcp")
    moved = (after - before) % TIME_MOD
    if moved >= TIME_MOD // 2:
        moved -= TIME_MOD
    bench.say(f"local time loaded from {before} to {target} TQ, TIME_NOW now {after}")
    bench.check(abs(moved - step) < 100, f"TIME_NOW moved by {moved} TQ across the load, "
                                         f"{step} TQ expected")


@cocotb.test()
async def test_bypass_after_forward_load(dut):
    """A frame to an empty queue right after a forward load of the time leaves within 24 clocks."""

    async def body(bench):
        await quiet_line(bench)
        await bench.write("DSS_CAL_SHIFT", CAL_SHIFT)
        await load_time(bench, FORWARD_LOAD)

        # Send one broadcast frame at once
        scoreboard = Downstream(bench)
        bench.xgmii_tx.clear()
        mark_in = len(bench.ingress_handshakes)
        await scoreboard.send(BROADCAST_LLID, 60)
        await bench.wait_for(lambda: bench.xgmii_tx.frames, 4000, "the frame after the load")
        first_beat = bench.ingress_handshakes[mark_in][0]
        latency = bench.xgmii_tx.frames[0].start_cycle - first_beat
        bench.say(f"first beat at clock {first_beat}, Start {latency} clocks later")
        bench.check(latency <= LATENCY_TARGET,
                    f"the first frame after a forward load of {FORWARD_LOAD} TQ left {latency} clocks "
                    f"after its first beat, at most {LATENCY_TARGET} expected on an empty queue")
        complete, _, missing = scoreboard.check()
        bench.check(not missing, f"frames missing: {missing}")

    await run(dut, body, watchdog_cycles=40000)


@cocotb.test()
async def test_calendar_after_backward_load(dut):
    """A shaped LLID on the calendar is released after its own wait across a backward load."""

    async def body(bench):
        await quiet_line(bench)
        await bench.write("DSS_CAL_SHIFT", CAL_SHIFT)

        # Move the time clear of the wrap, so that the backward load stays above zero
        await load_time(bench, 2 * BACKWARD_LOAD)
        await bench.clocks(2000)

        # Shape the broadcast queue at 1,024/1,024 byte per TQ with an empty bucket
        rate = 1024
        inverse = -(-(1 << 18) // rate)
        await bench.table(DSS_UNIT, SHAPING_TABLE, BROADCAST_LLID, write=True,
                          data=2000 | (rate << 16) | (inverse << 32))

        # Queue two frames, so that the second waits on the calendar for the debt of the first
        length = 272
        debt = length * 1024
        wait = (debt // 1024 + 1) * inverse // 256
        slot = 1 << CAL_SHIFT
        slots = min(CAL_SLOTS_MAX, max(1, -(-wait // slot)))

        # A stay lasts at most its slots plus the current one. The load can cut one stay,
        # the first visit after it refills nothing because its elapsed time is negative,
        # and a third stay of two slots covers what the rounding of the second leaves.
        bound = (2 * (slots + 1) + 2) * slot + 20
        scoreboard = Downstream(bench)
        bench.xgmii_tx.clear()
        await scoreboard.send(BROADCAST_LLID, length)
        await scoreboard.send(BROADCAST_LLID, length)
        await bench.wait_for(lambda: bench.xgmii_tx.frames, 4000, "the first shaped frame")
        first = bench.xgmii_tx.frames[0]
        bench.say(f"first frame ended at clock {first.end_cycle}, the second waits {wait} TQ "
                  f"({slots} slots of {slot} TQ)")

        # Load the time back while the second frame waits
        await load_time(bench, -BACKWARD_LOAD)
        bench.check(len(bench.xgmii_tx.frames) == 1 and bench.xgmii_tx.frame is None,
                    "the second frame left before the load, the case was not reached")

        # Wait past the bound long enough to report what a hold of the load's size looks like
        limit = TQ_CLOCKS * (bound + BACKWARD_LOAD + 1000)
        while len(bench.xgmii_tx.frames) < 2 and bench.cycle - first.end_cycle < limit:
            await bench.clocks(100)
        if len(bench.xgmii_tx.frames) < 2:
            bench.check(False, f"the second frame had not left {limit // TQ_CLOCKS} TQ after "
                               f"the first ended, its wait is {wait} TQ and it must leave "
                               f"within {bound} TQ")
            return
        second = bench.xgmii_tx.frames[1]
        held = (second.start_cycle - first.end_cycle) / TQ_CLOCKS
        bench.say(f"second frame left {held:.0f} TQ after the first ended")
        bench.check(held <= bound, f"the second frame left {held:.0f} TQ after the first, its "
                                   f"wait is {wait} TQ and it must leave within {bound} TQ")
        complete, _, missing = scoreboard.check()
        bench.check(not missing, f"frames missing: {missing}")

    await run(dut, body, watchdog_cycles=120000)
