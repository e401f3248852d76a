module rfdr_top
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg,
    parameter type apb_req_t = rfdr_pkg::apb_req_t,
    parameter type apb_rsp_t = rfdr_pkg::apb_rsp_t,
    parameter type axi_req_t = rfdr_pkg::axi_req_t,
    parameter type axi_rsp_t = rfdr_pkg::axi_rsp_t,
    parameter type flash_req_t = rfdr_pkg::flash_req_t,
    parameter type flash_rsp_t = rfdr_pkg::flash_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  apb_req_t                  apb_req_i,
    output apb_rsp_t                  apb_rsp_o,
    output axi_req_t                  axi_req_o,
    input  axi_rsp_t                  axi_rsp_i,
    output flash_req_t [MaxLanes-1:0] flash_req_o,
    input  flash_rsp_t [MaxLanes-1:0] flash_rsp_i,
    output logic                      irq_o
);

  // reset release, one copy per unit
  typedef enum int unsigned {
    RstRegs,
    RstRings,
    RstFetch,
    RstSequencer,
    RstFramer,
    RstStaging,
    RstWriter,
    RstSpace,
    RstBarrier,
    RstScanner,
    RstReplay,
    RstLane
  } reset_copy_e;

  localparam int unsigned ResetCopies = RstLane + MaxLanes;

  logic [ResetCopies-1:0] rst_n;

  // register file and rings
  ring_cfg_t ring_cfg;
  ring_sts_t ring_sts;
  mode_t mode;
  logic quiesced;
  logic units_idle;
  logic quiesced_now;
  logic command_quiesced;
  logic media_fault;
  logic fault_start;
  logic log_full;
  logic erase_fault;
  logic [IrqCount-1:0] irq_event;
  logic err_valid;
  logic [7:0] err_code;
  addr_t err_addr;

  // descriptor path
  logic desc_rd_valid;
  logic desc_rd_ready;
  desc_rd_req_t desc_rd;
  logic desc_beat_valid;
  logic desc_beat_ready;
  rd_beat_t desc_beat;
  logic desc_valid;
  logic desc_ready;
  logic desc_append;
  logic desc_stop;
  logic ring_append;
  desc_t desc;

  // completions
  logic seq_cpl_valid;
  logic seq_cpl_ready;
  cpl_req_t seq_cpl;
  logic framer_cpl_valid;
  logic framer_cpl_ready;
  cpl_req_t framer_cpl;
  logic barrier_cpl_valid;
  logic barrier_cpl_ready;
  cpl_req_t barrier_cpl;
  logic scan_cpl_valid;
  logic scan_cpl_ready;
  cpl_req_t scan_cpl;
  logic cq_cmd_valid;
  logic cq_cmd_ready;
  wr_cmd_t cq_cmd;
  logic cq_beat_valid;
  logic cq_beat_ready;
  wr_beat_t cq_beat;
  logic cq_rsp_valid;
  wr_rsp_t cq_rsp;
  logic cpl_written;
  logic desc_error;
  addr_t desc_error_addr;

  // register side effects
  lsn_t next_lsn;
  logic lsn_wr;
  lsn_t lsn_wdata;
  head_t head;
  logic head_wr;
  head_t head_wdata;
  ckpt_t ckpt;
  logic ckpt_wr;
  ckpt_t ckpt_wdata;
  logic ckpt_refused;
  logic bbt_wr;
  logic [1:0] bbt_lane;
  logic [3:0] bbt_index;
  bbt_entry_t bbt_wdata;
  bbt_entry_t bbt_rdata;
  logic bad_block;

  // sequencer outputs
  logic mode_set;
  logic mode_busy;
  logic gen_request;
  logic gen_open;
  logic lsn_jump;
  logic gen_used;
  logic mode_adopt;
  mode_t mode_new;
  logic scan_valid;
  logic scan_ready;
  scan_cmd_t scan_cmd;
  logic pay_cmd_valid;
  logic pay_cmd_ready;
  pay_cmd_t pay_cmd;
  logic rec_valid;
  logic rec_ready;
  rec_cmd_t rec;
  logic abort_valid;
  logic abort_ready;
  abort_req_t abort_req;
  logic barrier_valid;
  logic barrier_ready;
  barrier_t barrier;
  logic commit_req;
  logic commit_done;
  pos_t commit_end;
  pos_t seq_pos;
  logic append_waiting;
  logic stripe_tight;
  pos_t admit_pos;
  pos_t fetch_pos;

  // payload
  logic pay_valid;
  logic pay_ready;
  rd_beat_t pay;

  // framer outputs
  logic framer_stg_valid;
  logic framer_stg_ready;
  stg_req_t framer_stg;
  logic rpt_valid;
  logic rpt_ready;
  rec_rpt_t rpt;
  pos_t wr_pos;
  pos_t staged_pos;

  // staging clients
  logic writer_stg_valid;
  logic writer_stg_ready;
  stg_req_t writer_stg;
  logic writer_stg_rvalid;
  logic [255:0] writer_stg_rdata;
  logic scan_stg_valid;
  logic scan_stg_ready;
  stg_req_t scan_stg;
  logic scan_stg_rvalid;
  logic [255:0] scan_stg_rdata;

  // stripe writer
  logic loc_valid;
  stripe_loc_t loc;
  logic loc_take;
  logic stripe_done;
  pos_t prog_pos;
  logic [MaxLanes-1:0] prog_valid;
  logic [MaxLanes-1:0] prog_ready;
  prog_cmd_t [MaxLanes-1:0] prog;
  logic [MaxLanes-1:0] prog_go;
  logic [MaxLanes-1:0] prog_drop;
  logic [MaxLanes-1:0] wdata_valid;
  logic [MaxLanes-1:0] wdata_ready;
  logic [MaxLanes-1:0][31:0] wdata;
  logic [MaxLanes-1:0] done_valid;
  prog_done_t [MaxLanes-1:0] done;
  logic [MaxLanes-1:0] replay_req;

  // space manager and lanes
  logic [MaxLanes-1:0] erase_valid;
  logic [MaxLanes-1:0] erase_ready;
  block_t [MaxLanes-1:0] erase_block;
  logic [MaxLanes-1:0] erase_done_valid;
  erase_done_t [MaxLanes-1:0] erase_done;
  logic [MaxLanes-1:0] map_req_valid;
  map_req_t [MaxLanes-1:0] map_req;
  logic [MaxLanes-1:0] map_rsp_valid;
  block_t [MaxLanes-1:0] map_rsp_block;
  logic [MaxLanes-1:0] spare_req_valid;
  map_req_t [MaxLanes-1:0] spare_req;
  logic [MaxLanes-1:0] spare_rsp_valid;
  spare_rsp_t [MaxLanes-1:0] spare_rsp;
  logic [MaxLanes-1:0][Cfg.SpareBlocks-1:0] spare_used;

  // scanner and lanes
  logic [MaxLanes-1:0] rd_cmd_valid;
  logic [MaxLanes-1:0] rd_cmd_ready;
  read_cmd_t [MaxLanes-1:0] rd_cmd;
  logic [MaxLanes-1:0] rd_valid;
  logic [MaxLanes-1:0] rd_ready;
  fl_beat_t [MaxLanes-1:0] rd;
  logic [MaxLanes-1:0] rd_sts_valid;
  read_sts_t [MaxLanes-1:0] rd_sts;
  logic scan_wr_cmd_valid;
  logic scan_wr_cmd_ready;
  wr_cmd_t scan_wr_cmd;
  logic scan_wr_beat_valid;
  logic scan_wr_beat_ready;
  wr_beat_t scan_wr_beat;
  logic scan_wr_rsp_valid;
  wr_rsp_t scan_wr_rsp;

  // host bus halves
  logic ar_valid;
  logic ar_ready;
  axi_ax_t ar;
  logic r_valid;
  logic r_ready;
  axi_r_t r;
  logic aw_valid;
  logic aw_ready;
  axi_ax_t aw;
  logic w_valid;
  logic w_ready;
  axi_w_t w;
  logic b_valid;
  logic b_ready;
  axi_b_t b;
  logic write_error;
  addr_t write_error_addr;
  logic read_stray;
  logic [3:0] read_stray_id;
  logic write_stray;
  logic [3:0] write_stray_id;

  // idle flags
  logic seq_idle;
  logic fetch_idle;
  logic framer_idle;
  logic writer_idle;
  logic barrier_idle;
  logic space_idle;
  logic scan_idle;
  logic replay_idle;
  logic [MaxLanes-1:0] lane_idle;
  logic desc_idle;
  logic cpl_idle;

  rfdr_reset_sync #(
      .Stages(3),
      .Copies(ResetCopies)
  ) u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // bus assembly
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w        = w;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  assign ar_ready = axi_rsp_i.ar_ready;
  assign r_valid  = axi_rsp_i.r_valid;
  assign r        = axi_rsp_i.r;
  assign aw_ready = axi_rsp_i.aw_ready;
  assign w_ready  = axi_rsp_i.w_ready;
  assign b_valid  = axi_rsp_i.b_valid;
  assign b        = axi_rsp_i.b;

  // interrupt and error sources
  always_comb begin
    irq_event                 = '0;
    irq_event[IrqCompletion]  = cpl_written;
    irq_event[IrqDescError]   = desc_error;
    irq_event[IrqWriteError]  = write_error;
    irq_event[IrqLogFull]     = log_full;
    irq_event[IrqMediaFault]  = media_fault;
    irq_event[IrqBadBlock]    = bad_block;
    irq_event[IrqCkptRefused] = ckpt_refused;
    irq_event[IrqScanDone]    = scan_cpl_valid && scan_cpl_ready;
  end

  // error capture, in order of code
  always_comb begin
    err_valid = 1'b1;
    err_code  = 8'd0;
    err_addr  = '0;
    if (desc_error) begin
      err_code = 8'd1;
      err_addr = desc_error_addr;
    end else if (write_error) begin
      err_code = 8'd2;
      err_addr = write_error_addr;
    end else if (read_stray) begin
      err_code = 8'd3;
      err_addr = addr_t'(read_stray_id);
    end else if (write_stray) begin
      err_code = 8'd3;
      err_addr = addr_t'(write_stray_id);
    end else begin
      err_valid = 1'b0;
    end
  end

  rfdr_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n[RstRegs]),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .ring_cfg_o(ring_cfg),
      .ring_sts_i(ring_sts),
      .mode_o(mode),
      .mode_set_i(mode_set),
      .mode_new_i(mode_new),
      .mode_adopt_i(mode_adopt),
      .next_lsn_i(next_lsn),
      .gen_used_i(gen_used),
      .lsn_wr_o(lsn_wr),
      .lsn_wdata_o(lsn_wdata),
      .lsn_jump_o(lsn_jump),
      .head_i(head),
      .head_wr_o(head_wr),
      .head_wdata_o(head_wdata),
      .ckpt_i(ckpt),
      .ckpt_wr_o(ckpt_wr),
      .ckpt_wdata_o(ckpt_wdata),
      .bbt_wr_o(bbt_wr),
      .bbt_lane_o(bbt_lane),
      .bbt_index_o(bbt_index),
      .bbt_wdata_o(bbt_wdata),
      .bbt_rdata_i(bbt_rdata),
      .unit_idle_i({
        seq_idle,
        fetch_idle,
        framer_idle,
        writer_idle,
        barrier_idle,
        space_idle,
        scan_idle,
        replay_idle,
        &lane_idle
      }),
      .cpl_idle_i(cpl_idle),
      .desc_idle_i(desc_idle),
      .media_fault_i(media_fault),
      .log_full_i(log_full),
      .scanning_i(!scan_idle),
      .quiesced_o(quiesced),
      .irq_event_i(irq_event),
      .err_valid_i(err_valid),
      .err_code_i(err_code),
      .err_addr_i(err_addr),
      .irq_o(irq_o)
  );

  rfdr_rings #(
      .Cfg(Cfg)
  ) u_rings (
      .clk_i              (clk_i),
      .rst_ni             (rst_n[RstRings]),
      .ring_cfg_i         (ring_cfg),
      .ring_sts_o         (ring_sts),
      .desc_rd_valid_o    (desc_rd_valid),
      .desc_rd_ready_i    (desc_rd_ready),
      .desc_rd_o          (desc_rd),
      .desc_beat_valid_i  (desc_beat_valid),
      .desc_beat_ready_o  (desc_beat_ready),
      .desc_beat_i        (desc_beat),
      .desc_valid_o       (desc_valid),
      .desc_ready_i       (desc_ready),
      .desc_o             (desc),
      .desc_append_o      (desc_append),
      .desc_stop_o        (desc_stop),
      .append_held_o      (ring_append),
      .seq_cpl_valid_i    (seq_cpl_valid),
      .seq_cpl_ready_o    (seq_cpl_ready),
      .seq_cpl_i          (seq_cpl),
      .framer_cpl_valid_i (framer_cpl_valid),
      .framer_cpl_ready_o (framer_cpl_ready),
      .framer_cpl_i       (framer_cpl),
      .barrier_cpl_valid_i(barrier_cpl_valid),
      .barrier_cpl_ready_o(barrier_cpl_ready),
      .barrier_cpl_i      (barrier_cpl),
      .scan_cpl_valid_i   (scan_cpl_valid),
      .scan_cpl_ready_o   (scan_cpl_ready),
      .scan_cpl_i         (scan_cpl),
      .cq_cmd_valid_o     (cq_cmd_valid),
      .cq_cmd_ready_i     (cq_cmd_ready),
      .cq_cmd_o           (cq_cmd),
      .cq_beat_valid_o    (cq_beat_valid),
      .cq_beat_ready_i    (cq_beat_ready),
      .cq_beat_o          (cq_beat),
      .cq_rsp_valid_i     (cq_rsp_valid),
      .cq_rsp_i           (cq_rsp),
      .cpl_written_o      (cpl_written),
      .desc_error_o       (desc_error),
      .desc_error_addr_o  (desc_error_addr),
      .desc_idle_o        (desc_idle),
      .cpl_idle_o         (cpl_idle)
  );

  rfdr_fetch_dma #(
      .Cfg(Cfg)
  ) u_fetch_dma (
      .clk_i            (clk_i),
      .rst_ni           (rst_n[RstFetch]),
      .desc_rd_valid_i  (desc_rd_valid),
      .desc_rd_ready_o  (desc_rd_ready),
      .desc_rd_i        (desc_rd),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_ready_i(desc_beat_ready),
      .desc_beat_o      (desc_beat),
      .pay_cmd_valid_i  (pay_cmd_valid),
      .pay_cmd_ready_o  (pay_cmd_ready),
      .pay_cmd_i        (pay_cmd),
      .admit_pos_i      (fetch_pos),
      .pay_valid_o      (pay_valid),
      .pay_ready_i      (pay_ready),
      .pay_o            (pay),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready),
      .ar_o             (ar),
      .r_valid_i        (r_valid),
      .r_ready_o        (r_ready),
      .r_i              (r),
      .stray_o          (read_stray),
      .stray_id_o       (read_stray_id),
      .idle_o           (fetch_idle)
  );

  rfdr_sequencer #(
      .Cfg(Cfg)
  ) u_sequencer (
      .clk_i           (clk_i),
      .rst_ni          (rst_n[RstSequencer]),
      .desc_valid_i    (desc_valid),
      .desc_ready_o    (desc_ready),
      .desc_i          (desc),
      .desc_append_i   (desc_append),
      .desc_stop_i     (desc_stop),
      .ring_append_i   (ring_append),
      .mode_i          (mode),
      .quiesced_i      (command_quiesced),
      .fault_start_i   (fault_start),
      .next_lsn_o      (next_lsn),
      .lsn_wr_i        (lsn_wr),
      .lsn_wdata_i     (lsn_wdata),
      .mode_set_o      (mode_set),
      .mode_new_o      (mode_new),
      .mode_busy_i     (mode_busy),
      .gen_open_i      (gen_open),
      .gen_request_o   (gen_request),
      .mode_adopt_o    (mode_adopt),
      .scan_valid_o    (scan_valid),
      .scan_ready_i    (scan_ready),
      .scan_o          (scan_cmd),
      .scan_busy_i     (!scan_idle),
      .pay_cmd_valid_o (pay_cmd_valid),
      .pay_cmd_ready_i (pay_cmd_ready),
      .pay_cmd_o       (pay_cmd),
      .rec_valid_o     (rec_valid),
      .rec_ready_i     (rec_ready),
      .rec_o           (rec),
      .abort_valid_i   (abort_valid),
      .abort_ready_o   (abort_ready),
      .abort_i         (abort_req),
      .barrier_valid_o (barrier_valid),
      .barrier_ready_i (barrier_ready),
      .barrier_o       (barrier),
      .commit_req_i    (commit_req),
      .commit_done_o   (commit_done),
      .commit_end_o    (commit_end),
      .seq_pos_o       (seq_pos),
      .append_waiting_o(append_waiting),
      .stripe_tight_o  (stripe_tight),
      .prog_pos_i      (prog_pos),
      .writer_idle_i   (writer_idle),
      .admit_pos_o     (admit_pos),
      .fetch_pos_o     (fetch_pos),
      .cpl_valid_o     (seq_cpl_valid),
      .cpl_ready_i     (seq_cpl_ready),
      .cpl_o           (seq_cpl),
      .idle_o          (seq_idle)
  );

  rfdr_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i        (clk_i),
      .rst_ni       (rst_n[RstFramer]),
      .rec_valid_i  (rec_valid),
      .rec_ready_o  (rec_ready),
      .rec_i        (rec),
      .pay_valid_i  (pay_valid),
      .pay_ready_o  (pay_ready),
      .pay_i        (pay),
      .admit_pos_i  (admit_pos),
      .stg_valid_o  (framer_stg_valid),
      .stg_ready_i  (framer_stg_ready),
      .stg_o        (framer_stg),
      .rpt_valid_o  (rpt_valid),
      .rpt_ready_i  (rpt_ready),
      .rpt_o        (rpt),
      .wr_pos_o     (wr_pos),
      .staged_pos_o (staged_pos),
      .cpl_valid_o  (framer_cpl_valid),
      .cpl_ready_i  (framer_cpl_ready),
      .cpl_o        (framer_cpl),
      .abort_valid_o(abort_valid),
      .abort_ready_i(abort_ready),
      .abort_o      (abort_req),
      .idle_o       (framer_idle)
  );

  rfdr_staging #(
      .Cfg(Cfg)
  ) u_staging (
      .clk_i          (clk_i),
      .rst_ni         (rst_n[RstStaging]),
      .framer_valid_i (framer_stg_valid),
      .framer_ready_o (framer_stg_ready),
      .framer_i       (framer_stg),
      .writer_valid_i (writer_stg_valid),
      .writer_ready_o (writer_stg_ready),
      .writer_i       (writer_stg),
      .writer_rvalid_o(writer_stg_rvalid),
      .writer_rdata_o (writer_stg_rdata),
      .scan_valid_i   (scan_stg_valid),
      .scan_ready_o   (scan_stg_ready),
      .scan_i         (scan_stg),
      .scan_rvalid_o  (scan_stg_rvalid),
      .scan_rdata_o   (scan_stg_rdata)
  );

  rfdr_stripe_writer #(
      .Cfg(Cfg)
  ) u_stripe_writer (
      .clk_i        (clk_i),
      .rst_ni       (rst_n[RstWriter]),
      .mode_i       (mode),
      .mode_set_i   (mode_set),
      .next_lsn_i   (next_lsn),
      .lsn_wr_i     (lsn_wr),
      .rpt_valid_i  (rpt_valid),
      .rpt_ready_o  (rpt_ready),
      .rpt_i        (rpt),
      .wr_pos_i     (wr_pos),
      .seq_pos_i    (seq_pos),
      .stg_valid_o  (writer_stg_valid),
      .stg_ready_i  (writer_stg_ready),
      .stg_o        (writer_stg),
      .stg_rvalid_i (writer_stg_rvalid),
      .stg_rdata_i  (writer_stg_rdata),
      .loc_valid_i  (loc_valid),
      .loc_i        (loc),
      .loc_take_o   (loc_take),
      .prog_valid_o (prog_valid),
      .prog_ready_i (prog_ready),
      .prog_o       (prog),
      .prog_go_o    (prog_go),
      .prog_drop_o  (prog_drop),
      .wdata_valid_o(wdata_valid),
      .wdata_ready_i(wdata_ready),
      .wdata_o      (wdata),
      .done_valid_i (done_valid),
      .done_i       (done),
      .replay_req_i (replay_req),
      .erase_fault_i(erase_fault),
      .prog_pos_o   (prog_pos),
      .stripe_done_o(stripe_done),
      .media_fault_o(media_fault),
      .fault_start_o(fault_start),
      .idle_o       (writer_idle)
  );

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_lane
    rfdr_lane_engine #(
        .Cfg        (Cfg),
        .Lane       (lane),
        .flash_req_t(flash_req_t),
        .flash_rsp_t(flash_rsp_t)
    ) u_lane_engine (
        .clk_i             (clk_i),
        .rst_ni            (rst_n[RstLane+lane]),
        .flash_req_o       (flash_req_o[lane]),
        .flash_rsp_i       (flash_rsp_i[lane]),
        .prog_valid_i      (prog_valid[lane]),
        .prog_ready_o      (prog_ready[lane]),
        .prog_i            (prog[lane]),
        .prog_go_i         (prog_go[lane]),
        .prog_drop_i       (prog_drop[lane]),
        .wdata_valid_i     (wdata_valid[lane]),
        .wdata_ready_o     (wdata_ready[lane]),
        .wdata_i           (wdata[lane]),
        .done_valid_o      (done_valid[lane]),
        .done_o            (done[lane]),
        .replay_req_o      (replay_req[lane]),
        .map_req_valid_o   (map_req_valid[lane]),
        .map_req_o         (map_req[lane]),
        .map_rsp_valid_i   (map_rsp_valid[lane]),
        .map_rsp_block_i   (map_rsp_block[lane]),
        .spare_req_valid_o (spare_req_valid[lane]),
        .spare_req_o       (spare_req[lane]),
        .spare_rsp_valid_i (spare_rsp_valid[lane]),
        .spare_rsp_i       (spare_rsp[lane]),
        .erase_valid_i     (erase_valid[lane]),
        .erase_ready_o     (erase_ready[lane]),
        .erase_block_i     (erase_block[lane]),
        .erase_done_valid_o(erase_done_valid[lane]),
        .erase_done_o      (erase_done[lane]),
        .rd_cmd_valid_i    (rd_cmd_valid[lane]),
        .rd_cmd_ready_o    (rd_cmd_ready[lane]),
        .rd_cmd_i          (rd_cmd[lane]),
        .rd_valid_o        (rd_valid[lane]),
        .rd_ready_i        (rd_ready[lane]),
        .rd_o              (rd[lane]),
        .rd_sts_valid_o    (rd_sts_valid[lane]),
        .rd_sts_o          (rd_sts[lane]),
        .idle_o            (lane_idle[lane])
    );
  end

  // Mode and scan commands need the register file's quiet window and also the idle flags of their
  // own cycle, because the window is a cycle late and something may start between the two.
  assign units_idle = seq_idle && fetch_idle && framer_idle && writer_idle && barrier_idle
      && space_idle && scan_idle && replay_idle && (&lane_idle);
  assign quiesced_now = media_fault || units_idle;
  assign command_quiesced = quiesced && quiesced_now;

  rfdr_space_mgr #(
      .Cfg(Cfg)
  ) u_space_mgr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n[RstSpace]),
      .mode_i            (mode),
      .mode_set_i        (mode_set),
      .mode_new_i        (mode_new),
      .loc_valid_o       (loc_valid),
      .loc_o             (loc),
      .loc_take_i        (loc_take),
      .stripe_done_i     (stripe_done),
      .media_fault_i     (media_fault),
      .erase_valid_o     (erase_valid),
      .erase_ready_i     (erase_ready),
      .erase_block_o     (erase_block),
      .erase_done_valid_i(erase_done_valid),
      .erase_done_i      (erase_done),
      .map_req_valid_i   (map_req_valid),
      .map_req_i         (map_req),
      .map_rsp_valid_o   (map_rsp_valid),
      .map_rsp_block_o   (map_rsp_block),
      .spare_req_valid_i (spare_req_valid),
      .spare_req_i       (spare_req),
      .spare_rsp_valid_o (spare_rsp_valid),
      .spare_rsp_o       (spare_rsp),
      .spare_used_o      (spare_used),
      .head_o            (head),
      .head_wr_i         (head_wr),
      .head_wdata_i      (head_wdata),
      .ckpt_o            (ckpt),
      .ckpt_wr_i         (ckpt_wr),
      .ckpt_wdata_i      (ckpt_wdata),
      .ckpt_refused_o    (ckpt_refused),
      .bbt_wr_i          (bbt_wr),
      .bbt_lane_i        (bbt_lane),
      .bbt_index_i       (bbt_index),
      .bbt_wdata_i       (bbt_wdata),
      .bbt_rdata_o       (bbt_rdata),
      .bad_block_o       (bad_block),
      .log_full_o        (log_full),
      .erase_fault_o     (erase_fault),
      .mode_busy_o       (mode_busy),
      .gen_request_i     (gen_request),
      .gen_open_o        (gen_open),
      .lsn_jump_i        (lsn_jump),
      .gen_used_o        (gen_used),
      .idle_o            (space_idle)
  );

  rfdr_barrier_tracker #(
      .Cfg(Cfg)
  ) u_barrier_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_n[RstBarrier]),
      .mode_i          (mode),
      .barrier_valid_i (barrier_valid),
      .barrier_ready_o (barrier_ready),
      .barrier_i       (barrier),
      .seq_pos_i       (seq_pos),
      .append_waiting_i(append_waiting),
      .stripe_tight_i  (stripe_tight),
      .commit_req_o    (commit_req),
      .commit_done_i   (commit_done),
      .commit_end_i    (commit_end),
      .staged_pos_i    (staged_pos),
      .prog_pos_i      (prog_pos),
      .media_fault_i   (media_fault),
      .cpl_valid_o     (barrier_cpl_valid),
      .cpl_ready_i     (barrier_cpl_ready),
      .cpl_o           (barrier_cpl),
      .idle_o          (barrier_idle)
  );

  rfdr_scanner #(
      .Cfg(Cfg)
  ) u_scanner (
      .clk_i          (clk_i),
      .rst_ni         (rst_n[RstScanner]),
      .scan_valid_i   (scan_valid),
      .scan_ready_o   (scan_ready),
      .scan_i         (scan_cmd),
      .ckpt_i         (ckpt),
      .spare_used_i   (spare_used),
      .rd_cmd_valid_o (rd_cmd_valid),
      .rd_cmd_ready_i (rd_cmd_ready),
      .rd_cmd_o       (rd_cmd),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_i           (rd),
      .rd_sts_valid_i (rd_sts_valid),
      .rd_sts_i       (rd_sts),
      .stg_valid_o    (scan_stg_valid),
      .stg_ready_i    (scan_stg_ready),
      .stg_o          (scan_stg),
      .stg_rvalid_i   (scan_stg_rvalid),
      .stg_rdata_i    (scan_stg_rdata),
      .wr_cmd_valid_o (scan_wr_cmd_valid),
      .wr_cmd_ready_i (scan_wr_cmd_ready),
      .wr_cmd_o       (scan_wr_cmd),
      .wr_beat_valid_o(scan_wr_beat_valid),
      .wr_beat_ready_i(scan_wr_beat_ready),
      .wr_beat_o      (scan_wr_beat),
      .wr_rsp_valid_i (scan_wr_rsp_valid),
      .wr_rsp_i       (scan_wr_rsp),
      .cpl_valid_o    (scan_cpl_valid),
      .cpl_ready_i    (scan_cpl_ready),
      .cpl_o          (scan_cpl),
      .idle_o         (scan_idle)
  );

  rfdr_replay_dma #(
      .Cfg(Cfg)
  ) u_replay_dma (
      .clk_i             (clk_i),
      .rst_ni            (rst_n[RstReplay]),
      .cq_cmd_valid_i    (cq_cmd_valid),
      .cq_cmd_ready_o    (cq_cmd_ready),
      .cq_cmd_i          (cq_cmd),
      .cq_beat_valid_i   (cq_beat_valid),
      .cq_beat_ready_o   (cq_beat_ready),
      .cq_beat_i         (cq_beat),
      .cq_rsp_valid_o    (cq_rsp_valid),
      .cq_rsp_o          (cq_rsp),
      .scan_cmd_valid_i  (scan_wr_cmd_valid),
      .scan_cmd_ready_o  (scan_wr_cmd_ready),
      .scan_cmd_i        (scan_wr_cmd),
      .scan_beat_valid_i (scan_wr_beat_valid),
      .scan_beat_ready_o (scan_wr_beat_ready),
      .scan_beat_i       (scan_wr_beat),
      .scan_rsp_valid_o  (scan_wr_rsp_valid),
      .scan_rsp_o        (scan_wr_rsp),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (aw_ready),
      .aw_o              (aw),
      .w_valid_o         (w_valid),
      .w_ready_i         (w_ready),
      .w_o               (w),
      .b_valid_i         (b_valid),
      .b_ready_o         (b_ready),
      .b_i               (b),
      .write_error_o     (write_error),
      .write_error_addr_o(write_error_addr),
      .stray_o           (write_stray),
      .stray_id_o        (write_stray_id),
      .idle_o            (replay_idle)
  );

`ifndef SYNTHESIS
  // payload bursts on the host read port, from address to last beat
  logic [7:0] payload_busy_q;
  logic       payload_ar;
  logic       payload_last;
  logic       payload_open;

  assign payload_ar   = ar_valid && ar_ready && ar.id < AxiIdDescRead;
  assign payload_last = r_valid && r_ready && r.last && r.id < AxiIdDescRead;
  assign payload_open = payload_busy_q != '0 || (ar_valid && ar.id < AxiIdDescRead);

  always_ff @(posedge clk_i or negedge rst_n[RstRegs]) begin
    if (!rst_n[RstRegs]) begin
      payload_busy_q <= '0;
    end else begin
      if (payload_last) begin
        payload_busy_q[r.id[2:0]] <= 1'b0;
      end
      if (payload_ar) begin
        payload_busy_q[ar.id[2:0]] <= 1'b1;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_n[RstRegs]);

  // the sequencer's fault copy follows the stripe writer's flag
  assert property (u_sequencer.media_fault_q == media_fault);

  // quiescence outside a media fault leaves no payload read on the bus, descriptor reads aside
  assert property (quiesced && !$past(media_fault) |-> !payload_open);

  // a quiesced-only write lands on a log where nothing has started since it was judged
  assert property ((lsn_wr || head_wr || bbt_wr) && !media_fault && !$past(
      media_fault
  ) |-> units_idle && cpl_idle && desc_idle);
  assert property (mode_set && !media_fault && !$past(
      media_fault, 2
  ) |-> fetch_idle && framer_idle && writer_idle && barrier_idle && space_idle && scan_idle &&
      (&lane_idle));
`endif

endmodule
