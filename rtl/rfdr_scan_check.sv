module rfdr_scan_check
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         check_i,
    input  logic                         clear_i,
    output logic                         verdict_valid_o,
    output scan_verdict_t                verdict_o,
    output logic                         need_parser_o,
    input  logic                         parser_ok_i,
    input  lsn_t                         last_lsn_i,
    input  logic                         last_valid_i,
    input  epoch_t                       epoch_i,
    input  logic          [         1:0] default_lanes_m1_i,
    input  slot_t                        slot_i,
    input  block_t                       slot_block_i,
    input  page_t                        slot_page_i,
    input  logic          [MaxLanes-1:0] slot_done_i,
    input  logic          [MaxLanes-1:0] slot_fail_i,
    input  logic          [MaxLanes-1:0] slot_crc_ok_i,
    input  scan_phys_t    [MaxLanes-1:0] slot_phys_i,
    input  logic          [MaxLanes-1:0] slot_reread_i,
    input  scan_spares_t  [MaxLanes-1:0] probe_spares_i,
    output logic                         trl_valid_o,
    input  logic                         trl_ready_i,
    output scan_line_t                   trl_line_o,
    input  logic                         trl_rvalid_i,
    input  logic          [       255:0] trl_rdata_i,
    output logic                         probe_wait_o,
    output logic                         probe_busy_o,
    output logic          [MaxLanes-1:0] probe_valid_o,
    input  logic          [MaxLanes-1:0] probe_ready_i,
    output scan_rd_t      [MaxLanes-1:0] probe_o,
    output logic          [MaxLanes-1:0] probe_end_o,
    output logic          [MaxLanes-1:0] adopt_valid_o,
    output spare_index_t  [MaxLanes-1:0] adopt_index_o,
    output scan_spares_t  [MaxLanes-1:0] mark_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam logic [MaxLanes-1:0] BuiltLanes = MaxLanes'((1 << Lanes) - 1);
  localparam int unsigned LogBlocks = Cfg.BlocksPerLane - Cfg.SpareBlocks;

  typedef enum logic [2:0] {
    ChIdle,
    ChWait,
    ChRead,
    ChClass,
    ChProbe,
    ChDone
  } state_e;

  typedef enum logic [2:0] {
    PrNone,
    PrSpare0,
    PrSpare1,
    PrRestore,
    PrTake0,
    PrFinal
  } probe_e;

  state_e                     state_q;

  // trailer reads and decode
  block_t      [MaxLanes-1:0] own_block;
  logic                       line_valid_q;
  logic        [       255:0] line_q;
  logic        [         1:0] rd_lane_q;
  logic                       rd_all_q;
  logic        [         1:0] raw_lane_q;
  logic        [         2:0] stored_q;
  secded_dec_t [         3:0] raw_dec;
  trl_fields_t                raw_fields;
  trl_fields_t [MaxLanes-1:0] tf_q;
  logic        [MaxLanes-1:0] t_erased_q;
  logic        [MaxLanes-1:0] t_dec_q;
  logic        [MaxLanes-1:0] t_pos_q;
  logic        [MaxLanes-1:0] t_crc_q;

  // stripe analysis
  logic                       has_ref;
  logic                       use_first;
  logic        [         1:0] slot_n_m1;
  logic                       slot_gen;
  logic                       slot_adopt;

  // the reference unit's crc and lane are checked per lane, not here
  /* verilator lint_off UNUSEDSIGNAL */
  trl_fields_t                ref_fields;
  trl_fields_t                first_fields_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // lane 0 as first read
  logic        [         1:0] first_n_m1_q;
  logic                       first_gen_q;
  logic                       first_adopt_q;
  epoch_t                     first_target_q;

  logic        [         1:0] n_m1;
  logic                       gen;
  logic                       adopt;
  epoch_t                     target_epoch;
  logic        [MaxLanes-1:0] active;

  // every lane against both references, lanes 1 to 3 against the unit lane 0 settles on
  epoch_t                     slot_target;
  logic        [        15:0] slot_capacity;
  logic        [        15:0] first_capacity;
  logic        [MaxLanes-1:0] at_pos;
  logic        [MaxLanes-1:0] judge_first;
  logic        [MaxLanes-1:0] slot_ok;
  logic        [MaxLanes-1:0] slot_stale;
  logic        [MaxLanes-1:0] first_ok;
  logic        [MaxLanes-1:0] first_stale;
  logic                       ref_moved;
  logic                       ref_moved_q;
  logic                       rejudge;
  logic                       lane0_more;
  logic                       lane0_takes;
  logic                       retake;
  logic                       reread;
  logic        [MaxLanes-1:0] spare_more;
  logic        [MaxLanes-1:0] takes_current;
  logic        [MaxLanes-1:0] adopting;
  logic        [MaxLanes-1:0] cur_ok;
  logic        [MaxLanes-1:0] cur_good;
  logic        [MaxLanes-1:0] cur_stale;
  logic        [MaxLanes-1:0] cur_ok_q;
  logic        [MaxLanes-1:0] cur_good_q;
  logic        [MaxLanes-1:0] cur_stale_q;
  logic                       parser_ok_q;
  logic                       any_stale;

  // probes
  probe_e      [MaxLanes-1:0] probe_q;
  logic        [MaxLanes-1:0] orig_ok_q;
  logic        [MaxLanes-1:0] orig_stale_q;
  logic        [MaxLanes-1:0] orig_erased_q;
  logic        [MaxLanes-1:0] cont0_q;
  logic        [MaxLanes-1:0] fin_ok_q;
  logic        [MaxLanes-1:0] fin_stale_q;
  logic        [MaxLanes-1:0] fin_erased_q;
  logic        [MaxLanes-1:0] push_q;
  logic        [MaxLanes-1:0] push_end_q;
  logic                       pushing_q;
  logic                       again_q;
  logic        [MaxLanes-1:0] own_q;
  logic                       probed_q;
  scan_rd_t    [MaxLanes-1:0] push_cmd_q;

  // trailer decode of one returned line, registered first because staging read data arrives late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= trl_rvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= trl_rdata_i;
  end

  always_comb begin
    for (int w = 0; w < 4; w++) begin
      raw_dec[w] = secded_decode(line_q[64*w+:64]);
    end
    raw_fields =
        trailer_unpack({raw_dec[3].data, raw_dec[2].data, raw_dec[1].data, raw_dec[0].data});
  end

  assign trl_valid_o = (state_q == ChRead) && !rd_all_q;
  assign trl_line_o  = {slot_i, rd_lane_q, TrailerLine};

  // reference unit and per-lane checks
  always_comb begin
    // lane 0 gives the lane count when its trailer decodes at the position, in any epoch
    has_ref = t_dec_q[0] && t_pos_q[0];
    slot_n_m1 = has_ref ? tf_q[0].lane_count_m1 : default_lanes_m1_i;
    slot_gen = has_ref && tf_q[0].flags.gen_start;
    slot_adopt = slot_gen && (!last_valid_i || (tf_q[0].prev_last_lsn == last_lsn_i));

    // Lane 0 keeps its first read when its probes find nothing, and its slot then holds the last
    // spare read, so the reference registered from the first read is used. It is also used while
    // a spare whose trailer is not at the position is probed.
    use_first = ((probe_q[0] == PrFinal) && !fin_ok_q[0]) ||
        ((probe_q[0] inside {PrSpare0, PrSpare1}) && !has_ref);
    ref_fields = use_first ? first_fields_q : tf_q[0];
    n_m1 = use_first ? first_n_m1_q : slot_n_m1;
    gen = use_first ? first_gen_q : slot_gen;
    adopt = use_first ? first_adopt_q : slot_adopt;
    slot_target = slot_adopt ? tf_q[0].epoch : epoch_i;
    target_epoch = use_first ? first_target_q : slot_target;
    ref_moved = (slot_n_m1 != first_n_m1_q) || (slot_gen != first_gen_q) ||
        (slot_adopt != first_adopt_q) || (slot_target != first_target_q);

    // While lane 0 is still being probed, the other lanes are judged against its first read. If a
    // spare then gives lane 0 another reference, they are judged again from their own units. Both
    // judgements come from flops and the probe state only picks one, to keep it off the compares.
    slot_capacity = 16'(UnitBodyBytes) * ({14'd0, slot_n_m1} + 16'd1);
    first_capacity = 16'(UnitBodyBytes) * ({14'd0, first_n_m1_q} + 16'd1);
    for (int l = 0; l < MaxLanes; l++) begin
      at_pos[l] = (l < Lanes) && t_dec_q[l] && t_pos_q[l];
      slot_ok[l] = at_pos[l] && (2'(l) <= slot_n_m1) && (tf_q[l].lane_count_m1 == slot_n_m1) &&
          (tf_q[l].valid_bytes != '0) && (tf_q[l].valid_bytes <= slot_capacity) &&
          (tf_q[l].epoch == slot_target);
      slot_stale[l] = at_pos[l] && (2'(l) <= slot_n_m1) &&
          (tf_q[l].lane_count_m1 == slot_n_m1) && ($signed(tf_q[l].epoch - slot_target) < 0);
      first_ok[l] = at_pos[l] && (2'(l) <= first_n_m1_q) &&
          (tf_q[l].lane_count_m1 == first_n_m1_q) && (tf_q[l].valid_bytes != '0) &&
          (tf_q[l].valid_bytes <= first_capacity) && (tf_q[l].epoch == first_target_q);
      first_stale[l] = at_pos[l] && (2'(l) <= first_n_m1_q) &&
          (tf_q[l].lane_count_m1 == first_n_m1_q) &&
          ($signed(tf_q[l].epoch - first_target_q) < 0);
      judge_first[l] = use_first ||
          ((l != 0) && (probe_q[0] inside {PrSpare0, PrSpare1, PrRestore, PrTake0}));
      active[l] = (l < Lanes) && (2'(l) <= n_m1);
      if ((l != 0) && (probe_q[0] inside {PrSpare0, PrSpare1, PrRestore, PrTake0})) begin
        active[l] = (l < Lanes) && (2'(l) <= first_n_m1_q);
      end
      cur_ok[l] = judge_first[l] ? first_ok[l] : slot_ok[l];
      cur_stale[l] = judge_first[l] ? first_stale[l] : slot_stale[l];
      cur_good[l] = cur_ok[l] && t_crc_q[l];
    end
  end

  // The lane checks are registered for the classify step. The trailers are all in when the read
  // step ends, and a drained parser state is let through a cycle before the step acts on it.
  always_ff @(posedge clk_i) begin
    cur_ok_q    <= cur_ok;
    cur_good_q  <= cur_good;
    cur_stale_q <= cur_stale;
    ref_moved_q <= ref_moved;
  end

  function automatic block_t spare_block(input spare_index_t index);
    return block_t'(LogBlocks) + block_t'(index);
  endfunction

  // own unit of each lane, in the spare that an adoption names
  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      own_block[l] = slot_phys_i[l].spare ? spare_block(slot_phys_i[l].index) : slot_block_i;
    end
  end

  // A lane whose first read does not continue and whose spares all fail their body crc takes the
  // first spare that continues, because its records are still judged by their own checks. Where
  // that is the first spare and the second has been read over it, the first is read again.
  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      spare_more[l] = (probe_q[l] inside {PrSpare0, PrSpare1}) && !cur_good_q[l] &&
          (((probe_q[l] == PrSpare0) && probe_spares_i[l].valid[1]) || orig_ok_q[l] ||
           ((probe_q[l] == PrSpare1) && cont0_q[l]));
      takes_current[l] = (probe_q[l] inside {PrSpare0, PrSpare1}) && !cur_good_q[l] &&
          !spare_more[l] && cur_ok_q[l];
      adopting[l] = ((probe_q[l] inside {PrSpare0, PrSpare1}) && cur_good_q[l]) ||
          takes_current[l] || (probe_q[l] == PrTake0);
    end
  end

  // spares read by this stripe's probes that are no longer unused
  scan_spares_t [MaxLanes-1:0] mark_q;
  logic         [MaxLanes-1:0] spare_taken;
  logic         [MaxLanes-1:0] fin_lost;

  // A spare read by a probe is no longer unused where its unit continues or is lost, used or not.
  // A unit that reads erased or decodes off the log leaves the spare unused.
  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      spare_taken[l] = cur_ok_q[l] || (!t_dec_q[l] && !t_erased_q[l]);
      fin_lost[l] = !(fin_ok_q[l] || fin_stale_q[l] || fin_erased_q[l]);
    end
  end

  // lane 0 takes a spare that moves its reference, or is left with another probe to read
  assign rejudge = (probe_q[0] inside {PrSpare0, PrSpare1}) && cur_good_q[0] && ref_moved_q;
  assign lane0_takes = takes_current[0] || (probe_q[0] == PrTake0);
  assign retake = rejudge || (lane0_takes && ref_moved_q);
  assign lane0_more = spare_more[0];

  // a unit read ahead from a block that a spare has since replaced is read again from the spare
  assign reread = (probe_q[0] == PrNone) && ((slot_reread_i & BuiltLanes) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parser_ok_q <= 1'b0;
    end else begin
      parser_ok_q <= parser_ok_i;
    end
  end

  // verdict after the probes
  always_comb begin
    verdict_o            = '0;
    verdict_o.all_ok     = 1'b1;
    verdict_o.all_erased = 1'b1;
    verdict_o.stale      = 1'b1;
    any_stale            = 1'b0;
    for (int l = 0; l < MaxLanes; l++) begin
      if (active[l]) begin
        verdict_o.all_ok     = verdict_o.all_ok && fin_ok_q[l];
        verdict_o.lost       = verdict_o.lost || fin_lost[l];
        any_stale            = any_stale || fin_stale_q[l];
        verdict_o.stale      = verdict_o.stale && (fin_ok_q[l] || fin_stale_q[l]);
        verdict_o.all_erased = verdict_o.all_erased && fin_erased_q[l];
      end
    end
    verdict_o.stale       = verdict_o.stale && any_stale;
    verdict_o.gen         = gen;
    verdict_o.prev_last   = ref_fields.prev_last_lsn;
    verdict_o.last_lsn    = ref_fields.last_lsn;
    verdict_o.first_lsn   = ref_fields.first_lsn;
    verdict_o.adopt       = adopt;
    verdict_o.lanes_m1    = n_m1;
    verdict_o.epoch       = ref_fields.epoch;
    verdict_o.first_hdr   = ref_fields.first_hdr;
    verdict_o.valid_bytes = ref_fields.valid_bytes;
  end

  assign verdict_valid_o = (state_q == ChDone);
  assign need_parser_o   = (state_q == ChClass) && !reread && gen && !parser_ok_i;
  // The probe valids come straight from flops, because the lane queues' write side cannot take
  // the check state's decode in the same cycle.
  assign probe_valid_o   = push_q;
  assign probe_busy_o    = pushing_q;

  // reads ahead wait from a stripe's first probe until its verdict is taken
  assign probe_wait_o    = probed_q || pushing_q;
  assign probe_o = push_cmd_q;
  assign probe_end_o = push_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ChIdle;
      rd_lane_q     <= '0;
      rd_all_q      <= 1'b0;
      raw_lane_q    <= '0;
      stored_q      <= '0;
      t_erased_q    <= '0;
      t_dec_q       <= '0;
      t_pos_q       <= '0;
      t_crc_q       <= '0;
      probe_q       <= '{default: PrNone};
      orig_ok_q     <= '0;
      orig_stale_q  <= '0;
      orig_erased_q <= '0;
      cont0_q       <= '0;
      fin_ok_q      <= '0;
      fin_stale_q   <= '0;
      fin_erased_q  <= '0;
      push_q        <= '0;
      push_end_q    <= '0;
      pushing_q     <= 1'b0;
      again_q       <= 1'b0;
      own_q         <= '0;
      push_cmd_q    <= '0;
      probed_q      <= 1'b0;
      adopt_valid_o <= '0;
      adopt_index_o <= '0;
      mark_q        <= '0;
      mark_o        <= '0;
    end else begin
      adopt_valid_o <= '0;
      for (int l = 0; l < MaxLanes; l++) mark_o[l].valid <= '0;

      // trailer line decode
      if (line_valid_q) begin
        raw_lane_q <= raw_lane_q + 1'b1;
        stored_q <= stored_q + 1'b1;
        t_erased_q[raw_lane_q] <= &line_q;
        t_dec_q[raw_lane_q] <= !(&line_q) && !slot_fail_i[raw_lane_q] &&
            !raw_dec[0].uncorrectable && !raw_dec[1].uncorrectable &&
            !raw_dec[2].uncorrectable && !raw_dec[3].uncorrectable &&
            (raw_dec[0].data[55:48] == TrailerMark);
        t_pos_q[raw_lane_q] <= (raw_fields.block == slot_block_i) &&
            (raw_fields.page == slot_page_i) && (raw_fields.lane == raw_lane_q);
        t_crc_q[raw_lane_q] <= slot_crc_ok_i[raw_lane_q];
      end

      case (state_q)
        ChIdle: begin
          if (check_i) begin
            state_q      <= ChWait;
            own_q        <= '1;
            mark_q       <= '0;
            fin_ok_q     <= '0;
            fin_stale_q  <= '0;
            fin_erased_q <= '0;
          end
        end

        ChWait: begin
          if ((slot_done_i | ~BuiltLanes) == '1) begin
            state_q    <= ChRead;
            rd_lane_q  <= '0;
            rd_all_q   <= 1'b0;
            raw_lane_q <= '0;
            stored_q   <= '0;
          end
        end

        ChRead: begin
          if (trl_valid_o && trl_ready_i) begin
            rd_lane_q <= rd_lane_q + 1'b1;
            if (rd_lane_q == 2'(Lanes - 1)) rd_all_q <= 1'b1;
          end
          if (stored_q == 3'(Lanes)) state_q <= ChClass;
        end

        // each lane ends final, or with a probe or a re-read of its own page queued
        ChClass: begin
          if (reread) begin
            push_end_q <= '0;
            for (int l = 0; l < MaxLanes; l++) begin
              push_q[l]                  <= (l < Lanes) && slot_reread_i[l];
              push_cmd_q[l].slot         <= slot_i;
              push_cmd_q[l].cmd.page     <= slot_page_i;
              push_cmd_q[l].cmd.physical <= 1'b1;
              push_cmd_q[l].cmd.block    <= own_block[l];
              push_cmd_q[l].hold         <= 1'b0;
            end
            pushing_q <= 1'b1;
            state_q   <= ChProbe;
          end else if (!(gen && !parser_ok_q)) begin
            push_q     <= '0;
            push_end_q <= '0;
            pushing_q  <= 1'b0;
            again_q    <= retake;
            for (int l = 0; l < MaxLanes; l++) begin
              push_cmd_q[l].slot         <= slot_i;
              push_cmd_q[l].cmd.page     <= slot_page_i;
              push_cmd_q[l].cmd.physical <= 1'b1;
              push_cmd_q[l].hold         <= 1'b0;
              // a lane outside the lane count keeps its verdict, because the count changes while
              // lane 0 itself is being probed
              if ((l != 0) && retake) begin
                // Judged against a reference that lane 0 has now left. The own unit is read again
                // where a spare has overwritten it, and the next pass judges it from scratch.
                mark_q[l].valid <= '0;
                if ((l < Lanes) && (2'(l) <= slot_n_m1) && (probe_q[l] != PrNone)) begin
                  probe_q[l] <= PrNone;
                  if (!own_q[l]) begin
                    own_q[l]                   <= 1'b1;
                    push_q[l]                  <= 1'b1;
                    pushing_q                  <= 1'b1;
                    push_cmd_q[l].cmd.physical <= slot_phys_i[l].spare;
                    push_cmd_q[l].cmd.block    <= own_block[l];
                  end
                end
              end else if ((l != 0) &&
                           (probe_q[0] inside {PrSpare0, PrSpare1, PrRestore, PrTake0}) &&
                           (probe_q[l] == PrNone)) begin
                // left for the pass in which lane 0 is final
              end else if ((l != 0) && lane0_more && adopting[l]) begin
                // a spare is adopted only once lane 0 holds its final reference
              end else if (active[l] && (probe_q[l] == PrNone)) begin
                cont0_q[l]       <= 1'b0;
                orig_ok_q[l]     <= cur_ok_q[l];
                orig_stale_q[l]  <= cur_stale_q[l];
                orig_erased_q[l] <= t_erased_q[l];
                fin_ok_q[l]      <= cur_ok_q[l];
                fin_stale_q[l]   <= cur_stale_q[l];
                fin_erased_q[l]  <= t_erased_q[l];
                probe_q[l]       <= PrFinal;
                // only a unit read from its own block starts the reads ahead of a log end
                if (!cur_good_q[l] && probe_spares_i[l].valid[0]) begin
                  probe_q[l]              <= PrSpare0;
                  push_q[l]               <= 1'b1;
                  push_end_q[l]           <= t_erased_q[l] && !slot_phys_i[l].spare;
                  pushing_q               <= 1'b1;
                  own_q[l]                <= 1'b0;
                  push_cmd_q[l].cmd.block <= spare_block(probe_spares_i[l].index[0]);
                end
              end else if (active[l] && (probe_q[l] inside {PrSpare0, PrSpare1})) begin
                if (spare_taken[l]) begin
                  mark_q[l].valid[probe_q[l]==PrSpare1] <= 1'b1;
                  mark_q[l].index[probe_q[l]==PrSpare1] <=
                      probe_spares_i[l].index[probe_q[l]==PrSpare1];
                end
                fin_ok_q[l]     <= orig_ok_q[l];
                fin_stale_q[l]  <= orig_stale_q[l];
                fin_erased_q[l] <= orig_erased_q[l];
                probe_q[l]      <= PrFinal;
                if (cur_good_q[l]) begin
                  fin_ok_q[l]      <= 1'b1;
                  fin_stale_q[l]   <= 1'b0;
                  fin_erased_q[l]  <= 1'b0;
                  adopt_valid_o[l] <= 1'b1;
                  adopt_index_o[l] <= probe_spares_i[l].index[probe_q[l]==PrSpare1];
                end else if ((probe_q[l] == PrSpare0) && probe_spares_i[l].valid[1]) begin
                  cont0_q[l]              <= cur_ok_q[l];
                  probe_q[l]              <= PrSpare1;
                  push_q[l]               <= 1'b1;
                  pushing_q               <= 1'b1;
                  push_cmd_q[l].cmd.block <= spare_block(probe_spares_i[l].index[1]);
                end else if (orig_ok_q[l]) begin
                  probe_q[l]                 <= PrRestore;
                  push_q[l]                  <= 1'b1;
                  pushing_q                  <= 1'b1;
                  own_q[l]                   <= 1'b1;
                  push_cmd_q[l].cmd.physical <= slot_phys_i[l].spare;
                  push_cmd_q[l].cmd.block    <= own_block[l];
                end else if ((probe_q[l] == PrSpare1) && cont0_q[l]) begin
                  probe_q[l]              <= PrTake0;
                  push_q[l]               <= 1'b1;
                  pushing_q               <= 1'b1;
                  push_cmd_q[l].cmd.block <= spare_block(probe_spares_i[l].index[0]);
                end else if (takes_current[l]) begin
                  fin_ok_q[l]      <= 1'b1;
                  fin_stale_q[l]   <= 1'b0;
                  fin_erased_q[l]  <= 1'b0;
                  adopt_valid_o[l] <= 1'b1;
                  adopt_index_o[l] <= probe_spares_i[l].index[probe_q[l]==PrSpare1];
                end
              end else if (active[l] && (probe_q[l] == PrTake0)) begin
                fin_ok_q[l]      <= 1'b1;
                fin_stale_q[l]   <= 1'b0;
                fin_erased_q[l]  <= 1'b0;
                probe_q[l]       <= PrFinal;
                adopt_valid_o[l] <= 1'b1;
                adopt_index_o[l] <= probe_spares_i[l].index[0];
              end else if (active[l] && (probe_q[l] == PrRestore)) begin
                fin_ok_q[l]     <= 1'b1;
                fin_stale_q[l]  <= 1'b0;
                fin_erased_q[l] <= 1'b0;
                probe_q[l]      <= PrFinal;
              end
            end
            state_q <= ChProbe;
          end
        end

        ChProbe: begin
          if (push_q != '0) probed_q <= 1'b1;
          for (int l = 0; l < MaxLanes; l++) begin
            if (push_q[l] && probe_ready_i[l]) push_q[l] <= 1'b0;
          end
          pushing_q <= ((push_q & ~probe_ready_i) != '0);
          if ((push_q & ~probe_ready_i) == '0) begin
            state_q <= ((push_q == '0) && !again_q) ? ChDone : ChWait;
            again_q <= 1'b0;
            // the stripe's spare marks go out once its verdict is final
            if ((push_q == '0) && !again_q) mark_o <= mark_q;
          end
        end

        ChDone: begin
          if (clear_i) begin
            state_q  <= ChIdle;
            probe_q  <= '{default: PrNone};
            probed_q <= 1'b0;
          end
        end

        default: state_q <= ChIdle;
      endcase

      if (clear_i && (state_q != ChDone)) begin
        state_q   <= ChIdle;
        probe_q   <= '{default: PrNone};
        probed_q  <= 1'b0;
        push_q    <= '0;
        pushing_q <= 1'b0;
        again_q   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_valid_q) begin
      tf_q[raw_lane_q] <= raw_fields;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == ChClass) && !reread && !(gen && !parser_ok_q) && (probe_q[0] == PrNone)) begin
      first_n_m1_q   <= n_m1;
      first_gen_q    <= gen;
      first_adopt_q  <= adopt;
      first_target_q <= target_epoch;
      first_fields_q <= tf_q[0];
    end
  end

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (trl_valid_o && !trl_ready_i |=> trl_valid_o && $stable(trl_line_o));
  assert property (1'b1 ##1 (trl_rvalid_i) |-> (state_q == ChRead));
  assert property (1'b1 ##1 (line_valid_q) |-> (state_q == ChRead));
  assert property (1'b1 ##1 (check_i) |-> (state_q == ChIdle));
  assert property (1'b1 ##1 ((state_q == ChClass) && !(gen && !parser_ok_q)) |->
                   cur_ok_q == cur_ok && cur_good_q == cur_good && cur_stale_q == cur_stale);
  assert property (pushing_q == (push_q != '0));
  assert property (1'b1 ##1 (push_q != '0) |-> (state_q == ChProbe));
  for (genvar l = 0; l < MaxLanes; l++) begin : g_probe_checks
    assert property (probe_valid_o[l] && !probe_ready_i[l] |=> probe_valid_o[l] && $stable(
        probe_o[l]
    ));
  end

endmodule
