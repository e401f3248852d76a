module rfdr_stripe_writer
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // only the lane count of the mode is used here
    // verilator lint_off UNUSEDSIGNAL
    input  mode_t                            mode_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             mode_set_i,
    input  lsn_t                             next_lsn_i,
    input  logic                             lsn_wr_i,
    input  logic                             rpt_valid_i,
    output logic                             rpt_ready_o,
    input  rec_rpt_t                         rpt_i,
    input  pos_t                             wr_pos_i,
    input  pos_t                             seq_pos_i,
    output logic                             stg_valid_o,
    input  logic                             stg_ready_i,
    output stg_req_t                         stg_o,
    input  logic                             stg_rvalid_i,
    input  logic        [       255:0]       stg_rdata_i,
    input  logic                             loc_valid_i,
    input  stripe_loc_t                      loc_i,
    output logic                             loc_take_o,
    output logic        [MaxLanes-1:0]       prog_valid_o,
    input  logic        [MaxLanes-1:0]       prog_ready_i,
    output prog_cmd_t   [MaxLanes-1:0]       prog_o,
    output logic        [MaxLanes-1:0]       prog_go_o,
    output logic        [MaxLanes-1:0]       prog_drop_o,
    output logic        [MaxLanes-1:0]       wdata_valid_o,
    input  logic        [MaxLanes-1:0]       wdata_ready_i,
    output logic        [MaxLanes-1:0][31:0] wdata_o,
    input  logic        [MaxLanes-1:0]       done_valid_i,
    input  prog_done_t  [MaxLanes-1:0]       done_i,
    input  logic        [MaxLanes-1:0]       replay_req_i,
    input  logic                             erase_fault_i,
    output pos_t                             prog_pos_o,
    output logic                             stripe_done_o,
    output logic                             media_fault_o,
    output logic                             fault_start_o,
    output logic                             idle_o
);

  localparam int unsigned LineWidth = $clog2(Cfg.StagingLines);
  localparam pos_t LineMask = ~pos_t'(LineBytes - 1);

  typedef enum logic [1:0] {
    StIdle,
    StSize,
    StWait,
    StHeld
  } state_e;

  // mode and positions
  logic      [          2:0] lanes_q;
  logic      [         15:0] capacity_q;
  logic      [ MaxLanes-1:0] lane_mask_q;
  pos_t                      wr_pos_q;
  pos_t                      wr_pos_aligned_q;
  pos_t                      prog_pos_q;
  pos_t                      fault_pos_q;
  logic                      lsn_wr_q;
  logic                      lsn_load_q;
  lsn_t                      next_lsn_q;
  lsn_t                      lsn_loaded;
  lsn_t                      prev_last_lsn_q;
  logic                      gen_pending_q;
  logic                      stripe_done_q;
  logic                      fault_q;
  logic                      fault_start;
  logic                      stale_q;
  logic                      idle_q;

  // sealed stripes from the bookkeeping
  logic                      seal_valid;
  logic                      seal_ready;
  logic      [LineWidth-1:0] seal_line;
  pos_t                      seal_end;
  pos_t                      seal_next;
  logic      [         15:0] seal_valid_bytes;
  logic                      seal_eob;
  lsn_t                      seal_first_lsn;
  lsn_t                      seal_last_lsn;
  lsn_t                      seal_end_lsn;
  logic      [         15:0] seal_first_hdr;
  logic      [         23:0] seal_third_high;
  logic      [         23:0] seal_third_low;
  pos_t                      eob_end;

  // stripe being prepared or held ahead
  state_e                    state_q;
  logic      [LineWidth-1:0] cur_line_q;
  pos_t                      cur_end_q;
  pos_t                      cur_next_q;
  logic      [         15:0] cur_valid_bytes_q;
  logic                      cur_eob_q;
  lsn_t                      cur_first_lsn_q;
  lsn_t                      cur_last_lsn_q;
  lsn_t                      cur_end_lsn_q;
  logic      [         15:0] cur_first_hdr_q;
  logic      [         12:0] body_bytes_q;
  logic      [          9:0] groups_q;
  logic      [          9:0] lines_q;
  logic      [         23:0] third_high_q;
  logic      [         23:0] third_low_q;
  logic      [         23:0] size_third_high;
  logic      [         23:0] size_third_low;
  logic      [         12:0] size_body_bytes;
  logic      [          9:0] size_groups;
  logic      [          9:0] size_lines;
  logic                      data_ready_q;
  logic                      lanes_free_q;
  logic                      take_window;
  logic                      launch;
  logic                      held;
  logic                      dealt_q;
  logic                      go;
  logic                      drop;
  logic                      withdraw;
  logic                      redeal;

  // running stripe
  logic                      run_q;
  logic      [LineWidth-1:0] run_line_q;
  pos_t                      run_next_q;
  logic      [         15:0] run_valid_bytes_q;
  lsn_t                      run_end_lsn_q;
  logic      [          9:0] run_groups_q;
  logic      [          9:0] run_lines_q;
  logic                      release_now;

  // lanes
  logic      [ MaxLanes-1:0] active_q;
  logic      [ MaxLanes-1:0] prog_valid_q;
  prog_cmd_t                 prog_q;
  logic      [ MaxLanes-1:0] prog_go_q;
  logic      [ MaxLanes-1:0] prog_drop_q;
  logic      [ MaxLanes-1:0] done_mask_q;
  logic                      fail_q;
  logic      [ MaxLanes-1:0] replay_pending_q;
  logic      [ MaxLanes-1:0] replay_pick;
  logic                      loc_take_q;

  // dealing
  logic                      deal_start_q;
  logic                      deal_start_read_q;
  logic                      deal_start_pass_q;
  logic                      deal_start_mode_q;
  logic      [ MaxLanes-1:0] deal_start_lanes_q;
  logic      [ MaxLanes-1:0] deal_mask_q;
  logic      [LineWidth-1:0] deal_line_q;
  logic      [         15:0] deal_valid_bytes_q;
  logic      [          9:0] deal_groups_q;
  logic      [          9:0] deal_lines_q;
  logic                      deal_withdraw_q;
  logic                      deal_withdraw_read_q;
  logic                      deal_withdraw_pass_q;
  logic                      deal_withdraw_lanes_q;
  logic                      deal_hold_q;
  logic                      deal_running;
  logic                      replay_go;
  logic                      pop;
  logic                      deal_busy;

  // mode and stream positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q          <= 3'd1;
      capacity_q       <= 16'(UnitBodyBytes);
      lane_mask_q      <= 4'b0001;
      wr_pos_q         <= '0;
      wr_pos_aligned_q <= '0;
      lsn_wr_q         <= 1'b0;
      lsn_load_q       <= 1'b0;
      next_lsn_q       <= '0;
    end else begin
      case (mode_i.lanes)
        3'd2: begin
          lanes_q     <= 3'd2;
          capacity_q  <= 16'(2 * UnitBodyBytes);
          lane_mask_q <= 4'b0011;
        end
        3'd3: begin
          lanes_q     <= 3'd3;
          capacity_q  <= 16'(3 * UnitBodyBytes);
          lane_mask_q <= 4'b0111;
        end
        3'd4: begin
          lanes_q     <= 3'd4;
          capacity_q  <= 16'(4 * UnitBodyBytes);
          lane_mask_q <= 4'b1111;
        end
        default: begin
          lanes_q     <= 3'd1;
          capacity_q  <= 16'(UnitBodyBytes);
          lane_mask_q <= 4'b0001;
        end
      endcase
      wr_pos_q         <= wr_pos_i;
      wr_pos_aligned_q <= (wr_pos_q + pos_t'(LineBytes - 1)) & LineMask;
      lsn_wr_q         <= lsn_wr_i;
      lsn_load_q       <= lsn_wr_q;
      next_lsn_q       <= next_lsn_i;
    end
  end

  // The next-lsn register shows a written value the cycle after the write strobe. It is taken
  // through a register here, so the load follows the strobe by two cycles.
  assign lsn_loaded = next_lsn_q - 1'b1;

  rfdr_stripe_book #(
      .Cfg(Cfg)
  ) u_book (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .capacity_i        (capacity_q),
      .restart_i         (mode_set_i),
      .restart_pos_i     (seq_pos_i),
      .restart_lsn_i     (prev_last_lsn_q),
      .drop_i            (fault_q),
      .lsn_load_i        (lsn_load_q),
      .lsn_load_value_i  (lsn_loaded),
      .rpt_valid_i       (rpt_valid_i),
      .rpt_ready_o       (rpt_ready_o),
      .rpt_i             (rpt_i),
      .seal_valid_o      (seal_valid),
      .seal_ready_i      (seal_ready),
      .seal_line_o       (seal_line),
      .seal_end_o        (seal_end),
      .seal_next_o       (seal_next),
      .seal_valid_bytes_o(seal_valid_bytes),
      .seal_eob_o        (seal_eob),
      .seal_first_lsn_o  (seal_first_lsn),
      .seal_last_lsn_o   (seal_last_lsn),
      .seal_end_lsn_o    (seal_end_lsn),
      .seal_first_hdr_o  (seal_first_hdr),
      .seal_third_high_o (seal_third_high),
      .seal_third_low_o  (seal_third_low),
      .eob_end_o         (eob_end)
  );

  // Unit sizes are taken from the seal head along with the stripe fields, and a cycle later for
  // three lanes, from the products that the bookkeeping queues with each stripe. The second step
  // reads only those products. The products formed here from the seal head are only checked
  // against the queued ones.

  rfdr_stripe_size u_size (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lanes_i      (lanes_q),
      .valid_bytes_i(seal_valid_bytes),
      .third_high_o (size_third_high),
      .third_low_o  (size_third_low),
      .third_high_i (third_high_q),
      .third_low_i  (third_low_q),
      .body_bytes_o (size_body_bytes),
      .groups_o     (size_groups),
      .lines_o      (size_lines)
  );

  // the next stripe is taken once the one before has gone to the lanes
  assign seal_ready = (state_q == StIdle) && !fault_q && !erase_fault_i && !mode_set_i;

  // Program start. The data and lane checks are registered from the ports. The data check is read
  // only in the wait state and is made against the seal head while a pop may come, so that a
  // stripe can launch in the cycle after its pop. A free lane stays free until it is given a
  // program.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_ready_q <= 1'b0;
      lanes_free_q <= 1'b0;
    end else begin
      data_ready_q <= $signed(wr_pos_i - (take_window ? seal_end : cur_end_q)) >= 0;
      lanes_free_q <= (prog_ready_i | ~lane_mask_q) == '1;
    end
  end

  // A stripe is launched once the dealer is free of the running stripe, and started with go once
  // the running stripe is released without a fail.
  assign held = state_q == StHeld;
  assign release_now = run_q && (done_mask_q == active_q) && (replay_pending_q == '0);
  assign launch = (state_q == StWait) && data_ready_q && loc_valid_i && lanes_free_q &&
      !deal_busy && (replay_pending_q == '0) && !(run_q && fail_q) && !fault_q && !erase_fault_i;
  assign go = held && dealt_q && !deal_start_q && (prog_valid_q == '0) && !fault_q &&
      !erase_fault_i && (!run_q || (release_now && !fail_q));
  assign drop = held && fault_q && (prog_valid_q == '0);

  // A replay of the running stripe needs the dealer, so the stripe ahead is withdrawn and dealt
  // again from its first beat once the replays are through.
  assign withdraw = held && dealt_q && ((replay_pending_q != '0) || fault_q);
  assign redeal = held && !dealt_q && !deal_busy && (replay_pending_q == '0) && !(run_q && fail_q) &&
      !fault_q;

  // lowest lane waiting for a replay
  assign replay_pick = replay_pending_q & (~replay_pending_q + 1'b1);
  assign replay_go = run_q && !deal_busy && !dealt_q && (replay_pending_q != '0);

  // A pass starts in the cycle after the decision, so the location offer, which is a port, does
  // not reach the dealer. The lanes wait for the prefill either way. keep holds the withdraw here
  // apart from its copies for the dealer below.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deal_mask_q     <= '0;
      deal_withdraw_q <= 1'b0;
      deal_hold_q     <= 1'b0;
    end else begin
      deal_mask_q     <= (launch || redeal) ? lane_mask_q : replay_pick;
      deal_withdraw_q <= withdraw;
      deal_hold_q     <= launch || redeal;
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay_go) begin
      deal_line_q        <= run_line_q;
      deal_valid_bytes_q <= run_valid_bytes_q;
      deal_groups_q      <= run_groups_q;
      deal_lines_q       <= run_lines_q;
    end else begin
      deal_line_q        <= cur_line_q;
      deal_valid_bytes_q <= cur_valid_bytes_q;
      deal_groups_q      <= groups_q;
      deal_lines_q       <= lines_q;
    end
  end

  // The start and the withdraw are registered once here and once for each load group of the
  // dealer, because one flop fanned out to over a hundred loads across the placed dealer. keep
  // stops synthesis from merging the copies.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deal_start_q       <= 1'b0;
      deal_start_read_q  <= 1'b0;
      deal_start_pass_q  <= 1'b0;
      deal_start_mode_q  <= 1'b0;
      deal_start_lanes_q <= '0;
    end else begin
      deal_start_q       <= launch || redeal || replay_go;
      deal_start_read_q  <= launch || redeal || replay_go;
      deal_start_pass_q  <= launch || redeal || replay_go;
      deal_start_mode_q  <= launch || redeal || replay_go;
      deal_start_lanes_q <= (launch || redeal) ? lane_mask_q : replay_pick & {MaxLanes{replay_go}};
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deal_withdraw_read_q  <= 1'b0;
      deal_withdraw_pass_q  <= 1'b0;
      deal_withdraw_lanes_q <= 1'b0;
    end else begin
      deal_withdraw_read_q  <= withdraw;
      deal_withdraw_pass_q  <= withdraw;
      deal_withdraw_lanes_q <= withdraw;
    end
  end

  assign deal_busy = deal_running || deal_start_q || deal_withdraw_q;
  assign pop = seal_valid && seal_ready;

  // The stripe fields and sizes follow the seal head while idle, so the ports that gate the pop
  // drive the state alone. The fields are read only after a pop. A stripe that starts leaves its
  // fields in place for the cycle after its go, when the running copy is taken, and the next
  // stripe is popped from then on, long before the dealer is free for it.
  assign take_window = state_q == StIdle;

  // stripe ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      prog_valid_q <= '0;
      prog_go_q    <= '0;
      prog_drop_q  <= '0;
      dealt_q      <= 1'b0;
      loc_take_q   <= 1'b0;
      cur_end_q    <= '0;
    end else begin
      loc_take_q   <= go;
      prog_go_q    <= go ? lane_mask_q : '0;
      prog_drop_q  <= drop ? lane_mask_q : '0;
      prog_valid_q <= prog_valid_q & ~prog_ready_i;
      case (state_q)
        StIdle: begin
          if (pop) begin
            state_q <= (lanes_q == 3'd3) ? StSize : StWait;
          end
        end
        StSize: begin
          state_q <= StWait;
        end
        StWait: begin
          if (launch) begin
            state_q      <= StHeld;
            prog_valid_q <= lane_mask_q;
          end
        end
        StHeld: begin
          if (go) begin
            state_q <= StIdle;
          end else if (drop) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
      if (fault_q && (state_q != StHeld)) begin
        state_q <= StIdle;
      end

      if (launch || redeal) begin
        dealt_q <= 1'b1;
      end else if (withdraw || go) begin
        dealt_q <= 1'b0;
      end

      if (take_window) begin
        cur_end_q <= seal_end;
      end
      if (mode_set_i) begin
        state_q <= StIdle;
        dealt_q <= 1'b0;
      end
    end
  end

  // running stripe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q            <= 1'b0;
      active_q         <= '0;
      done_mask_q      <= '0;
      fail_q           <= 1'b0;
      replay_pending_q <= '0;
    end else begin
      done_mask_q <= done_mask_q | (done_valid_i & active_q);
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        if (done_valid_i[l] && active_q[l] && done_i[l].fail) begin
          fail_q <= 1'b1;
        end
      end
      if (replay_go) begin
        replay_pending_q <= (replay_pending_q & ~replay_pick) | (replay_req_i & active_q);
      end else begin
        replay_pending_q <= replay_pending_q | (replay_req_i & active_q);
      end
      if (release_now) begin
        run_q    <= 1'b0;
        active_q <= '0;
      end
      if (go) begin
        run_q            <= 1'b1;
        active_q         <= lane_mask_q;
        done_mask_q      <= '0;
        fail_q           <= 1'b0;
        replay_pending_q <= '0;
      end
      if (mode_set_i) begin
        run_q    <= 1'b0;
        active_q <= '0;
      end
    end
  end

  // the location take follows go by a cycle, the cycle in which the running copy is taken
  always_ff @(posedge clk_i) begin
    if (loc_take_q) begin
      run_line_q        <= cur_line_q;
      run_next_q        <= cur_next_q;
      run_valid_bytes_q <= cur_valid_bytes_q;
      run_end_lsn_q     <= cur_end_lsn_q;
      run_groups_q      <= groups_q;
      run_lines_q       <= lines_q;
    end
  end

  // stripe fields and unit sizes
  always_ff @(posedge clk_i) begin
    if (take_window) begin
      cur_line_q        <= seal_line;
      cur_next_q        <= seal_next;
      cur_valid_bytes_q <= seal_valid_bytes;
      cur_eob_q         <= seal_eob;
      cur_first_lsn_q   <= seal_first_lsn;
      cur_last_lsn_q    <= seal_last_lsn;
      cur_end_lsn_q     <= seal_end_lsn;
      cur_first_hdr_q   <= seal_first_hdr;
    end

    if (take_window) begin
      third_high_q <= seal_third_high;
      third_low_q  <= seal_third_low;
      lines_q      <= size_lines;
    end
    if (take_window || state_q == StSize) begin
      body_bytes_q <= size_body_bytes;
      groups_q     <= size_groups;
    end

    // reloaded through the wait, so the last copy is the one launched
    if (state_q == StWait && prog_valid_q == '0) begin
      prog_q                         <= '0;
      prog_q.body_bytes              <= body_bytes_q;
      prog_q.trailer.first_lsn       <= cur_first_lsn_q;
      prog_q.trailer.last_lsn        <= cur_last_lsn_q;
      prog_q.trailer.epoch           <= loc_i.epoch;
      prog_q.trailer.block           <= loc_i.block;
      prog_q.trailer.page            <= loc_i.page;
      prog_q.trailer.lane_count_m1   <= 2'(lanes_q - 1'b1);
      prog_q.trailer.first_hdr       <= cur_first_hdr_q;
      prog_q.trailer.valid_bytes     <= cur_valid_bytes_q;
      prog_q.trailer.flags.eob       <= cur_eob_q;
      prog_q.trailer.flags.gen_start <= gen_pending_q || loc_i.gen_start;
      prog_q.trailer.prev_last_lsn   <= (gen_pending_q || loc_i.gen_start) ? prev_last_lsn_q : '0;
      prog_q.trailer.seg_log2        <= loc_i.seg_log2;
    end
  end

  rfdr_stripe_deal #(
      .Cfg(Cfg)
  ) u_deal (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (deal_start_read_q),
      .start_pass_i    (deal_start_pass_q),
      .start_mode_i    (deal_start_mode_q),
      .start_lanes_i   (deal_start_lanes_q),
      .start_hold_i    (deal_hold_q),
      .release_i       (go),
      .mask_i          (deal_mask_q),
      .lanes_i         (lanes_q),
      .line_i          (deal_line_q),
      .valid_bytes_i   (deal_valid_bytes_q),
      .groups_i        (deal_groups_q),
      .lines_i         (deal_lines_q),
      .withdraw_i      (deal_withdraw_read_q),
      .withdraw_pass_i (deal_withdraw_pass_q),
      .withdraw_lanes_i(deal_withdraw_lanes_q),
      .stg_valid_o     (stg_valid_o),
      .stg_ready_i     (stg_ready_i),
      .stg_o           (stg_o),
      .stg_rvalid_i    (stg_rvalid_i),
      .stg_rdata_i     (stg_rdata_i),
      .wdata_valid_o   (wdata_valid_o),
      .wdata_ready_i   (wdata_ready_i),
      .wdata_o         (wdata_o),
      .busy_o          (deal_running)
  );

  // release, fault and generation
  // a mode command in media fault starts the generation behind every sequenced record, and the
  // framer may still be writing the dropped ones below it, so wr_pos can trail prog_pos a while
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_pos_q     <= '0;
      prog_pos_q      <= '0;
      prev_last_lsn_q <= '1;
      gen_pending_q   <= 1'b0;
      fault_q         <= 1'b0;
      stale_q         <= 1'b0;
      idle_q          <= 1'b1;
    end else begin
      // the aligned position lags wr_pos_q by a cycle, so this may fall short for a cycle but never
      // runs ahead
      fault_pos_q <= (wr_pos_q == eob_end) ? wr_pos_aligned_q : wr_pos_q;

      if (mode_set_i) begin
        prog_pos_q <= seq_pos_i;
      end else if (fault_q) begin
        if ($signed(fault_pos_q - prog_pos_q) > 0) begin
          prog_pos_q <= fault_pos_q;
        end
      end else if (release_now && !fail_q) begin
        prog_pos_q <= run_next_q;
      end

      // A stripe dropped at a fault leaves this alone, so after a fault it names the last full
      // program or a later NEXT_LSN write, whichever came last.
      if (lsn_load_q) begin
        prev_last_lsn_q <= lsn_loaded;
      end else if (release_now && !fail_q) begin
        prev_last_lsn_q <= run_end_lsn_q;
      end

      if (mode_set_i) begin
        gen_pending_q <= 1'b1;
      end else if (loc_take_q) begin
        gen_pending_q <= 1'b0;
      end

      if (mode_set_i) begin
        fault_q <= 1'b0;
      end else if (fault_start) begin
        fault_q <= 1'b1;
      end

      if (mode_set_i) begin
        stale_q <= fault_q;
      end else if ($signed(wr_pos_aligned_q - prog_pos_q) >= 0) begin
        stale_q <= 1'b0;
      end

      idle_q <= (state_q == StIdle) && !run_q && (fault_q || !seal_valid) && !deal_busy;
    end
  end

  // a stripe programmed on every active lane, for the space manager's head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stripe_done_q <= 1'b0;
    end else begin
      stripe_done_q <= release_now && !fail_q;
    end
  end

  // The sequencer keeps its own copy of the fault beside its loads and sets it from this, so the
  // wire across the block ends on a flop input.
  assign fault_start = (release_now && fail_q) || (erase_fault_i && !run_q);

  // lane commands carry their own lane index
  always_comb begin
    for (int unsigned l = 0; l < MaxLanes; l++) begin
      prog_o[l]              = prog_q;
      prog_o[l].trailer.lane = 2'(l);
    end
  end

  assign prog_valid_o  = prog_valid_q;
  assign prog_go_o     = prog_go_q;
  assign prog_drop_o   = prog_drop_q;
  assign loc_take_o    = loc_take_q;
  assign prog_pos_o    = prog_pos_q;
  assign stripe_done_o = stripe_done_q;
  assign media_fault_o = fault_q;
  assign fault_start_o = fault_start;
  assign idle_o        = idle_q;

  // assertions
  logic offer_kept;

  assign offer_kept = held && !fault_q && !erase_fault_i;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane_checks
    assert property (prog_valid_o[l] && !prog_ready_i[l] |=> prog_valid_o[l] && $stable(prog_o[l]));
    assert property (done_valid_i[l] |-> run_q && active_q[l] && !done_mask_q[l]);
    assert property (replay_req_i[l] |-> run_q && active_q[l] && !done_mask_q[l]);
    // a lane waiting for its replay sees no beat, in particular none of the stripe ahead
    assert property (replay_pending_q[l] |-> !wdata_valid_o[l]);
  end
  assert property (loc_take_o |-> $past(loc_valid_i));
  assert property (go |-> loc_valid_i && !drop && !launch);
  assert property (offer_kept ##1 offer_kept |-> loc_valid_i && $stable(loc_i));
  assert property (withdraw |-> !deal_withdraw_q);
  // NEXT_LSN is written only on a quiesced log, so a write never meets a program
  assert property (lsn_load_q |-> !run_q);
  assert property (deal_withdraw_q |-> !deal_start_q);
  assert property (replay_go |-> !launch && !redeal);
  assert property (run_q |-> active_q == lane_mask_q);
  assert property (prog_valid_q != '0 |-> held);
  assert property (deal_start_read_q == deal_start_q && deal_start_pass_q == deal_start_q &&
                   deal_start_mode_q == deal_start_q);
  assert property (deal_start_lanes_q == (deal_start_q ? deal_mask_q : '0));
  assert property (deal_withdraw_read_q == deal_withdraw_q && deal_withdraw_pass_q == deal_withdraw_q &&
                   deal_withdraw_lanes_q == deal_withdraw_q);
  assert property (seal_valid |-> seal_third_high == size_third_high &&
                   seal_third_low == size_third_low);
  assert property (launch |-> !$isunknown({loc_i, body_bytes_q, groups_q, lines_q}));
  assert property (launch |-> (prog_ready_i | ~lane_mask_q) == '1);
  assert property (launch |-> $signed(wr_pos_q - cur_end_q) >= 0);
  assert property (launch |-> body_bytes_q != '0 && body_bytes_q <= 13'(UnitBodyBytes));
  // the sizes taken with the seal head belong to the stripe launched
  assert property (launch |-> 32'(lanes_q) * 32'(body_bytes_q) >= 32'(cur_valid_bytes_q) &&
                   32'(lanes_q) * 32'(body_bytes_q) < 32'(cur_valid_bytes_q) + 32'(lanes_q));
  assert property (launch |-> 4 * 32'(lanes_q) * 32'(groups_q) >= 32'(cur_valid_bytes_q) &&
                   4 * 32'(lanes_q) * 32'(groups_q) < 32'(cur_valid_bytes_q) + 4 * 32'(lanes_q));
  assert property (launch |-> LineBytes * 32'(lines_q) >= 4 * 32'(lanes_q) * 32'(groups_q) &&
                   LineBytes * 32'(lines_q) < 4 * 32'(lanes_q) * 32'(groups_q) + LineBytes);
  // the space manager's head return needs a full program reported ahead of any fault after it
  assert property (stripe_done_o |-> !media_fault_o);
  assert property (mode_set_i |-> (state_q == StIdle && !run_q && !seal_valid) || fault_q);
  assert property (mode_set_i |-> !held && !run_q);
  assert property (mode_set_i |-> seq_pos_i[4:0] == '0);
  assert property (mode_set_i && !fault_q |-> seq_pos_i == wr_pos_aligned_q);
  assert property (mode_i.lanes >= 3'd1 && mode_i.lanes <= 3'(Cfg.Lanes));
  assert property (!stale_q |-> $signed(prog_pos_q - wr_pos_aligned_q) <= 0);

endmodule
