#!/usr/bin/env bash
# Gate-level run of the top-level testbench
#
# usage: tools/gates.sh OUT_DIR NETLIST TEST SEED WATCHDOG
#
# Runs tb_kus_top with +define+KUS_TB_GATES on NETLIST (kus_top synthesized at the default
# build's parameters), the ASAP7 cell models of $FLOW_HOME without their specify blocks and the
# macro models of rtl/lib/macros, in Poppy's four states, so every register and RAM word starts
# unknown. The testbench checks that the control outputs are known on every cycle after the reset.
# The run passes only with exit 0, 'TEST PASSED TEST' and a gate check line that counts cycles and
# no unknown output. Run time and peak memory go to OUT_DIR/result.
set -u

if [[ $# -ne 5 ]]; then
  echo "usage: $0 OUT_DIR NETLIST TEST SEED WATCHDOG" >&2
  exit 2
fi
out=$1
netlist=$2
test_name=$3
seed=$4
watchdog=$5
root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
mkdir -p "$out"
rm -f "$out/result"

fail() {
  echo "FAIL $*" >"$out/result"
  echo "gates: FAILED: $*"
  exit 1
}
[[ -f $netlist ]] || fail "no netlist $netlist"
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")

# List the packages of the RTL, the macro models, the cells, the netlist and the testbench
expand_list() {
  local line
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    read -r -a words <<<"$line"
    [[ ${#words[@]} -eq 0 ]] && continue
    if [[ ${words[0]} == -f ]]; then
      expand_list "${words[1]}"
    else
      echo "${words[0]}"
    fi
  done <"$root/$1"
}
{
  expand_list rtl/kus.f | grep -E '_pkg\.sv$|^rtl/lib/macros/' | sed "s|^|$root/|"
  for file in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v; do
    echo "$file"
  done
  echo "$netlist"
  echo "+incdir+$root/dv/tb"
  expand_list dv/tb/tb.f | grep -vE '^[-+]|^rtl/' | sed "s|^|$root/|"
} >"$out/files.f"

echo "gates: $test_name seed $seed on $netlist"
start=$SECONDS
(cd "$out" && /usr/bin/time -f '%M' -o time.txt poppy sim -f files.f --top tb_kus_top \
  --seed "$seed" --timescale 1ns/1ps -nospecify +define+KUS_TB_GATES --stop-after-errors 100 \
  "+test=$test_name" "+watchdog=$watchdog" "+seed=$seed") >"$out/sim.log" 2>&1
status=$?
seconds=$((SECONDS - start))
memory=$(($(tail -n 1 "$out/time.txt" 2>/dev/null || echo 0) / 1024))
echo "gates: exit $status in $seconds s, $memory MB"

# Read the results
check=$(grep -m 1 '^gate check:' "$out/sim.log")
echo "gates: ${check:-no gate check line}"
grep -m 20 -E 'unknown after reset|Error|TEST (PASSED|FAILED)' "$out/sim.log" | sed 's/^/gates:   /'
if [[ $status -ne 0 ]]; then
  fail "exit $status after $seconds s, see $out/sim.log"
fi
grep -q "^TEST PASSED $test_name\$" "$out/sim.log" || fail "no TEST PASSED line, see $out/sim.log"
[[ $check =~ checked\ on\ ([0-9]+)\ cycles\ after\ reset,\ 0\ unknown ]] \
  && [[ ${BASH_REMATCH[1]} -gt 0 ]] || fail "control outputs unknown or not checked, see $out/sim.log"
echo "pass $seconds $memory" >"$out/result"
echo "gates: $test_name pass in $seconds s, $memory MB"
