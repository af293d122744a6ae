import numpy as np
import pytest

from dv.model import timing_corr as tc

TAPS = np.array([2, -5, 10, -28, -2, 33, -15, 7, -2])
WIDTH = {"large": 160, "small": 80}


def reference(words, decisions, errors, gain, build):
    """Corrected words from whole streams, the window taken as the 21 blocks
    around each block of the block stream, with zero blocks before the first."""
    y = words.reshape(-1)
    padded = np.concatenate([np.zeros(4, dtype=np.int64), y, np.zeros(4, dtype=np.int64)])
    derivative = np.array([int(np.dot(TAPS, padded[k:k + 9])) for k in range(len(y))])
    level = 2 * decisions.reshape(-1) - 3
    clipped = np.clip(errors.reshape(-1), -7, 7)
    level_before = np.concatenate([[-3], level[:-1]])
    clipped_before = np.concatenate([[0], clipped[:-1]])
    votes = clipped * level_before - clipped_before * level
    sums = votes.reshape(-1, 16).sum(axis=1)
    padded_sums = np.concatenate([np.zeros(10, dtype=np.int64), sums, np.zeros(10, dtype=np.int64)])
    window = np.array([padded_sums[b:b + 21].sum() for b in range(len(sums))])
    tau = np.clip((gain * window + 2048) >> 12, -256, 255)
    out = np.clip(y + ((np.repeat(tau, 16) * derivative + (1 << 14)) >> 15), -128, 127)
    return out.reshape(words.shape), tau


def run_model(words, decisions, errors, configs, build):
    model = tc.TimingCorrModel(build)
    n = words.shape[1]
    zero = np.zeros(n, dtype=np.int64)
    outputs = []
    for t in range(len(words) + tc.LATENCY[build] + 1):
        eq = words[t] if t < len(words) else zero
        dec = decisions[t - 1] if 1 <= t <= len(words) else zero
        err = errors[t - 2] if 2 <= t < len(words) + 2 else zero
        outputs.append(model.step(eq, dec, err, configs(t)))
    return outputs


def stimulus(seed, count, build, error_span=12):
    rng = np.random.default_rng(seed)
    n = WIDTH[build]
    words = rng.integers(-128, 128, (count, n))
    decisions = rng.integers(0, 4, (count, n))
    errors = rng.integers(-error_span, error_span + 1, (count, n))
    return words, decisions, errors


@pytest.mark.parametrize("build", ["large", "small"])
def test_correction_against_stream_form(build):
    count = 14
    words, decisions, errors = stimulus(7, count, build)
    # errors that follow the previous decision bias the votes and saturate some block phases
    before = np.concatenate([[0], decisions.reshape(-1)[:-1]]).reshape(decisions.shape)
    errors[4:8] = 12 * np.where(before[4:8] >= 2, 1, -1)
    outputs = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=True, gain=255), build)
    expected, tau = reference(words, decisions, errors, 255, build)
    assert (tau == 255).any() or (tau == -256).any()
    reach = tc.reach_words(build)
    # the last L words lack the look-ahead of their windows
    for x in range(count - reach):
        assert np.array_equal(outputs[x + tc.LATENCY[build]], expected[x]), f"word {x}"
    assert any(np.abs(outputs[x + tc.LATENCY[build]] - words[x]).max() > 0 for x in range(count - reach))


def test_latency():
    assert tc.LATENCY == {"large": 6, "small": 7}
    assert tc.reach_words("large") == 1 and tc.reach_words("small") == 2


@pytest.mark.parametrize("build", ["large", "small"])
def test_bypass_keeps_latency_and_enable_timing(build):
    words, decisions, errors = stimulus(8, 12, build, error_span=7)
    switch = 9
    # the enable of cycle t acts on the word that entered in cycle t - 3 - L
    outputs = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=t >= switch, gain=255), build)
    expected, _ = reference(words, decisions, errors, 255, build)
    reach = tc.reach_words(build)
    for x in range(12 - reach):
        want = expected[x] if x + 3 + reach >= switch else words[x]
        assert np.array_equal(outputs[x + tc.LATENCY[build]], want), f"word {x}"


@pytest.mark.parametrize("build", ["large", "small"])
def test_gain_timing(build):
    # the gain of cycle t sets the phases of the words that entered in cycle t - 3 - L
    words, decisions, _ = stimulus(9, 12, build)
    errors = np.full(words.shape, 7) * np.where(decisions >= 2, 1, -1)
    switch = 8
    outputs = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=True, gain=0 if t < switch else 255),
                        build)
    low, _ = reference(words, decisions, errors, 0, build)
    high, _ = reference(words, decisions, errors, 255, build)
    reach = tc.reach_words(build)
    for x in range(12 - reach):
        want = high[x] if x + 3 + reach >= switch else low[x]
        assert np.array_equal(outputs[x + tc.LATENCY[build]], want), f"word {x}"
    assert not np.array_equal(low[:12 - reach], high[:12 - reach])


def test_reset_clears_history():
    build = "small"
    words, decisions, errors = stimulus(11, 10, build)
    model = tc.TimingCorrModel(build)
    cfg = tc.TcConfig(enable=True, gain=180)
    for t in range(6):
        model.step(words[t], decisions[t], errors[t], cfg)
    model.step(words[0], decisions[0], errors[0], cfg, rst_n=False)
    fresh = tc.TimingCorrModel(build)
    zero = np.zeros(80, dtype=np.int64)
    for t in range(12):
        eq = words[t] if t < 10 else zero
        dec = decisions[t - 1] if 1 <= t <= 10 else zero
        err = errors[t - 2] if 2 <= t < 12 else zero
        assert np.array_equal(model.step(eq, dec, err, cfg), fresh.step(eq, dec, err, cfg)), f"cycle {t}"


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


def test_slope_filter():
    # taps add up to zero, and a ramp of one step per symbol gives 31 against 32 for a unit slope
    assert sum(tc.DERIVATIVE) == 0
    ramp = np.arange(-40, 200, dtype=np.int64)
    slope = tc.derivative(ramp[:80], ramp[80:160], ramp[160:])
    assert (slope == 31).all()
