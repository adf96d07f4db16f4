#!/usr/bin/env python3
"""Layout summary of the units

A unit fails on a failed flow step, on a violation left by the router or found by the rule
check, on a net without wire or an open, on a driver without extracted parasitics, on an
endpoint or input without constraint, and on a setup or hold slack that is negative or missing
at any corner. A figure that cannot be read fails the unit.
"""

import argparse
import glob
import json
import os
import re
import sys

PEAK = re.compile(r"Peak memory: (\d+)KB")
FAILED_STEP = re.compile(r"\*\*\* \[\S+: do-(\S+)\] Error")
NUMBER = re.compile(r"^-?\d+(\.\d+)?$")


def read_pairs(path):
    """Lines of "KEY VALUE" or "CORNER CHECK VALUE" as a dictionary, or None"""
    if not os.path.isfile(path):
        return None
    values = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            words = line.split()
            if words:
                values[" ".join(words[:-1]) if len(words) > 1 else words[0]] = words[-1]
    return values


def worst_paths(path):
    """First path of each corner and delay type in a timing report: start, end and slack"""
    paths = {}
    if not os.path.isfile(path):
        return paths
    current = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("Startpoint:"):
                current = {"start": line.split()[1]}
            elif line.startswith("Endpoint:"):
                current["end"] = line.split()[1]
            elif line.startswith("Path Type:"):
                current["type"] = line.split()[2]
            elif line.startswith("Corner:"):
                current["corner"] = line.split()[1]
            elif line.endswith(("slack (MET)", "slack (VIOLATED)")) and "corner" in current:
                current["slack"] = line.split()[0]
                key = (current["corner"], "setup" if current.get("type") == "max" else "hold")
                paths.setdefault(key, current)
                current = {}
    return paths


def judge(unit, folder, corners):
    """Figures of one unit and the reasons it fails"""
    row = {"unit": unit, "cells": "-", "placed": "-", "seconds": "-", "peak": "-",
           "router": "-", "drc": "-", "unrouted": "-", "opens": "-"}
    row.update({f"{corner} {check}": "-" for corner in corners for check in ("setup", "hold")})
    problems = []
    summary = os.path.join(folder, "status")
    if not os.path.isfile(summary):
        return row, ["no result of the layout run"]
    with open(summary, encoding="utf-8") as handle:
        fields = handle.read().split()
    if len(fields) != 2 or not all(re.match(r"^\d+$", field) for field in fields):
        return row, [f"unparsed status file {summary}"]
    exit_status, seconds = int(fields[0]), int(fields[1])
    row["seconds"] = str(seconds)
    cut = read_pairs(os.path.join(folder, "cut", "cut.txt"))
    if cut and "cells" in cut:
        row["cells"] = cut["cells"]
    reason = os.path.join(folder, "reason")
    if os.path.isfile(reason):
        with open(reason, encoding="utf-8") as handle:
            problems.append(handle.read().strip())
        return row, problems
    if exit_status != 0:
        step = "?"
        flow_log = os.path.join(folder, "flow.log")
        if os.path.isfile(flow_log):
            with open(flow_log, encoding="utf-8", errors="replace") as handle:
                steps = FAILED_STEP.findall(handle.read())
            step = steps[0] if steps else step
        return row, [f"the flow failed at step {step} (exit {exit_status}), see {flow_log}"]

    base = os.path.join(folder, "{}", "asap7", unit, "base")
    logs = base.format("logs")
    reports = base.format("reports")
    peaks = []
    for log in glob.glob(os.path.join(logs, "*.log")):
        with open(log, encoding="utf-8", errors="replace") as handle:
            peaks += [int(value) for value in PEAK.findall(handle.read())]
    if peaks:
        row["peak"] = f"{max(peaks) / 1024 / 1024:.1f}"

    # Read the violations that the detailed router left
    try:
        with open(os.path.join(logs, "5_2_route.json"), encoding="utf-8") as handle:
            metrics = json.load(handle)
        router = int(metrics["detailedroute__route__drc_errors"])
        antennas = int(metrics["detailedroute__antenna__violating__nets"])
        row["router"] = str(router)
        if router != 0:
            problems.append(f"the router left {router} violations, see {reports}/5_route_drc.rpt")
        if antennas != 0:
            problems.append(f"{antennas} nets break antenna rules, see {reports}/drt_antennas.log")
    except (OSError, KeyError, ValueError, TypeError):
        problems.append("no violation or antenna count of the detailed router")
    try:
        with open(os.path.join(logs, "6_report.json"), encoding="utf-8") as handle:
            row["placed"] = str(int(json.load(handle)["finish__design__instance__count__stdcell"]))
    except (OSError, KeyError, ValueError, TypeError):
        pass

    # Read the checks of the hook after the final report
    checks = read_pairs(os.path.join(reports, "6_checks.txt"))
    if checks is None or checks.get("end") != "end":
        problems.append("the checks after the final report did not finish")
        checks = checks or {}
    if checks.get("extracted") != "1":
        problems.append("no parasitics extracted from the routed wires")
    for key, label in (("unrouted", "nets without wire"), ("opens", "opens found by the metal check"),
                       ("drc", "violations found by the rule check"),
                       ("unconstrained", "endpoints, inputs or clock pins without constraint")):
        value = checks.get(key, "none")
        if key in row:
            row[key] = value
        if not re.match(r"^\d+$", value):
            problems.append(f"no count of {label}")
        elif int(value) != 0:
            problems.append(f"{value} {label}")
    if checks.get("routed") != "1":
        problems.append("the design is not reported as routed")
    value = checks.get("unannotated", "none")
    if not re.match(r"^\d+$", value):
        problems.append("no count of drivers without parasitics")
    elif int(value) != 0:
        problems.append(f"{value} drivers of loads without parasitics, see "
                        f"{reports}/6_annotation.txt")

    # Check the setup and hold slack of every corner
    paths = worst_paths(os.path.join(reports, "6_slacks.rpt"))
    for corner in corners:
        for check in ("setup", "hold"):
            value = checks.get(f"{corner} {check}", "none")
            row[f"{corner} {check}"] = value
            if not NUMBER.match(value):
                problems.append(f"no {corner} {check} slack")
            elif float(value) < 0:
                path = paths.get((corner, check))
                where = f" ({path['start']} -> {path['end']})" if path else ""
                problems.append(f"{corner} {check} slack {value} ps{where}")
    return row, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="layout folder with one folder per unit")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    columns = ["unit", "cells", "placed", "seconds", "peak", "router", "drc", "unrouted", "opens"]
    columns += [f"{corner} {check}" for corner in args.corners for check in ("setup", "hold")]
    headers = {"seconds": "run (s)", "peak": "peak (GB)", "router": "router DRC",
               "drc": "final DRC"}
    results = []
    for unit in args.units:
        row, problems = judge(unit, os.path.join(args.dir, unit), args.corners)
        row["result"] = "FAIL" if problems else "PASS"
        results.append((row, problems))

    widths = {column: max(len(headers.get(column, column)),
                          *(len(row[column]) for row, _ in results)) for column in columns}
    lines = ["  ".join(headers.get(column, column).ljust(widths[column]) for column in columns)
             + "  result"]
    for row, _ in results:
        lines.append("  ".join(row[column].ljust(widths[column]) for column in columns)
                     + "  " + row["result"])
    lines.append("")
    failed = 0
    for row, problems in results:
        for problem in problems:
            lines.append(f"pnr: {row['unit']} FAILED: {problem}")
        failed += bool(problems)
    lines.append(f"pnr: {len(results) - failed} of {len(results)} units pass"
                 + (f", {failed} fail" if failed else ""))
    text = "\n".join(lines)
    print(text)
    with open(os.path.join(args.dir, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
