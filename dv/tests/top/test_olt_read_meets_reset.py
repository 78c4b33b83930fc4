# Register reads that meet a core reset

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotb.utils import get_sim_time

from env.bench import CLOCK_NS, CLOCK_PS, Bench, CheckFailure

# pclk rises this long after a clk edge, so the two clocks never share an edge
PCLK_OFFSET_PS = 1000
PCLK_RATIOS = (1.0, 1.5, 2.5, 3.8)
LEAD_EDGES = 3

# Registers with a value that no reset gives them
TARGETS = (
    ("DSS_SWEEP_INTERVAL", "dss", 0x00ABCDEF),
    ("TIME_SET", "mpcp", 0x5A5A1234),
    ("DISC_PERIOD_TQ", "dba", 0x00135795),
)


class RatioBench(Bench):
    """The top-level bench with a pclk that can be restarted at another period."""

    async def start(self):
        dut = self.dut
        self.drive_inputs()
        dut.pclk.value = 0
        await Timer(1, "ns")
        Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()
        self.pclk_clock = None
        cocotb.start_soon(self._sample())
        await self.set_pclk(int(CLOCK_PS * 3.125))
        self.say(f"{self.variant} build, {self.llids} LLIDs")

    async def set_pclk(self, period_ps):
        """Restart pclk with its first rising edge a fixed time after a clk edge.

        Returns the time of that clk edge, from which every access started
        LEAD_EDGES pclk edges later runs the same course."""
        dut = self.dut
        if self.pclk_clock is not None:
            self.pclk_clock.stop()
        dut.pclk.value = 0
        self.pclk_period = period_ps
        await RisingEdge(dut.clk)
        origin = int(get_sim_time("ps"))
        await Timer(PCLK_OFFSET_PS, "ps")
        self.pclk_clock = Clock(dut.pclk, period_ps, unit="ps", impl="gpi")
        self.pclk_clock.start()
        return origin

    async def timed_read(self, address):
        """Read LEAD_EDGES pclk edges from now; returns the result and the
        time of the pclk edge that took the answer."""
        for _ in range(LEAD_EDGES):
            await RisingEdge(self.dut.pclk)
        result = await self.apb.access(address)
        taken = int(get_sim_time("ps")) - self.pclk_period // 2
        return result, taken


async def pulse_core_reset(bench, at_ps, clocks):
    """Hold rst_n low from a clk falling edge at_ps for the given number of clocks."""
    dut = bench.dut
    await Timer(at_ps - get_sim_time("ps"), "ps")
    dut.rst_n.value = 0
    for _ in range(clocks):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_read_meets_core_reset(dut):
    """A unit register read hit by a core reset in its last two pclk cycles ends with
    PSLVERR or with the register's value, at pclk 1 to 3.8 times the clk period."""
    bench = RatioBench(dut, 0)
    await bench.start()

    async def body():
        await bench.reset()
        trial = 0
        reached = 0
        outcomes = {"error": 0, "value": 0}
        for ratio in PCLK_RATIOS:
            period = int(CLOCK_PS * ratio)
            for name, unit, value in TARGETS:
                address = bench.regs.address(name, unit)
                await bench.write("CTRL", 0, unit="dba")
                await bench.apb.write(address, value)

                # Time a read that no reset meets
                origin = await bench.set_pclk(period)
                reference, taken = await bench.timed_read(address)
                length = taken - origin
                bench.check(reference is not None and not reference.error
                            and reference.data == value,
                            f"{name} read back {reference} before any reset, {value:#010x} "
                            "expected")

                # Pick the clk falling edges inside the last two pclk cycles of that read
                window = [edge for edge in range(CLOCK_PS // 2, length, CLOCK_PS)
                          if length - 2 * period < edge < length]
                # Take every second edge at the slow ratios to keep the run short
                for edge in window[::2] if len(window) > 4 else window:
                    trial += 1
                    clocks = 1 + trial % 8
                    await bench.apb.write(address, value)
                    origin = await bench.set_pclk(period)
                    reset = cocotb.start_soon(pulse_core_reset(bench, origin + edge, clocks))
                    result, taken = await bench.timed_read(address)
                    await reset
                    waiting = taken - origin > edge
                    reached += waiting
                    bench.say(f"pclk {ratio} x clk, {name}: reset of {clocks} clocks "
                              f"{(length - edge) / CLOCK_PS:.1f} clocks before the answer of a "
                              f"{length / CLOCK_PS:.1f}-clock read, answer {result}")
                    if result is not None and result.error:
                        outcomes["error"] += 1
                    elif result is not None and result.data == value:
                        outcomes["value"] += 1
                    else:
                        bench.check(False, f"pclk {ratio} x clk, {name}: read with a reset of "
                                           f"{clocks} clocks {(length - edge) / CLOCK_PS:.1f} "
                                           f"clocks before its answer ended with {result}, "
                                           f"PSLVERR or {value:#010x} expected")
                    await bench.wait_ready()
        bench.say(f"{trial} reads met a core reset, {reached} while still waiting: "
                  f"{outcomes['error']} PSLVERR, {outcomes['value']} with the value")
        bench.check(reached > 0, "no core reset arrived while a read was waiting")

    try:
        await with_timeout(body(), 400000 * CLOCK_NS, "ns")
    except SimTimeoutError:
        bench.failures.append("watchdog: no completion within 400000 clocks")
    except CheckFailure as failure:
        bench.failures.append(str(failure))
    bench.finish()
