--timing
-LDFLAGS -lz
dv/tb/rfdr_tb.vlt
dv/unit/scanner/tb_rfdr_scanner.vlt
rtl/rfdr_pkg.sv
rtl/rfdr_scan_pkg.sv
rtl/rfdr_crc_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_ram_1p.sv
rtl/rfdr_ram_2p.sv
rtl/rfdr_staging.sv
rtl/rfdr_scan_lane.sv
rtl/rfdr_scan_issue.sv
rtl/rfdr_scan_check.sv
rtl/rfdr_scan_ctrl.sv
rtl/rfdr_scan_destripe.sv
rtl/rfdr_scan_crc.sv
rtl/rfdr_scan_parse.sv
rtl/rfdr_scan_report.sv
rtl/rfdr_scanner.sv
dv/tb/rfdr_zlib.c
dv/tb/rfdr_tb_cfg_pkg.sv
dv/tb/rfdr_ref_pkg.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/scanner/tb_rfdr_scanner.sv
