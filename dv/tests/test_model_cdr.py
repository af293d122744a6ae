from dataclasses import replace

import numpy as np
import pytest

from dv.model import cdr
from dv.model import frontend as fe


def test_votes():
    # v = m (e(k) s(k-1) - e(k-1) s(k)) / 2 for pairs of equal magnitude
    assert cdr.phase_votes([2], [1], 1, 1) == -1
    assert cdr.phase_votes([2], [0], 1, 1) == 0
    assert cdr.phase_votes([1], [1], 2, 1) == 1
    assert cdr.phase_votes([3], [1], 0, 1) == 3 * (1 * -1 - 1 * 1) // 2
    assert cdr.phase_votes([3], [1], 1, 1) == 0
    votes = cdr.phase_votes([0, 3, 3, 0], [1, 0, 1, 0], 3, 1)
    assert votes == 3 * ((1 * 1 - 1 * -1) + (-1 * -1 - 1 * 1) + (1 * 1 - -1 * 1) + (-1 * 1 - 1 * -1)) // 2


def run_cdr(build, pd_values, cfg, cycles):
    """Drives the loop with a chosen vote sum every cycle by forcing pd_sum."""
    loop = cdr.CdrModel(build)
    n = fe.BUILDS[build]["syms"]
    codes = []
    for cycle in range(cycles):
        loop.step(np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64), 0, cfg)
        loop.pd_sum = pd_values(cycle)
        codes.append(loop.code)
    return loop, codes


def test_cdr_slew_and_anti_windup():
    assert cdr.OFFSET_MAX == 25_165_824
    cfg = cdr.CdrConfig(enable=True, kp_shift=0, ki_shift=4, fd_enable=False)
    loop, codes = run_cdr("large", lambda c: 100, cfg, 400)
    steps = (np.diff(codes) + 32) % 64 - 32
    assert set(steps.tolist()) <= {0, 1}
    assert abs(loop.offset) <= cdr.OFFSET_MAX
    assert loop.integ < cdr.IMAX["large"]
    # the votes reverse: the code stops, then turns, without moving two steps
    cdr2, codes2 = run_cdr("large", lambda c: 100 if c < 200 else -100, cfg, 600)
    steps2 = (np.diff(codes2) + 32) % 64 - 32
    assert np.all(np.abs(steps2) <= 1)
    assert (steps2[-100:] == -1).all()


def test_cdr_offset_within_half_step_after_step():
    cfg = cdr.CdrConfig(enable=True, kp_shift=2, ki_shift=9, fd_enable=False)
    rng = np.random.default_rng(5)
    votes = rng.integers(-480, 481, 3000)
    loop = cdr.CdrModel("large")
    zeros = np.zeros(160, dtype=np.int64)
    seen = 0
    for cycle in range(3000):
        loop.step(zeros, zeros, zeros, 0, cfg)
        loop.pd_sum = int(votes[cycle])
        assert abs(loop.offset) <= cdr.OFFSET_MAX
        step = 1 if loop.offset > cdr.HALF_STEP else (-1 if loop.offset < -cdr.HALF_STEP else 0)
        assert abs(loop.offset - step * cdr.FRACTION) <= cdr.HALF_STEP
        seen += abs(loop.offset) == cdr.OFFSET_MAX
    assert seen > 100


def test_cdr_integrator_holds_while_saturated():
    # raw = 0 - 1 + 2 steps is past 1.5 steps, so even a pull-back is dropped
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=10, fd_enable=False)
    zeros = np.zeros(80, dtype=np.int64)
    loop = cdr.CdrModel("small")
    loop.integ = 2 * cdr.FRACTION
    loop.pd_sum = -1
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.integ == 2 * cdr.FRACTION
    assert loop.offset == cdr.OFFSET_MAX
    assert loop.code == 0
    # next cycle: step up, raw = 0.5 - 1 LSB + 2 steps, still saturated
    loop.pd_sum = -1
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.code == 1 and loop.integ == 2 * cdr.FRACTION
    # raw = 0.5 + 1 step lands exactly on the clamp, which is not saturated
    loop.integ = cdr.FRACTION
    loop.pd_sum = 1
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.integ == cdr.FRACTION + (1 << 14)
    assert loop.offset == cdr.OFFSET_MAX


@pytest.mark.parametrize("build, scale", [("small", 0), ("large", 1)])
def test_cdr_gains_scaled_per_80_symbols(build, scale):
    # 8 votes at KP_SHIFT 4 and KI_SHIFT 10: half a step and 2^17 in the small build
    cfg = cdr.CdrConfig(enable=True, kp_shift=4, ki_shift=10, fd_enable=False)
    n = fe.BUILDS[build]["syms"]
    zeros = np.zeros(n, dtype=np.int64)
    loop = cdr.CdrModel(build)
    loop.pd_sum = 8
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.offset == (1 << 23) >> scale
    assert loop.integ == (1 << 17) >> scale
    # the integrator enters raw before its own update
    loop.pd_sum = -8
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.offset == (1 << 17) >> scale
    assert loop.integ == 0


def test_eye_count_and_threshold():
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, fraction=16)
    loop = cdr.CdrModel("small")
    zeros = np.zeros(80, dtype=np.int64)
    error = np.arange(80) - 40
    samples = np.arange(80) - 40
    table = np.zeros((4, 4), dtype=np.int64)
    # threshold from spacing 40: (40 * 16) >> 6 = 10, the count of a corrected word two cycles later
    loop.step(zeros, zeros, error, 40, cfg, eye_sample=samples, table=table)
    assert loop.eye_threshold == 10 and loop.eye_count == 0
    loop.step(zeros, zeros, error, 40, cfg, eye_sample=samples, table=table)
    assert loop.mag == 0
    assert loop.eye_count == np.count_nonzero(np.abs(samples) > 0)
    loop.step(zeros, zeros, error, 40, cfg, eye_sample=zeros, table=table)
    assert loop.eye_count == np.count_nonzero(np.abs(samples) > 10)
    loop.step(zeros, zeros, error, -40, cfg, eye_sample=zeros, table=table)
    assert loop.eye_threshold == -10 and loop.eye_count == 0
    loop.step(zeros, zeros, error, -40, cfg, eye_sample=zeros, table=table)
    loop.step(zeros, zeros, error, -40, cfg, eye_sample=zeros, table=table)
    assert loop.eye_count == 80


def test_magnitude_sums_inner_decisions():
    # the error word of a cycle belongs to the decisions of the cycle before,
    # and the first word after either reset counts nothing
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31)
    loop = cdr.CdrModel("small")
    zeros = np.zeros(80, dtype=np.int64)
    dec = np.tile([0, 1, 2, 3], 20)
    error = np.arange(80) - 40
    inner = int(np.abs(error)[(dec == 1) | (dec == 2)].sum())
    assert 0 < inner < np.abs(error).sum()
    for reset in ({"rst_n": False}, {"dp_rst_n": False}):
        loop.step(dec, zeros, error, 0, cfg)
        loop.step(dec, zeros, error, 0, cfg, **reset)
        assert loop.mag == 0
        loop.step(dec, zeros, error, 0, cfg)
        assert loop.mag == 0
        loop.step(dec ^ 1, zeros, error, 0, cfg)
        assert loop.mag == inner
        loop.step(dec, zeros, error, 0, cfg)
        assert loop.mag == int(np.abs(error)[(dec == 0) | (dec == 3)].sum())
        loop.step(dec, zeros, zeros, 0, cfg)
        assert loop.mag == 0


def test_eye_count_uses_delayed_decisions():
    """The corrected word of a cycle is compared with the expected values of
    the slicer decisions seen TC latency - 1 cycles earlier, and its count
    is seen two cycles later."""
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, fraction=16)
    zeros = np.zeros(80, dtype=np.int64)
    table = np.arange(16, dtype=np.int64).reshape(4, 4) * 10 - 80
    dec = np.tile([0, 1, 2, 3], 20)
    previous = np.concatenate([[0], dec[:-1]])
    matched = table[dec, previous]
    mismatched = int(np.count_nonzero(np.abs(matched - table[0, 0]) > 10))
    assert mismatched > 0

    def counts(sample_cycle):
        loop = cdr.CdrModel("small")
        seen = []
        for cycle in range(12):
            word = dec if cycle == 0 else zeros
            sample = matched if cycle == sample_cycle else zeros + table[0, 0]
            loop.step(word, zeros, zeros, 40, cfg, eye_sample=sample, table=table)
            seen.append(loop.eye_count)
        return loop.eye_delay, seen

    delay, aligned = counts(6)
    assert delay == 6
    # the word after the delayed one starts from its last decision (3), so its symbol 0 counts
    assert aligned == [0] * 8 + [1] + [0] * 3
    _, early = counts(5)
    assert early[6] == mismatched and early[7] == mismatched

def test_cdr_integrator_limit():
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=0, fd_enable=False)
    loop, _ = run_cdr("small", lambda c: 1 if c % 2 else -1, cfg, 10)
    assert abs(loop.integ) <= cdr.IMAX["small"]
    assert cdr.IMAX["large"] == -(-int(0.0003 * 160 * 64 * 2**24 * 1000) // 1000)


def test_cdr_hold_step_and_resets():
    loop = cdr.CdrModel("small")
    zeros = np.zeros(80, dtype=np.int64)
    hold = cdr.CdrConfig(enable=True, hold=True, step_down=True)
    loop.step(zeros, zeros, zeros, 0, hold)
    assert loop.code == 63
    both = cdr.CdrConfig(enable=True, hold=True, step_down=True, step_up=True)
    loop.step(zeros, zeros, zeros, 0, both)
    assert loop.code == 63
    off = cdr.CdrConfig(enable=False, hold=True, step_up=True)
    loop.step(zeros, zeros, zeros, 0, off)
    assert loop.code == 63
    loop.step(zeros, zeros, zeros, 0, hold, dp_rst_n=False)
    assert loop.code == 63
    loop.step(zeros, zeros, zeros, 0, hold, rst_n=False)
    assert loop.code == 0


# stimulus words
XMAX = (1 << 27) - 1
SUM_MAX = (1 << 31) - 1


def words(n, votes, magnitude):
    """Slicer and error words whose vote sum is votes and whose error
    magnitude sum is magnitude, when the decisions of the word before are
    those of this one."""
    # blocks of two inner (decision 2) and two outer (decision 3) symbols:
    # only the pair inside each half of a block votes, because the pairs
    # across halves and blocks (and pair 0) mix magnitudes
    blocks = n // 4
    outer = min(abs(votes) // 3, blocks)
    inner = abs(votes) - 3 * outer
    assert inner <= blocks
    dec = np.tile(np.array([2, 2, 3, 3], dtype=np.int64), blocks)
    err = np.zeros(n, dtype=np.int64)
    sense = [0, 1] if votes > 0 else [1, 0]
    for block in range(inner):
        err[4 * block:4 * block + 2] = sense
    for block in range(outer):
        err[4 * block + 2:4 * block + 4] = sense
    # the magnitude sum counts the inner symbols only
    inner = np.flatnonzero((dec == 1) | (dec == 2))
    share, rest = divmod(magnitude, inner.size)
    assert share + (rest > 0) <= 511
    error = np.zeros(n, dtype=np.int64)
    error[inner] = share + (np.arange(inner.size) < rest)
    error[inner[1::2]] *= -1
    error[dec == 3] = 100
    return dec, err, error


class Lane:
    """Runs the model on words chosen so that pd(t) and mag(t) are the
    pd_sum and mag seen in cycle t. Cycle 0 is the first cycle of the first
    run, and two stopped cycles before it load its words, the first for the
    decisions that the magnitude sum of the second needs."""

    def __init__(self, build, pd=lambda t: 0, mag=lambda t: 0):
        self.loop = cdr.CdrModel(build)
        self.pd = pd
        self.mag = mag
        self.cycle = None
        self.seen = []
        self.cache = {}

    def words(self, t):
        key = (self.pd(t), self.mag(t))
        if key not in self.cache:
            self.cache[key] = words(self.loop.n, *key)
        return self.cache[key]

    def run(self, cfg, cycles=1, **kwargs):
        """cfg is a configuration or a function of the cycle. Returns the
        status seen in each cycle run."""
        if self.cycle is None:
            first = cfg(0) if callable(cfg) else cfg
            for _ in range(2):
                self.loop.step(*self.words(0), 0, replace(first, enable=False, restart=False))
            self.cycle = 0
        for _ in range(cycles):
            current = cfg(self.cycle) if callable(cfg) else cfg
            _, status = self.loop.step(*self.words(self.cycle + 1), 0, current, **kwargs)
            self.seen.append(status)
            self.cycle += 1
        return self.seen[-cycles:]


def half_windows(levels, half):
    """mag(t) that holds levels[k] through half-window k and the last level after."""
    return lambda t: levels[min(t // half, len(levels) - 1)]


def steps_of(changes, start=1000):
    """Half-window levels whose change from half-window j to j+1 is changes[j]."""
    return list(np.cumsum([start] + list(changes)))


def acq_cfg(window_log2, fast_log2, step_shift, rot_log2, ki_extra, fd_enable):
    return (window_log2 | fast_log2 << 4 | step_shift << 8 | rot_log2 << 16 | ki_extra << 20
            | int(fd_enable) << 24)


def rot_cfg(fast_mant, fast_exp, rot_mant, rot_exp):
    return fast_mant | fast_exp << 8 | rot_mant << 16 | rot_exp << 24


def registered(build, writes, **kwargs):
    """The running loop's configuration from the register window after writes."""
    regs = cdr.CdrRegisters(build)
    for addr, value in writes.items():
        regs.step((addr, value, 0xFFFF_FFFF))
    return regs.config(True, 0, **kwargs)


@pytest.mark.parametrize("build", ["small", "large"])
def test_words_give_chosen_sums(build):
    n = fe.BUILDS[build]["syms"]
    loop = cdr.CdrModel(build)
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31)
    for votes, magnitude in ((0, 0), (1, 7), (-1, n), (2, 511), (-3, 1000), (4, 0), (-59, 20_000),
                             (61, 3), (n, 511 * n // 2), (-n, 1), (n - 1, 0)):
        loop.step(*words(n, votes, magnitude), 0, cfg)
        assert (loop.pd_sum, loop.mag) == (votes, magnitude)


# lock detection
# Half-windows of one cycle and rotation spans of one product: the first
# product enters the spans in cycle 3 and decides nothing, the second decides
# in cycle 4, so Rd is seen from cycle 5. A constant mag gives products of 0
# and Rt stays clear.
QUICK_DECISION = dict(acq_window_log2=0, fast_log2=0, rot_log2=0, fd_enable=False)


@pytest.mark.parametrize("sat_max, locks", [(2, True), (1, False)])
def test_cdr_lock_counts_saturated_cycles(sat_max, locks):
    # with KP_SHIFT 0 and a non-negative offset a vote sum of 2 always
    # saturates and 0 never does, so every window of four holds two
    cfg = cdr.CdrConfig(enable=True, kp_shift=0, ki_shift=31, lock_window_log2=2, lock_threshold=255,
                        sat_max=sat_max, **QUICK_DECISION)
    lane = Lane("small", pd=lambda t: (2, 2, 0, 0)[t % 4])
    seen = [s["phase_lock"] for s in lane.run(cfg, 41)]
    assert lane.loop.integ == 0
    # third passing window ends in cycle 11
    assert seen == ([False] * 12 + [True] * 29 if locks else [False] * 41)


def test_cdr_lock_and_unlock_windows():
    # balanced windows of 4 cycles: lock at the end of the third, seen a cycle later;
    # then two failing windows clear it
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=2, lock_threshold=1,
                        **QUICK_DECISION)
    lane = Lane("small", pd=lambda t: 0 if t < 16 else 80)
    seen = [s["phase_lock"] for s in lane.run(cfg, 30)]
    assert seen.index(True) == 12
    assert seen[12:24] == [True] * 12
    assert seen[24:] == [False] * 6


@pytest.mark.parametrize("above, locks", [(2000, False), (-1, True)])
def test_cdr_wraps_judged_above_threshold(above, locks):
    # the code runs down at 0.625 step per cycle while the integrator is
    # above or below WRAP_MIN (it falls by one LSB per cycle)
    cfg = cdr.CdrConfig(enable=True, kp_shift=6, ki_shift=31, lock_window_log2=8, lock_threshold=255,
                        wrap_min=32, **QUICK_DECISION)
    lane = Lane("small", pd=lambda t: -40)
    lane.loop.integ = (32 << 14) + above
    seen = lane.run(cfg, 4 * 256 + 2)
    codes = [s["code"] for s in seen]
    assert np.sum(np.diff(codes) == 63) > 4
    assert lane.loop.phase_lock == locks


@pytest.mark.parametrize("limit, locks", [(248, False), (255, True)])
def test_cdr_integrator_limit_for_lock(limit, locks):
    # 0.98 step per cycle with no votes: the loop follows unsaturated
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=4, lock_threshold=1,
                        integ_limit=limit, **QUICK_DECISION)
    lane = Lane("small")
    lane.loop.integ = int(0.98 * (1 << 24))
    for cycle in range(5 * 16):
        lane.run(cfg)
        assert lane.loop.saturated == 0
    assert lane.loop.phase_lock == locks


@pytest.mark.parametrize("window_log2, first_lock", [(2, 24), (3, 24), (4, 48)])
def test_phase_lock_waits_for_a_decided_span(window_log2, first_lock):
    # half-windows of 2 and rotation spans of 4 products: the products enter
    # the spans from cycle 5, every 2 cycles, so the second span ends in
    # cycle 19 and Rd is seen from cycle 20; all products are 0
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=window_log2,
                        lock_threshold=255, lock_windows=3, acq_window_log2=1, fast_log2=0, rot_log2=2,
                        fd_enable=False)
    lane = Lane("small", pd=lambda t: 10, mag=lambda t: 1000)
    seen = lane.run(cfg, 60)
    # windows of 4 pass three times by cycle 11 and still wait for Rd
    assert [s["phase_lock"] for s in seen] == [False] * first_lock + [True] * (60 - first_lock)
    assert not any(s["rotation"] for s in seen)


@pytest.mark.parametrize("pulse, expected", [
    # Rt in cycles 8 and 9 only, before the first lock at the window end 15
    ({1}, [False] * 16 + [True] * 48),
    # Rt seen in cycles 30 to 47 as well: lock clears in cycle 30, seen from
    # 31, the windows that pass meanwhile still count, and lock returns at
    # the first window end without Rt (55)
    ({1} | set(range(12, 21)), [False] * 16 + [True] * 15 + [False] * 25 + [True] * 8),
])
def test_rotation_clears_phase_lock(pulse, expected):
    # half-windows of 2 cycles, rotation spans of one product: product j
    # enters the spans in cycle 2j + 5, from j = 1 decides Rt, seen in cycles
    # 2j + 6 and 2j + 7; ROT_DEAD is 1 << 10 and a product is 80 times the
    # change of the level, so a change of 100 sets Rt and 0 clears it
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=3, lock_threshold=255,
                        lock_windows=2, unlock_windows=2, acq_window_log2=1, fast_log2=0, rot_log2=0,
                        fd_enable=False, rot_mant=1, rot_exp=10)
    changes = [(100 if j % 2 == 0 else -100) if j in pulse else 0 for j in range(40)]
    lane = Lane("small", pd=lambda t: 10, mag=half_windows(steps_of(changes), 2))
    seen = lane.run(cfg, 64)
    rotation = [False] * 8 + [j in pulse for c in range(8, 64) for j in [(c - 6) // 2]]
    assert [s["rotation"] for s in seen] == rotation
    assert [s["phase_lock"] for s in seen] == expected


# rotational detector: products
@pytest.mark.parametrize("build, window_log2", [("small", 1), ("large", 2), ("small", 6)])
def test_product_pipeline_timing(build, window_log2):
    # with spans of one product ROT_SUM shows every product X, from the
    # cycle after it enters the spans
    half = 1 << min(window_log2, 4)
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=15, acq_window_log2=window_log2,
                        fast_log2=0, rot_log2=0, fd_enable=False)

    def pd(t):
        return (7 * t) % 161 - 80

    def mag(t):
        return (37 * t * t + 11 * t) % 20_000

    cycles = 8 * half + 4
    lane = Lane(build, pd=pd, mag=mag)
    seen = lane.run(cfg, cycles)
    expected = [0] * cycles
    for k in range(1, 8):
        end = (k + 1) * half - 1
        previous = range((k - 1) * half, k * half)
        current = range(k * half, end + 1)
        votes = sum(pd(t) for t in previous) + sum(pd(t) for t in current)
        change = sum(mag(t) for t in current) - sum(mag(t) for t in previous)
        product = min(max(votes * change, -XMAX), XMAX)
        expected[end + 3:] = [product] * (cycles - end - 3)
    assert [s["rot_sum"] for s in seen] == expected


def test_product_clamp():
    # half-windows of 8 cycles at 64 votes per cycle: A = 1024, B = 8 times
    # the change of mag, products of +-2^27 clamp and +-(2^27 - 1024) do not
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=15, acq_window_log2=3,
                        fast_log2=0, rot_log2=0, fd_enable=False)

    def mag(t):
        if t == 31:
            return 16_383
        return 16_384 if 8 <= t < 16 or 24 <= t < 32 else 0

    lane = Lane("small", pd=lambda t: 64, mag=mag)
    seen = [s["rot_sum"] for s in lane.run(cfg, 44)]
    assert seen[17:19] == [0, XMAX]
    assert seen[25:27] == [XMAX, -XMAX]
    assert seen[33:35] == [-XMAX, (1 << 27) - 1024]
    assert seen[41:43] == [(1 << 27) - 1024, -((1 << 27) - 1024)]


# rotational detector: fast span
@pytest.mark.parametrize("fd_enable", [True, False])
def test_fast_span_steps(fd_enable):
    # half-windows of 2, fast spans of 2 products, rotation spans of one;
    # product j is 80 times changes[j] and enters the spans in cycle 2j + 5,
    # FAST_DEAD = 100 << 4 = 1600 and ROT_DEAD = 50 << 4 = 800, so a pair
    # of changes summing to more than 20 steps and a change of more than 10
    # sets Rt; the fast spans end in cycles 7, 11, 15, 19, 23 and 27
    changes = [30, 30,      # Rt from the second 30
               15, 6,       # the 15 confirms Rt: span step up; sum 21: fast step up
               -12, -8,     # sum -20, on the dead zone
               -11, -10,    # sum -21: fast step down
               10, 30,      # Rt cleared by the 10
               -20, -5]     # the -20 confirms Rt: span step down; sum -25: fast step down
    cfg = registered("small", {cdr.ADDR_CFG: 0x1F1F, cdr.ADDR_LOCK_CFG: 0x0823_200F,
                               cdr.ADDR_ACQ_CFG: acq_cfg(1, 1, 4, 0, 2, fd_enable),
                               cdr.ADDR_ROT_CFG: rot_cfg(100, 4, 50, 4)})
    lane = Lane("small", pd=lambda t: 10, mag=half_windows(steps_of(changes), 2))
    seen = lane.run(cfg, 40)

    decided = [abs(change) > 10 for change in changes] + [False] * 8
    rotation = [False] * 8 + [decided[(c - 6) // 2] for c in range(8, 40)]
    assert [s["rotation"] for s in seen] == rotation
    assert [s["acquire"] for s in seen] == [fd_enable and r for r in rotation]
    if fd_enable:
        # steps decided in cycles 9 (+1), 11 (+1), 19 (-1), 25 (-1) and 27 (-1),
        # counted from the next cycle and in the integrator a cycle later
        counts = [0] * 10 + [1] * 2 + [2] * 8 + [3] * 6 + [4] * 2 + [5] * 12
        integ = ([0] * 11 + [1 << 20] * 2 + [2 << 20] * 8 + [1 << 20] * 6 + [0] * 2
                 + [-(1 << 20)] * 11)
    else:
        counts = [0] * 40
        integ = [0] * 40
    assert [s["fd_count"] for s in seen] == counts
    assert [s["integ"] for s in seen] == integ

    # restart clears the count
    lane.run(replace(cfg, restart=True))
    assert lane.run(cfg)[0]["fd_count"] == 0


def test_fd_count_saturates():
    # half-windows of one cycle and spans of one product: mag alternates, so
    # every product is +-2000, past both dead zones; Rt is seen from cycle 5
    # and a step is decided in every cycle from then on
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=15, acq_window_log2=0,
                        fast_log2=0, rot_log2=0, fd_enable=True, step_shift=4, fast_mant=100, fast_exp=4, rot_mant=1,
                        rot_exp=10)
    lane = Lane("small", pd=lambda t: 10, mag=lambda t: 1000 + 100 * (t % 2))
    counts = [s["fd_count"] for s in lane.run(cfg, 65_545)]
    assert counts[:7] == [0] * 6 + [1]
    assert counts[100] == 95
    assert counts[65_539:] == [65_534] + [65_535] * 5
    assert {s["integ"] for s in lane.seen[10:]} == {0, 1 << 20}
    assert lane.run(replace(cfg, restart=True))[0]["fd_count"] == 65_535
    assert lane.run(cfg)[0]["fd_count"] == 0


# rotational detector: rotation span
def test_rotation_span_decisions():
    # half-windows of 2, rotation spans of 4 products, ROT_DEAD = 200 << 4 =
    # 3200; product j is 80 times changes[j] and enters the spans in cycle
    # 2j + 5, so the spans end in cycles 11, 19, 27, 35 and 43
    changes = ([100] * 4              # 32000, first span: no decision
               + [-20] * 4            # -6400: Rt
               + [10] * 4             # 3200, in the dead zone: Rt cleared
               + [11, 10, 10, 10]     # 3280: Rt
               + [-10, -10, -10, -11])  # -3280: Rt
    cfg = registered("small", {cdr.ADDR_CFG: 0x1F1F, cdr.ADDR_LOCK_CFG: 0x0823_200F,
                               cdr.ADDR_ACQ_CFG: acq_cfg(1, 0, 4, 2, 2, False),
                               cdr.ADDR_ROT_CFG: rot_cfg(100, 4, 200, 4)})
    stopped = replace(cfg, enable=False)
    # after the stop in cycle 46 the half-windows start again in cycle 47:
    # the first span after it (4 changes of +50) decides nothing, the second
    # (-50 each) sets Rt, and so does every later span
    after = steps_of([50] * 4 + [-50] * 20, start=1000)
    levels = steps_of(changes)

    def mag(t):
        return levels[min(t // 2, len(levels) - 1)] if t < 47 else after[(t - 47) // 2]

    lane = Lane("small", pd=lambda t: 10, mag=mag)
    seen = lane.run(cfg, 46)
    assert [s["rotation"] for s in seen] == [False] * 20 + [True] * 8 + [False] * 8 + [True] * 10
    sums = [s["rot_sum"] for s in seen]
    assert sums == [0] * 12 + [32_000] * 8 + [-6400] * 8 + [3200] * 8 + [3280] * 8 + [-3280] * 2

    # a loop stop clears the detector and keeps ROT_SUM
    seen = lane.run(stopped) + lane.run(cfg, 23)
    assert seen[0]["rotation"] and not any(s["rotation"] for s in seen[1:21])
    assert all(s["rotation"] for s in seen[21:])
    assert [s["rot_sum"] for s in seen] == [-3280] * 13 + [16_000] * 8 + [-16_000] * 3

    # so does a restart: the span ending in cycle 82 is the first after it
    seen = lane.run(replace(cfg, restart=True)) + lane.run(cfg, 21)
    assert seen[0]["rotation"] and not any(s["rotation"] for s in seen[1:21])
    assert seen[21]["rotation"]
    assert [s["rot_sum"] for s in seen] == [-16_000] * 13 + [-16_000] * 8 + [-16_000]

    # the data-path reset clears ROT_SUM
    assert lane.run(cfg, dp_rst_n=False)[0]["rot_sum"] == 0
    assert lane.run(cfg)[0]["rot_sum"] == 0


def test_rotation_sum_clamped_to_32_bits():
    # large build, half-windows of 16 at 160 votes per cycle: A = 5120 and
    # B = 16 * 1700, so every product of a change is clamped to XMAX; 17 of
    # them in a span pass 2^31
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=15, acq_window_log2=4,
                        fast_log2=0, rot_log2=5, fd_enable=False)
    levels = steps_of([1700] * 17 + [0] * 15 + [-1700] * 17 + [0] * 15, start=0)
    lane = Lane("large", pd=lambda t: 160, mag=half_windows(levels, 16))
    seen = lane.run(cfg, 1044)
    regs = cdr.CdrRegisters("large")
    sums = [regs.read(cdr.ADDR_ROT_SUM, {"cdr": seen[c]}) for c in (529, 530, 1041, 1042)]
    assert sums == [(0, False), (0x7FFF_FFFF, False), (0x7FFF_FFFF, False), (0x8000_0001, False)]
    assert seen[1042]["rot_sum"] == -SUM_MAX


@pytest.mark.parametrize("settle, rotation", [
    (set(), [False] * 12 + [True] * 8 + [False] * 12),
    # settle in cycle 9 voids the span of cycles 8 to 11, in cycle 19 the one
    # that ends there and in cycle 20 the next one, which would clear Rt
    ({9, 19, 20}, [False] * 16 + [True] * 12 + [False] * 4),
])
def test_settle_voids_rotation_span(settle, rotation):
    # half-windows of 2, rotation spans of 2 products, ROT_DEAD = 1 << 10;
    # the spans end in cycles 7, 11, 15, 19, 23 and 27 with sums of 16000,
    # -16000, 16000 and then 0
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=15, acq_window_log2=1,
                        fast_log2=0, rot_log2=1, fd_enable=False, rot_mant=1, rot_exp=10)
    levels = steps_of([100, 100, -100, -100, 100, 100])
    lane = Lane("small", pd=lambda t: 10, mag=half_windows(levels, 2))
    seen = lane.run(lambda c: replace(cfg, settle=c in settle), 32)
    assert [s["rotation"] for s in seen] == rotation
    # ROT_SUM follows every span, void or not
    sums = [s["rot_sum"] for s in seen]
    assert sums == [0] * 8 + [16_000] * 4 + [-16_000] * 4 + [16_000] * 4 + [0] * 12


# loop filter terms of the detector and the sequencer
def test_settle_holds_integral_path():
    # 8 votes with KP_SHIFT and KI_SHIFT 10: 2^17 on both paths, the
    # integral one dropped in the settle cycles 5 to 9
    cfg = cdr.CdrConfig(enable=True, kp_shift=10, ki_shift=10, lock_window_log2=15, fd_enable=False)
    lane = Lane("small", pd=lambda t: 8)
    seen = lane.run(lambda c: replace(cfg, settle=5 <= c <= 9), 16)
    integ = [s["integ"] for s in seen]
    assert np.diff(integ).tolist() == [0 if 5 <= c <= 9 else 1 << 17 for c in range(15)]
    advance = [(seen[c + 1]["phase"] - seen[c]["phase"]) % (1 << 30) for c in range(15)]
    assert advance == [(1 << 17) + integ[c] for c in range(15)]


def test_frequency_steps_apply_while_settled():
    # half-windows of 2, fast and rotation spans of one product; the level
    # alternates by 100, so every product is +-8000 and decides Rt; the step
    # seen in cycle 2j + 6 has the sign of product j, + for even j; KI_EXTRA
    # 2 makes the integral term 10 << 14 >> 2 while Rt is set
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=10, lock_window_log2=15, acq_window_log2=1,
                        fast_log2=0, rot_log2=0, step_shift=4, ki_extra=2, fd_enable=True,
                        fast_mant=100, fast_exp=4, rot_mant=1, rot_exp=10)
    lane = Lane("small", pd=lambda t: 10, mag=lambda t: 1000 + 100 * (t // 2 % 2))
    seen = lane.run(lambda c: replace(cfg, settle=20 <= c <= 29), 34)
    # spans with settle decide nothing, so Rt stays set through them
    assert all(s["rotation"] for s in seen[8:])
    step = [0] * 34
    for c in range(10, 34, 2):
        step[c] = 1 if (c - 6) // 2 % 2 == 0 else -1
    incr = np.diff([s["integ"] for s in seen]).tolist()
    for c in range(10, 33):
        integral = 0 if 20 <= c <= 29 else 10 << 12
        assert incr[c] == integral + step[c] * (1 << 20)


@pytest.mark.parametrize("fd_enable", [True, False])
def test_integral_gain_lowered_without_phase_lock(fd_enable):
    # half-windows of one cycle and spans of one product; mag alternates by
    # 100 up to cycle 11, so the products of cycles 1 to 12 are +-1600 and
    # those after are 0: Rt is seen in cycles 5 to 15; FAST_DEAD is too large
    # for any fast step, and STEP_SHIFT 31 makes the steps of the rotation
    # spans 0; phase lock is never set, so KI_EXTRA applies in every cycle
    # with FD_EN, whether or not Rt is set
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=10, ki_extra=2, lock_window_log2=15,
                        acq_window_log2=0, fast_log2=0, rot_log2=0, step_shift=31, fd_enable=fd_enable,
                        fast_mant=255, fast_exp=31, rot_mant=1, rot_exp=10)
    lane = Lane("small", pd=lambda t: 8, mag=lambda t: 1000 + 100 * (t % 2) if t < 12 else 1000)
    seen = lane.run(cfg, 20)
    rotation = [5 <= c <= 15 for c in range(20)]
    assert [s["rotation"] for s in seen] == rotation
    assert [s["acquire"] for s in seen] == [fd_enable and r for r in rotation]
    incr = np.diff([s["integ"] for s in seen]).tolist()
    assert incr == [(8 << 24) >> (12 if fd_enable else 10) for c in range(19)]


def test_status_acquire_and_rotation_bits():
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=15, acq_window_log2=0,
                        fast_log2=0, rot_log2=0, fd_enable=True, fast_mant=255, fast_exp=31, rot_mant=1,
                        rot_exp=10)
    regs = cdr.CdrRegisters("small")
    lane = Lane("small", pd=lambda t: 8, mag=lambda t: 1000 + 100 * (t % 2))

    def bits(status):
        value, error = regs.read(cdr.ADDR_STATUS, {"cdr": status})
        assert not error and value & 0x3F == status["code"]
        return value >> 10 & 3

    # Rt seen from cycle 5
    assert [bits(s) for s in lane.run(cfg, 8)] == [0] * 5 + [3] * 3
    assert bits(lane.run(replace(cfg, fd_enable=False))[0]) == 2
    # a hold stops the loop and clears the detector, which decides again in cycle 14
    assert bits(lane.run(replace(cfg, hold=True))[0]) == 2
    assert [bits(s) for s in lane.run(cfg, 6)] == [0] * 5 + [3]
    assert bits(lane.run(replace(cfg, enable=False))[0]) == 2
    assert [bits(s) for s in lane.run(cfg, 6)] == [0] * 5 + [3]
    assert bits(lane.run(replace(cfg, restart=True))[0]) == 2
    assert bits(lane.run(cfg)[0]) == 0


@pytest.mark.parametrize("enable", [True, False])
def test_restart_clears_integrator(enable):
    zeros = np.zeros(80, dtype=np.int64)
    cfg = cdr.CdrConfig(enable=enable, kp_shift=31, ki_shift=31, restart=True)
    loop = cdr.CdrModel("small")
    loop.integ = 5 << 20
    loop.offset = 3 << 20
    loop.phase_lock = True
    loop.rotating = True
    loop.rot_sum = -1234
    loop.fd_count = 9
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.integ == 0 and loop.integ_ref == 0
    # a running loop still moves the phase with the old integrator in this cycle
    assert loop.offset == (8 << 20 if enable else 3 << 20)
    status = loop.status(replace(cfg, enable=True, restart=False))
    assert not status["phase_lock"] and not status["rotation"] and not status["acquire"]
    assert status["fd_count"] == 0 and status["rot_sum"] == -1234


# register window
@pytest.mark.parametrize("build, acq, rot, fields", [
    ("large", 0x0116_0323, 0x0D95_0C82, dict(acq_window_log2=3, fast_log2=2, step_shift=3, rot_log2=6,
                                              ki_extra=1, fd_enable=True, fast_mant=130, fast_exp=12,
                                              rot_mant=149, rot_exp=13)),
    ("small", 0x0115_0324, 0x0D8B_0CA8, dict(acq_window_log2=4, fast_log2=2, step_shift=3, rot_log2=5,
                                              ki_extra=1, fd_enable=True, fast_mant=168, fast_exp=12,
                                              rot_mant=139, rot_exp=13)),
])
def test_register_reset_values(build, acq, rot, fields):
    regs = fe.RegModel(build)
    window = cdr.CdrRegisters(build)
    regs.attach(window)
    status = {"cdr": cdr.CdrModel(build).status()}
    assert regs.read(0x314, status) == (acq, False)
    assert regs.read(0x328, status) == (rot, False)
    assert regs.read(0x32C, status) == (0, False)
    cfg = window.config(True, 0)
    assert {name: getattr(cfg, name) for name in fields} == fields
    # fast spans of 32 (large) or 64 (small) cycles and rotation spans of 512
    half = 1 << min(cfg.acq_window_log2, 4)
    assert (half << cfg.fast_log2, half << cfg.rot_log2) == ((32 if build == "large" else 64), 512)


def test_register_fields_and_window():
    regs = fe.RegModel("small")
    window = cdr.CdrRegisters("small")
    regs.attach(window)
    model = cdr.CdrModel("small")
    model.rot_sum = -5
    status = {"cdr": model.status()}

    # writable bits
    for addr, mask in ((0x314, 0x0137_1F37), (0x328, 0x1FFF_1FFF), (0x330, 0x0001_0777)):
        assert regs.kind(addr) == "rw"
        assert not regs.step((addr, 0xFFFF_FFFF, 0xF))
        assert regs.read(addr, status) == (mask, False)
        assert not regs.step((addr, 0, 0xF))
        assert regs.read(addr, status) == (0, False)
    regs.step((0x328, 0xFFFF_FFFF, 0x4))
    assert regs.read(0x328, status) == (0x00FF_0000, False)

    # fields
    regs.step((0x314, 0x0135_0D26, 0xF))
    regs.step((0x328, 0x1A5C_13A7, 0xF))
    cfg = window.config(True, 0)
    assert (cfg.acq_window_log2, cfg.fast_log2, cfg.step_shift, cfg.rot_log2, cfg.ki_extra, cfg.fd_enable) == (
        6, 2, 13, 5, 3, True)
    assert (cfg.fast_mant, cfg.fast_exp, cfg.rot_mant, cfg.rot_exp) == (0xA7, 0x13, 0x5C, 0x1A)

    # fields of the magnitude term
    regs.step((0x330, 0x0001_0635, 0xF))
    cfg = window.config(True, 0)
    assert (cfg.mag_margin, cfg.mag_rise, cfg.mag_creep, cfg.mag_enable) == (5, 3, 6, True)

    # read-only registers
    for addr in (0x308, 0x30C, 0x310, 0x320, 0x324, 0x32C, 0x334, 0x338):
        assert regs.kind(addr) == "ro" and regs.write_error(addr)
    assert regs.read(0x32C, status) == (0xFFFF_FFFB, False)
    assert regs.step((0x32C, 0x1234, 0xF))
    assert regs.read(0x32C, status) == (0xFFFF_FFFB, False)

    # unmapped addresses
    mapped = [addr for addr in range(0x300, 0x400, 4) if regs.kind(addr) is not None]
    assert mapped == list(range(0x300, 0x33C, 4))
    for addr in range(0x33C, 0x400, 4):
        assert regs.read(addr, status) == (0, True)
        assert regs.write_error(addr)
