import os

SIZES = {"large": (160, 32, 24), "small": (80, 16, 12)}
BUILD = os.environ.get("AVR_BUILD", "small")
SYMBOLS, SUB_ADCS, TAPS = SIZES[BUILD]
MAX_SUB_ADCS = 32
MAX_TAPS = 24
PRE_TAPS = 4


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return max(low, min(high, value))


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << bits) - 1)) << (index * bits)
    return word


def unpack(word, count, bits, is_signed=True):
    mask = (1 << bits) - 1
    values = [(word >> (index * bits)) & mask for index in range(count)]
    return [signed(value, bits) for value in values] if is_signed else values


# sample capture

def trim(code, offset, gain):
    product = (8 * code + offset) * gain
    return clamp((product + 512) >> 10, -128, 127)


def pack_cap_cfg(trims, window_log2, select):
    word = select | (window_log2 << 5)
    for sub_adc, (offset, gain) in enumerate(trims):
        word |= ((offset & 0xFF) | (gain << 8)) << (9 + 17 * sub_adc)
    return word


class CapModel:
    """cycle model of avr_adc_cap, stepped once per rising edge"""

    def __init__(self):
        self.reset()

    def reset(self):
        self.port = [0] * SYMBOLS
        self.port_valid = False
        self.sample = [0] * SYMBOLS
        self.sample_valid = False
        self.part = None
        self.count = 0
        self.acc_sum = [0] * SUB_ADCS
        self.acc_mag = [0] * SUB_ADCS
        self.stat_sum = [0] * SUB_ADCS
        self.stat_mag = [0] * SUB_ADCS

    def edge(self, adc, trims, window_log2):
        # statistics stage uses the partial sums of the previous cycle
        if self.part is not None:
            sums, mags = self.part
            acc_sum = [a + s for a, s in zip(self.acc_sum, sums)]
            acc_mag = [a + m for a, m in zip(self.acc_mag, mags)]
            if self.count >= (1 << window_log2) - 1:
                self.stat_sum, self.stat_mag = acc_sum, acc_mag
                self.acc_sum = [0] * SUB_ADCS
                self.acc_mag = [0] * SUB_ADCS
                self.count = 0
            else:
                self.acc_sum, self.acc_mag = acc_sum, acc_mag
                self.count += 1
        if self.sample_valid:
            sums = [0] * SUB_ADCS
            mags = [0] * SUB_ADCS
            for k, value in enumerate(self.sample):
                sums[k % SUB_ADCS] += value
                mags[k % SUB_ADCS] += abs(value)
            self.part = (sums, mags)
        else:
            self.part = None
        self.sample = [trim(code, *trims[k % SUB_ADCS]) for k, code in enumerate(self.port)]
        self.sample_valid = self.port_valid
        self.port = list(adc)
        self.port_valid = True

    def status(self, select):
        if select >= SUB_ADCS:
            return 0, 0
        return self.stat_sum[select], self.stat_mag[select]


# target and equalizer

def target_table(h0, h1, levels):
    table = [[0] * 4 for _ in range(4)]
    for current in range(4):
        for previous in range(4):
            total = h0 * levels[current] + h1 * levels[previous] + 32
            table[current][previous] = clamp(total >> 6, -512, 511)
    return table


def pack_det_cfg(h0, h1, levels, rel_shift):
    return (rel_shift & 0xF) | (pack(levels, 8) << 4) | ((h1 & 0xFF) << 36) | ((h0 & 0xFF) << 44)


# level pairs (lower, upper) in the order of the target's pair fields
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
SAMPLES = range(-128, 128)
NEVER = 128


def first_sample(condition):
    return next((y for y in SAMPLES if condition(y)), NEVER)


def slicer_thresholds(table):
    """thresholds of the target, found by a search over every sample value"""
    pair_threshold = [[0] * 4 for _ in PAIRS]
    pair_descending = [[0] * 4 for _ in PAIRS]
    level_threshold = [[0] * 4 for _ in range(4)]
    for previous in range(4):
        for current in range(4):
            level_threshold[current][previous] = first_sample(
                lambda y: y >= table[current][previous])
        for pair, (lower, upper) in enumerate(PAIRS):
            low, high = table[lower][previous], table[upper][previous]
            closer = [abs(y - high) < abs(y - low) for y in SAMPLES]
            descending = low > high
            if descending:
                # the upper level is closer below the threshold
                threshold = first_sample(lambda y: not closer[y + 128])
            else:
                threshold = first_sample(lambda y: closer[y + 128])
            inside = [(y >= threshold) != descending for y in SAMPLES]
            assert inside == closer, f"pair {pair} of {table} is not split by one threshold"
            pair_threshold[pair][previous] = threshold
            pair_descending[pair][previous] = int(descending)
    return pair_threshold, pair_descending, level_threshold


def pack_target(table):
    pair_threshold, pair_descending, level_threshold = slicer_thresholds(table)
    fields = [
        (pack([table[c][p] for c in range(4) for p in range(4)], 10), 160),
        (pack([level_threshold[c][p] for c in range(4) for p in range(4)], 9), 144),
        (pack([pair_descending[k][p] for k in range(6) for p in range(4)], 1), 24),
        (pack([pair_threshold[k][p] for k in range(6) for p in range(4)], 9), 216),
    ]
    word = 0
    offset = 0
    for value, width in fields:
        word |= value << offset
        offset += width
    return word


def unpack_target(word):
    flat = unpack(word, 16, 10)
    return [flat[4 * c:4 * c + 4] for c in range(4)]


def pack_ctl(wr_valid, wr_tap, wr_data, swap):
    return (swap & 1) | ((wr_data & 0xFF) << 1) | ((wr_tap & 0x1F) << 9) | ((wr_valid & 1) << 14)


def equalize(previous_word, word, coefs):
    history = previous_word[SYMBOLS - (TAPS - 1):] + word
    out = []
    for i in range(SYMBOLS):
        acc = sum(coefs[t] * history[i + TAPS - 1 - t] for t in range(TAPS))
        out.append(clamp((acc + 32) >> 6, -128, 127))
    return out


def slice_word(eq, table, carry):
    decisions = []
    err_pos = []
    previous = carry
    for y in eq:
        distances = [abs(y - table[c][previous]) for c in range(4)]
        best = distances.index(min(distances))
        err_pos.append(1 if y >= table[best][previous] else 0)
        decisions.append(best)
        previous = best
    return decisions, err_pos


class FfeModel:
    """cycle model of avr_ffe, stepped once per rising edge"""

    def __init__(self):
        self.hw_reset()

    def hw_reset(self):
        unity = [64 if t == PRE_TAPS else 0 for t in range(TAPS)]
        self.banks = [list(unity), list(unity)]
        self.active = 0
        self.dp_reset()

    def dp_reset(self):
        self.kept = [0] * SYMBOLS
        self.products_of = None
        self.eq = [0] * SYMBOLS
        self.dec = [0] * SYMBOLS
        self.err = [0] * SYMBOLS

    def edge(self, sample, table, ctl, dp_in_reset):
        wr_valid, wr_tap, wr_data, swap = ctl
        if not dp_in_reset:
            self.dec, self.err = slice_word(self.eq, table, self.dec[-1])
            if self.products_of is None:
                self.eq = [0] * SYMBOLS
            else:
                self.eq = equalize(*self.products_of)
            self.products_of = (self.kept, list(sample), list(self.banks[self.active]))
            self.kept = list(sample)
        if swap:
            self.active ^= 1
        if wr_valid and wr_tap < TAPS:
            self.banks[1 - self.active][wr_tap] = signed(wr_data, 8)

    def status(self):
        active = self.banks[self.active] + [0] * (MAX_TAPS - TAPS)
        shadow = self.banks[1 - self.active] + [0] * (MAX_TAPS - TAPS)
        return pack(shadow, 8) | (pack(active, 8) << (8 * MAX_TAPS)) | (self.active << (16 * MAX_TAPS))
