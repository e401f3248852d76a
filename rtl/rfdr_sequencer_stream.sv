module rfdr_sequencer_stream
  import rfdr_pkg::*;
  import rfdr_sequencer_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        put_append_i,
    input  logic                        drop_append_i,
    input  logic                        put_commit_i,
    input  logic                        put_abort_i,
    input  logic                        put_eob_i,
    input  logic                        put_mode_i,
    input  logic        [          2:0] mode_lanes_i,
    input  logic        [SizeWidth-1:0] head_size_i,
    input  logic signed [RoomWidth-1:0] head_tail_i,
    input  logic signed [RoomWidth-1:0] head_need_i,
    input  pos_t                        prog_pos_i,
    output pos_t                        seq_pos_o,
    output pos_t                        append_end_o,
    output pos_t                        commit_end_o,
    output pos_t                        header_pos_o,
    output pos_t                        admit_pos_o,
    output pos_t                        fetch_pos_o,
    output logic                        stepping_o,
    output logic                        tight_o,
    output logic                        idle_close_o,
    output logic                        commit_close_o,
    output logic                        header_ok_o,
    output logic                        window_ok_o,
    output logic                        window_fresh_o,
    output logic                        flush_space_o
);

  localparam int unsigned CommitRoom = RecOverhead;
  localparam int unsigned AbortBytes = RecOverhead + 4;
  localparam int unsigned FlushDepth = 4;
  localparam int unsigned FlushCountWidth = $clog2(FlushDepth + 1);
  localparam int unsigned FlushPtrWidth = $clog2(FlushDepth);
  localparam int unsigned WideWidth = RoomWidth + 2;
  localparam int unsigned CapacityWidth = $clog2(MaxLanes * UnitBodyBytes + 1);
  localparam int unsigned SpanWidth = CapacityWidth + 1;
  localparam int unsigned SumSplit = SizeWidth;
  localparam int unsigned SumHighWidth = $bits(pos_t) - SumSplit;

  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic [CapacityWidth-1:0] capacity_t;
  typedef logic [SumSplit:0] low_sum_t;
  typedef logic [SumHighWidth-1:0] sum_high_t;

  function automatic room_t capacity_of(input logic [2:0] lanes);
    room_t capacity;
    case (lanes)
      3'd2: capacity = room_t'(2 * UnitBodyBytes);
      3'd3: capacity = room_t'(3 * UnitBodyBytes);
      3'd4: capacity = room_t'(4 * UnitBodyBytes);
      default: capacity = room_t'(UnitBodyBytes);
    endcase
    return capacity;
  endfunction

  function automatic pos_t align_line(input pos_t pos);
    return pos & ~pos_t'(LineBytes - 1);
  endfunction

  // prog_pos comes late in the cycle, so the whole split sum is taken in the same cycle
  function automatic pos_t add_span(input pos_t pos, input logic [SpanWidth-1:0] span);
    word_t high;
    high = word_t'(pos) >> SpanWidth;
    return pos_t'(split_join(
        split_low(word_t'(pos), word_t'(span), SpanWidth), high, increment(high), SpanWidth
    ));
  endfunction

  // low half of a record end, with its carry into the upper half
  function automatic low_sum_t low_sum(input pos_t pos, input word_t addend);
    return low_sum_t'(split_low(word_t'(pos), addend, SumSplit));
  endfunction

  function automatic low_sum_t align_low(input low_sum_t sum);
    return sum & ~low_sum_t'(LineBytes - 1);
  endfunction

  // the upper half of a record end, picked by the carry of the low half
  function automatic pos_t join_sum(input low_sum_t low, input sum_high_t high,
                                    input sum_high_t high_next);
    return pos_t'(split_join(word_t'(low), word_t'(high), word_t'(high_next), SumSplit));
  endfunction

  function automatic logic reached(input pos_t pos, input pos_t target);
    return $signed(pos - target) >= 0;
  endfunction

  // room left in the stripe where a record ends, when that room cannot take a commit
  function automatic logic short_of_commit(input wide_t room);
    return room >= 0 && room < wide_t'(CommitRoom);
  endfunction

  // open stripe
  pos_t seq_pos_q;
  pos_t seq_pos_d;
  pos_t stripe_start_q;
  pos_t stripe_start_d;
  room_t room_q;
  room_t room_d;
  room_t capacity_q;
  // held unsigned and narrow, so the sums with a position carry into the upper bits only
  capacity_t capacity_pos_q;
  logic stepping_q;
  logic put_append;
  logic put_record;

  // next positions and rooms, from the state of the cycle before
  low_sum_t append_low_q;
  low_sum_t abort_low_q;
  low_sum_t fixed_low_q;
  low_sum_t eob_low_q;
  low_sum_t line_low_q;
  low_sum_t header_low_q;
  sum_high_t high_next_q;
  sum_high_t seq_high;
  pos_t append_end;
  pos_t abort_end;
  pos_t fixed_end;
  pos_t eob_next;
  pos_t line_pos;
  room_t append_room_q;
  room_t abort_room_q;
  room_t fixed_room_q;
  room_t mode_capacity_q;

  // flushed stripe ends ahead of prog_pos, oldest first
  pos_t flush_end_q[FlushDepth];
  logic [FlushCountWidth-1:0] flush_count_q;
  logic [FlushPtrWidth-1:0] flush_slot;
  logic flush_push;
  logic flush_pop;
  logic flush_reached_q;

  // admission pipeline
  pos_t one_ahead_q;
  pos_t first_flush_q;
  pos_t second_flush_q;
  pos_t after_first_q;
  logic first_valid_q;
  logic second_valid_q;
  logic oldest_flushed;
  logic [1:0] restart_q;
  pos_t admit_pos_q;
  pos_t fetch_pos_q;

  // head flags
  wide_t end_room;
  wide_t end_room_next;
  wide_t fresh_room;
  logic short_end;
  logic short_fresh;
  logic tight_q;
  logic idle_close_q;
  logic commit_close_q;
  logic header_ok_q;
  logic window_ok_q;
  logic [2:0] close_trail_q;

  assign seq_high = seq_pos_q[$bits(pos_t)-1:SumSplit];

  // Every dispatch follows a cycle in which neither the open stripe nor the head moved, so the
  // record ends and rooms are summed a cycle ahead and a put only selects among registers. The
  // ends are summed in two halves, the upper one as it stands and incremented, and the low
  // carry picks between them at the put, because a whole 32-bit sum from seq_pos was near
  // critical once placed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_low_q    <= '0;
      abort_low_q     <= '0;
      fixed_low_q     <= '0;
      eob_low_q       <= '0;
      line_low_q      <= '0;
      header_low_q    <= '0;
      high_next_q     <= '0;
      append_room_q   <= '0;
      abort_room_q    <= '0;
      fixed_room_q    <= '0;
      mode_capacity_q <= capacity_of(3'd1);
    end else begin
      append_low_q    <= low_sum(seq_pos_q, word_t'(head_size_i));
      abort_low_q     <= low_sum(seq_pos_q, word_t'(AbortBytes));
      fixed_low_q     <= low_sum(seq_pos_q, word_t'(RecOverhead));
      eob_low_q       <= align_low(low_sum(seq_pos_q, word_t'(RecOverhead + LineBytes - 1)));
      line_low_q      <= align_low(low_sum(seq_pos_q, word_t'(LineBytes - 1)));
      header_low_q    <= low_sum(seq_pos_q, word_t'(HeaderBytes));
      high_next_q     <= sum_high_t'(increment(word_t'(seq_high)));
      append_room_q   <= room_q - room_t'(head_size_i);
      abort_room_q    <= room_q - room_t'(AbortBytes);
      fixed_room_q    <= room_q - room_t'(RecOverhead);
      mode_capacity_q <= capacity_of(mode_lanes_i);
    end
  end

  // record ends
  assign append_end = join_sum(append_low_q, seq_high, high_next_q);
  assign abort_end = join_sum(abort_low_q, seq_high, high_next_q);
  assign fixed_end = join_sum(fixed_low_q, seq_high, high_next_q);
  assign eob_next = join_sum(eob_low_q, seq_high, high_next_q);
  assign line_pos = join_sum(line_low_q, seq_high, high_next_q);
  assign header_pos_o = join_sum(header_low_q, seq_high, high_next_q);

  // the drop comes late in the cycle and is applied here, so it drives only this unit's loads
  assign put_append = put_append_i && !drop_append_i;
  assign put_record = put_append || put_commit_i || put_abort_i;
  assign append_end_o = append_end;
  assign commit_end_o = fixed_end;

  // open stripe
  always_comb begin
    seq_pos_d      = seq_pos_q;
    stripe_start_d = stripe_start_q;
    room_d         = room_q;
    // the puts are one-hot, and an append comes first because it can be dropped late in the cycle
    if (put_append) begin
      seq_pos_d = append_end;
      room_d    = append_room_q;
    end else if (put_eob_i) begin
      seq_pos_d      = eob_next;
      stripe_start_d = eob_next;
      room_d         = capacity_q;
    end else if (put_abort_i) begin
      seq_pos_d = abort_end;
      room_d    = abort_room_q;
    end else if (put_commit_i) begin
      seq_pos_d = fixed_end;
      room_d    = fixed_room_q;
    end else if (put_mode_i) begin
      seq_pos_d      = line_pos;
      stripe_start_d = line_pos;
      room_d         = mode_capacity_q;
    end else if (stepping_q) begin
      // a full stripe closes and the next one opens C bytes on
      stripe_start_d = add_span(stripe_start_q, SpanWidth'(capacity_pos_q));
      room_d         = room_q + capacity_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_pos_q      <= '0;
      stripe_start_q <= '0;
      room_q         <= capacity_of(3'd1);
      stepping_q     <= 1'b0;
      capacity_q     <= capacity_of(3'd1);
      capacity_pos_q <= capacity_t'(UnitBodyBytes);
    end else begin
      seq_pos_q      <= seq_pos_d;
      stripe_start_q <= stripe_start_d;
      room_q         <= room_d;
      stepping_q     <= room_d <= 0;
      if (put_mode_i) begin
        capacity_q     <= mode_capacity_q;
        capacity_pos_q <= capacity_t'(mode_capacity_q);
      end
    end
  end

  // flushed stripe ends
  assign flush_push = put_eob_i;
  assign flush_pop  = flush_reached_q;

  // the oldest end is compared a cycle ahead, and not across a pop or a mode change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_reached_q <= 1'b0;
    end else begin
      flush_reached_q <= flush_count_q != '0 && !flush_pop && !put_mode_i &&
          reached(prog_pos_i, flush_end_q[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_count_q <= '0;
    end else begin
      if (put_mode_i) begin
        flush_count_q <= '0;
      end else if (flush_push && !flush_pop) begin
        flush_count_q <= flush_count_q + 1'b1;
      end else if (flush_pop && !flush_push) begin
        flush_count_q <= flush_count_q - 1'b1;
      end
    end
  end

  assign flush_slot = FlushPtrWidth'(flush_pop ? flush_count_q - 1'b1 : flush_count_q);

  always_ff @(posedge clk_i) begin
    if (flush_pop) begin
      for (int unsigned entry = 0; entry + 1 < FlushDepth; entry++) begin
        flush_end_q[entry] <= flush_end_q[entry+1];
      end
    end
    if (flush_push) begin
      flush_end_q[flush_slot] <= eob_next;
    end
  end

  // Staging ends at the second unprogrammed stripe's end, so a record is staged only while at
  // most one stripe waits before its own. Counting bytes instead let a short flushed stripe
  // bring a third stripe into the window. Stripes closed by a commit count as stripes too, so
  // a cover is never staged behind two programs and a commit stripe. Placement and fetch keep
  // the plain two-stripe byte count, so payload for the next stripe is in flight when staging
  // opens.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pos_q    <= '0;
      one_ahead_q    <= '0;
      first_flush_q  <= '0;
      second_flush_q <= '0;
      after_first_q  <= '0;
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
      restart_q      <= '0;
      admit_pos_q    <= '0;
    end else begin
      restart_q      <= {restart_q[0], put_mode_i};
      fetch_pos_q    <= add_span(prog_pos_i, {capacity_pos_q, 1'b0});
      one_ahead_q    <= add_span(prog_pos_i, SpanWidth'(capacity_pos_q));
      first_flush_q  <= flush_end_q[0];
      second_flush_q <= flush_end_q[1];
      after_first_q  <= add_span(flush_end_q[0], SpanWidth'(capacity_pos_q));
      first_valid_q  <= flush_count_q != '0;
      second_valid_q <= flush_count_q > FlushCountWidth'(1);
      // the pipeline still holds the old capacity for two cycles after a mode
      if (restart_q != '0) begin
        admit_pos_q <= prog_pos_i;
      end else if (oldest_flushed) begin
        admit_pos_q <= (second_valid_q && !reached(second_flush_q, after_first_q)) ?
            second_flush_q : after_first_q;
      end else begin
        admit_pos_q <= (first_valid_q && !reached(first_flush_q, fetch_pos_q)) ? first_flush_q :
            fetch_pos_q;
      end
    end
  end

  assign oldest_flushed = first_valid_q && reached(one_ahead_q, first_flush_q);

  // A host record never ends in the last bytes of a stripe, where its commit would not fit,
  // unless it does so from an empty stripe too. The size is taken modulo the stripe, so a record
  // that crosses any number of stripe ends needs only the room of the open stripe and one more.
  assign end_room = wide_t'(room_q) - wide_t'(head_tail_i);
  assign end_room_next = wide_t'(room_q) + wide_t'(capacity_q) - wide_t'(head_tail_i);
  assign fresh_room = wide_t'(capacity_q) - wide_t'(head_tail_i);
  assign short_end = short_of_commit(end_room) || short_of_commit(end_room_next);
  assign short_fresh = (head_tail_i == '0) || short_of_commit(fresh_room);

  // flags for the head as it stands, read a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tight_q        <= 1'b0;
      idle_close_q   <= 1'b0;
      commit_close_q <= 1'b0;
      header_ok_q    <= 1'b0;
      window_ok_q    <= 1'b0;
      close_trail_q  <= '1;
    end else begin
      tight_q <= room_q < head_need_i;
      idle_close_q <= room_q != capacity_q && room_q < room_t'(head_size_i) &&
          room_t'(head_size_i) <= capacity_q;
      commit_close_q <= room_q != capacity_q && short_end && !short_fresh;
      header_ok_q <= $signed(fetch_pos_q - seq_pos_q - pos_t'(HeaderBytes)) >= 0;
      window_ok_q <= $signed(admit_pos_q - seq_pos_q - pos_t'(head_size_i)) >= 0;
      close_trail_q <= {close_trail_q[1:0], put_eob_i || put_mode_i};
    end
  end

  // A close, a mode or a reset reaches admit_pos three cycles later, and window_ok a cycle after
  // that. Until then window_ok may still hold a limit from before.
  assign window_fresh_o = close_trail_q == '0;

  assign seq_pos_o      = seq_pos_q;
  assign admit_pos_o    = admit_pos_q;
  assign fetch_pos_o    = fetch_pos_q;
  assign stepping_o     = stepping_q;
  assign tight_o        = tight_q;
  assign idle_close_o   = idle_close_q;
  assign commit_close_o = commit_close_q;
  assign header_ok_o    = header_ok_q;
  assign window_ok_o    = window_ok_q;
  assign flush_space_o  = flush_count_q < FlushCountWidth'(FlushDepth);

  // assertions
`ifdef FORMAL
  `define RFDR_SEQUENCER_STREAM_CHECKS
`elsif SYNTHESIS
`else
  `define RFDR_SEQUENCER_STREAM_CHECKS
`endif

`ifdef RFDR_SEQUENCER_STREAM_CHECKS
  room_t check_room;
  logic  sums_current;

  assign check_room = room_t'(stripe_start_q + pos_t'(capacity_pos_q) - seq_pos_q);

  // the sums registered a cycle ahead match the state that a put reads them in
  always_comb begin
    sums_current = 1'b1;
    if (put_append) begin
      sums_current = append_end == seq_pos_q + pos_t'(head_size_i) &&
          header_pos_o == seq_pos_q + pos_t'(HeaderBytes) &&
          append_room_q == room_q - room_t'(head_size_i);
    end
    if (put_abort_i) begin
      sums_current = abort_end == seq_pos_q + pos_t'(AbortBytes) &&
          abort_room_q == room_q - room_t'(AbortBytes);
    end
    if (put_commit_i) begin
      sums_current = fixed_end == seq_pos_q + pos_t'(RecOverhead) &&
          fixed_room_q == room_q - room_t'(RecOverhead);
    end
    if (put_eob_i) begin
      sums_current = eob_next == align_line(seq_pos_q + pos_t'(RecOverhead + LineBytes - 1));
    end
    if (put_mode_i) begin
      sums_current = line_pos == align_line(seq_pos_q + pos_t'(LineBytes - 1)) &&
          mode_capacity_q == capacity_of(mode_lanes_i);
    end
  end

`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property ($onehot0({put_append, put_commit_i, put_abort_i, put_eob_i, put_mode_i}));
  assert property (put_record |-> !stepping_q);
  assert property (stepping_q == (room_q <= 0));
  assert property (sums_current);
  assert property (flush_push |-> flush_count_q < FlushCountWidth'(FlushDepth));
  assert property (flush_pop |-> flush_count_q != '0);
  assert property (put_append |-> !short_end || room_q == capacity_q || short_fresh);
  assert property (flush_count_q <= FlushCountWidth'(FlushDepth));

  // open stripe bookkeeping
  assert property (stripe_start_q[4:0] == '0);
  assert property (room_q <= capacity_q);
  assert property (room_q > -room_t'(MaxPayload + RecOverhead));
  assert property (check_room == room_q);
  assert property (pos_t'(capacity_pos_q) == pos_t'(capacity_q));
  assert property (capacity_q == capacity_of(
      3'd1
  ) || capacity_q == capacity_of(
      3'd2
  ) || capacity_q == capacity_of(
      3'd3
  ) || capacity_q == capacity_of(
      3'd4
  ));

  // the split sums against plain ones
  assert property (1'b1 |=> fetch_pos_q == $past(prog_pos_i + (pos_t'(capacity_pos_q) << 1)));
  assert property (1'b1 |=> one_ahead_q == $past(prog_pos_i + pos_t'(capacity_pos_q)));
  assert property (1'b1 |=> after_first_q == first_flush_q + $past(pos_t'(capacity_pos_q)));

  // staging never reaches past the fetch limit, two stripes on from the oldest unprogrammed one
  assert property (reached(fetch_pos_q, admit_pos_q));
  assert property (reached(prog_pos_i + pos_t'(2 * MaxLanes * UnitBodyBytes), fetch_pos_q));
`else
  always_comb begin
    if (rst_ni) begin
      if (put_record) assert (!stepping_q);
      assert (stepping_q == (room_q <= 0));
      assert (sums_current);
      if (flush_push) assert (flush_count_q < FlushCountWidth'(FlushDepth));
      if (flush_pop) assert (flush_count_q != '0);
      if (put_append) assert (!short_end || room_q == capacity_q || short_fresh);
      assert (flush_count_q <= FlushCountWidth'(FlushDepth));
      assert (stripe_start_q[4:0] == '0);
      assert (room_q <= capacity_q);
      assert (room_q > -room_t'(MaxPayload + RecOverhead));
      assert (check_room == room_q);
      assert (pos_t'(capacity_pos_q) == pos_t'(capacity_q));
      assert (capacity_q == capacity_of(
          3'd1
      ) || capacity_q == capacity_of(
          3'd2
      ) || capacity_q == capacity_of(
          3'd3
      ) || capacity_q == capacity_of(
          3'd4
      ));
    end
  end
`endif
  `undef RFDR_SEQUENCER_STREAM_CHECKS
`endif

endmodule
