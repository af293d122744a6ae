"""Sign of the rotational detector over one UI of static phase.

The front end of cdr_acq_study feeds the bit-exact clock-recovery model with
the code held, at 0 ppm and 1.0 LSB rms noise. For every interpolator code
the vote sum and the error-magnitude sums over all levels and over the inner
levels (as the model forms mag) are averaged per word. The area
sum_c vote(c) * (mag(c+1) - mag(c)) over the 64 codes is the mean product of
a phase that turns through the codes, and it is negative where the
detector's frequency steps have the right sign. The table also gives the code
of each magnitude minimum.

The front ends are the equalizer's start set, the reset taps and the case FFE
and target of the standard channel with the same post-cursor p. The channels
are the three standard cases and the pre-cursor channels (0.08, 1, p, p/5) of
the acquisition tests.

Run as ``python -m dv.studies.rotation_sign_study --jobs 2`` from the
repository root.
"""

import argparse
import json
import pathlib
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from dv.model import adapt, cdr, gen_channels
from dv.model import frontend as fe
from dv.model.channel import CURSOR_LEVEL_LSB, ChannelConfig, cursor_pulse, pre_cursor_cursors
from dv.studies import cdr_acq_study as acq

CODES = cdr.CODE_STEPS
SETTLE = 16
FRONTS = ("start", "reset", "case")
CHANNELS = ("standard", "pre-cursor")


def front_setting(build, front, ratio):
    taps = fe.BUILDS[build]["taps"]
    if front == "case":
        setting = gen_channels.load_case(ratio)["builds"][build]
        return (np.asarray(setting["ffe"], dtype=np.int64),
                fe.DetConfig(h0=setting["det_h0"], h1=setting["det_h1"], levels=tuple(setting["det_levels"])))
    coef = np.zeros(taps, dtype=np.int64)
    if front == "start":
        for tap, value in adapt.START_TAP_RESET.items():
            coef[tap] = value
        target = adapt.START_TARGET_RESET
    else:
        coef[fe.MAIN_TAP] = fe.COEF_ONE
        target = adapt.TARGET_RESET
    return coef, fe.DetConfig(h0=target & 0xFF, h1=target >> 8 & 0xFF)


def curves(item):
    build, front, channel, ratio, cycles, seed = item
    coef, target = front_setting(build, front, ratio)
    votes, mags, inners = [], [], []
    for code in range(CODES):
        probe = acq.FrontEnd(build, ratio, 0.0, 0.0, seed=seed + code)
        if channel == "pre-cursor":
            config = ChannelConfig(pulse=cursor_pulse(pre_cursor_cursors(ratio)), amplitude=CURSOR_LEVEL_LSB,
                                   noise_rms=acq.NOISE_RMS, seed=seed + code)
            probe.channel = acq.StudyChannel(config, probe.n, fe.BUILDS[build]["sub_adcs"])
        probe.coef = coef
        probe.table = fe.target_table(target)
        probe.spacing = int(probe.table[2, 0] - probe.table[1, 0])

        # loop held, so the code stays and only the sums run
        loop = cdr.CdrModel(build)
        loop.code = code
        config = acq.loop_config(build, {"hold": True})
        vote = mag = inner = 0
        for cycle in range(cycles):
            dec, err, error = probe.step(loop.code)
            loop.step(dec, err, error, probe.spacing, config)
            if cycle >= SETTLE:
                vote += loop.pd_sum
                mag += int(np.abs(error).sum())
                inner += loop.mag
        words = cycles - SETTLE
        votes.append(vote / words)
        mags.append(mag / words)
        inners.append(inner / words)
    return {"build": build, "front": front, "channel": channel, "ratio": ratio,
            "vote": votes, "mag": mags, "inner": inners}


def area(vote, mag):
    vote = np.asarray(vote)
    mag = np.asarray(mag)
    return float((vote * (np.roll(mag, -1) - mag)).sum())


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--builds", nargs="+", default=["large", "small"])
    parser.add_argument("--ratios", nargs="+", type=float, default=list(acq.RATIOS))
    parser.add_argument("--cycles", type=int, default=96)
    parser.add_argument("--seed", type=int, default=0, help="seed of code 0, the others follow")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("build/studies/rotation_sign_study.json"))
    args = parser.parse_args()
    items = [(build, front, channel, ratio, args.cycles, args.seed) for build in args.builds for front in FRONTS
             for channel in CHANNELS for ratio in args.ratios]
    with ProcessPoolExecutor(args.jobs) as pool:
        rows = list(pool.map(curves, items))
    print(f"{'build':6s}{'front':7s}{'channel':12s}{'p':>5s}{'area, all':>12s}{'area, inner':>13s}"
          f"{'min all':>9s}{'min inner':>11s}")
    for row in rows:
        row["area_all"] = area(row["vote"], row["mag"])
        row["area_inner"] = area(row["vote"], row["inner"])
        print(f"{row['build']:6s}{row['front']:7s}{row['channel']:12s}{row['ratio']:5.1f}"
              f"{row['area_all']:12.0f}{row['area_inner']:13.0f}"
              f"{int(np.argmin(row['mag'])):9d}{int(np.argmin(row['inner'])):11d}")
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(json.dumps(rows))


if __name__ == "__main__":
    main()
