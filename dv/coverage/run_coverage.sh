#!/usr/bin/env bash
# Top-level coverage

set -u -o pipefail

usage() {
  cat <<'END'
usage: dv/coverage/run_coverage.sh [-j JOBS] [-k NAME_REGEX] [--seeds first|all] [--all]
                                    [SUITE.tsv ...]

Runs the rows of the top-level suites (dv/suites/top*.tsv) that CI runs in Verilator, and the unit
suites (dv/suites/dll.tsv, ing.tsv, voq.tsv, lib.tsv and unit_reset.tsv), or the suites named, in
Verilator with line, toggle and covergroup coverage. It merges the coverage files of every run
with verilator_coverage and prints a summary of line, branch and toggle coverage per RTL unit and
of every covergroup bin of dv/tb/kus_tb_cov.svh. --all runs the rows that CI runs in the simulator
only in Verilator as well, which adds the minimum build and many long runs.
Environment: COVERAGE_BUILD is the build folder (build/coverage).
END
}

cd "$(dirname "$0")/../.." || exit 1

jobs_max=$(nproc)
name_filter=''
seed_mode=first
all_rows=0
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
  for unit in dll ing voq lib unit_reset; do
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
rm -rf "$build"
mkdir -p "$build/suites"

# Copy the suites, with Verilator added to the simulator-only rows for --all, so that each test
# counts once in Verilator
for suite in "${suites[@]}"; do
  awk -F'\t' -v OFS='\t' -v all_rows="$all_rows" \
    '!/^#/ && NF >= 7 && $2 == "sim" && all_rows { $2 = "verilator" } { print }' \
    "$suite" >"$build/suites/$(basename "$suite")"
done

# Run the tests; a failing test still leaves its coverage, and is listed below
echo "coverage: running ${#suites[@]} suite(s) in Verilator"
runner_args=(-j "$jobs_max" --sim verilator --seeds "$seed_mode" --coverage)
[[ -n "$name_filter" ]] && runner_args+=(-k "$name_filter")
TEST_BUILD=$build/test bash dv/run_tests.sh "${runner_args[@]}" "$build"/suites/*.tsv \
  | tee "$build/tests.log"
test_status=${PIPESTATUS[0]}

shopt -s nullglob
data=("$build"/test/coverage/*.dat)
shopt -u nullglob
if ((${#data[@]} == 0)); then
  echo "coverage: no run wrote a coverage file"
  exit 1
fi

# Merge the runs and annotate the sources
echo "coverage: merging ${#data[@]} coverage files"
if ! verilator_coverage --write "$build/merged.dat" "${data[@]}" >"$build/merge.log" 2>&1; then
  echo "coverage: the merge failed, see $build/merge.log"
  exit 1
fi
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
  >"$build/annotate.log" 2>&1 || echo "coverage: annotation failed, see $build/annotate.log"

python3 dv/coverage/summarize.py "$build/merged.dat" --covergroups dv/tb/kus_tb_cov.svh \
  --runs "${#data[@]}" | tee "$build/summary.txt"
summary_status=${PIPESTATUS[0]}

echo "coverage: summary in $build/summary.txt, annotated sources in $build/annotated"
if ((test_status != 0)); then
  echo "coverage: some tests failed (see $build/tests.log); their coverage up to the failure is counted"
fi
exit "$summary_status"
