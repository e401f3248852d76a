--timing
--no-sched-zero-delay
rtl/rfdr_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_rings.sv
dv/formal/rfdr_rings_check.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/rings/tb_rfdr_rings.sv
