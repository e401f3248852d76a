# The SRAM macros are clocked through their own balancing buffers, and the fetch DMA layout lost
# 0.31 ns of hold slack into a macro between the estimate before routing and the routed design,
# because the register tree came out faster than estimated, and the staging unit lost 0.59 ns the
# same way into its macros' data pins. Hold into the macros is therefore repaired against 0.7 ns
# more than the other registers, and sign-off takes the margin away again.
set macro_cells [get_cells -hierarchical -quiet -filter "is_memory"]
if {[llength $macro_cells] > 0} {
  set_clock_uncertainty -hold 0.7 [get_pins -of_objects $macro_cells -filter "is_clock"]
}
