"""Codeword-lock losses after the first valid codeword, in the lane model.

Each run is a bring-up of bring_up_study (the bench's link for the seed,
hardware reset, the AUTO write, 2,400 cycles after the first valid codeword)
with every unit's output kept per cycle. Every ADC symbol s is placed by its
sampling instant t(s), as in timing_target3_auto_long, and the slicer and
detector decisions are compared with the transmitted symbols at the lag that
gives each the fewest errors after the first valid codeword. Every decoder
result that reaches the codeword lock is tied to its pair, so the symbol
errors of each codeword sit beside its flags and the lock counters.

Run as ``python -m dv.studies.cw_loss_study --seed 600 --seeds 50`` from the
repository root (``--help`` lists the options). ``--table`` prints the
tables of result files without running.
"""

import argparse
import json
import pathlib
import time
from concurrent.futures import ProcessPoolExecutor, as_completed

import numpy as np

from dv.model import cwlock
from dv.model import seq
from dv.studies import bring_up_study as bring_up

LAGS = range(-3, 4)
# decision delays in cycles and ADC symbols: slice word of cycle c is ADC
# word c-5 shifted by 4, det_o of cycle c is ADC word c-29 shifted by 12,
# result_i of cycle d belongs to the pair of cw_o in cycle d-9, which
# starts in ADC word d-43
SLICE_DELAY = (5, 4)
DET_DELAY = (29, 12)
RESULT_PAIR_DELAY = 43
BEFORE = 400
AFTER = 60
# a unit's value has moved when it leaves the range of its values over the
# 600 cycles from the first valid codeword by at least this much
MOVE_MARGIN = 1


class Probe(bring_up.BringUp):
    """A bring-up that keeps every unit's output of every cycle."""

    def __init__(self, *args, hold=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.kept = {name: [] for name in ("times", "dec", "det", "taps", "h0", "h1", "levels", "slopes",
                                           "swap", "tc_phase", "integ", "cw_state", "window_errors",
                                           "syndrome_run", "losses", "offset", "results")}
        n = self.top.SYMS
        self.blank_det = np.zeros(n, dtype=np.int8)
        if hold is not None:
            hold(self.model)

    def step(self, rst_n, apb=None):
        out = super().step(rst_n, apb)
        kept = self.kept
        kept["times"].append(np.asarray(self.channel.last_times, dtype=np.float64).copy())
        kept["dec"].append(np.asarray(out["dec"], dtype=np.int8))
        det = out.get("det")
        kept["det"].append(self.blank_det if det is None else np.asarray(det[0], dtype=np.int8))
        adapted = out["adapt"]
        kept["taps"].append(np.asarray(out["ffe"]["active"], dtype=np.int16))
        kept["h0"].append(int(adapted["h0"]))
        kept["h1"].append(int(adapted["h1"]))
        kept["levels"].append(tuple(int(v) for v in adapted["levels"]))
        kept["slopes"].append(tuple(int(v) for v in adapted["slopes"]))
        kept["swap"].append(int(bool(out["swap"])))
        kept["tc_phase"].append(np.asarray(out["votes"].phase, dtype=np.int16))
        kept["integ"].append(int(out["cdr"]["integ"]))
        if self.model.backend_on:
            status = self.model.cwlock.outputs()["status"]
            kept["cw_state"].append(status["state"])
            kept["window_errors"].append(status["window_errors"])
            kept["syndrome_run"].append(status["syndrome_run"])
            kept["losses"].append(status["loss_count"])
            kept["offset"].append(status["offset"])
            kept["results"].append([(int(r["valid"]), int(r["epoch"]), int(r["uncorrectable"]),
                                     int(r["syndrome_zero"]), int(r["corrected"]))
                                    for r in out.get("results", [])])
        else:
            for name, value in (("cw_state", 0), ("window_errors", 0), ("syndrome_run", 0), ("losses", 0),
                                ("offset", 0), ("results", [])):
                kept[name].append(value)
        return out


def placed_errors(decisions, delay, times, transmitted, first, last, n):
    """Per ADC symbol, whether the decision differs from the transmitted
    symbol, for the words decided in cycles first..last-1. Symbol s carries
    transmit symbol rint(t(s) - p) plus a lag, with p the median of t(s) - s
    over those words and the lag the one with the fewest errors."""
    cycles, shift = delay
    words = np.arange(first - cycles, last - cycles)
    sample_times = np.stack([times[w] for w in words])
    index = words[:, None] * n + np.arange(n)[None, :]
    p = float(np.median(sample_times - index))
    placed = np.rint(sample_times - p).astype(np.int64)
    placed = np.concatenate([np.full(shift, placed.ravel()[0] - shift), placed.ravel()])[:placed.size]
    # symbol of decision position i is ADC symbol w N + i - shift
    placed = placed.reshape(len(words), n)
    decided = np.stack([decisions[c] for c in range(first, last)]).astype(np.int64)
    low = int(placed.min()) + min(LAGS) - 1
    high = int(placed.max()) + max(LAGS) + 1
    levels = transmitted(low, high - low + 1)
    best = None
    for lag in LAGS:
        errors = decided != levels[placed + lag - low]
        if best is None or errors.sum() < best[1].sum():
            best = (lag, errors)
    # errors indexed by ADC symbol, from ADC symbol (first - cycles) N - shift
    return best[0], best[1].ravel(), (first - cycles) * n - shift, p


def codeword_errors(errors, base, start, n):
    """Symbol errors of codewords A and B of the pair starting at ADC symbol start."""
    span = errors[start - base:start - base + cwlock.PAIR_SYMS]
    if start < base or len(span) < cwlock.PAIR_SYMS:
        return None
    return int(span[0::2].sum()), int(span[1::2].sum())


def analyse(run, start, found):
    kept = run.kept
    n = run.top.SYMS
    end = len(run.records)
    result = {}
    if found is None:
        return result
    transmitted = run.channel.transmitted
    lo = found - 40
    slice_lag, slice_err, slice_base, p_slice = placed_errors(kept["dec"], SLICE_DELAY, kept["times"],
                                                              transmitted, lo, end, n)
    det_lag, det_err, det_base, p_det = placed_errors(kept["det"], DET_DELAY, kept["times"], transmitted,
                                                      lo, end, n)
    result.update(slice_lag=slice_lag, det_lag=det_lag, grid_phase=p_slice)
    after = slice(found - lo, found - lo + bring_up.AFTER_VALID)
    slice_words = slice_err.reshape(-1, n)
    det_words = det_err.reshape(-1, n)
    result["slice_ser"] = float(slice_words[after].mean())
    result["det_ser"] = float(det_words[after].mean())

    # every result counted by the lock from the first valid codeword on
    codewords = []
    for d in range(found - 60, end):
        results = kept["results"][d]
        if not results:
            continue
        pair_word = d - RESULT_PAIR_DELAY
        pair_start = pair_word * n + kept["offset"][d] % n
        counts = codeword_errors(det_err, det_base, pair_start, n)
        slice_counts = codeword_errors(slice_err, slice_base, pair_start, n)
        for lane, (valid, epoch, uncorrectable, zero, corrected) in enumerate(results):
            if not valid:
                continue
            codewords.append({"cycle": d, "lane": lane, "uncorrectable": uncorrectable, "zero": zero,
                              "corrected": corrected,
                              "det": None if counts is None else counts[lane],
                              "slice": None if slice_counts is None else slice_counts[lane],
                              "state": kept["cw_state"][d]})
    result["codewords_checked"] = len(codewords)

    # the tie of results to pairs: an uncorrectable codeword needs three
    # or more bit errors, so it must show at least two symbol errors
    tied = [c for c in codewords if c["det"] is not None and c["cycle"] >= found]
    result["uncorrectable_det_errors"] = sorted({c["det"] for c in tied if c["uncorrectable"]})
    result["zero_syndrome_with_det_errors"] = sum(1 for c in tied if c["zero"] and c["det"])
    result["det_errors_per_codeword"] = np.bincount([c["det"] for c in tied], minlength=1).tolist()

    # lock counters over the measured cycles
    measured = [c for c in tied if c["cycle"] < found + bring_up.AFTER_VALID]
    flags = np.array([c["uncorrectable"] for c in measured], dtype=np.int64)
    windows = np.convolve(flags, np.ones(cwlock.WINDOW, dtype=np.int64))[:len(flags)] if len(flags) else flags
    result["uncorrectable"] = int(flags.sum())
    result["codewords"] = len(flags)
    result["window_max"] = int(windows.max()) if len(windows) else 0
    result["window_hist"] = np.bincount(windows, minlength=cwlock.WINDOW_LIMIT + 1).tolist() if len(windows) else []
    nonzero = np.array([0 if c["zero"] else 1 for c in measured], dtype=np.int64)
    run_length, longest = 0, 0
    for flag in nonzero:
        run_length = run_length + 1 if flag else 0
        longest = max(longest, run_length)
    result["syndrome_run_max"] = longest

    # losses of codeword lock
    losses = [c for c in range(found, end) if kept["losses"][c] > kept["losses"][c - 1]]
    result["losses"] = []
    for loss in losses:
        result["losses"].append(describe_loss(run, kept, loss, start, found, codewords, slice_words, det_words,
                                              lo, n))
    return result


def describe_loss(run, kept, loss, start, found, codewords, slice_words, det_words, lo, n):
    """The cycle, the step, the phase and every unit's values around one loss
    (the cycle from which the lock shows the loss)."""
    trace = run.trace
    first = max(loss - BEFORE, lo + 1)
    last = min(loss + AFTER, len(run.records))
    cycles = range(first, last)
    entry = {"cycle_after_auto": loss - start, "cycle_after_valid": loss - found,
             "step": seq.STEP_NAMES[trace[loss][0]], "phase": trace[loss][4],
             "phase_min_max_before": [min(t[4] for t in trace[first:loss]), max(t[4] for t in trace[first:loss])],
             "window_errors": kept["window_errors"][loss - 1], "syndrome_run": kept["syndrome_run"][loss - 1]}
    entry["rule"] = ("uncorrectable" if kept["window_errors"][loss - 1] >= cwlock.WINDOW_LIMIT - 1
                     else "syndrome" if kept["syndrome_run"][loss - 1] >= cwlock.RUN_LIMIT - 1 else "both?")
    near = [c for c in codewords if loss - 48 <= c["cycle"] < loss + 2]
    entry["codewords"] = [[c["cycle"] - loss, c["lane"], c["uncorrectable"], c["zero"], c["corrected"], c["det"],
                           c["slice"], c["state"]] for c in near]

    # per-cycle series from first to last, cycles relative to the loss; the
    # error counts are those of ADC word c, the unit values those of cycle c
    series = {"cycle": [c - loss for c in cycles],
              "slice_errors": [word_errors(slice_words, c + SLICE_DELAY[0] - lo) for c in cycles],
              "det_errors": [word_errors(det_words, c + DET_DELAY[0] - lo) for c in cycles],
              "phase": [round(trace[c][4], 4) for c in cycles],
              "code": [trace[c][3] for c in cycles],
              "phase_lock": [trace[c][1] for c in cycles], "eye_lock": [trace[c][2] for c in cycles],
              "h0": [kept["h0"][c] for c in cycles], "h1": [kept["h1"][c] for c in cycles],
              "levels": [kept["levels"][c] for c in cycles], "slopes": [kept["slopes"][c] for c in cycles],
              "taps": [kept["taps"][c][:12].tolist() for c in cycles],
              "swap": [kept["swap"][c] for c in cycles],
              "tc_phase": [kept["tc_phase"][c].tolist() for c in cycles],
              "integ": [kept["integ"][c] for c in cycles],
              "window_errors": [kept["window_errors"][c] for c in cycles],
              "syndrome_run": [kept["syndrome_run"][c] for c in cycles],
              "cw_state": [kept["cw_state"][c] for c in cycles]}
    entry["series"] = series

    # first cycle before the loss at which each unit leaves its settled range
    reference = range(found, min(found + 600, loss - BEFORE // 2))
    moved = {}
    for name, pick in (("h0", lambda c: [kept["h0"][c]]), ("h1", lambda c: [kept["h1"][c]]),
                       ("levels", lambda c: list(kept["levels"][c])), ("slopes", lambda c: list(kept["slopes"][c])),
                       ("taps", lambda c: kept["taps"][c].tolist())):
        if len(reference) < 50:
            moved[name] = None
            continue
        values = np.array([pick(c) for c in reference])
        low, high = values.min(axis=0) - MOVE_MARGIN, values.max(axis=0) + MOVE_MARGIN
        out = [c for c in range(first, loss + 1) if np.any((np.array(pick(c)) < low) | (np.array(pick(c)) > high))]
        moved[name] = None if not out else out[0] - loss
    entry["left_settled_range"] = moved
    entry["swaps_before"] = sum(kept["swap"][c] for c in range(found, loss))
    return entry


def word_errors(words, index):
    return int(words[index].sum()) if 0 <= index < len(words) else None


def job(args):
    build, ratio, seed, noise, jitter = args
    began = time.process_time()
    run = Probe(build, ratio, seed, noise, jitter)
    start, found = run.execute()
    final = run.model.seq.snapshot(run.model._manual(), run.model.los.outputs())
    restarts = {name: count for name, count in zip(bring_up.CAUSE_NAMES, final["restarts"][1:]) if count}
    result = {"build": build, "ratio": ratio, "seed": seed, "noise": noise, "jitter": jitter,
              "first_valid": None if found is None else found - start, "restarts": restarts,
              "final_step": seq.STEP_NAMES[final["step"]]}
    restart_cycles = [i - start for i in range(start + 1, len(run.trace))
                      if run.trace[i][0] != run.trace[i - 1][0] and run.trace[i - 1][0] == seq.DATA_VALID]
    result["left_data_valid"] = restart_cycles
    result["phase_end"] = float(np.median([item[4] for item in run.trace[-1024:]]))
    result.update(analyse(run, start, found))
    result["cpu_seconds"] = round(time.process_time() - began, 1)
    return result


def summary(result):
    losses = ", ".join(f"cycle {e['cycle_after_valid']} after valid ({e['step']}, phase {e['phase']:+.3f}, "
                       f"{e['rule']})" for e in result.get("losses", []))
    return (f"{result['build']} {result['ratio']} seed {result['seed']} "
            f"{'jitter' if result['jitter'] else 'no jitter'}: first valid {result['first_valid']}, restarts "
            f"{result['restarts']}, slicer SER {result.get('slice_ser', float('nan')):.2e}, detector SER "
            f"{result.get('det_ser', float('nan')):.2e}, uncorrectable {result.get('uncorrectable')} of "
            f"{result.get('codewords')}, window max {result.get('window_max')}, syndrome run max "
            f"{result.get('syndrome_run_max')}, losses: {losses or 'none'}, {result['cpu_seconds']} CPU-s")


def print_table(results):
    cases = {}
    for result in results:
        cases.setdefault((result["build"], result["ratio"], result["jitter"]), []).append(result)
    for (build, ratio, jitter), runs in sorted(cases.items()):
        valid = [r for r in runs if r["first_valid"] is not None]
        lost = [r for r in valid if r["losses"]]
        codewords = sum(r["codewords"] for r in valid)
        uncorrectable = sum(r["uncorrectable"] for r in valid)
        hist = np.zeros(cwlock.WINDOW + 1, dtype=np.int64)
        for r in valid:
            hist[:len(r["window_hist"])] += r["window_hist"]
        print(f"{build} {ratio} {'jitter' if jitter else 'no jitter'}: {len(runs)} runs, {len(valid)} with a valid "
              f"codeword, {len(lost)} with a loss after it ({sum(len(r['losses']) for r in lost)} losses), "
              f"uncorrectable {uncorrectable} of {codewords} ({uncorrectable / max(codewords, 1):.2e}), "
              f"slicer SER {np.mean([r['slice_ser'] for r in valid]):.2e}, detector SER "
              f"{np.mean([r['det_ser'] for r in valid]):.2e}")
        print(f"  window sums (codewords with that many uncorrectable in the last 64): "
              f"{ {k: int(v) for k, v in enumerate(hist) if v} }")
        print(f"  largest window per run: {sorted(r['window_max'] for r in valid)}")
        for r in lost:
            for e in r["losses"]:
                print(f"  seed {r['seed']}: cycle {e['cycle_after_valid']} after valid, {e['step']}, phase "
                      f"{e['phase']:+.3f} UI, rule {e['rule']}, window {e['window_errors']}, syndrome run "
                      f"{e['syndrome_run']}, left settled range {e['left_settled_range']}, swaps {e['swaps_before']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--builds", default="large")
    parser.add_argument("--ratios", default="0.7")
    parser.add_argument("--seed", type=int, default=600)
    parser.add_argument("--seeds", type=int, default=50)
    parser.add_argument("--list", help="seeds to run, comma separated, instead of --seed and --seeds")
    parser.add_argument("--noise", type=float, help="LSB rms, default the 1e-3 point of the build and channel")
    parser.add_argument("--no-jitter", action="store_true")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/studies/cw_loss_study.json")
    parser.add_argument("--table", nargs="*", help="only print the table of these result files")
    args = parser.parse_args()
    if args.table:
        print_table([r for name in args.table for r in json.loads(pathlib.Path(name).read_text())])
        return

    seeds = [int(s) for s in args.list.split(",")] if args.list else range(args.seed, args.seed + args.seeds)
    jobs = [(build, float(ratio), seed, args.noise or bring_up.TARGET_NOISE[build][float(ratio)],
             not args.no_jitter) for seed in seeds for build in args.builds.split(",")
            for ratio in args.ratios.split(",")]
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    results = []
    with ProcessPoolExecutor(args.jobs) as pool:
        for future in as_completed([pool.submit(job, item) for item in jobs]):
            result = future.result()
            print(summary(result), flush=True)
            results.append(result)
            out.write_text(json.dumps(results, default=int))
    print_table(results)


if __name__ == "__main__":
    main()
