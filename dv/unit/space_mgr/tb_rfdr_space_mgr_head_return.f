--top-module tb_rfdr_space_mgr_head_return
--timing
--no-sched-zero-delay
+incdir+dv/unit/space_mgr
dv/unit/space_mgr/tb_rfdr_space_mgr.vlt
rtl/rfdr_pkg.sv
rtl/rfdr_space_mgr.sv
dv/formal/rfdr_space_mgr_check.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/space_mgr/tb_rfdr_space_mgr_head_return.sv
