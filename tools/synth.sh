#!/usr/bin/env bash
# Synthesis of each unit, a few at a time
#
# usage: tools/synth.sh OUT_DIR UNIT[:NAME=VALUE,...] ...
#
# Each unit is synthesized as its own top with tools/synth.tcl, with the other units inside it
# kept as black boxes. The settings come from the environment (see tools/synth.tcl), and
# SYN_JOBS sets how many runs go at once. The log of a unit is OUT_DIR/UNIT/synth.log, and its
# exit status and run time go to OUT_DIR/UNIT/status. SYN_ONLY, a list of unit names, runs only
# those units, still with every other unit of the list kept as a black box.
set -u

out=$1
shift
units=("$@")
jobs=${SYN_JOBS:-2}
here=$(cd "$(dirname "$0")" && pwd)

names=()
for entry in "${units[@]}"; do
  names+=("${entry%%:*}")
done

run_unit() {
  local entry=$1
  local unit=${entry%%:*}
  local params=''
  [[ $entry == *:* ]] && params=${entry#*:}
  local dir=$out/$unit
  local others=()
  for name in "${names[@]}"; do
    [[ $name != "$unit" ]] && others+=("$name")
  done
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "synth: $unit started"
  local start=$SECONDS
  SYN_TOP=$unit SYN_PARAMS=$params SYN_BLACKBOXES="${others[*]}" SYN_OUT=$dir \
    gatesyn "$here/synth.tcl" >"$dir/synth.log" 2>&1
  local status=$?
  local seconds=$((SECONDS - start))
  echo "$status $seconds" >"$dir/status"
  if [[ $status -eq 0 ]]; then
    echo "synth: $unit done in $seconds s"
  else
    echo "synth: $unit FAILED (exit $status) after $seconds s, see $dir/synth.log"
  fi
}

export -f run_unit
export out here
export NAMES_LIST="${names[*]}"

selected=()
for entry in "${units[@]}"; do
  if [[ -z ${SYN_ONLY:-} || " ${SYN_ONLY} " == *" ${entry%%:*} "* ]]; then
    selected+=("$entry")
  fi
done
if [[ ${#selected[@]} -eq 0 ]]; then
  echo "synth: no unit of the list is named in SYN_ONLY (${SYN_ONLY:-})"
  exit 1
fi

failures=0
running=0
for entry in "${selected[@]}"; do
  run_unit "$entry" &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

for entry in "${selected[@]}"; do
  name=${entry%%:*}
  read -r status seconds <"$out/$name/status" || status=1
  [[ $status -ne 0 ]] && failures=$((failures + 1))
done
if [[ $failures -ne 0 ]]; then
  echo "synth: $failures unit(s) failed"
  exit 1
fi
