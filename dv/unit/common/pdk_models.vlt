`verilator_config

// the PDK's own functional SRAM models are used as delivered
lint_off -rule WIDTHTRUNC -file "*/sg13g2_sram/verilog/*"
