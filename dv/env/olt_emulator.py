# OLT emulator for the ONU build

import struct

from cocotb.triggers import ClockCycles
from cocotbext.eth import XgmiiFrame

from model.gep_model import frames, rs

TQ_CLOCKS = 5
DA_OFFSET = 2
OLT_MAC = "02:0f:00:00:00:01"


class OltEmulator:
    """Sends MPCPDUs into the ONU with its own time base: TQ = clock // 5."""

    def __init__(self, bench):
        self.bench = bench
        self.upstream = []
        bench.xgmii_tx.listeners.append(self.on_frame)

    def now(self):
        return self.bench.cycle // TQ_CLOCKS

    def on_frame(self, line):
        if line.error or len(line.data) < 7 + 24:
            return
        result = rs.RsReceiver(rs.OLT).receive(line.data)
        body = line.body[:-4]
        self.upstream.append((line, result.mode, result.llid, frames.classify(body), body))

    def kinds(self):
        return [kind for _, _, _, kind, _ in self.upstream]

    async def send_mpcpdu(self, build, llid):
        """Send an MPCPDU whose DA reaches the pins at phase 0; build(timestamp) gives it."""
        bench = self.bench
        target = bench.cycle + 8
        target += (-target) % TQ_CLOCKS
        await ClockCycles(bench.dut.clk, target - DA_OFFSET - 1 - bench.cycle)
        body = build(target // TQ_CLOCKS)
        line = rs.preamble(1 if llid == rs.BROADCAST_LLID else 0, llid) + frames.wire_frame(body)
        bench.xgmii_rx.send_nowait(XgmiiFrame(bytearray(line)))
        await bench.xgmii_rx.wait()
        return target // TQ_CLOCKS

    async def discovery_gate(self, start_after=300, length=2000, sync_time=32):
        start = self.now() + start_after

        def build(timestamp):
            body = bytes([0x09]) + struct.pack(">IHHH", start, length, sync_time, 0x0020)
            return frames.mpcpdu(frames.OP_GATE, body, sa=OLT_MAC, timestamp=timestamp)

        await self.send_mpcpdu(build, rs.BROADCAST_LLID)
        return start, length

    async def register(self, onu_mac, port, sync_time=32, flags=3, laser_on=8, laser_off=8):
        def build(timestamp):
            body = struct.pack(">HBHBBB", port, flags, sync_time, 4, laser_on, laser_off)
            return frames.mpcpdu(frames.OP_REGISTER, body, da=onu_mac, sa=OLT_MAC,
                                 timestamp=timestamp)

        await self.send_mpcpdu(build, rs.BROADCAST_LLID)

    async def gate(self, llid, start_after=300, length=400):
        start = self.now() + start_after

        def build(timestamp):
            body = bytes([0x11]) + struct.pack(">IH", start, length)
            return frames.mpcpdu(frames.OP_GATE, body, sa=OLT_MAC, timestamp=timestamp)

        await self.send_mpcpdu(build, llid)
        return start, length

    async def wait_upstream(self, kind, limit):
        await self.bench.wait_for(lambda: kind in self.kinds(), limit, f"{kind} from the ONU")
        return next(item for item in self.upstream if item[3] == kind)
