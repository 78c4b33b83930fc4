# Encryption model known answers

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import crypt  # noqa: E402
from model.crypt import (BCAST_LLID, OP_DISABLE, OP_ENABLE, OP_REFUSED, OP_SWITCH,  # noqa: E402
                         OltCrypt, OnuCrypt)

# FIPS-197 Appendix C.1, AES-128
FIPS_KEY = bytes.fromhex("000102030405060708090a0b0c0d0e0f")
FIPS_PLAIN = bytes.fromhex("00112233445566778899aabbccddeeff")
FIPS_CIPHER = bytes.fromhex("69c4e0d86a7b0430d8cdb78070b4c55a")

# NIST SP 800-38A F.5.1, CTR-AES128.Encrypt
CTR_KEY = bytes.fromhex("2b7e151628aed2a6abf7158809cf4f3c")
CTR_COUNTER = 0xF0F1F2F3F4F5F6F7F8F9FAFBFCFDFEFF
CTR_OUTPUT = [
    "ec8cdf7398607cb0f2d21675ea9ea1e4",
    "362b7c3c6773516318a077d7fc5073ae",
    "6a2cc3787889374fbeb4c81b17ba6c44",
    "e89c399ff0f198c6d40a31db156cabfe",
]
CTR_PLAIN = [
    "6bc1bee22e409f96e93d7e117393172a",
    "ae2d8a571e03ac9c9eb76fac45af8e51",
    "30c81c46a35ce411e5fbc1191a0a52ef",
    "f69f2445df4f9b17ad2b417be66c3710",
]
CTR_CIPHER = [
    "874d6191b620e3261bef6864990db6ce",
    "9806f66b7970fdff8617187bb9fffdff",
    "5ae4df3edbd5d35e5b4f09020db03eab",
    "1e031dda2fbe03d1792170a0f3009cee",
]


def test_fips197_block():
    print("FIPS-197 C.1 through the model's AES")
    assert crypt.aes_block(FIPS_KEY, FIPS_PLAIN) == FIPS_CIPHER


@pytest.mark.parametrize("block", range(4))
def test_sp800_38a_ctr(block):
    counter = (CTR_COUNTER + block).to_bytes(16, "big")
    output = crypt.aes_block(CTR_KEY, counter)
    assert output.hex() == CTR_OUTPUT[block]
    cipher = bytes(a ^ b for a, b in zip(bytes.fromhex(CTR_PLAIN[block]), output))
    assert cipher.hex() == CTR_CIPHER[block]


def test_counter_block_layout():
    block = crypt.counter_block(0x12345678, 0x0ABC, 1, 0x0102)
    assert block.hex() == "12345678" "0abc" "01" "00000000000000" "0102"
    assert crypt.counter_block(0, BCAST_LLID, 0, 0)[4:6] == b"\x7f\xff"


def test_keystream_blocks():
    stream = crypt.keystream(FIPS_KEY, 7, 5, 0, 40)
    for j in range(3):
        expected = crypt.aes_block(FIPS_KEY, crypt.counter_block(7, 5, 0, j))
        assert stream[16 * j:16 * j + 16] == expected[:len(stream) - 16 * j]


def test_span_round_trip():
    frame = bytes(range(64))
    sealed = crypt.xor_span(frame, CTR_KEY, 1000, 3, 1)
    assert sealed[:12] == frame[:12]
    assert sealed[12:] != frame[12:]
    assert crypt.xor_span(sealed, CTR_KEY, 1000, 3, 1) == frame
    assert crypt.blank_span(frame) == frame[:12] + bytes(52)


def test_pre45():
    assert crypt.pre45_encode(crypt.CODE_CLEAR, 0x1555) == crypt.PRE45_CLEAR
    assert crypt.pre45_encode(crypt.CODE_KEY1, 0x12345) == 0xC000 | 0x2345
    assert crypt.pre45_code(0xD5D5) == crypt.CODE_KEY1


@pytest.mark.parametrize("iv_time, local_tq", [
    (0x13FF0, 0x14005), (0x14010, 0x13FF8), (0xFFFFFFF0, 0x5), (0x8, 0xFFFFFFF8),
    (100000, 100000 + 15359), (100000, 100000 - 1024), (0x7FFF1234, 0x7FFF1234),
])
def test_iv_rebuild(iv_time, local_tq):
    assert crypt.rebuild_iv(iv_time & 0x3FFF, local_tq) == iv_time


def test_iv_rebuild_window_edges():
    t = 50000
    assert crypt.rebuild_iv((t + 1024) & 0x3FFF, t) == t + 1024
    assert crypt.rebuild_iv((t + 1025) & 0x3FFF, t) == t + 1025 - (1 << 14)


def test_olt_refusals():
    model = OltCrypt(16)
    assert not model.command(3, OP_ENABLE, 0, 10)[0]
    assert not model.command(3, OP_SWITCH, 0, 10)[0]
    assert model.command(3, OP_DISABLE, 0, 10)[0]
    assert not model.command(17, OP_DISABLE, 0, 10)[0]
    assert not model.command(3, OP_REFUSED, 0, 10)[0]
    assert not model.key_write(2 * 17, FIPS_KEY)[0]
    assert model.key_write(2 * 16 + 1, FIPS_KEY)[0]
    assert model.key_write(6, FIPS_KEY)[0]
    assert model.command(3, OP_ENABLE, 0, 10)[0]
    assert not model.command(3, OP_ENABLE, 0, 10)[0]
    assert not model.key_write(6, FIPS_KEY)[0]
    assert not model.command(3, OP_SWITCH, 0, 10)[0]
    assert not model.command(3, OP_SWITCH, 1, 10)[0]
    assert model.key_write(7, CTR_KEY)[0]
    assert model.command(3, OP_SWITCH, 1, 20)[0]
    assert not model.write_lifetime(0)[0]
    assert not model.write_lifetime((1 << 31) + 1)[0]
    assert model.write_lifetime(1 << 31)[0]
    assert model.key_state(3) == 20 | (1 << 32) | (1 << 33)


def test_olt_expiry_and_fifo():
    model = OltCrypt(16)
    model.write_lifetime(100)
    for queue in range(10):
        model.key_write(2 * queue, bytes([queue] * 16))
        model.command(queue, OP_ENABLE, 0, 1000)
    assert model.announce(0, 1099).action == "encrypt"
    assert model.announce(0, 1100).action == "blank"
    model.sweep(1101)
    assert model.pushed == list(range(10))[:8]
    assert model.read_register(crypt.REG_EXP_LOST) == (True, 2)
    assert model.read_register(crypt.REG_EXPIRED) == (True, (1 << 31) | 0)
    model.key_write(1, bytes(16))
    model.command(0, OP_SWITCH, 1, 1200)
    assert model.announce(0, 1201).action == "encrypt"


def test_olt_unsigned_age():
    model = OltCrypt(16)
    model.key_write(0, FIPS_KEY)
    model.command(0, OP_ENABLE, 0, 0xFFFFFF00)
    assert model.announce(0, 0x7FFFFEFF).action == "encrypt"
    assert model.announce(0, 0x7FFFFF00).action == "blank"


def test_olt_one_announcement_per_tq():
    model = OltCrypt(16)
    times = [model.announce(1, tq).iv_time for tq in (10, 10, 11, 13, 13 + (1 << 31) + 5)]
    assert times == [10, 11, 12, 13, 13 + (1 << 31) + 5]


def test_olt_cancel():
    model = OltCrypt(16)

    # Cancel a taken announcement, its TQ stays used
    model.announce(1, 20, 0)
    taken = model.cancel(20, 3)
    assert taken.llid == 1 and taken.taken and taken.action == "cancelled"
    assert model.announce(2, 20, 4).iv_time == 21

    # Cancel one held for its TQ, which frees the TQ
    model.announce(3, 21, 2)
    held = model.cancel(21, 2)
    assert held.iv_time == 22 and held.taken is False
    assert model.announce(4, 22, 0).iv_time == 22

    # A cancel acting in the clock that takes the held one wins and frees the TQ
    model.announce(5, 22, 1)
    met = model.cancel(22, 4)
    assert met.taken is False and met.met_take
    assert model.announce(8, 23, 1).iv_time == 23

    # An announcement in the clock of the cancel waits a clock
    model.announce(6, 30, 0)
    model.cancel(31, 4)
    assert model.announce(7, 31, 4).iv_time == 32
    assert model.cancel(33, 0).llid == 7

    # A cancel long after the take leaves that TQ used, and the frame announced again takes its own
    model.announce(9, 40, 1)
    late = model.cancel(900, 2)
    assert late.llid == 9 and late.taken and late.action == "cancelled"
    assert model.announce(9, 900, 3).iv_time == 900


def test_olt_retire():
    model = OltCrypt(16)
    model.key_write(8, FIPS_KEY)
    model.key_write(9, FIPS_KEY)
    model.command(4, OP_ENABLE, 0, 5)
    model.retire(4)
    assert model.key_state(4) == 0
    assert model.announce(4, 50).action == "clear"


def test_onu_rules():
    model = OnuCrypt()
    frame = bytes(range(80))
    assert model.receive(frame, 0x00D5, 0, 3, 100).action == "pass"
    model.write_register(crypt.REG_ONU_CTRL, 0x1 | 0x2)
    for word in range(4):
        model.write_register(crypt.REG_ONU_KEYS + word, int.from_bytes(FIPS_KEY[4 * word:4 * word + 4], "big"))
    assert bytes(model.keys[("unicast", 0)]) == FIPS_KEY
    sealed = crypt.xor_span(frame, FIPS_KEY, 0x13FF0, 3, 0)
    got = model.receive(sealed, crypt.pre45_encode(crypt.CODE_KEY0, 0x13FF0), 0, 3, 0x14005)
    assert (got.action, got.frame, got.irq) == ("decrypt", frame, True)
    assert model.read_register(crypt.REG_ONU_LAST) == (True, 0x2)
    assert model.receive(sealed, crypt.pre45_encode(crypt.CODE_KEY1, 5), 0, 3, 6).action == "discard"
    assert model.receive(sealed, 0x0000, 0, 3, 6).action == "discard"
    assert model.receive(sealed, crypt.pre45_encode(crypt.CODE_KEY0, 5), 1, BCAST_LLID, 6).action == "discard"
    assert model.receive(sealed, 0x4000, 0, 3, 6).action == "pass"
    model.deregister()
    assert model.read_register(crypt.REG_ONU_CTRL) == (True, 0x1)
