# OLT upstream data path tests

import cocotb
from cocotbext.eth import XgmiiFrame

from env.bench import BROADCAST_LLID, EGRESS_ERROR, run
from env.cover import cover
from model.gep_model import frames, rs

STATE_REGISTERED = 2


async def enable_links(bench, llids):
    for llid in llids:
        await bench.table(5, 0, llid, write=True, data=STATE_REGISTERED << 100)


def upstream_line(body, llid, corrupt=False, rng=None, mode=0):
    wire = bytearray(frames.wire_frame(body))
    if corrupt:
        wire[rng.randrange(14, len(wire) - 4)] ^= 1 << rng.randrange(8)
    return rs.preamble(mode, llid) + bytes(wire)


def compare_egress(bench, expected, seen):
    """Compare egress frames with the expected (body, llid) list, in order."""
    bench.check(len(seen) == len(expected), f"{len(seen)} egress frames, {len(expected)} expected")
    for index, ((body, llid), (data, user, _)) in enumerate(zip(expected, seen)):
        bench.check(data == frames.pad(body), f"egress frame {index}: data differs from the model")
        bench.check(user & 0x7FFF == llid, f"egress frame {index}: TUSER LLID "
                                           f"{user & 0x7FFF:#x}, expected {llid:#x}")
        bench.check(not user & EGRESS_ERROR, f"egress frame {index}: error bit set")


@cocotb.test()
async def test_upstream_delivery(dut):
    """Frames for enabled LLIDs reach the egress with their LLID, errored ones never do."""

    async def body(bench):
        links = [1, 2, 3]
        await enable_links(bench, links)
        targets = links + [BROADCAST_LLID]
        expected = []
        errored = {}
        fcs_before = {llid: await bench.counter("CNT_MAC_RX_FCS_ERR", llid) for llid in targets}
        mark = len(bench.egress_beats)
        count = 40
        bench.say(f"injecting {count} upstream frames, one in five with a bad FCS")
        for index in range(count):
            llid = bench.rng.choice(targets)
            frame = frames.data_frame(bench.rng.randint(60, 1514), bench.rng, llid, index)
            corrupt = bench.rng.random() < 0.2
            mode = 1 if llid == BROADCAST_LLID else 0
            line = upstream_line(frame, llid, corrupt, bench.rng, mode)
            bench.xgmii_rx.send_nowait(XgmiiFrame(bytearray(line)))
            if corrupt:
                errored[llid] = errored.get(llid, 0) + 1
            else:
                expected.append((frame, llid))
        await bench.xgmii_rx.wait()
        await bench.clocks(3000)
        compare_egress(bench, expected, bench.egress_frames(mark))
        for llid in targets:
            moved = await bench.counter("CNT_MAC_RX_FCS_ERR", llid) - fcs_before[llid]
            bench.check(moved == errored.get(llid, 0), f"CNT_MAC_RX_FCS_ERR of LLID {llid:#x} "
                                                       f"moved by {moved}, "
                                                       f"{errored.get(llid, 0)} sent")
        bench.check(sum(errored.values()) > 0, "no errored frame was sent (cover point)")
        cover("olt_us_good_frame", len(expected) > 0)
        cover("olt_us_fcs_error", sum(errored.values()) > 0)
        cover("olt_us_every_llid", all(any(l == t for _, l in expected) for t in targets))
        bench.say(f"{len(expected)} good frames delivered, {sum(errored.values())} errored")

    await run(dut, body, watchdog_cycles=200000)


@cocotb.test()
async def test_upstream_backpressure(dut):
    """Random tready gaps lose nothing, a stalled egress drops whole frames and counts them."""

    async def body(bench):
        llid = 1
        await enable_links(bench, [llid])

        # Send under random backpressure
        bench.egress.set_pause_generator(iter(lambda: bench.rng.random() < 0.5, None))
        mark = len(bench.egress_beats)
        expected = []
        for index in range(20):
            frame = frames.data_frame(bench.rng.randint(60, 1514), bench.rng, llid, index)
            bench.xgmii_rx.send_nowait(XgmiiFrame(bytearray(upstream_line(frame, llid))))
            expected.append((frame, llid))
        await bench.xgmii_rx.wait()
        await bench.clocks(8000)
        bench.egress.set_pause_generator(None)
        bench.egress.pause = False
        await bench.clocks(500)
        compare_egress(bench, expected, bench.egress_frames(mark))
        cover("olt_us_backpressure", len(bench.egress_frames(mark)) == len(expected))

        # Stall the egress until the buffer overflows
        drops_before = await bench.counter("CNT_USQ_DROP", llid)
        bench.egress.pause = True
        await bench.clocks(10)
        mark = len(bench.egress_beats)
        offered = []
        for index in range(60):
            frame = frames.data_frame(1514, bench.rng, llid, 100 + index)
            bench.xgmii_rx.send_nowait(XgmiiFrame(bytearray(upstream_line(frame, llid))))
            offered.append(frame)
        await bench.xgmii_rx.wait()
        await bench.clocks(500)
        bench.egress.pause = False
        await bench.clocks(30000)
        seen = bench.egress_frames(mark)
        drops = await bench.counter("CNT_USQ_DROP", llid) - drops_before
        bench.say(f"stalled egress: {len(seen)} delivered, {drops} dropped of {len(offered)}")
        bench.check(len(seen) + drops == len(offered),
                    f"{len(seen)} delivered and {drops} dropped of {len(offered)} offered")
        bench.check(drops > 0, "no frame was dropped with the egress stalled (cover point)")
        cover("olt_us_buffer_full_drop", drops > 0)
        delivered = [frames.frame_tag(data) for data, _, _ in seen]
        bench.check(delivered == sorted(delivered), "frames delivered out of order")
        for data, user, _ in seen:
            tag = frames.frame_tag(data)
            source = offered[tag[1] - 100] if tag and 100 <= tag[1] < 160 else None
            bench.check(source is not None and data == source,
                        f"delivered frame {tag} differs from the one sent")

    await run(dut, body, watchdog_cycles=200000)
