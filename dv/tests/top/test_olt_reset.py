# OLT reset tests

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamFrame

from env.bench import BROADCAST_LLID, EGRESS_ERROR, run
from env.cover import cover
from env.downstream import Downstream
from env.responder import register_links
from model.gep_model import frames, rs

RESET_CLOCKS = 40
QUICK_ERROR_WAITS = 4


async def quiet_upstream(bench):
    await bench.write("CTRL", 0, unit="dba")


class ReadyWatch:
    """Records every ingress ready and every XGMII Start between two marks."""

    def __init__(self, bench):
        self.bench = bench
        self.ready_cycles = []
        self.active = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while self.active:
            await RisingEdge(dut.clk)
            if dut.s_axis_tready.value != 0:
                self.ready_cycles.append(self.bench.cycle)


async def core_reset(bench, clocks=RESET_CLOCKS):
    """Pulse rst_n alone and check the APB answers during and just after it."""
    dut = bench.dut
    mac_register = bench.regs.address("MAC_IPG_DEN")
    bench.say("core reset asserted")
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)

    # Access a unit while the core is in reset
    result = await bench.apb.access(mac_register)
    bench.check(result is not None and result.error and result.waits <= QUICK_ERROR_WAITS,
                f"unit access during core reset: {result}, PSLVERR at once expected")
    cover("olt_reset_access_in_reset", result is not None and result.error)
    result = await bench.apb.access(bench.regs.address("HOST_READY"))
    bench.check(result is not None and not result.error and result.data is not None
                and result.data & 1 == 0,
                f"HOST_READY during core reset: {result}")
    await ClockCycles(dut.clk, clocks)

    # Access a unit in the first cycle after the reset ends
    await FallingEdge(dut.pclk)
    dut.rst_n.value = 1
    reset_end = bench.cycle
    result = await bench.apb.access(mac_register, on_falling_edge=True)
    bench.check(result is not None and result.error and result.waits <= QUICK_ERROR_WAITS,
                f"unit access in the first cycle after the core reset: {result}, "
                "PSLVERR at once expected while the tables initialize")
    cover("olt_reset_access_first_cycle", result is not None and result.error)
    bench.say("core reset released")
    return reset_end


@cocotb.test()
async def test_core_reset_mid_traffic(dut):
    """Core reset alone with an ingress frame and an egress frame in flight."""

    async def body(bench):
        await quiet_upstream(bench)

        # Park an upstream frame in mid-egress
        bench.egress.pause = True
        parked = frames.data_frame(400, bench.rng, BROADCAST_LLID, 1)
        await bench.inject(rs.preamble(1, BROADCAST_LLID) + frames.wire_frame(parked))
        await bench.clocks(300)
        bench.egress.pause = False
        await bench.clocks(3)
        bench.egress.pause = True
        await bench.clocks(5)
        bench.say(f"{len(bench.egress_beats)} egress beats taken before the reset")

        # Start a long downstream frame and reset in its middle
        scoreboard = Downstream(bench)
        first = scoreboard.next_frame(BROADCAST_LLID, 1514)
        bench.need_ingress().send_nowait(AxiStreamFrame(first, tuser=BROADCAST_LLID))
        await bench.wait_for(lambda: len(bench.ingress_handshakes) >= 100, 2000, "ingress beats")
        accepted_before = len(bench.ingress_handshakes)
        mark_line = len(bench.xgmii_tx.frames)
        watch = ReadyWatch(bench)
        reset_start = bench.cycle
        reset_end = await core_reset(bench)
        await bench.wait_ready()
        watch.active = False

        # Check the ports stay closed while the counter table initializes
        init_end = reset_end + bench.llids * 32
        early = [cycle for cycle in watch.ready_cycles if reset_start + 2 < cycle < init_end]
        bench.check(not early, f"s_axis_tready high at cycle {early[:1]} during reset or "
                               "initialization")
        during = [line for line in bench.xgmii_tx.frames[mark_line:]
                  if reset_start + 4 < line.start_cycle < init_end]
        bench.check(not during, "a frame started on the XGMII during reset or initialization")

        # Send a clean frame after the remainder of the cut one
        await bench.clocks(100)
        mark_line = len(bench.xgmii_tx.frames)
        discard_before = await bench.counter("CNT_DSQ_RESET_DISCARD")
        second = await scoreboard.send(BROADCAST_LLID, 300)
        await bench.clocks(2000)
        after_lines = bench.xgmii_tx.frames[mark_line:]
        lines_ok = [line for line in after_lines if not line.error]
        bench.check(len(after_lines) == 1, f"{len(after_lines)} frames sent after the reset, "
                                           "only the clean one expected")
        if lines_ok:
            expected = Downstream.expected_line(second, BROADCAST_LLID)
            bench.check(bytes(lines_ok[0].data) == expected,
                        "frame after the reset differs from the model")
        discarded = await bench.counter("CNT_DSQ_RESET_DISCARD")
        total_discards = discarded
        bench.say(f"ingress beats before the reset {accepted_before}, "
                  f"reset discards counted {total_discards} (was {discard_before})")
        bench.check(total_discards == 1, f"CNT_DSQ_RESET_DISCARD reads {total_discards} after "
                                         "the reset, one drop expected")
        cover("olt_reset_ingress_remainder", total_discards == 1)

        # Check the null beat, then a good frame
        bench.egress.pause = False
        await bench.clocks(50)
        after = [beat for beat in bench.egress_beats if beat.cycle > reset_start]
        bench.check(len(after) >= 1, "no egress transfer after the core reset")
        if after:
            beat = after[0]
            bench.check(beat.keep == 0 and beat.last and beat.user & EGRESS_ERROR
                        and beat.user & 0x7FFF == BROADCAST_LLID,
                        f"first egress transfer after reset: keep {beat.keep:x}, last "
                        f"{beat.last}, user {beat.user:#x}; null beat expected")
            cover("olt_reset_null_beat", beat.keep == 0 and beat.last)
        good = frames.data_frame(200, bench.rng, BROADCAST_LLID, 2)
        await bench.expect_upstream(rs.preamble(1, BROADCAST_LLID) + frames.wire_frame(good),
                                    good, BROADCAST_LLID, what="upstream frame after reset")

    await run(dut, body, watchdog_cycles=200000)


@cocotb.test()
async def test_apb_reset_mid_access(dut):
    """APB reset alone in mid-access while downstream traffic flows."""

    async def body(bench):
        await quiet_upstream(bench)
        scoreboard = Downstream(bench)
        bench.xgmii_tx.clear()
        for _ in range(20):
            bench.need_ingress().send_nowait(AxiStreamFrame(scoreboard.next_frame(BROADCAST_LLID, 1000),
                                                     tuser=BROADCAST_LLID))
        await bench.clocks(200)

        # Abort a unit access with presetn
        address = bench.regs.address("RS_BURST_GAP")

        async def pulse():
            await ClockCycles(dut.pclk, 3)
            dut.presetn.value = 0
            bench.say("APB reset asserted in mid-access")

        cocotb.start_soon(pulse())
        result = await bench.apb.access(address)
        bench.check(result is None, f"access completed ({result}) although presetn fell")
        cover("olt_apb_reset_aborted_access", result is None)
        await ClockCycles(dut.pclk, 5)

        # Access in the first cycle after the APB reset ends
        await FallingEdge(dut.pclk)
        dut.presetn.value = 1
        bench.say("APB reset released")
        result = await bench.apb.access(address, write=True, data=200, on_falling_edge=True)
        bench.check(result is not None and result.error is False,
                    f"write in the first cycle after the APB reset: {result}")
        cover("olt_apb_reset_first_access", result is not None and result.error is False)
        result = await bench.apb.access(address)
        bench.check(result is not None and result.error is False and result.data is not None
                    and result.data & 0xFFFF == 200,
                    f"read back after the APB reset: {result}, 200 expected")
        result = await bench.apb.access(bench.regs.address("HOST_ID"))
        bench.check(result is not None and result.data == 0x47450100, f"HOST_ID read {result}")

        # Check that traffic went on
        await bench.wait_for(lambda: bench.need_ingress().idle() and bench.xgmii_tx.frame is None
                             and bench.xgmii_tx.idle_words > 600, 100000, "traffic to drain")
        complete, _, missing = scoreboard.check()
        bench.check(not missing, f"{len(missing)} frames lost across the APB reset")

    await run(dut, body, watchdog_cycles=200000)


@cocotb.test()
async def test_xon_after_core_reset(dut):
    """A link paused by XOFF gets XON when it registers again after a core reset."""

    async def body(bench):
        responder, llids = await register_links(bench, 1)
        llid = llids[0]
        rate = 2048
        await bench.table(4, 0, llid, write=True,
                          data=2000 | (rate << 16) | (-(-(1 << 18) // rate) << 32) | (4000 << 48))
        await bench.table(3, 1, llid, write=True, data=1024 | (8 << 16) | (2 << 32))
        for sequence in range(20):
            await bench.send(frames.data_frame(1000, bench.rng, llid, sequence), llid)
        await bench.wait_for(lambda: any(l == llid and s for _, l, s in bench.xoff_events),
                             20000, f"XOFF for LLID {llid}")
        bench.say(f"XOFF seen for LLID {llid}, resetting the core")
        await core_reset(bench)
        responder.reset()
        await bench.wait_ready()
        mark = len(bench.xoff_events)
        _, again = await register_links(bench, 1, responder=responder)
        events = bench.xoff_events[mark:]
        bench.say(f"registered again as LLID {again[0]}, events since the reset {events}")
        bench.check(any(l == again[0] and s == 0 for _, l, s in events),
                    f"no XON for LLID {again[0]} when its queue opened after the reset")
        cover("olt_reset_xon_at_open", any(l == again[0] and s == 0 for _, l, s in events))

    await run(dut, body, watchdog_cycles=500000)
