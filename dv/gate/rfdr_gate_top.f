--x-initial-edge
--timing
--no-sched-zero-delay
+define+FUNCTIONAL
-LDFLAGS -lz
+incdir+dv/tb
dv/tb/rfdr_tb.vlt
dv/unit/common/pdk_models.vlt
dv/gate/rfdr_gate.vlt
rtl/rfdr_pkg.sv
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_1024x64_c2_bm_bist.v
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_256x32_c2_bm_bist.v
$RFDR_GATE_CELLS
dv/tb/rfdr_regs_pkg.sv
dv/tb/rfdr_tb_cfg_pkg.sv
dv/tb/rfdr_zlib.c
dv/tb/rfdr_ref_pkg.sv
dv/tb/rfdr_tb_if.sv
dv/tb/rfdr_tb_pkg.sv
dv/tb/rfdr_tb_top.sv
