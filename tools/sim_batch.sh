#!/usr/bin/env bash
# Simulator batch hook

set -u -o pipefail

if (($# != 6)); then
  echo "usage: tools/sim_batch.sh FILE_LIST TOP BUILD_DIR JOBS TIMEOUT ROWS" >&2
  exit 2
fi
file_list=$1
top=$2
build_dir=$3
jobs=$4
timeout=$5
rows=$6

command -v poppy >/dev/null || {
  echo "tools/sim_batch.sh: poppy is not on PATH" >&2
  exit 2
}
rm -rf "$build_dir/out"
mkdir -p "$build_dir"

# Write one lane a row. Every lane of one seed has the same options, so Poppy compiles the image
# once for them all; the random start stays with the seed because --two-state=random:SEED is a
# compile option.
lanes=$build_dir/lanes.txt
count=0
: >"$lanes"
while IFS=$'\t' read -r seed start plusargs; do
  line="--seed $seed"
  if [[ "$start" != - ]]; then
    line+=" --two-state=random:$seed"
    IFS=, read -r -a modules <<<"$start"
    for module in "${modules[@]}"; do
      line+=" --two-state-module $module"
    done
  fi
  echo "$line $plusargs" >>"$lanes"
  count=$((count + 1))
done <"$rows"

echo "sim batch: $count row(s) of $top from $file_list, $jobs at a time"
poppy batch -f "$file_list" --top "$top" --timescale 1ns/1ps --plain --stop-after-errors 100 \
  --lanes "$lanes"   --out "$build_dir/out" -j "$jobs" --timeout "$timeout" >"$build_dir/batch.log" 2>&1
echo "sim batch: poppy batch ended with status $?"
cat "$build_dir/batch.log"

# Print the files given, keeping the first 8 MB and the last 2 MB of a longer output, so that a
# run that prints without end can't fill the disk
cap_log() {
  local size
  size=$(cat "$@" 2>/dev/null | wc -c)
  if ((size <= 10485760)); then
    cat "$@" 2>/dev/null
  else
    cat "$@" 2>/dev/null | head -c 8388608
    printf '\n[sim batch: %d bytes of output cut here]\n' $((size - 10485760))
    cat "$@" 2>/dev/null | tail -c 2097152
  fi
}

# Write each row's log and its result: exit STATUS SECONDS, timeout SECONDS or missing
declare -A record
if [[ -f "$build_dir/out/records.txt" ]]; then
  while read -r index rest; do
    record[$index]=$rest
  done <"$build_dir/out/records.txt"
fi
for ((row = 0; row < count; row++)); do
  dir=$build_dir/out/rows/$row
  cap_log "$dir/stdout" "$dir/stderr" >"$build_dir/row-$row.log"
  seconds=0
  born=$(stat -c %W "$dir/stdout" 2>/dev/null || echo 0)
  if [[ "$born" =~ ^[1-9][0-9]*$ ]]; then
    seconds=$(($(stat -c %Y "$dir/stdout") - born))
  fi
  case "${record[$row]:-}" in
    "V EXIT status="*) echo "exit ${record[$row]#V EXIT status=} $seconds" ;;
    "V NONE timeout") echo "timeout $seconds" ;;
    *) echo "missing ${record[$row]:-no record}" ;;
  esac >"$build_dir/row-$row.result"
  rm -f "$dir/stdout" "$dir/stderr"
done
