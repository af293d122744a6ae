"""Automatic-mode bring-up of the lane model under the target 3 jitter.

Each run is the stimulus of top:seq_jitter_bring_up in the lane model alone:
the link of the bench's link_for for the seed, hardware reset, the AUTO write
as the bench's APB host drives it, and 2,400 cycles after the first valid
codeword. Valid codewords are checked against the pairs sent as the bench
checks them, with every pair placed at the sample nearest to its first symbol
from the lane's settled phase, and the clock recovery keeps the terms of its
phase-lock test at the end of every lock window.

Run as ``python -m dv.studies.bring_up_study --builds small --seeds 10`` from
the repository root (``--help`` lists the options). ``--table`` prints the
tables of result files without running.
"""

import argparse
import json
import pathlib
import time
from concurrent.futures import ProcessPoolExecutor, as_completed

import numpy as np

from dv.model import cdr
from dv.model import seq
from dv.model.rxdsp import RxdspModel
from dv.studies import conv_study
from dv.studies import jitter_study

# noise of the lane model's 1e-3 point, from the noise search of
# timing_target3_auto_long and timing_target3_auto_post07_long (the test uses
# the 0.7 figures)
TARGET_NOISE = {"large": {0.3: 4.263, 0.5: 2.985, 0.7: 1.216},
                "small": {0.3: 4.303, 0.5: 2.996, 0.7: 1.237}}
JITTER = {"sj_amplitude_ui": jitter_study.SJ_AMPLITUDE_UI, "sj_frequency": jitter_study.SJ_FREQUENCY}
RESET_CYCLES = 4
SETTLE_CYCLES = 3
# cycles from the end of the reset sequence to the access phase of the
# bench's AUTO write, as in the recorded RTL run of seed 570
LEAD_CYCLES = 2
AFTER_VALID = 2400
CAUSE_NAMES = ["LOS", "PHASE_LOSS", "EYE_LOSS", "CW_LOSS", "CDR_TIMEOUT", "EST_TIMEOUT",
               "LOCK_TIMEOUT", "LOCK_LIMIT"]
WALK_UI = 0.25
ROTATION_UI = 2.0
PHASE_TERMS = ("rotation", "balance", "drift", "saturated", "integ", "wrap")


class ProbeCdr(cdr.CdrModel):
    """The clock recovery with the terms of the phase-lock test kept at the
    end of every lock window, and the sum of every rotation span."""

    def attach(self):
        self.windows = []
        self.spans = []
        self.cycle = 0

    def step(self, *args, **kwargs):
        self.cycle += 1
        return super().step(*args, **kwargs)

    def _rotation(self, cfg):
        ended = (not cfg.restart and self.product_valid and self.rot_count + 1 >= 1 << cfg.rot_log2)
        super()._rotation(cfg)
        if ended:
            self.spans.append((self.cycle, self.rot_sum, self.rotating, bool(self.phase_lock)))

    def _lock(self, cfg, step, sat, rotating, decided):
        window = 1 << cfg.lock_window_log2
        if not cfg.restart and self.lock_count == window - 1:
            wrap = 1 if (self.code == cdr.CODE_STEPS - 1 and step == 1) else (
                -1 if (self.code == 0 and step == -1) else 0)
            balance = self.balance + self.pd_sum
            wraps = self.wraps + wrap
            drift = self.integ - self.integ_ref
            wrap_min = cfg.wrap_min << 14
            limit = cfg.lock_threshold * window
            failed = {
                "rotation": rotating,
                "balance": abs(balance) > limit,
                "drift": abs(drift) > cfg.lock_threshold * (1 << 14),
                "saturated": self.saturated + int(sat) > cfg.sat_max,
                "integ": abs(self.integ) > cfg.integ_limit << 16,
                "wrap": (self.integ > wrap_min and wraps < 0) or (self.integ < -wrap_min and wraps > 0),
            }
            eye_share = (self.eye_sum + self.eye_count) * 1024 / (self.n * window)
            self.windows.append({"cycle": self.cycle, "balance": balance,
                                 "drift": drift, "saturated": self.saturated + int(sat), "integ": self.integ,
                                 "wraps": wraps, "failed": [name for name in PHASE_TERMS if failed[name]],
                                 "eye_share": eye_share, "eye_arm": bool(cfg.eye_arm)})
        super()._lock(cfg, step, sat, rotating, decided)


class BringUp:
    def __init__(self, build, ratio, seed, noise, jitter, ppm=0.0):
        self.build = build
        self.top = conv_study.bench_module(build)
        self.link = self.top.link_for(ratio, seed, noise_rms=noise, ppm=ppm, **(JITTER if jitter else {}))
        self.channel = self.link.channel
        self.model = RxdspModel(build, detector=True, lazy=True)
        self.model.cdr.__class__ = ProbeCdr
        self.model.cdr.attach()
        self.records = []
        self.model_out = []
        self.trace = []
        self.code = 0

    def step(self, rst_n, apb=None):
        if not rst_n:
            self.channel.reset_code()
            word = self.channel.word(0)
        else:
            word = self.channel.word(self.code)
        out = self.model.step(rst_n, word, apb)
        self.code = out["code"]
        payload = out["payload"]
        record = {"cycle": len(self.records), "slip": self.channel.slip(), "times": self.channel.last_times.copy(),
                  "valid": sum(int(bit) << lane for lane, bit in enumerate(payload["valid"])),
                  "corrected": sum(int(bit) << lane for lane, bit in enumerate(payload["corrected"])),
                  "uncorrectable": sum(int(bit) << lane for lane, bit in enumerate(payload["uncorrectable"]))}
        if record["valid"]:
            record["payload"] = sum(self.top.bits_to_int(data) << (self.top.PAYLOAD_BITS * lane)
                                    for lane, data in enumerate(payload["payload"]) if data is not None)
        self.records.append(record)
        self.model_out.append({"dp_rst_n": out["dp_rst_n"]})

        # static sampling phase in UI, jitter at the first sample of the word
        cfg = self.channel.cfg
        times = self.channel.last_times
        first = (len(self.records) - 1) * self.top.SYMS
        jitter = 0.5 * cfg.sj_amplitude_ui * np.sin(2 * np.pi * cfg.sj_frequency * first + cfg.sj_phase)
        static = (cfg.initial_phase_ui + self.channel.unwrapped / 64 + 0.5) % 1.0 - 0.5
        status = self.model.cwlock.outputs()["status"] if self.model.backend_on else None
        self.trace.append((out["seq"]["step"], int(out["cdr"]["phase_lock"]), int(out["cdr"]["eye_lock"]),
                           out["code"], float(static), float(jitter), float(times[0] - np.rint(times[0])),
                           None if status is None else status["window_errors"],
                           int(out["control"].cdr_restart), int(out["control"].hunt_restart)))
        return out

    def wait_valid(self):
        """Steps until the first valid codeword or the bound after the AUTO
        write; returns the record index of the first cycle and of the valid
        codeword, None if there was none."""
        start = len(self.records)
        found = None
        while found is None and len(self.records) - start < self.top.BOUND + 3:
            self.step(1)
            if self.records[-1]["valid"]:
                found = len(self.records) - 1
        return start, found

    def execute(self):
        for _ in range(RESET_CYCLES):
            self.step(0)
        for _ in range(SETTLE_CYCLES + LEAD_CYCLES - 1):
            self.step(1)
        ctrl = seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO
        out = self.step(1, {"psel": 1, "penable": 1, "pwrite": 1, "paddr": seq.ADDR_SEQ_CTRL, "pwdata": ctrl,
                            "pstrb": 0xF})
        assert not out["pslverr"], "AUTO write refused"
        start, found = self.wait_valid()
        if found is not None:
            for _ in range(AFTER_VALID):
                self.step(1)
        return start, found


def job(args):
    build, ratio, seed, noise, jitter, ppm = args
    began = time.process_time()
    run = BringUp(build, ratio, seed, noise, jitter, ppm)
    start, found = run.execute()
    final = run.model.seq.snapshot(run.model._manual(), run.model.los.outputs())
    restarts = {name: count for name, count in zip(CAUSE_NAMES, final["restarts"][1:]) if count}
    steps = [item[0] for item in run.trace]
    result = {"build": build, "ratio": ratio, "seed": seed, "noise": noise, "jitter": jitter, "ppm": ppm,
              "first_valid": None if found is None else found - start, "restarts": restarts,
              "final_step": seq.STEP_NAMES[final["step"]]}

    # payload as the bench checks it, each pair placed at the sample nearest
    # to its first symbol from the lane's settled phase
    phase = run.top.lane_phase(run)
    table = run.top.expected_outputs(run, run.link, phase=phase)
    right, wrong = run.top.check_outputs(run, run.link, table)
    flagged = [item for item in wrong if item[2] or run.records[item[0]]["uncorrectable"] >> item[1] & 1]
    silent = [item for item in wrong if item not in flagged]
    result.update(valid=len(right) + len(wrong), right=len(right), wrong_flagged=len(flagged),
                  wrong_corrected=sum(1 for item in flagged if item[2]), wrong_silent=len(silent),
                  silent_cycles=[index - start for index, _, _ in silent[:8]], lane_phase=phase)

    # wrong codewords against every codeword sent, so that a misplaced
    # expectation is told apart from a corrupted codeword
    sent = {}
    for pair, data in enumerate(run.link.stream.sent_data):
        for lane, bits in enumerate(data):
            sent.setdefault(run.top.bits_to_int(bits), pair)
    mask = (1 << run.top.PAYLOAD_BITS) - 1
    result["wrong"] = []
    for index, lane, corrected in wrong:
        record = run.records[index]
        seen = record["payload"] >> (run.top.PAYLOAD_BITS * lane) & mask
        entry = table.get((index, lane))
        result["wrong"].append({"cycle": index - start, "corrected": corrected,
                                "uncorrectable": record["uncorrectable"] >> lane & 1,
                                "bits_wrong": None if entry is None else
                                bin(run.top.bits_to_int(entry[0]) ^ seen).count("1"),
                                "sent_pair": sent.get(seen), "expected_pair": None if entry is None else entry[2]})

    # step and lock flags
    phase = [item[1] for item in run.trace]
    eye = [item[2] for item in run.trace]
    result["phase_loss_before_valid"] = found is not None and any(
        not phase[i] and steps[i] >= seq.EQ_ADAPT for i in range(start, found))
    result["eye_lock_from"] = None
    if found is not None:
        eye_from = next((i for i in range(found, len(eye)) if eye[i]), None)
        result["eye_lock_from"] = None if eye_from is None else eye_from - found
        result["eye_clear_after"] = 0 if eye_from is None else sum(1 for i in range(eye_from, len(eye)) if not eye[i])
        result["phase_clear_after_valid"] = sum(1 for i in range(found, len(phase)) if not phase[i])
        result["steps_after_valid"] = sorted({seq.STEP_NAMES[s] for s in steps[found:]})
    result["clean"] = found is not None and not restarts

    # phase rotation from the code, in UI, and the integrator in ppm
    codes = np.array([item[3] for item in run.trace[start:]])
    moved = np.concatenate([[0], np.cumsum((np.diff(codes) + 32) % 64 - 32)]) / 64
    locked_from = next((i for i, item in enumerate(run.trace[start:]) if item[0] >= seq.EQ_ADAPT), None)
    ppm = 1e6 / (1 << 30) / run.top.SYMS
    result["rotation_ui"] = None if locked_from is None else float(moved[-1] - moved[locked_from])
    result["rotation_after_valid_ui"] = None if found is None else float(moved[-1] - moved[found - start])
    windows = [w for w in run.model.cdr.windows if w["cycle"] - 1 >= start + (locked_from or 0)]
    result["integ_ppm_max"] = max((abs(w["integ"]) * ppm for w in windows), default=None)
    result["phase_end"] = float(np.median([item[4] for item in run.trace[-1024:]]))
    result["cycle_steps"] = [[i - start, seq.STEP_NAMES[steps[i]]] for i in range(start, len(steps))
                             if i == start or steps[i] != steps[i - 1]]
    result["windows"] = [dict(w, cycle=w["cycle"] - 1 - start) for w in run.model.cdr.windows
                         if w["cycle"] - 1 >= start]
    result["spans"] = [[cycle - 1 - start, total, rotating, locked]
                       for cycle, total, rotating, locked in run.model.cdr.spans if cycle - 1 >= start]
    result["trace"] = [list(item) for item in run.trace[start:]]
    result["cpu_seconds"] = round(time.process_time() - began, 1)
    return result


def run_jobs(run, items, workers, out, describe):
    """Runs every item in a pool of workers, prints each result's line as it
    comes, and rewrites the JSON file of all results after each one."""
    out = pathlib.Path(out)
    out.parent.mkdir(parents=True, exist_ok=True)
    results = []
    with ProcessPoolExecutor(workers) as pool:
        for future in as_completed([pool.submit(run, item) for item in items]):
            result = future.result()
            print(describe(result), flush=True)
            results.append(result)
            out.write_text(json.dumps(results, default=int))
    return results


def summary(result):
    offset = f" at {result['ppm']:+.2f} ppm" if result.get("ppm") else ""
    return (f"{result['build']:5} {result['ratio']} seed {result['seed']} "
            f"{'jitter' if result['jitter'] else 'no jitter'}{offset}: first valid {result['first_valid']}, restarts "
            f"{result['restarts']}, final {result['final_step']}, valid {result['valid']} right {result['right']} "
            f"wrong flagged {result['wrong_flagged']} (corrected {result['wrong_corrected']}) wrong unflagged "
            f"{result['wrong_silent']} {result['silent_cycles']}, eye lock from {result['eye_lock_from']}, "
            f"rotation {result['rotation_ui']} UI, integrator up to {result['integ_ppm_max']} ppm, "
            f"{result['cpu_seconds']} CPU-s")


def first_attempt_move(result):
    """Phase moved in UI from the first entry into EQ_ADAPT to the next
    entry into CDR acquire or the end of the run."""
    trace = result["trace"]
    codes = np.array([item[3] for item in trace])
    moved = np.concatenate([[0], np.cumsum((np.diff(codes) + 32) % 64 - 32)]) / 64
    steps = result["cycle_steps"] + [[len(trace), "END"]]
    index = next((k for k, (_, name) in enumerate(steps) if name == "EQ_ADAPT"), None)
    if index is None:
        return 0.0
    end = next(cycle for cycle, name in steps[index:] if name in ("CDR_ACQUIRE", "END"))
    return float(moved[end - 1] - moved[steps[index][0]])


def print_table(results):
    """Per build, channel and jitter: runs without a restart, restarts by
    cause, runs with no valid codeword within the bound, valid codewords,
    wrong ones by flag (uncorrectable, corrected, none) and runs with eye
    lock after the first valid codeword. A walk is a first attempt whose
    phase moved more than WALK_UI after CDR acquire, and a rotation one
    that moved more than ROTATION_UI."""
    cases = {}
    for result in results:
        cases.setdefault((result["build"], result["ratio"], result["jitter"]), []).append(result)
    print(f"{'build':5} {'ratio':5} {'jitter':6} {'runs':>4} {'clean':>5} {'no valid':>8} {'valid':>6} "
          f"{'uncorr.':>7} {'corr.':>5} {'none':>4} {'eye':>3} {'walks':>5} {'rotations':>9}  restarts")
    for (build, ratio, jitter), runs in sorted(cases.items()):
        causes = {}
        for run in runs:
            for name, count in run["restarts"].items():
                causes[name] = causes.get(name, 0) + count
        flagged = sum(r["wrong_flagged"] - r["wrong_corrected"] for r in runs)
        print(f"{build:5} {ratio:5} {str(jitter):6} {len(runs):>4} {sum(r['clean'] for r in runs):>5} "
              f"{sum(r['first_valid'] is None for r in runs):>8} {sum(r['valid'] for r in runs):>6} {flagged:>7} "
              f"{sum(r['wrong_corrected'] for r in runs):>5} {sum(r['wrong_silent'] for r in runs):>4} "
              f"{sum(r['eye_lock_from'] is not None for r in runs):>3} "
              f"{sum(abs(first_attempt_move(r)) > WALK_UI for r in runs):>5} "
              f"{sum(abs(first_attempt_move(r)) > ROTATION_UI for r in runs):>9}  {causes}")


def attempts(result):
    """One line per attempt (entry into EQ_ADAPT up to the next CDR acquire):
    the sampling phase at the entry, the phase moved in each step, and the
    integrator, the mean drift per window, the failing windows and the
    largest move of one window up to the end of the attempt."""
    ppm = 1e6 / (1 << 30) / (80 if result["build"] == "small" else 160)
    trace = result["trace"]
    codes = np.array([item[3] for item in trace])
    moved = np.concatenate([[0], np.cumsum((np.diff(codes) + 32) % 64 - 32)]) / 64
    steps = result["cycle_steps"] + [[len(trace), "END"]]
    lines = []
    for index, (cycle, name) in enumerate(steps):
        if name != "EQ_ADAPT":
            continue
        end = next((c for c, n in steps[index:] if n in ("CDR_ACQUIRE", "END")), len(trace))
        parts = []
        for (first, step), (last, _) in zip(steps[index:], steps[index + 1:]):
            if first >= end:
                break
            parts.append(f"{step} {moved[last - 1] - moved[first]:+.2f}")
        windows = [w for w in result["windows"] if cycle <= w["cycle"] < end]
        if not windows:
            continue
        fails = [bool(w["failed"]) for w in windows]
        largest = max((abs(moved[min(w["cycle"], end - 1)] - moved[max(w["cycle"] - 255, cycle)])
                       for w in windows), default=0.0)
        lines.append(f"  cycle {cycle}: phase {trace[cycle][4]:+.3f} UI, moved {', '.join(parts)} UI, "
                     f"integrator up to {max(abs(w['integ']) for w in windows) * ppm:.1f} ppm, mean drift "
                     f"{np.mean([w['drift'] for w in windows]) * ppm:+.2f} ppm per window, "
                     f"{sum('drift' in w['failed'] for w in windows)} drift and "
                     f"{sum('rotation' in w['failed'] for w in windows)} rotation failures in {len(windows)} windows, "
                     f"{sum(a and b for a, b in zip(fails, fails[1:]))} failing pairs, largest window move "
                     f"{largest:.2f} UI")
    return lines


def window_terms(results):
    """Lock windows by build, channel, jitter and step: how many failed the
    rotation term and the drift term, and the largest phase move of a window
    that failed the rotation term, runs with a rotation left out."""
    counts = {}
    for result in results:
        trace = result["trace"]
        codes = np.array([item[3] for item in trace])
        moved = np.concatenate([[0], np.cumsum((np.diff(codes) + 32) % 64 - 32)]) / 64
        rotating = abs(first_attempt_move(result)) > ROTATION_UI
        for window in result["windows"]:
            cycle = window["cycle"]
            if not 0 <= cycle < len(trace):
                continue
            step = seq.STEP_NAMES[trace[cycle][0]]
            entry = counts.setdefault((result["build"], result["ratio"], result["jitter"], step), [0, 0, 0, 0.0])
            entry[0] += 1
            entry[1] += "rotation" in window["failed"]
            entry[2] += "drift" in window["failed"]
            if "rotation" in window["failed"] and not rotating:
                entry[3] = max(entry[3], abs(moved[cycle] - moved[max(cycle - 255, 0)]))
    for key, (total, rotation, drift, move) in sorted(counts.items()):
        print(f"{key[0]:5} {key[1]} jitter {str(key[2]):5} {key[3]:11}: {total:4} windows, rotation failed in "
              f"{rotation:3} (largest move {move:.2f} UI), drift in {drift:3}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--ratios", default="0.7")
    parser.add_argument("--seed", type=int, default=570)
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--noise", type=float, help="LSB rms, default the 1e-3 point of the build and channel")
    parser.add_argument("--no-jitter", action="store_true")
    parser.add_argument("--ppm", type=float, default=0.0, help="frequency offset of the line")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/studies/bring_up_study.json")
    parser.add_argument("--table", nargs="*", help="only print the table of these result files")
    parser.add_argument("--attempts", action="store_true", help="with --table, every attempt of every run")
    args = parser.parse_args()
    if args.table:
        results = [r for name in args.table for r in json.loads(pathlib.Path(name).read_text())]
        print_table(results)
        if args.attempts:
            window_terms(results)
            for result in sorted(results, key=lambda r: (r["build"], r["ratio"], r["jitter"], r["seed"])):
                print(summary(result))
                print("\n".join(attempts(result)))
        return

    jobs = [(build, float(ratio), args.seed + k, args.noise or TARGET_NOISE[build][float(ratio)], not args.no_jitter,
             args.ppm)
            for k in range(args.seeds) for build in args.builds.split(",") for ratio in args.ratios.split(",")]
    results = run_jobs(job, jobs, args.jobs, args.out, summary)
    print_table(results)


if __name__ == "__main__":
    main()
