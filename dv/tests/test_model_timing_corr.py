import numpy as np
import pytest

from dv.model import timing_corr as tc

WIDTH = {"large": 160, "small": 80}
NT = tc.SLOPE_TAPS
SL = tc.SLOPE_LEAD
# tap sets cut to the span, with both ends of the tap range in the first
TAPS_A = (-30, 75, 9, -112, 127, -128, 44, -7, 19, -51, 3, 88, -23)[:NT]
TAPS_B = (5, -20, 40, 60, -9, 33, -70, 12, -4, 101, -66, 8, 27)[:NT]
TAPS_C = (10, -40, 90, 30, -60, -15, 25, -3, 55, -90, 14, 6, -1)[:NT]
TAPS_D = (-70, 20, 0, 100, 45, -35, 60, 9, -12, 70, -44, 2, 31)[:NT]


def reference(words, decisions, errors, gain, taps, build):
    """Corrected words and vote words from whole streams, symbol by symbol:
    the window taken as the 21 blocks around each block of the block
    stream, with zero blocks before the first, and the decisions before the
    first and after the last symbol at level -3. taps holds the slope taps
    of every word."""
    y = words.reshape(-1)
    d = decisions.reshape(-1)
    e = errors.reshape(-1)
    level = 2 * d - 3
    clipped = np.clip(e, -7, 7)
    level_before = np.concatenate([[-3], level[:-1]])
    clipped_before = np.concatenate([[0], clipped[:-1]])
    votes = clipped * level_before - clipped_before * level
    sums = votes.reshape(-1, 16).sum(axis=1)
    padded_sums = np.concatenate([np.zeros(10, dtype=np.int64), sums, np.zeros(10, dtype=np.int64)])
    window = np.array([padded_sums[b:b + 21].sum() for b in range(len(sums))])
    tau = np.clip((gain * window + 2048) >> 12, -256, 255)
    held = np.clip(gain * window, -(1 << 20), 1 << 20)
    n = words.shape[1]
    out = np.zeros_like(y)
    for k in range(len(y)):
        block = k // 16
        g = taps[k // n]
        r = 0
        for m in range(NT):
            j = k + SL - m
            a = level[j] if 0 <= j < len(y) else -3
            q = (int(held[block]) * int(g[m]) + (1 << 15)) >> 16
            r += a * q
        out[k] = min(max(y[k] + ((r + 128) >> 8), -128), 127)
    err_pos = e + out - y >= 0
    shape = words.shape
    return out.reshape(shape), err_pos.reshape(shape), (d >= 2).reshape(shape), tau.reshape(shape[0], -1)


def run_model(words, decisions, errors, configs, build, slopes=None):
    """Steps the model over the words, with the register and slope taps of
    every cycle from configs(t) and slopes(t); returns eq_o and the vote
    ports of every cycle."""
    model = tc.TimingCorrModel(build)
    n = words.shape[1]
    zero = np.zeros(n, dtype=np.int64)
    outputs = []
    votes = []
    for t in range(len(words) + tc.LATENCY[build] + 1):
        eq = words[t] if t < len(words) else zero
        dec = decisions[t - 1] if 1 <= t <= len(words) else zero
        err = errors[t - 2] if 2 <= t < len(words) + 2 else zero
        votes.append(model.votes())
        outputs.append(model.step(eq, dec, err, configs(t), slope=None if slopes is None else slopes(t)))
    return outputs, votes


def stimulus(seed, count, build, error_span=12):
    rng = np.random.default_rng(seed)
    n = WIDTH[build]
    words = rng.integers(-128, 128, (count, n))
    decisions = rng.integers(0, 4, (count, n))
    errors = rng.integers(-error_span, error_span + 1, (count, n))
    return words, decisions, errors


def fixed_taps(count, taps):
    return np.tile(np.asarray(taps, dtype=np.int64), (count, 1))


@pytest.mark.parametrize("build", ["large", "small"])
def test_correction_against_stream_form(build):
    count = 14
    words, decisions, errors = stimulus(7, count, build)
    # errors that follow the previous decision bias the votes and saturate some block phases
    before = np.concatenate([[0], decisions.reshape(-1)[:-1]]).reshape(decisions.shape)
    errors[4:8] = 12 * np.where(before[4:8] >= 2, 1, -1)
    taps = TAPS_A
    outputs, votes = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=True, gain=255), build,
                               slopes=lambda t: taps)
    expected, err_pos, dec_pos, tau = reference(words, decisions, errors, 255, fixed_taps(count, taps), build)
    assert (tau == 255).any() or (tau == -256).any()
    reach = tc.reach_words(build)
    latency = tc.LATENCY[build]
    # the last L words lack the look-ahead of their windows
    for x in range(count - reach):
        assert np.array_equal(outputs[x + latency], expected[x]), f"word {x}"
        shown = votes[x + latency]
        assert np.array_equal(shown.err_pos, err_pos[x]), f"word {x}"
        assert np.array_equal(shown.dec_pos, dec_pos[x]), f"word {x}"
        assert np.array_equal(shown.phase, tau[x]), f"word {x}"
    assert any(np.abs(outputs[x + latency] - words[x]).max() > 0 for x in range(count - reach))
    # the votes take the corrected error, which differs from the slicer error's sign somewhere
    assert any(np.any(err_pos[x] != (errors[x] >= 0)) for x in range(count - reach))


def test_latency():
    assert tc.LATENCY == {"large": 6, "small": 7}
    assert tc.reach_words("large") == 1 and tc.reach_words("small") == 2


@pytest.mark.parametrize("build", ["large", "small"])
def test_bypass_keeps_latency_and_enable_timing(build):
    count = 12
    words, decisions, errors = stimulus(8, count, build, error_span=7)
    taps = TAPS_B
    switch = 9
    # the enable of cycle t acts on the word that entered in cycle t - 3 - L
    outputs, votes = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=t >= switch, gain=255), build,
                               slopes=lambda t: taps)
    expected, err_pos, _, tau = reference(words, decisions, errors, 255, fixed_taps(count, taps), build)
    reach = tc.reach_words(build)
    latency = tc.LATENCY[build]
    for x in range(count - reach):
        on = x + 3 + reach >= switch
        assert np.array_equal(outputs[x + latency], expected[x] if on else words[x]), f"word {x}"
        # in bypass the corrected error is the slicer error, and the phase shows 0
        want = err_pos[x] if on else errors[x] >= 0
        assert np.array_equal(votes[x + latency].err_pos, want), f"word {x}"
        assert np.array_equal(votes[x + latency].phase, tau[x] if on else 0 * tau[x]), f"word {x}"
    assert any(tau[x].any() for x in range(switch - 3 - reach))


@pytest.mark.parametrize("build", ["large", "small"])
def test_gain_timing(build):
    # the gain of cycle t sets the phases of the words that entered in cycle t - 3 - L
    count = 12
    words, decisions, _ = stimulus(9, count, build)
    errors = np.full(words.shape, 7) * np.where(decisions >= 2, 1, -1)
    taps = tuple(60 * ((m == SL - 1) - (m == SL + 1)) for m in range(NT))
    switch = 8
    outputs, _ = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=True, gain=0 if t < switch else 255),
                           build, slopes=lambda t: taps)
    low = reference(words, decisions, errors, 0, fixed_taps(count, taps), build)[0]
    high = reference(words, decisions, errors, 255, fixed_taps(count, taps), build)[0]
    reach = tc.reach_words(build)
    for x in range(count - reach):
        want = high[x] if x + 3 + reach >= switch else low[x]
        assert np.array_equal(outputs[x + tc.LATENCY[build]], want), f"word {x}"
    assert not np.array_equal(low[:count - reach], high[:count - reach])


@pytest.mark.parametrize("build", ["large", "small"])
def test_slope_timing(build):
    # the taps on slope_i in cycle t reach the words that entered in cycle t - 2 - L
    count = 12
    words, decisions, errors = stimulus(12, count, build)
    first, second = TAPS_C, TAPS_D
    switch = 8
    outputs, _ = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=True, gain=200), build,
                           slopes=lambda t: first if t < switch else second)
    reach = tc.reach_words(build)
    per_word = np.array([second if x + 2 + reach >= switch else first for x in range(count)])
    expected = reference(words, decisions, errors, 200, per_word, build)[0]
    for x in range(count - reach):
        assert np.array_equal(outputs[x + tc.LATENCY[build]], expected[x]), f"word {x}"
    wrong = reference(words, decisions, errors, 200, fixed_taps(count, first), build)[0]
    assert not np.array_equal(wrong[switch - 2 - reach], expected[switch - 2 - reach])


def test_held_phase_products():
    # P is held to 2^20, so Q is 16 g for a window that passes it
    taps = np.array(TAPS_A)
    q = tc.block_products(np.array([14000, -14000, 4000, 4113, -4113]), 255, taps)
    assert q[0].tolist() == (16 * taps).tolist() and q[1].tolist() == (-16 * taps).tolist()
    # 255 * 4113 is just past 2^20, and below it the product is rounded half up
    assert q[3].tolist() == (16 * taps).tolist() and q[4].tolist() == (-16 * taps).tolist()
    assert q[2].tolist() == [((255 * 4000 * int(g)) + (1 << 15)) >> 16 for g in taps]


def test_slope_levels_order():
    # tap m weighs the decision SL - m symbols after the symbol
    rng = np.random.default_rng(13)
    before, word, after = (rng.integers(0, 4, 8) for _ in range(3))
    levels = tc.slope_levels(before, word, after)
    stream = 2 * np.concatenate([before, word, after]) - 3
    for k in range(8):
        for m in range(NT):
            assert levels[k, m] == stream[8 + k + SL - m]


def test_resets_and_the_registered_taps():
    build = "small"
    words, decisions, errors = stimulus(11, 10, build)
    cfg = tc.TcConfig(enable=True, gain=180)
    taps = list(TAPS_B)
    model = tc.TimingCorrModel(build)
    for t in range(6):
        model.step(words[t], decisions[t], errors[t], cfg, slope=taps)
    # the data-path reset keeps the registered taps, the hardware reset clears them
    model.step(words[0], decisions[0], errors[0], cfg, rst_n=False, slope=taps)
    assert model.taps_q.tolist() == taps
    assert not model.votes().err_pos.any() and not model.votes().phase.any()
    fresh = tc.TimingCorrModel(build)
    fresh.step(words[0], decisions[0], errors[0], cfg, rst_n=False, slope=taps)
    zero = np.zeros(80, dtype=np.int64)
    for t in range(12):
        eq = words[t] if t < 10 else zero
        dec = decisions[t - 1] if 1 <= t <= 10 else zero
        err = errors[t - 2] if 2 <= t < 12 else zero
        assert np.array_equal(model.step(eq, dec, err, cfg, slope=taps), fresh.step(eq, dec, err, cfg, slope=taps)), \
            f"cycle {t}"
    model.step(zero, zero, zero, cfg, rst_n=False, slope=taps, hw_rst_n=False)
    assert not model.taps_q.any()


def test_slice_error():
    model = tc.SliceErrorModel("small")
    rng = np.random.default_rng(10)
    table = rng.integers(-300, 300, (4, 4))
    eq = [rng.integers(-128, 128, 80) for _ in range(4)]
    dec = [rng.integers(0, 4, 80) for _ in range(4)]
    shown = [model.step(eq[c], dec[c], table) for c in range(4)]
    assert not shown[0].any() and not shown[1].any()
    # the error of slicer word c (for eq of cycle c - 1) is seen in cycle c + 1
    for c in (1, 2):
        previous = np.concatenate([[dec[c - 1][-1]], dec[c][:-1]])
        want = np.clip(eq[c - 1] - table[dec[c], previous], -512, 511)
        assert np.array_equal(shown[c + 1], want)


def test_registers():
    regs = tc.TcRegisters()
    assert regs.read(tc.ADDR_CFG, {}) == (0x8801, False)
    assert regs.kind(0xA04) is None
    regs.step((tc.ADDR_CFG, 0xFFFF_FFFF, 0x0000_FF00))
    assert regs.read(tc.ADDR_CFG, {}) == (0xFF01, False)
    cfg = regs.config()
    assert cfg.enable and cfg.gain == 255
    # SLOPE[m] is left to adaptation
    assert regs.high < tc.ADDR_SLOPE
