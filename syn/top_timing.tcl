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

# resets are unbuffered until placement, so only data pins are timed up to the reset section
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

# release of core_rst_n at the units. unbuffered, core_rst_n drives every reset pin of the
# design, so each unit's rst_n is moved behind one port buffer, the load of a laid-out unit.
# set_ideal_network and set_ideal_transition change no delay in this OpenSTA, so the buffers
# are put into the netlist
proc reset_error { message } {
  puts "reset check failed: $message"
  exit 1
}

if { ![info exists ::reset_max] || ![info exists ::reset_min] } {
  reset_error "no reset_max or reset_min in $::env(TOP_SDC)"
}
lassign $::env(TOP_PORT_BUFFER) buffer_cell buffer_in buffer_out
if { $buffer_out eq "" || [get_lib_cells -quiet */$buffer_cell] eq "" } {
  reset_error "no port buffer cell in '$::env(TOP_PORT_BUFFER)'"
}
if { ![llength $::env(TOP_MIN_LIBS)] } {
  reset_error "no fast-corner libraries"
}

set port_buffers {}
set index 0
foreach unit [get_cells -filter "is_hierarchical == 1" *] {
  set unit_name [get_full_name $unit]
  set port [get_pins -quiet -of_objects $unit -filter "name == rst_n"]
  if { $port eq "" } {
    reset_error "no rst_n pin on $unit_name"
  }
  set outer [get_nets -quiet -of_objects $port]
  if { $outer in {"" NULL} } {
    reset_error "rst_n of $unit_name is not connected in gal_top"
  }
  set buffer [make_instance rst_n_port_buffer_$index $buffer_cell]
  set buffered [make_net rst_n_port_net_$index]
  disconnect_pin $outer $port
  connect_pin $buffered $port
  connect_pin $outer [get_pins -of_objects $buffer -filter "name == $buffer_in"]
  connect_pin $buffered [get_pins -of_objects $buffer -filter "name == $buffer_out"]
  lappend port_buffers $unit_name [get_pins -of_objects $buffer -filter "name == $buffer_in"]
  incr index
}
if { !$index } {
  reset_error "no unit instances"
}

# the release is late at the slow corner and early at the fast one, so max paths take the slow
# libraries and min paths the fast ones
foreach lib $::env(TOP_MIN_LIBS) {
  if { ![file exists $lib] } {
    reset_error "missing $lib"
  }
  if { [lsearch -exact $::env(TOP_LIBS) $lib] < 0 } {
    read_liberty -min $lib
  }
}
set_operating_conditions -analysis_type bc_wc
set sta_recovery_removal_checks_enabled 1

# the registers of gal_top's own netlist, whose clock pins start the searches below so that
# only their fanout is timed again
set top_clock_pins {}
foreach cell [get_cells -filter "is_hierarchical == 0" *] {
  foreach pin [get_pins -quiet -of_objects $cell -filter "is_register_clock == 1"] {
    lappend top_clock_pins $pin
  }
}
if { ![llength $top_clock_pins] } {
  reset_error "no register in gal_top's own netlist"
}

puts "\nreset release"
puts [format "reset budget %s %s %s" $::reset_max $::reset_min $buffer_cell]
# the arrival is read from report_arrival, because get_property arrival_max_rise crashes this
# OpenSTA before a full search, and report_arrival prints nothing at a hierarchical pin
set clock_name [get_full_name [lindex [all_clocks] 0]]
set rise_pattern "^\\($clock_name \\^\\) r (\[-0-9.\]+):(\[-0-9.\]+) f"
foreach { unit_name input } $port_buffers {
  sta::redirect_string_begin
  report_arrival -digits 1 $input
  set arrivals [sta::redirect_string_end]
  if { ![regexp -line $rise_pattern $arrivals -> early late] } {
    reset_error "no rise of rst_n at $unit_name launched by $clock_name"
  }
  set paths [find_timing_paths -from $top_clock_pins -through $input -path_delay max \
               -group_path_count 1]
  if { ![llength $paths] } {
    reset_error "no reset path from gal_top's registers through rst_n of $unit_name"
  }
  set launch [point_name [get_property [lindex $paths 0] startpoint]]
  puts [format "reset port %s %s %s %s" $unit_name $late $early $launch]
}

# gal_top's own registers. the clear of the synchronizer is the board reset, a false path, so
# only a register that core_rst_n resets would show here
set top_registers {}
foreach pin $top_clock_pins {
  lappend top_registers [get_cells -of_objects $pin]
}
foreach { check delay } { recovery max removal min } {
  foreach path [find_timing_paths -from $top_clock_pins -to $top_registers -path_delay $delay \
                  -path_group asynchronous -group_path_count 100 -endpoint_path_count 1] {
    puts [format "reset register %s %s %.1f" [point_name [get_property $path endpoint]] $check \
            [get_property $path slack]]
  }
}
puts [format "reset registers %d" [llength $top_registers]]
puts "\nend of report"
