"""Rotation spans of a lane in DATA_VALID across a short drop of its input.

Each run is the stimulus of top:seq_short_drop in the lane model alone: the
bench's link for the seed on the 0.5 channel, the AUTO write, 600 cycles of
traffic after the first valid codeword, then 40 cycles of 20 LSB rms noise
(or zeros) in place of the ADC word while the channel runs on underneath.
Every rotation span that ends from 600 cycles before the end of the drop is
printed with its sum against ROT_DEAD, and so is every product of the
rotational detector near the drop that exceeds a sixth of ROT_DEAD.

Run as ``python -m dv.studies.short_drop_study --builds large --seeds 380``
from the repository root.
"""

import argparse

import numpy as np

from dv.model import seq
from dv.studies.bring_up_study import LEAD_CYCLES, RESET_CYCLES, SETTLE_CYCLES, BringUp

NOISE_RMS = 1.0
DROP_CYCLES = 40
DROP_RMS = 20.0
TRAFFIC = 600
NEAR = 60


class DropRun(BringUp):
    def __init__(self, build, seed, kind="noise", shift=0, after=1500):
        super().__init__(build, 0.5, seed, NOISE_RMS, False)
        # the bench draws the drop's noise from its own generator of the seed
        self.rng = np.random.default_rng(seed)
        self.kind = kind
        self.shift = shift
        self.after = after
        self.forced = None
        self.products = []

    def step(self, rst_n, apb=None):
        index = len(self.records)
        forced = self.forced is not None and self.forced[0] <= index < self.forced[1]
        if forced:
            plain = self.channel.word

            def word(code):
                plain(code)
                if self.kind == "zero":
                    return np.zeros(self.top.SYMS, dtype=np.int64)
                noise = np.rint(self.rng.normal(0.0, DROP_RMS, self.top.SYMS))
                return np.clip(noise, -64, 63).astype(np.int64)

            self.channel.word = word
        try:
            out = super().step(rst_n, apb)
        finally:
            if forced:
                self.channel.word = plain
        detector = self.model.cdr
        # a product set up in this cycle enters the spans in the next
        if detector.product_valid:
            self.products.append((index + 1, detector.product, detector.pair_votes, detector.pair_change))
        return out

    def run(self):
        for _ in range(RESET_CYCLES):
            self.step(0)
        for _ in range(SETTLE_CYCLES + LEAD_CYCLES - 1):
            self.step(1)
        ctrl = seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO
        self.step(1, {"psel": 1, "penable": 1, "pwrite": 1, "paddr": seq.ADDR_SEQ_CTRL, "pwdata": ctrl,
                      "pstrb": 0xF})
        start, found = self.wait_valid()
        if found is None:
            return None
        for _ in range(TRAFFIC + self.shift):
            self.step(1)
        first = len(self.records)
        self.forced = (first, first + DROP_CYCLES)
        for _ in range(DROP_CYCLES + self.after):
            self.step(1)
        return first + DROP_CYCLES


def report(build, seed, kind, shift, after):
    run = DropRun(build, seed, kind, shift, after)
    damaged = run.run()
    if damaged is None:
        print(f"{build} seed {seed}: no valid codeword within the bound")
        return
    cfg = run.model.cdr_regs.config(True, 0)
    dead = cfg.rot_mant << cfg.rot_exp
    steps = [item[0] for item in run.trace]
    entries = [i - damaged for i in range(damaged, len(steps))
               if steps[i] == seq.CDR_ACQUIRE and steps[i - 1] != seq.CDR_ACQUIRE]
    print(f"{build} seed {seed} {kind} shift {shift}: drop ends at cycle {damaged}, CDR acquire entered at "
          f"{entries} cycles after it, final step {seq.STEP_NAMES[steps[-1]]}")
    for cycle, total, rotating, locked in run.model.cdr.spans:
        if cycle - 1 >= damaged - TRAFFIC:
            print(f"  span ends at drop {cycle - 1 - damaged:+}: sum {total} ({total / dead:+.2f} ROT_DEAD), "
                  f"Rt {int(rotating)}, phase lock {int(locked)}")
    for index, product, votes, change in run.products:
        if abs(index - damaged) <= NEAR and abs(product) > dead / 6:
            print(f"  product at drop {index - damaged:+}: {product} ({product / dead:+.2f} ROT_DEAD), "
                  f"vote sum {votes}, magnitude change {change}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--builds", default="large")
    parser.add_argument("--seeds", default="380", help="comma-separated")
    parser.add_argument("--kind", choices=("noise", "zero"), default="noise")
    parser.add_argument("--shift", type=int, default=0, help="cycles added to the traffic before the drop")
    parser.add_argument("--after", type=int, default=1500, help="cycles run after the drop")
    args = parser.parse_args()
    for build in args.builds.split(","):
        for seed in (int(value) for value in args.seeds.split(",")):
            report(build, seed, args.kind, args.shift, args.after)


if __name__ == "__main__":
    main()
