--timing
--no-sched-zero-delay
rtl/rfdr_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_regs.sv
rtl/rfdr_rings.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/regs/tb_rfdr_regs_rings.sv
