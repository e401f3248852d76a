--top-module tb_rfdr_ref
-LDFLAGS -lz
dv/unit/ref/tb_rfdr_ref.vlt
rtl/rfdr_pkg.sv
dv/tb/rfdr_zlib.c
dv/tb/rfdr_tb_cfg_pkg.sv
dv/tb/rfdr_ref_pkg.sv
dv/unit/ref/tb_rfdr_ref.sv
