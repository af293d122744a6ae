"""Line and branch coverage of rtl/ per unit, and the cover points, from the runs of make test."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
UNITS = ["adapt", "adc_cap", "cdr", "chase", "common", "cwlock", "demap", "ffe", "mlsd", "mon", "pkg",
         "regs", "seq", "tc", "top"]
BUILDS = ["large", "small"]
TARGET = 90.0
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
PLAN_HEADER = ["Point", "Where", "What it shows", "Builds"]
BENCH_COVERS = "bench_covers.txt"
GROUPS = ["top/large", "top/small", "mlsd/large", "mlsd/small", "chase"]


class CoverageError(Exception):
    pass


def bench_builds(relative):
    """Shipped builds whose figures a test folder counts for, from its path
    below build/test. The decoder bench has no build parameter and counts
    for both."""
    bench = relative.parts[0]
    if bench == "chase":
        return BUILDS
    if bench in ("top", "mlsd") and len(relative.parts) > 1 and relative.parts[1] in BUILDS:
        return [relative.parts[1]]
    raise CoverageError(f"{relative}: test folder of no known bench and build")


def find_runs(results, groups):
    runs = []
    for bench in ("top", "chase", "mlsd"):
        for xml in sorted((results / bench).glob("**/results.xml")):
            folder = xml.parent
            dats = sorted(folder.glob("*.dat"))
            if not dats:
                raise CoverageError(f"{folder}: test result without a coverage .dat")
            runs.append((folder, bench_builds(folder.relative_to(results)), dats))
    for group in groups:
        if not any(str(folder.relative_to(results)).startswith(group) for folder, _, _ in runs):
            raise CoverageError(f"no coverage from {group} under {results}")
    return runs


def split_keys(text):
    """Keys of one point name: fields start with \\x01, key and value are split by \\x02."""
    keys = {}
    for field in text.split("\x01")[1:]:
        key, separator, value = field.partition("\x02")
        if not separator:
            raise CoverageError(f"point name without a value: {text!r}")
        keys[key] = value
    return keys


def read_dat(path):
    points = []
    for number, line in enumerate(path.read_text(errors="strict").splitlines(), 1):
        if not line.strip() or line.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line {line[:80]!r}")
        points.append((split_keys(match.group(1)), int(match.group(2))))
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def source_of(name):
    """rtl/<unit>/<file> for a source below rtl/, else None."""
    parts = Path(name).parts
    for index in range(len(parts) - 2, -1, -1):
        if parts[index] == "rtl" and parts[index + 1] in UNITS:
            return "/".join(parts[index:])
    return None


def merge(dats, target):
    target.parent.mkdir(parents=True, exist_ok=True)
    command = ["verilator_coverage", "--write", str(target), *map(str, dats)]
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0 or not target.exists():
        raise CoverageError(f"verilator_coverage --write failed: {done.stderr.strip()[:400]}")
    return read_dat(target)


def line_info(merged, target):
    command = ["verilator_coverage", "--filter-type", "line", "--write-info", str(target), str(merged)]
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0 or not target.exists():
        raise CoverageError(f"verilator_coverage --write-info failed: {done.stderr.strip()[:400]}")
    lines = {}
    source = None
    for number, text in enumerate(target.read_text().splitlines(), 1):
        if text.startswith("SF:"):
            source = source_of(text[3:])
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            if source is not None:
                lines[(source, int(line))] = max(lines.get((source, int(line)), 0), int(count))
        elif text == "end_of_record":
            source = None
        elif not re.fullmatch(r"TN:.*|BR[FH]:\d+|BRDA:.*|LF:\d+|LH:\d+", text):
            raise CoverageError(f"{target}:{number}: unparsed line {text[:80]!r}")
    if not lines:
        raise CoverageError(f"{target}: no line of rtl/")
    return lines


def branch_points(points):
    """Decision arms of rtl/, one per source position and kind, hits summed
    over hierarchies and builds."""
    arms = defaultdict(int)
    for keys, count in points:
        kind = keys.get("t")
        if kind not in ("line", "branch", "user") or kind != "user" and keys.get("o") not in ARMS | {"block"}:
            raise CoverageError(f"point of unknown kind {kind} {keys.get('o')} at {keys.get('f')}:{keys.get('l')}")
        source = source_of(keys.get("f", ""))
        if source is None or kind == "user" or keys["o"] not in ARMS:
            continue
        arms[(source, int(keys["l"]), keys.get("n", ""), keys["o"])] += count
    return arms


def user_points(points):
    """SVA cover points by (module, name): hits summed over instances, and
    the source line."""
    covers = {}
    for keys, count in points:
        if keys.get("t") == "user":
            # parameterized copies carry a suffix such as __Bz1
            module = re.sub(r"__\w*$", "", keys.get("page", "").removeprefix("v_user/"))
            if not module or "o" not in keys or "l" not in keys:
                raise CoverageError(f"user point without module, name or line: {keys}")
            hits, _ = covers.get((module, keys["o"]), (0, None))
            covers[(module, keys["o"])] = (hits + count, (source_of(keys.get("f", "")), int(keys["l"])))
    return covers


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or not fields[2].strip():
            raise CoverageError(f"{path}:{number}: an exclusion needs a file, a line or range and a reason")
        source, span, reason = fields
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line or range {span!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if source_of(source) != source or not (ROOT / source).exists() or last < first:
            raise CoverageError(f"{path}:{number}: {source} {span} names no lines of rtl/")
        exclusions.append({"source": source, "first": first, "last": last, "reason": reason,
                           "where": f"{path.name}:{number}", "used": False})
    return exclusions


def excluded(exclusions, source, line):
    for entry in exclusions:
        if entry["source"] == source and entry["first"] <= line <= entry["last"]:
            entry["used"] = True
            return True
    return False


def read_plan(path):
    """Rows of the list-table under the heading Cover points."""
    text = path.read_text().splitlines()
    try:
        start = next(i for i, line in enumerate(text) if line == "Cover points"
                     and i + 1 < len(text) and set(text[i + 1]) == {"-"})
    except StopIteration:
        raise CoverageError(f"{path}: no section Cover points") from None
    table = next((i for i in range(start, len(text)) if text[i].startswith(".. list-table::")), None)
    if table is None:
        raise CoverageError(f"{path}: no table under Cover points")
    rows = []
    for line in text[table + 1:]:
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - "):
            if not rows:
                raise CoverageError(f"{path}: cover table cell before its row: {line!r}")
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
        elif line.strip() in ("", ":header-rows: 1") and not rows:
            continue
        elif not line.strip():
            continue
        elif line.startswith("   :"):
            raise CoverageError(f"{path}: unexpected table option {line!r}")
        else:
            break
    if not rows or rows[0] != PLAN_HEADER:
        raise CoverageError(f"{path}: cover table header is not {PLAN_HEADER}")
    plan = []
    for row in rows[1:]:
        if len(row) != 4:
            raise CoverageError(f"{path}: cover table row of {len(row)} cells: {row}")
        name = re.fullmatch(r"``(\w+)``", row[0])
        where = re.fullmatch(r"``(\w+)``|(\w+) bench", row[1])
        builds = [build.strip() for build in row[3].split(",")]
        if not name or not where or not builds or not set(builds) <= set(BUILDS):
            raise CoverageError(f"{path}: unparsed cover table row {row}")
        bench = name.group(1).startswith("tb_")
        if bench != bool(where.group(2)):
            raise CoverageError(f"{path}: {name.group(1)} is placed in {row[1]}")
        plan.append({"name": name.group(1), "module": where.group(1), "bench": where.group(2),
                     "builds": builds})
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", type=Path, default=ROOT / "build" / "test")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc" / "verification.rst")
    parser.add_argument("--require", nargs="+", default=GROUPS,
                        help="bench folders that must hold coverage, all of them by default")
    args = parser.parse_args()

    problems = []
    runs = find_runs(args.results.resolve(), args.require)
    for _, _, dats in runs:
        for dat in dats:
            read_dat(dat)

    # merged figures of both builds
    every_dat = [dat for _, _, dats in runs for dat in dats]
    merged = args.out / "merged.dat"
    points = merge(every_dat, merged)
    lines = line_info(merged, args.out / "lines.info")
    arms = branch_points(points)
    exclusions = read_exclusions(args.exclusions)

    totals = {unit: [0, 0, 0, 0] for unit in UNITS}
    for (source, line), count in lines.items():
        if not excluded(exclusions, source, line):
            unit = source.split("/")[1]
            totals[unit][0] += count > 0
            totals[unit][1] += 1
    for (source, line, _, _), count in arms.items():
        if not excluded(exclusions, source, line):
            unit = source.split("/")[1]
            totals[unit][2] += count > 0
            totals[unit][3] += 1
    print(f"{'unit':8s} {'lines':>18s} {'branches':>18s}  result")
    whole = [0, 0, 0, 0]
    for unit in UNITS:
        line_hit, line_total, arm_hit, arm_total = totals[unit]
        whole = [a + b for a, b in zip(whole, totals[unit])]
        if line_total == 0:
            problems.append(f"unit {unit}: no line points")
        ok = (line_total > 0 and percent(line_hit, line_total) >= TARGET
              and (arm_total == 0 or percent(arm_hit, arm_total) >= TARGET))
        if not ok:
            problems.append(f"unit {unit} below {TARGET:.0f} %")
        arms_text = f"{arm_hit:5d}/{arm_total:5d} {percent(arm_hit, arm_total):5.1f}%" if arm_total else \
            f"{'no branches':>18s}"
        print(f"{unit:8s} {line_hit:5d}/{line_total:5d} {percent(line_hit, line_total):5.1f}% "
              f"{arms_text}  {'pass' if ok else 'FAIL'}")
    total_ok = percent(whole[0], whole[1]) >= TARGET and percent(whole[2], whole[3]) >= TARGET
    if not total_ok:
        problems.append(f"total below {TARGET:.0f} %")
    print(f"{'total':8s} {whole[0]:5d}/{whole[1]:5d} {percent(whole[0], whole[1]):5.1f}% "
          f"{whole[2]:5d}/{whole[3]:5d} {percent(whole[2], whole[3]):5.1f}%  {'pass' if total_ok else 'FAIL'}")

    # cover points per build
    plan = read_plan(args.plan)
    covers = {}
    bench_hits = {}
    present = [build for build in BUILDS if any(build in builds for _, builds, _ in runs)]
    for build in present:
        dats = [dat for _, builds, dats in runs if build in builds for dat in dats]
        covers[build] = user_points(merge(dats, args.out / f"{build}.dat"))
        bench_hits[build] = set()
        for folder, builds, _ in runs:
            if build in builds and (folder / BENCH_COVERS).exists():
                bench_hits[build].update((folder / BENCH_COVERS).read_text().split())
    planned = {(row["module"], row["name"]) for row in plan if not row["bench"]}
    bench_planned = {row["name"] for row in plan if row["bench"]}
    for build in present:
        for module, name in sorted(set(covers[build]) - planned):
            problems.append(f"cover point {module}.{name} ({build}) is not in the cover table")
        for name in sorted(bench_hits[build] - bench_planned):
            problems.append(f"bench cover point {name} ({build}) is not in the cover table")
    print()
    print(f"{'cover point':44s} " + " ".join(f"{build:>8s}" for build in BUILDS))
    for row in plan:
        label = f"{row['bench'] + ' bench' if row['bench'] else row['module']}.{row['name']}"
        shown = []
        for build in BUILDS:
            if build not in row["builds"] or build not in present:
                shown.append(f"{'-':>8s}")
                continue
            if row["bench"]:
                hits = "hit" if row["name"] in bench_hits[build] else 0
            elif (row["module"], row["name"]) in covers[build]:
                hits, (source, line) = covers[build][(row["module"], row["name"])]
                if excluded(exclusions, source, line):
                    shown.append(f"{'excluded':>8s}")
                    continue
            else:
                problems.append(f"cover point {label} does not exist in the {build} build")
                shown.append(f"{'ABSENT':>8s}")
                continue
            if not hits:
                problems.append(f"cover point {label} not hit in the {build} build")
            shown.append(f"{hits if hits else 'MISSED':>8}")
        print(f"{label:44s} " + " ".join(shown))

    for entry in exclusions:
        if not entry["used"]:
            problems.append(f"exclusion {entry['where']} ({entry['source']} {entry['first']}) matches no point")
    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print(f"coverage: FAILED: {error}")
        sys.exit(1)
