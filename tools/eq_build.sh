#!/usr/bin/env bash
# Equivalence of the units of a layout build
#
# usage: tools/eq_build.sh [--layout-only] BUILD_DIR UNIT[:NAME=VALUE,...] ...
#
# For each unit, eq_unit.sh proves the synthesized netlist BUILD_DIR/UNIT/netlist.v and, where the
# unit was laid out, the netlist that eq_netlist.tcl writes from its last layout database in
# BUILD_DIR/layout/UNIT, under the wrapper that netlists.txt names where the layout cut the
# unit's children out. --layout-only skips the synthesized netlists. The units of EQ_BOXES, the
# list that the build was synthesized with, are black boxes. Results go to BUILD_DIR/eq/UNIT/synth
# and BUILD_DIR/eq/UNIT/layout, and the table of all of them to BUILD_DIR/eq/report.txt.
set -u

layout_only=0
if [[ ${1:-} == --layout-only ]]; then
  layout_only=1
  shift
fi
build=$1
shift
here=$(cd "$(dirname "$0")" && pwd)
boxes=${EQ_BOXES:-$*}
report=$build/eq/report.txt
failures=0
rows=()

# Layout databases, latest stage first
stages=(6_final 5_3_fillcell 5_2_route 5_1_grt)

check() {
  local unit=$1 entry=$2 kind=$3 netlist=$4 wrapper=${5:-}
  local dir=$build/eq/$unit/$kind
  bash "$here/eq_unit.sh" --boxes "$boxes" --hints "$build/$unit/stages" \
    ${wrapper:+--wrapper "$wrapper"} "$dir" "$entry" "$netlist"
  local result
  result=$(cat "$dir/result" 2>/dev/null || echo "FAIL no result")
  if [[ $result == pass* ]]; then
    read -r _ seconds memory terms <<<"$result"
    rows+=("$(printf '%-16s %-7s %-6s %8s %8s  %s' "$unit" "$kind" pass "$seconds" "$memory" \
      "$terms")")
  else
    rows+=("$(printf '%-16s %-7s %s' "$unit" "$kind" "$result")")
    failures=$((failures + 1))
  fi
}

for entry in "$@"; do
  unit=${entry%%:*}

  # Prove the synthesized netlist
  if [[ $layout_only -eq 0 ]]; then
    if [[ -f $build/$unit/netlist.v ]]; then
      check "$unit" "$entry" synth "$build/$unit/netlist.v"
    else
      echo "eq: $unit FAILED: no netlist $build/$unit/netlist.v"
      rows+=("$(printf '%-16s %-7s %s' "$unit" synth "FAIL no netlist")")
      failures=$((failures + 1))
    fi
  fi

  # Write the netlist of the last layout stage and prove it
  results=$build/layout/$unit/results/asap7/$unit/base
  [[ -d $results ]] || continue
  odb=''
  for stage in "${stages[@]}"; do
    if [[ -f $results/$stage.odb ]]; then
      odb=$results/$stage.odb
      break
    fi
  done
  dir=$build/eq/$unit/layout
  mkdir -p "$dir"
  if [[ -z $odb ]]; then
    echo "eq: $unit FAILED: no layout database of stages ${stages[*]} in $results"
    rows+=("$(printf '%-16s %-7s %s' "$unit" layout "FAIL no layout database")")
    failures=$((failures + 1))
    continue
  fi
  echo "eq: $unit writing the netlist of $odb"
  if ! EQ_ODB=$odb EQ_VERILOG=$dir/routed.v laypnr -exit "$here/eq_netlist.tcl" \
    >"$dir/netlist.log" 2>&1; then
    echo "eq: $unit FAILED: no netlist from $odb, see $dir/netlist.log"
    rows+=("$(printf '%-16s %-7s %s' "$unit" layout "FAIL no netlist from the layout")")
    failures=$((failures + 1))
    continue
  fi
  grep '^eq: leaving out' "$dir/netlist.log"

  # Put a parent's cut children back around its layout with the wrapper of the cut
  wrapper=$(awk '$1 == "wrapper" && $2 != "none" {print $2}' "$build/layout/$unit/netlists.txt" \
    2>/dev/null)
  check "$unit" "$entry" layout "$dir/routed.v" "$wrapper"
done

mkdir -p "$build/eq"
{
  printf '%-16s %-7s %-6s %8s %8s  %s\n' unit netlist result 'time (s)' 'mem (MB)' terms
  printf '%s\n' "${rows[@]}"
} | tee "$report"
if [[ $failures -ne 0 ]]; then
  echo "eq: $failures check(s) failed"
  exit 1
fi
