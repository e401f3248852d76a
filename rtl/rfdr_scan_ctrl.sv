module rfdr_scan_ctrl
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              start_i,
    input  block_t                                            start_block_i,
    input  page_t                                             start_page_i,
    input  epoch_t                                            start_epoch_i,
    output logic                                              done_o,
    input  logic         [ MaxLanes-1:0][Cfg.SpareBlocks-1:0] spare_used_i,
    output logic         [ScanSlots-1:0]                      slot_wait_o,
    output logic         [ MaxLanes-1:0]                      lane_cmd_valid_o,
    input  logic         [ MaxLanes-1:0]                      lane_cmd_ready_i,
    output scan_rd_t     [ MaxLanes-1:0]                      lane_cmd_o,
    output logic         [ MaxLanes-1:0]                      lane_release_o,
    output logic         [ MaxLanes-1:0]                      lane_drop_o,
    input  logic         [ MaxLanes-1:0]                      lane_done_valid_i,
    input  scan_unit_t   [ MaxLanes-1:0]                      lane_done_i,
    input  logic         [ MaxLanes-1:0]                      lane_idle_i,
    output logic                                              trl_valid_o,
    input  logic                                              trl_ready_i,
    output scan_line_t                                        trl_line_o,
    input  logic                                              trl_rvalid_i,
    input  logic         [        255:0]                      trl_rdata_i,
    output logic                                              stripe_valid_o,
    input  logic                                              stripe_ready_i,
    output scan_stripe_t                                      stripe_o,
    input  logic                                              free_i,
    input  logic                                              destripe_idle_i,
    input  logic                                              parse_blocked_i,
    input  logic                                              parse_faulted_i,
    input  logic                                              parse_idle_i,
    input  logic                                              listed_since_i,
    // only the last recovered lsn is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scan_stats_t                                       stats_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              abandon_o,
    output logic                                              close_o,
    output logic                                              gap_valid_o,
    input  logic                                              gap_ready_i,
    output scan_gap_t                                         gap_o,
    output lsn_t                                              first_lsn_o,

    output block_t end_block_o,
    output page_t  end_page_o,
    output epoch_t end_epoch_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Pages = Cfg.PagesPerBlock;
  localparam int unsigned LogBlocks = Cfg.BlocksPerLane - Cfg.SpareBlocks;
  localparam int unsigned RingStripes = LogBlocks * Pages;
  localparam int unsigned PageBits = $clog2(Pages);
  localparam int unsigned LapBits = $clog2(RingStripes + 1) + 2;
  localparam block_t LastBlock = block_t'(LogBlocks - 1);
  localparam page_t LastPage = page_t'(Pages - 1);

  typedef logic [2:0] seq_t;
  typedef logic signed [LapBits-1:0] lap_t;

  typedef enum logic [3:0] {
    EvIdle,
    EvWait,
    EvCheck,
    EvDrain,
    EvDecide,
    EvGap,
    EvRelease,
    EvLapGap,
    EvJump,
    EvFinish,
    EvAbandon
  } ev_state_e;

  typedef enum logic [1:0] {
    NextAdvance,
    NextJump,
    NextFinish
  } next_e;

  ev_state_e                    ev_q;
  ev_state_e                    drain_return_q;

  // reads ahead
  seq_t                         alloc_seq;
  seq_t                         free_seq;
  seq_t                         eval_q;
  seq_t                         rel_q;
  seq_t                         inflight;
  lap_t                         lap_left_q;
  logic                         alloc;
  logic                         lap_room_q;
  logic                         issue_start;
  logic                         issue_stop;
  logic                         issue_limit;
  logic                         issue_unlimit;
  logic                         issue_jump;
  logic                         probe_wait;
  logic                         probe_busy;
  logic          [MaxLanes-1:0] probe_valid;
  logic          [MaxLanes-1:0] probe_ready;
  scan_rd_t      [MaxLanes-1:0] probe;
  logic          [MaxLanes-1:0] probe_end;
  logic                         held;
  logic                         finishing;
  logic          [MaxLanes-1:0] adopt_valid;
  spare_index_t  [MaxLanes-1:0] adopt_index;
  scan_spares_t  [MaxLanes-1:0] mark;
  scan_spares_t  [MaxLanes-1:0] probe_spares;
  slot_t                        ev_slot;
  block_t                       ev_block;
  page_t                        ev_page;
  block_t                       ev_block_q;
  page_t                        ev_page_q;
  logic                         ev_last_pos;
  logic          [MaxLanes-1:0] slot_done;
  logic          [MaxLanes-1:0] slot_fail;
  logic          [MaxLanes-1:0] slot_crc_ok;
  scan_phys_t    [MaxLanes-1:0] slot_phys;
  logic          [MaxLanes-1:0] slot_reread;

  // stripe check
  logic                         check_start;
  logic                         check_clear;
  logic                         verdict_valid;
  scan_verdict_t                verdict;
  scan_verdict_t                verdict_q;
  logic                         need_parser;


  // history
  epoch_t                       ev_epoch_q;
  logic                         started_q;
  logic                         ctrl_gap_q;
  logic          [         1:0] end_phase_q;
  block_t                       end_ref_block_q;
  logic          [         1:0] lg_n_m1_q;

  logic                         pend_q;
  block_t                       pend_block_q;
  page_t                        pend_page_q;
  block_t                       end_block_q;
  page_t                        end_page_q;
  epoch_t                       end_epoch_q;

  // parser state seen after a drain
  logic                         drain_ok_q;
  logic          [         1:0] drained_q;
  lsn_t                         cap_last_q;
  logic                         cap_last_valid_q;
  logic                         cap_faulted_q;
  logic                         drained;
  logic                         quiet_q;
  logic                         jump_quiet_q;

  // plan of one decision
  logic                         plan_gap;
  scan_gap_t                    plan_gap_data;
  logic                         plan_found;
  logic                         plan_close;
  logic                         release_close_q;
  logic                         plan_open;
  logic                         plan_end_lost;
  logic                         good;
  logic                         found;

  logic                         at_seg;

  logic                         plan_parse;
  logic                         plan_good;
  logic                         plan_pend;
  logic                         plan_end;
  next_e                        plan_next;
  epoch_t                       jump_epoch;
  lsn_t                         first_missing;
  logic                         gap_mode;
  block_t                       seg_from;
  block_t                       seg_next;
  block_t                       seg_after;
  lap_t                         idx_x;
  lap_t                         jump_idx_q;
  lap_t                         jump_diff_q;
  lap_t                         jump_left_q;
  lap_t                         jump_rest_q;
  logic          [         2:0] jump_step_q;
  lap_t                         idx_seg;
  lap_t                         jump_seg_idx;
  next_e                        next_q;
  block_t                       jump_block_q;
  epoch_t                       jump_epoch_q;
  lap_t                         jump_skip_q;
  logic                         release_good_q;
  logic                         end_lost_q;
  block_t                       end_lost_block_q;
  page_t                        end_lost_page_q;
  lsn_t                         cap_first_q;
  logic                         cap_listed_q;
  logic                         good_valid_q;
  lsn_t                         good_next_q;
  logic                         first_good_q;
  lsn_t                         first_good_lsn_q;

  assign ev_slot      = eval_q[SlotBits-1:0];
  assign ev_last_pos  = (ev_block_q == LastBlock) && (ev_page_q == LastPage);
  assign inflight     = alloc_seq - eval_q;
  assign jump_seg_idx = lap_t'({jump_block_q, PageBits'(0)});

  // the slot's position is registered for the decision, which comes cycles after the slot
  always_ff @(posedge clk_i) begin
    ev_block_q <= ev_block;
    ev_page_q  <= ev_page;
  end

  if (Pages != (1 << PageBits)) begin : gen_pages_check
    $error("the scanner needs a power-of-two number of pages per block");
  end

  if (Cfg.SpareBlocks > (1 << SpareBits)) begin : gen_spares_check
    $error("the scanner names at most %0d spares per lane", 1 << SpareBits);
  end

  rfdr_scan_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (issue_start),
      .start_block_i    (start_block_i),
      .start_page_i     (start_page_i),
      .stop_i           (issue_stop),
      .limit_i          (issue_limit),
      .limit_seq_i      (eval_q + 3'd2),
      .unlimit_i        (issue_unlimit),
      .jump_i           (issue_jump),
      .jump_block_i     (jump_block_q),
      .lap_room_i       (lap_room_q),
      .finish_i         (finishing),
      .held_o           (held),
      .alloc_o          (alloc),
      .alloc_seq_o      (alloc_seq),
      .free_seq_o       (free_seq),
      .free_i           (free_i),
      .eval_seq_i       (eval_q),
      .slot_wait_o      (slot_wait_o),
      .spare_used_i     (spare_used_i),
      .lane_cmd_valid_o (lane_cmd_valid_o),
      .lane_cmd_ready_i (lane_cmd_ready_i),
      .lane_cmd_o       (lane_cmd_o),
      .lane_release_o   (lane_release_o),
      .lane_drop_o      (lane_drop_o),
      .lane_done_valid_i(lane_done_valid_i),
      .lane_done_i      (lane_done_i),
      .probe_wait_i     (probe_wait),
      .probe_busy_i     (probe_busy),
      .probe_valid_i    (probe_valid),
      .probe_ready_o    (probe_ready),
      .probe_i          (probe),
      .probe_end_i      (probe_end),
      .adopt_valid_i    (adopt_valid),
      .adopt_index_i    (adopt_index),
      .adopt_block_i    (ev_block),
      .mark_i           (mark),
      .probe_spares_o   (probe_spares),
      .slot_i           (ev_slot),
      .slot_block_o     (ev_block),
      .slot_page_o      (ev_page),
      .slot_done_o      (slot_done),
      .slot_fail_o      (slot_fail),
      .slot_crc_ok_o    (slot_crc_ok),
      .slot_phys_o      (slot_phys),
      .slot_reread_o    (slot_reread)
  );

  rfdr_scan_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .check_i           (check_start),
      .clear_i           (check_clear),
      .verdict_valid_o   (verdict_valid),
      .verdict_o         (verdict),
      .need_parser_o     (need_parser),
      .parser_ok_i       (drain_ok_q),
      .last_lsn_i        (cap_last_q),
      .last_valid_i      (cap_last_valid_q),
      .epoch_i           (ev_epoch_q),
      .default_lanes_m1_i(lg_n_m1_q),
      .slot_i            (ev_slot),
      .slot_block_i      (ev_block),
      .slot_page_i       (ev_page),
      .slot_done_i       (slot_done),
      .slot_fail_i       (slot_fail),
      .slot_crc_ok_i     (slot_crc_ok),
      .slot_phys_i       (slot_phys),
      .slot_reread_i     (slot_reread),
      .probe_spares_i    (probe_spares),
      .trl_valid_o       (trl_valid_o),
      .trl_ready_i       (trl_ready_i),
      .trl_line_o        (trl_line_o),
      .trl_rvalid_i      (trl_rvalid_i),
      .trl_rdata_i       (trl_rdata_i),
      .probe_wait_o      (probe_wait),
      .probe_busy_o      (probe_busy),
      .probe_valid_o     (probe_valid),
      .probe_ready_i     (probe_ready),
      .probe_o           (probe),
      .probe_end_o       (probe_end),
      .adopt_valid_o     (adopt_valid),
      .adopt_index_o     (adopt_index),
      .mark_o            (mark)
  );

  assign issue_start = start_i && (ev_q == EvIdle);
  assign check_start = (ev_q == EvWait) && (eval_q != alloc_seq);

  assign gap_mode    = ctrl_gap_q || cap_faulted_q;

  // The first missing lsn follows the last replayed record while nothing was listed since it,
  // else the last lsn field of the last stripe that continued the log. Before any record is
  // replayed it is the first lsn field of the first stripe that continued, else 1.
  always_comb begin
    if (cap_last_valid_q && !cap_listed_q) first_missing = cap_first_q;
    else if (cap_last_valid_q && good_valid_q) first_missing = good_next_q;
    else if (first_good_q) first_missing = first_good_lsn_q;
    else first_missing = 32'd1;
  end

  // Next segment start after the end of a generation, and the jump target, the one after the
  // evaluated stripe. The target is that same start, or the one after it where the stripe is
  // already at its page 0.
  assign seg_from = pend_q ? pend_block_q : end_ref_block_q;
  always_comb begin
    logic [16:0] next_seg;
    logic [16:0] after_seg;
    next_seg = ((({1'b0, seg_from} >> SearchLog2) + 17'd1) << SearchLog2);
    seg_next = (next_seg >= 17'(LogBlocks)) ? '0 : next_seg[15:0];
    after_seg = ((({1'b0, ev_block_q} >> SearchLog2) + 17'd1) << SearchLog2);
    seg_after = (after_seg >= 17'(LogBlocks)) ? '0 : after_seg[15:0];
    idx_x = lap_t'({ev_block_q, ev_page_q[PageBits-1:0]});
    idx_seg = lap_t'({seg_after, PageBits'(0)});
    jump_epoch = (idx_seg > idx_x) ? ev_epoch_q : ev_epoch_q + 1'b1;
  end

  // The verdict is registered, and its inputs settle in the probe step, a cycle before the check
  // reports it. A drain changes the parser state behind it, so a drain returns through the check
  // step.
  always_ff @(posedge clk_i) begin
    verdict_q <= verdict;
  end

  // what to do with the stripe just checked
  assign good   = verdict_q.all_ok;
  assign found  = verdict_q.all_ok && verdict_q.gen && verdict_q.adopt;
  assign at_seg = (ev_page_q == '0) && (ev_block_q == seg_next);

  always_comb begin
    plan_gap            = 1'b0;
    plan_gap_data       = '0;
    plan_found          = 1'b0;
    plan_close          = 1'b0;
    plan_good           = 1'b0;
    plan_pend           = 1'b0;
    plan_end            = 1'b0;
    plan_end_lost       = 1'b0;
    plan_next           = NextAdvance;
    plan_gap_data.first = first_missing;
    plan_gap_data.last  = LsnOpen;
    plan_gap_data.cause = CauseTornTail;
    plan_gap_data.block = end_lost_block_q;
    plan_gap_data.page  = end_lost_page_q;
    if (end_phase_q != 2'd0) begin
      // looking for the next generation, past a page 0 that a failed generation start left lost
      if (found) begin
        plan_gap             = end_lost_q;
        plan_gap_data.closed = 1'b1;
        plan_gap_data.last   = verdict_q.prev_last;
        plan_found           = 1'b1;
        plan_close           = 1'b1;
        plan_good            = 1'b1;
      end else if (((end_phase_q == 2'd1) && !at_seg) || verdict_q.lost) begin
        plan_next = NextJump;
      end else begin
        plan_gap  = end_lost_q;
        plan_next = NextFinish;
      end
    end else if (pend_q) begin
      // one stripe ahead tells a dropped unit from a torn tail
      plan_gap_data.block = pend_block_q;
      plan_gap_data.page  = pend_page_q;
      if (good && !verdict_q.gen) begin
        plan_gap            = 1'b1;
        plan_gap_data.cause = CauseDroppedUnit;
        plan_gap_data.last  = verdict_q.first_lsn;
        plan_good           = 1'b1;
      end else if (found) begin
        plan_gap             = 1'b1;
        plan_gap_data.closed = 1'b1;
        plan_gap_data.last   = verdict_q.prev_last;
        plan_found           = 1'b1;
        plan_close           = 1'b1;
        plan_good            = 1'b1;
      end else begin
        plan_end_lost = 1'b1;
        plan_gap      = at_seg && !verdict_q.lost;
        plan_next     = (at_seg && !verdict_q.lost) ? NextFinish : NextJump;
      end
    end else if (good) begin
      plan_found = found;
      plan_good  = 1'b1;
    end else if (verdict_q.all_erased) begin
      plan_end = 1'b1;
    end else if (verdict_q.stale) begin
      plan_gap            = 1'b1;
      plan_gap_data.cause = CauseStaleEpoch;
      plan_gap_data.block = ev_block_q;
      plan_gap_data.page  = ev_page_q;
      plan_next           = NextFinish;
    end else begin
      plan_pend = 1'b1;
    end
    plan_open  = plan_gap && !plan_gap_data.closed;
    plan_parse = plan_good && (plan_close || !(gap_mode || plan_open));
  end

  assign drained = (rel_q == free_seq) && !stripe_valid_o && destripe_idle_i && parse_blocked_i;

  // issue controls, one cycle pulses out of the evaluation steps
  assign issue_stop = ((ev_q == EvRelease) && (!stripe_valid_o || stripe_ready_i) &&
                       (next_q != NextAdvance)) ||
      ((ev_q == EvWait) && (eval_q == alloc_seq) && !lap_room_q);
  assign issue_limit = (ev_q == EvDecide) && plan_end && !(plan_gap && !drain_ok_q);
  assign issue_unlimit = (ev_q == EvDecide) && plan_good && !(plan_gap && !drain_ok_q);
  assign issue_jump = (ev_q == EvJump) && jump_quiet_q && (jump_step_q == 3'd4) && (jump_rest_q > 0);
  assign finishing = (ev_q == EvFinish);
  assign check_clear = start_i || ((ev_q == EvRelease) && (!stripe_valid_o || stripe_ready_i));

  // The jump and the finish wait on registered quiet flags, which keep the lane idle flags off
  // the jump into the issue unit. A read offered in a cycle clears the flags for the next, and no
  // read or stripe starts in the jump and finish steps, so the flags never run ahead. Reads held
  // for the next generation search may stay in the lanes at the jump, but the finish drops them
  // and waits until they are read out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q    <= '0;
      quiet_q      <= 1'b0;
      jump_quiet_q <= 1'b0;
    end else begin
      drained_q <= {drained_q[0], drained};
      jump_quiet_q <= (&lane_idle_i[Lanes-1:0]) && (lane_cmd_valid_o[Lanes-1:0] == '0) &&
          drained && (drained_q == 2'b11);
      quiet_q <= (&lane_idle_i[Lanes-1:0]) && (lane_cmd_valid_o[Lanes-1:0] == '0) && drained &&
          (drained_q == 2'b11) && !held;
    end
  end

  // evaluation of stripes in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q             <= EvIdle;
      drain_return_q   <= EvIdle;
      eval_q           <= '0;
      rel_q            <= '0;
      lap_left_q       <= '0;
      lap_room_q       <= 1'b0;
      jump_idx_q       <= '0;
      jump_diff_q      <= '0;
      jump_left_q      <= '0;
      jump_rest_q      <= '0;
      jump_step_q      <= '0;
      ev_epoch_q       <= '0;
      started_q        <= 1'b0;
      ctrl_gap_q       <= 1'b0;
      end_phase_q      <= '0;
      end_ref_block_q  <= '0;
      lg_n_m1_q        <= '0;

      pend_q           <= 1'b0;
      end_lost_q       <= 1'b0;
      end_lost_block_q <= '0;
      end_lost_page_q  <= '0;
      cap_first_q      <= '0;
      cap_listed_q     <= 1'b0;
      good_valid_q     <= 1'b0;
      good_next_q      <= '0;
      first_good_q     <= 1'b0;
      first_good_lsn_q <= '0;
      pend_block_q     <= '0;
      pend_page_q      <= '0;
      end_block_q      <= '0;
      end_page_q       <= '0;
      end_epoch_q      <= '0;
      drain_ok_q       <= 1'b0;
      cap_last_q       <= '0;
      cap_last_valid_q <= 1'b0;
      cap_faulted_q    <= 1'b0;
      next_q           <= NextAdvance;
      jump_block_q     <= '0;
      jump_epoch_q     <= '0;
      jump_skip_q      <= '0;
      release_good_q   <= 1'b0;
      release_close_q  <= 1'b0;
      close_o          <= 1'b0;

      stripe_valid_o   <= 1'b0;
      stripe_o         <= '0;
      gap_valid_o      <= 1'b0;
      gap_o            <= '0;

      abandon_o        <= 1'b0;
      close_o          <= 1'b0;
      done_o           <= 1'b0;
    end else begin

      abandon_o <= 1'b0;
      done_o    <= 1'b0;
      if (stripe_valid_o && stripe_ready_i) begin
        stripe_valid_o <= 1'b0;
        rel_q          <= rel_q + 1'b1;
      end
      if (gap_valid_o && gap_ready_i) begin
        gap_valid_o <= 1'b0;
      end
      // the lap count's zero test is kept in a flop beside it, off the read issue
      if (alloc) begin
        lap_left_q <= lap_left_q - 1'b1;
        lap_room_q <= (lap_left_q != lap_t'(1));
      end

      case (ev_q)
        EvIdle: begin
          if (start_i) begin
            ev_q             <= EvWait;
            eval_q           <= '0;
            rel_q            <= '0;
            ev_epoch_q       <= start_epoch_i;
            lap_left_q       <= lap_t'(RingStripes);
            lap_room_q       <= 1'b1;
            started_q        <= 1'b0;
            ctrl_gap_q       <= 1'b0;
            end_phase_q      <= '0;
            lg_n_m1_q        <= '0;

            pend_q           <= 1'b0;
            end_lost_q       <= 1'b0;
            good_valid_q     <= 1'b0;
            first_good_q     <= 1'b0;
            end_block_q      <= start_block_i;
            end_page_q       <= start_page_i;
            end_epoch_q      <= start_epoch_i;
            drain_ok_q       <= 1'b0;
            cap_last_valid_q <= 1'b0;
            cap_faulted_q    <= 1'b0;
          end
        end

        EvWait: begin
          drain_ok_q <= 1'b0;
          if (eval_q != alloc_seq) begin
            ev_q <= EvCheck;
          end else if (!lap_room_q) begin
            if (pend_q) begin
              ev_q           <= EvDrain;
              drain_return_q <= EvLapGap;
            end else begin
              ev_q <= EvFinish;
            end
          end
        end

        EvCheck: begin
          if (need_parser) begin
            ev_q           <= EvDrain;
            drain_return_q <= EvCheck;
          end else if (verdict_valid) begin
            ev_q <= EvDecide;
          end
        end

        EvDrain: begin
          if (drained && (drained_q == 2'b11)) begin
            drain_ok_q       <= 1'b1;
            cap_last_q       <= stats_i.last;
            cap_first_q      <= stats_i.last + 1'b1;
            cap_listed_q     <= listed_since_i;
            cap_last_valid_q <= stats_i.last_valid;
            cap_faulted_q    <= parse_faulted_i;
            ev_q             <= drain_return_q;
          end
        end

        EvDecide: begin
          if (plan_gap && !drain_ok_q) begin
            ev_q           <= EvDrain;
            drain_return_q <= EvCheck;
          end else begin
            ev_q            <= EvGap;
            next_q          <= plan_next;
            jump_block_q    <= seg_after;
            jump_epoch_q    <= jump_epoch;
            jump_idx_q      <= idx_x;
            jump_step_q     <= '0;
            release_good_q  <= plan_good;
            release_close_q <= plan_close;
            if (plan_gap) begin
              gap_valid_o <= 1'b1;
              gap_o <= plan_gap_data;
            end
            if (plan_open) begin
              if (!gap_mode) abandon_o <= 1'b1;
              ctrl_gap_q <= 1'b1;
            end
            stripe_o.slot        <= ev_slot;
            stripe_o.parse       <= plan_parse;
            stripe_o.restart     <= !started_q || plan_found;
            stripe_o.gen         <= plan_found;
            stripe_o.prev_last   <= verdict_q.prev_last;
            stripe_o.last_lsn    <= verdict_q.last_lsn;
            stripe_o.lanes_m1    <= verdict_q.lanes_m1;
            stripe_o.valid_bytes <= verdict_q.valid_bytes;
            stripe_o.first_hdr   <= verdict_q.first_hdr;
            stripe_o.block       <= ev_block_q;
            stripe_o.page        <= ev_page_q;
            if (pend_q) pend_q <= 1'b0;
            if (plan_pend) begin
              pend_q       <= 1'b1;
              pend_block_q <= ev_block_q;
              pend_page_q  <= ev_page_q;
            end
            if (plan_end) begin
              end_phase_q <= 2'd1;
              end_ref_block_q <= ev_block_q;
              end_lost_q <= 1'b0;
            end
            if (plan_end_lost) begin
              end_lost_q <= 1'b1;
              end_lost_block_q <= pend_block_q;
              end_lost_page_q <= pend_page_q;
            end
            if (plan_good) begin
              end_phase_q <= '0;
              end_lost_q  <= 1'b0;
              if (plan_found) ev_epoch_q <= verdict_q.epoch;
              if (!first_good_q) begin
                first_good_q     <= 1'b1;
                first_good_lsn_q <= verdict_q.first_lsn;
              end
            end
          end
        end

        EvGap: begin
          if (!gap_valid_o || gap_ready_i) begin

            close_o <= release_close_q;
            if (release_close_q) begin
              ctrl_gap_q    <= 1'b0;
              cap_faulted_q <= 1'b0;
            end
            stripe_valid_o <= 1'b1;
            ev_q <= EvRelease;
          end
        end

        EvRelease: begin
          if (!stripe_valid_o || stripe_ready_i) begin
            if (release_good_q) begin
              started_q <= 1'b1;
              good_valid_q <= 1'b1;
              good_next_q <= verdict_q.last_lsn + 1'b1;
              lg_n_m1_q <= verdict_q.lanes_m1;

              end_block_q   <= (ev_page_q == LastPage) ?
                  ((ev_block_q == LastBlock) ? '0 : ev_block_q + 1'b1) : ev_block_q;
              end_page_q <= (ev_page_q == LastPage) ? '0 : ev_page_q + 1'b1;
              end_epoch_q <= ev_last_pos ? ev_epoch_q + 1'b1 : ev_epoch_q;
            end
            eval_q <= eval_q + 1'b1;
            case (next_q)
              NextJump:   ev_q <= EvJump;
              NextFinish: ev_q <= EvFinish;
              default: begin
                ev_q <= EvWait;
                if (ev_last_pos) ev_epoch_q <= ev_epoch_q + 1'b1;
              end
            endcase
          end
        end

        EvLapGap: begin
          if (!gap_valid_o) begin
            gap_valid_o <= 1'b1;
            gap_o       <= '0;
            gap_o.first <= first_missing;
            gap_o.last  <= LsnOpen;
            gap_o.cause <= CauseTornTail;
            gap_o.block <= pend_block_q;
            gap_o.page  <= pend_page_q;
            if (!gap_mode) abandon_o <= 1'b1;
            ctrl_gap_q <= 1'b1;
            pend_q     <= 1'b0;
            ev_q       <= EvFinish;
          end
        end

        // the lap count takes the skipped positions, one adder a cycle
        EvJump: begin
          jump_diff_q <= jump_seg_idx + ~jump_idx_q;
          jump_skip_q <= (jump_diff_q < 0) ? jump_diff_q + lap_t'(RingStripes) : jump_diff_q;
          jump_left_q <= lap_left_q + lap_t'(inflight);
          jump_rest_q <= jump_left_q - jump_skip_q;
          if (jump_step_q != 3'd4) jump_step_q <= jump_step_q + 1'b1;
          if (jump_quiet_q && (jump_step_q == 3'd4)) begin
            if (issue_jump) begin
              ev_q        <= EvWait;
              eval_q      <= '0;
              rel_q       <= '0;
              lap_left_q  <= jump_rest_q;
              lap_room_q  <= 1'b1;
              ev_epoch_q  <= jump_epoch_q;
              end_phase_q <= 2'd2;
              pend_q      <= 1'b0;
            end else if (end_lost_q) begin
              // the lap ends the search, and the gap at the end of the generation is listed
              ev_q           <= EvDrain;
              drain_return_q <= EvLapGap;
              pend_block_q   <= end_lost_block_q;
              pend_page_q    <= end_lost_page_q;
              end_lost_q     <= 1'b0;
            end else begin
              ev_q <= EvFinish;
            end
          end
        end

        EvFinish: begin
          if (quiet_q) begin
            abandon_o <= 1'b1;
            ev_q      <= EvAbandon;
          end
        end

        EvAbandon: begin
          if (parse_idle_i && !abandon_o) begin
            done_o <= 1'b1;
            ev_q   <= EvIdle;
          end
        end

        default: ev_q <= EvIdle;
      endcase
    end
  end

  assign first_lsn_o = first_good_lsn_q;
  assign end_block_o = end_block_q;
  assign end_page_o  = end_page_q;
  assign end_epoch_o = end_epoch_q;

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (1'b1 ##1 ((alloc_seq - eval_q) <= (alloc_seq - free_seq)));
  assert property (stripe_valid_o && !stripe_ready_i |=> stripe_valid_o && $stable(stripe_o));
  assert property (1'b1 ##1 (lap_room_q == (lap_left_q != '0)));
  assert property (gap_valid_o && !gap_ready_i |=> gap_valid_o && $stable(gap_o));
  assert property (1'b1 ##1 (free_i) |-> rel_q != free_seq);
  assert property (1'b1 ##1 (verdict_valid) |-> !need_parser);
  assert property (1'b1 ##1 ((ev_q == EvDecide)) |-> verdict_valid);
  assert property (1'b1 ##1 ((ev_q == EvDecide)) |-> verdict_q == verdict);
  assert property (1'b1 ##1 ((ev_q inside {EvDecide, EvRelease})) |-> ev_block_q == ev_block &&
                   ev_page_q == ev_page);
  assert property (1'b1 ##1 ((ev_q == EvRelease)) |-> verdict_q == verdict);
  assert property (1'b1 ##1 ((ev_q == EvDecide)) |-> !stripe_valid_o);
  assert property (1'b1 ##1 (jump_quiet_q && (ev_q == EvJump)) |-> (&lane_idle_i[Lanes-1:0]) &&
                   drained);
  assert property (1'b1 ##1 (quiet_q && (ev_q == EvFinish)) |-> !held &&
                   (&lane_idle_i[Lanes-1:0]) && drained);

endmodule
