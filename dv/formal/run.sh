#!/usr/bin/env bash
# Runs the proofs of dv/formal/proofs.txt and prints one result line for each.
# usage: dv/formal/run.sh BUILD_DIR [NAME ...]

set -u

out=${1:-build/formal}
shift
jobs=${FORMAL_JOBS:-4}
limit=${FORMAL_TIMEOUT:-600}
list=dv/formal/proofs.txt

# design sources as the formal front end reads them, without concurrent assertions
mapfile -t sources < dv/formal/sources.txt

mkdir -p "$out"
python3 dv/formal/strip_sva.py build/formal/src "${sources[@]}" > "$out/strip.log" || {
  cat "$out/strip.log"
  echo "formal: design sources could not be prepared"
  echo "0 passed, 1 failed"
  exit 1
}

mapfile -t proofs < <(grep -v -E '^[[:space:]]*(#|$)' "$list")

# only the named proofs, when names are given
missing=0
if [ $# -gt 0 ]; then
  chosen=()
  for name in "$@"; do
    line=$(printf '%s\n' "${proofs[@]}" | awk -v name="$name" '$1 == name')
    if [ -n "$line" ]; then
      chosen+=("$line")
    else
      echo "$name: not in $list"
      missing=$((missing + 1))
    fi
  done
  proofs=("${chosen[@]}")
fi

run_one() {
  local name=$1 sby=$2 task=$3
  timeout "$limit" sby -f -d "$out/$name" "$sby" "$task" > "$out/$name.log" 2>&1
  echo $? > "$out/$name.rc"
  times > "$out/$name.cpu"
}

# run in parallel, each proof in its own work folder
running=0
for line in "${proofs[@]}"; do
  read -r name sby task _ <<< "$line"
  rm -f "$out/$name.rc"
  run_one "$name" "$sby" "$task" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

pass=0
fail=$missing
for line in "${proofs[@]}"; do
  read -r name sby task mode depth expect <<< "$line"
  status=$(awk '{print $1}' "$out/$name/status" 2>/dev/null)
  seconds=$(awk '{print $3}' "$out/$name/status" 2>/dev/null)
  rc=$(cat "$out/$name.rc" 2>/dev/null)
  case "$status" in
    PASS)
      case "$mode" in
        prove) result="proved" ;;
        bmc) result="bounded to depth $depth" ;;
        cover) result="covered within depth $depth" ;;
        *) result="UNDECIDED (unknown mode $mode)" ;;
      esac
      ;;
    FAIL) result="FAILED" ;;
    *)
      if [ "$rc" = 124 ]; then
        result="UNDECIDED (time limit of $limit s)"
      else
        result="UNDECIDED (${status:-no status}, see $out/$name.log)"
      fi
      ;;
  esac
  ok=0
  case "$result" in
    proved | bounded* | covered*) ok=1 ;;
  esac
  if [ "$expect" = known ]; then
    if [ $ok -eq 1 ]; then
      echo "$name: $result, known issue passes now, mark it pass"
    else
      echo "$name: $result (known issue, see $out/$name/logfile.txt)"
    fi
  elif [ $ok -eq 1 ]; then
    echo "$name: $result in ${seconds:-?} s"
    pass=$((pass + 1))
  else
    echo "$name: $result, see $out/$name/logfile.txt"
    fail=$((fail + 1))
  fi
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
