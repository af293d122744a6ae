"""Span sums of the rotational detector: a locked lane under the target 3 jitter
against slow slips and rotations.

The front end of cdr_acq_study (channel, capture, the case's FFE and the slicer)
feeds the bit-exact clock-recovery model. Locked runs close the loop at 0 ppm
with the dead zones out of reach, so the sums are those of a lane that never
steps, and report the largest |SF| and |SR| after the first phase lock. Slip
runs open the loop (KP_SHIFT and KI_SHIFT 31, FD_EN clear) with the line at a
fixed rate and report the smallest |SR| of a span and the smallest |SF|.
"""

import argparse
import json
import pathlib
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from dv.model import cdr
from dv.studies import cdr_acq_study as acq
from dv.studies.bring_up_study import TARGET_NOISE

OUT_OF_REACH = {"fast_mant": 255, "fast_exp": 31, "rot_mant": 255, "rot_exp": 31}
OPEN_LOOP = {"kp_shift": 31, "ki_shift": 31, "fd_enable": False}


class SpanProbe(cdr.CdrModel):
    def attach(self):
        self.fast = []
        self.rotation = []

    def _rotation(self, cfg):
        if self.product_valid and not cfg.restart:
            fast_sum = self.fast_sum + self.product
            if self.fast_count + 1 >= 1 << cfg.fast_log2:
                self.fast.append((self.cycle, fast_sum))
            rot_sum = self.rot_span_sum + self.product
            if self.rot_count + 1 >= 1 << cfg.rot_log2:
                self.rotation.append((self.cycle, rot_sum))
        super()._rotation(cfg)


def run(case):
    build, ratio, kind, rate, phase, cycles, seed, jitter = case
    noise = TARGET_NOISE[build][ratio]
    ppm = rate * acq.SLEW_PPM[build]
    acq.NOISE_RMS = noise
    front = acq.FrontEnd(build, ratio, ppm, phase, seed, jitter)
    loop = SpanProbe(build)
    loop.attach()
    overrides = dict(OUT_OF_REACH)
    if kind == "slip":
        overrides.update(OPEN_LOOP)
    config = acq.loop_config(build, overrides)
    lock_at = None
    for cycle in range(cycles):
        loop.cycle = cycle
        dec, err, error = front.step(loop.code)
        loop.step(dec, err, error, front.spacing, config)
        if loop.phase_lock and lock_at is None:
            lock_at = cycle
    start = (lock_at if kind == "locked" else 1100) or cycles
    fast = [abs(v) for c, v in loop.fast if c >= start]
    rotation = [abs(v) for c, v in loop.rotation if c >= start]
    signed = [v for c, v in loop.rotation if c >= start]
    return {"build": build, "ratio": ratio, "kind": kind, "rate": rate, "phase": phase, "seed": seed,
            "jitter": jitter, "lock_at": lock_at, "spans": len(rotation),
            "fast_max": max(fast, default=None), "fast_p99": float(np.percentile(fast, 99)) if fast else None,
            "fast_median": float(np.median(fast)) if fast else None,
            "rot_max": max(rotation, default=None), "rot_min": min(rotation, default=None),
            "rot_signed": signed}


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--builds", nargs="+", default=["large", "small"])
    parser.add_argument("--ratios", nargs="+", type=float, default=[0.3, 0.5, 0.7])
    parser.add_argument("--cycles", type=int, default=20_000)
    parser.add_argument("--rates", nargs="+", type=float, default=[0.1, -0.1, 0.3, -0.3])
    parser.add_argument("--seeds", type=int, default=2)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--slip-jitter", nargs="+", type=int, default=[1, 0])
    parser.add_argument("--kinds", nargs="+", default=["locked", "slip"])
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build/studies/rotation_study.json"))
    args = parser.parse_args()
    cases = []
    for build in args.builds:
        for ratio in args.ratios:
            for seed in range(args.seeds):
                if "locked" in args.kinds:
                    cases.append((build, ratio, "locked", 0.0, 0.1, args.cycles, 80 + seed, True))
                    cases.append((build, ratio, "locked", 0.0, 0.1, args.cycles, 90 + seed, False))
                for rate in args.rates if "slip" in args.kinds else ():
                    # the slew limit is one step per cycle, so a rate is in steps per cycle
                    for jitter in args.slip_jitter:
                        cases.append((build, ratio, "slip", rate, 0.3 * seed, args.cycles // 2, 100 + seed,
                                      bool(jitter)))
    rows = []
    with ProcessPoolExecutor(args.jobs) as pool:
        for row in pool.map(run, cases):
            rows.append(row)
            shown = {k: (f"{v:.3g}" if isinstance(v, float) else v) for k, v in row.items() if k != "rot_signed"}
            print(json.dumps(shown), flush=True)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(json.dumps(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
