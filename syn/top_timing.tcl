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

# worst path into and out of every unit, through its boundary pins
puts "\nunit boundaries"
foreach unit [get_cells -filter "is_hierarchical == 1" *] {
  set name [get_full_name $unit]
  foreach direction {input output} {
    set pins [get_pins -filter "direction == $direction" $name/*]
    set paths [find_timing_paths -through $pins -group_path_count 1 -sort_by_slack]
    if { [llength $paths] } {
      puts "boundary $name $direction [path_line [lindex $paths 0]]"
    } else {
      puts "boundary $name $direction none"
    }
  }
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
