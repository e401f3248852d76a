--timing
--no-sched-zero-delay
rtl/rfdr_ram_1p.sv
rtl/rfdr_ram_2p.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/common/tb_rfdr_ram.sv
