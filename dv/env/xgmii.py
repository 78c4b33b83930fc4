# XGMII transmit monitor

from dataclasses import dataclass, field

from env.waits import sample

START = 0xFB
TERMINATE = 0xFD
ERROR = 0xFE
IDLE = 0x07
IDLE_WORD = (0x07070707, 0xF)


@dataclass
class LineFrame:
    """One frame seen on the XGMII, bytes from byte 2 of the preamble on."""

    start_cycle: int
    idle_before: int                 # idle words since the last Terminate word
    data: bytearray = field(default_factory=bytearray)
    end_cycle: int = None
    ended_by: int = None             # control character that ended it
    error: bool = False              # an Error character or a cut frame
    problems: list = field(default_factory=list)

    @property
    def preamble(self):
        return bytes([START]) + bytes(self.data[:7])

    @property
    def body(self):
        """Bytes after the eighth preamble byte, FCS included."""
        return bytes(self.data[7:])

    @property
    def sld_on(self):
        """Line bytes from byte 3 (the SLD) on, as a capture record holds them."""
        return bytes(self.data[1:])


class XgmiiMonitor:
    """Parses one XGMII word per clock, so frame timing and gaps are exact in clocks."""

    def __init__(self, data, ctrl, name="tx"):
        self.data = data
        self.ctrl = ctrl
        self.name = name
        self.frames = []
        self.problems = []
        self.frame = None
        self.idle_words = 10**6
        self.listeners = []

    def clear(self):
        self.frames.clear()

    def problem(self, text):
        if len(self.problems) < 100:
            self.problems.append(text)

    def sample(self, cycle):
        data = sample(self.data)
        ctrl = sample(self.ctrl)
        if data is None or ctrl is None:
            self.problem(f"cycle {cycle}: X or Z on the {self.name} XGMII")
            if self.frame:
                self._end(cycle, None, error=True)
            return
        self.word(cycle, data, ctrl)

    def word(self, cycle, data, ctrl):
        if self.frame is None and ctrl == 0xF and data == 0x07070707:
            self.idle_words += 1
            return
        lanes = [((data >> (8 * lane)) & 0xFF, (ctrl >> lane) & 1) for lane in range(4)]
        if self.frame is None:
            byte, is_ctrl = lanes[0]
            if not (is_ctrl and byte == START):
                if any(c and b == START for b, c in lanes[1:]):
                    self.problem(f"cycle {cycle}: Start outside lane 0")
                elif not all(c and b == IDLE for b, c in lanes):
                    self.problem(f"cycle {cycle}: unexpected word {ctrl:x}/{data:08x}")
                self.idle_words += 1
                return
            self.frame = LineFrame(cycle, self.idle_words)
            self.idle_words = 0
            lanes = lanes[1:]
        for byte, is_ctrl in lanes:
            if self.frame is None:
                if not (is_ctrl and byte in (IDLE, TERMINATE)):
                    self.problem(f"cycle {cycle}: {byte:02x} after the end of a frame")
                continue
            if is_ctrl:
                self._end(cycle, byte, error=byte != TERMINATE)
            else:
                self.frame.data.append(byte)

    def _end(self, cycle, byte, error):
        frame = self.frame
        frame.end_cycle = cycle
        frame.ended_by = byte
        frame.error = error
        self.frame = None
        self.idle_words = 0
        self.frames.append(frame)
        for listener in self.listeners:
            listener(frame)
