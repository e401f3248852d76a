module rfdr_scanner
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          scan_valid_i,
    output logic                                          scan_ready_o,
    input  scan_cmd_t                                     scan_i,
    // the scan starts at the checkpoint block and epoch, its lsn is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  ckpt_t                                         ckpt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [MaxLanes-1:0][Cfg.SpareBlocks-1:0] spare_used_i,
    output logic      [MaxLanes-1:0]                      rd_cmd_valid_o,
    input  logic      [MaxLanes-1:0]                      rd_cmd_ready_i,
    output read_cmd_t [MaxLanes-1:0]                      rd_cmd_o,
    input  logic      [MaxLanes-1:0]                      rd_valid_i,
    output logic      [MaxLanes-1:0]                      rd_ready_o,
    input  fl_beat_t  [MaxLanes-1:0]                      rd_i,
    input  logic      [MaxLanes-1:0]                      rd_sts_valid_i,
    input  read_sts_t [MaxLanes-1:0]                      rd_sts_i,
    output logic                                          stg_valid_o,
    input  logic                                          stg_ready_i,
    output stg_req_t                                      stg_o,
    input  logic                                          stg_rvalid_i,
    input  logic      [       255:0]                      stg_rdata_i,
    output logic                                          wr_cmd_valid_o,
    input  logic                                          wr_cmd_ready_i,
    output wr_cmd_t                                       wr_cmd_o,
    output logic                                          wr_beat_valid_o,
    input  logic                                          wr_beat_ready_i,
    output wr_beat_t                                      wr_beat_o,
    input  logic                                          wr_rsp_valid_i,
    input  wr_rsp_t                                       wr_rsp_i,
    output logic                                          cpl_valid_o,
    input  logic                                          cpl_ready_i,
    output cpl_req_t                                      cpl_o,
    output logic                                          idle_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Clients = MaxLanes + 2;
  localparam int unsigned ClientCtrl = MaxLanes;
  localparam int unsigned ClientDestripe = MaxLanes + 1;

  typedef enum logic [2:0] {
    ScIdle,
    ScRun,
    ScSettle,
    ScReport,
    ScDrain,
    ScComplete
  } state_e;

  typedef struct packed {
    stg_req_t req;
    logic     destripe;
  } stg_tagged_t;

  state_e                              state_q;
  logic                                scan_ready_q;
  logic                                accept;
  logic                                start_q;
  logic         [         15:0]        tag_q;
  addr_t                               result_q;
  logic         [         15:0]        outstanding_q;
  logic                                write_error_q;
  logic                                report_write;

  // internal channels
  logic         [ScanSlots-1:0]        slot_wait;
  logic         [ MaxLanes-1:0]        lane_cmd_valid;
  logic         [ MaxLanes-1:0]        lane_cmd_ready;
  scan_rd_t     [ MaxLanes-1:0]        lane_cmd;
  logic         [ MaxLanes-1:0]        lane_release;
  logic         [ MaxLanes-1:0]        lane_drop;
  logic         [ MaxLanes-1:0]        lane_done_valid;
  scan_unit_t   [ MaxLanes-1:0]        lane_done;
  logic         [ MaxLanes-1:0]        lane_idle;
  logic         [ MaxLanes-1:0]        lane_stg_valid;
  logic         [ MaxLanes-1:0]        lane_stg_ready;
  scan_line_t   [ MaxLanes-1:0]        lane_stg_line;
  logic         [ MaxLanes-1:0][255:0] lane_stg_data;
  logic                                trl_valid;
  logic                                trl_ready;
  scan_line_t                          trl_line;
  logic                                trl_rvalid;
  logic                                stripe_valid;
  logic                                stripe_ready;
  scan_stripe_t                        stripe;
  logic                                destripe_rd_valid;
  logic                                destripe_rd_ready;
  scan_line_t                          destripe_rd_line;
  logic                                destripe_rvalid;
  logic                                free;
  logic                                destripe_idle;
  logic                                word_valid;
  logic                                word_ready;
  scan_word_t                          word;
  logic                                abandon;
  logic                                close;
  logic                                listed_since_q;
  logic                                recovered;
  logic                                parse_blocked;
  logic                                parse_faulted;
  logic                                parse_idle;
  scan_stats_t                         stats;
  logic                                parse_gap_valid;
  logic                                parse_gap_ready;
  scan_gap_t                           parse_gap;
  scan_gap_t                           parse_entry;
  lsn_t                                first_lsn;
  logic                                ctrl_gap_valid;
  logic                                ctrl_gap_ready;
  scan_gap_t                           ctrl_gap;
  logic         [         15:0]        gap_count;
  block_t                              end_block;
  page_t                               end_page;
  epoch_t                              end_epoch;
  logic                                ctrl_done;
  logic                                report_busy;
  logic                                parse_cmd_valid;
  logic                                parse_cmd_ready;
  wr_cmd_t                             parse_cmd;
  logic                                parse_beat_valid;
  logic                                parse_beat_ready;
  wr_beat_t                            parse_beat;
  logic                                report_cmd_valid;
  logic                                report_cmd_ready;
  wr_cmd_t                             report_cmd;
  logic                                report_beat_valid;
  logic                                report_beat_ready;
  wr_beat_t                            report_beat;
  block_t                              start_block_q;
  page_t                               start_page_q;
  epoch_t                              start_epoch_q;
  addr_t                               dest_q;

  // staging arbiter
  logic         [  Clients-1:0]        client_valid;
  logic         [  Clients-1:0]        client_grant;
  stg_tagged_t  [  Clients-1:0]        client_req;
  logic         [  Clients-1:0]        after_q;
  logic         [  Clients-1:0]        after_valid;
  logic         [  Clients-1:0]        pick;
  logic                                pick_valid;
  stg_tagged_t                         pick_req;
  logic                                stg_accept;
  logic                                stg_valid_q;
  stg_tagged_t                         stg_q;
  logic                                ret_valid;
  logic                                ret_ready;
  logic                                ret_destripe;
  logic         [          3:0]        ret_count;

  // command and completion
  assign accept       = scan_valid_i && scan_ready_o;
  assign scan_ready_o = scan_ready_q;
  assign idle_o       = (state_q == ScIdle);

  // The parts start a cycle after the command is taken, from registers, so the command port
  // does not reach their wide start loads.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      start_block_q <= scan_i.from_position ? scan_i.block : ckpt_i.block;
      start_page_q  <= scan_i.from_position ? scan_i.page : '0;
      start_epoch_q <= scan_i.from_position ? scan_i.epoch : ckpt_i.epoch;
      dest_q        <= scan_i.dest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ScIdle;
      tag_q         <= '0;
      result_q      <= '0;
      outstanding_q <= '0;
      write_error_q <= 1'b0;
      cpl_valid_o   <= 1'b0;
      cpl_o         <= '0;
      scan_ready_q  <= 1'b0;
      start_q       <= 1'b0;
    end else begin
      start_q       <= accept;
      scan_ready_q  <= ((state_q == ScIdle) && !accept) || ((state_q == ScComplete) && cpl_ready_i);
      outstanding_q <= outstanding_q + 16'(wr_cmd_valid_o && wr_cmd_ready_i) - 16'(wr_rsp_valid_i);
      if (wr_rsp_valid_i && wr_rsp_i.err) begin
        write_error_q <= 1'b1;
      end
      case (state_q)
        ScIdle: begin
          if (accept) begin
            state_q       <= ScRun;
            tag_q         <= scan_i.tag;
            result_q      <= scan_i.result;
            write_error_q <= 1'b0;
          end
        end
        ScRun: begin
          if (ctrl_done) state_q <= ScSettle;
        end
        // Every replay write response is in before the result block starts, because the report
        // takes the status into word 0 when it loads that beat.
        ScSettle: begin
          if ((outstanding_q == '0) && !wr_rsp_valid_i) state_q <= ScReport;
        end
        ScReport: begin
          state_q <= ScDrain;
        end
        ScDrain: begin
          if (!report_busy && (outstanding_q == '0) && !(wr_rsp_valid_i)) begin
            state_q      <= ScComplete;
            cpl_valid_o  <= 1'b1;
            cpl_o.result <= stats.tail;
            cpl_o.opcode <= OpScan[3:0];
            cpl_o.status <= write_error_q ? StsWriteError : StsOk;
            cpl_o.tag    <= tag_q;
            cpl_o.w2     <= stats.last;
            cpl_o.w3     <= {14'd0, stats.last_valid, stats.tail_valid, gap_count};
          end
        end
        ScComplete: begin
          if (cpl_ready_i) begin
            cpl_valid_o <= 1'b0;
            state_q     <= ScIdle;
          end
        end
        default: state_q <= ScIdle;
      endcase
    end
  end

  assign report_write = (state_q == ScReport);

  // an entry listed since the last recovered record, other than lsns dropped at a media fault
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_since_q <= 1'b0;
    end else if (start_q || recovered) begin
      listed_since_q <= 1'b0;
    end else if ((parse_gap_valid && parse_gap_ready && (parse_gap.cause != CauseFaultDrop)) ||
                 (ctrl_gap_valid && ctrl_gap_ready)) begin
      listed_since_q <= 1'b1;
    end
  end

  rfdr_scan_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_q),
      .start_block_i    (start_block_q),
      .start_page_i     (start_page_q),
      .start_epoch_i    (start_epoch_q),
      .done_o           (ctrl_done),
      .spare_used_i     (spare_used_i),
      .slot_wait_o      (slot_wait),
      .lane_cmd_valid_o (lane_cmd_valid),
      .lane_cmd_ready_i (lane_cmd_ready),
      .lane_cmd_o       (lane_cmd),
      .lane_release_o   (lane_release),
      .lane_drop_o      (lane_drop),
      .lane_done_valid_i(lane_done_valid),
      .lane_done_i      (lane_done),
      .lane_idle_i      (lane_idle),
      .trl_valid_o      (trl_valid),
      .trl_ready_i      (trl_ready),
      .trl_line_o       (trl_line),
      .trl_rvalid_i     (trl_rvalid),
      .trl_rdata_i      (stg_rdata_i),
      .stripe_valid_o   (stripe_valid),
      .stripe_ready_i   (stripe_ready),
      .stripe_o         (stripe),
      .free_i           (free),
      .destripe_idle_i  (destripe_idle),
      .parse_blocked_i  (parse_blocked),
      .parse_faulted_i  (parse_faulted),
      .parse_idle_i     (parse_idle),
      .listed_since_i   (listed_since_q),
      .stats_i          (stats),
      .abandon_o        (abandon),
      .close_o          (close),
      .gap_valid_o      (ctrl_gap_valid),
      .gap_ready_i      (ctrl_gap_ready),
      .gap_o            (ctrl_gap),
      .first_lsn_o      (first_lsn),
      .end_block_o      (end_block),
      .end_page_o       (end_page),
      .end_epoch_o      (end_epoch)
  );

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_lane
    if (lane < Lanes) begin : g_used
      rfdr_scan_lane #(
          .Cfg (Cfg),
          .Lane(lane)
      ) u_lane (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .slot_wait_i   (slot_wait),
          .cmd_valid_i   (lane_cmd_valid[lane]),
          .cmd_ready_o   (lane_cmd_ready[lane]),
          .cmd_i         (lane_cmd[lane]),
          .release_i     (lane_release[lane]),
          .drop_i        (lane_drop[lane]),
          .rd_cmd_valid_o(rd_cmd_valid_o[lane]),
          .rd_cmd_ready_i(rd_cmd_ready_i[lane]),
          .rd_cmd_o      (rd_cmd_o[lane]),
          .rd_valid_i    (rd_valid_i[lane]),
          .rd_ready_o    (rd_ready_o[lane]),
          .rd_i          (rd_i[lane]),
          .rd_sts_valid_i(rd_sts_valid_i[lane]),
          .rd_sts_i      (rd_sts_i[lane]),
          .stg_valid_o   (lane_stg_valid[lane]),
          .stg_ready_i   (lane_stg_ready[lane]),
          .stg_line_o    (lane_stg_line[lane]),
          .stg_data_o    (lane_stg_data[lane]),
          .done_valid_o  (lane_done_valid[lane]),
          .done_o        (lane_done[lane]),
          .idle_o        (lane_idle[lane])
      );
    end else begin : g_unused
      assign lane_cmd_ready[lane]  = 1'b0;
      assign rd_cmd_valid_o[lane]  = 1'b0;
      assign rd_cmd_o[lane]        = '0;
      assign rd_ready_o[lane]      = 1'b0;
      assign lane_stg_valid[lane]  = 1'b0;
      assign lane_stg_line[lane]   = '0;
      assign lane_stg_data[lane]   = '0;
      assign lane_done_valid[lane] = 1'b0;
      assign lane_done[lane]       = '0;
      assign lane_idle[lane]       = 1'b1;
    end
  end

  rfdr_scan_destripe #(
      .Cfg(Cfg)
  ) u_destripe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stripe_valid_i(stripe_valid),
      .stripe_ready_o(stripe_ready),
      .stripe_i      (stripe),
      .rd_valid_o    (destripe_rd_valid),
      .rd_ready_i    (destripe_rd_ready),
      .rd_line_o     (destripe_rd_line),
      .rd_rvalid_i   (destripe_rvalid),
      .rd_rdata_i    (stg_rdata_i),
      .word_valid_o  (word_valid),
      .word_ready_i  (word_ready),
      .word_o        (word),
      .free_o        (free),
      .idle_o        (destripe_idle)
  );

  rfdr_scan_parse #(
      .Cfg(Cfg)
  ) u_parse (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_q),
      .dest_i         (dest_q),
      .abandon_i      (abandon),
      .listed_since_i (listed_since_q),
      .recovered_o    (recovered),
      .word_valid_i   (word_valid),
      .word_ready_o   (word_ready),
      .word_i         (word),
      .wr_cmd_valid_o (parse_cmd_valid),
      .wr_cmd_ready_i (parse_cmd_ready),
      .wr_cmd_o       (parse_cmd),
      .wr_beat_valid_o(parse_beat_valid),
      .wr_beat_ready_i(parse_beat_ready),
      .wr_beat_o      (parse_beat),
      .gap_valid_o    (parse_gap_valid),
      .gap_ready_i    (parse_gap_ready),
      .gap_o          (parse_gap),
      .stats_o        (stats),
      .faulted_o      (parse_faulted),
      .blocked_o      (parse_blocked),
      .idle_o         (parse_idle)
  );

  // Before any record is replayed, a corrupted record's entry starts at the first lsn field of the
  // first stripe that continued the log. The parser ends an entry whose header did not decode at
  // its first lsn, so that end moves with it.
  always_comb begin
    parse_entry = parse_gap;
    if (!stats.last_valid && (parse_gap.cause == CauseCorruptRecord)) begin
      parse_entry.first = first_lsn;
      if (parse_gap.last == parse_gap.first) parse_entry.last = first_lsn;
    end
  end

  rfdr_scan_report #(
      .Cfg(Cfg)
  ) u_report (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_q),
      .parse_gap_valid_i(parse_gap_valid),
      .parse_gap_ready_o(parse_gap_ready),
      .parse_gap_i      (parse_entry),
      .close_i          (close),
      .ctrl_gap_valid_i (ctrl_gap_valid),
      .ctrl_gap_ready_o (ctrl_gap_ready),
      .ctrl_gap_i       (ctrl_gap),
      .gap_count_o      (gap_count),
      .write_i          (report_write),
      .result_addr_i    (result_q),
      .status_i         (write_error_q ? StsWriteError : StsOk),
      .stats_i          (stats),
      .end_block_i      (end_block),
      .end_page_i       (end_page),
      .end_epoch_i      (end_epoch),
      .wr_cmd_valid_o   (report_cmd_valid),
      .wr_cmd_ready_i   (report_cmd_ready),
      .wr_cmd_o         (report_cmd),
      .wr_beat_valid_o  (report_beat_valid),
      .wr_beat_ready_i  (report_beat_ready),
      .wr_beat_o        (report_beat),
      .busy_o           (report_busy)
  );

  // replay writes until the parser is done, then the result
  assign wr_cmd_valid_o    = parse_cmd_valid || report_cmd_valid;
  assign wr_cmd_o          = report_cmd_valid ? report_cmd : parse_cmd;
  assign parse_cmd_ready   = wr_cmd_ready_i && !report_cmd_valid;
  assign report_cmd_ready  = wr_cmd_ready_i;
  assign wr_beat_valid_o   = parse_beat_valid || report_beat_valid;
  assign wr_beat_o         = report_beat_valid ? report_beat : parse_beat;
  assign parse_beat_ready  = wr_beat_ready_i && !report_beat_valid;
  assign report_beat_ready = wr_beat_ready_i;

  // staging clients: lane writes, trailer reads, de-striper reads
  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      client_req[c] = '0;
    end
    for (int l = 0; l < MaxLanes; l++) begin
      client_valid[l]         = lane_stg_valid[l];
      client_req[l].req.we    = 1'b1;
      client_req[l].req.line  = 16'(lane_stg_line[l]);
      client_req[l].req.wdata = lane_stg_data[l];
      client_req[l].req.wmask = '1;
    end
    client_valid[ClientCtrl]            = trl_valid;
    client_req[ClientCtrl].req.line     = 16'(trl_line);
    client_valid[ClientDestripe]        = destripe_rd_valid;
    client_req[ClientDestripe].req.line = 16'(destripe_rd_line);
    client_req[ClientDestripe].destripe = 1'b1;
  end

  // Round robin into a request register, so staging sees the request straight from flops and
  // every client holds its own request until it is taken into the register. The pick is the
  // lowest valid client after the last one taken, else the lowest valid one.
  assign after_valid = client_valid & after_q;
  assign pick = (after_valid != '0) ? (after_valid & (~after_valid + 1'b1)) :
      (client_valid & (~client_valid + 1'b1));
  assign pick_valid = (client_valid != '0);

  always_comb begin
    pick_req = '0;
    for (int c = 0; c < Clients; c++) begin
      if (pick[c]) pick_req = pick_req | client_req[c];
    end
  end

  assign stg_accept   = !stg_valid_q || stg_ready_i;
  assign stg_valid_o  = stg_valid_q;
  assign stg_o        = stg_q.req;
  assign client_grant = stg_accept ? pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q     <= '1;
      stg_valid_q <= 1'b0;
    end else if (stg_accept) begin
      stg_valid_q <= pick_valid;
      if (pick_valid) begin
        after_q <= ~(pick | (pick - 1'b1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_accept) begin
      stg_q <= pick_req;
    end
  end

  assign lane_stg_ready    = client_grant[MaxLanes-1:0];
  assign trl_ready         = client_grant[ClientCtrl];
  assign destripe_rd_ready = client_grant[ClientDestripe];

  // read data returns in grant order
  rfdr_fifo #(
      .data_t(logic),
      .Depth (8)
  ) u_return (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(stg_valid_o && stg_ready_i && !stg_q.req.we),
      .ready_o(ret_ready),
      .data_i (stg_q.destripe),
      .valid_o(ret_valid),
      .ready_i(stg_rvalid_i),
      .data_o (ret_destripe),
      .count_o(ret_count)
  );

  assign trl_rvalid      = stg_rvalid_i && !ret_destripe;
  assign destripe_rvalid = stg_rvalid_i && ret_destripe;

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (1'b1 ##1 (stg_rvalid_i) |-> ret_valid);
  assert property (1'b1 ##1 (stg_valid_o && stg_ready_i && !stg_q.req.we) |-> ret_ready);
  assert property ($onehot0(client_grant));
  assert property (pick_valid |-> $onehot(pick));
  assert property (1'b1 ##1 (ret_count <= 4'd8));
  assert property (cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o));
  assert property (wr_cmd_valid_o && !wr_cmd_ready_i |=> wr_cmd_valid_o && $stable(wr_cmd_o));
  assert property (wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(wr_beat_o));
  assert property (stg_valid_o && !stg_ready_i |=> stg_valid_o && $stable(stg_o));
  assert property (1'b1 ##1 (wr_rsp_valid_i) |-> outstanding_q != '0);
  assert property (1'b1 ##1 (scan_ready_o) |-> idle_o);
  assert property (1'b1 ##1 (!(parse_cmd_valid && report_cmd_valid)));

endmodule
