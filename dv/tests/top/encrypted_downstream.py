# Encrypted downstream helpers

from env.cipher import CryptScoreboard, OltKeys, TimeBase
from env.responder import register_quick
from model import crypt as model
from model.gep_model import frames, rs

DSS_UNIT = 4
SHAPING_TABLE = 0
POLL_ONLY = 1
HOST_DA = bytes.fromhex("0180c2000002")
HOST_SA = bytes.fromhex("020e000000aa")
OAM_SUBTYPE = 0x03


def line_kind(line):
    """data, host, mpcp or cut, from the key code and the EtherType."""
    if line.error:
        return "cut"
    if len(line.data) < 7 + 16 or line.data[3] >> 6 != model.CODE_CLEAR:
        return "data"
    kind = frames.classify(line.body[:-4])
    if kind == "data":
        return "data"
    return "host" if kind == "slow" else "mpcp"


def line_llid(line):
    return ((line.data[4] & 0x7F) << 8) | line.data[5]


def line_kinds(bench, mark):
    """Kinds of the frames on the line since mark."""
    return [line_kind(line) for line in bench.xgmii_tx.frames[mark:]]


def check_whole(bench, lines, what):
    cut = [line.start_cycle for line in lines if line_kind(line) == "cut"]
    bench.check(not cut, f"{what}: frames cut on the line at clocks {cut}")


class HostQueue:
    """Frames written to the host transmit queue, in TXQ_SEND order."""

    def __init__(self, bench):
        self.bench = bench
        self.sent = []
        self.number = 0

    def build(self, length):
        self.number += 1
        head = HOST_DA + HOST_SA + frames.ETHERTYPE_SLOW.to_bytes(2, "big")
        head += bytes([OAM_SUBTYPE]) + self.number.to_bytes(4, "big")
        return head + bytes(self.bench.rng.getrandbits(8) for _ in range(length - len(head)))

    async def write(self, name, data, what):
        """One register write; returns True when it ended without PSLVERR."""
        bench = self.bench
        result = await bench.apb.access(bench.regs.address(name), write=True, data=data)
        return bench.check(result is not None and not result.error, f"{what}: {result}")

    async def load(self, body):
        """Write the words of one frame to TXQ_DATA, byte 0 in bits 7:0."""
        padded = body + bytes(-len(body) % 4)
        for offset in range(0, len(padded), 4):
            word = int.from_bytes(padded[offset:offset + 4], "little")
            await self.write("TXQ_DATA", word,
                             f"TXQ_DATA word {offset // 4} of host frame {self.number}")

    async def send(self, llid, body):
        """Send the loaded frame; returns the clock at which TXQ_SEND was answered."""
        bench = self.bench
        await self.write("TXQ_SEND", (llid << 16) | len(body),
                         f"TXQ_SEND of a {len(body)}-byte host frame")
        self.sent.append((llid, body))
        bench.say(f"host frame {len(self.sent)} of {len(body)} bytes queued for LLID {llid}")
        return bench.cycle

    async def load_and_send(self, llid, length):
        body = self.build(length)
        await self.load(body)
        return await self.send(llid, body)

    def check(self, lines):
        """Host frames leave clear, whole and in TXQ_SEND order; returns how many left."""
        bench = self.bench
        seen = [line for line in lines if line_kind(line) == "host"]
        bench.check(len(seen) == len(self.sent),
                    f"{len(seen)} host frames on the line, {len(self.sent)} queued")
        for number, (line, (llid, body)) in enumerate(zip(seen, self.sent), 1):
            bench.check(line.body == frames.wire_frame(body),
                        f"host frame {number} at clock {line.start_cycle} differs from the "
                        "frame written to TXQ_DATA")
            mode = line.data[4] >> 7
            bench.check(line_llid(line) == llid and mode == rs.transmit_mode(rs.OLT, llid),
                        f"host frame {number} carries mode {mode} and LLID "
                        f"{line_llid(line):#x}, LLID {llid:#x} expected")
        return len(seen)


class Setup:
    def __init__(self, responder, llids, keys, board, ratio):
        self.responder = responder
        self.llids = llids
        self.llid = llids[0]
        self.keys = keys
        self.board = board
        self.ratio = ratio


async def quiet_line(bench, limit=60000, idle_words=600):
    await bench.wait_for(lambda: bench.xgmii_tx.frame is None and bench.need_ingress().idle()
                         and bench.xgmii_tx.idle_words > idle_words, limit, "a quiet line")


async def set_ratio(bench, ratio):
    """Clear the accumulator, then program the ratio, with the line quiet."""
    await bench.write("MAC_IPG_NUM", 0)
    await bench.write("MAC_IPG_DEN", ratio[1])
    await bench.write("MAC_IPG_NUM", ratio[0])


async def prepare(bench, ratio, links=1, poll=False, quantum=None, lead_tq=None):
    """Register links, key the first one and program the ratio with the line quiet."""
    time = TimeBase(bench)
    responder, llids = await register_quick(bench, links)
    await bench.write("CTRL", 0, unit="dba")
    await bench.clocks(1000)
    await quiet_line(bench)
    if time.tq is None:
        await time.read()
    keys = OltKeys(bench, time)
    limit = model.longest_delay_tq(*ratio)
    board = CryptScoreboard(bench, keys, time, lead_limit=limit)
    await keys.install(llids[0], 0)

    # Program the scheduler, the ratio and the allocator
    if quantum is not None:
        await bench.table(DSS_UNIT, SHAPING_TABLE, llids[0], write=True, data=quantum)
    await set_ratio(bench, ratio)
    if lead_tq is not None:
        await bench.write("LEAD_TQ", lead_tq, unit="usched")
    if poll:
        await bench.write("CTRL", POLL_ONLY, unit="dba")
    bench.say(f"LLID {llids[0]} keyed, ratio {ratio[0]}/{ratio[1]}, IV lead limit {limit} TQ, "
              f"polling {'on' if poll else 'off'}")
    return Setup(responder, llids, keys, board, ratio)


async def prepare_with_host(bench, ratio, length, **options):
    """Prepare one keyed link and load a host frame of length bytes, not yet sent."""
    setup = await prepare(bench, ratio, **options)
    hosts = HostQueue(bench)
    host = hosts.build(length)
    await hosts.load(host)
    return setup, hosts, host
