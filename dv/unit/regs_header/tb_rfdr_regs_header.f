--top-module tb_rfdr_regs_header
dv/tb/rfdr_regs_pkg.sv
dv/unit/regs_header/regs_header.c
dv/unit/regs_header/tb_rfdr_regs_header.sv
