import numpy as np

LATENCY = 19
SHIFT = 8
BLOCK_SYMS = 16
WARMUP = 8
STEPS = 32
PAIRS = 16
KEPT = 16
REL_MAX = 15
SAMPLE_MIN = -128
SAMPLE_MAX = 127
EXPECT_MIN = -512
EXPECT_MAX = 511
DISTANCE_MAX = 39
RESET_SHIFT = 2

BUILDS = {"large": 160, "small": 80}


def gray_bits(index):
    """Gray bits (g1, g0) of level indices, stacked on a new last axis."""
    index = np.asarray(index)
    g1 = index >> 1
    g0 = g1 ^ (index & 1)
    return np.stack([g1, g0], axis=-1)


# the Gray map is linear under XOR, so the bits in which the Gray codes of a
# and b differ are GRAY_SPLIT[a ^ b]
GRAY_SPLIT = gray_bits(np.arange(4)) != 0


def gray_split(a, b):
    """gray_bits(a) != gray_bits(b) for level indices."""
    return np.take(GRAY_SPLIT, np.bitwise_xor(a, b), axis=0)


def rel(difference, shift):
    return np.minimum(REL_MAX, (2 * np.asarray(difference)) >> shift)


def target_from_taps(h0, h1, levels):
    """Expected values E[c][p] = h0 l[c] + h1 l[p], rounded half away from zero."""
    levels = np.asarray(levels, dtype=float)
    exact = h0 * levels[:, None] + h1 * levels[None, :]
    rounded = np.sign(exact) * np.floor(np.abs(exact) + 0.5)
    return np.clip(rounded, EXPECT_MIN, EXPECT_MAX).astype(np.int64)


def _first_two(values, axis):
    """Indices of the smallest and second smallest along axis, ties to the
    lower index, and the two values."""
    # one pass in index order with strict comparisons, which orders ties
    # as a stable sort would and is faster than sorting four entries
    values = np.ascontiguousarray(np.moveaxis(values, axis, 0))
    swap = values[1] < values[0]
    first = np.where(swap, 1, 0)
    second = np.where(swap, 0, 1)
    best = np.where(swap, values[1], values[0])
    runner_up = np.where(swap, values[0], values[1])
    for index in range(2, len(values)):
        value = values[index]
        below_best = value < best
        below_runner_up = value < runner_up
        second = np.where(below_best, first, np.where(below_runner_up, index, second))
        first = np.where(below_best, index, first)
        runner_up = np.maximum(best, np.minimum(value, runner_up))
        best = np.minimum(best, value)
    return first, second, best, runner_up


def decide_blocks(samples, expect, shift):
    """Run independent 32-step blocks.

    samples (X, 32) are the block's samples y[0..31], expect (X, 4, 4) is
    E[c][p] and shift (X,) the reliability shift. Returns the symbols (X, 16)
    and reliabilities (X, 16, 2) of the decided steps 8 to 23, bit 0 of the
    last axis being g1.
    """
    samples = np.asarray(samples, dtype=np.int64)
    expect = np.asarray(expect, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    count = samples.shape[0]
    rows = np.arange(count)[:, None]
    ends = np.arange(4)[None, :]
    shift_pairs = shift[:, None, None]

    # branch metrics [x][k][c][p]
    distance = np.minimum(np.abs(samples[:, :, None, None] - expect[:, None, :, :]), DISTANCE_MAX)
    branch = (distance * distance) >> 5

    metric = np.zeros((count, 4), dtype=np.int64)
    symbol = np.zeros((count, 4, KEPT), dtype=np.int64)
    reliability = np.zeros((count, 4, KEPT, 2), dtype=np.int64)

    for pair in range(PAIRS):
        first_step = 2 * pair
        second_step = first_step + 1

        # two-step metrics S[p][m][c]
        into_middle = branch[:, first_step].transpose(0, 2, 1)
        into_end = branch[:, second_step].transpose(0, 2, 1)
        two_step = into_middle[:, :, :, None] + into_end[:, None, :, :]
        middle, runner_up, merged, runner_up_metric = _first_two(two_step, axis=2)
        middle_gap = runner_up_metric - merged

        # middle reliability rmid[p][c][t]
        middle_split = gray_split(middle, runner_up)
        middle_rel = np.where(middle_split, rel(middle_gap, shift_pairs)[..., None], REL_MAX)

        # add, compare, select
        candidate = metric[:, :, None] + merged
        winner, competitor, best, competitor_metric = _first_two(candidate, axis=1)
        gap = competitor_metric - best
        gap_rel = rel(gap, shift[:, None])

        # rule 1, older kept steps, on the slots reached so far only
        new_symbol = symbol[rows, winner]
        new_reliability = reliability[rows, winner]
        reached = first_step - WARMUP
        if reached > 0:
            won_symbol = new_symbol[:, :, :reached]
            lost_symbol = symbol[:, :, :reached][rows, competitor]
            split = gray_split(won_symbol, lost_symbol)
            kept = new_reliability[:, :, :reached]
            lowered = np.minimum(kept, gap_rel[:, :, None, None])
            new_reliability[:, :, :reached] = np.where(split, lowered, kept)

        # rule 2, middle step
        slot = first_step - WARMUP
        if 0 <= slot < KEPT:
            won_middle = middle[rows, winner, ends]
            lost_middle = middle[rows, competitor, ends]
            start_rel = middle_rel[rows, winner, ends]
            split = gray_split(won_middle, lost_middle)
            new_symbol[:, :, slot] = won_middle
            new_reliability[:, :, slot] = np.where(
                split, np.minimum(start_rel, gap_rel[..., None]), start_rel)

        # rule 3, end step
        slot = second_step - WARMUP
        if 0 <= slot < KEPT:
            new_symbol[:, :, slot] = ends
            new_reliability[:, :, slot] = REL_MAX

        metric = best
        symbol = new_symbol
        reliability = new_reliability

    final = np.argmin(metric, axis=1)
    index = np.arange(count)
    return symbol[index, final], reliability[index, final]


def decide_words(words, previous, expect, shift, block_count):
    """Decided words for W equalized words.

    words (W, N) and previous (W, N) are the word and the one before it,
    expect (W, 4, 4) and shift (W,) the entry-cycle configuration. Returns
    symbols (W, N) and reliabilities (W, N, 2), position i holding the
    symbol of input position i - 8.
    """
    words = np.asarray(words, dtype=np.int64)
    previous = np.asarray(previous, dtype=np.int64)
    count, width = words.shape
    expect = np.broadcast_to(np.asarray(expect, dtype=np.int64), (count, 4, 4))
    shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), (count,))

    # bounded memory on long records
    chunk = max(1, 20000 // block_count)
    if count > chunk:
        parts = [decide_words(words[start:start + chunk], previous[start:start + chunk],
                              expect[start:start + chunk], shift[start:start + chunk], block_count)
                 for start in range(0, count, chunk)]
        return np.concatenate([p[0] for p in parts]), np.concatenate([p[1] for p in parts])

    extended = np.concatenate([previous[:, width - BLOCK_SYMS:], words], axis=1)
    starts = BLOCK_SYMS * np.arange(block_count)
    gather = starts[:, None] + np.arange(STEPS)[None, :]
    samples = extended[:, gather].reshape(count * block_count, STEPS)
    expect = np.repeat(expect, block_count, axis=0)
    shift = np.repeat(shift, block_count)
    symbol, reliability = decide_blocks(samples, expect, shift)
    return symbol.reshape(count, width), reliability.reshape(count, width, 2)


def decide_stream(words, expect, shift, block_count, previous=None):
    """Decided words for consecutive words out of reset, without the pipeline delay.

    expect (W, 4, 4) or (4, 4) and shift (W,) or a scalar are per entry cycle.
    previous is the word before the first one, zero after reset.
    """
    words = np.asarray(words, dtype=np.int64)
    count, width = words.shape
    before = np.zeros((1, width), dtype=np.int64) if previous is None else np.asarray(previous)[None]
    prior = np.concatenate([before, words[:-1]], axis=0)
    expect = np.broadcast_to(np.asarray(expect, dtype=np.int64), (count, 4, 4))
    shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), (count,))
    return decide_words(words, prior, expect, shift, block_count)


class Mlsd:
    """Cycle model of avr_mlsd.

    step() takes the port values of one cycle and returns det_o of that cycle
    as (symbols, reliabilities) with reliabilities[:, 0] = rel_msb. rst_n low
    in a cycle acts as the asynchronous reset asserted after that cycle's
    output was shown.
    """

    def __init__(self, build="large"):
        self.width = BUILDS[build]
        self.block_count = self.width // BLOCK_SYMS
        self.reset()

    def reset(self):
        self.held = np.zeros(self.width, dtype=np.int64)
        zero_symbol = np.zeros(self.width, dtype=np.int64)
        zero_rel = np.zeros((self.width, 2), dtype=np.int64)
        self.pipeline = [(zero_symbol, zero_rel)] * LATENCY

    def step(self, eq, expect, rel_shift, rst_n=1):
        # a reset applied during the cycle clears the unit from the next cycle on
        if not rst_n:
            shown = self.pipeline[0]
            self.reset()
            return shown
        eq = np.asarray(eq, dtype=np.int64)
        symbol, reliability = decide_words(
            eq[None], self.held[None], np.asarray(expect)[None], np.array([rel_shift]), self.block_count)
        self.held = eq.copy()
        self.pipeline.append((symbol[0], reliability[0]))
        return self.pipeline.pop(0)


def run_cycles(eq, expect, rel_shift, rst_n, block_count):
    """Batch form of Mlsd.step over a recorded run.

    eq (T, N), expect (T, 4, 4), rel_shift (T,) and rst_n (T,) are the port
    values of T consecutive cycles, the first of which follows a reset.
    Returns det_o per cycle as symbols (T, N) and reliabilities (T, N, 2).
    """
    eq = np.asarray(eq, dtype=np.int64)
    rst_n = np.asarray(rst_n, dtype=bool)
    cycles, width = eq.shape
    previous = np.zeros_like(eq)
    previous[1:] = eq[:-1] * rst_n[:-1, None]
    symbol, reliability = decide_words(eq, previous, expect, rel_shift, block_count)
    out_symbol = np.zeros_like(symbol)
    out_reliability = np.zeros_like(reliability)
    for cycle in range(LATENCY, cycles):
        if rst_n[cycle - LATENCY:cycle].all():
            out_symbol[cycle] = symbol[cycle - LATENCY]
            out_reliability[cycle] = reliability[cycle - LATENCY]
    return out_symbol, out_reliability
