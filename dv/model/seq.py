"""Cycle models of avr_seq and of the loss-of-signal statistic of avr_adc_cap.

Both follow the convention of the front-end models: step() takes the inputs
of one cycle, returns what the outputs show in that cycle and then advances
across the edge that ends it.
"""

from collections import deque
from dataclasses import dataclass

import numpy as np

from dv.model.frontend import strobe_mask

IDLE = 0
CDR_ACQUIRE = 1
EQ_ADAPT = 2
EST_ADAPT = 3
CW_LOCK = 4
DATA_VALID = 5
STEP_NAMES = ["IDLE", "CDR_ACQUIRE", "EQ_ADAPT", "EST_ADAPT", "CW_LOCK", "DATA_VALID"]

CAUSE_NONE = 0
CAUSE_LOS = 1
CAUSE_PHASE_LOSS = 2
CAUSE_EYE_LOSS = 3
CAUSE_CW_LOSS = 4
CAUSE_CDR_TIMEOUT = 5
CAUSE_EST_TIMEOUT = 6
CAUSE_LOCK_TIMEOUT = 7
CAUSE_LOCK_LIMIT = 8
CAUSES = 8

TIME_UNIT = 16
TIMER_MAX = (1 << 20) - 1
LOCK_COUNT_MAX = 15
COUNTER_MAX = 0xFFFF
LOS_MAG_MASK = (1 << 30) - 1

# adaptation groups, bit order of adapt_groups_t and ENABLE[8:4]
GROUP_TAPS = 1
GROUP_ESTIMATES = 2
GROUP_LEVELS = 4
GROUP_TRIMS = 8
GROUPS_ALL = 0x1F

ADDR_SEQ_CTRL = 0x800
ADDR_SEQ_CDR_TIMEOUT = 0x804
ADDR_SEQ_EQ_DWELL = 0x808
ADDR_SEQ_EST_DWELL = 0x80C
ADDR_SEQ_EST_TIMEOUT = 0x810
ADDR_SEQ_LOCK_TIMEOUT = 0x814
ADDR_SEQ_LOS_CFG = 0x818
ADDR_SEQ_STATUS = 0x81C
ADDR_SEQ_LOS_STAT = 0x820
ADDR_SEQ_RESTARTS = 0x824
WINDOW_FIRST = 0x800
WINDOW_LAST = 0x8FF

CTRL_AUTO = 1 << 0
CTRL_EYE_GATE = 1 << 1

# writable bits and reset value
SEQ_REGISTERS = {
    ADDR_SEQ_CTRL: (0x0000_0F03, 0x0000_0400),
    ADDR_SEQ_CDR_TIMEOUT: (0x0000_FFFF, 0x0000_0200),
    ADDR_SEQ_EQ_DWELL: (0x0000_FFFF, 0x0000_0020),
    ADDR_SEQ_EST_DWELL: (0x0000_FFFF, 0x0000_0200),
    ADDR_SEQ_EST_TIMEOUT: (0x0000_FFFF, 0x0000_0400),
    ADDR_SEQ_LOCK_TIMEOUT: (0x0000_FFFF, 0x0000_0080),
    ADDR_SEQ_LOS_CFG: (0x0000_FF0F, 0x0000_0806),
}
SEQ_READ_ONLY = [ADDR_SEQ_STATUS, ADDR_SEQ_LOS_STAT] + [ADDR_SEQ_RESTARTS + 4 * k for k in range(4)]


def reached(timer, field):
    return timer >= TIME_UNIT * field


class LosModel:
    """Whole-word magnitude window of avr_adc_cap and the loss-of-signal flag.

    A sample_o word seen in cycle c is in the summing stage in cycle c+3; the
    window sum M is seen from c+4 and the flag from c+5."""

    def __init__(self, n):
        self.n = n
        self.reset()

    def reset(self):
        self.pipe = deque([(False, 0)] * 3)
        self.acc = 0
        self.count = 0
        self.magnitude = 0
        self.flag_next = False
        self.flag = False

    def outputs(self):
        return {"signal_low": self.flag, "magnitude": self.magnitude}

    def step(self, sample, valid, window_log2, threshold, rst_n=True):
        if not rst_n:
            self.reset()
            return self.outputs()
        out = self.outputs()

        self.flag = self.flag_next
        in_sum, magnitude = self.pipe.popleft()
        if in_sum:
            total = self.acc + magnitude
            if self.count >= (1 << window_log2) - 1:
                self.magnitude = total & LOS_MAG_MASK
                self.flag_next = total < threshold * self.n * (1 << window_log2)
                self.acc = 0
                self.count = 0
            else:
                self.acc = total
                self.count += 1
        self.pipe.append((bool(valid), int(np.abs(np.asarray(sample, dtype=np.int64)).sum())))
        return out


@dataclass
class SeqManual:
    cdr_enable: bool = False
    hunt_enable: bool = False
    output_enable: bool = False
    eye_arm: bool = False
    adapt_run: int = 0
    start_load: bool = False


@dataclass
class SeqOutputs:
    cdr_enable: bool
    cdr_restart: bool
    eye_arm: bool
    adapt_run: int
    start_load: bool
    hunt_enable: bool
    hunt_restart: bool
    output_enable: bool
    settle: bool = False


class SeqModel:
    """avr_seq: registers of the window 0x800 to 0x8FF, steps and restarts."""

    name = "seq"

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {addr: reset for addr, (_, reset) in SEQ_REGISTERS.items()}
        self.reset_state()

    def reset_state(self):
        self.step_code = IDLE
        self.timer = 0
        self.lock_timeouts = 0
        self.eye_seen = False
        self.eye_restarted = False
        self.entry_acquire = False
        self.entry_lock = False
        self.cause = CAUSE_NONE
        self.restarts = [0] * (CAUSES + 1)

    # register fields
    @property
    def auto(self):
        return bool(self.values[ADDR_SEQ_CTRL] & CTRL_AUTO)

    @property
    def eye_gate(self):
        return bool(self.values[ADDR_SEQ_CTRL] & CTRL_EYE_GATE)

    @property
    def lock_limit(self):
        return self.values[ADDR_SEQ_CTRL] >> 8 & 0xF

    def field(self, addr):
        return self.values[addr] & 0xFFFF

    def los_config(self):
        value = self.values[ADDR_SEQ_LOS_CFG]
        return value & 0xF, value >> 8 & 0xFF

    def _timeout(self, addr):
        field = self.field(addr)
        return field != 0 and reached(self.timer, field)

    def outputs(self, manual):
        s = self.step_code
        if s == IDLE:
            return SeqOutputs(cdr_enable=manual.cdr_enable, cdr_restart=False, eye_arm=manual.eye_arm,
                              adapt_run=manual.adapt_run, start_load=manual.start_load,
                              hunt_enable=manual.hunt_enable, hunt_restart=False,
                              output_enable=manual.output_enable and not self.auto)
        est_reached = reached(self.timer, self.field(ADDR_SEQ_EST_DWELL))
        table = {
            CDR_ACQUIRE: (not self.entry_acquire, False, 0, False, False),
            EQ_ADAPT: (True, False, GROUP_TAPS, False, False),
            EST_ADAPT: (True, self.eye_gate and est_reached, GROUP_TAPS | GROUP_ESTIMATES | GROUP_LEVELS,
                        False, False),
            CW_LOCK: (True, True, GROUPS_ALL, True, False),
            DATA_VALID: (True, True, GROUPS_ALL, True, self.auto),
        }
        cdr, eye, run, hunt, output = table[s]
        return SeqOutputs(cdr_enable=cdr, cdr_restart=self.entry_acquire, eye_arm=eye, adapt_run=run,
                          start_load=self.entry_acquire, hunt_enable=hunt, hunt_restart=self.entry_lock,
                          output_enable=output, settle=s in (EQ_ADAPT, EST_ADAPT))

    def snapshot(self, manual, los, dp_rst_n=True):
        """What the status registers show in the current cycle, taken before
        step(): reads return the values of the cycle of the access."""
        out = self.outputs(manual)
        return {"step": self.step_code, "cause": self.cause, "lock_timeouts": self.lock_timeouts,
                "signal_low": bool(los["signal_low"]) and dp_rst_n,
                "magnitude": los["magnitude"] if dp_rst_n else 0,
                "eye_arm": bool(out.eye_arm) and self.step_code != IDLE,
                "auto": self.auto, "restarts": list(self.restarts), "dp_reset_active": not dp_rst_n}

    # register window
    def maps(self, addr):
        return WINDOW_FIRST <= addr <= WINDOW_LAST and (addr in SEQ_REGISTERS or addr in SEQ_READ_ONLY)

    def read(self, addr, shown):
        """Read data of addr; shown is the snapshot of the cycle."""
        if addr in SEQ_REGISTERS:
            return self.values[addr]
        if shown["dp_reset_active"]:
            return 0
        if addr == ADDR_SEQ_STATUS:
            return (shown["step"] | shown["cause"] << 4 | shown["lock_timeouts"] << 8
                    | int(shown["signal_low"]) << 12 | int(shown["eye_arm"]) << 13)
        if addr == ADDR_SEQ_LOS_STAT:
            return shown["magnitude"] & LOS_MAG_MASK
        k = (addr - ADDR_SEQ_RESTARTS) // 4
        return shown["restarts"][2 * k + 1] | shown["restarts"][2 * k + 2] << 16

    def write_error(self, addr, data=None, strb=0xF):
        return addr not in SEQ_REGISTERS

    def write(self, addr, data, strb):
        if addr in SEQ_REGISTERS:
            writable = SEQ_REGISTERS[addr][0] & strobe_mask(strb)
            self.values[addr] = (self.values[addr] & ~writable) | (data & writable)

    # one cycle
    def step(self, manual, phase_lock, eye_lock, cw_locked, los, dp_rst_n=True):
        """Returns the outputs of the cycle and applies its rule at the edge.

        los is the loss-of-signal output of the cycle ({signal_low, magnitude}).
        Register writes are applied separately through write(), after step()."""
        if not dp_rst_n:
            self.reset_state()
            return self.outputs(manual)
        out = self.outputs(manual)
        s = self.step_code
        arm = bool(out.eye_arm) and s != IDLE
        low = bool(los["signal_low"])
        timer_ok = self.timer >= 1
        running = (EQ_ADAPT, EST_ADAPT, CW_LOCK, DATA_VALID)

        enter = None
        cause = None
        if not self.auto and s != IDLE:
            enter = IDLE
        elif self.auto and s == IDLE:
            enter = CDR_ACQUIRE
        elif s in running and low:
            enter, cause = CDR_ACQUIRE, CAUSE_LOS
        elif s in running and not phase_lock:
            enter, cause = CDR_ACQUIRE, CAUSE_PHASE_LOSS
        elif arm and self.eye_seen and not eye_lock:
            enter = CDR_ACQUIRE if self.eye_restarted else EQ_ADAPT
            cause = CAUSE_EYE_LOSS
            self.eye_restarted = True
        elif s == DATA_VALID and not cw_locked:
            enter, cause = CW_LOCK, CAUSE_CW_LOSS
        elif s == CDR_ACQUIRE and timer_ok and phase_lock and not low:
            enter = EQ_ADAPT
        elif s == CDR_ACQUIRE and timer_ok and self._timeout(ADDR_SEQ_CDR_TIMEOUT):
            enter, cause = CDR_ACQUIRE, CAUSE_CDR_TIMEOUT
        elif s == EQ_ADAPT and timer_ok and reached(self.timer, self.field(ADDR_SEQ_EQ_DWELL)):
            enter = EST_ADAPT
        elif (s == EST_ADAPT and timer_ok and reached(self.timer, self.field(ADDR_SEQ_EST_DWELL))
              and (eye_lock or not self.eye_gate)):
            enter = CW_LOCK
        elif s == EST_ADAPT and timer_ok and self._timeout(ADDR_SEQ_EST_TIMEOUT):
            enter, cause = CDR_ACQUIRE, CAUSE_EST_TIMEOUT
        elif s == CW_LOCK and timer_ok and cw_locked:
            enter = DATA_VALID
        elif (s == CW_LOCK and timer_ok and self._timeout(ADDR_SEQ_LOCK_TIMEOUT)
              and self.lock_timeouts + 1 >= self.lock_limit):
            enter, cause = CDR_ACQUIRE, CAUSE_LOCK_LIMIT
        elif s == CW_LOCK and timer_ok and self._timeout(ADDR_SEQ_LOCK_TIMEOUT):
            enter, cause = CW_LOCK, CAUSE_LOCK_TIMEOUT
            self.lock_timeouts = min(self.lock_timeouts + 1, LOCK_COUNT_MAX)

        self.eye_seen = bool(arm and (self.eye_seen or eye_lock))
        self.entry_acquire = enter == CDR_ACQUIRE
        self.entry_lock = enter == CW_LOCK
        if enter is None:
            self.timer = min(self.timer + 1, TIMER_MAX)
        else:
            self.step_code = enter
            self.timer = 0
            if enter in (CDR_ACQUIRE, DATA_VALID, IDLE):
                self.lock_timeouts = 0
                self.eye_restarted = False
        if cause is not None:
            self.cause = cause
            self.restarts[cause] = min(self.restarts[cause] + 1, COUNTER_MAX)
        return out
