"""Codeword-lock losses after the first valid codeword, in the lane model.

Each run is a bring-up of bring_up_study (the bench's link for the seed,
hardware reset, the AUTO write, 2,400 cycles after the first valid codeword)
with every unit's output kept per cycle. Every ADC symbol s is placed by its
sampling instant t(s), as in timing_target3_auto_post07_long, and the slicer and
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

import numpy as np

from dv.model import adapt
from dv.model import cwlock
from dv.model import frontend as fe
from dv.model import mlsd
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


class DeadZoneAdapt(adapt.AdaptModel):
    """Adaptation with a dead zone on the tap totals: a total smaller in
    magnitude than dead_zone is taken as 0."""

    dead_zone = 0

    def tap_votes(self):
        votes = super().tap_votes()
        return np.where(np.abs(votes) >= self.dead_zone, votes, 0)


def variant_fields(variant):
    """Register writes made before AUTO, and the dead zone of the tap totals."""
    fields, dead_zone = {}, 0
    reset_step = adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_STEP][1]
    for item in variant.split("+"):
        name, _, value = item.rpartition("-")
        if item == "reset":
            continue
        if name == "tap-step":
            fields[adapt.ADDR_ADAPT_STEP] = (fields.get(adapt.ADDR_ADAPT_STEP, reset_step) & ~0xF) | int(value)
        elif name == "tap-lock-step":
            fields[adapt.ADDR_ADAPT_STEP] = ((fields.get(adapt.ADDR_ADAPT_STEP, reset_step)
                                              & ~(0xF << adapt.TAPS_LOCK_SHIFT))
                                             | int(value) << adapt.TAPS_LOCK_SHIFT)
        elif name == "tap-dead-zone":
            dead_zone = int(value)
        elif name == "window-limit":
            fields["window_limit"] = int(value)
        else:
            raise ValueError(f"unknown variant {item}")
    return fields, dead_zone


class Probe(bring_up.BringUp):
    """A bring-up that keeps every unit's output of every cycle."""

    def __init__(self, *args, hold=None, variant="reset", **kwargs):
        super().__init__(*args, **kwargs)
        self.fields, dead_zone = variant_fields(variant)
        if dead_zone:
            self.model.adapt.__class__ = DeadZoneAdapt
            self.model.adapt.dead_zone = dead_zone
        if "window_limit" in self.fields:
            cwlock.WINDOW_LIMIT = self.fields.pop("window_limit")
        self.kept = {name: [] for name in ("times", "dec", "det", "taps", "h0", "h1", "levels", "slopes",
                                           "swap", "tc_phase", "integ", "cw_state", "window_errors",
                                           "syndrome_run", "losses", "offset", "results", "eq", "det_in", "cap",
                                           "offsets", "gains")}
        n = self.top.SYMS
        self.blank_det = np.zeros(n, dtype=np.int8)
        if hold is not None:
            hold(self.model)

    def execute(self):
        # the writes take the place of settle cycles, so AUTO lands in the same cycle
        writes = list(self.fields.items())
        settle = bring_up.SETTLE_CYCLES + bring_up.LEAD_CYCLES - 1
        assert len(writes) <= settle - 1
        original = self.step
        queue = [None] * (settle - len(writes) - 1) + writes + [None]
        calls = {"count": 0}

        def step(rst_n, apb=None):
            calls["count"] += 1
            index = calls["count"] - bring_up.RESET_CYCLES - 1
            if rst_n and apb is None and 0 <= index < len(queue) and queue[index] is not None:
                addr, value = queue[index]
                out = original(1, {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr, "pwdata": value,
                                   "pstrb": 0xF})
                assert not out["pslverr"], f"write {addr:#x} refused"
                return out
            return original(rst_n, apb)

        self.step = step
        try:
            return super().execute()
        finally:
            self.step = original

    def step(self, rst_n, apb=None):
        out = super().step(rst_n, apb)
        kept = self.kept
        kept["times"].append(np.asarray(self.channel.last_times, dtype=np.float64).copy())
        kept["dec"].append(np.asarray(out["dec"], dtype=np.int8))
        kept["eq"].append(np.asarray(out["eq"], dtype=np.int16))
        kept["cap"].append(np.asarray(out["cap"], dtype=np.int16))
        kept["offsets"].append(np.asarray(out["adapt"]["offsets"], dtype=np.int16))
        kept["gains"].append(np.asarray(out["adapt"]["gains"], dtype=np.int16))
        kept["det_in"].append(np.asarray(out["det_in"], dtype=np.int16))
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
    # the whole UI of p stays in the placement, so a lane that rotated
    # before the first valid codeword still falls within LAGS
    p = float(np.median(sample_times - index))
    p -= np.rint(p)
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

    # spans of constant FFE taps (ADC word w is equalized with the taps of
    # cycle w+2), and their slicer and detector error rates
    spans = []
    first_word = found
    for w in range(found + 1, found + bring_up.AFTER_VALID - 40):
        if not np.array_equal(kept["taps"][w + 2], kept["taps"][w + 1]) or w == found + bring_up.AFTER_VALID - 41:
            words = range(first_word, w)
            if len(words) >= 16:
                spans.append([first_word - found, len(words),
                              float(np.mean([slice_words[v + SLICE_DELAY[0] - lo].mean() for v in words])),
                              float(np.mean([det_words[v + DET_DELAY[0] - lo].mean() for v in words]))])
            first_word = w
    result["spans"] = len(spans)
    result["worst_spans"] = sorted(spans, key=lambda item: -item[3])[:3]
    result["spans_det_above_1e-2"] = sum(1 for item in spans if item[3] > 1e-2)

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
    flagged = sum(r[0] and r[2] for r in kept["results"][loss - 1])
    entry["rule"] = ("uncorrectable" if kept["window_errors"][loss - 1] + flagged >= cwlock.WINDOW_LIMIT
                     else "syndrome")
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


def table_of(kept, cycle):
    """Expected values on the target's output in a cycle, from the estimates
    and levels of the cycle before (avr_target registers them)."""
    return fe.target_table(fe.DetConfig(h0=kept["h0"][cycle - 1], h1=kept["h1"][cycle - 1],
                                        levels=kept["levels"][cycle - 1]))


def replay(run, start, found, loss, reference):
    """Slicer and detector errors per ADC word around a loss, decided again
    from the kept equalized and corrected words: as run, with the expected
    values of cycle reference instead of the running ones, and with the
    uncorrected words in place of the corrected ones."""
    kept = run.kept
    n = run.top.SYMS
    transmitted = run.channel.transmitted
    lo = found - 40
    end = len(run.records)
    slice_lag, slice_err, slice_base, _ = placed_errors(kept["dec"], SLICE_DELAY, kept["times"], transmitted,
                                                        lo, end, n)
    words = range(max(loss - BEFORE, lo + 40), min(loss + 10, end - 40))
    fixed = table_of(kept, reference)
    sent = {}

    def truth(word, shift):
        # transmit symbols of the decisions of one word, placed as in placed_errors
        times = np.concatenate([kept["times"][word - 1], kept["times"][word]])
        index = (word - 1) * n + np.arange(2 * n)
        p = sent.setdefault("p", float(np.median(np.stack([kept["times"][w] for w in range(found, end - 40)])
                                                 - (np.arange(found, end - 40)[:, None] * n + np.arange(n)))))
        p -= np.rint(p)
        placed = np.rint(times - p).astype(np.int64)[n - shift:2 * n - shift]
        low = int(placed.min()) - 4
        return transmitted(low + slice_lag, int(placed.max()) - low + 8)[placed - low]

    # equalized words again, from the kept capture words (ADC word w in
    # cycle w+2) with the taps of that cycle or of the reference cycle
    taps = fe.BUILDS[run.build]["taps"]

    def equalized(word, coef):
        history = np.concatenate([kept["cap"][word + 1][-(taps - 1):], kept["cap"][word + 2]]).astype(np.int64)
        return fe.saturate((fe.equalize(history, coef.astype(np.int64), n, taps) + 32) >> 6, -128, 127)

    reference_taps = kept["taps"][reference]
    rows = []
    for word in words:
        sym = truth(word, SLICE_DELAY[1])
        carry = int(kept["dec"][word + SLICE_DELAY[0] - 1][-1])
        eq = kept["eq"][word + 4].astype(np.int64)
        if not np.array_equal(equalized(word, kept["taps"][word + 2]), eq):
            raise RuntimeError(f"equalized word {word} not rebuilt from the capture words")
        actual = int(np.count_nonzero(kept["dec"][word + SLICE_DELAY[0]] != sym))
        other = int(np.count_nonzero(fe.slice_word(eq, fixed, carry)[0] != sym))
        held_taps = int(np.count_nonzero(fe.slice_word(equalized(word, reference_taps), table_of(kept, word + 4),
                                                       carry)[0] != sym))
        rows.append([word - loss, actual, other, held_taps])

    # detector: input word of cycle c is ADC word c-10, decided word j holds
    # ADC symbols jN + i - 12
    cycles = [word + 10 for word in words]
    det_rows = []
    corrected = np.stack([kept["det_in"][c] for c in cycles]).astype(np.int64)
    corrected_before = np.stack([kept["det_in"][c - 1] for c in cycles]).astype(np.int64)
    plain = np.stack([kept["eq"][c - 6] for c in cycles]).astype(np.int64)
    plain_before = np.stack([kept["eq"][c - 7] for c in cycles]).astype(np.int64)
    running = np.stack([table_of(kept, c) for c in cycles])
    held = np.repeat(fixed[None], len(cycles), axis=0)
    shift = np.full(len(cycles), 2)
    blocks = n // 16
    cases = {"actual": (corrected, corrected_before, running), "reference_table": (corrected, corrected_before, held),
             "uncorrected": (plain, plain_before, running), "uncorrected_reference_table": (plain, plain_before, held)}
    decided = {name: mlsd.decide_words(w, b, t, shift, blocks)[0] for name, (w, b, t) in cases.items()}
    for k, word in enumerate(words):
        sym = truth(word, DET_DELAY[1])
        det_rows.append([word - loss] + [int(np.count_nonzero(decided[name][k] != sym)) for name in cases]
                        + [int(np.count_nonzero(kept["det"][word + DET_DELAY[0]] != sym))])
    return {"reference_cycle": reference - loss, "slicer": rows, "detector_cases": list(cases) + ["kept"],
            "detector": det_rows}


def word_errors(words, index):
    return int(words[index].sum()) if 0 <= index < len(words) else None


def job(args):
    build, ratio, seed, noise, jitter, variant = args
    began = time.process_time()
    run = Probe(build, ratio, seed, noise, jitter, variant=variant)
    start, found = run.execute()
    final = run.model.seq.snapshot(run.model._manual(), run.model.los.outputs())
    restarts = {name: count for name, count in zip(bring_up.CAUSE_NAMES, final["restarts"][1:]) if count}
    result = {"build": build, "ratio": ratio, "seed": seed, "noise": noise, "jitter": jitter, "variant": variant,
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
        print(f"variant {sorted({r.get('variant', 'reset') for r in runs})}, first valid from "
              f"{min((r['first_valid'] for r in runs if r['first_valid'] is not None), default=None)} to "
              f"{max((r['first_valid'] for r in runs if r['first_valid'] is not None), default=None)} cycles after "
              f"AUTO, restarts before it in {sum(1 for r in runs if r['restarts'] and not r.get('losses'))} runs")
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
    parser.add_argument("--variant", default="reset",
                        help="reset, or items joined by +: tap-step-S (ADAPT_STEP.TAPS written before AUTO), "
                             "tap-lock-step-S (ADAPT_STEP.TAPS_LOCK written before AUTO), tap-dead-zone-Z (tap totals below Z taken as 0), window-limit-K (loss at K "
                             "uncorrectable in 64)")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/studies/cw_loss_study.json")
    parser.add_argument("--table", nargs="*", help="only print the table of these result files")
    parser.add_argument("--replay", type=int, help="cycles before each loss whose expected values to replay with")
    args = parser.parse_args()
    if args.table:
        print_table([r for name in args.table for r in json.loads(pathlib.Path(name).read_text())])
        return

    seeds = [int(s) for s in args.list.split(",")] if args.list else range(args.seed, args.seed + args.seeds)
    if args.replay:
        for seed in seeds:
            build = args.builds.split(",")[0]
            ratio = float(args.ratios.split(",")[0])
            run = Probe(build, ratio, seed, args.noise or bring_up.TARGET_NOISE[build][ratio], not args.no_jitter,
                        variant=args.variant)
            start, found = run.execute()
            losses = [c for c in range(found, len(run.records)) if run.kept["losses"][c] > run.kept["losses"][c - 1]]
            for loss in losses:
                result = replay(run, start, found, loss, loss - args.replay)
                print(f"seed {seed}, loss {loss - found} cycles after the first valid codeword, expected values "
                      f"of cycle {result['reference_cycle']}")
                print("  ADC word, slicer errors as run, with those expected values, with those FFE taps")
                print("  " + " ".join(f"{row[0]}:{'/'.join(map(str, row[1:]))}" for row in result["slicer"]
                                      if any(row[1:])))
                print(f"  ADC word, detector errors {', '.join(result['detector_cases'])}")
                print("  " + " ".join(f"{row[0]}:{'/'.join(map(str, row[1:]))}" for row in result["detector"]
                                      if any(row[1:])))
                totals = np.array([row[1:] for row in result["detector"]]).sum(axis=0)
                print(f"  detector totals {dict(zip(result['detector_cases'], totals.tolist()))}, slicer totals "
                      f"{np.array([row[1:] for row in result['slicer']]).sum(axis=0).tolist()}")
        return
    jobs = [(build, float(ratio), seed, args.noise or bring_up.TARGET_NOISE[build][float(ratio)],
             not args.no_jitter, args.variant) for seed in seeds for build in args.builds.split(",")
            for ratio in args.ratios.split(",")]
    results = bring_up.run_jobs(job, jobs, args.jobs, args.out, summary)
    print_table(results)


if __name__ == "__main__":
    main()
