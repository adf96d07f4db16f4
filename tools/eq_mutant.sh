#!/usr/bin/env bash
# Planted faults for the equivalence check
#
# usage: tools/eq_mutant.sh [--hints DIR] OUT_DIR UNIT[:NAME=VALUE,...] NETLIST
#
# Copies NETLIST once for each swap below, with the cell of one instance changed for another with
# the same pins, and runs eq_unit.sh on each copy with the units of EQ_BOXES as black boxes. The
# script passes only where eqcheck finds every copy not equivalent (exit 1). A copy that passes
# needs a look, because the changed gate may drive nothing that an output sees.
set -u

hints=()
if [[ ${1:-} == --hints ]]; then
  hints=(--hints "$2")
  shift 2
fi
if [[ $# -ne 3 ]]; then
  echo "usage: $0 [--hints DIR] OUT_DIR UNIT[:PARAMS] NETLIST" >&2
  exit 2
fi
out=$1
entry=$2
netlist=$3
unit=${entry%%:*}
here=$(cd "$(dirname "$0")" && pwd)

# Cells swapped, each for one of the same pins
swaps=(AND2x2:OR2x2 XOR2x2:XNOR2x2 NAND2x1:NOR2x1 INVx1:BUFx2)
suffix=_ASAP7_75t_R

caught=0
missed=0
for swap in "${swaps[@]}"; do
  from=${swap%%:*}$suffix
  to=${swap#*:}$suffix
  dir=$out/$unit-${swap%%:*}
  mkdir -p "$dir"

  # Change the middle instance of the cell in a copy
  if ! python3 - "$netlist" "$dir/mutant.v" "$from" "$to" <<'EOF'; then
import re
import sys

source, target, before, after = sys.argv[1:5]
text = open(source).read()
places = [m for m in re.finditer(r"^(\s*)" + before + r"(\s+)(\S+)", text, re.M)]
if not places:
    sys.exit(1)
place = places[len(places) // 2]
start = place.start() + len(place.group(1))
text = text[:start] + after + text[start + len(before):]
open(target, "w").write(text)
print(f"eq-mutant: {place.group(3)} changed from {before} to {after}")
EOF
    echo "eq-mutant: no $from in $netlist, skipped"
    continue
  fi

  bash "$here/eq_unit.sh" --boxes "${EQ_BOXES:-}" "${hints[@]}" "$dir/eq" "$entry" "$dir/mutant.v"
  if grep -q '^FAIL not equivalent' "$dir/eq/result" 2>/dev/null; then
    echo "eq-mutant: $unit $swap caught"
    caught=$((caught + 1))
  else
    echo "eq-mutant: $unit $swap MISSED: $(cat "$dir/eq/result" 2>/dev/null || echo no result)"
    missed=$((missed + 1))
  fi
done

echo "eq-mutant: $unit $caught caught, $missed missed"
[[ $caught -gt 0 && $missed -eq 0 ]]
