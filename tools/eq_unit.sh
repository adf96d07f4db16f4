#!/usr/bin/env bash
# Equivalence of one unit's netlist with its RTL
#
# usage: tools/eq_unit.sh [--boxes "UNIT ..."] [--hints DIR] [--wrapper FILE] OUT_DIR
#          UNIT[:NAME=VALUE,...] NETLIST
#
# gatesyn writes the reference of UNIT from the RTL at the given parameters, with the units of
# --boxes (but UNIT) as black boxes and the RAM macros as cells of their Liberty files, and eqcheck
# proves NETLIST, with the parent wrapper of --wrapper on top of it where the layout cut the
# children out, equal to it. --hints names the stages folder of the unit's synthesis. Settings
# come from the environment: EQ_FILE_LIST, EQ_LIBS (cell and macro Liberty files), EQ_MODEL_DIR
# (macro models, not read), EQ_BUDGET (seconds, 3600 by default) and EQ_THREADS (2). The result
# goes to OUT_DIR/result as 'pass SECONDS MB' or 'FAIL REASON', and the exit status is 0 only
# where eqcheck itself exits 0.
set -u

boxes=''
hints=''
wrapper=''
while [[ $# -gt 0 && $1 == --* ]]; do
  case $1 in
    --boxes) boxes=$2 ;;
    --hints) hints=$2 ;;
    --wrapper) wrapper=$2 ;;
    *) echo "eq: unknown option $1" >&2; exit 2 ;;
  esac
  shift 2
done
if [[ $# -ne 3 ]]; then
  echo "usage: $0 [--boxes LIST] [--hints DIR] [--wrapper FILE] OUT_DIR UNIT[:PARAMS] NETLIST" >&2
  exit 2
fi
entry=$2
netlist=$3
unit=${entry%%:*}
params=''
[[ $entry == *:* ]] && params=${entry#*:}
root=$(cd "$(dirname "$0")/.." && pwd -P)
file_list=${EQ_FILE_LIST:?EQ_FILE_LIST is not set}
libs=${EQ_LIBS:?EQ_LIBS is not set}
model_dir=${EQ_MODEL_DIR:-none}
budget=${EQ_BUDGET:-3600}
threads=${EQ_THREADS:-2}

# Start from an empty folder by its real path, because eqcheck refuses symbolic links
mkdir -p "$1"
out=$(cd "$1" && pwd -P)
rm -rf "$out/in" "$out/result" "$out/job.yaml" "$out/report.json" "$out/eqcheck.log"
mkdir -p "$out/in"

fail() {
  echo "FAIL $*" >"$out/result"
  echo "eq: $unit FAILED: $*"
  exit 1
}

echo "eq: $unit${params:+ ($params)} against $netlist${wrapper:+ under $wrapper}"
for file in "$netlist" $wrapper $hints; do
  [[ -e $file ]] || fail "missing $file"
done

# List the RTL files with whole paths, without the macro models
expand_list() {
  local line
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r -a words <<<"$line"
    [[ ${#words[@]} -eq 0 ]] && continue
    if [[ ${words[0]} == -f ]]; then
      expand_list "${words[1]}"
    elif [[ $(dirname "${words[0]}") != "$model_dir" ]]; then
      echo "$root/${words[0]}"
    fi
  done <"$root/$1"
}
expand_list "$file_list" >"$out/in/files.f" || fail "cannot read $file_list"

# Write the reference, and a second one whose boxes file names the parameters of each black box
ref_args=(--top "$unit" --ignore-assertions)
for setting in ${params//,/ }; do
  ref_args+=(-G "$setting")
done
for lib in $libs; do
  ref_args+=(--lib "$lib")
done
for box in $boxes; do
  box=${box%%:*}
  [[ $box != "$unit" ]] && ref_args+=(--blackbox "$box")
done
start=$SECONDS
(cd "$out" && gatesyn ref "${ref_args[@]}" --findings in/ref.findings -o in/ref.v -f in/files.f) \
  >"$out/ref.log" 2>&1 || fail "no reference, see $out/ref.log"
mkdir -p "$out/values"
(cd "$out" && gatesyn ref "${ref_args[@]}" --boxes-by-parameters -o values/ref.v -f in/files.f) \
  >"$out/values/ref.log" 2>&1 || fail "no reference by parameters, see $out/values/ref.log"
echo "eq: $unit reference written in $((SECONDS - start)) s"

# Copy the netlists without cells that connect to nothing, such as taps and fillers. An instance
# of a black box with parameters takes the name of the box in the reference: the box's own where it
# has one set of values, which the instance must carry, and box__hash where it has several. An
# instance with other values keeps them, and eqcheck refuses it (exit 3).
copy_netlist() {
  python3 - "$1" "$2" "$out/in/ref.v.boxes" "$out/values/ref.v.boxes" <<'EOF'
import re
import sys

source, target, boxes, values = sys.argv[1:5]
text = open(source).read()
empty = re.compile(r"^\s*(?!module\b|macromodule\b)(\\\S+|[A-Za-z_][\w$]*)\s+"
                   r"(\\\S+\s|[A-Za-z_][\w$\[\]]*)\s*\(\s*\)\s*;\s*$", re.M)
dropped = {}
def drop(match):
    dropped[match.group(1)] = dropped.get(match.group(1), 0) + 1
    return ""
text = empty.sub(drop, text)
for cell, count in sorted(dropped.items()):
    print(f"eq:   dropped {count} unconnected {cell}")

names = set(re.findall(r"^module\s+([\w$]+)", open(boxes).read(), re.M))
variants = {}
for hashed, instance in re.findall(r"^// (\S+): (.*)$", open(values).read(), re.M):
    box = instance.split("#")[0].strip()
    variants[re.sub(r"\s+", "", instance)] = hashed if hashed in names else box
renamed = {}
def rename(match):
    key = re.sub(r"\s+", "", match.group(2) + match.group(3))
    name = variants.get(key)
    if name not in names:
        return match.group(0)
    renamed[name] = renamed.get(name, 0) + 1
    return match.group(1) + name + " "
text = re.sub(r"^(\s*)([A-Za-z_][\w$]*)\s*(#\s*\((?:[^()]|\([^()]*\))*\))\s*", rename, text,
              flags=re.M)
for name, count in sorted(renamed.items()):
    print(f"eq:   {count} instance(s) of the box {name}, parameters as in the reference")
open(target, "w").write(text)
EOF
}
copy_netlist "$netlist" "$out/in/net.v" || fail "cannot copy $netlist"
candidate="['in/net.v', 'in/ref.v.boxes']"

# Flatten a wrapper with the netlist under it, and take the cut instance's name off the names
# inside it, because the stages of the synthesis name the registers without it and eqcheck finds
# no relation between the registers otherwise
if [[ -n $wrapper ]]; then
  copy_netlist "$wrapper" "$out/in/wrapper.v" || fail "cannot copy $wrapper"
  {
    for lib in $libs; do
      echo "read_liberty -lib $lib"
    done
    echo "read_verilog -lib in/ref.v.boxes"
    echo "read_verilog in/wrapper.v in/net.v"
    echo "hierarchy -check -top $unit"
    echo "flatten -noscopeinfo"
    echo "opt_clean -purge"
    echo "write_verilog -noattr -noexpr flat.v"
  } >"$out/flatten.ys"
  (cd "$out" && yosys -q -l flatten.log flatten.ys) >/dev/null 2>&1 \
    || fail "cannot flatten the wrapper, see $out/flatten.log"
  python3 - "$out/in/net.v" "$out/in/wrapper.v" "$out/flat.v" "$out/in/flat.v" <<'EOF' \
    || fail "cannot rename the flat netlist"
import re
import sys

netlist, wrapper, flat, target = sys.argv[1:5]
modules = re.findall(r"^\s*module\s+(\S+?)\s*[(;#]", open(netlist).read(), re.M)
text = open(wrapper).read()
instances = []
for module in modules:
    instances += re.findall(r"^\s*" + re.escape(module) + r"\s+(?:#\s*\(.*?\)\s*)?(\S+)\s*\(",
                            text, re.M | re.S)
if len(instances) != 1:
    sys.exit(f"eq: the wrapper holds {len(instances)} instances of {', '.join(modules)}, not one")
prefix = "\\" + instances[0] + "."
text = open(flat).read()
names = set(re.findall(r"\\(\S+)", text)) | set(re.findall(r"(?<![\\\w$.])([A-Za-z_][\w$]*)", text))
clashes = [name[len(prefix) - 1:] for name in names
           if name.startswith(prefix[1:]) and name[len(prefix) - 1:] in names]
if clashes:
    sys.exit(f"eq: names inside {instances[0]} clash with names around it: {clashes[:5]}")
open(target, "w").write(text.replace(prefix, "\\"))
print(f"eq:   flattened {instances[0]} into the wrapper")
EOF
  candidate="['in/flat.v', 'in/ref.v.boxes']"
fi
hint_line=''

# Copy the stages of the synthesis, which guide the search
if [[ -n $hints ]]; then
  cp -r "$hints" "$out/in/stages" || fail "cannot copy $hints"
  hint_line="hints: ['in/stages']"
fi

# Write the job, with x of the reference free or a don't-care, and with or without the reset
lib_list=''
for lib in $libs; do
  lib_list+="'$lib', "
done
golden_x=free
reset_line=''
write_job() {
  cat >"$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - $candidate
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
$hint_line
$reset_line
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $budget
threads: $threads
EOF
}

# Prove, keeping the files of each try, and pass only on exit 0
tries=0
prove() {
  tries=$((tries + 1))
  write_job
  terms="golden_x $golden_x${reset_line:+, from the reset}"
  echo "eq: $unit proving with $terms, budget $budget s"
  start=$SECONDS
  (cd "$out" && /usr/bin/time -f '%M' -o time.txt eqcheck --config job.yaml) >"$out/eqcheck.out" 2>&1
  status=$?
  seconds=$((SECONDS - start))
  memory=$(($(tail -n 1 "$out/time.txt" 2>/dev/null || echo 0) / 1024))
  verdict=$(grep -o 'Verdict: .*' "$out/eqcheck.out" | tail -n 1)
  echo "eq: $unit exit $status in $seconds s, $memory MB"
  for file in job.yaml report.json eqcheck.out eqcheck.log; do
    [[ -f $out/$file ]] && cp "$out/$file" "$out/try$tries-$file"
  done
}
prove

# Retry an open result from the reset, because synthesis drops registers that are constant or
# equal once the reset has been held, and without the reset the netlist can start in a state
# that the RTL lacks. Every active-low reset input of the unit is held for one cycle.
resets=$(grep -oE '^\s*input\s+(\[[0-9]+:0\]\s*)?i_[a-z0-9_]*rst_n\s*;' "$out/in/ref.v" \
  | sed -E 's/^\s*input\s+//; s/\s*;$//; s/\[([0-9]+):0\]\s*/\1 /')
if [[ $status -eq 2 && -n $resets ]]; then
  map=''
  while read -r first second; do
    if [[ -z $second ]]; then
      map+="$first: 0, "
    else
      for ((bit = 0; bit <= first; bit++)); do
        map+="'$second[$bit]': 0, "
      done
    fi
  done <<<"$resets"
  reset_line=$(printf 'reset: {%s}\nreset_cycles: 1' "${map%, }")
  echo "eq: $unit has no answer without the reset, so it runs again from the reset"
  prove
fi

# Retry a difference with x as a don't-care where the RTL leaves values open (x, undriven or
# case items without a match), because synthesis may give those values any level
open_values=$(awk '$1 ~ /^(x|z|undriven|full_case|parallel_case)$/' "$out/in/ref.findings")
if [[ $status -eq 1 && -n $open_values ]]; then
  echo "eq: $unit differs, and its RTL leaves values open:"
  sed 's/^/eq:   /' <<<"$open_values"
  golden_x=dont_care
  prove
fi

terms=$golden_x
[[ -n $reset_line ]] && terms+=",reset"
case $status in
  0) echo "pass $seconds $memory $terms" >"$out/result"
     echo "eq: $unit pass: ${verdict#Verdict: }"
     exit 0 ;;
  1) fail "not equivalent (exit 1) after $seconds s, see $out/report.json" ;;
  2) fail "no answer (exit 2) after $seconds s, see $out/eqcheck.out" ;;
  3) fail "netlist refused (exit 3), see $out/eqcheck.out" ;;
  4) fail "job, library or reference refused (exit 4), see $out/eqcheck.out" ;;
  *) fail "eqcheck could not run (exit $status), see $out/eqcheck.out" ;;
esac
