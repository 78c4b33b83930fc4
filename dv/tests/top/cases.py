# Test inputs kept in the cases folder

from pathlib import Path

from model.gep_model import frames, rs

CASES = Path(__file__).resolve().parents[1] / "cases"


def sld_patterns():
    """Rows of the SLD pattern table: (case, outcome, tokens)."""
    rows = []
    for raw in (CASES / "sld_patterns.txt").read_text().splitlines():
        line = raw.split("#")[0].split()
        if line:
            rows.append((line[0], line[1], line[2:]))
    return rows


def build_sld_line(tokens, mode, llid, frame_body):
    """Line bytes of one pattern followed by the frame, and the frame the MAC takes.

    frame_body runs from the DA to the end of the payload. When the pattern
    puts 0xD5 in byte 4 after the SLD, the MAC takes byte 4 as the SFD, so the
    FCS is computed over the frame that starts at byte 5."""
    head = []
    for token in tokens:
        if token == "LL":
            head.append(None)
        elif token == "CC":
            head.append("crc")
        else:
            head.append(int(token, 16))
    fields = [index for index, value in enumerate(head) if value is None]
    head[fields[0]] = ((mode & 1) << 7) | ((llid >> 8) & 0x7F)
    head[fields[1]] = llid & 0xFF
    crc_at = head.index("crc")
    head[crc_at] = rs.crc8(bytes(head[crc_at - 5:crc_at]))
    head = bytes(head)

    # Restore the preamble as the receive rule does, to find the MAC's frame
    result = rs.RsReceiver(rs.OLT).receive(head[1:] + frames.pad(frame_body))
    padded = frames.pad(frame_body)
    mac_body = padded
    if result.outcome == rs.ACCEPT:
        start = rs.mac_frame_start(result.restored)
        mac_body = result.restored[start:] + padded
    return head + padded + frames.fcs(mac_body), mac_body, result
