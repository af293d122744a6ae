import numpy as np

PAIR_SYMS = 160
DETECTOR_DELAY = 23
STREAM_SHIFT = 12
BUILDS = {"large": 160, "small": 80}


def gray_decode(index):
    """Bits (b1, b0) of level indices, stacked on a new last axis."""
    index = np.asarray(index)
    b1 = index >> 1
    return np.stack([b1, b1 ^ (index & 1)], axis=-1)


def boundary(cycle, offset, width, delay=DETECTOR_DELAY):
    """Position of the pair boundary in the word on det_i in this cycle, or None.

    delay is the cycle, counted from reset, in which ADC word 0 is on det_i."""
    word = cycle - delay
    position = (offset + STREAM_SHIFT - word * width) % PAIR_SYMS
    return position if position < width else None


class Demap:
    """Cycle model of avr_demap.

    step() takes det_i as symbols (N,) and reliabilities (N, 2) with column 0
    rel_msb, plus precode_enable_i and pair_offset_i, and returns bits_o of
    the same cycle as bits (N, 2) and reliabilities (N, 2), column 0 the msb.
    chase_enable_i is taken at the same boundaries as precode_enable_i. The
    applied modes M (precode_mode_o) and C (chase_mode_o) shown in a cycle are
    the attributes mode and chase_mode before that cycle's step().
    rst_n low in a cycle acts as the reset asserted after that cycle's output
    was shown.
    """

    def __init__(self, build="large", delay=DETECTOR_DELAY):
        self.width = BUILDS[build]
        self.delay = delay
        self.reset()

    def reset(self):
        self.cycle = 0
        self.mode = 0
        self.chase_mode = 0
        self.last_symbol = 0
        self.last_rel = 0
        self.shown = (np.zeros((self.width, 2), dtype=np.int64), np.zeros((self.width, 2), dtype=np.int64))

    def step(self, symbols, reliabilities, precode_enable, pair_offset, rst_n=1, chase_enable=0):
        shown = self.shown
        if not rst_n:
            self.reset()
            return shown
        symbols = np.asarray(symbols, dtype=np.int64)
        reliabilities = np.asarray(reliabilities, dtype=np.int64)

        # mode per position
        mode = np.full(self.width, self.mode, dtype=np.int64)
        split = boundary(self.cycle, int(pair_offset), self.width, self.delay)
        if split is not None:
            mode[split:] = int(bool(precode_enable))
            self.mode = int(bool(precode_enable))
            self.chase_mode = int(bool(chase_enable))

        # precoding inverse
        before = np.concatenate([[self.last_symbol], symbols[:-1]])
        symbol_rel = reliabilities.min(axis=1)
        before_rel = np.concatenate([[self.last_rel], symbol_rel[:-1]])
        joint_rel = np.minimum(symbol_rel, before_rel)
        decoded = np.where(mode == 1, (symbols + before) % 4, symbols)
        out_rel = np.where(mode[:, None] == 1, joint_rel[:, None], reliabilities)

        self.last_symbol = int(symbols[-1])
        self.last_rel = int(symbol_rel[-1])
        self.cycle += 1
        self.shown = (gray_decode(decoded), out_rel)
        return shown


def precode(gray_index, previous=0):
    """Transmit-side 1/(1+D) mod 4 precoder, P(n) = (G(n) - P(n-1)) mod 4."""
    out = np.empty(len(gray_index), dtype=np.int64)
    for n, value in enumerate(gray_index):
        previous = (int(value) - previous) % 4
        out[n] = previous
    return out


def gray_map(bits):
    """Level index of bit pairs (b1, b0): 00 to 0, 01 to 1, 11 to 2, 10 to 3."""
    bits = np.asarray(bits)
    table = np.array([[0, 1], [3, 2]])
    return table[bits[..., 0], bits[..., 1]]
