--top-module tb_rfdr_lane_engine_race
--timing
+incdir+dv/unit/stripe_writer
rtl/rfdr_pkg.sv
rtl/rfdr_crc_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_crc32.sv
rtl/rfdr_lane_engine.sv
dv/unit/stripe_writer/tb_rfdr_lane_engine_race.sv
