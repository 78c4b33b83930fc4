# Grants of a chosen room after the guards

from onu_env import LASER_OFF, LASER_ON, SYNC_TIME, TQ_CLOCKS, grant_checks, lines_in

GUARDS = LASER_ON + SYNC_TIME + LASER_OFF

# Reset value of ORPT_TAIL
TAIL = 2


async def grant_room(bench, olt, llid, room, what=None):
    """One grant whose length after the guards is room TQ; returns its upstream lines.

    Every frame of the grant is checked to start after laser-on and sync and to
    end before the laser-off time, and the laser edges are checked."""
    what = what or f"grant of {room} TQ after the guards"
    mark = len(olt.upstream)
    start, length = await olt.gate(llid, start_after=300, length=GUARDS + room)
    await bench.clocks(TQ_CLOCKS * (start + length - olt.now()) + 300)
    lines = lines_in(olt, start, length, mark)
    grant_checks(bench, olt, start, length, [item[0] for item in lines], what=what)
    kinds = [kind for _, _, _, kind, _ in lines]
    bench.say(f"{what}: sent {kinds}")
    return lines
