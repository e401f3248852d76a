--top-module tb_rfdr_lane_engine
--timing
+incdir+dv/unit/stripe_writer
-LDFLAGS -lz
rtl/rfdr_pkg.sv
rtl/rfdr_crc_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_crc32.sv
rtl/rfdr_lane_engine.sv
dv/unit/stripe_writer/tb_stripe_pkg.sv
dv/unit/stripe_writer/tb_stripe_flash.sv
dv/unit/stripe_writer/tb_rfdr_lane_engine.sv
dv/unit/stripe_writer/tb_stripe_zlib.c
