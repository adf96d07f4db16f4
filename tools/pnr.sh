#!/usr/bin/env bash
# Layout of units through detailed route
#
# usage: tools/pnr.sh OUT_DIR NETLIST_DIR UNIT ...
#
# NETLIST_DIR/UNIT/netlist.v comes from synth.sh. Where a unit holds units of PNR_CHILDREN, their
# instances are cut out and the unit is laid out as UNIT_cut. PNR_JOBS units run at once, each with
# PNR_CORES cores, and pnr_report.py prints the summary.
set -u

out=$(mkdir -p "$1" && cd "$1" && pwd)
netlists=$(cd "$2" && pwd)
shift 2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
config=$root/syn/config.mk
flow=${FLOW_HOME:?FLOW_HOME is not set}
jobs=${PNR_JOBS:-1}
cores=${PNR_CORES:-2}
children=${PNR_CHILDREN:-}
lefs=${PNR_LEFS:?PNR_LEFS is not set}
max_cells=${PNR_MAX_CELLS:-0}
laypnr=$(command -v laypnr) || {
  echo "pnr: laypnr is not on PATH"
  exit 1
}

# Record a unit's exit status and seconds, and a reason where it ended early
finish_unit() {
  local dir=$1 status=$2 seconds=$3 reason=$4
  echo "$status $seconds" >"$dir/status"
  [[ -n $reason ]] && echo "$reason" >"$dir/reason"
}

run_unit() {
  local unit=$1
  local dir=$out/$unit
  local netlist=$netlists/$unit/netlist.v
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "pnr: $unit started"
  local start=$SECONDS

  # Take only a netlist of a synthesis that ended well
  local synth_status=
  [[ -f $netlists/$unit/status ]] && read -r synth_status _ <"$netlists/$unit/status"
  if [[ ! -f $netlist || $synth_status != 0 ]]; then
    finish_unit "$dir" 1 0 "synthesis failed or wrote no netlist"
    echo "pnr: $unit FAILED, no netlist from synthesis"
    return
  fi

  # Cut out the child units
  if ! python3 "$root/syn/cut_children.py" "$netlist" "$dir/cut" --children $children \
    --lefs $lefs >"$dir/cut.log" 2>&1; then
    finish_unit "$dir" 1 $((SECONDS - start)) "cut failed, see $dir/cut.log"
    echo "pnr: $unit FAILED, the cut failed, see $dir/cut.log"
    return
  fi
  local design cells area port_bits
  design=$(awk '$1 == "design" {print $2}' "$dir/cut/cut.txt")
  cells=$(awk '$1 == "cells" {print $2}' "$dir/cut/cut.txt")
  area=$(awk '$1 == "area" {print $2}' "$dir/cut/cut.txt")
  port_bits=$(awk '$1 == "port_bits" {print $2}' "$dir/cut/cut.txt")
  if [[ -z $design || ! $cells =~ ^[0-9]+$ || ! $area =~ ^[0-9]+(\.[0-9]+)?$ ||
    ! $port_bits =~ ^[0-9]+$ ]]; then
    finish_unit "$dir" 1 $((SECONDS - start)) "cut summary unreadable"
    echo "pnr: $unit FAILED, unreadable $dir/cut/cut.txt"
    return
  fi
  if [[ -f $dir/cut/wrapper.v ]] && ! python3 "$root/syn/check_cut.py" "$netlist" "$dir/cut" \
    --top "$unit" >>"$dir/cut.log" 2>&1; then
    finish_unit "$dir" 1 $((SECONDS - start)) "the wrapper does not match, see $dir/cut.log"
    echo "pnr: $unit FAILED, the wrapper does not rebuild the parent, see $dir/cut.log"
    return
  fi
  if [[ $max_cells -gt 0 && $cells -gt $max_cells ]]; then
    finish_unit "$dir" 1 $((SECONDS - start)) "$cells cells, over $max_cells, not laid out"
    echo "pnr: $unit FAILED, $cells cells is over $max_cells, not laid out"
    return
  fi

  # Write the unit's config on top of the shared one, with the figures that size its die
  {
    echo "export PNR_UNIT = $unit"
    echo "PNR_CELL_AREA = $area"
    echo "PNR_PORT_BITS = $port_bits"
    echo "include $config"
    echo "export DESIGN_NAME = $design"
    echo "export DESIGN_NICKNAME = $unit"
    echo "export SYNTH_NETLIST_FILES = $dir/cut/layout.v"
    echo "export POST_DETAIL_ROUTE_TCL = $here/pnr_repair.tcl"
    echo "export POST_FINAL_REPORT_TCL = $here/pnr_checks.tcl"
  } >"$dir/config.mk"

  # Drop floorplan settings that the calling make exported from config.mk, because the unit's
  # config may pick a die instead of a utilization and the flow refuses both
  local logs=$dir/logs/asap7/$unit/base
  env -u CORE_UTILIZATION -u DIE_AREA -u CORE_AREA make -f "$flow/Makefile" DESIGN_CONFIG="$dir/config.mk" OPENROAD_EXE="$laypnr" \
    WORK_HOME="$dir" FLOW_VARIANT=base NUM_CORES="$cores" "$logs/6_report.log" \
    >"$dir/flow.log" 2>&1
  local status=$?
  local seconds=$((SECONDS - start))
  finish_unit "$dir" $status $seconds ""

  # Name the netlists that the equivalence check compares
  local routed=$dir/results/asap7/$unit/base/6_final.v
  if [[ -f $routed ]]; then
    {
      echo "unit $unit"
      echo "routed $routed"
      if [[ -f $dir/cut/wrapper.v ]]; then
        echo "wrapper $dir/cut/wrapper.v"
        echo "blackboxes $(awk '$1 == "children" {for (i = 2; i <= NF; i++) {
          sub(/.*:/, "", $i); print $i}}' "$dir/cut/cut.txt" | sort -u | paste -sd ' ')"
      else
        echo "wrapper none"
        echo "blackboxes none"
      fi
    } >"$dir/netlists.txt"
  fi
  if [[ $status -ne 0 ]]; then
    echo "pnr: $unit FAILED (exit $status) after $seconds s, see $dir/flow.log"
  else
    echo "pnr: $unit routed in $seconds s"
  fi
}

running=0
for unit in "$@"; do
  run_unit "$unit" &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

python3 "$here/pnr_report.py" --corners ${PNR_CORNERS:?PNR_CORNERS is not set} \
  --units "$@" --dir "$out"
