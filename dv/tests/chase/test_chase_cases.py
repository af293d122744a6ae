import numpy as np

import cocotb

import chase_bench as bench
import chase_cases as cases
from dv.model import bch, chase


def assert_model(dut, stimulus, seen):
    mismatches = bench.compare(dut, stimulus, seen)
    assert mismatches == 0, f"{mismatches} cycles differ from the model"


@cocotb.test()
async def single_errors(dut):
    await bench.start(dut)
    rng = np.random.default_rng(bench.SEED + 10)
    positions = np.tile(np.arange(bch.N), 2)[:, None]
    sent = cases.random_codewords(rng, len(positions))
    received = cases.flip(sent, positions)
    rel = rng.integers(0, 16, received.shape)
    enable = np.repeat([0, 1], bch.N)
    stimulus, seen = await bench.run(dut, bench.Stimulus(received, rel, enable))
    for index, got in enumerate(bench.results_by_word(stimulus, seen)):
        want = bench.bits_to_int(sent[index:index + 1, :bch.K])[0]
        assert got["data"] == want and got["corrected"] == 1, (
            f"single error at bit {positions[index, 0]} (chase "
            f"{enable[index]}) not corrected")
        assert got["syndrome_zero"] == 0 and got["uncorrectable"] == 0
    assert_model(dut, stimulus, seen)


@cocotb.test()
async def clean_words(dut):
    await bench.start(dut)
    rng = np.random.default_rng(bench.SEED + 11)
    sent = cases.random_codewords(rng, 200)
    sent[0] = 0
    sent[1] = bch.encode(np.ones(bch.K, dtype=np.uint8))
    rel = rng.integers(0, 16, sent.shape)
    enable = rng.integers(0, 2, len(sent))
    stimulus, seen = await bench.run(dut, bench.Stimulus(sent, rel, enable))
    for index, got in enumerate(bench.results_by_word(stimulus, seen)):
        want = bench.bits_to_int(sent[index:index + 1, :bch.K])[0]
        assert got["data"] == want
        assert (got["syndrome_zero"], got["corrected"],
                got["uncorrectable"]) == (1, 0, 0)
    assert_model(dut, stimulus, seen)


@cocotb.test()
async def review_weight_five_case(dut):
    await bench.start(dut)
    sent, received, rel = cases.weight_five_review_case()
    stimulus = bench.Stimulus(received[None], rel[None], [1])
    stimulus, seen = await bench.run(dut, stimulus)
    got = bench.results_by_word(stimulus, seen)[0]
    assert got["data"] == 0, "pattern 7 overrode a decodable pattern 0"
    assert got["corrected"] == 1
    assert_model(dut, stimulus, seen)


@cocotb.test()
async def equal_weight_ties(dut):
    await bench.start(dut)
    rng = np.random.default_rng(bench.SEED + 12)
    sent, received, rel, expect, tied = cases.tie_cases(rng, 300)
    stimulus = bench.Stimulus(received, rel, 1)
    stimulus, seen = await bench.run(dut, stimulus)
    wrong = 0
    for index, got in enumerate(bench.results_by_word(stimulus, seen)):
        want = bench.bits_to_int(expect[index:index + 1, :bch.K])[0]
        if got["data"] != want or got["corrected"] != 1:
            wrong += 1
            if wrong <= 5:
                dut._log.error("tie %d: patterns %s tie, lower one not taken",
                               index, tied[index].tolist())
    lower_is_sent = int((expect == sent).all(axis=1).sum())
    dut._log.info("%d ties, %d resolved to the sent word", len(sent),
                  lower_is_sent)
    assert 0 < lower_is_sent < len(sent)
    assert wrong == 0, f"{wrong} ties resolved against the lowest index"
    assert_model(dut, stimulus, seen)


@cocotb.test()
async def three_and_more_errors(dut):
    await bench.start(dut)
    rng = np.random.default_rng(bench.SEED + 13)
    sets = [cases.error_set(rng, 1500, errors) for errors in (3, 4, 5, 8)]
    sent = np.concatenate([s[0] for s in sets])
    received = np.concatenate([s[1] for s in sets])
    rel = np.concatenate([s[2] for s in sets])
    enable = rng.integers(0, 2, len(sent))
    stimulus, seen = await bench.run(dut, bench.Stimulus(received, rel, enable))

    # flags from the port alone: a corrected word is a codeword near the
    # hard decision, an uncorrectable one is the hard decision
    counts = {"corrected": 0, "uncorrectable": 0, "miscorrected": 0}
    for index, got in enumerate(bench.results_by_word(stimulus, seen)):
        data = bench.data_bits(got["data"])
        assert not (got["corrected"] and got["uncorrectable"])
        if got["uncorrectable"]:
            counts["uncorrectable"] += 1
            assert np.array_equal(data, received[index, :bch.K])
            continue
        assert got["corrected"], f"word {index} has errors but no flag"
        counts["corrected"] += 1
        word = bch.encode(data)
        distance = int((word != received[index]).sum())
        limit = 5 if enable[index] else 2
        assert 0 < distance <= limit, (
            f"word {index}: corrected output is {distance} bits from the "
            f"hard decision, not a codeword within {limit}")
        counts["miscorrected"] += int(not np.array_equal(word, sent[index]))
    dut._log.info("%s", counts)
    assert counts["corrected"] > 0 and counts["uncorrectable"] > 0
    assert_model(dut, stimulus, seen)


def mixed_traffic(rng, count):
    sent = cases.random_codewords(rng, count)
    errors = rng.integers(0, 5, count)
    received = sent.copy()
    for index, weight in enumerate(errors):
        received[index, rng.choice(bch.N, weight, replace=False)] ^= 1
    rel = rng.integers(0, 16, sent.shape)
    enable = rng.integers(0, 2, count)
    valid = (rng.random(count) < 0.8).astype(int)
    epoch = rng.integers(0, 4, count)
    return received, rel, enable, valid, epoch


@cocotb.test()
async def valid_epoch_and_flags(dut):
    await bench.start(dut)
    rng = np.random.default_rng(bench.SEED + 15)
    received, rel, enable, valid, epoch = mixed_traffic(rng, 3000)
    stimulus = bench.Stimulus(received, rel, enable, valid, epoch)
    stimulus, seen = await bench.run(dut, stimulus)
    for index, got in enumerate(bench.results_by_word(stimulus, seen)):
        assert got["valid"] == valid[index]
        assert got["epoch"] == epoch[index]
        if not valid[index]:
            assert got["syndrome_zero"] == got["corrected"] == 0
            assert got["uncorrectable"] == 0
    assert_model(dut, stimulus, seen)


@cocotb.test()
async def reset_in_traffic(dut):
    await bench.start(dut)
    rng = np.random.default_rng(bench.SEED + 16)
    count = 900
    received, rel, enable, valid, epoch = mixed_traffic(rng, count)
    valid[:] = 1
    rst_n = np.ones(count, dtype=int)
    rst_n[200:205] = 0
    rst_n[400] = 0
    rst_n[420] = 0
    rst_n[600:602] = 0
    rst_n[700] = 0
    rst_n[705] = 0
    stimulus = bench.Stimulus(received, rel, enable, valid, epoch, rst_n)
    stimulus, seen = await bench.run(dut, stimulus)

    # nothing valid leaves for nine cycles after each release, and the word
    # of the release cycle leaves exactly nine cycles later
    for low, release in ((200, 205), (400, 401), (420, 421), (600, 602)):
        window = seen[low + 1:release + chase.LATENCY]
        assert all(r["valid"] == 0 and r["corrected"] == 0
                   and r["uncorrectable"] == 0 for r in window), (
            f"a result left the pipeline after the reset in cycle {low}")
        first = seen[release + chase.LATENCY]
        assert first["valid"] == 1 and first["epoch"] == epoch[release]
    assert_model(dut, stimulus, seen)
