"""Bit-exact cycle models of avr_slice_error and avr_timing_corr, and the
timing-correction register window."""

from dataclasses import dataclass

import numpy as np

from dv.model.frontend import BUILDS

BLOCK = 16
WINDOW_REACH = 10
ERROR_MIN = -512
ERROR_MAX = 511
CLIP = 7
GAIN_SHIFT = 12
TAU_MIN = -256
TAU_MAX = 255
CORR_SHIFT = 15
SAMPLE_MIN = -128
SAMPLE_MAX = 127
REACH = 4
# differentiator taps for y(k-4) to y(k+4)
DERIVATIVE = (2, -5, 10, -28, -2, 33, -15, 7, -2)
DERIVATIVE_TAPS = np.array(DERIVATIVE, dtype=np.int64)


def reach_words(build):
    """Words of look-ahead of the smoothing window, L."""
    return WINDOW_REACH // (BUILDS[build]["syms"] // BLOCK)


# cycles from eq_i to eq_o, 5 + L
LATENCY = {build: 5 + reach_words(build) for build in BUILDS}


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
        self.error_q = np.minimum(np.maximum(self.eq_q - expected, ERROR_MIN), ERROR_MAX)
        self.last_dec = int(dec[-1])
        self.eq_q = np.asarray(eq, dtype=np.int64).copy()
        self.table_q = np.asarray(table, dtype=np.int64).copy()
        return out


@dataclass
class TcConfig:
    enable: bool = True
    gain: int = 136


def block_votes(clipped, level, clipped_before, level_before):
    """Mueller-Muller vote of the pair that every symbol ends."""
    clipped_prev = np.concatenate([[clipped_before], clipped[:-1]])
    level_prev = np.concatenate([[level_before], level[:-1]])
    return clipped * level_prev - clipped_prev * level


def derivative(before, word, after):
    """D of every sample of word, 32 times the derivative per UI."""
    stream = np.concatenate([before[-REACH:], word, after[:REACH]]).astype(np.int64, copy=False)
    return np.correlate(stream, DERIVATIVE_TAPS, "valid")


def block_phase(window, gain):
    """T of every block, in 1/1024 UI."""
    return np.minimum(np.maximum(round_shift(int(gain) * window, GAIN_SHIFT), TAU_MIN), TAU_MAX)


def correct(samples, phase, slope, enable):
    """y' of one word, phase per block and slope per sample."""
    if not enable:
        return samples.copy()
    tau = np.repeat(phase, BLOCK)
    return np.minimum(np.maximum(samples + round_shift(tau * slope, CORR_SHIFT), SAMPLE_MIN), SAMPLE_MAX)


class TimingCorrModel:
    """avr_timing_corr: block phase estimate from the multi-bit slicer error
    and correction of the equalized word, 5 + L cycles deep.

    Word X enters on eq_i in cycle u, its decisions arrive in u+1 and its
    errors in u+2, and the corrected word leaves in u+5+L."""

    def __init__(self, build):
        self.n = BUILDS[build]["syms"]
        self.blocks = self.n // BLOCK
        self.reach = reach_words(build)
        self.latency = LATENCY[build]
        self.reset()

    def reset(self):
        zero = np.zeros(self.n, dtype=np.int64)
        # y of the words that entered 1 to 4 + L cycles ago, newest first
        self.samples = [zero.copy() for _ in range(4 + self.reach)]
        self.dec_q = zero.copy()
        self.last_clip = 0
        self.last_level = -3
        # block sums of the words that entered 3 to 2 + 2L cycles ago, newest first
        self.sums = [np.zeros(self.blocks, dtype=np.int64) for _ in range(2 * self.reach)]
        self.early_q = np.zeros(self.blocks, dtype=np.int64)
        self.phase_q = np.zeros(self.blocks, dtype=np.int64)
        self.slope_q = zero.copy()
        self.enable_q = False
        self.out_q = zero.copy()

    def step(self, eq, dec, error, cfg, rst_n=True):
        """eq, dec and error are the words on eq_i, slice_i.dec and error_i in
        this cycle, and cfg the register of this cycle."""
        if not rst_n:
            self.reset()
            return self.out_q.copy()
        out = self.out_q.copy()
        reach = self.reach

        # correction of the word that entered 4 + L cycles ago
        corrected = correct(self.samples[3 + reach], self.phase_q, self.slope_q, self.enable_q)

        # phase and derivative of the word that entered 3 + L cycles ago
        window = self.early_q + np.cumsum(self.sums[0])
        phase = block_phase(window, cfg.gain)
        slope = derivative(self.samples[3 + reach], self.samples[2 + reach], self.samples[1 + reach])

        # early window part of the word that entered 2 + L cycles ago
        oldest = self.sums[2 * reach - 1]
        early = np.cumsum(oldest[::-1])[::-1] + sum(int(s.sum()) for s in self.sums[:2 * reach - 1])

        # votes and block sums of the word that entered 2 cycles ago
        clipped = np.minimum(np.maximum(np.asarray(error, dtype=np.int64), -CLIP), CLIP)
        level = 2 * self.dec_q - 3
        votes = block_votes(clipped, level, self.last_clip, self.last_level)
        sums = votes.reshape(self.blocks, BLOCK).sum(axis=1)

        self.out_q = corrected
        self.enable_q = bool(cfg.enable)
        self.phase_q = phase
        self.slope_q = slope
        self.early_q = early
        self.sums = [sums] + self.sums[:-1]
        self.last_clip = int(clipped[-1])
        self.last_level = int(level[-1])
        self.dec_q = np.asarray(dec, dtype=np.int64).copy()
        self.samples = [np.asarray(eq, dtype=np.int64).copy()] + self.samples[:-1]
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
