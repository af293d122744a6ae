"""Bit-exact cycle model of avr_cdr and its register window."""

from dataclasses import dataclass

import numpy as np

from dv.model.frontend import BUILDS, CMD_CDR_STEP_DOWN, CMD_CDR_STEP_UP, signed


@dataclass
class CdrConfig:
    enable: bool = False
    hold: bool = False
    step_up: bool = False
    step_down: bool = False
    kp_shift: int = 6
    ki_shift: int = 14
    lock_window_log2: int = 8
    lock_threshold: int = 0x20


CODE_STEPS = 64
FRACTION = 1 << 24
HALF_STEP = 1 << 23
OFFSET_MAX = 3 << 23
PHASE_MODULO = 1 << 30
IMAX = {"large": 51_539_608, "small": 25_769_804}
GAIN_SCALE = {"large": 1, "small": 0}


def phase_votes(dec, err, previous_dec, previous_err):
    """Sum of the Mueller-Muller votes of one word, pair 0 from the kept symbol."""
    dec = np.concatenate([[previous_dec], np.asarray(dec, dtype=np.int64)])
    err = np.concatenate([[previous_err], np.asarray(err, dtype=np.int64)])
    sign = np.where(dec >= 2, 1, -1)
    error = np.where(err == 1, 1, -1)
    magnitude = np.where((dec == 0) | (dec == 3), 3, 1)
    cross = error[1:] * sign[:-1] - error[:-1] * sign[1:]
    votes = np.where(magnitude[1:] == magnitude[:-1], magnitude[1:] * cross // 2, 0)
    return int(votes.sum())


class CdrModel:
    """avr_cdr: phase detector, loop filter, slew limiter and lock detector."""

    def __init__(self, build):
        self.n = BUILDS[build]["syms"]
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
        self.lock_count = 0
        self.balance = 0
        self.saturated = 0
        self.integ_ref = 0
        self.locked = False

    def phase(self):
        return (self.code * FRACTION + self.offset) % PHASE_MODULO

    def status(self):
        return {"code": self.code, "locked": self.locked, "integ": self.integ, "phase": self.phase()}

    def _clear_lock(self):
        self.lock_count = 0
        self.balance = 0
        self.saturated = 0
        self.integ_ref = self.integ
        self.locked = False

    def step(self, dec, err, cfg, rst_n=True, dp_rst_n=True):
        if not rst_n:
            self.reset()
            return self.code, self.status()
        if not dp_rst_n:
            self.reset_datapath()
            return self.code, self.status()
        outputs = (self.code, self.status())

        runs = cfg.enable and not cfg.hold
        next_pd = phase_votes(dec, err, self.prev_dec, self.prev_err)
        self.prev_dec = int(dec[-1])
        self.prev_err = int(err[-1])

        if runs:
            # loop filter and slew limiter
            step = 1 if self.offset > HALF_STEP else (-1 if self.offset < -HALF_STEP else 0)
            prop = (self.pd_sum << 24) >> (cfg.kp_shift + self.gain_scale)
            incr = (self.pd_sum << 24) >> (cfg.ki_shift + self.gain_scale)
            raw = self.offset - step * FRACTION + prop + self.integ
            sat = raw > OFFSET_MAX or raw < -OFFSET_MAX

            # lock detector
            window = 1 << cfg.lock_window_log2
            balance = self.balance + self.pd_sum
            saturated = self.saturated + int(sat)
            if self.lock_count >= window - 1:
                limit = cfg.lock_threshold * window
                drift = self.integ - self.integ_ref
                self.locked = (-limit <= balance <= limit
                               and -cfg.lock_threshold * 16384 <= drift <= cfg.lock_threshold * 16384
                               and 2 * saturated <= window)
                self.lock_count = 0
                self.balance = 0
                self.saturated = 0
                self.integ_ref = self.integ
            else:
                self.lock_count += 1
                self.balance = balance
                self.saturated = saturated

            self.offset = min(max(raw, -OFFSET_MAX), OFFSET_MAX)
            if not sat:
                self.integ = min(max(self.integ + incr, -self.imax), self.imax)
            self.code = (self.code + step) % CODE_STEPS
        else:
            self._clear_lock()
            if cfg.enable and cfg.hold:
                command = int(bool(cfg.step_up)) - int(bool(cfg.step_down))
                self.code = (self.code + command) % CODE_STEPS

        self.pd_sum = next_pd
        return outputs


WINDOW_LOW = 0x300
WINDOW_HIGH = 0x3FF
ADDR_CFG = 0x300
ADDR_LOCK_CFG = 0x304
ADDR_STATUS = 0x308
ADDR_INTEG = 0x30C
ADDR_PHASE = 0x310

# writable bits and reset value
RW_REGISTERS = {
    ADDR_CFG: (0x0001_1F1F, 0x0000_0E06),
    ADDR_LOCK_CFG: (0x0000_FF0F, 0x0000_2008),
}
RO_REGISTERS = (ADDR_STATUS, ADDR_INTEG, ADDR_PHASE)


class CdrRegisters:
    """Register window 0x300 to 0x3FF, kept by the clock recovery."""

    low = WINDOW_LOW
    high = WINDOW_HIGH

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {addr: reset for addr, (_, reset) in RW_REGISTERS.items()}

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
            return cdr["code"] | int(cdr["locked"]) << 8, False
        if addr == ADDR_INTEG:
            return cdr["integ"] & 0xFFFF_FFFF, False
        if addr == ADDR_PHASE:
            return cdr["phase"], False
        return 0, True

    def step(self, write):
        if write is None:
            return
        addr, data, mask = write
        writable = RW_REGISTERS[addr][0]
        self.values[addr] = self.values[addr] & ~(mask & writable) | (data & mask & writable)

    def config(self, enable, command):
        cfg = self.values[ADDR_CFG]
        lock = self.values[ADDR_LOCK_CFG]
        return CdrConfig(enable=enable, hold=bool(cfg >> 16 & 1),
                         step_up=bool(command & CMD_CDR_STEP_UP),
                         step_down=bool(command & CMD_CDR_STEP_DOWN),
                         kp_shift=cfg & 0x1F, ki_shift=cfg >> 8 & 0x1F,
                         lock_window_log2=lock & 0xF, lock_threshold=lock >> 8 & 0xFF)
