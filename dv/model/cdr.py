"""Bit-exact cycle model of avr_cdr and its register window."""

from dataclasses import dataclass

import numpy as np

from dv.model.frontend import BUILDS, CMD_CDR_STEP_DOWN, CMD_CDR_STEP_UP
from dv.model.timing_corr import LATENCY as TC_LATENCY


@dataclass
class CdrConfig:
    enable: bool = False
    hold: bool = False
    step_up: bool = False
    step_down: bool = False
    restart: bool = False
    eye_arm: bool = False
    settle: bool = False
    kp_shift: int = 7
    ki_shift: int = 15
    lock_window_log2: int = 8
    lock_threshold: int = 0x20
    lock_windows: int = 3
    unlock_windows: int = 2
    sat_max: int = 8
    acq_window_log2: int = 3
    fast_log2: int = 2
    step_shift: int = 3
    rot_log2: int = 6
    ki_extra: int = 1
    fd_enable: bool = True
    fast_mant: int = 130
    fast_exp: int = 12
    rot_mant: int = 149
    rot_exp: int = 13
    integ_limit: int = 248
    wrap_min: int = 32
    fraction: int = 23
    eye_limit: int = 96
    mag_margin: int = 1
    mag_rise: int = 2
    mag_creep: int = 4
    mag_enable: bool = True


CODE_STEPS = 64
FRACTION = 1 << 24
HALF_STEP = 1 << 23
OFFSET_MAX = 3 << 23
PHASE_MODULO = 1 << 30
IMAX = {"large": 51_539_608, "small": 25_769_804}
GAIN_SCALE = {"large": 1, "small": 0}
HALF_LOG2_MAX = 4
PRODUCT_MAX = (1 << 27) - 1
ROT_SUM_MAX = (1 << 31) - 1
LOCK_COUNT_MAX = 15
FD_COUNT_MAX = 0xFFFF
MAG_TOTAL_MAX = (1 << 32) - 1


def pair_votes(dec, err):
    """Mueller-Muller vote of each pair of consecutive symbols, given as
    arrays of decisions and err_pos with the earlier symbol first."""
    sign = np.where(dec >= 2, 1, -1)
    error = np.where(err == 1, 1, -1)
    magnitude = np.where((dec == 0) | (dec == 3), 3, 1)
    cross = error[1:] * sign[:-1] - error[:-1] * sign[1:]
    return np.where(magnitude[1:] == magnitude[:-1], magnitude[1:] * cross // 2, 0)


# vote of a pair indexed by 8 c0 + c1, with c = 2 dec + err_pos of its earlier
# and later symbol, because a table lookup costs less than the sums per word
_PAIR_CODES = np.stack(np.divmod(np.arange(64), 8))
PAIR_VOTES = pair_votes(_PAIR_CODES >> 1, _PAIR_CODES & 1)[0]


def phase_votes(dec, err, previous_dec, previous_err):
    """Sum of the Mueller-Muller votes of one word, pair 0 from the kept symbol."""
    codes = 2 * np.asarray(dec, dtype=np.int64) + np.asarray(err, dtype=np.int64)
    earlier = np.concatenate([[2 * previous_dec + previous_err], codes[:-1]])
    return int(PAIR_VOTES[8 * earlier + codes].sum())


def sign(value):
    return (value > 0) - (value < 0)


def clamp(value, limit):
    return min(max(value, -limit), limit)


class CdrModel:
    """avr_cdr: phase detector, error sums, loop filter, slew limiter,
    frequency detector and lock detector."""

    def __init__(self, build):
        self.n = BUILDS[build]["syms"]
        self.eye_delay = TC_LATENCY[build] - 1
        self.imax = IMAX[build]
        self.gain_scale = GAIN_SCALE[build]
        self.code = 0
        self.reset_datapath()

    def reset(self):
        self.code = 0
        self.reset_datapath()

    def reset_datapath(self):
        self.offset = 0
        self.integ = 0
        self.pd_sum = 0
        self.prev_dec = 0
        self.prev_err = 0
        self.mag = 0
        self.mag_dec = np.zeros(self.n, dtype=np.int64)
        self.eye_count = 0
        self.eye_threshold = 0
        self.eye_dec = [np.zeros(self.n, dtype=np.int64) for _ in range(self.eye_delay)]
        self.eye_last_dec = 0
        self.eye_beyond = np.zeros(self.n, dtype=bool)
        self.fd_count = 0
        self.eye_count_window = 0
        self.mag_total = 0
        self.rot_sum = 0
        self._clear_rotation()
        self._clear_lock()

    def _clear_rotation(self):
        # half-window sums, product pipeline, spans and flags
        self.half_cycle = 0
        self.half_pd = 0
        self.half_mag = 0
        self.prev_pd = 0
        self.prev_mag = 0
        self.prev_valid = False
        self.pair_votes = 0
        self.pair_change = 0
        self.product_ready = False
        self.product = 0
        self.product_valid = False
        self.fast_sum = 0
        self.fast_count = 0
        self.rot_span_sum = 0
        self.rot_count = 0
        self.rotating = False
        self.decided = False
        self.void = True
        self.span_stepped = False
        self.freq_step = 0

    def _clear_lock(self):
        self.lock_count = 0
        self.balance = 0
        self.saturated = 0
        self.wraps = 0
        self.eye_sum = 0
        self.mag_sum = 0
        self.mag_last = None
        self.mag_earlier = None
        self.mag_floor = None
        self.mag_settle = False
        self.integ_ref = self.integ
        self.phase_pass = 0
        self.phase_fail = 0
        self.eye_pass = 0
        self.eye_fail = 0
        self.phase_lock = False
        self.eye_lock = False

    def phase(self):
        return (self.code * FRACTION + self.offset) % PHASE_MODULO

    def _acquiring(self, cfg):
        """The rotational detector may step the integrator in this cycle."""
        return self._runs(cfg) and cfg.fd_enable and not cfg.restart and self.rotating

    def status(self, cfg=None):
        acquire = cfg is not None and self._acquiring(cfg)
        return {"code": self.code, "locked": self.phase_lock, "phase_lock": self.phase_lock,
                "eye_lock": self.eye_lock, "acquire": acquire, "rotation": self.rotating,
                "integ": self.integ, "phase": self.phase(), "eye_count": self.eye_count_window,
                "fd_count": self.fd_count, "rot_sum": self.rot_sum, "mag_total": self.mag_total,
                "mag_floor": self.mag_floor or 0}

    def _runs(self, cfg):
        return bool(cfg.enable and not cfg.hold and self.dp_high)

    def step(self, dec, err, error, spacing, cfg, rst_n=True, dp_rst_n=True, eye_sample=None,
             table=None):
        """One cycle. error is the multi-bit slicer error word seen in this
        cycle and spacing the inner level spacing of the target seen in it.
        eye_sample is the corrected word of the timing correction seen in
        this cycle and table the expected values of the target seen in it,
        both zero if not given."""
        self.dp_high = bool(rst_n and dp_rst_n)
        if not rst_n:
            self.reset()
            return self.code, self.status()
        if not dp_rst_n:
            self.reset_datapath()
            return self.code, self.status()
        outputs = (self.code, self.status(cfg))

        runs = self._runs(cfg)
        acquiring = self._acquiring(cfg)
        next_pd = phase_votes(dec, err, self.prev_dec, self.prev_err)
        error = np.asarray(error, dtype=np.int64)
        inner = (self.mag_dec == 1) | (self.mag_dec == 2)
        next_mag = int(np.abs(error)[inner].sum())
        self.mag_dec = np.asarray(dec, dtype=np.int64).copy()
        next_threshold = (int(spacing) * cfg.fraction) >> 6
        self.prev_dec = int(dec[-1])
        self.prev_err = int(err[-1])

        # eye count of the corrected word, decided by the delayed slicer decisions
        eye_dec = self.eye_dec[0]
        eye_previous = np.concatenate([[self.eye_last_dec], eye_dec[:-1]])
        expected = np.zeros((4, 4), dtype=np.int64) if table is None else np.asarray(table, dtype=np.int64)
        sample = np.zeros(self.n, dtype=np.int64) if eye_sample is None else np.asarray(eye_sample, dtype=np.int64)
        next_beyond = np.abs(sample - expected[eye_dec, eye_previous]) > self.eye_threshold
        next_eye_count = int(np.count_nonzero(self.eye_beyond))
        self.eye_last_dec = int(eye_dec[-1])
        self.eye_dec = self.eye_dec[1:] + [np.asarray(dec, dtype=np.int64).copy()]

        if cfg.restart:
            self.fd_count = 0

        if runs:
            # loop filter and slew limiter
            step = 1 if self.offset > HALF_STEP else (-1 if self.offset < -HALF_STEP else 0)
            prop = (self.pd_sum << 24) >> (cfg.kp_shift + self.gain_scale)
            extra = cfg.ki_extra if cfg.fd_enable and (self.rotating or not self.phase_lock) else 0
            integral = 0 if cfg.settle else (self.pd_sum << 24) >> (cfg.ki_shift + self.gain_scale + extra)
            incr = integral + self.freq_step * (FRACTION >> cfg.step_shift)
            raw = self.offset - step * FRACTION + prop + self.integ
            sat = raw > OFFSET_MAX or raw < -OFFSET_MAX
            integ = self.integ
            if not sat:
                integ = min(max(self.integ + incr, -self.imax), self.imax)

            rotating, decided = self.rotating, self.decided
            self._rotation(cfg)
            self._lock(cfg, step, sat, rotating, decided)

            self.offset = min(max(raw, -OFFSET_MAX), OFFSET_MAX)
            self.integ = integ
            self.code = (self.code + step) % CODE_STEPS
        else:
            self._clear_rotation()
            self._clear_lock()
            if cfg.enable and cfg.hold:
                command = int(bool(cfg.step_up)) - int(bool(cfg.step_down))
                self.code = (self.code + command) % CODE_STEPS

        if cfg.restart:
            self.integ = 0
            self.integ_ref = 0

        self.pd_sum = next_pd
        self.mag = next_mag
        self.eye_count = next_eye_count
        self.eye_beyond = next_beyond
        self.eye_threshold = next_threshold
        return outputs

    def _rotation(self, cfg):
        if cfg.restart:
            self._clear_rotation()
            return
        half = 1 << min(cfg.acq_window_log2, HALF_LOG2_MAX)

        # span update of the product taken two cycles after its half-window end
        step = 0
        void = self.void or cfg.settle
        self.void = void
        if self.product_valid:
            fast_sum = self.fast_sum + self.product
            fast_count = self.fast_count + 1
            rot_sum = self.rot_span_sum + self.product
            rot_count = self.rot_count + 1
            if fast_count >= 1 << cfg.fast_log2:
                fast_dead = cfg.fast_mant << cfg.fast_exp
                if cfg.fd_enable and self.rotating and abs(fast_sum) > fast_dead:
                    step = 1 if fast_sum > 0 else -1
                self.fast_sum = self.fast_count = 0
            else:
                self.fast_sum, self.fast_count = fast_sum, fast_count
            if rot_count >= 1 << cfg.rot_log2:
                if not void:
                    rotating = abs(rot_sum) > cfg.rot_mant << cfg.rot_exp
                    if (cfg.fd_enable and self.rotating and rotating and step == 0
                            and not self.span_stepped):
                        step = 1 if rot_sum > 0 else -1
                    self.rotating = rotating
                    self.decided = True
                self.void = False
                self.span_stepped = False
                self.rot_sum = clamp(rot_sum, ROT_SUM_MAX)
                self.rot_span_sum = self.rot_count = 0
            else:
                self.span_stepped = self.span_stepped or step != 0
                self.rot_span_sum, self.rot_count = rot_sum, rot_count
        self.freq_step = step
        if step:
            self.fd_count = min(self.fd_count + 1, FD_COUNT_MAX)

        # product pipeline
        if self.product_ready:
            self.product = clamp(self.pair_votes * self.pair_change, PRODUCT_MAX)
        self.product_valid = self.product_ready

        # half-window sums
        pd_total = self.half_pd + self.pd_sum
        mag_total = self.half_mag + self.mag
        if self.half_cycle < half - 1:
            self.half_cycle += 1
            self.half_pd, self.half_mag = pd_total, mag_total
            self.product_ready = False
        else:
            self.pair_votes = self.prev_pd + pd_total
            self.pair_change = mag_total - self.prev_mag
            self.product_ready = self.prev_valid
            self.prev_pd, self.prev_mag, self.prev_valid = pd_total, mag_total, True
            self.half_cycle = 0
            self.half_pd = self.half_mag = 0

    def _lock(self, cfg, step, sat, rotating, decided):
        """rotating and decided are Rt and Rd as seen in this cycle."""
        if cfg.restart:
            self._clear_lock()
            return
        if rotating:
            self.phase_lock = False
            self.eye_lock = False
        wrap = 1 if (self.code == CODE_STEPS - 1 and step == 1) else (
            -1 if (self.code == 0 and step == -1) else 0)
        balance = self.balance + self.pd_sum
        saturated = self.saturated + int(sat)
        wraps = self.wraps + wrap
        eye_sum = self.eye_sum + self.eye_count
        mag = self.mag
        if self.mag_floor is not None:
            mag = min(mag, (self.mag_floor << 1) >> cfg.lock_window_log2)
        mag_sum = self.mag_sum + mag
        mag_settle = self.mag_settle or cfg.settle
        window = 1 << cfg.lock_window_log2
        if self.lock_count < window - 1:
            self.lock_count += 1
            self.balance = balance
            self.saturated = saturated
            self.wraps = wraps
            self.eye_sum = eye_sum
            self.mag_sum = mag_sum
            self.mag_settle = mag_settle
            if not cfg.eye_arm:
                self.eye_pass = self.eye_fail = 0
                self.eye_lock = False
            return

        limit = cfg.lock_threshold * window
        drift = self.integ - self.integ_ref
        wrap_min = cfg.wrap_min << 14
        phase_pass = (-limit <= balance <= limit
                      and -cfg.lock_threshold * (1 << 14) <= drift <= cfg.lock_threshold * (1 << 14)
                      and saturated <= cfg.sat_max
                      and abs(self.integ) <= cfg.integ_limit << 16
                      and not (self.integ > wrap_min and wraps < 0)
                      and not (self.integ < -wrap_min and wraps > 0))
        floor, last, earlier = self.mag_floor, self.mag_last, self.mag_earlier
        if last is not None and earlier is not None:
            last = min(last, earlier)
        mag_pass = not cfg.mag_enable or mag_settle or (
            (floor is None or mag_sum <= floor + (floor >> cfg.mag_margin))
            and (last is None or mag_sum <= last + (last >> cfg.mag_rise)))
        phase_pass = phase_pass and mag_pass
        eye_pass = phase_pass and eye_sum * 1024 <= cfg.eye_limit * self.n * window

        if phase_pass:
            self.phase_pass = min(self.phase_pass + 1, LOCK_COUNT_MAX)
            self.phase_fail = 0
            if self.phase_pass >= cfg.lock_windows:
                self.phase_lock = True
        else:
            self.phase_fail = min(self.phase_fail + 1, LOCK_COUNT_MAX)
            self.phase_pass = 0
            if self.phase_fail >= cfg.unlock_windows:
                self.phase_lock = False
        if rotating or not decided or not mag_pass:
            self.phase_lock = False

        if not cfg.eye_arm:
            self.eye_pass = self.eye_fail = 0
            self.eye_lock = False
        elif eye_pass:
            self.eye_pass = min(self.eye_pass + 1, LOCK_COUNT_MAX)
            self.eye_fail = 0
            if self.eye_pass >= cfg.lock_windows:
                self.eye_lock = True
        else:
            self.eye_fail = min(self.eye_fail + 1, LOCK_COUNT_MAX)
            self.eye_pass = 0
            if self.eye_fail >= cfg.unlock_windows:
                self.eye_lock = False
        if not self.phase_lock:
            self.eye_lock = False

        self.eye_count_window = eye_sum
        self.mag_total = mag_sum
        self.mag_earlier = None if mag_settle else self.mag_last
        self.mag_last = mag_sum
        if mag_sum == 0:
            self.mag_floor = None
        elif floor is None or mag_settle:
            self.mag_floor = mag_sum
        else:
            self.mag_floor = min(mag_sum, floor + (floor >> cfg.mag_creep))
        self.mag_settle = False
        self.lock_count = 0
        self.balance = 0
        self.saturated = 0
        self.wraps = 0
        self.eye_sum = 0
        self.mag_sum = 0
        self.integ_ref = self.integ


WINDOW_LOW = 0x300
WINDOW_HIGH = 0x3FF
ADDR_CFG = 0x300
ADDR_LOCK_CFG = 0x304
ADDR_STATUS = 0x308
ADDR_INTEG = 0x30C
ADDR_PHASE = 0x310
ADDR_ACQ_CFG = 0x314
ADDR_LIMIT_CFG = 0x318
ADDR_EYE_CFG = 0x31C
ADDR_EYE_COUNT = 0x320
ADDR_FD_COUNT = 0x324
ADDR_ROT_CFG = 0x328
ADDR_ROT_SUM = 0x32C
ADDR_MAG_CFG = 0x330
ADDR_MAG_SUM = 0x334
ADDR_MAG_FLOOR = 0x338

# reset values
CFG_RESET = {"large": 0x0000_0F07, "small": 0x0000_1008}
ACQ_RESET = {"large": 0x0116_0323, "small": 0x0115_0324}
ROT_CFG_RESET = {"large": 0x0D95_0C82, "small": 0x0D8B_0CA8}
RESET_CONFIG = CdrConfig()
LOCK_RESET = (RESET_CONFIG.lock_window_log2 | RESET_CONFIG.lock_threshold << 8
              | RESET_CONFIG.lock_windows << 16 | RESET_CONFIG.unlock_windows << 20
              | RESET_CONFIG.sat_max << 24)
LIMIT_RESET = RESET_CONFIG.integ_limit | RESET_CONFIG.wrap_min << 8
EYE_RESET = RESET_CONFIG.fraction | RESET_CONFIG.eye_limit << 8
MAG_RESET = (RESET_CONFIG.mag_margin | RESET_CONFIG.mag_rise << 4 | RESET_CONFIG.mag_creep << 8
             | int(RESET_CONFIG.mag_enable) << 16)

# writable bits and reset value
RW_REGISTERS = {
    ADDR_CFG: (0x0001_1F1F, None),
    ADDR_LOCK_CFG: (0xFFFF_FF0F, LOCK_RESET),
    ADDR_ACQ_CFG: (0x0137_1F37, None),
    ADDR_ROT_CFG: (0x1FFF_1FFF, None),
    ADDR_LIMIT_CFG: (0x0000_FFFF, LIMIT_RESET),
    ADDR_EYE_CFG: (0x0000_FF3F, EYE_RESET),
    ADDR_MAG_CFG: (0x0001_0777, MAG_RESET),
}
RO_REGISTERS = (ADDR_STATUS, ADDR_INTEG, ADDR_PHASE, ADDR_EYE_COUNT, ADDR_FD_COUNT, ADDR_ROT_SUM, ADDR_MAG_SUM,
                ADDR_MAG_FLOOR)


class CdrRegisters:
    """Register window 0x300 to 0x3FF, kept by the clock recovery."""

    low = WINDOW_LOW
    high = WINDOW_HIGH

    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        self.values = {addr: reset for addr, (_, reset) in RW_REGISTERS.items()}
        self.values[ADDR_CFG] = CFG_RESET[self.build]
        self.values[ADDR_ACQ_CFG] = ACQ_RESET[self.build]
        self.values[ADDR_ROT_CFG] = ROT_CFG_RESET[self.build]

    def kind(self, addr):
        if addr in self.values:
            return "rw"
        if addr in RO_REGISTERS:
            return "ro"
        return None

    def read(self, addr, status):
        cdr = status["cdr"]
        if addr in self.values:
            return self.values[addr], False
        if addr == ADDR_STATUS:
            return (cdr["code"] | int(cdr["phase_lock"]) << 8 | int(cdr["eye_lock"]) << 9
                    | int(cdr["acquire"]) << 10 | int(cdr["rotation"]) << 11), False
        if addr == ADDR_INTEG:
            return cdr["integ"] & 0xFFFF_FFFF, False
        if addr == ADDR_PHASE:
            return cdr["phase"], False
        if addr == ADDR_EYE_COUNT:
            return cdr["eye_count"], False
        if addr == ADDR_FD_COUNT:
            return cdr["fd_count"], False
        if addr == ADDR_ROT_SUM:
            return cdr["rot_sum"] & 0xFFFF_FFFF, False
        if addr == ADDR_MAG_SUM:
            return cdr["mag_total"], False
        if addr == ADDR_MAG_FLOOR:
            return cdr["mag_floor"], False
        return 0, True

    def step(self, write):
        if write is None:
            return
        addr, data, mask = write
        writable = RW_REGISTERS[addr][0]
        self.values[addr] = self.values[addr] & ~(mask & writable) | (data & mask & writable)

    def config(self, enable, command, restart=False, eye_arm=False, settle=False):
        cfg = self.values[ADDR_CFG]
        lock = self.values[ADDR_LOCK_CFG]
        acq = self.values[ADDR_ACQ_CFG]
        limit = self.values[ADDR_LIMIT_CFG]
        eye = self.values[ADDR_EYE_CFG]
        rot = self.values[ADDR_ROT_CFG]
        mag = self.values[ADDR_MAG_CFG]
        return CdrConfig(enable=enable, hold=bool(cfg >> 16 & 1),
                         step_up=bool(command & CMD_CDR_STEP_UP),
                         step_down=bool(command & CMD_CDR_STEP_DOWN),
                         restart=restart, eye_arm=eye_arm, settle=settle,
                         kp_shift=cfg & 0x1F, ki_shift=cfg >> 8 & 0x1F,
                         lock_window_log2=lock & 0xF, lock_threshold=lock >> 8 & 0xFF,
                         lock_windows=lock >> 16 & 0xF, unlock_windows=lock >> 20 & 0xF,
                         sat_max=lock >> 24 & 0xFF,
                         acq_window_log2=acq & 0x7, fast_log2=acq >> 4 & 0x3,
                         step_shift=acq >> 8 & 0x1F, rot_log2=acq >> 16 & 0x7,
                         ki_extra=acq >> 20 & 0x3,
                         fd_enable=bool(acq >> 24 & 1),
                         fast_mant=rot & 0xFF, fast_exp=rot >> 8 & 0x1F,
                         rot_mant=rot >> 16 & 0xFF, rot_exp=rot >> 24 & 0x1F,
                         integ_limit=limit & 0xFF, wrap_min=limit >> 8 & 0xFF,
                         fraction=eye & 0x3F, eye_limit=eye >> 8 & 0xFF,
                         mag_margin=mag & 0x7, mag_rise=mag >> 4 & 0x7, mag_creep=mag >> 8 & 0x7,
                         mag_enable=bool(mag >> 16 & 1))
