--timing
rtl/rfdr_pkg.sv
rtl/rfdr_sequencer_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_sequencer_stream.sv
rtl/rfdr_sequencer_command.sv
rtl/rfdr_sequencer_dispatch.sv
rtl/rfdr_sequencer.sv
rtl/rfdr_barrier_tracker.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/sequencer/tb_rfdr_sequencer.sv
