#!/bin/bash
# usage: tools/pnr_unit.sh UNIT FILELIST SDC OUTDIR [keep]
# OUTDIR/result.txt gets one "name value" line per figure, and the last
# line is "result PASS" or "result FAIL".

set -u

unit=$1
filelist=$2
sdc=$3
out=$4
keep=${5:-}

root=$(pwd)
threads=${PNR_THREADS:-3}
equiv_budget=${PNR_EQUIV_BUDGET:-7200}
platform=$FLOW_HOME/platforms/asap7
config=$root/pnr/$unit/config.mk
macros="fakeram7_64x256 fakeram7_256x256"

# slow corner cells, as in synthesis, and the RAM macros
cell_libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  cell_libs+=("$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
done
macro_libs=()
macro_stubs=()
for macro in $macros; do
  macro_libs+=("$platform/lib/NLDM/$macro.lib")
  macro_stubs+=("$platform/verilog/$macro.sv")
done

# results of an earlier run never stand for this one
rm -rf "$out"
mkdir -p "$out"
test -f "$config" || { echo "$unit: no layout config $config"; echo "result FAIL" > "$out/result.txt"; exit 1; }
out=$(realpath "$out")
result=$out/result.txt
: > "$result"
status=0
start=$(date +%s)

fail() {
  echo "$unit: $1" >&2
  status=1
}

# synthesis
step_start=$(date +%s)
if ! gatesyn tools/synth_stages.tcl "$threads" "$out/synth/stages" "$unit" "$filelist" "$sdc" \
    "$out/synth" $keep > "$out/synth.log" 2>&1; then
  fail "synthesis failed, see $out/synth.log"
fi
# a constraint that gatesyn could not apply leaves paths untimed
if grep -q '^Warning: \[SDC-' "$out/synth.log"; then
  fail "synthesis could not apply the constraints, see $out/synth.log"
fi
echo "synthesis_s $(($(date +%s) - step_start))" >> "$result"

# layout
step_start=$(date +%s)
if [ $status -eq 0 ]; then
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$out" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" \
    PRE_FLOORPLAN_TCL="$root/tools/pnr_ports.tcl" > "$out/flow.log" 2>&1 ||
    fail "layout failed, see $out/flow.log"
fi
echo "layout_s $(($(date +%s) - step_start))" >> "$result"

results=$out/results/asap7/$unit/base
if [ -f "$out/summary.txt" ]; then
  cat "$out/summary.txt" >> "$result"
else
  fail "the layout wrote no summary"
fi

# opens, dead ends and loops in the routed metal
if [ -f "$results/6_final.odb" ]; then
  RESULTS_DIR=$results laypnr -exit tools/pnr_wiring.tcl > "$out/wiring.log" 2>&1
  faults=$(sed -n 's/^wiring_faults //p' "$out/wiring.log" | tail -n 1)
  echo "wiring_faults ${faults:-missing}" >> "$result"
fi

# equivalence of the routed netlist with the RTL
step_start=$(date +%s)
equiv=$out/eqcheck
mkdir -p "$equiv/in"
if [ "${PNR_EQUIV:-}" = split ]; then
  tools/equiv_unit.sh "$unit" "$filelist" "$out/synth/$unit.v" "$out/synth/stages" \
    "$results/6_final.v" "$equiv" >> "$result" ||
    fail "equivalence failed, see $equiv/*/run.log"
elif [ -f "$results/6_final.v" ] && [ -d "$out/synth/stages" ]; then
  cp "$results/6_final.v" "$equiv/in/net.v"
  cp -r "$out/synth/stages" "$equiv/in/stages"
  mapfile -t sources < <(sed -e 's@#.*@@' -e '/^[[:space:]]*$/d' "$filelist")
  gatesyn ref --top "$unit" $(printf -- '--lib %s ' "${cell_libs[@]}" "${macro_libs[@]}") \
    --ignore-assertions --findings "$equiv/in/ref.findings" -o "$equiv/in/ref.v" \
    "${sources[@]}" "${macro_stubs[@]}" > "$equiv/ref.log" 2>&1 ||
    fail "the reference failed, see $equiv/ref.log"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: [%s]\n" \
      "$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}" | sed 's/, $//')"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk_i']"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: $equiv_budget"
    echo "threads: $threads"
    echo "report_json: 'report.json'"
  } > "$equiv/job.yaml"
  # eqcheck refuses inputs in its working folder and paths through links
  (cd "$equiv" && eqcheck --config job.yaml > run.log 2>&1)
  equiv_status=$?
  echo "equivalence_exit $equiv_status" >> "$result"
  [ $equiv_status -eq 0 ] || fail "eqcheck exit $equiv_status, see $equiv/run.log"
else
  echo "equivalence_exit missing" >> "$result"
  fail "no routed netlist or stages for the equivalence check"
fi
echo "equivalence_s $(($(date +%s) - step_start))" >> "$result"
echo "wall_s $(($(date +%s) - start))" >> "$result"

# every figure must be present and meet its limit
value() {
  sed -n "s/^$1 //p" "$result" | tail -n 1
}
# a unit with no asynchronous clear or set pin reports none for recovery and removal
for name in setup_wc setup_bc hold_wc hold_bc recovery_wc recovery_bc removal_wc removal_bc; do
  slack=$(value $name)
  case $name in
    recovery_* | removal_*) [ "$slack" = none ] && continue ;;
  esac
  # a slack rounded to -0.0 is still negative
  if [ -z "$slack" ] || [ "${slack#-}" != "$slack" ] ||
      ! awk -v s="$slack" 'BEGIN { exit !(s + 0 == s && s >= 0) }'; then
    fail "$name slack ${slack:-missing}"
  fi
done
for name in unrouted_nets drc_violations wiring_faults untimed_endpoints; do
  [ "$(value $name)" = 0 ] || fail "$name $(value $name)"
done
[ "$(value routed_nets)" -gt 0 ] 2> /dev/null || fail "no routed nets"
[ "$(value cells)" -gt 0 ] 2> /dev/null || fail "no cells"

if [ $status -eq 0 ]; then
  echo "result PASS" >> "$result"
else
  echo "result FAIL" >> "$result"
fi
exit $status
