yosys -import

set build $::env(RFDR_BUILD)

# cells from their Liberty functions, so Verilator reads the netlist as plain logic, and the
# macros left to their functional models
read_liberty -ignore_miss_func $::env(RFDR_STDCELL_LIB)
foreach lib $::env(RFDR_SRAM_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(RFDR_NETLIST)
hierarchy -check -top $::env(RFDR_TOP)
flatten
hierarchy -top $::env(RFDR_TOP)
opt_clean
write_verilog -noattr $build/rfdr_top_cells.v
