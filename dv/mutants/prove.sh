#!/usr/bin/env bash
# Equivalence of one mutant with the unchanged RTL, the evidence a waiver needs.
# usage: dv/mutants/prove.sh ID
# The module of the mutated line is compared with eqy, assertions left out.
# Exit status 0 means proved equivalent.

set -u
self=$(realpath "$0")
cd "$(dirname "$self")/../.." || exit 2

id=${1:?usage: prove.sh ID}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=${MUTANT_WORK:-build/mutants}
depth=${MUTANT_PROVE_DEPTH:-4}
dir=$work/prove/$id

file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$table")
[ -n "$file" ] || { echo "$id is not in $table"; exit 2; }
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
  echo "read_slang -D SYNTHESIS --ignore-assertions --top $top \\"
  sources "$1" | sed 's/$/ \\/' | sed '$ s/ \\$//'
  echo "prep -top $top"
  echo "flatten"
}

mkdir -p "$dir"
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
