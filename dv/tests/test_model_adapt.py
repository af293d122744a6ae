import numpy as np
import pytest

from dv.model import adapt
from dv.model import frontend as fe
from dv.model import timing_corr as tc

BUILD = "small"
N = fe.BUILDS[BUILD]["syms"]
S = fe.BUILDS[BUILD]["sub_adcs"]
T = fe.BUILDS[BUILD]["taps"]
G = N // 16
M = tc.SLOPE_TAPS
R = tc.SLOPE_LEAD


class Drive:
    """Drives AdaptModel alone with a bank that follows ffe_update_o the way
    the equalizer specification gives it."""

    def __init__(self, seed=1, auto=True, run=0xF, hunt=False):
        self.model = adapt.AdaptModel(BUILD)
        self.rng = np.random.default_rng(seed)
        self.bank = [np.zeros(fe.MAX_TAPS, dtype=np.int64) for _ in range(2)]
        for bank in self.bank:
            bank[fe.MAIN_TAP] = 64
        self.active = 0
        self.auto = auto
        self.run = run
        self.hunt = hunt
        self.cycle = 0
        self.trace = []

    def inputs(self):
        sample = self.rng.integers(-100, 101, N)
        dec = self.rng.integers(0, 4, N)
        err = self.rng.integers(0, 2, N)
        return sample, dec, err

    def step(self, swap=False, load=False, cdr_closed=False, inputs=None, write=None, votes=None, dp_rst_n=True):
        model = self.model
        model.context(self.auto, self.run, load, self.hunt)
        sample, dec, err = inputs if inputs is not None else self.inputs()
        error = None
        if write is not None:
            error = model.write_error(*write)
        out = model.step(sample, dec, err, self.bank[self.active], swap, cdr_closed, dp_rst_n=dp_rst_n, votes=votes)
        if write is not None and not error:
            model.write(*write)
        if swap:
            self.active ^= 1
        elif out["update"].valid:
            self.bank[self.active] = out["update"].coef.copy()
        self.trace.append(out)
        self.cycle += 1
        return out, error

    def run_cycles(self, count, **kwargs):
        return [self.step(**kwargs)[0] for _ in range(count)]


def accumulators(model):
    return (model.h0_acc, model.h1_acc, list(model.level_acc), list(model.offset_acc), list(model.gain_acc))


def test_reset_values():
    model = adapt.AdaptModel(BUILD)
    out = model.outputs()
    assert (out["h0"], out["h1"], out["levels"]) == (64, 32, (-60, -20, 20, 60))
    assert model.read(adapt.ADDR_START_TARGET, None) == 0x1428
    assert model.read(adapt.ADDR_START_LEVELS, None) == 0x3C14_ECC4
    assert [model.read(adapt.ADDR_START_TAP + 4 * t, None) for t in range(3, 6)] == [0xF8, 0x40, 0xE8]
    assert model.read(adapt.ADDR_START_TAP + 8, None) == 0 and model.read(adapt.ADDR_START_TAP + 24, None) == 0
    assert not out["update"].valid and out["owned"] == 0
    assert all(model.trim_word(k) == 0x0100_0000 for k in range(S))
    assert model.control == {0x600: 0, 0x604: 0x0065_4676, 0x608: 0x0040_6005}
    assert model.tap_step_exponent(False) == 6 and model.tap_step_exponent(True) == 6
    assert model.period == 32 and model.ratio == 96 and model.slope_threshold == 64
    assert model.step_exponent(adapt.SLOPES) == 5
    assert not model.maps(adapt.ADDR_TRIM + 4 * S) and not model.maps(adapt.ADDR_START_TAP + 4 * T)
    assert not model.maps(0x618) and not model.maps(0x7FC)
    shown = model.shown()
    start = [0xFB, 0x09, 0xEC, 0x3E, 0x18, 0xC5, 0xF2]
    assert [model.read(adapt.ADDR_SLOPE + 4 * m, shown) for m in range(M)] == start
    assert [model.read(adapt.ADDR_START_SLOPE + 4 * m, shown) for m in range(M)] == start
    assert list(out["slopes"]) == [-5, 9, -20, 62, 24, -59, -14]
    assert not model.maps(adapt.ADDR_SLOPE + 4 * M) and not model.maps(adapt.ADDR_START_SLOPE + 4 * M)
    assert not model.maps(adapt.ADDR_SLOPE - 4)


def test_ownership_refuses_value_writes():
    drive = Drive(auto=False)
    model = drive.model
    _, error = drive.step(write=(adapt.ADDR_DET_LEVELS, 0x4010F0C0, 0xF))
    assert not error and model.levels() == [-64, -16, 16, 64]
    drive.step(write=(adapt.ADDR_ADAPT_CTRL, adapt.ESTIMATES, 0xF))
    _, error = drive.step(write=(adapt.ADDR_DET_TARGET, 0x2040, 0xF))
    assert error
    _, error = drive.step(write=(adapt.ADDR_TRIM, 0x0101_0001, 0xF))
    assert not error
    drive.auto = True
    for addr in (adapt.ADDR_DET_LEVELS, adapt.ADDR_TRIM + 4, adapt.ADDR_DET_TARGET):
        _, error = drive.step(write=(addr, 0x1020, 0xF))
        assert error
    # a frozen group belongs to the registers again
    drive.step(write=(adapt.ADDR_ADAPT_CTRL, adapt.LEVELS << 8, 0xF))
    _, error = drive.step(write=(adapt.ADDR_DET_LEVELS, 0x3C14ECC4, 0xF))
    assert not error and model.levels() == [-60, -20, 20, 60]
    assert model.write_error(adapt.ADDR_ADAPT_STATUS, 0, 0xF)
    assert model.shown()["status"] & 0xF == 0xF & ~adapt.LEVELS


@pytest.mark.parametrize("word, strb, refused", [
    (0x3040, 0xF, False), (0x3140, 0xF, True), (0xD040, 0xF, False), (0xCF40, 0xF, True),
    (0x0080, 0x1, False), (0x0020, 0x1, True), (0x6080, 0xF, False), (0x6180, 0xF, True)])
def test_post_cursor_ratio_on_writes(word, strb, refused):
    model = adapt.AdaptModel(BUILD)
    model.context(False, 0, False)
    model.write(adapt.ADDR_START_TARGET, 0x2040, 0xF)
    # with H1 = 32 kept by the strobe, H0 = -128 allows it and H0 = 32 does not
    assert model.write_error(adapt.ADDR_DET_TARGET, word, strb) == refused
    assert model.write_error(adapt.ADDR_START_TARGET, word, strb) == refused


def test_register_write_resets_every_fraction():
    drive = Drive()
    drive.run_cycles(200)
    model = drive.model
    drive.auto = False
    drive.run = 0
    drive.step(write=(adapt.ADDR_DET_LEVELS, 0x0000_0050, 0x1))
    half = 1 << 15
    assert all(a & 0xFFFF == half for a in model.level_acc)
    assert model.levels()[0] == 0x50


def update_cycles(drive):
    return [i for i, out in enumerate(drive.trace) if out["updated"]]


def test_update_timing_and_port():
    drive = Drive()
    drive.step(load=True)
    drive.run_cycles(4 * 32)
    updates = update_cycles(drive)
    # q is 0 in cycle 1, the update is written at the edge ending q = G + 7
    assert updates[:4] == [1 + G + 7 + 1 + 32 * k for k in range(4)]
    for cycle in updates:
        assert drive.trace[cycle]["update"].valid
        assert not drive.trace[cycle + 1]["update"].valid
    assert drive.model.updates == 4


def test_directions_follow_the_votes():
    drive = Drive()
    model = drive.model
    drive.step(load=True)
    # three samples in four positive, so every tap sees both signs
    sample = np.where(np.arange(N) % 4 == 0, -30, 30)
    dec = np.tile([0, 3, 1, 2], N // 4)
    # every error positive: outer and inner levels go up, H0 votes cancel,
    # taps move against the mostly positive samples
    err = np.ones(N, dtype=np.int64)
    before = accumulators(model)
    for _ in range(32):
        drive.step(inputs=(sample, dec, err))
    after = accumulators(model)
    step_levels = 1 << (16 - 6)
    assert after[2][0] - before[2][0] == N // 2 * step_levels
    assert after[2][3] - before[2][3] == N // 2 * step_levels
    assert after[2][1] - before[2][1] == N // 4 * step_levels
    assert after[0] == before[0]
    taps = drive.bank[drive.active]
    assert taps[fe.MAIN_TAP] == 64
    assert all(taps[t] < 0 for t in range(T) if t != fe.MAIN_TAP)
    # every sub-ADC has the same offset vote, so no offset moves
    assert after[3] == before[3]


def test_taps_hold_with_samples_of_one_sign():
    # as on an all-zero payload: one sign at every position, so no tap votes
    drive = Drive()
    drive.step(load=True)
    start = None
    for cycle in range(4 * 32):
        drive.step(inputs=(np.full(N, -30), np.zeros(N, dtype=np.int64), np.zeros(N, dtype=np.int64)))
        if cycle == 2:
            start = drive.bank[drive.active].copy()
    assert drive.model.updates == 4
    assert np.array_equal(drive.bank[drive.active], start)
    # exactly N/4 samples of one sign is enough, and with every error negative
    # the mostly negative samples move every free tap down
    drive = Drive()
    drive.step(load=True)
    sample = np.where(np.arange(N) % 4 == 0, 30, -30)
    for _ in range(2 * 32):
        drive.step(inputs=(sample, np.zeros(N, dtype=np.int64), np.zeros(N, dtype=np.int64)))
    taps = drive.bank[drive.active]
    assert all(taps[t] < 0 for t in range(T) if t != fe.MAIN_TAP)


def tap_moves(hunt_phases, taps_step=6, lock_step=9):
    """Tap accumulator moves over the first period after a load, with
    hunt_enable set in the cycles whose period phase q is in hunt_phases."""
    drive = Drive()
    word = adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_STEP][1] & ~(0xF | 0xF << adapt.TAPS_LOCK_SHIFT)
    drive.model.write(adapt.ADDR_ADAPT_STEP, word | lock_step << adapt.TAPS_LOCK_SHIFT | taps_step, 0xF)
    drive.step(load=True)
    sample = np.where(np.arange(N) % 4 == 0, -30, 30)
    inputs = (sample, np.tile([0, 3, 1, 2], N // 4), np.ones(N, dtype=np.int64))

    def accumulators_now():
        taps = drive.bank[drive.active]
        return np.array([int(taps[t]) * (1 << 16) + drive.model.tap_fraction[t] for t in range(T)])

    before = None
    for q in range(32):
        drive.hunt = q in hunt_phases
        drive.step(inputs=inputs)
        if q == 1:
            before = accumulators_now()
    assert drive.model.updates == 1
    return accumulators_now() - before


def test_tap_step_follows_hunt_enable_at_the_compute_cycle():
    compute = G + 6
    plain = tap_moves(())
    locked = tap_moves((compute,))
    # hunt_enable counts only in the cycle in which the update is computed
    assert np.array_equal(tap_moves(set(range(32)) - {compute}), plain)
    assert np.array_equal(tap_moves(set(range(32))), locked)
    free = [t for t in range(T) if t != fe.MAIN_TAP]
    assert np.all(plain[free] != 0) and plain[fe.MAIN_TAP] == 0
    # TAPS 6 against TAPS_LOCK 9, so the lock step is 8 times finer
    assert np.array_equal(plain, 8 * locked)
    assert np.array_equal(tap_moves((compute,), taps_step=9, lock_step=6), plain)


def trim_run(dec, err, periods=2):
    drive = Drive()
    model = drive.model
    drive.step(load=True)
    for _ in range(32 * periods):
        drive.step(inputs=(np.zeros(N), dec, err))
    offsets = [a >> adapt.TRIM_FRAC for a in model.offset_acc]
    gains = [a >> adapt.TRIM_FRAC for a in model.gain_acc]
    assert sum(model.offset_acc) == S * adapt.middle(0, adapt.TRIM_FRAC)
    assert sum(model.gain_acc) == S * adapt.middle(256, adapt.TRIM_FRAC)
    return offsets, gains


# every sub-ADC decides the upper half at its even and the lower half at its odd
# positions, and every level is decided at least N/16 times
SUB = (np.arange(N) - 4) % S
ROUND = (np.arange(N) - 4) // S
BOTH_HALVES = np.choose(ROUND % 4, [3, 0, 2, 1])


def test_trims_move_against_their_votes_and_keep_their_mean():
    # an error sign common to both halves moves the offset only
    offsets, gains = trim_run(BOTH_HALVES, (SUB == 2).astype(np.int64))
    assert offsets[2] < 0 and all(o >= 0 for k, o in enumerate(offsets) if k != 2)
    assert gains == [256] * S
    # an error sign that follows the decision moves the gain only
    upper = BOTH_HALVES >= 2
    err = np.where(SUB == 2, upper, ~upper).astype(np.int64)
    offsets, gains = trim_run(BOTH_HALVES, err)
    assert gains[2] < 256 and all(g >= 256 for k, g in enumerate(gains) if k != 2)
    assert offsets == [0] * S


def test_trims_hold_without_both_halves():
    # only the top level decided, as with a patterned payload: no trim votes
    offsets, gains = trim_run(np.full(N, 3), (SUB == 2).astype(np.int64))
    assert offsets == [0] * S and gains == [256] * S
    # one sub-ADC that decides both halves moves against the mean of the others,
    # which decide one half each
    one_half = np.where(SUB < S // 2, 2 + ROUND % 2, ROUND % 2)
    dec = np.where(SUB == 5, BOTH_HALVES, one_half)
    offsets, gains = trim_run(dec, np.ones(N, dtype=np.int64), periods=4)
    assert offsets[5] < 0 and all(o >= 0 for k, o in enumerate(offsets) if k != 5)
    assert gains == [256] * S


@pytest.mark.parametrize("level2", [N // 16 - 1, N // 16])
def test_levels_and_trims_need_every_level(level2):
    # level 2 decided on level2 positions of the period, the rest of its round at level 3
    dec = BOTH_HALVES.copy()
    rounds_two = np.flatnonzero(dec == 2)
    dec[rounds_two[level2:]] = 3
    assert np.count_nonzero(dec == 2) == level2 and min(np.bincount(dec, minlength=4)) == level2
    drive = Drive()
    model = drive.model
    drive.step(load=True)
    before = accumulators(model)
    err = (SUB == 2).astype(np.int64)
    for _ in range(2 * 32):
        drive.step(inputs=(np.zeros(N), dec, err))
    after = accumulators(model)
    assert model.updates == 2
    offsets = [a >> adapt.TRIM_FRAC for a in model.offset_acc]
    if level2 < N // 16:
        assert after[2] == before[2] and after[3] == before[3] and after[4] == before[4]
    else:
        # mostly negative errors on the outer levels move the outer pair down
        assert after[2][0] < before[2][0] and after[2][3] - after[2][0] == before[2][3] - before[2][0]
        assert offsets[2] < 0 and all(o >= 0 for k, o in enumerate(offsets) if k != 2)


@pytest.mark.parametrize("cdr_closed", [False, True])
def test_held_directions_and_ranges_under_random_votes(cdr_closed):
    drive = Drive(seed=5)
    model = drive.model
    model.write(adapt.ADDR_ADAPT_STEP, 0x1111, 0xF)
    drive.step(load=True)
    span = model.level_acc[3] - model.level_acc[0]
    offset_sum, gain_sum = sum(model.offset_acc), sum(model.gain_acc)
    tap3 = model.start_taps[3]
    for _ in range(40 * 32):
        out = drive.step(cdr_closed=cdr_closed)[0]
        assert model.level_acc[3] - model.level_acc[0] == span
        assert sum(model.offset_acc) == offset_sum and sum(model.gain_acc) == gain_sum
        bank = drive.bank[drive.active]
        assert bank[fe.MAIN_TAP] == 64
        if cdr_closed:
            assert bank[3] == tap3
        if out["updated"] & adapt.ESTIMATES:
            assert 128 * abs(out["h1"]) <= model.ratio * abs(out["h0"])
        assert all(-128 <= v <= 127 for v in bank[:T])
        assert all(0 <= g >> adapt.TRIM_FRAC <= 511 for g in model.gain_acc)
    assert len(update_cycles(drive)) == 40


def test_h1_limited_to_the_ratio_of_the_new_h0():
    drive = Drive()
    model = drive.model
    drive.step(load=True)
    model.write(adapt.ADDR_ADAPT_CFG, 0x2005, 0xF)
    # every vote pushes H1 up and H0 down
    sample = np.zeros(N)
    dec = np.full(N, 3)
    err = np.ones(N, dtype=np.int64)
    err[::2] = 0
    dec[1::2] = 0
    for _ in range(32 * 20):
        out = drive.step(inputs=(sample, dec, err))[0]
        if out["updated"] & adapt.ESTIMATES:
            limit = (0x20 * abs(out["h0"])) >> 7
            assert -limit <= out["h1"] <= limit


def test_freeze_keeps_values_and_the_load_skips_them():
    drive = Drive(seed=7)
    model = drive.model
    model.write(adapt.ADDR_ADAPT_CTRL, (adapt.LEVELS | adapt.TRIMS) << 8, 0xF)
    model.write(adapt.ADDR_DET_LEVELS, 0x402000E0, 0xF)
    levels = model.levels()
    trims = [model.trim_word(k) for k in range(S)]
    drive.step(load=True)
    drive.run_cycles(10 * 32)
    assert model.levels() == levels and [model.trim_word(k) for k in range(S)] == trims
    assert update_cycles(drive) and (model.h0_acc, model.h1_acc) != (adapt.middle(64, 16), adapt.middle(32, 16))


def test_run_cleared_for_one_cycle_skips_that_period():
    drive = Drive(seed=9)
    drive.step(load=True)
    drive.run_cycles(10)
    drive.run = 0xF & ~adapt.ESTIMATES
    drive.step()
    drive.run = 0xF
    drive.run_cycles(60)
    first, second = update_cycles(drive)[:2]
    assert drive.trace[first]["updated"] == 0xF & ~adapt.ESTIMATES
    assert drive.trace[second]["updated"] == 0xF


def test_swap_between_updates_keeps_the_new_bank():
    drive = Drive(seed=11)
    drive.step(load=True)
    drive.run_cycles(3 * 32)
    software = np.zeros(fe.MAX_TAPS, dtype=np.int64)
    software[:T] = drive.rng.integers(-40, 41, T)
    software[fe.MAIN_TAP] = 70
    drive.bank[1 - drive.active] = software.copy()
    last = update_cycles(drive)[-1]
    # the swap falls between two updates
    drive.run_cycles(20 - (drive.cycle - last))
    swap_cycle = drive.cycle
    drive.step(swap=True)
    assert all(f == 1 << 15 for f in drive.model.tap_fraction)
    drive.run_cycles(G + 10)
    after = [c for c in update_cycles(drive) if c > swap_cycle]
    assert after == [swap_cycle + 1 + G + 7 + 1]
    # one update moves a tap by at most N/64 LSB from the middle of its LSB
    bank = drive.bank[drive.active]
    assert np.all(np.abs(bank[:T] - software[:T]) <= 2)
    assert bank[fe.MAIN_TAP] == 70


def test_swap_in_the_update_cycle_wins():
    drive = Drive(seed=13)
    drive.step(load=True)
    drive.run_cycles(G + 7)
    # this cycle has q = G + 7
    out, _ = drive.step(swap=True)
    out, _ = drive.step()
    assert out["updated"] == 0 and not out["update"].valid


def test_start_load_sets_values_and_repeats_through_a_swap():
    drive = Drive(seed=15)
    model = drive.model
    model.write(adapt.ADDR_START_TARGET, 0x2838, 0xF)
    model.write(adapt.ADDR_START_TAP + 4 * 6, 0xF8, 0xF)
    drive.run_cycles(100)
    out, _ = drive.step(load=True)
    out, _ = drive.step(swap=True)
    assert (out["h0"], out["h1"]) == (0x38, 0x28)
    assert out["update"].valid and out["update"].coef[6] == -8
    # the swap met the start taps, so they are presented again
    out, _ = drive.step()
    assert out["update"].valid
    out, _ = drive.step()
    assert not out["update"].valid
    assert drive.bank[drive.active][6] == -8 and drive.bank[drive.active][fe.MAIN_TAP] == 64
    assert not np.array_equal(drive.bank[1 - drive.active], drive.bank[drive.active])


def test_load_cancels_a_due_update_and_refuses_a_value_write():
    drive = Drive(seed=17, auto=False)
    drive.model.write(adapt.ADDR_ADAPT_CTRL, adapt.TAPS, 0xF)
    drive.step(load=True)
    drive.run_cycles(G + 7)
    out, error = drive.step(load=True, write=(adapt.ADDR_DET_LEVELS, 0, 0xF))
    assert error
    out, _ = drive.step()
    assert out["updated"] == 0


# slope taps
class VoteStream:
    """A continuous stream of vote words. Tap `target` sees the decision that
    agrees in sign with every error, so its vote total is the count of
    counted symbols times the sign of the phase."""

    def __init__(self, seed, target, phase):
        self.rng = np.random.default_rng(seed)
        self.target = target
        self.phase = phase
        # decisions of the next word are drawn one word ahead
        self.dec = [np.zeros(N, dtype=bool)] + [self.rng.integers(0, 2, N).astype(bool) for _ in range(2)]

    def next(self):
        before, word, after = self.dec
        self.dec = [word, after, self.rng.integers(0, 2, N).astype(bool)]
        # the error of symbol i takes the sign of decision i + R - target
        stream = np.concatenate([before, word, after])
        err_pos = stream[N + np.arange(N) + R - self.target]
        return tc.TcVotes(err_pos, word, np.full(G, self.phase, dtype=np.int64))


def slope_drive(run=adapt.SLOPES, seed=21):
    """The slope group owned in manual mode, with a step of 6 and a threshold of 16."""
    drive = Drive(seed=seed, auto=False, run=run)
    drive.model.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES, 0xF)
    drive.model.write(adapt.ADDR_ADAPT_STEP, 6 << 16, 0x4)
    drive.model.write(adapt.ADDR_ADAPT_CFG, 16 << 16, 0x4)
    return drive


def slope_accumulators(drive):
    return list(drive.model.slope_acc)


@pytest.mark.parametrize("target, phase", [(0, 40), (R, -256), (M - 1, 16), (1, -17)])
def test_slope_tap_moves_against_its_full_vote(target, phase):
    drive = slope_drive()
    stream = VoteStream(3, target, phase)
    drive.step(load=True, votes=stream.next())
    before = slope_accumulators(drive)
    first = None
    for _ in range(3 * 32):
        out, _ = drive.step(votes=stream.next())
        if out["updated"] & adapt.SLOPES and first is None:
            first = drive.cycle - 1
    after = slope_accumulators(drive)
    # the period after the load does not open by a wrap, so the two later ones update
    assert first == 1 + 32 + G + 7 + 1
    assert sum(1 for out in drive.trace if out["updated"] & adapt.SLOPES) == 2
    sign = 1 if phase >= 0 else -1
    step = N << (16 - 6)
    assert after[target] - before[target] == -2 * sign * step
    others = [abs(after[m] - before[m]) for m in range(M) if m != target]
    assert max(others) < 2 * step


def test_slope_votes_need_the_threshold_and_both_signs():
    # phases below the threshold: no slope vote
    drive = slope_drive()
    stream = VoteStream(4, 1, 15)
    drive.step(load=True, votes=stream.next())
    before = slope_accumulators(drive)
    for _ in range(4 * 32):
        drive.step(votes=stream.next())
    assert slope_accumulators(drive) == before
    assert any(out["updated"] & adapt.SLOPES for out in drive.trace)

    # a threshold lowered to the phase lets the blocks vote
    drive.model.write(adapt.ADDR_ADAPT_CFG, 15 << 16, 0x4)
    for _ in range(2 * 32):
        drive.step(votes=stream.next())
    assert slope_accumulators(drive)[1] < before[1]

    # decisions of one sign at every position: no tap votes
    drive = slope_drive()
    negative = tc.TcVotes(np.ones(N, dtype=bool), np.zeros(N, dtype=bool), np.full(G, 100, dtype=np.int64))
    drive.step(load=True, votes=negative)
    before = slope_accumulators(drive)
    for _ in range(4 * 32):
        drive.step(votes=negative)
    assert slope_accumulators(drive) == before


def test_slope_taps_clamp_and_the_step_size():
    drive = slope_drive()
    drive.model.write(adapt.ADDR_SLOPE + 4 * 2, 0x7E, 0xF)
    drive.model.write(adapt.ADDR_ADAPT_STEP, 0x2 << 16, 0x4)
    stream = VoteStream(5, 2, -100)
    drive.step(load=False, votes=stream.next())
    for _ in range(6 * 32):
        drive.step(votes=stream.next())
    # a negative phase with agreeing signs gives a negative vote, so the tap rises to the clamp
    assert drive.model.slopes()[2] == 127
    assert drive.model.slope_acc[2] == (127 << 16) + (1 << 16) - 1
    assert drive.model.read(adapt.ADDR_SLOPE + 8, drive.model.shown()) == 0x7F


def test_slope_ownership_start_set_and_swap():
    drive = slope_drive()
    model = drive.model
    assert model.owned() == adapt.SLOPES
    _, error = drive.step(write=(adapt.ADDR_SLOPE + 4, 0x12, 0xF))
    assert error and model.slopes()[1] == adapt.SLOPE_RESET[1]
    for m in range(M):
        model.write(adapt.ADDR_START_SLOPE + 4 * m, (10 * m - 20) & 0xFF, 0xF)
    assert model.read(adapt.ADDR_START_SLOPE + 4, None) == 0xF6

    # a load sets every unfrozen slope tap in the middle of its LSB
    drive.step(load=True)
    assert list(model.slopes()) == [10 * m - 20 for m in range(M)]
    assert all(a & 0xFFFF == 1 << 15 for a in model.slope_acc)

    # frozen, the slope taps take writes and skip the load
    drive.step(write=(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES | adapt.SLOPES << 8, 0xF))
    assert model.owned() == 0
    _, error = drive.step(write=(adapt.ADDR_SLOPE + 4, 0x12, 0x1))
    assert not error and model.slopes()[1] == 0x12
    drive.step(load=True)
    assert model.slopes()[1] == 0x12
    assert model.shown()["status"] >> 8 & 0x1F == 0

    # the load in the cycle of a write refuses the write of an unfrozen group
    drive.step(write=(adapt.ADDR_ADAPT_CTRL, 0, 0xF))
    _, error = drive.step(load=True, write=(adapt.ADDR_SLOPE, 0x33, 0xF))
    assert error and model.slopes()[0] == -20

    # a swap keeps the slope taps and their fractions, and its period does not update them
    model.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES, 0xF)
    stream = VoteStream(6, 0, 50)
    drive.run_cycles(40)
    model.slope_acc[3] += 1234
    kept = slope_accumulators(drive)
    start = drive.cycle
    drive.step(swap=True, votes=stream.next())
    assert slope_accumulators(drive) == kept
    for _ in range(32 + G + 9):
        drive.step(votes=stream.next())
    slope_updates = [i for i, out in enumerate(drive.trace) if i > start and out["updated"] & adapt.SLOPES]
    assert slope_updates == [start + 1 + 32 + G + 7 + 1]


def test_slope_status_fields_and_data_path_reset():
    drive = slope_drive()
    model = drive.model
    model.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES | adapt.LEVELS, 0xF)
    model.context(False, adapt.SLOPES, False)
    status = model.shown()["status"]
    assert status & 0x1F == adapt.SLOPES | adapt.LEVELS
    assert status >> 8 & 0x1F == adapt.SLOPES
    model.slope_acc[4] = (-7 << 16) + 99
    drive.step(dp_rst_n=False)
    assert model.slope_acc[4] == (-7 << 16) + (1 << 15)
    # the first period after the data-path reset does not update the slope taps
    stream = VoteStream(8, 4, 60)
    for _ in range(2 * 32 + G + 9):
        drive.step(votes=stream.next())
    slope_updates = [i for i, out in enumerate(drive.trace) if out["updated"] & adapt.SLOPES]
    assert slope_updates == [1 + 32 * k + G + 7 + 1 for k in (1, 2)]
