#!/usr/bin/env python3
"""Summarize a synthesis log: worst setup slack, area and cells per unit, the worst paths and the
worst path from the reset input.

The log holds the sections that tools/synth.tcl prints between '== NAME' and '== end NAME'.
Every line of a section must parse, and every section must be there, or the script fails. It
also fails on an error of the tool, on an array over the RAM limit that no wrapper holds, and
with --max-cells on a unit over that many cells. A unit that misses the clock is listed, and
does not fail the script.
"""

import argparse
import re
import sys

SECTIONS = ("memories", "area", "endpoints", "paths", "reset")

# Lines of the area section (one block per module)
AREA_MODULE = re.compile(r"^=== (?P<module>\S+) ===$")
AREA_COUNT = re.compile(r"^(?P<count>\d+)\s+(?P<area>[-\d.]+)\s+(?P<cell>\S+)$")
AREA_TOTAL = re.compile(r"^Chip area for module '\\?(?P<module>[^']+)': (?P<area>[\d.]+)$")
AREA_SEQ = re.compile(r"^of which used for sequential elements: [\d.]+ \([\d.]+%\)$")
AREA_IGNORED = re.compile(r"^$|^\d+\s+- (ports|port bits|wires|wire bits|memories|memory bits"
                          r"|processes|submodules)$")

# Lines of the endpoint and path sections
ENDPOINT = re.compile(r"^Endpoint (?P<end>\S+), slack (?P<slack>-?[\d.]+)(, from (?P<start>\S+))?$")
PATH_START = re.compile(r"^Startpoint (?P<start>\S+), (rising|falling) edge of \S+$")
PATH_HEADER = re.compile(r"^delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
PATH_LAUNCH = re.compile(r"^[-\d.]+\s+[-\d.]+\s+(input delay and latency|clock \S+.*|"
                         r"clock network delay.*|latency.*)$")
PATH_STEP = re.compile(r"^(?P<delay>[-\d.]+)\s+(?P<time>[-\d.]+)\s+[v^]\s+\d+\s+[-\d.]+\s+[-\d.]+"
                       r"\s+(?P<pins>.*?)( \((?P<cell>[^)]+)\))? \S+$")
PATH_ARRIVAL = re.compile(r"^[-\d.]+\s+arrival at \S+( \(.*\))?$")
PATH_REQUIRED = re.compile(r"^[-\d.]+\s+required$")
PATH_SLACK = re.compile(r"^(?P<slack>-?[\d.]+)\s+slack \((met|violated)\)$")
ESTIMATE = re.compile(r"^Note: \[FLOW-040\] (?P<cells>\d+) cells, .*; the clock of [\d.]+ ps is "
                      r"(met with (?P<spare>[\d.]+) ps to spare|missed by (?P<missed>[\d.]+) ps)")
TOOL_MESSAGE = re.compile(r"^(Note|Warning): \[[A-Z]+-\d+(/[\w-]+)?\] ")
MEMORY = re.compile(r"^(?P<module>\S+) (?P<name>\S+): (?P<words>\d+) x (?P<bits>\d+) = (?P<total>\d+) bits, "
                    r"\d+ read and \d+ write ports?$")


class ParseError(Exception):
    pass


def read_sections(path):
    """Split the log into its sections, and collect tool errors"""
    sections = {}
    errors = []
    estimate = None
    current = None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if line.startswith("ERROR") or line.startswith("Error:"):
                errors.append(f"{path}:{number}: {line}")
            match = ESTIMATE.match(line)
            if match:
                estimate = float(match.group("spare")) if match.group("spare") \
                    else -float(match.group("missed"))
            marker = re.match(r"^== (end )?(\w+)$", line)
            if marker:
                name = marker.group(2)
                if marker.group(1):
                    if current != name:
                        raise ParseError(f"{path}:{number}: section {name} ends but was not open")
                    current = None
                else:
                    if current is not None:
                        raise ParseError(f"{path}:{number}: section {name} opens inside {current}")
                    current = name
                    sections[name] = []
                continue
            # Progress notes of the tool can land inside a section
            if current is not None and not TOOL_MESSAGE.match(line):
                sections[current].append((number, line.strip()))
    if current is not None:
        raise ParseError(f"{path}: section {current} does not end")
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise ParseError(f"{path}: missing section(s): {', '.join(missing)}")
    if estimate is None and not errors:
        raise ParseError(f"{path}: no FLOW-040 note with the estimated slack")
    return sections, errors, estimate


def parse_area(lines, path, macros):
    """Area, cells and macro count of each module, by its own cells and kept instances"""
    modules = {}
    current = None
    for number, line in lines:
        if AREA_IGNORED.match(line):
            continue
        match = AREA_MODULE.match(line)
        if match:
            current = {"cells": {}, "area": None, "total_cells": None}
            modules[match.group("module")] = current
            continue
        if current is None:
            raise ParseError(f"{path}:{number}: area line outside a module: {line}")
        match = AREA_COUNT.match(line)
        if match:
            count = int(match.group("count"))
            if match.group("cell") == "cells":
                current["total_cells"] = count
            else:
                current["cells"][match.group("cell")] = count
            continue
        match = AREA_TOTAL.match(line)
        if match:
            current["area"] = float(match.group("area"))
            continue
        if AREA_SEQ.match(line):
            continue
        match = re.match(r"^(?P<count>\d+)\s+(?P<cell>\S+)$", line)
        if match:
            current["cells"][match.group("cell")] = int(match.group("count"))
            continue
        raise ParseError(f"{path}:{number}: unparsed area line: {line}")
    for name, module in modules.items():
        if module["area"] is None:
            raise ParseError(f"{path}: module {name} has no area line")
    return modules


def totals(modules, name, macros, seen=()):
    """Cells, area and macros of a module with every kept module below it"""
    if name in seen:
        raise ParseError(f"module {name} contains itself")
    module = modules[name]
    cells = 0
    area = 0.0
    macro_count = 0
    own_area = module["area"]
    for cell, count in module["cells"].items():
        base = cell.lstrip("\\$")
        if base in modules:
            sub_cells, sub_area, sub_macros = totals(modules, base, macros, seen + (name,))
            cells += count * sub_cells
            area += count * sub_area
            macro_count += count * sub_macros
        else:
            cells += count
            if any(base.startswith(prefix) for prefix in macros):
                macro_count += count
    # A kept module's own area line may or may not include its children, so the own line is
    # taken only where no kept child exists
    kept = [cell for cell in module["cells"] if cell.lstrip("\\$") in modules]
    if kept:
        child_area = area
        area = own_area if own_area > child_area else own_area + child_area
    else:
        area = own_area
    return cells, area, macro_count


NO_PATH = "no path is found"


def parse_endpoints(lines, path):
    ends = []
    for number, line in lines:
        if not line or (line == NO_PATH and len(lines) == 1):
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise ParseError(f"{path}:{number}: unparsed endpoint line: {line}")
        ends.append((match.group("end"), float(match.group("slack")), match.group("start") or "?"))
    return ends


def parse_paths(lines, path):
    paths = []
    current = None
    for number, line in lines:
        if not line or (line == NO_PATH and len(lines) == 1):
            continue
        match = ENDPOINT.match(line)
        if match:
            current = {"end": match.group("end"), "slack": float(match.group("slack")),
                       "start": None, "levels": 0, "cells": [], "lines": [line]}
            paths.append(current)
            continue
        if current is None:
            raise ParseError(f"{path}:{number}: path line before an endpoint: {line}")
        current["lines"].append(line)
        match = PATH_START.match(line)
        if match:
            current["start"] = match.group("start")
            continue
        if PATH_HEADER.match(line) or PATH_LAUNCH.match(line) or PATH_ARRIVAL.match(line) \
                or PATH_REQUIRED.match(line) or PATH_SLACK.match(line):
            continue
        match = PATH_STEP.match(line)
        if match:
            if "->" in match.group("pins"):
                current["levels"] += 1
                if match.group("cell"):
                    current["cells"].append(match.group("cell"))
            continue
        raise ParseError(f"{path}:{number}: unparsed path line: {line}")
    return paths


def unit_of(name, unit_map, default):
    """Unit of an instance path, by the longest matching prefix"""
    best = None
    for prefix, unit in unit_map:
        if re.match(prefix, name) and (best is None or len(prefix) > len(best[0])):
            best = (prefix, unit)
    return best[1] if best else default


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", nargs="+", help="synthesis log of one run, one per unit")
    parser.add_argument("--units", nargs="*", default=[],
                        help="UNIT=MODULE for kept modules reported as units")
    parser.add_argument("--macros", nargs="*", default=["fakeram", "fakeregfile"])
    parser.add_argument("--paths", type=int, default=3, help="paths shown for each unit")
    parser.add_argument("--ram-bits", type=int, default=4096,
                        help="arrays of more bits must sit behind a RAM wrapper")
    parser.add_argument("--endpoint-cap", type=int, default=20000,
                        help="endpoints that the synthesis script lists at most")
    parser.add_argument("--max-cells", type=int, default=0,
                        help="fail where a unit has more cells (0: no limit)")
    parser.add_argument("--times", nargs="*", default=[],
                        help="status files (exit status and seconds) beside each log")
    args = parser.parse_args()

    seconds = {}
    for status_path in args.times:
        with open(status_path, encoding="utf-8") as handle:
            fields = handle.read().split()
        if len(fields) != 2 or not all(field.isdigit() for field in fields):
            print(f"report: FAIL unparsed status file {status_path}")
            return 1
        seconds[status_path.rsplit("/", 2)[-2]] = int(fields[1])

    failures = 0
    rows = []
    outside = []
    for path in args.log:
        try:
            sections, errors, estimate = read_sections(path)
            if errors:
                for error in errors:
                    print(f"report: tool error: {error}")
                failures += 1
                continue
            modules = parse_area(sections["area"], path, args.macros)
            ends = parse_endpoints(sections["endpoints"], path)
            paths = parse_paths(sections["paths"], path)
            reset_paths = parse_paths(sections["reset"], path)
            for number, line in sections["memories"]:
                if not line:
                    continue
                match = MEMORY.match(line)
                if not match:
                    raise ParseError(f"{path}:{number}: unparsed memory line: {line}")
                # A wrapper builds only arrays up to the limit from registers, as g_array.mem
                inside = match.group("name").endswith("g_array.mem")
                if int(match.group("total")) > args.ram_bits and not inside:
                    outside.append(f"{match.group('module')} {match.group('name')} "
                                   f"{match.group('words')} x {match.group('bits')}")
        except ParseError as error:
            print(f"report: FAIL {error}")
            failures += 1
            continue

        top = next(iter(modules))
        cells, area, macro_count = totals(modules, top, args.macros)
        worst = min((slack for _, slack, _ in ends), default=None)
        failing = sum(1 for _, slack, _ in ends if slack < 0)
        capped = "at least " if len(ends) >= args.endpoint_cap else ""
        reset = reset_paths[0]["slack"] if reset_paths else None
        rows.append((top, worst, estimate, f"{failing}+" if capped and failing == len(ends) else str(failing), area, cells,
                     macro_count, reset))
        print(f"report: {top}: worst setup slack {worst} ps over {capped}{len(ends)} endpoints "
              f"({estimate} ps by the layout estimate), {capped if failing == len(ends) else ''}{failing} failing, area {area:.1f} um2, "
              f"{cells} cells, {macro_count} macros")
        for item in paths[:args.paths]:
            print(f"  path {item['start']} -> {item['end']}: slack {item['slack']:.1f} ps, "
                  f"{item['levels']} logic levels")
        if reset_paths:
            item = reset_paths[0]
            print(f"  reset {item['start']} -> {item['end']}: slack {item['slack']:.1f} ps, "
                  f"{item['levels']} logic levels")
        else:
            print("  reset: no timed path from i_rst_n")

    print()
    print(f"{'unit':20s} {'slack (ps)':>11s} {'estimate (ps)':>14s} {'failing ends':>13s} "
          f"{'area (um2)':>11s} {'cells':>8s} {'macros':>7s} {'run (s)':>8s} {'reset (ps)':>11s}")
    for top, worst, estimate, failing, area, cells, macro_count, reset in rows:
        shown = "none timed" if worst is None else f"{worst:.1f}"
        run = str(seconds.get(top, "-"))
        reset_shown = "none timed" if reset is None else f"{reset:.1f}"
        print(f"{top:20s} {shown:>11s} {estimate:>14.1f} {failing:>13s} {area:>11.1f} {cells:>8d} "
              f"{macro_count:>7d} {run:>8s} {reset_shown:>11s}")
    total_area = sum(row[4] for row in rows)
    total_cells = sum(row[5] for row in rows)
    print(f"{'one copy of each':20s} {'':>11s} {'':>14s} {'':>13s} {total_area:>11.1f} {total_cells:>8d}")
    missed = [(top, min(worst, estimate)) for top, worst, estimate, *_ in rows
              if (worst is not None and worst < 0) or estimate < 0]
    print()
    if missed:
        print("units that miss 600 MHz: " + ", ".join(f"{top} ({worst:.1f} ps)" for top, worst in missed))
    else:
        print("units that miss 600 MHz: none")
    print()
    if outside:
        print(f"report: FAIL arrays of more than {args.ram_bits} bits outside a RAM wrapper:")
        for item in outside:
            print(f"  {item}")
        failures += 1
    else:
        print(f"arrays of more than {args.ram_bits} bits outside a RAM wrapper: none")
    if args.max_cells:
        large = [(top, cells) for top, _, _, _, _, cells, _, _ in rows if cells > args.max_cells]
        for top, cells in large:
            print(f"report: FAIL {top} has {cells} cells, over {args.max_cells}")
        if not large:
            print(f"report: every unit has at most {args.max_cells} cells")
        failures += len(large)
    if failures:
        print(f"report: {failures} problem(s)")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
