"""Bit-exact cycle models of avr_slice_error and avr_timing_corr, and the
timing-correction register window."""

import functools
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
SAMPLE_MIN = -128
SAMPLE_MAX = 127
# slope span of avr_pkg: tap m weighs the decision SLOPE_LEAD - m symbols later
SLOPE_TAPS = 7
SLOPE_LEAD = 4
# the phase times the gain is held to a quarter of a UI in units of 2^-22 UI
PRODUCT_LIMIT = 1 << 20
PRODUCT_SHIFT = 16
CORRECTION_SHIFT = 8
# sample differentiator of the former correction, y(k-4) to y(k+4), and the
# shift of its product with the phase, which the jitter and slope studies
# compare the decision-directed slope with
DERIVATIVE = (2, -5, 10, -28, -2, 33, -15, 7, -2)
CORR_SHIFT = 15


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


@dataclass
class TcVotes:
    """The vote ports of one cycle: err_pos and dec_pos per symbol, phase per block."""
    err_pos: np.ndarray
    dec_pos: np.ndarray
    phase: np.ndarray


def block_votes(clipped, level, clipped_before, level_before):
    """Mueller-Muller vote of the pair that every symbol ends."""
    clipped_prev = np.concatenate([[clipped_before], clipped[:-1]])
    level_prev = np.concatenate([[level_before], level[:-1]])
    return clipped * level_prev - clipped_prev * level


def block_phase(window, gain):
    """T of every block, in 1/1024 UI."""
    return np.minimum(np.maximum(round_shift(int(gain) * window, GAIN_SHIFT), TAU_MIN), TAU_MAX)


def block_products(window, gain, taps):
    """Q of every block and tap: the held phase P times the tap, rounded."""
    held = np.minimum(np.maximum(int(gain) * np.asarray(window, dtype=np.int64), -PRODUCT_LIMIT), PRODUCT_LIMIT)
    return round_shift(held[:, None] * np.asarray(taps, dtype=np.int64)[None, :], PRODUCT_SHIFT)


@functools.lru_cache(maxsize=None)
def _slope_index(length):
    """Stream index of the decision of every symbol (rows) and tap (columns)."""
    return np.arange(length)[:, None] + (SLOPE_TAPS - 1) - np.arange(SLOPE_TAPS)[None, :]


def slope_levels(before, word, after):
    """a(k + SL - m) of every symbol k of word (rows) and tap m (columns),
    from the decisions of the words before and after."""
    back = SLOPE_TAPS - 1 - SLOPE_LEAD
    before = np.asarray(before, dtype=np.int64)
    stream = np.concatenate([before[len(before) - back:], word, after[:SLOPE_LEAD]]).astype(np.int64)
    return 2 * stream[_slope_index(len(word))] - 3


def correction(levels, products):
    """c of every symbol of a word, from its levels and the products of its blocks."""
    per_symbol = np.repeat(products, BLOCK, axis=0)
    return round_shift(np.sum(levels * per_symbol, axis=1), CORRECTION_SHIFT)


def correct(samples, levels, products, enable):
    """y' of one word."""
    if not enable:
        return samples.copy()
    return np.minimum(np.maximum(samples + correction(levels, products), SAMPLE_MIN), SAMPLE_MAX)


class TimingCorrModel:
    """avr_timing_corr: block phase estimate from the multi-bit slicer error,
    slope from the decisions and the slope taps, correction of the
    equalized word and the vote word for the slope taps, 5 + L cycles deep.

    Word X enters on eq_i in cycle u, its decisions arrive in u+1 and its
    errors in u+2, and the corrected word and its votes leave in u+5+L."""

    def __init__(self, build):
        self.n = BUILDS[build]["syms"]
        self.blocks = self.n // BLOCK
        self.reach = reach_words(build)
        self.latency = LATENCY[build]
        self.taps_q = np.zeros(SLOPE_TAPS, dtype=np.int64)
        self.reset()

    def reset(self):
        """Data-path reset: every register but the registered slope taps."""
        zero = np.zeros(self.n, dtype=np.int64)
        # y of the words that entered 1 to 4 + L cycles ago, newest first
        self.samples = [zero.copy() for _ in range(4 + self.reach)]
        # decisions of the words that entered 2 to 5 + L cycles ago
        self.decisions = [zero.copy() for _ in range(4 + self.reach)]
        # slicer errors of the words that entered 3 to 4 + L cycles ago
        self.errors = [zero.copy() for _ in range(2 + self.reach)]
        self.last_clip = 0
        self.last_level = -3
        # block sums of the words that entered 3 to 2 + 2L cycles ago, newest first
        self.sums = [np.zeros(self.blocks, dtype=np.int64) for _ in range(2 * self.reach)]
        self.early_q = np.zeros(self.blocks, dtype=np.int64)
        self.phase_q = np.zeros(self.blocks, dtype=np.int64)
        self.products_q = np.zeros((self.blocks, SLOPE_TAPS), dtype=np.int64)
        self.enable_q = False
        self.out_q = zero.copy()
        self.votes_q = TcVotes(np.zeros(self.n, dtype=bool), np.zeros(self.n, dtype=bool),
                               np.zeros(self.blocks, dtype=np.int64))

    def votes(self):
        """The vote ports in the current cycle, a register like eq_o."""
        return TcVotes(self.votes_q.err_pos.copy(), self.votes_q.dec_pos.copy(), self.votes_q.phase.copy())

    def step(self, eq, dec, error, cfg, rst_n=True, slope=None, hw_rst_n=True):
        """eq, dec and error are the words on eq_i, slice_i.dec and error_i in
        this cycle, cfg the register of this cycle and slope the taps on
        slope_i. rst_n is the data-path reset, hw_rst_n the hardware reset,
        which alone clears the registered taps. Returns eq_o of the cycle;
        votes() taken before the step gives the vote ports."""
        taps = self.taps_q
        self.taps_q = (np.asarray(slope, dtype=np.int64).copy() if slope is not None and hw_rst_n
                       else np.zeros(SLOPE_TAPS, dtype=np.int64))
        if not rst_n:
            self.reset()
            return self.out_q.copy()
        out = self.out_q.copy()
        reach = self.reach

        # correction and votes of the word that entered 4 + L cycles ago
        samples = self.samples[3 + reach]
        word_dec = self.decisions[2 + reach]
        levels = slope_levels(self.decisions[3 + reach], word_dec, self.decisions[1 + reach])
        corrected = correct(samples, levels, self.products_q, self.enable_q)
        # a bypassed word shows a zero phase, so that no block of it votes on the slope taps
        phase = self.phase_q.copy() if self.enable_q else np.zeros(self.blocks, dtype=np.int64)
        votes = TcVotes(self.errors[1 + reach] + corrected - samples >= 0, word_dec >= 2, phase)

        # phase and products of the word that entered 3 + L cycles ago
        window = self.early_q + np.cumsum(self.sums[0])
        phase = block_phase(window, cfg.gain)
        products = block_products(window, cfg.gain, taps)

        # early window part of the word that entered 2 + L cycles ago
        oldest = self.sums[2 * reach - 1]
        early = np.cumsum(oldest[::-1])[::-1] + sum(int(s.sum()) for s in self.sums[:2 * reach - 1])

        # votes and block sums of the word that entered 2 cycles ago
        error = np.asarray(error, dtype=np.int64)
        clipped = np.minimum(np.maximum(error, -CLIP), CLIP)
        level = 2 * self.decisions[0] - 3
        mm_votes = block_votes(clipped, level, self.last_clip, self.last_level)
        sums = mm_votes.reshape(self.blocks, BLOCK).sum(axis=1)

        self.out_q = corrected
        self.votes_q = votes
        self.enable_q = bool(cfg.enable)
        self.phase_q = phase
        self.products_q = products
        self.early_q = early
        self.sums = [sums] + self.sums[:-1]
        self.last_clip = int(clipped[-1])
        self.last_level = int(level[-1])
        self.errors = [error.copy()] + self.errors[:-1]
        self.decisions = [np.asarray(dec, dtype=np.int64).copy()] + self.decisions[:-1]
        self.samples = [np.asarray(eq, dtype=np.int64).copy()] + self.samples[:-1]
        return out


WINDOW_LOW = 0xA00
WINDOW_HIGH = 0xAFF
ADDR_CFG = 0xA00
ADDR_SLOPE = 0xA40
CFG_MASK = 0x0000_FF01
CFG_RESET = 0x0000_8801


class TcRegisters:
    """Register window 0xA00 to 0xAFF, kept by the timing correction.

    SLOPE[m] from 0xA40 sits in the window but is answered by adaptation,
    so the part handed to this model ends below it, and the register model
    leaves the addresses above the slope taps unmapped as the window does."""

    low = WINDOW_LOW
    high = ADDR_SLOPE - 1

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
