"""Model study of target 3 with the slope of the timing correction formed from decisions."""

import argparse
import json
import pathlib
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from dv.model import adapt as adapt_model
from dv.model import frontend as fe
from dv.model import timing_corr
from dv.studies import jitter_study as study

# noise of the target 3 runs, ADC LSB rms
NOISE = {"large": {0.3: 4.263, 0.5: 2.985, 0.7: 1.216},
         "small": {0.3: 4.303, 0.5: 2.996, 0.7: 1.237}}
SPANS = (3, 5, 7, 9, 13)
BLOCK = study.BLOCK
TAP_MIN = -128
TAP_MAX = 127
# P s / 2^24 is the correction in samples, P in 2^-22 UI and s in 1/4 sample per UI
SLOPE_SHIFT = timing_corr.PRODUCT_SHIFT + timing_corr.CORRECTION_SHIFT
FRACTION_BITS = 16
PERIOD = 32
VOTE_CYCLE = 5
STEP = 5
THRESHOLD = 64
CACHE = study.DEFAULT_OUT / "slope_cache"


# slope correction and tap update

def decision_matrix(levels, taps, lead):
    """Column m holds a(k + lead - m), zero outside the stream."""
    count = len(levels)
    out = np.zeros((count, taps), dtype=np.asarray(levels).dtype)
    for m in range(taps):
        shift = lead - m
        if shift >= 0:
            out[:count - shift, m] = levels[shift:]
        else:
            out[-shift:, m] = levels[:shift]
    return out


def correct(samples, held, matrix, taps):
    """y' of the timing correction model for a stream of whole blocks, with
    the held phase P given per symbol in 2^-22 UI."""
    products = timing_corr.block_products(np.asarray(held)[::BLOCK], 1, taps)
    return timing_corr.correct(np.asarray(samples), matrix, products, True)


def voting_positions(first, count, width):
    """Stream positions that vote in the period starting at position first:
    block j of the word VOTE_CYCLE + j words into the period."""
    blocks = width // BLOCK
    positions = [first + (VOTE_CYCLE + j) * width + j * BLOCK + np.arange(BLOCK) for j in range(blocks)]
    positions = np.concatenate(positions)
    return positions[positions < first + count]


def adapt(samples, errors, held, phase, matrix, start, step, threshold, width, corrector=None):
    """Correction with taps adapted by the sign-sign rule, period by period.

    A period is PERIOD words and its taps are those after the update of the
    period before. Each voting symbol k votes for tap m with
    sign(e'(k)) sign(T) sgn(a(k + lead - m)) when |T| of its block (phase) is at
    least threshold, and g(m) moves against the period's vote sum, scaled
    by 2^-step, through a 16-bit fraction. The signs come from matrix, and
    corrector(part, taps), when given, forms the corrected samples of a period
    in place of the correction with the levels of matrix."""
    taps = np.asarray(start, dtype=np.int64).copy()
    accumulator = taps << FRACTION_BITS
    low = TAP_MIN << FRACTION_BITS
    high = (TAP_MAX << FRACTION_BITS) + (1 << FRACTION_BITS) - 1
    out = np.empty(len(samples), dtype=np.int64)
    history = []
    counted_symbols = 0
    length = PERIOD * width
    for first in range(0, len(samples), length):
        part = slice(first, min(first + length, len(samples)))
        if corrector is None:
            corrected = correct(samples[part], held[part], matrix[part], taps)
        else:
            corrected = corrector(part, taps)
        out[part] = corrected
        voters = voting_positions(first, part.stop - first, width)
        error_sign = np.where(errors[voters] + corrected[voters - first] - samples[voters] >= 0, 1, -1)
        block_phase = phase[voters]
        counted = np.abs(block_phase) >= threshold
        weight = error_sign * np.where(block_phase >= 0, 1, -1) * counted
        decision_sign = np.where(matrix[voters] > 0, 1, -1)
        votes = weight @ decision_sign

        # a tap whose counted decisions were not at least a quarter of each sign holds
        positive = counted.astype(np.int64) @ (decision_sign > 0).astype(np.int64)
        total = int(counted.sum())
        votes = np.where((4 * positive >= total) & (4 * positive <= 3 * total), votes, 0)
        counted_symbols += total
        accumulator = np.clip(accumulator - (votes << (FRACTION_BITS - step)), low, high)
        taps = accumulator >> FRACTION_BITS
        history.append(taps.copy())
    return out, np.array(history), counted_symbols


# lane runs

def block_phase_true(tau):
    """T of every block from the true phase (late positive, UI), per sample."""
    return np.clip(-np.rint(study.block_mean(tau) * study.PHASE_UNIT), timing_corr.TAU_MIN,
                   timing_corr.TAU_MAX).astype(np.int64)


def block_window(streams):
    """W of every block, the 21-block window of the lane, per sample."""
    return np.rint(-study.estimated_phase(streams, 1) * 2 ** study.WINDOW_SHIFT).astype(np.int64)


def block_phase_estimate(streams, gain):
    """T of every block from the 21-block window of the lane, per sample."""
    return timing_corr.block_phase(block_window(streams), gain)


def held_phase(data, name, kind, gain=study.TC_GAIN):
    """P per symbol, 2^-22 UI: G W of the lane's estimate, or the block mean of the true phase."""
    if kind == "estimate":
        value = gain * block_window({"error": data[f"{name}_error"], "dec": data[f"{name}_dec"]})
    else:
        value = -np.rint(study.block_mean(data[f"{name}_tau"]) * 2 ** study.WINDOW_SHIFT).astype(np.int64)
    return np.clip(value, -timing_corr.PRODUCT_LIMIT, timing_corr.PRODUCT_LIMIT)


def check_estimate(streams, gain, width):
    """The lane's own corrected words, with the slope taps at their reset
    values, must follow from the rebuilt window and the slicer's decisions,
    away from the ends of the stream."""
    held = np.clip(gain * block_window(streams), -timing_corr.PRODUCT_LIMIT, timing_corr.PRODUCT_LIMIT)
    matrix = decision_matrix(2 * streams["dec"] - 3, timing_corr.SLOPE_TAPS, timing_corr.SLOPE_LEAD)
    rebuilt = correct(streams["y"], held, matrix, adapt_model.SLOPE_RESET)
    inner = slice(12 * width, len(rebuilt) - 12 * width)
    if not np.array_equal(rebuilt[inner], streams["corrected"][inner]):
        raise RuntimeError("the rebuilt correction does not match the lane")


def prepare(ratio, build, symbols, gain=study.TC_GAIN):
    """Streams of the jittered and jitter-free runs, each with the true
    levels, true and estimated block phase, and for the jittered run the
    lane's sample at the ideal instant."""
    CACHE.mkdir(parents=True, exist_ok=True)
    noise = NOISE[build][ratio]
    path = CACHE / f"{build}_{ratio}_{symbols}_{noise}_{gain}.npz"
    if path.exists():
        with np.load(path) as data:
            return {key: data[key] for key in data.files}
    cycles = study.measure_cycles(build, symbols)
    clean = study.closed_loop(ratio, build, noise, False, cycles)
    jittered = study.closed_loop(ratio, build, noise, True, cycles, record=True)
    phase = study.settled_phase(clean)
    out = {"width": np.array(jittered["width"]), "table": jittered["table"], "noise": np.array(noise),
           "lock": np.array([clean["locked"][study.SETTLE_CYCLES:].mean(),
                             jittered["locked"][study.SETTLE_CYCLES:].mean()])}
    for name, run in (("clean", clean), ("jitter", jittered)):
        streams = study.flat_streams(run)
        decided = study.detect_exact(streams["y"], run["table"], run["width"])
        sent = study.sent_symbols(run["channel"], streams["adc"], streams["times"], decided)
        tau = streams["times"] - streams["adc"] - phase
        estimate = block_phase_estimate(streams, gain)
        check_estimate(streams, gain, run["width"])
        out.update({f"{name}_y": streams["y"], f"{name}_dec": streams["dec"], f"{name}_error": streams["error"],
                    f"{name}_sent": sent, f"{name}_tau": tau, f"{name}_true": block_phase_true(tau),
                    f"{name}_estimate": estimate})
    out["jitter_ideal"] = study.ideal_signals(jittered, study.flat_streams(jittered), phase)["y_ideal"]
    np.savez(path, **out)
    return out


def flags(data, name, samples):
    width = int(data["width"])
    samples = np.clip(np.rint(samples), timing_corr.SAMPLE_MIN, timing_corr.SAMPLE_MAX)
    decided = study.detect_exact(samples, data["table"], width)
    keep = slice(width, len(decided) - 2 * width)
    return decided[keep] != data[f"{name}_sent"][keep]


def levels(data, name, decisions):
    symbols = data[f"{name}_sent"] if decisions == "true" else data[f"{name}_dec"]
    return 2 * np.asarray(symbols, dtype=np.int64) - 3


# least-squares taps

def fit_taps(data, taps, lead, decisions="true"):
    """g (float, 1/4 sample per UI per unit level) that brings the corrected
    jittered sample closest to the lane's sample at the ideal instant, with
    the true block phase."""
    matrix = decision_matrix(levels(data, "jitter", decisions), taps, lead).astype(float)
    features = matrix * (held_phase(data, "jitter", "true")[:, None] / 2 ** SLOPE_SHIFT)
    target = data["jitter_ideal"] - data["jitter_y"]
    width = int(data["width"])
    inner = slice(width, len(target) - 2 * width)
    taps_fit = np.linalg.lstsq(features[inner], target[inner], rcond=None)[0]
    peak = np.abs(data["jitter_tau"][inner]) >= study.PEAK_UI
    left = target[inner] - features[inner] @ taps_fit
    return taps_fit, float(np.sqrt(np.mean(left[peak] ** 2))), float(np.sqrt(np.mean(target[inner][peak] ** 2)))


def to_integer(taps):
    return np.clip(np.rint(taps), TAP_MIN, TAP_MAX).astype(np.int64)


# studies

def fit_case(ratio, build, symbols, spans, reach):
    """Least-squares taps for every span and every lead within reach of the middle."""
    data = prepare(ratio, build, symbols)
    result = {"ratio": ratio, "build": build, "noise_rms": float(data["noise"]), "fits": []}
    for taps in spans:
        middle = (taps - 1) // 2
        for lead in range(max(0, middle - reach), min(taps - 1, middle + reach) + 1):
            fitted, residual, before = fit_taps(data, taps, lead)
            slicer, residual_slicer, _ = fit_taps(data, taps, lead, "slicer")
            result["fits"].append({"taps": taps, "lead": lead, "g": fitted.tolist(), "residual": residual,
                                   "uncorrected": before, "g_slicer": slicer.tolist(),
                                   "residual_slicer": residual_slicer})
    return result


def variant(data, name, phase_kind, decisions, taps, lead, start=None, step=None, threshold=None):
    """Corrected stream of one run and its tap history when adapted."""
    matrix = decision_matrix(levels(data, name, decisions), len(taps) if start is None else len(start), lead)
    held = held_phase(data, name, phase_kind)
    if start is None:
        return correct(data[f"{name}_y"], held, matrix, taps), None, 0
    return adapt(data[f"{name}_y"], data[f"{name}_error"], held, data[f"{name}_{phase_kind}"], matrix, start, step,
                 threshold, int(data["width"]))


def nine_tap(data, name):
    """The lane as specified: the fitted nine-tap slope filter with the estimate."""
    samples = data[f"{name}_y"]
    derivative = np.rint(study.fir(samples.astype(float), dict(zip(range(-4, 5), timing_corr.DERIVATIVE))))
    product = data[f"{name}_estimate"] * derivative.astype(np.int64)
    return np.clip(samples + timing_corr.round_shift(product, timing_corr.CORR_SHIFT), timing_corr.SAMPLE_MIN,
                   timing_corr.SAMPLE_MAX)


def soft_levels(data, name):
    """Decided level plus the slicer error in level units, clipped to half a level step."""
    table = np.asarray(data["table"], dtype=float)
    spacing = float(np.mean(table[3] - table[0]) / 3)
    error = np.clip(data[f"{name}_error"] / spacing, -0.5, 0.5)
    return levels(data, name, "slicer") + 2 * error


def decision_case(ratio, build, symbols, taps, lead, fitted, seed=5):
    """Where the slicer's decisions lose: the estimate and the fitted taps
    with decisions from other sources, against the same without jitter."""
    data = prepare(ratio, build, symbols)
    taps_int = to_integer(fitted[f"{ratio} {build}"])
    width = int(data["width"])
    errors = {}
    rates = {}
    for name in ("clean", "jitter"):
        rng = np.random.default_rng(seed)
        samples, held, sent = data[f"{name}_y"], held_phase(data, name, "estimate"), data[f"{name}_sent"]
        true = decision_matrix(levels(data, name, "true"), taps, lead)
        slicer = decision_matrix(levels(data, name, "slicer"), taps, lead)

        def score(key, matrix):
            errors[(name, key)] = flags(data, name, correct(samples, held, matrix, taps_int))

        score("slicer", slicer)
        score("true", true)
        for rate in (0.002, 0.005, 0.01):
            wrong = rng.random(len(sent)) < rate
            step = np.where(sent == 0, 1, np.where(sent == 3, -1, rng.choice([-1, 1], len(sent))))
            score(f"true, {rate:.1%} random wrong", decision_matrix(2 * np.where(wrong, sent + step, sent) - 3,
                                                                    taps, lead))

        # decisions taken again on the corrected word
        current = correct(samples, held, slicer, taps_int)
        detected = study.detect_exact(current, data["table"], width)
        detected = np.where(detected < 0, sent, detected)
        rates[f"{name} detector"] = float(np.mean(detected != sent))
        score("detector on the corrected word", decision_matrix(2 * detected - 3, taps, lead))
        for passes in (2, 3):
            decided, _ = fe.slice_word(current, data["table"], 0)
            rates[f"{name} pass {passes}"] = float(np.mean(decided != sent))
            current = correct(samples, held, decision_matrix(2 * decided - 3, taps, lead), taps_int)
            errors[(name, f"slicer again, pass {passes}")] = flags(data, name, current)

        # one tap at a time
        for m in range(taps):
            mixed = true.copy()
            mixed[:, m] = slicer[:, m]
            score(f"slicer at a(k{lead - m:+d}) only", mixed)
        mixed = slicer.copy()
        mixed[:, lead - 1] = true[:, lead - 1]
        score("true at a(k+1) only", mixed)

        # soft levels, with a product per symbol
        soft = decision_matrix(soft_levels(data, name), taps, lead)
        mixed = slicer.astype(float)
        mixed[:, lead - 1] = soft[:, lead - 1]
        for key, matrix in (("soft levels", soft), ("soft level at a(k+1) only", mixed)):
            correction = np.rint(held * (matrix @ taps_int) / 2 ** SLOPE_SHIFT)
            errors[(name, key)] = flags(data, name, np.clip(samples + correction, timing_corr.SAMPLE_MIN,
                                                            timing_corr.SAMPLE_MAX))
    keys = [key for name, key in errors if name == "clean"]
    rows = {key: study.compare(errors[("clean", key)], errors[("jitter", key)]) for key in keys}
    rates.update({f"{name} slicer": float(np.mean(data[f"{name}_dec"] != data[f"{name}_sent"]))
                  for name in ("clean", "jitter")})
    return {"ratio": ratio, "build": build, "taps": taps, "lead": lead, "g": taps_int.tolist(),
            "decision_error_rates": rates, "rows": rows}


ROWS = ("a_true", "b_slicer", "c_estimate", "start_fixed", "d_adapted", "nine_tap")


def ratio_case(ratio, build, symbols, spans, step, threshold, rows_run=ROWS, gain=study.TC_GAIN):
    """Ratio with and without jitter for the variants (a) to (d) of every
    span. spans maps a span to (lead, fitted taps per channel and build, start taps)."""
    data = prepare(ratio, build, symbols, gain)
    result = {"ratio": ratio, "build": build, "noise_rms": float(data["noise"]),
              "lock": data["lock"].tolist(),
              "slicer_ser": [float(np.mean(data[f"{n}_dec"] != data[f"{n}_sent"])) for n in ("clean", "jitter")],
              "none": study.compare(flags(data, "clean", data["clean_y"]), flags(data, "jitter", data["jitter_y"])),
              "spans": {}}
    if "nine_tap" in rows_run:
        result["nine_tap"] = study.compare(flags(data, "clean", nine_tap(data, "clean")),
                                           flags(data, "jitter", nine_tap(data, "jitter")))
    for taps, (lead, fitted, start) in spans.items():
        fitted = to_integer(fitted[f"{ratio} {build}"])
        rows = {}
        cases = {"a_true": ("true", "true", fitted, None), "b_slicer": ("true", "slicer", fitted, None),
                 "c_estimate": ("estimate", "slicer", fitted, None),
                 "start_fixed": ("estimate", "slicer", np.asarray(start), None),
                 "d_adapted": ("estimate", "slicer", None, np.asarray(start))}
        for key, (phase_kind, decisions, fixed, first) in cases.items():
            if key not in rows_run:
                continue
            runs = {}
            for name in ("clean", "jitter"):
                runs[name] = variant(data, name, phase_kind, decisions, fixed, lead, first, step, threshold)
            rows[key] = study.compare(flags(data, "clean", runs["clean"][0]), flags(data, "jitter", runs["jitter"][0]))
            if first is not None:
                for name in ("clean", "jitter"):
                    history = runs[name][1]
                    rows[key][f"{name}_final"] = history[-1].tolist()
                    rows[key][f"{name}_wander"] = int(np.abs(history - np.asarray(first)).max())
                    rows[key][f"{name}_counted"] = runs[name][2]
                    settled = history[len(history) // 2:].mean(axis=0)
                    rows[key][f"{name}_quarter_off"] = float(np.abs(history[len(history) // 4] - settled).max())
                    rows[key][f"{name}_spread"] = float(history[len(history) // 2:].std(axis=0).max())
                    rows[key][f"{name}_history"] = history[::max(1, len(history) // 64)].tolist()
        result["spans"][taps] = {"lead": lead, "fitted": fitted.tolist(), "start": list(map(int, start)),
                                 "rows": rows}
    return result


def wander_case(ratio, build, symbols, taps, lead, start, step, threshold, gain=study.TC_GAIN):
    """How far the taps move from their start in a run without jitter."""
    run = study.closed_loop(ratio, build, NOISE[build][ratio], False, study.measure_cycles(build, symbols))
    streams = study.flat_streams(run)
    window = block_window(streams)
    phase = timing_corr.block_phase(window, gain)
    held = np.clip(gain * window, -timing_corr.PRODUCT_LIMIT, timing_corr.PRODUCT_LIMIT)
    matrix = decision_matrix(2 * streams["dec"] - 3, taps, lead)
    _, history, votes = adapt(streams["y"], streams["error"], held, phase, matrix, start, step, threshold,
                              run["width"])
    offsets = history - np.asarray(start)
    return {"ratio": ratio, "build": build, "symbols": len(streams["y"]), "counted": votes,
            "phase_rms": round(float(np.std(phase)), 2), "phase_largest": int(np.abs(phase).max()),
            "largest": int(np.abs(offsets).max()), "final": offsets[-1].tolist(),
            "lock": float(run["locked"][study.SETTLE_CYCLES:].mean())}


# reports

def choose_leads(fits):
    """Lead of each span whose largest excess over the case's smallest
    residual of any span and lead is smallest. The excess is taken against
    that floor rather than against the uncorrected residual, which would let
    the channel with the most noise decide."""
    chosen = {}
    for taps in sorted({f["taps"] for r in fits for f in r["fits"]}):
        worst = {}
        for result in fits:
            floor = min(fit["residual"] for fit in result["fits"])
            for fit in result["fits"]:
                if fit["taps"] == taps:
                    worst[fit["lead"]] = max(worst.get(fit["lead"], 0.0), fit["residual"] / floor)
        chosen[taps] = min(worst, key=worst.get)
    return chosen


def span_setting(fits, taps, lead):
    fitted = {}
    for result in fits:
        for fit in result["fits"]:
            if fit["taps"] == taps and fit["lead"] == lead:
                fitted[f"{result['ratio']} {result['build']}"] = fit["g"]
    start = to_integer(np.mean([to_integer(g) for g in fitted.values()], axis=0))
    return lead, fitted, start.tolist()


def print_fits(fits, chosen):
    for result in fits:
        print(f"{result['ratio']:.1f} {result['build']}: noise {result['noise_rms']:.3f}")
        for fit in result["fits"]:
            mark = "*" if chosen.get(fit["taps"]) == fit["lead"] else " "
            print(f" {mark}taps {fit['taps']:2d} lead {fit['lead']:2d} residual at peaks {fit['residual']:.3f} "
                  f"(slicer fit {fit['residual_slicer']:.3f}, uncorrected {fit['uncorrected']:.3f}) g "
                  + " ".join(f"{v:+.1f}" for v in fit["g"]))


def row(name, value, width=12):
    return (f"{name:{width}s} SER {value['ser_base']:.3e} -> {value['ser_test']:.3e} ratio {value['ratio']:.2f} "
            f"({value['ratio_low']:.2f} to {value['ratio_high']:.2f}) {'pass' if value['pass'] else 'FAIL'}")


def print_ratios(result):
    print(f"{result['ratio']:.1f} {result['build']}: noise {result['noise_rms']:.3f}, phase lock "
          f"{result['lock'][0]:.3f} / {result['lock'][1]:.3f}, slicer SER {result['slicer_ser'][0]:.2e} / "
          f"{result['slicer_ser'][1]:.2e}", flush=True)
    print("  " + row("none", result["none"]))
    if "nine_tap" in result:
        print("  " + row("nine_tap", result["nine_tap"]))
    for taps, span in result["spans"].items():
        print(f"  taps {taps} lead {span['lead']} fitted {span['fitted']} start {span['start']}")
        for key, value in span["rows"].items():
            line = "    " + row(key, value)
            if "jitter_final" in value:
                line += (f" final {value['jitter_final']} wander {value['clean_wander']} / "
                         f"{value['jitter_wander']}, at a quarter {value['jitter_quarter_off']:.1f} off the "
                         f"second half's mean, spread {value['jitter_spread']:.1f}")
            print(line)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("mode", choices=("fit", "ratio", "wander", "decisions"))
    parser.add_argument("--builds", nargs="+", default=["large", "small"], choices=list(NOISE))
    parser.add_argument("--ratios", nargs="+", type=float, default=list(study.RATIOS))
    parser.add_argument("--symbols", type=int, default=study.MEASURE_SYMBOLS)
    parser.add_argument("--spans", nargs="+", type=int, default=list(SPANS))
    parser.add_argument("--reach", type=int, default=2, help="leads tried on either side of the middle")
    parser.add_argument("--fits", type=pathlib.Path, help="fit results that set the lead, the fitted and start taps")
    parser.add_argument("--lead", type=int, help="lead instead of the best of the fits (one span)")
    parser.add_argument("--start", type=int, nargs="+", help="start taps instead of the mean of the fits (one span)")
    parser.add_argument("--step", type=int, default=STEP, help="step exponent of the slope taps")
    parser.add_argument("--threshold", type=int, default=THRESHOLD, help="|T| threshold, 1/1024 UI")
    parser.add_argument("--rows", nargs="+", default=list(ROWS), choices=ROWS)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", type=pathlib.Path, default=study.DEFAULT_OUT)
    args = parser.parse_args()

    cases = [(ratio, build) for build in args.builds for ratio in args.ratios]
    args.out.mkdir(parents=True, exist_ok=True)
    tag = f"{'_'.join(args.builds)}_{'_'.join(str(r) for r in args.ratios)}_{args.symbols}"
    if args.mode == "fit":
        with ProcessPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(fit_case, ratio, build, args.symbols, tuple(args.spans), args.reach)
                       for ratio, build in cases]
            fits = [future.result() for future in futures]
        print_fits(fits, choose_leads(fits))
        (args.out / f"slope_fit_{tag}.json").write_text(json.dumps(fits, indent=1) + "\n")
        return 0

    fits = json.loads(args.fits.read_text())
    chosen = choose_leads(fits)
    spans = {}
    for taps in args.spans:
        lead, fitted, start = span_setting(fits, taps, args.lead if args.lead is not None else chosen[taps])
        spans[taps] = (lead, fitted, args.start if args.start else start)
    if args.mode == "decisions":
        (taps, (lead, fitted, _)), = spans.items()
        with ProcessPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(decision_case, ratio, build, args.symbols, taps, lead, fitted)
                       for ratio, build in cases]
            results = []
            for future in futures:
                results.append(future.result())
                result = results[-1]
                print(f"{result['ratio']:.1f} {result['build']}: taps {taps} lead {lead} g {result['g']}, wrong "
                      "decisions " + ", ".join(f"{key} {value:.2e}" for key, value in
                                               result["decision_error_rates"].items()), flush=True)
                for key, value in result["rows"].items():
                    print("  " + row(key, value, 34))
        name = f"slope_decisions_{tag}_{taps}_{lead}.json"
    elif args.mode == "wander":
        (taps, (lead, _, start)), = spans.items()
        with ProcessPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(wander_case, ratio, build, args.symbols, taps, lead, start, args.step,
                                   args.threshold) for ratio, build in cases]
            results = [future.result() for future in futures]
        for result in results:
            print(" ".join(f"{key} {value}" for key, value in result.items()), flush=True)
        name = f"slope_wander_{tag}_{args.step}_{args.threshold}.json"
    else:
        with ProcessPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(ratio_case, ratio, build, args.symbols, spans, args.step, args.threshold,
                                   tuple(args.rows))
                       for ratio, build in cases]
            results = []
            for future in futures:
                results.append(future.result())
                print_ratios(results[-1])
        rows = "" if tuple(args.rows) == ROWS else "_" + "_".join(args.rows)
        name = f"slope_ratio_{tag}_{'_'.join(map(str, args.spans))}_{args.step}_{args.threshold}{rows}.json"
    (args.out / name).write_text(json.dumps(results, indent=1) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
