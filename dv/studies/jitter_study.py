"""Model study of target 3: symbol error rate under sinusoidal jitter."""

import argparse
import functools
import json
import math
import pathlib
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from dv.model import frontend as fe
from dv.model import gen_channels, mlsd, timing_corr, viterbi
from dv.model.channel import Channel, ChannelConfig
from dv.model.rxdsp import RxdspModel

TARGET_RATIO = 2.0
TARGET_SER = 1e-3
SJ_AMPLITUDE_UI = 0.2
SJ_FREQUENCY = 1 / 2000
JITTER_PERIOD = 2000
BATCH_PERIODS = 5
RATIOS = (0.3, 0.5, 0.7)
RESET_CYCLES = 4
SETTLE_CYCLES = 3000
SEARCH_SYMBOLS = 200_000
MEASURE_SYMBOLS = 3_000_000
NOISE_GRID = (0.5, 0.75, 1.0, 1.25, 1.5, 1.75, 2.0, 2.5, 3.0, 3.5, 4.0, 5.0, 6.0, 8.0)
NOISE_START = 6
SYMBOL_SEED = 101
NOISE_SEED = 202
BLOCK = mlsd.BLOCK_SYMS
DETECTOR_SHIFT = 8
EQ_SHIFT = 4
EQ_CYCLE = 4
ERROR_CYCLE = 2
PEAK_UI = 0.08
CHUNK = 1 << 18

# TC_CFG.GAIN at reset, and the scale of the block phase T (1/1024 UI) and window W
TC_GAIN = 136
PHASE_UNIT = 1024
WINDOW_SHIFT = 22
WINDOW_BLOCKS = 21

# correction structures compared with the true phase, taps for y(k+m)
NINE_TAPS = (1, -4, 10, -29, 0, 29, -10, 4, -1)
NINE = {m: tap / 32 for m, tap in zip(range(-4, 5), NINE_TAPS)}
CHOSEN = {m: tap / 32 for m, tap in zip(range(-4, 5), timing_corr.DERIVATIVE)}
SECOND = {m: tap for m, tap in zip(range(-4, 5), (-1 / 560, 8 / 315, -1 / 5, 8 / 5, -205 / 72, 8 / 5,
                                                   -1 / 5, 8 / 315, -1 / 560))}
DESIGN_PHASES = (-0.1, -0.085, -0.06, 0.06, 0.085, 0.1)
DESIGN_SPAN = range(-16, 20)
DESIGN_REACH = 4
# noise of the design, ADC LSB rms, near the 1e-3 points of the three channels
DESIGN_NOISE = {0.3: 4.3, 0.5: 3.0, 0.7: 1.22}
# largest residual of the shared design on the 0.3 and 0.5 channels, against their noise
DESIGN_LIMITS = {0.3: 0.44, 0.5: 0.38}
SYMBOL_POWER = 5.0
DEFAULT_OUT = pathlib.Path("build") / "studies"


def apb_write(addr, data):
    return {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr, "pwdata": data & 0xFFFF_FFFF,
            "pstrb": 0xF}


def setup_writes(setting, loop_enable, gains=None, tc_gain=TC_GAIN, tc_enable=True):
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
    if tc_gain != TC_GAIN or not tc_enable:
        writes.append(apb_write(timing_corr.ADDR_CFG, tc_gain << 8 | int(tc_enable)))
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


class NoiseRecorder:
    """Generator wrapper that keeps the channel's noise draws, so that the
    samples at the ideal instants can be rebuilt with the same noise."""

    def __init__(self, rng):
        self.rng = rng
        self.last = None

    def normal(self, *args, **kwargs):
        self.last = self.rng.normal(*args, **kwargs)
        return self.last

    def integers(self, *args, **kwargs):
        return self.rng.integers(*args, **kwargs)


def closed_loop(ratio, build, noise_rms, jitter, cycles, loop_enable=True, phase_ui=0.0,
                gains=None, tc_gain=TC_GAIN, record=False):
    """Runs the lane model up to the detector input and returns the per-cycle record."""
    case = gen_channels.load_case(ratio)
    setting = case["builds"][build]
    width = fe.BUILDS[build]["syms"]
    cfg = ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"],
                        noise_rms=noise_rms, initial_phase_ui=phase_ui, seed=NOISE_SEED,
                        sj_amplitude_ui=SJ_AMPLITUDE_UI if jitter else 0.0,
                        sj_frequency=SJ_FREQUENCY)
    channel = Channel(cfg, width, fe.BUILDS[build]["sub_adcs"], source=SymbolSource(SYMBOL_SEED))
    recorder = NoiseRecorder(channel.rng)
    channel.rng = recorder
    model = RxdspModel(build)
    writes = setup_writes(setting, loop_enable, gains, tc_gain)
    words = {name: np.zeros((cycles, width), dtype=np.int64)
             for name in ("eq", "dec", "error", "det_in", "adc")}
    times = np.zeros((cycles, width))
    noise = np.zeros((cycles, width)) if record else None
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
        if record:
            words["adc"][cycle] = word
            noise[cycle] = recorder.last if noise_rms else 0.0
        apb = None
        index = cycle - RESET_CYCLES - 3
        if 0 <= index < len(writes):
            apb = writes[index]
        out = model.step(rst_n, word, apb)
        code = out["code"]
        for name in ("eq", "dec", "error", "det_in"):
            words[name][cycle] = out[name]
        locked[cycle] = out["cdr"]["locked"]
    if not np.array_equal(model.ffe.status()["active"], setting["ffe"]):
        raise RuntimeError(f"channel {ratio} {build}: the FFE coefficients did not load")
    run = {"channel": channel, "times": times, "noise": noise, "locked": locked,
           "table": fe.target_table(fe.DetConfig(h0=setting["det_h0"], h1=setting["det_h1"],
                                                 levels=tuple(setting["det_levels"]))),
           "setting": setting, "width": width, "build": build, "ratio": ratio}
    run.update(words)
    return run


def flat_streams(run, first_cycle=SETTLE_CYCLES):
    """Streams of the measured window, all aligned to the equalized word of first_cycle.

    Position p is ADC symbol (first_cycle - 4) N + p - 4. The slicer word of
    cycle c belongs to the equalized word of cycle c - 1, the slicer error
    to that of c - 2, and the corrected word to that of c - latency.
    """
    latency = timing_corr.LATENCY[run["build"]]
    words = run["eq"].shape[0] - first_cycle - latency
    width = run["width"]
    first_adc = (first_cycle - EQ_CYCLE) * width - EQ_SHIFT
    adc = first_adc + np.arange(words * width)
    return {"y": run["eq"][first_cycle:first_cycle + words].reshape(-1),
            "dec": run["dec"][first_cycle + 1:first_cycle + 1 + words].reshape(-1),
            "error": run["error"][first_cycle + ERROR_CYCLE:first_cycle + ERROR_CYCLE + words].reshape(-1),
            "corrected": run["det_in"][first_cycle + latency:first_cycle + latency + words].reshape(-1),
            "adc": adc, "times": run["times"].reshape(-1)[adc]}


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


class Scorer:
    """Symbol error flags of the bit-exact detector on sample streams of one run."""

    def __init__(self, run, streams):
        self.run = run
        self.streams = streams
        self.sent = None

    def __call__(self, samples):
        width = self.run["width"]
        samples = np.clip(np.rint(samples), mlsd.SAMPLE_MIN, mlsd.SAMPLE_MAX)
        decided = detect_exact(samples, self.run["table"], width)
        if self.sent is None:
            self.sent = sent_symbols(self.run["channel"], self.streams["adc"], self.streams["times"],
                                     decided)
        keep = slice(width, len(decided) - 2 * width)
        return decided[keep] != self.sent[keep]


def interval_ser(errors, count):
    from scipy import stats

    low = stats.beta.ppf(0.025, errors, count - errors + 1) if errors else 0.0
    high = stats.beta.ppf(0.975, errors + 1, count - errors)
    return float(low), float(high)


def compare(base, test):
    """Ratio of the error rates with its 95% interval from paired batches of
    whole jitter periods.

    Detector errors come in events of several symbols and bunch at the peaks
    of the jitter phase, so the spread is taken over batches that each hold
    the same whole number of jitter periods, never from a count of symbols."""
    size = BATCH_PERIODS * JITTER_PERIOD
    batches = min(len(base), len(test)) // size
    if batches < 20:
        raise ValueError(f"{batches} batches of {size} symbols are too few for an interval")
    base_batches = np.asarray(base[:size * batches]).reshape(batches, size).sum(axis=1)
    test_batches = np.asarray(test[:size * batches]).reshape(batches, size).sum(axis=1)
    ratio, low, high = viterbi.ratio_interval(test_batches, base_batches)
    count = size * batches
    return {"symbols": int(count), "batches": int(batches),
            "errors_base": int(base_batches.sum()), "errors_test": int(test_batches.sum()),
            "ser_base": float(base_batches.sum() / count),
            "ser_test": float(test_batches.sum() / count),
            "ser_base_interval": interval_ser(int(base_batches.sum()), count),
            "ser_test_interval": interval_ser(int(test_batches.sum()), count),
            "ratio": float(ratio), "ratio_low": float(low), "ratio_high": float(high),
            "pass": bool(high <= TARGET_RATIO)}


def measure_cycles(build, symbols):
    return SETTLE_CYCLES + 2 + -(-symbols // fe.BUILDS[build]["syms"]) + 3 + timing_corr.LATENCY[build]


def ser_at(ratio, build, noise_rms, symbols, source, gains=None, tc_gain=TC_GAIN):
    run = closed_loop(ratio, build, noise_rms, False, measure_cycles(build, symbols), gains=gains,
                      tc_gain=tc_gain)
    streams = flat_streams(run)
    return float(Scorer(run, streams)(streams[source]).mean())


def find_noise(ratio, build, source, search_symbols=SEARCH_SYMBOLS, gains=None, tc_gain=TC_GAIN):
    """Noise rms at which the lane reaches TARGET_SER without jitter, on the
    uncorrected ("y") or the corrected ("corrected") samples.

    log SER is interpolated linearly in log noise between the two grid points
    around the target."""
    grid = {}
    index = NOISE_START
    while 0 <= index < len(NOISE_GRID):
        noise = NOISE_GRID[index]
        grid[noise] = ser_at(ratio, build, noise, search_symbols, source, gains, tc_gain)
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


def settled_phase(run, first_cycle=SETTLE_CYCLES):
    """Mean sampling phase against the transmit grid over the measured window."""
    streams = flat_streams(run, first_cycle)
    return float(np.mean(streams["times"] - streams["adc"]))


# samples at the ideal instants

def equalize(run, samples, positions, integer):
    """FFE of ADC-rate values given for positions - 8 .. positions + 19."""
    coef = np.asarray(run["setting"]["ffe"], dtype=np.int64)
    offset = 8
    total = 0
    for tap, value in enumerate(coef):
        if value:
            total = total + value * samples[positions - positions[0] + offset + 4 - tap]
    if integer:
        return np.clip((total + 32) >> 6, -128, 127)
    return total / 64


def ideal_signals(run, streams, phase):
    """Equalized signals at the jittered and the ideal instants, chunk by chunk.

    y_ideal is the lane's equalized sample had the ADC sampled at the
    settled phase with the same noise, s_jit and s_ideal are the noise-free
    equalized signals at the actual and the ideal instants, and ds_jit is
    the derivative of the equalized signal at the actual instants, in
    samples per UI."""
    channel = run["channel"]
    times = run["times"].reshape(-1)
    noise = run["noise"].reshape(-1)
    adc_words = run["adc"].reshape(-1)
    names = ("y_ideal", "s_jit", "s_ideal", "ds_jit")
    out = {name: np.zeros(len(streams["adc"])) for name in names}
    step = 1 / 256
    for start in range(0, len(streams["adc"]), CHUNK):
        positions = streams["adc"][start:start + CHUNK]
        span = np.arange(positions[0] - 8, positions[-1] + 20)
        actual = channel.analog(times[span])
        ideal = channel.analog(span + phase)
        adc_ideal = np.clip(np.rint(ideal + noise[span]), -64, 63).astype(np.int64)
        lane = equalize(run, 2 * adc_words[span], positions, True)
        if not np.array_equal(lane, streams["y"][start:start + CHUNK]):
            raise RuntimeError("the rebuilt equalizer does not match the lane model")
        slope = (channel.analog(times[span] + step) - channel.analog(times[span] - step)) / (2 * step)
        part = slice(start, start + len(positions))
        out["y_ideal"][part] = equalize(run, 2 * adc_ideal, positions, True)
        out["s_jit"][part] = equalize(run, 2 * actual, positions, False)
        out["s_ideal"][part] = equalize(run, 2 * ideal, positions, False)
        out["ds_jit"][part] = equalize(run, 2 * slope, positions, False)
    return out


# correction structures

def fir(samples, taps):
    """sum over m of taps[m] samples(k + m), zero outside the stream."""
    out = np.zeros(len(samples))
    for m, tap in taps.items():
        if not tap:
            continue
        if m >= 0:
            out[:len(samples) - m] += tap * samples[m:]
        else:
            out[-m:] += tap * samples[:m]
    return out


def float_correction(samples, tau, first, second=None):
    """y - tau (d1 * y) + tau^2 / 2 (d2 * y), tau late positive in UI."""
    samples = np.asarray(samples, dtype=float)
    out = samples - tau * fir(samples, first)
    if second:
        out = out + tau ** 2 / 2 * fir(samples, second)
    return out


def block_mean(values):
    blocks = len(values) // BLOCK
    means = values[:blocks * BLOCK].reshape(blocks, BLOCK).mean(axis=1)
    out = np.repeat(means, BLOCK)
    return np.concatenate([out, np.full(len(values) - len(out), means[-1])])


def exact_correction(samples, tau, taps=NINE_TAPS):
    """Integer first-order correction of a whole stream, y + round(T D, 15)
    saturated to 8 bits, D from the given taps for y(k-4) to y(k+4), with the
    block phase T taken from a late-positive phase in UI."""
    blocks = len(samples) // BLOCK
    phase = -np.rint(block_mean(tau)[:blocks * BLOCK:BLOCK] * PHASE_UNIT).astype(np.int64)
    phase = np.clip(phase, timing_corr.TAU_MIN, timing_corr.TAU_MAX)
    samples = np.asarray(samples, dtype=np.int64)
    slope = np.rint(fir(samples.astype(float), {m: tap for m, tap in zip(range(-4, 5), taps)})).astype(np.int64)
    out = samples.copy()
    body = slice(0, blocks * BLOCK)
    product = np.repeat(phase, BLOCK) * slope[body]
    out[body] = np.clip(samples[body] + ((product + (1 << 14)) >> 15), -128, 127)
    return out


def estimated_phase(streams, gain=TC_GAIN):
    """Float model of the block phase estimate: the 21-block window of
    block vote sums times the gain, late positive, in UI per sample."""
    clipped = np.clip(streams["error"], -timing_corr.CLIP, timing_corr.CLIP)
    level = 2 * streams["dec"] - 3
    votes = timing_corr.block_votes(clipped, level, 0, -3)
    blocks = len(votes) // BLOCK
    sums = votes[:blocks * BLOCK].reshape(blocks, BLOCK).sum(axis=1)
    window = np.convolve(sums, np.ones(WINDOW_BLOCKS), mode="same")
    tau = np.repeat(-gain * window / 2 ** WINDOW_SHIFT, BLOCK)
    return np.concatenate([tau, np.full(len(votes) - len(tau), tau[-1])])


def equalized_pulse(ratio, build):
    """Equalized response of a channel at x UI from the main cursor, in samples per symbol level."""
    case = gen_channels.load_case(ratio)
    pulse = gen_channels.pulse_of(case)
    coef = np.asarray(case["builds"][build]["ffe"], dtype=float)
    scale = 2 * case["amplitude"] / 64

    def response(x):
        x = np.asarray(x, dtype=float)
        return scale * sum(c * pulse.at(x + 4 - tap) for tap, c in enumerate(coef) if c)
    return response, coef


def noise_covariance(coef, noise_rms, lags):
    """Covariance of the equalized noise (ADC noise and rounding) at the given lags."""
    correlation = np.correlate(coef, coef, "full") / 64 ** 2
    middle = len(coef) - 1
    variance = 4 * (noise_rms ** 2 + 1 / 12)
    out = np.zeros((len(lags), len(lags)))
    for a, lag_a in enumerate(lags):
        for b, lag_b in enumerate(lags):
            gap = lag_a - lag_b
            out[a, b] = variance * (correlation[middle + gap] if abs(gap) <= middle else 0.0)
            out[a, b] += 1 / 12 if gap == 0 else 0.0
    return out


def residual_rows(ratio, tau, lags, order, build="large"):
    """Least-squares rows of the residual of an order-1 or order-2 correction
    at phase tau, relative to the equalized noise: symbol part and noise part."""
    response, coef = equalized_pulse(ratio, build)
    index = np.array(list(DESIGN_SPAN))
    columns = []
    for power in range(1, order + 1):
        weight = (-tau) ** power / math.factorial(power)
        columns += [weight * response(index + m + tau) for m in lags]
    symbols = np.stack(columns, axis=1) * math.sqrt(SYMBOL_POWER)
    target = -(response(index + tau) - response(index)) * math.sqrt(SYMBOL_POWER)
    covariance = noise_covariance(coef, DESIGN_NOISE[ratio], lags)
    factor = np.linalg.cholesky(covariance)
    pick = []
    for power in range(1, order + 1):
        weight = (-tau) ** power / math.factorial(power)
        pick += [weight * np.eye(len(lags))[:, a] for a in range(len(lags))]
    noise = factor.T @ np.stack(pick, axis=1)
    scale = math.sqrt(covariance[lags.index(0), lags.index(0)])
    rows = np.vstack([symbols, noise]) / scale
    return rows, np.concatenate([target, np.zeros(len(lags))]) / scale


def design_correction(order, channels=RATIOS, limits=None, reach=DESIGN_REACH):
    """Taps d1 (and d2) of one correction for the given channels.

    The largest residual over the design phases on the 0.7 channel is
    minimised while the 0.3 and 0.5 channels stay within limits (relative to
    their noise). With one channel alone its largest residual is minimised."""
    # scipy is imported where it is used, because the top-level tests import
    # this module and every simulator process would pay for it
    from scipy import optimize

    lags = list(range(-reach, reach + 1))
    limits = DESIGN_LIMITS if limits is None else limits
    rows = {(ratio, tau): residual_rows(ratio, tau, lags, order) for ratio in channels
            for tau in DESIGN_PHASES}
    keys = list(rows)
    matrix = np.vstack([rows[key][0] for key in keys])
    vector = np.concatenate([rows[key][1] for key in keys])
    start = np.linalg.lstsq(matrix, vector, rcond=None)[0]

    def power(theta, key):
        return float(np.sum((rows[key][0] @ theta - rows[key][1]) ** 2))
    free = [key for key in keys if key[0] not in limits or len(channels) == 1]
    held = [key for key in keys if key not in free]
    constraints = [{"type": "ineq", "fun": (lambda x, key=key: x[-1] - power(x[:-1], key))} for key in free]
    constraints += [{"type": "ineq", "fun": (lambda x, key=key: limits[key[0]] ** 2 - power(x[:-1], key))}
                    for key in held]
    x0 = np.concatenate([start, [max(power(start, key) for key in keys)]])
    result = optimize.minimize(lambda x: x[-1], x0, constraints=constraints, method="SLSQP",
                               options={"maxiter": 1000, "ftol": 1e-12})
    if not result.success:
        raise RuntimeError(f"design of order {order} did not converge: {result.message}")
    theta = result.x[:-1]
    first = dict(zip(lags, theta[:len(lags)]))
    second = dict(zip(lags, theta[len(lags):])) if order == 2 else {}
    worst = {ratio: max(math.sqrt(power(theta, (ratio, tau))) for tau in DESIGN_PHASES) for ratio in channels}
    return first, second, worst


def linear_floor(streams, signals, tau, reach=8, bins=23):
    """Best linear correction per phase bin, fitted on one half of the stream
    and applied to the other, in both directions. It bounds every correction
    that is linear in the samples, whatever its order or taps."""
    samples = streams["y"].astype(float)
    features = np.stack([np.roll(samples, -m) for m in range(-reach, reach + 1)], axis=1)
    edges = np.linspace(-0.115, 0.115, bins + 1)
    index = np.digitize(tau, edges)
    second = np.arange(len(samples)) >= len(samples) // 2
    target = signals["y_ideal"] - samples
    out = samples.copy()
    for value in np.unique(index):
        for half in (False, True):
            fit = (index == value) & (second != half)
            use = (index == value) & (second == half)
            if use.any() and fit.sum() > 4 * features.shape[1]:
                taps = np.linalg.lstsq(features[fit], target[fit], rcond=None)[0]
                out[use] = samples[use] + features[use] @ taps
    return out


def residual_parts(streams, signals, tau):
    """Split of the residual of the nine-tap first-order correction with the
    true phase against the lane's sample at the ideal instant."""
    samples = streams["y"].astype(float)
    rounding = signals["y_ideal"] - signals["s_ideal"]
    held = -np.clip(np.rint(-block_mean(tau) * PHASE_UNIT), timing_corr.TAU_MIN, timing_corr.TAU_MAX) / PHASE_UNIT
    parts = {
        "differentiator": -tau * (fir(signals["s_jit"], NINE) - signals["ds_jit"]),
        "second_order": signals["s_jit"] - tau * signals["ds_jit"] - signals["s_ideal"],
        "block_phase": float_correction(samples, held, NINE) - float_correction(samples, tau, NINE),
        "rounding": exact_correction(streams["y"], tau) - float_correction(samples, held, NINE),
        "noise": -tau * fir(samples - signals["s_jit"], NINE),
        "sample_rounding": (samples - signals["s_jit"]) - rounding,
    }
    total = exact_correction(streams["y"], tau) - signals["y_ideal"]
    left = total - sum(parts.values())
    if np.abs(left).max() > 1e-6:
        raise RuntimeError(f"the parts do not add up to the residual ({np.abs(left).max()})")
    parts["uncorrected"] = samples - signals["y_ideal"]
    peak = np.abs(tau) >= PEAK_UI
    return {name: {"rms": float(np.sqrt(np.mean(value ** 2))),
                   "peak_rms": float(np.sqrt(np.mean(value[peak] ** 2))),
                   "late_rms": float(np.sqrt(np.mean(value[tau >= PEAK_UI] ** 2))),
                   "early_rms": float(np.sqrt(np.mean(value[tau <= -PEAK_UI] ** 2)))}
            for name, value in parts.items()} | {
        "noise_rms": float(np.std(rounding)), "phase_rms_ui": float(np.std(tau))}


@functools.lru_cache(maxsize=None)
def structures(order_designs=True):
    """Corrections compared with the true phase, as (d1, d2) taps."""
    out = {"nine": (NINE, {}), "nine_second": (NINE, SECOND), "chosen": (CHOSEN, {})}
    if order_designs:
        for order, name in ((1, "designed"), (2, "designed_second")):
            first, second, _ = design_correction(order)
            out[name] = (first, second)
        first, second, _ = design_correction(2, channels=(0.7,))
        out["designed_second_0.7"] = (first, second)
    return out


def pulse_slope(ratio, build, phase, reach=6):
    """Derivative of the equalized response at the symbols k + n, n = -reach to reach,
    so that the slope of the signal at k is the sum of slope[n] a(k + n)."""
    response, _ = equalized_pulse(ratio, build)
    step = 1 / 256
    lags = np.arange(-reach, reach + 1)
    return lags, (response(-lags + phase + step) - response(-lags + phase - step)) / (2 * step)


def decided_correction(streams, tau, ratio, build, phase):
    """First-order correction with the slope rebuilt from the slicer
    decisions and the channel's own equalized response."""
    lags, slope = pulse_slope(ratio, build, phase)
    levels = 2.0 * streams["dec"] - 3
    rebuilt = fir(levels, dict(zip(lags.tolist(), slope)))
    return streams["y"] - tau * rebuilt


SPECIAL = ("nine_exact", "chosen_exact", "ideal_derivative", "linear_floor", "decided")


def study_structures(ratio, build, symbols, noise=None, estimate=("nine",), split=False, true=None,
                     gain=TC_GAIN):
    """Target 3 with the true phase for the named structures (all when None),
    with the float estimate for the named ones, against the uncorrected lane
    without jitter."""
    if noise is None:
        noise, grid = find_noise(ratio, build, "y")
    else:
        grid = None
    cycles = measure_cycles(build, symbols)
    clean = closed_loop(ratio, build, noise, False, cycles)
    jittered = closed_loop(ratio, build, noise, True, cycles, record=True)
    phase = settled_phase(clean)
    clean_streams, streams = flat_streams(clean), flat_streams(jittered)
    base = Scorer(clean, clean_streams)(clean_streams["y"])
    score = Scorer(jittered, streams)
    tau = streams["times"] - streams["adc"] - phase
    result = {"ratio": ratio, "build": build, "noise_rms": noise, "search": grid, "phase": phase,
              "phase_rms_ui": float(np.std(tau)),
              "lock_clean": float(clean["locked"][SETTLE_CYCLES:].mean()),
              "lock_jitter": float(jittered["locked"][SETTLE_CYCLES:].mean()), "true": {}, "estimate": {}}
    samples = streams["y"].astype(float)
    result["plain"] = compare(base, score(samples))
    names = list(SPECIAL) + list(structures()) if true is None else list(true)
    signals = None
    if split or {"ideal_derivative", "linear_floor"} & set(names):
        signals = ideal_signals(jittered, streams, phase)
    if split:
        result["split"] = residual_parts(streams, signals, tau)
    for name in names:
        if name == "nine_exact":
            corrected = exact_correction(streams["y"], tau)
        elif name == "chosen_exact":
            corrected = exact_correction(streams["y"], tau, timing_corr.DERIVATIVE)
        elif name == "ideal_derivative":
            corrected = samples - tau * signals["ds_jit"]
        elif name == "linear_floor":
            corrected = linear_floor(streams, signals, tau)
        elif name == "decided":
            corrected = decided_correction(streams, tau, ratio, build, phase)
        else:
            first, second = structures()[name]
            corrected = float_correction(samples, tau, first, second)
        result["true"][name] = compare(base, score(corrected))
    if estimate:
        clean_score = Scorer(clean, clean_streams)
        clean_tau = estimated_phase(clean_streams, gain)
        jitter_tau = estimated_phase(streams, gain)
        result["gain"] = gain
        result["estimate_error_rms_ui"] = float(np.std(jitter_tau - tau))
        for name in estimate:
            first, second = structures()[name]
            reference = clean_score(float_correction(clean_streams["y"], clean_tau, first, second))
            test = score(float_correction(samples, jitter_tau, first, second))
            result["estimate"][name] = compare(reference, test)
    return result


def fit_gain(ratio, build, symbols, noise):
    """Gain that fits the float estimate to the true block phase by least
    squares, and the error of the estimate at the reset gain."""
    jittered = closed_loop(ratio, build, noise, True, measure_cycles(build, symbols))
    clean = closed_loop(ratio, build, noise, False, measure_cycles(build, symbols))
    streams = flat_streams(jittered)
    tau = streams["times"] - streams["adc"] - settled_phase(clean)
    unit = estimated_phase(streams, 1)
    gain = float(np.dot(unit, tau) / np.dot(unit, unit))
    return {"ratio": ratio, "build": build, "noise_rms": noise, "gain": gain,
            "error_rms_ui": float(np.std(estimated_phase(streams, TC_GAIN) - tau)),
            "error_rms_fit_ui": float(np.std(gain * unit - tau)), "phase_rms_ui": float(np.std(tau))}


def study_built(ratio, build, symbols, gain=TC_GAIN, search_symbols=SEARCH_SYMBOLS, noise=None):
    """Target 3 for the lane model as specified, the correction on at the given gain.

    The noise is the one at which the lane reaches TARGET_SER without
    jitter. The same runs also give the ratio with the unit bypassed."""
    grid = None
    if noise is None:
        noise, grid = find_noise(ratio, build, "corrected", search_symbols, tc_gain=gain)
    cycles = measure_cycles(build, symbols)
    clean = closed_loop(ratio, build, noise, False, cycles, tc_gain=gain)
    jittered = closed_loop(ratio, build, noise, True, cycles, tc_gain=gain)
    clean_streams, streams = flat_streams(clean), flat_streams(jittered)
    clean_score, score = Scorer(clean, clean_streams), Scorer(jittered, streams)
    phase = settled_phase(clean)
    tau = streams["times"] - streams["adc"] - phase
    return {"ratio": ratio, "build": build, "gain": gain, "noise_rms": noise, "search": grid,
            "lock_clean": float(clean["locked"][SETTLE_CYCLES:].mean()),
            "lock_jitter": float(jittered["locked"][SETTLE_CYCLES:].mean()),
            "phase_rms_ui": float(np.std(tau)),
            "estimate_error_rms_ui": float(np.std(estimated_phase(streams, gain) - tau)),
            "built": compare(clean_score(clean_streams["corrected"]), score(streams["corrected"])),
            "bypassed": compare(clean_score(clean_streams["y"]), score(streams["y"]))}


def row(name, value):
    return (f"{name:22s} SER {value['ser_base']:.3e} -> {value['ser_test']:.3e} "
            f"ratio {value['ratio']:.2f} ({value['ratio_low']:.2f} to {value['ratio_high']:.2f}) "
            f"{value['batches']} batches {'pass' if value['pass'] else 'FAIL'}")


def report(result):
    print(f"{result['ratio']:.1f} {result['build']}: noise {result['noise_rms']:.3f} LSB rms, "
          f"phase lock {result['lock_clean']:.3f} / {result['lock_jitter']:.3f} of cycles, "
          f"residual phase {result['phase_rms_ui']:.4f} UI rms", flush=True)
    if "split" in result:
        for name, value in result["split"].items():
            if isinstance(value, dict):
                print(f"  residual {name:16s} rms {value['rms']:.3f} peaks {value['peak_rms']:.3f} "
                      f"(late {value['late_rms']:.3f}, early {value['early_rms']:.3f})")
        print(f"  equalized noise {result['split']['noise_rms']:.3f} rms")
    for key in ("plain", "built", "bypassed"):
        if key in result:
            print("  " + row(key, result[key]))
    for group in ("true", "estimate"):
        for name, value in result.get(group, {}).items():
            print("  " + row(f"{group} {name}", value))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("mode", choices=("structures", "built", "design", "gain"))
    parser.add_argument("--builds", nargs="+", default=["small", "large"], choices=list(fe.BUILDS))
    parser.add_argument("--ratios", nargs="+", type=float, default=list(RATIOS))
    parser.add_argument("--symbols", type=int, default=MEASURE_SYMBOLS)
    parser.add_argument("--search-symbols", type=int, default=SEARCH_SYMBOLS,
                        help="symbols per noise level in the search for the 1e-3 point")
    parser.add_argument("--noise", type=float, help="noise rms instead of the search")
    parser.add_argument("--estimate", nargs="*", default=["nine"],
                        help="structures also run with the float model of the estimate")
    parser.add_argument("--split", action="store_true", help="split of the nine-tap residual")
    parser.add_argument("--true", nargs="+", help="structures run with the true phase, all when left out")
    parser.add_argument("--gain", type=int, default=TC_GAIN,
                        help="TC_CFG.GAIN of the lane (built) or of the float estimate (structures)")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", type=pathlib.Path, default=DEFAULT_OUT)
    args = parser.parse_args()

    if args.mode == "design":
        for order in (1, 2):
            for channels in (RATIOS, (0.7,)):
                first, second, worst = design_correction(order, channels)
                print(f"order {order}, channels {channels}: largest residual "
                      + ", ".join(f"{r}: {v:.3f}" for r, v in worst.items()))
                print("  d1 " + " ".join(f"{first[m]:+.4f}" for m in sorted(first)))
                if second:
                    print("  d2 " + " ".join(f"{second[m]:+.4f}" for m in sorted(second)))
        return 0

    cases = [(ratio, build) for build in args.builds for ratio in args.ratios]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        if args.mode == "built":
            futures = [pool.submit(study_built, ratio, build, args.symbols, args.gain, args.search_symbols,
                                   args.noise)
                       for ratio, build in cases]
        elif args.mode == "gain":
            futures = [pool.submit(fit_gain, ratio, build, args.symbols, args.noise or DESIGN_NOISE[ratio])
                       for ratio, build in cases]
        else:
            futures = [pool.submit(study_structures, ratio, build, args.symbols, args.noise,
                                   tuple(args.estimate), args.split, args.true, args.gain)
                       for ratio, build in cases]
        results = []
        for future in futures:
            results.append(future.result())
            if args.mode == "gain":
                print(" ".join(f"{key} {value:.4g}" if isinstance(value, float) else f"{key} {value}"
                               for key, value in results[-1].items()), flush=True)
            else:
                report(results[-1])

    args.out.mkdir(parents=True, exist_ok=True)
    name = f"jitter_{args.mode}_{'_'.join(args.builds)}_{'_'.join(str(r) for r in args.ratios)}.json"
    (args.out / name).write_text(json.dumps(results, indent=1) + "\n")
    key = "built" if args.mode == "built" else None
    if key:
        return 1 if any(not r[key]["pass"] for r in results) else 0
    return 0


if __name__ == "__main__":
    sys.exit(main())
