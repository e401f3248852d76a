module rfdr_barrier_tracker
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // only the group commit window of the mode is used here
    // verilator lint_off UNUSEDSIGNAL
    input  mode_t    mode_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     barrier_valid_i,
    output logic     barrier_ready_o,
    input  barrier_t barrier_i,
    input  pos_t     seq_pos_i,
    input  logic     append_waiting_i,
    input  logic     stripe_tight_i,
    output logic     commit_req_o,
    input  logic     commit_done_i,
    input  pos_t     commit_end_i,
    input  pos_t     staged_pos_i,
    input  pos_t     prog_pos_i,
    input  logic     media_fault_i,
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output cpl_req_t cpl_o,
    output logic     idle_o
);

  localparam int unsigned Slots = Cfg.BarrierSlots;
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(Slots - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Slots);

  // a durable entry's wait position is its cover end until a commit binds it, then the commit end
  typedef struct packed {
    logic [15:0] tag;
    logic        durable;
    logic        has_cover;
    lsn_t        cover_lsn;
    pos_t        wait_pos;
  } entry_t;

  entry_t entry_q[Slots];
  logic [Slots-1:0] occupied_q;
  logic [Slots-1:0] bound_q;
  logic [Slots-1:0] faulted_q;
  logic [SlotWidth-1:0] head_ptr_q;
  logic [SlotWidth-1:0] tail_ptr_q;
  logic [CountWidth-1:0] in_flight_q;
  logic [CountWidth-1:0] in_flight_d;
  logic ready_q;
  logic idle_q;

  // group commit window
  logic [Slots-1:0] pending_mask;
  logic pending;
  pos_t seq_pos_q;
  pos_t window_start_q;
  pos_t window_start_d;
  pos_t window_fill_q;
  logic [16:0] fill_low;
  logic [15:0] fill_high;
  logic [15:0] fill_high_borrow;
  logic window_moved_q;
  logic window_zero_q;
  logic commit_req_q;

  // completion
  logic cpl_valid_q;
  cpl_req_t cpl_q;
  entry_t head_entry;
  logic head_occupied;
  logic head_bound;
  logic head_compared_q;
  logic head_occupied_q;
  logic head_bound_q;
  logic head_durable_q;
  logic head_faulted;
  logic head_media_error;
  pos_t staged_pos_q;
  pos_t prog_pos_q;
  logic [Slots-1:0] staged_q;
  logic [Slots-1:0] programmed_q;
  logic head_staged;
  logic head_programmed;
  logic [15:0] head_tag_q;
  lsn_t head_result_q;
  logic head_done;
  logic cpl_load;
  logic cpl_pop;
  logic arrive;
  logic arrive_durable;
  logic [Slots-1:0] bind_mask;

  function automatic logic reached(input pos_t pos, input pos_t target);
    return $signed(pos - target) >= 0;
  endfunction

  assign arrive = barrier_valid_i && ready_q;
  assign arrive_durable = arrive && barrier_i.durable && !barrier_i.media_error && !media_fault_i;

  // oldest entry
  assign head_entry = entry_q[head_ptr_q];
  assign head_occupied = occupied_q[head_ptr_q];
  assign head_bound = bound_q[head_ptr_q];
  assign head_faulted = faulted_q[head_ptr_q];

  // Every entry is compared with registered positions a cycle ahead, and the head's results are
  // used only when neither the head nor any entry changed in that cycle. The positions only
  // move forward, so results that lag by two cycles are safe. Comparing each entry in place
  // keeps the wait positions out of the head mux.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_pos_q <= '0;
      prog_pos_q   <= '0;
      staged_q     <= '0;
      programmed_q <= '0;
    end else begin
      staged_pos_q <= staged_pos_i;
      prog_pos_q   <= prog_pos_i;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        staged_q[slot] <= !entry_q[slot].has_cover || reached(staged_pos_q, entry_q[slot].wait_pos);
        programmed_q[slot] <= reached(prog_pos_q, entry_q[slot].wait_pos);
      end
    end
  end

  assign head_staged     = staged_q[head_ptr_q];
  assign head_programmed = programmed_q[head_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_compared_q <= 1'b0;
      head_occupied_q <= 1'b0;
      head_bound_q    <= 1'b0;
      head_durable_q  <= 1'b0;
    end else begin
      head_compared_q <= !(cpl_load || arrive || commit_done_i);
      head_occupied_q <= head_occupied;
      head_bound_q    <= head_bound;
      head_durable_q  <= head_entry.durable;
    end
  end

  always_ff @(posedge clk_i) begin
    head_tag_q    <= head_entry.tag;
    head_result_q <= head_entry.has_cover ? head_entry.cover_lsn : '0;
  end

  assign head_media_error = media_fault_i || head_faulted;

  // every completion waits for its cover's append completion to be handed to the rings, because
  // a programmed commit can overtake an append completion held back by a full completion ring
  always_comb begin
    head_done = 1'b0;
    if (head_compared_q && head_occupied_q) begin
      if (head_media_error) begin
        head_done = head_staged;
      end else if (head_durable_q) begin
        head_done = head_bound_q && head_staged && head_programmed;
      end else begin
        head_done = head_staged;
      end
    end
  end

  assign cpl_pop  = cpl_valid_q && cpl_ready_i;
  assign cpl_load = head_done && (!cpl_valid_q || cpl_ready_i);

  // a commit binds every unbound durable entry that arrived before its pulse
  for (genvar slot = 0; slot < Slots; slot++) begin : g_bind
    assign pending_mask[slot] = occupied_q[slot] && !bound_q[slot] && entry_q[slot].durable &&
        !faulted_q[slot];
  end

  assign bind_mask = commit_done_i ? pending_mask : '0;
  assign pending   = |pending_mask;

  // table control
  // An entry in the table during any cycle of a media fault completes with MEDIA_ERROR, also after
  // a mode command has cleared the fault, because its commit or cover went with the staged bytes.
  // The flag is taken from the registered fault, and the live fault covers the cycle it lags.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      bound_q    <= '0;
      faulted_q  <= '0;
      head_ptr_q <= '0;
      tail_ptr_q <= '0;
    end else begin
      bound_q   <= bound_q | bind_mask;
      faulted_q <= faulted_q | {Slots{media_fault_i}};
      if (cpl_load) begin
        occupied_q[head_ptr_q] <= 1'b0;
        head_ptr_q <= (head_ptr_q == LastSlot) ? '0 : head_ptr_q + 1'b1;
      end
      if (arrive) begin
        occupied_q[tail_ptr_q] <= 1'b1;
        bound_q[tail_ptr_q] <= 1'b0;
        faulted_q[tail_ptr_q] <= barrier_i.media_error || media_fault_i;
        tail_ptr_q <= (tail_ptr_q == LastSlot) ? '0 : tail_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (bind_mask[slot]) begin
        entry_q[slot].wait_pos <= commit_end_i;
      end
    end
    if (arrive) begin
      entry_q[tail_ptr_q] <= '{
          tag: barrier_i.tag,
          durable: barrier_i.durable,
          has_cover: barrier_i.has_cover,
          cover_lsn: barrier_i.cover_lsn,
          wait_pos: barrier_i.cover_end
      };
    end
  end

  // the table and the completion register together hold at most Slots barriers
  always_comb begin
    in_flight_d = in_flight_q;
    if (arrive && !cpl_pop) begin
      in_flight_d = in_flight_q + 1'b1;
    end else if (cpl_pop && !arrive) begin
      in_flight_d = in_flight_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      ready_q     <= 1'b0;
      idle_q      <= 1'b1;
    end else begin
      in_flight_q <= in_flight_d;
      ready_q     <= in_flight_d != FullCount;
      idle_q      <= in_flight_d == '0;
    end
  end

  // group commit
  // The fill is summed from registers, so it lags a cycle and is ignored for the cycle after the
  // window moves. With a window of 0 bytes the request is raised from the arrival itself, because
  // a request that waited for the table would let the sequencer place the next append first.
  assign window_start_d = (arrive_durable && (!pending || commit_done_i)) ?
      seq_pos_i : window_start_q;

  // The fill is subtracted in two halves, the upper one for both values of the lower half's borrow,
  // to keep the ripple short of the period once placed.
  assign fill_low = {1'b0, seq_pos_q[15:0]} - {1'b0, window_start_q[15:0]};
  assign fill_high = seq_pos_q[31:16] - window_start_q[31:16];
  assign fill_high_borrow = seq_pos_q[31:16] - window_start_q[31:16] - 16'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_pos_q      <= '0;
      window_start_q <= '0;
      window_fill_q  <= '0;
      window_moved_q <= 1'b0;
      window_zero_q  <= 1'b0;
      commit_req_q   <= 1'b0;
    end else begin
      seq_pos_q <= seq_pos_i;
      window_start_q <= window_start_d;
      window_fill_q <= {fill_low[16] ? fill_high_borrow : fill_high, fill_low[15:0]};
      window_moved_q <= arrive_durable && (!pending || commit_done_i);
      window_zero_q <= mode_i.group_commit == '0;
      commit_req_q <= !commit_done_i && !media_fault_i &&
          (pending && (window_fill_q >= mode_i.group_commit && !window_moved_q ||
                       !append_waiting_i || stripe_tight_i) ||
           (pending || arrive_durable) && window_zero_q);
    end
  end

  // completion register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else if (cpl_load) begin
      cpl_valid_q <= 1'b1;
    end else if (cpl_ready_i) begin
      cpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_load) begin
      cpl_q <= '{
          w3: '0,
          w2: '0,
          opcode: head_durable_q ? OpDurable[3:0] : OpLazy[3:0],
          status: head_media_error ? StsMediaError : StsOk,
          tag: head_tag_q,
          result: head_result_q
      };
    end
  end

  assign barrier_ready_o = ready_q;
  assign commit_req_o    = commit_req_q;
  assign cpl_valid_o     = cpl_valid_q;
  assign cpl_o           = cpl_q;
  assign idle_o          = idle_q;

  // assertions
  logic head_reached_prog;
  logic head_reached_staged;

  assign head_reached_prog   = reached(prog_pos_q, head_entry.wait_pos);
  assign head_reached_staged = reached(staged_pos_q, head_entry.wait_pos);

`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o));
  assert property (barrier_valid_i && !barrier_ready_o |=> barrier_valid_i && $stable(barrier_i));

  // group commit fill
  assert property (window_fill_q == $past(seq_pos_q - window_start_q));

  // no more than Slots in flight, and the table agrees with its pointers
  assert property (in_flight_q <= FullCount);
  assert property ($countones(occupied_q) + 32'(cpl_valid_q) == 32'(in_flight_q));
  assert property (barrier_ready_o |-> in_flight_q != FullCount);

  // a free slot is kept until a barrier takes it
  assert property (barrier_ready_o && !arrive |=> barrier_ready_o);

  assert property (arrive |-> !occupied_q[tail_ptr_q]);
  assert property (occupied_q != '0 |-> head_occupied);

  // completions leave from the oldest entry only, and only once their condition holds
  assert property (cpl_load |-> head_occupied);
  assert property (cpl_load && !head_media_error && head_entry.durable |-> head_bound && reached(
      prog_pos_i, head_entry.wait_pos
  ));
  assert property (cpl_load && !head_media_error && !head_entry.durable && head_entry.has_cover |->
                   reached(
      staged_pos_i, head_entry.wait_pos
  ));
  assert property (cpl_load |=> cpl_valid_o && cpl_o.tag == $past(head_entry.tag));

  // the head conditions belong to the head as it stands, compared a cycle earlier
  assert property (head_compared_q |-> head_entry == $past(
      head_entry
  ) && head_bound == $past(
      head_bound
  ) && head_occupied == $past(
      head_occupied
  ));
  assert property (cpl_load && !head_media_error && head_entry.durable |-> head_bound && $past(
      head_reached_prog
  ));
  assert property (cpl_load && head_entry.has_cover |-> $past(head_reached_staged));

  // a commit is asked for only while a durable barrier has none, and once per pulse
  assert property (commit_req_o |-> pending);
  assert property (commit_done_i |=> !commit_req_o);
  assert property (commit_done_i && !arrive_durable |=> !pending);
`else
  always_comb begin
    if (rst_ni) begin
      assert (in_flight_q <= FullCount);
      assert ($countones(occupied_q) + 32'(cpl_valid_q) == 32'(in_flight_q));
      if (barrier_ready_o) assert (in_flight_q != FullCount);
      if (arrive) assert (!occupied_q[tail_ptr_q]);
      if (occupied_q != '0) assert (head_occupied);
      if (cpl_load) assert (head_occupied);
      if (commit_req_o) assert (pending);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni)) begin
      if ($past(cpl_valid_o && !cpl_ready_i)) assert (cpl_valid_o && cpl_o == $past(cpl_o));
      if ($past(barrier_ready_o && !arrive)) assert (barrier_ready_o);
      if ($past(cpl_load)) assert (cpl_valid_o && cpl_o.tag == $past(head_entry.tag));
      if (head_compared_q) begin
        assert (head_entry == $past(head_entry) && head_bound == $past(head_bound) &&
                head_occupied == $past(head_occupied));
      end
      if (cpl_load && !head_media_error && head_entry.durable) begin
        assert (head_bound && $past(head_reached_prog));
      end
      if (cpl_load && head_entry.has_cover) begin
        assert ($past(head_reached_staged));
      end
      if ($past(commit_done_i)) assert (!commit_req_o);
      if ($past(commit_done_i && !arrive_durable)) assert (!pending);
    end
  end
`endif

endmodule
