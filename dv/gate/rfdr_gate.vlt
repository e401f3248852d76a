`verilator_config

// the netlist is written by synthesis and read as it is
lint_off -file "*/gate/rfdr_top_cells.v"
