set clk_period 10.417
set io_budget 3.125

create_clock -name clk -period $clk_period [get_ports clk_i]

# inputs and outputs, with 30% of the period for the logic outside the block
set input_ports [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_budget $input_ports
set_input_delay -clock clk -min 0.5 $input_ports
set_output_delay -clock clk -max $io_budget [all_outputs]
set_output_delay -clock clk -min 0.0 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.006 [all_outputs]

# rst_ni is asserted asynchronously and released through the reset synchronizer, so it has no
# single-cycle path to any flop
set_false_path -from [get_ports rst_ni]
