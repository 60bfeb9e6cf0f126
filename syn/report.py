#!/usr/bin/env python3
"""Synthesis and timing figures"""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

GROUPS = [
    ("macro", re.compile(r"^fake")),
    ("flip-flop", re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC)")),
    ("buffer/inverter", re.compile(r"^(BUF|INV|HB)")),
    ("adder cell", re.compile(r"^(FA|HA|MAJ)")),
    ("tie", re.compile(r"^TIE")),
    ("logic", re.compile(r".")),
]

PATH_POINT = re.compile(r"^\s*(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+\s[\^v]\s(\S+)\s\((\S+)\)\s*$")
SEQUENTIAL = re.compile(r"^(DFF|fake)")


def base_name(cell):
    return re.sub(r"_ASAP7_75t_[RLS]+$", "", cell)


def read_cells(stat_path):
    cells = Counter()
    for line in stat_path.read_text().splitlines():
        match = re.match(r"^\s+(\d+)\s+\S+\s+(\S+_ASAP7_75t_\S+|fake\S+)\s*$", line)
        if match:
            cells[match.group(2)] += int(match.group(1))
    return cells


def read_unit_flops(netlist):
    units = Counter()
    for line in netlist.read_text().splitlines():
        match = re.match(r"^\s+DFF\S+\s+\\?([A-Za-z0-9_]+)\.", line)
        if match:
            units[match.group(1)] += 1
    return units


def read_paths(path_report):
    paths = []
    current = None
    for line in path_report.read_text().splitlines():
        if line.startswith("Startpoint:"):
            current = {"start": line.split()[1], "levels": 0, "arrived": False}
        elif current is None:
            continue
        elif line.startswith("Endpoint:"):
            current["end"] = line.split()[1]
        elif "data arrival time" in line:
            current["arrived"] = True
        elif not current["arrived"] and (point := PATH_POINT.match(line)):
            if point.group(2) not in ("in", "out") and not SEQUENTIAL.match(point.group(2)):
                current["levels"] += 1
        elif line.strip().endswith(("slack (MET)", "slack (VIOLATED)")):
            current["slack"] = float(line.split()[0])
            paths.append(current)
            current = None
    return paths


def print_paths(paths, label=None):
    heading = f"{'slack ps':>9}  {'levels':>6}  "
    if label:
        heading += f"{'unit':<9}"
    print(heading + "start -> end")
    for path in paths:
        row = f"{path['slack']:>9.1f}  {path['levels']:>6}  "
        if label:
            row += f"{path['end'].split('.')[0]:<9}"
        print(row + f"{path['start']} -> {path['end']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", nargs="?", default="/work/build/synth", help="flow work folder")
    parser.add_argument("corner", nargs="?", default="WC", help="corner of the path tables")
    parser.add_argument("--design", default="thy_top", help="synthesized top module")
    parser.add_argument("--sta", help="sta.tcl report folder, WORK/sta by default")
    args = parser.parse_args()
    work = Path(args.work)
    corner = args.corner.lower()
    stat = work / f"reports/asap7/{args.design}/base/synth_stat.txt"
    sta = Path(args.sta) if args.sta else work / "sta"
    print(f"report: {args.design} in {work}")

    # Read the cell statistics
    print(f"report: reading {stat}")
    cells = Counter()
    if stat.exists():
        cells = read_cells(stat)
    if not cells:
        print("report: FAIL, no cells found in the synthesis statistics")
        return 1

    # Cells by group
    groups = Counter()
    for cell, count in cells.items():
        for group, pattern in GROUPS:
            if pattern.search(base_name(cell)):
                groups[group] += count
                break
    print()
    print(f"{'group':<18}{'cells':>10}")
    for group, _ in GROUPS:
        print(f"{group:<18}{groups[group]:>10}")
    print(f"{'total':<18}{sum(groups.values()):>10}")

    # Macros
    print()
    print(f"{'macro':<22}{'count':>6}")
    for cell in sorted(c for c in cells if c.startswith("fake")):
        print(f"{cell:<22}{cells[cell]:>6}")

    # Flip-flops by unit, from the register names kept in the netlist
    netlist = work / f"results/asap7/{args.design}/base/1_2_yosys.v"
    if netlist.exists():
        print()
        print(f"{'unit':<18}{'flip-flops':>10}")
        for unit, count in sorted(read_unit_flops(netlist).items()):
            print(f"{unit:<18}{count:>10}")

    # Most used cells
    print()
    print(f"{'cell':<28}{'count':>8}")
    for cell, count in cells.most_common(10):
        print(f"{cell:<28}{count:>8}")

    # Slack totals
    summary = sta / f"{corner}_summary.rpt"
    print()
    print(f"report: reading {summary}")
    if not summary.exists():
        print("report: FAIL, no timing summary, run sta.tcl first")
        return 1
    for line in summary.read_text().splitlines():
        if line.strip():
            print(f"  {line.strip()}")

    # Ten worst setup paths
    print()
    print(f"report: ten worst setup paths at {corner.upper()}")
    paths = sorted(read_paths(sta / f"{corner}_setup_paths.rpt"), key=lambda path: path["slack"])
    print_paths(paths[:10])

    # Worst setup path per unit
    print()
    print(f"report: worst setup path per unit at {corner.upper()}")
    print_paths(read_paths(sta / f"{corner}_units.rpt"), label=True)

    # Reset paths
    reset = read_paths(sta / f"{corner}_reset.rpt")
    if reset:
        print()
        print(f"report: worst rst_n path {reset[0]['slack']:.1f} ps to {reset[0]['end']}")

    # Totals of the other corners timed
    for other in sorted(sta.glob("*_summary.rpt")):
        if other != summary:
            print()
            print(f"report: reading {other}")
            for line in other.read_text().splitlines():
                if line.strip():
                    print(f"  {line.strip()}")

    if not paths:
        print()
        print("report: FAIL, no setup path found in the path report")
        return 1
    summary_worst = re.search(r"^worst slack max (-?[\d.]+)", summary.read_text(), re.M)
    if not summary_worst:
        print()
        print("report: FAIL, no worst setup slack in the timing summary")
        return 1
    worst = min([float(summary_worst.group(1))] + [path["slack"] for path in paths])
    failing = [path for path in paths if path["slack"] < 0] or worst < 0
    print()
    print(f"report: {'FAIL' if failing else 'PASS'}, worst setup slack {worst:.1f} ps")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
