"""Deliberate one-line RTL faults for checking that the tests can fail.

draw:   picks lines with shuf and appends rows to dv/mutants/mutants.tsv,
        from every unit or from the units named.
follow: moves each row to the line that now holds its text, after an RTL edit
        shifted it; a row whose text is gone from its file leaves the table.
run:    builds one model per bench (top small, mlsd small, chase) for all
        of that bench's rows. Each row is written into one copy of rtl/ as
        an alternative to its line, taken only when the +AVR_MUTANT plusarg
        gives the row's number, and each distinct test first runs with the
        selector at 0, where it must pass. A row whose line Verilator
        rejects as an alternative gets its own copy and build. A row listed
        in dv/mutants/known_survivors.txt still runs; if it survives it is
        reported as a known survivor with its reason and does not fail the run.
prove:  runs eqy on each row whose waiver names an eqy proof, with the
        unmutated module as gold and the mutated copy as gate. It fails on
        any proof that is not decided equivalent, and when more rows are
        waived without a proof than the specification allows.
"""

import argparse
import csv
import importlib.util
import itertools
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
KNOWN = ROOT / "dv" / "mutants" / "known_survivors.txt"
WORK = ROOT / "build" / "mutants"
PROOFS = ROOT / "dv" / "mutants" / "proofs"
PROVED = "equivalent: eqy"
MOST_WAIVED = 2
NOTE = ("# deliberate test bugs, one line each, applied only to a copy of rtl/ by"
        " scripts/mutants.py run and never to the product\n")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

CONTROL_FILES = {
    "regs/avr_regs.sv",
    "cdr/avr_cdr.sv",
    "cdr/avr_cdr_loop.sv",
    "cdr/avr_cdr_lock.sv",
    "cdr/avr_cdr_rotation.sv",
    "cdr/avr_cdr_regs.sv",
    "adapt/avr_adapt_regs.sv",
    "adapt/avr_adapt_update.sv",
    "seq/avr_seq.sv",
    "seq/avr_seq_fsm.sv",
    "cwlock/avr_cwlock.sv",
    "cwlock/avr_cwlock_fsm.sv",
    "cwlock/avr_cwlock_hunt.sv",
    "mon/avr_mon_regs.sv",
    "tc/avr_tc_regs.sv",
    "top/avr_rxdsp.sv",
}
SKIP_FILES = {"chase/avr_bch_pkg.sv"}

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"(?<=\s)<(?![<=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![\w'])'1\b", "'0"),
    (r"(?<![\w'])'0\b", "'1"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)\^(?=\s)", "|"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"!(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
]

# the bench and test that each unit's faults run against
UNIT_TEST = {
    "regs": "top:small:regs_idle_bus",
    "adc_cap": "top:small:apb_cap_statistics",
    "ffe": "top:small:ffe_swap_under_traffic",
    "cdr": "top:small:cdr_lock_zero_ppm",
    "mlsd": "mlsd:small",
    "demap": "top:small:chain_latency_chase_precode_wraps",
    "cwlock": "top:small:chain_latency_plain",
    "chase": "chase:test_chase_cases",
    "adapt": "top:small:adapt_freeze_and_steps",
    "seq": "top:small:seq_converge_reset",
    "mon": "top:small:mon_counters_prbs7",
    "tc": "top:small:timing_chain_jitter",
    "top": "top:small:chain_latency_plain",
}


def candidate(text):
    code = text.split("//")[0].strip()
    if not code or code.startswith(("`", "import", "localparam", "parameter", "typedef",
                                     "input", "output", "module", "package", "function")):
        return False
    if "AVR_" in code or "$error" in code or "$bits" in code or "unused" in code:
        return False
    if code.startswith("for ") or code.startswith("for("):
        return False
    return any(re.search(pattern, code) for pattern, _ in OPERATORS)


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return new + sep + comment
    return None


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def read_known():
    """Row id to reason, from lines of the form `id reason`."""
    known = {}
    if not KNOWN.exists():
        return known
    for number, line in enumerate(KNOWN.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if not reason.strip():
            raise SystemExit(f"{KNOWN.relative_to(ROOT)}:{number}: {name} has no reason")
        known[name] = reason.strip()
    return known


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuf(lines, count, seed):
    source = WORK / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + index * 104729) % 251 for index in range(1 << 16)))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "data": []}
    for path in sorted((ROOT / "rtl").glob("*/*.sv")):
        relative = path.relative_to(ROOT / "rtl").as_posix()
        unit = relative.split("/")[0]
        if unit in ("pkg", "common", "lint") or relative in SKIP_FILES:
            continue
        if args.units and unit not in args.units:
            continue
        kind = "control" if relative in CONTROL_FILES else "data"
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if candidate(text) and (relative, str(number)) not in taken:
                pools[kind].append(f"{relative}:{number}")
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    # the count is shared by the kinds that have lines, so that a draw over
    # control units alone still gives the count asked for
    kinds = [kind for kind in ("control", "data") if pools[kind]]
    if not kinds:
        raise SystemExit(f"no line to draw in units {' '.join(args.units or [])}")
    for kind in kinds:
        for item in shuf(pools[kind], args.count // len(kinds), args.seed):
            relative, number = item.split(":")
            text = (ROOT / "rtl" / relative).read_text().splitlines()[int(number) - 1]
            unit = relative.split("/")[0]
            rows.append({
                "id": f"m{next_id:02d}", "unit": unit, "file": relative, "line": number,
                "kind": kind, "old": text.strip(), "new": mutate(text).strip(),
                "test": UNIT_TEST[unit], "waiver": "",
            })
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def folded(text):
    return " ".join(text.split())


def follow(args):
    kept = []
    for row in read_table():
        path = ROOT / "rtl" / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        found = [number for number, text in enumerate(lines, start=1) if folded(text) == folded(row["old"])]
        if not found:
            print(f"{row['id']} {row['file']}:{row['line']}: line gone, row leaves the table")
            continue
        nearest = min(found, key=lambda number: abs(number - int(row["line"])))
        if nearest != int(row["line"]):
            print(f"{row['id']} {row['file']}: line {row['line']} is now {nearest}")
            row["line"] = str(nearest)
        current = lines[nearest - 1].strip()
        if current != row["old"]:
            # the formatter realigned the line; the same operator is mutated again
            row["old"], row["new"] = current, mutate(current).strip()
        kept.append(row)
    write_table(kept)


def test_command(test, rtl_root, out, build_jobs):
    bench, build, *name = test.split(":") + [""]
    env = dict(os.environ, AVR_RTL_ROOT=str(rtl_root))
    python = sys.executable
    if bench == "mlsd":
        command = [python, "dv/tests/mlsd/run.py", "--build", build, "--out", str(out),
                   "--jobs", str(build_jobs)]
    elif bench == "chase":
        command = [python, "dv/tests/chase/run.py", "--out", str(out), "--modules", build,
                   "--jobs", str(build_jobs)]
    else:
        command = [python, "dv/tests/top/run.py", "--build", build, "--out", str(out),
                   "--filelist", str(rtl_root / "avr_rxdsp.f"), "--tests", name[0],
                   "--jobs", str(build_jobs)]
    return command, env


def test_failed(results, test):
    """True when the row's own test case reports a failure or an error."""
    name = test.split(":")[2] if test.count(":") >= 2 else None
    for path in results:
        for case in ElementTree.parse(path).iter("testcase"):
            if name and case.get("name") != name:
                continue
            if case.find("failure") is not None or case.find("error") is not None:
                return True
    return False


def assertions_fired(log):
    """True when a unit bench reports RTL assertion failures outside its
    test cases (the mlsd bench counts them per run), so it failed on the fault."""
    text = log.read_text(errors="replace") if log.exists() else ""
    return any(int(count) > 0 for count in re.findall(r": \d+ failing tests, (\d+) assertion failures", text))


def top_run_module():
    spec = importlib.util.spec_from_file_location("top_run", ROOT / "dv" / "tests" / "top" / "run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def passed_cases(folder, tests):
    """The tests that passed in one run of dv/tests/top/run.py with these
    tests selected, read from the folder of each test's own run."""
    runner = top_run_module()
    chosen = set(tests)
    return {test for test in chosen
            if runner.result_of(folder / runner.run_host(test, chosen) / "results.xml", test) == "PASS"}


def call(command, log_path, timeout, env=None, cpus=None):
    """Exit code (None after a time-out), wall and CPU seconds of a command
    and of every process below it that it waited for."""
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
    if cpus:
        os.sched_setaffinity(process.pid, cpus)
    code = None
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            break
        if time.time() - start > timeout:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            break
        time.sleep(0.5)
    process.returncode = -1 if code is None else code
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def verdict(row, code, results, log):
    """A row is killed only by a failing test case or a fired RTL assertion.
    A build error or a time-out is never a kill; the bench's own cycle
    watchdog fails the test and so counts as one."""
    if code is None:
        return "time-out"
    if code == 0:
        if row["waiver"].startswith(PROVED):
            return "proved equivalent"
        return "waived" if row["waiver"] else "SURVIVED"
    if not results:
        return "error (no test result)"
    if not test_failed(results, row["test"]) and not assertions_fired(log):
        return "no failing test case"
    return "killed"


# mutant schemata: every row of a bench as an alternative in one copy, one build

SELECTOR = "avr_mutant_pkg::selected"
PLUSARG = "+AVR_MUTANT"
MUTANT_PACKAGE = """package avr_mutant_pkg;
  int unsigned selected = 0;
endpackage
"""
SELECT_BLOCK = """
  initial begin
    void'($value$plusargs("AVR_MUTANT=%d", avr_mutant_pkg::selected));
  end

"""

# bench top file, file list and the package's entry in that list
BENCH_FILES = {
    "top": ("top/avr_rxdsp.sv", "avr_rxdsp.f", "pkg/avr_mutant_pkg.sv"),
    "mlsd": ("mlsd/avr_mlsd.sv", "mlsd/mlsd.f", "../pkg/avr_mutant_pkg.sv"),
    "chase": ("chase/avr_chase.sv", "chase/chase.f", "../pkg/avr_mutant_pkg.sv"),
}

STATEMENT = re.compile(r"(return\b|[A-Za-z_][\w.]*(\[[^\]]*\])*(\.\w+(\[[^\]]*\])*)*\s*<?=(?!=))")
CONSTANT = re.compile(r"(localparam|parameter)\b")
ASSIGN = re.compile(r"(assign\s+[^=]+?=\s*)(.*);$")
CONDITION = re.compile(r"(end\s+)?(else\s+)?if\s*\(")
BUILD_ERROR = re.compile(r"%Error[^:]*: (?:\S*/)?rtl/([\w/]+\.sv):(\d+):")

BUILD_LOCK = threading.Lock()


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return None


def schema(old, new, number):
    """The line rewritten so that the row's text is taken only when the
    selector holds the row's number, or None when no rewrite fits."""
    chosen = f"({SELECTOR} == {number})"
    if old.endswith(";") and STATEMENT.match(old):
        return f"begin if {chosen} {new} else {old} end"

    old_assign, new_assign = ASSIGN.match(old), ASSIGN.match(new)
    if old_assign and new_assign and old_assign[1] == new_assign[1]:
        return f"{old_assign[1]}{chosen} ? ({new_assign[2]}) : ({old_assign[2]});"

    condition = CONDITION.match(old)
    if condition:
        start = condition.end() - 1
        old_end, new_end = closing(old, start), closing(new, start)
        if old_end and new_end and old[:start] == new[:start] and old[old_end:] == new[new_end:]:
            return (f"{old[:start]}({chosen} ? {new[start:new_end + 1]} : {old[start:old_end + 1]})"
                    f"{old[old_end + 1:]}")

    # innermost group, or its comma-separated operand, around the change
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    stop = len(old) - suffix
    shift = len(new) - len(old)
    for opening in range(prefix - 1, -1, -1):
        end = closing(old, opening) if old[opening] == "(" else None
        if end is not None and end >= stop:
            break
    else:
        return None
    if closing(new, opening) != end + shift:
        return None

    depth, left, right = 0, opening, end
    for index in range(opening + 1, end):
        depth += {"(": 1, ")": -1}.get(old[index], 0)
        if old[index] == "," and depth == 0:
            if index < prefix:
                left = index
            elif index >= stop and right == end:
                right = index
    if (left, right) == (opening, end):
        return f"{old[:opening]}({chosen} ? {new[opening:end + shift + 1]} : {old[opening:end + 1]}){old[end + 1:]}"
    old_operand, new_operand = old[left + 1:right], new[left + 1:right + shift]
    space = old_operand[:len(old_operand) - len(old_operand.lstrip())]
    return (f"{old[:left + 1]}{space}({chosen} ? ({new_operand.strip()}) : ({old_operand.strip()}))"
            f"{old[right:]}")


def statement_end(lines, index, most=8):
    """Index of the line that ends the statement begun on the given line."""
    depth = 0
    for last in range(index, min(len(lines), index + most)):
        code = lines[last].split("//")[0]
        depth += code.count("(") - code.count(")")
        if depth == 0 and code.rstrip().endswith(";"):
            return last
    return None


def write_schemata(rows, rtl):
    """Writes every row into the copy as an alternative to its line. Returns
    the lines that each written row spans, and the reason for each row that
    could not be written. A statement that runs on over several lines is
    joined onto its first line, and the others are left blank, so that no
    other line moves."""
    spans, left = {}, {}
    files = {}
    for row in rows:
        files.setdefault(row["file"], []).append(row)
    for name, members in files.items():
        path = rtl / name
        lines = path.read_text().splitlines()
        taken = set()
        for row in sorted(members, key=lambda row: int(row["line"])):
            index = int(row["line"]) - 1
            old, _, comment = row["old"].partition("//")
            new = row["new"].partition("//")[0]
            if CONSTANT.match(old):
                left[row["id"]] = "constant context"
                continue
            last = index
            if STATEMENT.match(old) and not old.rstrip().endswith(";"):
                last = statement_end(lines, index)
                if last is None:
                    left[row["id"]] = "statement end not found"
                    continue
                continuation = " ".join(line.split("//")[0].strip() for line in lines[index + 1:last + 1])
                old, new = f"{old.strip()} {continuation}", f"{new.strip()} {continuation}"
            if taken & set(range(index, last + 1)):
                left[row["id"]] = "line shared with another row"
                continue
            written = schema(old.strip(), new.strip(), int(row["id"][1:]))
            if written is None:
                left[row["id"]] = "no rewrite fits the line"
                continue
            text = lines[index]
            indent = text[:len(text) - len(text.lstrip())]
            lines[index] = indent + written + (f" //{comment}" if comment else "")
            for blank in range(index + 1, last + 1):
                lines[blank] = ""
            taken.update(range(index, last + 1))
            spans[row["id"]] = (name, index + 1, last + 1)
        path.write_text("\n".join(lines) + "\n")
    return spans, left


def line_present(row):
    path = ROOT / "rtl" / row["file"]
    lines = path.read_text().splitlines() if path.exists() else []
    index = int(row["line"]) - 1
    return index < len(lines) and lines[index].strip() == row["old"]


class Schemata:
    """One copy of rtl/ and one model for every row of a bench (top:small,
    mlsd:small or chase:<module>)."""

    def __init__(self, key, rows):
        self.key = key
        self.bench, self.build = key.split(":")
        self.rows = rows
        self.folder = WORK / key.replace(":", "-")
        self.rtl = self.folder / "rtl"
        self.out = self.folder / "build" / "test" / self.bench
        self.left = {}
        self.spans = {}
        self.sane = set()
        self.lock = threading.Lock()

    def prepare(self):
        shutil.rmtree(self.rtl, ignore_errors=True)
        shutil.rmtree(self.folder / "build", ignore_errors=True)
        shutil.copytree(ROOT / "rtl", self.rtl)
        top, file_list, entry = BENCH_FILES[self.bench]
        (self.rtl / "pkg" / "avr_mutant_pkg.sv").write_text(MUTANT_PACKAGE)
        listing = self.rtl / file_list
        listing.write_text(entry + "\n" + listing.read_text())
        head, tail = (self.rtl / top).read_text().rsplit("endmodule", 1)
        (self.rtl / top).write_text(head + SELECT_BLOCK + "endmodule" + tail)
        self.spans, left = write_schemata([row for row in self.rows if row["id"] not in self.left], self.rtl)
        self.left.update(left)

    def tests(self):
        return sorted({row["test"].split(":")[2] for row in self.rows if row["id"] in self.spans})

    def model(self, out=None):
        out = out or self.out
        if self.bench == "top":
            return out / self.build / "sim" / "avr_rxdsp"
        if self.bench == "mlsd":
            return out / self.build / "avr_mlsd"
        return out / "chase_build" / "avr_chase"

    def command(self, selector, out=None):
        """Runner command of the row with the given number on the shared
        model; selector 0 builds the model and runs the bench's tests."""
        python = sys.executable
        out = out or self.out
        if self.bench == "top" and selector == 0:
            return [python, "dv/tests/top/run.py", "--build", self.build, "--out", str(out),
                    "--filelist", str(self.rtl / "avr_rxdsp.f"), "--tests", *self.tests(),
                    "--jobs", str(self.jobs)]
        if self.bench == "top":
            name = next(row["test"] for row in self.rows if int(row["id"][1:]) == selector).split(":")[2]
            return [python, "scripts/mutants.py", "simulate", "--build", self.build, "--test", name,
                    "--out", str(out), "--selector", str(selector)]
        if self.bench == "mlsd":
            reuse = ["--reuse", "--jobs", "1"] if selector else ["--jobs", str(self.jobs)]
            return [python, "dv/tests/mlsd/run.py", "--build", self.build, "--out", str(out), *reuse,
                    "--plusargs", f"{PLUSARG}={selector}"]
        # every chase run builds, and Verilator skips the build only when its arguments are unchanged
        return [python, "dv/tests/chase/run.py", "--out", str(out), "--modules", self.build,
                "--jobs", "1", "--plusargs", f"{PLUSARG}={selector}"]

    def build_and_check(self, jobs, timeout):
        """Builds the model, dropping to their own builds the rows whose
        alternative Verilator rejects, then runs each distinct test with
        the selector at 0. Returns wall and CPU seconds."""
        self.jobs = jobs
        env = dict(os.environ, AVR_RTL_ROOT=str(self.rtl))
        # the unit benches let cocotb compile with four jobs, so they are held to the cores allowed
        cpus = None if self.bench == "top" else sorted(os.sched_getaffinity(0))[:jobs]
        wall = cpu = 0.0
        shutil.rmtree(self.folder, ignore_errors=True)
        for attempt in itertools.count(1):
            self.prepare()
            if not self.spans:
                return wall, cpu
            log = self.folder / "build.log"
            code, seconds, used = call(self.command(0), log, timeout, env, cpus)
            wall, cpu = wall + seconds, cpu + used
            if self.model().exists():
                break
            text = log.read_text(errors="replace")
            inner = self.out / self.build / "build.log"
            text += inner.read_text(errors="replace") if inner.exists() else ""
            culprits = {name for name, (path, first, last) in self.spans.items()
                        for found, number in BUILD_ERROR.findall(text)
                        if found == path and first <= int(number) <= last}
            if code is None or not culprits:
                self.failure = "time-out" if code is None else "build error"
                return wall, cpu
            for name in culprits:
                self.left[name] = "schema does not build"
            log.rename(self.folder / f"build-rejected-{attempt}.log")

        report = re.search(r"build \w+: (\d+) s wall, (\d+) s CPU", log.read_text(errors="replace"))
        self.build_seconds = (float(report[1]), float(report[2])) if report else None
        if self.bench == "top":
            self.sane = passed_cases(self.out / self.build, self.tests())
        elif code == 0:
            self.sane = {""}
        return wall, cpu

    def run_row(self, row, timeout):
        number = int(row["id"][1:])
        name = row["test"].split(":")[2] if self.bench == "top" else ""
        if getattr(self, "failure", None):
            return f"error (schemata {self.failure})", 0.0, 0.0
        if name not in self.sane:
            return "error (test fails with the selector at 0)", 0.0, 0.0
        env = dict(os.environ, AVR_RTL_ROOT=str(self.rtl))
        if self.bench == "chase":
            # the bench's test folder is shared, so its rows run one at a time
            with self.lock:
                for stale in self.out.glob("**/results.xml"):
                    stale.unlink()
                log = self.folder / f"{row['id']}.log"
                code, wall, cpu = call(self.command(number), log, timeout, env)
                return verdict(row, code, list(self.out.glob("**/results.xml")), log), wall, cpu
        out = self.folder / "rows" / row["id"]
        shutil.rmtree(out, ignore_errors=True)
        link = self.model(out)
        link.parent.mkdir(parents=True)
        link.symlink_to(self.model())
        log = out / "run.log"
        code, wall, cpu = call(self.command(number, out), log, timeout, env)
        return verdict(row, code, list(out.glob("**/results.xml")), log), wall, cpu


def run_alone(row, build_jobs, timeout):
    """Verdict, wall and CPU seconds of a row on its own copy and build, one
    build at a time."""
    copy = WORK / row["id"]
    with BUILD_LOCK:
        if not mutated_copy(row, copy):
            return "line gone", 0.0, 0.0
        out = copy / "build" / "test" / "top"
        command, env = test_command(row["test"], copy / "rtl", out, build_jobs)
        cpus = None if row["test"].startswith("top:") else sorted(os.sched_getaffinity(0))[:build_jobs]
        code, wall, cpu = call(command, copy / "run.log", timeout, env, cpus)
    return verdict(row, code, list(out.glob("**/results.xml")), copy / "run.log"), wall, cpu


def run(args):
    table = read_table()
    known = read_known()
    stale = sorted(set(known) - {row["id"] for row in table})
    if stale:
        print(f"{KNOWN.relative_to(ROOT)} lists rows that are not in the table: {' '.join(stale)}")
        return 1
    rows = [row for row in table if not args.units or row["unit"] in args.units]
    if args.rows:
        by_id = {row["id"]: row for row in rows}
        rows = [by_id[name] for name in args.rows if name in by_id]
    WORK.mkdir(parents=True, exist_ok=True)
    start = time.time()

    benches = {}
    for row in rows:
        if line_present(row):
            key = ":".join(row["test"].split(":")[:2])
            benches.setdefault(key, Schemata(key, [])).rows.append(row)
    where = {}
    for key, bench in benches.items():
        wall, cpu = bench.build_and_check(args.jobs, args.build_timeout)
        line = f"build {key}: {wall:.0f} s wall, {cpu:.0f} s CPU"
        if getattr(bench, "build_seconds", None):
            line += (f" (model {bench.build_seconds[0]:.0f} s wall, {bench.build_seconds[1]:.0f} s CPU,"
                     f" then {len(bench.tests())} tests at selector 0)")
        elif bench.spans:
            line += " (model and its run at selector 0)"
        else:
            line += " (no row left on the shared model)"
        if getattr(bench, "failure", None):
            line += f", {bench.failure}"
        print(line, flush=True)
        for row in bench.rows:
            where[row["id"]] = bench if row["id"] in bench.spans else None
        for name, reason in sorted(bench.left.items()):
            print(f"{name} on its own copy and build: {reason}", flush=True)

    def one(row):
        if row["id"] not in where:
            return "line gone", 0.0, 0.0
        if where[row["id"]] is None:
            return run_alone(row, args.build_jobs, args.timeout)
        return where[row["id"]].run_row(row, args.timeout)

    failed = 0
    survivors = 0
    summary = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (result, wall, cpu) in zip(rows, pool.map(one, rows)):
            # a known survivor that is now killed is reported as killed
            surviving = result == "SURVIVED" and row["id"] in known
            if surviving:
                result = f"SURVIVED (known: {known[row['id']]})"
                survivors += 1
            alone = " on its own build" if where.get(row["id"], 0) is None else ""
            line = (f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}: {result}"
                    f" ({wall:.0f} s wall, {cpu:.0f} s CPU{alone})")
            if result == "waived":
                line += f", {row['waiver']}"
            print(line, flush=True)
            summary.append(line)
            (WORK / "summary.txt").write_text("\n".join(summary) + "\n")
            failed += result not in ("killed", "waived", "proved equivalent") and not surviving

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    total = f"total: {time.time() - start:.0f} s wall, {usage.ru_utime + usage.ru_stime:.0f} s CPU"
    print(f"{len(rows) - failed} passed ({survivors} known survivors), {failed} failed")
    print(total)
    (WORK / "summary.txt").write_text("\n".join(summary + [total]) + "\n")
    return 1 if failed else 0


def simulate(args):
    """Runs one top-level test on a built model with the selector set, as
    dv/tests/top/run.py runs it with its default seed."""
    runner = top_run_module()
    modules = {test: module for catalogue in (runner.TESTS, runner.LONG_TESTS)
               for module, tests in catalogue.items() for test in tests}
    status, _, _ = runner.run_one(args.build, modules[args.test], args.test, args.out.resolve(), 1, {},
                                  extra_plusargs=[f"{PLUSARG}={args.selector}"])
    print(f"{args.build} {args.test} at selector {args.selector}: {status}")
    return 0 if status == "PASS" else 1


# eqy proofs of waived rows

# unit tops whose name is not avr_<unit>
PROOF_TOP = {"top": "avr_rxdsp", "tc": "avr_timing_corr"}

# one partition per matched signal rather than per group of bits, because
# every partition pays for its own solver start
PARTITIONS = """
[collect *]
group * \\1
"""

# property-directed reachability first, as it folds the logic that both
# designs share, unless the row's own settings give other strategies
STRATEGIES = """
[strategy pdr]
use sby
engine abc pdr

[strategy sat]
use sat
depth 5
"""


def proof_read(rtl, unit):
    """Yosys commands that read a unit at the small build's parameters, from
    the shared head of the top file list and the unit's own list."""
    top = PROOF_TOP.get(unit, f"avr_{unit}")
    if unit == "top":
        sources = ["-F", str(rtl / "avr_rxdsp.f")]
    else:
        sources = []
        for entry in (rtl / "avr_rxdsp.f").read_text().split():
            if entry.startswith("-F") or entry.startswith("top/"):
                break
            if entry.startswith("+incdir+"):
                sources.append("+incdir+" + str(rtl / entry[len("+incdir+"):]))
            else:
                sources.append(str(rtl / entry))
        sources += ["-F", str(rtl / unit / f"{unit}.f")]
    header = (rtl / ("top" if unit == "top" else unit) / f"{top}.sv").read_text()
    build = " -G BUILD=avr_pkg::BUILD_SMALL" if re.search(r"parameter\s+build_e\s+BUILD\b", header) else ""
    return (f"read_slang -D SYNTHESIS --keep-hierarchy {' '.join(sources)} --top {top}{build}\n"
            f"hierarchy -top {top}\n")


def proof_modules(row, folder):
    """Names of the small build's specializations of the module that holds
    the row's line."""
    module = Path(row["file"]).stem
    listing = folder / "modules.txt"
    script = proof_read(ROOT / "rtl", row["unit"]) + f"tee -q -o {listing} ls\n"
    subprocess.run(["yosys", "-q", "-p", script], check=True, capture_output=True,
                   env=dict(os.environ, TMPDIR="/tmp"))
    names = [line.strip() for line in listing.read_text().splitlines()]
    return [name for name in names if name == module or name.startswith(module + "$")]


def proof_config(row, rtl_gold, rtl_gate, specialization):
    module = Path(row["file"]).stem
    # eqy's make files cannot take the $ of a specialization's name
    select = f"hierarchy -top {specialization}\n"
    if specialization != module:
        select += f"rename {specialization} {module}\n"
    extra = PROOFS / f"{row['id']}.eqy"
    own = extra.read_text() if extra.exists() else ""
    text = "[gold]\n" + proof_read(rtl_gold, row["unit"]) + select
    text += "\n[gate]\n" + proof_read(rtl_gate, row["unit"]) + select
    # the row changes only its own module, so the modules below it are boxed,
    # after the row's own script lines have run on the whole module
    text += "\n" + own + "\n[script]\nblackbox A:top %n\n" + PARTITIONS
    return text + ("" if "[strategy " in own else STRATEGIES)


def proof_verdict(workdir, code):
    if code == 0 and (workdir / "PASS").exists():
        return "equivalent"
    targets = workdir / "summary_targets.list"
    if not targets.exists():
        return "eqy error"
    failed, undecided = [], []
    for target in targets.read_text().split():
        status = (workdir / target).read_text().split() if (workdir / target).exists() else []
        partition = target.split("/")[1]
        if not status:
            undecided.append(partition)
        elif status[0] == "FAIL":
            failed.append(partition)
        elif status[0] != "PASS":
            undecided.append(partition)
    if failed:
        return f"NOT equivalent (partition {' '.join(failed)})"
    if undecided:
        return f"undecided (partition {' '.join(undecided)})"
    return "eqy error"


def mutated_copy(row, folder):
    """Copies rtl/ into the folder with the row's fault applied, or returns
    False when the row's line is gone."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    target = folder / "rtl" / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def prove_one(row, jobs, timeout):
    """Verdict and CPU seconds of the eqy proofs of one row, one proof per
    specialization of the module in the small build."""
    folder = WORK / "prove" / row["id"]
    if not mutated_copy(row, folder):
        return "line gone", 0.0

    start = resource.getrusage(resource.RUSAGE_CHILDREN)
    verdict = "equivalent"
    try:
        specializations = proof_modules(row, folder)
    except subprocess.CalledProcessError:
        specializations = []
    if not specializations:
        verdict = "module not found in the small build"
    for number, specialization in enumerate(specializations):
        config = folder / f"proof{number}.eqy"
        config.write_text(proof_config(row, ROOT / "rtl", folder / "rtl", specialization))
        workdir = folder / f"proof{number}"
        with open(folder / f"proof{number}.log", "w") as log:
            process = subprocess.Popen(["eqy", "-f", "-j", str(jobs), "-d", str(workdir), str(config)],
                                       cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                       env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
            try:
                code = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                verdict = "time-out"
                break
        verdict = proof_verdict(workdir, code)
        if verdict != "equivalent":
            break
    end = resource.getrusage(resource.RUSAGE_CHILDREN)
    seconds = end.ru_utime + end.ru_stime - start.ru_utime - start.ru_stime
    return verdict, seconds


def prove(args):
    table = read_table()
    waived = [row["id"] for row in table if row["waiver"] and not row["waiver"].startswith(PROVED)]
    failed = 0
    if len(waived) > MOST_WAIVED:
        print(f"{len(waived)} rows waived without a proof ({' '.join(waived)}), "
              f"the specification allows {MOST_WAIVED}")
        failed += 1
    if args.rows:
        by_id = {row["id"]: row for row in table}
        rows = [by_id[name] for name in args.rows if name in by_id]
        missing = sorted(set(args.rows) - set(by_id))
        if missing:
            print(f"rows not in the table: {' '.join(missing)}")
            failed += 1
    else:
        rows = [row for row in table if row["waiver"].startswith(PROVED)]
    summary = []
    for row in rows:
        verdict, seconds = prove_one(row, args.jobs, args.timeout)
        line = f"{row['id']} {row['unit']} {row['file']}:{row['line']}: {verdict} ({seconds:.0f} s CPU)"
        print(line, flush=True)
        summary.append(line)
        (WORK / "prove" / "summary.txt").write_text("\n".join(summary) + "\n")
        failed += verdict != "equivalent"
    print(f"{len(rows)} proofs, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--units", nargs="*", help="units to draw from, default every unit")
    sub.add_parser("follow")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--rows", nargs="*", help="row ids, default every row of the units")
    run_parser.add_argument("--jobs", type=int, default=2,
                            help="rows run at a time, and compile jobs of each bench build")
    run_parser.add_argument("--build-jobs", type=int, default=1,
                            help="compile jobs of a row on its own build")
    run_parser.add_argument("--timeout", type=float, default=3600,
                            help="wall-clock limit per row, seconds, its own build included")
    run_parser.add_argument("--build-timeout", type=float, default=3600,
                            help="wall-clock limit of each bench build with its runs at selector 0")
    simulate_parser = sub.add_parser("simulate", help="one top-level test at a selector, used by run")
    simulate_parser.add_argument("--build", required=True)
    simulate_parser.add_argument("--test", required=True)
    simulate_parser.add_argument("--out", type=Path, required=True)
    simulate_parser.add_argument("--selector", type=int, required=True)
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--rows", nargs="*", help="row ids, default every row whose waiver names an eqy proof")
    prove_parser.add_argument("--jobs", type=int, default=2, help="eqy partitions run at a time")
    prove_parser.add_argument("--timeout", type=float, default=900, help="wall-clock limit per proof, seconds")
    args = parser.parse_args()
    if args.command == "prove":
        return prove(args)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "follow":
        follow(args)
        return 0
    if args.command == "simulate":
        return simulate(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
