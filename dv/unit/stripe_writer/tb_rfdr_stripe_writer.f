--top-module tb_rfdr_stripe_writer
--timing
-LDFLAGS -lz
rtl/rfdr_pkg.sv
rtl/rfdr_crc_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_crc32.sv
rtl/rfdr_stripe_size.sv
rtl/rfdr_stripe_book.sv
rtl/rfdr_stripe_deal.sv
rtl/rfdr_stripe_writer.sv
rtl/rfdr_lane_engine.sv
dv/unit/stripe_writer/tb_stripe_pkg.sv
dv/unit/stripe_writer/tb_stripe_flash.sv
dv/formal/rfdr_stripe_deal_check.sv
dv/unit/stripe_writer/tb_rfdr_stripe_writer.sv
dv/unit/stripe_writer/tb_stripe_zlib.c
