set clk_period 10.417
set io_budget 3.125

create_clock -name clk -period $clk_period [get_ports clk_i]

# The logic outside the block runs from the same clock, through the chip's tree, which is balanced
# with the block's own. The ports are therefore timed against the clock as it arrives at one of the
# block's registers (the first by name) rather than at the clock port: once the tree is built, an
# ideal launch at the port would make every input a hold path as long as the whole tree, and every
# output a setup path shortened by it. Before the tree exists the reference pin has no latency, so
# the estimates before clock tree synthesis are unchanged. The skew of the block's own tree is the
# error of this model; the layout report gives the reference pin's latency beside the tree's range.
set io_reference {}
foreach pin [all_registers -clock_pins] {
  lappend io_reference [get_full_name $pin]
}
set io_reference_pin [get_pins [lindex [lsort $io_reference] 0]]

# inputs and outputs, with 30% of the period for the logic outside the block
set input_ports [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_budget -reference_pin $io_reference_pin $input_ports
set_input_delay -clock clk -min 0.5 -reference_pin $io_reference_pin $input_ports
set_output_delay -clock clk -max $io_budget -reference_pin $io_reference_pin [all_outputs]
set_output_delay -clock clk -min 0.0 -reference_pin $io_reference_pin [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.006 [all_outputs]

# At the block's top, rst_ni drives the reset synchronizer alone and is released through it, so
# it has no single-cycle path. A unit laid out on its own receives the synchronizer's output at
# its rst_ni port, a single-cycle path to every reset pin, which keeps its input delay and is
# timed for recovery and removal.
if {[current_design] eq "rfdr_top"} {
  set_false_path -from [get_ports rst_ni]
}
