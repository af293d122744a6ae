from dataclasses import dataclass

FRAC_BITS = 24
ONE_STEP = 1 << FRAC_BITS
HALF_STEP = 1 << (FRAC_BITS - 1)
OFFSET_LIMIT = ONE_STEP + HALF_STEP
PHASE_MASK = (1 << 30) - 1
DRIFT_SHIFT = 14


@dataclass
class CdrConfig:
    enable: int = 0
    hold: int = 0
    step_up: int = 0
    step_down: int = 0
    kp_shift: int = 6
    ki_shift: int = 14
    lock_window_log2: int = 8
    lock_threshold: int = 32

    def pack(self):
        return ((self.enable << 25) | (self.hold << 24) | (self.step_up << 23)
                | (self.step_down << 22) | (self.kp_shift << 17) | (self.ki_shift << 12)
                | (self.lock_window_log2 << 8) | self.lock_threshold)


def integ_max(symbols):
    return -(-symbols * 3 * (1 << 30) // 10000)


def pair_vote(previous, current):
    prev_dec, prev_err = previous
    cur_dec, cur_err = current
    prev_mag = 3 if prev_dec in (0, 3) else 1
    cur_mag = 3 if cur_dec in (0, 3) else 1
    if prev_mag != cur_mag:
        return 0
    prev_sign = 1 if prev_dec >= 2 else -1
    cur_sign = 1 if cur_dec >= 2 else -1
    prev_e = 1 if prev_err else -1
    cur_e = 1 if cur_err else -1
    return cur_mag * (cur_e * prev_sign - prev_e * cur_sign) // 2


def clamp(value, limit):
    return max(-limit, min(limit, value))


class CdrModel:
    """Cycle model of the clock recovery loop, state as seen in one cycle."""

    def __init__(self, symbols):
        self.symbols = symbols
        self.imax = integ_max(symbols)
        self.gain_shift = 1 if symbols == 160 else 0
        self.code = 0
        self.reset_datapath()

    def reset_datapath(self):
        self.last = (0, 0)
        self.pd_sum = 0
        self.offset = 0
        self.integ = 0
        self.count = 0
        self.balance = 0
        self.reference = 0
        self.locked = 0
        self.saturated = 0

    def reset_hardware(self):
        self.code = 0
        self.reset_datapath()

    def phase(self):
        return ((self.code << FRAC_BITS) + self.offset) & PHASE_MASK

    def vote_sum(self, word):
        total = pair_vote(self.last, word[0])
        for i in range(1, len(word)):
            total += pair_vote(word[i - 1], word[i])
        return total

    def step(self, word, cfg, rst_n=1, dp_rst_n=1):
        if not rst_n:
            self.reset_hardware()
            return
        if not dp_rst_n:
            self.reset_datapath()
            return

        run = cfg.enable and not cfg.hold
        manual = cfg.enable and cfg.hold
        code, offset, integ = self.code, self.offset, self.integ

        if run:
            slew = 1 if self.offset > HALF_STEP else (-1 if self.offset < -HALF_STEP else 0)
            code = (self.code + slew) % 64
            prop = (self.pd_sum << FRAC_BITS) >> (cfg.kp_shift + self.gain_shift)
            incr = (self.pd_sum << FRAC_BITS) >> (cfg.ki_shift + self.gain_shift)
            raw = self.offset - slew * ONE_STEP + prop + self.integ
            offset = clamp(raw, OFFSET_LIMIT)
            saturated = abs(raw) > OFFSET_LIMIT
            if not saturated:
                integ = clamp(self.integ + incr, self.imax)
        elif manual:
            command = cfg.step_up - cfg.step_down
            code = (self.code + command) % 64

        if not run:
            self.count, self.balance, self.reference, self.locked = 0, 0, self.integ, 0
            self.saturated = 0
        else:
            window = 1 << cfg.lock_window_log2
            if self.count >= window - 1:
                total = self.balance + self.pd_sum
                drift = self.integ - self.reference
                limit = cfg.lock_threshold
                saturated_total = self.saturated + saturated
                self.locked = int(abs(total) <= limit * window
                                  and abs(drift) <= limit << DRIFT_SHIFT
                                  and 2 * saturated_total <= window)
                self.count, self.balance, self.reference = 0, 0, self.integ
                self.saturated = 0
            else:
                self.count += 1
                self.balance += self.pd_sum
                self.saturated += saturated

        self.pd_sum = self.vote_sum(word)
        self.last = word[-1]
        self.code, self.offset, self.integ = code, offset, integ
