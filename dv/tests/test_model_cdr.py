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
        loop.step(np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64), cfg)
        loop.pd_sum = pd_values(cycle)
        codes.append(loop.code)
    return loop, codes


def test_cdr_slew_and_anti_windup():
    assert cdr.OFFSET_MAX == 25_165_824
    cfg = cdr.CdrConfig(enable=True, kp_shift=0, ki_shift=4)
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
    cfg = cdr.CdrConfig(enable=True, kp_shift=2, ki_shift=9)
    rng = np.random.default_rng(5)
    votes = rng.integers(-480, 481, 3000)
    loop = cdr.CdrModel("large")
    zeros = np.zeros(160, dtype=np.int64)
    seen = 0
    for cycle in range(3000):
        loop.step(zeros, zeros, cfg)
        loop.pd_sum = int(votes[cycle])
        assert abs(loop.offset) <= cdr.OFFSET_MAX
        step = 1 if loop.offset > cdr.HALF_STEP else (-1 if loop.offset < -cdr.HALF_STEP else 0)
        assert abs(loop.offset - step * cdr.FRACTION) <= cdr.HALF_STEP
        seen += abs(loop.offset) == cdr.OFFSET_MAX
    assert seen > 100


def test_cdr_integrator_holds_while_saturated():
    # raw = 0 - 1 + 2 steps is past 1.5 steps, so even a pull-back is dropped
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=10)
    zeros = np.zeros(80, dtype=np.int64)
    loop = cdr.CdrModel("small")
    loop.integ = 2 * cdr.FRACTION
    loop.pd_sum = -1
    loop.step(zeros, zeros, cfg)
    assert loop.integ == 2 * cdr.FRACTION
    assert loop.offset == cdr.OFFSET_MAX
    assert loop.code == 0
    # next cycle: step up, raw = 0.5 - 1 LSB + 2 steps, still saturated
    loop.pd_sum = -1
    loop.step(zeros, zeros, cfg)
    assert loop.code == 1 and loop.integ == 2 * cdr.FRACTION
    # raw = 0.5 + 1 step lands exactly on the clamp, which is not saturated
    loop.integ = cdr.FRACTION
    loop.pd_sum = 1
    loop.step(zeros, zeros, cfg)
    assert loop.integ == cdr.FRACTION + (1 << 14)
    assert loop.offset == cdr.OFFSET_MAX


@pytest.mark.parametrize("build, scale", [("small", 0), ("large", 1)])
def test_cdr_gains_scaled_per_80_symbols(build, scale):
    # 8 votes at KP_SHIFT 4 and KI_SHIFT 10: half a step and 2^17 in the small build
    cfg = cdr.CdrConfig(enable=True, kp_shift=4, ki_shift=10)
    n = fe.BUILDS[build]["syms"]
    zeros = np.zeros(n, dtype=np.int64)
    loop = cdr.CdrModel(build)
    loop.pd_sum = 8
    loop.step(zeros, zeros, cfg)
    assert loop.offset == (1 << 23) >> scale
    assert loop.integ == (1 << 17) >> scale
    # the integrator enters raw before its own update
    loop.pd_sum = -8
    loop.step(zeros, zeros, cfg)
    assert loop.offset == (1 << 17) >> scale
    assert loop.integ == 0


@pytest.mark.parametrize("pattern, locks", [((2, 2, 0, 0), True), ((2, 2, 2, 0), False)])
def test_cdr_lock_counts_saturated_cycles(pattern, locks):
    # with KP_SHIFT 0 and a non-negative offset a vote sum of 2 always
    # saturates and 0 never does, so a window of four holds two or three
    cfg = cdr.CdrConfig(enable=True, kp_shift=0, ki_shift=31, lock_window_log2=2, lock_threshold=255)
    loop, _ = run_cdr("small", lambda c: pattern[c % 4], cfg, 41)
    assert loop.integ == 0
    assert loop.locked == locks
    assert loop.lock_count == 1


def test_cdr_integrator_limit():
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=0)
    loop, _ = run_cdr("small", lambda c: 1 if c % 2 else -1, cfg, 10)
    assert abs(loop.integ) <= cdr.IMAX["small"]
    assert cdr.IMAX["large"] == -(-int(0.0003 * 160 * 64 * 2**24 * 1000) // 1000)


def test_cdr_hold_step_and_resets():
    loop = cdr.CdrModel("small")
    zeros = np.zeros(80, dtype=np.int64)
    hold = cdr.CdrConfig(enable=True, hold=True, step_down=True)
    loop.step(zeros, zeros, hold)
    assert loop.code == 63
    both = cdr.CdrConfig(enable=True, hold=True, step_down=True, step_up=True)
    loop.step(zeros, zeros, both)
    assert loop.code == 63
    off = cdr.CdrConfig(enable=False, hold=True, step_up=True)
    loop.step(zeros, zeros, off)
    assert loop.code == 63
    loop.step(zeros, zeros, hold, dp_rst_n=False)
    assert loop.code == 63
    loop.step(zeros, zeros, hold, rst_n=False)
    assert loop.code == 0
