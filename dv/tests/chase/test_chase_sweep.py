import numpy as np

import cocotb

import chase_bench as bench
import chase_cases as cases
from dv.model import bch


def check_exact(dut, stimulus, seen, sent, label):
    """Every word came back as sent and flagged corrected."""
    wrong = 0
    for index, got in enumerate(bench.results_by_word(stimulus, seen)):
        want = bench.bits_to_int(sent[index:index + 1, :bch.K])[0]
        if got["data"] != want or not got["corrected"] or got[
                "uncorrectable"] or not got["valid"]:
            wrong += 1
            if wrong <= 5:
                dut._log.error("%s: word %d not restored (flags c=%d u=%d)",
                               label, index, got["corrected"],
                               got["uncorrectable"])
    return wrong


async def sweep(dut, adversarial, chase_enable, seed):
    await bench.start(dut)
    rng = np.random.default_rng(seed)
    sent, received, rel, pairs, triples = cases.double_error_set(
        rng, adversarial)
    assert len(pairs) == 12720
    if adversarial:
        assert (triples[:, 0] >= 0).sum() > 10000
    stimulus = bench.Stimulus(received, rel, chase_enable)
    stimulus, seen = await bench.run(dut, stimulus)
    wrong = check_exact(dut, stimulus, seen, sent,
                        f"chase={chase_enable} adversarial={adversarial}")
    mismatches = bench.compare(dut, stimulus, seen)
    assert wrong == 0, f"{wrong} of 12720 double-error words not restored"
    assert mismatches == 0, f"{mismatches} cycles differ from the model"


@cocotb.test()
async def double_errors_chase_off(dut):
    await sweep(dut, adversarial=False, chase_enable=0, seed=bench.SEED)


@cocotb.test()
async def double_errors_chase_on(dut):
    await sweep(dut, adversarial=False, chase_enable=1, seed=bench.SEED + 1)


@cocotb.test()
async def double_errors_adversarial_chase_on(dut):
    await sweep(dut, adversarial=True, chase_enable=1, seed=bench.SEED + 2)


@cocotb.test()
async def double_errors_adversarial_chase_off(dut):
    await sweep(dut, adversarial=True, chase_enable=0, seed=bench.SEED + 3)
