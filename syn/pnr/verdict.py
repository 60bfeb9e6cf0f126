#!/usr/bin/env python3
"""Layout verdict of one run"""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

STAGES = [
    ("synth", "1_2_yosys.v"),
    ("floorplan", "2_floorplan.odb"),
    ("place", "3_place.odb"),
    ("cts", "4_cts.odb"),
    ("global route", "5_1_grt.odb"),
    ("detailed route", "5_route.odb"),
    ("finish", "6_final.odb"),
]
CORNER_KEYS = [f"{corner}_{check}_{kind}" for corner in ("WC", "BC")
               for check in ("setup", "hold") for kind in ("wns", "tns")]
COUNT_KEYS = ["std_cells", "physical_cells", "macros", "nets", "routed_nets"]


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    return path.read_text(errors="replace")


def stage_reached(results):
    reached = "none"
    for stage, name in STAGES:
        if not (results / name).is_file():
            break
        reached = stage
    return reached


def synth_cells(reports, design):
    # Take the top module's cell lines, macros by their fakeram names
    text = read_text(reports / "synth_stat.txt")
    match = re.search(rf"^=== {re.escape(design)} ===$(.*?)(?=^=== |\Z)", text, re.M | re.S)
    if not match:
        raise Missing(f"no section for {design} in synth_stat.txt")
    total = None
    macros = 0
    for line in match.group(1).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            total = int(fields[0])
        elif len(fields) == 3 and fields[2].startswith("fake") and total is not None:
            macros += int(fields[0])
    if total is None:
        raise Missing("no cell total in synth_stat.txt")
    return total - macros, macros


def drc_count(reports, logs):
    # Count the final report's violations and check them against the router log
    report = reports / "5_route_drc.rpt"
    listed = len(re.findall(r"^\s*violation type:", read_text(report), re.M))
    counts = re.findall(r"Number of violations = (\d+)", read_text(logs / "5_2_route.log"))
    if not counts:
        raise Missing("no violation count in 5_2_route.log")
    if int(counts[-1]) != listed:
        raise Missing(f"router log gives {counts[-1]} violations, 5_route_drc.rpt lists {listed}")
    return listed


def flow_libraries(logs):
    # Take the corner libraries from the final stage's own log
    libs = {"WC": [], "BC": []}
    for line in read_text(logs / "6_report.log").splitlines():
        match = re.fullmatch(r"read_liberty -corner (\w+) (\S+)", line.strip())
        if match and match.group(1) in libs and match.group(2) not in libs[match.group(1)]:
            libs[match.group(1)].append(match.group(2))
    for corner, files in libs.items():
        if not files:
            raise Missing(f"no {corner} libraries in 6_report.log")
    return libs


def corner_figures(work, results, logs):
    libs = flow_libraries(logs)
    for name in ("6_final.odb", "6_final.sdc", "6_final.spef"):
        if not (results / name).is_file():
            raise Missing(f"missing {results / name}")
    env = dict(os.environ)
    env.update({
        "PNR_ODB": str(results / "6_final.odb"),
        "PNR_SDC": str(results / "6_final.sdc"),
        "PNR_SPEF": str(results / "6_final.spef"),
        "PNR_LIBS_WC": " ".join(libs["WC"]),
        "PNR_LIBS_BC": " ".join(libs["BC"]),
        "PNR_OUT": str(work / "corners"),
    })
    script = Path(__file__).with_name("corners.tcl")
    log = work / "corners.log"
    print(f"verdict: timing both corners, log in {log}", flush=True)
    with open(log, "w") as handle:
        proc = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", str(script)],
                              env=env, stdout=handle, stderr=subprocess.STDOUT, timeout=3600)
    text = log.read_text(errors="replace")
    if proc.returncode != 0 or "corners: done" not in text:
        raise Missing(f"corner timing stopped (exit {proc.returncode}), see {log}")
    figures = {}
    for line in text.splitlines():
        if not line.startswith("corners: ") or line.startswith("corners: reading"):
            continue
        fields = line.split()
        if fields[1] == "done":
            continue
        if len(fields) != 3 or fields[1] not in CORNER_KEYS + COUNT_KEYS:
            raise Missing(f"unparsed line in {log}: {line}")
        figures[fields[1]] = float(fields[2])
    absent = [key for key in CORNER_KEYS + COUNT_KEYS if key not in figures]
    if absent:
        raise Missing(f"no {', '.join(absent)} in {log}")
    return figures


def run_minutes(logs):
    # Sum the elapsed time that every stage log ends with
    total = 0.0
    for log in sorted(logs.glob("*.log")):
        for stamp in re.findall(r"Elapsed time: ([\d:.]+)", log.read_text(errors="replace")):
            seconds = 0.0
            for part in stamp.split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
    return total / 60


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--design", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    base = Path("asap7") / args.design / "base"
    results = args.work / "results" / base
    reports = args.work / "reports" / base
    logs = args.work / "logs" / base
    stage = stage_reached(results)
    reasons = []
    lines = [f"design {args.design}", f"build {args.build}", f"stage reached {stage}"]

    # Cells after synthesis
    try:
        cells, macros = synth_cells(reports, args.design)
        lines.append(f"synthesis cells {cells} standard, {macros} macros")
    except Missing as error:
        reasons.append(str(error))

    # Routing and DRC
    drc = None
    try:
        drc = drc_count(reports, logs)
        lines.append(f"router DRC violations {drc}")
    except Missing as error:
        reasons.append(str(error))

    # Final cells, nets and timing at both corners
    figures = {}
    try:
        figures = corner_figures(args.work, results, logs)
        lines.append(f"final cells {figures['std_cells']:.0f} standard, "
                     f"{figures['macros']:.0f} macros, {figures['physical_cells']:.0f} fill and tap")
        lines.append(f"routed nets {figures['routed_nets']:.0f} of {figures['nets']:.0f}")
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                lines.append(f"{corner} {check} WNS {figures[f'{corner}_{check}_wns']:.1f} ps, "
                             f"TNS {figures[f'{corner}_{check}_tns']:.1f} ps")
    except (Missing, subprocess.TimeoutExpired) as error:
        reasons.append(str(error))
    lines.append(f"flow time {run_minutes(logs):.0f} min")

    # Judge
    if stage != "finish":
        reasons.append(f"flow stopped after {stage}")
    if drc:
        reasons.append(f"{drc} DRC violations")
    if figures:
        if figures["routed_nets"] != figures["nets"]:
            reasons.append(f"{figures['nets'] - figures['routed_nets']:.0f} nets unrouted")
        for key in CORNER_KEYS:
            if key.endswith("wns") and figures[key] < 0:
                reasons.append(f"{key.replace('_', ' ')} {figures[key]:.1f} ps")
    verdict = "PASS" if not reasons else "FAIL"
    lines.append(f"verdict {verdict}" + ("" if not reasons else f" ({'; '.join(reasons)})"))

    text = "\n".join(f"verdict: {line}" for line in lines)
    print(text)
    (args.work / "verdict.txt").write_text(text + "\n")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
