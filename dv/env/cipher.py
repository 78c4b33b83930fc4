# Encryption helpers for the top-level tests

from dataclasses import dataclass

from env.bench import BROADCAST_LLID
from env.pcap import PcapWriter, tshark_check
from model import crypt as model
from model.gep_model import frames, rs

CRYPT_UNIT = 12
KEY_TABLE = 0
STATE_TABLE = 1
IRQ_CRYPT = 16
TQ_CLOCKS = 5
DA_OFFSET = 2
TIME_MOD = 1 << 32
IV_LEAD_LIMIT = 2048
ERROR_CHARACTER = 0xFE

# ONU key registers, four words each from these offsets
ONU_KEY_OFFSETS = {("unicast", 0): 0x010, ("unicast", 1): 0x020,
                   ("broadcast", 0): 0x030, ("broadcast", 1): 0x040}


def new_key(rng):
    return bytes(rng.getrandbits(8) for _ in range(16))


def command_word(queue, op, slot=0):
    return (queue & 0x3FF) | ((op & 3) << 16) | ((slot & 1) << 20)


def key_state_fields(entry):
    return {"activated": entry & 0xFFFFFFFF, "enabled": (entry >> 32) & 1,
            "active": (entry >> 33) & 1, "expired": (entry >> 34) & 1,
            "loaded0": (entry >> 35) & 1, "loaded1": (entry >> 36) & 1}


def tq_between(value, early, late):
    """True when value lies in the modular interval from early to late."""
    return (value - early) % TIME_MOD <= (late - early) % TIME_MOD


def expiry_window(crypt_model, queue):
    """Earliest and latest TQ at which the active key of a queue reaches its lifetime."""
    early, late = crypt_model.queues[queue].activated
    return (early + crypt_model.lifetime) % TIME_MOD, (late + crypt_model.lifetime) % TIME_MOD


async def table_access(bench, unit, table, index, write=False, data=0, words=4):
    """Indirect table access that returns (entry, error) where bench.table would fail."""
    if write:
        for word in range(4):
            await bench.write(f"TBL_DATA{word}", (data >> (32 * word)) & 0xFFFFFFFF)
    await bench.write("TBL_INDEX", index)
    await bench.write("TBL_CTRL", (unit & 0xF) | ((table & 0xF) << 8) | (int(write) << 16)
                      | (1 << 31))
    for _ in range(200):
        status = await bench.read("TBL_STATUS")
        if not status & 1:
            break
    else:
        bench.check(False, f"table access unit {unit} table {table} index {index} stays busy")
        return None, True
    error = bool(status & 2)
    entry = 0
    if not write and not error:
        for word in range(words):
            entry |= (await bench.read(f"TBL_DATA{word}")) << (32 * word)
    return entry, error


class TimeBase:
    """OLT local time against bench clocks.

    Every downstream MPCPDU gives the exact TQ at which its DA left the pins.
    A TIME_NOW read gives a base good to a few TQ until the next MPCPDU."""

    def __init__(self, bench):
        self.bench = bench
        self.cycle = None
        self.tq = None
        self.exact = False
        bench.xgmii_tx.listeners.append(self.on_frame)

    def on_frame(self, line):
        if line.error or len(line.data) < 7 + 24 or line.data[3] >> 6 != model.CODE_CLEAR:
            return
        body = line.body[:-4]
        if frames.classify(body) in ("gate", "discovery_gate", "register"):
            self.cycle = line.start_cycle + DA_OFFSET
            self.tq = frames.timestamp(body)
            self.exact = True

    async def read(self):
        """Take a base from TIME_NOW, for runs without MPCPDUs or after a load."""
        before = self.bench.cycle
        value = await self.bench.read("TIME_NOW", unit="mpcp")
        after = self.bench.cycle
        self.cycle = (before + after) // 2
        self.tq = value
        self.exact = False
        return value

    def at(self, cycle):
        if self.tq is None:
            return None
        return (self.tq + (cycle - self.cycle) // TQ_CLOCKS) % TIME_MOD


@dataclass
class Activation:
    queue: int
    slot: int
    key: bytes
    early: int          # TQ window in which the command ran
    late: int


@dataclass
class LineRecord:
    llid: int
    sequence: int
    start_cycle: int
    action: str         # clear, encrypt or blank
    index: int = None
    iv: int = None
    key: bytes = None
    lead: int = None


class OltKeys:
    """Software view of the OLT key tables, mirrored in the reference model."""

    def __init__(self, bench, time):
        self.bench = bench
        self.time = time
        self.model = model.OltCrypt(bench.llids)
        self.written = {}           # (queue, slot) -> keys in write order
        self.activations = []

    def queue(self, llid):
        return self.model.queue_of(llid)

    async def write_key(self, llid, slot, key, expect_ok=True):
        queue = self.queue(llid)
        index = 2 * queue + slot
        _, error = await table_access(self.bench, CRYPT_UNIT, KEY_TABLE, index, write=True,
                                      data=int.from_bytes(key, "big"))
        model_ok, _ = self.model.key_write(index, key) if queue <= self.bench.llids \
            else (False, 0)
        self.bench.check(model_ok == expect_ok, f"test plan: key write to queue {queue} slot "
                                                f"{slot} is {'accepted' if model_ok else 'refused'}"
                                                " by the model")
        self.bench.check(error == (not model_ok),
                         f"key write to queue {queue} slot {slot}: TBL_STATUS error {int(error)},"
                         f" the model {'refuses' if not model_ok else 'accepts'} it")
        if not error:
            self.written.setdefault((queue, slot), []).append(bytes(key))
        return not error

    async def command(self, llid, op, slot=0, expect_ok=True, queue=None):
        """CRYPT_CMD through a cycle-exact access; returns (accepted, answer cycle)."""
        bench = self.bench
        queue = self.queue(llid) if queue is None else queue
        early = self.time.at(bench.cycle)
        result = await bench.apb.access(bench.regs.address("CRYPT_CMD", "crypt"), write=True,
                                        data=command_word(queue, op, slot))
        answer = bench.cycle
        late = self.time.at(answer)
        model_ok, _ = self.model.command(queue, op, slot, early, late)
        bench.check(model_ok == expect_ok, f"test plan: command {op} slot {slot} to queue "
                                           f"{queue} is {'accepted' if model_ok else 'refused'} "
                                           "by the model")
        error = result is None or bool(result.error)
        bench.check(error == (not model_ok), f"command {op} slot {slot} to queue {queue}: "
                                             f"PSLVERR {int(error)}, the model "
                                             f"{'refuses' if not model_ok else 'accepts'} it")
        if model_ok and op != model.OP_DISABLE:
            key = self.model.queues[queue].keys[slot]
            self.activations.append(Activation(queue, slot, key, early, late))
        return not error, answer

    async def install(self, llid, slot=0, key=None):
        key = key or new_key(self.bench.rng)
        await self.write_key(llid, slot, key)
        await self.command(llid, model.OP_ENABLE, slot)
        return key

    async def switch(self, llid, key=None):
        """Write a fresh key to the inactive slot and switch to it; returns the answer cycle."""
        queue = self.queue(llid)
        slot = 1 - self.model.queues[queue].active
        await self.write_key(llid, slot, key or new_key(self.bench.rng))
        _, answer = await self.command(llid, model.OP_SWITCH, slot)
        return answer

    async def check_state(self, llid, what=""):
        """Key-state table entry against the model; returns the fields read."""
        bench = self.bench
        queue = self.queue(llid)
        entry, error = await table_access(bench, CRYPT_UNIT, STATE_TABLE, queue, words=2)
        if not bench.check(not error, f"{what}: key-state read of queue {queue} ended with an "
                                      "error"):
            return None
        seen = key_state_fields(entry)
        expected = key_state_fields(self.model.key_state(queue))
        state = self.model.queues[queue]

        # Leave the active index and expiry of a disabled queue open, as the page does
        names = ["enabled", "loaded0", "loaded1"]
        if state.enabled or state.cleared:
            names += ["active", "expired"]
        for name in names:
            bench.check(seen[name] == expected[name], f"{what}: queue {queue} key state {name} "
                                                      f"{seen[name]}, model {expected[name]}")
        if state.enabled:
            early, late = state.activated
            bench.check(tq_between(seen["activated"], early, late),
                        f"{what}: queue {queue} activation time {seen['activated']}, command "
                        f"ran from TQ {early} to {late}")
        return seen

    def active_at(self, queue, iv):
        """Activations of queue that may be active for an IV time, latest first."""
        found = []
        for activation in reversed([a for a in self.activations if a.queue == queue]):
            if (iv - activation.early) % TIME_MOD < 1 << 31:
                found.append(activation)
                if (iv - activation.late) % TIME_MOD < 1 << 31:
                    break
        return found


class CryptScoreboard:
    """Checks every downstream line frame against the frames sent and the keys written.

    Data frames of one LLID leave in order, so each line frame is matched with
    the next frame sent to its LLID. A clear frame must equal the model's line,
    an encrypted one must decrypt under the model to it, and a blanked one must
    carry zeros after the SA and end with an Error."""

    def __init__(self, bench, keys, time, lead_limit=IV_LEAD_LIMIT):
        self.bench = bench
        self.keys = keys
        self.time = time
        self.lead_limit = lead_limit
        self.longest_lead = None
        self.pending = {}               # llid -> [(sequence, body)]
        self.records = []
        self.ivs = {}                   # key -> {iv: start cycle}
        self.capture = []
        self.sequence = 0
        self.mark = len(bench.xgmii_tx.frames)

    def frame(self, llid, length):
        self.sequence += 1
        body = frames.data_frame(length, self.bench.rng, llid, self.sequence)
        self.pending.setdefault(llid, []).append((self.sequence, body))
        return body

    async def send(self, llid, length):
        body = self.frame(llid, length)
        await self.bench.send(body, llid)
        return body

    def outstanding(self):
        return sum(len(queue) for queue in self.pending.values())

    def check(self):
        """Check every line frame since the last call; returns the new records."""
        bench = self.bench
        lines = bench.xgmii_tx.frames[self.mark:]
        self.mark = len(bench.xgmii_tx.frames)
        new = []
        for line in lines:
            record = self._line(line)
            if record:
                new.append(record)
        self.records += new
        return new

    def _line(self, line):
        bench = self.bench
        data = bytes(line.data)
        where = f"frame at clock {line.start_cycle}"
        if len(data) < 7 + 16:
            bench.check(False, f"{where}: only {len(data)} bytes after the Start")
            return None
        self.capture.append((line.start_cycle, data[1:]))
        bench.check(data[0] == rs.PREAMBLE and data[1] == rs.SLD,
                    f"{where}: preamble bytes 2 and 3 are {data[0]:02x} {data[1]:02x}")
        bench.check(rs.crc8(data[1:6]) == data[6], f"{where}: CRC-8 {data[6]:02x} does not "
                                                   "cover bytes 3 to 7 as sent")
        pre45 = (data[3] << 8) | data[2]
        code = model.pre45_code(pre45)
        mode = data[4] >> 7
        llid = ((data[4] & 0x7F) << 8) | data[5]
        wire = data[7:]

        # Leave MPCPDUs and other clear control frames to their own tests
        if code == model.CODE_CLEAR and not line.error \
                and frames.classify(wire[:-4]) != "data":
            bench.check(pre45 == model.PRE45_CLEAR, f"{where}: control frame with bytes 4 and 5 "
                                                    f"{pre45:04x}")
            return None

        # Take the next frame sent to this LLID
        queue = self.pending.get(llid)
        if not queue:
            bench.check(False, f"{where}: data frame to LLID {llid:#x} that was never sent "
                               f"(code {code})")
            return None
        sequence, body = queue.pop(0)
        expected = frames.wire_frame(body)
        bench.check(mode == rs.transmit_mode(rs.OLT, llid), f"{where}: mode {mode} with LLID "
                                                            f"{llid:#x}")
        record = LineRecord(llid, sequence, line.start_cycle, "clear")

        # Check a blanked frame
        if line.error:
            record.action = "blank"
            bench.check(line.ended_by == ERROR_CHARACTER,
                        f"{where}: frame {sequence} cut by {line.ended_by}, not an Error")
            bench.check(pre45 == model.PRE45_CLEAR,
                        f"{where}: frame {sequence} of LLID {llid:#x} ended by "
                        f"{line.ended_by or 0:02x} carries code {code} in byte 5 (bytes 4 and 5 "
                        f"{pre45:04x}), a blanked frame carries 0x55")
            bench.check(wire == model.blank_span(expected),
                        f"{where}: blanked frame {sequence} of LLID {llid:#x} differs from the "
                        f"SA followed by {len(expected) - 12} zero bytes ({len(wire)} bytes seen)")
            return record

        # Check a clear frame
        if code == model.CODE_CLEAR:
            bench.check(pre45 == model.PRE45_CLEAR,
                        f"{where}: clear frame {sequence} with bytes 4 and 5 {pre45:04x}")
            bench.check(wire == expected, f"{where}: clear frame {sequence} of LLID {llid:#x} "
                                          "differs from the frame sent")
            return record

        # Decrypt an encrypted frame under the key the commands made active
        record.action = "encrypt"
        record.index = code - model.CODE_KEY0
        bench.check(code != model.CODE_RESERVED, f"{where}: reserved code in byte 5")
        if code == model.CODE_RESERVED:
            return record
        local = self.time.at(line.start_cycle + DA_OFFSET)
        iv = model.rebuild_iv(pre45 & 0x3FFF, local)
        record.iv = iv
        lead = (local - iv) % TIME_MOD
        record.lead = lead
        if lead < 1 << 31:
            self.longest_lead = max(lead, self.longest_lead or 0)
        bench.check(lead <= self.lead_limit, f"{where}: IV time {iv} is {lead} TQ before the DA "
                                             f"left at TQ {local}, limit {self.lead_limit} TQ")
        queue_index = self.keys.queue(llid)
        candidates = self.keys.active_at(queue_index, iv)
        match = None
        for activation in candidates:
            if model.xor_span(wire, activation.key, iv, llid, record.index) == expected:
                match = activation
                break
        if match is None:
            others = [key for key in self.keys.written.get((queue_index, record.index), [])
                      if model.xor_span(wire, key, iv, llid, record.index) == expected]
            fits = "another key of the slot fits" if others else "no written key fits"
            bench.check(False, f"{where}: frame {sequence} of LLID {llid:#x}, key index "
                               f"{record.index}, IV {iv} does not decrypt under the active key "
                               f"({len(candidates)} candidates, {fits})")
            return record
        record.key = match.key
        bench.check(match.slot == record.index, f"{where}: frame {sequence} carries key index "
                                                f"{record.index}, slot {match.slot} was active")
        used = self.ivs.setdefault(match.key, {})
        bench.check(iv not in used, f"{where}: IV time {iv} used again under one key (first at "
                                    f"clock {used.get(iv)})")
        used[iv] = line.start_cycle
        return record

    def tshark(self, path):
        """Write the capture and let the EPON dissector check it.

        The dissector wants 0x55 in byte 4, so it decodes the clear frames and
        the encrypted ones whose IV time has 0x55 in its low byte. Returns the
        number of frames it checked."""
        writer = PcapWriter(path)
        checked = []
        for cycle, record in self.capture:
            if record[1] == rs.PREAMBLE:
                writer.write(record, cycle)
                checked.append(record)
        writer.close()
        clear = [r for r in checked if r[2] >> 6 == model.CODE_CLEAR]
        decoded = tshark_check(path, len(checked), fcs_of=[r[2] >> 6 == model.CODE_CLEAR
                                                           for r in checked])
        self.bench.check(len(decoded) == len(checked), "tshark decoded fewer frames")
        return len(checked), len(clear)


def onu_line(body, mode, llid, code=model.CODE_CLEAR, iv=0, key=None, pre45=None):
    """Line bytes from byte 1 of a frame as the OLT would send it to an ONU."""
    line = bytearray(rs.preamble(mode, llid))
    if pre45 is not None:
        value = pre45
    elif code == model.CODE_CLEAR:
        value = model.PRE45_CLEAR
    else:
        value = model.pre45_encode(code, iv)
    line[3] = value & 0xFF
    line[4] = value >> 8
    line[7] = rs.crc8(line[2:7])
    wire = frames.wire_frame(body)
    if code in (model.CODE_KEY0, model.CODE_KEY1) and key is not None:
        wire = model.xor_span(wire, key, iv, llid, code - model.CODE_KEY0)
    return bytes(line) + wire


async def onu_key(bench, key_class, index, key):
    base = (CRYPT_UNIT << 12) | ONU_KEY_OFFSETS[(key_class, index)]
    for word in range(4):
        result = await bench.apb.access(base + 4 * word, write=True,
                                        data=int.from_bytes(key[4 * word:4 * word + 4], "big"))
        bench.check(result is not None and not result.error,
                    f"write of {key_class} key {index} word {word}: {result}")


# Counter ids of the encryption events, shared with units the other build lacks
CNT_CRYPT_BLANKED = 27
CNT_CRYPT_DISCARD = 21


async def crypt_counter(bench, counter_id, llid=BROADCAST_LLID):
    """Event count of an encryption counter, bits 23:0 of its word."""
    index = bench.counter_row(llid) * 32 + counter_id
    return (await bench.table(0, 0, index, words=1)) & 0xFFFFFF


async def reg_read(bench, name, unit="crypt"):
    """Register read that records PSLVERR as a failed check instead of raising."""
    result = await bench.apb.access(bench.regs.address(name, unit))
    bench.check(result is not None and not result.error and result.data is not None,
                f"read of {name}: {result}")
    return (result.data or 0) if result else 0


async def reg_write(bench, name, value, unit="crypt"):
    result = await bench.apb.access(bench.regs.address(name, unit), write=True, data=value)
    bench.check(result is not None and not result.error, f"write of {value:#x} to {name}: "
                                                         f"{result}")
