#!/usr/bin/env python3
# Mutant line helper

import re
import subprocess
import sys
import tempfile
from pathlib import Path

# Fault operators, tried in this order from a starting point that rotates with the row
OPERATORS = [
    "invert_condition",
    "swap_eq_ne",
    "swap_lt_le",
    "swap_add_sub",
    "swap_and_or",
    "swap_land_lor",
    "replace_constant",
    "drop_term",
    "stuck_enable",
    "drop_negation",
]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|input|output|inout|parameter|localparam|typedef|"
    r"module|endmodule|import|export|package|endpackage|genvar|function|endfunction|task|"
    r"endtask|interface|endinterface|struct|enum|union|always_ff|always_comb|always_latch|"
    r"always|initial|final|generate|endgenerate|for|begin|end|endcase|else|default|"
    r"automatic|static|return|`)\b"
)
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence)\b")
LABEL_ONLY = re.compile(r"^\w+\s*:\s*$")
CONSTANT_ITEM = re.compile(r"^[A-Z][A-Z0-9_]*\s*=[^=]")
REPORT = re.compile(r"\$(error|fatal|warning|display|info|isunknown|onehot0?|countones|past|stable|rose|fell)\b")
CONTROL = re.compile(
    r"^(if|else if|end else if|case|unique case|unique0 case|priority case)\b|\?|==|!=| < | > | >= |"
    r"state|valid|ready|vld|rdy|ptr|count|cnt|credit|grant|gnt|req|ack|nak|busy|full|empty|push|"
    r"pop|enable|_en\b|_en_|timer|seq|head|tail|wr_|rd_|fire|take|stall|hold|flush|pending|arb|"
    r"sel|last|first|start|done|idle|active|retry|replay|inc|dec|wrap|load",
    re.IGNORECASE,
)
ENABLE_LHS = re.compile(
    r"(en|enable|valid|vld|ready|rdy|push|pop|we|write|wr|load|inc|req|grant|gnt|fire|take|"
    r"start|hold|stall|flush)(_r|_nxt|_o)?$",
    re.IGNORECASE,
)


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


# List candidate lines of one file: number, class and text
def candidates(path):
    lines = Path(path).read_text().splitlines()
    counts = {}
    for line in lines:
        counts[line.strip()] = counts.get(line.strip(), 0) + 1
    in_block_comment = False
    in_assertion = False
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if in_block_comment:
            in_block_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        if in_assertion:
            in_assertion = not strip_comment(text).endswith(";")
            continue
        if LABEL_ONLY.match(text) or ASSERTION.search(text):
            in_assertion = not strip_comment(text).endswith(";")
            continue
        if not text or text.startswith("//") or DECLARATION.match(text) or CONSTANT_ITEM.match(text):
            continue
        if "//" in text or "begin :" in text or "#(" in text or REPORT.search(text):
            continue
        if counts[text] != 1:
            continue
        if not any(mutations(text, op) for op in OPERATORS):
            continue
        kind = "control" if CONTROL.search(text) else "data"
        print(f"{path}\t{number}\t{kind}\t{text}")


# Find the nonblocking assignment, so that '<=' there is never taken for a comparison
def assignment_end(text):
    match = re.match(r"^\s*(assign\s+)?[\w.]+(\[[^\]]*\])*(\.\w+)?\s*(<=|=)(?!=)", text)
    return match.end() if match else 0


def depth_at(text, index):
    return text[:index].count("(") - text[:index].count(")")


def replace_at(text, start, end, new):
    return text[:start] + new + text[end:]


# Return every single-site rewrite of one operator, first site first
def mutations(text, op):
    results = []
    body_start = assignment_end(text)
    if op == "invert_condition":
        match = re.match(r"^((?:end )?(?:else )?if \()(.*)(\)(?: begin)?)$", text)
        if match and depth_at(match.group(2), len(match.group(2))) == 0:
            results.append(f"{match.group(1)}!({match.group(2)}){match.group(3)}")
    elif op == "swap_eq_ne":
        for match in re.finditer(r" (==|!=) ", text):
            new = " != " if match.group(1) == "==" else " == "
            results.append(replace_at(text, match.start(), match.end(), new))
    elif op == "swap_lt_le":
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        for match in re.finditer(r" (<=|>=|<|>) ", text):
            if match.start() < body_start:
                continue
            if match.group(1) == "<=" and body_start == 0 and depth_at(text, match.start()) == 0:
                continue
            results.append(replace_at(text, match.start(), match.end(), f" {swap[match.group(1)]} "))
    elif op == "swap_add_sub":
        for match in re.finditer(r" ([+-]) ", text):
            if match.start() < body_start or depth_at(text, match.start()) < 0:
                continue
            if "[" in text[: match.start()] and "]" in text[match.end():] and \
                    text[: match.start()].count("[") > text[: match.start()].count("]"):
                continue
            new = " - " if match.group(1) == "+" else " + "
            results.append(replace_at(text, match.start(), match.end(), new))
    elif op == "swap_and_or":
        for match in re.finditer(r" ([&|]) ", text):
            new = " | " if match.group(1) == "&" else " & "
            results.append(replace_at(text, match.start(), match.end(), new))
    elif op == "swap_land_lor":
        for match in re.finditer(r" (&&|\|\|) ", text):
            new = " || " if match.group(1) == "&&" else " && "
            results.append(replace_at(text, match.start(), match.end(), new))
    elif op == "replace_constant":
        for match in re.finditer(r"(?<![\w'])(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<![\w)])'([01])\b", text):
            if match.start() < body_start and body_start:
                continue
            if match.group(4) is not None:
                new = "'1" if match.group(4) == "0" else "'0"
            else:
                width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
                value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
                value = value ^ 1
                if value >= (1 << width):
                    continue
                digits = {"b": format(value, f"0{width}b"), "d": str(value), "h": format(value, "x")}[base]
                new = f"{width}'{base}{digits}"
            results.append(replace_at(text, match.start(), match.end(), new))
    elif op == "drop_term":
        for match in re.finditer(r" (&&|\|\||&|\||\^|\+) [!~]?[A-Za-z_][\w.]*(\[[^\[\]]*\])?(?![\w(\[.'])", text):
            if match.start() < body_start:
                continue
            results.append(replace_at(text, match.start(), match.end(), ""))
    elif op == "stuck_enable":
        match = re.match(r"^((?:assign\s+)?([\w.]+)(?:\[[^\]]*\])*\s*(?:<=|=)\s*)(.+);$", text)
        if match and ENABLE_LHS.search(match.group(2)) and match.group(3).strip() not in ("'0", "1'b0"):
            results.append(f"{match.group(1)}'0;")
    elif op == "drop_negation":
        for match in re.finditer(r"(?<![!=<>~&|^])[!~](?=[A-Za-z_(])", text):
            results.append(replace_at(text, match.start(), match.end(), ""))
    return [result for result in results if result != text]


# Check that the file still parses with the line replaced
def parses(path, number, new_text):
    lines = Path(path).read_text().splitlines()
    indent = re.match(r"^\s*", lines[number - 1]).group(0)
    lines[number - 1] = indent + new_text
    with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as handle:
        handle.write("\n".join(lines) + "\n")
        name = handle.name
    result = subprocess.run(["verible-verilog-syntax", name], capture_output=True)
    Path(name).unlink()
    return result.returncode == 0


# Pick the fault for one drawn line: the row number selects one of the operators that apply
def pick(path, number, text, row):
    applicable = []
    for op in OPERATORS:
        for new_text in mutations(text, op):
            if parses(path, int(number), new_text):
                applicable.append((op, new_text))
                break
    if not applicable:
        return None, None
    return applicable[row % len(applicable)]


# Apply one row to a copied file: the old text must stand alone on exactly one line
def apply(path, old_text, new_text):
    lines = Path(path).read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.strip() == old_text]
    if len(hits) != 1:
        print(f"line gone: {len(hits)} lines of {path} read '{old_text}'")
        return 3
    line = lines[hits[0]]
    indent = re.match(r"^\s*", line).group(0)
    ending = "\n" if line.endswith("\n") else ""
    lines[hits[0]] = indent + new_text + ending
    Path(path).write_text("".join(lines))
    print(f"applied at {path}:{hits[0] + 1}")
    return 0


# List the files of a file list under one tree as absolute paths, for an equivalence job
def files(root, file_list):
    names = []
    for line in (Path(root) / file_list).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            names += files(root, line[3:].strip())
        else:
            names.append(str((Path(root) / line).resolve()))
    return names


def main():
    command = sys.argv[1]
    if command == "candidates":
        for path in sys.argv[2:]:
            candidates(path)
    elif command == "pick":
        path, number, text, row = sys.argv[2], sys.argv[3], sys.argv[4], int(sys.argv[5])
        op, new_text = pick(path, number, text, row)
        if op is None:
            return 1
        print(f"{op}\t{new_text}")
    elif command == "files":
        print(" ".join(files(sys.argv[2], sys.argv[3])))
    elif command == "apply":
        return apply(sys.argv[2], sys.argv[3], sys.argv[4])
    else:
        print(f"unknown command {command}", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
