"""Cycle model of avr_adapt: decimated sign-sign LMS, its registers and the
start set.

step() takes the inputs of one cycle, returns what the outputs show in that
cycle (all of them are registers) and advances across the edge that ends it.
Register accesses go through the window interface of the register model.
"""

from dataclasses import dataclass

import numpy as np

from dv.model.frontend import BUILDS, GAIN_ONE, MAIN_TAP, MAX_SUB_ADCS, MAX_TAPS, signed, strobe_mask
from dv.model.timing_corr import BLOCK, SLOPE_LEAD, SLOPE_TAPS, TcVotes

TAPS = 1
ESTIMATES = 2
LEVELS = 4
TRIMS = 8
SLOPES = 16
GROUPS = (TAPS, ESTIMATES, LEVELS, TRIMS, SLOPES)
ALL_GROUPS = 0x1F
PRE_CURSOR_TAP = 3
GROUP_SYMS = 16
VOTE_START = 5
MIN_PERIOD_LOG2 = 5
TRIM_VOTE_WEIGHT = 2
TAP_SPREAD_LOG2 = 2
LEVEL_SPREAD_LOG2 = 4
# ADAPT_STEP.TAPS_LOCK, the tap step exponent while hunting is enabled
TAPS_LOCK_SHIFT = 20

VALUE_FRAC = 16
TRIM_FRAC = 21
TAP_FRAC = 16
SLOPE_FRAC = 16

ADDR_TRIM = 0x100
ADDR_DET_TARGET = 0x400
ADDR_DET_LEVELS = 0x404
ADDR_ADAPT_CTRL = 0x600
ADDR_ADAPT_STEP = 0x604
ADDR_ADAPT_CFG = 0x608
ADDR_ADAPT_STATUS = 0x60C
ADDR_START_TARGET = 0x610
ADDR_START_LEVELS = 0x614
ADDR_START_SLOPE = 0x640
ADDR_START_TAP = 0x680
ADDR_START_TRIM = 0x700
ADDR_SLOPE = 0xA40

# writable bits and reset values of the plain registers
CONTROL_REGISTERS = {
    ADDR_ADAPT_CTRL: (0x0000_1F1F, 0x0000_0000),
    ADDR_ADAPT_STEP: (0x00FF_FFFF, 0x0065_4676),
    ADDR_ADAPT_CFG: (0x00FF_FF0F, 0x0040_6005),
}
TARGET_MASK = 0x0000_FFFF
LEVELS_MASK = 0xFFFF_FFFF
TRIM_MASK = 0x01FF_00FF
TAP_MASK = 0x0000_00FF
SLOPE_MASK = 0x0000_00FF
TARGET_RESET = 0x0000_2040
START_TARGET_RESET = 0x0000_1428
START_TAP_RESET = {PRE_CURSOR_TAP: -8, MAIN_TAP: 64, MAIN_TAP + 1: -24}
LEVELS_RESET = 0x3C14_ECC4
TRIM_RESET = 0x0100_0000
UPDATES_MODULO = 1 << 16
# reset values of the slope taps and of their start set
SLOPE_RESET = (-5, 9, -20, 62, 24, -59, -14)
START_SLOPE_RESET = SLOPE_RESET


def clamp(value, low, high, frac):
    return min(max(value, low << frac), (high << frac) + (1 << frac) - 1)


def inside(value, low, high, frac):
    return (low << frac) <= value <= (high << frac) + (1 << frac) - 1


def middle(value, frac):
    return (value << frac) + (1 << (frac - 1))


def target_fields(word):
    return signed(word, 8), signed(word >> 8, 8)


def level_fields(word):
    return [signed(word >> (8 * index), 8) for index in range(4)]


def trim_fields(word):
    return signed(word, 8), word >> 16 & 0x1FF


def ratio_holds(word, ratio):
    h0, h1 = target_fields(word)
    return 128 * abs(h1) <= ratio * abs(h0)


@dataclass
class FfeUpdate:
    valid: bool
    coef: np.ndarray


class AdaptModel:
    """avr_adapt. In every cycle call context() with the control inputs of
    the cycle before any register access is answered, then step()."""

    name = "adapt"

    def __init__(self, build):
        sizes = BUILDS[build]
        self.n = sizes["syms"]
        self.s = sizes["sub_adcs"]
        self.t = sizes["taps"]
        self.g = self.n // GROUP_SYMS
        self.s_log2 = self.s.bit_length() - 1
        self.sub = (np.arange(self.n) - 4) % self.s
        self.group_positions = np.arange(GROUP_SYMS)
        # history index of the sample that feeds tap t at group position i
        self.tap_lag = self.n + self.group_positions[None, :] - np.arange(self.t)[:, None]
        self.reset()

    # state
    def reset(self):
        self.control = {addr: reset for addr, (_, reset) in CONTROL_REGISTERS.items()}
        self.start_target = START_TARGET_RESET
        self.start_levels = LEVELS_RESET
        self.start_taps = np.zeros(MAX_TAPS, dtype=np.int64)
        for tap, coef in START_TAP_RESET.items():
            self.start_taps[tap] = coef
        self.start_trims = [TRIM_RESET] * MAX_SUB_ADCS
        self.start_slopes = list(START_SLOPE_RESET)
        self._set_target(TARGET_RESET)
        self._set_levels(LEVELS_RESET)
        self.slope_acc = [middle(value, SLOPE_FRAC) for value in SLOPE_RESET]
        self.offset_acc = [middle(0, TRIM_FRAC)] * self.s
        self.gain_acc = [middle(GAIN_ONE, TRIM_FRAC)] * self.s
        self.tap_fraction = [1 << (TAP_FRAC - 1)] * self.t
        self.update_q = FfeUpdate(False, np.zeros(MAX_TAPS, dtype=np.int64))
        self.update_start = False
        self.updated_q = 0
        self.ctx = {"auto": False, "run": 0, "start_load": False, "hunt": False}
        self.reset_datapath()

    def reset_datapath(self):
        self.q = 0
        self.wrapped = False
        self.samples = [np.zeros(self.n, dtype=np.int64) for _ in range(4)]
        self.vote_words = [self._no_votes(), self._no_votes()]
        self.last_dec = 0
        self.updates = 0
        self.updated_q = 0
        self._clear_period()
        self.h0_acc = middle(self.h0_acc >> VALUE_FRAC, VALUE_FRAC)
        self.h1_acc = middle(self.h1_acc >> VALUE_FRAC, VALUE_FRAC)
        self.level_acc = [middle(a >> VALUE_FRAC, VALUE_FRAC) for a in self.level_acc]
        self.offset_acc = [middle(a >> TRIM_FRAC, TRIM_FRAC) for a in self.offset_acc]
        self.gain_acc = [middle(a >> TRIM_FRAC, TRIM_FRAC) for a in self.gain_acc]
        self.slope_acc = [middle(a >> SLOPE_FRAC, SLOPE_FRAC) for a in self.slope_acc]
        self.tap_fraction = [1 << (TAP_FRAC - 1)] * self.t

    def _no_votes(self):
        return TcVotes(np.zeros(self.n, dtype=bool), np.zeros(self.n, dtype=bool),
                       np.zeros(self.g, dtype=np.int64))

    def _clear_period(self):
        self.v_tap = np.zeros(self.t, dtype=np.int64)
        self.tap_plus = np.zeros(self.t, dtype=np.int64)
        self.v_h0 = self.v_h1 = self.v_outer = self.v_inner1 = self.v_inner2 = 0
        self.v_upper = np.zeros(self.s, dtype=np.int64)
        self.v_lower = np.zeros(self.s, dtype=np.int64)
        self.seen_upper = np.zeros(self.s, dtype=bool)
        self.seen_lower = np.zeros(self.s, dtype=bool)
        self.level_count = np.zeros(4, dtype=np.int64)
        self.v_slope = np.zeros(SLOPE_TAPS, dtype=np.int64)
        self.slope_plus = np.zeros(SLOPE_TAPS, dtype=np.int64)
        self.slope_counted = 0
        self.period_ok = ALL_GROUPS
        self.pending = None

    def _set_target(self, word):
        h0, h1 = target_fields(word)
        self.h0_acc = middle(h0, VALUE_FRAC)
        self.h1_acc = middle(h1, VALUE_FRAC)

    def _set_levels(self, word):
        self.level_acc = [middle(level, VALUE_FRAC) for level in level_fields(word)]

    # register fields
    @property
    def manual(self):
        return self.control[ADDR_ADAPT_CTRL] & ALL_GROUPS

    @property
    def freeze(self):
        return self.control[ADDR_ADAPT_CTRL] >> 8 & ALL_GROUPS

    def step_exponent(self, group):
        return self.control[ADDR_ADAPT_STEP] >> (4 * GROUPS.index(group)) & 0xF

    def tap_step_exponent(self, hunt):
        """TAPS_LOCK while hunt_enable is set, else TAPS."""
        if hunt:
            return self.control[ADDR_ADAPT_STEP] >> TAPS_LOCK_SHIFT & 0xF
        return self.step_exponent(TAPS)

    @property
    def period(self):
        return 1 << max(self.control[ADDR_ADAPT_CFG] & 0xF, MIN_PERIOD_LOG2)

    @property
    def ratio(self):
        return self.control[ADDR_ADAPT_CFG] >> 8 & 0xFF

    @property
    def slope_threshold(self):
        return self.control[ADDR_ADAPT_CFG] >> 16 & 0xFF

    # values
    def h0(self):
        return self.h0_acc >> VALUE_FRAC

    def h1(self):
        return self.h1_acc >> VALUE_FRAC

    def levels(self):
        return [a >> VALUE_FRAC for a in self.level_acc]

    _trims_key = None

    def trims(self):
        # the trims change once per update period at most, so the arrays of
        # the last accumulators are kept, read-only as they are shared
        key = (tuple(self.offset_acc), tuple(self.gain_acc))
        if key != self._trims_key:
            offsets = np.zeros(MAX_SUB_ADCS, dtype=np.int64)
            gains = np.full(MAX_SUB_ADCS, GAIN_ONE, dtype=np.int64)
            offsets[:self.s] = np.array(self.offset_acc, dtype=np.int64) >> TRIM_FRAC
            gains[:self.s] = np.array(self.gain_acc, dtype=np.int64) >> TRIM_FRAC
            offsets.flags.writeable = gains.flags.writeable = False
            self._trims_key, self._trims = key, (offsets, gains)
        return self._trims

    def slopes(self):
        return np.array([a >> SLOPE_FRAC for a in self.slope_acc], dtype=np.int64)

    def target_word(self):
        return (self.h1() & 0xFF) << 8 | (self.h0() & 0xFF)

    def levels_word(self):
        return sum((level & 0xFF) << (8 * index) for index, level in enumerate(self.levels()))

    def trim_word(self, k):
        return (self.gain_acc[k] >> TRIM_FRAC) << 16 | (self.offset_acc[k] >> TRIM_FRAC) & 0xFF

    def owned(self, auto=None):
        auto = self.ctx["auto"] if auto is None else auto
        mask = ALL_GROUPS if auto else self.manual
        return mask & ~self.freeze & ALL_GROUPS

    def active(self):
        return self.owned() & self.ctx["run"]

    # control inputs of the cycle, before register accesses are answered
    def context(self, auto, run, start_load, hunt=False):
        self.ctx = {"auto": bool(auto), "run": int(run), "start_load": bool(start_load), "hunt": bool(hunt)}

    def outputs(self):
        offsets, gains = self.trims()
        return {"update": FfeUpdate(self.update_q.valid, self.update_q.coef.copy()),
                "h0": self.h0(), "h1": self.h1(), "levels": tuple(self.levels()),
                "offsets": offsets, "gains": gains, "slopes": self.slopes(), "owned": self.owned(),
                "updated": self.updated_q}

    # register window
    def maps(self, addr):
        if ADDR_TRIM <= addr < ADDR_TRIM + 4 * self.s:
            return True
        if addr in (ADDR_DET_TARGET, ADDR_DET_LEVELS, ADDR_START_TARGET, ADDR_START_LEVELS,
                    ADDR_ADAPT_STATUS) or addr in CONTROL_REGISTERS:
            return True
        if ADDR_START_TAP <= addr < ADDR_START_TAP + 4 * self.t:
            return True
        if ADDR_START_SLOPE <= addr < ADDR_START_SLOPE + 4 * SLOPE_TAPS:
            return True
        if ADDR_SLOPE <= addr < ADDR_SLOPE + 4 * SLOPE_TAPS:
            return True
        return ADDR_START_TRIM <= addr < ADDR_START_TRIM + 4 * self.s

    def shown(self, dp_rst_n=True):
        """What reads return in the current cycle, taken before step().
        UPDATES reads 0 while the data-path reset is asserted."""
        updates = self.updates if dp_rst_n else 0
        return {"target": self.target_word(), "levels": self.levels_word(),
                "trims": [self.trim_word(k) for k in range(self.s)],
                "slopes": [int(value) & SLOPE_MASK for value in self.slopes()],
                "status": self.owned() | self.active() << 8 | updates << 16}

    def read(self, addr, shown):
        if ADDR_TRIM <= addr < ADDR_TRIM + 4 * self.s:
            return shown["trims"][(addr - ADDR_TRIM) // 4]
        if addr == ADDR_DET_TARGET:
            return shown["target"]
        if addr == ADDR_DET_LEVELS:
            return shown["levels"]
        if addr == ADDR_ADAPT_STATUS:
            return shown["status"]
        if addr in CONTROL_REGISTERS:
            return self.control[addr]
        if addr == ADDR_START_TARGET:
            return self.start_target
        if addr == ADDR_START_LEVELS:
            return self.start_levels
        if ADDR_START_TAP <= addr < ADDR_START_TAP + 4 * self.t:
            return int(self.start_taps[(addr - ADDR_START_TAP) // 4]) & 0xFF
        if ADDR_SLOPE <= addr < ADDR_SLOPE + 4 * SLOPE_TAPS:
            return shown["slopes"][(addr - ADDR_SLOPE) // 4]
        if ADDR_START_SLOPE <= addr < ADDR_START_SLOPE + 4 * SLOPE_TAPS:
            return self.start_slopes[(addr - ADDR_START_SLOPE) // 4] & SLOPE_MASK
        return self.start_trims[(addr - ADDR_START_TRIM) // 4]

    def _group_of(self, addr):
        if ADDR_TRIM <= addr < ADDR_TRIM + 4 * self.s:
            return TRIMS
        if ADDR_SLOPE <= addr < ADDR_SLOPE + 4 * SLOPE_TAPS:
            return SLOPES
        return {ADDR_DET_TARGET: ESTIMATES, ADDR_DET_LEVELS: LEVELS}.get(addr)

    def _merged(self, old, data, strb, mask):
        writable = strobe_mask(strb) & mask
        return (old & ~writable) | (data & writable)

    def write_error(self, addr, data=None, strb=0xF):
        if addr == ADDR_ADAPT_STATUS:
            return True
        group = self._group_of(addr)
        if group is not None:
            if self.owned() & group:
                return True
            if self.ctx["start_load"] and not self.freeze & group:
                return True
        if addr in (ADDR_DET_TARGET, ADDR_START_TARGET) and data is not None:
            old = self.target_word() if addr == ADDR_DET_TARGET else self.start_target
            if not ratio_holds(self._merged(old, data, strb, TARGET_MASK), self.ratio):
                return True
        return False

    def write(self, addr, data, strb):
        """A write that write_error() accepted, at the edge that ends the cycle."""
        if ADDR_TRIM <= addr < ADDR_TRIM + 4 * self.s:
            k = (addr - ADDR_TRIM) // 4
            offset, gain = trim_fields(self._merged(self.trim_word(k), data, strb, TRIM_MASK))
            self.offset_acc[k] = middle(offset, TRIM_FRAC)
            self.gain_acc[k] = middle(gain, TRIM_FRAC)
        elif addr == ADDR_DET_TARGET:
            self._set_target(self._merged(self.target_word(), data, strb, TARGET_MASK))
        elif addr == ADDR_DET_LEVELS:
            self._set_levels(self._merged(self.levels_word(), data, strb, LEVELS_MASK))
        elif addr in CONTROL_REGISTERS:
            self.control[addr] = self._merged(self.control[addr], data, strb, CONTROL_REGISTERS[addr][0])
        elif addr == ADDR_START_TARGET:
            self.start_target = self._merged(self.start_target, data, strb, TARGET_MASK)
        elif addr == ADDR_START_LEVELS:
            self.start_levels = self._merged(self.start_levels, data, strb, LEVELS_MASK)
        elif ADDR_START_TAP <= addr < ADDR_START_TAP + 4 * self.t:
            t = (addr - ADDR_START_TAP) // 4
            word = self._merged(int(self.start_taps[t]) & 0xFF, data, strb, TAP_MASK)
            self.start_taps[t] = signed(word, 8)
        elif ADDR_START_TRIM <= addr < ADDR_START_TRIM + 4 * self.s:
            k = (addr - ADDR_START_TRIM) // 4
            self.start_trims[k] = self._merged(self.start_trims[k], data, strb, TRIM_MASK)
        elif ADDR_SLOPE <= addr < ADDR_SLOPE + 4 * SLOPE_TAPS:
            m = (addr - ADDR_SLOPE) // 4
            word = self._merged(int(self.slopes()[m]) & SLOPE_MASK, data, strb, SLOPE_MASK)
            self.slope_acc[m] = middle(signed(word, 8), SLOPE_FRAC)
        elif ADDR_START_SLOPE <= addr < ADDR_START_SLOPE + 4 * SLOPE_TAPS:
            m = (addr - ADDR_START_SLOPE) // 4
            word = self._merged(self.start_slopes[m] & SLOPE_MASK, data, strb, SLOPE_MASK)
            self.start_slopes[m] = signed(word, 8)

    # votes
    def _vote(self, k, sample, slice_dec, slice_err, ffe_active):
        first = GROUP_SYMS * k
        positions = first + self.group_positions
        e = np.where(slice_err[positions] == 1, 1, -1)
        d = slice_dec[positions]
        before = np.concatenate([[self.last_dec], slice_dec])
        p = before[positions]
        sign_d = np.where(d >= 2, 1, -1)
        sign_p = np.where(p >= 2, 1, -1)

        # x[t] of position i: word c-3 at i-t, else word c-4 at N+i-t
        history = np.concatenate([self.samples[3], self.samples[2]])
        x = history[first + self.tap_lag]
        self.v_tap += np.sum(e * np.where(x >= 0, 1, -1), axis=1)
        self.tap_plus += np.count_nonzero(x >= 0, axis=1)
        self.v_h0 += int(np.sum(e * sign_d))
        self.v_h1 += int(np.sum(e * sign_p))
        outer = (d == 0) | (d == 3)
        self.v_outer += int(np.sum(e[outer]))
        self.v_inner1 += int(np.sum(e[d == 1]))
        self.v_inner2 += int(np.sum(e[d == 2]))
        self.level_count += np.bincount(d, minlength=4)
        m = 1 if ffe_active[MAIN_TAP] >= 0 else -1
        sub = self.sub[positions]
        upper = d >= 2
        np.add.at(self.v_upper, sub[upper], (e * m)[upper])
        np.add.at(self.v_lower, sub[~upper], (e * m)[~upper])
        self.seen_upper[sub[upper]] = True
        self.seen_lower[sub[~upper]] = True

    def levels_spread(self):
        """Every level was decided at least N/16 times in the period, which
        the level and trim votes need."""
        return bool(np.all(self.level_count >= self.n >> LEVEL_SPREAD_LOG2))

    def trim_votes(self):
        """Offset and gain votes of every sub-ADC: the signs of its upper and
        lower totals, counted only when it decided both halves and the
        period decided every level often enough."""
        both = self.seen_upper & self.seen_lower & self.levels_spread()
        upper = np.where(both, np.sign(self.v_upper), 0)
        lower = np.where(both, np.sign(self.v_lower), 0)
        return TRIM_VOTE_WEIGHT * (upper + lower), TRIM_VOTE_WEIGHT * (upper - lower)

    def tap_votes(self):
        """Tap totals, each counted only when at least N/4 of the samples
        that fed the tap in the period were of either sign."""
        least = self.n >> TAP_SPREAD_LOG2
        spread = (self.tap_plus >= least) & (self.n - self.tap_plus >= least)
        return np.where(spread, self.v_tap, 0)

    def _slope_vote(self, k, current):
        """Votes of block k of the vote word of the cycle before, with the
        decisions on either side from the vote words of this cycle and of
        two cycles before."""
        word = self.vote_words[0]
        phase = int(word.phase[k])
        if abs(phase) < self.slope_threshold:
            return
        sign_t = 1 if phase >= 0 else -1
        positions = BLOCK * k + np.arange(BLOCK)
        e = np.where(word.err_pos[positions], 1, -1)
        stream = np.concatenate([self.vote_words[1].dec_pos, word.dec_pos, np.asarray(current.dec_pos, dtype=bool)])
        index = self.n + positions[:, None] + SLOPE_LEAD - np.arange(SLOPE_TAPS)[None, :]
        d = np.where(stream[index], 1, -1)
        self.v_slope += sign_t * np.sum(e[:, None] * d, axis=0)
        self.slope_plus += np.count_nonzero(d > 0, axis=0)
        self.slope_counted += BLOCK

    def slope_votes(self):
        """Slope totals, each counted only when at least a quarter of the
        counted decisions at the tap's positions were of either sign."""
        spread = (4 * self.slope_plus >= self.slope_counted) & (4 * self.slope_plus <= 3 * self.slope_counted)
        return np.where(spread, self.v_slope, 0)

    def _compute_update(self, ffe_active, cdr_closed, hunt):
        """Update of the period from the totals and accumulators of this cycle."""
        pending = {}
        s = self.tap_step_exponent(hunt)
        taps = np.asarray(ffe_active[:self.t], dtype=np.int64).copy()
        fraction = list(self.tap_fraction)
        v_tap = self.tap_votes()
        for t in range(self.t):
            if t == MAIN_TAP or (t == PRE_CURSOR_TAP and cdr_closed):
                continue
            a = clamp(int(taps[t]) * (1 << TAP_FRAC) + fraction[t] - (int(v_tap[t]) << (16 - s)),
                      -128, 127, TAP_FRAC)
            taps[t] = a >> TAP_FRAC
            fraction[t] = a & ((1 << TAP_FRAC) - 1)
        pending[TAPS] = (taps, fraction)

        s = self.step_exponent(ESTIMATES)
        a0 = clamp(self.h0_acc + (self.v_h0 << (16 - s)), -128, 127, VALUE_FRAC)
        h0 = a0 >> VALUE_FRAC
        limit = (self.ratio * abs(h0)) >> 7
        a1 = self.h1_acc + (self.v_h1 << (16 - s))
        a1 = min(max(a1, max(-limit, -128) << VALUE_FRAC), (min(limit, 127) << VALUE_FRAC) + (1 << VALUE_FRAC) - 1)
        pending[ESTIMATES] = (a0, a1)

        s = self.step_exponent(LEVELS)
        acc = list(self.level_acc)
        spread = self.levels_spread()
        v_outer, v_inner1, v_inner2 = (self.v_outer, self.v_inner1, self.v_inner2) if spread else (0, 0, 0)
        outer0 = acc[0] + (v_outer << (16 - s))
        outer3 = acc[3] + (v_outer << (16 - s))
        if inside(outer0, -128, 127, VALUE_FRAC) and inside(outer3, -128, 127, VALUE_FRAC):
            acc[0], acc[3] = outer0, outer3
        acc[1] = clamp(acc[1] + (v_inner1 << (16 - s)), -128, 127, VALUE_FRAC)
        acc[2] = clamp(acc[2] + (v_inner2 << (16 - s)), -128, 127, VALUE_FRAC)
        pending[LEVELS] = acc

        s = self.step_exponent(TRIMS)
        shift = 21 - s - self.s_log2
        trims = []
        v_offset, v_gain = self.trim_votes()
        for votes, accs, low, high in ((v_offset, self.offset_acc, -128, 127),
                                       (v_gain, self.gain_acc, 0, 511)):
            total = int(votes.sum())
            new = [accs[k] + ((total - self.s * int(votes[k])) << shift) for k in range(self.s)]
            if all(inside(b, low, high, TRIM_FRAC) for b in new):
                trims.append(new)
            else:
                trims.append(list(accs))
        pending[TRIMS] = trims

        s = self.step_exponent(SLOPES)
        v_slope = self.slope_votes()
        pending[SLOPES] = [clamp(a - (int(v) << (16 - s)), -128, 127, SLOPE_FRAC)
                           for a, v in zip(self.slope_acc, v_slope)]
        return pending

    def _write_update(self, pending, groups):
        if groups & TAPS:
            taps, fraction = pending[TAPS]
            self.tap_fraction = fraction
            coef = np.zeros(MAX_TAPS, dtype=np.int64)
            coef[:self.t] = taps
            return coef
        return None

    # one cycle
    def step(self, sample, slice_dec, slice_err, ffe_active, ffe_swap, cdr_closed, rst_n=True, dp_rst_n=True,
             votes=None):
        """sample is sample_i, slice_dec and slice_err the fields of slice_i,
        ffe_active the active bank and votes the vote word of the timing
        correction (zero when None). The control inputs come from context()."""
        if not rst_n:
            self.reset()
            return self.outputs()
        out = self.outputs()
        auto, run, start_load = self.ctx["auto"], self.ctx["run"], self.ctx["start_load"]
        ffe_active = np.asarray(ffe_active, dtype=np.int64)
        load_groups = ~self.freeze & ALL_GROUPS if start_load else 0
        votes = self._no_votes() if votes is None else votes

        # tap write port: start taps are repeated while a swap meets them
        next_update = FfeUpdate(False, np.zeros(MAX_TAPS, dtype=np.int64))
        next_start = False
        if self.update_q.valid and self.update_start and ffe_swap:
            next_update = FfeUpdate(True, self.update_q.coef.copy())
            next_start = True

        updated = 0
        if dp_rst_n:
            active = self.owned(auto) & run
            self.period_ok &= active
            if self.q == self.g + 7 and self.pending is not None and not ffe_swap and not start_load:
                groups = self.period_ok
                coef = self._write_update(self.pending, groups)
                if coef is not None:
                    next_update = FfeUpdate(True, coef)
                    next_start = False
                if groups & ESTIMATES:
                    self.h0_acc, self.h1_acc = self.pending[ESTIMATES]
                if groups & LEVELS:
                    self.level_acc = self.pending[LEVELS]
                if groups & TRIMS:
                    self.offset_acc, self.gain_acc = self.pending[TRIMS]
                if not self.wrapped:
                    groups &= ~SLOPES
                if groups & SLOPES:
                    self.slope_acc = self.pending[SLOPES]
                updated = groups
                if groups:
                    self.updates = (self.updates + 1) % UPDATES_MODULO
            if VOTE_START <= self.q < VOTE_START + self.g:
                self._vote(self.q - VOTE_START, sample, np.asarray(slice_dec), np.asarray(slice_err), ffe_active)
                self._slope_vote(self.q - VOTE_START, votes)
            if self.q == self.g + 6:
                self.pending = self._compute_update(ffe_active, cdr_closed, self.ctx["hunt"])

            self.last_dec = int(np.asarray(slice_dec)[-1])
            self.samples = [np.asarray(sample, dtype=np.int64).copy()] + self.samples[:3]
            self.vote_words = [TcVotes(np.asarray(votes.err_pos, dtype=bool).copy(),
                                       np.asarray(votes.dec_pos, dtype=bool).copy(),
                                       np.asarray(votes.phase, dtype=np.int64).copy()), self.vote_words[0]]
            wrap = self.q >= self.period - 1
            restart = ffe_swap or start_load or wrap
            if restart:
                self.q = 0
                self.wrapped = wrap and not ffe_swap and not start_load
                self._clear_period()
            else:
                self.q += 1
        if ffe_swap:
            self.tap_fraction = [1 << (TAP_FRAC - 1)] * self.t

        # start-set load, after any update of the same edge
        if load_groups & ESTIMATES:
            self._set_target(self.start_target)
        if load_groups & LEVELS:
            self._set_levels(self.start_levels)
        if load_groups & TRIMS:
            for k in range(self.s):
                offset, gain = trim_fields(self.start_trims[k])
                self.offset_acc[k] = middle(offset, TRIM_FRAC)
                self.gain_acc[k] = middle(gain, TRIM_FRAC)
        if load_groups & SLOPES:
            self.slope_acc = [middle(value, SLOPE_FRAC) for value in self.start_slopes]
        if load_groups & TAPS:
            coef = np.zeros(MAX_TAPS, dtype=np.int64)
            coef[:self.t] = self.start_taps[:self.t]
            next_update = FfeUpdate(True, coef)
            next_start = True
            self.tap_fraction = [1 << (TAP_FRAC - 1)] * self.t

        if not dp_rst_n:
            self.reset_datapath()
        self.update_q = next_update
        self.update_start = next_start
        self.updated_q = updated
        return out
