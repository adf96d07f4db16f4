#!/usr/bin/env bash
# Murphi model runs
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
model_dir="$root/dv/model"
build="$root/build/model"
limit=${MODEL_TIME_LIMIT:-300}
jobs_max=${MODEL_JOBS:-2}
threads=${MODEL_THREADS:-2}
only=${MODEL_ONLY:-}
reuse=${MODEL_REUSE:-}
failures=0
fault_threads=1
fault_names=()
fault_messages=()

fail() {
  echo "model: FAIL: $*"
  failures=$((failures + 1))
}

# Check the tools
for tool in rumur cc timeout stdbuf /usr/bin/time; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: FAIL: $tool not found (install the Debian package rumur)"
    exit 1
  fi
done
mkdir -p "$build"
echo "model: $(rumur --version 2>&1 | head -n 1), limit ${limit} s per run, $jobs_max builds at a time, $threads threads a model"
if [ -n "$only" ]; then
  echo "model: only $only"
fi

# Generate and compile one verifier
build_model() {
  local name=$1 source=$2
  shift 2
  rm -f "$build/$name" "$build/$name.c"
  # Print whole states in traces: the diff printer takes minutes to compile
  rumur --quiet --deadlock-detection stuck --pack-state off \
    --counterexample-trace full "$@" --output "$build/$name.c" "$source"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
}

# Build a verifier in the background, at most jobs_max at a time. With MODEL_REUSE set, a
# verifier built from an unchanged model is kept.
queue_build() {
  local name=$1 source=$2
  if [ -n "$reuse" ] && [ -f "$build/$name.built" ] && [ "$build/$name" -nt "$source" ]; then
    echo "model: $name: reusing the verifier built from the same model"
    return
  fi
  while (($(jobs -rp | wc -l) >= jobs_max)); do
    wait -n || true
  done
  rm -f "$build/$name.built"
  (build_model "$@" > "$build/$name.build.log" 2>&1 && touch "$build/$name.built") &
}

# Run one verifier; sets run_status to pass, error or incomplete
run_model() {
  local name=$1 rc=0
  local log="$build/$name.log"
  rm -f "$build/$name.cpu"
  timeout "$limit" /usr/bin/time -f '%U' -o "$build/$name.cpu" stdbuf -oL "$build/$name" \
    > "$log" 2>&1 || rc=$?
  cpu=$(tail -n 1 "$build/$name.cpu" 2> /dev/null || echo unknown)
  summary=$(grep -A 2 '^State Space Explored:' "$log" | tail -n 1 | sed 's/^[[:space:]]*//' || true)
  if [ "$rc" -eq 0 ] && grep -q 'No error found' "$log" && [ -n "$summary" ]; then
    run_status=pass
  elif [ "$rc" -eq 1 ] && grep -q 'error(s) found' "$log"; then
    run_status=error
  else
    run_status=incomplete
    summary="exit code $rc"
  fi
}

# Copy a model with each OLD line replaced by NEW, each found exactly once
make_fault_copy() {
  local source=$1 copy=$2
  shift 2
  cp "$source" "$copy.new"
  while [ "$#" -gt 0 ]; do
    local old=$1 new=$2 count
    shift 2
    count=$(grep -cxF -- "$old" "$copy.new" || true)
    if [ "$count" -ne 1 ]; then
      echo "model: FAIL: fault line found $count times in $(basename "$source"): $old"
      return 1
    fi
    OLD="$old" NEW="$new" awk '$0 == ENVIRON["OLD"] { print ENVIRON["NEW"]; next } { print }' \
      "$copy.new" > "$copy.tmp"
    mv "$copy.tmp" "$copy.new"
  done

  # Keep an unchanged copy, so that its verifier can be reused
  if cmp -s "$copy.new" "$copy"; then
    rm "$copy.new"
  else
    mv "$copy.new" "$copy"
  fi
}

# Whether a run is selected by MODEL_ONLY, a comma-separated list of run names
selected() {
  [[ -z "$only" || ",$only," == *",$1,"* ]]
}

# Plant a fault in a copy and queue its build; the copy must stop with the expected message
plant_fault() {
  local name=$1 source=$2 message=$3
  shift 3
  selected "$name" || return 0
  echo "model: $name: planting the fault in a copy"
  if ! make_fault_copy "$source" "$build/$name.m" "$@"; then
    failures=$((failures + 1))
    return
  fi
  queue_build "$name" "$build/$name.m" --threads "$fault_threads"
  fault_names+=("$name")
  fault_messages+=("$message")
}

# Run a fault copy
check_fault() {
  local name=$1 message=$2
  if [ ! -f "$build/$name.built" ]; then
    fail "$name: does not build, see build/model/$name.build.log"
    return
  fi
  run_model "$name"
  if [ "$run_status" != error ]; then
    fail "$name: the fault was not found ($run_status, $summary)"
    return
  fi
  if ! grep -qF -- "$message" "$build/$name.log"; then
    fail "$name: stopped on another error: $(grep -m 1 -E 'failed|violated|deadlock' "$build/$name.log")"
    return
  fi
  local steps
  steps=$(grep -c '^Rule .* fired\.$' "$build/$name.log" || true)
  echo "model: $name: found as expected, counterexample of $steps steps ($summary, $cpu s processor time)"
}

# Run a model to completion
check_model() {
  local name=$1
  if [ ! -f "$build/$name.built" ]; then
    fail "$name: does not build, see build/model/$name.build.log"
    return
  fi
  echo "model: $name: running (log in build/model/$name.log)"
  local start end
  start=$(date +%s)
  run_model "$name"
  end=$(date +%s)
  case "$run_status" in
    pass)
      echo "model: $name: PASS, $summary, $((end - start)) s wall, $cpu s processor time"
      grep -E '^[[:space:]]*cover ".*" hit' "$build/$name.log" | sed "s/^[[:space:]]*/model: $name: /" || true
      ;;
    error) fail "$name: $(grep -m 1 -E 'failed|violated|deadlock|not hit' "$build/$name.log"), see build/model/$name.log" ;;
    *) fail "$name: did not complete ($summary), see build/model/$name.log" ;;
  esac
}

start_all=$(date +%s)

# Known faults: an Ack naming an unconfirmed sequence
plant_fault kus_acknak_dr2 "$model_dir/kus_acknak.m" \
  'Ack or Nak names a sequence not yet delivered' \
  '  ack.seq := ack_seq;' \
  '  ack.seq := (next_rcv_seq + SEQ_MOD - 1) % SEQ_MOD;'

# A nullified TLP that advances NEXT_RCV_SEQ, so the TLP reusing its number is discarded
plant_fault kus_acknak_null_advance "$model_dir/kus_acknak.m" \
  'TLP delivered out of order or twice' \
  '  if !t.nullified then' \
  '  if t.nullified & t.seq = next_rcv_seq then next_rcv_seq := (next_rcv_seq + 1) % SEQ_MOD; endif; if !t.nullified then'

# A duplicate discarded without an Ack; only the liveness property can see it, after a full
# search, so this copy runs on as many threads as the correct models
fault_threads=$threads
plant_fault kus_acknak_dup_no_ack "$model_dir/kus_acknak.m" \
  'retry buffer drains' \
  '    ack_due := ack_due | !entry.tlp.bad;' \
  '    ack_due := ack_due;'
fault_threads=1

# A retry that releases nothing, so the retried TLPs keep their credits reserved
plant_fault kus_commit_retry_keeps_reservation "$model_dir/kus_commit.m" \
  'reservations equal the open transfers' \
  '      Release(src[s].flight[last].port, src[s].entries[h].cls, src[s].flight[last].sent);' \
  '      -- the reservation is kept'

# A TLP dropped or retried before its first beat that keeps its FIFO space
plant_fault kus_commit_unsent_keeps_fifo "$model_dir/kus_commit.m" \
  'reservations equal the open transfers' \
  '  if !sent then' \
  '  if false then'

# A queue that presents its head again in the cycle after the head was admitted
plant_fault kus_commit_head_not_popped "$model_dir/kus_commit.m" \
  'admitted entry is already in transfer' \
  '  return state.entries[h].moving;' \
  '  return false;' \
  '  return !e.moving & e.status != ST_BAD & e.port = p & port.up & !port.flushing;' \
  '  return e.status != ST_BAD & e.port = p & port.up & !port.flushing;'

# Admissions that check credits and FIFO space against what is consumed, without the
# reservation of the admission in the cycle before
plant_fault kus_commit_r3_2 "$model_dir/kus_commit.m" \
  'credits never above advertised' \
  '  return port.consumed[c] + port.reserved[c] < Advertised(p, c) &' \
  '  return port.consumed[c] < Advertised(p, c) &' \
  '         port.fifo + port.fifo_reserved < FifoDepth(p);' \
  '         port.fifo < FifoDepth(p);'

# The plan's stamp, a count of every posted entry, wraps while writes pass a waiting entry
plant_fault kus_commit_posted_count "$model_dir/kus_commit.m" \
  'stamps hold back nothing the ordering rules allow' \
  '    src[s].entries[h].fence[CLS_CPL] := false;' \
  '    src[s].entries[h].fence[CLS_CPL] := false; for f: class_t do if f != CLS_P then src[s].paths[p].fences_set[f] := (src[s].paths[p].fences_set[f] + 1) % STAMP_MOD; endif; endfor;' \
  '      if !src[s].entries[posted_tail.h].fence[c] then' \
  '      if false then' \
  '        if src[s].entries[h].fence[f] then' \
  '        if true then' \
  '    assert !src[s].entries[h].fence[CLS_NP] & !src[s].entries[h].fence[CLS_CPL]' \
  '    for f: class_t do if f != CLS_P then src[s].paths[p].fences_set[f] := (src[s].paths[p].fences_set[f] + STAMP_MOD - 1) % STAMP_MOD; endif; endfor; assert true' \
  '                if src[s].entries[r.h].fence[f] then' \
  '                if true then'

# Fence counts one bit narrower than the queue depth needs
plant_fault kus_commit_stamp_narrow "$model_dir/kus_commit.m" \
  'stamps hold back nothing the ordering rules allow' \
  '  STAMP_BITS: 2;' \
  '  STAMP_BITS: 1;'

# An ID table that forgets the posted writes it had no slot for
plant_fault kus_commit_id_overflow "$model_dir/kus_commit.m" \
  'non-posted request or completion passes an earlier posted write' \
  '  if path.unrecorded > 0 then' \
  '  if false then'

# Flush mode that ends while a TLP routed before DL_Down is still in the route stage
plant_fault kus_commit_flush_early "$model_dir/kus_commit.m" \
  'TLP routed before its port went down is sent after it came back' \
  '  if old_egress[0].flushing & old_egress[0].up & PortQueuesEmpty(0) & !StaleRoute() then' \
  '  if old_egress[0].flushing & old_egress[0].up & PortQueuesEmpty(0) then'

# Build the correct models beside the fault copies, then run them all
models=()
for name in kus_acknak kus_commit; do
  selected "$name" || continue
  models+=("$name")
  echo "model: $name: generating and compiling"
  queue_build "$name" "$model_dir/$name.m" --threads "$threads"
done
wait
echo "model: verifiers built in $(($(date +%s) - start_all)) s"
for i in "${!fault_names[@]}"; do
  check_fault "${fault_names[$i]}" "${fault_messages[$i]}"
done
for name in "${models[@]}"; do
  check_model "$name"
done

echo "model: $(($(date +%s) - start_all)) s in all"
if [ "$failures" -ne 0 ]; then
  echo "model: $failures check(s) failed"
  exit 1
fi
echo "model: all checks passed"
