#!/usr/bin/env bash
# Formal proof runner

set -u -o pipefail

cd "$(dirname "$0")/../.." || exit 1

build=${FORMAL_BUILD:-build/formal}
list=dv/formal/proofs.txt
mkdir -p "$build"

if [[ ! -f "$list" ]]; then
  echo "formal: $list is missing"
  exit 1
fi
command -v sby >/dev/null || {
  echo "formal: sby is not on PATH"
  exit 1
}

# Read one option of an .sby file's [options] or [engines] section
sby_field() {
  awk -v section="$2" -v key="$3" '
    /^\[/ { in_section = ($0 == "[" section "]"); next }
    in_section && key == "" && NF > 0 { print; exit }
    in_section && $1 == key { print $2; exit }
  ' "$1"
}

# Read the known failures: a proof is listed as formal_NAME
declare -A known
if [[ -f dv/known_failures.txt ]]; then
  while IFS=$'\t' read -r known_name known_reason; do
    [[ "$known_name" == formal_* ]] || continue
    known[${known_name#formal_}]=${known_reason:-no reason given}
  done <dv/known_failures.txt
fi

# Start every proof, up to FORMAL_JOBS at once, each from its own folder so that its file paths
# are relative to it; each run records its exit status, its wall time and its processor time (user
# and system, over sby and its solvers)
max_jobs=${FORMAL_JOBS:-3}
names=()
while read -r name _; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  [[ -f dv/formal/$name.sby ]] || continue
  while (($(jobs -rp | wc -l) >= max_jobs)); do
    wait -n
  done
  rm -f "$build/$name.rc"
  echo "formal: running $name"
  (
    start=$SECONDS
    TIMEFORMAT='%U %S'
    cd dv/formal || exit 1
    { time sby -f "$name.sby" -d "../../$build/$name" >"../../$build/$name.log" 2>&1; } \
      2>"../../$build/$name.cpu"
    status=$?
    cpu=$(awk '{ printf "%.0f", $1 + $2 }' "../../$build/$name.cpu" 2>/dev/null)
    echo "$status $((SECONDS - start)) ${cpu:-?}" >"../../$build/$name.rc"
  ) &
done <"$list"
wait

proofs=0
cpu_total=0
failures=0
known_failing=0
for name in "${names[@]}"; do
  proofs=$((proofs + 1))
  sby_file=dv/formal/$name.sby
  work=$build/$name
  if [[ ! -f "$sby_file" ]]; then
    echo "formal: FAIL   $name: $sby_file is missing"
    failures=$((failures + 1))
    continue
  fi

  rc=1
  elapsed=0
  cpu='?'
  read -r rc elapsed cpu <"$build/$name.rc" 2>/dev/null || echo "formal: $name left no exit status"
  [[ "$cpu" =~ ^[0-9]+$ ]] && cpu_total=$((cpu_total + cpu))
  status=$(awk '{print $1}' "$work/status" 2>/dev/null)
  status=${status:-NONE}

  # Report the depth: an unbounded proof from PDR, or the induction depth
  mode=$(sby_field "$sby_file" options mode)
  engine=$(sby_field "$sby_file" engines "")
  depth=$(sby_field "$sby_file" options depth)
  if [[ "$mode" == prove && "$engine" == "abc pdr" ]]; then
    reach="unbounded (abc pdr)"
  elif [[ "$mode" == prove ]]; then
    reach="induction depth ${depth:-20} ($engine)"
  else
    reach="bounded to depth ${depth:-20} ($engine)"
  fi

  if [[ $rc -eq 0 && "$status" == PASS ]]; then
    echo "formal: pass   $name, $reach, $elapsed s ($cpu s processor)"
    [[ -n "${known[$name]+set}" ]] && echo "formal: known failure now passes: formal_$name"
  elif [[ -n "${known[$name]+set}" ]]; then
    echo "formal: KNOWN  $name, result $status (sby exit $rc), $mode with $engine, $elapsed s" \
      "($cpu s processor):" \
      "${known[$name]}"
    known_failing=$((known_failing + 1))
  else
    echo "formal: FAIL   $name, result $status (sby exit $rc), $mode with $engine, $elapsed s" \
      "($cpu s processor), see $build/$name.log"
    grep -E 'summary|failed assertion|ERROR' "$build/$name.log" | tail -n 5
    failures=$((failures + 1))
  fi
done

if ((proofs == 0)); then
  echo "formal: $list names no proof"
  exit 1
fi
echo "formal: processor time of the proofs ${cpu_total} s"
echo "formal: $((proofs - failures - known_failing)) of $proofs proofs passed, $known_failing known failing"
((failures == 0))
