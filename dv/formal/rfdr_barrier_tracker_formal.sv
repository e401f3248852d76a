module rfdr_barrier_tracker_formal
  import rfdr_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input mode_t    mode_i,
    input logic     barrier_valid_i,
    input barrier_t barrier_i,
    input pos_t     seq_pos_i,
    input logic     append_waiting_i,
    input logic     stripe_tight_i,
    input logic     commit_done_i,
    input pos_t     commit_end_i,
    input pos_t     staged_pos_i,
    input pos_t     prog_pos_i,
    input logic     media_fault_i,
    input logic     cpl_ready_i
);

  localparam int unsigned Slots = 4;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam rfdr_cfg_t FormalCfg = '{
      Lanes: 32'd4,
      PagesPerBlock: 32'd64,
      BlocksPerLane: 32'd256,
      SpareBlocks: 32'd16,
      BbtEntries: 32'd8,
      StagingLines: 32'd2048,
      BurstsInFlight: 32'd8,
      BarrierSlots: Slots,
      AddrWidth: 32'd32
  };

  typedef logic [15:0] tag_t;

  logic barrier_ready;
  logic commit_req;
  logic cpl_valid;
  cpl_req_t cpl;
  logic idle;

  rfdr_barrier_tracker #(
      .Cfg(FormalCfg)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mode_i          (mode_i),
      .barrier_valid_i (barrier_valid_i),
      .barrier_ready_o (barrier_ready),
      .barrier_i       (barrier_i),
      .seq_pos_i       (seq_pos_i),
      .append_waiting_i(append_waiting_i),
      .stripe_tight_i  (stripe_tight_i),
      .commit_req_o    (commit_req),
      .commit_done_i   (commit_done_i),
      .commit_end_i    (commit_end_i),
      .staged_pos_i    (staged_pos_i),
      .prog_pos_i      (prog_pos_i),
      .media_fault_i   (media_fault_i),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_o           (cpl),
      .idle_o          (idle)
  );

  function automatic logic reached(input pos_t pos, input pos_t target);
    return $signed(pos - target) >= 0;
  endfunction

  // reset in the first cycle, and again at any later cycle
  logic initial_q = 1'b1;

  // a reset after the first one, kept through the reset itself
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
    if (!initial_q && !rst_ni) reset_seen_q <= 1'b1;
  end

  always_comb begin
    if (initial_q) assume (!rst_ni);
  end

  // tags are opaque to the tracker, so numbering arrivals 0, 1, 2 ... loses no generality
  tag_t arrival_tag_q;
  tag_t cpl_tag_q;
  logic arrive;
  logic cpl_take;

  assign arrive   = barrier_valid_i && barrier_ready;
  assign cpl_take = cpl_valid && cpl_ready_i;

  always_comb begin
    if (barrier_valid_i) begin
      assume (barrier_i.tag == arrival_tag_q);
      assume (arrival_tag_q != '1);
    end
  end

  // The sequencer holds a barrier in its handoff register until the tracker takes it. The fault
  // clears only in the cycle after a mode command, which the sequencer issues with that register
  // empty and leaves empty in the next cycle, so a held barrier never sees the fault fall.
  logic held_q;
  logic fault_q;
  barrier_t held_barrier_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      held_q  <= barrier_valid_i && !barrier_ready;
      fault_q <= media_fault_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_barrier_q <= barrier_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (held_q) assume (barrier_valid_i && barrier_i == held_barrier_q);
      if (fault_q && !media_fault_i) assume (!held_q && !barrier_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_tag_q <= '0;
      cpl_tag_q     <= '0;
    end else begin
      if (arrive) arrival_tag_q <= arrival_tag_q + 1'b1;
      if (cpl_take) cpl_tag_q <= cpl_tag_q + 1'b1;
    end
  end

  // one barrier, chosen freely by the solver's initial state, is followed to its completion
  tag_t watch_tag;
  logic watch_seen_q;
  logic watch_durable_q;
  logic watch_media_q;
  logic watch_faulted_q;
  logic watch_done_q;
  logic watch_out;
  logic watch_has_cover_q;
  lsn_t watch_cover_lsn_q;
  pos_t watch_cover_end_q;
  logic watch_bound_q;
  pos_t watch_commit_end_q;
  logic watch_programmed_q;
  logic watch_staged_q;
  logic watch_early_fault_q;
  logic watch_held_rise_q;
  logic watch_offered;
  logic unbound_q;

  always_ff @(posedge clk_i) begin
    watch_tag <= watch_tag;
  end

  // The watched barrier is pending from the first cycle it is offered, held in the sequencer's
  // handoff register, until its completion shows at the output.
  assign watch_out = cpl_valid && cpl.tag == watch_tag;
  assign watch_offered = barrier_valid_i && barrier_i.tag == watch_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_seen_q       <= 1'b0;
      watch_durable_q    <= 1'b0;
      watch_media_q      <= 1'b0;
      watch_faulted_q    <= 1'b0;
      watch_done_q       <= 1'b0;
      watch_has_cover_q  <= 1'b0;
      watch_cover_lsn_q  <= '0;
      watch_cover_end_q  <= '0;
      watch_bound_q      <= 1'b0;
      watch_commit_end_q <= '0;
      watch_programmed_q <= 1'b0;
      watch_staged_q     <= 1'b0;
      watch_early_fault_q <= 1'b0;
      watch_held_rise_q  <= 1'b0;
      unbound_q          <= 1'b0;
    end else begin
      // a fault while it waits in the handoff register, flagged or not
      if (watch_offered && !watch_seen_q && media_fault_i && !barrier_i.media_error) begin
        watch_early_fault_q <= 1'b1;
        if (held_q && !fault_q) watch_held_rise_q <= 1'b1;
      end
      if (arrive && barrier_i.tag == watch_tag) begin
        watch_seen_q      <= 1'b1;
        watch_durable_q   <= barrier_i.durable;
        watch_media_q     <= barrier_i.media_error || media_fault_i || watch_early_fault_q;
        watch_faulted_q   <= barrier_i.media_error || media_fault_i || watch_early_fault_q;
        watch_has_cover_q <= barrier_i.has_cover;
        watch_cover_lsn_q <= barrier_i.cover_lsn;
        watch_cover_end_q <= barrier_i.cover_end;
      end
      // a media fault in any cycle while pending is kept, whatever comes after it
      if (watch_seen_q && !watch_done_q && !watch_out && media_fault_i) begin
        watch_faulted_q <= 1'b1;
      end
      if (watch_out) begin
        watch_done_q <= 1'b1;
      end
      // the first commit pulse after arrival binds it, unless a fault came first
      if (watch_seen_q && watch_durable_q && !watch_faulted_q && !watch_bound_q &&
          commit_done_i) begin
        watch_bound_q      <= 1'b1;
        watch_commit_end_q <= commit_end_i;
      end
      // positions count from the cycle of the pulse or of the arrival on
      if (watch_bound_q && reached(prog_pos_i, watch_commit_end_q) ||
          watch_seen_q && watch_durable_q && !watch_faulted_q && !watch_bound_q && commit_done_i &&
          reached(prog_pos_i, commit_end_i)) begin
        watch_programmed_q <= 1'b1;
      end
      if (watch_seen_q && reached(staged_pos_i, watch_cover_end_q) ||
          arrive && barrier_i.tag == watch_tag && reached(staged_pos_i, barrier_i.cover_end)) begin
        watch_staged_q <= 1'b1;
      end
      if (arrive && barrier_i.durable && !barrier_i.media_error && !media_fault_i) begin
        unbound_q <= 1'b1;
      end else if (commit_done_i) begin
        unbound_q <= 1'b0;
      end
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      // completions in issue order, none invented, none over the slot count
      if (cpl_take) assert (cpl.tag == cpl_tag_q);
      if (cpl_valid) assert (cpl_tag_q != arrival_tag_q);
      assert (arrival_tag_q - cpl_tag_q <= tag_t'(Slots));
      if (barrier_ready) assert (arrival_tag_q - cpl_tag_q < tag_t'(Slots));

      // never before the covering commit is programmed, or the cover staged
      if (cpl_valid && cpl.tag == watch_tag) begin
        assert (watch_seen_q);
        assert (cpl.opcode == (watch_durable_q ? OpDurable[3:0] : OpLazy[3:0]));
        assert (cpl.result == (watch_has_cover_q ? watch_cover_lsn_q : '0));
        assert (cpl.status == StsOk || cpl.status == StsMediaError);
        if (watch_faulted_q) assert (cpl.status == StsMediaError);
        if (cpl.status == StsOk && watch_durable_q) assert (watch_programmed_q);
        if (cpl.status == StsOk && !watch_durable_q && watch_has_cover_q) assert (watch_staged_q);
      end

      // a commit is asked for only while a durable barrier has none
      if (commit_req) assert (unbound_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!initial_q && rst_ni && $past(rst_ni)) begin
      if ($past(commit_done_i)) assert (!commit_req);
      if ($past(cpl_valid && !cpl_ready_i)) assert (cpl_valid && cpl == $past(cpl));
    end
  end

  // reachability of the cases the properties are about
  always_comb begin
    if (rst_ni) begin
      cover (reset_seen_q && cpl_take && cpl.status == StsOk && watch_durable_q);
      cover (cpl_take && cpl.tag == watch_tag && watch_durable_q && cpl.status == StsOk);
      cover (cpl_take && cpl.tag == watch_tag && !watch_durable_q && watch_has_cover_q &&
             cpl.status == StsOk && !watch_programmed_q);
      cover (commit_req && !barrier_ready);
      cover (cpl_take && cpl.tag == 16'd3 && cpl.status == StsOk && dut.head_ptr_q == '0);
      cover (cpl_take && cpl.tag == watch_tag && watch_durable_q && watch_bound_q &&
             watch_programmed_q && !media_fault_i && cpl.status == StsMediaError);
      cover (cpl_take && cpl.tag == watch_tag && !watch_durable_q && !watch_media_q &&
             !media_fault_i && cpl.status == StsMediaError);
      // a fault that starts while the barrier waits unflagged in the handoff register and has
      // cleared by its completion
      cover (cpl_take && cpl.tag == watch_tag && watch_held_rise_q && watch_durable_q &&
             !media_fault_i && cpl.status == StsMediaError);
    end
  end

  // induction strengthening: the table holds the tags in flight, oldest at the head pointer
  logic [SlotWidth-1:0] table_count;
  tag_t table_first_tag;
  logic [SlotWidth-1:0] watch_slot;
  logic watch_in_table;

  assign table_count = SlotWidth'(dut.in_flight_q - 32'(dut.cpl_valid_q));
  assign table_first_tag = cpl_tag_q + tag_t'(dut.cpl_valid_q);
  assign watch_in_table = watch_seen_q && (watch_tag - table_first_tag) <
      tag_t'(dut.in_flight_q - 32'(dut.cpl_valid_q));
  assign watch_slot = dut.head_ptr_q + SlotWidth'(watch_tag - table_first_tag);

  always_comb begin
    logic [SlotWidth-1:0] offset;
    offset = '0;
    if (rst_ni) begin
      assert (32'(arrival_tag_q - cpl_tag_q) == 32'(dut.in_flight_q));
      assert (dut.tail_ptr_q == dut.head_ptr_q + table_count);
      if (cpl_valid) assert (cpl.tag == cpl_tag_q);
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        offset = SlotWidth'(slot) - dut.head_ptr_q;
        assert (dut.occupied_q[slot] == (32'(offset) < 32'(dut.in_flight_q - dut.cpl_valid_q)));
        if (dut.occupied_q[slot]) begin
          assert (dut.entry_q[slot].tag == table_first_tag + tag_t'(offset));
        end
      end
      assert (watch_seen_q == (watch_tag < arrival_tag_q));
      if (watch_in_table) begin
        assert (dut.entry_q[watch_slot].durable == watch_durable_q);
        assert (dut.faulted_q[watch_slot] == watch_faulted_q);
        assert (dut.entry_q[watch_slot].has_cover == watch_has_cover_q);
        assert (dut.entry_q[watch_slot].cover_lsn == watch_cover_lsn_q);
        assert (dut.bound_q[watch_slot] == watch_bound_q);
        assert (dut.entry_q[watch_slot].wait_pos ==
                (watch_bound_q ? watch_commit_end_q : watch_cover_end_q));
      end
      if (watch_bound_q) assert (watch_seen_q && watch_durable_q && !watch_media_q);
      if (watch_early_fault_q && !watch_seen_q) begin
        assert (fault_q && held_q && held_barrier_q.tag == watch_tag);
      end
      if (watch_early_fault_q && watch_seen_q) assert (watch_media_q);
      if (watch_media_q) assert (watch_faulted_q);
      if (watch_in_table || !watch_seen_q) assert (!watch_done_q);
      if (watch_programmed_q) assert (watch_bound_q);
      if (watch_staged_q) assert (watch_seen_q);
      if (dut.pending) assert (unbound_q);
    end
  end

endmodule
