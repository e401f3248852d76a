--top-module tb_rfdr_space_mgr_bbt_race
--timing
dv/unit/space_mgr/tb_rfdr_space_mgr.vlt
rtl/rfdr_pkg.sv
rtl/rfdr_space_mgr.sv
dv/unit/space_mgr/tb_rfdr_space_mgr_bbt_race.sv
