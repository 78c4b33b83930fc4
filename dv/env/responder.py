# ONU responder for registration

import cocotb
from cocotbext.eth import XgmiiFrame

from env.waits import rising_edges
from model.gep_model import frames, rs

TQ_CLOCKS = 5
CLOCK_PS = 3200
DA_OFFSET = 2          # the DA's first byte follows the Start word by two words


class Onu:
    def __init__(self, mac):
        self.mac = mac
        self.llid = None
        self.state = "unregistered"
        self.laser_on = 0
        self.sync_time = 0
        self.registers = []


class OnuResponder:
    """Answers discovery GATEs, REGISTERs and GATEs with zero fiber delay.

    The OLT's local time is taken from the timestamp of every downstream
    MPCPDU, whose DA leaves at phase 0, so upstream frames are stamped with
    the TQ at which their DA reaches the receive pins and the measured RTT is
    zero."""

    def __init__(self, bench, macs):
        self.bench = bench
        self.onus = [Onu(mac) for mac in macs]
        self.base_cycle = None
        self.resets = 0
        self.base_tq = None
        self.downstream = []
        self.enabled = True
        bench.xgmii_tx.listeners.append(self.on_frame)

    def tq_at(self, cycle):
        return (self.base_tq + (cycle - self.base_cycle) // TQ_CLOCKS) & 0xFFFFFFFF

    def cycle_of(self, tq):
        delta = (tq - self.base_tq) & 0xFFFFFFFF
        if delta >= 1 << 31:
            delta -= 1 << 32
        return self.base_cycle + TQ_CLOCKS * delta

    def on_frame(self, line):
        if line.error or len(line.data) < 7 + 24:
            return
        result = rs.RsReceiver(rs.OLT).receive(line.data)
        body = line.body[:-4]
        kind = frames.classify(body)
        self.downstream.append((line.start_cycle, result.mode, result.llid, kind))
        if not kind.startswith(("gate", "discovery_gate", "register")):
            return
        self.base_cycle = line.start_cycle + DA_OFFSET
        self.base_tq = frames.timestamp(body)
        if not self.enabled:
            return
        if kind == "discovery_gate":
            grants, sync_time = frames.gate_grants(body)
            onu = next((o for o in self.onus if o.state == "unregistered"), None)
            if onu and grants:
                onu.state = "requested"
                start, _ = grants[0]
                self.schedule(start + 200, [(onu, "register_req")])
        elif kind == "register":
            port, flags, sync_time = frames.register_fields(body)
            onu = next((o for o in self.onus if o.mac == body[0:6]), None)
            if onu is None:
                return
            onu.registers.append((port, flags))
            if flags == 3 and onu.state == "requested":
                onu.llid = port
                onu.sync_time = sync_time
                onu.laser_on = body[26]
                onu.state = "acking"
            elif flags == 2 and onu.llid == port:
                onu.state = "unregistered"
                onu.llid = None
        elif kind == "gate":
            onu = next((o for o in self.onus if o.llid == result.llid and o.llid is not None),
                       None)
            grants, _ = frames.gate_grants(body)
            if onu is None or not grants:
                return
            start, _ = grants[0]
            arrival = start + onu.laser_on + onu.sync_time
            if onu.state == "acking":
                onu.state = "registered"
                self.schedule(arrival, [(onu, "register_ack"), (onu, "report")])
            elif onu.state == "registered":
                self.schedule(arrival, [(onu, "report")])

    def schedule(self, tq, items):
        cocotb.start_soon(self._send(tq, items, self.resets))

    async def _send(self, tq, items, resets):
        bench = self.bench
        wait = self.cycle_of(tq) - DA_OFFSET - 1 - bench.cycle
        if wait > 0:
            await rising_edges(bench.dut.clk, wait, CLOCK_PS)

        # Drop frames planned before a reset of the OLT, whose grants are gone
        if resets != self.resets:
            bench.say(f"responder dropped {', '.join(kind for _, kind in items)} planned "
                      f"before the reset")
            return
        stamp = tq
        for onu, kind in items:
            sa = frames.mac_text(onu.mac)
            if kind == "register_req":
                body = frames.register_req(sa, timestamp=stamp)
                llid = rs.BROADCAST_LLID
            elif kind == "register_ack":
                body = frames.register_ack(sa, onu.llid, onu.sync_time, timestamp=stamp)
                llid = onu.llid
            else:
                body = frames.report(sa, timestamp=stamp)
                llid = onu.llid
            line = rs.preamble(0, llid) + frames.wire_frame(body)
            bench.xgmii_rx.send_nowait(XgmiiFrame(bytearray(line)))
            stamp += (len(line) + 1 + 12 + 3) // 4 // TQ_CLOCKS
        bench.say(f"responder sent {', '.join(kind for _, kind in items)} for TQ {tq}")

    def reset(self):
        """Forget every registration, as after a core reset of the OLT."""
        for onu in self.onus:
            onu.llid = None
            onu.state = "unregistered"
        self.base_cycle = None
        self.resets += 1

    def registered(self):
        return [onu for onu in self.onus if onu.state == "registered"]


async def short_discovery(bench, max_rtt=200):
    """Shorten discovery windows, which otherwise cover a 20 km RTT.

    The window placed at the first discovery after reset keeps its full
    length, so the first registration completes only after it ends."""
    await bench.write("MAX_RTT_TQ", max_rtt)
    await bench.write("DISC_LEN_TQ", 512)


async def register_links(bench, count, limit=200000, disc_period=2000, responder=None):
    """Register count ONUs through discovery and return their LLIDs."""
    if responder is None:
        macs = [bytes([0x02, 0x0E, 0x00, 0x00, 0x00, index + 1]) for index in range(count)]
        responder = OnuResponder(bench, macs)
    await bench.write("DISC_PERIOD_TQ", disc_period)
    await bench.write("MISS_LIMIT", 0)
    await short_discovery(bench)

    # Restart discovery so that the first window follows at once
    control = bench.regs.address("CTRL", "dba")
    await bench.apb.write(control, 0x1)
    await bench.apb.write(control, 0x3)
    bench.say(f"registering {count} links, discovery every {disc_period} TQ")
    await bench.wait_for(lambda: len(responder.registered()) == count, limit,
                         f"{count} registrations")
    await bench.clocks(2000)
    llids = [onu.llid for onu in responder.onus]
    bench.say(f"registered LLIDs {llids}")
    return responder, llids


class QuickResponder(OnuResponder):
    """Answers each discovery GATE with several waiting ONUs at once.

    Discovery GATEs can arrive long before their windows, so an ONU asks once
    and tries again only when its REGISTER_REQ went out and no REGISTER came
    within RETRY_CLOCKS, because the OLT dropped it."""

    SPACING_TQ = 30
    RETRY_CLOCKS = 3000

    def __init__(self, bench, macs, per_window=8):
        super().__init__(bench, macs)
        self.per_window = per_window
        self.asked = {}

    def on_frame(self, line):
        if line.error or len(line.data) < 7 + 24:
            return
        body = line.body[:-4]
        if frames.classify(body) != "discovery_gate" or not self.enabled:
            super().on_frame(line)
            return

        # Retry the ONUs whose REGISTER_REQ was dropped
        for onu in self.onus:
            sent = self.asked.get(id(onu))
            if onu.state == "requested" and sent is not None \
                    and self.bench.cycle - sent > self.RETRY_CLOCKS:
                onu.state = "unregistered"
        self.base_cycle = line.start_cycle + DA_OFFSET
        self.base_tq = frames.timestamp(body)
        grants, _ = frames.gate_grants(body)
        if not grants:
            return
        start, length = grants[0]
        waiting = [onu for onu in self.onus if onu.state == "unregistered"]
        room = max(1, min(self.per_window, (length - 250) // self.SPACING_TQ))
        for slot, onu in enumerate(waiting[:room]):
            onu.state = "requested"
            self.asked[id(onu)] = None
            self.schedule(start + 200 + slot * self.SPACING_TQ, [(onu, "register_req")])

    async def _send(self, tq, items, resets):
        bench = self.bench
        wait = self.cycle_of(tq) - DA_OFFSET - 1 - bench.cycle
        if wait > 0:
            await rising_edges(bench.dut.clk, wait, CLOCK_PS)

        # Drop the answers of an ONU deregistered while they waited
        kept = [(onu, kind) for onu, kind in items
                if (kind == "register_req" and onu.state == "requested")
                or (kind != "register_req" and onu.llid is not None)]
        for onu, kind in kept:
            if kind == "register_req":
                self.asked[id(onu)] = bench.cycle
        if kept:
            await super()._send(tq, kept, resets)


async def register_quick(bench, count, limit=200000, disc_period=2000, per_window=8):
    """Register count ONUs, several per discovery window; returns the responder and LLIDs."""
    macs = [bytes([0x02, 0x0E, 0x00, 0x00, 0x00, index + 1]) for index in range(count)]
    responder = QuickResponder(bench, macs, per_window)
    return await register_links(bench, count, limit, disc_period, responder)
