set clk_period 1667
set input_max 500
set input_min 50
set output_max 500
set output_min 50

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

# rst_n is asserted asynchronously and released through the synchronizer
set_false_path -from [get_ports rst_n]
