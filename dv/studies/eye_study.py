"""Eye-lock share per lock window in the bit-exact lane model.

The lane runs as in conv_study (automatic mode, no detector, lock timeout 0,
so the sequencer holds CW_LOCK with every group adapting). EYE_LIMIT is
written 255 so that no eye loss restarts the lane. The clock recovery of the
model is replaced by a copy that keeps, beside the configured eye count, the
count of every FRACTION from 0 to 63 and the magnitude sum of the corrected
error, summed over each lock window in step with E1. After convergence the
lane is damaged in copies, each in manual mode with adaptation stopped and
eye lock armed: the active taps with the main tap inverted, with the largest
side tap or the first pre-cursor tap of the other sign, the start set loaded,
and a frequency offset past the slew limit. One more copy inverts the main
tap in automatic mode to show which restart catches it. A last case brings
the lane up in manual mode on the start set with no adaptation at all.

Run from the repository root as ``doc/jitter_study.rst`` gives (Running the
study). ``--analyse`` prints the tables of the study from the result files,
and ``--check`` traces eye lock at one setting on every run. Either exits
with status 1 if a probe count differs from E1 or the setting keeps eye lock
on a damaged lane or loses it on an adapted one.
"""

import argparse
import copy
import json
import pathlib
import sys

from concurrent.futures import ProcessPoolExecutor

import numpy as np

from dv.model import cdr
from dv.model import frontend as fe
from dv.model import seq
from dv.model.rxdsp import RxdspModel
from dv.studies import conv_study
from dv.studies import jitter_study

# noise of a 1e-3 detector symbol error rate without jitter, LSB rms
TARGET_NOISE = {"large": {0.3: 4.27, 0.5: 2.97, 0.7: 1.20},
                "small": {0.3: 4.30, 0.5: 3.00, 0.7: 1.24}}
LOW_NOISE = 0.7
JITTER = {"sj_amplitude_ui": jitter_study.SJ_AMPLITUDE_UI, "sj_frequency": jitter_study.SJ_FREQUENCY}
EYE_LIMIT_OPEN = 0xFF
SETTLE_CYCLES = 4096
ACCEPT_WINDOWS = 40
DAMAGE_WINDOWS = 12
SLIP_WINDOWS = 16
START_WINDOWS = 16
CYCLE_LIMIT = 60000
RESET_CYCLES = 4
RATIOS = (0.3, 0.5, 0.7)
FRACTIONS = 64
SEED_STRIDE = 10

# frequency offsets of the slipping lane, in slew limits
SLIP_FACTORS = (1.1, 1.5, 3.0)
TAP_DAMAGE = ("inverted_main", "side_tap_sign", "pre_tap_sign", "start_set_loaded", "inverted_main_auto")
SLIPS = tuple(f"slip_{factor}" for factor in SLIP_FACTORS)

# the lanes that eye lock must reject, and the milder tap damage shown beside them
REJECT = ("inverted_main", "start_set_loaded") + SLIPS
SHOWN = ("side_tap_sign", "pre_tap_sign", "start_set_manual")
LIMIT_MAX = 0xFF
SUMMARY_FRACTIONS = (8, 16, 20, 22, 23, 24, 26, 28, 30, 32, 40, 48, 63)

# eye lock sets after LOCK_WINDOWS passing windows and clears after
# UNLOCK_WINDOWS failing ones, at the reset of CDR_LOCK_CFG
LOCK_WINDOWS = cdr.CdrConfig().lock_windows
UNLOCK_WINDOWS = cdr.CdrConfig().unlock_windows


class ProbeCdr(cdr.CdrModel):
    """The clock recovery with the eye count of every FRACTION, and the
    magnitude sum of the corrected error, summed per lock window in step with
    E1. The count at the configured FRACTION is checked against E1."""

    def attach(self):
        self.probe_pending = [np.zeros(FRACTIONS + 1, dtype=np.int64) for _ in range(2)]
        self.probe_sum = np.zeros(FRACTIONS + 1, dtype=np.int64)
        self.probe_spacing = 0
        self.probe_window = None
        self.probe_mismatches = getattr(self, "probe_mismatches", 0)

    def step(self, dec, err, error, spacing, cfg, rst_n=True, dp_rst_n=True, eye_sample=None, table=None):
        if not (rst_n and dp_rst_n):
            outputs = super().step(dec, err, error, spacing, cfg, rst_n, dp_rst_n, eye_sample, table)
            self.attach()
            return outputs

        # magnitudes that the eye count of this cycle compares
        expected = np.zeros((4, 4), dtype=np.int64) if table is None else np.asarray(table, dtype=np.int64)
        sample = np.zeros(self.n, dtype=np.int64) if eye_sample is None else np.asarray(eye_sample, dtype=np.int64)
        decided = self.eye_dec[0]
        previous = np.concatenate([[self.eye_last_dec], decided[:-1]])
        magnitude = np.abs(sample - expected[decided, previous])
        thresholds = (self.probe_spacing * np.arange(FRACTIONS, dtype=np.int64)) >> 6
        counts = np.count_nonzero(magnitude[None, :] > thresholds[:, None], axis=1)
        vector = np.append(counts, magnitude.sum())

        count_before = self.lock_count
        outputs = super().step(dec, err, error, spacing, cfg, rst_n, dp_rst_n, eye_sample, table)

        # the lock detector adds the count of the cycle before last
        added = self.probe_pending[0]
        self.probe_pending = [self.probe_pending[1], vector]
        self.probe_spacing = int(spacing)
        if self.lock_count == 0:
            if count_before == (1 << cfg.lock_window_log2) - 1:
                total = self.probe_sum + added
                if int(total[cfg.fraction]) != self.eye_count_window:
                    self.probe_mismatches += 1
                self.probe_window = {"counts": [int(v) for v in total[:FRACTIONS]],
                                     "magnitude": int(total[FRACTIONS]), "spacing": int(spacing)}
            self.probe_sum = np.zeros(FRACTIONS + 1, dtype=np.int64)
        else:
            self.probe_sum = self.probe_sum + added
        return outputs


class Lane:
    def __init__(self, build, ratio, noise, jitter, seed, fraction):
        self.build = build
        self.eye_cfg = EYE_LIMIT_OPEN << 8 | fraction
        self.n = fe.BUILDS[build]["syms"]
        bench = conv_study.bench_module(build)
        self.slew_ppm = bench.SLEW_PPM[build]
        self.link = bench.Link(ratio, noise_rms=noise, initial_phase_ui=0.05, adc_offset=40, seed=seed,
                               **(JITTER if jitter else {}))
        self.channel = self.link.channel
        self.model = RxdspModel(build, detector=False)
        self.model.cdr.__class__ = ProbeCdr
        self.model.cdr.attach()
        self.code = 0
        self.cycle = -1
        self.last_count = 0
        self.windows = []
        self.out = None

    def step(self, rst_n=1, apb=None):
        self.cycle += 1
        if not rst_n:
            self.channel.reset_code()
            word = self.channel.word(0)
        else:
            word = self.channel.word(self.code)
        out = self.model.step(rst_n, word, apb)
        self.code = out["code"]
        self.out = out
        count = self.model.cdr.lock_count
        window = 1 << self.model.cdr_regs.config(True, 0).lock_window_log2
        if self.last_count == window - 1 and count == 0:
            shown = self.model.cdr.status()
            probe = self.model.cdr.probe_window
            self.windows.append({"cycle": self.cycle, "step": out["seq"]["step"],
                                 "arm": bool(out["seq"]["eye_arm"]), "phase_lock": bool(shown["phase_lock"]),
                                 "share": shown["eye_count"] * 1024 / (self.n * window),
                                 "samples": self.n * window, **probe})
        self.last_count = count
        return out

    def write(self, addr, value):
        apb = {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr, "pwdata": value, "pstrb": 0xF}
        out = self.step(1, apb)
        assert not out["pslverr"], f"write {addr:#05x} = {value:#x} refused"

    def reset(self):
        for _ in range(RESET_CYCLES):
            self.step(0)
        for _ in range(3):
            self.step(1)


def summary(windows):
    shares = [w["share"] for w in windows]
    if not shares:
        return {"windows": 0}
    return {"windows": len(shares), "min": min(shares), "max": max(shares), "mean": float(np.mean(shares)),
            "phase_lock": sum(w["phase_lock"] for w in windows)}


def kept(windows):
    """What the analysis needs of each window."""
    return [{"counts": w["counts"], "magnitude": w["magnitude"], "spacing": w["spacing"],
             "samples": w["samples"], "phase_lock": w["phase_lock"]} for w in windows]


def converge(lane):
    """AUTO with EYE_LIMIT open; returns the accepted windows, or those seen
    if the lane does not settle within CYCLE_LIMIT."""
    lane.reset()
    lane.write(cdr.ADDR_EYE_CFG, lane.eye_cfg)
    lane.write(seq.ADDR_SEQ_LOCK_TIMEOUT, 0)
    lane.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
    entered = None
    accepted = []
    restarts = None
    while lane.cycle < CYCLE_LIMIT and len(accepted) < ACCEPT_WINDOWS:
        seen = len(lane.windows)
        out = lane.step()
        shown = tuple(out["seq"]["restarts"])
        if out["seq"]["step"] != seq.CW_LOCK or shown != restarts:
            entered = None
            restarts = shown
            accepted = []
        elif entered is None:
            entered = lane.cycle
        if len(lane.windows) > seen and entered is not None and lane.cycle - entered >= SETTLE_CYCLES:
            window = lane.windows[-1]
            if window["arm"] and window["phase_lock"]:
                accepted.append(window)
    return accepted, restarts


def hold_manual(lane):
    """Manual mode with adaptation stopped, the loop closed and eye lock armed."""
    lane.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1])
    lane.write(fe.ADDR_ENABLE, fe.ENABLE_CDR | fe.ENABLE_EYE_ARM)


def failing_runs(shares):
    """The smallest share of every run of UNLOCK_WINDOWS consecutive windows."""
    return [min(shares[index:index + UNLOCK_WINDOWS]) for index in range(len(shares) - UNLOCK_WINDOWS + 1)]


def run_damaged(lane, kind):
    """Applies one damage to a converged lane and returns the windows that
    end after it, up to the first restart. Every kind but inverted_main_auto
    first stops adaptation in manual mode with eye lock armed, because in
    automatic mode the sequencer restarts a damaged lane within a few windows
    and its share could not be read."""
    if kind != "inverted_main_auto":
        hold_manual(lane)
    if kind in ("inverted_main", "inverted_main_auto", "side_tap_sign", "pre_tap_sign"):
        taps = [int(v) for v in lane.out["ffe"]["active"][:fe.BUILDS[lane.build]["taps"]]]
        if kind in ("inverted_main", "inverted_main_auto"):
            changed = fe.MAIN_TAP
        elif kind == "pre_tap_sign":
            changed = fe.MAIN_TAP - 1
        else:
            side = [t for t in range(len(taps)) if t != fe.MAIN_TAP]
            changed = max(side, key=lambda t: abs(taps[t]))
        taps[changed] = -taps[changed]
        for tap, coef in enumerate(taps):
            lane.write(fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF)
        lane.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
        detail = {"tap": changed, "taps": taps}
    else:
        lane.write(fe.ADDR_CMD, fe.CMD_START_LOAD)
        detail = {}
    first = len(lane.windows)
    restarts = tuple(lane.out["seq"]["restarts"])
    while len(lane.windows) - first < DAMAGE_WINDOWS + 1:
        out = lane.step()
        if tuple(out["seq"]["restarts"]) != restarts:
            detail["restart_at"] = len(lane.windows) - first
            detail["causes"] = [cause for cause, (a, b) in enumerate(zip(out["seq"]["restarts"], restarts)) if a != b]
            break
    # the first window after the damage starts before it
    return lane.windows[first + 1:], detail


def run_slip(lane, factor):
    """Manual mode with the adapted taps frozen and eye lock armed, then a
    frequency offset of factor slew limits, so that the phase slips through
    whole UIs. Manual mode keeps the sequencer from restarting the lane."""
    hold_manual(lane)
    lane.channel.set_ppm(factor * lane.slew_ppm)
    first = len(lane.windows)
    while len(lane.windows) - first < SLIP_WINDOWS + 1:
        lane.step()
    return lane.windows[first + 1:], {"ppm": factor * lane.slew_ppm}


def start_set_manual(lane):
    """Manual mode on the start set, no adaptation, eye armed."""
    lane.reset()
    lane.write(cdr.ADDR_EYE_CFG, lane.eye_cfg)
    lane.write(fe.ADDR_CMD, fe.CMD_START_LOAD)
    lane.write(fe.ADDR_ENABLE, fe.ENABLE_CDR | fe.ENABLE_EYE_ARM)
    while lane.cycle < CYCLE_LIMIT:
        lane.step()
        locked = [w for w in lane.windows if w["phase_lock"]]
        if len(locked) >= START_WINDOWS:
            break
    return [w for w in lane.windows if w["phase_lock"]]


def job(args):
    build, ratio, noise, jitter, seed, fraction, damage = args
    result = {"build": build, "ratio": ratio, "noise": noise, "jitter": jitter, "seed": seed, "fraction": fraction}
    lane = Lane(build, ratio, noise, jitter, seed, fraction)
    accepted, restarts = converge(lane)
    result["converged"] = {**summary(accepted), "windows_kept": kept(accepted)}
    result["restarts"] = list(restarts)
    result["shares"] = [round(w["share"], 2) for w in accepted]
    if accepted:
        early = [w for w in lane.windows if w["arm"] and w["cycle"] < accepted[0]["cycle"]]
        result["armed_early"] = {**summary(early), "windows_kept": kept(early)}
    acquire = [w for w in lane.windows if w["step"] in (seq.CDR_ACQUIRE,) and w["phase_lock"]]
    result["acquire_start_set"] = summary(acquire)
    mismatches = lane.model.cdr.probe_mismatches
    if len(accepted) >= ACCEPT_WINDOWS and damage:
        for kind in TAP_DAMAGE + SLIPS:
            damaged = copy.deepcopy(lane)
            if kind in SLIPS:
                windows, detail = run_slip(damaged, float(kind.split("_")[1]))
            else:
                windows, detail = run_damaged(damaged, kind)
            mismatches += damaged.model.cdr.probe_mismatches - lane.model.cdr.probe_mismatches
            result[kind] = {**summary(windows), **detail, "shares": [round(w["share"], 2) for w in windows],
                            "phase": [w["phase_lock"] for w in windows], "windows_kept": kept(windows)}
    if damage:
        manual = Lane(build, ratio, noise, jitter, seed, fraction)
        windows = start_set_manual(manual)
        mismatches += manual.model.cdr.probe_mismatches
        result["start_set_manual"] = {**summary(windows), "shares": [round(w["share"], 2) for w in windows],
                                      "windows_kept": kept(windows)}
    result["probe_mismatches"] = mismatches
    return result


def window_share(window, fraction):
    return window["counts"][fraction] * 1024 / window["samples"]


def caught_share(windows, fraction):
    """Largest EYE_LIMIT at which the run still fails UNLOCK_WINDOWS windows
    in a row, None for fewer windows than that."""
    runs = failing_runs([window_share(w, fraction) for w in windows])
    return max(runs) if runs else None


def accepted_max(runs, fraction, noise_case, jitter=None):
    shares = [window_share(w, fraction) for r in runs
              if (r["noise"] == LOW_NOISE) == (noise_case == "low") and jitter in (None, r["jitter"])
              for w in r["converged"]["windows_kept"]]
    return max(shares) if shares else None


def caught_min(runs, fraction, kind, noise_case):
    values = [caught_share(r[kind]["windows_kept"], fraction) for r in runs
              if kind in r and (r["noise"] == LOW_NOISE) == (noise_case == "low")]
    values = [v for v in values if v is not None]
    return min(values) if values else None


def best_limit(accept, reject):
    """The EYE_LIMIT with the largest common factor of margin on both sides,
    and that factor (below 1 if no limit separates)."""
    def margin(limit):
        above = limit / accept if accept else float("inf")
        below = reject / limit if limit else float("inf")
        return min(above, below)

    limit = max(range(1, LIMIT_MAX + 1), key=margin)
    return limit, margin(limit)


def separation(runs, fraction, low_rejects):
    """Largest accepted share, smallest caught share of the rejected kinds,
    and the best EYE_LIMIT with its margin."""
    accept = max(v for v in (accepted_max(runs, fraction, "target"), accepted_max(runs, fraction, "low"))
                 if v is not None)
    cases = ("target", "low") if low_rejects else ("target",)
    rejects = [caught_min(runs, fraction, kind, case) for kind in REJECT for case in cases]
    reject = min(v for v in rejects if v is not None)
    limit, margin = best_limit(accept, reject)
    return accept, reject, limit, margin


def eye_trace(windows, fraction, limit):
    """Eye lock over a run of armed windows: the window that sets it, and
    the windows that clear it after it was set."""
    passes = fails = 0
    locked = False
    set_at = None
    lost = []
    for index, window in enumerate(windows):
        if window_share(window, fraction) <= limit:
            passes, fails = passes + 1, 0
            if passes >= LOCK_WINDOWS and not locked:
                locked = True
                set_at = index if set_at is None else set_at
        else:
            passes, fails = 0, fails + 1
            if fails >= UNLOCK_WINDOWS and locked:
                locked = False
                lost.append(index)
    return set_at, lost


def check_setting(results, fraction, limit, out=print):
    """The setting on every run: eye lock from the arm on for the adapted
    lanes, and the window that clears it for the damaged ones, which start
    with it set. Runs that keep or lose it against the rule are listed."""
    out(f"FRACTION {fraction}, EYE_LIMIT {limit}")
    failed = False
    held = []
    slowest = 0
    cleared = {}
    for r in results:
        name = f"{r['build']} {r['ratio']} {r['noise']} LSB jitter {int(r['jitter'])} seed {r['seed']}"
        armed = r.get("armed_early", {}).get("windows_kept", []) + r["converged"]["windows_kept"]
        set_at, lost = eye_trace(armed, fraction, limit)
        if set_at is None or lost:
            failed = True
            out(f"  {name}: adapted lane, eye lock set at window {set_at}, lost at {lost}")
        else:
            held.append(name)
            slowest = max(slowest, set_at + 1)
        for kind in REJECT + SHOWN:
            if kind not in r:
                continue
            shares = [window_share(w, fraction) for w in r[kind]["windows_kept"]]
            fails = [index for index, least in enumerate(failing_runs(shares)) if least > limit]
            if fails:
                cleared.setdefault(kind, []).append(fails[0] + UNLOCK_WINDOWS)
            else:
                failed = failed or kind in REJECT
                out(f"  {name}: {kind} keeps eye lock over {len(shares)} windows")
    early = sum(1 for r in results if "armed_early" in r)
    out(f"  adapted lanes that set eye lock and keep it: {len(held)} of {len(results)} "
        f"({early} traced from the arm), set by the end of window {slowest} at the latest")
    for kind, windows in cleared.items():
        out(f"  {kind}: cleared in {len(windows)} runs, after {min(windows)} to {max(windows)} windows")
    return not failed


def analyse(results, out=print):
    """Tables of the study: per build and FRACTION the largest accepted share
    and the smallest caught share of every kind, then both builds together."""
    builds = sorted({r["build"] for r in results})
    mismatches = sum(r["probe_mismatches"] for r in results)
    out(f"{len(results)} runs, {mismatches} windows whose probe count differs from E1")
    if not results:
        return False
    for build in builds:
        runs = [r for r in results if r["build"] == build]
        for kind in REJECT + SHOWN:
            # runs made with --no-damage have no damaged copies
            short = [(r["ratio"], r["noise"], r["jitter"], r["seed"]) for r in runs
                     if "start_set_manual" in r and len(r.get(kind, {}).get("windows_kept", [])) < UNLOCK_WINDOWS]
            if short:
                out(f"{build} {kind}: fewer than {UNLOCK_WINDOWS} windows in {len(short)} runs "
                    f"(ratio, noise, jitter, seed): {short}")
        autos = [(r["ratio"], r["noise"], r["jitter"], r["inverted_main_auto"].get("restart_at"),
                  r["inverted_main_auto"].get("causes")) for r in runs if "inverted_main_auto" in r]
        out(f"{build} inverted main tap in automatic mode (ratio, noise, jitter, restart after windows, "
            f"causes): {autos}")
        counts = {case: sum(len(r["converged"]["windows_kept"]) for r in runs
                            if (r["noise"] == LOW_NOISE) == (case == "low")) for case in ("target", "low")}
        out(f"{build}: accepted windows {counts['target']} at the target noise, {counts['low']} at "
            f"{LOW_NOISE} LSB rms; caught share is the largest EYE_LIMIT that still fails {UNLOCK_WINDOWS} windows in a row")
        columns = ["plain", "jitter", "low"] + [f"{kind}" for kind in REJECT] + \
                  [f"{kind}@low" for kind in REJECT] + list(SHOWN)
        out("  F  " + " ".join(f"{c:>10.10}" for c in columns))
        for fraction in range(FRACTIONS):
            values = [accepted_max(runs, fraction, "target", False), accepted_max(runs, fraction, "target", True),
                      accepted_max(runs, fraction, "low")]
            values += [caught_min(runs, fraction, kind, "target") for kind in REJECT]
            values += [caught_min(runs, fraction, kind, "low") for kind in REJECT]
            values += [caught_min(runs, fraction, kind, "target") for kind in SHOWN]
            out(f"  {fraction:>2} " + " ".join(f"{v:>10.1f}" if v is not None else f"{'-':>10}" for v in values))
    out("both builds, per FRACTION: accepted max without and with jitter, caught min of every kind "
        "(slips and tap damage at both noises, the start set at each)")
    columns = ("plain", "jitter", "slip", "set@target", "set@low", "inv_main", "side_tap", "pre_tap")
    out("  F  " + " ".join(f"{c:>10}" for c in columns))
    for fraction in SUMMARY_FRACTIONS:
        def least(kinds, cases=("target", "low")):
            values = [caught_min(results, fraction, kind, case) for kind in kinds for case in cases]
            return min(v for v in values if v is not None)
        values = (accepted_max(results, fraction, "target", False), accepted_max(results, fraction, "target", True),
                  least(SLIPS), least(("start_set_loaded",), ("target",)), least(("start_set_loaded",), ("low",)),
                  least(("inverted_main",)), least(("side_tap_sign",)), least(("pre_tap_sign",)))
        out(f"  {fraction:>2} " + " ".join(f"{v:>10.1f}" for v in values))
    for low_rejects in (False, True):
        scope = "the target and low noise" if low_rejects else "the target noise"
        out(f"both builds, rejected lanes at {scope}: accepted max, caught min, best EYE_LIMIT, margin factor")
        for build_set in [builds] + [[b] for b in builds]:
            rows = []
            for fraction in range(FRACTIONS):
                runs = [r for r in results if r["build"] in build_set]
                rows.append((fraction, *separation(runs, fraction, low_rejects)))
            best = max(rows, key=lambda row: row[4])
            out(f"  {'+'.join(build_set)}: best FRACTION {best[0]}, EYE_LIMIT {best[3]}, accepted max "
                f"{best[1]:.1f}, caught min {best[2]:.1f}, margin factor {best[4]:.2f}")
            if build_set == builds:
                for row in rows:
                    out(f"    F {row[0]:>2}: accepted {row[1]:7.1f} caught {row[2]:7.1f} "
                        f"limit {row[3]:>3} margin {row[4]:.2f}")
    return mismatches == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--ratios", default=",".join(str(r) for r in RATIOS))
    parser.add_argument("--seed", type=int, default=470)
    parser.add_argument("--seeds", type=int, default=3, help="seeds per case, seed + 10 k + ratio index")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/studies/eye_study.json")
    parser.add_argument("--fraction", type=int, default=24, help="CDR_EYE_CFG.FRACTION of the runs")
    parser.add_argument("--cases", default="target,jitter,low",
                        help="target noise without and with jitter, low noise without jitter, or zero noise")
    parser.add_argument("--skip", nargs="*", default=[], help="result files whose cases are not repeated")
    parser.add_argument("--check", nargs=2, type=int, metavar=("FRACTION", "EYE_LIMIT"),
                        help="with --analyse, trace eye lock at this setting on every run")
    parser.add_argument("--no-damage", action="store_true", help="accepted lanes only, no damaged copies")
    parser.add_argument("--analyse", nargs="*", help="result files to tabulate instead of running")
    args = parser.parse_args()
    if args.analyse:
        results = [result for name in args.analyse for result in json.loads(pathlib.Path(name).read_text())]
        passed = analyse(results)
        if args.check:
            passed = check_setting(results, *args.check) and passed
        sys.exit(0 if passed else 1)
    jobs = []
    for build in args.builds.split(","):
        for ratio in (float(r) for r in args.ratios.split(",")):
            cases = args.cases.split(",")
            noises = {"target": (TARGET_NOISE[build][ratio], False), "jitter": (TARGET_NOISE[build][ratio], True),
                      "low": (LOW_NOISE, False), "zero": (0.0, False)}
            for case in cases:
                noise, jitter = noises[case]
                for index in range(args.seeds):
                    seed = args.seed + SEED_STRIDE * index + RATIOS.index(ratio)
                    jobs.append((build, ratio, noise, jitter, seed, args.fraction, not args.no_damage))
    done = [json.loads(pathlib.Path(name).read_text()) for name in args.skip]
    results = [result for part in done for result in part]
    seen = {(r["build"], r["ratio"], r["noise"], r["jitter"], r["seed"], r.get("fraction", 24)) for r in results}
    jobs = [item for item in jobs if item[:6] not in seen]
    # the largest accepted shares (0.7 channel, jitter) and the smallest rejected ones (low noise) first
    jobs.sort(key=lambda item: (item[1] != 0.7, not (item[3] or item[2] == LOW_NOISE), item[0], item[4]))
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with ProcessPoolExecutor(args.jobs) as pool:
        for result in pool.map(job, jobs):
            results.append(result)
            line = {k: (summary_line(v) if isinstance(v, dict) else v) for k, v in result.items() if k != "shares"}
            print(json.dumps(line, default=str), flush=True)
            out.write_text(json.dumps(results, default=str))


def summary_line(part):
    return {k: v for k, v in part.items() if k not in ("windows_kept", "shares", "phase", "taps")}


if __name__ == "__main__":
    main()
