source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# resets are unbuffered until placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

# one path group per instance under the top, so each unit gets its own worst slack
set units {}
foreach leaf [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set name [get_full_name $leaf]
  set unit [expr { [string first / $name] < 0 ? "(top)" : [lindex [split $name /] 0] }]
  if { ![info exists leaves($unit)] } {
    lappend units $unit
  }
  lappend leaves($unit) $leaf
}
foreach unit $units {
  group_path -name $unit -to $leaves($unit)
}
group_path -name (outputs) -to [all_outputs]

puts "worst setup slack (ps)"
report_worst_slack -max -digits 0
report_tns -digits 0

puts "\nworst setup slack per unit (ps)"
puts [format "%-16s %10s %10s %10s" unit slack cells area]
foreach unit $units {
  set paths [find_timing_paths -path_group $unit -group_path_count 1 -sort_by_slack]
  set slack [expr { [llength $paths] ? round([get_property [lindex $paths 0] slack]) : "none" }]
  set area 0.0
  foreach leaf $leaves($unit) {
    set area [expr { $area + [get_property [get_property $leaf liberty_cell] area] }]
  }
  puts [format "%-16s %10s %10d %10.0f" $unit $slack [llength $leaves($unit)] $area]
}
set paths [find_timing_paths -path_group (outputs) -group_path_count 1]
if { [llength $paths] } {
  puts [format "%-16s %10d" (outputs) [expr { round([get_property [lindex $paths 0] slack]) }]]
}

# list-step loop, stage by stage, with the registers of a stage picked by name
proc stage_cells { unit pattern } {
  set cells {}
  if { [info exists ::leaves($unit)] } {
    foreach leaf $::leaves($unit) {
      if { [string match $unit/$pattern [get_full_name $leaf]] } {
        lappend cells $leaf
      }
    }
  }
  return $cells
}

puts "\nlist-step loop stages (ps)"
foreach {from from_pattern to to_pattern} {
  u_tree * u_node *
  u_node * u_node *
  u_node * u_sort *_s1*
  u_sort * u_sort *_s2*
  u_sort * u_sort *sort_eng_surv*
  u_sort * u_tree *
  u_sort * u_node *
  u_sort * u_crc *
  u_crc * u_tree *
  u_tree * u_tree *
} {
  set from_cells [stage_cells $from $from_pattern]
  set to_cells [stage_cells $to $to_pattern]
  if { [llength $from_cells] && [llength $to_cells] } {
    set paths [find_timing_paths -from $from_cells -to $to_cells -group_path_count 1]
    if { [llength $paths] } {
      set slack [expr { round([get_property [lindex $paths 0] slack]) }]
      puts [format "%-8s -> %-8s %-24s %8d" $from $to $to_pattern $slack]
    }
  }
}

puts "\nfailing endpoints, worst per unit"
report_checks -path_delay max -group_path_count 1 -slack_max 0 -format end

puts "\ntop failing paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -slack_max 0 \
  -sort_by_slack -fields {fanout} -digits 0
