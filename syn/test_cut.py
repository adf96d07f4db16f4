#!/usr/bin/env python3
"""Test of the cut of child units

Cuts the two children out of dv/tests/cases/cut_parent.v, compares the ports of the cut module
with those worked out by hand from that netlist, checks the wrapper with check_cut.py, and checks
that the check refuses a copy of the wrapper without the child's parameter.
"""

import glob
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CASE = os.path.join(ROOT, "dv", "tests", "cases", "cut_parent.v")
LEFS = glob.glob(os.path.join(os.environ.get("PLATFORM_DIR",
                                             "/opt/orfs/flow/platforms/asap7"), "lef", "*.lef"))

# Ports of the cut module, worked out by hand: i_b stays whole although a child alone takes
# i_b[0], o_y is split because a child drives o_y[0], and n1, n2, n4 cross the cut
EXPECTED = {
    "i_clk": "input", "i_a": "input", "i_b": "input [1:0]", "cut_g_kid_0_u_kid_o_r": "input",
    "o_x": "output", "cut_u_other_i_p": "output", "cut_u_other_i_r": "output",
    "cut_o_y_1": "output",
}


def main():
    failures = 0
    with tempfile.TemporaryDirectory(prefix="test_cut_", dir="/tmp") as folder:
        print("test_cut: cutting cut_kid and cut_other out of cut_parent")
        result = subprocess.run([sys.executable, os.path.join(ROOT, "syn", "cut_children.py"),
                                 CASE, folder, "--children", "cut_kid", "cut_other", "--lefs",
                                 *LEFS], capture_output=True, text=True)
        print(result.stdout, end="")
        if result.returncode != 0:
            print(f"test_cut: FAIL the cut exited with {result.returncode}\n{result.stderr}")
            return 1
        with open(os.path.join(folder, "layout.v"), encoding="utf-8") as handle:
            text = handle.read()
        found = {}
        for match in re.finditer(r"^\s*(input|output)( \[\d+:\d+\])? (\S+);", text, re.M):
            found[match.group(3)] = match.group(1) + (match.group(2) or "")
        for name in sorted(set(EXPECTED) | set(found)):
            if EXPECTED.get(name) != found.get(name):
                print(f"test_cut: FAIL port {name}: expected {EXPECTED.get(name)}, "
                      f"found {found.get(name)}")
                failures += 1
        print(f"test_cut: {len(found)} ports of the cut module checked")
        if re.search(r"\bcut_(kid|other)\b", text):
            print("test_cut: FAIL a child is left in the cut module")
            failures += 1
        print("test_cut: checking the wrapper")
        result = subprocess.run([sys.executable, os.path.join(ROOT, "syn", "check_cut.py"), CASE,
                                 folder, "--top", "cut_parent"], capture_output=True, text=True)
        print(result.stdout, end="")
        failures += result.returncode != 0

        # Drop the child's parameter from a copy of the wrapper, which the check must refuse
        print("test_cut: checking that a wrapper without the child's parameter fails")
        wrapper = os.path.join(folder, "wrapper.v")
        with open(wrapper, encoding="utf-8") as handle:
            text = handle.read()
        changed = text.replace("#(.DEPTH(32'sh00000010)) ", "")
        if changed == text:
            print("test_cut: FAIL the wrapper does not keep the child's parameter")
            failures += 1
        with open(wrapper, "w", encoding="utf-8") as handle:
            handle.write(changed)
        result = subprocess.run([sys.executable, os.path.join(ROOT, "syn", "check_cut.py"), CASE,
                                 folder, "--top", "cut_parent"], capture_output=True, text=True)
        print(result.stdout, end="")
        if result.returncode == 0:
            print("test_cut: FAIL the check passed a wrapper that lost a parameter")
            failures += 1
    print("test_cut: PASS" if failures == 0 else f"test_cut: FAIL {failures} problem(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
