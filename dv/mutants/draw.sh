#!/usr/bin/env bash
# Mutant draw
#
# The random source is 64 KiB of AES-CTR key stream, written once by
#   openssl enc -aes-256-ctr -nosalt -pbkdf2 -pass pass:kuskokwim-mutants </dev/zero | head -c 65536
# and committed, so that shuf gives the same order on every machine.

set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
random_source=dv/mutants/random_source
per_class=${PER_CLASS:-15}
units=(dll stack ing route voq xbar cfg hpc csr top lib)
work=build/mutants/draw
mkdir -p "$work"

# Pick the catching test of one file: its unit suite where there is one, else a top-level test
catching_test() {
  case "$1" in
    rtl/dll/*) echo "dll_faults_w4	1" ;;
    rtl/ing/*) echo "ing_unit	1" ;;
    rtl/voq/*) echo "voq_unit	1" ;;
    rtl/xbar/*) echo "xbar_unit	1" ;;
    rtl/lib/kus_fifo.sv) echo "lib_fifo	1" ;;
    rtl/lib/kus_ram_*) echo "lib_ram	1" ;;
    rtl/lib/kus_skid.sv) echo "lib_skid	1" ;;
    rtl/lib/kus_rr_arb.sv) echo "lib_rr_arb	1" ;;
    rtl/lib/kus_drr_arb.sv) echo "lib_drr_arb	1" ;;
    rtl/lib/kus_sync.sv) echo "lib_sync	1" ;;
    rtl/csr/*) echo "top_reset_apb	1" ;;
    rtl/cfg/*) echo "top_enum	1" ;;
    rtl/hpc/*) echo "top_link_errors	1" ;;
    *) echo "top_x16_basic	1" ;;
  esac
}

# Write the header of a new table
if [[ ! -f "$table" ]]; then
  cat >"$table" <<'END'
# Mutants: deliberate test bugs. Each row is a planted fault that run_mutants.sh applies only to a
# copy of rtl/ under build/mutants/, never to the product. draw.sh appends rows and never rewrites
# one. A row leaves the table only if its mutant does not build or its line is gone.
# Columns: id, unit, file, line at draw, class, operator, old text, new text, catching test,
# seed, status (result of the last recorded run), waiver (reason, or - for none)
END
fi

# Count the rows already drawn
declare -A have
have[control]=0
have[data]=0
next_id=1
declare -A drawn
while IFS=$'\t' read -r id unit file line class op old rest; do
  [[ -z "$id" || "$id" == \#* ]] && continue
  have[$class]=$((${have[$class]} + 1))
  drawn["$file|$old"]=1
  number=${id#m}
  ((10#$number >= next_id)) && next_id=$((10#$number + 1))
done <"$table"
echo "table holds ${have[control]} control and ${have[data]} data rows"

# Shuffle each unit's candidate lines once
rounds=0
for unit in "${units[@]}"; do
  files=()
  for file in rtl/"$unit"/*.sv; do
    [[ "$file" == *_pkg.sv ]] || files+=("$file")
  done
  python3 dv/mutants/mutate.py candidates "${files[@]}" >"$work/$unit.lines"
  shuf --random-source="$random_source" "$work/$unit.lines" >"$work/$unit.drawn"
  count=$(wc -l <"$work/$unit.drawn")
  echo "unit $unit: $count candidate lines"
  ((count > rounds)) && rounds=$count
done

# Take one line of each unit per round until both classes are full
for ((round = 1; round <= rounds; round++)); do
  for unit in "${units[@]}"; do
    ((${have[control]} >= per_class && ${have[data]} >= per_class)) && break 2
    entry=$(sed -n "${round}p" "$work/$unit.drawn")
    [[ -z "$entry" ]] && continue
    IFS=$'\t' read -r file line class old <<<"$entry"
    ((${have[$class]} >= per_class)) && continue
    [[ -n "${drawn["$file|$old"]+set}" ]] && continue
    if ! fault=$(python3 dv/mutants/mutate.py pick "$file" "$line" "$old" "$next_id"); then
      echo "skip $file:$line: no operator gives a line that parses"
      continue
    fi
    IFS=$'\t' read -r op new <<<"$fault"
    id=$(printf 'm%02d' "$next_id")
    test_seed=$(catching_test "$file")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$class" \
      "$op" "$old" "$new" "$test_seed" drawn - >>"$table"
    echo "$id $class $file:$line $op"
    drawn["$file|$old"]=1
    have[$class]=$((${have[$class]} + 1))
    next_id=$((next_id + 1))
  done
done

echo "table holds ${have[control]} control and ${have[data]} data rows"
((${have[control]} >= per_class && ${have[data]} >= per_class))
