--timing
--no-sched-zero-delay
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_reset_sync.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/common/tb_rfdr_stream_harness.sv
dv/unit/common/tb_rfdr_stream.sv
