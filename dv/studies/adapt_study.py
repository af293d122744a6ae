"""Design study of the adaptation engine: decimated sign-sign LMS on the three channels.

The loop is simulated word by word on the front-end arithmetic (trim, FFE,
speculative slicer). With the CDR loop closed the clock-recovery model moves
the interpolator and the first pre-cursor tap is held, with it open the code
stays at 0 and every tap but the main tap adapts. Votes, step sizes,
the held references, the accumulator widths and the clamps follow the unit
document. The vote pipeline is not modelled: the update of a period applies
from the first word after its last vote word. This is a study of the
algorithm, not the reference model.

Run as ``python -m dv.studies.adapt_study`` from the repository root.
"""

import argparse
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from dv.model import frontend as fe
from dv.model import gen_channels
from dv.model.channel import Channel, ChannelConfig

GROUP = 16
FRAC = 16
TRIM_FRAC = 21
HALF = 1 << (FRAC - 1)
TRIM_HALF = 1 << (TRIM_FRAC - 1)
VOTE_START = 5
RATIO_RESET = 96
START_TAPS_MAIN = 64
START_H0 = 64
START_H1 = 32
START_LEVELS = (-60, -20, 20, 60)
WINDOW = 256


def clamp_acc(acc, low, high, frac):
    return min(max(acc, low << frac), (high << frac) + (1 << frac) - 1)


class Engine:
    def __init__(self, build, steps, decim_log2, ratio=RATIO_RESET, cdr_closed=True,
                 groups=("taps", "estimates", "levels", "trims")):
        b = fe.BUILDS[build]
        self.n, self.s, self.taps = b["syms"], b["sub_adcs"], b["taps"]
        self.g = self.n // GROUP
        self.steps = steps
        self.period = 1 << max(decim_log2, 5)
        self.ratio = ratio
        self.cdr_closed = cdr_closed
        self.groups = set(groups)
        self.start_load()

    def start_load(self):
        coef = np.zeros(self.taps, dtype=np.int64)
        coef[fe.MAIN_TAP] = START_TAPS_MAIN
        self.load(coef, START_H0, START_H1, START_LEVELS, np.zeros(self.s, dtype=np.int64),
                  np.full(self.s, fe.GAIN_ONE, dtype=np.int64))

    def load(self, coef, h0, h1, levels, offsets, gains):
        self.tap = [(int(c) << FRAC) + HALF for c in coef]
        self.h = [(h0 << FRAC) + HALF, (h1 << FRAC) + HALF]
        self.level = [(v << FRAC) + HALF for v in levels]
        self.offset = [(int(v) << TRIM_FRAC) + TRIM_HALF for v in offsets]
        self.gain = [(int(v) << TRIM_FRAC) + TRIM_HALF for v in gains]

    # values seen by the data path
    def coef(self):
        return np.array([a >> FRAC for a in self.tap], dtype=np.int64)

    def det(self):
        return fe.DetConfig(h0=self.h[0] >> FRAC, h1=self.h[1] >> FRAC,
                            levels=tuple(a >> FRAC for a in self.level))

    def trims(self):
        return (np.array([a >> TRIM_FRAC for a in self.offset], dtype=np.int64),
                np.array([a >> TRIM_FRAC for a in self.gain], dtype=np.int64))

    def new_votes(self):
        return {"tap": np.zeros(self.taps, dtype=np.int64), "h0": 0, "h1": 0, "outer": 0,
                "inner1": 0, "inner2": 0, "offset": np.zeros(self.s, dtype=np.int64),
                "gain": np.zeros(self.s, dtype=np.int64)}

    def vote(self, votes, group, ext, dec, err, prev_dec):
        """Votes of one group of a slice word. ext holds taps-1 kept samples then the word."""
        pos = np.arange(group * GROUP, (group + 1) * GROUP)
        se = np.where(err[pos] == 1, 1, -1)
        prev = np.where(pos > 0, dec[pos - 1], prev_dec)
        sd = np.where(dec[pos] >= 2, 1, -1)
        sp = np.where(prev >= 2, 1, -1)
        main_sign = 1 if (self.tap[fe.MAIN_TAP] >> FRAC) >= 0 else -1
        for t in range(self.taps):
            sx = np.where(ext[self.taps - 1 + pos - t] >= 0, 1, -1)
            votes["tap"][t] += int(np.sum(se * sx))
        votes["h0"] += int(np.sum(se * sd))
        votes["h1"] += int(np.sum(se * sp))
        d = dec[pos]
        votes["outer"] += int(np.sum(se[(d == 0) | (d == 3)]))
        votes["inner1"] += int(np.sum(se[d == 1]))
        votes["inner2"] += int(np.sum(se[d == 2]))
        sub = (pos - fe.PRE_TAPS) % self.s
        np.add.at(votes["offset"], sub, se * main_sign)
        np.add.at(votes["gain"], sub, se * sd * main_sign)

    def update(self, votes):
        st = self.steps
        if "taps" in self.groups:
            shift = FRAC - st["taps"]
            for t in range(self.taps):
                if t == fe.MAIN_TAP or (t == fe.MAIN_TAP - 1 and self.cdr_closed):
                    continue
                self.tap[t] = clamp_acc(self.tap[t] - (int(votes["tap"][t]) << shift), -128, 127, FRAC)
        if "estimates" in self.groups:
            shift = FRAC - st["estimates"]
            h0 = clamp_acc(self.h[0] + (votes["h0"] << shift), -128, 127, FRAC)
            limit = (self.ratio * abs(h0 >> FRAC)) >> 7
            h1 = clamp_acc(self.h[1] + (votes["h1"] << shift), max(-limit, -128), min(limit, 127), FRAC)
            self.h = [h0, h1]
        if "levels" in self.groups:
            shift = FRAC - st["levels"]
            outer = votes["outer"] << shift
            low, high = self.level[0] + outer, self.level[3] + outer
            if clamp_acc(low, -128, 127, FRAC) == low and clamp_acc(high, -128, 127, FRAC) == high:
                self.level[0], self.level[3] = low, high
            self.level[1] = clamp_acc(self.level[1] + (votes["inner1"] << shift), -128, 127, FRAC)
            self.level[2] = clamp_acc(self.level[2] + (votes["inner2"] << shift), -128, 127, FRAC)
        if "trims" in self.groups:
            shift = TRIM_FRAC - st["trims"] - int(np.log2(self.s))
            for name, low, high in (("offset", -128, 127), ("gain", 0, 511)):
                v = votes[name]
                total = int(v.sum())
                acc = getattr(self, name)
                new = [a + ((total - self.s * int(vs)) << shift) for a, vs in zip(acc, v)]
                if all(clamp_acc(a, low, high, TRIM_FRAC) == a for a in new):
                    setattr(self, name, new)


def run(build, ratio, noise, steps, decim_log2, words, seed=1, mismatch=False, cdr_closed=True,
        initial=None, schedule=(), phase_ui=0.0):
    b = fe.BUILDS[build]
    n, s, taps = b["syms"], b["sub_adcs"], b["taps"]
    case = gen_channels.load_case(ratio)
    kwargs = {}
    if mismatch:
        rng = np.random.default_rng(seed + 100)
        kwargs = {"sub_adc_offset": rng.uniform(-1.5, 1.5, s), "sub_adc_gain": 1 + rng.uniform(-0.04, 0.04, s)}
    ideal_offset = -8.0 * np.resize(kwargs.get("sub_adc_offset", np.zeros(1)), s)
    ideal_gain = 256.0 / np.resize(kwargs.get("sub_adc_gain", np.ones(1)), s)
    cfg = ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"], noise_rms=noise,
                        initial_phase_ui=phase_ui, seed=seed, **kwargs)
    channel = Channel(cfg, n, s)
    eng = Engine(build, steps, decim_log2, cdr_closed=cdr_closed)
    if initial is not None:
        eng.load(*initial)
    kept = np.zeros(taps - 1, dtype=np.int64)
    carry = 0
    votes = eng.new_votes()
    sub = np.arange(n) % s
    trace = []
    errors = 0
    squared = 0.0
    count = 0
    stages = list(schedule)
    cdr = fe.CdrModel(build) if cdr_closed else None
    cdr_cfg = fe.CdrConfig(enable=True)
    code = 0
    for j in range(words):
        while stages and j >= stages[0][0]:
            eng.groups = set(stages.pop(0)[1])
        adc = channel.word(code)
        offset, gain = eng.trims()
        x = fe.trim_samples(adc, offset[sub], gain[sub])
        ext = np.concatenate([kept, x])
        coef = eng.coef()
        y = fe.saturate((fe.equalize(ext, coef, n, taps) + 32) >> 6, -128, 127)
        table = fe.target_table(eng.det())
        dec, err = fe.slice_word(y, table, carry)
        prev = np.concatenate([[carry], dec[:-1]])
        tx = channel.transmitted(j * n - fe.PRE_TAPS + channel.slip(), n)
        errors += int(np.sum(dec != tx))
        squared += float(np.sum((y - table[dec, prev]) ** 2))
        count += n
        phase = j % eng.period
        if VOTE_START <= phase < VOTE_START + eng.g:
            eng.vote(votes, phase - VOTE_START, ext, dec, err, carry)
            if phase == VOTE_START + eng.g - 1:
                eng.update(votes)
                votes = eng.new_votes()
        if cdr is not None:
            code, _ = cdr.step(dec, err, cdr_cfg)
        carry = int(dec[-1])
        kept = ext[-(taps - 1):]
        if (j + 1) % WINDOW == 0:
            det = eng.det()
            off, gn = eng.trims()
            trace.append({"cycle": j + 1, "code": code, "ser": errors / count, "mse": squared / count,
                          "taps": eng.coef().tolist(), "h0": det.h0, "h1": det.h1, "levels": det.levels,
                          "offset_spread": int(off[:s].max() - off[:s].min()),
                          "gain_spread": int(gn[:s].max() - gn[:s].min()),
                          "offset_mean": float(off[:s].mean()), "gain_mean": float(gn[:s].mean()),
                          "offset_residual": rms_residual(off[:s], ideal_offset),
                          "gain_residual": rms_residual(gn[:s], ideal_gain)})
            errors, squared, count = 0, 0.0, 0
    return trace


def rms_residual(trim, ideal):
    """Rms distance of the trims from the ideal ones, both taken about their means."""
    return float(np.sqrt(np.mean(((trim - trim.mean()) - (ideal - ideal.mean())) ** 2)))


def settle_cycle(trace, tail=8):
    """First window end after which the slicer makes no error and the MSE stays within
    1.5 times the mean of the last windows."""
    final = np.mean([t["mse"] for t in trace[-tail:]])
    for index in range(len(trace)):
        if all(t["mse"] <= 1.5 * final and t["ser"] == 0 for t in trace[index:]):
            return trace[index]["cycle"], final
    return None, final


ORDERS = {
    "all": (),
    "estimates-first": ((0, ("estimates", "levels")), (2048, ("taps", "estimates", "levels", "trims"))),
    "taps-first": ((0, ("taps",)), (2048, ("taps", "estimates", "levels", "trims"))),
    "estimates-long": ((0, ("estimates", "levels")), (6144, ("taps", "estimates", "levels", "trims"))),
    "scale-first": ((0, ("estimates",)), (1024, ("estimates", "levels")),
                    (2048, ("taps", "estimates", "levels", "trims"))),
}


def job(args):
    build, ratio, noise, steps, decim, words, seed, mismatch, cdr_closed, initial, order, phase = args
    trace = run(build, ratio, noise, steps, decim, words, seed, mismatch, cdr_closed, initial,
                ORDERS[order], phase)
    return args, trace


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--words", type=int, default=40000)
    parser.add_argument("--noise", type=float, default=0.7)
    parser.add_argument("--decim", type=int, default=5)
    parser.add_argument("--taps-step", type=int, default=6)
    parser.add_argument("--est-step", type=int, default=7)
    parser.add_argument("--level-step", type=int, default=6)
    parser.add_argument("--trim-step", type=int, default=4)
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--ratios", default="0.3,0.5,0.7")
    parser.add_argument("--mismatch", action="store_true")
    parser.add_argument("--open", action="store_true", help="CDR loop open, first pre-cursor tap adapts")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--order", default="all", choices=sorted(ORDERS))
    parser.add_argument("--phase", type=float, default=0.0)
    args = parser.parse_args()
    steps = {"taps": args.taps_step, "estimates": args.est_step, "levels": args.level_step,
             "trims": args.trim_step}
    jobs = [(b, float(r), args.noise, steps, args.decim, args.words, 1, args.mismatch, not args.open, None,
             args.order, args.phase)
            for b in args.builds.split(",") for r in args.ratios.split(",")]
    with ProcessPoolExecutor(args.jobs) as pool:
        for (build, ratio, *_), trace in pool.map(job, jobs):
            cycle, final = settle_cycle(trace)
            last = trace[-1]
            half = trace[len(trace) // 2:]
            wander = {key: max(t[key] for t in half) - min(t[key] for t in half) for key in ("h0", "h1", "code")}
            print(f"{build} {ratio}: settled at {cycle} cycles, mse {final:.2f}, ser {last['ser']:.2e}, "
                  f"h0 {last['h0']} h1 {last['h1']} levels {last['levels']} "
                  f"offset spread {last['offset_spread']} mean {last['offset_mean']:.2f} "
                  f"gain spread {last['gain_spread']} mean {last['gain_mean']:.2f} "
                  f"trim residual rms {last['offset_residual']:.1f} {last['gain_residual']:.1f} "
                  f"(start {trace[0]['offset_residual']:.1f} {trace[0]['gain_residual']:.1f})")
            print("   taps", last["taps"])
            print(f"   second half ranges: h0 {wander['h0']}, h1 {wander['h1']}, code {wander['code']}")
            for t in trace[:: max(1, len(trace) // 8)]:
                print(f"   {t['cycle']:6d} code {t['code']:2d} mse {t['mse']:7.2f} ser {t['ser']:.2e} h0 {t['h0']} h1 {t['h1']} "
                      f"lv {t['levels']}")


if __name__ == "__main__":
    main()
