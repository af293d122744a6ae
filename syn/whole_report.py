#!/usr/bin/env python3
"""Cells, area and worst slack per top-level instance of a hierarchical netlist.

Reads the Yosys statistics of every module, the top module of the netlist
and the worst-slack summary of whole_sta.tcl, and prints one table. Fails
when any of them is missing or a line cannot be read.
"""
import re
import sys
from pathlib import Path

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
            inside = line.startswith(f"module {top}(") or line.startswith(f"module {top} (")
            continue
        if line.startswith("endmodule"):
            break
        match = pattern.match(line)
        if match:
            found[match.group(2).lstrip("\\")] = match.group(1).lstrip("\\")
    if not inside:
        raise SystemExit(f"module {top} is not in {netlist}")
    return found


def main():
    stat_file, netlist, top, slack_file = sys.argv[1:5]
    modules = module_stats(stat_file)
    if top not in modules:
        raise SystemExit(f"no statistics for {top}")
    memo = {}
    slack = {}
    for line in Path(slack_file).read_text().splitlines():
        name, value = line.split()
        slack[name] = float(value)

    print(f"{'instance':28s} {'module':40s} {'cells':>10s} {'area um2':>11s} {'worst slack ps':>15s}")
    for instance, module in sorted(top_instances(netlist, top).items()):
        if module not in modules:
            continue
        cells, area = totals(modules, module, memo)
        worst = f"{slack[instance]:.1f}" if instance in slack else "no endpoint"
        print(f"{instance:28s} {module[:40]:40s} {cells:10d} {area:11.1f} {worst:>15s}")
    cells, area = totals(modules, top, memo)
    glue_cells, glue_area = modules[top]["cells"], modules[top]["area"]
    print(f"{'top-level glue':28s} {top:40s} {glue_cells:10d} {glue_area:11.1f}")
    if "outputs" in slack:
        print(f"{'output ports':28s} {'':40s} {'':>10s} {'':>11s} {slack['outputs']:15.1f}")
    print(f"{'total':28s} {top:40s} {cells:10d} {area:11.1f} {min(slack.values()):15.1f}")


if __name__ == "__main__":
    main()
