#!/usr/bin/env bash
# usage: tools/sim_batch.sh DIR JOBS TIMEOUT
# DIR/lanes.txt holds one test a line: its name, a tab and its options

set -u
dir=$1
jobs=$2
limit=$3
sim=${SIM:-poppy}
lanes=$dir/lanes.txt
work=$dir/batch

# rows in the order of the list, so that the longest start first
rm -rf "$work"
cut -f 2- "$lanes" | grep -v -E '^[[:space:]]*$' > "$dir/rows.txt"
"$sim" batch --plain --lanes "$dir/rows.txt" --out "$work" -j "$jobs" --timeout "$limit" \
  --compile-timeout "$limit" > "$dir/batch.log" 2>&1
times > "$dir/batch.cpu"

# Each row's record is "INDEX V EXIT status=N", or "INDEX V NONE REASON" for a row
# that ended without an exit status (a timeout or a crash).
index=0
while IFS=$'\t' read -r name options; do
  log=$dir/$name.log
  if [ -z "$options" ]; then
    echo "$name: not in the test list" > "$log"
  else
    cat "$work/rows/$index/stdout" "$work/rows/$index/stderr" > "$log" 2> /dev/null
    record=$(awk -v row="$index" '$1 == row { $1 = ""; print }' "$work/records.txt" 2> /dev/null)
    case $record in
      *"EXIT status="*) echo "exit status ${record##*status=}" >> "$log" ;;
      *) echo "no exit status, the simulator reported:${record:- nothing}" >> "$log" ;;
    esac
    index=$((index + 1))
  fi
  if grep -q '^exit status 0$' "$log" && grep -q '^TEST PASSED' "$log"; then
    echo PASS > "$dir/$name.result"
  else
    echo FAIL > "$dir/$name.result"
  fi
  echo "$(cat "$dir/$name.result") $name"
done < "$lanes"
