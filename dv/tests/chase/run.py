"""Builds the avr_chase bench once and runs its test modules on the build.

avr_chase has no build parameter, so one build serves both shipped builds and
--build only names the results folder.
"""

import argparse
import os
import shlex
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
MODULES = ["test_chase_sweep", "test_chase_cases"]
# the miscorrection rate is a statistical measurement and runs with --long only
LONG_MODULES = ["test_chase_rate"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000"]
# pytest's assertion rewriting, which cocotb applies to every module it
# imports, is kept to the project's own modules (see dv/tests/top/run.py)
REWRITTEN = {"COCOTB_REWRITE_ASSERTION_FILES": shlex.quote(f"{ROOT / 'dv'}/*.py")}
sys.path[:0] = [str(HERE), str(ROOT)]


def file_list(path):
    sources, includes = [], []
    for line in path.read_text().split():
        if line.startswith("+incdir+"):
            includes.append(path.parent / line[len("+incdir+"):])
        elif line.startswith("-"):
            raise SystemExit(f"{path}: unsupported entry {line}")
        else:
            sources.append(path.parent / line)
    return sources, includes


def failures(results_xml):
    if not Path(results_xml).exists():
        return 1
    cases = ElementTree.parse(results_xml).findall(".//testcase")
    failed = [case for case in cases
              if case.find("failure") is not None
              or case.find("error") is not None]
    return len(failed) if cases else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=["large", "small"], default="large")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=str(ROOT / "build" / "chase"))
    parser.add_argument("--long", action="store_true",
                        help="also run the long measurements (LONG_MODULES)")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--modules", nargs="*", default=None, choices=MODULES + LONG_MODULES,
                        help="default MODULES, and LONG_MODULES with --long")
    parser.add_argument("--init-seeds", nargs="+", type=int, default=[5],
                        help="Verilator random-initial-value seeds: every module runs with the first,"
                             " test_chase_cases with each of the others as well")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one coverage.dat per test folder")
    parser.add_argument("--plusargs", nargs="*", default=[], help="extra simulator plusargs")
    args = parser.parse_args()
    if args.modules is None:
        args.modules = MODULES + (LONG_MODULES if args.long else [])

    rtl = Path(os.environ.get("AVR_RTL_ROOT", ROOT / "rtl"))
    listed, includes = file_list(rtl / "chase" / "chase.f")
    sources = [rtl / "pkg" / "avr_pkg.sv", rtl / "chase" / "avr_bch_pkg.sv"]
    sources += [source for source in listed if source not in sources]
    for source in sources:
        if not source.exists():
            raise SystemExit(f"missing source {source}")

    build_dir = Path(args.out).resolve() / "chase_build"
    get_runner("verilator").build(
        sources=sources,
        includes=[rtl / "common", *includes],
        hdl_toplevel="avr_chase",
        build_args=["--assert", "-Wno-fatal", "-j", str(min(args.jobs, 4)),
                    "--x-assign", "unique", "--x-initial", "unique",
                    *(COVERAGE_ARGS if args.coverage else [])],
        build_dir=build_dir,
        timescale=("1ps", "1ps"),
    )

    def run(task):
        module, init_seed = task
        suffix = "" if init_seed == args.init_seeds[0] else f"_init{init_seed}"
        test_dir = Path(args.out).resolve() / args.build / f"{module}{suffix}"
        test_dir.mkdir(parents=True, exist_ok=True)
        results_xml = test_dir / "results.xml"
        coverage_file = test_dir / "coverage.dat"
        for stale in (results_xml, coverage_file):
            if stale.exists():
                stale.unlink()
        plusargs = [f"+verilator+seed+{init_seed}", "+verilator+rand+reset+2"]
        if args.coverage:
            plusargs.append(f"+verilator+coverage+file+{coverage_file}")
        plusargs += args.plusargs
        get_runner("verilator").test(
            test_module=module,
            hdl_toplevel="avr_chase",
            hdl_toplevel_lang="verilog",
            test_dir=test_dir,
            build_dir=build_dir,
            results_xml=str(results_xml),
            plusargs=plusargs,
            testcase=args.testcase,
            seed=20260104,
            timescale=("1ps", "1ps"),
            extra_env=REWRITTEN,
        )
        failed = failures(results_xml)
        if args.coverage and not coverage_file.exists():
            print(f"{module}: no coverage file in {test_dir}")
            failed += 1
        return failed

    tasks = [(module, args.init_seeds[0]) for module in args.modules]
    if "test_chase_cases" in args.modules:
        tasks += [("test_chase_cases", seed) for seed in args.init_seeds[1:]]
    with ThreadPoolExecutor(max_workers=max(1, min(args.jobs, len(tasks)))) as pool:
        failed = sum(pool.map(run, tasks))
    print(f"avr_chase: {'FAIL' if failed else 'PASS'} ({failed} failing)")
    return failed == 0


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
