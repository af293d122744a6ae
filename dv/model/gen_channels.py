"""Generates the channel cases dv/tests/cases/channel_post03.json, 05 and 07.

Those files are written by this script only. Edit the script and run it again
(``python -m dv.model.gen_channels`` from the repository root) instead of
editing them.

Each channel is a three-pole continuous-time low-pass driven by a one-UI
rectangular pulse, with the bandwidth chosen so that the first post-cursor is
the stated fraction of the main cursor at the peak. The files also hold the
least-squares FFE for both builds and the matching detector settings (H0 at
unity, H1 and the four levels scaled to the equalized main cursor). The FFE
equalizes to a two-tap target whose post-cursor is at most TARGET_LIMIT of the
main cursor, the detector's post-cursor limit at reset, and the recorded H1
never exceeds that limit.
"""

import json
import pathlib

import numpy as np

from dv.model.channel import PHASES, Pulse

POST_CURSORS = (0.3, 0.5, 0.7)
POLES = 3
PRE_UI = 4
POST_UI = 12
PEAK_FRACTION = 0.9
LEVEL_UNIT = 20
CAP_GAIN = 2
PRE_TAPS = 4
TAP_COUNTS = {"large": 24, "small": 12}
COEF_MIN = -128
COEF_MAX = 127
COEF_ONE = 64
COEF_LIMIT = 100
TARGET_LIMIT = 0.75
TARGET_STEP = 0.01
SYMBOL_POWER = 5.0
NOISE_VAR = 1.0
CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"


def raw_pulse(bandwidth):
    """Pulse response sampled at PHASES per UI, aligned so its peak is index 0."""
    from scipy import signal

    omega = 2 * np.pi * bandwidth
    system = signal.lti(np.array([]), np.full(POLES, -omega), float(omega**POLES))
    total_ui = PRE_UI + POST_UI + 16
    t = np.arange(total_ui * PHASES) / PHASES
    start = 4.0
    drive = ((t >= start) & (t < start + 1)).astype(float)
    _, y, _ = signal.lsim(system, drive, t)
    peak = int(np.argmax(y))
    return y / y[peak], peak


def make_pulse(bandwidth):
    y, peak = raw_pulse(bandwidth)
    first = peak - PRE_UI * PHASES
    table = y[first:first + (PRE_UI + POST_UI + 1) * PHASES + 1]
    return Pulse(table=np.asarray(table), pre=PRE_UI, post=POST_UI)


def post_cursor_ratio(bandwidth):
    pulse = make_pulse(bandwidth)
    return pulse.at(1.0) / pulse.at(0.0)


def bandwidth_for(ratio):
    from scipy.optimize import brentq

    return brentq(lambda bw: post_cursor_ratio(bw) - ratio, 0.08, 1.0, xtol=1e-6)


def design_ffe(cursors, pre, taps, noise_var, limit=TARGET_LIMIT):
    """Least-squares FFE to the two-tap target, with noise enhancement.

    Equalized sample n is sum_t c[t] x[n + PRE_TAPS - t], so tap PRE_TAPS
    multiplies the main cursor. The target post-cursor is searched on a grid
    from 0 to limit for the least mean-square error at unit main gain. Returns
    float taps and the target post-cursor as a fraction of the main cursor.
    """
    length = len(cursors) + taps - 1
    conv = np.zeros((length, taps))
    for t in range(taps):
        conv[t:t + len(cursors), t] = cursors
    main = pre + PRE_TAPS
    gram = SYMBOL_POWER * conv.T @ conv + noise_var * np.eye(taps)
    best = None
    for post in np.arange(0.0, limit + TARGET_STEP / 2, TARGET_STEP):
        wanted = np.zeros(length)
        wanted[main] = 1.0
        wanted[main + 1] = post
        coef = np.linalg.solve(gram, SYMBOL_POWER * conv.T @ wanted)
        error = SYMBOL_POWER * np.sum((conv @ coef - wanted) ** 2) + noise_var * coef @ coef
        if best is None or error < best[0]:
            best = (error, coef, post)
    return best[1], best[2]


def channel_case(ratio):
    bandwidth = bandwidth_for(ratio)
    pulse = make_pulse(bandwidth)
    cursors = pulse.cursors(0.0)
    amplitude = PEAK_FRACTION * 63 / (3 * np.sum(np.abs(cursors)))
    case = {
        "generated_by": "dv/model/gen_channels.py",
        "post_cursor": ratio,
        "poles": POLES,
        "bandwidth": bandwidth,
        "pre": PRE_UI,
        "post": POST_UI,
        "phases": PHASES,
        "amplitude": amplitude,
        "pulse": [round(float(v), 9) for v in pulse.table],
        "builds": {},
    }
    sampled = CAP_GAIN * amplitude * cursors
    main = PRE_UI + PRE_TAPS
    for build, taps in TAP_COUNTS.items():
        # rounding the taps can push H1 past the limit, so the grid is narrowed until it fits
        limit = TARGET_LIMIT
        while True:
            coef, post = design_ffe(sampled, PRE_UI, taps, NOISE_VAR, limit)
            gain = min(LEVEL_UNIT, COEF_LIMIT / (COEF_ONE * np.max(np.abs(coef))))
            quantized = np.clip(np.rint(coef * gain * COEF_ONE), COEF_MIN, COEF_MAX).astype(int)
            response = np.convolve(sampled, quantized / COEF_ONE)
            unit = response[main]
            h1 = int(np.rint(COEF_ONE * response[main + 1] / unit))
            if h1 <= TARGET_LIMIT * COEF_ONE:
                break
            limit = post - TARGET_STEP
        levels = [int(v) for v in np.rint(unit * np.array([-3, -1, 1, 3]))]
        residual = np.delete(response, [main, main + 1])
        case["builds"][build] = {
            "ffe": quantized.tolist(),
            "target_post": round(float(post), 2),
            "target_limit": TARGET_LIMIT,
            "det_h0": COEF_ONE,
            "det_h1": h1,
            "det_levels": levels,
            "residual_isi": float(np.sum(np.abs(residual)) / unit),
        }
    return case


def case_path(ratio):
    return CASES / f"channel_post{int(round(ratio * 10)):02d}.json"


def load_case(ratio):
    with open(case_path(ratio)) as handle:
        return json.load(handle)


def pulse_of(case):
    return Pulse(table=np.asarray(case["pulse"]), pre=case["pre"], post=case["post"])


def main():
    CASES.mkdir(parents=True, exist_ok=True)
    for ratio in POST_CURSORS:
        case = channel_case(ratio)
        with open(case_path(ratio), "w") as handle:
            json.dump(case, handle, indent=1)
            handle.write("\n")
        summary = {b: (v["det_h1"], v["det_levels"], round(v["residual_isi"], 3), v["ffe"])
                   for b, v in case["builds"].items()}
        print(case_path(ratio).name, round(case["bandwidth"], 4), summary)


if __name__ == "__main__":
    main()
