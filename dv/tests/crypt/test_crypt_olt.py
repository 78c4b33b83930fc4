"""Unit tests of gep_crypt in the OLT build."""

import cocotb

from crypt_env import CONTEXTS, FIPS_KEY, UNDERRUN_END, Access, OltBench, make_frame, val
from model import crypt
from model.crypt import (OP_DISABLE, OP_ENABLE, OP_REFUSED, OP_SWITCH, REG_CMD, REG_EXP_LOST,
                         REG_EXPIRED, REG_LIFETIME, REG_STATUS, TBL_KEY, TBL_KEY_STATE)


async def bench_up(dut, tq=0x1000, watchdog=200000):
    bench = OltBench(dut, tq)
    await bench.start(watchdog_cycles=watchdog)
    return bench


def key_word(key):
    return int.from_bytes(key, "big")


async def load_key(bench, queue, slot, key, expect_err=False):
    return await bench.access(2 * queue + slot, True, key_word(key), TBL_KEY, expect_err)


async def command(bench, queue, op, slot=0, expect_err=False):
    return await bench.reg_write(REG_CMD, bench.model.command_word(queue, op, slot), expect_err)


async def enable(bench, queue, key, slot=0):
    await load_key(bench, queue, slot, key)
    await command(bench, queue, OP_ENABLE, slot)


async def key_state(bench, queue):
    return await bench.access(queue, False, 0, TBL_KEY_STATE, expect_err=False)


def random_key(rng):
    return rng.randbytes(16)


async def enable_random(bench, queues):
    """Enable each queue under a random key in a random slot."""
    for queue in queues:
        await enable(bench, queue, random_key(bench.rng), slot=bench.rng.randrange(2))


def cancels_seen(bench):
    """Cancels that reached the design, checked to be every one made."""
    seen = [item for item in bench.cancelled if getattr(item, "cancel_seen", None) is not None]
    bench.check(len(seen) == len(bench.cancelled),
                f"{len(bench.cancelled) - len(seen)} of {len(bench.cancelled)} cancels not seen")
    return seen


async def decided(bench, item, what):
    await bench.wait_for(lambda: item.decision is not None and bench.cycle > item.start + 4, 200,
                         what)


@cocotb.test()
async def test_crypt_olt_known_answer(dut):
    """A frame under the FIPS-197 key leaves encrypted as the model's AES gives it."""
    bench = await bench_up(dut)
    status = await bench.reg_read(REG_STATUS, expect_err=False)
    bench.check(status.rdata & 0xFFFFFFFF == 1, f"CRYPT_STATUS {status.rdata:#x} after reset")
    lifetime = await bench.reg_read(REG_LIFETIME, expect_err=False)
    bench.check(lifetime.rdata & 0xFFFFFFFF == 0x80000000, f"CRYPT_LIFETIME {lifetime.rdata:#x}")
    for queue in (0, 3, bench.llids):
        await key_state(bench, queue)
    bench.check(val(dut.any_enabled) == 0, "any_enabled set after reset")

    bench.log.info("queue 3 under the FIPS-197 key, slot 0")
    await enable(bench, 3, FIPS_KEY)
    bench.check(val(dut.any_enabled) == 1, "any_enabled clear with queue 3 enabled")
    await bench.reg_read(REG_STATUS, expect_err=False)
    await key_state(bench, 3)
    block = crypt.aes_block(FIPS_KEY, crypt.counter_block(0x1234, 3, 0, 0))
    bench.log.info(f"first keystream block at IV 0x1234: {block.hex()}")
    for length in (64, 65, 127, 1518):
        bench.send(make_frame(bench.rng, length), 3)
    bench.send(make_frame(bench.rng, 64), 7)
    await bench.drain()
    first = bench.frames[0].decision
    bench.check(first.action == "encrypt" and first.key == FIPS_KEY, "first frame not under the FIPS key")
    bench.finish()


@cocotb.test()
async def test_crypt_olt_line_rate(dut):
    """Back-to-back frames of several queues, broadcast and clear traffic at line rate."""
    bench = await bench_up(dut)
    rng = bench.rng
    await enable_random(bench, [1, 2, 5, 9, bench.llids])
    llids = [1, 2, 5, 9, crypt.BCAST_LLID, 4, 11]

    bench.log.info("60 frames of 64 bytes back to back")
    for _ in range(60):
        bench.send(make_frame(rng, 64), rng.choice(llids))
    bench.log.info("20 frames of 1518 bytes")
    for _ in range(20):
        bench.send(make_frame(rng, 1518), rng.choice(llids))
    bench.log.info("120 frames of random size with control frames among them")
    for index in range(120):
        if index % 10 == 3:
            bench.send(make_frame(rng, rng.randint(64, 200), ethertype=0x8808), rng.choice(llids),
                       is_data=False)
        bench.send(make_frame(rng, rng.randint(64, 1518)), rng.choice(llids))
    await bench.drain()
    encrypted_frames = sum(1 for f in bench.frames if f.decision and f.decision.action == "encrypt")
    bench.check(encrypted_frames > 100, f"only {encrypted_frames} frames encrypted")
    bench.finish()


@cocotb.test()
async def test_crypt_olt_cut_frames(dut):
    """Frames that gep_mac cuts with its underrun word, and the frames behind them."""
    bench = await bench_up(dut)
    rng = bench.rng
    bench.log.info("queue 2 expired, queues 1 and broadcast encrypted")
    await bench.reg_write(REG_LIFETIME, 50, expect_err=False)
    await enable(bench, 2, random_key(rng))
    await bench.clocks(5 * (50 + bench.sweep_tq + 10))
    await bench.reg_write(REG_LIFETIME, 1 << 31, expect_err=False)
    for queue in (1, bench.llids):
        await enable(bench, queue, random_key(rng))
    for index in range(80):
        frame = make_frame(rng, rng.randint(64, 1518))
        llid = rng.choice([1, 2, 3, crypt.BCAST_LLID])
        if index % 3 == 0:
            # An underrun replaces a whole word with Error, Terminate and idle
            cut = 4 * rng.randint(3, (len(frame) + 8) // 4 - 1) - 8
            item = bench.send(frame[:cut], llid, end=UNDERRUN_END, gap_bytes=16)
        else:
            item = bench.send(frame, llid)
        if index < 6:
            bench.log.info(f"frame {index} to LLID {llid:#x}: {len(item.frame)} bytes from cycle "
                           f"{item.start}{', cut' if index % 3 == 0 else ''}")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_crypt_olt_busy_tables(dut):
    """Early announcements at line rate while software and a retirement use the tables."""
    bench = await bench_up(dut)
    rng = bench.rng
    queues = [1, 2, 3, 4, bench.llids]
    for queue in queues:
        await enable(bench, queue, random_key(rng))
    llids = [1, 2, 3, 4, crypt.BCAST_LLID, 5]

    async def traffic():
        for _ in range(250):
            length = rng.choice([64, 64, 64, rng.randint(65, 600)])
            bench.send(make_frame(rng, length), rng.choice(llids), lead=rng.randint(10, 45))
            while len(bench.plan) > 120:
                await bench.clocks(4)

    feeder = cocotb.start_soon(traffic())
    accesses = 0
    while not feeder.done():
        choice = rng.randrange(5)
        queue = rng.choice(queues)
        if choice == 0:
            await load_key(bench, queue, 1 - bench.model.queues[queue].active, random_key(rng))
        elif choice == 1:
            await key_state(bench, rng.randrange(bench.llids + 1))
        elif choice == 2:
            await bench.reg_read(rng.choice([REG_STATUS, REG_LIFETIME, REG_EXPIRED]), expect_err=False)
        elif choice == 3:
            await load_key(bench, 12, rng.randrange(2), random_key(rng))
            await bench.retire(12)
        else:
            await bench.access(2 * rng.randrange(bench.llids + 1), False, 0, TBL_KEY, expect_err=False)
        accesses += 1
    await bench.drain()
    worst = max(r.cycles for r in bench.answered) if bench.answered else 0
    bench.log.info(f"{accesses} accesses during traffic, slowest answer {worst} clocks")
    bench.finish()


@cocotb.test()
async def test_crypt_olt_one_announcement_per_tq(dut):
    """A second announcement in one TQ carries the next TQ, and phase 4 announcements."""
    bench = await bench_up(dut)
    rng = bench.rng
    await enable(bench, 6, random_key(rng))
    for round_index in range(12):
        await bench.drain(extra=4)
        # Line the first announcement up with phase 0, the second three clocks later
        first = bench.cycle + 20
        while bench.phase_at(first - bench.lead) != round_index % 2:
            first += 1
        bench.next_free = first
        bench.send(make_frame(rng, 64), 6)
        bench.send(make_frame(rng, 64), 6, lead=bench.lead + 18, exact=True)
        bench.log.info(f"round {round_index}: announcements at cycles "
                       f"{bench.frames[-2].ann_cycle} and {bench.frames[-1].ann_cycle}")
    await bench.drain()
    bench.log.info("announcements at phase 4")
    for _ in range(6):
        first = bench.next_free + 5
        while bench.phase_at(first - bench.lead) != 4:
            first += 1
        bench.next_free = first
        bench.send(make_frame(rng, 100), 6, lead=bench.lead, exact=True)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_crypt_olt_commands_meet_traffic(dut):
    """Key writes, switches and the sweep meet announcements on one queue."""
    bench = await bench_up(dut)
    rng = bench.rng
    queue = 2
    await bench.reg_write(REG_LIFETIME, 300, expect_err=False)
    await enable(bench, queue, random_key(rng), slot=0)

    async def traffic():
        for _ in range(260):
            bench.send(make_frame(rng, rng.choice([64, 64, 100, 300, 700])), queue, gap_bytes=rng.choice([12, 12, 40, 200]))
            while len(bench.plan) > 200:
                await bench.clocks(10)

    feeder = cocotb.start_soon(traffic())
    switches = 0
    while not feeder.done():
        await bench.clocks(rng.randint(50, 1800))
        active = bench.model.queues[queue].active
        await load_key(bench, queue, 1 - active, random_key(rng))
        if rng.random() < 0.2:
            await load_key(bench, queue, active, random_key(rng), expect_err=True)
        await bench.clocks(rng.randint(0, 30))
        await command(bench, queue, OP_SWITCH, 1 - active)
        switches += 1
        if rng.random() < 0.3:
            await key_state(bench, queue)
    await bench.drain()
    bench.log.info(f"{switches} switches, {len(bench.model.pushed)} expiry events")
    bench.finish()


@cocotb.test()
async def test_crypt_olt_disable_in_traffic(dut):
    """Disable and enable again with a new key while frames of two queues flow."""
    bench = await bench_up(dut)
    rng = bench.rng
    await enable(bench, 1, random_key(rng))
    await enable(bench, 8, random_key(rng), slot=1)

    async def traffic():
        for _ in range(200):
            bench.send(make_frame(rng, rng.randint(64, 600)), rng.choice([1, 8]))
            while len(bench.plan) > 150:
                await bench.clocks(10)

    feeder = cocotb.start_soon(traffic())
    toggles = 0
    while not feeder.done():
        await bench.clocks(rng.randint(100, 900))
        await command(bench, 1, OP_DISABLE)
        await bench.clocks(rng.randint(0, 400))
        await load_key(bench, 1, toggles % 2, random_key(rng))
        await command(bench, 1, OP_ENABLE, toggles % 2)
        toggles += 1
    await bench.drain()
    clear = sum(1 for f in bench.frames if f.llid == 1 and f.decision.action == "clear")
    bench.log.info(f"{toggles} disable and enable rounds, {clear} frames of queue 1 in clear")
    bench.finish()


@cocotb.test()
async def test_crypt_olt_expiry(dut):
    """Expired keys blank frames, the sweep finds idle queues, the FIFO keeps 8 events."""
    bench = await bench_up(dut, watchdog=300000)
    rng = bench.rng
    lifetime = 200
    await bench.reg_write(REG_LIFETIME, lifetime, expect_err=False)

    bench.log.info("queue 1 with traffic through its expiry, queue 2 idle")
    await enable(bench, 1, random_key(rng))
    for _ in range(40):
        bench.send(make_frame(rng, rng.randint(64, 1518)), 1, gap_bytes=60)
    # Enable queue 2 later than the sweep bound so that the two events come in a known order
    await bench.clocks(5 * (bench.sweep_tq + 20))
    await enable(bench, 2, random_key(rng))
    await bench.drain()
    await bench.clocks(5 * (lifetime + bench.sweep_tq + 10))
    blanked = sum(1 for f in bench.frames if f.decision.action == "blank")
    bench.check(blanked > 5, f"only {blanked} frames blanked")
    for queue in (1, 2):
        await key_state(bench, queue)
    for _ in range(3):
        await bench.reg_read(REG_EXPIRED, expect_err=False)

    bench.log.info("switch queue 1 to a fresh key clears the expiry")
    await load_key(bench, 1, 1, random_key(rng))
    await command(bench, 1, OP_SWITCH, 1)
    await key_state(bench, 1)
    for _ in range(5):
        bench.send(make_frame(rng, 200), 1)
    await bench.drain()

    bench.log.info("ten idle queues expire one after another, two events are lost")
    await command(bench, 1, OP_DISABLE)
    await bench.reg_write(REG_LIFETIME, 100, expect_err=False)
    for queue in range(3, 13):
        await enable(bench, queue, random_key(rng))
        await bench.clocks(5 * (bench.sweep_tq + 20))
    await bench.clocks(5 * (100 + 2 * bench.sweep_tq))
    for _ in range(10):
        await bench.reg_read(REG_EXPIRED, expect_err=False)
    await bench.reg_read(REG_EXP_LOST, expect_err=False)
    await bench.reg_read(REG_EXP_LOST, expect_err=False)
    await bench.reg_read(REG_STATUS, expect_err=False)

    bench.log.info("the broadcast queue expires idle, then blanks its frames")
    await enable(bench, bench.llids, random_key(rng))
    await bench.clocks(5 * (100 + bench.sweep_tq + 10))
    for _ in range(4):
        bench.send(make_frame(rng, rng.randint(64, 300)), crypt.BCAST_LLID)
    await bench.drain()
    await bench.reg_read(REG_EXPIRED, expect_err=False)
    await bench.reg_read(REG_EXPIRED, expect_err=False)
    await key_state(bench, bench.llids)
    bench.finish()


@cocotb.test()
async def test_crypt_olt_age_unsigned(dut):
    """Age is the unsigned difference, across the time wrap and at the longest lifetime."""
    bench = await bench_up(dut, tq=0xFFFFFF00)
    rng = bench.rng
    await bench.reg_write(REG_LIFETIME, 400, expect_err=False)
    await enable(bench, 5, random_key(rng))
    bench.log.info("key activated before the wrap expires after it")
    for _ in range(60):
        bench.send(make_frame(rng, rng.randint(64, 1518)), 5, gap_bytes=80)
    await bench.drain()
    await bench.reg_read(REG_EXPIRED, expect_err=False)

    bench.log.info("lifetime 2^31: the key lives 2^31 - 1 TQ and expires at 2^31")
    await bench.reg_write(REG_LIFETIME, 1 << 31, expect_err=False)
    await load_key(bench, 5, 1, random_key(rng))
    await command(bench, 5, OP_SWITCH, 1)
    activated = bench.model.queues[5].activated[1]
    bench.set_time((activated + (1 << 31) - 60) % crypt.TIME_MOD)
    await bench.clocks(2)
    for _ in range(40):
        bench.send(make_frame(rng, 300), 5)
    await bench.drain()
    await key_state(bench, 5)
    await bench.reg_read(REG_EXPIRED, expect_err=False)
    bench.finish()


@cocotb.test()
async def test_crypt_olt_retire(dut):
    """Retirement disables the queue, zeroes both keys and clears loaded bits and expiry."""
    bench = await bench_up(dut)
    rng = bench.rng
    await enable(bench, 4, random_key(rng))
    await load_key(bench, 4, 1, random_key(rng))
    await bench.reg_write(REG_LIFETIME, 150, expect_err=False)
    await enable(bench, 6, random_key(rng))
    await bench.clocks(5 * (150 + bench.sweep_tq + 5))
    await key_state(bench, 6)
    for queue in (4, 6, 7):
        bench.log.info(f"retire LLID {queue}")
        await bench.retire(queue)
        await key_state(bench, queue)
    await bench.reg_read(REG_STATUS, expect_err=False)
    await command(bench, 4, OP_ENABLE, 1, expect_err=True)
    await command(bench, 6, OP_SWITCH, 1, expect_err=True)
    bench.check(val(dut.any_enabled) == 0, "any_enabled set after every queue was retired")
    for _ in range(6):
        bench.send(make_frame(rng, 128), rng.choice([4, 6]))
    await bench.drain()

    bench.log.info("retirement while a frame announced under the old key is in flight")
    await enable(bench, 5, random_key(rng))
    item = bench.send(make_frame(rng, 1518), 5)
    await bench.wait_for(lambda: bench.cycle > item.ann_cycle + 2, 100, "the announcement")
    await bench.retire(5)
    bench.send(make_frame(rng, 200), 5)
    await bench.drain()
    bench.check(item.decision.action == "encrypt", "frame in flight at retirement not encrypted")

    bench.log.info("the new owner of LLID 4 installs its own key")
    await enable(bench, 4, random_key(rng), slot=1)
    for _ in range(6):
        bench.send(make_frame(rng, 128), 4)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_crypt_olt_reset_in_frame(dut):
    """A core reset cuts the frame in flight, zeroes every key and refuses access until init_done."""
    bench = await bench_up(dut)
    rng = bench.rng
    await enable(bench, 3, random_key(rng))
    await enable(bench, bench.llids, random_key(rng))
    for _ in range(8):
        bench.send(make_frame(rng, rng.randint(64, 400)), rng.choice([3, crypt.BCAST_LLID]))
    bench.send(make_frame(rng, 1518), 3)
    await bench.wait_for(lambda: bench.cycle > bench.frames[-1].start + 100, 20000, "the long frame")

    # Keep the rest of the cut frame on tx_in, as gep_mac would not, to see it blanked to idle
    first = Access(REG_STATUS, False, 0, None, expect_err=True)
    await bench.core_reset(clocks=3, first=first)
    bench.check(first.err == 1, f"CRYPT_STATUS read in the first cycle after reset answered "
                                f"err {first.err}")
    bench.check(bench.init_clocks <= bench.llids + 1 + 8,
                f"init_done {bench.init_clocks} clocks after the reset, tables take {bench.llids + 1}")
    await bench.drain()
    await bench.reg_read(REG_STATUS, expect_err=False)
    for queue in (3, bench.llids):
        await key_state(bench, queue)
    await command(bench, 3, OP_ENABLE, 0, expect_err=True)
    await key_state(bench, 3)
    bench.check(val(dut.any_enabled) == 0, "any_enabled set after the core reset")
    for _ in range(4):
        bench.send(make_frame(rng, 100), 3)
    await bench.drain()
    await enable(bench, 3, random_key(rng))
    for _ in range(4):
        bench.send(make_frame(rng, 100), 3)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_crypt_olt_refusals(dut):
    """Every refusal of the errors table, each without effect."""
    bench = await bench_up(dut)
    rng = bench.rng
    top = bench.llids
    await load_key(bench, 2, 0, random_key(rng))
    await command(bench, 2, OP_ENABLE, 0)

    bench.log.info("key writes")
    await load_key(bench, 2, 0, random_key(rng), expect_err=True)
    await bench.access(2 * (top + 1), True, key_word(random_key(rng)), TBL_KEY, expect_err=True)
    await bench.access(2 * (top + 1) + 1, True, key_word(random_key(rng)), TBL_KEY, expect_err=True)
    await load_key(bench, top, 1, random_key(rng))
    read = await bench.access(2 * 2 + 1, False, 0, TBL_KEY, expect_err=False)

    bench.log.info("commands")
    await command(bench, 5, OP_ENABLE, 0, expect_err=True)
    await command(bench, 2, OP_ENABLE, 1, expect_err=True)
    await load_key(bench, 2, 1, random_key(rng))
    await command(bench, 2, OP_ENABLE, 1, expect_err=True)
    await command(bench, 5, OP_SWITCH, 0, expect_err=True)
    await command(bench, 2, OP_SWITCH, 0, expect_err=True)
    await command(bench, 7, OP_DISABLE, 0, expect_err=False)
    await command(bench, top + 1, OP_DISABLE, 0, expect_err=True)
    await command(bench, top + 1, OP_ENABLE, 0, expect_err=True)
    await command(bench, 2, OP_REFUSED, 1, expect_err=True)
    await command(bench, top, OP_REFUSED, 1, expect_err=True)
    await key_state(bench, 2)
    await command(bench, 2, OP_SWITCH, 1, expect_err=False)
    await command(bench, 2, OP_SWITCH, 1, expect_err=True)
    await command(bench, 2, OP_SWITCH, 0, expect_err=True)
    await key_state(bench, 2)

    bench.log.info("registers and offsets")
    await bench.reg_read(REG_CMD, expect_err=False)
    for index in (REG_STATUS, REG_EXPIRED, REG_EXP_LOST):
        await bench.reg_write(index, 0x1234, expect_err=True)
    for index in (5, 0x3FF):
        await bench.reg_read(index, expect_err=True)
        await bench.reg_write(index, 1, expect_err=True)
    await bench.access(2 * (top + 1), False, 0, TBL_KEY, expect_err=True)
    await bench.access(2 * top + 1, False, 0, TBL_KEY, expect_err=False)

    bench.log.info("lifetime and table 1")
    for value in (0, (1 << 31) + 1, 0xFFFFFFFF):
        await bench.reg_write(REG_LIFETIME, value, expect_err=True)
    await bench.reg_read(REG_LIFETIME, expect_err=False)
    await bench.reg_write(REG_LIFETIME, 1, expect_err=False)
    await bench.reg_write(REG_LIFETIME, 1 << 31, expect_err=False)
    await bench.access(2, True, (1 << 32) | 5, TBL_KEY_STATE, expect_err=True)
    await bench.access(9, True, 1 << 35, TBL_KEY_STATE, expect_err=True)
    for queue in (2, 9, top):
        await key_state(bench, queue)
    await bench.reg_read(REG_STATUS, expect_err=False)
    bench.check(read.rdata == 0, f"key table read returned {read.rdata:#x}")

    bench.log.info("traffic after the refusals")
    for _ in range(10):
        bench.send(make_frame(rng, rng.randint(64, 300)), rng.choice([2, crypt.BCAST_LLID]))
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_crypt_olt_command_race(dut):
    """Switches and disables answered around an announcement, and the old slot rewritten at once."""
    bench = await bench_up(dut)
    rng = bench.rng
    queue = 7
    await enable(bench, queue, random_key(rng))
    for offset in range(-30, 10):
        await bench.drain(extra=4)
        state = bench.model.queues[queue]
        active = state.active
        await load_key(bench, queue, 1 - active, random_key(rng))
        bench.next_free = bench.cycle + 80
        item = bench.send(make_frame(rng, 1518 if offset % 3 == 0 else 128), queue)
        await bench.wait_for(lambda: bench.cycle >= item.ann_cycle + offset - 1, 200, "the command slot")
        if offset % 2:
            request = await command(bench, queue, OP_DISABLE)
            await load_key(bench, queue, active, random_key(rng))
            await command(bench, queue, OP_ENABLE, 1 - active)
        else:
            request = await command(bench, queue, OP_SWITCH, 1 - active)
            # Rewrite the old slot while the frame announced under it may still be in flight
            await load_key(bench, queue, active, random_key(rng))
        bench.send(make_frame(rng, 100), queue)
        await decided(bench, item, "the frame's decision")
        answered = request.start + request.cycles - item.ann_cycle
        bench.log.info(f"command answered {answered:+d} clocks from the announcement: "
                       f"frame {item.decision.action} under index {item.decision.key_index}, "
                       f"old index {active}")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_crypt_olt_sweep_race(dut):
    """Switches and announcements land on the sweep visit that finds the key expired."""
    bench = await bench_up(dut)
    rng = bench.rng
    queue = 9
    period = (bench.llids + 1) * crypt.SWEEP_CLOCKS
    await bench.reg_write(REG_LIFETIME, 300, expect_err=False)
    await enable(bench, queue, random_key(rng))
    await load_key(bench, queue, 1, random_key(rng))
    await bench.wait_for(lambda: bench.irqs, 5 * (300 + bench.sweep_tq + 20), "the first expiry")
    visit = bench.irqs[-1][0]
    bench.log.info(f"sweep found queue {queue} at cycle {visit}, period {period} clocks")
    await bench.wait_for(lambda: bench.cycle >= visit + 100, 200, "the first switch")
    await command(bench, queue, OP_SWITCH, 1)

    for round_index, offset in enumerate(range(-12, 13)):
        visit += 2 * period
        active = bench.model.queues[queue].active
        await load_key(bench, queue, 1 - active, random_key(rng))
        if round_index % 2:
            # An announcement of the queue at the visit, the switch well after it
            bench.next_free = max(bench.next_free, visit + offset + bench.lead)
            bench.send(make_frame(rng, 100), queue, lead=bench.lead, exact=True)
            switch_at = visit + 60
        else:
            switch_at = visit + offset
        await bench.wait_for(lambda: bench.cycle >= switch_at - 1, 3 * period, "the switch slot")
        await command(bench, queue, OP_SWITCH, 1 - active)
        await bench.clocks(20)
        await key_state(bench, queue)
        bench.send(make_frame(rng, 80), queue)
        bench.log.info(f"round {round_index}: {'announcement' if round_index % 2 else 'switch'} "
                       f"{offset:+d} clocks from the expected visit, {len(bench.irqs)} interrupts")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_cancel_announcement(dut):
    """Cancelled announcements of empty reads among encrypted frames."""
    bench = await bench_up(dut)
    rng = bench.rng
    await enable_random(bench, (1, 2, 5, bench.llids))
    llids = [1, 2, 5, crypt.BCAST_LLID, 3]

    def frame_after(cancel=None, same_clock=False):
        frame = make_frame(rng, rng.choice([64, 64, rng.randint(65, 400)]))
        ann_at = cancel.cancel_cycle if same_clock else None
        return bench.send(frame, rng.choice(llids), lead=rng.randint(10, 16), exact=True,
                          ann_at=ann_at)

    async def pace():
        while len(bench.plan) > 120:
            await bench.clocks(8)

    # Sweep the cancel delay
    bench.log.info("cancel 1 to 14 clocks after the announcement, the next one in the same clock or later")
    for delay in range(1, 15):
        for same_clock in (True, False):
            frame_after()
            cancel = bench.announce_cancelled(rng.choice(llids), delay, gap=rng.randint(1, 12))
            frame_after(cancel, same_clock)
            await pace()

    # Cancel while held
    bench.log.info("cancel an announcement held for the next TQ")
    for _ in range(30):
        frame_after()
        cancel = bench.announce_cancelled(rng.choice(llids), rng.randint(1, 2), gap=1)
        frame_after(cancel, rng.random() < 0.5)
        await pace()

    # Cancel in phase 4, where the next announcement waits for the next TQ
    bench.log.info("cancel in phase 4 with the next announcement in the same clock")
    for _ in range(12):
        frame_after()
        at = max(bench.last_ann + 10, bench.cycle + 3, bench.ann_floor)
        while bench.open_contexts(at) >= CONTEXTS - 1:
            at += 1
        delay = rng.randint(1, 10)
        delay += (4 - bench.phase_at(at + delay)) % 5
        cancel = bench.announce_cancelled(rng.choice(llids), delay, gap=at - bench.last_ann)
        frame_after(cancel, same_clock=True)
        await pace()

    # Cancel from phase 4 an announcement held for the next TQ, which frees that TQ
    bench.log.info("cancel from phase 4 an announcement held behind one of the same TQ")
    for _ in range(24):
        at = max(bench.last_ann + 12, bench.cycle + 5, bench.ann_floor + 1)
        while bench.phase_at(at) != 0 or bench.open_contexts(at) > CONTEXTS - 3:
            at += 1
        frame = make_frame(rng, rng.choice([64, rng.randint(65, 200)]))
        bench.send(frame, rng.choice(llids), lead=rng.randint(10, 16), exact=True, ann_at=at)
        phase = rng.randint(1, 3)
        cancel = bench.announce_cancelled(rng.choice(llids), 4 - phase, gap=phase)
        frame_after(cancel, same_clock=rng.random() < 0.5)
        await pace()

    # Random mix
    bench.log.info("160 random steps of frames and cancelled reads")
    for _ in range(160):
        if rng.random() < 0.35:
            delay = rng.randint(1, 3) if rng.random() < 0.4 else rng.randint(1, 14)
            cancel = bench.announce_cancelled(rng.choice(llids), delay, gap=rng.choice([1, 2, 3, rng.randint(4, 30)]))
            if rng.random() < 0.4:
                frame_after(cancel, same_clock=True)
        else:
            frame_after()
        await pace()
    await bench.drain()

    # Every cancel seen, held and taken ones among them
    seen = cancels_seen(bench)
    held = sum(1 for item in seen if item.decision.taken is False)
    met = sum(1 for item in seen if item.decision.met_take)
    bench.check(held > 0 and held < len(seen), f"{held} of {len(seen)} cancels met a held announcement")
    bench.check(met >= 20, f"only {met} cancels acted in the clock of their announcement's take")
    frames = sum(1 for f in bench.frames if f.decision is not None)
    bench.log.info(f"{len(seen)} announcements cancelled, {held} of them held and {met} of those "
                   f"in the clock of their take, {frames} frames checked")
    bench.finish()


@cocotb.test()
async def test_crypt_olt_sweep_under_load(dut):
    """The sweep finds every expiry in time while accesses, retirements and announcements never pause."""
    bench = await bench_up(dut)
    rng = bench.rng
    lifetime = 300
    spare = [bench.llids - 4, bench.llids - 3]
    clear = [bench.llids - 2, bench.llids - 1]
    queues = [queue for queue in range(bench.llids + 1) if queue not in spare + clear]
    await bench.reg_write(REG_LIFETIME, lifetime, expect_err=False)
    await enable_random(bench, queues)
    last = max(bench.model.queues[queue].activated[1] for queue in queues)
    stop = (last + lifetime + bench.sweep_tq + 10) % crypt.TIME_MOD
    load_start = bench.cycle
    bench.log.info(f"{len(queues)} queues enabled by TQ {last:#x}, lifetime {lifetime} TQ, "
                   f"sweep bound {bench.sweep_tq} TQ, load until TQ {stop:#x}")

    def loaded():
        return 0 < crypt.age(stop, bench.tq) < crypt.MAX_LIFETIME

    # Announce minimum frames of the clear queues at line rate, with empty reads between them
    async def traffic():
        while loaded():
            bench.send(make_frame(rng, 64), rng.choice(clear))
            for _ in range(3):
                bench.announce_cancelled(rng.choice(clear), rng.randint(1, 3), gap=5)
            while len(bench.plan) > 60:
                await bench.clocks(4)

    # Retire the spare LLIDs in turn, each request in the clock after the last retire_ack
    async def retirements():
        turn = 0
        while loaded():
            if not bench.retires:
                bench.retires.append(spare[turn % len(spare)])
                turn += 1
            await bench.clocks(1)
        return turn

    feeder = cocotb.start_soon(traffic())
    retirer = cocotb.start_soon(retirements())

    # Keep key writes back to back until the last key is past its bound
    writes = 0
    while loaded():
        queue = rng.choice(queues + spare)
        state = bench.model.queues[queue]
        slot = 1 - state.active if state.enabled else rng.randrange(2)
        await load_key(bench, queue, slot, random_key(rng))
        writes += 1
    load_end = bench.cycle
    await feeder
    retired = await retirer
    await bench.drain()
    bench.log.info(f"load from cycle {load_start} to {load_end}, "
                   f"{load_end - load_start} clocks against a sweep period of "
                   f"{(bench.llids + 1) * crypt.SWEEP_CLOCKS}")

    # Check that the load had no pause
    bus_gaps = [idle for cycle, idle in bench.bus_idle if load_start < cycle <= load_end]
    retire_gaps = [idle for cycle, idle in bench.retire_idle if load_start < cycle <= load_end]
    bench.check(bus_gaps and max(bus_gaps) == 1,
                f"configuration bus idle for up to {max(bus_gaps, default=None)} clocks between "
                f"requests under load, 1 intended")
    bench.check(retire_gaps and max(retire_gaps) == 0,
                f"retire requests up to {max(retire_gaps, default=None)} clocks after the last "
                f"retire_ack under load, 0 intended")
    announced = [item.ann_cycle for item in bench.frames if load_start <= item.ann_cycle < load_end]
    empty = [item.ann_cycle for item in bench.cancelled if load_start <= item.ann_cycle < load_end]
    slowest = max(request.cycles for request in bench.answered[-writes:])
    bench.log.info(f"{writes} key writes, each 1 clock after the last answer, slowest answer "
                   f"{slowest} clocks, {retired} retirements back to back, "
                   f"{len(announced) + len(empty)} announcements in {(load_end - load_start) // 5} TQ "
                   f"({len(empty)} of them empty reads)")

    # Report how late the sweep was against the last key's lifetime
    due = (last + lifetime) % crypt.TIME_MOD
    late = [crypt.age(tq, due) for _, tq in bench.irqs if crypt.age(tq, due) < crypt.MAX_LIFETIME]
    bench.log.info(f"{len(bench.irqs)} CRYPT interrupts, the last {max(late, default=None)} TQ "
                   f"after the last key reached its lifetime, bound {bench.sweep_tq} TQ")

    # Read the losses and every key state, but not the FIFO, whose order follows the sweep
    await bench.reg_read(REG_EXP_LOST, expect_err=False)
    for queue in queues + spare:
        await key_state(bench, queue)
    expired = sum(1 for queue in queues if bench.model.queues[queue].expired)
    bench.check(expired == len(queues), f"{expired} of {len(queues)} keys expired in the model")
    bench.check(len(bench.irqs) == len(queues), f"{len(bench.irqs)} CRYPT interrupts for "
                                                f"{len(queues)} expiries")
    bench.finish()


async def cancel_settled(bench, queue, age):
    """Announce queue with no frame behind it and wait until the cancel has been made."""
    cancelled = bench.announce_cancelled(queue, age, gap=2)
    await bench.wait_for(lambda: bench.cycle > cancelled.cancel_cycle, 1000, "the cancel")
    return cancelled


def announce_again(bench, queue):
    """Announce a frame of queue at the shortest lead, three clocks from now."""
    rng = bench.rng
    return bench.send(make_frame(rng, rng.randint(64, 600)), queue, lead=5, ann_at=bench.cycle + 3)


async def cancelled_then_again(bench, llid, age, frame, gap=2, lead=5, after=0):
    """Announce llid, cancel it age clocks later, and announce it again with its frame."""
    cancelled = bench.announce_cancelled(llid, age, gap=gap)
    again = cancelled.cancel_cycle + after
    bench.next_free = max(bench.next_free, again + lead)
    item = bench.send(frame, llid, lead=lead, ann_at=again)
    return cancelled, item


@cocotb.test()
async def test_late_cancel_shortest_lead(dut):
    """A cancel after six written blocks, then the same LLID announced again at the shortest lead."""
    bench = await bench_up(dut)
    rng = bench.rng
    queue = 4
    await enable(bench, queue, random_key(rng), slot=1)
    await enable(bench, 6, random_key(rng))

    # Six blocks are written 25 clocks after the announcement at the latest, with every engine free
    for round_index in range(16):
        await bench.drain(extra=4)
        ahead = round_index % 2 == 1
        if ahead:
            # An encrypted frame of another queue still leaves while the cancelled context works
            bench.send(make_frame(rng, rng.randint(200, 400)), 6)
        frame = make_frame(rng, rng.choice([64, 300, 1518]))
        cancelled, item = await cancelled_then_again(bench, queue, rng.randint(40, 60), frame,
                                                     gap=rng.randint(2, 6), after=round_index % 4)
        bench.log.info(f"round {round_index}: announced at {cancelled.ann_cycle}, cancelled at "
                       f"{cancelled.cancel_cycle}, announced again at {item.ann_cycle} with its "
                       f"Start at {item.start}{', behind a frame' if ahead else ''}")
    await bench.drain()
    again = [f for f in bench.frames if f.llid == queue]
    bench.check(all(f.decision.action == "encrypt" for f in again),
                "a frame announced again after its cancel left unencrypted")
    bench.finish()


@cocotb.test()
async def test_late_cancel_behind_long_frame(dut):
    """A frame cancelled by the 16-clock rule while a long frame leaves, then announced again."""
    bench = await bench_up(dut)
    rng = bench.rng
    await enable(bench, 1, random_key(rng))
    await enable(bench, 2, random_key(rng), slot=1)

    # Start the long frame at every TQ phase, with the announcement behind it early and late in it
    for round_index in range(10):
        await bench.drain(extra=4)
        phase = round_index % 5
        offset = (2, 14)[round_index // 5]
        announce = bench.cycle + 3
        while bench.phase_at(announce) != phase:
            announce += 1
        ahead = bench.send(make_frame(rng, 1518), 1, ann_at=announce)

        # Cancel in the clock after the 16th and announce again in the next clock
        cancelled = bench.announce_cancelled(2, 17, at=ahead.start + offset)
        item = bench.send(make_frame(rng, 200), 2, lead=5, ann_at=cancelled.cancel_cycle + 1)
        bench.log.info(f"round {round_index}: long frame from cycle {ahead.start}, LLID 2 announced "
                       f"at {cancelled.ann_cycle}, cancelled at {cancelled.cancel_cycle}, announced "
                       f"again at {item.ann_cycle} with its Start at {item.start}")
    await bench.drain()
    cancels_seen(bench)
    actions = [f.decision.action for f in bench.frames]
    bench.check(actions == ["encrypt"] * 20, f"frames {actions}, every one encrypted intended")
    bench.finish()


@cocotb.test()
async def test_late_cancel_random_ages(dut):
    """Cancels from 1 to several thousand clocks after their announcement among encrypted frames."""
    bench = await bench_up(dut)
    rng = bench.rng
    await enable_random(bench, (1, 2, 5, bench.llids))
    llids = [1, 2, 5, crypt.BCAST_LLID, 3]
    ages = []

    for step in range(36):
        # A frame in progress and an announcement behind it
        ahead = bench.send(make_frame(rng, rng.randint(64, 1518)), rng.choice(llids))
        band = step % 3
        age = rng.randint(1, 30) if band == 0 else rng.randint(31, 600) if band == 1 else \
            rng.randint(601, 6000)
        cancelled = bench.announce_cancelled(rng.choice(llids), age,
                                             at=ahead.ann_cycle + rng.randint(1, 4))
        ages.append(age)
        if cancelled.cancel_cycle < ahead.start + len(ahead.words) and rng.random() < 0.7:
            # Announce the frame again at once, while the frame ahead still leaves
            again = cancelled.cancel_cycle + rng.randint(0, 3)
            lead = max(5, bench.next_free - again)
        else:
            # Stretch the gap of the frame ahead up to the cancel, and let a control frame pass
            bench.next_free = max(bench.next_free, cancelled.cancel_cycle - rng.randint(0, 3))
            if rng.random() < 0.7:
                bench.send(make_frame(rng, rng.randint(64, 300), ethertype=0x8808),
                           rng.choice(llids), is_data=False)
            lead = rng.choice([5, 5, 6, rng.randint(7, 30)])
            again = max(cancelled.cancel_cycle + rng.randint(0, 2), bench.next_free - lead)
        bench.next_free = max(bench.next_free, again + lead)
        bench.send(make_frame(rng, rng.randint(64, 1518)), cancelled.llid, lead=lead, ann_at=again)
        while len(bench.plan) > 400:
            await bench.clocks(16)
    await bench.drain()
    seen = cancels_seen(bench)
    encrypted = sum(1 for f in bench.frames if f.decision is not None and f.decision.action == "encrypt")
    bench.log.info(f"{len(seen)} cancels at ages {min(ages)} to {max(ages)} clocks, "
                   f"{encrypted} frames encrypted")
    bench.finish()


@cocotb.test()
async def test_late_cancel_key_change(dut):
    """A switch, a disable, an enable or an expiry between a cancel and the announcement made again."""
    bench = await bench_up(dut)
    rng = bench.rng
    queue = 3
    await enable(bench, queue, random_key(rng))
    for change in ("switch", "disable", "enable", "switch", "expiry", "disable", "enable", "expiry"):
        await bench.drain(extra=4)
        state = bench.model.queues[queue]
        if change == "expiry":
            await bench.reg_write(REG_LIFETIME, 60, expect_err=False)
            await load_key(bench, queue, 1 - state.active, random_key(rng))
            await command(bench, queue, OP_SWITCH, 1 - state.active)
        elif change in ("switch", "disable"):
            await load_key(bench, queue, 1 - state.active, random_key(rng))
        else:
            slot = rng.randrange(2)
            await load_key(bench, queue, slot, random_key(rng))

        # Cancel once blocks under the old state are written
        cancelled = await cancel_settled(bench, queue, rng.randint(30, 400))
        before = f"IV {cancelled.decision.iv_time:#x} {'key ' + str(cancelled.decision.key_index) if cancelled.decision.key != bytes(16) else 'clear'}"
        if change == "switch":
            await command(bench, queue, OP_SWITCH, 1 - state.active)
        elif change == "disable":
            await command(bench, queue, OP_DISABLE)
        elif change == "enable":
            await command(bench, queue, OP_ENABLE, slot)
        else:
            await bench.clocks(5 * 70)
        item = announce_again(bench, queue)
        await decided(bench, item, "the frame announced again")
        decision = item.decision
        bench.log.info(f"{change}: announcement at {before} cancelled, the frame announced again "
                       f"{decision.action} under index {decision.key_index}")
        want = {"switch": "encrypt", "disable": "clear", "enable": "encrypt", "expiry": "blank"}[change]
        bench.check(decision.action == want, f"{change}: the frame announced again is "
                                             f"{decision.action} in the model, {want} intended")
        if change == "expiry":
            await bench.reg_write(REG_LIFETIME, 1 << 31, expect_err=False)
            await load_key(bench, queue, 1 - bench.model.queues[queue].active, random_key(rng))
            await command(bench, queue, OP_SWITCH, 1 - bench.model.queues[queue].active)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_late_cancel_retire(dut):
    """A retirement between a cancel and the announcement made again leaves the frame in clear."""
    bench = await bench_up(dut)
    rng = bench.rng
    for round_index in range(4):
        await bench.drain(extra=4)
        queue = 8 + round_index % 2
        await enable(bench, queue, random_key(rng), slot=round_index % 2)
        cancelled = await cancel_settled(bench, queue, rng.randint(30, 300))
        await bench.retire(queue)
        item = announce_again(bench, queue)
        bench.send(make_frame(rng, 100), queue)
        await bench.drain(extra=4)
        bench.log.info(f"LLID {queue}: announcement at IV {cancelled.decision.iv_time:#x} cancelled, "
                       f"LLID retired, the frame announced again {item.decision.action}")
        bench.check(item.decision.action == "clear",
                    f"LLID {queue}: frame announced after the retirement is {item.decision.action}")
        await key_state(bench, queue)
    bench.finish()


@cocotb.test()
async def test_departure_bound_clear(dut):
    """A clear and a blanked frame may leave more than 2,048 TQ after their announcement."""
    bench = await bench_up(dut)
    rng = bench.rng
    await bench.reg_write(REG_LIFETIME, 60, expect_err=False)
    await enable(bench, 2, random_key(rng))
    await bench.clocks(5 * (60 + bench.sweep_tq + 10))
    wait = 5 * 2100
    clear = bench.send(make_frame(rng, 200), 7, lead=wait)
    blanked = bench.send(make_frame(rng, 200), 2, lead=wait)
    await bench.drain()
    for item in (clear, blanked):
        bench.log.info(f"frame to LLID {item.llid} {item.decision.action}, Start "
                       f"{(item.start - item.ann_cycle) // 5} TQ after its announcement")
    bench.check(clear.decision.action == "clear" and blanked.decision.action == "blank",
                f"frames {clear.decision.action} and {blanked.decision.action}, clear and blank intended")
    bench.finish()
