module rfdr_stripe_deal_formal
  import rfdr_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    localparam int unsigned LineWidth = $clog2(RfdrDefaultCfg.StagingLines)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   start_i,
    input logic                   hold_i,
    input logic                   release_i,
    input logic                   withdraw_i,
    input logic [   MaxLanes-1:0] mask_i,
    input logic [            2:0] lanes_i,
    input logic [  LineWidth-1:0] line_i,
    input logic [           15:0] valid_bytes_i,
    input logic                   stg_ready_i,
    input logic [8*LineBytes-1:0] stg_rdata_i,
    input logic [   MaxLanes-1:0] wdata_ready_i,
    input logic [           15:0] track_index_i,
    input logic [            7:0] track_value_i,
    input logic [           15:0] track_unit_i,
    input logic [            1:0] track_lane_i
);

  localparam int unsigned LineDepth = 5;
  localparam int unsigned LaneDepth = 16;
  localparam int unsigned Latency = StagingReadLatency;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [9:0] count_t;

  logic                          stg_valid;
  stg_req_t                      stg;
  logic                          stg_rvalid;
  logic     [MaxLanes-1:0]       wdata_valid;
  logic     [MaxLanes-1:0][31:0] wdata;
  logic                          busy;
  logic     [              12:0] body_bytes;
  logic     [               9:0] groups;
  logic     [               9:0] lines;
  logic     [              23:0] third_high;
  logic     [              23:0] third_low;

  // the stripe writer's own sizing, both of its steps in one cycle here
  rfdr_stripe_size u_size (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lanes_i      (lanes_i),
      .valid_bytes_i(valid_bytes_i),
      .third_high_o (third_high),
      .third_low_o  (third_low),
      .third_high_i (third_high),
      .third_low_i  (third_low),
      .body_bytes_o (body_bytes),
      .groups_o     (groups),
      .lines_o      (lines)
  );

  rfdr_stripe_deal dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .start_pass_i    (start_i),
      .start_mode_i    (start_i),
      .start_lanes_i   (start_i ? mask_i : '0),
      .start_hold_i    (hold_i),
      .release_i       (release_i),
      .mask_i          (mask_i),
      .lanes_i         (lanes_i),
      .line_i          (line_i),
      .valid_bytes_i   (valid_bytes_i),
      .groups_i        (groups),
      .lines_i         (lines),
      .withdraw_i      (withdraw_i),
      .withdraw_pass_i (withdraw_i),
      .withdraw_lanes_i(withdraw_i),
      .stg_valid_o     (stg_valid),
      .stg_ready_i     (stg_ready_i),
      .stg_o           (stg),
      .stg_rvalid_i    (stg_rvalid),
      .stg_rdata_i     (stg_rdata_i),
      .wdata_valid_o   (wdata_valid),
      .wdata_ready_i   (wdata_ready_i),
      .wdata_o         (wdata),
      .busy_o          (busy)
  );

  // reset in the first cycle, and at any later cycle
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  // the lane count changes only on a quiesced log (a mode command): no pass, no read in flight
  // and every lane drained
  logic [2:0] lanes_q;
  logic       quiet;
  logic       withdrawn_q;
  logic       pass_seen_q;

  always_ff @(posedge clk_i) begin
    lanes_q <= lanes_i;
  end

  // The stripe writer starts a pass only on an idle unit, on all lanes of the mode or on one of
  // them for a replay. The last beats of the pass before can still wait in the lane queues, and a
  // held pass is released or withdrawn before the next one starts.
  always_comb begin
    if (initial_q) assume (!rst_ni);
    assume (lanes_i >= 3'd1 && 32'(lanes_i) <= Lanes);
    if (!initial_q && rst_ni && !quiet) assume (lanes_i == lanes_q);
    // a withdraw comes only once for a pass and between starts, a release only for a held pass
    if (withdraw_i) assume (pass_seen_q && !withdrawn_q && !start_i && !dut.drain_q);
    if (release_i) assume (!start_i && dut.hold_q);
    if (start_i) begin
      assume (!busy);
      assume (!dut.hold_q || withdrawn_q);
      assume (mask_i != '0 && (32'(mask_i) >> lanes_i) == 0);
      assume (valid_bytes_i != '0 && 32'(valid_bytes_i) <= 32'(lanes_i) * UnitBodyBytes);
    end
  end

  // the writer's sizes are G = ceil(V / 4N) groups, ceil(4NG / 32) lines and ceil(V / N) bytes
  // a unit
  logic [31:0] group_span;

  assign group_span = 4 * 32'(lanes_i) * 32'(groups);

  always_comb begin
    if (rst_ni && lanes_i >= 3'd1 && 32'(lanes_i) <= Lanes && valid_bytes_i != '0 &&
        32'(valid_bytes_i) <= 32'(lanes_i) * UnitBodyBytes) begin
      assert (group_span >= 32'(valid_bytes_i));
      assert (group_span < 32'(valid_bytes_i) + 4 * 32'(lanes_i));
      assert (LineBytes * 32'(lines) >= group_span);
      assert (LineBytes * 32'(lines) < group_span + LineBytes);
      assert (32'(lanes_i) * 32'(body_bytes) >= 32'(valid_bytes_i));
      assert (32'(lanes_i) * 32'(body_bytes) < 32'(valid_bytes_i) + 32'(lanes_i));
    end
  end

  // staging answers every granted read three cycles later, in order
  logic [Latency-1:0]       pipe_valid_q;
  logic [Latency-1:0][15:0] pipe_line_q;
  logic                     grant;

  assign grant = stg_valid && stg_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_line_q  <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[Latency-2:0], grant};
      pipe_line_q  <= {pipe_line_q[Latency-2:0], stg.line};
    end
  end

  assign stg_rvalid = pipe_valid_q[Latency-1];
  assign quiet = !busy && wdata_valid == '0 && dut.lane_valid == '0 && !stg_valid &&
      pipe_valid_q == '0;

  // pass bookkeeping
  logic   [         2:0] pass_lanes_q;
  logic   [        31:0] group_bytes;
  logic   [MaxLanes-1:0] pass_mask_q;
  line_t                 pass_line_q;
  logic   [        15:0] pass_bytes_q;
  count_t                pass_groups_q;
  count_t                pass_lines_q;
  count_t                granted_q;
  count_t                returned_q;
  count_t                taken_q;
  count_t [MaxLanes-1:0] popped_q;
  logic   [MaxLanes-1:0] pop;

  logic [MaxLanes-1:0] older;

  // beats queued before the start belong to the pass before and leave first
  always_comb begin
    for (int unsigned l = 0; l < MaxLanes; l++) older[l] = dut.older_q[l] != '0;
  end

  assign pop = wdata_valid & wdata_ready_i & pass_mask_q & ~older;
  assign group_bytes = 4 * 32'(pass_lanes_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdrawn_q   <= 1'b0;
      pass_seen_q   <= 1'b0;
      pass_lanes_q  <= 3'd1;
      pass_mask_q   <= '0;
      pass_line_q   <= '0;
      pass_bytes_q  <= '0;
      pass_groups_q <= '0;
      pass_lines_q  <= '0;
      granted_q     <= '0;
      returned_q    <= '0;
      taken_q       <= '0;
      popped_q      <= '0;
    end else if (start_i) begin
      withdrawn_q   <= 1'b0;
      pass_seen_q   <= 1'b1;
      pass_lanes_q  <= lanes_i;
      pass_mask_q   <= mask_i;
      pass_line_q   <= line_i;
      pass_bytes_q  <= valid_bytes_i;
      pass_groups_q <= groups;
      pass_lines_q  <= lines;
      granted_q     <= '0;
      returned_q    <= '0;
      taken_q       <= '0;
      popped_q      <= '0;
    end else begin
      if (withdraw_i) withdrawn_q <= 1'b1;
      granted_q  <= granted_q + count_t'(grant);
      returned_q <= returned_q + count_t'(stg_rvalid);
      taken_q    <= taken_q + count_t'(dut.fill_take);
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        popped_q[l] <= popped_q[l] + count_t'(pop[l]);
      end
    end
  end

  // the tracked byte k, with its lane k mod N and unit byte k div N, chosen freely at each pass
  // start and held through the pass
  logic   [15:0] track_index;
  logic   [ 7:0] track_value;
  logic   [15:0] track_unit;
  logic   [ 1:0] track_lane;
  logic          tracked;
  line_t         track_line;
  line_t         track_staging_line;
  logic   [ 4:0] track_offset;
  logic   [15:0] track_address;
  count_t        track_beat;
  logic   [ 1:0] track_byte;
  logic   [ 7:0] expected;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      track_index <= track_index_i;
      track_value <= track_value_i;
      track_unit  <= track_unit_i;
      track_lane  <= track_lane_i;
    end
  end

  always_comb begin
    if (start_i) begin
      assume (32'(track_index_i) == 32'(lanes_i) * 32'(track_unit_i) + 32'(track_lane_i));
      assume (32'(track_lane_i) < 32'(lanes_i));
    end
  end

  assign tracked = pass_seen_q && 32'(track_index) < group_bytes * 32'(pass_groups_q);
  assign track_line = line_t'(track_index >> 5);
  assign track_offset = track_index[4:0];
  assign track_staging_line = pass_line_q + track_line;
  assign track_address = 16'(track_staging_line);
  assign track_beat = count_t'(track_unit >> 2);
  assign track_byte = track_unit[1:0];
  assign expected = (track_index < pass_bytes_q) ? track_value : PadByte;

  // staging holds the tracked value at the tracked byte, every other byte is free
  always_comb begin
    if (stg_rvalid && tracked && pipe_line_q[Latency-1] == track_address) begin
      assume (stg_rdata_i[8*track_offset+:8] == track_value);
    end
  end

  // byte k leaves on lane k mod N as unit byte k div N, unchanged or as a pad
  always_comb begin
    if (rst_ni) begin
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        if (tracked && pop[l] && l == 32'(track_lane) && popped_q[l] == track_beat) begin
          assert (wdata[l][8*track_byte+:8] == expected);
        end
        if (pop[l]) assert (popped_q[l] < pass_groups_q);
      end
    end
  end

  // a held pass sends nothing before its release, only beats queued before its start leave
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else if (start_i) held_q <= hold_i;
    else if (release_i) held_q <= 1'b0;
  end

  always_comb begin
    if (rst_ni && held_q) assert ((wdata_valid & pass_mask_q & ~older) == '0);
    if (rst_ni) assert (dut.hold_q == held_q);
  end

  // No beat of a withdrawn pass reaches a lane, and once the unit is free again nothing of it is
  // left in a lane queue or owed by staging. A pass that is not withdrawn sends exactly one beat
  // per group on each of its lanes.
  always_comb begin
    if (rst_ni && withdrawn_q) begin
      assert ((wdata_valid & pass_mask_q & ~older) == '0);
      if (!busy) begin
        assert (dut.owed_q == '0 && !dut.stg_valid_q && pipe_valid_q == '0);
        assert (dut.line_count == '0 && !dut.a_valid_q && !dut.b_valid_q);
        for (int unsigned l = 0; l < MaxLanes; l++) begin
          if (pass_mask_q[l]) assert (dut.lane_count[l] == dut.older_q[l]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && pass_seen_q && !withdrawn_q && !dut.hold_q && !busy &&
        (wdata_valid & pass_mask_q) == '0) begin
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        if (pass_mask_q[l]) assert (popped_q[l] == pass_groups_q);
      end
    end
  end

  // while staging and the pass's lanes stay ready, a line or a beat moves at least every few
  // cycles, so a pass always ends and drains
  localparam int unsigned StallLimit = 4;

  logic       pending;
  logic       moving;
  logic       fair;
  logic [2:0] stall_q;

  assign pending = busy || (wdata_valid & pass_mask_q) != '0;
  assign moving = grant || stg_rvalid || dut.fill_take || dut.extract ||
      (wdata_valid & wdata_ready_i) != '0;
  assign fair = stg_ready_i && (wdata_ready_i & pass_mask_q) == pass_mask_q && !dut.hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (!pending || moving || !fair || start_i || withdraw_i) begin
      stall_q <= '0;
    end else if (stall_q != '1) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) assert (stall_q < 3'(StallLimit));
  end

  // induction strengthening: a stall of two cycles has passed a token tick
  always_comb begin
    if (rst_ni) begin
      if (pipe_valid_q[0]) assert (stall_q == '0);
      if (pipe_valid_q[1]) assert (stall_q <= 3'd1);
      if (stall_q >= 3'd2 && dut.active_q) assert (dut.tokens_q != '0 || dut.stg_valid_q);
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        if (dut.active_q && dut.mask_q[l] && dut.older_q[l] == '0 &&
            dut.lane_count[l] >= dut.prefill_q) begin
          assert (dut.gate_q[l]);
        end
        if (dut.lane_valid[l] && !(dut.active_q && dut.mask_q[l]) && !withdrawn_q) begin
          assert (dut.gate_q[l]);
        end
        // lanes outside the pass hold only beats of earlier passes
        assert (dut.older_q[l] <= dut.lane_count[l]);
        if (!pass_mask_q[l]) assert (dut.older_q[l] == dut.lane_count[l]);
        if (dut.stale_q[l]) assert (pass_mask_q[l] && withdrawn_q);
        if (withdrawn_q && pass_mask_q[l] && !dut.stale_q[l]) assert (dut.lane_count[l] == '0);

      end
    end
  end

  // the unit's own checks
  logic line_fifo_ready;

  assign line_fifo_ready = dut.u_line_fifo.ready_q;

  always_comb begin
    if (rst_ni) begin
      if (stg_valid) assert (!stg.we);
      if (dut.line_push) assert (line_fifo_ready);
      assert (32'(dut.owed_q) <= LineDepth);
      assert (dut.tokens_q <= 4'd8);
      if (start_i) assert (!dut.active_q && dut.owed_q == '0 && !dut.stg_valid_q);
      if (dut.drain_q) assert (withdrawn_q && !dut.active_q);
      if (withdrawn_q) assert (!dut.active_q);
      if (!dut.drain_q) assert (dut.stale_q == '0);
      assert (dut.mask_q == pass_mask_q);
      assert (dut.prefill_q == ((dut.lanes_q >= 3'd3) ? 5'd8 : 5'd2));
      if (dut.extract && dut.last_group_q) begin
        assert (dut.line_count == '0 && !dut.fill_take && dut.owed_q == '0);
        assert (dut.lines_left_q == '0 && !stg_rvalid);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni)) begin
      if ($past(stg_valid && !stg_ready_i)) assert (stg_valid && stg == $past(stg));
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        // a withdraw takes back the beats of its pass
        if ($past(wdata_valid[l] && !wdata_ready_i[l] && !(withdraw_i && dut.older_q[l] == '0))) begin
          assert (wdata_valid[l] && wdata[l] == $past(wdata[l]));
        end
      end
    end
  end

  // window positions w of a line of eight words at which w + N reaches the limit
  function automatic logic [7:0] reach_mask(logic [2:0] lanes, int unsigned limit);
    for (int unsigned w = 0; w < 8; w++) begin
      reach_mask[w] = w + 32'(lanes) >= limit;
    end
  endfunction

  // induction strengthening: reads, returns and takes follow the pass's lines in order
  count_t raised;
  count_t done_groups;
  count_t consumed;
  count_t pipe_count;
  line_t  window_line;

  assign raised = granted_q + count_t'(dut.stg_valid_q);
  assign done_groups = pass_groups_q - count_t'(dut.groups_left_q);
  assign consumed = taken_q - count_t'(dut.a_valid_q) - count_t'(dut.b_valid_q);
  assign window_line = line_t'(taken_q - count_t'(1 + dut.b_valid_q));

  always_comb begin
    pipe_count = '0;
    for (int unsigned stage = 0; stage < Latency; stage++) begin
      pipe_count = pipe_count + count_t'(pipe_valid_q[stage]);
    end
  end

  always_comb begin
    line_t line;
    line = pass_line_q + line_t'(returned_q);
    if (rst_ni) begin
      assert (granted_q == returned_q + pipe_count);
      assert (returned_q <= granted_q);
      if (pass_seen_q) assert (32'(granted_q) + 32'(dut.stg_valid_q) <= 32'(pass_lines_q));
      else assert (granted_q == '0 && !dut.stg_valid_q && !withdrawn_q);
      if (dut.stg_valid_q) assert (dut.stg_line_q == pass_line_q + line_t'(granted_q));
      if (!withdrawn_q) begin
        assert (32'(dut.line_count) == 32'(returned_q - taken_q));
        assert (returned_q >= taken_q);
      end
      for (int unsigned stage = Latency; stage > 0; stage--) begin
        if (pipe_valid_q[stage-1]) begin
          assert (pipe_line_q[stage-1] == 16'(line));
          line = line + 1'b1;
        end
      end
      if (pass_seen_q) begin
        assert (pass_lanes_q >= 3'd1 && 32'(pass_lanes_q) <= Lanes);
        assert (32'(track_index) == 32'(pass_lanes_q) * 32'(track_unit) + 32'(track_lane));
        assert (32'(track_lane) < 32'(pass_lanes_q));
        assert (pass_mask_q != '0 && (32'(pass_mask_q) >> pass_lanes_q) == 0);
        assert (pass_bytes_q != '0 && 32'(pass_bytes_q) <= 32'(pass_lanes_q) * UnitBodyBytes);
        assert (group_bytes * 32'(pass_groups_q) >= 32'(pass_bytes_q));
        assert (group_bytes * 32'(pass_groups_q) < 32'(pass_bytes_q) + group_bytes);
        assert (LineBytes * 32'(pass_lines_q) >= group_bytes * 32'(pass_groups_q));
        assert (LineBytes * 32'(pass_lines_q) < group_bytes * 32'(pass_groups_q) + LineBytes);
      end
      if (dut.active_q) begin
        assert (pass_seen_q);
        assert (dut.lanes_q == pass_lanes_q);
        assert (dut.mask_q == pass_mask_q);
        assert (dut.groups_left_q != '0 && dut.groups_left_q <= pass_groups_q);
        assert (raised <= pass_lines_q);
        assert (dut.lines_left_q == pass_lines_q - raised);
        assert (dut.next_line_q == pass_line_q + line_t'(raised));
          assert (32'(dut.owed_q) == 32'(raised - taken_q));
        if (dut.b_valid_q) assert (dut.a_valid_q);
        assert (taken_q >= count_t'(dut.a_valid_q) + count_t'(dut.b_valid_q));
        assert (32'(consumed) == (32'(pass_lanes_q) * 32'(done_groups)) >> 3);
        assert (32'(dut.word_hot_q) == 32'(1) << ((32'(pass_lanes_q) * 32'(done_groups)) & 7));
        assert (dut.need_mask_q == reach_mask(pass_lanes_q, 9));
        assert (dut.shift_mask_q == reach_mask(pass_lanes_q, 8));
        assert (dut.need_b_q == ((dut.word_hot_q & dut.need_mask_q) != '0));
        assert (dut.shift_q == ((dut.word_hot_q & dut.shift_mask_q) != '0));
        assert (dut.last_group_q == (dut.groups_left_q == 10'd1));
        if (32'(pass_bytes_q) > group_bytes * 32'(done_groups)) begin
          assert (32'(dut.remain_q) == 32'(pass_bytes_q) - group_bytes * 32'(done_groups));
        end else begin
          assert (dut.remain_q == '0);
        end
        for (int unsigned b = 0; b < MaxLanes * 4; b++) begin
          assert (dut.pad_mask_q[b] == (dut.remain_q <= 16'(b)));
        end
      end else begin
        // the reads a withdraw leaves owed are counted off as they return
        if (dut.drain_q) begin
          assert (32'(dut.owed_q) == 32'(pipe_count) + 32'(dut.stg_valid_q));
        end else begin
          assert (!dut.stg_valid_q && dut.owed_q == '0 && pipe_valid_q == '0);
        end
        assert (dut.line_count == '0 && !dut.a_valid_q && !dut.b_valid_q);
        assert (dut.lines_left_q == '0);
        if (!withdrawn_q) assert (dut.groups_left_q == '0);
      end
    end
  end

  // induction strengthening: the tracked byte wherever it waits in the line queue or window
  logic [31:0] line_slot;
  logic [31:0] line_sum;
  line_t       line_ahead;

  assign line_ahead = track_line - line_t'(taken_q);
  assign line_sum   = 32'(dut.u_line_fifo.read_ptr_q) + 32'(line_ahead);
  assign line_slot  = (line_sum >= LineDepth) ? line_sum - LineDepth : line_sum;

  logic [31:0] write_slot;
  logic [31:0] write_sum;

  assign write_sum  = 32'(dut.u_line_fifo.read_ptr_q) + 32'(dut.u_line_fifo.count_q);
  assign write_slot = (write_sum >= LineDepth) ? write_sum - LineDepth : write_sum;

  always_comb begin
    if (rst_ni) begin
      assert (32'(dut.u_line_fifo.count_q) <= LineDepth);
      assert (32'(dut.u_line_fifo.read_ptr_q) < LineDepth);
      assert (32'(dut.u_line_fifo.write_ptr_q) < LineDepth);
      assert (dut.u_line_fifo.valid_q == (dut.u_line_fifo.count_q != '0));
      if (dut.u_line_fifo.ready_q) assert (32'(dut.u_line_fifo.count_q) != LineDepth);
      assert (32'(dut.u_line_fifo.write_ptr_q) == write_slot);
      if (tracked && dut.active_q) begin
        if (32'(track_line) >= 32'(taken_q) &&
            32'(track_line) < 32'(taken_q) + 32'(dut.line_count)) begin
          assert (dut.u_line_fifo.storage_q[line_slot][8*track_offset+:8] == track_value);
        end
        if (dut.a_valid_q && track_line == window_line) begin
          assert (dut.win_a_q[8*track_offset+:8] == track_value);
        end
        if (dut.b_valid_q && track_line == line_t'(taken_q - 1'b1)) begin
          assert (dut.win_b_q[8*track_offset+:8] == track_value);
        end
      end
    end
  end

  // induction strengthening: lane queues hold the beats dealt and not yet sent
  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane
    logic [3:0] beat_slot;

    assign beat_slot = dut.g_lane[l].u_lane_fifo.read_ptr_q + 4'(dut.older_q[l]) +
        4'(track_beat - popped_q[l]);

    always_comb begin
      if (rst_ni) begin
        assert (dut.g_lane[l].u_lane_fifo.count_q <= 5'(LaneDepth));
        assert (dut.g_lane[l].u_lane_fifo.valid_q == (dut.g_lane[l].u_lane_fifo.count_q != '0));
        if (dut.g_lane[l].u_lane_fifo.ready_q) begin
          assert (dut.g_lane[l].u_lane_fifo.count_q != 5'(LaneDepth));
        end
        assert (dut.g_lane[l].u_lane_fifo.write_ptr_q ==
                dut.g_lane[l].u_lane_fifo.read_ptr_q + 4'(dut.g_lane[l].u_lane_fifo.count_q));
        if (pass_mask_q[l] && !withdrawn_q) begin
          assert (32'(popped_q[l]) + 32'(dut.g_lane[l].u_lane_fifo.count_q) ==
                  32'(done_groups) + 32'(dut.older_q[l]));
          if (tracked && l == 32'(track_lane) && track_beat >= popped_q[l] &&
              32'(track_beat) < 32'(popped_q[l]) + 32'(dut.g_lane[l].u_lane_fifo.count_q) -
              32'(dut.older_q[l])) begin
            assert (dut.g_lane[l].u_lane_fifo.storage_q[beat_slot][8*track_byte+:8] == expected);
          end
        end
      end
    end
  end

  // reachability, including a reset in mid-pass followed by a checked byte of a later pass, and
  // a withdraw in mid-pass followed by a checked byte of the restarted pass
  logic busy_q;
  logic cut_q = 1'b0;
  logic again_q = 1'b0;
  logic released_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) again_q <= 1'b0;
    else if (withdraw_i && dut.active_q) again_q <= 1'b1;
    if (!rst_ni || start_i) released_q <= 1'b0;
    else if (release_i) released_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    busy_q <= busy;
    if (!initial_q && !rst_ni && busy_q) cut_q <= 1'b1;
  end

  always_comb begin
    if (!initial_q && !rst_ni) cover (busy_q);
  end

  always_comb begin
    if (rst_ni) begin
      cover (tracked && pop[track_lane] && popped_q[track_lane] == track_beat &&
             track_index < pass_bytes_q && track_lane == 2'(Lanes - 1) && pass_lines_q >= 10'd2);
      cover (cut_q && tracked && pop[track_lane] && popped_q[track_lane] == track_beat);
      cover (tracked && pop[track_lane] && popped_q[track_lane] == track_beat &&
             track_index >= pass_bytes_q);
      cover (pass_seen_q && !busy && wdata_valid == '0 && pass_lines_q >= 10'd2 &&
             pass_mask_q == 4'((1 << Lanes) - 1) && pass_lanes_q == 3'(Lanes));
      cover (32'(dut.line_count) >= 2);
      cover (start_i && pass_seen_q);
      cover (stall_q == 3'(StallLimit - 2));
      cover (dut.drain_q && dut.owed_q != '0);
      cover (released_q && tracked && pop[track_lane] && popped_q[track_lane] == track_beat);
      cover (start_i && (dut.lane_valid & mask_i) != '0);
      cover (again_q && tracked && pop[track_lane] && popped_q[track_lane] == track_beat);
    end
  end

  // a lane count change needs more than one lane built
  if (Lanes > 1) begin : g_lane_change
    always_comb begin
      if (rst_ni) begin
        cover (start_i && pass_seen_q && lanes_i != pass_lanes_q);
        cover (tracked && pop[track_lane] && popped_q[track_lane] == track_beat &&
               track_index < pass_bytes_q && pass_lanes_q != 3'(Lanes));
      end
    end
  end

endmodule
