#!/usr/bin/env python3
"""Cells, area and worst slack per unit of a hierarchical netlist.

Reads the Yosys statistics of every module and the netlist, and times every
unit with OpenSTA on its own, its ports constrained by the unit SDC. A unit
is a top-level instance, or, above SPLIT_CELLS cells, each instance inside
it, so that no timing run links millions of cells. Each unique module is
timed once. Prints one table and the worst path. Fails when a file is
missing, a timing run fails or a line cannot be read.
"""
import os
import re
import subprocess
import sys
from pathlib import Path

SPLIT_CELLS = 550_000
WORST = re.compile(r"^worst slack max (\S+)$", re.MULTILINE)

MODULE = re.compile(r"^=== (.+) ===$")
COUNT = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
HEADER = re.compile(r"^\s+\d+\s+\S+\s+(cells|submodules|wires|wire bits|public wires|public wire bits|ports|port bits)$")


def module_stats(path):
    """Local leaf cells, leaf area and submodule counts of every module."""
    modules = {}
    current = None
    for line in Path(path).read_text().splitlines():
        found = MODULE.match(line.strip()) if line.startswith("===") else None
        if found:
            current = found.group(1).lstrip("\\")
            if current == "design hierarchy":
                current = None
                continue
            modules[current] = {"cells": 0, "area": 0.0, "children": {}, "entries": []}
            continue
        if current is None or HEADER.match(line):
            continue
        found = COUNT.match(line)
        if found:
            modules[current]["entries"].append((int(found.group(1)), found.group(2), found.group(3).lstrip("\\")))
    if not modules:
        raise SystemExit(f"no module statistics in {path}")
    for stats in modules.values():
        for count, area, name in stats["entries"]:
            if name in modules:
                stats["children"][name] = stats["children"].get(name, 0) + count
            elif area == "-":
                raise SystemExit(f"cell {name} has no area and is no module")
            else:
                stats["cells"] += count
                stats["area"] += float(area)
    return modules


def totals(modules, name, memo):
    if name not in memo:
        cells, area = modules[name]["cells"], modules[name]["area"]
        for child, count in modules[name]["children"].items():
            child_cells, child_area = totals(modules, child, memo)
            cells += count * child_cells
            area += count * child_area
        memo[name] = (cells, area)
    return memo[name]


def top_instances(netlist, top):
    """Instance name and module of every submodule instance in the top module."""
    inside = False
    found = {}
    pattern = re.compile(r"^\s+(\\?\S+)\s+(\\?\S+)\s*\($")
    for line in Path(netlist).open():
        if not inside:
            inside = any(line.startswith(f"module {name}{gap}(") for name in (top, f"\\{top}") for gap in ("", " "))
            continue
        if line.startswith("endmodule"):
            break
        match = pattern.match(line)
        if match:
            found[match.group(2).lstrip("\\")] = match.group(1).lstrip("\\")
    if not inside:
        raise SystemExit(f"module {top} is not in {netlist}")
    return found


def timed_units(modules, netlist, module, prefix, memo):
    """(instance path, module) of every unit to time below module."""
    units = []
    for instance, child in sorted(top_instances(netlist, module).items()):
        if child not in modules:
            continue
        path = f"{prefix}{instance}"
        if totals(modules, child, memo)[0] > SPLIT_CELLS:
            units.extend(timed_units(modules, netlist, child, f"{path}/", memo))
        else:
            units.append((path, child))
    return units


def worst_slack(module, netlist, report):
    """Worst setup slack of one module, its full path written to report."""
    # brackets in an escaped module name would read as a bus index
    env = dict(os.environ, STA_NETLIST=netlist, STA_TOP=module.replace("[", "\\[").replace("]", "\\]"))
    result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(Path(__file__).with_name("unit_sta.tcl"))],
                            env=env, capture_output=True, text=True)
    Path(report).write_text(result.stdout)
    found = WORST.search(result.stdout)
    if result.returncode != 0 or not found:
        raise SystemExit(f"timing of {module} failed (exit {result.returncode}), see {report}\n{result.stderr[-2000:]}")
    return None if found.group(1) == "INF" else float(found.group(1))


def main():
    stat_file, netlist, top, report_dir = sys.argv[1:5]
    modules = module_stats(stat_file)
    if top not in modules:
        raise SystemExit(f"no statistics for {top}")
    memo = {}
    units = timed_units(modules, netlist, top, "", memo)
    Path(report_dir).mkdir(parents=True, exist_ok=True)
    slack = {}
    for _, module in units:
        if module not in slack:
            report = Path(report_dir) / f"{len(slack):03d}.rpt"
            slack[module] = (worst_slack(module, netlist, report), report)

    print(f"{'unit':44s} {'cells':>10s} {'area um2':>11s} {'worst slack ps':>15s}")
    timed_cells = 0
    for path, module in units:
        cells, area = totals(modules, module, memo)
        timed_cells += cells
        worst = slack[module][0]
        print(f"{path[:44]:44s} {cells:10d} {area:11.1f} {'no endpoint' if worst is None else f'{worst:.1f}':>15s}")
    cells, area = totals(modules, top, memo)
    print(f"{'not timed (glue of split units and top)':44s} {cells - timed_cells:10d}")
    finite = [(value, module, report) for module, (value, report) in slack.items() if value is not None]
    value, module, report = min(finite)
    print(f"{'total':44s} {cells:10d} {area:11.1f} {value:15.1f}")
    print(f"worst unit {module}, path in {report}")


if __name__ == "__main__":
    main()
