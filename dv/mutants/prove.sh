#!/usr/bin/env bash
# Equivalence of one mutant with the unchanged RTL, the evidence a waiver needs.
# usage: dv/mutants/prove.sh ID [PARAMETER=VALUE ...]
# The module of the mutated line is compared with eqy, assertions left out.
# It is read with the defines of the row's first test and with the parameters
# given, which are those that the test's bench sets on the module, so that a
# line of one build's branch is compared in that build, as the mutant runs.
# A mutant whose netlist equals the unchanged one is not elaborated in that
# build, and the script fails on it rather than report a proof of nothing.
# Exit status 0 means proved equivalent.

set -u
self=$(realpath "$0")
cd "$(dirname "$self")/../.." || exit 2

id=${1:?usage: prove.sh ID [PARAMETER=VALUE ...]}
shift
overrides=""
for assignment in "$@"; do
  overrides+="-G $assignment "
done
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=${MUTANT_WORK:-build/mutants}
depth=${MUTANT_PROVE_DEPTH:-4}
dir=$work/prove/$id

file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$table")
[ -n "$file" ] || { echo "$id is not in $table"; exit 2; }
tests=$(awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$table")
first=${tests%%,*}
list=$(awk -v key="$first.f" '{ split($0, kv, / *:= */) } kv[1] == key { print kv[2] }' dv/tests.mk)
[ -n "$list" ] && [ -f "$list" ] || { echo "$id: $first is not in the test list"; exit 2; }

# +define+ entries of a file list and of the lists it names through -f
defines() {
  local sub
  sed -n -E 's@^[[:space:]]*\+define\+([^[:space:]]+).*@\1@p' "$1" | tr '+' '\n' | sed '/^$/d'
  sed -n -E 's@^[[:space:]]*-[fF][[:space:]]+([^[:space:]]+).*@\1@p' "$1" | while read -r sub; do
    [ -f "$sub" ] && defines "$sub"
  done
}
build_defines=$(defines "$list" | sed 's/^/-D /' | tr '\n' ' ')

# gold and gate come from one snapshot, so edits of rtl/ during the proof
# cannot enter either side
rm -rf "$dir/gold" && mkdir -p "$dir/gold" && cp -r rtl "$dir/gold/rtl"
MUTANT_TABLE=$table MUTANT_WORK=$work "$(dirname "$self")/run.sh" --copy "$id" "$dir/gate" \
  "$dir/gold/rtl" || { echo "$id: line gone"; exit 2; }
top=$(basename "$file" .sv)

# packages first, then every unit and wrapper of the copy
sources() {
  ls "$1"/lup_pkg.sv "$1"/units/*_pkg.sv
  ls "$1"/common/*.sv "$1"/common/macros/*.sv "$1"/units/*.sv | grep -v '_pkg\.sv$'
}

read_design() {
  echo "plugin -i slang"
  echo "read_slang -D SYNTHESIS ${build_defines}${overrides}--ignore-assertions --top $top \\"
  sources "$1" | sed 's/$/ \\/' | sed '$ s/ \\$//'
  echo "prep -top $top"
  echo "flatten"
}

mkdir -p "$dir"

# both sides as read, source locations left out
for side in gold gate; do
  rm -f "$dir/$side.il"
  { read_design "$PWD/$dir/$side/rtl"; echo "write_rtlil $dir/$side.il"; } > "$dir/$side.ys"
  yosys -q -l "$dir/$side.log" -s "$dir/$side.ys" > /dev/null 2>&1 &
done
wait
for side in gold gate; do
  [ -s "$dir/$side.il" ] || { echo "$id: the $side side was not read, see $dir/$side.log"; exit 2; }
done
if cmp -s <(grep -v 'attribute \\src' "$dir/gold.il") <(grep -v 'attribute \\src' "$dir/gate.il"); then
  echo "$id: the mutated line is not elaborated in this build, nothing to prove"
  exit 1
fi

{
  echo "[gold]"
  read_design "$PWD/$dir/gold/rtl"
  echo
  echo "[gate]"
  read_design "$PWD/$dir/gate/rtl"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth $depth"
  echo "engine smtbmc bitwuzla"
} > "$dir/$id.eqy"

rm -rf "$dir/eqy"
if eqy -d "$dir/eqy" "$dir/$id.eqy" > "$dir/eqy.log" 2>&1; then
  echo "$id: equivalent, log in $dir/eqy.log"
else
  echo "$id: not proved equivalent, log in $dir/eqy.log"
  exit 1
fi
