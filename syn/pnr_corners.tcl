# the report of an earlier step goes first, so that a step that stops leaves none
set report_path $::env(REPORTS_DIR)/pnr_corners.rpt
file delete -force $report_path

# the final database is timed against the tree's SDC rather than the copy that the flow wrote,
# so that a finished layout is signed off against the budgets of the tree. load_design reads
# the SDC from the results folder only, so the tree's file is copied there
set sdc_copy pnr_corners.sdc
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/$sdc_copy
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb $sdc_copy
set_propagated_clock [all_clocks]

# the flow's own sign-off parasitics; without them the figures would be estimates
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "missing $spef"
}
read_spef $spef

# the release of rst_n is timed like data, from the input delay of syn/constraint.sdc
set sta_recovery_removal_checks_enabled 1

# written under a temporary name, so a run that stops part way leaves no report
set report [open $report_path.tmp w]

# worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if { ![llength $paths] } {
      error "no $check path at corner $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $report [format "slack %s %s %.1f" $check $corner $slack]
  }
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -path_group asynchronous \
      -group_path_count 1 -sort_by_slack]
    if { ![llength $paths] } {
      error "no $check path at corner $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $report [format "slack %s %s %.1f" $check $corner $slack]
  }
}

# nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [$net getITermCount] + [$net getBTermCount] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# cells exclude fillers, decaps and taps, which carry no logic
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set placed_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { $type == "CORE_SPACER" } {
    continue
  }
  set placed_area [expr { $placed_area + double([$master getWidth]) * [$master getHeight] }]
  if { [$master isBlock] } {
    incr macros
  } elseif { $type != "CORE_WELLTAP" } {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] }]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "core_area %.1f" [expr { $core_area / $dbu / $dbu }]]
puts $report [format "utilization %.1f" [expr { 100.0 * $placed_area / $core_area }]]

close $report
file rename -force $report_path.tmp $report_path
