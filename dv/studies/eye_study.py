"""Eye-lock share per lock window in the bit-exact lane model.

The lane runs as in conv_study (automatic mode, no detector, lock timeout 0,
so the sequencer holds CW_LOCK with every group adapting). EYE_LIMIT is
written 255 so that no eye loss restarts the lane, and the share
E1 * 1024 / (N W) of every completed lock window is recorded with the step,
eye arm and phase lock of its end. After convergence four damaged copies of
the lane are run on: the active taps with the main tap inverted, with the
largest side tap or the first pre-cursor tap of the other sign, and the start
set loaded with adaptation stopped. A last case brings the lane up in manual
mode on the start set with no adaptation at all.

Run as ``python -m dv.studies.eye_study --jobs 2`` from the repository root.
"""

import argparse
import copy
import json
import pathlib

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
START_WINDOWS = 16
CYCLE_LIMIT = 60000
RESET_CYCLES = 4
RATIOS = (0.3, 0.5, 0.7)


class Lane:
    def __init__(self, build, ratio, noise, jitter, seed, fraction):
        self.build = build
        self.eye_cfg = EYE_LIMIT_OPEN << 8 | fraction
        self.n = fe.BUILDS[build]["syms"]
        bench = conv_study.bench_module(build)
        self.link = bench.Link(ratio, noise_rms=noise, initial_phase_ui=0.05, adc_offset=40, seed=seed,
                               **(JITTER if jitter else {}))
        self.channel = self.link.channel
        self.model = RxdspModel(build, detector=False)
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
            self.windows.append({"cycle": self.cycle, "step": out["seq"]["step"],
                                 "arm": bool(out["seq"]["eye_arm"]), "phase_lock": bool(shown["phase_lock"]),
                                 "share": shown["eye_count"] * 1024 / (self.n * window)})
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


def run_damaged(lane, kind):
    """Applies one damage to a converged lane and returns the windows that
    end after it, up to the first restart."""
    if kind in ("inverted_main", "side_tap_sign", "pre_tap_sign"):
        taps = [int(v) for v in lane.out["ffe"]["active"][:fe.BUILDS[lane.build]["taps"]]]
        if kind == "inverted_main":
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
        # adaptation stopped, then the start set loaded into the active bank
        lane.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1])
        lane.write(fe.ADDR_ENABLE, fe.ENABLE_CDR | fe.ENABLE_EYE_ARM)
        lane.write(fe.ADDR_CMD, fe.CMD_START_LOAD)
        detail = {}
    first = len(lane.windows)
    restarts = tuple(lane.out["seq"]["restarts"])
    while len(lane.windows) - first < DAMAGE_WINDOWS + 1:
        out = lane.step()
        if tuple(out["seq"]["restarts"]) != restarts:
            detail["restart_at"] = len(lane.windows) - first
            break
    # the first window after the damage starts before it
    return lane.windows[first + 1:], detail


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
    build, ratio, noise, jitter, seed, fraction = args
    result = {"build": build, "ratio": ratio, "noise": noise, "jitter": jitter, "seed": seed, "fraction": fraction}
    lane = Lane(build, ratio, noise, jitter, seed, fraction)
    accepted, restarts = converge(lane)
    result["converged"] = summary(accepted)
    result["restarts"] = list(restarts)
    result["shares"] = [round(w["share"], 2) for w in accepted]
    acquire = [w for w in lane.windows if w["step"] in (seq.CDR_ACQUIRE,) and w["phase_lock"]]
    result["acquire_start_set"] = summary(acquire)
    if len(accepted) >= ACCEPT_WINDOWS:
        for kind in ("inverted_main", "side_tap_sign", "pre_tap_sign", "start_set_loaded"):
            damaged = copy.deepcopy(lane)
            windows, detail = run_damaged(damaged, kind)
            result[kind] = {**summary(windows), **detail, "shares": [round(w["share"], 2) for w in windows],
                            "phase": [w["phase_lock"] for w in windows]}
    manual = Lane(build, ratio, noise, jitter, seed, fraction)
    windows = start_set_manual(manual)
    result["start_set_manual"] = {**summary(windows), "shares": [round(w["share"], 2) for w in windows]}
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--ratios", default=",".join(str(r) for r in RATIOS))
    parser.add_argument("--seed", type=int, default=470)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/studies/eye_study.json")
    parser.add_argument("--fraction", type=int, default=24, help="CDR_EYE_CFG.FRACTION of the runs")
    parser.add_argument("--cases", default="target,jitter,low",
                        help="target noise without and with jitter, low noise without jitter, or zero noise")
    parser.add_argument("--skip", nargs="*", default=[], help="result files whose cases are not repeated")
    args = parser.parse_args()
    jobs = []
    for build in args.builds.split(","):
        for ratio in (float(r) for r in args.ratios.split(",")):
            cases = args.cases.split(",")
            noises = {"target": (TARGET_NOISE[build][ratio], False), "jitter": (TARGET_NOISE[build][ratio], True),
                      "low": (LOW_NOISE, False), "zero": (0.0, False)}
            for case in cases:
                noise, jitter = noises[case]
                jobs.append((build, ratio, noise, jitter, args.seed + RATIOS.index(ratio), args.fraction))
    done = [json.loads(pathlib.Path(name).read_text()) for name in args.skip]
    results = [result for part in done for result in part]
    seen = {(r["build"], r["ratio"], r["noise"], r["jitter"], r.get("fraction", 24)) for r in results}
    jobs = [item for item in jobs if item[:4] + item[5:] not in seen]
    # the largest accepted shares (0.7 channel, jitter) and the smallest rejected ones (low noise) first
    jobs.sort(key=lambda item: (item[1] != 0.7, not (item[3] or item[2] == LOW_NOISE), item[0]))
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    with ProcessPoolExecutor(args.jobs) as pool:
        for result in pool.map(job, jobs):
            results.append(result)
            line = {k: v for k, v in result.items() if k != "shares"}
            print(json.dumps(line, default=str), flush=True)
            out.write_text(json.dumps(results, indent=1, default=str))


if __name__ == "__main__":
    main()
