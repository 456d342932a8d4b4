#!/bin/bash
# usage: tools/equiv_unit.sh UNIT FILELIST SYNTH_NETLIST STAGES_DIR ROUTED_NETLIST OUTDIR

set -u

unit=$1
filelist=$2
synth_netlist=$3
stages=$4
routed_netlist=$5
out=$6

threads=${PNR_THREADS:-3}
budget=${PNR_EQUIV_BUDGET:-7200}
platform=$FLOW_HOME/platforms/asap7
macros="fakeram7_64x256 fakeram7_256x256"

# slow corner cells, as in synthesis, and the RAM macros
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  libs+=("$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
done
macro_stubs=()
for macro in $macros; do
  libs+=("$platform/lib/NLDM/$macro.lib")
  macro_stubs+=("$platform/verilog/$macro.sv")
done

for input in "$synth_netlist" "$routed_netlist"; do
  [ -f "$input" ] || { echo "equivalence_exit missing"; echo "$unit: no netlist $input" >&2; exit 1; }
done
[ -d "$stages" ] || { echo "equivalence_exit missing"; echo "$unit: no stages $stages" >&2; exit 1; }

rm -rf "$out"
mkdir -p "$out"
out=$(realpath "$out")
start=$(date +%s)

# eqcheck refuses inputs in its working folder and paths through links
job_dir() {
  mkdir -p "$out/$1/in"
  echo "$out/$1"
}

# one job file: golden, candidate, then the keys that differ between the jobs
write_job() {
  local dir=$1 golden=$2 candidate=$3 wall=$4
  shift 4
  {
    echo "input_paths:"
    echo "  - [$golden]"
    echo "  - [$candidate]"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
    echo "mode: replace"
    echo "golden_x: free"
    echo "clock: ['clk_i']"
    echo "budget_wall_s: $wall"
    echo "threads: $threads"
    echo "report_json: 'report.json'"
    printf '%s\n' "$@"
  } > "$dir/job.yaml"
}

run_job() {
  local name=$1 dir=$2 step_start status
  step_start=$(date +%s)
  (cd "$dir" && eqcheck --config job.yaml > run.log 2>&1)
  status=$?
  echo "equivalence_${name}_exit $status"
  echo "equivalence_${name}_s $(($(date +%s) - step_start))"
  return $status
}

# The stages guide a proof from the RTL to the synthesized netlist only, and
# layout rebuilds logic of its own, so the routed netlist is proved in two
# jobs that chain: RTL to synthesized netlist, then that to the routed one.

# the RTL against the synthesized netlist, guided by the stages
synth_dir=$(job_dir synth)
mapfile -t sources < <(sed -e 's@#.*@@' -e '/^[[:space:]]*$/d' "$filelist")
cp "$synth_netlist" "$synth_dir/in/net.v"
cp -r "$stages" "$synth_dir/in/stages"
if ! gatesyn ref --top "$unit" $(printf -- '--lib %s ' "${libs[@]}") \
    --ignore-assertions --findings "$synth_dir/in/ref.findings" -o "$synth_dir/in/ref.v" \
    "${sources[@]}" "${macro_stubs[@]}" > "$synth_dir/ref.log" 2>&1; then
  echo "equivalence_synth_exit missing"
  echo "equivalence_exit missing"
  echo "$unit: the reference failed, see $synth_dir/ref.log" >&2
  exit 1
fi
write_job "$synth_dir" "'in/ref.v', 'in/ref.v.boxes'" "'in/net.v', 'in/ref.v.boxes'" "$budget" \
  "coarse_cells: true" "hints: ['in/stages']"
run_job synth "$synth_dir"
synth_status=$?

# the synthesized netlist against the routed one, both in library cells
routed_status=missing
left=$((budget - ($(date +%s) - start)))
if [ $synth_status -eq 0 ] && [ $left -gt 0 ]; then
  routed_dir=$(job_dir routed)
  cp "$synth_netlist" "$routed_dir/in/synth.v"
  cp "$routed_netlist" "$routed_dir/in/routed.v"
  write_job "$routed_dir" "'in/synth.v'" "'in/routed.v'" $left
  run_job routed "$routed_dir"
  routed_status=$?
else
  echo "equivalence_routed_exit missing"
fi

if [ $synth_status -ne 0 ]; then
  echo "equivalence_exit $synth_status"
else
  echo "equivalence_exit $routed_status"
fi
[ $synth_status -eq 0 ] && [ "$routed_status" = 0 ]
