"""Framing test helpers."""

from cases import build_sld_line, sld_patterns
from env.bench import BROADCAST_LLID
from env.cover import cover
from env.pcap import DissectorError, tshark_check
from model.gep_model import frames


async def run_sld_cases(bench, label):
    """Send every SLD pattern; returns the discards expected and each (case, outcome, model result)."""
    discards = 0
    results = []
    for case, outcome, tokens in sld_patterns():
        frame = frames.data_frame(bench.rng.randint(60, 300), bench.rng, BROADCAST_LLID,
                                  ord(case))
        line, mac_body, result = build_sld_line(tokens, 1, BROADCAST_LLID, frame)
        results.append((case, outcome, result))
        bench.say(f"{label} case {case}: {line[:8].hex(' ')} expecting {outcome}")
        ok = await bench.expect_upstream(line, mac_body if outcome == "accept" else None,
                                         BROADCAST_LLID, what=f"{label} case {case}")
        cover(f"{'onu' if label.startswith('ONU') else 'olt'}_sld_case_{case}", ok)
        discards += outcome == "discard"
    return discards, results


async def check_discards(bench, name, discards):
    counted = await bench.counter(name)
    bench.check(counted == discards, f"{name} reads {counted}, {discards} discards expected")


def check_dissector(bench, pcap, model_rows):
    """Decode the capture with the EPON dissector and compare mode and LLID with the model."""
    try:
        decoded = tshark_check(pcap.path, pcap.count)
        bench.check(decoded == model_rows, "dissector mode and LLID differ from the model")
        bench.say(f"tshark checked {len(decoded)} CRC-8 values")
    except DissectorError as error:
        bench.check(False, f"tshark: {error}")
