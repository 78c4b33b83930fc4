# REGISTER_ACK from a registered link

import cocotb

from model import mpcp
from model.mpcp import Mpcpdu, TQ_CLOCKS
from olt_bench import IRQ_DEREGISTERED, IRQ_STATUS, LINK_REGISTERED, Config, OltBench

# Time that gep_mpcp may take from the DA to the write of last
LAST_SLACK_TQ = 20


def echo_in_next_grant(onu, port):
    """Make the ONU fill its next grant with one REGISTER_ACK echoing port, and no REPORT."""
    plain = onu.send_data

    def send(seen):
        onu.send_data = plain
        ack = Mpcpdu(opcode=mpcp.OP_REGISTER_ACK, sa=onu.mac, flags=1, port=port,
                     sync_time=onu.sync_time)
        onu.burst(seen, seen.light_on, [("register_ack", ack)], onu.llid)

    onu.send_data = send


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_register_ack_echoing_other_port(dut):
    """A REGISTER_ACK with flags 1 from a registered link, echoing the other link's port,
    refreshes last and deregisters neither link."""
    bench = OltBench(dut, Config())
    sender = bench.add_onu(km=2.0)
    other = bench.add_onu(km=3.0)
    await bench.bring_up()
    await bench.register_all(limit=400000)
    for onu in bench.onus:
        onu.discovery_enabled = False
    await bench.run_clocks(5000, "polling")
    await bench.apb_write(IRQ_STATUS, 0xFFFFFFFF)
    llids = {onu.index: onu.llid for onu in bench.onus}
    acks_before = sum(1 for f in sender.sent if f.kind == "register_ack")

    # Send the REGISTER_ACK in the sender's next window
    bench.log.info(f"onu {sender.index} (LLID {sender.llid:#x}) sends a REGISTER_ACK echoing "
                   f"port {other.llid:#x}")
    echo_in_next_grant(sender, other.llid)
    await bench.wait_for(
        lambda: sum(1 for f in sender.sent if f.kind == "register_ack") > acks_before,
        100000, "the REGISTER_ACK burst")
    ack = [f for f in sender.sent if f.kind == "register_ack"][-1]
    await bench.wait_for(lambda: bench.cycle > ack.arrival + 60, 20000, "its arrival")
    arrival_tq = bench.olt_clocks(ack.arrival + 2) // TQ_CLOCKS
    bench.log.info(f"REGISTER_ACK DA reached the OLT at clock {ack.arrival + 2}, "
                   f"local time {arrival_tq} TQ, timestamp {ack.pdu.timestamp}")

    # Check last and the state before the next REPORT can refresh last
    entry = await bench.link_entry(sender.llid)
    age = (entry["last"] - arrival_tq) % (1 << 32)
    bench.log.info(f"link {sender.llid:#x}: state {entry['state']}, last {entry['last']}")
    bench.check(entry["state"] == LINK_REGISTERED,
                f"link {sender.llid:#x} in state {entry['state']} after the REGISTER_ACK, "
                f"expected registered ({LINK_REGISTERED})")
    bench.check(age <= LAST_SLACK_TQ,
                f"last {entry['last']} not refreshed by the REGISTER_ACK that arrived at "
                f"{arrival_tq} TQ (expected within {LAST_SLACK_TQ} TQ after it)")

    # Check that both links stay registered and polled
    mark = bench.cycle
    await bench.run_clocks(30000, "polling after the REGISTER_ACK")
    bench.log.info("GATEs (clock, LLID): "
                   f"{[(g.cycle, g.llid) for g in bench.gates if not g.discovery]}")
    status = await bench.apb_read(IRQ_STATUS)
    bench.check(not status & (1 << IRQ_DEREGISTERED),
                f"IRQ_STATUS {status:#x} has IRQ_DEREGISTERED set")
    for onu in (sender, other):
        llid = llids[onu.index]
        entry = await bench.link_entry(llid)
        dereg = await bench.counter("MPCP_DEREG", llid)
        gates = sum(1 for g in bench.gates if g.llid == llid and g.cycle > mark)
        bench.log.info(f"link {llid:#x}: state {entry['state']}, CNT_MPCP_DEREG {dereg}, "
                       f"{gates} GATEs since, {len(onu.deregistrations)} deregistering "
                       f"REGISTERs")
        bench.check(entry["state"] == LINK_REGISTERED,
                    f"link {llid:#x} in state {entry['state']}, expected registered")
        bench.check(dereg == 0, f"CNT_MPCP_DEREG of {llid:#x} counted {dereg}")
        bench.check(not onu.deregistrations,
                    f"deregistering REGISTER for {llid:#x} at clock "
                    f"{onu.deregistrations[0][0] if onu.deregistrations else None}")
        bench.check(gates >= 1, f"only {gates} GATEs to {llid:#x} after the REGISTER_ACK")
    bench.finish()
