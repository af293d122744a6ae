import argparse
import glob
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
OUT = ROOT / "build" / "test"
PY = sys.executable


def jobs(long_run, coverage):
    extra = (["--long"] if long_run else []) + (["--coverage"] if coverage else [])
    models = sorted(str(path) for path in (ROOT / "dv" / "tests").glob("test_model_*.py"))
    # the top benches are the longest, so they start first
    table = [(f"top-{build}", [PY, "dv/tests/top/run.py", "--build", build,
                               "--out", str(OUT / "top"), "--init-seeds", "11", "23", "37",
                               *extra], OUT / "top" / build)
             for build in ("large", "small")]
    table += [
        ("chase", [PY, "dv/tests/chase/run.py", "--out", str(OUT / "chase"),
                   "--init-seeds", "5", "11", "23", *extra], OUT / "chase"),
        ("model", [PY, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                   f"--junitxml={OUT / 'model' / 'results.xml'}", *models], OUT / "model"),
    ]
    table += [(f"mlsd-{build}", [PY, "dv/tests/mlsd/run.py", "--build", build,
                                 "--out", str(OUT / "mlsd"), *extra], OUT / "mlsd" / build)
              for build in ("large", "small")]
    return table


def known_failures():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run(job, jobs_per_bench):
    name, command, results = job
    results.mkdir(parents=True, exist_ok=True)
    log = results / "run.log"
    start = time.time()
    env_jobs = ["--jobs", str(jobs_per_bench)] if "run.py" in " ".join(command) else []
    with open(log, "w") as handle:
        process = subprocess.Popen(command + env_jobs, cwd=ROOT, stdout=handle,
                                   stderr=subprocess.STDOUT)
        # wait4 gives the CPU time of this bench and every process it waited for
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    return name, process.returncode, results, time.time() - start, usage.ru_utime + usage.ru_stime


def parse(name, results):
    """Outcome of every test case: passed, skipped, failed (one of its own
    assertions) or error (any other exception, a time-out among them, and a
    failure that names no exception type, as pytest writes them)."""
    cases = []
    for path in sorted(glob.glob(str(results / "**" / "*.xml"), recursive=True)):
        tree = ET.parse(path)
        for case in tree.iter("testcase"):
            test = f"{name}:{case.get('name')}"
            failure = case.find("failure")
            if case.find("skipped") is not None:
                outcome = "skipped"
            elif case.find("error") is not None:
                outcome = "error"
            elif failure is not None:
                outcome = "failed" if failure.get("type") == "AssertionError" else "error"
            else:
                outcome = "passed"
            cases.append((test, outcome))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--long", action="store_true")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--coverage", action="store_true",
                        help="coverage-instrumented models, one coverage file per test for make coverage")
    args = parser.parse_args()

    table = jobs(args.long, args.coverage)
    if args.only:
        table = [job for job in table if job[0] in args.only]
    for _, _, results in table:
        for stale in glob.glob(str(results / "**" / "*.xml"), recursive=True):
            Path(stale).unlink()
    known = known_failures()
    per_bench = max(1, args.jobs // 2)

    passed = failed = skipped = 0
    broken = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs // per_bench + 1)) as pool:
        for name, code, results, seconds, cpu in pool.map(lambda job: run(job, per_bench), table):
            cases = parse(name, results)
            print(f"{name}: exit {code}, {len(cases)} test cases, {seconds:.0f} s wall,"
                  f" {cpu:.0f} s CPU")
            if not cases:
                broken.append(f"{name}: no test results (see {results / 'run.log'})")
            counted = 0
            for test, outcome in cases:
                if outcome == "skipped":
                    skipped += 1
                    print(f"  skipped {test}")
                elif outcome == "passed":
                    passed += 1
                    if test in known:
                        print(f"  passed, listed as known failure: {test}")
                elif outcome == "failed" and test in known:
                    print(f"  known failure {test}: {known[test]}")
                elif test in known:
                    counted += 1
                    print(f"  FAILED {test}: an error, not the listed assertion failure")
                else:
                    counted += 1
                    print(f"  FAILED {test}")
            failed += counted
            # the top runner exits 0 on listed failures, so a nonzero exit
            # without a counted failure is a test without a result or a build error
            if code != 0 and not counted:
                broken.append(f"{name}: runner exited {code} with no failing test case outside the list")
            elif code != 0:
                print(f"  {name}: runner exited {code}, its summary is in {results / 'run.log'}")

    for line in broken:
        print(f"  BROKEN {line}")
    failed += len(broken)
    print(f"{passed} passed, {failed} failed, {skipped} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
