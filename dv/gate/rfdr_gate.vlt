`verilator_config

// the netlist is written by synthesis and read as it is
lint_off -file "*/gate/rfdr_top_cells.v"

// the netlist is synthesized with the default configuration, which the testbench's TbCfg equals
// when no lane count is forced, and keeps no parameters
lint_off -rule PINNOTFOUND -file "*dv/tb/rfdr_tb_top.sv"
