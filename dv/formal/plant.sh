#!/usr/bin/env bash
# Runs each proof of dv/formal/faults.txt on a copy of the design sources with
# its planted fault, and fails unless every proof finds its fault. The proof
# runs as BMC to the fault's depth without the invariants that only make it
# inductive (PROPERTIES_ONLY), so a fault is found only by a trace from reset
# that fails a property.
# usage: dv/formal/plant.sh BUILD_DIR [NAME ...]

set -u

out=${1:-build/formal_faults}
shift
limit=${FORMAL_TIMEOUT:-600}
list=dv/formal/faults.txt

mapfile -t sources < dv/formal/sources.txt

mkdir -p "$out"
python3 dv/formal/strip_sva.py build/formal/src "${sources[@]}" > "$out/strip.log" || {
  cat "$out/strip.log"
  echo "faults: design sources could not be prepared"
  exit 1
}

mapfile -t faults < <(grep -v -E '^[[:space:]]*(#|$)' "$list")

if [ $# -gt 0 ]; then
  chosen=()
  for name in "$@"; do
    line=$(printf '%s\n' "${faults[@]}" | awk -F'\t' -v name="$name" '$1 == name')
    if [ -z "$line" ]; then
      echo "$name: not in $list"
      exit 1
    fi
    chosen+=("$line")
  done
  faults=("${chosen[@]}")
fi

caught=0
missed=0
for line in "${faults[@]}"; do
  IFS=$'\t' read -r name proof depth file old new <<< "$line"
  read -r _ sby task _ < <(awk -v name="$proof" '$1 == name' dv/formal/proofs.txt)
  if [ -z "${sby:-}" ]; then
    echo "$name: proof $proof not in dv/formal/proofs.txt"
    missed=$((missed + 1))
    continue
  fi

  # the fault goes into a copy of the stripped sources, never into rtl/
  dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir/src"
  cp build/formal/src/*.sv "$dir/src/"
  target=$dir/src/$(basename "$file")
  if ! python3 - "$target" "$old" "$new" <<'EOF'
import sys

path, old, new = sys.argv[1:]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"{path}: the fault's text occurs {text.count(old)} times, not once")
open(path, "w").write(text.replace(old, new))
EOF
  then
    echo "$name: fault not applied"
    missed=$((missed + 1))
    continue
  fi
  sed -e "s#^build/formal/src/#$dir/src/#" -e "s/^$task: mode prove/$task: mode bmc/" \
    -e "s/^$task: read_slang -D FORMAL /$task: read_slang -D FORMAL -D PROPERTIES_ONLY /" \
    -e "s/^$task: depth .*/$task: depth $depth/" "$sby" > "$dir/fault.sby"

  timeout "$limit" sby -f -d "$dir/run" "$dir/fault.sby" "$task" > "$dir/sby.log" 2>&1
  status=$(awk '{print $1}' "$dir/run/status" 2>/dev/null)
  if [ "$status" = FAIL ]; then
    echo "$name: found by $proof"
    caught=$((caught + 1))
  else
    echo "$name: NOT FOUND by $proof (${status:-no status}), see $dir/sby.log"
    missed=$((missed + 1))
  fi
done

echo "$caught found, $missed not found"
[ $missed -eq 0 ] && [ $caught -gt 0 ]
