import json
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Timing per corner and the routed nets come from the final database. The
# flow's own metrics give only the worst corner.
CORNER_TCL = """
{liberty}
read_db {results}/6_final.odb
read_sdc {results}/6_1_fill.sdc
read_spef {results}/6_final.spef
set_propagated_clock [all_clocks]

foreach corner {{{corners}}} {{
  foreach delay {{max min}} {{
    set worst [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 \\
                 -endpoint_path_count 1 -sort_by_slack]
    if {{[llength $worst] == 0}} {{
      error "no $delay paths at $corner"
    }}
    set worst_slack [get_property [lindex $worst 0] slack]
    set failing [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1000000 \\
                   -endpoint_path_count 1 -slack_max 0]
    set tns 0.0
    foreach path $failing {{
      set tns [expr {{$tns + [get_property $path slack]}}]
    }}
    puts [format "timing %s %s %.1f %.1f %d" $corner $delay \\
            $worst_slack $tns [llength $failing]]
  }}
}}

set total 0
set open 0
foreach net [[ord::get_db_block] getNets] {{
  if {{[$net isSpecial] || [$net getSigType] in {{POWER GROUND}}}} {{
    continue
  }}
  if {{[llength [$net getITerms]] + [llength [$net getBTerms]] < 2}} {{
    continue
  }}
  incr total
  if {{[$net getWire] eq "NULL"}} {{
    incr open
  }}
}}
puts "nets $total $open"
"""


def metrics(path):
    return json.loads(path.read_text()) if path.exists() else {}


def elapsed_seconds(logs):
    total = 0.0
    for log in logs.glob("[0-9]_*.log"):
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text()):
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def corner_figures(results, logs):
    report = logs / "6_report.log"
    liberty = [line for line in report.read_text().splitlines()
               if line.startswith("define_corners") or line.startswith("read_liberty -corner")]
    if not any(line.startswith("define_corners") for line in liberty):
        liberty.insert(0, "define_corners " + " ".join(CORNERS))
    script = CORNER_TCL.format(liberty="\n".join(liberty), results=results,
                               corners=" ".join(CORNERS))
    out = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", "/dev/stdin"],
                         input=script, capture_output=True, text=True, check=True).stdout
    timing = {}
    nets = None
    for line in out.splitlines():
        fields = line.split()
        if fields[:1] == ["timing"]:
            timing[(fields[1], fields[2])] = (float(fields[3]), float(fields[4]))
        elif fields[:1] == ["nets"]:
            nets = (int(fields[1]), int(fields[2]))
    missing = [(corner, delay) for corner in CORNERS for delay in ("max", "min")
               if (corner, delay) not in timing]
    if missing or nets is None:
        raise RuntimeError(f"openroad gave no figures for {missing or 'nets'}:\n{out}")
    return timing, nets


def unit_row(work, unit):
    results = work / "results/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"
    reports = work / "reports/asap7" / unit / "base"
    if not (results / "6_final.odb").exists() or not (logs / "6_report.log").exists():
        return [unit, "stopped in the flow" if logs.exists() else "not run"], False

    synth = (reports / "synth_stat.txt").read_text()
    synth_cells = int(re.findall(r"^\s*(\d+) .*cells$", synth, re.M)[-1])
    final = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    drc = route["detailedroute__route__drc_errors"]
    cells = final["finish__design__instance__count__stdcell"]
    area = final["finish__design__instance__area__stdcell"]
    timing, (nets, open_nets) = corner_figures(results, logs)

    passed = open_nets == 0 and drc == 0 and all(
        slack >= 0 for slack, _ in timing.values())
    row = [unit, f"{synth_cells:,}", f"{cells:,}", f"{area:,.0f}",
           f"{nets - open_nets:,}/{nets:,}", str(drc)]
    for corner in CORNERS:
        for delay in ("max", "min"):
            slack, tns = timing[(corner, delay)]
            row.append(f"{slack:+.0f}/{tns:.0f}")
    row += [f"{elapsed_seconds(logs) / 60:.0f}", "pass" if passed else "MISS"]
    return row, passed


def main():
    work = Path(sys.argv[1])
    header = ["unit", "synth cells", "cells", "area um2", "routed nets", "DRC"]
    header += [f"{corner} {check} WNS/TNS ps" for corner in CORNERS
               for check in ("setup", "hold")]
    header += ["minutes", "result"]
    rows = [header]
    failed = 0
    for unit in sys.argv[2:]:
        row, passed = unit_row(work, unit)
        rows.append(row)
        failed += not passed
    widths = [max(len(row[i]) for row in rows if i < len(row)) for i in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
