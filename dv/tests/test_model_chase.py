import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT), str(ROOT / "dv" / "tests" / "chase")]

from dv.model import bch, chase  # noqa: E402
import chase_cases as cases  # noqa: E402

SEED = 20260103


def test_least_reliable_bits_against_sort():
    rng = np.random.default_rng(SEED)
    for _ in range(300):
        rel = rng.integers(0, int(rng.integers(1, 17)), bch.N)
        expected = sorted(range(bch.N), key=lambda b: (rel[b], b))[:3]
        assert chase.least_reliable(rel).tolist() == expected


def test_division_free_locator_on_every_syndrome():
    # lambda(x) = s1 x^2 + s1^2 x + d with d = s1^3 + s3, roots counted over
    # the 160 position locators only
    synd = np.arange(1 << 16)
    s1, s3 = bch.split_syndrome(synd)
    s1_sq = bch.gf_mul_vec(s1, s1)
    det = bch.gf_mul_vec(s1_sq, s1) ^ s3
    locators = bch.S1_TERM[None, :]
    value = (bch.gf_mul_vec(s1[:, None], bch.gf_mul_vec(locators, locators))
             ^ bch.gf_mul_vec(s1_sq[:, None], locators) ^ det[:, None])
    roots = value == 0
    count = roots.sum(axis=1)
    kind = np.full(synd.shape, bch.DEC_FAIL)
    kind[(s1 == 0) & (det == 0)] = bch.DEC_NONE
    kind[(s1 != 0) & (det == 0) & (count == 1)] = bch.DEC_ONE
    kind[(s1 != 0) & (det != 0) & (count == 2)] = bch.DEC_TWO
    assert np.array_equal(kind, bch.TABLE_KIND)
    decoded = (kind == bch.DEC_ONE) | (kind == bch.DEC_TWO)
    table_roots = np.zeros_like(roots)
    rows = np.arange(len(synd))
    has_one = bch.TABLE_FIRST >= 0
    table_roots[rows[has_one], bch.TABLE_FIRST[has_one]] = True
    has_two = bch.TABLE_SECOND >= 0
    table_roots[rows[has_two], bch.TABLE_SECOND[has_two]] = True
    assert np.array_equal(roots[decoded], table_roots[decoded])


def test_double_errors_exact_with_and_without_chase():
    rng = np.random.default_rng(SEED + 1)
    for adversarial in (False, True):
        sent, received, rel, _, triples = cases.double_error_set(rng,
                                                                 adversarial)
        for enable in (False, True):
            out = chase.decode_words(received, rel, enable)
            assert np.array_equal(out["word"], sent)
            assert np.all(out["corrected"]) and not out["uncorrectable"].any()
            assert np.all(out["selected"] == 0)
        if adversarial:
            has = triples[:, 0] >= 0
            assert has.sum() > 10000
            # the trap is armed: pattern 7 lands on a wrong codeword at 0
            weights = chase.decode_words(received[has], rel[has],
                                         True)["weights"]
            assert np.all(weights[:, 7] == 0)


def test_review_weight_five_case():
    sent, received, rel = cases.weight_five_review_case()
    out = chase.decode_words(received, rel, True)
    assert out["weights"][0, 0] == 30
    assert out["weights"][0, 7] == 0
    assert out["selected"][0] == 0
    assert np.array_equal(out["word"][0], sent)


def test_equal_weight_tie_rule():
    rng = np.random.default_rng(SEED + 2)
    sent, received, rel, expect, tied = cases.tie_cases(rng, 40)
    out = chase.decode_words(received, rel, True)
    assert np.array_equal(out["word"], expect)
    assert np.array_equal(out["selected"], tied[:, 0])
    assert np.all(out["tie"])
    assert (expect != sent).any(axis=1).sum() > 0
    assert (expect == sent).all(axis=1).sum() > 0


def test_many_errors_flags():
    rng = np.random.default_rng(SEED + 3)
    for errors in (3, 4, 5, 8):
        sent, received, rel = cases.error_set(rng, 3000, errors)
        for enable in (False, True):
            out = chase.decode_words(received, rel, enable)
            corrected = out["corrected"]
            assert np.all(bch.syndrome(out["word"][corrected]) == 0)
            distance = (out["word"] != received).sum(axis=1)
            assert np.all(distance[corrected] <= (5 if enable else 2))
            stuck = out["uncorrectable"]
            assert np.array_equal(out["word"][stuck], received[stuck])
            assert not (corrected & stuck).any()
            if not enable:
                assert np.all(out["selected"][~stuck] == 0)
        # chase finds at least as many candidates as the hard decoder
        hard = chase.decode_words(received, rel, False)["uncorrectable"]
        soft = chase.decode_words(received, rel, True)["uncorrectable"]
        assert np.all(soft <= hard)
        assert soft.sum() < hard.sum()


def test_pipeline_latency_and_reset():
    rng = np.random.default_rng(SEED + 4)
    model = chase.ChaseModel()
    sent, received, rel = cases.error_set(rng, 30, 1)
    seen = []
    for cycle in range(30):
        seen.append(model.step(1, cycle & 3, 1, received[cycle], rel[cycle]))
    assert all(r["valid"] == 0 and r["data"] is None for r in seen[:9])
    for cycle in range(9, 30):
        assert seen[cycle]["valid"] == 1
        assert seen[cycle]["epoch"] == (cycle - 9) & 3
        assert np.array_equal(seen[cycle]["data"], sent[cycle - 9][:bch.K])
        assert seen[cycle]["corrected"] == 1
    model.reset()
    after = [model.step(0, 2, 0, received[0], rel[0]) for _ in range(10)]
    assert all(r["valid"] == 0 for r in after)
    assert after[9]["epoch"] == 2 and after[9]["data"] is not None
    assert after[9]["corrected"] == 0


def test_random_words_decode_fraction():
    rng = np.random.default_rng(SEED + 5)
    words = rng.integers(0, 2, (100_000, bch.N), dtype=np.uint8)
    rel = rng.integers(0, 16, words.shape)
    out = chase.decode_words(words, rel, False)
    rate = 1 - out["uncorrectable"].mean()
    expected = bch.decodable_fraction()
    sigma = np.sqrt(expected * (1 - expected) / len(words))
    assert abs(rate - expected) < 5 * sigma


def test_miscorrection_rate_at_bit_error_rate():
    rng = np.random.default_rng(SEED + 6)
    ber = 0.015
    sent, received, rel = cases.binomial_error_set(rng, 50_000, ber)
    out = chase.decode_words(received, rel, False)
    wrong = ~out["uncorrectable"] & (out["word"] != sent).any(axis=1)
    expected = cases.miscorrection_rate(ber)
    sigma = np.sqrt(expected * (1 - expected) / len(sent))
    assert abs(wrong.mean() - expected) < 5 * sigma


def test_batch_decoding_matches_step():
    rng = np.random.default_rng(SEED + 7)
    sent, received, rel = cases.error_set(rng, 200, 3)
    enable = rng.integers(0, 2, 200).astype(bool)
    batch = chase.decode_words(received, rel, enable)
    one, two = chase.ChaseModel(), chase.ChaseModel()
    for i in range(200):
        decoded = {name: value[i] for name, value in batch.items()}
        a = one.step(1, i & 3, enable[i], received[i], rel[i])
        b = two.step(1, i & 3, enable[i], received[i], rel[i], decoded)
        assert {k: v for k, v in a.items() if k != "data"} == {
            k: v for k, v in b.items() if k != "data"}
        assert (a["data"] is None) == (b["data"] is None)
        if a["data"] is not None:
            assert np.array_equal(a["data"], b["data"])
