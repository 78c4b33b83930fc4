# GATE deadlines under a full downstream at the top level

import re

import cocotb
from cocotbext.axi import AxiStreamFrame

from env.bench import BROADCAST_LLID, run
from env.regmap import ROOT
from env.responder import register_links
from model.gep_model import frames

FEC_NUM = 32
FEC_DEN = 223
LINKS = 3
FRAME_BYTES = 2000
TRAFFIC_CLOCKS = 60000
TIME_MOD = 1 << 32


def tq_diff(later, earlier):
    """later - earlier in TQ, modulo 2^32, as a signed number."""
    value = (later - earlier) % TIME_MOD
    return value - TIME_MOD if value >= TIME_MOD // 2 else value


def timeline_resets(names):
    """Reset values of timeline registers, from the register table of the timeline page."""
    lines = (ROOT / "doc" / "interface" / "usched.rst").read_text().splitlines()
    values = {}
    for index, line in enumerate(lines[1:-2], 1):
        name = re.match(r"\s+- (\w+)\s*$", line)
        if name and name.group(1) in names and re.match(r"\s+\* - 0x", lines[index - 1]):
            values[name.group(1)] = int(lines[index + 2].split("-", 1)[1].replace(",", ""))
    return values


class GateLog:
    """Timestamp and first grant start of every GATE seen on the XGMII."""

    def __init__(self, bench):
        self.gates = []
        self.data_frames = 0
        self.active = False
        bench.xgmii_tx.listeners.append(self.on_frame)

    def on_frame(self, line):
        if not self.active or line.error or len(line.data) < 7 + 24:
            return
        body = line.body[:-4]
        kind = frames.classify(body)
        if kind == "data" and len(body) == FRAME_BYTES:
            self.data_frames += 1
        if kind not in ("gate", "discovery_gate"):
            return
        grants, _ = frames.gate_grants(body)
        if grants:
            llid = ((line.data[4] & 0x7F) << 8) | line.data[5]
            self.gates.append((line.start_cycle, llid, kind, frames.timestamp(body), grants[0][0]))


async def keep_full(bench, targets, running):
    """Keep the ingress busy with maximum data frames to the given LLIDs."""
    ingress = bench.need_ingress()
    sequence = 0
    while running():
        while ingress.count() < 2:
            sequence += 1
            llid = bench.rng.choice(targets)
            body = frames.data_frame(FRAME_BYTES, bench.rng, llid, sequence)
            ingress.send_nowait(AxiStreamFrame(body, tuser=llid))
        await bench.clocks(200)


@cocotb.test()
async def test_gates_meet_deadline_under_full_load(dut):
    """With the FEC stretch and 2,000-byte frames, every GATE leaves by its deadline."""

    async def body(bench):
        # Program the stretch while the line is idle
        await bench.write("CTRL", 0, unit="dba")
        await bench.clocks(2000)
        await bench.wait_for(lambda: bench.xgmii_tx.frame is None
                             and bench.xgmii_tx.idle_words > 600, 20000, "an idle line")
        await bench.write("MAC_IPG_NUM", FEC_NUM)
        await bench.write("MAC_IPG_DEN", FEC_DEN)

        # Check that the lead settings are at their reset values
        names = ("LEAD_TQ", "ONU_PROC_TQ", "GATE_TQ")
        resets = timeline_resets(names)
        bench.check(sorted(resets) == sorted(names),
                    f"reset values found on the timeline page: {resets}")
        for name, value in resets.items():
            seen = await bench.read(name, unit="usched")
            bench.check(seen == value, f"{name} reads {seen}, reset value {value} expected")
        allowance = resets.get("ONU_PROC_TQ", 0) + resets.get("GATE_TQ", 0)

        # Register the links and fill the downstream
        _, llids = await register_links(bench, LINKS)
        targets = llids + [BROADCAST_LLID]
        rows = llids + [BROADCAST_LLID]
        late_before = sum([await bench.counter("CNT_DSS_GATE_LATE", llid) for llid in rows])
        log = GateLog(bench)
        log.active = True
        running = True
        feeder = cocotb.start_soon(keep_full(bench, targets, lambda: running))
        bench.say(f"sending {FRAME_BYTES}-byte frames to LLIDs {targets} for "
                  f"{TRAFFIC_CLOCKS} clocks")
        await bench.clocks(TRAFFIC_CLOCKS)
        log.active = False
        running = False
        await feeder
        late_counted = sum([await bench.counter("CNT_DSS_GATE_LATE", llid)
                            for llid in rows]) - late_before

        # Check each GATE against start - ONU_PROC_TQ - GATE_TQ
        late = []
        margins = []
        for cycle, llid, kind, stamp, start in log.gates:
            margin = tq_diff(start - allowance, stamp)
            margins.append(margin)
            if margin < 0:
                late.append((cycle, llid, kind, stamp, start, -margin))
        bench.say(f"{len(log.gates)} GATEs seen, smallest margin to the deadline "
                  f"{min(margins) if margins else None} TQ, {len(late)} late, "
                  f"CNT_DSS_GATE_LATE moved by {late_counted}")
        bench.check(len(log.gates) >= 20, f"only {len(log.gates)} GATEs seen under load")

        # Check that the line was kept busy, at about 580 clocks a frame with the stretch
        least = TRAFFIC_CLOCKS * 8 // 10 // 580
        bench.say(f"{log.data_frames} data frames of {FRAME_BYTES} bytes sent")
        bench.check(log.data_frames >= least, f"only {log.data_frames} data frames sent, at "
                                              f"least {least} keep the line full")
        for cycle, llid, kind, stamp, start, over in late[:5]:
            bench.check(False, f"{kind} to LLID {llid:#x} left at clock {cycle} with timestamp "
                               f"{stamp} and start {start}, {over} TQ after its deadline "
                               f"{(start - allowance) % TIME_MOD}. It must leave by the deadline "
                               "or be discarded and counted")
        bench.check(not late, f"{len(late)} of {len(log.gates)} GATEs left after their deadline")

    await run(dut, body, watchdog_cycles=300000)
