"""Automatic-mode convergence of the lane model on the three channel models.

The bit-exact lane model runs in closed loop with a channel model, as the
top-level bench drives it: hardware reset, the candidate's register writes in
place of changed reset values, then AUTO.

Without the detector (the default) the codeword lock never locks, so the lock
timeout is written 0 and the sequencer stays in CW_LOCK with every group
adapting. A run then converges when it holds CW_LOCK and phase lock for
HOLD_CYCLES cycles without a restart and the slicer error rate over them is
below SER_LIMIT. With --full a run converges when it reaches DATA_VALID and
the valid codewords of the next TRAFFIC cycles match the payload sent.

Run as ``python -m dv.studies.conv_study --ratios 0.7 --candidates reset``
from the repository root (``--help`` lists the options).
"""

import argparse
import importlib.util
import json
import os
import pathlib
import time
from concurrent.futures import ProcessPoolExecutor, as_completed

import numpy as np

from dv.model import adapt
from dv.model import frontend as fe
from dv.model import seq
from dv.model.rxdsp import RxdspModel

BENCH = pathlib.Path(__file__).resolve().parents[1] / "tests" / "top" / "bench.py"
BENCHES = {}


def bench_module(build):
    """The top-level bench helpers (Link, payload check) for one build. The
    bench takes its build from AVR_BUILD when it is imported, so every build
    gets its own copy of the module."""
    if build not in BENCHES:
        os.environ["AVR_BUILD"] = build
        spec = importlib.util.spec_from_file_location(f"conv_bench_{build}", BENCH)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        BENCHES[build] = module
    return BENCHES[build]


NOISE_RMS = 1.0
HOLD_CYCLES = 8192
SER_LIMIT = 1e-2
TRAFFIC = 600
WINDOW = 256
LAGS = (-2, -1, 0, 1, 2)
RESET_CYCLES = 4
SETTLE_CYCLES = 3

START_TAP_PRE = adapt.ADDR_START_TAP + 4 * 3
START_TAP_POST = adapt.ADDR_START_TAP + 4 * 5
START_EQUALIZER = {START_TAP_PRE: 0xF8, START_TAP_POST: 0xE8, adapt.ADDR_START_TARGET: 0x1428}
CANDIDATES = {
    "reset": {},
    "model-step": {adapt.ADDR_ADAPT_STEP: 0x4656},
    "start-eq": START_EQUALIZER,
    "start-eq-short-dwell": {**START_EQUALIZER, seq.ADDR_SEQ_EQ_DWELL: 0x20},
    "start-eq-slow-taps": {**START_EQUALIZER, adapt.ADDR_ADAPT_STEP: 0x4678},
    "start-eq-h0-44-short-dwell": {**START_EQUALIZER, adapt.ADDR_START_TARGET: 0x162C, seq.ADDR_SEQ_EQ_DWELL: 0x20},
    "start-eq-h0-48-short-dwell": {**START_EQUALIZER, adapt.ADDR_START_TARGET: 0x1830, seq.ADDR_SEQ_EQ_DWELL: 0x20},
    "start-taps-short-dwell": {START_TAP_PRE: 0xF8, START_TAP_POST: 0xE8, seq.ADDR_SEQ_EQ_DWELL: 0x20},
    "start-eq-h1-12-short-dwell": {**START_EQUALIZER, adapt.ADDR_START_TARGET: 0x0C28, seq.ADDR_SEQ_EQ_DWELL: 0x20},
    "former-start-set": {START_TAP_PRE: 0, START_TAP_POST: 0, adapt.ADDR_START_TARGET: 0x2040,
                         seq.ADDR_SEQ_EQ_DWELL: 0x100},
}


def parse_candidate(text):
    """Named candidate, or addr=value pairs joined by commas (hex allowed)."""
    if text in CANDIDATES:
        return dict(CANDIDATES[text])
    fields = {}
    for item in text.split(","):
        addr, value = item.split("=")
        fields[int(addr, 0)] = int(value, 0)
    return fields


class Run:
    def __init__(self, build, ratio, phase_ui, seed, fields, full, noise):
        self.build = build
        self.n = fe.BUILDS[build]["syms"]
        rng = np.random.default_rng(seed)
        self.bench = top_bench = bench_module(build)
        self.link = top_bench.Link(ratio, noise_rms=noise, initial_phase_ui=phase_ui,
                                   adc_offset=int(rng.integers(0, 160)), seed=seed)
        self.channel = self.link.channel
        self.model = RxdspModel(build, detector=full, lazy=full)
        self.full = full
        self.fields = {}
        if not full:
            self.fields[seq.ADDR_SEQ_LOCK_TIMEOUT] = 0
        self.fields.update(fields)
        self.code = 0
        self.records = []
        self.model_out = []
        self.cycle = -1

    def step(self, rst_n, apb=None):
        self.cycle += 1
        if not rst_n:
            self.channel.reset_code()
            word = self.channel.word(0)
        else:
            word = self.channel.word(self.code)
        out = self.model.step(rst_n, word, apb)
        self.code = out["code"]
        record = {"cycle": self.cycle, "slip": self.channel.slip(), "valid": 0, "corrected": 0,
                  "uncorrectable": 0}
        if self.full:
            payload = out["payload"]
            valid = sum(int(bit) << lane for lane, bit in enumerate(payload["valid"]))
            record["valid"] = valid
            record["corrected"] = sum(int(bit) << lane for lane, bit in enumerate(payload["corrected"]))
            record["uncorrectable"] = sum(int(bit) << lane for lane, bit in enumerate(payload["uncorrectable"]))
            if valid:
                record["payload"] = sum(self.bench.bits_to_int(data) << (self.bench.PAYLOAD_BITS * lane)
                                        for lane, data in enumerate(payload["payload"]) if data is not None)
        self.records.append(record)
        self.model_out.append({"dp_rst_n": out["dp_rst_n"]})
        return out

    def write(self, addr, value):
        apb = {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr, "pwdata": value, "pstrb": 0xF}
        out = self.step(1, apb)
        assert not out["pslverr"], f"write {addr:#05x} = {value:#x} refused"

    def slicer_errors(self, out):
        """Errors of the slicer word of this cycle against the sent symbols
        at each lag of LAGS. The word is ADC word c-5, symbol (c-5) N + i - 4.
        The equalizer and the clock recovery can settle with the decisions
        one or two symbols away from that, which the codeword lock accepts,
        so the rate of a run is taken at its best lag."""
        word = self.cycle - 5
        if word < 0:
            return np.zeros(len(LAGS), dtype=np.int64)
        first = word * self.n - fe.PRE_TAPS + self.records[word]["slip"]
        if first + LAGS[0] < self.channel.sym_base:
            return np.zeros(len(LAGS), dtype=np.int64)
        sent = self.channel.transmitted(first + LAGS[0], self.n + LAGS[-1] - LAGS[0])
        dec = np.asarray(out["dec"])
        return np.array([np.count_nonzero(dec != sent[k:k + self.n]) for k in range(len(LAGS))])

    def execute(self, cycles):
        for _ in range(RESET_CYCLES):
            self.step(0)
        for _ in range(SETTLE_CYCLES):
            self.step(1)
        for addr, value in self.fields.items():
            self.write(addr, value)
        ctrl = self.fields.get(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1])
        self.write(seq.ADDR_SEQ_CTRL, ctrl | seq.CTRL_AUTO)
        start = self.cycle + 1

        trace = []
        window_errors = window_locked = 0
        stretch_errors = stretch_symbols = 0
        held_since = None
        first_target = None
        last_restarts = None
        last_entry = start
        converged = None
        traffic_end = None
        target = seq.DATA_VALID if self.full else seq.CW_LOCK
        while self.cycle - start < cycles:
            out = self.step(1)
            shown = out["seq"]
            step = shown["step"]
            restarts = tuple(shown["restarts"])
            if restarts != last_restarts or out["control"].cdr_restart:
                last_restarts = restarts
                held_since = None
                stretch_errors = stretch_symbols = 0
            if out["control"].cdr_restart:
                last_entry = self.cycle
            errors = self.slicer_errors(out)
            window_errors += errors
            window_locked += int(out["cdr"]["phase_lock"])
            if step == target and out["cdr"]["phase_lock"]:
                if first_target is None:
                    first_target = self.cycle - start
                if held_since is None:
                    held_since = self.cycle
                    stretch_errors = stretch_symbols = 0
                stretch_errors += errors
                stretch_symbols += self.n
            else:
                held_since = None
            if (self.cycle - start + 1) % WINDOW == 0:
                adapted = out["adapt"]
                trace.append({"cycle": self.cycle - start + 1, "step": step, "code": out["code"],
                              "ser": float(np.min(window_errors)) / (self.n * WINDOW),
                              "lag": LAGS[int(np.argmin(window_errors))], "locked": window_locked / WINDOW,
                              "h0": adapted["h0"], "h1": adapted["h1"], "levels": list(adapted["levels"]),
                              "taps": [int(v) for v in out["ffe"]["active"][:fe.BUILDS[self.build]["taps"]]],
                              "integ": out["cdr"]["integ"]})
                window_errors = window_locked = 0
            if self.full:
                if converged is None and any(r["valid"] for r in self.records[-1:]):
                    converged = self.cycle - start
                    traffic_end = self.cycle + TRAFFIC
                if traffic_end is not None and self.cycle >= traffic_end:
                    break
            elif held_since is not None and self.cycle - held_since + 1 >= HOLD_CYCLES:
                break

        result = {"build": self.build, "first_target": first_target, "cycles_run": self.cycle - start + 1,
                  "restarts": {name: count for name, count in zip(CAUSE_NAMES, last_restarts[1:]) if count},
                  "final_step": seq.STEP_NAMES[step], "trace": trace,
                  "last_acquire_entry": last_entry - start}
        if self.full:
            result["first_valid"] = converged
            right, problems = (0, ["no valid codeword"]) if converged is None else \
                self.bench.payload_check(self, self.link, converged + start)
            result["payload_right"] = right
            result["payload_problems"] = problems
            result["converged"] = converged is not None and not problems and right >= TRAFFIC // 2
        else:
            held = 0 if held_since is None else self.cycle - held_since + 1
            ser = float(np.min(stretch_errors)) / stretch_symbols if stretch_symbols else None
            result["held"] = held
            result["held_from"] = None if held_since is None else held_since - start
            result["stretch_ser"] = ser
            result["converged"] = held >= HOLD_CYCLES and ser is not None and ser < SER_LIMIT
        return result


CAUSE_NAMES = ["LOS", "PHASE_LOSS", "EYE_LOSS", "CW_LOSS", "CDR_TIMEOUT", "EST_TIMEOUT",
               "LOCK_TIMEOUT", "LOCK_LIMIT"]


def job(args):
    build, ratio, phase, seed, name, fields, full, noise, cycles = args
    began = time.time()
    result = Run(build, ratio, phase, seed, fields, full, noise).execute(cycles)
    result.update({"ratio": ratio, "phase": phase, "seed": seed, "candidate": name,
                   "fields": {f"{k:#05x}": f"{v:#x}" for k, v in fields.items()}, "full": full,
                   "seconds": round(time.time() - began, 1)})
    return result


def summary(result):
    text = (f"{result['candidate']:>14} {result['build']:5} {result['ratio']} phase {result['phase']:+.2f} "
            f"seed {result['seed']}: {'CONVERGED' if result['converged'] else 'not converged'}")
    if result["full"]:
        text += f", first valid {result['first_valid']}, payload right {result['payload_right']}"
        if result["payload_problems"]:
            text += f" {result['payload_problems']}"
    else:
        ser = result["stretch_ser"]
        text += (f", CW_LOCK first at {result['first_target']}, held {result['held']} from "
                 f"{result['held_from']}, slicer SER {'-' if ser is None else f'{ser:.2e}'}")
    last = result["trace"][-1] if result["trace"] else {}
    text += (f", restarts {result['restarts']}, final {result['final_step']}, "
             f"{result['cycles_run']} cycles, {result['seconds']} s")
    if last:
        text += (f"\n      last window: ser {last['ser']:.3f} lock {last['locked']:.2f} code {last['code']} "
                 f"h0 {last['h0']} h1 {last['h1']} levels {last['levels']} taps {last['taps'][:9]}")
    return text


def run_key(result):
    return (result["candidate"], result["build"], float(result["ratio"]), float(result["phase"]), int(result["seed"]))


def print_table(results, bound=None):
    """Converged runs and the latest first valid codeword of each case. With
    a bound, a run that converged later than it counts as a failure."""
    cases = {}
    for result in results:
        cases.setdefault((result["candidate"], result["build"], result["ratio"]), []).append(result)
    print(f"{'candidate':>22} {'build':5} {'ratio':5} {'converged':>10} {'worst first valid':>18}  failures")
    for (name, build, ratio), runs in sorted(cases.items()):
        good = [r for r in runs if r["converged"] and (bound is None or r["first_valid"] <= bound)]
        worst = max((r["first_valid"] for r in good), default=None)
        failures = [f"seed {r['seed']} phase {r['phase']:+.3f} ({r['final_step']}, first valid {r.get('first_valid')}, "
                    f"restarts {r['restarts']})" for r in runs if r not in good]
        print(f"{name:>22} {build:5} {ratio:5} {len(good):>4} / {len(runs):<3} {str(worst):>18} "
              f" {'; '.join(failures)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--ratios", default="0.3,0.5,0.7")
    parser.add_argument("--phases", default="-0.4,0.0,0.3", help="initial phases in UI")
    parser.add_argument("--seed", type=int, default=700)
    parser.add_argument("--seeds", type=int, default=1, help="seeds per initial phase")
    parser.add_argument("--candidates", default="reset",
                        help="names or addr=value lists, separated by ';'")
    parser.add_argument("--cycles", type=int, default=40000, help="cycles after AUTO")
    parser.add_argument("--noise", type=float, default=NOISE_RMS)
    parser.add_argument("--full", action="store_true", help="whole lane, DATA_VALID and payload")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/studies/conv_study.json")
    parser.add_argument("--trace", action="store_true", help="print the window trace")
    parser.add_argument("--skip", nargs="*", default=[], help="result files whose runs are not repeated")
    parser.add_argument("--table", nargs="*", help="only print the table of these result files")
    parser.add_argument("--bound", type=int, help="cycles from AUTO that count as converged in the table")
    args = parser.parse_args()
    if args.table:
        print_table([r for name in args.table for r in json.loads(pathlib.Path(name).read_text())], args.bound)
        return

    # seed-major order, so that a sweep stopped early has the same seeds in every case
    phases = [float(p) for p in args.phases.split(",")]
    jobs = []
    for repeat in range(args.seeds):
        for text in args.candidates.split(";"):
            fields = parse_candidate(text)
            for build in args.builds.split(","):
                for ratio in (float(r) for r in args.ratios.split(",")):
                    for index, phase in enumerate(phases):
                        seed = args.seed + repeat * len(phases) + index
                        jobs.append((build, ratio, phase, seed, text, fields, args.full, args.noise, args.cycles))
    done = {run_key(r) for name in args.skip for r in json.loads(pathlib.Path(name).read_text())}
    jobs = [item for item in jobs if run_key(dict(zip(("build", "ratio", "phase", "seed", "candidate"), item))) not in done]
    results = []
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with ProcessPoolExecutor(args.jobs) as pool:
        for future in as_completed([pool.submit(job, item) for item in jobs]):
            result = future.result()
            print(summary(result), flush=True)
            if args.trace:
                for t in result["trace"][::4]:
                    print(f"      {t['cycle']:6d} {seq.STEP_NAMES[t['step']]:11} code {t['code']:2d} "
                          f"ser {t['ser']:.3f} lag {t['lag']:+d} lock {t['locked']:.2f} h0 {t['h0']} h1 {t['h1']} "
                          f"lv {t['levels']} taps {t['taps'][:9]}", flush=True)
            results.append(result)
            with open(out, "w") as handle:
                json.dump(results, handle, indent=1, default=int)


if __name__ == "__main__":
    main()
