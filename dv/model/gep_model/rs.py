# Reconciliation sublayer model

from dataclasses import dataclass

START = 0xFB
TERMINATE = 0xFD
ERROR = 0xFE
IDLE = 0x07
PREAMBLE = 0x55
SLD = 0xD5
SFD = 0xD5
BROADCAST_LLID = 0x7FFF

OLT = "olt"
ONU = "onu"

ACCEPT = "accept"
SLD_DISCARD = "sld"
CRC8_DISCARD = "crc8"
LLID_REJECT = "llid"


def crc8(data):
    """CRC-8 with G(x) = x^8 + x^2 + x + 1, cleared, bits in line order."""
    crc = 0
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0xE0 if crc & 1 else crc >> 1
    return crc


def transmit_mode(variant, llid):
    """Mode bit a build sends with an LLID."""
    if variant == ONU:
        return 0
    return 1 if llid == BROADCAST_LLID else 0


def preamble(mode, llid, lead=PREAMBLE):
    """Eight preamble bytes as the line carries them, byte 1 first."""
    body = bytearray([lead, PREAMBLE, SLD, PREAMBLE, PREAMBLE,
                      ((mode & 1) << 7) | ((llid >> 8) & 0x7F), llid & 0xFF, 0])
    body[7] = crc8(body[2:7])
    return bytes(body)


def xgmii_preamble(mode, llid):
    """Preamble with the Start character in byte 1."""
    return preamble(mode, llid, lead=START)


@dataclass
class RxResult:
    outcome: str
    mode: int = 0
    llid: int = 0
    realigned: bool = False
    frame: bytes = b""          # bytes after the restored SFD, up to the end
    restored: bytes = b""       # the eight preamble bytes as gep_mac sees them


class RsReceiver:
    """Accept and discard rules of the receive side, one build."""

    def __init__(self, variant, llids=512, enabled=(), onu_llid=BROADCAST_LLID,
                 onu_registered=False):
        self.variant = variant
        self.llids = llids
        self.enabled = set(enabled)
        self.onu_llid = onu_llid
        self.onu_registered = onu_registered

    def accepts(self, mode, llid):
        if self.variant == OLT:
            if llid == BROADCAST_LLID:
                return True
            return llid < self.llids and llid in self.enabled
        own = self.onu_registered and llid == self.onu_llid
        if mode == 0:
            return own
        return llid == BROADCAST_LLID or not own

    def receive(self, line, controls=None):
        """Classify one frame; line holds the bytes from byte 2 on (after Start)."""
        line = bytes(line)
        controls = controls or [False] * len(line)

        # Find the SLD
        if len(line) >= 7 and line[1] == SLD:
            shift = 0
        elif len(line) >= 6 and line[0] == SLD:
            shift = 1
        else:
            return RxResult(SLD_DISCARD)
        head = 7 - shift
        if any(controls[:head]):
            return RxResult(SLD_DISCARD)

        # Check the CRC-8 over the SLD and the four bytes after it
        sld_at = 1 - shift
        covered = line[sld_at:sld_at + 5]
        if crc8(covered) != line[sld_at + 5]:
            return RxResult(CRC8_DISCARD)
        mode = covered[3] >> 7
        llid = ((covered[3] & 0x7F) << 8) | covered[4]

        # Restore the preamble
        if shift:
            second = PREAMBLE
            between = line[1:3]
        else:
            second = line[0]
            between = line[2:4]
        restored = bytes([START, second, PREAMBLE]) + between + bytes([PREAMBLE, PREAMBLE, SFD])
        frame = line[head:]
        outcome = ACCEPT if self.accepts(mode, llid) else LLID_REJECT
        return RxResult(outcome, mode, llid, bool(shift), frame, restored)


def mac_frame_start(restored):
    """Offset of the DA in a restored preamble: after byte 4 when it holds the
    SFD (the suite's SLD case h), else after byte 8."""
    return 4 if restored[3] == SFD else 8
