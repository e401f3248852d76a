module rfdr_rings
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  ring_cfg_t    ring_cfg_i,
    output ring_sts_t    ring_sts_o,
    output logic         desc_rd_valid_o,
    input  logic         desc_rd_ready_i,
    output desc_rd_req_t desc_rd_o,
    input  logic         desc_beat_valid_i,
    output logic         desc_beat_ready_o,
    // batch ends are counted from the request, and the descriptor words that no command reads are
    // dropped, so the last flag and those bits are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_beat_t     desc_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         desc_valid_o,
    input  logic         desc_ready_i,
    output desc_t        desc_o,
    output logic         desc_append_o,
    output logic         desc_stop_o,
    output logic         append_held_o,
    input  logic         seq_cpl_valid_i,
    output logic         seq_cpl_ready_o,
    input  cpl_req_t     seq_cpl_i,
    input  logic         framer_cpl_valid_i,
    output logic         framer_cpl_ready_o,
    input  cpl_req_t     framer_cpl_i,
    input  logic         barrier_cpl_valid_i,
    output logic         barrier_cpl_ready_o,
    input  cpl_req_t     barrier_cpl_i,
    input  logic         scan_cpl_valid_i,
    output logic         scan_cpl_ready_o,
    input  cpl_req_t     scan_cpl_i,
    output logic         cq_cmd_valid_o,
    input  logic         cq_cmd_ready_i,
    output wr_cmd_t      cq_cmd_o,
    output logic         cq_beat_valid_o,
    input  logic         cq_beat_ready_i,
    output wr_beat_t     cq_beat_o,
    input  logic         cq_rsp_valid_i,
    // a failed write is reported by the replay dma itself, so the error flag is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_rsp_t      cq_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         cpl_written_o,
    output logic         desc_error_o,
    output addr_t        desc_error_addr_o,
    output logic         desc_idle_o,
    output logic         cpl_idle_o
);

  localparam int unsigned IndexWidth = 16;
  localparam int unsigned DescSlots = 8;
  localparam int unsigned SlotWidth = $clog2(DescSlots);
  localparam int unsigned CountWidth = $clog2(DescSlots + 1);
  localparam int unsigned BatchMax = 8;
  localparam int unsigned BatchMin = 4;
  localparam int unsigned BeatsPerDesc = DescBytes / 8;
  localparam int unsigned TrackDepth = 4;
  localparam int unsigned Sources = 4;
  localparam int unsigned CplDepth = 4;
  localparam int unsigned CplCountWidth = $clog2(CplDepth + 1);
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned AnswerDepth = 16;
  localparam int unsigned AnswerWidth = $clog2(AnswerDepth + 1);
  localparam int unsigned CplWidth = $bits(cpl_t);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SlotWidth-1:0] slot_index_t;
  typedef logic [$clog2(TrackDepth+1)-1:0] track_count_t;
  typedef logic [DescSlots-1:0] slot_mask_t;

  typedef struct packed {
    addr_t      addr;
    logic [3:0] count;
  } batch_t;

  // the words of a descriptor that some command reads, w4, w7 and the top of w5 and w6 are not kept
  typedef struct packed {
    logic [15:0] w6;
    logic [23:0] w5;
    logic [63:0] w3_w2;
    logic [63:0] w1_w0;
  } slot_t;

  // ring geometry and doorbells
  logic                               sq_reconfig;
  logic                               cq_reconfig;
  index_t                             sq_mask;
  index_t                             cq_mask;
  index_t                             sq_mask_q;
  index_t                             cq_mask_q;
  index_t                             sq_tail_q;
  index_t                             cq_head_q;

  // submission fetch
  index_t                             sq_head_q;
  index_t                             fetch_index_q;
  logic                               sq_stopped_q;
  logic                               enable_q;
  track_count_t                       stale_q;
  logic                               req_valid_q;
  desc_rd_req_t                       req_q;
  index_t                             avail;
  logic         [               16:0] to_end;
  logic         [                6:0] page_slot;
  logic         [                7:0] to_page;
  count_t                             want;
  count_t                             want_q;
  logic                               want_fresh_q;
  addr_t                              batch_addr_q;
  count_t                             free_slots;
  count_t                             batch_count;
  logic                               issue;
  count_t                             used_q;
  count_t                             used_d;

  // batch tracking
  logic                               track_ready;
  track_count_t                       track_count;
  logic                               track_valid;
  batch_t                             track_push;
  batch_t                             track_head;
  logic                               beat_ready_q;
  logic                               beat_fire;
  logic         [                1:0] beat_q;
  slot_index_t                        desc_index_q;
  logic                               batch_error_q;
  logic                               batch_end;
  logic                               batch_stale;
  logic                               batch_fail;
  logic                               batch_commit;
  logic                               batch_drop;
  logic                               desc_error_q;
  addr_t                              desc_error_addr_q;

  // descriptor slots
  slot_t                              slots_q           [DescSlots];
  slot_t                              slot_out;
  slot_index_t                        start_ptr_q;
  slot_index_t                        read_ptr_q;
  slot_index_t                        write_slot;
  count_t                             stored_q;
  count_t                             stored_d;
  logic                               out_valid_q;
  logic                               out_pop;

  // commands held for the sequencer, in ring order from the read pointer
  slot_mask_t                         slot_append_q;
  slot_mask_t                         slot_stop_q;
  slot_mask_t                         pending_mask_q;
  slot_mask_t                         pending_mask_d;
  slot_mask_t                         stored_mask_q;
  slot_mask_t                         stored_mask_d;
  slot_mask_t                         read_from_q;
  slot_mask_t                         read_slot;
  slot_mask_t                         write_onehot;
  logic                               beat_append_q;
  logic                               beat_stop_q;
  logic                               desc_done;
  logic                               pending_drop;
  logic                               append_all;
  logic                               append_held;
  logic                               stop_all;
  logic                               append_held_q;

  // completion arbiter
  logic         [        Sources-1:0] source_valid;
  logic         [        Sources-1:0] grant_q;
  logic         [        Sources-1:0] grant_d;
  logic         [        Sources-1:0] candidates;
  logic         [                1:0] rr_q;
  logic         [                1:0] rr_d;
  cpl_req_t     [        Sources-1:0] source_cpl;
  cpl_req_t                           push_cpl;
  logic                               push;
  logic                               queue_ready;
  logic                               queue_valid;
  logic                               queue_pop;
  cpl_req_t                           queue_cpl;
  logic         [  CplCountWidth-1:0] queue_count;

  // completion writes
  index_t                             cq_tail_q;
  index_t                             cq_tail_next_q;
  logic                               phase_q;
  logic                               room;
  logic                               cmd_valid_q;
  addr_t                              cmd_addr_q;
  cpl_t                               cmd_cpl_q;
  cpl_t                               load_cpl;
  logic                               cmd_fire;
  logic                               load;
  logic                               write_ready;
  logic                               write_valid;
  logic         [       CplWidth-1:0] write_data;
  logic         [WriteCountWidth-1:0] write_count;
  logic                               beat_sel_q;
  logic                               beat_out_fire;
  logic                               entry_sent;
  logic                               answer_room;
  logic         [    AnswerWidth-1:0] unanswered_q;
  logic                               cpl_written_q;

  // A new base or size restarts the ring pointers. The masks and doorbells are registered, and
  // a registered mask is wrong only in a restart cycle, which overrides every use of it.
  assign sq_reconfig = ring_cfg_i.sq_restart;
  assign cq_reconfig = ring_cfg_i.cq_restart;
  assign sq_mask = ~(index_t'('1) << ring_cfg_i.sq_size_log2);
  assign cq_mask = ~(index_t'('1) << ring_cfg_i.cq_size_log2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_mask_q <= '0;
      cq_mask_q <= '0;
      sq_tail_q <= '0;
      cq_head_q <= '0;
    end else begin
      sq_mask_q <= sq_mask;
      cq_mask_q <= cq_mask;
      sq_tail_q <= ring_cfg_i.sq_tail & sq_mask;
      cq_head_q <= ring_cfg_i.cq_head & cq_mask;
    end
  end

  // batch size over two cycles: the ring limits are registered, then the free slots are applied.
  // the registered size is stale for a cycle after the fetch index moves, so no batch is issued then
  // a batch also ends at a 4 KiB page, because the fetch dma reads it in one burst. The page limit
  // is applied first so that its adder runs beside the doorbell subtract
  assign avail     = (sq_tail_q - fetch_index_q) & sq_mask_q;
  assign to_end    = {1'b0, sq_mask_q} + 17'd1 - {1'b0, fetch_index_q};
  assign page_slot = ring_cfg_i.sq_base[11:5] + fetch_index_q[6:0];
  assign to_page   = 8'd128 - {1'b0, page_slot};

  always_comb begin
    want = count_t'(BatchMax);
    if (to_page < 8'(want)) want = count_t'(to_page);
    if (avail < index_t'(want)) want = count_t'(avail);
    if (to_end < 17'(want)) want = count_t'(to_end);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q       <= '0;
      want_fresh_q <= 1'b0;
    end else begin
      want_q       <= want;
      want_fresh_q <= !(issue || sq_stopped_q || sq_reconfig);
    end
  end

  always_ff @(posedge clk_i) begin
    batch_addr_q <= ring_cfg_i.sq_base + {11'd0, fetch_index_q, 5'd0};
  end

  assign free_slots = count_t'(DescSlots) - used_q;
  assign batch_count = (free_slots < want_q) ? free_slots : want_q;

  // a partial batch waits until half the slots are free
  assign issue = want_fresh_q && ring_cfg_i.enable && !sq_stopped_q && !sq_reconfig
      && (want_q != '0) && (32'(track_count) < TrackDepth) && (!req_valid_q || desc_rd_ready_i)
      && (free_slots >= want_q || free_slots >= count_t'(BatchMin));

  assign track_push = '{addr: batch_addr_q, count: 4'(batch_count)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (desc_rd_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  // the request and command registers load whenever they are free, which keeps their enables
  // off the issue and load decisions
  always_ff @(posedge clk_i) begin
    if (!req_valid_q || desc_rd_ready_i) begin
      req_q.addr  <= track_push.addr;
      req_q.count <= track_push.count;
    end
  end

  rfdr_fifo #(
      .data_t(batch_t),
      .Depth (TrackDepth)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(issue),
      .ready_o(track_ready),
      .data_i (track_push),
      .valid_o(track_valid),
      .ready_i(batch_end),
      .data_o (track_head),
      .count_o(track_count)
  );

  // returning beats
  assign beat_fire = desc_beat_valid_i && beat_ready_q;
  assign batch_end = beat_fire && (beat_q == 2'(BeatsPerDesc - 1))
      && ({1'b0, desc_index_q} == track_head.count - 4'd1);
  assign batch_stale = stale_q != '0;
  assign batch_fail = batch_end && !batch_stale && (batch_error_q || desc_beat_i.err);
  assign batch_commit = batch_end && !batch_stale && !batch_error_q && !desc_beat_i.err;
  assign batch_drop = batch_end && !batch_commit;
  assign write_slot = start_ptr_q + desc_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_ready_q  <= 1'b0;
      beat_q        <= '0;
      desc_index_q  <= '0;
      batch_error_q <= 1'b0;
    end else begin
      beat_ready_q <= 1'b1;
      if (beat_fire) begin
        beat_q <= beat_q + 2'd1;
        if (batch_end) begin
          desc_index_q  <= '0;
          batch_error_q <= 1'b0;
        end else begin
          if (beat_q == 2'(BeatsPerDesc - 1)) begin
            desc_index_q <= desc_index_q + 1'b1;
          end
          if (desc_beat_i.err) begin
            batch_error_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && !batch_stale) begin
      case (beat_q)
        2'd0: slots_q[write_slot].w1_w0 <= desc_beat_i.data;
        2'd1: slots_q[write_slot].w3_w2 <= desc_beat_i.data;
        2'd2: slots_q[write_slot].w5 <= desc_beat_i.data[55:32];
        default: slots_q[write_slot].w6 <= desc_beat_i.data[15:0];
      endcase
    end
  end

  // ring state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q         <= '0;
      fetch_index_q     <= '0;
      sq_stopped_q      <= 1'b0;
      enable_q          <= 1'b0;
      stale_q           <= '0;
      desc_error_q      <= 1'b0;
      desc_error_addr_q <= '0;
    end else begin
      enable_q     <= ring_cfg_i.enable;
      desc_error_q <= batch_fail;
      if (batch_fail) begin
        desc_error_addr_q <= track_head.addr;
      end

      if (batch_fail) begin
        sq_stopped_q <= 1'b1;
      end else if (ring_cfg_i.enable && !enable_q) begin
        sq_stopped_q <= 1'b0;
      end

      // batches still in flight when a batch fails or the ring moves are dropped
      if (batch_fail || sq_reconfig) begin
        stale_q <= track_count + track_count_t'(issue) - track_count_t'(batch_end);
      end else if (batch_end && batch_stale) begin
        stale_q <= stale_q - 1'b1;
      end

      if (sq_reconfig) begin
        sq_head_q     <= '0;
        fetch_index_q <= '0;
      end else begin
        if (batch_commit) begin
          sq_head_q <= (sq_head_q + index_t'(track_head.count)) & sq_mask_q;
        end
        if (sq_stopped_q) begin
          fetch_index_q <= sq_head_q;
        end else if (issue) begin
          fetch_index_q <= (fetch_index_q + index_t'(batch_count)) & sq_mask_q;
        end
      end
    end
  end

  // slot accounting
  assign out_pop = out_valid_q && desc_ready_i;

  always_comb begin
    used_d = used_q;
    if (issue) used_d = used_d + batch_count;
    if (out_pop) used_d = used_d - count_t'(1);
    if (batch_drop) used_d = used_d - count_t'(track_head.count);
    stored_d = stored_q;
    if (batch_commit) stored_d = stored_d + count_t'(track_head.count);
    if (out_pop) stored_d = stored_d - count_t'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      stored_q    <= '0;
      out_valid_q <= 1'b0;
      start_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      used_q      <= used_d;
      stored_q    <= stored_d;
      out_valid_q <= stored_d != '0;
      if (batch_commit) begin
        start_ptr_q <= start_ptr_q + slot_index_t'(track_head.count);
      end
      if (out_pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // A descriptor counts from its last beat until it is handed on, or until a read error in its
  // batch drops the batch. The read position is kept as a mask of its own, so that this logic
  // loads neither the read pointer nor the slot mux behind it.
  function automatic logic append_first(input slot_mask_t appends, input slot_mask_t stops);
    logic stopped;
    logic found;
    stopped = 1'b0;
    found   = 1'b0;
    for (int unsigned slot = 0; slot < DescSlots; slot++) begin
      if (appends[slot] && !stopped) found = 1'b1;
      if (stops[slot]) stopped = 1'b1;
    end
    return found;
  endfunction

  function automatic logic append_ahead(input slot_mask_t appends, input slot_mask_t stops,
                                        input slot_mask_t from);
    logic later;
    logic wrapped;
    later   = append_first(appends & from, stops & from);
    wrapped = append_first(appends & ~from, stops & ~from);
    return later || !(|(stops & from)) && wrapped;
  endfunction

  assign write_onehot = slot_mask_t'(1) << write_slot;
  assign read_slot = read_from_q & ~(read_from_q << 1);
  assign desc_done = beat_fire && !batch_stale && beat_q == 2'(BeatsPerDesc - 1) && !batch_error_q
      && !desc_beat_i.err;
  assign pending_drop = beat_fire && desc_beat_i.err || batch_drop;

  always_comb begin
    pending_mask_d = pending_mask_q;
    stored_mask_d  = stored_mask_q;
    if (desc_done) pending_mask_d = pending_mask_d | write_onehot;
    if (batch_end || pending_drop) pending_mask_d = '0;
    if (out_pop) stored_mask_d = stored_mask_d & ~read_slot;
    if (batch_commit) stored_mask_d = stored_mask_d | pending_mask_q | write_onehot;
  end

  // The flag is taken from the registered masks, and a descriptor that completes in this cycle
  // joins at the end of the ring order. A descriptor handed on in this cycle is still counted,
  // as the sequencer counts it too from the next cycle.
  assign append_all = append_ahead(
      (stored_mask_q | pending_mask_q) & slot_append_q,
      (stored_mask_q | pending_mask_q) & slot_stop_q,
      read_from_q
  );
  assign append_held = append_ahead(
      stored_mask_q & slot_append_q, stored_mask_q & slot_stop_q, read_from_q
  );
  assign stop_all = |((stored_mask_q | pending_mask_q) & slot_stop_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_mask_q <= '0;
      stored_mask_q  <= '0;
      read_from_q    <= '1;
      append_held_q  <= 1'b0;
    end else begin
      pending_mask_q <= pending_mask_d;
      stored_mask_q  <= stored_mask_d;
      if (out_pop) begin
        read_from_q <= read_slot[DescSlots-1] ? '1 : read_from_q << 1;
      end
      if (pending_drop) begin
        append_held_q <= append_held;
      end else begin
        append_held_q <= append_all || !stop_all && desc_done && beat_append_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && beat_q == 2'd0) begin
      beat_append_q <= desc_beat_i.data[7:0] == OpAppend && desc_beat_i.data[11:8] < RecCommit;
      beat_stop_q   <= desc_beat_i.data[7:0] == OpMode || desc_beat_i.data[7:0] == OpScan;
    end
    if (desc_done) begin
      slot_append_q[write_slot] <= beat_append_q;
      slot_stop_q[write_slot]   <= beat_stop_q;
    end
  end

  // completion sources, the grant is registered so no ready follows its own valid
  assign source_valid = {
    scan_cpl_valid_i, barrier_cpl_valid_i, framer_cpl_valid_i, seq_cpl_valid_i
  };
  assign source_cpl = {scan_cpl_i, barrier_cpl_i, framer_cpl_i, seq_cpl_i};
  assign push = |(grant_q & source_valid);
  assign candidates = source_valid & ~grant_q;

  always_comb begin
    push_cpl = '0;
    for (int unsigned i = 0; i < Sources; i++) begin
      if (grant_q[i]) push_cpl = source_cpl[i];
    end
  end

  always_comb begin
    grant_d = '0;
    rr_d    = rr_q;
    if (32'(queue_count) + 32'(push) < CplDepth) begin
      for (int unsigned k = 0; k < Sources; k++) begin
        if (grant_d == '0 && candidates[rr_q+2'(k)]) begin
          grant_d[rr_q+2'(k)] = 1'b1;
          rr_d = rr_q + 2'(k) + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      rr_q    <= '0;
    end else begin
      grant_q <= grant_d;
      rr_q    <= rr_d;
    end
  end

  rfdr_fifo #(
      .data_t(cpl_req_t),
      .Depth (CplDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(push),
      .ready_o(queue_ready),
      .data_i (push_cpl),
      .valid_o(queue_valid),
      .ready_i(queue_pop),
      .data_o (queue_cpl),
      .count_o(queue_count)
  );

  // completion ring slot, one per entry, phase flips on each lap
  assign room = cq_tail_next_q != cq_head_q;
  assign cmd_fire = cmd_valid_q && cq_cmd_ready_i;
  assign load = queue_valid && room && answer_room && !cq_reconfig && (!cmd_valid_q || cmd_fire)
      && (32'(write_count) + 32'(cmd_valid_q) < WriteDepth);
  assign queue_pop = load;

  always_comb begin
    load_cpl        = '0;
    load_cpl.result = queue_cpl.result;
    load_cpl.tag    = queue_cpl.tag;
    load_cpl.status = queue_cpl.status;
    load_cpl.opcode = queue_cpl.opcode;
    load_cpl.phase  = phase_q;
    load_cpl.w2     = queue_cpl.w2;
    load_cpl.w3     = queue_cpl.w3;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_tail_q      <= '0;
      cq_tail_next_q <= '0;
      phase_q        <= 1'b1;
      cmd_valid_q    <= 1'b0;
    end else begin
      if (cq_reconfig) begin
        cq_tail_q      <= '0;
        cq_tail_next_q <= index_t'(1) & cq_mask;
        phase_q        <= 1'b1;
      end else if (load) begin
        cq_tail_q      <= cq_tail_next_q;
        cq_tail_next_q <= (cq_tail_next_q + index_t'(1)) & cq_mask_q;
        if (cq_tail_next_q == '0) begin
          phase_q <= !phase_q;
        end
      end
      if (load) begin
        cmd_valid_q <= 1'b1;
      end else if (cmd_fire) begin
        cmd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!cmd_valid_q || cmd_fire) begin
      cmd_addr_q <= ring_cfg_i.cq_base + {12'd0, cq_tail_q, 4'd0};
      cmd_cpl_q  <= load_cpl;
    end
  end

  // entry data waits here until its command is taken
  rfdr_fifo #(
      .data_t(logic [CplWidth-1:0]),
      .Depth (WriteDepth)
  ) u_write_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(cmd_fire),
      .ready_o(write_ready),
      .data_i (cmd_cpl_q),
      .valid_o(write_valid),
      .ready_i(beat_out_fire && beat_sel_q),
      .data_o (write_data),
      .count_o(write_count)
  );

  assign beat_out_fire = write_valid && cq_beat_ready_i;
  assign entry_sent = beat_out_fire && beat_sel_q;

  // An entry stays in flight after its last beat until the write port answers it, because the
  // entry is not in host memory before then. A load needs room for two more answers, as the
  // command and data registers can hold one entry between them when it is taken.
  assign answer_room = unanswered_q < AnswerWidth'(AnswerDepth - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_sel_q    <= 1'b0;
      unanswered_q  <= '0;
      cpl_written_q <= 1'b0;
    end else begin
      if (beat_out_fire) begin
        beat_sel_q <= !beat_sel_q;
      end
      if (entry_sent && !cq_rsp_valid_i) begin
        unanswered_q <= unanswered_q + 1'b1;
      end else if (cq_rsp_valid_i && !entry_sent) begin
        unanswered_q <= unanswered_q - 1'b1;
      end
      cpl_written_q <= cq_rsp_valid_i;
    end
  end

  // outputs
  assign desc_rd_valid_o = req_valid_q;
  assign desc_rd_o = req_q;
  assign desc_beat_ready_o = beat_ready_q;
  assign desc_valid_o = out_valid_q;
  assign slot_out = slots_q[read_ptr_q];
  assign desc_append_o = |(read_slot & slot_append_q);
  assign desc_stop_o = |(read_slot & slot_stop_q);
  assign append_held_o = append_held_q;

  always_comb begin
    desc_o = desc_t'({slot_out.w3_w2, slot_out.w1_w0});
    desc_o.w5[23:0] = slot_out.w5;
    desc_o.w6[15:0] = slot_out.w6;
  end
  assign desc_error_o = desc_error_q;
  assign desc_error_addr_o = desc_error_addr_q;

  assign {scan_cpl_ready_o, barrier_cpl_ready_o, framer_cpl_ready_o, seq_cpl_ready_o} = grant_q;

  assign cq_cmd_valid_o = cmd_valid_q;
  assign cq_cmd_o = '{addr: cmd_addr_q, bytes: 17'(CplBytes)};
  assign cq_beat_valid_o = write_valid;
  assign cq_beat_o = '{
          data: beat_sel_q ? write_data[127:64] : write_data[63:0],
          last: beat_sel_q
      };
  assign cpl_written_o = cpl_written_q;

  // nothing read or held for the submission ring, and no completion offered, queued, on its
  // way to the write port or waiting for its write response
  assign desc_idle_o = !req_valid_q && (track_count == '0) && (used_q == '0);
  assign cpl_idle_o = (source_valid == '0) && (grant_q == '0) && !queue_valid && !cmd_valid_q
      && (unanswered_q == '0)
      && !write_valid;

  assign ring_sts_o = '{sq_head: sq_head_q, cq_tail: cq_tail_q, sq_stopped: sq_stopped_q};

  // assertions, left out of the proof, which carries its own
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Cfg.AddrWidth != $bits(addr_t)) begin : gen_addr_check
    $error("rfdr_rings expects host addresses of %0d bits", $bits(addr_t));
  end

  assert property (issue |-> track_ready);
  assert property (desc_rd_valid_o && !desc_rd_ready_i |=> desc_rd_valid_o && $stable(desc_rd_o));
  assert property (desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(desc_o));
  assert property (cq_cmd_valid_o && !cq_cmd_ready_i |=> cq_cmd_valid_o && $stable(cq_cmd_o));
  assert property (cq_beat_valid_o && !cq_beat_ready_i |=> cq_beat_valid_o && $stable(cq_beat_o));
  assert property (desc_rd_valid_o |-> desc_rd_o.count != '0 && desc_rd_o.count <= 4'(BatchMax));
  assert property (desc_rd_valid_o |->
                   {1'b0, desc_rd_o.addr[11:3]} + {4'd0, desc_rd_o.count, 2'd0} <= 10'd512);
  assert property (beat_fire |-> track_valid);
  assert property (stale_q <= track_count);
  assert property (used_q <= count_t'(DescSlots) && stored_q <= used_q);
  assert property (out_valid_q == (stored_q != '0));
  assert property (read_slot == slot_mask_t'(1) << read_ptr_q);
  assert property ($countones(stored_mask_q) == 32'(stored_q));
  assert property ($countones(pending_mask_q) <= 32'(desc_index_q));
  assert property ((stored_mask_q & pending_mask_q) == '0);
  assert property (stored_q != '0 |-> stored_mask_q[read_ptr_q] && stored_mask_q[start_ptr_q-1'b1]);
  assert property (pending_mask_q != '0 |-> pending_mask_q[start_ptr_q]);
  assert property ($onehot0(grant_q));
  assert property ((grant_q & ~source_valid) == '0);
  assert property (push |-> queue_ready);
  assert property (cmd_fire |-> write_ready);
  assert property (load |-> room);
  assert property (cq_rsp_valid_i |-> unanswered_q != '0);
  assert property (32'(unanswered_q) + 32'(write_count) + 32'(cmd_valid_q) <= AnswerDepth);
  assert property (cq_beat_valid_o && cq_beat_ready_i && cq_beat_o.last |=> !beat_sel_q);
  assert property (!cq_reconfig |-> cq_tail_next_q == ((cq_tail_q + index_t'(1)) & cq_mask_q));
  assert property (!sq_reconfig |-> sq_mask_q == sq_mask);
  assert property (!cq_reconfig |-> cq_mask_q == cq_mask);
  assert property (ring_cfg_i.sq_base != $past(ring_cfg_i.sq_base) |-> sq_reconfig);
  assert property (ring_cfg_i.cq_base != $past(ring_cfg_i.cq_base) |-> cq_reconfig);
  assert property (batch_commit |->
                   sq_head_q == index_t'((track_head.addr - ring_cfg_i.sq_base) >> 5));
`endif

endmodule
