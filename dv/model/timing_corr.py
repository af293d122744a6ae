"""Bit-exact cycle models of avr_slice_error and avr_timing_corr, and the
timing-correction register window."""

from dataclasses import dataclass

import numpy as np

from dv.model.frontend import BUILDS

BLOCK = 16
LATENCY = 5
ERROR_MIN = -512
ERROR_MAX = 511
CLIP = 7
TAU_SHIFT = {"large": 7, "small": 6}
TAU_MIN = -64
TAU_MAX = 63
GD_SHIFT = 12
GD_MIN = -512
GD_MAX = 511
CORR_SHIFT = 8
SAMPLE_MIN = -128
SAMPLE_MAX = 127
REACH = 4
# differentiator taps for y(k+m) - y(k-m), m = 1 to 4
DERIVATIVE = (29, -10, 4, -1)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


class SliceErrorModel:
    """avr_slice_error: equalized sample minus the expected value of its
    decision and the decision before, one cycle after the slicer word."""

    def __init__(self, build):
        self.n = BUILDS[build]["syms"]
        self.reset()

    def reset(self):
        self.eq_q = np.zeros(self.n, dtype=np.int64)
        self.table_q = np.zeros((4, 4), dtype=np.int64)
        self.last_dec = 0
        self.error_q = np.zeros(self.n, dtype=np.int64)

    def step(self, eq, dec, table, rst_n=True):
        """eq and table as seen in this cycle, dec the slicer word of this cycle."""
        if not rst_n:
            self.reset()
            return self.error_q.copy()
        out = self.error_q.copy()
        dec = np.asarray(dec, dtype=np.int64)
        previous = np.concatenate([[self.last_dec], dec[:-1]])
        expected = self.table_q[dec, previous]
        self.error_q = np.clip(self.eq_q - expected, ERROR_MIN, ERROR_MAX)
        self.last_dec = int(dec[-1])
        self.eq_q = np.asarray(eq, dtype=np.int64).copy()
        self.table_q = np.asarray(table, dtype=np.int64).copy()
        return out


@dataclass
class TcConfig:
    enable: bool = True
    gain: int = 136


class TimingCorrModel:
    """avr_timing_corr: block phase estimate from the multi-bit slicer error
    and first-order correction of the equalized word, five cycles deep.

    Word X enters on eq_i in cycle u, its decisions arrive in u+1 and its
    errors in u+2, and the corrected word leaves in u+5."""

    def __init__(self, build):
        self.n = BUILDS[build]["syms"]
        self.blocks = self.n // BLOCK
        self.tau_shift = TAU_SHIFT[build]
        self.reset()

    def reset(self):
        zero = np.zeros(self.n, dtype=np.int64)
        # samples: y of the word that entered one, two, three and four cycles ago
        self.y = [zero.copy() for _ in range(4)]
        self.derivative_q = zero.copy()
        self.dec_q = zero.copy()
        self.gd_q = [zero.copy(), zero.copy()]
        self.last_clip = 0
        self.last_level = -3
        self.kept_tail = np.zeros(self.blocks, dtype=np.int64)
        self.window_q = np.zeros(self.blocks, dtype=np.int64)
        self.tau_q = np.zeros(self.blocks, dtype=np.int64)
        self.out_q = zero.copy()
        # enable of the two cycles before, newest first
        self.enable_q = [False, False]

    def derivative(self, before, word, after):
        stream = np.concatenate([before[-REACH:], word, after[:REACH]])
        centre = stream[REACH:REACH + self.n]
        total = np.zeros(self.n, dtype=np.int64)
        for m, tap in enumerate(DERIVATIVE, start=1):
            total += tap * (stream[REACH + m:REACH + m + self.n] - stream[REACH - m:REACH - m + self.n])
        return total

    def step(self, eq, dec, error, cfg, rst_n=True):
        """eq, dec and error are the words on eq_i, slice_i.dec and error_i in
        this cycle, and cfg the register of this cycle."""
        if not rst_n:
            self.reset()
            return self.out_q.copy()
        out = self.out_q.copy()
        eq = np.asarray(eq, dtype=np.int64)
        dec = np.asarray(dec, dtype=np.int64)
        error = np.asarray(error, dtype=np.int64)

        # correction of the word that entered four cycles ago
        oldest = self.y[3]
        if self.enable_q[1]:
            tau = np.repeat(self.tau_q, BLOCK)
            corrected = np.clip(oldest + round_shift(tau * self.gd_q[1], CORR_SHIFT), SAMPLE_MIN, SAMPLE_MAX)
        else:
            corrected = oldest.copy()

        # votes and block sums of the word that entered two cycles ago
        clipped = np.clip(error, -CLIP, CLIP)
        level = 2 * self.dec_q - 3
        clipped_before = np.concatenate([[self.last_clip], clipped[:-1]])
        level_before = np.concatenate([[self.last_level], level[:-1]])
        votes = clipped * level_before - clipped_before * level
        sums = votes.reshape(self.blocks, BLOCK).sum(axis=1)
        prefix = np.cumsum(sums)
        window = self.kept_tail + prefix[-1]
        tail = np.cumsum(sums[::-1])[::-1]
        tau = np.clip(round_shift(self.window_q + prefix, self.tau_shift), TAU_MIN, TAU_MAX)

        # gain on the derivative of the word that entered two cycles ago
        gd = np.clip(round_shift(cfg.gain * self.derivative_q, GD_SHIFT), GD_MIN, GD_MAX)

        # derivative of the word that entered one cycle ago
        derivative = self.derivative(self.y[1], self.y[0], eq)

        self.out_q = corrected
        self.enable_q = [bool(cfg.enable), self.enable_q[0]]
        self.tau_q = tau
        self.window_q = window
        self.kept_tail = tail
        self.last_clip = int(clipped[-1])
        self.last_level = int(level[-1])
        self.gd_q = [gd, self.gd_q[0]]
        self.derivative_q = derivative
        self.dec_q = dec.copy()
        self.y = [eq.copy()] + self.y[:3]
        return out


WINDOW_LOW = 0xA00
WINDOW_HIGH = 0xAFF
ADDR_CFG = 0xA00
CFG_MASK = 0x0000_FF01
CFG_RESET = 0x0000_8801


class TcRegisters:
    """Register window 0xA00 to 0xAFF, kept by the timing correction."""

    low = WINDOW_LOW
    high = WINDOW_HIGH

    def __init__(self):
        self.reset()

    def reset(self):
        self.value = CFG_RESET

    def kind(self, addr):
        return "rw" if addr == ADDR_CFG else None

    def read(self, addr, status):
        if addr == ADDR_CFG:
            return self.value, False
        return 0, True

    def step(self, write):
        if write is None:
            return
        _, data, mask = write
        self.value = self.value & ~(mask & CFG_MASK) | (data & mask & CFG_MASK)

    def config(self):
        return TcConfig(enable=bool(self.value & 1), gain=self.value >> 8 & 0xFF)
