#!/usr/bin/env bash
# Simulator hook

set -u -o pipefail

start_modules=''
if [[ "${1:-}" == --random-start ]]; then
  start_modules=$2
  shift 2
fi
if (($# < 4)); then
  echo "usage: tools/sim.sh [--random-start MODULE[,MODULE...]] FILE_LIST TOP SEED BUILD_DIR" \
    "[PLUSARG...]" >&2
  exit 2
fi
file_list=$1
top=$2
seed=$3
build_dir=$4
shift 4

command -v poppy >/dev/null || {
  echo "tools/sim.sh: poppy is not on PATH" >&2
  exit 2
}
mkdir -p "$build_dir/cache"

# Name each module in its own option, because Poppy takes a comma list as one module name
start_args=()
if [[ -n "$start_modules" ]]; then
  start_args=("--two-state=random:$seed")
  IFS=, read -r -a modules <<<"$start_modules"
  for module in "${modules[@]}"; do
    start_args+=(--two-state-module "$module")
  done
fi

exec poppy sim -f "$file_list" --top "$top" --seed "$seed" --timescale 1ns/1ps \
  --stop-after-errors 100 --cache "$build_dir/cache" "${start_args[@]}" "$@"
