set clk_period 1667

# unit port budgets. the driving unit meets output_max and the receiving unit input_max, and the
# two add up to the period. the receiving unit counts on input_min after the edge, which the
# driving unit provides through an output_min of the same size with the sign turned
set input_max 834
set output_max 833
set input_min 50
set output_min -50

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

if { [current_design] eq "gal_top" } {
  # the board reset is asynchronous and meets only the clear pins of gal_rst_sync, whose
  # second flop launches the release that every unit's recovery and removal checks time
  set_false_path -from [get_ports rst_n]
} else {
  set_input_delay -max $reset_max -clock clk -reference_pin $clock_reference [get_ports rst_n]
  set_input_delay -min $reset_min -clock clk -reference_pin $clock_reference [get_ports rst_n]
}
