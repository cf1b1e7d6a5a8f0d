set clk_period 1667

# unit port budgets. the driving unit meets output_max and the receiving unit input_max, and the
# two add up to the period. the receiving unit counts on input_min after the edge, which the
# driving unit provides through an output_min of the same size with the sign turned. most
# outputs leave a register, so the receiving unit gets the larger share
set input_max 600
set output_max [expr { $clk_period - $input_max }]
set input_min 50
set output_min [expr { -$input_min }]

# the rst_n of a unit is core_rst_n from the second flop of gal_rst_sync, so its rise is
# launched by a clock edge and carried to the unit's reset pins by gal_top's reset buffers
set reset_max 500
set reset_min 50

create_clock -name clk -period $clk_period [get_ports clk]

# port delays are referred to the clock pin of one register of the unit, because the units on
# both sides of a port hang on the same balanced clock tree. referred to the ideal edge, every
# input would look one insertion delay early and the inputs would fill with hold buffers
set clock_reference [lindex [all_registers -clock_pins] 0]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $input_max -clock clk -reference_pin $clock_reference $data_inputs
set_input_delay -min $input_min -clock clk -reference_pin $clock_reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $clock_reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $clock_reference [all_outputs]

# connections split otherwise, as driving unit, receiving unit, ports and the receiving unit's
# input delay, which is the driving unit's share of the cycle. gal_tree passes crc_tree_stop
# and crc_tree_room on to tree_node_go, and gal_enc_load answers rd_seg and rd_index on
# rd_data, in the same cycle, so each of these units keeps room between its own two budgets.
# before placement the read select of gal_crc's verdict queue drives about 120 loads from one
# cell, so gal_srch gives part of its side of a verdict to gal_crc. the buffer field, the top
# bit, picks the pair in gal_srch and keeps the default split
set port_shares {
  gal_crc gal_tree {crc_tree_stop crc_tree_room} 400
  gal_tree gal_node {tree_node_go} 800
  gal_enc_asm gal_enc_load {rd_seg rd_index} 400
  gal_enc_load gal_enc_asm {rd_data} 934
  gal_crc gal_srch {crc_srch_verdict} 1000
}

# connections that pass through the own cells of gal_cons or gal_enc with no register on the
# way. these cells are not laid out, so the driving side and the receiving part leave them a
# share of the cycle. a row holds the driving unit and its outputs, the receiving part and its
# inputs, then the driving, own-cell and receiving shares, which add up to the period. a port
# on several rows must get the same share on each
set own_cell_shares {
  gal_host {host_enc_abort} gal_enc_load {start_valid} 400 567 700
  gal_host {host_enc_abort} gal_enc_asm {start_valid mask_open} 400 567 700
  gal_enc_asm {idle} gal_enc_asm {start_valid} 500 467 700
  gal_cons_rank {idle} gal_cons_rank {start_valid} 400 467 800
  gal_cons_rank {idle} gal_cons_pi {start_valid} 400 517 750
  gal_cons_rank {idle} gal_cons_sched {start_valid} 400 517 750
  gal_cons_pi {busy} gal_cons_rank {start_valid} 500 367 800
  gal_cons_pi {busy} gal_cons_rank
    {start_n_log2 start_mode start_e start_k start_pc_count start_pc_wm} 500 667 500
  gal_cons_pi {busy} gal_cons_pi {start_valid} 500 417 750
  gal_cons_pi {busy} gal_cons_sched {start_valid} 500 417 750
  gal_cons_sched {info_ready} gal_cons_rank {beat_ready} 400 467 800
  gal_cons_rank {beat_valid} gal_cons_sched {info_valid} 400 467 800
  gal_cons_rank {beat_frozen} gal_cons_sched {info_word} 600 467 600
}

proc port_bits { name } {
  set bits {}
  foreach port [get_ports -quiet "$name*"] {
    if { [regexp [format {^%s(\[[0-9]+\])?$} $name] [get_full_name $port]] } {
      lappend bits $port
    }
  }
  return $bits
}

proc verdict_buffer_bits { } {
  set bits [port_bits crc_srch_verdict]
  set engines [llength [port_bits crc_srch_verdict_valid]]
  if { [llength $bits] < 2 || !$engines } {
    return {}
  }
  set width [expr { [llength $bits] / $engines }]
  set buffer_bits {}
  foreach port $bits {
    regexp {\[([0-9]+)\]$} [get_full_name $port] -> index
    if { $index % $width == $width - 1 } {
      lappend buffer_bits $port
    }
  }
  return $buffer_bits
}

# a share whose port is missing on one side would leave the other side's budget unmatched, and
# OpenSTA takes an empty port list without a word, so the unit stops here instead
proc share_bits { name } {
  set bits [port_bits $name]
  if { ![llength $bits] } {
    error "[current_design] has no port $name for its share in syn/constraint.sdc"
  }
  return $bits
}

set design [current_design]
foreach { driver receiver names share } $port_shares {
  foreach name $names {
    if { $design eq $receiver } {
      set_input_delay -max $share -clock clk -reference_pin $clock_reference [share_bits $name]
    } elseif { $design eq $driver } {
      set_output_delay -max [expr { $clk_period - $share }] -clock clk \
        -reference_pin $clock_reference [share_bits $name]
    }
  }
}

# own-cell shares, gathered per port first so that two rows cannot give one port two budgets
array unset own_share
foreach { driver outputs receiver inputs driving own receiving } $own_cell_shares {
  if { $driving + $own + $receiving != $clk_period } {
    error "the shares of $driver to $receiver in syn/constraint.sdc do not add up to the period"
  }
  foreach unit [list $driver $receiver] side {output input} names [list $outputs $inputs] \
    share [list $driving $receiving] {
    if { $design ne $unit } {
      continue
    }
    foreach name $names {
      if { [info exists own_share($side,$name)] && $own_share($side,$name) != $share } {
        error "$design has two shares of $name in syn/constraint.sdc"
      }
      set own_share($side,$name) $share
    }
  }
}
foreach key [lsort [array names own_share]] {
  lassign [split $key ,] side name
  set delay [expr { $clk_period - $own_share($key) }]
  if { $side eq "input" } {
    set_input_delay -max $delay -clock clk -reference_pin $clock_reference [share_bits $name]
  } else {
    set_output_delay -max $delay -clock clk -reference_pin $clock_reference [share_bits $name]
  }
}

set buffer_bits [verdict_buffer_bits]
if { $design in {gal_crc gal_srch} && ![llength $buffer_bits] } {
  error "$design has no buffer field in crc_srch_verdict for its share in syn/constraint.sdc"
}
if { [llength $buffer_bits] && $design eq "gal_srch" } {
  set_input_delay -max $input_max -clock clk -reference_pin $clock_reference $buffer_bits
} elseif { [llength $buffer_bits] && $design eq "gal_crc" } {
  set_output_delay -max $output_max -clock clk -reference_pin $clock_reference $buffer_bits
}

if { $design eq "gal_top" } {
  # the board reset is asynchronous and meets only the clear pins of gal_rst_sync, whose
  # second flop launches the release that every unit's recovery and removal checks time
  set_false_path -from [get_ports rst_n]
} else {
  set_input_delay -max $reset_max -clock clk -reference_pin $clock_reference [get_ports rst_n]
  set_input_delay -min $reset_min -clock clk -reference_pin $clock_reference [get_ports rst_n]
}
