--timing
+incdir+dv/unit/framer
-LDFLAGS -lz
rtl/rfdr_pkg.sv
rtl/rfdr_crc_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_crc32.sv
rtl/rfdr_framer_words.sv
rtl/rfdr_framer_pack.sv
rtl/rfdr_framer.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/framer/tb_zlib_crc.cpp
dv/unit/framer/tb_rfdr_framer.sv
