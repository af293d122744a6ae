"""Pulse-response PAM4 channel with the interpolator, ADC and sub-ADC mismatch."""

from dataclasses import dataclass, field

import numpy as np

PHASES = 64
ADC_MIN = -64
ADC_MAX = 63
LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])


@dataclass
class Pulse:
    """Pulse response tabulated at PHASES points per UI.

    Entry m is the response at m / PHASES - pre UI from the reference phase,
    so entry pre * PHASES is the main cursor at code 0 with no offset.
    """

    table: np.ndarray
    pre: int
    post: int

    @property
    def span(self):
        return self.pre + self.post + 1

    def at(self, x):
        """Response at x UI from the reference phase, linear between phases."""
        pos = (np.asarray(x, dtype=float) + self.pre) * PHASES
        last = len(self.table) - 1
        base = np.floor(pos)
        frac = pos - base
        base = base.astype(np.int64)
        inside = (base >= 0) & (base < last)
        # the clamp and the mask apply only to a point beyond the table
        within = inside.all()
        if not within:
            base = np.minimum(np.maximum(base, 0), last - 1)
        value = np.take(self.table, base) * (1.0 - frac) + np.take(self.table[1:], base) * frac
        return value if within else np.where(inside, value, 0.0)

    def cursors(self, phase=0.0):
        """Symbol-spaced cursors -pre..post at a phase given in UI."""
        return self.at(np.arange(-self.pre, self.post + 1) + phase)


# cursor pulses of the channels with a first pre-cursor that the reset
# equalizer leaves in place
ROLL_OFF = 0.7
PULSE_PRE_UI = 6
PULSE_POST_UI = 10
PRE_CURSOR = 0.08
SECOND_POST_SHARE = 0.2
CURSOR_LEVEL_LSB = 9.5


def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    denominator = 1.0 - (2.0 * ROLL_OFF * t) ** 2
    pole = np.abs(denominator) < 1e-9
    value = np.sinc(t) * np.cos(np.pi * ROLL_OFF * t) / np.where(pole, 1.0, denominator)
    return np.where(pole, np.pi / 4 * np.sinc(1.0 / (2.0 * ROLL_OFF)), value)


def cursor_pulse(cursors):
    """Pulse whose symbol-spaced samples are the cursors, the first one a
    UI before the main cursor, joined by raised cosines."""
    x = np.arange((PULSE_PRE_UI + PULSE_POST_UI + 1) * PHASES + 1) / PHASES - PULSE_PRE_UI
    table = sum(value * raised_cosine(x - (index - 1)) for index, value in enumerate(cursors))
    return Pulse(table=table, pre=PULSE_PRE_UI, post=PULSE_POST_UI)


def pre_cursor_cursors(post):
    """Cursors of the pre-cursor channel with first post-cursor post."""
    return (PRE_CURSOR, 1.0, post, SECOND_POST_SHARE * post)


@dataclass
class ChannelConfig:
    pulse: Pulse
    amplitude: float = 1.0
    noise_rms: float = 0.0
    ppm: float = 0.0
    sj_amplitude_ui: float = 0.0
    sj_frequency: float = 0.0
    sj_phase: float = 0.0
    initial_phase_ui: float = 0.0
    sub_adc_offset: np.ndarray = field(default_factory=lambda: np.zeros(1))
    sub_adc_gain: np.ndarray = field(default_factory=lambda: np.ones(1))
    seed: int = 1


class Channel:
    """Samples the received waveform at the phase the interpolator code sets.

    Sample s (the ADC symbol index) is taken at
    s * (1 - ppm * 1e-6) + initial_phase + unwrapped_code / 64 + jitter(s)
    in transmit UI, against transmit symbol n whose reference instant is n.
    Positive ppm means a fast receiver, which the code follows upward.
    The code seen in cycle k sets the phase of the word returned for cycle
    k + 1. Code deltas are taken modulo 64 into -32..31 and accumulated, so a
    wrap of the code through a full UI neither drops nor repeats a symbol.
    """

    def __init__(self, config, symbols_per_word, sub_adcs, source=None):
        self.cfg = config
        self.n = symbols_per_word
        self.sub_adcs = sub_adcs
        self.rng = np.random.default_rng(config.seed)
        self.source = source if source is not None else self._random_source
        self.offset = np.resize(np.asarray(config.sub_adc_offset, dtype=float), sub_adcs)
        self.gain = np.resize(np.asarray(config.sub_adc_gain, dtype=float), sub_adcs)
        self.taps = np.arange(-config.pulse.pre, config.pulse.post + 1)
        self.tap_times = self.taps.astype(float)
        self.positions = np.arange(self.n)
        # a word that holds whole rounds of sub-ADCs gives every position the same trim
        self.word_trims = None
        if self.n % sub_adcs == 0:
            sub = self.positions % sub_adcs
            self.word_trims = (self.gain[sub], self.offset[sub])
        self.reset()

    def _random_source(self, count):
        return self.rng.integers(0, 4, count)

    def reset(self):
        """Power-on state: code 0, no symbols sampled yet."""
        self.cycle = 0
        self.last_code = 0
        self.unwrapped = 0
        self.slew_violations = 0
        self.last_times = np.zeros(self.n)
        self.ppm_index = 0
        self.ppm_time = 0.0
        margin = self.cfg.pulse.post + 8
        self.sym_base = -margin
        self.symbols = np.asarray(self.source(2 * margin + self.n), dtype=np.int64)

    # the stream grows by doubling its buffer, so that a long run does not
    # copy every symbol on each extension
    @property
    def symbols(self):
        return self._buffer[:self._length]

    @symbols.setter
    def symbols(self, value):
        self._buffer = np.array(value, dtype=np.int64)
        self._length = len(self._buffer)

    def reset_code(self):
        """The hardware reset returns the interpolator to code 0."""
        self.last_code = 0

    def transmitted(self, first, count):
        """Level indices of transmit symbols first..first+count-1."""
        need = first + count - self.sym_base - self._length
        if need > 0:
            extra = np.asarray(self.source(need + 4 * self.n), dtype=np.int64)
            end = self._length + len(extra)
            if end > len(self._buffer):
                grown = np.zeros(max(end, 2 * len(self._buffer)), dtype=np.int64)
                grown[:self._length] = self._buffer[:self._length]
                self._buffer = grown
            self._buffer[self._length:end] = extra
            self._length = end
        start = first - self.sym_base
        if start < 0:
            raise ValueError("symbol before the start of the stream")
        return self._buffer[start:start + count]

    def _advance_code(self, code):
        delta = (int(code) - self.last_code + 32) % PHASES - 32
        if abs(delta) > 1:
            self.slew_violations += 1
        self.unwrapped += delta
        self.last_code = int(code) % PHASES

    def set_ppm(self, ppm):
        """Changes the frequency offset from the next word on, without a phase step."""
        index = self.cycle * self.n
        self.ppm_time = self.ppm_time + (index - self.ppm_index) * (1.0 - self.cfg.ppm * 1e-6)
        self.ppm_index = index
        self.cfg.ppm = ppm

    def sample_times(self, cycle):
        cfg = self.cfg
        index = cycle * self.n + self.positions
        drift = self.ppm_time + (index - self.ppm_index) * (1.0 - cfg.ppm * 1e-6)
        t = drift + cfg.initial_phase_ui + self.unwrapped / PHASES
        if cfg.sj_amplitude_ui:
            t = t + 0.5 * cfg.sj_amplitude_ui * np.sin(
                2 * np.pi * cfg.sj_frequency * index + cfg.sj_phase)
        return index, t

    def analog(self, times):
        """Noise-free received waveform at the given instants."""
        nearest = np.floor(times).astype(np.int64)
        frac = times - nearest
        low = int(np.minimum.reduce(nearest)) - self.cfg.pulse.post
        high = int(np.maximum.reduce(nearest)) + self.cfg.pulse.pre
        levels = LEVELS[self.transmitted(low, high - low + 1)]
        sym = nearest[:, None] - self.taps[None, :]
        weight = self.cfg.pulse.at(self.tap_times[None, :] + frac[:, None])
        return self.cfg.amplitude * np.sum(weight * levels[sym - low], axis=1)

    def word(self, code):
        """ADC word of the next cycle, given the code seen in the cycle before.

        The first call returns the word of cycle 0, for which the code is the
        reset value 0.
        """
        self._advance_code(code)
        index, t = self.sample_times(self.cycle)
        self.last_times = t
        self.cycle += 1
        y = self.analog(t)
        if self.cfg.noise_rms:
            y = y + self.rng.normal(0.0, self.cfg.noise_rms, self.n)
        if self.word_trims is not None:
            gain, offset = self.word_trims
        else:
            sub = index % self.sub_adcs
            gain, offset = self.gain[sub], self.offset[sub]
        y = y * gain + offset
        return np.minimum(np.maximum(np.rint(y), ADC_MIN), ADC_MAX).astype(np.int64)

    def slip(self):
        """Transmit symbol index minus ADC symbol index at the last word's first sample."""
        return int(np.rint(self.last_times[0])) - (self.cycle - 1) * self.n


def pack_word(samples, width=7):
    """Packs signed samples into the integer value of an adc_i word."""
    mask = (1 << width) - 1
    value = 0
    for k, sample in enumerate(np.asarray(samples, dtype=np.int64).tolist()):
        value |= (sample & mask) << (width * k)
    return value


def unpack_word(value, count, width=8):
    """Splits an integer into count signed fields of width bits."""
    mask = (1 << width) - 1
    out = np.empty(count, dtype=np.int64)
    for k in range(count):
        field_value = (value >> (width * k)) & mask
        out[k] = field_value - (1 << width) if field_value >> (width - 1) else field_value
    return out
