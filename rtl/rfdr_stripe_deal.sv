module rfdr_stripe_deal
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg,
    parameter int unsigned LaneDepth = 16,
    parameter int unsigned Prefill = 2,
    parameter int unsigned PrefillWide = 8,
    parameter int unsigned ReadBurst = 8,
    localparam int unsigned LineWidth = $clog2(Cfg.StagingLines)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic                             start_pass_i,
    input  logic                             start_mode_i,
    input  logic     [   MaxLanes-1:0]       start_lanes_i,
    input  logic                             start_hold_i,
    input  logic                             release_i,
    input  logic     [   MaxLanes-1:0]       mask_i,
    input  logic     [            2:0]       lanes_i,
    input  logic     [  LineWidth-1:0]       line_i,
    input  logic     [           15:0]       valid_bytes_i,
    input  logic     [            9:0]       groups_i,
    input  logic     [            9:0]       lines_i,
    input  logic                             withdraw_i,
    input  logic                             withdraw_pass_i,
    input  logic                             withdraw_lanes_i,
    output logic                             stg_valid_o,
    input  logic                             stg_ready_i,
    output stg_req_t                         stg_o,
    input  logic                             stg_rvalid_i,
    input  logic     [8*LineBytes-1:0]       stg_rdata_i,
    output logic     [   MaxLanes-1:0]       wdata_valid_o,
    input  logic     [   MaxLanes-1:0]       wdata_ready_i,
    output logic     [   MaxLanes-1:0][31:0] wdata_o,
    output logic                             busy_o
);

  // a line is owed for about five cycles at one line every two, and the spare places take the
  // reads that catch up after the port was withheld. Four places let a four-lane unit run dry
  // when the port is ready only 70% of the time.
  localparam int unsigned LineDepth = 5;
  localparam int unsigned LineWords = LineBytes / 4;
  localparam int unsigned GroupBytes = 4 * MaxLanes;
  localparam int unsigned OwedWidth = $clog2(LineDepth + 1);
  localparam int unsigned TokenWidth = $clog2(ReadBurst + 1);
  localparam int unsigned LaneCountWidth = $clog2(LaneDepth + 1);
  localparam int unsigned LineCountWidth = $clog2(LineDepth + 1);

  typedef logic [8*LineBytes-1:0] line_t;
  typedef logic [31:0] beat_t;

  // pass
  logic                                           active_q;
  logic                                           drain_q;
  logic                                           drain_next;
  logic  [     OwedWidth-1:0]                     owed_next;
  logic  [      MaxLanes-1:0]                     mask_q;
  logic  [               2:0]                     lanes_q;
  logic  [               9:0]                     groups_left_q;
  logic  [              15:0]                     remain_q;

  // staging reads
  logic                                           stg_valid_q;
  logic  [     LineWidth-1:0]                     stg_line_q;
  logic  [     LineWidth-1:0]                     next_line_q;
  logic  [               9:0]                     lines_left_q;
  logic  [     OwedWidth-1:0]                     owed_q;
  logic  [    TokenWidth-1:0]                     tokens_q;
  logic                                           tick_q;
  logic                                           raise;
  logic                                           read_left;
  logic  [     LineWidth-1:0]                     read_line;

  // line queue and window
  line_t                                          line_head;
  logic                                           line_valid;
  logic                                           line_ready;
  logic                                           line_pop;
  logic                                           line_push;
  logic                                           fill_valid;
  logic                                           fill_take;
  line_t                                          fill_data;
  logic  [LineCountWidth-1:0]                     line_count;
  line_t                                          win_a_q;
  line_t                                          win_b_q;
  logic                                           a_valid_q;
  logic                                           b_valid_q;
  logic  [     LineWords-1:0]                     word_hot_q;
  logic  [     LineWords-1:0]                     word_hot_next;

  // extraction
  logic  [     LineWords-1:0]                     need_mask_start;
  logic  [     LineWords-1:0]                     shift_mask_start;
  logic  [     LineWords-1:0]                     need_mask_q;
  logic  [     LineWords-1:0]                     shift_mask_q;
  logic                                           need_b_q;
  logic                                           shift_q;
  logic                                           last_group_q;
  logic                                           group_ready;
  logic                                           extract;
  logic                                           lane_extract;
  logic  [      MaxLanes-1:0]                     lane_ready;
  logic  [      MaxLanes-1:0][LaneCountWidth-1:0] lane_count;
  logic  [      MaxLanes-1:0]                     lane_valid;
  logic  [      MaxLanes-1:0]                     gate_q;
  logic  [      MaxLanes-1:0]                     lane_pop;
  logic  [      MaxLanes-1:0][LaneCountWidth-1:0] older_q;
  logic  [      MaxLanes-1:0]                     stale_q;
  logic  [      MaxLanes-1:0]                     stale_next;
  logic  [      MaxLanes-1:0]                     lane_flush;
  logic  [      MaxLanes-1:0]                     lane_open;
  logic                                           hold_q;
  logic  [LaneCountWidth-1:0]                     prefill_q;
  logic  [   2*LineWords-1:0][              31:0] window_words;
  logic  [      MaxLanes-1:0][              31:0] group_words;
  logic  [    GroupBytes-1:0][               7:0] group_bytes;
  logic  [    GroupBytes-1:0]                     pad_mask_q;
  logic  [    GroupBytes-1:0]                     pad_mask_start;
  logic  [    GroupBytes-1:0]                     pad_mask_next;
  logic  [      MaxLanes-1:0][              31:0] lane_beat;
  logic  [               4:0]                     group_size;

  // staging reads are paced at one line every two cycles, and up to ReadBurst lines withheld by
  // the port arbiter may follow back to back to catch up (one keeps the spacing strict)
  // the first read goes out in the cycle the pass starts
  assign read_left = start_i ? (lines_i != '0) : (active_q && lines_left_q != '0);
  assign read_line = start_i ? line_i : next_line_q;
  assign raise = read_left && !withdraw_i && (owed_q < OwedWidth'(LineDepth)) && (tokens_q != '0) &&
      (!stg_valid_q || stg_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_valid_q  <= 1'b0;
      stg_line_q   <= '0;
      next_line_q  <= '0;
      lines_left_q <= '0;
      owed_q       <= '0;
      tokens_q     <= '0;
      tick_q       <= 1'b0;
    end else begin
      tick_q <= !tick_q;
      if (tick_q && !raise && tokens_q != TokenWidth'(ReadBurst)) begin
        tokens_q <= tokens_q + 1'b1;
      end else if (raise && !(tick_q && tokens_q != TokenWidth'(ReadBurst))) begin
        tokens_q <= tokens_q - 1'b1;
      end

      if (stg_ready_i || !stg_valid_q) begin
        stg_valid_q <= raise;
      end
      if (raise) begin
        stg_line_q <= read_line;
      end
      if (withdraw_i) begin
        lines_left_q <= '0;
      end else if (start_i || raise) begin
        next_line_q  <= read_line + LineWidth'(raise);
        lines_left_q <= (start_i ? lines_i : lines_left_q) - 10'(raise);
      end
      owed_q <= owed_next;
    end
  end

  // A withdrawn pass drops the lines in its queue, and the reads still owed are counted off as
  // they return.
  always_comb begin
    if (withdraw_i) begin
      owed_next = owed_q - line_count - OwedWidth'(stg_rvalid_i);
    end else if (drain_q) begin
      owed_next = owed_q - OwedWidth'(stg_rvalid_i);
    end else begin
      owed_next = owed_q + OwedWidth'(raise) - OwedWidth'(fill_take);
    end
  end

  always_comb begin
    stg_o       = '0;
    stg_o.we    = 1'b0;
    stg_o.line  = 16'(stg_line_q);
    stg_o.wdata = '0;
    stg_o.wmask = '0;
  end

  assign stg_valid_o = stg_valid_q;

  // Read data comes back without backpressure, the owed count keeps room for it. The queue writes
  // ahead, so the read valid and the withdraw drive only its pointers and count.
  rfdr_fifo #(
      .data_t    (line_t),
      .Depth     (LineDepth),
      .WriteAhead(1'b1)
  ) u_line_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(withdraw_i),
      .valid_i(line_push),
      .ready_o(line_ready),
      .data_i (stg_rdata_i),
      .valid_o(line_valid),
      .ready_i(line_pop),
      .data_o (line_head),
      .count_o(line_count)
  );

  // Group position in the window, one-hot by first word. A group that starts at word w needs the
  // second line when w + N > 8, and the window shifts once w + N reaches 8.
  function automatic logic [LineWords-1:0] reach_mask(logic [2:0] lanes, logic [3:0] limit);
    for (int unsigned w = 0; w < LineWords; w++) begin
      reach_mask[w] = 4'(w) + 4'(lanes) >= limit;
    end
  endfunction

  // The masks are set per pass and the controls of each group are registered with its position,
  // to keep the compare on the lane count out of the extract, which enables the window and the
  // lane queues.
  assign need_mask_start = reach_mask(lanes_i, 4'(LineWords + 1));
  assign shift_mask_start = reach_mask(lanes_i, 4'(LineWords));

  assign group_ready = active_q && a_valid_q && (!need_b_q || b_valid_q) &&
      ((lane_ready | ~mask_q) == '1);
  // the pass registers and the lane queues each read their own copy of the withdraw
  assign extract = group_ready && !withdraw_pass_i;
  assign lane_extract = group_ready && !withdraw_lanes_i;

  // Pad bytes of each group are found a group ahead, from the pass size or from the count left
  // before this extract, so the extract reads them from a register.
  always_comb begin
    for (int unsigned b = 0; b < GroupBytes; b++) begin
      pad_mask_start[b] = valid_bytes_i <= 16'(b);
      pad_mask_next[b]  = 17'(remain_q) <= 17'(group_size) + 17'(b);
    end
  end

  // gather one group of 4N stream bytes, pad bytes past the valid count
  assign window_words = {win_b_q, win_a_q};

  always_comb begin
    for (int unsigned k = 0; k < MaxLanes; k++) begin
      group_words[k] = '0;
      for (int unsigned w = 0; w < LineWords; w++) begin
        group_words[k] |= {32{word_hot_q[w]}} & window_words[w+k];
      end
      for (int unsigned b = 0; b < 4; b++) begin
        group_bytes[4*k+b] = pad_mask_q[4*k+b] ? PadByte : group_words[k][8*b+:8];
      end
    end
  end

  // byte m of lane l's beat is group byte N*m + l
  always_comb begin
    lane_beat = '0;
    for (int unsigned l = 0; l < MaxLanes; l++) begin
      for (int unsigned m = 0; m < 4; m++) begin
        case (lanes_q)
          3'd1: lane_beat[l][8*m+:8] = group_bytes[m+l];
          3'd2: lane_beat[l][8*m+:8] = group_bytes[2*m+l];
          3'd3: lane_beat[l][8*m+:8] = group_bytes[3*m+l];
          default: lane_beat[l][8*m+:8] = group_bytes[4*m+l];
        endcase
      end
    end
  end

  assign group_size = {lanes_q, 2'b00};

  // the next group starts N words on, modulo the line
  always_comb begin
    case (lanes_q)
      3'd2: word_hot_next = {word_hot_q[LineWords-3:0], word_hot_q[LineWords-1:LineWords-2]};
      3'd3: word_hot_next = {word_hot_q[LineWords-4:0], word_hot_q[LineWords-1:LineWords-3]};
      3'd4: word_hot_next = {word_hot_q[LineWords-5:0], word_hot_q[LineWords-1:LineWords-4]};
      default: word_hot_next = {word_hot_q[LineWords-2:0], word_hot_q[LineWords-1]};
    endcase
  end

  // pass control and window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      mask_q        <= '0;
      lanes_q       <= 3'd1;
      groups_left_q <= '0;
      remain_q      <= '0;
      pad_mask_q    <= '0;
      a_valid_q     <= 1'b0;
      b_valid_q     <= 1'b0;
      word_hot_q    <= LineWords'(1);
      need_mask_q   <= '0;
      shift_mask_q  <= '0;
      prefill_q     <= LaneCountWidth'(Prefill);
      need_b_q      <= 1'b0;
      shift_q       <= 1'b0;
      last_group_q  <= 1'b0;
    end else begin
      if (start_mode_i) begin
        mask_q       <= mask_i;
        lanes_q      <= lanes_i;
        prefill_q    <= (lanes_i >= 3'd3) ? LaneCountWidth'(PrefillWide) : LaneCountWidth'(Prefill);
        need_mask_q  <= need_mask_start;
        shift_mask_q <= shift_mask_start;
      end

      if (start_pass_i) begin
        active_q      <= groups_i != '0;
        groups_left_q <= groups_i;
        remain_q      <= valid_bytes_i;
        pad_mask_q    <= pad_mask_start;
        word_hot_q    <= LineWords'(1);
        need_b_q      <= need_mask_start[0];
        shift_q       <= shift_mask_start[0];
        last_group_q  <= groups_i == 10'd1;
      end else if (extract) begin
        groups_left_q <= groups_left_q - 1'b1;
        remain_q      <= (remain_q > 16'(group_size)) ? remain_q - 16'(group_size) : '0;
        pad_mask_q    <= pad_mask_next;
        word_hot_q    <= word_hot_next;
        need_b_q      <= (word_hot_next & need_mask_q) != '0;
        shift_q       <= (word_hot_next & shift_mask_q) != '0;
        last_group_q  <= groups_left_q == 10'd2;
        if (last_group_q) begin
          active_q <= 1'b0;
        end
      end
      if (withdraw_pass_i) begin
        active_q <= 1'b0;
      end

      if (start_pass_i || (extract && last_group_q) || withdraw_pass_i) begin
        a_valid_q <= 1'b0;
        b_valid_q <= 1'b0;
      end else if (extract && shift_q) begin
        a_valid_q <= b_valid_q || fill_valid;
        b_valid_q <= b_valid_q && fill_valid;
      end else if (fill_take) begin
        a_valid_q <= 1'b1;
        b_valid_q <= a_valid_q;
      end
    end
  end

  // Read data skips the line queue only when the queue is empty and the second window line is
  // free, not when a shift frees it, so the queue's write enable does not wait for the extract.
  assign fill_valid = line_valid || (stg_rvalid_i && !b_valid_q);
  assign fill_data  = line_valid ? line_head : stg_rdata_i;
  assign line_pop   = fill_take && line_valid;
  assign line_push  = stg_rvalid_i && (line_valid || b_valid_q) && !withdraw_i && !drain_q;

  always_comb begin
    fill_take = 1'b0;
    if (active_q && !withdraw_pass_i && !(extract && last_group_q)) begin
      if (extract && shift_q) begin
        fill_take = fill_valid;
      end else begin
        fill_take = fill_valid && !b_valid_q;
      end
    end
  end

  // The window words are loaded without regard to the withdraw, which clears both window flags in
  // the same cycle, so the wide enables do not wait on that port.
  always_ff @(posedge clk_i) begin
    if (group_ready && shift_q) begin
      win_a_q <= b_valid_q ? win_b_q : fill_data;
      if (b_valid_q) begin
        win_b_q <= fill_data;
      end
    end else if (fill_valid && !b_valid_q) begin
      if (a_valid_q) begin
        win_b_q <= fill_data;
      end else begin
        win_a_q <= fill_data;
      end
    end
  end

  // Lane queues, held back until the prefill is in so a lane never waits once it starts. Four
  // lanes take a line every two cycles, as fast as staging is read, so a group missed for want of
  // a line is never made up and the prefill is the only margin. Three lanes ran a queue dry with
  // a prefill of two when staging was withheld, so they wait for the four-lane prefill as well.
  // The queues write ahead, to keep the extract off the enables of their storage.
  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane
    rfdr_fifo #(
        .data_t    (beat_t),
        .Depth     (LaneDepth),
        .WriteAhead(1'b1)
    ) u_lane_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(lane_flush[l]),
        .valid_i(lane_extract && mask_q[l]),
        .ready_o(lane_ready[l]),
        .data_i (lane_beat[l]),
        .valid_o(lane_valid[l]),
        .ready_i(wdata_ready_i[l] && lane_open[l]),
        .data_o (wdata_o[l]),
        .count_o(lane_count[l])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gate_q[l] <= 1'b0;
      end else if (start_lanes_i[l]) begin
        gate_q[l] <= 1'b0;
      end else if (lane_count[l] + LaneCountWidth'(lane_extract && mask_q[l]) >=
                   prefill_q || (lane_extract && last_group_q) ||
                   !(active_q && mask_q[l])) begin
        gate_q[l] <= 1'b1;
      end
    end

    // Beats queued before the pass started belong to the stripe the lane is sending, so they pass
    // the gate, and a withdraw flushes a lane only once they have left.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q[l] <= '0;
      end else if (start_i) begin
        older_q[l] <= lane_count[l] - LaneCountWidth'(lane_pop[l]);
      end else if (lane_pop[l] && older_q[l] != '0) begin
        older_q[l] <= older_q[l] - 1'b1;
      end
    end

    assign lane_flush[l] = stale_q[l] && older_q[l] == '0;
    assign lane_open[l] = ((gate_q[l] && !hold_q) || older_q[l] != '0) && !lane_flush[l];
    assign wdata_valid_o[l] = lane_valid[l] && lane_open[l];
    assign lane_pop[l] = wdata_valid_o[l] && wdata_ready_i[l];
  end

  // withdraw
  assign stale_next = withdraw_i ? mask_q : stale_q & ~lane_flush;
  assign drain_next = (withdraw_i || drain_q) && (owed_next != '0 || stale_next != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      stale_q <= '0;
    end else begin
      drain_q <= drain_next;
      stale_q <= stale_next;
    end
  end

  // A pass for a stripe that has not started keeps its beats from the lanes until the release,
  // because a lane retrying the running stripe starts on any beat at its port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (start_i) begin
      hold_q <= start_hold_i;
    end else if (release_i) begin
      hold_q <= 1'b0;
    end
  end

  assign busy_o = active_q || drain_q;

  // assertions
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Prefill > LaneDepth || Prefill == 0 || PrefillWide > LaneDepth || PrefillWide == 0)
  begin : gen_prefill_check
    $error("rfdr_stripe_deal needs a prefill between one and the lane queue depth");
  end
  if (ReadBurst == 0) begin : gen_burst_check
    $error("rfdr_stripe_deal needs at least one read token");
  end

  assert property (start_pass_i == start_i && start_mode_i == start_i);
  assert property (withdraw_pass_i == withdraw_i && withdraw_lanes_i == withdraw_i);
  assert property (start_lanes_i == (start_i ? mask_i : '0));
  assert property (stg_valid_o && !stg_ready_i |=> stg_valid_o && $stable(stg_o));
  assert property (line_push |-> line_ready);
  assert property (stg_rvalid_i && !line_push && !withdraw_i && !drain_q |-> fill_take &&
                   !line_valid);
  if (LineDepth + 1 != 2 ** OwedWidth) begin : gen_owed_range
    assert property (owed_q <= OwedWidth'(LineDepth));
  end
  assert property (tokens_q <= TokenWidth'(ReadBurst));
  assert property (start_i |-> !active_q && !drain_q && owed_q == '0 && !stg_valid_q);
  assert property (withdraw_i |-> !start_i && !drain_q);
  assert property (release_i |-> !start_i && hold_q);
  assert property (drain_q |-> !active_q && line_count == '0 && !a_valid_q && !b_valid_q);
  assert property (start_i |-> groups_i != '0 && lines_i != '0);
  assert property (start_i |-> lanes_i >= 3'd1 && lanes_i <= 3'(MaxLanes));
  assert property (start_i |-> (mask_i & ~((MaxLanes)'((1 << lanes_i) - 1))) == '0);
  assert property (extract |-> (lane_ready | ~mask_q) == '1);
  assert property ($onehot(word_hot_q));
  for (genvar b = 0; b < GroupBytes; b++) begin : g_pad_checks
    assert property (active_q |-> pad_mask_q[b] == (remain_q <= 16'(b)));
  end
  assert property (active_q |-> groups_left_q != '0 && last_group_q == (groups_left_q == 10'd1));
  assert property (active_q |-> need_mask_q == reach_mask(lanes_q, 4'(LineWords + 1)));
  assert property (active_q |-> shift_mask_q == reach_mask(lanes_q, 4'(LineWords)));
  assert property (active_q |-> need_b_q == ((word_hot_q & need_mask_q) != '0));
  assert property (active_q |-> shift_q == ((word_hot_q & shift_mask_q) != '0));
  assert property (extract && last_group_q |-> line_count == '0 && !fill_take && owed_q == '0 &&
                   lines_left_q == '0 && !stg_rvalid_i);
  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane_checks
    assert property (start_i && mask_i[l] |-> !stale_q[l]);
    assert property (older_q[l] <= lane_count[l]);
    // a held pass keeps its beats from the lane until its release
    assert property (hold_q && older_q[l] == '0 |-> !wdata_valid_o[l]);
    assert property (wdata_valid_o[l] && !wdata_ready_i[l] && !(withdraw_i && older_q[l] == '0)
                     |=> wdata_valid_o[l] && $stable(
        wdata_o[l]
    ));
  end
`endif

endmodule
