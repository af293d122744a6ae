import itertools
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2]))

from dv.model import viterbi as vit  # noqa: E402

POST_CURSORS = [0.3, 0.5, 0.7]


def brute_force(samples, expect):
    best_cost = np.inf
    best_path = None
    for path in itertools.product(range(4), repeat=len(samples) + 1):
        cost = sum((samples[n] - expect[path[n + 1], path[n]]) ** 2 for n in range(len(samples)))
        if cost < best_cost:
            best_cost = cost
            best_path = path[1:]
    return np.array(best_path)


@pytest.mark.parametrize("h1", POST_CURSORS)
def test_noise_free_decodes_exactly(h1):
    rng = np.random.default_rng(11)
    symbols = rng.integers(0, 4, (3, 5000))
    samples = vit.two_tap_samples(symbols, 1.0, h1, previous=2)
    decided = vit.viterbi(samples, vit.expected_values(1.0, h1))
    assert decided.shape == symbols.shape
    assert np.array_equal(decided, symbols)


@pytest.mark.parametrize("length", [1, 2, 7, 17, 300])
def test_odd_lengths_decode_exactly(length):
    rng = np.random.default_rng(length)
    symbols = rng.integers(0, 4, length)
    samples = vit.two_tap_samples(symbols, 1.0, 0.7, previous=rng.integers(0, 4))
    assert np.array_equal(vit.viterbi(samples, vit.expected_values(1.0, 0.7)), symbols)


@pytest.mark.parametrize("seed", range(6))
def test_matches_exhaustive_search(seed):
    rng = np.random.default_rng(100 + seed)
    h1 = POST_CURSORS[seed % 3]
    symbols = rng.integers(0, 4, 6)
    samples = vit.two_tap_samples(symbols, 1.0, h1) + 0.9 * rng.standard_normal(6)
    expect = vit.expected_values(1.0, h1)
    assert np.array_equal(vit.viterbi(samples, expect), brute_force(samples, expect))


def test_long_record_matches_short_segments_of_brute_force():
    rng = np.random.default_rng(5)
    symbols = rng.integers(0, 4, (40, 6))
    samples = vit.two_tap_samples(symbols, 1.0, 0.5) + 0.8 * rng.standard_normal((40, 6))
    expect = vit.expected_values(1.0, 0.5)
    decided = vit.viterbi(samples, expect)
    for record in range(40):
        assert np.array_equal(decided[record], brute_force(samples[record], expect))


@pytest.mark.parametrize("h1", POST_CURSORS)
def test_high_snr_has_no_errors(h1):
    rng = np.random.default_rng(21)
    symbols = rng.integers(0, 4, 100000)
    sigma = vit.sigma_for_snr(1.0, 30.0)
    samples = vit.two_tap_samples(symbols, 1.0, h1) + sigma * rng.standard_normal(symbols.size)
    decided = vit.viterbi(samples, vit.expected_values(1.0, h1))
    assert vit.symbol_errors(decided, symbols) == 0


def test_beats_slicer_on_strong_post_cursor():
    rng = np.random.default_rng(31)
    symbols = rng.integers(0, 4, 100000)
    sigma = vit.sigma_for_snr(1.0, 16.0)
    samples = vit.two_tap_samples(symbols, 1.0, 0.7) + sigma * rng.standard_normal(symbols.size)
    sequence = vit.symbol_error_rate(vit.viterbi(samples, vit.expected_values(1.0, 0.7)), symbols)
    slicer = vit.symbol_error_rate(vit.dfe_slicer(samples, 1.0, 0.7), symbols)
    assert slicer > 0.0
    assert sequence < 0.5 * slicer


def test_snr_search_lands_on_target():
    snr = vit.snr_for_ser(1.0, 0.5, 1e-3, 50000, seed=41)
    rates = vit.ser_curve(1.0, 0.5, np.array([snr]), 400000, seed=42)
    assert 0.7e-3 < rates[0] < 1.4e-3


def test_ratio_interval():
    ratio, low, high = vit.ratio_interval([10, 12, 9, 11], [10, 12, 9, 11])
    assert ratio == 1.0 and low == 1.0 and high == 1.0
    ratio, low, high = vit.ratio_interval([12, 14, 10, 16], [10, 12, 9, 11])
    assert low < ratio < high
    assert abs(ratio - 52 / 42) < 1e-12


def test_clopper_pearson():
    from scipy.stats import binom

    # each limit leaves 2.5% of the binomial on its own side
    low, high = vit.clopper_pearson(10, 1000)
    assert abs(binom.sf(9, 1000, low) - 0.025) < 1e-9
    assert abs(binom.cdf(10, 1000, high) - 0.025) < 1e-9
    low, high = vit.clopper_pearson(0, 1000)
    assert low == 0.0 and abs(high - (1.0 - 0.025 ** (1 / 1000))) < 1e-12


def test_error_events():
    sent = np.zeros(12, dtype=int)
    decided = np.array([0, 1, 1, 0, 2, 0, 0, 0, 3, 3, 3, 1])
    assert vit.error_events(decided, sent) == 3
