--top-module tb_rfdr_ram
--timing
--no-sched-zero-delay
+define+SYNTHESIS
+define+FUNCTIONAL
dv/unit/common/pdk_models.vlt
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_1024x64_c2_bm_bist.v
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_256x32_c2_bm_bist.v
rtl/rfdr_ram_1p.sv
rtl/rfdr_ram_2p.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/common/tb_rfdr_ram.sv
