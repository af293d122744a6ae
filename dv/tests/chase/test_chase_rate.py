import numpy as np

import cocotb

import chase_bench as bench
import chase_cases as cases
from dv.model import bch


def assert_model(dut, stimulus, seen):
    mismatches = bench.compare(dut, stimulus, seen)
    assert mismatches == 0, f"{mismatches} cycles differ from the model"


@cocotb.test()
async def miscorrection_rate(dut):
    await bench.start(dut)
    rng = np.random.default_rng(bench.SEED + 14)

    # uniform random words: the syndrome is uniform, so the decoding
    # fraction is the sphere volume over 2^16
    words = rng.integers(0, 2, (20000, bch.N), dtype=np.uint8)
    rel = rng.integers(0, 16, words.shape)
    stimulus, seen = await bench.run(dut, bench.Stimulus(words, rel, 0))
    results = bench.results_by_word(stimulus, seen)
    rate = np.mean([1 - r["uncorrectable"] for r in results])
    expected = bch.decodable_fraction()
    sigma = np.sqrt(expected * (1 - expected) / len(words))
    dut._log.info("random words decoded: %.4f, formula %.4f", rate, expected)
    assert abs(rate - expected) < 5 * sigma
    assert_model(dut, stimulus, seen)

    # codewords at a bit error rate of 0.015, hard decoding
    ber = 0.015
    sent, received, rel = cases.binomial_error_set(rng, 20000, ber)
    stimulus, seen = await bench.run(dut, bench.Stimulus(received, rel, 0))
    results = bench.results_by_word(stimulus, seen)
    wrong = np.mean([
        not r["uncorrectable"]
        and r["data"] != bench.bits_to_int(sent[i:i + 1, :bch.K])[0]
        for i, r in enumerate(results)])
    expected = cases.miscorrection_rate(ber)
    sigma = np.sqrt(expected * (1 - expected) / len(sent))
    dut._log.info("miscorrected at ber %.3f: %.4f, formula %.4f", ber, wrong,
                  expected)
    assert abs(wrong - expected) < 5 * sigma
    assert_model(dut, stimulus, seen)
