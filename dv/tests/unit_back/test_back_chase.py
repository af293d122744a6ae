import cocotb
import numpy as np

from back_bench import (LANES, LOCKED, RESULT_WIDTH, SYMS, Bench, field, make_levels, start,
                        sweep_bound, to_bits)


class ChaseBench(Bench):
    """Takes result_i from the avr_chase lanes and checks their flags against hard decoding."""

    def __init__(self, dut, levels, seed):
        super().__init__(dut, levels, seed)
        self.decoder_mismatches = []

    def next_results(self):
        raw = to_bits(self.dut.result_o.value.to_unsigned(), RESULT_WIDTH * LANES)
        results = []
        for lane in range(LANES):
            bits = raw[lane * RESULT_WIDTH:(lane + 1) * RESULT_WIDTH]
            results.append({"valid": int(bits[149]), "epoch": field(bits, 147, 2),
                            "data": bits[3:147].copy(), "syndrome_zero": int(bits[2]),
                            "corrected": int(bits[1]), "uncorrectable": int(bits[0])})
        reference = self.pending.popleft()
        for lane, (got, want) in enumerate(zip(results, reference)):
            keys = ["valid"]
            if want["valid"]:
                keys += ["epoch", "syndrome_zero"]
                if not want["chase_enable"]:
                    keys += ["uncorrectable", "corrected"]
            for key in keys:
                if got[key] != want[key]:
                    self.decoder_mismatches.append((self.cycle, lane, key))
        return results

    def drive_results(self, results):
        pass


async def start_chase(dut, levels, seed):
    return await start(dut, levels, seed, kind=ChaseBench)


@cocotb.test()
async def lock_through_decoder(dut):
    """The lock runs on the flags of the real decoder lanes, hard and Chase decoding."""
    offset = 151 if SYMS == 160 else 149
    levels = make_levels(offset, seed=21)
    bench = await start_chase(dut, levels, seed=21)
    locked = await bench.run(sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked, "no lock through the decoder"

    # a few symbol errors per pair are corrected, Chase on
    rng = np.random.default_rng(22)
    begin = (bench.cycle - 23 + 10) * SYMS
    for index in rng.choice(np.arange(begin, begin + 200 * SYMS), 150, replace=False):
        levels[index] = (levels[index] + 1) % 4
    bench.chase = 1
    await bench.run(200)
    assert bench.model.state == LOCKED and bench.model.losses == 0
    bench.assert_clean()
    assert not bench.decoder_mismatches, bench.decoder_mismatches[:5]


@cocotb.test()
async def idle_lock_through_decoder(dut):
    """An all-one payload locks at its own offset through the decoder lanes."""
    offset = 64
    bench = await start_chase(dut, make_levels(offset, payload="ones", seed=23), seed=23)
    locked = await bench.run(sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked and bench.model.offset == offset and bench.model.moves == 1
    await bench.run(100)
    bench.assert_clean()
    assert not bench.decoder_mismatches, bench.decoder_mismatches[:5]
