--timing
--no-sched-zero-delay
+incdir+dv/unit/fetch_dma
rtl/rfdr_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_replay_dma.sv
dv/formal/rfdr_axi_burst_check.sv
dv/formal/rfdr_replay_dma_check.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/fetch_dma/tb_rfdr_replay_dma.sv
