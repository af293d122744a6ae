"""Measures the build and simulation CPU time of one set of top build options.

Example: python dv/tests/top/buildcost.py --build small --out build/cost/o0 -- -CFLAGS -O0
The options after -- replace the options of BUILD_ARGS in run.py after
-Wno-style (the configuration file among them), and the compiler cache is off.
The make variables of MAKE_ARGS still apply, and a -CFLAGS option comes after
them on the compiler's command line. The build runs as in run.py, then the
reference test of the build runs once on it.
"""

import argparse
import os
import pathlib
import re
import sys

TOP_DIR = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(TOP_DIR))

import run  # noqa: E402

REFERENCE = {"small": "chain_latency_plain", "large": "cdr_lock_zero_ppm"}
BASE_ARGS = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"]


def verilation_cpu(log):
    match = re.search(r"Verilator: Walltime [\d.]+ s .*; cpu ([\d.]+) s", log.read_text(errors="replace"))
    if match is None:
        raise SystemExit(f"no Verilator report in {log}")
    return float(match.group(1))


def generated_size(directory):
    files = list(directory.glob("*.cpp"))
    return len(files), sum(f.stat().st_size for f in files) / 1e6


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(REFERENCE), required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--verilate-only", action="store_true", help="stop after Verilator, run no test")
    parser.add_argument("options", nargs="*", help="Verilator and C++ options after the warning options")
    args = parser.parse_args()

    os.environ["CCACHE_DISABLE"] = "1"
    run.BUILD_ARGS = BASE_ARGS + args.options
    out = args.out.resolve()
    print("options: " + " ".join(run.BUILD_ARGS + (run.COVERAGE_ARGS if args.coverage else [])), flush=True)

    if args.verilate_only:
        from cocotb_tools import runner as runner_module

        verilate = runner_module.Verilator._build_command
        runner_module.Verilator._build_command = lambda self: verilate(self)[:1]

    if not args.no_build:
        wall, cpu = run.build(args.build, run.ROOT / "rtl" / "avr_rxdsp.f", out, args.jobs, args.coverage)
        log = out / args.build / "build.log"
        count, megabytes = generated_size(run.build_dir(out, args.build))
        print(f"build {args.build}: {wall:.0f} s wall, {cpu:.0f} s CPU, verilation {verilation_cpu(log):.0f} s CPU,"
              f" {count} C++ files of {megabytes:.0f} MB", flush=True)

    if args.verilate_only:
        return True

    test = REFERENCE[args.build]
    module = next(m for m, names in run.TESTS.items() if test in names)
    status, wall, cpu = run.run_one(args.build, module, test, out, 1, {}, coverage=args.coverage)
    print(f"test {test}: {status}, {wall:.0f} s wall, {cpu:.0f} s CPU", flush=True)
    return status == "PASS"


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
