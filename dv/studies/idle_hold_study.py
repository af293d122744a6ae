"""Estimates through an all-zero payload in the lane model.

Each run is the stimulus of top:adapt_trims_idle_hold in the lane model
alone, with the seed setting the link and the sub-ADC mismatch as the test
does for its own seed: automatic bring-up on the 0.5 channel, 600 cycles of
traffic and 4,000 more of random payload, then 16,000 cycles of all-zero
payload with H0 and H1 read every 1,000 cycles. The bench's register reads
and the exact cycle of its AUTO write are not modelled, so a run does not
repeat the RTL run of the same seed cycle for cycle.

Run as ``python -m dv.studies.idle_hold_study --seed 451 --seeds 15 --taps-lock 6 7``
from the repository root.
"""

import argparse
import time

import numpy as np

from dv.model import adapt
from dv.model import seq
from dv.studies import bring_up_study

RATIO = 0.5
TRAFFIC = 600
SETTLE = 4000
IDLE_CYCLES = 16000
POLL = 1000
ESTIMATE_WANDER = 4


class IdleRun(bring_up_study.BringUp):
    def __init__(self, build, seed):
        top = bring_up_study.conv_study.bench_module(build)
        rng = np.random.default_rng(seed)
        offsets = rng.uniform(-1.5, 1.5, top.SUB_ADCS)
        gains = 1.0 + rng.uniform(-0.04, 0.04, top.SUB_ADCS)
        super().__init__(build, RATIO, seed, top.NOISE_RMS, False)
        self.link = top.link_for(RATIO, seed, sub_adc_offset=offsets, sub_adc_gain=gains)
        self.channel = self.link.channel

    def write(self, addr, data):
        out = self.step(1, {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr, "pwdata": data, "pstrb": 0xF})
        assert not out["pslverr"], f"write of {addr:#05x} refused"

    def execute(self, taps_lock):
        for _ in range(bring_up_study.RESET_CYCLES):
            self.step(0)
        for _ in range(bring_up_study.SETTLE_CYCLES):
            self.step(1)
        fields = adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_STEP][1] & ~(0xF << adapt.TAPS_LOCK_SHIFT)
        self.write(adapt.ADDR_ADAPT_STEP, fields | taps_lock << adapt.TAPS_LOCK_SHIFT)
        self.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
        start, found = self.wait_valid()
        if found is None:
            return None, [], set()
        for _ in range(TRAFFIC + SETTLE):
            self.step(1)

        # every symbol framed from here carries zero data
        self.link.stream.source.kind = "zeros"
        estimates = []
        steps = set()
        for _ in range(IDLE_CYCLES // POLL):
            shown = self.model.adapt.outputs()
            estimates.append((int(shown["h0"]), int(shown["h1"])))
            for _ in range(POLL):
                steps.add(self.step(1)["seq"]["step"])
        shown = self.model.adapt.outputs()
        estimates.append((int(shown["h0"]), int(shown["h1"])))
        return found - start, estimates, steps


def job(args):
    build, seed, taps_lock = args
    began = time.process_time()
    found, estimates, steps = IdleRun(build, seed).execute(taps_lock)
    moved = max((max(abs(h0 - estimates[0][0]), abs(h1 - estimates[0][1])) for h0, h1 in estimates), default=None)
    return {"build": build, "seed": seed, "taps_lock": taps_lock, "first_valid": found, "estimates": estimates,
            "moved": moved, "steps": sorted(seq.STEP_NAMES[step] for step in steps),
            "cpu_seconds": round(time.process_time() - began, 1)}


def describe(result):
    h0 = [pair[0] for pair in result["estimates"]] or [None]
    h1 = [pair[1] for pair in result["estimates"]] or [None]
    return (f"{result['build']} seed {result['seed']} TAPS_LOCK {result['taps_lock']}: first valid "
            f"{result['first_valid']}, H0 {min(h0)}..{max(h0)}, H1 {min(h1)}..{max(h1)}, moved {result['moved']}, "
            f"steps {result['steps']}, {result['cpu_seconds']} CPU-s")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--build", default="large", choices=["large", "small"])
    parser.add_argument("--seed", type=int, default=451)
    parser.add_argument("--seeds", type=int, default=15)
    parser.add_argument("--taps-lock", type=int, nargs="+", default=[7])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/studies/idle_hold_study.json")
    args = parser.parse_args()
    items = [(args.build, seed, lock) for seed in range(args.seed, args.seed + args.seeds) for lock in args.taps_lock]
    results = bring_up_study.run_jobs(job, items, args.jobs, args.out, describe)
    for lock in args.taps_lock:
        runs = [r for r in results if r["taps_lock"] == lock]
        beyond = [r["seed"] for r in runs if r["moved"] is None or r["moved"] > ESTIMATE_WANDER]
        left = [r["seed"] for r in runs if r["steps"] != ["DATA_VALID"]]
        print(f"TAPS_LOCK {lock}: estimates beyond {ESTIMATE_WANDER} in {len(beyond)} of {len(runs)} runs "
              f"(seeds {sorted(beyond)}), left DATA_VALID in seeds {sorted(left)}")


if __name__ == "__main__":
    main()
