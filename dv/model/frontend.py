"""Bit-exact cycle models of the front end: capture, target, equalizer and slicer.

Every model has reset() and step(...). step takes the values on the unit's
input ports in one cycle, returns what its output ports show in that cycle,
and then advances its registers across the edge that ends the cycle. A reset
input that is low in a cycle clears the registers it owns, both for the
outputs of that cycle and after the edge.
"""

import functools
from dataclasses import dataclass, field

import numpy as np

BUILDS = {
    "large": {"syms": 160, "sub_adcs": 32, "taps": 24, "lanes": 2, "words_per_pair": 1},
    "small": {"syms": 80, "sub_adcs": 16, "taps": 12, "lanes": 1, "words_per_pair": 2},
}
MAX_SUB_ADCS = 32
MAX_TAPS = 24
PRE_TAPS = 4
MAIN_TAP = 4
COEF_ONE = 64
GAIN_ONE = 256
SAMPLE_LOW = -128
SAMPLE_HIGH = 127


def saturate(value, low, high):
    return np.minimum(np.maximum(value, low), high)


@dataclass
class CapConfig:
    offset: np.ndarray = field(default_factory=lambda: np.zeros(MAX_SUB_ADCS, dtype=np.int64))
    gain: np.ndarray = field(default_factory=lambda: np.full(MAX_SUB_ADCS, GAIN_ONE, dtype=np.int64))
    window_log2: int = 10
    select: int = 0


def trim_samples(adc, offset, gain):
    """Offset and gain trim of one word, given per-sample trims."""
    t = 8 * np.asarray(adc, dtype=np.int64) + offset
    p = t * gain
    return saturate((p + 512) >> 10, -128, 127)


class CapModel:
    """avr_adc_cap: port register, trim register and windowed statistics."""

    def __init__(self, build):
        self.n = BUILDS[build]["syms"]
        self.s = BUILDS[build]["sub_adcs"]
        self.sub = np.arange(self.n) % self.s
        self.reset()

    def reset(self):
        zero = np.zeros(self.n, dtype=np.int64)
        self.port_q = zero.copy()
        self.port_valid = False
        self.trim_q = zero.copy()
        self.trim_valid = False
        self.stat_q = zero.copy()
        self.stat_valid = False
        self.acc_sum = np.zeros(self.s, dtype=np.int64)
        self.acc_mag = np.zeros(self.s, dtype=np.int64)
        self.count = 0
        self.latched_sum = np.zeros(self.s, dtype=np.int64)
        self.latched_mag = np.zeros(self.s, dtype=np.int64)

    def status(self, select):
        if select >= self.s:
            return 0, 0
        return int(self.latched_sum[select]), int(self.latched_mag[select])

    def step(self, adc, cfg, rst_n=True):
        if not rst_n:
            self.reset()
            return self.trim_q.copy(), (0, 0)
        sample_o = self.trim_q.copy()
        status_o = self.status(cfg.select)

        # statistics of the word held in the stat stage
        if self.stat_valid:
            words = self.stat_q.reshape(-1, self.s)
            self.acc_sum += words.sum(axis=0)
            self.acc_mag += np.abs(words).sum(axis=0)
            if self.count >= (1 << cfg.window_log2) - 1:
                self.latched_sum = self.acc_sum.copy()
                self.latched_mag = self.acc_mag.copy()
                self.acc_sum[:] = 0
                self.acc_mag[:] = 0
                self.count = 0
            else:
                self.count += 1

        # pipeline
        self.stat_q, self.stat_valid = self.trim_q, self.trim_valid
        sub = self.sub
        self.trim_q = trim_samples(self.port_q, np.asarray(cfg.offset)[sub], np.asarray(cfg.gain)[sub])
        self.trim_valid = self.port_valid
        self.port_q = np.asarray(adc, dtype=np.int64).copy()
        self.port_valid = True
        return sample_o, status_o


@dataclass
class DetConfig:
    h0: int = 64
    h1: int = 32
    levels: tuple = (-60, -20, 20, 60)
    rel_shift: int = 2


def target_table(cfg):
    """Expected values E[current][previous] of the two-tap target."""
    level = np.asarray(cfg.levels, dtype=np.int64)
    s = cfg.h0 * level[:, None] + cfg.h1 * level[None, :] + 32
    return saturate(s >> 6, -512, 511)


class TargetModel:
    """avr_target: registered expected-value table."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.table_q = np.zeros((4, 4), dtype=np.int64)
        self.table_key = None

    def step(self, cfg, rst_n=True):
        if not rst_n:
            self.reset()
            return self.table_q.copy()
        out = self.table_q.copy()
        # the table is rebuilt only when the target or the levels change
        key = (cfg.h0, cfg.h1, tuple(cfg.levels))
        if key != self.table_key:
            self.table_q = target_table(cfg)
            self.table_key = key
        return out


@dataclass
class FfeCtl:
    wr_valid: bool = False
    wr_tap: int = 0
    wr_data: int = 0
    swap: bool = False


@functools.lru_cache(maxsize=None)
def _slice_index(n):
    """Flat index of [symbol, 0, previous] in an (n, 4, 4) array."""
    return 16 * np.arange(n)[:, None] + np.arange(4)[None, :]


def _slice_codes(eq, table):
    """Per symbol and previous decision, the decision in bits 1:0 and err_pos in bit 2."""
    difference = eq[:, None, None] - table[None, :, :]
    decision = np.argmin(np.abs(difference), axis=1)
    positive = np.take(difference, _slice_index(len(eq)) + 4 * decision) >= 0
    return decision + 4 * positive


@functools.lru_cache(maxsize=64)
def _slice_lookup(table_bytes):
    """_slice_codes of every equalized sample value, for one table."""
    table = np.frombuffer(table_bytes, dtype=np.int64).reshape(4, 4)
    return _slice_codes(np.arange(SAMPLE_LOW, SAMPLE_HIGH + 1), table)


def slice_word(eq, table, carry):
    """Decision-feedback slicer over one word, sequential chain from carry."""
    eq = np.asarray(eq, dtype=np.int64)
    table = np.asarray(table, dtype=np.int64)
    n = len(eq)
    if n and np.minimum.reduce(eq) >= SAMPLE_LOW and np.maximum.reduce(eq) <= SAMPLE_HIGH:
        codes = np.take(_slice_lookup(table.tobytes()), eq - SAMPLE_LOW, axis=0)
    else:
        codes = _slice_codes(eq, table)

    # the chain follows the codes alone, as the decision is in their low bits
    step = codes.ravel().tolist()
    chosen = []
    code = int(carry)
    for first in range(0, 4 * n, 4):
        code = step[first + (code & 3)]
        chosen.append(code)
    chosen = np.array(chosen, dtype=np.int64)
    return chosen & 3, chosen >> 2


def equalize(history, coef, n, taps):
    """Exact sums for one word. history holds taps-1 kept samples then the word."""
    return np.convolve(np.asarray(history, dtype=np.int64), np.asarray(coef[:taps], dtype=np.int64), "valid")[:n]


class FfeModel:
    """avr_ffe: coefficient banks, FIR pipeline and the speculative slicer."""

    def __init__(self, build):
        self.n = BUILDS[build]["syms"]
        self.taps = BUILDS[build]["taps"]
        self.reset()

    def reset(self):
        self.banks = np.zeros((2, self.taps), dtype=np.int64)
        self.banks[:, MAIN_TAP] = COEF_ONE
        self.active = 0
        self.reset_datapath()

    def reset_datapath(self):
        self.kept = np.zeros(self.taps - 1, dtype=np.int64)
        self.acc_q = np.zeros(self.n, dtype=np.int64)
        self.eq_q = np.zeros(self.n, dtype=np.int64)
        self.dec_q = np.zeros(self.n, dtype=np.int64)
        self.err_q = np.zeros(self.n, dtype=np.int64)

    def status(self):
        return {"active_bank": self.active,
                "active": self.banks[self.active].copy(),
                "shadow": self.banks[1 - self.active].copy()}

    def step(self, sample, ctl, table, rst_n=True, dp_rst_n=True, update=None):
        """update is the adaptation write of every tap of the active bank
        (valid, coef), or None."""
        if not rst_n:
            self.reset()
            dp_rst_n = False
        if not dp_rst_n:
            self.reset_datapath()
        outputs = (self.eq_q.copy(), self.dec_q.copy(), self.err_q.copy(), self.status())
        if not rst_n:
            return outputs

        if dp_rst_n:
            sample = np.asarray(sample, dtype=np.int64)
            history = np.concatenate([self.kept, sample])
            coef = self.banks[self.active]
            dec, err = slice_word(self.eq_q, np.asarray(table), self.dec_q[-1])
            self.eq_q = saturate((self.acc_q + 32) >> 6, -128, 127)
            self.acc_q = equalize(history, coef, self.n, self.taps)
            self.kept = history[-(self.taps - 1):].copy()
            self.dec_q, self.err_q = dec, err

        # banks act outside the hardware reset only; a swap discards an update
        if ctl.swap:
            self.active ^= 1
        elif update is not None and update.valid:
            self.banks[self.active] = np.asarray(update.coef[:self.taps], dtype=np.int64)
        if ctl.wr_valid and ctl.wr_tap < self.taps:
            self.banks[1 - self.active, ctl.wr_tap] = ctl.wr_data
        return outputs


ID_VALUE = 0x4156_5258
ADDR_ID = 0x000
ADDR_BUILD = 0x004
ADDR_CTRL = 0x008
ADDR_CMD = 0x00C
ADDR_STATUS = 0x010
ADDR_ENABLE = 0x014
ADDR_DEC_CFG = 0x018
ADDR_DEC_STATUS = 0x01C
ADDR_TRIM = 0x100
ADDR_CAP_STAT_CFG = 0x180
ADDR_CAP_STAT_SUM = 0x184
ADDR_CAP_STAT_MAG = 0x188
ADDR_FFE_SHADOW = 0x200
ADDR_FFE_ACTIVE = 0x280
ADDR_CDR_CFG = 0x300
ADDR_CDR_LOCK_CFG = 0x304
ADDR_CDR_STATUS = 0x308
ADDR_CDR_INTEG = 0x30C
ADDR_CDR_PHASE = 0x310
ADDR_DET_TARGET = 0x400
ADDR_DET_LEVELS = 0x404
ADDR_DET_CFG = 0x408
ADDR_CW_STATUS = 0x500
ADDR_CW_COUNT = 0x504
ADDR_CW_COSET = 0x508
ADDR_CW_PROGRESS = 0x50C

CMD_FFE_SWAP = 1 << 0
CMD_CDR_STEP_UP = 1 << 1
CMD_CDR_STEP_DOWN = 1 << 2
CMD_HUNT_RESTART = 1 << 3
CMD_START_LOAD = 1 << 4
CMD_MASK = 0x1F
ENABLE_CDR = 1 << 0
ENABLE_HUNT = 1 << 1
ENABLE_OUTPUT = 1 << 2
ENABLE_EYE_ARM = 1 << 3
ENABLE_ADAPT_SHIFT = 4

# writable bits and reset value of every read-write register
RW_REGISTERS = {
    ADDR_CTRL: (0x0000_0001, 0x0000_0000),
    ADDR_ENABLE: (0x0000_01FF, 0x0000_0000),
    ADDR_DEC_CFG: (0x0000_0003, 0x0000_0000),
    ADDR_CAP_STAT_CFG: (0x0000_1F0F, 0x0000_000A),
    ADDR_DET_TARGET: (0x0000_FFFF, 0x0000_2040),
    ADDR_DET_LEVELS: (0xFFFF_FFFF, 0x3C14_ECC4),
    ADDR_DET_CFG: (0x0000_000F, 0x0000_0002),
}
TRIM_MASK = 0x01FF_00FF
TRIM_RESET = 0x0100_0000
FFE_MASK = 0x0000_00FF


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def build_value(build):
    b = BUILDS[build]
    return b["syms"] | b["sub_adcs"] << 8 | b["taps"] << 16 | b["lanes"] << 24


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


class RegModel:
    """APB register block as the interface specification gives it.

    A write completing at edge t holds its value from cycle t, and a command
    written at edge t is a pulse seen by the units in cycle t only. Values
    that live in the units (FFE banks, status) are read through the unit
    models, so read() takes the status of the cycle of the read.

    A unit that keeps registers of its own is added to windows. It answers
    maps(addr), read(addr, shown), write_error(addr) and write(addr, data,
    strb), and shown is status[unit.name] of the cycle. While auto_mode is
    set (SEQ_CTRL.AUTO of the cycle), writes of ENABLE are refused.
    """

    def __init__(self, build):
        self.build = build
        self.sub_adcs = BUILDS[build]["sub_adcs"]
        self.taps = BUILDS[build]["taps"]
        self.windows = []
        self.attached = []
        self.auto_mode = False
        self.reset()

    def attach(self, window):
        """Hands an address window to a unit that keeps its own registers.

        The unit has low, high, reset(), kind(addr) like kind() below,
        read(addr, status) giving data and error, and step(write) called at
        every edge with (addr, data, mask) or None."""
        self.attached.append(window)
        window.reset()

    def window_of(self, addr):
        for window in self.attached:
            if window.low <= addr <= window.high:
                return window
        return None

    def window(self, addr):
        addr &= 0xFFC
        return next((unit for unit in self.windows if unit.maps(addr)), None)

    def reset(self):
        for window in self.attached:
            window.reset()
        self.values = {addr: reset for addr, (_, reset) in RW_REGISTERS.items()}
        for k in range(self.sub_adcs):
            self.values[ADDR_TRIM + 4 * k] = TRIM_RESET
        self.command = 0
        self.ffe_write = None

    def kind(self, addr):
        """'rw', 'ro', 'cmd', 'ffe', 'unit' or None for unmapped."""
        addr &= 0xFFC
        window = self.window_of(addr)
        if window is not None:
            return window.kind(addr)
        if self.window(addr) is not None:
            return "unit"
        if addr in self.values:
            return "rw"
        if addr == ADDR_CMD:
            return "cmd"
        if ADDR_FFE_SHADOW <= addr < ADDR_FFE_SHADOW + 4 * self.taps:
            return "ffe"
        if ADDR_FFE_ACTIVE <= addr < ADDR_FFE_ACTIVE + 4 * self.taps:
            return "ro"
        if addr in (ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_DEC_STATUS, ADDR_CAP_STAT_SUM, ADDR_CAP_STAT_MAG,
                    ADDR_CW_STATUS,
                    ADDR_CW_COUNT, ADDR_CW_COSET, ADDR_CW_PROGRESS):
            return "ro"
        return None

    # configuration seen by the units in the current cycle
    def cap_config(self, trims=None):
        """trims is (offset, gain) where a unit other than the registers holds them."""
        if trims is not None:
            offset, gain = trims
        else:
            offset = np.zeros(MAX_SUB_ADCS, dtype=np.int64)
            gain = np.full(MAX_SUB_ADCS, GAIN_ONE, dtype=np.int64)
            for k in range(self.sub_adcs):
                value = self.values[ADDR_TRIM + 4 * k]
                offset[k] = signed(value, 8)
                gain[k] = value >> 16 & 0x1FF
        stat = self.values[ADDR_CAP_STAT_CFG]
        return CapConfig(offset=offset, gain=gain, window_log2=stat & 0xF, select=stat >> 8 & 0x1F)

    def det_config(self):
        target = self.values[ADDR_DET_TARGET]
        levels = self.values[ADDR_DET_LEVELS]
        return DetConfig(h0=signed(target, 8), h1=signed(target >> 8, 8),
                         levels=tuple(signed(levels >> (8 * l), 8) for l in range(4)),
                         rel_shift=self.values[ADDR_DET_CFG] & 0xF)

    def ffe_ctl(self):
        write = self.ffe_write
        return FfeCtl(wr_valid=write is not None, wr_tap=write[0] if write else 0,
                      wr_data=write[1] if write else 0, swap=bool(self.command & CMD_FFE_SWAP))

    def dec_config(self):
        enable = self.values[ADDR_ENABLE]
        dec = self.values[ADDR_DEC_CFG]
        return {"chase_enable": bool(dec & 1), "precode_enable": bool(dec >> 1 & 1),
                "hunt_enable": bool(enable >> 1 & 1), "output_enable": bool(enable >> 2 & 1),
                "hunt_restart": bool(self.command & CMD_HUNT_RESTART)}

    @property
    def dp_reset(self):
        return bool(self.values[ADDR_CTRL] & 1)

    def read(self, addr, status):
        """Read data and error for a read whose access phase is in this cycle.

        status holds what the units show in this cycle: dp_reset_active,
        ffe (FfeModel.status()), cdr (CdrModel.status()), cap (sum, mag),
        cw (dict with state, offset, epoch, moves, losses, coset).
        """
        addr &= 0xFFC
        kind = self.kind(addr)
        if kind is None:
            return 0, True
        window = self.window_of(addr)
        if window is not None:
            return window.read(addr, status)
        if kind == "unit":
            unit = self.window(addr)
            return unit.read(addr, status[unit.name]), False
        if kind == "rw":
            return self.values[addr], False
        if kind == "cmd":
            return 0, False
        if kind == "ffe":
            return int(status["ffe"]["shadow"][(addr - ADDR_FFE_SHADOW) // 4]) & 0xFF, False
        if ADDR_FFE_ACTIVE <= addr < ADDR_FFE_ACTIVE + 4 * self.taps:
            return int(status["ffe"]["active"][(addr - ADDR_FFE_ACTIVE) // 4]) & 0xFF, False
        cdr = status["cdr"]
        cw = status["cw"]
        if addr == ADDR_ID:
            return ID_VALUE, False
        if addr == ADDR_BUILD:
            return build_value(self.build), False
        if addr == ADDR_STATUS:
            value = (int(status["dp_reset_active"]) | int(cdr["phase_lock"]) << 1
                     | int(cw["state"] == 2) << 2 | int(status["ffe"]["active_bank"]) << 3
                     | int(cdr["eye_lock"]) << 6)
            seq = status.get("seq")
            if seq is not None:
                value |= int(seq["auto"]) << 4 | int(seq["signal_low"]) << 5 | seq["step"] << 8
            return value, False
        if addr == ADDR_DEC_STATUS:
            dec = status.get("dec", {"chase": 0, "precode": 0})
            return int(dec["chase"]) | int(dec["precode"]) << 1, False
        if addr == ADDR_CAP_STAT_SUM:
            return status["cap"][0] & 0xFFFF_FFFF, False
        if addr == ADDR_CAP_STAT_MAG:
            return status["cap"][1] & 0xFFFF_FFFF, False
        if addr == ADDR_CW_STATUS:
            return cw["state"] | cw["offset"] << 8 | cw["epoch"] << 16, False
        if addr == ADDR_CW_COUNT:
            return cw["moves"] | cw["losses"] << 16, False
        if addr == ADDR_CW_PROGRESS:
            return cw.get("progress", 0), False
        return cw["coset"], False

    def write_error(self, addr, data=None, strb=0xF):
        kind = self.kind(addr)
        if kind == "unit":
            return self.window(addr).write_error(addr & 0xFFC, data, strb)
        if addr & 0xFFC == ADDR_ENABLE and self.auto_mode:
            return True
        return kind is None or kind == "ro"

    def step(self, write=None):
        """Advances across an edge. write is (addr, data, strb) completing at it.

        Returns the error response of that write.
        """
        self.command = 0
        self.ffe_write = None
        window = None if write is None else self.window_of(write[0] & 0xFFC)
        for unit in self.attached:
            if unit is not window:
                unit.step(None)
        if write is None:
            return False
        addr, data, strb = write
        addr &= 0xFFC
        kind = self.kind(addr)
        mask = strobe_mask(strb)
        if window is not None:
            if kind in ("rw", "cmd"):
                window.step((addr, data, mask))
                return False
            window.step(None)
            return True
        if kind == "unit":
            unit = self.window(addr)
            if unit.write_error(addr, data, strb):
                return True
            unit.write(addr, data, strb)
            return False
        if addr == ADDR_ENABLE and self.auto_mode:
            return True
        if kind == "rw":
            writable = TRIM_MASK if ADDR_TRIM <= addr < ADDR_TRIM + 4 * MAX_SUB_ADCS else RW_REGISTERS[addr][0]
            keep = self.values[addr] & ~(mask & writable)
            self.values[addr] = keep | (data & mask & writable)
            return False
        if kind == "cmd":
            self.command = data & mask & CMD_MASK
            return False
        if kind == "ffe":
            if strb & 1:
                self.ffe_write = ((addr - ADDR_FFE_SHADOW) // 4, signed(data, 8))
            return False
        return True
