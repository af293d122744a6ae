"""Runs top-level cocotb tests on a synthesized netlist of the small build.

Example: python dv/tests/top/run_netlist.py build/netlist/1_2_yosys_cells.v --tests chain_latency_plain
The netlist must carry its own cell logic (syn/netlist_cells.py), and
its parameters are those it was synthesized with. Each test prints its
status, and any status other than PASS fails the run.

Verilator writes the code of a module once per instance, so every module
without submodules that is instantiated more than once is verilated on its
own into a library (--lib-create) and used through its wrapper. Every child
of the top whose remaining modules exceed --block-lines is built the same
way, which bounds the memory of each Verilator run.
"""

import argparse
import os
import pathlib
import resource
import shutil
import subprocess
import sys
import time

import run

# modules stay whole, so that a module instantiated many times is compiled once
NETLIST_ARGS = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "-fno-inline", "-CFLAGS", "-O1"]


def peak_gb():
    return resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20


def timed(label, command, log):
    """Runs a command into a log file; prints its wall time and peak memory."""
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
    print(f"{label}: {time.time() - start:.0f} s wall, {usage.ru_maxrss / 2**20:.2f} GB peak", flush=True)
    if os.waitstatus_to_exitcode(status) != 0:
        sys.exit(f"{label} failed, see {log}")


def build_blocks(netlist, out, block_lines, jobs):
    """Splits the netlist and builds one library per block, in the order of
    the split's manifest. Returns the top's sources and the libraries to link,
    each library ahead of the ones it calls."""
    split = out / "split"
    shutil.rmtree(split, ignore_errors=True)
    timed("split", [sys.executable, str(run.ROOT / "syn" / "netlist_split.py"), str(netlist), "avr_rxdsp",
                    str(split), "--lines", str(block_lines)], out / "split.log")
    wrappers, libraries = [], []
    for block in (split / "blocks.txt").read_text().split():
        directory = out / "lib" / block
        source = split / f"{block}.v"
        built = directory / "built.v"
        # a library whose source and wrappers are unchanged is kept
        inputs = source.read_text() + "".join(path.read_text() for path in wrappers)
        if not (built.exists() and (directory / f"lib{block}.a").exists() and built.read_text() == inputs):
            shutil.rmtree(directory, ignore_errors=True)
            directory.mkdir(parents=True)
            timed(f"block {block}", ["verilator", "--cc", "--lib-create", block, "--top-module", block,
                                     "-Mdir", str(directory), *NETLIST_ARGS, "--build", "-j", str(jobs),
                                     str(source), *map(str, wrappers)], out / f"{block}.log")
            built.write_text(inputs)
        wrappers.append(directory / f"{block}.sv")
        libraries.insert(0, directory / f"lib{block}.a")
    return [split / "avr_rxdsp.v", *wrappers], libraries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--tests", nargs="+", default=["chain_latency_plain"])
    parser.add_argument("--out", type=pathlib.Path, default=run.ROOT / "build" / "netlist" / "top")
    parser.add_argument("--jobs", type=int, default=2, help="C++ compile jobs")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-build", action="store_true", help="reuse the existing model")
    parser.add_argument("--init-seeds", nargs="*", type=int, default=[],
                        help="also run the tests from random initial values, once per seed")
    parser.add_argument("--block-lines", type=int, default=50000,
                        help="netlist lines above which a child of the top is built on its own")
    args = parser.parse_args()

    modules = {test: module for module, tests in run.TESTS.items() for test in tests}
    unknown = [test for test in args.tests if test not in modules]
    if unknown:
        sys.exit(f"unknown tests: {unknown}")
    out = args.out.resolve()

    if not args.no_build:
        from cocotb_tools import runner as runner_module

        runner_module.MAX_PARALLEL_BUILD_JOBS = args.jobs
        directory = run.build_dir(out, "small")
        directory.mkdir(parents=True, exist_ok=True)
        sources, libraries = build_blocks(args.netlist.resolve(), out, args.block_lines, args.jobs)
        start = time.time()
        run.top_runner().build(
            sources=[str(path) for path in sources],
            hdl_toplevel="avr_rxdsp",
            build_args=NETLIST_ARGS + [str(path) for path in libraries],
            build_dir=directory,
            timescale=("1ps", "1ps"),
            always=True,
            log_file=out / "small" / "build.log",
        )
        print(f"top: {time.time() - start:.0f} s wall, peak of every build so far {peak_gb():.2f} GB", flush=True)

    failed = []
    for test in args.tests:
        for init_seed in [None] + args.init_seeds:
            statuses, seconds, cpu = run.run_group("small", modules[test], [test], out, args.seed,
                                                   {"AVR_NETLIST": "1"}, init_seed)
            label = test if init_seed is None else f"{test}_init{init_seed}"
            status = statuses[test]
            print(f"{label}: {status}, {seconds:.0f} s wall, {cpu:.0f} s CPU, peak so far {peak_gb():.2f} GB",
                  flush=True)
            if status != "PASS":
                failed.append(label)
    if failed:
        sys.exit(f"FAILED: {', '.join(failed)}")


if __name__ == "__main__":
    main()
