"""Deliberate one-line RTL faults for checking that the tests can fail.

draw:   picks lines with shuf and appends rows to dv/mutants/mutants.tsv,
        from every unit or from the units named.
follow: moves each row to the line that now holds its text, after an RTL edit
        shifted it; a row whose text is gone from its file leaves the table.
run:    applies each row to a copy of rtl/ and runs the row's test against it.
        Each copy is laid out like the work tree (copy/rtl, copy/build/test),
        so its top build quotes the same relative source paths and ccache
        serves every C++ file the fault leaves unchanged. A row listed in
        dv/mutants/known_survivors.txt still runs; if it survives it is
        reported as a known survivor with its reason and does not fail the run.
prove:  runs eqy on each row whose waiver names an eqy proof, with the
        unmutated module as gold and the mutated copy as gate. It fails on
        any proof that is not decided equivalent, and when more rows are
        waived without a proof than the specification allows.
"""

import argparse
import csv
import hashlib
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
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
    "cdr/avr_cdr_fd.sv",
    "cdr/avr_cdr_regs.sv",
    "adapt/avr_adapt_regs.sv",
    "adapt/avr_adapt_update.sv",
    "seq/avr_seq.sv",
    "seq/avr_seq_fsm.sv",
    "cwlock/avr_cwlock.sv",
    "cwlock/avr_cwlock_fsm.sv",
    "cwlock/avr_cwlock_hunt.sv",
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
        command = [python, "dv/tests/mlsd/run.py", "--build", build, "--out", str(out)]
    elif bench == "chase":
        command = [python, "dv/tests/chase/run.py", "--out", str(out), "--modules", build]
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


def model_hash(sim_dir):
    """Digest of the C++ that Verilator generated in a build folder."""
    digest = hashlib.sha256()
    for path in sorted(Path(sim_dir).glob("Vtop*")):
        if path.suffix in (".cpp", ".h"):
            digest.update(path.name.encode())
            digest.update(path.read_bytes())
    return digest.hexdigest()


def reference_hashes(rows, build_jobs):
    """Generated-model digest of the unmutated tree for each build that a top
    row uses, from a copy laid out like the rows' copies."""
    hashes = {}
    for build in sorted({row["test"].split(":")[1] for row in rows if row["test"].startswith("top:")}):
        copy = WORK / f"reference-{build}"
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", copy / "rtl")
        out = copy / "build" / "test" / "top"
        command, env = test_command(f"top:{build}:regs_header", copy / "rtl", out, build_jobs)
        with open(copy / "run.log", "w") as log:
            code = subprocess.call(command, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT)
        sim = out / build / "sim"
        if code == 0 and (sim / "avr_rxdsp").exists():
            hashes[build] = model_hash(sim)
        else:
            print(f"reference build {build} failed (see {copy / 'run.log'})")
    return hashes


def run_one(row, build_jobs=1, timeout=None, reference=None):
    """Verdict and wall-clock seconds of one row. A build error or a
    time-out is never a kill; the bench's own cycle watchdog fails the test
    and so counts as one."""
    start = time.time()
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    target = copy / "rtl" / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone", time.time() - start
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    out = copy / "build" / "test" / "top"
    command, env = test_command(row["test"], copy / "rtl", out, build_jobs)
    with open(copy / "run.log", "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out", time.time() - start
    results = list(out.glob("**/results.xml"))
    seconds = time.time() - start
    if code == 0:
        if row["waiver"]:
            return "waived", seconds
        build = row["test"].split(":")[1] if row["test"].startswith("top:") else None
        sim = out / str(build) / "sim"
        # the fault did not change the generated model, so no test can see it
        if reference and build in reference and sim.exists() and model_hash(sim) == reference[build]:
            return "equivalent", seconds
        return "SURVIVED", seconds
    if not results:
        return "build error", seconds
    if not test_failed(results, row["test"]) and not assertions_fired(copy / "run.log"):
        return "no failing test case", seconds
    return "killed", seconds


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
    reference = reference_hashes(rows, args.build_jobs)
    failed = 0
    survivors = 0
    summary = []
    WORK.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = pool.map(lambda row: run_one(row, args.build_jobs, args.timeout, reference), rows)
        for row, (verdict, seconds) in zip(rows, verdicts):
            # a known survivor that is now killed is reported as killed
            surviving = verdict == "SURVIVED" and row["id"] in known
            if surviving:
                verdict = f"SURVIVED (known: {known[row['id']]})"
                survivors += 1
            line = f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}: {verdict} ({seconds:.0f} s)"
            if verdict == "waived":
                line += f", {row['waiver']}"
            elif verdict == "equivalent":
                line += ", generated model identical to the unmutated one: the row needs redrawing"
            print(line, flush=True)
            summary.append(line)
            (WORK / "summary.txt").write_text("\n".join(summary) + "\n")
            failed += verdict not in ("killed", "waived", "equivalent") and not surviving
    print(f"{len(rows) - failed} passed ({survivors} known survivors), {failed} failed")
    return 1 if failed else 0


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
    run_parser.add_argument("--jobs", type=int, default=2, help="rows run at a time")
    run_parser.add_argument("--build-jobs", type=int, default=1, help="C++ compile jobs per row")
    run_parser.add_argument("--timeout", type=float, default=3600, help="wall-clock limit per row, seconds")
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
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
