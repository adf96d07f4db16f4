#!/usr/bin/env bash
# Mutant runner

set -u -o pipefail

usage() {
  cat <<'END'
usage: dv/mutants/run_mutants.sh [-j JOBS] [--jobs-file FILE] [--baselines TEST_BUILD] [--record]
                                 [--ids ID,ID...] [--test NAME/SEED] [UNIT ...]

Applies each row of dv/mutants/mutants.tsv (or the rows of the units named) to its own copy of the
tree in build/mutants/ID, and runs the row's catching test there with the simulator. Every catching
test first runs once on an unmutated copy; its mutants count only if that run passes. With
--baselines, a catching test that the runner's build folder TEST_BUILD holds as a simulator run of
the same seed (the CI test stage) is not run again: its verdict and time there are its baseline.
Each mutant's wall-clock limit is MUTANT_MARGIN (15) times its baseline's time, and at least
MUTANT_MIN_CAP seconds (300), so that a mutant that slows the test stays within the limit while one
that hangs is ended by the testbench's cycle watchdog, which kills it. The mutants start longest
limit first. --jobs-file names a file whose number, read again before each start, replaces -j,
so that a caller can give the runner more cores as other work ends. A row whose
test is 'eqy' runs the equivalence job dv/mutants/eqy/ID.eqy instead, which compares the mutated
copy with the unmutated tree. Results: killed, survived, proved (equivalent), not proved, no-build,
line gone, timeout, baseline fails. --record writes each result into the table's status column.
--test runs another suite row instead of each row's own catching test, to look for a test that
kills a survivor, and never records. A survivor listed in dv/mutants/known_survivors.txt (id, a
tab, the reason) is reported as a known survivor with its reason and does not fail the run. The run
fails if a mutant survived without a waiver in the table or a line in that list, or if any row
could not be decided.

Environment: MUTANT_BUILD is the build folder (build/mutants), MUTANT_TIMEOUT caps the wall-clock
time of each baseline run here in seconds (900), MUTANT_EQY_TIMEOUT that of each equivalence job
(3600), and MUTANT_EQY_JOBS is the number of jobs that each equivalence job runs and counts as (1).
END
}

cd "$(dirname "$0")/../.." || exit 1
root=$PWD
table=dv/mutants/mutants.tsv
survivor_list=dv/mutants/known_survivors.txt

jobs_max=4
jobs_file=''
baseline_from=''
record=0
id_filter=''
test_override=''
units=()
while (($# > 0)); do
  case "$1" in
    -j)
      jobs_max=$2
      shift 2
      ;;
    --jobs-file)
      jobs_file=$2
      shift 2
      ;;
    --baselines)
      baseline_from=$2
      shift 2
      ;;
    --record)
      record=1
      shift
      ;;
    --ids)
      id_filter=,$2,
      shift 2
      ;;
    --test)
      test_override=$2
      shift 2
      ;;
    -h | --help)
      usage
      exit 0
      ;;
    -*)
      usage
      exit 2
      ;;
    *)
      units+=("$1")
      shift
      ;;
  esac
done

build=${MUTANT_BUILD:-build/mutants}
[[ "$build" == /* ]] || build=$root/$build
baseline_cap=${MUTANT_TIMEOUT:-900}
margin=${MUTANT_MARGIN:-15}
min_cap=${MUTANT_MIN_CAP:-300}
eqy_cap=${MUTANT_EQY_TIMEOUT:-3600}
eqy_jobs=${MUTANT_EQY_JOBS:-1}
mkdir -p "$build"

# Read the selected rows
ids=()
declare -A row_unit row_file row_old row_new row_test row_seed row_waiver row_class row_op
declare -A table_ids
while IFS=$'\t' read -r id unit file line class op old new test seed status waiver; do
  [[ -z "$id" || "$id" == \#* ]] && continue
  table_ids[$id]=${waiver:--}
  if ((${#units[@]} > 0)) && [[ " ${units[*]} " != *" $unit "* ]]; then
    continue
  fi
  [[ -n "$id_filter" && "$id_filter" != *",$id,"* ]] && continue
  ids+=("$id")
  row_unit[$id]=$unit
  row_file[$id]=$file
  row_class[$id]=$class
  row_op[$id]=$op
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
  row_seed[$id]=$seed
  if [[ -n "$test_override" && "$test" != eqy ]]; then
    row_test[$id]=${test_override%/*}
    row_seed[$id]=${test_override#*/}
  fi
  row_waiver[$id]=${waiver:--}
done <"$table"
if ((${#ids[@]} == 0)); then
  echo "ERROR: no mutant selected"
  exit 1
fi

# Read the known survivors. A line that cannot be read, or that names a row that is not in the
# table or is waived there, stops the run, because the list would otherwise hide a survivor.
declare -A known_survivor
list_errors=0
if [[ -f "$survivor_list" ]]; then
  while IFS= read -r list_line; do
    [[ -z "$list_line" || "$list_line" == \#* ]] && continue
    list_id=${list_line%%$'\t'*}
    list_reason=${list_line#*$'\t'}
    if [[ "$list_line" != *$'\t'* || -z "$list_id" || -z "${list_reason// /}" ]]; then
      echo "ERROR: $survivor_list: not an id, a tab and a reason: $list_line"
      list_errors=$((list_errors + 1))
    elif [[ -z "${table_ids[$list_id]+set}" ]]; then
      echo "ERROR: $survivor_list: $list_id is not a row of $table"
      list_errors=$((list_errors + 1))
    elif [[ "${table_ids[$list_id]}" != - ]]; then
      echo "ERROR: $survivor_list: $list_id has a waiver in $table and cannot be listed too"
      list_errors=$((list_errors + 1))
    else
      known_survivor[$list_id]=$list_reason
    fi
  done <"$survivor_list"
fi
if ((list_errors > 0)); then
  exit 1
fi

echo "Running ${#ids[@]} mutants with up to $jobs_max jobs"

# Take one snapshot of the tree that a test reads, so that the baselines and every mutant see the
# same files while the tree is being edited
snapshot=$build/snapshot
rm -rf "$snapshot"
mkdir -p "$snapshot"
cp -r rtl dv tools "$snapshot"/
[[ -d include ]] && cp -r include "$snapshot"/

# Copy the snapshot, so that the test's file lists resolve to the copy
make_copy() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$snapshot"/. "$dir"/
}

# Write a one-row suite for one test and seed, with the simulator and the timeout given
write_suite() {
  local test=$1 seed=$2 out=$3 cap=$4
  awk -F'\t' -v OFS='\t' -v name="$test" -v seed="$seed" -v cap="$cap" \
    '$1 == name { $2 = "sim"; $5 = seed; $7 = cap; print; found = 1; exit }
     END { exit !found }' dv/suites/*.tsv >"$out" 2>/dev/null
}

# Run one suite in a copy and print its verdict
run_copy() {
  local dir=$1 log=$2 verdict
  (cd "$dir" && TEST_BUILD="$dir/test" bash dv/run_tests.sh -j 1 --sim sim suite.tsv) >"$log" 2>&1
  verdict=$(cat "$dir/test/results/0" 2>/dev/null || echo "no verdict written")
  rm -rf "$dir/test/sim" "$dir/test/verilator"
  if [[ "$verdict" == PASS ]]; then
    echo pass
  elif [[ "$verdict" == "timed out"* ]]; then
    echo timeout
  elif grep -qE '^[^ :]+:[0-9]+(:[0-9]+)?: error:' "$dir"/test/logs/*.log 2>/dev/null &&
    ! grep -qE '^TEST (PASSED|FAILED)' "$dir"/test/logs/*.log; then
    echo no-build
  elif [[ "$verdict" == "no verdict written" ]]; then
    echo error
  else
    echo fail
  fi
}

# Take the baseline of one catching test from the runner's build folder, if it ran there in the
# simulator at this seed, and write its verdict and time
take_baseline() {
  local test=$1 seed=$2 dir=$build/baseline-$1-s$2 index seconds label verdict
  [[ -n "$baseline_from" && -d "$baseline_from/times" ]] || return 1
  for index in $(ls "$baseline_from/times"); do
    read -r seconds label <"$baseline_from/times/$index"
    [[ "$label" == "$test [sim seed $seed]" ]] || continue
    verdict=$(cat "$baseline_from/results/$index" 2>/dev/null || echo "no verdict written")
    mkdir -p "$dir"
    if [[ "$verdict" == PASS ]]; then
      echo pass >"$dir/verdict"
    else
      echo "fail ($verdict)" >"$dir/verdict"
    fi
    echo "$seconds" >"$dir/seconds"
    echo "baseline $test seed $seed: $(cat "$dir/verdict") in $seconds s, from $baseline_from"
    return 0
  done
  return 1
}

# Run one catching test on an unmutated copy
run_baseline() {
  local test=$1 seed=$2 dir=$build/baseline-$1-s$2 result
  make_copy "$dir"
  if ! write_suite "$test" "$seed" "$dir/suite.tsv" "$baseline_cap"; then
    echo "missing" >"$dir/verdict"
    echo "baseline $test seed $seed: no such suite row"
    return
  fi
  result=$(run_copy "$dir" "$dir/run.log")
  echo "$result" >"$dir/verdict"
  cut -d' ' -f1 "$dir/test/times/0" >"$dir/seconds" 2>/dev/null
  echo "baseline $test seed $seed: $result in $(cat "$dir/seconds" 2>/dev/null) s"
}

# Give a mutant of one catching test its wall-clock limit from the baseline's time
mutant_cap() {
  local seconds
  seconds=$(cat "$build/baseline-$1-s$2/seconds" 2>/dev/null)
  [[ "$seconds" =~ ^[0-9]+$ ]] || seconds=$baseline_cap
  seconds=$((seconds * margin))
  ((seconds < min_cap)) && seconds=$min_cap
  echo "$seconds"
}

# Run the equivalence job of one row on its mutated copy against the snapshot. The job names the
# file lists as @GOLD_FILES@ and @GATE_FILES@, which are filled in with absolute paths here.
run_eqy() {
  local id=$1 dir=$2 gold gate status
  gold=$(python3 dv/mutants/mutate.py files "$snapshot" rtl/kus.f) || return 2
  gate=$(python3 dv/mutants/mutate.py files "$dir" rtl/kus.f) || return 2
  mkdir -p "$dir/eqy"
  sed -e "s|@GOLD_FILES@|$gold|" -e "s|@GATE_FILES@|$gate|" "dv/mutants/eqy/$id.eqy" \
    >"$dir/eqy/$id.eqy"
  (cd "$dir/eqy" && timeout --kill-after=10 "$eqy_cap" eqy -f -j "$eqy_jobs" "$id.eqy") >"$dir/run.log" 2>&1
  status=$?
  if ((status == 124 || status == 137)); then
    echo timeout
  elif ((status == 0)) && [[ -f "$dir/eqy/$id/PASS" ]]; then
    echo proved
  else
    echo "not proved"
  fi
}

# Apply one mutant to its copy and run its catching test, or its equivalence job
run_mutant() {
  local id=$1 dir=$build/$1 base result start_time=$SECONDS cap=''
  if [[ "${row_test[$id]}" == eqy ]]; then
    base=pass
  else
    base=$(cat "$build/baseline-${row_test[$id]}-s${row_seed[$id]}/verdict" 2>/dev/null ||
      echo "no baseline")
    cap=$(mutant_cap "${row_test[$id]}" "${row_seed[$id]}")
  fi
  make_copy "$dir"
  if [[ ! -f "$dir/${row_file[$id]}" ]]; then
    result="line gone"
  elif [[ "$base" != pass ]]; then
    result="baseline fails"
    echo "$base" >"$dir/reason"
  elif ! python3 dv/mutants/mutate.py apply "$dir/${row_file[$id]}" "${row_old[$id]}" \
    "${row_new[$id]}" >"$dir/apply.log" 2>&1; then
    result="line gone"
  elif [[ "${row_test[$id]}" == eqy ]]; then
    result=$(run_eqy "$id" "$dir")
    case "$result" in
      timeout)
        echo "the equivalence job stopped at its wall-clock limit of $eqy_cap s, see $dir/run.log" \
          >"$dir/reason"
        ;;
      "not proved") echo "see $dir/run.log" >"$dir/reason" ;;
    esac
  else
    write_suite "${row_test[$id]}" "${row_seed[$id]}" "$dir/suite.tsv" "$cap"
    case $(run_copy "$dir" "$dir/run.log") in
      pass) result=survived ;;
      fail) result=killed ;;
      timeout)
        result=timeout
        echo "stopped at its wall-clock limit of $cap s, see $dir/run.log" >"$dir/reason"
        ;;
      no-build)
        result=no-build
        echo "the copy did not build, see $dir/run.log" >"$dir/reason"
        ;;
      *)
        result="no verdict"
        echo "see $dir/run.log" >"$dir/reason"
        ;;
    esac
  fi
  echo "$result" >"$dir/result"
  echo "$id ${row_unit[$id]} ${row_test[$id]}/${row_seed[$id]}: $result" \
    "($((SECONDS - start_time)) s${cap:+, limit $cap s})"
}

# Read the job count, from the jobs file when one is given and holds a number
job_limit() {
  local count=''
  [[ -n "$jobs_file" ]] && read -r count <"$jobs_file" 2>/dev/null
  if [[ "$count" =~ ^[1-9][0-9]*$ ]]; then
    echo "$count"
  else
    echo "$jobs_max"
  fi
}

# Tell whether WIDTH jobs are free, or nothing runs, and forget the jobs that have ended
declare -A running_width=()
fits() {
  local width=$1 used=0 pid
  for pid in "${!running_width[@]}"; do
    if kill -0 "$pid" 2>/dev/null; then
      used=$((used + running_width[$pid]))
    else
      unset "running_width[$pid]"
    fi
  done
  ((used == 0 || used + width <= $(job_limit)))
}

# Wait until WIDTH jobs are free. Poll rather than wait for a job to end, so that a larger count in
# the jobs file takes effect at once.
throttle() {
  until fits "$1"; do
    sleep 2
  done
}

# Run one baseline or mutant and record its processor time, user and system, in FILE
timed() {
  local file=$1 TIMEFORMAT='%U %S'
  shift
  { time "$@" 2>&3; } 3>&2 2>"$file"
}

# Run each catching test once unmutated, unless the runner's build folder holds its run
declare -A baselines
for id in "${ids[@]}"; do
  [[ "${row_test[$id]}" == eqy ]] && continue
  baselines["${row_test[$id]}|${row_seed[$id]}"]=1
done
rm -rf "$build"/baseline-* "$build"/*.cpu
for key in "${!baselines[@]}"; do
  take_baseline "${key%|*}" "${key#*|}" && continue
  throttle 1
  timed "$build/baseline-${key%|*}-s${key#*|}.cpu" run_baseline "${key%|*}" "${key#*|}" &
  running_width[$!]=1
done
wait

# Run the mutants, longest limit first
mapfile -t order < <(for id in "${ids[@]}"; do
  if [[ "${row_test[$id]}" == eqy ]]; then
    echo "$eqy_cap $id"
  else
    echo "$(mutant_cap "${row_test[$id]}" "${row_seed[$id]}") $id"
  fi
done | sort -k1,1nr -k2,2 | cut -d' ' -f2)
# Start each mutant in that order once its jobs are free, letting a narrower one pass a wider one
# that does not fit yet
pending=("${order[@]}")
while ((${#pending[@]} > 0)); do
  still=()
  for id in "${pending[@]}"; do
    width=1
    [[ "${row_test[$id]}" == eqy ]] && width=$eqy_jobs
    if fits "$width"; then
      timed "$build/$id.cpu" run_mutant "$id" &
      running_width[$!]=$width
    else
      still+=("$id")
    fi
  done
  pending=("${still[@]}")
  ((${#pending[@]} > 0)) && sleep 2
done
wait

# Summarize: a survivor with a waiver counts as waived, a listed survivor as known, and every
# result other than killed, proved or survived as undecided
killed=0
survived=0
proved=0
waived=0
known_count=0
undecided=0
stale=()
attention=()
echo
printf '%-4s %-6s %-8s %-17s %-22s %s\n' id unit class operator test result
for id in "${ids[@]}"; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "no verdict")
  note=''
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    survived)
      if [[ -n "${known_survivor[$id]+set}" ]]; then
        known_count=$((known_count + 1))
        note=" (known survivor: ${known_survivor[$id]})"
      elif [[ "${row_waiver[$id]}" == - ]]; then
        survived=$((survived + 1))
        note=' (no waiver)'
      else
        waived=$((waived + 1))
        note=" (${row_waiver[$id]})"
        [[ "${row_waiver[$id]}" == waived:* ]] || note=" (waived: ${row_waiver[$id]})"
      fi
      ;;
    *)
      undecided=$((undecided + 1))
      note=" ($(cat "$build/$id/reason" 2>/dev/null || echo "no reason recorded"))"
      ;;
  esac
  if [[ -n "${known_survivor[$id]+set}" ]]; then
    case "$result" in
      killed | proved) stale+=("$id ($result)") ;;
      survived) ;;
      *) note=" (listed as a known survivor, but not decided)" ;;
    esac
  fi
  printf '%-4s %-6s %-8s %-17s %-22s %s\n' "$id" "${row_unit[$id]}" "${row_class[$id]}" \
    "${row_op[$id]}" "${row_test[$id]}/${row_seed[$id]}" "$result$note"
  if [[ "$result" != killed && "$result" != proved ]] &&
    ! [[ "$result" == survived && -n "${known_survivor[$id]+set}" ]]; then
    attention+=("mutant $id ${row_unit[$id]} ${row_test[$id]}/${row_seed[$id]}: $result$note")
  fi
done
echo
awk '/^[0-9.]+ [0-9.]+$/ { total += $1 + $2 }
  END { printf "mutants: processor time of the baselines and mutants run here %d s\n", total }' \
  "$build"/*.cpu 2>/dev/null
echo "mutants: ${#ids[@]} run, $killed killed, $survived survived, $proved proved equivalent," \
  "$waived waived, $known_count known survivors, $undecided undecided"
for entry in "${stale[@]}"; do
  echo "known survivor no longer survives: $entry; remove it from $survivor_list"
done
for line in "${attention[@]}"; do
  echo "$line"
done
unresolved=$((survived + undecided))

# Record the results in the status column
if ((record)) && [[ -n "$test_override" ]]; then
  echo "--record is ignored with --test"
elif ((record)); then
  for id in "${ids[@]}"; do
    result=$(cat "$build/$id/result" 2>/dev/null || echo "no verdict")
    awk -F'\t' -v OFS='\t' -v id="$id" -v result="$result" \
      '$1 == id { $11 = result } { print }' "$table" >"$build/table.tmp" &&
      cat "$build/table.tmp" >"$table"
  done
  echo "recorded results in $table"
fi

if ((unresolved > 0)); then
  echo "$unresolved mutant(s) survived without a waiver or a known-survivor line, or could not" \
    "be decided"
  exit 1
fi
if ((known_count > 0)); then
  echo "every selected mutant was killed, proved, waived or is a known survivor"
else
  echo "every selected mutant was killed, proved or waived"
fi
