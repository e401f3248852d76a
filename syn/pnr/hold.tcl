# The SRAM macros are clocked through their own balancing buffers, and the fetch DMA layout lost
# 0.31 ns of hold slack into a macro between the estimate before routing and the routed design,
# because the register tree came out faster than estimated. Hold into the macros is therefore
# repaired against 0.3 ns more than the other registers, and sign-off takes the margin away again.
set macro_cells [get_cells -hierarchical -quiet -filter "is_memory"]
if {[llength $macro_cells] > 0} {
  set_clock_uncertainty -hold 0.3 [get_pins -of_objects $macro_cells -filter "is_clock"]
}
