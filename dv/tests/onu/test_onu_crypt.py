# ONU decryption tests

import cocotb

from env.bench import BROADCAST_LLID, EGRESS_ERROR
from env.cipher import (CNT_CRYPT_DISCARD, IRQ_CRYPT, crypt_counter, new_key, onu_key,
                        onu_line, reg_read, reg_write)
from env.cover import cover
from model import crypt as model
from model.gep_model import frames, rs
from onu_env import ONU_MAC, Olt, register, run_onu

LLID = 0x0015
OTHER_LLID = 0x0033
CTRL_DECRYPT = 1 << 0
CTRL_UNICAST = (1 << 1, 1 << 2)
CTRL_BROADCAST = (1 << 3, 1 << 4)


class OnuDecrypt:
    """Sends frames into the ONU and checks its egress, counters and interrupt
    against the reference model of decryption."""

    def __init__(self, bench, olt, llid):
        self.bench = bench
        self.olt = olt
        self.llid = llid
        self.registered = True
        self.model = model.OnuCrypt()
        self.keys = {}
        self.sequence = 0
        self.discards = 0
        self.fcs_errors = 0

    async def control(self, value):
        await reg_write(self.bench, "CRYPT_ONU_CTRL", value)
        self.model.write_register(model.REG_ONU_CTRL, value)

    async def key(self, key_class, index, key=None):
        key = key or new_key(self.bench.rng)
        await onu_key(self.bench, key_class, index, key)
        self.model.set_key(key_class, index, key)
        self.keys[(key_class, index)] = key
        return key

    async def send(self, mode, llid, code, key_class=None, index=None, key=None, size=None,
                   iv=None, pre45=None, what="frame"):
        """Inject one frame and check what the ONU does with it; returns the model's action."""
        bench = self.bench
        self.sequence += 1
        body = frames.data_frame(size or bench.rng.randint(60, 1514), bench.rng, llid,
                                 self.sequence)
        iv = (self.olt.now() - bench.rng.randint(20, 400)) % model.TIME_MOD if iv is None \
            else iv
        if key is None and key_class is not None:
            key = self.keys[(key_class, index)]
        line = onu_line(body, mode, llid, code, iv, key, pre45)
        value = line[4] << 8 | line[3]

        # Predict with the models of the RS filter and of decryption
        accepted = rs.RsReceiver(rs.ONU, onu_llid=self.llid,
                                 onu_registered=self.registered).accepts(mode, llid)
        decision = self.model.receive(line[8:], value, mode, llid, self.olt.now(),
                                      rejected=not accepted)
        good = accepted and decision.action != "discard" and frames.fcs_ok(decision.frame)
        if accepted and decision.action == "discard":
            self.discards += 1
        elif accepted and not good:
            self.fcs_errors += 1

        # Inject and read the egress
        mark = len(bench.egress_beats)
        irq_before = await self.irq_status()
        await bench.inject(line)
        await bench.clocks(len(line) // 4 + 200)
        seen = bench.egress_frames(mark)
        clean = [(data, user) for data, user, _ in seen if not user & EGRESS_ERROR]
        where = f"{what} {self.sequence} (mode {mode}, LLID {llid:#x}, bytes 4 and 5 " \
                f"{value:04x})"
        if good:
            bench.check(len(clean) == 1 and clean[0][0] == decision.frame[:-4]
                        and clean[0][1] & 0x7FFF == llid,
                        f"{where}: {len(clean)} good egress frames, the {decision.action}ed "
                        "frame expected")
        else:
            bench.check(not clean, f"{where}: {len(clean)} good egress frames, none expected "
                                   f"({decision.action if accepted else 'rejected'})")
        irq_after = await self.irq_status()
        raised = not irq_before and irq_after
        if decision.irq:
            bench.check(raised, f"{where}: CRYPT interrupt not raised for a new key index")
            await reg_write(bench, "IRQ_STATUS", 1 << IRQ_CRYPT, unit="host")
        else:
            bench.check(not raised, f"{where}: CRYPT interrupt raised without a new index")
        await self.check_last(where)
        if not accepted:
            return "rejected"
        return "fcs" if decision.action != "discard" and not good else decision.action

    async def irq_status(self):
        return (await reg_read(self.bench, "IRQ_STATUS", unit="host")) >> IRQ_CRYPT & 1

    async def check_last(self, where):
        _, expected = self.model.read_register(model.REG_ONU_LAST)
        seen = await reg_read(self.bench, "CRYPT_ONU_LAST")
        self.bench.check(seen & 0x303 == expected, f"{where}: CRYPT_ONU_LAST {seen:#x}, model "
                                                   f"{expected:#x}")

    async def counts(self):
        """Discard and FCS error counts of the own LLID's row and the global row."""
        bench = self.bench
        discards = fcs = 0
        for row in (LLID, BROADCAST_LLID):
            discards += await crypt_counter(bench, CNT_CRYPT_DISCARD, row)
            fcs += await bench.counter("CNT_MAC_RX_FCS_ERR", row)
        return discards, fcs

    async def check_counters(self, discards_before, fcs_before):
        discards, fcs = await self.counts()
        discards -= discards_before
        fcs -= fcs_before
        self.bench.say(f"CNT_CRYPT_DISCARD moved by {discards}, CNT_MAC_RX_FCS_ERR by {fcs}")
        self.bench.check(discards == self.discards, f"CNT_CRYPT_DISCARD moved by {discards}, "
                                                    f"the model discarded {self.discards}")
        self.bench.check(fcs == self.fcs_errors, f"CNT_MAC_RX_FCS_ERR moved by {fcs}, the model "
                                                 f"expects {self.fcs_errors} FCS errors")


async def setup(bench):
    olt = Olt(bench)
    await register(bench, olt, LLID)
    onu = OnuDecrypt(bench, olt, LLID)
    await reg_write(bench, "IRQ_STATUS", 0xFFFFFFFF, unit="host")
    await reg_write(bench, "IRQ_ENABLE", 1 << IRQ_CRYPT, unit="host")
    return olt, onu


@cocotb.test()
async def test_onu_decrypt_and_last_index(dut):
    """Frames under either key of either class are decrypted, and CRYPT_ONU_LAST follows."""

    async def body(bench):
        olt, onu = await setup(bench)
        before = await onu.counts()
        for key_class, index in (("unicast", 0), ("unicast", 1), ("broadcast", 0)):
            await onu.key(key_class, index)
        await onu.control(CTRL_DECRYPT | CTRL_UNICAST[0] | CTRL_UNICAST[1] | CTRL_BROADCAST[0])
        status = await reg_read(bench, "CRYPT_ONU_CTRL")
        bench.check(status == 0xF, f"CRYPT_ONU_CTRL reads {status:#x}, 0xf written")

        # Clear frames pass, then key 0, key 1 and back to key 0
        plan = [(0, LLID, model.CODE_CLEAR, None, None)] \
            + [(0, LLID, model.CODE_KEY0, "unicast", 0)] * 3 \
            + [(0, LLID, model.CODE_KEY1, "unicast", 1)] * 2 \
            + [(1, BROADCAST_LLID, model.CODE_KEY0, "broadcast", 0)] * 2 \
            + [(1, OTHER_LLID, model.CODE_KEY0, "broadcast", 0)] \
            + [(0, LLID, model.CODE_KEY0, "unicast", 0)] \
            + [(1, BROADCAST_LLID, model.CODE_CLEAR, None, None)]
        actions = []
        for mode, llid, code, key_class, index in plan:
            actions.append(await onu.send(mode, llid, code, key_class, index))
        bench.say(f"actions {actions}")

        # Carry 0xD5 in byte 4 and byte 5 of encrypted frames
        now = olt.now()
        iv = (now - ((now - 0x15D5) % (1 << 14))) % model.TIME_MOD
        if (now - iv) % model.TIME_MOD > (1 << 14) - model.IV_MARGIN - 1:
            iv = (iv + (1 << 14)) % model.TIME_MOD
        actions.append(await onu.send(0, LLID, model.CODE_KEY1, "unicast", 1, iv=iv, size=60,
                                      what="frame with 0xD5 in bytes 4 and 5"))
        actions.append(await onu.send(0, LLID, model.CODE_KEY1, "unicast", 1, size=61))
        bench.check(actions[-2:] == ["decrypt", "decrypt"], f"model actions {actions[-2:]}")
        bench.check(actions.count("decrypt") >= 11, f"only {actions.count('decrypt')} frames "
                                                     "decrypted")
        cover("crypt_onu_decrypt_both_classes", "decrypt" in actions)
        await onu.check_counters(*before)

    await run_onu(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_onu_discards(dut):
    """Disabled keys, the reserved code and a wrong key deliver nothing and are counted."""

    async def body(bench):
        olt, onu = await setup(bench)
        before = await onu.counts()
        await onu.key("unicast", 0)
        await onu.key("unicast", 1)
        await onu.key("broadcast", 0)
        await onu.key("broadcast", 1)
        await onu.control(CTRL_DECRYPT | CTRL_UNICAST[0] | CTRL_BROADCAST[1])

        # Discard by code, for each class
        results = [
            await onu.send(0, LLID, model.CODE_KEY1, "unicast", 1, what="disabled unicast key"),
            await onu.send(0, LLID, model.CODE_RESERVED, what="reserved code"),
            await onu.send(1, BROADCAST_LLID, model.CODE_KEY0, "broadcast", 0,
                           what="disabled broadcast key"),
            await onu.send(1, BROADCAST_LLID, model.CODE_RESERVED, what="broadcast reserved"),
        ]
        bench.check(results == ["discard"] * 4, f"model actions {results}")

        # Reject another LLID before the code is read
        result = await onu.send(0, OTHER_LLID, model.CODE_RESERVED, what="other LLID")
        bench.check(result == "rejected", f"model action {result}")

        # Decrypt with the wrong key, then with the right one
        wrong = new_key(bench.rng)
        wrong_results = [
            await onu.send(0, LLID, model.CODE_KEY0, key=wrong, what="wrong unicast key"),
            await onu.send(1, BROADCAST_LLID, model.CODE_KEY1, key=wrong,
                           what="wrong broadcast key"),
        ]
        bench.check(wrong_results == ["fcs", "fcs"], f"model actions {wrong_results}")
        after = await onu.send(0, LLID, model.CODE_KEY0, "unicast", 0, what="right key")
        bench.check(after == "decrypt", f"model action {after}")
        cover("crypt_onu_discards", results == ["discard"] * 4)
        await onu.check_counters(*before)

    await run_onu(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_onu_decrypt_off(dut):
    """With decryption off, any bytes 4 and 5 pass and no frame is decrypted (E4)."""

    async def body(bench):
        olt = Olt(bench)
        onu = OnuDecrypt(bench, olt, BROADCAST_LLID)
        onu.registered = False
        before = await onu.counts()

        # Send broadcast frames before registration, with no register written
        values = [0xD555, 0x0055, 0xD512, 0x95AB, 0x0000, 0xFFFF]
        for value in values:
            await onu.send(1, BROADCAST_LLID, model.pre45_code(value), pre45=value,
                           what="broadcast frame from reset")

        # Register with keys loaded and enabled but decryption off
        await register(bench, olt, LLID)
        onu.llid = LLID
        onu.registered = True
        for key_class, index in (("unicast", 0), ("unicast", 1), ("broadcast", 0),
                                 ("broadcast", 1)):
            await onu.key(key_class, index)
        await onu.control(0x1E)
        for value in values + [bench.rng.getrandbits(16) for _ in range(4)]:
            if value & 0xFF == rs.SFD:
                value ^= 0x01
            result = await onu.send(0, LLID, model.pre45_code(value), pre45=value,
                                    what="unicast frame with decryption off")
            bench.check(result == "pass", f"model action {result}")
        cover("crypt_onu_decrypt_off", True)
        onu.llid = LLID
        await onu.check_counters(*before)

    await run_onu(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_onu_dereg_clears_unicast(dut):
    """Deregistration clears both unicast key enables and keeps the broadcast ones."""

    async def body(bench):
        olt, onu = await setup(bench)
        before = await onu.counts()
        for key_class, index in (("unicast", 0), ("unicast", 1), ("broadcast", 0)):
            await onu.key(key_class, index)
        await onu.control(CTRL_DECRYPT | CTRL_UNICAST[0] | CTRL_UNICAST[1] | CTRL_BROADCAST[0])
        await onu.send(0, LLID, model.CODE_KEY0, "unicast", 0)

        # Deregister by the OLT's REGISTER
        await olt.deregister(frames.mac_text(ONU_MAC), LLID)
        await bench.clocks(200)
        onu.model.deregister()
        onu.registered = False
        value = await reg_read(bench, "CRYPT_ONU_CTRL")
        expected = CTRL_DECRYPT | CTRL_BROADCAST[0]
        bench.check(value == expected, f"CRYPT_ONU_CTRL {value:#x} after deregistration, "
                                       f"{expected:#x} expected")
        cover("crypt_onu_dereg_clears", value == expected)
        await onu.send(1, BROADCAST_LLID, model.CODE_KEY0, "broadcast", 0,
                       what="broadcast after deregistration")

        # Register again and find the unicast keys off
        await register(bench, olt, LLID)
        onu.registered = True
        result = await onu.send(0, LLID, model.CODE_KEY0, "unicast", 0,
                                what="unicast after registering again")
        bench.check(result == "discard", f"model action {result}")
        await onu.control(CTRL_DECRYPT | CTRL_UNICAST[1] | CTRL_BROADCAST[0])
        result = await onu.send(0, LLID, model.CODE_KEY1, "unicast", 1,
                                what="unicast key 1 enabled again")
        bench.check(result == "decrypt", f"model action {result}")
        await onu.check_counters(*before)

    await run_onu(dut, body, watchdog_cycles=200000)


async def line_rate_burst(bench, olt, onu, plan, key=None):
    """Inject the plan back to back at the receive pins, under key 0 or in clear.

    Returns the Start clock of every frame and the clocks of its first and last egress beat."""
    lines = []
    expected = []
    base = olt.now()
    for index, size in enumerate(plan):
        onu.sequence += 1
        body = frames.data_frame(size, bench.rng, LLID, onu.sequence)
        expected.append(frames.wire_frame(body)[:-4])
        if key is None:
            lines.append(onu_line(body, 0, LLID))
        else:
            iv = (base - 300 + index) % model.TIME_MOD
            line = onu_line(body, 0, LLID, model.CODE_KEY0, iv, key)
            onu.model.receive(line[8:], line[4] << 8 | line[3], 0, LLID, base)
            lines.append(line)

    # Inject without waiting between frames
    rx_mark = len(bench.rx_starts)
    egress_mark = len(bench.egress_beats)
    for line in lines:
        await bench.inject(line, wait=False)
    await bench.xgmii_rx.wait()
    await bench.clocks(400)

    # Match every Start at the pins with its egress frame
    starts = bench.rx_starts[rx_mark:]
    seen = bench.egress_frames(egress_mark)
    if not bench.check(len(starts) == len(plan) and len(seen) == len(plan),
                       f"{len(starts)} Starts at the receive pins and {len(seen)} egress frames "
                       f"for {len(plan)} frames injected"):
        return None
    bad = [index for index, ((data, user, _), want) in enumerate(zip(seen, expected))
           if data != want or user & EGRESS_ERROR or user & 0x7FFF != LLID]
    bench.check(not bad, f"{len(bad)} egress frames differ from the frames sent, first "
                         f"{bad[:4]}")
    return [(start, beats[0].cycle, beats[-1].cycle) for start, (_, _, beats) in zip(starts, seen)]


@cocotb.test()
async def test_onu_decrypt_line_rate(dut):
    """Frames at line rate reach the egress with the same spacing with decryption on and off."""

    async def body(bench):
        olt, onu = await setup(bench)
        key = await onu.key("unicast", 0)
        plan = [60] * 40 + [1514] * 8 + [61, 62, 63, 64, 75, 1514] * 3 + [60, 1514] * 6

        # Send clear frames with decryption off, then encrypted ones with it on
        bench.say(f"injecting {len(plan)} clear frames back to back with decryption off")
        clear = await line_rate_burst(bench, olt, onu, plan)
        await onu.control(CTRL_DECRYPT | CTRL_UNICAST[0])
        bench.say(f"injecting the same {len(plan)} frame sizes encrypted with decryption on")
        decrypted = await line_rate_burst(bench, olt, onu, plan, key)
        if clear is None or decrypted is None:
            return

        # Check the input spacing, then the egress spacing against it
        def gaps(timing, column):
            return [later[column] - earlier[column] for earlier, later in zip(timing, timing[1:])]

        bench.check(gaps(clear, 0) == gaps(decrypted, 0),
                    "the two bursts were injected with different spacing, so they cannot be "
                    "compared")
        for name, timing in (("decryption off", clear), ("decryption on", decrypted)):
            moved = [index + 1 for index, (line, egress) in
                     enumerate(zip(gaps(timing, 0), gaps(timing, 1))) if line != egress]
            bench.check(not moved, f"{name}: {len(moved)} frames reach the egress with other "
                                   f"spacing than at the pins, first frame {moved[:1]}")

        # Check every frame's delay from its Start to its first and last egress beat
        delays_off = [(first - start, last - start) for start, first, last in clear]
        delays_on = [(first - start, last - start) for start, first, last in decrypted]
        differ = [index for index, pair in enumerate(zip(delays_on, delays_off))
                  if pair[0] != pair[1]]
        if differ:
            first = differ[0]
            bench.check(False, f"{len(differ)} decrypted frames leave with other delays than "
                               f"clear ones, first frame {first} ({plan[first]} bytes): first "
                               f"and last beat {delays_on[first]} clocks after the Start, "
                               f"{delays_off[first]} with decryption off")
        bench.say(f"first-beat delays {sorted({d[0] for d in delays_on})} clocks with decryption "
                  f"on, {sorted({d[0] for d in delays_off})} off, "
                  f"{len(plan) - len(differ)} of {len(plan)} frames alike")
        cover("crypt_onu_line_rate", not differ)
        await onu.check_last("after the encrypted burst")

    await run_onu(dut, body, watchdog_cycles=200000)
