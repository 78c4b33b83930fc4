"""Unit tests of gep_crypt in the ONU build."""

import cocotb

from crypt_env import ERROR, FIPS_KEY, Access, OnuBench, make_frame, val
from model import crypt
from model.crypt import BCAST_LLID, REG_ONU_CTRL, REG_ONU_KEYS, REG_ONU_LAST, REG_STATUS

OWN_LLID = 0x0023
KEYS = {
    ("unicast", 0): FIPS_KEY,
    ("unicast", 1): bytes.fromhex("2b7e151628aed2a6abf7158809cf4f3c"),
    ("broadcast", 0): bytes(range(0xA0, 0xB0)),
    ("broadcast", 1): bytes(range(0x10, 0x100, 0x10)) + b"\x01",
}
ALL_ENABLES = 0x1F


async def bench_up(dut, tq=0x1000, watchdog=200000):
    bench = OnuBench(dut, tq)
    await bench.start(watchdog_cycles=watchdog)
    return bench


async def install_keys(bench, ctrl=ALL_ENABLES):
    for (key_class, index), key in KEYS.items():
        await bench.set_key(key_class, index, key)
    await bench.reg_write(REG_ONU_CTRL, ctrl, expect_err=False)


def sealed(frame, key_class, index, iv_time, llid):
    """The frame as the OLT sends it, from the model."""
    return crypt.xor_span(frame, KEYS[(key_class, index)], iv_time, llid, index)


def encrypted_frame(bench, length, key_class, index, iv_offset=-40, llid=None):
    """An encrypted frame with its preamble code, IV time a little before the local time."""
    llid = llid if llid is not None else (OWN_LLID if key_class == "unicast" else BCAST_LLID)
    mode = 0 if key_class == "unicast" else 1
    iv_time = (bench.tq + iv_offset) % crypt.TIME_MOD
    plain = make_frame(bench.rng, length)
    pre45 = crypt.pre45_encode(crypt.CODE_KEY0 + index, iv_time)
    return plain, sealed(plain, key_class, index, iv_time, llid), llid, mode, pre45


@cocotb.test()
async def test_crypt_onu_decrypt_off(dut):
    """With decryption off, bytes 4 and 5 of any value and every frame pass unaltered."""
    bench = await bench_up(dut)
    rng = bench.rng
    bench.check(val(dut.decrypt_en) == 0, "decrypt_en set after reset")
    for index in (REG_STATUS, REG_ONU_CTRL, REG_ONU_LAST):
        await bench.reg_read(index, expect_err=False)
    await install_keys(bench, ctrl=ALL_ENABLES & ~1)
    for index in range(REG_ONU_KEYS, REG_ONU_KEYS + 16, 5):
        await bench.reg_read(index, expect_err=False)
    bench.check(val(dut.decrypt_en) == 0, "decrypt_en set with CTRL bit 0 clear")
    for pre45 in (0x5555, 0xD5D5, 0x0000, 0x00D5, 0xD500, 0x8001, 0xFFFF, 0x4000):
        for mode, llid in ((0, OWN_LLID), (1, BCAST_LLID)):
            bench.send(make_frame(rng, rng.randint(64, 300)), llid, mode, pre45)
    for _ in range(40):
        bench.send(make_frame(rng, rng.randint(64, 1518)), rng.choice([OWN_LLID, BCAST_LLID, 7]),
                   rng.randrange(2), rng.randrange(1 << 16))
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_crypt_onu_codes(dut):
    """Each code in both classes, disabled keys, the reserved code and a wrong key."""
    bench = await bench_up(dut)
    rng = bench.rng
    await install_keys(bench)
    bench.check(val(dut.decrypt_en) == 1, "decrypt_en clear with CTRL bit 0 set")

    bench.log.info("every key of both classes, back to back")
    for _ in range(60):
        key_class = rng.choice(["unicast", "broadcast"])
        plain, frame, llid, mode, pre45 = encrypted_frame(bench, rng.randint(64, 1518), key_class,
                                                          rng.randrange(2), -rng.randint(5, 900))
        item = bench.send(frame, llid, mode, pre45, realigned=rng.random() < 0.2)
        item.plain = plain
    bench.log.info("clear frames with code 01, reserved code, a multicast LLID")
    for pre45 in (0x5555, 0x4000, 0x7FFF, 0x6ABC):
        bench.send(make_frame(rng, 100), OWN_LLID, 0, pre45)
    for pre45 in (0x0000, 0x2D55, 0x3FFF):
        bench.send(make_frame(rng, 100), OWN_LLID, 0, pre45)
    plain, frame, _, _, pre45 = encrypted_frame(bench, 200, "broadcast", 1, llid=0x0456)
    bench.send(frame, 0x0456, 1, pre45).plain = plain
    bench.log.info("a rejected frame is passed whatever its code")
    bench.send(make_frame(rng, 100), 0x0456, 0, 0x0000, rejected=True)
    await bench.drain()

    bench.log.info("disabled keys: unicast 1 and broadcast 0")
    await bench.reg_write(REG_ONU_CTRL, 0x1 | 0x2 | 0x10, expect_err=False)
    for key_class, index in KEYS:
        for _ in range(3):
            plain, frame, llid, mode, pre45 = encrypted_frame(bench, rng.randint(64, 400), key_class, index)
            bench.send(frame, llid, mode, pre45).plain = plain

    bench.log.info("a wrong key: the frame is passed with a bad FCS")
    plain = make_frame(rng, 300)
    iv_time = (bench.tq - 30) % crypt.TIME_MOD
    wrong = crypt.xor_span(plain, bytes(16), iv_time, OWN_LLID, 0)
    wrong_item = bench.send(wrong, OWN_LLID, 0, crypt.pre45_encode(crypt.CODE_KEY0, iv_time))
    await bench.drain()

    for item in bench.frames:
        if hasattr(item, "plain") and item.decision.action == "decrypt":
            bench.check(item.decision.frame == item.plain, "model did not recover a plaintext")
    out = wrong_item.decision.frame
    bench.check(out != plain and not crypt.fcs_ok(out), "wrong-key frame kept a good FCS")
    bench.finish()


@cocotb.test()
async def test_crypt_onu_iv_rebuild(dut):
    """IV times rebuilt across a 2^14 boundary and across the 2^32 wrap."""
    cases = [
        (0x00014000 + 60, -100),
        (0x00014000 - 100, +150),
        (0x00000000 + 40, -90),
        (0xFFFFFFFF - 60, +120),
        (0x00028000 + 15000, -15000),
        (0x0003C000 + 5, +1000),
    ]
    bench = await bench_up(dut, tq=cases[0][0])
    await install_keys(bench)
    for tq, offset in cases:
        await bench.drain(extra=4)
        bench.set_time(tq)
        await bench.clocks(3)
        for _ in range(4):
            key_class = bench.rng.choice(["unicast", "broadcast"])
            plain, frame, llid, mode, pre45 = encrypted_frame(bench, 128, key_class,
                                                              bench.rng.randrange(2), offset)
            item = bench.send(frame, llid, mode, pre45)
            item.plain = plain
        await bench.drain()
        last = bench.frames[-1]
        bench.log.info(f"local TQ {tq:#010x}: IV {last.decision.iv_time:#010x} from carried "
                       f"{last.pre45 & 0x3FFF:#06x}")
        for item in bench.frames[-4:]:
            bench.check(item.decision.frame == item.plain, f"model rebuilt IV {item.decision.iv_time:#x}")
    bench.finish()


@cocotb.test()
async def test_crypt_onu_last_index(dut):
    """Last index of each class and the interrupt when it changes."""
    bench = await bench_up(dut)
    await install_keys(bench)
    sequence = [("unicast", 0), ("unicast", 0), ("unicast", 1), ("broadcast", 1), ("unicast", 1),
                ("broadcast", 1), ("broadcast", 0), ("unicast", 0), ("broadcast", 0)]
    await bench.reg_read(REG_ONU_LAST, expect_err=False)
    for key_class, index in sequence:
        plain, frame, llid, mode, pre45 = encrypted_frame(bench, 90, key_class, index)
        bench.send(frame, llid, mode, pre45).plain = plain
        await bench.drain(extra=20)
        await bench.reg_read(REG_ONU_LAST, expect_err=False)
    bench.finish()


@cocotb.test()
async def test_crypt_onu_deregister(dut):
    """Deregistration clears both unicast enables and leaves the broadcast keys."""
    bench = await bench_up(dut)
    await install_keys(bench)
    for key_class in ("unicast", "broadcast"):
        plain, frame, llid, mode, pre45 = encrypted_frame(bench, 100, key_class, 0)
        bench.send(frame, llid, mode, pre45).plain = plain
    await bench.drain()

    dut.registered.value = 0
    bench.model.deregister()
    await bench.clocks(8)
    await bench.reg_read(REG_ONU_CTRL, expect_err=False)
    for key_class, index in KEYS:
        plain, frame, llid, mode, pre45 = encrypted_frame(bench, 100, key_class, index)
        bench.send(frame, llid, mode, pre45).plain = plain
    await bench.drain()
    dut.registered.value = 1
    await bench.clocks(8)
    await bench.reg_read(REG_ONU_CTRL, expect_err=False)
    bench.finish()


@cocotb.test()
async def test_crypt_onu_reset(dut):
    """A core reset clears every key and register, and an access right after it is answered."""
    bench = await bench_up(dut)
    await install_keys(bench)
    plain, frame, llid, mode, pre45 = encrypted_frame(bench, 100, "unicast", 1)
    bench.send(frame, llid, mode, pre45)
    await bench.drain()

    bench.model.reset()
    first = Access(REG_ONU_CTRL, False, 0, None)
    first.after_reset = True
    await bench.core_reset(clocks=3, first=first)
    await bench.wait_for(lambda: bench.current is None, 40, "the first access after reset")
    bench.check(first.err is not None, "first access after reset never answered")
    if not first.err:
        bench.check(first.rdata & 0xFFFFFFFF == 0, f"CRYPT_ONU_CTRL {first.rdata:#x} after reset")
    bench.check(val(dut.decrypt_en) == 0, "decrypt_en set after the core reset")
    for index in (REG_STATUS, REG_ONU_CTRL, REG_ONU_LAST):
        await bench.reg_read(index, expect_err=False)
    await bench.reg_write(REG_ONU_CTRL, 0x1 | 0x4, expect_err=False)
    plain, frame, llid, mode, pre45 = encrypted_frame(bench, 100, "unicast", 1)
    bench.send(frame, llid, mode, pre45)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_crypt_onu_ctrl_race(dut):
    """Key enables written around the Start word of a frame that needs them."""
    bench = await bench_up(dut)
    await install_keys(bench)
    plain, frame, llid, mode, pre45 = encrypted_frame(bench, 100, "unicast", 0)
    bench.send(frame, llid, mode, pre45).plain = plain
    await bench.drain()
    for offset in range(-12, 9):
        ctrl = bench.model.ctrl ^ 0x2
        plain, frame, llid, mode, pre45 = encrypted_frame(bench, 200, "unicast", 0)
        bench.next_free = bench.cycle + 40
        item = bench.send(frame, llid, mode, pre45)
        await bench.wait_for(lambda: bench.cycle >= item.start + offset - 1, 100, "the write slot")
        request = await bench.reg_write(REG_ONU_CTRL, ctrl, expect_err=False)
        await bench.drain()
        answered = request.start + request.cycles - item.start
        bench.log.info(f"CTRL write answered {answered:+d} clocks from the Start word: frame "
                       f"{item.decision.action} with unicast key 0 "
                       f"{'enabled' if ctrl & 0x2 else 'disabled'} by the write")
    bench.finish()


@cocotb.test()
async def test_crypt_onu_line_errors(dut):
    """Encrypted frames that a line error ends early, and the frames behind them."""
    bench = await bench_up(dut)
    rng = bench.rng
    await install_keys(bench)
    for index in range(60):
        key_class = rng.choice(["unicast", "broadcast"])
        plain, frame, llid, mode, pre45 = encrypted_frame(bench, rng.randint(64, 600), key_class,
                                                          rng.randrange(2), -rng.randint(5, 300))
        if index % 3 == 0:
            # gep_rs passes the frame up to the first control character, here an Error
            cut = rng.randint(4, len(frame) - 1)
            item = bench.send(frame[:cut], llid, mode, pre45, end=(ERROR,), gap_bytes=16)
        else:
            item = bench.send(frame, llid, mode, pre45)
            item.plain = plain
        if index < 4:
            bench.log.info(f"frame {index} to LLID {llid:#x}: {len(item.frame)} bytes from cycle "
                           f"{item.start}{', cut by an Error' if index % 3 == 0 else ''}")
    await bench.drain()
    for item in bench.frames:
        if hasattr(item, "plain"):
            bench.check(item.decision.frame == item.plain, "model did not recover a plaintext")
    bench.finish()
