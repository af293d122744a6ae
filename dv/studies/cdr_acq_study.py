"""Model study of clock-recovery acquisition: frequency detector, lock flags, grid.

The front end (channel, capture, FFE and slicer) runs on the bit-exact unit
models of dv/model, delayed as the clock recovery sees them, and the loop is
the bit-exact clock-recovery model with the register settings of reset.
"""

import argparse
import json
import pathlib
import sys
import time
from collections import deque
from concurrent.futures import ProcessPoolExecutor
import numpy as np

from dv.model import cdr
from dv.model import frontend as fe
from dv.model import gen_channels
from dv.model.channel import Channel, ChannelConfig

SLEW_PPM = {"large": 1e6 / (64 * 160), "small": 1e6 / (64 * 80)}
ONE = 1 << 24
NOISE_RMS = 1.0
SJ_AMPLITUDE_UI = 0.2
SJ_FREQUENCY = 1 / 2000
SLICE_DELAY = 5
ERROR_DELAY = 1
RATIOS = (0.3, 0.5, 0.7)
FRACTIONS = (-0.9, -0.75, -0.6, -0.3, 0.0, 0.3, 0.6, 0.75, 0.9)
PHASES = tuple(np.arange(8) / 8 - 0.5)
GRID_CYCLES = 6000
LOCK_BUDGET = 4000
DEFAULT_OUT = pathlib.Path("build") / "studies" / "cdr_acq_study.json"


class StudyChannel(Channel):
    """Channel whose symbol store drops what no later word can reach, so long
    runs cost the same per word as short ones."""

    def transmitted(self, first, count):
        need = first + count - self.sym_base - len(self.symbols)
        if need > 0:
            drop = max(0, first - self.sym_base - 4 * self.n)
            extra = np.asarray(self.source(need + 4096 * self.n), dtype=np.int64)
            self.symbols = np.concatenate([self.symbols[drop:], extra])
            self.sym_base += drop
        start = first - self.sym_base
        return self.symbols[start:start + count]


def slice_word_fast(eq, table, carry):
    """fe.slice_word with the decision chain resolved by a prefix over the word."""
    eq = np.asarray(eq, dtype=np.int64)
    distance = np.abs(eq[:, None, None] - table[None, :, :])
    decision = np.argmin(distance, axis=1)
    chosen = table[decision, np.arange(4)[None, :]]
    positive = (eq[:, None] >= chosen).astype(np.int64)
    chain = decision.copy()
    n = len(eq)
    shift = 1
    rows = np.arange(n)[:, None]
    while shift < n:
        chain[shift:] = chain[rows[shift:], chain[:-shift]]
        shift *= 2
    dec = chain[:, carry]
    previous = np.concatenate([[carry], dec[:-1]])
    err = positive[np.arange(n), previous]
    return dec, err


class FrontEnd:
    """Channel, capture, FFE and slicer of one run, delayed as the loop sees them."""

    def __init__(self, build, ratio, ppm, phase, seed, jitter=False):
        case = gen_channels.load_case(ratio)
        setting = case["builds"][build]
        self.n = fe.BUILDS[build]["syms"]
        self.taps = fe.BUILDS[build]["taps"]
        cfg = ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"],
                            noise_rms=NOISE_RMS, ppm=ppm, initial_phase_ui=phase, seed=seed,
                            sj_amplitude_ui=SJ_AMPLITUDE_UI if jitter else 0.0,
                            sj_frequency=SJ_FREQUENCY)
        self.channel = StudyChannel(cfg, self.n, fe.BUILDS[build]["sub_adcs"])
        self.coef = np.asarray(setting["ffe"], dtype=np.int64)
        self.table = fe.target_table(fe.DetConfig(h0=setting["det_h0"], h1=setting["det_h1"],
                                                  levels=tuple(setting["det_levels"])))
        self.spacing = int(self.table[2, 0] - self.table[1, 0])
        self.kept = np.zeros(self.taps - 1, dtype=np.int64)
        self.carry = 0
        zero = np.zeros(self.n, dtype=np.int64)
        self.slices = deque([(zero, zero)] * SLICE_DELAY)
        self.errors = deque([zero] * (SLICE_DELAY + ERROR_DELAY))

    def step(self, code):
        adc = self.channel.word(code)
        sample = fe.trim_samples(adc, 0, fe.GAIN_ONE)
        history = np.concatenate([self.kept, sample])
        acc = fe.equalize(history, self.coef, self.n, self.taps)
        self.kept = history[-(self.taps - 1):]
        eq = fe.saturate((acc + 32) >> 6, -128, 127)
        dec, err = slice_word_fast(eq, self.table, self.carry)
        previous = np.concatenate([[self.carry], dec[:-1]])
        error = eq - self.table[dec, previous]
        self.carry = int(dec[-1])
        self.slices.append((dec, err))
        self.errors.append(error)
        dec_seen, err_seen = self.slices.popleft()
        return dec_seen, err_seen, self.errors.popleft()


def loop_config(build, overrides):
    config = cdr.CdrRegisters(build).config(True, 0)
    for name, value in overrides.items():
        setattr(config, name, value)
    return config


def run(build, ratio, ppm, phase, cycles, overrides, seed=1, jitter=False, trace_every=0):
    front = FrontEnd(build, ratio, ppm, phase, seed, jitter)
    loop = cdr.CdrModel(build)
    config = loop_config(build, overrides)
    lock_at = None
    fd_last = None
    steps = 0
    lock_read = np.zeros(cycles, dtype=bool)
    slip = np.zeros(cycles, dtype=np.int64)
    integ = np.zeros(cycles, dtype=np.int64)
    for cycle in range(cycles):
        dec, err, error = front.step(loop.code)
        slip[cycle] = front.channel.slip()
        loop.step(dec, err, error, front.spacing, config)
        integ[cycle] = loop.integ
        lock_read[cycle] = loop.phase_lock
        if loop.phase_lock and lock_at is None:
            lock_at = cycle
        if loop.fd_count != steps:
            steps = loop.fd_count
            fd_last = cycle
        if trace_every and cycle % trace_every == 0:
            print(cycle, loop.code, f"{loop.integ / ONE * SLEW_PPM[build]:+.2f}", loop.phase_lock,
                  loop.fd_count, slip[cycle], file=sys.stderr)
    return {"lock_read": lock_read, "slip": slip, "integ": integ, "lock_at": lock_at,
            "fd_steps": loop.fd_count, "fd_last": fd_last,
            "slip_last": int(np.nonzero(np.diff(slip))[0][-1]) + 1 if np.any(np.diff(slip)) else 0}


def integ_ppm(build, integ):
    return integ / ONE * SLEW_PPM[build]


def grid_point(args):
    build, ratio, fraction, phase, cycles, settings, seed = args
    ppm = fraction * SLEW_PPM[build]
    result = run(build, ratio, ppm, phase, cycles, settings, seed=seed)
    lock_at = result["lock_at"]
    band = max(0.05 * abs(ppm), 1.0)
    tail = integ_ppm(build, result["integ"][-1000:])
    lost = False
    slips = 0
    if lock_at is not None:
        after = result["slip"][lock_at:]
        slips = int(np.count_nonzero(np.diff(after)))
        lost = not result["lock_read"][lock_at:].all()
    settle_end = abs(tail[-1] - ppm)
    settle_worst = float(np.max(np.abs(tail - ppm)))
    ok = (lock_at is not None and lock_at < LOCK_BUDGET and slips == 0 and not lost
          and settle_worst <= band)
    return {"build": build, "ratio": ratio, "fraction": fraction, "ppm": ppm, "phase": float(phase),
            "lock_at": lock_at, "slips": slips, "lost": lost, "integ_end": float(tail[-1]),
            "settle_end": float(settle_end), "settle_worst": settle_worst, "band": band,
            "fd_steps": result["fd_steps"], "fd_last": result["fd_last"],
            "slip_last": result["slip_last"], "ok": bool(ok)}


def beyond_point(args):
    build, ratio, ppm, phase, cycles, settings, seed, jitter = args
    result = run(build, ratio, ppm, phase, cycles, settings, seed=seed, jitter=jitter)
    reads = result["lock_read"]
    first = int(np.argmax(reads)) if reads.any() else None
    slips = int(np.count_nonzero(np.diff(result["slip"])))
    lock_at = result["lock_at"]
    held = bool(lock_at is not None and reads[lock_at:].all())
    return {"build": build, "ratio": ratio, "ppm": ppm, "phase": float(phase), "jitter": jitter,
            "cycles": cycles, "lock_cycles": int(reads.sum()), "first_lock": first,
            "held_after_lock": held, "slips": slips,
            "integ_end": float(integ_ppm(build, result["integ"][-1]))}


def summarize(rows):
    table = {}
    for row in rows:
        key = (row["build"], row["ratio"], row["fraction"])
        entry = table.setdefault(key, {"ok": 0, "runs": 0, "lock_max": 0, "settle_max": 0.0,
                                       "slips": 0, "lost": 0})
        entry["runs"] += 1
        entry["ok"] += row["ok"]
        entry["lock_max"] = max(entry["lock_max"], row["lock_at"] if row["lock_at"] is not None else 10**9)
        entry["settle_max"] = max(entry["settle_max"], row["settle_worst"] / row["band"])
        entry["slips"] += row["slips"]
        entry["lost"] += row["lost"]
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--builds", nargs="+", default=["large", "small"])
    parser.add_argument("--ratios", nargs="+", type=float, default=list(RATIOS))
    parser.add_argument("--fractions", nargs="+", type=float, default=list(FRACTIONS))
    parser.add_argument("--phases", type=int, default=len(PHASES))
    parser.add_argument("--cycles", type=int, default=GRID_CYCLES)
    parser.add_argument("--beyond-cycles", type=int, default=200_000)
    parser.add_argument("--jitter-cycles", type=int, default=20_000)
    parser.add_argument("--parts", nargs="+", default=["grid", "beyond", "jitter"])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--set", nargs="*", default=[], help="register field overrides, name=value")
    parser.add_argument("--out", type=pathlib.Path, default=DEFAULT_OUT)
    args = parser.parse_args()

    settings = {}
    for item in args.set:
        name, value = item.split("=")
        settings[name] = int(value)
    phases = np.arange(args.phases) / args.phases - 0.5
    started = time.time()
    report = {"settings": settings, "command": " ".join(sys.argv)}
    with ProcessPoolExecutor(args.jobs) as pool:
        if "grid" in args.parts:
            jobs = [(b, r, f, p, args.cycles, settings, 10 + i)
                    for b in args.builds for r in args.ratios for f in args.fractions
                    for i, p in enumerate(phases)]
            rows = []
            for row in pool.map(grid_point, jobs):
                rows.append(row)
                print("point", json.dumps(row), flush=True)
            report["grid"] = rows
            for (build, ratio, fraction), e in sorted(summarize(rows).items()):
                print(f"{build:5s} ch {ratio} {fraction:+.2f}: {e['ok']}/{e['runs']} ok, "
                      f"lock by {e['lock_max']}, settle {e['settle_max']:.2f} of band, "
                      f"slips {e['slips']}, lost {e['lost']}")
            failed = [r for r in rows if not r["ok"]]
            for r in failed[:40]:
                print("  fail", {k: (round(v, 2) if isinstance(v, float) else v) for k, v in r.items()})
        if "beyond" in args.parts:
            jobs = []
            for b in args.builds:
                for ppm in (1.001 * SLEW_PPM[b], -1.001 * SLEW_PPM[b], 300.0, -300.0):
                    jobs.append((b, 0.5, ppm, 0.1, args.beyond_cycles, settings, 60, False))
            rows = list(pool.map(beyond_point, jobs))
            report["beyond"] = rows
            for r in rows:
                print("beyond", r, flush=True)
        if "jitter" in args.parts:
            jobs = [(b, r, 0.0, 0.2, args.jitter_cycles, settings, 70, True)
                    for b in args.builds for r in args.ratios]
            rows = list(pool.map(beyond_point, jobs))
            report["jitter"] = rows
            for r in rows:
                print("jitter", r, flush=True)
    report["seconds"] = time.time() - started
    args.out.parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump(report, handle, indent=1, default=lambda v: v.item() if hasattr(v, "item") else str(v))
    print(f"{report['seconds']:.0f} s, written {args.out}")


if __name__ == "__main__":
    main()
