#!/usr/bin/env python3
"""Coverage summary per RTL unit and per covergroup bin, from a merged Verilator coverage file."""

import argparse
import collections
import re
import sys

UNIT_PATTERN = re.compile(r"(?:^|/)rtl/(?:([a-z0-9_]+)/)?[^/]+$")
COVERGROUP_PATTERN = re.compile(r"^\s*covergroup\s+(\w+)")
ITEM_PATTERN = re.compile(r"^\s*(\w+)\s*:\s*(coverpoint|cross)\b")
ENDGROUP_PATTERN = re.compile(r"^\s*endgroup\b")
RECORD_PATTERN = re.compile(r"^C '(.*)' (\d+)$")
HEADER = "# SystemC::Coverage-3"
# A "user" point is a cover property; its own test checks it, so the summary reads and skips it
KINDS = ("line", "branch", "toggle", "covergroup", "user")


class ParseError(Exception):
    pass


def parse_record(text, number):
    """Return the fields and count of one coverage record, or raise on a line of another form."""
    match = RECORD_PATTERN.match(text)
    if not match:
        raise ParseError(f"line {number}: not a coverage record: {text[:120]!r}")
    fields = {}
    for item in match.group(1).split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise ParseError(f"line {number}: field without a value: {item[:60]!r}")
        key, value = item.split("\x02", 1)
        fields[key] = value
    kind = fields.get("t")
    if kind not in KINDS:
        raise ParseError(f"line {number}: unknown point type {kind!r}")
    if kind != "covergroup" and ("f" not in fields or "l" not in fields):
        raise ParseError(f"line {number}: {kind} point without a file or line")
    if kind == "covergroup" and ("page" not in fields or "h" not in fields):
        raise ParseError(f"line {number}: covergroup bin without a page or hierarchy")
    return fields, int(match.group(2))


def unit_of(filename):
    """Name the RTL unit of a source file: its folder under rtl/, or 'package'."""
    match = UNIT_PATTERN.search(filename)
    if not match:
        return None
    return match.group(1) or "package"


def expand_lines(text, fallback):
    """Expand a list such as '12,14-16' into line numbers."""
    if not text:
        return [fallback]
    lines = []
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.extend(range(int(first), int(last) + 1))
        elif part:
            lines.append(int(part))
    return lines


def declared_covergroups(path):
    """Read the covergroups and their coverpoints and crosses from the testbench source."""
    declared = collections.OrderedDict()
    group = None
    with open(path, encoding="utf-8") as source:
        for text in source:
            match = COVERGROUP_PATTERN.match(text)
            if match:
                group = match.group(1)
                declared[group] = []
                continue
            if ENDGROUP_PATTERN.match(text):
                group = None
                continue
            match = ITEM_PATTERN.match(text)
            if group and match:
                declared[group].append((match.group(1), match.group(2)))
    return declared


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def read_points(path):
    """Collapse the records of every instance: a point is covered when any instance reached it."""
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    bin_kind = {}
    records = 0
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1:
                if text != HEADER:
                    raise ParseError(f"line 1: expected {HEADER!r}, found {text[:80]!r}")
                continue
            fields, count = parse_record(text, number)
            records += 1
            kind = fields["t"]
            if kind == "covergroup":
                group = re.sub(r"^v_covergroup/(__vlAnonCG_)?", "", fields["page"])
                hierarchy = fields["h"].split(".")
                if len(hierarchy) < 3:
                    raise ParseError(f"line {number}: covergroup bin {fields['h']!r} names no item")
                key = (group, hierarchy[1], fields.get("bin", hierarchy[-1]))
                bins[key] += count
                bin_kind[key] = fields.get("bin_type", "normal")
                continue
            unit = unit_of(fields["f"])
            if unit is None:
                continue
            if kind == "line":
                for line in expand_lines(fields.get("S", ""), int(fields["l"])):
                    lines[(unit, fields["f"], line)] += count
            elif kind == "branch":
                key = (unit, fields["f"], fields["l"], fields.get("n"), fields.get("o"))
                branches[key] += count
    return records, lines, branches, bins, bin_kind


def read_known(path):
    """Read the known gaps: an item, a tab and a reason a line."""
    known = collections.OrderedDict()
    if not path:
        return known
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            item, _tab, reason = text.partition("\t")
            if not reason.strip():
                raise ParseError(f"{path}:{number}: a known gap needs a tab and a reason")
            known[item.strip()] = reason.strip()
    return known


def unit_table(lines, branches, target, known):
    """Print lines and branches per unit against the target; return the units under it."""
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for column, counts in enumerate((lines, branches)):
        for key, count in counts.items():
            row = table[key[0]]
            row[2 * column + 1] += 1
            if count > 0:
                row[2 * column] += 1
    print(f"{'unit':<10} {'lines':>15} {'':>6} {'branches':>15} {'':>6}  result")
    totals = [0] * 4
    under = []
    measured = []
    for unit in sorted(table):
        row = table[unit]
        totals = [a + b for a, b in zip(totals, row)]
        missed = [name for name, hit, total in (("lines", row[0], row[1]), ("branches", row[2], row[3]))
                  if total and 100.0 * hit / total < target]
        for name, total in (("lines", row[1]), ("branches", row[3])):
            if total:
                measured.append(f"{unit}:{name}")
        for name in missed:
            under.append(f"{unit}:{name}")
        listed = [name for name in missed if f"{unit}:{name}" in known]
        if not missed:
            result = "met"
        elif len(listed) == len(missed):
            result = f"under {target:g}% ({', '.join(missed)}), known gap"
        else:
            result = f"UNDER {target:g}% ({', '.join(missed)}), not a known gap"
        print(f"{unit:<10} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1])} "
              f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3])}  " + result)
    print(f"{'all':<10} {totals[0]:>7}/{totals[1]:<7} {percent(totals[0], totals[1])} "
          f"{totals[2]:>7}/{totals[3]:<7} {percent(totals[2], totals[3])}")
    return under, measured


def line_ranges(numbers):
    """Write sorted line numbers as ranges, such as '12, 14-16'."""
    parts = []
    first = last = None
    for number in numbers:
        if last is not None and number == last + 1:
            last = number
            continue
        if first is not None:
            parts.append(str(first) if first == last else f"{first}-{last}")
        first = last = number
    if first is not None:
        parts.append(str(first) if first == last else f"{first}-{last}")
    return ", ".join(parts)


def write_missed(path, lines, branches, under):
    """Write the unreached lines and the lines of untaken branches of every unit under the target,
    file by file."""
    with open(path, "w", encoding="utf-8") as out:
        for gap in sorted(under):
            unit, kind = gap.split(":")
            counts = lines if kind == "lines" else branches
            per_file = collections.defaultdict(set)
            for key, count in counts.items():
                if key[0] == unit and count == 0:
                    name = key[1]
                    name = name[name.rfind("rtl/"):] if "rtl/" in name else name
                    per_file[name].add(int(key[2]))
            label = "unreached lines" if kind == "lines" else "lines of untaken branches"
            out.write(f"{gap}: {label}\n")
            for name in sorted(per_file):
                out.write(f"  {name}: {line_ranges(sorted(per_file[name]))}\n")


def covergroup_table(bins, bin_kind, declared, known):
    """Print every coverpoint and cross with its bins hit and missed; return the counts and the
    items with bins missed."""
    collected = collections.OrderedDict()
    for (group, item, name), count in sorted(bins.items()):
        if bin_kind[(group, item, name)] != "normal":
            continue
        entry = collected.setdefault((group, item), [0, 0, []])
        entry[1] += 1
        if count > 0:
            entry[0] += 1
        else:
            entry[2].append(name)
    for group, item in collected:
        declared.setdefault(group, [])
        if item not in [name for name, _kind in declared[group]]:
            declared[group].append((item, "item"))
    not_collected = 0
    items_missed = []
    measured = []
    bins_hit = bins_total = 0
    for group, items in declared.items():
        for item, kind in items:
            entry = collected.get((group, item))
            if entry is None:
                not_collected += 1
                print(f"  {group}.{item} ({kind}): NOT COLLECTED, no bins in the coverage file")
                continue
            hit, total, missed = entry
            measured.append(f"{group}.{item}")
            bins_hit += hit
            bins_total += total
            line = f"  {group}.{item} ({kind}): {hit}/{total} bins {percent(hit, total)}"
            if missed:
                items_missed.append(f"{group}.{item}")
                line += " (known gap)" if f"{group}.{item}" in known else " (NOT a known gap)"
                line += ", missed: " + ", ".join(missed)
            print(line)
    return not_collected, items_missed, measured, bins_hit, bins_total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("--covergroups", required=True,
                        help="source file that declares the covergroups")
    parser.add_argument("--runs", type=int, default=0, help="number of runs merged")
    parser.add_argument("--target", type=float, default=90.0,
                        help="line and branch target per unit, in percent")
    parser.add_argument("--known", help="file of known gaps, which do not fail the summary")
    parser.add_argument("--missed", help="file to write the unreached lines and untaken branches "
                        "of the units under the target to")
    args = parser.parse_args()

    try:
        known = read_known(args.known)
        records, lines, branches, bins, bin_kind = read_points(args.data)
    except (ParseError, UnicodeDecodeError, ValueError, OSError) as error:
        print(f"coverage: {args.data}: {error}")
        return 1
    if records == 0 or not lines:
        print(f"coverage: {args.data} holds no line coverage of rtl/")
        return 1

    print(f"Lines and branches of the RTL units, {args.runs} runs merged, target {args.target:g}% "
          "(a point counts once over all instances of its module; no exclusions)")
    under, measured_units = unit_table(lines, branches, args.target, known)
    if args.missed:
        try:
            write_missed(args.missed, lines, branches, under)
        except OSError as error:
            print(f"coverage: {error}")
            return 1

    print()
    print("Covergroup bins (ignore and illegal bins are not counted)")
    try:
        declared = declared_covergroups(args.covergroups)
    except OSError as error:
        print(f"coverage: {error}")
        return 1
    not_collected, items_missed, measured_items, bins_hit, bins_total = covergroup_table(
        bins, bin_kind, declared, known)
    print(f"  all: {bins_hit}/{bins_total} bins {percent(bins_hit, bins_total)}")

    # Sort the gaps into known and new, and name the known gaps that are now met
    gaps = under + items_missed
    new = [gap for gap in gaps if gap not in known]
    measured = measured_units + measured_items
    met = [item for item in known if item in measured and item not in gaps]
    absent = [item for item in known if item not in measured]
    print()
    print(f"coverage: {len(under)} unit figure(s) under {args.target:g}% and {len(items_missed)} "
          f"coverpoint(s) or cross(es) with bins missed; {len(gaps) - len(new)} of them known gaps, "
          f"{len(new)} new")
    for gap in gaps:
        if gap in known:
            print(f"coverage: known gap {gap}: {known[gap]}")
    for item in met:
        print(f"coverage: known gap now met, remove its line: {item}")
    for item in absent:
        print(f"coverage: known gap not measured by these runs: {item}")
    if not_collected:
        print(f"coverage: FAIL: {not_collected} declared coverpoint(s) or cross(es) were not collected")
        return 1
    if new:
        print("coverage: FAIL: gaps that are not known: " + ", ".join(new))
        return 3
    if gaps:
        print("coverage: target missed only by known gaps")
        return 0
    print("coverage: target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
