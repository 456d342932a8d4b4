# unit synthesis by synth_unit.tcl, keeping the inner stages for the equivalence check
# usage: gatesyn tools/synth_stages.tcl THREADS STAGES_DIR TOP FILELIST SDC OUTDIR [keep]
lassign $argv thread_limit stages_dir
set argv [lrange $argv 2 end]

# The stages guide eqcheck and leave the netlist as it was. The thread
# limit only changes the run time, since the netlist does not depend on it.
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain {*}$args -stages $::stages_dir
}
rename set_thread_count set_thread_count_plain
proc set_thread_count {count} {
  set_thread_count_plain [expr {min($count, $::thread_limit)}]
}

source [file join [file dirname [info script]] synth_unit.tcl]
