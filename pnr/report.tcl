# unit results after the final report, one "name value" line each, in the unit's build folder
set summary_file [file join $::env(WORK_HOME) summary.txt]
set summary [open $summary_file w]
set block [ord::get_db_block]

# cells without fillers, taps and other physical-only cells
set cells 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ni {CORE CORE_TIEHIGH CORE_TIELOW CORE_ANTENNACELL BLOCK}} {
    continue
  }
  if {[$master isFiller]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $summary "cells $cells"
puts $summary [format "area %.1f" $cell_area]

# setup and hold at each corner on the extracted parasitics, and the failing paths
foreach corner $::env(CORNERS) {
  foreach {kind min_max} {setup max hold min} {
    set paths [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $summary [format "%s_%s %.1f" $kind [string tolower $corner] $slack]
    if {$slack < 0} {
      report_checks -path_delay $min_max -scenes $corner -slack_max 0 -group_path_count 1000 \
        -format end > $::env(REPORTS_DIR)/6_failing_${kind}_[string tolower $corner].rpt
    }
  }
}

# Recovery and removal of the reset release at each corner, also counted in setup and hold above.
# A unit whose registers have no asynchronous clear or set pin has neither, and says so.
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {kind min_max} {recovery max removal min} {
    if {[llength $async_pins] == 0} {
      puts $summary "${kind}_[string tolower $corner] none"
      continue
    }
    set paths [find_timing_paths -path_delay $min_max -scenes $corner -path_group asynchronous \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      continue
    }
    puts $summary [format "%s_%s %.1f" $kind [string tolower $corner] [get_property [lindex $paths 0] slack]]
  }
}

# signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "routed_nets [expr {$nets - $unrouted}]"
puts $summary "unrouted_nets $unrouted"

# violations of the detailed router, counted again on the final layout
drt::check_drc -output_file $::env(REPORTS_DIR)/6_final_drc.rpt
set violations 0
set drc_report [open $::env(REPORTS_DIR)/6_final_drc.rpt]
foreach line [split [read $drc_report] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr violations
  }
}
close $drc_report
puts $summary "drc_violations $violations"

# registers and ports that no clock or constraint reaches, which no slack above counts
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints -no_clock
set setup_text [sta::redirect_string_end]
set untimed 0
foreach line [split $setup_text "\n"] {
  if {[regexp {^Warning: There (?:are|is) ([0-9]+) } $line -> count]} {
    incr untimed $count
  }
}
puts $summary "untimed_endpoints $untimed"

close $summary
