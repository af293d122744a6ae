import json
import os
from pathlib import Path

import cocotb
import numpy as np

from dv.model import mlsd
from dv.model import viterbi as vit
from mlsd_bench import (Stimulus, build_name, channel_record, channel_targets, noise_reference, run_and_compare,
                        width)

TARGET_SER = 1e-3
RATIO_LIMIT = 1.25
FLUSH = mlsd.LATENCY + 2
SIZES = {
    "quick": {"symbols": 200_000, "search": 100_000, "batches": 40},
    "long": {"symbols": 2_000_000, "search": 400_000, "batches": 100},
}


def operating_point(channel, length, seed):
    """SNR in dB at which the floating-point detector reaches 1e-3 on the channel's own samples."""
    rng = np.random.default_rng(seed)
    symbols = rng.integers(0, 4, length)
    unit = rng.standard_normal(length)
    first = rng.integers(0, 4)
    h0, levels = noise_reference(channel)
    expect = vit.expected_values(channel["h0"], channel["h1"], channel["levels"])

    def rates(snrs):
        found = []
        for sigma in vit.sigma_for_snr(h0, snrs, levels):
            samples = channel_record(channel, symbols, sigma * unit, first)
            found.append(vit.symbol_error_rate(vit.viterbi(samples.astype(float), expect), symbols))
        return found

    return vit.snr_for_rate(rates, TARGET_SER)


async def measure(dut, name):
    mode = os.environ.get("AVR_SER_MODE", "quick")
    size = SIZES[mode]
    known = {channel["name"]: (index, channel) for index, channel in enumerate(channel_targets())}
    assert name in known, f"channel {name} is missing from dv/tests/cases"
    index, channel = known[name]
    h0, h1, levels = channel["h0"], channel["h1"], channel["levels"]

    # operating point of the floating-point detector, on a separate record
    snr = operating_point(channel, size["search"], 200 + index)
    reference_h0, reference_levels = noise_reference(channel)
    sigma = float(vit.sigma_for_snr(reference_h0, snr, reference_levels))

    # one noisy record for both detectors, the same target for both
    words = -(-size["symbols"] // width())
    cycles = words + FLUSH
    rng = np.random.default_rng(300 + index)
    symbols = rng.integers(0, 4, cycles * width())
    samples = channel_record(channel, symbols, sigma * rng.standard_normal(symbols.size), rng.integers(0, 4))
    stimulus = Stimulus(samples.reshape(cycles, width()), mlsd.target_from_taps(h0, h1, levels), 2)
    seen, _, _ = await run_and_compare(dut, stimulus, f"target 4 {channel['name']}")

    # both detectors over stream symbols N to words * N
    first, last = width(), words * width()
    decided = seen.reshape(-1)[mlsd.LATENCY * width() + mlsd.SHIFT:]
    reference = vit.viterbi(samples.astype(float), vit.expected_values(h0, h1, levels))
    sent = symbols[first:last]
    rtl_wrong = decided[first:last] != sent
    float_wrong = reference[first:last] != sent
    batches = size["batches"]
    ratio, low, high = vit.ratio_interval(
        [part.sum() for part in np.array_split(rtl_wrong, batches)],
        [part.sum() for part in np.array_split(float_wrong, batches)])

    counted = last - first
    rtl_low, rtl_high = vit.clopper_pearson(int(rtl_wrong.sum()), counted)
    float_low, float_high = vit.clopper_pearson(int(float_wrong.sum()), counted)
    result = {
        "build": build_name(),
        "mode": mode,
        "channel": channel["name"],
        "channel_post_cursor": channel["post_cursor"],
        "target_h0": h0,
        "target_h1": h1,
        "levels": [float(v) for v in levels],
        "noise_at": "adc" if "cursors" in channel else "detector",
        "snr_db": round(float(snr), 3),
        "sigma": round(sigma, 4),
        "symbols": int(counted),
        "float_errors": int(float_wrong.sum()),
        "rtl_errors": int(rtl_wrong.sum()),
        "float_events": int(vit.error_events(reference[first:last], sent)),
        "rtl_events": int(vit.error_events(decided[first:last], sent)),
        "float_ser": float(float_wrong.mean()),
        "float_ser_95": [float_low, float_high],
        "rtl_ser": float(rtl_wrong.mean()),
        "rtl_ser_95": [rtl_low, rtl_high],
        "ratio": round(float(ratio), 4),
        "ratio_95_low": round(float(low), 4),
        "ratio_95_high": round(float(high), 4),
    }
    folder = Path(os.environ.get("AVR_RESULTS", "."))
    (folder / f"target4_{channel['name']}.json").write_text(json.dumps(result, indent=1) + "\n")
    dut._log.info(f"target 4: {result}")

    assert float_wrong.sum() >= 100, "too few reference errors to measure a ratio"
    assert 0.5 * TARGET_SER < float_wrong.mean() < 2.0 * TARGET_SER, "not at the 1e-3 operating point"
    assert ratio <= RATIO_LIMIT, f"{channel['name']}: RTL SER is {ratio:.3f} times the floating-point SER"


@cocotb.test()
async def target4_channel_post03(dut):
    await measure(dut, "channel_post03")


@cocotb.test()
async def target4_channel_post05(dut):
    await measure(dut, "channel_post05")


@cocotb.test()
async def target4_channel_post07(dut):
    await measure(dut, "channel_post07")


@cocotb.test()
async def target4_two_tap_03(dut):
    await measure(dut, "two_tap_03")


@cocotb.test()
async def target4_two_tap_05(dut):
    await measure(dut, "two_tap_05")


@cocotb.test()
async def target4_two_tap_07(dut):
    await measure(dut, "two_tap_07")
