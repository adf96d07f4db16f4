#!/usr/bin/env bash
# Test runner

set -u -o pipefail

usage() {
  cat <<'END'
usage: dv/run_tests.sh [-j JOBS] [--jobs-file FILE] [-k NAME_REGEX] [--sim verilator|sim]
                        [--top-once verilator|sim] [--seeds first|all] [--coverage] [SUITE.tsv ...]

Runs every row of dv/suites/*.tsv, or of the suites named. A row holds tab-separated fields: name,
simulators (verilator, sim, both, or script for a row whose file list field names a script that
runs the test itself), file list, top, seeds (comma-separated, from 1), plusargs ('-'
for none), timeout in seconds, and optionally the modules (comma-separated) that the simulator
starts from random values. Verilator starts every variable from a random value. A run passes when it
exits with status 0 and its last TEST PASSED or TEST FAILED line reads TEST PASSED. Tests named in
dv/known_failures.txt still run, and do not fail the whole run. The summary at the end gives the
wall time, the ten longest runs, their run time summed, and the processor time (user and system)
of the runs and of the Verilator model builds.

--jobs-file names a file whose number, read again before each start, replaces -j once it holds
one, so that a caller can give the runner more cores as other work ends.

--top-once runs a row of the top-level testbench (tb_kus_top) that names both simulators in the
simulator given only. CI runs those rows in Verilator alone to stay within its time; every other
row, and every row of make test and make regress, runs in each simulator it names.

--seeds first runs each row with its first seed only (the CI set), and --seeds all (the default)
with every seed. --coverage builds the Verilator models with line, branch and covergroup coverage,
writes one coverage file a run into the build folder's coverage/, and multiplies the wall-clock limit
of each Verilator run by COVERAGE_TIMEOUT_SCALE (2), because the instrumented models run slower.

Environment: TEST_BUILD is the build folder (build/test), VERILATOR_FLAGS adds Verilator options,
VERILATOR_OPT is the C++ optimization level of the Verilator models (-O1), VERILATOR_OPT_SLOW that
of their code that runs once at the start (-O0), TEST_SERIAL_BUILDS, when set, builds one
Verilator model at a time, and MODEL_CACHE names a folder that keeps the models between runs
(dv/build_model.sh), so that a model whose sources and options are unchanged is not built again.
END
}

cd "$(dirname "$0")/.." || exit 1

jobs_max=$(nproc)
jobs_file=''
name_filter=''
sim_filter=''
seed_mode=all
top_once=''
coverage=0
# A run log is cut at 64 MB, which ends the run, so that a run that prints without end cannot
# fill the disk; the longest passing log is under 1 MB
log_limit=67108864
suites=()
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
    -k)
      name_filter=$2
      shift 2
      ;;
    --sim)
      sim_filter=$2
      shift 2
      ;;
    --seeds)
      seed_mode=$2
      shift 2
      ;;
    --top-once)
      top_once=$2
      shift 2
      ;;
    --coverage)
      coverage=1
      shift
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
      suites+=("$1")
      shift
      ;;
  esac
done
if [[ -n "$top_once" && "$top_once" != verilator && "$top_once" != sim ]]; then
  usage
  exit 2
fi
if [[ "$seed_mode" != first && "$seed_mode" != all ]]; then
  usage
  exit 2
fi
if ((${#suites[@]} == 0)); then
  shopt -s nullglob
  suites=(dv/suites/*.tsv)
  shopt -u nullglob
fi

build=${TEST_BUILD:-build/test}
logs=$build/logs
rm -rf "$build"
mkdir -p "$logs" "$build/results" "$build/times" "$build/cpu"

# Split the generated functions at 2,000 statements, which halves the largest function of the top
# level, and compile the files in 48 groups. Every compile loads the model's precompiled header
# (140 MB for the top level) first, so grouping saves that load for most of several hundred files.
VERILATOR_OPTIONS="--x-assign unique --x-initial unique"
VERILATOR_OPTIONS+=" --output-split 20000 --output-split-cfuncs 2000 --output-groups 48"

# Compile the C++ that runs every cycle and the Verilator library at VERILATOR_OPT, and the code that
# runs once at the start at VERILATOR_OPT_SLOW
VERILATOR_OPT=${VERILATOR_OPT:--O1}
VERILATOR_OPT_SLOW=${VERILATOR_OPT_SLOW:--O0}
VERILATOR_OPTIONS+=" -MAKEFLAGS OPT_FAST=$VERILATOR_OPT -MAKEFLAGS OPT_GLOBAL=$VERILATOR_OPT"
VERILATOR_OPTIONS+=" -MAKEFLAGS OPT_SLOW=$VERILATOR_OPT_SLOW"
if ((coverage)); then
  VERILATOR_OPTIONS+=" --coverage-line --coverage-user"
  mkdir -p "$build/coverage"
fi

suite_errors=0

# Read the known failures. A test listed twice keeps its last line, and is named so that the list
# can be cleaned.
declare -A known
if [[ -f dv/known_failures.txt ]]; then
  while IFS=$'\t' read -r known_name known_reason; do
    [[ -z "$known_name" || "$known_name" == \#* ]] && continue
    if [[ -n "${known[$known_name]+set}" ]]; then
      echo "warning: dv/known_failures.txt lists $known_name more than once; its last line counts"
    fi
    known[$known_name]=${known_reason:-no reason given}
  done <dv/known_failures.txt
fi

# Read the suites into one list of runs
run_name=()
run_sim=()
run_seed=()
run_list=()
run_top=()
run_plusargs=()
run_timeout=()
run_start=()
run_build=()
declare -A build_list build_top build_sim seen_name

for suite in "${suites[@]}"; do
  if [[ ! -f "$suite" ]]; then
    echo "ERROR: suite $suite not found"
    suite_errors=$((suite_errors + 1))
    continue
  fi
  line_number=0
  while IFS=$'\x1f' read -r name sims list top seeds plusargs timeout start extra; do
    line_number=$((line_number + 1))
    [[ -z "$name" || "$name" == \#* ]] && continue
    where="$suite:$line_number"
    if [[ -n "$extra" || -z "$timeout" ]]; then
      echo "ERROR: $where: expected 7 or 8 tab-separated fields"
      suite_errors=$((suite_errors + 1))
      continue
    fi
    if [[ ! -f "$list" ]]; then
      echo "ERROR: $where: file list $list not found"
      suite_errors=$((suite_errors + 1))
      continue
    fi
    if ! [[ "$seeds" =~ ^[1-9][0-9]*(,[1-9][0-9]*)*$ && "$timeout" =~ ^[1-9][0-9]*$ ]]; then
      echo "ERROR: $where: seeds must be positive integers and the timeout a number of seconds"
      suite_errors=$((suite_errors + 1))
      continue
    fi
    case "$sims" in
      verilator | sim | script) sim_names=("$sims") ;;
      both)
        sim_names=(verilator sim)
        [[ -n "$top_once" && "$top" == tb_kus_top ]] && sim_names=("$top_once")
        ;;
      *)
        echo "ERROR: $where: simulators must be verilator, sim, both or script, not '$sims'"
        suite_errors=$((suite_errors + 1))
        continue
        ;;
    esac
    if [[ -n "${seen_name[$name]+set}" ]]; then
      echo "ERROR: $where: test $name is also defined at ${seen_name[$name]}"
      suite_errors=$((suite_errors + 1))
      continue
    fi
    seen_name[$name]=$where
    [[ "$plusargs" == "-" ]] && plusargs=''
    [[ "$start" == "-" ]] && start=''
    if [[ -n "$name_filter" && ! "$name" =~ $name_filter ]]; then
      continue
    fi
    for sim in "${sim_names[@]}"; do
      [[ -n "$sim_filter" && "$sim" != "$sim_filter" ]] && continue
      key=$sim-$top-$(printf '%s|%s' "$list" "$top" | md5sum | cut -c1-8)
      build_list[$key]=$list
      build_top[$key]=$top
      build_sim[$key]=$sim
      IFS=, read -r -a seed_list <<<"$seeds"
      [[ "$seed_mode" == first ]] && seed_list=("${seed_list[0]}")
      for seed in "${seed_list[@]}"; do
        run_name+=("$name")
        run_sim+=("$sim")
        run_seed+=("$seed")
        run_list+=("$list")
        run_top+=("$top")
        run_plusargs+=("$plusargs")
        if ((coverage)) && [[ "$sim" == verilator ]]; then
          run_timeout+=("$((timeout * ${COVERAGE_TIMEOUT_SCALE:-2}))")
        else
          run_timeout+=("$timeout")
        fi
        run_start+=("$start")
        run_build+=("$key")
      done
    done
  done < <(awk -F'\t' -v OFS=$'\x1f' '{ $1 = $1; print }' "$suite")
done

total=${#run_name[@]}
echo "Running $total test runs from ${#suites[@]} suite(s) with up to $jobs_max jobs ($seed_mode seeds)"

# Write a make rule that builds one Verilator model. The builds share one make job server, so a
# large model's files compile on every core of the builder while small models finish beside it;
# each Verilator call joins that job server because it is given no job count of its own.
verilator_rule() {
  local key=$1 dir=$build/verilator/$1 log=$logs/build-$1.log waivers=''
  [[ -f rtl/lint_waivers.vlt ]] && waivers=rtl/lint_waivers.vlt
  printf '%s:\n' "$key"
  printf '\t+@start=$$(date +%%s); '
  printf 'if bash dv/build_model.sh %s %s %s --binary --assert --timing --timescale 1ns/1ps ' \
    "$dir" "${build_list[$key]}" "${build_top[$key]}"
  printf '%s %s %s >%s 2>&1; ' "$VERILATOR_OPTIONS" "${VERILATOR_FLAGS:-}" "$waivers" "$log"
  printf 'then touch %s/built; ' "$dir"
  printf 'how=built; grep -q "^model: reused" %s && how=reused; ' "$log"
  printf 'echo "$$how   %s for verilator in $$(($$(date +%%s) - start)) s"; ' "${build_top[$key]}"
  printf 'else echo "FAILED  build of %s for verilator, see %s"; mkdir -p %s; touch %s/failed; fi\n' \
    "${build_top[$key]}" "$log" "$dir" "$dir"
}

# Judge one run from its exit status and log, and write its verdict and time
judge() {
  local i=$1 status=$2 seconds=$3 log=$4 label verdict last
  label="${run_name[$i]} [${run_sim[$i]} seed ${run_seed[$i]}]"
  last=$(grep -E '^TEST (PASSED|FAILED)' "$log" 2>/dev/null | tail -n 1)
  if [[ "$status" == timeout ]] || ((seconds > run_timeout[i])); then
    verdict="timed out (limit ${run_timeout[$i]} s)"
  elif [[ ! "$status" =~ ^[0-9]+$ ]]; then
    verdict="no result: $status"
  elif ((status != 0)); then
    verdict="exit status $status"
  elif [[ -z "$last" ]]; then
    verdict="no TEST PASSED or TEST FAILED line"
  elif [[ "$last" != "TEST PASSED"* ]]; then
    verdict="$last"
  else
    verdict=PASS
  fi
  echo "$verdict" >"$build/results/$i"
  echo "$seconds $label" >"$build/times/$i"
  if [[ "$verdict" == PASS ]]; then
    echo "pass    $label $seconds s"
  else
    echo "FAIL    $label $verdict after $seconds s, see $log"
  fi
}

# Run one Verilator or script test
run_test() {
  local i=$1 name=${run_name[$1]} sim=${run_sim[$1]} seed=${run_seed[$1]} key=${run_build[$1]}
  local log=$logs/${run_name[$1]}.${run_sim[$1]}.s${run_seed[$1]}.log
  local start_time=$SECONDS status plusargs=()
  read -r -a plusargs <<<"${run_plusargs[$i]}"
  if ((coverage)) && [[ "$sim" == verilator ]]; then
    plusargs+=("+verilator+coverage+file+$build/coverage/$name.s$seed.dat")
  fi
  if [[ "$sim" == verilator ]]; then
    if [[ ! -f "$build/verilator/$key/built" ]]; then
      echo "build failed, see $logs/build-$key.log" >"$log"
      judge "$i" "build failed" 0 "$log"
      return
    fi
    timeout --kill-after=10 "${run_timeout[$i]}" "$build/verilator/$key/sim" \
      "+verilator+seed+$seed" +verilator+rand+reset+2 "+seed=$seed" "${plusargs[@]}" \
      2>&1 </dev/null | head -c "$log_limit" >"$log"
    status=${PIPESTATUS[0]}
  else
    timeout --kill-after=10 "${run_timeout[$i]}" bash "${run_list[$i]}" "${plusargs[@]}" \
      2>&1 </dev/null | head -c "$log_limit" >"$log"
    status=${PIPESTATUS[0]}
  fi
  if (($(stat -c %s "$log") >= log_limit)); then
    printf '\n[run_tests: log cut at %d bytes, which ends the run]\n' "$log_limit" >>"$log"
  fi
  ((status == 124 || status == 137)) && status=timeout
  judge "$i" "$status" "$((SECONDS - start_time))" "$log"
}

# Run the simulator rows of one image and seed from one compiled image, longest first
run_batch() {
  local batch=$1 dir=$build/sim/$1 row=0 i result status seconds log names
  local -a members
  read -r -a members <<<"${batch_runs[$batch]}"
  mkdir -p "$dir"
  for i in "${members[@]}"; do
    printf '%s\t%s\t+seed=%s %s\n' "${run_seed[$i]}" "${run_start[$i]:--}" "${run_seed[$i]}" \
      "${run_plusargs[$i]}"
  done >"$dir/rows.tsv"

  # Name the batch as it starts, since its rows are reported only when it ends
  names=()
  for i in "${members[@]}"; do
    names+=("${run_name[$i]}")
  done
  echo "start   simulator batch ${run_top[${members[0]}]} (${run_list[${members[0]}]}, seed" \
    "${run_seed[${members[0]}]}), ${#members[@]} row(s) ${batch_width[$batch]} at a time," \
    "limit ${batch_timeout[$batch]} s: ${names[*]}"
  bash tools/sim_batch.sh "${run_list[${members[0]}]}" "${run_top[${members[0]}]}" "$dir" \
    "${batch_width[$batch]}" "${batch_timeout[$batch]}" "$dir/rows.tsv" >"$dir/hook.log" 2>&1
  for i in "${members[@]}"; do
    log=$logs/${run_name[$i]}.sim.s${run_seed[$i]}.log
    mv "$dir/row-$row.log" "$log" 2>/dev/null || cp "$dir/hook.log" "$log"
    read -r status seconds <"$dir/row-$row.result" 2>/dev/null || status='missing result'
    case "$status" in
      exit) read -r _ status seconds <"$dir/row-$row.result" ;;
      timeout) seconds=${batch_timeout[$batch]} ;;
      *)
        status="the simulator batch left no result for this row, see $dir/hook.log"
        seconds=0
        ;;
    esac
    judge "$i" "$status" "${seconds:-0}" "$log"
    row=$((row + 1))
  done
}

# Group the simulator runs by image, seed and random start, since the simulator compiles once for a batch
# of runs that share those, and let the Verilator and script runs stand alone. A task's cost is the
# sum of its runs' timeouts, which stands in for their run times.
declare -A group_runs=() batch_runs=() batch_width=() batch_timeout=()
task_kind=()
task_id=()
task_cost=()
for ((i = 0; i < total; i++)); do
  if [[ "${run_sim[$i]}" == sim ]]; then
    group=${run_build[$i]}-s${run_seed[$i]}-$(printf '%s' "${run_start[$i]}" | md5sum | cut -c1-6)
    group_runs[$group]+="$i "
  else
    task_kind+=(run)
    task_id+=("$i")
    task_cost+=("${run_timeout[$i]}")
  fi
done

# Split each group, longest row first, into batches of TEST_BATCH_ROWS rows (4) that run two at a
# time. Small batches keep every job busy to the end, and still compile once for several rows.
batch_rows=${TEST_BATCH_ROWS:-4}
for group in "${!group_runs[@]}"; do
  mapfile -t members < <(for i in ${group_runs[$group]}; do
    echo "${run_timeout[$i]} $i"
  done | sort -k1,1nr -k2,2n | cut -d' ' -f2)
  for ((first = 0; first < ${#members[@]}; first += batch_rows)); do
    batch=$group-$first
    batch_runs[$batch]="${members[*]:first:batch_rows}"
    cost=0
    count=0
    for i in ${batch_runs[$batch]}; do
      cost=$((cost + run_timeout[i]))
      count=$((count + 1))
      if ((run_timeout[i] > ${batch_timeout[$batch]:-0})); then
        batch_timeout[$batch]=${run_timeout[$i]}
      fi
    done
    width=$(((count + 1) / 2))
    ((width > jobs_max)) && width=$jobs_max
    batch_width[$batch]=$width
    task_kind+=(batch)
    task_id+=("$batch")
    task_cost+=("$(((cost + width - 1) / width))")
  done
done

# Order the tasks by their expected length, longest first
mapfile -t task_order < <(for ((t = 0; t < ${#task_kind[@]}; t++)); do
  echo "${task_cost[$t]} $t"
done | sort -k1,1nr -k2,2n | cut -d' ' -f2)

# Run one task and record the processor time, user and system, of the task and its children, so
# that the summary can give the processor budget of the stage as well as its wall time
timed_task() {
  local t=$1 TIMEFORMAT='%U %S'
  shift
  { time "$@" 2>&3; } 3>&2 2>"$build/cpu/task-$t"
}

# Build the Verilator models in the background on half of the jobs, largest first (by runs), so
# that the simulator batches run on the other half. With TEST_SERIAL_BUILDS set, each build waits
# for the one before, so that only one large model compiles at a time.
verilator_keys=()
declare -A build_runs
for ((i = 0; i < total; i++)); do
  build_runs[${run_build[$i]}]=$((${build_runs[${run_build[$i]}]:-0} + 1))
done
for key in "${!build_list[@]}"; do
  [[ "${build_sim[$key]}" == verilator ]] && verilator_keys+=("$key")
done
builder=''
builder_width=0
if ((${#verilator_keys[@]} > 0)); then
  mkdir -p "$build/verilator"
  mapfile -t verilator_keys < <(for key in "${verilator_keys[@]}"; do
    echo "${build_runs[$key]} $key"
  done | sort -k1,1nr -k2 | cut -d' ' -f2)
  {
    printf 'all: %s\n\n' "${verilator_keys[*]}"
    previous=''
    for key in "${verilator_keys[@]}"; do
      if [[ -n "${TEST_SERIAL_BUILDS:-}" && -n "$previous" ]]; then
        printf '%s: | %s\n' "$key" "$previous"
      fi
      verilator_rule "$key"
      previous=$key
    done
  } >"$build/verilator/builds.mk"
  builder_width=$(((jobs_max + 1) / 2))
  echo "Building ${#verilator_keys[@]} Verilator model(s) with up to $builder_width compile jobs"
  timed_task builds make -s -k -j "$builder_width" -f "$build/verilator/builds.mk" </dev/null &
  builder=$!
fi

# Start tasks while jobs are free, longest first. The builder takes half of the jobs while it runs,
# and a Verilator run waits for its model.
declare -A running_width=()
used=$builder_width
waiting=("${task_order[@]}")
echo "Scheduling ${#task_order[@]} task(s): ${#batch_runs[@]} simulator" \
  "batch(es) and $((${#task_order[@]} - ${#batch_runs[@]})) single runs"
while ((${#waiting[@]} > 0 || ${#running_width[@]} > 0)); do
  for pid in "${!running_width[@]}"; do
    if ! kill -0 "$pid" 2>/dev/null; then
      wait "$pid"
      used=$((used - running_width[$pid]))
      unset "running_width[$pid]"
    fi
  done
  if [[ -n "$builder" ]] && ! kill -0 "$builder" 2>/dev/null; then
    wait "$builder"
    builder=''
    used=$((used - builder_width))
  fi
  jobs_now=$jobs_max
  if [[ -n "$jobs_file" ]] && read -r count <"$jobs_file" 2>/dev/null &&
    [[ "$count" =~ ^[1-9][0-9]*$ ]]; then
    jobs_now=$count
  fi
  still=()
  for t in "${waiting[@]}"; do
    width=1
    [[ "${task_kind[$t]}" == batch ]] && width=${batch_width[${task_id[$t]}]}
    ready=1
    if [[ "${task_kind[$t]}" == run && "${run_sim[${task_id[$t]}]}" == verilator ]]; then
      key=${run_build[${task_id[$t]}]}
      if [[ ! -f "$build/verilator/$key/built" && ! -f "$build/verilator/$key/failed" &&
        -n "$builder" ]]; then
        ready=0
      fi
    fi
    if ((ready && (used + width <= jobs_now || used == 0))); then
      if [[ "${task_kind[$t]}" == batch ]]; then
        timed_task "$t" run_batch "${task_id[$t]}" &
      else
        timed_task "$t" run_test "${task_id[$t]}" &
      fi
      running_width[$!]=$width
      used=$((used + width))
    else
      still+=("$t")
    fi
  done
  waiting=("${still[@]}")
  sleep 1
done

# Summarize the time spent
echo
echo "Wall time ${SECONDS} s; the ten longest runs (s):"
cat "$build"/times/* 2>/dev/null | sort -k1,1nr | head -n 10 | sed 's/^/  /'
awk '{ total += $1 } END { printf "Run time summed over all runs: %d s\n", total }' \
  "$build"/times/* 2>/dev/null
awk '/^[0-9.]+ [0-9.]+$/ { total += $1 + $2 }
  END { printf "Processor time of the runs: %d s\n", total }' "$build"/cpu/task-[0-9]* 2>/dev/null
if [[ -f "$build/cpu/task-builds" ]]; then
  awk '/^[0-9.]+ [0-9.]+$/ { total += $1 + $2 }
    END { printf "Processor time of the Verilator model builds: %d s\n", total }' "$build/cpu/task-builds"
fi

# Summarize the verdicts
passed=0
failed=0
known_failing=0
known_passing=0
failures=()
for ((i = 0; i < total; i++)); do
  label="${run_name[$i]} [${run_sim[$i]} seed ${run_seed[$i]}]"
  verdict=$(cat "$build/results/$i" 2>/dev/null || echo "no verdict written")
  if [[ -n "${known[${run_name[$i]}]+set}" ]]; then
    if [[ "$verdict" == PASS ]]; then
      known_passing=$((known_passing + 1))
      failures+=("known failure now passes: $label")
    else
      known_failing=$((known_failing + 1))
      failures+=("known failure: $label: $verdict (${known[${run_name[$i]}]})")
    fi
  elif [[ "$verdict" == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("FAILED: $label: $verdict")
  fi
done

echo
for line in "${failures[@]}"; do
  echo "$line"
done
if ((suite_errors > 0)); then
  echo "$suite_errors suite row(s) could not be read; they count as failures"
  failed=$((failed + suite_errors))
fi
if ((total == 0)); then
  echo "No test ran; this counts as a failure"
  failed=$((failed + 1))
fi
echo "known failures: $known_failing failing, $known_passing passing"
echo "$passed passed, $failed failed"
((failed == 0))
