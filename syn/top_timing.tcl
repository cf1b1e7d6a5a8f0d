foreach netlist $::env(TOP_NETLISTS) {
  if { ![file exists $netlist] } {
    puts "missing netlist $netlist"
    exit 1
  }
}

foreach lib $::env(TOP_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(TOP_NETLISTS) {
  read_verilog $netlist
}
link_design -no_black_boxes gal_top
read_sdc $::env(TOP_SDC)

# resets are unbuffered until placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

proc unit_of { name } {
  return [expr { [string first / $name] < 0 ? "(top)" : [lindex [split $name /] 0] }]
}

# a register pin stands for its instance, a port for itself
proc point_name { pin } {
  set name [get_full_name $pin]
  set last [string last / $name]
  return [expr { $last < 0 ? $name : [string range $name 0 [expr { $last - 1 }]] }]
}

proc path_line { path } {
  set start [point_name [get_property $path startpoint]]
  set end [point_name [get_property $path endpoint]]
  return [format "%d %s %s %s %s" [expr { round([get_property $path slack]) }] [unit_of $start] \
    $start [unit_of $end] $end]
}

puts "worst setup slack (ps)"
report_worst_slack -max -digits 0
report_tns -digits 0
puts [format "leaf cells %d" [sta::network_leaf_instance_count]]

# cells and area of every unit and of the instances one level below it, so that a unit whose
# own timing run has not finished is still counted. the leaves are walked one at a time,
# because a list of all of them takes 1.5 GB at full size
puts "\nunit parts"
set leaves [sta::leaf_instance_iterator]
while { [$leaves has_next] } {
  set leaf [$leaves next]
  set levels [split [get_full_name $leaf] /]
  set unit [expr { [llength $levels] > 1 ? [lindex $levels 0] : "(top)" }]
  set part [expr { [llength $levels] > 2 ? [lindex $levels 1] : "(top)" }]
  set cell [get_property $leaf ref_name]
  if { ![info exists cell_area($cell)] } {
    set liberty_cell [get_property $leaf liberty_cell]
    set cell_area($cell) [expr { $liberty_cell eq "NULL" ? 0.0 : [get_property $liberty_cell area] }]
  }
  if { ![info exists part_cells($unit,$part)] } {
    set part_cells($unit,$part) 0
    set part_area($unit,$part) 0.0
  }
  incr part_cells($unit,$part)
  set part_area($unit,$part) [expr { $part_area($unit,$part) + $cell_area($cell) }]
}
$leaves finish
foreach key [lsort [array names part_cells]] {
  lassign [split $key ,] unit part
  puts [format "part %s %s %d %.0f" $unit $part $part_cells($key) $part_area($key)]
}

# the worst paths that cross a unit boundary, in one search through every unit pin rather
# than one for each side of each unit
puts "\npaths between units"
set boundary_pins {}
foreach unit [get_cells -filter "is_hierarchical == 1" *] {
  foreach pin [get_pins [get_full_name $unit]/*] {
    if { [get_full_name $pin] ne "[get_full_name $unit]/clk" } {
      lappend boundary_pins $pin
    }
  }
}
foreach path [find_timing_paths -through $boundary_pins -group_path_count 20 \
                -endpoint_path_count 1 -sort_by_slack] {
  puts "path [path_line $path]"
}

puts "\nworst paths"
set paths [find_timing_paths -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
foreach path $paths {
  puts "path [path_line $path]"
}

puts "\nworst path"
set worst [lindex $paths 0]
report_checks -path_delay max -from [get_property $worst startpoint] \
  -to [get_property $worst endpoint] -fields {fanout} -digits 0
puts "\nend of report"
