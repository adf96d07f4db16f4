#!/usr/bin/env bash
# Top-level coverage

set -u -o pipefail

usage() {
  cat <<'END'
usage: dv/coverage/run_coverage.sh [-j JOBS] [-k NAME_REGEX] [--seeds first|all] [--all]
                                    [SUITE.tsv ...]
       dv/coverage/run_coverage.sh --from TEST_BUILD

Runs the rows of the top-level suites (dv/suites/top*.tsv) that CI runs in Verilator, and the unit
suites (dv/suites/dll.tsv, ing.tsv, voq.tsv, lib.tsv, unit_reset.tsv and formal_sim.tsv), or the
suites named, in Verilator with line, branch and covergroup coverage. It merges the coverage files
of every run with verilator_coverage and prints the lines and branches of each RTL unit against the
90% target, and every bin of every coverpoint and cross of dv/tb/kus_tb_cov.svh, hit or missed.
--all runs the rows that CI runs in the simulator only in Verilator as well, which adds the minimum
build and many long runs. --from runs nothing: it takes the coverage files that an earlier
'dv/run_tests.sh --coverage' wrote into TEST_BUILD (the CI test stage), one for each Verilator run
that the runner timed there.

Gaps listed in dv/coverage/known_gaps.txt are printed with their figures as known gaps.
Exit status: 0 when every unit and bin meets the target or misses it only by known gaps, 3 when a
gap is not known, and 1 when a run failed or a passing run wrote no coverage file, or the data
could not be merged or read.
Environment: COVERAGE_BUILD is the build folder (build/coverage), MODEL_CACHE the folder that keeps
the Verilator models between runs (build/models), and COVERAGE_TIMEOUT_SCALE multiplies the
wall-clock limit of every row (3).
END
}

cd "$(dirname "$0")/../.." || exit 1

jobs_max=$(nproc)
name_filter=''
seed_mode=first
all_rows=0
from=''
suites=()
while (($# > 0)); do
  case "$1" in
    -j)
      jobs_max=$2
      shift 2
      ;;
    -k)
      name_filter=$2
      shift 2
      ;;
    --seeds)
      seed_mode=$2
      shift 2
      ;;
    --all)
      all_rows=1
      shift
      ;;
    --from)
      from=$2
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
      suites+=("$1")
      shift
      ;;
  esac
done
if ((${#suites[@]} == 0)); then
  suites=(dv/suites/top*.tsv)
  for unit in dll ing voq lib unit_reset formal_sim; do
    suites+=("dv/suites/$unit.tsv")
  done
fi

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || {
    echo "coverage: $tool is not on PATH"
    exit 1
  }
done

build=${COVERAGE_BUILD:-build/coverage}
MODEL_CACHE=${MODEL_CACHE:-build/models}
rm -rf "$build"
mkdir -p "$build/suites"
data=()
lost=()
test_status=0

if [[ -n "$from" ]]; then
  # Take the coverage file of every Verilator run that the runner timed in the test build
  if [[ ! -d "$from/times" ]]; then
    echo "coverage: FAIL: $from holds no runs of dv/run_tests.sh"
    exit 1
  fi
  runs=0
  while read -r index; do
    read -r _seconds label <"$from/times/$index"
    [[ "$label" =~ ^([^ ]+)\ \[verilator\ seed\ ([0-9]+)\]$ ]] || continue
    runs=$((runs + 1))
    run=${BASH_REMATCH[1]}.s${BASH_REMATCH[2]}
    verdict=$(cat "$from/results/$index" 2>/dev/null || echo "no verdict")
    if [[ -s "$from/coverage/$run.dat" ]]; then
      data+=("$from/coverage/$run.dat")
    elif [[ "$verdict" == PASS ]]; then
      lost+=("$run")
    else
      echo "coverage: $run failed ($verdict) and wrote no coverage file; the test stage reports it"
    fi
  done < <(ls "$from/times" | sort -n)
  echo "coverage: ${#data[@]} of $runs Verilator runs in $from wrote a coverage file"
  if ((runs == 0)); then
    echo "coverage: FAIL: $from holds no Verilator run"
    exit 1
  fi
else
  # Copy the suites, with Verilator added to the simulator-only rows for --all, so that each test
  # counts once in Verilator. The wall-clock limit of each row is scaled, because the instrumented
  # models run slower; the cycle watchdog of each test still ends a hang.
  timeout_scale=${COVERAGE_TIMEOUT_SCALE:-3}
  for suite in "${suites[@]}"; do
    awk -F'\t' -v OFS='\t' -v all_rows="$all_rows" -v scale="$timeout_scale" '
      !/^#/ && NF >= 7 && $2 == "sim" && all_rows { $2 = "verilator" }
      !/^#/ && NF >= 7 && $7 ~ /^[0-9]+$/ { $7 = $7 * scale }
      { print }' "$suite" >"$build/suites/$(basename "$suite")"
  done

  # Run the tests; a failing test still leaves its coverage if it reached its end, and is listed
  echo "coverage: running ${#suites[@]} suite(s) in Verilator, models kept in $MODEL_CACHE"
  runner_args=(-j "$jobs_max" --sim verilator --seeds "$seed_mode" --coverage)
  [[ -n "$name_filter" ]] && runner_args+=(-k "$name_filter")
  MODEL_CACHE=$MODEL_CACHE TEST_BUILD=$build/test bash dv/run_tests.sh "${runner_args[@]}" \
    "$build"/suites/*.tsv | tee "$build/tests.log"
  test_status=${PIPESTATUS[0]}

  # Every run must have written its coverage file
  mapfile -t runs < <(sed -nE 's/^(pass|FAIL) +([^ ]+) \[verilator seed ([0-9]+)\].*/\2.s\3/p' \
    "$build/tests.log")
  if ((${#runs[@]} == 0)); then
    echo "coverage: FAIL: the runner reported no Verilator run"
    exit 1
  fi
  for run in "${runs[@]}"; do
    if [[ -s "$build/test/coverage/$run.dat" ]]; then
      data+=("$build/test/coverage/$run.dat")
    else
      lost+=("$run")
    fi
  done
  echo "coverage: ${#data[@]} of ${#runs[@]} runs wrote a coverage file"
fi

# Merge the runs and annotate the sources
if ((${#data[@]} > 0)); then
  echo "coverage: merging ${#data[@]} coverage files"
  if ! verilator_coverage --write "$build/merged.dat" "${data[@]}" >"$build/merge.log" 2>&1; then
    echo "coverage: FAIL: the merge failed, see $build/merge.log"
    exit 1
  fi
  if ! verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
    >"$build/annotate.log" 2>&1; then
    echo "coverage: FAIL: the annotation failed, see $build/annotate.log"
    exit 1
  fi
  python3 dv/coverage/summarize.py "$build/merged.dat" --covergroups dv/tb/kus_tb_cov.svh \
    --known dv/coverage/known_gaps.txt --runs "${#data[@]}" --missed "$build/missed.txt" |
    tee "$build/summary.txt"
  summary_status=${PIPESTATUS[0]}
else
  summary_status=1
fi

echo "coverage: summary in $build/summary.txt, annotated sources in $build/annotated, the lines" \
  "missed by each unit under the target in $build/missed.txt"
status=$summary_status
if ((${#lost[@]} > 0)); then
  echo "coverage: FAIL: ${#lost[@]} run(s) wrote no coverage file, so their coverage is missing:" \
    "${lost[*]}"
  status=1
fi
if ((test_status != 0)); then
  echo "coverage: FAIL: some tests failed or could not be built (see $build/tests.log)"
  status=1
fi
exit "$status"
