# Encrypted downstream through the fiber

import cocotb
from cocotb.triggers import RisingEdge, SimTimeoutError, with_timeout
from cocotbext.axi import AxiStreamFrame

from env.bench import BROADCAST_LLID
from env.cipher import CNT_CRYPT_DISCARD, IRQ_CRYPT, ONU_KEY_OFFSETS, new_key
from env.xgmii import XgmiiMonitor
from model import crypt as model
from env.regmap import counter_ids
from env.waits import rising_edges, sample
from model.gep_model import frames
from test_end_to_end import CLOCK_NS, CLOCK_PS, TQ_CLOCKS, Network, configure, start

CRYPT_BASE = 0xC000
CTRL_DECRYPT_UNICAST = 0x7


async def olt_key(port, queue, slot, key):
    """Write one key into the OLT key table; returns the TBL_STATUS error bit."""
    data = int.from_bytes(key, "big")
    for word in range(4):
        await port.write(f"TBL_DATA{word}", (data >> (32 * word)) & 0xFFFFFFFF)
    await port.write("TBL_INDEX", 2 * queue + slot)
    await port.write("TBL_CTRL", 12 | (0 << 8) | (1 << 16) | (1 << 31))
    for _ in range(100):
        status = await port.read("TBL_STATUS")
        if not status & 1:
            break
    return bool(status & 2)


async def onu_key(port, index, key):
    base = CRYPT_BASE + ONU_KEY_OFFSETS[("unicast", index)]
    for word in range(4):
        await port.apb.write(base + 4 * word, key[4 * word:4 * word + 4][::-1])


async def counter(port, counter_id, row):
    entry, status = await port.table_read(0, 0, row * 32 + counter_id)
    return entry & 0xFFFFFF


@cocotb.test()
async def test_e2e_key_switch(dut):
    """The OLT switches keys under traffic and the ONU decrypts every frame across both."""
    network = Network(dut)
    rtts = [2 * delay for delay in network.delays]
    line = XgmiiMonitor(dut.olt_xgmii_txd, dut.olt_xgmii_txc, name="olt tx")

    async def watch_line():
        edge = RisingEdge(dut.clk)
        rst_n = dut.rst_n
        while True:
            await edge
            if network.reset_seen and sample(rst_n) == 1:
                line.sample(network.cycle)

    async def body():
        # Watch the line from the reset on, so no frame is caught in its middle
        cocotb.start_soon(watch_line())
        await start(network)
        await configure(network, max(rtts) // TQ_CLOCKS + 1)
        olt, onu, other = network.olt, network.onus[0], network.onus[1]

        # Register both ONUs
        llids = [None, None]
        first = network.cycle
        while None in llids:
            for index, port in enumerate(network.onus):
                status = await port.read("STATUS", unit="mpcp")
                if status & 1 and (status >> 1) & 3 == 3:
                    llids[index] = (status >> 16) & 0x7FFF
            if network.cycle - first > 400000:
                raise AssertionError(f"registration incomplete, LLIDs {llids}")
            await rising_edges(dut.clk, 2000, CLOCK_PS)
        llid = llids[0]
        network.say(f"registered as LLIDs {llids}, encrypting LLID {llid:#x}")

        # Give the ONU both keys, then enable the OLT's queue under key 0
        keys = [new_key(network.rng) for _ in range(3)]
        await onu_key(onu, 0, keys[0])
        await onu_key(onu, 1, keys[1])
        await onu.write("IRQ_ENABLE", 1 << IRQ_CRYPT)
        await onu.write("CRYPT_ONU_CTRL", CTRL_DECRYPT_UNICAST, unit="crypt")
        network.check(not await olt_key(olt, llid, 0, keys[0]), "OLT refused key 0")
        await olt.write("CRYPT_CMD", llid | (model.OP_ENABLE << 16), unit="crypt")

        # Keep frames flowing to both ONUs
        sent = {llid: [], llids[1]: []}
        queued = {}
        stop = []

        async def traffic():
            number = 0
            while not stop:
                target = llid if number % 4 else llids[1]
                frame = frames.data_frame(network.rng.randint(60, 700), network.rng, target,
                                          number)
                queued.setdefault(target, []).append(network.cycle)
                await olt.ingress.send(AxiStreamFrame(frame, tuser=target))
                await olt.ingress.wait()
                sent[target].append(frame)
                number += 1
                await rising_edges(dut.clk, network.rng.randint(20, 300), CLOCK_PS)

        flow = cocotb.start_soon(traffic())
        await rising_edges(dut.clk, 2500, CLOCK_PS)

        # Switch to key 1, then let the ONU's software reload slot 0 and switch back
        switches = []
        for new_slot in (1, 0):
            next_key = keys[1] if new_slot == 1 else keys[2]
            network.check(not await olt_key(olt, llid, new_slot, next_key),
                          f"OLT refused the key of slot {new_slot}")
            await olt.write("CRYPT_CMD", llid | (model.OP_SWITCH << 16) | (new_slot << 20),
                            unit="crypt")
            switches.append(network.cycle)
            network.say(f"OLT switched LLID {llid:#x} to slot {new_slot}")
            waited = network.cycle
            while True:
                last = await onu.read("CRYPT_ONU_LAST", unit="crypt")
                if last & 2 and last & 1 == new_slot:
                    break
                if network.cycle - waited > 20000:
                    raise AssertionError(f"CRYPT_ONU_LAST {last:#x} never showed slot {new_slot}")
                await rising_edges(dut.clk, 200, CLOCK_PS)
            status = await onu.read("IRQ_STATUS")
            network.check(status >> IRQ_CRYPT & 1 and dut.onu0_irq.value == 1,
                          f"ONU IRQ_STATUS {status:#x} after the switch to slot {new_slot}")
            await onu.write("IRQ_STATUS", 1 << IRQ_CRYPT)
            network.say(f"ONU saw slot {new_slot} after {network.cycle - waited} clocks")
            if new_slot == 1:
                await onu_key(onu, 0, keys[2])
            await rising_edges(dut.clk, 2500, CLOCK_PS)

        stop.append(True)
        await flow
        last_sent = network.cycle

        def delivered():
            return all(len([d for d, u in port.data_frames() if u & 0x7FFF == llids[index]])
                       >= len(sent[llids[index]]) for index, port in enumerate(network.onus))

        try:
            await network.wait_for(delivered, 20000, "the last frames at both ONUs")
        except AssertionError as error:
            network.check(False, str(error))
        network.say(f"last frames delivered {network.cycle - last_sent} clocks after the last send")

        # Check every frame at both ONUs, in order
        for index, port in enumerate(network.onus):
            got = [(data, user) for data, user in port.data_frames()]
            expected = sent[llids[index]]
            mine = [data for data, user in got if user & 0x7FFF == llids[index]]
            errored = [user for data, user in got if user & 0x8000]
            differ = next((n for n, (a, b) in enumerate(zip(mine, expected)) if a != b),
                          min(len(mine), len(expected)))
            network.check(mine == expected, f"ONU {index}: {len(mine)} frames of its LLID, "
                                            f"{len(expected)} sent, first difference at {differ}")
            network.check(not errored, f"ONU {index}: {len(errored)} errored egress frames")
            network.say(f"ONU {index}: {len(mine)} frames delivered")
        for row in (llid, BROADCAST_LLID):
            discards = await counter(onu, CNT_CRYPT_DISCARD, min(row, 64))
            fcs = await counter(onu, counter_ids()["CNT_MAC_RX_FCS_ERR"], min(row, 64))
            network.check(discards == 0 and fcs == 0, f"ONU counters of row {row:#x}: "
                                                      f"{discards} discards, {fcs} FCS errors")

        # Check the keys the line carried for the encrypted LLID
        codes = []
        for item in line.frames:
            data = bytes(item.data)
            if len(data) < 7 or ((data[4] & 0x7F) << 8 | data[5]) != llid:
                continue
            code = data[3] >> 6
            if frames.classify(data[7:-4]) != "data" and code == model.CODE_CLEAR:
                continue
            if not codes or codes[-1] != code:
                codes.append(code)
        network.say(f"codes on the line for LLID {llid:#x} in order: {codes}")

        # Report how long each frame waited before it left the OLT
        for target, cycles in queued.items():
            starts = [item.start_cycle for item in line.frames
                      if len(item.data) > 7 + 16 and ((item.data[4] & 0x7F) << 8 | item.data[5])
                      == target and (item.data[3] >> 6 != model.CODE_CLEAR
                                     or frames.classify(bytes(item.data[7:-4])) == "data")]
            waits = [start - cycle for start, cycle in zip(starts, cycles)]
            network.say(f"LLID {target:#x}: {len(starts)} frames on the line, wait from the "
                        f"send to the Start {min(waits, default=0)} to {max(waits, default=0)} "
                        "clocks")
        network.check(codes in ([model.CODE_KEY0, model.CODE_KEY1, model.CODE_KEY0],
                                [model.CODE_CLEAR, model.CODE_KEY0, model.CODE_KEY1,
                                 model.CODE_KEY0]),
                      f"key codes on the line {codes}, key 0, key 1, key 0 expected")
        network.check(not line.problems, f"OLT transmit: {line.problems[:3]}")
        for index in range(2):
            status = await network.onus[index].read("STATUS", unit="mpcp")
            network.check(status & 1, f"ONU {index} lost its registration")

    try:
        await with_timeout(body(), 800000 * CLOCK_NS, "ns")
    except SimTimeoutError:
        network.failures.append("watchdog: no completion within 800,000 clocks")
    except AssertionError as error:
        network.failures.append(str(error))
    if network.failures:
        raise AssertionError(f"{len(network.failures)} checks failed, first: "
                             f"{network.failures[0]}")
    network.say("all checks passed")
