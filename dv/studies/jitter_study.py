"""Model study of target 3: symbol error rate under sinusoidal jitter."""

import argparse
import json
import pathlib
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np
from scipy import stats

from dv.model import frontend as fe
from dv.model import gen_channels, mlsd, timing_corr, viterbi
from dv.model.channel import Channel, ChannelConfig
from dv.model.rxdsp import RxdspModel

TARGET_RATIO = 2.0
TARGET_SER = 1e-3
SJ_AMPLITUDE_UI = 0.2
SJ_FREQUENCY = 1 / 2000
RATIOS = (0.3, 0.5, 0.7)
RESET_CYCLES = 4
SETTLE_CYCLES = 3000
SEARCH_SYMBOLS = 400_000
MEASURE_SYMBOLS = 3_000_000
BATCHES = 60
NOISE_GRID = (0.5, 0.75, 1.0, 1.25, 1.5, 1.75, 2.0, 2.5, 3.0, 3.5, 4.0, 5.0, 6.0, 8.0)
NOISE_START = 6
SYMBOL_SEED = 101
NOISE_SEED = 202
CALIBRATION_STEPS = (-0.08, -0.04, 0.0, 0.04, 0.08)
CALIBRATION_WORDS = 1500
BLOCK = mlsd.BLOCK_SYMS
DETECTOR_SHIFT = 8
EQ_SHIFT = 4
EQ_CYCLE = 4

# timing correction, TC_CFG at reset and the unit's latency
TC_GAIN = 136
TC_LATENCY = timing_corr.LATENCY

# derivative filters at symbol spacing, centred taps
DERIVATIVES = {
    "five": np.array([1.0, -8.0, 0.0, 8.0, -1.0]) / 12,
    "nine": np.array([1 / 4, -1 / 3, 1 / 2, -1.0, 0.0, 1.0, -1 / 2, 1 / 3, -1 / 4])
    * np.hanning(11)[1:-1] / np.hanning(11)[5],
}
DEFAULT_OUT = pathlib.Path("build") / "studies" / "jitter_study.json"


def apb_write(addr, data):
    return {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr, "pwdata": data & 0xFFFF_FFFF,
            "pstrb": 0xF}


def setup_writes(setting, loop_enable, gains=None, tc_gain=TC_GAIN):
    writes = [apb_write(fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF)
              for tap, coef in enumerate(setting["ffe"])]
    writes.append(apb_write(fe.ADDR_CMD, fe.CMD_FFE_SWAP))
    writes.append(apb_write(fe.ADDR_DET_TARGET,
                            (setting["det_h1"] & 0xFF) << 8 | (setting["det_h0"] & 0xFF)))
    levels = 0
    for index, level in enumerate(setting["det_levels"]):
        levels |= (level & 0xFF) << (8 * index)
    writes.append(apb_write(fe.ADDR_DET_LEVELS, levels))
    if gains is not None:
        writes.append(apb_write(fe.ADDR_CDR_CFG, gains[1] << 8 | gains[0]))
    if tc_gain != TC_GAIN:
        writes.append(apb_write(timing_corr.ADDR_CFG, tc_gain << 8 | 1))
    if loop_enable:
        writes.append(apb_write(fe.ADDR_ENABLE, 1))
    return writes


class SymbolSource:
    """Hands out one fixed random symbol stream, whatever the request sizes."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.stream = np.zeros(0, dtype=np.int64)
        self.position = 0

    def __call__(self, count):
        while self.position + count > len(self.stream):
            self.stream = np.concatenate([self.stream, self.rng.integers(0, 4, 1 << 20)])
        out = self.stream[self.position:self.position + count]
        self.position += count
        return out


def closed_loop(ratio, build, noise_rms, jitter, cycles, loop_enable=True, phase_ui=0.0,
                gains=None, tc_gain=TC_GAIN):
    """Runs the front end and returns the per-cycle record as arrays."""
    case = gen_channels.load_case(ratio)
    setting = case["builds"][build]
    width = fe.BUILDS[build]["syms"]
    cfg = ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"],
                        noise_rms=noise_rms, initial_phase_ui=phase_ui, seed=NOISE_SEED,
                        sj_amplitude_ui=SJ_AMPLITUDE_UI if jitter else 0.0,
                        sj_frequency=SJ_FREQUENCY)
    channel = Channel(cfg, width, fe.BUILDS[build]["sub_adcs"], source=SymbolSource(SYMBOL_SEED))
    model = RxdspModel(build)
    writes = setup_writes(setting, loop_enable, gains, tc_gain)
    eq = np.zeros((cycles, width), dtype=np.int64)
    dec = np.zeros((cycles, width), dtype=np.int64)
    err = np.zeros((cycles, width), dtype=np.int64)
    det_in = np.zeros((cycles, width), dtype=np.int64)
    times = np.zeros((cycles, width))
    locked = np.zeros(cycles, dtype=bool)
    code = 0
    for cycle in range(cycles):
        rst_n = cycle >= RESET_CYCLES
        if not rst_n:
            channel.reset_code()
            word = channel.word(0)
        else:
            word = channel.word(code)
        times[cycle] = channel.last_times
        apb = None
        index = cycle - RESET_CYCLES - 3
        if 0 <= index < len(writes):
            apb = writes[index]
        out = model.step(rst_n, word, apb)
        code = out["code"]
        eq[cycle], dec[cycle], err[cycle] = out["eq"], out["dec"], out["err"]
        det_in[cycle] = out["det_in"]
        locked[cycle] = out["cdr"]["locked"]
    if not np.array_equal(model.ffe.status()["active"], setting["ffe"]):
        raise RuntimeError(f"channel {ratio} {build}: the FFE coefficients did not load")
    return {"channel": channel, "eq": eq, "dec": dec, "err": err, "det_in": det_in, "times": times,
            "locked": locked, "table": fe.target_table(fe.DetConfig(
                h0=setting["det_h0"], h1=setting["det_h1"], levels=tuple(setting["det_levels"]))),
            "setting": setting, "width": width}


def flat_streams(run, first_cycle):
    """Equalized samples, slicer outputs and corrected samples from first_cycle on, aligned.

    Position p of the streams is ADC symbol (first_cycle - 4) * N + p - 4.
    The slicer word of cycle c belongs to the equalized word of cycle c - 1,
    and the corrected word of cycle c to the equalized word of cycle c - 5.
    """
    words = run["eq"].shape[0] - first_cycle - TC_LATENCY
    eq = run["eq"][first_cycle:first_cycle + words].reshape(-1)
    dec = run["dec"][first_cycle + 1:first_cycle + 1 + words].reshape(-1)
    err = run["err"][first_cycle + 1:first_cycle + 1 + words].reshape(-1)
    corrected = run["det_in"][first_cycle + TC_LATENCY:].reshape(-1)
    first_adc = (first_cycle - EQ_CYCLE) * run["width"] - EQ_SHIFT
    times = run["times"].reshape(-1)
    adc = first_adc + np.arange(len(eq))
    return eq, dec, err, adc, times[adc], corrected


def pair_votes(dec, err):
    """Mueller-Muller vote of the pair ending at every symbol (cdr.rst)."""
    sign = np.where(dec >= 2, 1, -1)
    error = np.where(err == 1, 1, -1)
    magnitude = np.where((dec == 0) | (dec == 3), 3, 1)
    votes = np.zeros(len(dec))
    cross = error[1:] * sign[:-1] - error[:-1] * sign[1:]
    votes[1:] = np.where(magnitude[1:] == magnitude[:-1], magnitude[1:] * cross / 2, 0)
    return votes


def detect_exact(samples, table, width):
    """Bit-exact block detector over a stream; returns decisions per position."""
    words = len(samples) // width
    stream = np.clip(np.asarray(samples[:words * width], dtype=np.int64), mlsd.SAMPLE_MIN,
                     mlsd.SAMPLE_MAX).reshape(words, width)
    symbols, _ = mlsd.decide_stream(stream, table, 2, width // BLOCK)
    decided = np.full(len(samples), -1, dtype=np.int64)
    flat = symbols.reshape(-1)[DETECTOR_SHIFT:]
    decided[:len(flat)] = flat
    return decided


def detect_float(samples, setting):
    expect = viterbi.expected_values(setting["det_h0"] / 64, setting["det_h1"] / 64,
                                     np.asarray(setting["det_levels"], dtype=float))
    return viterbi.viterbi(np.asarray(samples, dtype=float), expect)


def sent_symbols(channel, adc, times, decided):
    """Transmitted symbols aligned to the decisions by the best fixed shift."""
    guess = int(np.median(np.rint(times - adc)))
    probe = slice(1000, min(len(adc), 41000))
    best = None
    for shift in range(guess - 4, guess + 5):
        sent = channel.transmitted(int(adc[0]) + shift, len(adc))
        errors = np.count_nonzero(decided[probe] != sent[probe])
        if best is None or errors < best[1]:
            best = (shift, errors, sent)
    if best[1] > 0.05 * len(decided[probe]):
        raise RuntimeError(f"no alignment of the decisions: {best[1]} errors in the probe")
    return best[2]


def error_record(run, samples_of, detector):
    """Symbol error flags over the measured window of a run."""
    eq, dec, err, adc, times, corrected = flat_streams(run, SETTLE_CYCLES)
    samples = samples_of(eq, dec, err, adc, times, corrected)
    if detector == "exact":
        decided = detect_exact(np.rint(samples), run["table"], run["width"])
    else:
        decided = detect_float(samples, run["setting"])
    sent = sent_symbols(run["channel"], adc, times, decided)
    keep = slice(run["width"], len(decided) - 2 * run["width"])
    return decided[keep] != sent[keep]


def plain(eq, dec, err, adc, times, corrected):
    return eq.astype(float)


def built(eq, dec, err, adc, times, corrected):
    """The word that avr_timing_corr hands to the detector in the lane model."""
    return corrected.astype(float)


def measure_cycles(build, symbols):
    return SETTLE_CYCLES + 2 + -(-symbols // fe.BUILDS[build]["syms"]) + 3 + TC_LATENCY


def ser_at(ratio, build, noise_rms, symbols, gains=None, samples_of=plain, tc_gain=TC_GAIN):
    run = closed_loop(ratio, build, noise_rms, False, measure_cycles(build, symbols), gains=gains,
                      tc_gain=tc_gain)
    errors = error_record(run, samples_of, "exact")
    return errors.mean()


def find_noise(ratio, build, gains=None, samples_of=plain, search_symbols=SEARCH_SYMBOLS,
               tc_gain=TC_GAIN):
    """Noise rms at which the detector reaches TARGET_SER without jitter.

    log SER is interpolated linearly in log noise between the two grid points
    around the target."""
    grid = {}
    index = NOISE_START
    while 0 <= index < len(NOISE_GRID):
        noise = NOISE_GRID[index]
        grid[noise] = ser_at(ratio, build, noise, search_symbols, gains, samples_of, tc_gain)
        above = [n for n, r in grid.items() if r >= TARGET_SER]
        below = [n for n, r in grid.items() if r < TARGET_SER]
        if above and below and NOISE_GRID.index(min(above)) == NOISE_GRID.index(max(below)) + 1:
            break
        index += 1 if grid[noise] < TARGET_SER else -1
    grid = sorted(grid.items())
    pairs = [(a, b) for a, b in zip(grid[:-1], grid[1:]) if a[1] < TARGET_SER <= b[1]]
    if not pairs:
        raise RuntimeError(f"channel {ratio} {build}: no bracket around {TARGET_SER} in {grid}")
    (low, rate_low), (high, rate_high) = pairs[0]
    if rate_low <= 0:
        raise RuntimeError(f"channel {ratio} {build}: no errors at noise {low}")
    slope = (np.log(rate_high) - np.log(rate_low)) / (np.log(high) - np.log(low))
    noise = float(np.exp(np.log(low) + (np.log(TARGET_SER) - np.log(rate_low)) / slope))
    return noise, grid


def settled_phase(run):
    """Mean sampling phase against the transmit grid over the measured window."""
    _, _, _, adc, times, _ = flat_streams(run, SETTLE_CYCLES)
    return float(np.mean(times - adc))


def calibrate(ratio, build, noise_rms, phase):
    """Mean vote per pair against a static phase error, loop open.

    The slope at the settled phase converts a smoothed vote sum into a
    timing error in UI."""
    means = []
    for step in CALIBRATION_STEPS:
        run = closed_loop(ratio, build, noise_rms, False, CALIBRATION_WORDS, loop_enable=False,
                          phase_ui=phase + step)
        _, dec, err, _, _, _ = flat_streams(run, 100)
        means.append(pair_votes(dec, err).mean())
    slope = np.polyfit(CALIBRATION_STEPS, means, 1)[0]
    return float(slope), [float(m) for m in means]


def smoothed_phase(dec, err, width, slope):
    """Residual phase per detector block from the smoothed vote sums.

    Each block sums its own votes and those of the blocks up to one word
    before and after it, and the sum is scaled by a fixed gain."""
    votes = pair_votes(dec, err)
    blocks = len(votes) // BLOCK
    per_block = votes[:blocks * BLOCK].reshape(blocks, BLOCK).sum(axis=1)
    reach = width // BLOCK
    kernel = np.ones(2 * reach + 1)
    window = np.convolve(per_block, kernel, mode="same")
    estimate = window / (slope * BLOCK * len(kernel))
    phase = np.repeat(estimate, BLOCK)
    return np.concatenate([phase, np.full(len(votes) - len(phase), phase[-1] if len(phase) else 0.0)])


def corrected_samples(width, slope, derivative, oracle_phase=None):
    """Samples after the first-order timing correction.

    With oracle_phase the true residual phase replaces the estimate, which
    bounds what the derivative filter alone can give."""
    def apply(eq, dec, err, adc, times, corrected):
        samples = eq.astype(float)
        if oracle_phase is None:
            # the block grid of the detector, which starts 8 symbols early
            shift = BLOCK - DETECTOR_SHIFT
            phase = np.empty(len(eq))
            phase[shift:] = smoothed_phase(dec[shift:], err[shift:], width, slope)
            phase[:shift] = phase[shift]
        else:
            phase = (times - adc) - oracle_phase
        slope_of_samples = np.convolve(samples, DERIVATIVES[derivative][::-1], mode="same")
        return samples - phase * slope_of_samples
    return apply


def interval_ser(errors, count):
    low = stats.beta.ppf(0.025, errors, count - errors + 1) if errors else 0.0
    high = stats.beta.ppf(0.975, errors + 1, count - errors)
    return float(low), float(high)


def compare(base, test):
    count = min(len(base), len(test))
    base, test = base[:count], test[:count]
    size = count // BATCHES
    base_batches = base[:size * BATCHES].reshape(BATCHES, size).sum(axis=1)
    test_batches = test[:size * BATCHES].reshape(BATCHES, size).sum(axis=1)
    ratio, low, high = viterbi.ratio_interval(test_batches, base_batches)
    return {"symbols": int(size * BATCHES),
            "errors_base": int(base_batches.sum()), "errors_test": int(test_batches.sum()),
            "ser_base": float(base_batches.sum() / (size * BATCHES)),
            "ser_test": float(test_batches.sum() / (size * BATCHES)),
            "ser_base_interval": interval_ser(int(base_batches.sum()), size * BATCHES),
            "ser_test_interval": interval_ser(int(test_batches.sum()), size * BATCHES),
            "ratio": float(ratio), "ratio_low": float(low), "ratio_high": float(high),
            "pass": bool(ratio <= TARGET_RATIO)}


def study_built(ratio, build, symbols, gains=None, gain=TC_GAIN, search_symbols=SEARCH_SYMBOLS):
    """Target 3 for the design as built, the correction on at the given gain.

    The noise is the one at which the design reaches TARGET_SER without
    jitter. The same runs also give the ratio with the unit bypassed and with
    the nine-tap correction driven by the true phase."""
    noise, grid = find_noise(ratio, build, gains, built, search_symbols, gain)
    cycles = measure_cycles(build, symbols)
    clean = closed_loop(ratio, build, noise, False, cycles, gains=gains, tc_gain=gain)
    jittered = closed_loop(ratio, build, noise, True, cycles, gains=gains, tc_gain=gain)
    result = {"design": "built", "ratio": ratio, "build": build, "gains": gains, "gain": gain,
              "noise_rms": noise, "search": grid,
              "lock_clean": bool(clean["locked"][SETTLE_CYCLES:].all()),
              "lock_jitter_fraction": float(jittered["locked"][SETTLE_CYCLES:].mean())}
    base = {"built": error_record(clean, built, "exact"), "plain": error_record(clean, plain, "exact")}
    test = {"built": error_record(jittered, built, "exact"),
            "plain": error_record(jittered, plain, "exact")}
    result["built_exact"] = compare(base["built"], test["built"])
    result["plain_exact"] = compare(base["plain"], test["plain"])
    result["built_vs_plain_exact"] = compare(base["plain"], test["built"])
    phase = settled_phase(clean)
    oracle = corrected_samples(fe.BUILDS[build]["syms"], 1.0, "nine", oracle_phase=phase)
    result["oracle_exact"] = compare(base["plain"], error_record(jittered, oracle, "exact"))
    _, _, _, adc, times, _ = flat_streams(jittered, SETTLE_CYCLES)
    result["phase_rms_ui"] = float(np.sqrt(np.mean((times - adc - phase) ** 2)))
    return result


def study(ratio, build, correction, symbols, gains=None, derivative="five"):
    noise, grid = find_noise(ratio, build, gains)
    cycles = measure_cycles(build, symbols)
    clean = closed_loop(ratio, build, noise, False, cycles, gains=gains)
    jittered = closed_loop(ratio, build, noise, True, cycles, gains=gains)
    result = {"ratio": ratio, "build": build, "gains": gains, "derivative": derivative,
              "noise_rms": noise, "search": grid,
              "lock_clean": bool(clean["locked"][SETTLE_CYCLES:].all()),
              "lock_jitter_fraction": float(jittered["locked"][SETTLE_CYCLES:].mean())}

    # design as specified
    base = {name: error_record(clean, plain, name) for name in ("exact", "float")}
    for name in ("exact", "float"):
        result[f"plain_{name}"] = compare(base[name], error_record(jittered, plain, name))
    if not correction:
        return result

    # feed-forward correction in floating point, against the clean run without it
    phase = settled_phase(clean)
    slope, means = calibrate(ratio, build, noise, phase)
    result["calibration"] = {"phase": phase, "slope": slope, "means": means}
    width = fe.BUILDS[build]["syms"]
    estimate = corrected_samples(width, slope, derivative)
    oracle = corrected_samples(width, slope, derivative, oracle_phase=phase)
    for name in ("exact", "float"):
        reference = error_record(clean, estimate, name)
        corrected = error_record(jittered, estimate, name)
        result[f"corrected_{name}"] = compare(reference, corrected)
        result[f"corrected_vs_plain_{name}"] = compare(base[name], corrected)
    result["oracle_exact"] = compare(base["exact"], error_record(jittered, oracle, "exact"))
    eq, dec, err, adc, times, _ = flat_streams(jittered, SETTLE_CYCLES)
    shift = BLOCK - DETECTOR_SHIFT
    estimated = smoothed_phase(dec[shift:], err[shift:], width, slope)
    truth = (times - adc - phase)[shift:]
    result["phase_rms_ui"] = float(np.sqrt(np.mean(truth ** 2)))
    result["estimate_error_rms_ui"] = float(np.sqrt(np.mean((estimated - truth) ** 2)))
    return result


def row(result, key):
    value = result[key]
    return (f"{result['ratio']:.1f} {result['build']:5s} noise {result['noise_rms']:.3f} "
            f"{key:24s} SER {value['ser_base']:.3e} -> {value['ser_test']:.3e} "
            f"ratio {value['ratio']:.2f} ({value['ratio_low']:.2f}..{value['ratio_high']:.2f}) "
            f"{'pass' if value['pass'] else 'FAIL'}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--builds", nargs="+", default=["small", "large"], choices=list(fe.BUILDS))
    parser.add_argument("--ratios", nargs="+", type=float, default=list(RATIOS))
    parser.add_argument("--symbols", type=int, default=MEASURE_SYMBOLS)
    parser.add_argument("--search-symbols", type=int, default=SEARCH_SYMBOLS,
                        help="symbols per noise level in the search for the 1e-3 point")
    parser.add_argument("--no-correction", action="store_true")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--gains", nargs=2, type=int, metavar=("KP_SHIFT", "KI_SHIFT"),
                        help="loop gains written to CDR_CFG, reset values when left out")
    parser.add_argument("--derivative", choices=list(DERIVATIVES), default="five")
    parser.add_argument("--design", choices=("built", "float"), default="built",
                        help="the correction as built, or the floating-point correction "
                        "of the first study")
    parser.add_argument("--gain", type=int, default=TC_GAIN, help="TC_CFG.GAIN for --design built")
    parser.add_argument("--out", type=pathlib.Path, default=DEFAULT_OUT)
    args = parser.parse_args()

    cases = [(ratio, build) for build in args.builds for ratio in args.ratios]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        if args.design == "built":
            futures = [pool.submit(study_built, ratio, build, args.symbols, args.gains, args.gain,
                                   args.search_symbols)
                       for ratio, build in cases]
        else:
            futures = [pool.submit(study, ratio, build, not args.no_correction, args.symbols,
                                   args.gains, args.derivative)
                       for ratio, build in cases]
        results = [future.result() for future in futures]

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(json.dumps(results, indent=1) + "\n")
    keys = ("built_exact", "built_vs_plain_exact", "plain_exact", "plain_float",
            "corrected_exact", "corrected_float", "corrected_vs_plain_exact",
            "corrected_vs_plain_float", "oracle_exact")
    for result in results:
        print(f"{result['ratio']:.1f} {result['build']}: lock {result['lock_clean']}, "
              f"lock with jitter {result['lock_jitter_fraction']:.2f} of cycles")
        if "calibration" in result:
            print(f"  residual phase rms {result['phase_rms_ui']:.4f} UI, "
                  f"estimate error rms {result['estimate_error_rms_ui']:.4f} UI, "
                  f"vote slope {result['calibration']['slope']:.3f} per UI")
        elif "phase_rms_ui" in result:
            print(f"  residual phase rms {result['phase_rms_ui']:.4f} UI")
        for key in keys:
            if key in result:
                print("  " + row(result, key))
    if args.design == "built":
        missed = [r for r in results if not r["built_exact"]["pass"]]
    else:
        missed = [r for r in results if not r["plain_exact"]["pass"]]
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
