# synthesis of one unit alone at the slow corner
# usage: gatesyn tools/synth_unit.tcl TOP FILELIST SDC OUTDIR

lassign $argv top file_list sdc out_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
lappend libs {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib*]

set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {//.*|#.*} $line ""]]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $handle

file mkdir $out_dir
read_liberty {*}$libs
read_slang -sv -top $top {*}$sources
link_design $top
read_sdc $sdc
# aim 15% under the clock, so that static timing of the unplaced netlist meets it too
set_layout_estimate -figures {aim 0.85}
synthesize
write_verilog $out_dir/$top.v
report_estimate -path_count 2
report_wns
report_tns
report_checks -path_count 10 -group_path_count 10
report_design_area
