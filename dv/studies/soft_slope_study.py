"""Model study of target 3 with soft look-ahead decisions in the decision-directed slope."""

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
from dv.studies import slope_study as slope

TAPS = timing_corr.SLOPE_TAPS
LEAD = timing_corr.SLOPE_LEAD
BACK = TAPS - 1 - LEAD
CASES = ("b_slicer", "c_estimate", "start_held", "d_adapted")


# decision rules

def parse_rule(text):
    """hard, two_pass, oracle, or kind:E:scope with kind toward or erase and
    scope all, after (the decisions after the symbol) or next (the next
    decision alone)."""
    if text in ("hard", "two_pass", "oracle"):
        return {"name": text, "kind": text}
    kind, margin, scope = text.split(":")
    if kind not in ("toward", "erase") or scope not in ("all", "after", "next"):
        raise ValueError(f"unknown rule {text}")
    return {"name": text, "kind": kind, "margin": int(margin), "scope": scope}


def soft_levels(level, error, kind, margin):
    """Levels with the decisions near a threshold moved to it (toward) or to 0 (erase).

    A decision is near a threshold when its slicer error points at one and
    is at least margin in magnitude. An outer level whose error points
    outward is far from every threshold and stays."""
    target = level + np.where(error >= 0, 1, -1)
    near = (np.abs(error) >= margin) & (np.abs(target) <= 2)
    return np.where(near, target if kind == "toward" else 0, level)


def rule_matrix(rule, level, error, sent):
    """Level of a(k + LEAD - m) for every symbol k and tap m under a rule.

    The oracle is the best case of the rule toward the threshold. It moves
    exactly the wrong decisions, each to the middle of its level and the
    sent one, and needs the sent symbols."""
    hard = slope.decision_matrix(level, TAPS, LEAD)
    if rule["kind"] in ("hard", "two_pass"):
        return hard
    if rule["kind"] == "oracle":
        return slope.decision_matrix(np.where(level != sent, (level + sent) // 2, level), TAPS, LEAD)
    soft = slope.decision_matrix(soft_levels(level, error, rule["kind"], rule["margin"]), TAPS, LEAD)
    if rule["scope"] == "after":
        soft[:, LEAD:] = hard[:, LEAD:]
    elif rule["scope"] == "next":
        soft[:, :LEAD - 1] = hard[:, :LEAD - 1]
        soft[:, LEAD:] = hard[:, LEAD:]
    return soft


def second_pass(samples, held, level, first_pass, table, first, carry, taps):
    """Correction with the decisions of the slicer taken again on the first
    pass, for the symbols first onward of a stream part. The decisions on
    either side of the part stay those of the first slicer."""
    decided, _ = fe.slice_word(first_pass, table, carry)
    stop = first + len(decided)
    low = max(first - BACK, 0)
    window = level[low:stop + LEAD].copy()
    window[first - low:first - low + len(decided)] = 2 * decided - 3
    matrix = slope.decision_matrix(window, TAPS, LEAD)[first - low:first - low + len(decided)]
    return slope.correct(samples, held, matrix, taps), int(decided[-1])


# one case

def truncate(data, symbols):
    """The first symbols of every stream, in whole words."""
    width = int(data["width"])
    length = len(data["jitter_y"])
    keep = min(length, symbols // width * width)
    return {key: (value[:keep] if value.ndim == 1 and len(value) == length else value) for key, value in data.items()}


def run_rule(data, name, rule, case, fitted, start, step, threshold):
    """Corrected stream of one run under a rule in one case."""
    samples = data[f"{name}_y"]
    level = slope.levels(data, name, "slicer")
    error = data[f"{name}_error"]
    matrix = rule_matrix(rule, level, error, slope.levels(data, name, "true"))
    held = slope.held_phase(data, name, "true" if case == "b_slicer" else "estimate")
    table = data["table"]
    taps = {"b_slicer": fitted, "c_estimate": fitted, "start_held": start}.get(case)

    if case != "d_adapted":
        corrected = slope.correct(samples, held, matrix, taps)
        if rule["kind"] == "two_pass":
            corrected, _ = second_pass(samples, held, level, corrected, table, 0, 0, taps)
        return corrected, None

    corrector = None
    if rule["kind"] != "hard":
        carry = [0]

        def corrector(part, taps_now):
            corrected = slope.correct(samples[part], held[part], matrix[part], taps_now)
            if rule["kind"] != "two_pass":
                return corrected
            corrected, carry[0] = second_pass(samples[part], held[part], level, corrected, table, part.start,
                                              carry[0], taps_now)
            return corrected

    hard = slope.decision_matrix(level, TAPS, LEAD)
    out, history, counted = slope.adapt(samples, error, held, data[f"{name}_estimate"], hard, start, step,
                                        threshold, int(data["width"]), corrector)
    return out, {"final": history[-1].tolist(), "counted": counted}


def study_case(ratio, build, symbols, rules, cases, start, step, threshold):
    data = slope.prepare(ratio, build, study.MEASURE_SYMBOLS)
    fitted = slope.to_integer(slope.fit_taps(data, TAPS, LEAD)[0])
    data = truncate(data, symbols)
    spacing = np.diff(np.asarray(data["table"], dtype=float), axis=0).mean() / 2
    result = {"ratio": ratio, "build": build, "symbols": len(data["jitter_y"]), "fitted": fitted.tolist(),
              "start": list(start), "half_spacing": float(spacing), "noise_rms": float(data["noise"]),
              "lock": data["lock"].tolist(), "wrong": {}, "rows": {}}
    for name in ("clean", "jitter"):
        result["wrong"][name] = float(np.mean(data[f"{name}_dec"] != data[f"{name}_sent"]))
    for text in rules:
        rule = parse_rule(text)
        rows = {}
        for case in cases:
            runs = {name: run_rule(data, name, rule, case, fitted, np.asarray(start), step, threshold)
                    for name in ("clean", "jitter")}
            rows[case] = study.compare(slope.flags(data, "clean", runs["clean"][0]),
                                       slope.flags(data, "jitter", runs["jitter"][0]))
            if runs["jitter"][1] is not None:
                rows[case]["final"] = runs["jitter"][1]["final"]
                rows[case]["counted"] = runs["jitter"][1]["counted"]
        if rule["kind"] in ("toward", "erase"):
            level = slope.levels(data, "jitter", "slicer")
            moved = soft_levels(level, data["jitter_error"], rule["kind"], rule["margin"]) != level
            wrong = data["jitter_dec"] != data["jitter_sent"]
            rows["moved"] = float(moved.mean())
            rows["wrong_moved"] = float((moved & wrong).sum() / max(1, wrong.sum()))
        result["rows"][text] = rows
        print_rule(ratio, build, text, rows)
    return result


# reports

def print_rule(ratio, build, text, rows):
    line = f"{ratio:.1f} {build} {text:16s}"
    for case in CASES:
        if case in rows:
            value = rows[case]
            line += f" {case} {value['ratio']:.2f} ({value['ratio_low']:.2f} to {value['ratio_high']:.2f})"
    if "moved" in rows:
        line += f" moved {rows['moved']:.3f} of which wrong {rows['wrong_moved']:.2f} of the wrong"
    print(line, flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--builds", nargs="+", default=["large", "small"], choices=list(slope.NOISE))
    parser.add_argument("--ratios", nargs="+", type=float, default=list(study.RATIOS))
    parser.add_argument("--symbols", type=int, default=study.MEASURE_SYMBOLS,
                        help="symbols measured, the first of the streams of 3e6 symbols")
    parser.add_argument("--rules", nargs="+", default=["hard"],
                        help="hard, two_pass, oracle, or toward:E:scope and erase:E:scope, scope all, after or next")
    parser.add_argument("--cases", nargs="+", default=list(CASES), choices=CASES)
    parser.add_argument("--start", type=int, nargs=TAPS, default=list(adapt_model.SLOPE_RESET))
    parser.add_argument("--step", type=int, default=slope.STEP)
    parser.add_argument("--threshold", type=int, default=slope.THRESHOLD)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--tag", default="", help="added to the name of the result file")
    parser.add_argument("--out", type=pathlib.Path, default=study.DEFAULT_OUT)
    args = parser.parse_args()

    for text in args.rules:
        parse_rule(text)
    cases = [(ratio, build) for build in args.builds for ratio in args.ratios]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(study_case, ratio, build, args.symbols, args.rules, args.cases, args.start,
                               args.step, args.threshold) for ratio, build in cases]
        results = [future.result() for future in futures]
    args.out.mkdir(parents=True, exist_ok=True)
    name = (f"soft_slope_{'_'.join(args.builds)}_{'_'.join(str(r) for r in args.ratios)}_{args.symbols}"
            f"{'_' + args.tag if args.tag else ''}.json")
    (args.out / name).write_text(json.dumps(results, indent=1) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
