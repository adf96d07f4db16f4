#!/usr/bin/env bash
# Verilator model build

set -u -o pipefail

usage() {
  cat <<'END'
usage: dv/build_model.sh [--stamp] DIR FILE_LIST TOP [VERILATOR_OPTION ...]

Builds the Verilator model of TOP from FILE_LIST into DIR/sim and deletes the rest of DIR. With
MODEL_CACHE set to a folder, a model that was built there before with the same options is copied
from it when none of its inputs has changed: the Verilator binary, the file lists and every source
that the earlier build read. A new model is stored there. --stamp prints the stamp of the model that
DIR holds from a build of its own (its dependency file is still there) and builds nothing.
Environment: MODEL_BUILD_TIMEOUT caps the build in seconds (7200).
END
}

stamp_only=0
if [[ "${1:-}" == --stamp ]]; then
  stamp_only=1
  shift
fi
if (($# < 3)); then
  usage >&2
  exit 2
fi
dir=$1
list=$2
top=$3
shift 3
options=("$@")

cd "$(dirname "$0")/.." || exit 1

# List the file lists that FILE_LIST reads, itself included
file_lists() {
  local file=$1 entry
  echo "$file"
  while read -r entry; do
    file_lists "$entry"
  done < <(awk '$1 == "-f" || $1 == "-F" { print $2 }' "$file")
}

# List the sources that a build read, from the dependency file that Verilator writes
build_inputs() {
  local dependencies
  dependencies=$(find "$1" -maxdepth 1 -name '*__ver.d' | head -n 1)
  [[ -n "$dependencies" ]] || return 1
  sed 's/^[^:]*://; s/\\$//' "$dependencies" | tr ' ' '\n' | sed '/^$/d' | sort -u
}

# Hash the options, then every input by name and content; a missing input changes the stamp
stamp_of() {
  local input
  {
    printf '%s\n' "$top" "${options[@]}"
    while read -r input; do
      printf '%s ' "$input"
      md5sum <"$input" 2>/dev/null || echo missing
    done
  } | md5sum | cut -d' ' -f1
}

if ((stamp_only)); then
  { build_inputs "$dir" && file_lists "$list"; } | sort -u | stamp_of
  exit
fi

# Reuse a model from the cache when its inputs are unchanged
entry=''
if [[ -n "${MODEL_CACHE:-}" ]]; then
  entry=$MODEL_CACHE/$(printf '%s\n' "$list" "$top" "${options[@]}" | md5sum | cut -c1-16)
  if [[ -f "$entry/stamp" && -f "$entry/sim" && -f "$entry/inputs" ]] &&
    [[ "$(stamp_of <"$entry/inputs")" == "$(cat "$entry/stamp")" ]]; then
    mkdir -p "$dir"
    cp -l "$entry/sim" "$dir/sim" 2>/dev/null || cp "$entry/sim" "$dir/sim" || exit 1
    echo "model: reused $top from $entry"
    exit 0
  fi
fi

# Build the model and keep the executable alone. The start is marked so that a source edited while
# the build runs keeps the model out of the cache, because the model may not hold the edit.
mkdir -p "$dir"
start_marker=$(mktemp)
trap 'rm -f "$start_marker"' EXIT
timeout "${MODEL_BUILD_TIMEOUT:-7200}" verilator "${options[@]}" -f "$list" --top-module "$top" \
  -Mdir "$dir" -o sim
status=$?
if ((status != 0)); then
  echo "model: the build of $top ended with status $status"
  exit 1
fi
inputs=$( (build_inputs "$dir" && file_lists "$list") | sort -u)
find "$dir" -type f ! -name sim -delete

# Store the model, replacing the entry in one step so that another build never reads half of it
changed=$(while read -r input; do
  [[ -n "$input" && "$input" -nt "$start_marker" ]] && echo "$input"
done <<<"$inputs")
if [[ -n "$entry" && -n "$changed" ]]; then
  echo "model: not stored in the cache, because these inputs changed during the build:" $changed
elif [[ -n "$entry" ]]; then
  mkdir -p "$MODEL_CACHE"
  staging=$(mktemp -d "$MODEL_CACHE/.new.XXXXXX")
  cp "$dir/sim" "$staging/sim"
  echo "$inputs" >"$staging/inputs"
  stamp_of <<<"$inputs" >"$staging/stamp"
  rm -rf "$entry.old"
  [[ -d "$entry" ]] && mv "$entry" "$entry.old"
  mv "$staging" "$entry" && rm -rf "$entry.old"
  echo "model: stored $top in $entry"
fi
exit 0
