source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# resets are unbuffered until placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

# one path group per instance under the top, so each unit gets its own worst slack. A list
# engine wrapper that synthesis kept as a level is looked through, so that its units are grouped
# one by one
proc unit_of { name } {
  set levels [split $name /]
  if { [llength $levels] < 2 } {
    return "(top)"
  }
  set unit [lindex $levels 0]
  if { [string match *u_engine $unit] && [llength $levels] > 2 } {
    set unit $unit/[lindex $levels 1]
  }
  return $unit
}

set units {}
foreach leaf [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set unit [unit_of [get_full_name $leaf]]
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

# list-step loop, stage by stage, with the registers of a stage picked by name. A unit timed
# alone stands for its own instance, and the other units become its input and output ports.
set design $::env(DESIGN_NAME)
set alone [expr { $design eq "gal_top" ? "" : "u_[string range $design 4 end]" }]
set all_leaves [get_cells -hierarchical -filter "is_hierarchical == 0" *]

proc stage_points { unit pattern side } {
  if { $::alone eq "" } {
    set points {}
    if { [info exists ::leaves($unit)] } {
      # the unit's name is compared whole, because a generate index in it reads as a pattern
      set prefix $unit/
      foreach leaf $::leaves($unit) {
        set name [get_full_name $leaf]
        if { [string equal -length [string length $prefix] $prefix $name] &&
             [string match $pattern [string range $name [string length $prefix] end]] } {
          lappend points $leaf
        }
      }
    }
    return $points
  }
  if { $unit ne $::alone } {
    return [expr { $side eq "from" ? [all_inputs -no_clocks] : [all_outputs] }]
  }
  set points {}
  foreach leaf $::all_leaves {
    if { [string match $pattern [get_full_name $leaf]] } {
      lappend points $leaf
    }
  }
  return $points
}

proc stage_name { unit side } {
  if { $::alone eq "" || $unit eq $::alone } {
    return $unit
  }
  return [expr { $side eq "from" ? "(inputs)" : "(outputs)" }]
}

# the stage searches take more than an hour on gal_tree and gal_node, so SYNTH_STAGES=0 leaves
# them out of a run that only needs the netlist and its worst slack
set stage_list {
  u_tree * u_node *
  u_node * u_node *
  u_node * u_sort *_s1*
  u_sort * u_sort *_s2*
  u_sort * u_sort *sort_eng_*
  u_sort * u_tree *
  u_sort * u_node *
  u_sort * u_crc *
  u_crc * u_tree *
  u_tree * u_tree *
}
if { [info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) eq "0" } {
  set stage_list {}
}

# the stages of every list engine of the whole design, each found by its gal_tree instance
# (u_tree at one engine without the wrapper, g_engine[<e>].u_engine.u_tree or
# g_engine[<e>].u_engine/u_tree with it)
set engine_prefixes {}
if { $alone ne "" } {
  set engine_prefixes [list ""]
} else {
  foreach unit $units {
    if { [regexp {^(.*)u_tree$} $unit -> prefix] } {
      lappend engine_prefixes $prefix
    }
  }
}

puts "\nlist-step loop stages (ps)"
if { [llength $stage_list] && ![llength $engine_prefixes] } {
  puts "no list engine found"
}
set stages_done {}
set engine_stages {}
foreach prefix $engine_prefixes {
  foreach {from from_pattern to to_pattern} $stage_list {
    lappend engine_stages $prefix$from $from_pattern $prefix$to $to_pattern
  }
}
foreach {from from_pattern to to_pattern} $engine_stages {
  if { $alone ne "" && $from ne $alone && $to ne $alone } {
    continue
  }
  set from_name [stage_name $from from]
  set to_name [stage_name $to to]
  set to_label [expr { $to_name eq "(outputs)" ? "" : $to_pattern }]
  set stage "$from_name $to_name $to_label"
  if { [lsearch -exact $stages_done $stage] >= 0 } {
    continue
  }
  lappend stages_done $stage
  set from_points [stage_points $from $from_pattern from]
  set to_points [stage_points $to $to_pattern to]
  if { [llength $from_points] && [llength $to_points] } {
    set paths [find_timing_paths -from $from_points -to $to_points -group_path_count 1 \
      -sort_by_slack]
    if { [llength $paths] } {
      set slack [expr { round([get_property [lindex $paths 0] slack]) }]
      puts [format "%-9s -> %-9s %-24s %8d" $from_name $to_name $to_label $slack]
    }
  }
}

puts "\nfailing endpoints, worst per unit"
report_checks -path_delay max -group_path_count 1 -slack_max 0 -format end

puts "\ntop failing paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -slack_max 0 \
  -sort_by_slack -fields {fanout} -digits 0
