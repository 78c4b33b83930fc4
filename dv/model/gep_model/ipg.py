# Inter-packet gap stretch

MIN_IDLE_WORDS = 3
LANES = 4


class IpgStretch:
    """Extra idle words after each frame, from the running accumulator."""

    def __init__(self, numerator=0, denominator=1):
        self.numerator = numerator
        self.denominator = denominator
        self.accumulator = 0

    def after_frame(self, length):
        """Extra idle words E after a frame of length bytes (DA through FCS)."""
        if self.numerator == 0 or self.denominator == 0:
            self.accumulator = 0
            return 0
        self.accumulator += length * self.numerator
        step = LANES * self.denominator
        extra = self.accumulator // step
        self.accumulator -= extra * step
        return extra

    def min_idle_words(self, length):
        return MIN_IDLE_WORDS + self.after_frame(length)


def frame_words(length):
    """XGMII words from the Start word through the Terminate word."""
    return (8 + length) // LANES + 1


def underrun_length(words_sent):
    """Length B the stretch counts for a frame cut by an underrun."""
    return LANES * words_sent
