rtl/rfdr_pkg.sv
rtl/rfdr_scan_pkg.sv
rtl/rfdr_sequencer_pkg.sv
rtl/rfdr_crc_pkg.sv
rtl/rfdr_fifo.sv
rtl/rfdr_skid.sv
rtl/rfdr_reset_sync.sv
rtl/rfdr_ram_1p.sv
rtl/rfdr_ram_2p.sv
rtl/rfdr_crc32.sv
rtl/rfdr_regs.sv
rtl/rfdr_rings.sv
rtl/rfdr_fetch_dma.sv
rtl/rfdr_sequencer_stream.sv
rtl/rfdr_sequencer_command.sv
rtl/rfdr_sequencer_dispatch.sv
rtl/rfdr_sequencer.sv
rtl/rfdr_framer_words.sv
rtl/rfdr_framer_pack.sv
rtl/rfdr_framer.sv
rtl/rfdr_staging.sv
rtl/rfdr_stripe_size.sv
rtl/rfdr_stripe_book.sv
rtl/rfdr_stripe_deal.sv
rtl/rfdr_stripe_writer.sv
rtl/rfdr_lane_engine.sv
rtl/rfdr_space_mgr.sv
rtl/rfdr_barrier_tracker.sv
rtl/rfdr_scan_lane.sv
rtl/rfdr_scan_issue.sv
rtl/rfdr_scan_check.sv
rtl/rfdr_scan_ctrl.sv
rtl/rfdr_scan_destripe.sv
rtl/rfdr_scan_crc.sv
rtl/rfdr_scan_parse.sv
rtl/rfdr_scan_report.sv
rtl/rfdr_scanner.sv
rtl/rfdr_replay_dma.sv
rtl/rfdr_top.sv
