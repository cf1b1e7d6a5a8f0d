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
# share. gal_tree passes crc_tree_stop and crc_tree_room on to tree_node_go, and gal_enc_load
# answers rd_seg and rd_index on rd_data, in the same cycle, so each of these units keeps room
# between its own two budgets. before placement the read select of gal_crc's verdict queue
# drives about 120 loads from one cell, so gal_srch gives part of its side of a verdict to
# gal_crc. the buffer field, the top bit, picks the pair in gal_srch and keeps the default split
set port_shares {
  gal_crc gal_tree {crc_tree_stop crc_tree_room} 400
  gal_tree gal_node {tree_node_go} 800
  gal_enc_asm gal_enc_load {rd_seg rd_index} 400
  gal_enc_load gal_enc_asm {rd_data} 934
  gal_crc gal_srch {crc_srch_verdict} 1000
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
