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


@pytest.mark.parametrize("sat_max, locks", [(2, True), (1, False)])
def test_cdr_lock_counts_saturated_cycles(sat_max, locks):
    # with KP_SHIFT 0 and a non-negative offset a vote sum of 2 always
    # saturates and 0 never does, so every window of four holds two
    cfg = cdr.CdrConfig(enable=True, kp_shift=0, ki_shift=31, lock_window_log2=2, lock_threshold=255,
                        sat_max=sat_max, fd_enable=False)
    loop, _ = run_cdr("small", lambda c: (2, 2, 0, 0)[c % 4], cfg, 41)
    assert loop.integ == 0
    assert loop.phase_lock == locks
    assert loop.lock_count == 1


def test_cdr_lock_and_unlock_windows():
    # balanced windows of 4 cycles: lock at the end of the third, seen a cycle later;
    # then two failing windows clear it
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=2, lock_threshold=1,
                        fd_enable=False)
    n = 80
    zeros = np.zeros(n, dtype=np.int64)
    loop = cdr.CdrModel("small")
    seen = []
    for cycle in range(30):
        loop.pd_sum = 0 if cycle < 16 else 100
        seen.append(loop.step(zeros, zeros, zeros, 0, cfg)[1]["phase_lock"])
    assert seen.index(True) == 12
    assert seen[12:24] == [True] * 12
    assert seen[24:] == [False] * 6


@pytest.mark.parametrize("above, locks", [(2000, False), (-1, True)])
def test_cdr_wraps_judged_above_threshold(above, locks):
    # the code runs down at 0.625 step per cycle while the integrator is
    # above or below WRAP_MIN (it falls by one LSB per cycle)
    cfg = cdr.CdrConfig(enable=True, kp_shift=6, ki_shift=31, lock_window_log2=8, lock_threshold=255,
                        wrap_min=32, fd_enable=False)
    n = 80
    zeros = np.zeros(n, dtype=np.int64)
    loop = cdr.CdrModel("small")
    loop.integ = (32 << 14) + above
    codes = []
    for cycle in range(4 * 256 + 2):
        loop.pd_sum = -40
        loop.step(zeros, zeros, zeros, 0, cfg)
        codes.append(loop.code)
    assert np.sum(np.diff(codes) == 63) > 4
    assert loop.phase_lock == locks


@pytest.mark.parametrize("limit, locks", [(248, False), (255, True)])
def test_cdr_integrator_limit_for_lock(limit, locks):
    # 0.98 step per cycle with no votes: the loop follows unsaturated
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=4, lock_threshold=1,
                        integ_limit=limit, fd_enable=False)
    zeros = np.zeros(80, dtype=np.int64)
    loop = cdr.CdrModel("small")
    loop.integ = int(0.98 * (1 << 24))
    for cycle in range(5 * 16):
        loop.step(zeros, zeros, zeros, 0, cfg)
        assert loop.saturated == 0
    assert loop.phase_lock == locks


def drive_fd(loop, cfg, pd_values, mag_values):
    """Forces pd_sum and mag of every cycle and returns F and I per cycle."""
    zeros = np.zeros(loop.n, dtype=np.int64)
    steps = []
    integ = []
    for pd, mag in zip(pd_values, mag_values):
        loop.pd_sum = pd
        loop.mag = mag
        loop.step(zeros, zeros, zeros, 0, cfg)
        steps.append(loop.freq_step)
        integ.append(loop.integ)
    return steps, integ


def test_frequency_detector_votes_and_agreement():
    # windows of 4 cycles: the vote sum is +1 per cycle and the magnitude
    # sum falls by more than 1/16 every window, so each window from the
    # second votes -1, and with AGREE 2 every second vote steps
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, acq_window_log2=2, agree=2, step_shift=4,
                        dead_shift=4, lock_window_log2=15)
    loop = cdr.CdrModel("small")
    mags = [1000 - 100 * (c // 4) for c in range(24)]
    steps, integ = drive_fd(loop, cfg, [1] * 24, mags)
    ends = [c for c in range(24) if c % 4 == 3]
    assert [steps[c] for c in ends] == [0, 0, -1, 0, -1, 0]
    assert all(steps[c] == 0 for c in range(24) if c % 4 != 3)
    # a step reaches the integrator in the next cycle
    assert integ[12] - integ[11] == -(1 << 20)
    assert integ[11] == 0
    assert loop.fd_count == 2


def test_frequency_detector_dead_band_and_clear():
    # a change of exactly Mp / 16 does not vote
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, acq_window_log2=2, agree=1, step_shift=4,
                        dead_shift=4, lock_window_log2=15)
    loop = cdr.CdrModel("small")
    mags = [400] * 4 + [425] * 4 + [426] * 4
    steps, _ = drive_fd(loop, cfg, [1] * 12, mags)
    assert steps[7] == 0
    assert steps[11] == 0
    loop = cdr.CdrModel("small")
    mags = [400] * 4 + [426] * 4
    steps, _ = drive_fd(loop, cfg, [1] * 8, mags)
    assert steps[7] == 1
    # phase lock clears the detector and F
    loop.phase_lock = True
    steps, _ = drive_fd(loop, cfg, [1] * 8, [500] * 8)
    assert steps == [0] * 8 and loop.fd_cycle == 0 and not loop.fd_valid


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
    assert loop.mag == np.abs(error).sum()
    assert loop.eye_count == np.count_nonzero(np.abs(samples) > 0)
    loop.step(zeros, zeros, error, 40, cfg, eye_sample=zeros, table=table)
    assert loop.eye_count == np.count_nonzero(np.abs(samples) > 10)
    loop.step(zeros, zeros, error, -40, cfg, eye_sample=zeros, table=table)
    assert loop.eye_threshold == -10 and loop.eye_count == 0
    loop.step(zeros, zeros, error, -40, cfg, eye_sample=zeros, table=table)
    loop.step(zeros, zeros, error, -40, cfg, eye_sample=zeros, table=table)
    assert loop.eye_count == 80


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


def test_integral_gain_lowered_while_acquiring():
    # KI_EXTRA lowers the phase detector's integral gain while the
    # frequency detector runs, and no longer once a lock window has shown
    # no rotation
    zeros = np.zeros(80, dtype=np.int64)
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=10, ki_extra=2, lock_window_log2=15)
    loop = cdr.CdrModel("small")
    loop.pd_sum = 8
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.integ == (8 << 24) >> 12
    loop.still = True
    loop.pd_sum = 8
    before = loop.integ
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.integ - before == (8 << 24) >> 10


def rotation_window(drops, fd_enable=False):
    """One lock window of 128 cycles with a vote sum of +1 per cycle and a
    magnitude sum that falls by 10,000 at each cycle in drops."""
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=7, lock_threshold=255,
                        fd_enable=fd_enable)
    loop = cdr.CdrModel("small")
    zeros = np.zeros(80, dtype=np.int64)
    mag = 60_000
    for cycle in range(128):
        if cycle in drops:
            mag -= 10_000
        loop.pd_sum = 1
        loop.mag = mag
        loop.step(zeros, zeros, zeros, 0, cfg)
    return loop, cfg


@pytest.mark.parametrize("count, still", [(4, True), (5, False)])
def test_slow_rotation_fails_the_window(count, still):
    # each drop at a 16-cycle boundary is one vote of -1 in both monitors;
    # the slow monitor allows 4 |net| <= votes + 12
    loop, cfg = rotation_window([16 * (j + 1) for j in range(count)])
    assert loop.still == still
    assert loop.phase_pass == int(still)
    assert loop.phase_fail == int(not still)
    # the frequency detector runs only after a window with rotation
    loop, cfg = rotation_window([16 * (j + 1) for j in range(count)], fd_enable=True)
    assert loop.status(cfg)["acquire"] == (not still)


@pytest.mark.parametrize("count, still", [(10, True), (11, False)])
def test_fast_rotation_fails_the_window(count, still):
    # drops every 4 cycles from cycle 4: the fast monitor votes once per
    # drop and allows 4 |net| <= votes + 32; the slow monitor sees at most
    # three changes
    drops = [4 * (j + 1) for j in range(count)]
    loop, _ = rotation_window(drops)
    assert loop.still == still
    assert loop.phase_pass == int(still)


def test_rotation_monitor_dead_band():
    # a change of exactly Mp / 8 does not vote, one more does
    cfg = cdr.CdrConfig(enable=True, kp_shift=31, ki_shift=31, lock_window_log2=15, fd_enable=False)
    for mag_next, votes in ((1125, 0), (1126, 1)):
        loop = cdr.CdrModel("small")
        drive_fd(loop, cfg, [1] * 8, [1000] * 4 + [mag_next] * 4)
        fast = loop.rotation[0]
        assert (fast["net"], fast["votes"]) == (votes, votes)


@pytest.mark.parametrize("enable", [True, False])
def test_restart_clears_integrator(enable):
    zeros = np.zeros(80, dtype=np.int64)
    cfg = cdr.CdrConfig(enable=enable, kp_shift=31, ki_shift=31, restart=True)
    loop = cdr.CdrModel("small")
    loop.integ = 5 << 20
    loop.offset = 3 << 20
    loop.phase_lock = True
    loop.still = True
    loop.fd_count = 9
    loop.step(zeros, zeros, zeros, 0, cfg)
    assert loop.integ == 0 and loop.integ_ref == 0
    # a running loop still moves the phase with the old integrator in this cycle
    assert loop.offset == (8 << 20 if enable else 3 << 20)
    assert not loop.phase_lock and not loop.still and loop.fd_count == 0
