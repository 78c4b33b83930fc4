# EPON capture files and the dissector check

import shutil
import struct
import subprocess
from pathlib import Path

LINKTYPE_EPON = 259
TSHARK_OPTIONS = ["-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE"]


class PcapWriter:
    """Classic pcap with the EPON link type, records from the SLD through the FCS."""

    def __init__(self, path, clock_ns=3.2):
        self.path = Path(path)
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.clock_ns = clock_ns
        self.count = 0
        self.file = open(self.path, "wb")
        self.file.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, LINKTYPE_EPON))

    def write(self, line_bytes, cycle=0):
        """Write one frame given as the line bytes from byte 3 (the SLD) on."""
        nanoseconds = int(cycle * self.clock_ns)
        seconds, rest = divmod(nanoseconds, 1_000_000_000)
        data = bytes(line_bytes)
        self.file.write(struct.pack("<IIII", seconds, rest // 1000, len(data), len(data)))
        self.file.write(data)
        self.count += 1

    def close(self):
        self.file.close()


class DissectorError(AssertionError):
    pass


def tshark_check(path, expected_frames, fcs_of=None):
    """Run the EPON dissector over a capture and return its per-frame fields.

    Fails when tshark or its EPON dissector is missing, when the frame count
    differs, or when any CRC-8 or FCS is reported bad. fcs_of, when given,
    names the frames whose FCS is checked, because an encrypted FCS is not."""
    tshark = shutil.which("tshark")
    if tshark is None:
        raise DissectorError("tshark is not installed, so the CRC-8 cannot be checked")
    protocols = subprocess.run([tshark, "-G", "protocols"], capture_output=True, text=True)
    if "\tepon\t" not in protocols.stdout:
        raise DissectorError("tshark has no EPON dissector")
    fields = ["epon.mode", "epon.llid", "epon.checksum", "epon.checksum.status",
              "eth.fcs.status", "epon.sld_bad.expert"]
    cmd = [tshark, "-r", str(path), *TSHARK_OPTIONS, "-T", "fields", "-E", "separator=,"]
    for field in fields:
        cmd += ["-e", field]
    run = subprocess.run(cmd, capture_output=True, text=True)
    if run.returncode != 0:
        raise DissectorError(f"tshark failed: {run.stderr.strip()}")
    rows = [line.split(",") for line in run.stdout.splitlines() if line.strip()]
    if len(rows) != expected_frames:
        raise DissectorError(f"tshark decoded {len(rows)} frames, {expected_frames} written")
    decoded = []
    for number, row in enumerate(rows, 1):
        mode, llid, checksum, status, fcs_status, sld_bad = (row + [""] * 6)[:6]
        if status != "1":
            raise DissectorError(f"frame {number}: EPON CRC-8 {checksum} reported bad "
                                 f"(status {status or 'missing'})")
        if fcs_status != "1" and (fcs_of is None or fcs_of[number - 1]):
            raise DissectorError(f"frame {number}: FCS reported bad (status {fcs_status})")
        if sld_bad:
            raise DissectorError(f"frame {number}: dissector found no SLD")
        decoded.append((1 if mode == "True" else 0, int(llid, 0)))
    return decoded
