yosys -import

set build $::env(RFDR_BUILD)

# the netlist is read for its ports only
read_verilog -lib $::env(RFDR_NETLIST)
read_slang --top rfdr_gate_harness rtl/rfdr_pkg.sv dv/gate/rfdr_gate_harness.sv
hierarchy -top rfdr_gate_harness
yosys proc
opt_clean
write_verilog -noattr $build/rfdr_gate_harness.v
