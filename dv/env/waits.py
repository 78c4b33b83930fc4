# Clock waits and cheap signal access

from cocotb.triggers import RisingEdge, Timer

RESOLVED_BITS = frozenset("01LH")


def resolvable(value):
    """LogicArray.is_resolvable without building one Logic object a bit."""
    return RESOLVED_BITS.issuperset(str(value))


def sample(handle):
    """Value of a signal as an integer, or None when a bit is X or Z.

    The bit string is read straight from the simulator handle, because
    building a LogicArray for every read costs more than the rest of a
    loop that samples its pins every clock."""
    bits = handle._handle.get_signal_val_binstr()
    try:
        return int(bits, 2)
    except ValueError:
        if RESOLVED_BITS.issuperset(bits):
            return int(bits.replace("L", "0").replace("H", "1"), 2)
        return None


async def rising_edges(clock, count, period_ps):
    """Return at the count-th rising edge of a free-running clock.

    A long wait sleeps on one timer that ends a quarter period before the
    last edge, so the coroutine wakes three times instead of once a clock.
    The clock must not stop or change its period during the wait. At the
    last edge the caller resumes after the coroutines that await every edge,
    so keep ClockCycles where the caller must act before them."""
    edge = RisingEdge(clock)
    if count < 4:
        for _ in range(count):
            await edge
        return
    await edge
    await Timer((count - 2) * period_ps + period_ps * 3 // 4, unit="ps")
    await edge


class Handles:
    """Signal handles of a design, each looked up once.

    Every attribute read on a cocotb handle goes through its own lookup, so
    a loop that runs every clock reads its pins through this instead."""

    def __init__(self, dut):
        self._dut = dut

    def __getattr__(self, name):
        handle = getattr(self._dut, name)
        setattr(self, name, handle)
        return handle
