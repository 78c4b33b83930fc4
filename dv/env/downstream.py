# Downstream scoreboard

from model import crypt
from model.gep_model import frames, ipg, rs

ERROR_CHARACTER = 0xFE

# One scheduling decision, counted at the pins, with the fixed delay of
# gep_crypt on the transmit path
DECISION_CLOCKS = 21 + crypt.CRYPT_TX_LATENCY


class Downstream:
    """Matches XGMII transmit frames with the frames given to the ingress."""

    def __init__(self, bench, ipg_num=0, ipg_den=1):
        self.bench = bench
        self.ipg_num = ipg_num
        self.ipg_den = ipg_den
        self.sent = {}          # (llid, sequence) -> body
        self.order = {}         # llid -> sequences in ingress order
        self.sequence = 0

    def next_frame(self, llid, length):
        self.sequence += 1
        body = frames.data_frame(length, self.bench.rng, llid, self.sequence)
        self.sent[(llid & 0xFFFF, self.sequence)] = body
        self.order.setdefault(llid, []).append(self.sequence)
        return body

    async def send(self, llid, length):
        body = self.next_frame(llid, length)
        await self.bench.send(body, llid)
        return body

    @staticmethod
    def expected_line(body, llid):
        mode = rs.transmit_mode(rs.OLT, llid)
        return rs.xgmii_preamble(mode, llid)[1:] + frames.wire_frame(body)

    def check(self, lines=None, exact_gaps=None, allow_underrun=False):
        """Check every data frame byte for byte, per-LLID order and the gaps.

        exact_gaps maps a frame's tag to the clock of its first ingress beat.
        A frame that was queued at least one scheduling decision (21 clocks,
        and the fixed delay of gep_crypt) before it could start must follow the previous frame with exactly the
        stretched gap. Returns (complete, cut, missing) tag lists."""
        bench = self.bench
        lines = bench.xgmii_tx.frames if lines is None else lines
        stretch = ipg.IpgStretch(self.ipg_num, self.ipg_den)
        complete, cut, seen_order = [], [], {}
        previous_extra = None
        previous_end = None
        for index, line in enumerate(lines):
            # Check the gap left after the previous frame
            least = None
            if previous_extra is not None:
                least = ipg.MIN_IDLE_WORDS + previous_extra
                bench.check(line.idle_before >= least,
                            f"frame at cycle {line.start_cycle}: {line.idle_before} idle words "
                            f"before it, at least {least} expected")
            earliest = previous_end + least + 1 if least is not None else None
            previous_end = line.end_cycle

            # Work out the length the stretch counts
            underrun = line.error and line.ended_by == ERROR_CHARACTER
            length = ipg.underrun_length((len(line.data) - 7) // 4) if underrun \
                else len(line.data) - 7
            previous_extra = stretch.after_frame(length)

            # Match the frame with its source, by its tag or, when an underrun
            # cut it before the tag, as the next frame of its LLID
            body = line.body if underrun else line.body[:-4]
            short = underrun and len(body) < 20
            if not short and frames.classify(body) != "data":
                continue
            tag = None if short else frames.frame_tag(body)
            if tag is None and underrun:
                llid = rs.RsReceiver(rs.OLT).receive(line.data).llid
                done = seen_order.get(llid & 0xFFFF, [])
                later = [number for number in self.order.get(llid, [])
                         if not done or number > done[-1]]
                tag = (llid & 0xFFFF, later[0]) if later else None
            expected = self.sent.get(tag) if tag else None
            if expected is None:
                bench.check(False, f"frame at cycle {line.start_cycle} matches nothing sent "
                                   f"(tag {tag})")
                continue
            llid = tag[0]
            queued = (exact_gaps or {}).get(tag)
            if earliest is not None and queued is not None \
                    and queued <= earliest - DECISION_CLOCKS:
                bench.check(line.idle_before == least,
                            f"frame {tag} at cycle {line.start_cycle}: {line.idle_before} idle "
                            f"words although queued since cycle {queued}, {least} expected")
            model = self.expected_line(expected, llid)
            if underrun:
                bench.check(allow_underrun, f"frame {tag} cut by an underrun")
                bench.check(bytes(line.data) == model[:len(line.data)],
                            f"frame {tag}: bytes before the Error character differ")
                cut.append(tag)
            else:
                bench.check(not line.error, f"frame {tag} ended without a Terminate")
                bench.check(bytes(line.data) == model,
                            f"frame {tag}: line bytes differ from the model "
                            f"(first difference at byte {first_difference(line.data, model)})")
                complete.append(tag)
            seen_order.setdefault(tag[0], []).append(tag[1])
        for llid, sequences in seen_order.items():
            bench.check(sequences == sorted(sequences), f"LLID {llid:#x}: frames out of order")
        missing = [tag for tag in self.sent if tag not in complete and tag not in cut]
        return complete, cut, missing


def first_difference(seen, expected):
    for index, (left, right) in enumerate(zip(seen, expected)):
        if left != right:
            return index + 1
    return min(len(seen), len(expected)) + 1
