# synthesis of one whole build at the slow corner, RAM macros as black boxes
# usage: gatesyn tools/synth_top.tcl TOP FILELIST SDC OUTDIR THREADS [SEED]
lassign $argv top filelist sdc outdir threads seed
file mkdir $outdir

set platform $::env(FLOW_HOME)/platforms/asap7
set corner SS
set libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend libs {*}[glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_${corner}_nldm_*.lib*]
}
set macros {fakeram7_64x256 fakeram7_256x256}

# the macros' Liberty files come last, since the first file sets the units
read_liberty {*}$libs
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}

# cells that the platform keeps out of layout
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# sources from the list; the macros enter as the platform's port-only declarations
set files {}
set defines {}
set list_file [open $filelist]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  # build constants of the list, such as +define+LUP_USERS=16
  if {[string match "+define+*" $line]} {
    foreach define [lrange [split $line +] 2 end] {
      if {$define ne ""} {
        lappend defines -define $define
      }
    }
    continue
  }
  lappend files $line
}
close $list_file
foreach macro $macros {
  lappend files $platform/verilog/$macro.sv
}

read_rtl -top $top -ignore_assertions {*}$defines {*}$files
link_design $top
read_sdc $sdc
set_thread_count $threads

# aim 15% under the clock, as for the units alone
set_layout_estimate -figures {aim 0.85}
if {$seed ne "" && $seed != 0} {
  synthesize -seed $seed
} else {
  synthesize
}
write_verilog $outdir/$top.v

report_results
report_memories
report_design_area
report_wns
report_tns
report_checks -path_count 3000 -format end
report_checks -path_count 10

# worst paths from and to the ports
report_checks -from [all_inputs -no_clocks] -path_count 3
report_checks -to [all_outputs] -path_count 3
