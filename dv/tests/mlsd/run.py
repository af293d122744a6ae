import argparse
import os
import collections
import re
import shlex
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILDS = {"large": 0, "small": 1}
sys.path[:0] = [str(HERE), str(ROOT)]

TEAM_CHANNELS = ["target4_channel_post03", "target4_channel_post05", "target4_channel_post07"]
PLAIN_TARGETS = ["target4_two_tap_03", "target4_two_tap_05", "target4_two_tap_07"]
# target 4 is a measurement and runs in the long set only, at its full length
QUICK_TASKS = [("unit", "test_mlsd", None)]
LONG_TASKS = QUICK_TASKS + [(name, "test_mlsd_ser", name) for name in TEAM_CHANNELS + PLAIN_TARGETS]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000"]
# pytest's assertion rewriting, which cocotb applies to every module it
# imports, is kept to the project's own modules (see dv/tests/top/run.py)
REWRITTEN = {"COCOTB_REWRITE_ASSERTION_FILES": shlex.quote(f"{ROOT / 'dv'}/*.py")}


def failures(results_xml):
    if not Path(results_xml).exists():
        return 1
    tree = ElementTree.parse(results_xml)
    cases = tree.findall(".//testcase")
    failed = [case for case in cases if case.find("failure") is not None or case.find("error") is not None]
    return len(failed) if cases else 1


def assertion_failures(log_file):
    """RTL assertion failures by name, from the simulator log."""
    found = collections.Counter()
    if Path(log_file).exists():
        for line in Path(log_file).read_text(errors="replace").splitlines():
            match = re.search(r"Assertion failed in (\S+?):", line)
            if match:
                found[re.sub(r"\[\d+\]", "[*]", match.group(1))] += 1
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--long", action="store_true", help="target 4 with 2e6 symbols on every channel and plain target")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=str(ROOT / "build" / "mlsd"))
    parser.add_argument("--testcase", default=None, help="comma-separated test names of one module")
    parser.add_argument("--init", choices=["random", "zero"], default="random",
                        help="initial register values before the first reset")
    parser.add_argument("--reuse", action="store_true", help="run on an existing build without rebuilding")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one coverage.dat per test folder")
    parser.add_argument("--plusargs", nargs="*", default=[], help="extra simulator plusargs")
    args = parser.parse_args()

    rtl = Path(os.environ.get("AVR_RTL_ROOT", ROOT / "rtl"))
    listed = (rtl / "mlsd" / "mlsd.f").read_text().split()
    sources = [rtl / "pkg" / "avr_pkg.sv"] + [rtl / "mlsd" / name for name in listed]

    build_dir = Path(args.out).resolve() / args.build
    if not (args.reuse and (build_dir / "avr_mlsd").exists()):
        get_runner("verilator").build(
            sources=sources,
            includes=[rtl / "common"],
            hdl_toplevel="avr_mlsd",
            parameters={"BUILD": BUILDS[args.build]},
            build_args=["--assert", "-Wno-fatal", "-j", str(min(args.jobs, 4)), "--x-assign", "unique",
                        "--x-initial", "unique", *(COVERAGE_ARGS if args.coverage else [])],
            build_dir=build_dir,
        )

    mode = "long" if args.long else "quick"
    tasks = LONG_TASKS if args.long else QUICK_TASKS
    if args.testcase:
        module = "test_mlsd_ser" if args.testcase.startswith("target4") else "test_mlsd"
        tasks = [(args.testcase.replace(",", "_"), module, args.testcase)]

    def run(task):
        label, module, testcase = task
        test_dir = build_dir / f"{label}_{mode}"
        test_dir.mkdir(parents=True, exist_ok=True)
        results_xml = test_dir / "results.xml"
        log_file = test_dir / "sim.log"
        coverage_file = test_dir / "coverage.dat"
        for old in [results_xml, log_file, test_dir / "compare.log", coverage_file]:
            if old.exists():
                old.unlink()
        plusargs = ["+verilator+seed+5", "+verilator+rand+reset+" + ("2" if args.init == "random" else "0"),
                    "+verilator+error+limit+1000000"]
        if args.coverage:
            plusargs.append(f"+verilator+coverage+file+{coverage_file}")
        plusargs += args.plusargs
        try:
            get_runner("verilator").test(
                test_module=module,
                hdl_toplevel_lang="verilog",
                hdl_toplevel="avr_mlsd",
                test_dir=test_dir,
                build_dir=build_dir,
                results_xml=str(results_xml),
                extra_env={"AVR_BUILD": args.build, "AVR_SER_MODE": mode, "AVR_RESULTS": str(test_dir),
                           **REWRITTEN},
                # an assertion failure is counted from the log instead of stopping the run
                plusargs=plusargs,
                log_file=log_file,
                testcase=testcase,
                seed=1234,
            )
        except RuntimeError as error:
            print(f"{label}: simulator ended with an error ({error})")
        failed = failures(results_xml)
        fired = assertion_failures(log_file)
        for name, count in sorted(fired.items()):
            print(f"{label}: assertion {name} failed {count} times")
        print(f"{label}: {failed} failing tests, {sum(fired.values())} assertion failures")
        if args.coverage and not coverage_file.exists():
            print(f"{label}: no coverage file in {test_dir}")
            failed += 1
        return failed + sum(fired.values())

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        failed = sum(pool.map(run, tasks))
    print(f"avr_mlsd {args.build} {mode}: {'FAIL' if failed else 'PASS'}")
    return failed == 0


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
