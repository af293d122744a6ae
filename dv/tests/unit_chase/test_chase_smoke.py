import random
from itertools import combinations

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, with_timeout

import chase_ref as ref

LATENCY = 9
REL_BITS = 4
REL_MAX = 15

# codeword_t and dec_result_t field offsets, packed from the last field up
CW_REL_LSB = 0
CW_BITS_LSB = CW_REL_LSB + ref.CW_BITS * REL_BITS
CW_CHASE = CW_BITS_LSB + ref.CW_BITS
CW_EPOCH_LSB = CW_CHASE + 1
CW_VALID = CW_EPOCH_LSB + 2
RES_UNCORRECTABLE = 0
RES_CORRECTED = 1
RES_SYNDROME_ZERO = 2
RES_DATA_LSB = 3
RES_EPOCH_LSB = RES_DATA_LSB + ref.DATA_BITS
RES_VALID = RES_EPOCH_LSB + 2


def pack_codeword(valid, epoch, chase, bits, rel):
    value = (valid << CW_VALID) | (epoch << CW_EPOCH_LSB) | (chase << CW_CHASE)
    for b in range(ref.CW_BITS):
        value |= bits[b] << (CW_BITS_LSB + b)
        value |= rel[b] << (CW_REL_LSB + REL_BITS * b)
    return value


def unpack_result(value):
    data = [value >> (RES_DATA_LSB + b) & 1 for b in range(ref.DATA_BITS)]
    return {
        "valid": value >> RES_VALID & 1,
        "epoch": value >> RES_EPOCH_LSB & 3,
        "data": data,
        "syndrome_zero": value >> RES_SYNDROME_ZERO & 1,
        "corrected": value >> RES_CORRECTED & 1,
        "uncorrectable": value >> RES_UNCORRECTABLE & 1,
    }


def expected_result(valid, epoch, chase, bits, rel):
    data, syndrome_zero, corrected, uncorrectable, _, _ = ref.decode(bits, rel, chase)
    return {
        "valid": valid,
        "epoch": epoch,
        "data": data,
        "syndrome_zero": int(valid and syndrome_zero),
        "corrected": int(valid and corrected),
        "uncorrectable": int(valid and uncorrectable),
    }


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    dut.cw_i.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def stream(dut, words):
    """Drive one word per cycle and check every result LATENCY cycles later.

    A word is (valid, epoch, chase, bits, rel, expected). Returns the mismatches."""
    mismatches = []
    sent = []
    for cycle in range(len(words) + LATENCY):
        await FallingEdge(dut.clk_i)
        seen = unpack_result(dut.result_o.value.to_unsigned())
        source = cycle - LATENCY
        if source >= 0:
            expected = sent[source]
            keys = ["valid", "epoch", "syndrome_zero", "corrected", "uncorrectable"]
            if expected["valid"]:
                keys.append("data")
            for key in keys:
                if seen[key] != expected[key]:
                    mismatches.append((source, key, expected[key], seen[key]))
        elif cycle < LATENCY:
            if seen["valid"] or seen["corrected"] or seen["uncorrectable"]:
                mismatches.append((source, "reset", 0, seen))
        if cycle < len(words):
            valid, epoch, chase, bits, rel, expected = words[cycle]
            dut.cw_i.value = pack_codeword(valid, epoch, chase, bits, rel)
            sent.append(expected)
        else:
            dut.cw_i.value = 0
    return mismatches


def report(dut, mismatches):
    for source, key, expected, seen in mismatches[:10]:
        dut._log.error("word %d field %s expected %s seen %s", source, key, expected, seen)
    assert not mismatches, f"{len(mismatches)} mismatches"


def random_codeword(rng):
    return ref.encode([rng.randrange(2) for _ in range(ref.DATA_BITS)])


@cocotb.test()
async def test_random_mix(dut):
    """Random codewords with 0 to 4 errors, random reliabilities, Chase on and off."""
    rng = random.Random(101)
    words = []
    for _ in range(1500):
        codeword = random_codeword(rng)
        bits = list(codeword)
        errors = rng.sample(range(ref.CW_BITS), rng.choice([0, 1, 2, 3, 3, 4]))
        for b in errors:
            bits[b] ^= 1
        rel = [rng.randrange(REL_MAX + 1) for _ in range(ref.CW_BITS)]
        if rng.random() < 0.5:
            for b in errors:
                rel[b] = rng.randrange(3)
        valid = int(rng.random() < 0.9)
        epoch = rng.randrange(4)
        chase = int(rng.random() < 0.7)
        words.append((valid, epoch, chase, bits, rel, expected_result(valid, epoch, chase, bits,
                                                                      rel)))
    await start(dut)
    report(dut, await with_timeout(stream(dut, words), 200, "us"))


@cocotb.test()
async def test_double_error_sweep(dut):
    """All 12,720 double errors, error bits most reliable, Chase on: the sent codeword returns."""
    rng = random.Random(202)
    codeword = random_codeword(rng)
    words = []
    for first, second in combinations(range(ref.CW_BITS), 2):
        bits = list(codeword)
        bits[first] ^= 1
        bits[second] ^= 1
        rel = [rng.randrange(REL_MAX) for _ in range(ref.CW_BITS)]
        rel[first] = REL_MAX
        rel[second] = REL_MAX
        expected = {"valid": 1, "epoch": 1, "data": codeword[:ref.DATA_BITS], "syndrome_zero": 0,
                    "corrected": 1, "uncorrectable": 0}
        words.append((1, 1, 1, bits, rel, expected))
    await start(dut)
    report(dut, await with_timeout(stream(dut, words), 1000, "us"))


@cocotb.test()
async def test_pattern0_priority(dut):
    """Weight-5 codeword at exponents 0, 1, 2, 62, 96: errors at 62 and 96 with reliability 15,
    the other three bits at 0. Pattern 7 reaches a lighter wrong codeword, pattern 0 wins."""
    rng = random.Random(303)
    codeword = random_codeword(rng)
    triple = [159 - 0, 159 - 1, 159 - 2]
    errors = [159 - 62, 159 - 96]
    weight5 = [0] * ref.CW_BITS
    for b in triple + errors:
        weight5[b] = 1
    assert ref.syndrome(weight5) == (0, 0), "the five bits are not a codeword"

    bits = list(codeword)
    for b in errors:
        bits[b] ^= 1
    rel = [8] * ref.CW_BITS
    for b in triple:
        rel[b] = 0
    for b in errors:
        rel[b] = REL_MAX
    _, _, _, _, pattern, weights = ref.decode(bits, rel, True)
    assert pattern == 0 and weights.get(7) == 0 and weights[0] == 2 * REL_MAX

    expected = {"valid": 1, "epoch": 2, "data": codeword[:ref.DATA_BITS], "syndrome_zero": 0,
                "corrected": 1, "uncorrectable": 0}
    words = [(1, 2, chase, bits, rel, expected) for chase in (1, 0, 1)]
    await start(dut)
    report(dut, await with_timeout(stream(dut, words), 10, "us"))


@cocotb.test()
async def test_chase_three_errors(dut):
    """Three errors on the three least reliable bits, in words that pattern 0 cannot decode:
    Chase returns the sent codeword, hard decoding flags them uncorrectable."""
    rng = random.Random(404)
    words = []
    while len(words) < 400:
        codeword = random_codeword(rng)
        bits = list(codeword)
        errors = rng.sample(range(ref.CW_BITS), 3)
        rel = [rng.randrange(4, REL_MAX + 1) for _ in range(ref.CW_BITS)]
        for b in errors:
            bits[b] ^= 1
            rel[b] = rng.randrange(3)
        if ref.decode(bits, rel, False)[4] == 0:
            continue
        for chase in (1, 0):
            expected = expected_result(1, 0, chase, bits, rel)
            if chase:
                assert expected["data"] == codeword[:ref.DATA_BITS] and expected["corrected"]
            else:
                assert expected["uncorrectable"]
            words.append((1, 0, chase, bits, rel, expected))
    await start(dut)
    report(dut, await with_timeout(stream(dut, words), 50, "us"))


@cocotb.test()
async def test_equal_weights(dut):
    """Words where pattern 0 fails and several patterns decode at the lowest weight."""
    rng = random.Random(505)
    words = []
    tries = 0
    while len(words) < 20:
        tries += 1
        assert tries < 20000, "no equal-weight case found"
        codeword = random_codeword(rng)
        bits = list(codeword)
        for b in rng.sample(range(ref.CW_BITS), rng.choice([3, 4])):
            bits[b] ^= 1
        rel = [rng.randrange(2) for _ in range(ref.CW_BITS)]
        _, _, _, _, pattern, weights = ref.decode(bits, rel, True)
        if pattern is None or pattern == 0:
            continue
        best = weights[pattern]
        if sum(1 for p, w in weights.items() if p and w == best) < 2:
            continue
        words.append((1, 3, 1, bits, rel, expected_result(1, 3, 1, bits, rel)))
    await start(dut)
    report(dut, await with_timeout(stream(dut, words), 10, "us"))
