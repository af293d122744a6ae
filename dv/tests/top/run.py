"""Builds the top level once per build and runs the top-level cocotb tests.

Example: python dv/tests/top/run.py --build large small --jobs 4
Each test runs in its own process against the shared build, the modules
with the longest tests first, except that a test in SHARED_RUNS runs in the
process of the test it names. Results go to
build/top/<build>/<test>/results.xml (the shared pair in the folder of the
first) and a summary is printed at the end.
A test listed for its build in dv/known_failures.txt is still run and
printed, and the failure of one of its own assertions does not fail the run.
Any other failure, an error of a listed test (another exception, a time-out,
the bench watchdog, a skip), a build error or a missing result file fails
the run.
"""

import argparse
import concurrent.futures
import os
import pathlib
import resource
import shlex
import shutil
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[3]
TOP_DIR = pathlib.Path(__file__).resolve().parent
BUILD_VALUE = {"large": 0, "small": 1}

# module: tests in it, in the order they are listed in a summary
TESTS = {
    "test_apb": [
        "apb_access_during_hw_reset",
        "apb_dp_reset_mid_traffic",
        "apb_short_dp_reset",
        "apb_hw_reset_mid_traffic",
        "apb_cap_statistics",
    ],
    "test_cdr": [
        "cdr_lock_zero_ppm",
        "cdr_lock_edge_ppm",
        "cdr_wrap_no_slip",
        "cdr_past_slew_limit",
        "cdr_hold_and_step",
        "cdr_restart_clears_integrator",
        "ffe_swap_under_traffic",
        "cdr_lock_at_wrap",
        "cdr_beyond_limit",
        "cdr_beyond_limit_valid",
        "cdr_jitter_lock",
        "cdr_unlock_after_failing_windows",
        "cdr_first_window_balance",
        "cdr_mag_floor",
        "cdr_eye_lock_rules",
        "cdr_eye_lock_jitter",
        "cdr_eye_lock_jitter_post07",
        "cdr_integrator_clamp",
        "cdr_false_frequency",
        "cdr_false_frequency_travel",
        "cdr_rotation_jitter_quiet",
    ],
    "test_chain": [
        "chain_latency_plain",
        "chain_latency_chase_precode_wraps",
        "precode_switch_under_traffic",
        "precode_switch_at_word_end",
    ],
    "test_timing": [
        "timing_chain_jitter",
        "timing_chain_bypass",
        "timing_chain_toggle_swap",
        "timing_slope_group",
        "timing_slope_dead_zone",
    ],
    "test_lock": [
        "lock_search_idle_payloads",
        "lock_time_random_payload",
        "false_offset_idle_drop",
        "double_error_sweep_top",
        "lock_chase_weak_third_error",
        "relock_latency",
        "latency_all_offsets",
        "lock_dp_reset_mid_traffic",
        "lock_confirm_uncorrectable",
        "lock_restart_in_confirm",
        "lock_restart_meets_hit",
    ],
    "test_seq": [
        "seq_converge_reset",
        "seq_converge_reset_post07",
        "seq_converge_random",
        "seq_reset_under_traffic",
        "seq_loss_of_signal",
        "seq_los_offset",
        "seq_short_drop",
        "seq_inverted_main_tap",
        "seq_lock_limit_path",
        "seq_restart_points",
        "seq_step_timeouts",
        "seq_valid_gating",
        "seq_los_config",
        "seq_jitter_bring_up",
    ],
    "test_control": [
        "control_start_set",
        "control_clamps",
    ],
    "test_regs": [
        "regs_header",
        "regs_reset_values",
        "regs_read_write_strobes",
        "regs_read_only",
        "regs_unmapped",
        "regs_ownership",
        "regs_ffe_swap",
        "regs_hw_reset_access",
        "regs_idle_bus",
    ],
    "test_adapt": [
        "adapt_swap_between_updates",
        "adapt_freeze_and_steps",
        "adapt_tap_step_follows_hunt",
        "adapt_trims",
        "adapt_trims_zeros",
        "adapt_trims_idle_hold",
        "adapt_swap_meets_update",
    ],
    "test_mon": [
        "mon_counters_prbs7",
        "mon_counters_prbs31_inverted",
        "mon_pattern_change",
        "mon_pattern_change_unselected",
        "mon_resync_and_idle",
        "mon_histogram",
        "mon_snapshot_clear_collisions",
        "mon_dp_reset",
    ],
    "test_acquire": [
        "acq_manual_precursor",
        "acq_manual_precursor_relock",
        "acq_manual_precursor_pair",
        "acq_manual_precursor_from_reset",
        "acq_slow_slip",
        "acq_auto_precursor",
    ],
}
LONG_TESTS = {
    "test_cdr": [
        "cdr_target2_300ppm",
        "cdr_acquire_grid",
        "cdr_lock_all_channels_long",
        "cdr_lock_all_channels_run23_long",
        "cdr_lock_range_long",
        "cdr_acquire_grid_post03_long",
        "cdr_acquire_grid_post05_long",
        "cdr_acquire_grid_post05_run24_long",
        "cdr_acquire_grid_post07_long",
        "cdr_acquire_grid_post07_run18_long",
        "cdr_beyond_limit_long",
        "cdr_beyond_limit_valid_long",
        "cdr_lock_at_wrap_long",
        "cdr_jitter_lock_long",
        "cdr_eye_lock_start_set",
    ],
    "test_timing": [
        "timing_target3_long",
        "timing_target3_post07_long",
        "timing_target3_auto_long",
        "timing_target3_auto_post07_long",
        "timing_target3_auto_post07_hold_long",
    ],
    "test_lock": [
        "lock_search_idle_payloads_long",
        "double_error_sweep_top_long",
        "double_error_sweep_top_adversarial_long",
        "relock_latency_long",
        "latency_all_offsets_long",
    ],
    "test_seq": [
        "seq_converge_reset_long",
        "seq_converge_random_long",
        "seq_loss_of_signal_long",
        "seq_reacquire_statistics",
        "seq_reacquire_statistics_long",
        "seq_counter_saturation_long",
        "seq_phase_lock_through_adapt",
        "seq_jitter_bring_up_long",
    ],
    "test_adapt": ["adapt_trims_long", "adapt_trims_zeros_long", "adapt_steady_long"],
    "test_mon": ["mon_counters_prbs15_long", "mon_hist_saturation_long"],
    "test_acquire": ["acq_manual_precursor_long", "acq_manual_precursor_pairs_long", "acq_slow_slip_long",
                     "acq_auto_precursor_long"],
}

# the large build runs these with the long measurements only; each runs in CI
# on the small build, and the feature matrix of doc/verification.rst gives the
# large-build CI test of every feature they check, with its one exception
LARGE_IN_LONG = {
    "seq_short_drop",
    "seq_inverted_main_tap",
    "seq_lock_limit_path",
    "adapt_trims",
    "adapt_trims_zeros",
}

# longest modules first, so that no long test starts last
MODULE_ORDER = ["test_seq", "test_adapt", "test_cdr", "test_lock", "test_timing", "test_chain",
                "test_acquire",
                "test_apb", "test_regs"]

KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"

# Each test here checks runs that the test it names makes. When both are
# selected they run in one simulator process, the named test first, and the
# second reads those runs instead of making them again. Run on its own, each
# test makes every run it needs.
SHARED_RUNS = {
    "cdr_beyond_limit_valid": "cdr_beyond_limit",
    "cdr_false_frequency_travel": "cdr_false_frequency",
    "cdr_beyond_limit_valid_long": "cdr_beyond_limit_long",
    "timing_target3_post07_long": "timing_target3_long",
    "timing_target3_auto_post07_hold_long": "timing_target3_auto_post07_long",
    "adapt_trims_zeros": "adapt_trims",
    "adapt_trims_zeros_long": "adapt_trims_long",
}

# tests whose cases can be split over processes by --shards (AVR_SHARD)
SHARDABLE = {
    "cdr_acquire_grid",
    "cdr_acquire_grid_post03_long",
    "cdr_acquire_grid_post05_long",
    "cdr_acquire_grid_post07_long",
    "acq_manual_precursor_long",
    "acq_manual_precursor_pairs_long",
    "acq_slow_slip_long",
    "acq_auto_precursor_long",
}


def known_failures(catalogue):
    """Listed tests by build, from dv/known_failures.txt."""
    known = {build: set() for build in BUILD_VALUE}
    unknown = []
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.strip()
        if not line.startswith("top-"):
            continue
        bench, _, test = line.partition(" ")[0].partition(":")
        build = bench[len("top-"):]
        if build not in known or test not in catalogue:
            unknown.append(line.partition(" ")[0])
        else:
            known[build].add(test)
    if unknown:
        sys.exit(f"{KNOWN_FAILURES.name} lists unknown top-level tests: {unknown}")
    return known


def run_host(testcase, selected):
    """The test in whose process and result folder the test runs, among the selected ones."""
    host = SHARED_RUNS.get(testcase)
    return host if host in selected else testcase


def parse_filelist(path, sources, includes):
    base = path.parent
    tokens = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            tokens.extend(line.split())
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token.startswith("+incdir+"):
            for item in token[len("+incdir+"):].split("+"):
                if item:
                    includes.append(str((base / item).resolve()))
        elif token in ("-F", "-f"):
            index += 1
            nested = (base / tokens[index]).resolve()
            if not nested.exists():
                raise FileNotFoundError(f"file list {nested} is missing")
            parse_filelist(nested, sources, includes)
        else:
            source = (base / token).resolve()
            if not source.exists():
                raise FileNotFoundError(f"source {source} is missing")
            sources.append(str(source))
        index += 1


def build_dir(out, build):
    return out / build / "sim"


def top_runner(rtl_root=None):
    """Verilator runner that makes only the top module's own signals visible.

    The stock runner marks every signal public, which keeps the whole design
    unoptimized and multiplies the C++ the compiler has to build. Sources and
    include folders under rtl_root are named through the link rtl in the
    build folder, so the generated C++ (which quotes them in assertion
    messages) is the same for every copy of the tree and the compiler cache
    can serve it.

    Note that Verilator looks a relative source name up in every include
    folder before the working folder, so a name that climbs out with ..
    can reach the files of another tree; names below the link cannot."""
    from cocotb_tools import runner as runner_module

    class TopVerilator(runner_module.Verilator):
        def _build_command(self):
            commands = super()._build_command()
            first = [relative(arg) for arg in commands[0] if arg != "--public-flat-rw"]
            commands[0] = first[:1] + ["--public-depth", "1"] + first[1:]
            commands[1] = commands[1] + MAKE_ARGS
            return commands

    def relative(arg):
        if rtl_root is None:
            return arg
        prefix = "-I" if arg.startswith("-I/") else ""
        path = pathlib.Path(arg[len(prefix):])
        root = pathlib.Path(rtl_root).resolve()
        if path.is_absolute() and root in path.parents:
            return prefix + str(pathlib.Path("rtl") / path.relative_to(root))
        return arg

    runner = TopVerilator()
    return runner


# Verilator options and compiler optimization of every top build, mutant
# copies included. The evaluation code is compiled at -O1. The code that runs
# once (construction, initial values, coverage point registration) is
# compiled without optimization, because it is a third of the C++ and its
# run time does not count.
BUILD_ARGS = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", str(TOP_DIR / "avr_rxdsp.vlt")]
MAKE_ARGS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000"]
COVERAGE_FILE = "coverage.dat"

# cocotb hands every module imported after it starts (NumPy and SciPy among
# them) to pytest's assertion rewriting, which caches nothing when bytecode
# writing is off and then costs seconds in every simulator process. Only the
# project's own modules are rewritten.
REWRITTEN = {"COCOTB_REWRITE_ASSERTION_FILES": shlex.quote(f"{ROOT / 'dv'}/*.py")}


def compiler_cache(base):
    """Environment that routes the C++ compiles through ccache when it is
    installed. Sources are passed relative to the build folder, so copies
    of the tree laid out alike (the fault-table copies) share cache entries."""
    if shutil.which("ccache") is None:
        return {}
    cache = pathlib.Path(os.environ.get("CCACHE_DIR", ROOT / "build" / "ccache"))
    return {"OBJCACHE": "ccache", "CCACHE_DIR": str(cache), "CCACHE_BASEDIR": str(base),
            "CCACHE_NOHASHDIR": "1", "CCACHE_MAXSIZE": "20G"}


def child_cpu():
    """User and system seconds of the finished child processes of this process."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def build(build_name, filelist, out, jobs, coverage=False):
    """Builds one model and returns its wall and CPU seconds."""
    from cocotb_tools import runner as runner_module

    start, cpu = time.time(), child_cpu()

    runner_module.MAX_PARALLEL_BUILD_JOBS = jobs
    sources = []
    includes = []
    parse_filelist(filelist, sources, includes)
    directory = build_dir(out, build_name)
    directory.mkdir(parents=True, exist_ok=True)
    link = directory / "rtl"
    if link.is_symlink() or link.exists():
        link.unlink()
    link.symlink_to(filelist.parent.resolve(), target_is_directory=True)
    os.environ.update(compiler_cache(out.parent))
    runner = top_runner(filelist.parent)
    runner.build(
        sources=sources,
        includes=includes,
        hdl_toplevel="avr_rxdsp",
        parameters={"BUILD": BUILD_VALUE[build_name]},
        build_args=BUILD_ARGS + (COVERAGE_ARGS if coverage else []),
        build_dir=directory,
        timescale=("1ps", "1ps"),
        always=True,
        log_file=out / build_name / "build.log",
    )
    return time.time() - start, child_cpu() - cpu


def run_one(build_name, module, testcase, out, seed, extra_env, init_seed=None, coverage=False,
            extra_plusargs=()):
    statuses, seconds, cpu = run_group(build_name, module, [testcase], out, seed, extra_env, init_seed,
                                       coverage, extra_plusargs)
    return statuses[testcase], seconds, cpu


def run_group(build_name, module, testcases, out, seed, extra_env, init_seed=None, coverage=False,
              extra_plusargs=(), label=None):
    """Runs the tests in one simulator process, in the folder of the first
    (or of label). Returns the status of each test, and the wall and CPU
    seconds of the run."""
    from cocotb_tools import runner as runner_module

    first = testcases[0]
    if label is None:
        label = first if init_seed is None else f"{first}_init{init_seed}"
    test_dir = out / build_name / label
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    coverage_file = test_dir / COVERAGE_FILE
    for stale in (results, coverage_file):
        if stale.exists():
            stale.unlink()
    plusargs = random_init(seed if init_seed is None else init_seed, init_seed is not None)
    plusargs += list(extra_plusargs)
    if coverage:
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    for path in (str(ROOT), str(TOP_DIR)):
        if path not in sys.path:
            sys.path.insert(0, path)
    runner = runner_module.get_runner("verilator")
    env = {"AVR_BUILD": build_name, **REWRITTEN}
    env.update(extra_env)
    start, cpu = time.time(), child_cpu()
    try:
        runner.test(
            test_module=module,
            testcase=list(testcases),
            hdl_toplevel="avr_rxdsp",
            hdl_toplevel_lang="verilog",
            build_dir=build_dir(out, build_name),
            test_dir=test_dir,
            timescale=("1ps", "1ps"),
            plusargs=plusargs,
            results_xml=str(results),
            seed=seed,
            extra_env=env,
            log_file=test_dir / "sim.log",
        )
    except Exception as error:  # the result file decides below
        print(f"{build_name} {', '.join(testcases)}: runner raised {error}", file=sys.stderr)
    statuses = {}
    for testcase in testcases:
        status = result_of(results, testcase)
        if coverage and status == "PASS" and not coverage_file.exists():
            status = "ERROR (no coverage file)"
        statuses[testcase] = status
    return statuses, time.time() - start, child_cpu() - cpu


def random_init(seed, random):
    """Verilator plusargs: zero initial values, or random ones from the seed."""
    return [f"+verilator+seed+{seed}", "+verilator+rand+reset+" + ("2" if random else "0")]


def result_of(results, testcase):
    """PASS, FAIL when one of the test's own assertions failed, or ERROR with
    the reason (another exception, such as a time-out or the watchdog, a
    skip, or no result)."""
    if not results.exists():
        return "ERROR (no result)"
    tree = ElementTree.parse(results)
    cases = [case for case in tree.iter("testcase") if case.get("name") == testcase]
    if not cases:
        return "ERROR (no test ran)"
    for case in cases:
        for tag in ("failure", "error"):
            element = case.find(tag)
            if element is None:
                continue
            kind = element.get("type")
            if tag == "failure" and kind == "AssertionError":
                return "FAIL"
            return f"ERROR ({kind or tag + ' without an exception type'})"
        if case.find("skipped") is not None:
            return "ERROR (skipped)"
    return "PASS"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", nargs="+", default=["large", "small"], choices=list(BUILD_VALUE))
    parser.add_argument("--tests", nargs="*", help="test names, default all")
    parser.add_argument("--long", action="store_true", help="also run the long measurements")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--filelist", type=pathlib.Path, default=ROOT / "rtl" / "avr_rxdsp.f")
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build" / "top")
    parser.add_argument("--no-build", action="store_true", help="reuse the existing builds")
    parser.add_argument("--init-seeds", nargs="*", type=int, default=[],
                        help="also run --init-tests from random initial values, once per seed")
    parser.add_argument("--init-tests", nargs="*", default=["chain_latency_plain"])
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one coverage.dat per test folder")
    parser.add_argument("--shards", type=int, default=1,
                        help="split each test whose cases honour AVR_SHARD over this many processes")
    args = parser.parse_args()

    catalogue = {m: list(t) for m, t in TESTS.items()}
    known = known_failures({t for names in (*TESTS.values(), *LONG_TESTS.values()) for t in names})
    if args.long:
        for module, names in LONG_TESTS.items():
            catalogue.setdefault(module, []).extend(names)
    selected = [(m, t) for m, names in catalogue.items() for t in names
                if not args.tests or t in args.tests]
    unknown = set(args.tests or []) - {t for _, t in selected}
    if unknown:
        sys.exit(f"unknown tests: {sorted(unknown)}")
    unsplit = {t for _, t in selected} - SHARDABLE
    if args.shards < 1 or (args.shards > 1 and unsplit):
        sys.exit(f"--shards {args.shards} needs tests from {sorted(SHARDABLE)}, not {sorted(unsplit)}")

    failed = []
    if not args.no_build:
        with concurrent.futures.ProcessPoolExecutor(max_workers=len(args.build)) as pool:
            jobs = max(1, args.jobs // len(args.build))
            futures = {b: pool.submit(build, b, args.filelist.resolve(), args.out.resolve(), jobs,
                                      args.coverage)
                       for b in args.build}
            for name, future in futures.items():
                try:
                    wall, cpu = future.result()
                    print(f"build {name}: {wall:.0f} s wall, {cpu:.0f} s CPU", flush=True)
                except Exception as error:
                    print(f"build {name} failed: {error}")
                    failed.append(f"build {name}")
    builds = [b for b in args.build if f"build {b}" not in failed]

    def wanted(build_name, test):
        return args.long or build_name != "large" or test not in LARGE_IN_LONG or bool(args.tests)

    def order(item):
        module = item[1][0]
        return MODULE_ORDER.index(module) if module in MODULE_ORDER else len(MODULE_ORDER)

    runs = sorted(((b, (m, t)) for b in builds for m, t in selected if wanted(b, t)), key=order)
    chosen = {b: {t for build_name, (_, t) in runs if build_name == b} for b in builds}
    groups = {}
    for b, (_, t) in runs:
        host = run_host(t, chosen[b])
        groups.setdefault((b, host), [host])
        if t != host:
            groups[(b, host)].append(t)
    summary = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for b, (m, t) in runs:
            if (b, t) not in groups:
                continue
            if args.shards == 1:
                futures[(b, t)] = pool.submit(run_group, b, m, groups[(b, t)], args.out.resolve(),
                                              args.seed, {}, coverage=args.coverage)
                continue
            for part in range(args.shards):
                label = f"{t}_shard{part}of{args.shards}"
                futures[(b, label)] = pool.submit(run_group, b, m, groups[(b, t)], args.out.resolve(),
                                                  args.seed, {"AVR_SHARD": f"{part}/{args.shards}"},
                                                  coverage=args.coverage, label=label)
        modules = {t: m for m, names in catalogue.items() for t in names}
        for b in builds:
            for t in args.init_tests:
                for init_seed in args.init_seeds:
                    futures[(b, f"{t}_init{init_seed}")] = pool.submit(
                        run_group, b, modules[t], [t], args.out.resolve(), args.seed, {}, init_seed,
                        args.coverage)
        for (name, label), future in futures.items():
            statuses, seconds, cpu = future.result()
            for position, (test, status) in enumerate(statuses.items()):
                shown_name = label if position == 0 else test
                expected = test in known[name]
                if status == "FAIL" and expected:
                    shown = "FAIL (listed known failure)"
                elif status == "PASS" and expected:
                    shown = "PASS (listed as known failure)"
                elif expected:
                    shown = f"{status} in a listed test"
                    failed.append(f"{name} {shown_name}")
                else:
                    shown = status
                    if status != "PASS":
                        failed.append(f"{name} {shown_name}")
                if position == 0:
                    summary.append(f"{name:6s} {label:38s} {shown:32s} {seconds:7.1f} s {cpu:7.1f} s CPU")
                else:
                    summary.append(f"{name:6s} {test:38s} {shown:32s} in the run of {label}")

    print("\n".join(summary))
    if failed:
        print("FAILED: " + ", ".join(failed))
        sys.exit(1)
    listed = sum(1 for line in summary if "(listed known failure)" in line)
    print("all top-level tests passed" + (f" apart from {listed} listed known failures" if listed else ""))


if __name__ == "__main__":
    main()
