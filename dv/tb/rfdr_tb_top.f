// a reset net that powers up low has no falling edge in simulation; the initial edge lets
// asynchronous-reset flops start in reset as in silicon, so the outputs are checked from the first edge
--x-initial-edge
--timing
-LDFLAGS -lz
+incdir+dv/tb
dv/tb/rfdr_tb.vlt
-f rtl/rfdr.f
dv/tb/rfdr_regs_pkg.sv
dv/tb/rfdr_tb_cfg_pkg.sv
dv/tb/rfdr_zlib.c
dv/tb/rfdr_ref_pkg.sv
dv/tb/rfdr_tb_if.sv
dv/tb/rfdr_tb_pkg.sv
dv/tb/rfdr_tb_top.sv
