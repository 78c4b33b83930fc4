# OLT downstream encryption tests

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiStreamFrame

from env.bench import BROADCAST_LLID, build_dir, run
from env.cipher import (CNT_CRYPT_BLANKED, CRYPT_UNIT, IRQ_CRYPT, KEY_TABLE, STATE_TABLE,
                        TIME_MOD, TQ_CLOCKS, CryptScoreboard, OltKeys, TimeBase, crypt_counter,
                        expiry_window, new_key, reg_read, reg_write, table_access)
from env.cover import cover
from env.pcap import DissectorError
from env.responder import Onu, register_quick
from model import crypt as model
from model.gep_model import frames, ipg

LATENCY_TARGET = 24
SWITCH_LINKS = 16
SWEEP_CLOCKS = 64
QUICK_ERROR_WAITS = 4
LINK_STATE_QUARANTINE = 4
LINK_STATE_FREE = 0
RATIOS = ((0, 1), (32, 223))


async def quiet_upstream(bench):
    """Stop discovery and polling so that no MPCPDU shares the line."""
    await bench.write("CTRL", 0, unit="dba")


async def drain(bench, limit=200000, idle_clocks=600):
    await bench.wait_for(lambda: bench.xgmii_tx.frame is None and bench.need_ingress().idle()
                         and bench.xgmii_tx.idle_words > idle_clocks, limit, "downstream drain")


async def prepare(bench, links=0):
    """Register links, stop the upstream and set up the key mirror and the scoreboard."""
    llids = []
    responder = None
    time = TimeBase(bench)
    if links:
        responder, llids = await register_quick(bench, links)
    await quiet_upstream(bench)
    await bench.clocks(1000)
    if time.tq is None:
        await time.read()
    keys = OltKeys(bench, time)
    board = CryptScoreboard(bench, keys, time)
    status = await reg_read(bench, "CRYPT_STATUS")
    bench.check(status & 1 and (status >> 16) & 0x3FF == 0,
                f"CRYPT_STATUS {status:#x} before any command, init_done and no queue expected")
    return responder, llids, time, keys, board


async def enabled_count(bench, keys, what):
    status = await reg_read(bench, "CRYPT_STATUS")
    count = keys.model.enabled_count()
    bench.check(status & 1 and (status >> 16) & 0x3FF == count,
                f"{what}: CRYPT_STATUS {status:#x}, {count} enabled queues expected")


async def blanked(bench, llid):
    return await crypt_counter(bench, CNT_CRYPT_BLANKED, llid)


async def steady_traffic(bench, board, targets, sizes, stop):
    """Offer frames round robin until stop is set."""
    turn = 0
    while not stop:
        llid = targets[turn % len(targets)]
        await board.send(llid, bench.rng.randint(*sizes))
        await bench.ingress.wait()
        turn += 1


def frame_llid(line):
    return ((line.data[4] & 0x7F) << 8) | line.data[5]


def by_llid(records):
    result = {}
    for record in records:
        result.setdefault(record.llid, []).append(record)
    return result


def check_tshark(bench, board, name):
    try:
        checked, clear = board.tshark(build_dir() / name)
        bench.say(f"tshark checked the CRC-8 of {checked} frames ({clear} clear, "
                  f"{checked - clear} encrypted with 0x55 in byte 4)")
        return checked, clear
    except DissectorError as error:
        bench.check(False, f"EPON dissector: {error}")
        return 0, 0


@cocotb.test()
async def test_capture_decrypts(dut):
    """Frames of encrypted queues decrypt under the model, clear queues stay clear."""

    async def body(bench):
        _, llids, time, keys, board = await prepare(bench, 4)
        encrypted = llids[:3] + [BROADCAST_LLID]
        slots = {}
        for llid in encrypted:
            slots[llid] = bench.rng.randrange(2)
            await keys.install(llid, slots[llid])
            await keys.check_state(llid, f"LLID {llid:#x} enabled")
        await enabled_count(bench, keys, "after four enables")

        # Send short, odd-length and long frames to every queue
        targets = encrypted + llids[3:]
        sizes = [60, 61, 62, 63, 64, 75, 76, 1514] + [bench.rng.randint(60, 1514)
                                                      for _ in range(32)]
        bench.say(f"sending {len(sizes)} frames to {[hex(t) for t in targets]}, "
                  f"{[hex(t) for t in encrypted]} encrypted")
        for index, size in enumerate(sizes):
            await board.send(targets[index % len(targets)], size)
        await drain(bench)
        records = board.check()
        bench.check(board.outstanding() == 0, f"{board.outstanding()} frames never left")

        # Check the action of every queue
        for llid, items in by_llid(records).items():
            expected = "encrypt" if llid in encrypted else "clear"
            wrong = [r.sequence for r in items if r.action != expected]
            bench.check(not wrong, f"LLID {llid:#x}: frames {wrong} not {expected}")
            if llid in encrypted:
                bad = [r.sequence for r in items if r.index != slots[llid]]
                bench.check(not bad, f"LLID {llid:#x}: frames {bad} carry a key index other "
                                     f"than {slots[llid]}")
        done = sum(1 for r in records if r.action == "encrypt")
        bench.say(f"{done} encrypted and {len(records) - done} clear frames matched the model")
        cover("crypt_olt_decrypts", done > 0)

        # Time a few frames so that an IV time ends in 0x55, which the dissector can read
        for attempt in range(6):
            if any(r.iv is not None and r.iv & 0xFF == 0x55 for r in board.records):
                break
            while (time.at(bench.cycle) + attempt % 3) & 0xFF != 0x54:
                await bench.clocks(TQ_CLOCKS)
            await board.send(BROADCAST_LLID, 60)
            await drain(bench)
            board.check()
        checked, clear = check_tshark(bench, board, "crypt_capture.pcap")
        bench.check(clear > 0 and checked > clear, f"tshark checked {clear} clear and "
                                                   f"{checked - clear} encrypted frames")
        for llid in encrypted:
            bench.check(await blanked(bench, llid) == 0, f"CNT_CRYPT_BLANKED of {llid:#x}")

    await run(dut, body, watchdog_cycles=250000)


@cocotb.test()
async def test_key_switch_16_links(dut):
    """Key switch-over on 16 LLIDs and broadcast while frames flow."""

    async def body(bench):
        _, llids, time, keys, board = await prepare(bench, SWITCH_LINKS)
        bench.check(len(set(llids)) == SWITCH_LINKS, f"registered LLIDs {llids}")
        targets = llids + [BROADCAST_LLID]
        for llid in targets:
            await keys.install(llid, 0)
        await enabled_count(bench, keys, "after the enables")

        # Switch every queue twice under traffic
        stop = []
        traffic = cocotb.start_soon(steady_traffic(bench, board, targets, (60, 300), stop))
        answers = {}
        for round_number in range(2):
            for llid in targets:
                answer = await keys.switch(llid)
                answers.setdefault(llid, []).append(answer)
            bench.say(f"switch round {round_number + 1} answered on {len(targets)} queues")
        await bench.clocks(2000)
        stop.append(True)
        await traffic
        await drain(bench)
        records = board.check()
        bench.check(board.outstanding() == 0, f"{board.outstanding()} frames never left")

        # Check the order of keys on each queue and the frames after each answer
        slack = 1 if time.exact else 8
        for llid, items in by_llid(records).items():
            queue = keys.queue(llid)
            mine = [a for a in keys.activations if a.queue == queue]
            seen = [next((n for n, a in enumerate(mine) if a.key == r.key), None) for r in items]
            bench.check(all(r.action == "encrypt" for r in items),
                        f"LLID {llid:#x}: a frame left without encryption")
            bench.check(seen == sorted(seen, key=lambda n: -1 if n is None else n),
                        f"LLID {llid:#x}: keys in line order {seen}, an older key after a newer")
            for number, answer in enumerate(answers.get(llid, []), 1):
                after = time.at(answer) + slack
                stale = [r.sequence for r, n in zip(items, seen)
                         if r.iv is not None and (r.iv - after) % TIME_MOD < 1 << 31
                         and n is not None and n < number]
                bench.check(not stale, f"LLID {llid:#x}: frames {stale} announced after switch "
                                       f"{number} was answered still use the old key")
            cover("crypt_olt_switch_seen", len(set(seen)) == 3)
        switched = sum(1 for items in by_llid(records).values()
                       if len({r.key for r in items}) == 3)
        bench.say(f"{len(records)} frames checked, {switched} queues showed all three keys")
        bench.check(switched >= len(targets) // 2, f"only {switched} queues carried frames "
                                                    "under all three keys")

        # Refuse a switch back to a slot that was activated already
        await keys.command(llids[0], model.OP_SWITCH, 1 - keys.model.queues[
            keys.queue(llids[0])].active, expect_ok=False)
        for llid in (llids[0], llids[-1], BROADCAST_LLID):
            await keys.check_state(llid, f"LLID {llid:#x} after two switches")
        ivs = sum(len(values) for values in board.ivs.values())
        bench.say(f"{ivs} IV times, none repeated under one key")

    await run(dut, body, watchdog_cycles=350000)


@cocotb.test()
async def test_latency_encrypted(dut):
    """First AXI beat to XGMII Start on empty encrypted queues, at most 24 clocks."""

    async def body(bench):
        _, llids, _, keys, board = await prepare(bench, 4)
        for llid in llids + [BROADCAST_LLID]:
            await keys.install(llid, 1)
        await drain(bench)
        samples = {}
        plan = [(BROADCAST_LLID, size) for size in (60, 200, 1514) * 3]
        plan += [(llid, size) for size in (60, 200, 1514) for llid in llids]

        def measured(llid, mark_out, first_beat):
            for index in range(mark_out, len(bench.xgmii_tx.frames)):
                item = bench.xgmii_tx.frames[index]
                if frame_llid(item) == llid and item.start_cycle >= first_beat \
                        and (item.data[3] >> 6 != model.CODE_CLEAR
                             or frames.classify(item.body[:-4]) == "data"):
                    return index
            return None

        sent = 0
        for trial, (llid, size) in enumerate(plan):
            for attempt in range(3):
                mark_in = len(bench.ingress_handshakes)
                mark_out = len(bench.xgmii_tx.frames)
                await board.send(llid, size)
                sent += 1
                await bench.wait_for(lambda: len(bench.ingress_handshakes) > mark_in, 2000,
                                     f"latency trial {trial} at the ingress")
                first_beat = bench.ingress_handshakes[mark_in][0]
                await bench.wait_for(lambda: measured(llid, mark_out, first_beat) is not None,
                                     5000, f"latency trial {trial}")
                await bench.clocks(300)

                # Measure only a frame that found the line idle, not one behind a late MPCPDU
                index = measured(llid, mark_out, first_beat)
                line = bench.xgmii_tx.frames[index]
                before = bench.xgmii_tx.frames[index - 1] if index else None
                if before is not None and before.end_cycle >= first_beat - 2:
                    bench.say(f"latency trial {trial}: line busy until clock "
                              f"{before.end_cycle}, measured again")
                    continue
                kind = "broadcast" if llid == BROADCAST_LLID else "unicast"
                samples.setdefault(kind, []).append(line.start_cycle - first_beat)
                break
            else:
                bench.check(False, f"latency trial {trial}: the line was never idle")
        records = board.check()
        bench.check(len(records) == sent and all(r.action == "encrypt" for r in records),
                    f"{len(records)} of {sent} frames encrypted and matched")
        for kind, values in samples.items():
            worst = max(values)
            bench.record(f"downstream_latency_encrypted_{kind}_clocks_worst", worst)
            bench.say(f"{kind} latency with encryption: {values}, worst {worst}, target "
                      f"{LATENCY_TARGET}")
            bench.check(worst <= LATENCY_TARGET, f"{kind} latency {worst} clocks with "
                                                 f"encryption exceeds {LATENCY_TARGET}")
        cover("crypt_olt_latency", len(samples) == 2)

    await run(dut, body, watchdog_cycles=200000)


def rule_spacing(plan, ratio):
    """Clocks from each Start word to its end word, and the idle words before every later Start."""
    stretch = ipg.IpgStretch(*ratio)
    result = []
    gap = None
    for size in plan:
        length = max(size, frames.MIN_BODY) + 4
        result.append((ipg.frame_words(length) - 1, gap))
        gap = stretch.min_idle_words(length)
    return result


def check_spacing(bench, lines, plan, ratio, what):
    """Compare every frame's length and gap on the line with the gap rule."""
    expected = rule_spacing(plan, ratio)
    seen = [(line.end_cycle - line.start_cycle, line.idle_before if index else None)
            for index, line in enumerate(lines)]
    differ = [index for index, pair in enumerate(zip(seen, expected)) if pair[0] != pair[1]]
    if differ:
        first = differ[0]
        bench.check(False, f"{what}: {len(differ)} frames leave with a length or gap other than "
                           f"the gap rule gives, first frame {first} ({plan[first]} bytes): "
                           f"{seen[first][0]} clocks long after {seen[first][1]} idle words, "
                           f"{expected[first][0]} and {expected[first][1]} expected")
    gaps = [gap for _, gap in seen[1:]]
    minimum = sum(1 for gap in gaps if gap == ipg.MIN_IDLE_WORDS)
    bench.say(f"{what}: {len(seen) - len(differ)} of {len(seen)} frames spaced by the gap rule, "
              f"{minimum} gaps at {ipg.MIN_IDLE_WORDS} idle words, {sum(gaps)} idle words in all")
    return not differ


async def line_rate_run(bench, board, plan, ratio):
    """Offer the plan back to back to the broadcast queue; returns its line frames and records."""

    # Clear the accumulator, then program the ratio
    await bench.write("MAC_IPG_NUM", 0)
    await bench.write("MAC_IPG_DEN", ratio[1])
    await bench.write("MAC_IPG_NUM", ratio[0])

    mark = len(bench.xgmii_tx.frames)
    for size in plan:
        body = board.frame(BROADCAST_LLID, size)
        bench.need_ingress().send_nowait(AxiStreamFrame(body, tuser=BROADCAST_LLID))
    await drain(bench, limit=300000)
    lines = bench.xgmii_tx.frames[mark:]
    records = board.check()
    bench.check(board.outstanding() == 0, f"{board.outstanding()} frames never left")
    bench.check(len(lines) == len(plan) and len(records) == len(plan),
                f"{len(lines)} line frames and {len(records)} data frames for the {len(plan)} "
                "sent, so the spacing cannot be checked")
    busy = lines[-1].end_cycle - lines[0].start_cycle + 1 if lines else 0
    return lines, records, busy


@cocotb.test()
async def test_line_rate_encrypted(dut):
    """Back-to-back frames leave an encrypted queue with exactly the gaps of the stretch rule."""

    async def body(bench):
        _, _, _, keys, board = await prepare(bench)
        plan = [60] * 60 + [1514] * 10 + [61, 62, 63, 64, 75, 76, 77, 1514] * 5 + [60, 1514] * 10
        exact = []

        # Send the traffic in clear, without and with the stretch
        for ratio in RATIOS:
            bench.say(f"offering {len(plan)} frames back to back to the broadcast queue in clear, "
                      f"stretch {ratio[0]}/{ratio[1]}")
            lines, records, busy = await line_rate_run(bench, board, plan, ratio)
            wrong = [(r.sequence, r.action) for r in records if r.action != "clear"]
            bench.check(not wrong, f"{len(wrong)} frames not clear before the enable, "
                                   f"first {wrong[:4]}")
            exact.append(check_spacing(bench, lines, plan, ratio, f"clear, {ratio[0]}/{ratio[1]}"))
            bench.say(f"{len(records)} clear frames in {busy} clocks")

        # Send the same sizes encrypted
        await keys.install(BROADCAST_LLID, 0)
        encrypted = 0
        for ratio in RATIOS:
            bench.say(f"offering the same {len(plan)} frame sizes to the encrypted broadcast "
                      f"queue, stretch {ratio[0]}/{ratio[1]}")
            lines, records, busy = await line_rate_run(bench, board, plan, ratio)
            wrong = [(r.sequence, r.action) for r in records if r.action != "encrypt"]
            bench.check(not wrong, f"{len(wrong)} frames not encrypted, first {wrong[:4]}")
            exact.append(check_spacing(bench, lines, plan, ratio,
                                       f"encrypted, {ratio[0]}/{ratio[1]}"))
            encrypted += len(records) - len(wrong)
            bench.say(f"{len(records)} encrypted frames in {busy} clocks")
        cover("crypt_olt_line_rate", all(exact) and encrypted == len(RATIOS) * len(plan))

    await run(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_time_wrap_encrypted(dut):
    """IV times cross the 2^32 TQ wrap under one key without a repeat or an expiry."""

    async def body(bench):
        _, _, time, keys, board = await prepare(bench)

        # Load the time near the wrap before any queue is enabled
        start = TIME_MOD - 2500
        await bench.write("TIME_SET", start, unit="mpcp")
        await bench.write("TIME_LOAD", 0, unit="mpcp")
        now = await time.read()
        bench.check((now - start) % TIME_MOD < 100, f"TIME_NOW {now} after loading {start}")
        lifetime = 40000
        await reg_write(bench, "CRYPT_LIFETIME", lifetime)
        keys.model.write_lifetime(lifetime)
        await keys.install(BROADCAST_LLID, 0)
        bench.say(f"time loaded to {start}, broadcast key enabled, lifetime {lifetime} TQ")

        # Send frames across the wrap
        while True:
            await board.send(BROADCAST_LLID, bench.rng.randint(60, 600))
            await bench.clocks(bench.rng.randint(100, 400))
            if (time.at(bench.cycle) - start) % TIME_MOD > 5000:
                break
        await drain(bench)
        records = board.check()
        bench.check(board.outstanding() == 0, f"{board.outstanding()} frames never left")
        ivs = [r.iv for r in records if r.iv is not None]
        before = [iv for iv in ivs if iv >= start]
        after = [iv for iv in ivs if iv < 5000]
        bench.say(f"{len(ivs)} encrypted frames, {len(before)} before the wrap and {len(after)} "
                  "after it")
        bench.check(before and after and len(before) + len(after) == len(ivs),
                    "IV times do not run across the wrap")
        bench.check(all(r.action == "encrypt" for r in records), "a frame left clear or blanked")
        cover("crypt_olt_iv_wrap", before and after)
        expired = await reg_read(bench, "CRYPT_EXPIRED")
        bench.check(not expired >> 31, f"CRYPT_EXPIRED {expired:#x}: the key expired across "
                                       "the wrap")
        await keys.check_state(BROADCAST_LLID, "after the wrap")
        bench.check(await blanked(bench, BROADCAST_LLID) == 0, "frames blanked across the wrap")

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_refused_accesses(dut):
    """Every refused command and key write answers with an error and changes nothing."""

    async def body(bench):
        _, _, time, keys, board = await prepare(bench)
        queue = keys.queue(BROADCAST_LLID)
        other = 9
        bench.say(f"broadcast queue {queue}, spare queue {other}")

        # Refuse enables and switches of slots never loaded, after reset too
        await keys.command(BROADCAST_LLID, model.OP_ENABLE, 0, expect_ok=False)
        await keys.command(BROADCAST_LLID, model.OP_SWITCH, 1, expect_ok=False)
        await keys.command(BROADCAST_LLID, model.OP_DISABLE, 0)
        await keys.command(None, model.OP_ENABLE, 0, expect_ok=False, queue=queue + 1)
        await keys.command(other, model.OP_REFUSED, 0, expect_ok=False)
        await keys.check_state(BROADCAST_LLID, "after refused enables")

        # Refuse a key write above the LLID count and any write to the key-state table
        _, error = await table_access(bench, CRYPT_UNIT, KEY_TABLE, 2 * (queue + 1), write=True,
                                      data=1)
        bench.check(error, "key write above the LLID count accepted")
        _, error = await table_access(bench, CRYPT_UNIT, STATE_TABLE, queue, write=True,
                                      data=1 << 32)
        bench.check(error, "write to the key-state table accepted")
        entry, error = await table_access(bench, CRYPT_UNIT, KEY_TABLE, 2 * queue)
        bench.check(not error and entry == 0, f"key table read returned {entry:#x}, error "
                                              f"{error}, zero expected")

        # Check the lifetime limits while no key is active
        address = bench.regs.address("CRYPT_LIFETIME", "crypt")
        for value, good in ((0, False), ((1 << 31) + 1, False), (0xFFFFFFFF, False),
                            (1 << 31, True), (1000, True)):
            result = await bench.apb.access(address, write=True, data=value)
            bench.check(result is not None and result.error == (not good),
                        f"CRYPT_LIFETIME write of {value:#x}: {result}")
            if good:
                keys.model.write_lifetime(value)
        readback = await reg_read(bench, "CRYPT_LIFETIME")
        bench.check(readback == 1000, f"CRYPT_LIFETIME reads {readback}, 1000 expected")
        await reg_write(bench, "CRYPT_LIFETIME", 1 << 31)
        keys.model.write_lifetime(1 << 31)

        # Enable, then refuse a second enable and a write to the active slot
        first = await keys.install(BROADCAST_LLID, 0)
        await keys.write_key(BROADCAST_LLID, 1, new_key(bench.rng))
        await keys.command(BROADCAST_LLID, model.OP_ENABLE, 1, expect_ok=False)
        await keys.write_key(BROADCAST_LLID, 0, new_key(bench.rng), expect_ok=False)
        await keys.check_state(BROADCAST_LLID, "after a refused write to the active slot")
        for _ in range(4):
            await board.send(BROADCAST_LLID, bench.rng.randint(60, 400))
        await drain(bench)
        records = board.check()
        bench.check(all(r.key == first for r in records) and len(records) == 4,
                    "frames after the refused write do not all use the first key")
        cover("crypt_olt_active_write_refused", True)

        # Refuse a switch to the active slot, accept one to the loaded slot, refuse the way back
        await keys.command(BROADCAST_LLID, model.OP_SWITCH, 0, expect_ok=False)
        await keys.command(BROADCAST_LLID, model.OP_SWITCH, 1)
        await keys.command(BROADCAST_LLID, model.OP_SWITCH, 0, expect_ok=False)
        await keys.check_state(BROADCAST_LLID, "after switching to slot 1")
        await enabled_count(bench, keys, "one queue enabled")

        # Refuse a time load while a queue is enabled
        now = await time.read()
        await bench.write("TIME_SET", (now + 100000) % TIME_MOD, unit="mpcp")
        result = await bench.apb.access(bench.regs.address("TIME_LOAD", "mpcp"), write=True,
                                        data=0)
        bench.check(result is not None and result.error, f"time load with a queue enabled: "
                                                         f"{result}, PSLVERR expected")
        later = await bench.read("TIME_NOW", unit="mpcp")
        bench.check((later - now) % TIME_MOD < 1000, f"TIME_NOW went from {now} to {later} "
                                                     "after a refused load")
        cover("crypt_olt_time_load_refused", result is not None and result.error)

        # Accept the load once the last queue is disabled
        await keys.command(BROADCAST_LLID, model.OP_DISABLE, 0)
        await enabled_count(bench, keys, "after the disable")
        result = await bench.apb.access(bench.regs.address("TIME_LOAD", "mpcp"), write=True,
                                        data=0)
        bench.check(result is not None and not result.error, f"time load with no queue "
                                                             f"enabled: {result}")
        later = await time.read()
        bench.check((later - now - 100000) % TIME_MOD < 1000,
                    f"TIME_NOW {later} after loading {(now + 100000) % TIME_MOD}")
        await keys.check_state(BROADCAST_LLID, "after the disable")

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_expired_key(dut):
    """Frames of an expired key leave blanked with an Error, are counted and reported once."""

    async def body(bench):
        _, _, time, keys, board = await prepare(bench)
        lifetime = 3000
        await reg_write(bench, "CRYPT_LIFETIME", lifetime)
        keys.model.write_lifetime(lifetime)
        await bench.write("IRQ_STATUS", 0xFFFFFFFF)
        await bench.write("IRQ_ENABLE", 1 << IRQ_CRYPT)
        await keys.install(BROADCAST_LLID, 0)
        queue = keys.queue(BROADCAST_LLID)
        early, late = expiry_window(keys.model, queue)
        bench.say(f"key enabled, expiry due from TQ {early} to {late}")

        # Send frames until well past the expiry
        while (time.at(bench.cycle) - late) % TIME_MOD > 1 << 31 \
                or (time.at(bench.cycle) - late) % TIME_MOD < 1500:
            await board.send(BROADCAST_LLID, bench.rng.randint(60, 500))
            await bench.clocks(bench.rng.randint(300, 900))
        await drain(bench)
        records = board.check()
        bench.check(board.outstanding() == 0, f"{board.outstanding()} frames never left")
        margin = 100
        wrong = []
        for record in records:
            at = time.at(record.start_cycle)
            if (at - early) % TIME_MOD < 1 << 31 and (at - late) % TIME_MOD > margin \
                    and (at - late) % TIME_MOD < 1 << 31:
                expected = "blank"
            elif (early - at) % TIME_MOD > margin and (early - at) % TIME_MOD < 1 << 31:
                expected = "encrypt"
            else:
                continue
            if record.action != expected:
                wrong.append((record.sequence, record.action, expected))
        bench.check(not wrong, f"frames with the wrong action around the expiry: {wrong[:4]}")
        count = sum(1 for r in records if r.action == "blank")
        bench.say(f"{len(records)} frames, {count} blanked")
        bench.check(count > 0, "no frame was blanked")
        cover("crypt_olt_blanked", count > 0)
        counted = await blanked(bench, BROADCAST_LLID)
        bench.check(counted == count, f"CNT_CRYPT_BLANKED {counted}, {count} frames blanked")

        # Read one expiry event and the interrupt
        event = await reg_read(bench, "CRYPT_EXPIRED")
        bench.check(event == (1 << 31) | queue, f"CRYPT_EXPIRED {event:#x}, "
                                                f"{(1 << 31) | queue:#x} expected")
        event = await reg_read(bench, "CRYPT_EXPIRED")
        bench.check(event >> 31 == 0, f"second CRYPT_EXPIRED read {event:#x}, empty expected")
        status = await bench.read("IRQ_STATUS")
        bench.check(status >> IRQ_CRYPT & 1 and dut.irq.value == 1,
                    f"IRQ_STATUS {status:#x}, irq {dut.irq.value}: CRYPT expected")
        await bench.write("IRQ_STATUS", 1 << IRQ_CRYPT)
        await bench.clocks(4)
        status = await bench.read("IRQ_STATUS")
        bench.check(not status >> IRQ_CRYPT & 1, f"IRQ_STATUS {status:#x} after the clear")
        keys.model.queues[queue].expired = True
        await keys.check_state(BROADCAST_LLID, "after the expiry")

        # Switch to a fresh key and encrypt again
        await keys.switch(BROADCAST_LLID)
        await keys.check_state(BROADCAST_LLID, "after the switch")
        for _ in range(4):
            await board.send(BROADCAST_LLID, bench.rng.randint(60, 500))
        await drain(bench)
        tail = board.check()
        bench.check(len(tail) == 4 and all(r.action == "encrypt" and r.index == 1 for r in tail),
                    f"frames after the switch: {[(r.action, r.index) for r in tail]}")

    await run(dut, body, watchdog_cycles=150000)


@cocotb.test()
async def test_sweep_expires_idle(dut):
    """The sweep expires idle queues in time, and a full expiry FIFO counts its losses."""

    async def body(bench):
        _, _, time, keys, board = await prepare(bench)
        lifetime = 3000
        await reg_write(bench, "CRYPT_LIFETIME", lifetime)
        keys.model.write_lifetime(lifetime)
        queues = list(range(9)) + [BROADCAST_LLID]
        for llid in queues:
            await keys.install(llid, 0)
        await enabled_count(bench, keys, "ten queues enabled")
        now = time.at(bench.cycle)
        latest = max((expiry_window(keys.model, keys.queue(llid))[1] - now) % TIME_MOD
                     for llid in queues)
        bound = (bench.llids + 1) * SWEEP_CLOCKS // TQ_CLOCKS + 50
        bench.say(f"ten idle queues expire within {latest} TQ, sweep bound {bound} TQ")
        last_due = (now + latest) % TIME_MOD

        # Check that nothing expires early
        first = min(expiry_window(keys.model, keys.queue(llid))[0] for llid in queues)
        await bench.clocks(max(0, ((first - time.at(bench.cycle)) % TIME_MOD) - 100)
                           * TQ_CLOCKS)
        lost = await reg_read(bench, "CRYPT_EXP_LOST")
        event = await reg_read(bench, "CRYPT_EXPIRED")
        bench.check(event >> 31 == 0 and lost == 0, f"CRYPT_EXPIRED {event:#x}, CRYPT_EXP_LOST "
                                                    f"{lost} before any lifetime ended")

        # Let the sweep find all ten, then read the FIFO and the losses
        await bench.clocks(((last_due - time.at(bench.cycle)) % TIME_MOD + bound) * TQ_CLOCKS)
        popped = []
        for _ in range(10):
            event = await reg_read(bench, "CRYPT_EXPIRED")
            if not event >> 31:
                break
            popped.append(event & 0x3FF)
        lost = await reg_read(bench, "CRYPT_EXP_LOST")
        expected = {keys.queue(llid) for llid in queues}
        bench.say(f"expiry FIFO held queues {popped}, {lost} events lost")
        bench.check(len(popped) == model.EXPIRY_FIFO_DEPTH and len(set(popped)) == len(popped)
                    and set(popped) <= expected, f"expiry FIFO gave {popped}, eight distinct "
                                                 f"queues of {sorted(expected)} expected")
        bench.check(lost == len(expected) - model.EXPIRY_FIFO_DEPTH,
                    f"CRYPT_EXP_LOST {lost}, {len(expected) - model.EXPIRY_FIFO_DEPTH} expected")
        again = await reg_read(bench, "CRYPT_EXP_LOST")
        bench.check(again == 0, f"CRYPT_EXP_LOST reads {again} after the clearing read")
        cover("crypt_olt_sweep_expiry", len(popped) == model.EXPIRY_FIFO_DEPTH)
        for llid in queues:
            keys.model.queues[keys.queue(llid)].expired = True
        for llid in (0, 8, BROADCAST_LLID):
            await keys.check_state(llid, f"queue of {llid:#x} after the sweep")

        # Blank a frame of an expired idle queue without a second event
        await board.send(BROADCAST_LLID, 200)
        await drain(bench)
        records = board.check()
        bench.check([r.action for r in records] == ["blank"],
                    f"frame to the expired queue: {[r.action for r in records]}")
        event = await reg_read(bench, "CRYPT_EXPIRED")
        bench.check(event >> 31 == 0, f"CRYPT_EXPIRED {event:#x}: a second event for one expiry")

    await run(dut, body, watchdog_cycles=100000)


@cocotb.test()
async def test_disable_mid_traffic(dut):
    """Frames announced before a disable stay encrypted, later frames leave in clear."""

    async def body(bench):
        _, _, time, keys, board = await prepare(bench)
        await keys.install(BROADCAST_LLID, 1)
        stop = []
        traffic = cocotb.start_soon(steady_traffic(bench, board, [BROADCAST_LLID], (60, 1514),
                                                   stop))
        await bench.clocks(3000)
        _, answer = await keys.command(BROADCAST_LLID, model.OP_DISABLE)
        bench.say(f"disable answered at clock {answer}")
        await bench.clocks(3000)
        stop.append(True)
        await traffic
        await drain(bench)
        records = board.check()
        bench.check(board.outstanding() == 0, f"{board.outstanding()} frames never left")
        actions = [r.action for r in records]
        first_clear = actions.index("clear") if "clear" in actions else len(actions)
        bench.check("encrypt" not in actions[first_clear:],
                    "an encrypted frame followed a clear one after the disable")
        bench.check(first_clear > 0 and first_clear < len(actions),
                    f"actions {actions[:3]}...: no change from encrypted to clear")
        cutoff = time.at(answer)
        late = [r.sequence for r in records if r.iv is not None
                and (r.iv - cutoff - 1) % TIME_MOD < 1 << 31]
        bench.check(not late, f"frames {late} announced after the disable are encrypted")
        slow = [r.sequence for r in records
                if r.action == "encrypt" and r.start_cycle > answer + 2000]
        bench.check(not slow, f"encrypted frames {slow} started long after the disable")
        cover("crypt_olt_disable_mid_traffic", 0 < first_clear < len(actions))
        await enabled_count(bench, keys, "after the disable")
        await keys.check_state(BROADCAST_LLID, "after the disable")

    await run(dut, body, watchdog_cycles=100000)


async def link_state(bench, llid):
    entry, error = await table_access(bench, 5, 0, llid)
    return None if error else (entry >> 100) & 7


@cocotb.test()
async def test_retire_and_reuse(dut):
    """A retired LLID loses its keys, and its next owner starts in clear (E1)."""

    async def body(bench):
        responder, llids = await register_quick(bench, 1)
        old = llids[0]

        # Poll the link but stop discovery, so that only injected requests register
        await bench.write("CTRL", 1, unit="dba")
        await bench.write("QUARANTINE", 50, unit="mpcp")
        time = TimeBase(bench)
        await bench.clocks(2000)
        if time.tq is None:
            await time.read()
        keys = OltKeys(bench, time)
        board = CryptScoreboard(bench, keys, time)
        await keys.install(old, 0)
        await keys.write_key(old, 1, new_key(bench.rng))
        for _ in range(3):
            await board.send(old, bench.rng.randint(60, 300))
        await bench.clocks(3000)
        records = board.check()
        bench.check(len(records) == 3 and all(r.action == "encrypt" for r in records),
                    f"first owner's frames: {[r.action for r in records]}")

        # Retire the LLID, and keep its ONU from asking again
        responder.onus.clear()
        await bench.write("DEREG", old, unit="mpcp")
        first = bench.cycle
        while await link_state(bench, old) not in (LINK_STATE_QUARANTINE, LINK_STATE_FREE):
            if bench.cycle - first > 40000:
                bench.check(False, f"LLID {old} not retired within 40,000 clocks")
                return
            await bench.clocks(500)
        bench.say(f"LLID {old} retired after {bench.cycle - first} clocks")
        keys.model.retire(old)
        seen = await keys.check_state(old, "after the retirement")
        cover("crypt_olt_retired_zeroed", seen is not None and not seen["enabled"])
        await enabled_count(bench, keys, "after the retirement")

        # Take LLIDs off the free ring until the retired one comes round again
        owner = None
        added = []
        handled = set()
        for number in range(2 * bench.llids):
            onu = Onu(bytes([0x02, 0x0E, 0x00, 0x01, number >> 8, number & 0xFF]))
            onu.state = "requested"
            responder.onus.append(onu)
            added.append(onu)
            responder.schedule(responder.tq_at(bench.cycle) + 40, [(onu, "register_req")])
            limit = bench.cycle + 4000
            while bench.cycle < limit and not any(o.llid is not None and id(o) not in handled
                                                  for o in added):
                await bench.clocks(100)
            if not any(o.llid is not None and id(o) not in handled for o in added):
                kinds = [kind for _, _, _, kind in responder.downstream[-6:]]
                bench.say(f"no REGISTER within 4,000 clocks, last downstream kinds {kinds}")
            for other in added:
                if other.llid is None or id(other) in handled:
                    continue
                handled.add(id(other))
                if other.llid == old:
                    owner = other
                    break
                await bench.write("DEREG", other.llid, unit="mpcp")
            if owner is not None:
                break
        if not bench.check(owner is not None, f"LLID {old} never assigned again"):
            return
        bench.say(f"LLID {old} assigned to a new ONU after {number + 1} requests")
        await bench.wait_for(lambda: owner.state == "registered", 60000,
                             "the new owner's registration")
        cover("crypt_olt_llid_reused", True)

        # Check that the new owner starts in clear and can install its own key
        await keys.check_state(old, "new owner before any key")
        await bench.write("CTRL", 0, unit="dba")
        await bench.clocks(2000)
        board.check()
        for _ in range(3):
            await board.send(old, bench.rng.randint(60, 300))
        await drain(bench)
        records = board.check()
        bench.check(len(records) == 3 and all(r.action == "clear" for r in records),
                    f"new owner's first frames: {[r.action for r in records]}")
        await keys.command(old, model.OP_ENABLE, 1, expect_ok=False)
        await keys.install(old, 0)
        for _ in range(3):
            await board.send(old, bench.rng.randint(60, 300))
        await drain(bench)
        records = board.check()
        bench.check(len(records) == 3 and all(r.action == "encrypt" for r in records),
                    f"new owner's frames under its own key: {[r.action for r in records]}")

    await run(dut, body, watchdog_cycles=300000)


@cocotb.test()
async def test_core_reset_mid_frame(dut):
    """A core reset in mid-frame zeroes every key and refuses access until init_done."""

    async def body(bench):
        _, _, time, keys, board = await prepare(bench)
        await keys.install(BROADCAST_LLID, 0)
        await keys.write_key(BROADCAST_LLID, 1, new_key(bench.rng))
        for _ in range(3):
            await board.send(BROADCAST_LLID, 300)
        await drain(bench)
        records = board.check()
        bench.check(len(records) == 3 and all(r.action == "encrypt" for r in records),
                    "frames before the reset are not all encrypted")

        # Reset in the middle of a long frame
        body_cut = frames.data_frame(1514, bench.rng, BROADCAST_LLID, 9999)
        mark = len(bench.xgmii_tx.frames)
        bench.need_ingress().send_nowait(AxiStreamFrame(body_cut, tuser=BROADCAST_LLID))
        await bench.wait_for(lambda: bench.xgmii_tx.frame is not None, 2000, "the long frame")
        await bench.clocks(100)
        bench.say("core reset in mid-frame")
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 40)
        await FallingEdge(dut.pclk)
        dut.rst_n.value = 1
        address = bench.regs.address("CRYPT_STATUS", "crypt")
        result = await bench.apb.access(address, on_falling_edge=True)
        bench.check(result is not None and result.error and result.waits <= QUICK_ERROR_WAITS,
                    f"CRYPT_STATUS in the first cycle after the core reset: {result}, PSLVERR "
                    "at once expected")
        cover("crypt_olt_reset_first_access", result is not None and result.error)
        # Leave the rest of the cut frame to the ingress, which discards it after the reset
        await bench.wait_ready()
        around = bench.xgmii_tx.frames[mark:]
        cut = [line for line in around if line.error]
        other = [line for line in around if not line.error
                 and (line.data[3] >> 6 != model.CODE_CLEAR
                      or frames.classify(line.body[:-4]) == "data")]
        bench.check(len(cut) == 1 and cut[0].data[3] >> 6 == model.CODE_KEY0,
                    f"{len(cut)} frames cut by the reset, one under key 0 expected")
        bench.check(not other, f"{len(other)} data frames around the reset")
        board.mark = len(bench.xgmii_tx.frames)
        board.pending.clear()

        # Check that every key and state was cleared
        keys.model.reset()
        keys.activations.clear()
        await time.read()
        status = await reg_read(bench, "CRYPT_STATUS")
        bench.check(status == 1, f"CRYPT_STATUS {status:#x} after the reset, 0x1 expected")
        for llid in (0, BROADCAST_LLID):
            entry, error = await table_access(bench, CRYPT_UNIT, STATE_TABLE, keys.queue(llid),
                                              words=2)
            bench.check(not error and entry == 0, f"key state of {llid:#x} after the reset: "
                                                  f"{entry:#x}, error {error}")
        await keys.command(BROADCAST_LLID, model.OP_ENABLE, 0, expect_ok=False)
        await keys.command(BROADCAST_LLID, model.OP_ENABLE, 1, expect_ok=False)

        # Send clear frames, then encrypt under a new key
        await quiet_upstream(bench)
        for _ in range(2):
            await board.send(BROADCAST_LLID, 200)
        await drain(bench)
        await keys.install(BROADCAST_LLID, 1)
        for _ in range(2):
            await board.send(BROADCAST_LLID, 200)
        await drain(bench)
        records = board.check()
        bench.check([r.action for r in records] == ["clear", "clear", "encrypt", "encrypt"],
                    f"frames after the reset: {[r.action for r in records]}")

    await run(dut, body, watchdog_cycles=150000)
