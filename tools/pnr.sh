#!/usr/bin/env bash
# Layout of units up to global route
#
# usage: tools/pnr.sh OUT_DIR NETLIST_DIR UNIT ...
#
# Each unit's netlist (NETLIST_DIR/UNIT/netlist.v, from synth.sh) goes through the OpenROAD flow
# in $FLOW_HOME with laypnr as its OpenROAD, under syn/config.mk and its constraints, up to global
# route. The hook pnr_slacks.tcl times every corner after global route. A unit fails the script if
# its run fails, if a corner of PNR_CORNERS lacks a setup or hold slack, or if any of these slacks
# is negative. PNR_CORES sets the flow's NUM_CORES.
set -u

out=$(mkdir -p "$1" && cd "$1" && pwd)
netlists=$(cd "$2" && pwd)
shift 2
here=$(cd "$(dirname "$0")" && pwd)
config=$(cd "$here/.." && pwd)/syn/config.mk
flow=${FLOW_HOME:?FLOW_HOME is not set}
corners=${PNR_CORNERS:?PNR_CORNERS is not set}
failures=0

for unit in "$@"; do
  dir=$out/$unit
  netlist=$netlists/$unit/netlist.v
  rm -rf "$dir"
  mkdir -p "$dir"
  if [[ ! -f $netlist ]]; then
    echo "pnr: $unit FAILED, no netlist $netlist"
    failures=$((failures + 1))
    continue
  fi

  # Write the unit's config on top of the shared one
  {
    echo "include $config"
    echo "export DESIGN_NAME = $unit"
    echo "export DESIGN_NICKNAME = $unit"
    echo "export SYNTH_NETLIST_FILES = $netlist"
    echo "export POST_GLOBAL_ROUTE_TCL = $here/pnr_slacks.tcl"
  } >"$dir/config.mk"

  echo "pnr: $unit started"
  start=$SECONDS
  make -f "$flow/Makefile" DESIGN_CONFIG="$dir/config.mk" OPENROAD_EXE="$(command -v laypnr)" \
    WORK_HOME="$dir" FLOW_VARIANT=base NUM_CORES="${PNR_CORES:-2}" grt >"$dir/flow.log" 2>&1
  status=$?
  seconds=$((SECONDS - start))
  reports=$dir/reports/asap7/$unit/base
  if [[ $status -ne 0 ]]; then
    echo "pnr: $unit FAILED (exit $status) after $seconds s, see $dir/flow.log"
    failures=$((failures + 1))
    continue
  fi

  # Check the setup and hold slack of every corner
  figures=()
  problems=()
  for corner in $corners; do
    for check in setup hold; do
      slack=$(awk -v corner="$corner" -v check="$check" \
        '$1 == corner && $2 == check && NF == 3 {print $3}' "$reports/5_slacks.txt" 2>/dev/null)
      if [[ ! $slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
        problems+=("no $corner $check slack")
      elif awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
        problems+=("$corner $check slack $slack ps")
      fi
      figures+=("$corner $check ${slack:-none}")
    done
  done
  list=$(printf '%s, ' "${figures[@]}")
  echo "pnr: $unit global route in $seconds s, worst slack (ps): ${list%, }"
  if [[ ${#problems[@]} -ne 0 ]]; then
    list=$(printf '%s, ' "${problems[@]}")
    echo "pnr: $unit FAILED: ${list%, }, see $reports/5_slacks.rpt"
    failures=$((failures + 1))
  fi
done

if [[ $failures -ne 0 ]]; then
  echo "pnr: $failures unit(s) failed"
  exit 1
fi
