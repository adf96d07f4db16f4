#!/usr/bin/env python3
"""Check that a wrapper joins the same pins as its parent

Yosys reads both netlists, with the cut module flattened into the wrapper, and keeps cells and
child units as unknown boxes. Each net is then the set of box pins and ports that it joins.
"""

import argparse
import json
import os
import subprocess
import sys
import tempfile


def netlist_json(files, top, flatten, folder):
    """Top module of the files, as Yosys writes it in JSON"""
    output = os.path.join(folder, f"{top}{'_flat' if flatten else ''}.json")
    reads = "; ".join(f"read_verilog -noblackbox {path}" for path in files)
    script = f"{reads}; hierarchy -top {top}; {'flatten; ' if flatten else ''}write_json {output}"
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"yosys failed on {' '.join(files)}:\n{result.stderr[-2000:]}")
    with open(output, encoding="utf-8") as handle:
        return json.load(handle)["modules"][top]


def nets(module, prefix):
    """Each net as a frozen set of its pins: (cell, pin, bit) and ("port", name, bit)"""
    joined = {}
    constants = []
    for name, port in module["ports"].items():
        for index, bit in enumerate(port["bits"]):
            joined.setdefault(bit, set()).add(("port", name, index))
    for name, cell in module["cells"].items():
        if name.startswith(prefix):
            name = name[len(prefix):]
        for pin, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                if isinstance(bit, str):
                    constants.append((name, pin, index, bit))
                else:
                    joined.setdefault(bit, set()).add((name, pin, index))
    return {frozenset(pins) for pins in joined.values() if len(pins) > 1}, sorted(constants)


def boxes(module, prefix):
    """Type and parameters of each cell and child instance, without the scope that flatten adds"""
    found = {}
    for name, cell in module["cells"].items():
        if cell["type"] == "$scopeinfo":
            continue
        if name.startswith(prefix):
            name = name[len(prefix):]
        found[name] = (cell["type"], tuple(sorted(cell.get("parameters", {}).items())))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="the parent's synthesized netlist")
    parser.add_argument("cut_dir", help="folder with layout.v and wrapper.v")
    parser.add_argument("--top", required=True, help="the parent's module name")
    parser.add_argument("--instance", default="u_cut", help="the cut module's instance name")
    args = parser.parse_args()

    with tempfile.TemporaryDirectory(prefix="check_cut_", dir="/tmp") as folder:
        try:
            original = netlist_json([args.netlist], args.top, False, folder)
            rebuilt = netlist_json([os.path.join(args.cut_dir, "wrapper.v"),
                                    os.path.join(args.cut_dir, "layout.v")], args.top, True, folder)
        except (RuntimeError, OSError, KeyError, ValueError) as error:
            print(f"check_cut: FAIL {error}")
            return 1
    # Drop the cut instance's name that flattening put in front
    before, constants_before = nets(original, "")
    after, constants_after = nets(rebuilt, f"{args.instance}.")
    missing = before - after
    extra = after - before
    boxes_before = boxes(original, "")
    boxes_after = boxes(rebuilt, f"{args.instance}.")
    print(f"check_cut: {args.top}: {len(before)} nets before the cut, {len(after)} after")
    if missing or extra or constants_before != constants_after or boxes_before != boxes_after:
        for pins in list(missing)[:5]:
            print(f"check_cut: net lost: {sorted(pins)[:6]}")
        for pins in list(extra)[:5]:
            print(f"check_cut: net added: {sorted(pins)[:6]}")
        if constants_before != constants_after:
            print("check_cut: the constant pins differ")
        for name in sorted(set(boxes_before) | set(boxes_after)):
            if boxes_before.get(name) != boxes_after.get(name):
                print(f"check_cut: instance {name} differs: {boxes_before.get(name)} before, "
                      f"{boxes_after.get(name)} after")
        print(f"check_cut: FAIL {len(missing)} nets lost, {len(extra)} added")
        return 1
    print("check_cut: the wrapper joins the same pins as the parent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
