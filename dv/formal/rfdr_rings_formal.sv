module rfdr_rings_formal
  import rfdr_pkg::*;
#(
    parameter int unsigned MaxSizeLog2 = 15
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            base_write_i,
    input logic     [31:4] base_wdata_i,
    input logic            size_write_i,
    input logic     [ 4:0] size_wdata_i,
    input logic            head_write_i,
    input logic     [15:0] head_wdata_i,
    input logic     [ 3:0] cpl_valid_i,
    input cpl_req_t [ 3:0] cpl_i,
    input logic            cq_cmd_ready_i,
    input logic            cq_beat_ready_i,
    input logic            cq_rsp_valid_i,
    input logic            track_pick_i,
    input logic            sq_base_write_i,
    input logic     [31:5] sq_base_wdata_i,
    input logic            sq_size_write_i,
    input logic     [ 4:0] sq_size_wdata_i,
    input logic     [15:0] sq_tail_i,
    input logic            enable_i,
    input logic            desc_rd_ready_i
);

  localparam int unsigned Sources = 4;
  localparam int unsigned CplDepth = 4;
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned AnswerDepth = 16;
  localparam int unsigned LapWidth = MaxSizeLog2 + 2;

  typedef logic [LapWidth-1:0] lap_t;
  typedef logic [3:0] order_t;

  ring_cfg_t          ring_cfg;
  ring_sts_t          ring_sts;
  logic               desc_rd_valid;
  desc_rd_req_t       desc_rd;
  logic               desc_beat_ready;
  logic               desc_valid;
  desc_t              desc;
  logic         [3:0] cpl_ready;
  logic               cq_cmd_valid;
  wr_cmd_t            cq_cmd;
  logic               cq_beat_valid;
  wr_beat_t           cq_beat;
  logic               cpl_written;
  logic               desc_error;
  addr_t              desc_error_addr;
  logic               desc_idle;
  logic               cpl_idle;

  rfdr_rings dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ring_cfg_i         (ring_cfg),
      .ring_sts_o         (ring_sts),
      .desc_rd_valid_o    (desc_rd_valid),
      .desc_rd_ready_i    (desc_rd_ready_i),
      .desc_rd_o          (desc_rd),
      .desc_beat_valid_i  (1'b0),
      .desc_beat_ready_o  (desc_beat_ready),
      .desc_beat_i        ('0),
      .desc_valid_o       (desc_valid),
      .desc_ready_i       (1'b0),
      .desc_o             (desc),
      .desc_append_o      (),
      .desc_stop_o        (),
      .append_held_o      (),
      .seq_cpl_valid_i    (cpl_valid_i[0]),
      .seq_cpl_ready_o    (cpl_ready[0]),
      .seq_cpl_i          (cpl_i[0]),
      .framer_cpl_valid_i (cpl_valid_i[1]),
      .framer_cpl_ready_o (cpl_ready[1]),
      .framer_cpl_i       (cpl_i[1]),
      .barrier_cpl_valid_i(cpl_valid_i[2]),
      .barrier_cpl_ready_o(cpl_ready[2]),
      .barrier_cpl_i      (cpl_i[2]),
      .scan_cpl_valid_i   (cpl_valid_i[3]),
      .scan_cpl_ready_o   (cpl_ready[3]),
      .scan_cpl_i         (cpl_i[3]),
      .cq_cmd_valid_o     (cq_cmd_valid),
      .cq_cmd_ready_i     (cq_cmd_ready_i),
      .cq_cmd_o           (cq_cmd),
      .cq_beat_valid_o    (cq_beat_valid),
      .cq_beat_ready_i    (cq_beat_ready_i),
      .cq_beat_o          (cq_beat),
      .cq_rsp_valid_i     (cq_rsp_valid_i),
      .cq_rsp_i           ('0),
      .cpl_written_o      (cpl_written),
      .desc_error_o       (desc_error),
      .desc_error_addr_o  (desc_error_addr),
      .desc_idle_o        (desc_idle),
      .cpl_idle_o         (cpl_idle)
  );

  function automatic cpl_t entry_of(cpl_req_t request);
    entry_of        = '0;
    entry_of.result = request.result;
    entry_of.tag    = request.tag;
    entry_of.status = request.status;
    entry_of.opcode = request.opcode;
    entry_of.w2     = request.w2;
    entry_of.w3     = request.w3;
  endfunction

  // every field but the phase, which has its own check
  function automatic logic same_entry(cpl_t entry, cpl_req_t request);
    cpl_t masked;
    masked = entry;
    masked.phase = 1'b0;
    return masked == entry_of(request);
  endfunction

  function automatic logic lap_phase(lap_t index, logic [4:0] size_log2);
    return !index[size_log2];
  endfunction

  // reset in the first cycle, and at any later cycle
  logic first_cycle;

  rfdr_formal_reset u_reset (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_cycle_o(first_cycle),
      .reset_seen_o ()
  );

  // register file side, as the register file drives the ring inputs
  logic [31:4] base_q;
  logic [ 4:0] size_q;
  logic [15:0] head_q;
  logic        restart_q;
  logic        write_q;
  logic        write;
  logic [15:0] mask;

  assign write = base_write_i || size_write_i || head_write_i;
  assign mask  = ~(16'hffff << size_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q    <= '0;
      size_q    <= '0;
      head_q    <= '0;
      restart_q <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      if (base_write_i) base_q <= base_wdata_i;
      if (size_write_i) size_q <= size_wdata_i;
      if (head_write_i) head_q <= head_wdata_i;
      restart_q <= (base_write_i && base_wdata_i != base_q) ||
          (size_write_i && size_wdata_i != size_q);
      write_q <= write;
    end
  end

  logic [31:5] sq_base_q;
  logic [ 4:0] sq_size_q;
  logic        sq_restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_base_q    <= '0;
      sq_size_q    <= '0;
      sq_restart_q <= 1'b0;
    end else begin
      if (sq_base_write_i) sq_base_q <= sq_base_wdata_i;
      if (sq_size_write_i) sq_size_q <= sq_size_wdata_i;
      sq_restart_q <= (sq_base_write_i && sq_base_wdata_i != sq_base_q) ||
          (sq_size_write_i && sq_size_wdata_i != sq_size_q);
    end
  end

  always_comb begin
    ring_cfg              = '0;
    ring_cfg.sq_base      = {sq_base_q, 5'd0};
    ring_cfg.sq_size_log2 = sq_size_q;
    ring_cfg.sq_tail      = sq_tail_i;
    ring_cfg.sq_restart   = sq_restart_q;
    ring_cfg.enable       = enable_i;
    ring_cfg.cq_base      = {base_q, 4'd0};
    ring_cfg.cq_size_log2 = size_q;
    ring_cfg.cq_head      = head_q;
    ring_cfg.cq_restart   = restart_q;
  end

  // write port bookkeeping
  logic cmd_fire;
  logic beat_fire;
  logic second_q;
  logic entry_done;
  logic accept;
  cpl_req_t accept_cpl;

  assign cmd_fire   = cq_cmd_valid && cq_cmd_ready_i;
  assign beat_fire  = cq_beat_valid && cq_beat_ready_i;
  assign entry_done = beat_fire && second_q;
  assign accept     = (cpl_valid_i & cpl_ready) != '0;

  always_comb begin
    accept_cpl = '0;
    for (int unsigned i = 0; i < Sources; i++) begin
      if (cpl_valid_i[i] && cpl_ready[i]) accept_cpl = cpl_i[i];
    end
  end

  // acceptance order against write order, and one completion tracked from its acceptance to its
  // second beat
  order_t   accepted_q;
  order_t   written_q;
  logic     track_valid_q;
  order_t   track_index_q;
  cpl_req_t track_cpl_q;
  logic     track_here;

  assign track_here = track_valid_q && track_index_q == written_q;

  // entries fully written and not yet answered by the write port
  logic [4:0] owed_q;
  logic       answer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      answer_q <= 1'b0;
    end else begin
      owed_q   <= owed_q + 5'(entry_done) - 5'(cq_rsp_valid_i);
      answer_q <= cq_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q    <= '0;
      written_q     <= '0;
      track_valid_q <= 1'b0;
      track_index_q <= '0;
      track_cpl_q   <= '0;
    end else begin
      accepted_q <= accepted_q + order_t'(accept);
      written_q  <= written_q + order_t'(entry_done);
      if (accept && track_pick_i && !track_valid_q) begin
        track_valid_q <= 1'b1;
        track_index_q <= accepted_q;
        track_cpl_q   <= accept_cpl;
      end else if (entry_done && track_here) begin
        track_valid_q <= 1'b0;
      end
    end
  end

  // entries loaded before the latest move still go to an earlier ring: the count of those not
  // fully written, and whether the pending command is one of them
  logic   [1:0] stale_q;
  logic         stale_cmd_q;
  logic   [1:0] stale_data;
  logic         current_cmd;
  logic         current_beat;
  order_t       fired_q;

  assign stale_data   = stale_q - 2'(stale_cmd_q);
  assign current_cmd  = cmd_fire && !stale_cmd_q;
  assign current_beat = beat_fire && stale_data == '0;

  // ring counters since the last reset or move, counted over laps: entries whose command was
  // taken, entries fully written, entries consumed by software, and the consumed count the
  // rings have registered
  lap_t issued_q;
  lap_t landed_q;
  lap_t consumed_q;
  lap_t seen_q;
  lap_t consume;
  lap_t restart_consumed;

  assign consume = lap_t'((head_wdata_i - head_q) & mask);
  assign restart_consumed = lap_t'(0) - lap_t'((16'd0 - head_q) & mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q    <= 1'b0;
      stale_q     <= '0;
      stale_cmd_q <= 1'b0;
      fired_q     <= '0;
      issued_q    <= '0;
      landed_q    <= '0;
      consumed_q  <= '0;
      seen_q      <= '0;
    end else begin
      if (beat_fire) second_q <= !second_q;
      fired_q <= fired_q + order_t'(cmd_fire);
      if (restart_q) begin
        stale_q <= 2'(fired_q - written_q) + 2'(cq_cmd_valid) - 2'(entry_done);
        stale_cmd_q <= cq_cmd_valid && !cq_cmd_ready_i;
      end else begin
        if (cmd_fire) stale_cmd_q <= 1'b0;
        if (entry_done && stale_data != '0) stale_q <= stale_q - 2'd1;
      end
      if (restart_q) begin
        issued_q   <= '0;
        landed_q   <= '0;
        consumed_q <= restart_consumed;
        seen_q     <= restart_consumed;
      end else begin
        issued_q   <= issued_q + lap_t'(current_cmd);
        landed_q   <= landed_q + lap_t'(entry_done && stale_data == '0);
        consumed_q <= consumed_q + (head_write_i ? consume : '0);
        seen_q     <= consumed_q;
      end
    end
  end

  // environment: sources hold their offer until it is taken, the register file writes at most
  // every other cycle (an APB access has two phases), and software moves a head only over
  // entries fully written
  always_comb begin
    assume (size_wdata_i <= 5'(MaxSizeLog2));
    assume (sq_size_wdata_i <= 5'(MaxSizeLog2));
    assume (32'(base_write_i) + 32'(size_write_i) + 32'(head_write_i) <= 1);
    if (write_q) assume (!write);
    if (head_write_i) assume (consume <= landed_q - consumed_q);
  end

  cpl_req_t [3:0] cpl_q;
  logic     [3:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      cpl_q  <= '0;
    end else begin
      held_q <= cpl_valid_i & ~cpl_ready;
      cpl_q  <= cpl_i;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Sources; i++) begin
      if (rst_ni && held_q[i]) assume (cpl_valid_i[i] && cpl_i[i] == cpl_q[i]);
    end
  end

  // the ring never overwrites an entry that software has not consumed, and holds at most one
  // entry less than its size
  always_comb begin
    if (rst_ni && !restart_q) begin
      if (current_cmd) begin
        assert (32'(lap_t'(issued_q - consumed_q)) < 32'(mask));
        assert (cq_cmd.addr == {base_q, 4'd0} + {12'd0, 16'(issued_q) & mask, 4'd0});
        assert (cq_cmd.bytes == 17'(CplBytes));
      end
      assert (32'(lap_t'(issued_q - consumed_q)) <= 32'(mask));
    end
  end

  // the phase bit is 1 on the first lap and flips on every later one
  always_comb begin
    if (rst_ni && beat_fire) assert (cq_beat.last == second_q);
    if (rst_ni && !restart_q && current_beat) begin
      if (!second_q) assert (cq_beat.data[63] == lap_phase(landed_q, size_q));
    end
  end

  // entries are written in the order they were accepted, each once and unchanged
  cpl_t track_entry;

  assign track_entry = entry_of(track_cpl_q);

  always_comb begin
    if (rst_ni) begin
      if (entry_done) assert (accepted_q != written_q);
      if (beat_fire && track_here) begin
        if (second_q) begin
          assert (cq_beat.data == track_entry[127:64]);
        end else begin
          assert (cq_beat.data[62:0] == track_entry[62:0]);
        end
      end
    end
  end

  // descriptor reads are 1 to 8 entries, 8-byte aligned and within one 4 KiB page, which the
  // fetch dma issues as one burst. Descriptor beats are not returned here
  always_comb begin
    if (rst_ni && desc_rd_valid) begin
      assert (desc_rd.count >= 4'd1 && desc_rd.count <= 4'd8);
      assert (desc_rd.addr[2:0] == 3'b000);
      assert (10'(desc_rd.addr[11:3]) + 10'({desc_rd.count, 2'b00}) <= 10'd512);
    end
  end

  // induction strengthening: the library queues keep their pointers and flags consistent
  logic [1:0] queue_count;

  assign queue_count = 2'(dut.u_queue.count_q);

  always_comb begin
    if (rst_ni) begin
      assert (size_q <= 5'(MaxSizeLog2));
      assert (dut.u_queue.count_q <= 3'(CplDepth));
      assert (dut.u_queue.valid_q == (dut.u_queue.count_q != '0));
      if (dut.u_queue.ready_q) assert (dut.u_queue.count_q != 3'(CplDepth));
      if (dut.grant_q != '0) assert (dut.u_queue.ready_q);
      assert (dut.u_queue.write_ptr_q == dut.u_queue.read_ptr_q + queue_count);
      assert (dut.u_write_data.count_q <= 2'(WriteDepth));
      assert (dut.u_write_data.valid_q == (dut.u_write_data.count_q != '0));
      if (dut.u_write_data.ready_q) assert (dut.u_write_data.count_q != 2'(WriteDepth));
      if (dut.cmd_valid_q) assert (dut.u_write_data.ready_q);
      assert (dut.u_write_data.write_ptr_q ==
              dut.u_write_data.read_ptr_q + dut.u_write_data.count_q[0]);
      assert (32'(dut.u_write_data.count_q) + 32'(dut.cmd_valid_q) <= WriteDepth);
      assert ((dut.grant_q & (dut.grant_q - 1'b1)) == '0);
      assert ((dut.grant_q & ~cpl_valid_i) == '0);
      if (dut.grant_q != '0) assert (32'(dut.u_queue.count_q) < CplDepth);
      assert (dut.beat_sel_q == second_q);
      if (second_q) assert (cq_beat_valid);
    end
  end

  // induction strengthening: ring pointers against the counters
  logic       current_pending;
  logic [1:0] current_data;
  lap_t       loaded;

  assign current_pending = dut.cmd_valid_q && !stale_cmd_q;
  assign current_data = 2'(dut.u_write_data.count_q) - stale_data;
  assign loaded = issued_q + lap_t'(current_pending);

  always_comb begin
    if (rst_ni) begin
      assert (fired_q - written_q == order_t'(dut.u_write_data.count_q));
      assert (stale_q <= 2'd2);
      assert (stale_data <= 2'(dut.u_write_data.count_q));
      if (stale_cmd_q) begin
        assert (dut.cmd_valid_q && stale_q != '0);
        assert (stale_data == 2'(dut.u_write_data.count_q));
      end
    end
  end

  always_comb begin
    if (rst_ni && !restart_q) begin
      assert (dut.cq_mask_q == mask);
      assert (dut.cq_tail_q == (16'(loaded) & mask));
      assert (dut.cq_tail_next_q == ((dut.cq_tail_q + 16'd1) & mask));
      assert (dut.cq_head_q == (16'(seen_q) & mask));
      assert ((head_q & mask) == (16'(consumed_q) & mask));
      assert (dut.phase_q == lap_phase(loaded, size_q));
      assert (issued_q - landed_q == lap_t'(current_data));
      assert (32'(lap_t'(landed_q - seen_q)) + 32'(current_data) + 32'(current_pending) <=
              32'(mask));
      assert (lap_t'(consumed_q - seen_q) <= lap_t'(landed_q - seen_q));
      if (current_pending) begin
        assert (dut.cmd_addr_q == {base_q, 4'd0} + {12'd0, 16'(issued_q) & mask, 4'd0});
        assert (dut.cmd_cpl_q.phase == lap_phase(issued_q, size_q));
      end
      for (int unsigned j = 0; j < WriteDepth; j++) begin
        if (j >= 32'(stale_data) && j < 32'(dut.u_write_data.count_q)) begin
          assert (dut.u_write_data.storage_q[1'(dut.u_write_data.read_ptr_q + 1'(j))][63] ==
                  lap_phase(landed_q + lap_t'(j) - lap_t'(stale_data), size_q));
        end
      end
    end
  end

  // induction strengthening: the tracked completion wherever it waits
  order_t waiting;
  order_t track_ahead;
  order_t queue_ahead;

  assign waiting = order_t'(dut.u_queue.count_q) + order_t'(dut.cmd_valid_q) +
      order_t'(dut.u_write_data.count_q);
  assign track_ahead = track_index_q - written_q;
  assign queue_ahead = track_ahead - order_t'(dut.u_write_data.count_q) - order_t'(dut.cmd_valid_q);

  always_comb begin
    if (rst_ni) begin
      assert (order_t'(accepted_q - written_q) == waiting);
      if (track_valid_q) begin
        assert (track_ahead < waiting);
        if (32'(track_ahead) < 32'(dut.u_write_data.count_q)) begin
          assert (same_entry(
              dut.u_write_data.storage_q[1'(dut.u_write_data.read_ptr_q+1'(track_ahead))],
              track_cpl_q
          ));
        end else if (dut.cmd_valid_q && 32'(track_ahead) == 32'(dut.u_write_data.count_q)) begin
          assert (same_entry(dut.cmd_cpl_q, track_cpl_q));
        end else begin
          assert (dut.u_queue.storage_q[2'(dut.u_queue.read_ptr_q+2'(queue_ahead))] == track_cpl_q);
        end
      end
    end
  end

  // reachability
  logic busy_q;
  logic cut_q = 1'b0;
  logic moved_q;

  always_ff @(posedge clk_i) begin
    busy_q <= accepted_q != '0;
    if (!first_cycle && !rst_ni && busy_q) cut_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
    end else if (restart_q && written_q != '0) begin
      moved_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && !restart_q) begin
      cover (cmd_fire && size_q == 5'(MaxSizeLog2) && 32'(lap_t'(issued_q - consumed_q)) ==
             32'(mask) - 1);
      cover (dut.queue_valid && !dut.room && size_q == 5'(MaxSizeLog2));
      cover (beat_fire && !second_q && !cq_beat.data[63]);
      cover (beat_fire && !second_q && cq_beat.data[63] && landed_q >= lap_t'(2) * lap_t'(mask + 1)
             && size_q != '0);
      cover (entry_done && track_here && track_index_q != '0);
      cover (entry_done && moved_q && lap_phase(landed_q, size_q) == 1'b0);
      cover (entry_done && cut_q && track_here);
      cover (head_write_i && head_wdata_i[15] && consume != '0);
      cover (cmd_fire && size_q == 5'd1);
`ifndef RING_MOVE_RULE
      // entries held across a move, which the rule rules out
      cover (entry_done && stale_data != '0);
      cover (current_cmd && stale_q != '0);
`endif
    end
  end

  // The register file moves a ring only while it is disabled and holds nothing of that ring, so
  // no entry is loaded for the old ring after a move. Here the rule is assumed for the cycle of
  // the write alone, which the register file's quiet time only narrows.
`ifdef RING_MOVE_RULE
  // A completion is in flight until the write port answers its entry, which it does only for an
  // entry fully written.
  always_comb begin
    if (base_write_i || size_write_i) assume (cpl_idle && !enable_i);
    if (sq_base_write_i || sq_size_write_i) assume (desc_idle && !enable_i);
    if (rst_ni && cq_rsp_valid_i) assume (owed_q != '0);
  end

  always_comb begin
    if (rst_ni) begin
      assert (stale_q == '0 && !stale_cmd_q);
      if (restart_q) begin
        assert (!dut.cmd_valid_q && dut.u_write_data.count_q == '0);
        assert (dut.u_queue.count_q == '0 && dut.grant_q == '0);
        assert (owed_q == '0);
      end
      if (sq_restart_q) begin
        assert (!dut.req_valid_q && dut.track_count == '0 && dut.used_q == '0);
      end
      if (cpl_idle) begin
        assert (!dut.cmd_valid_q && dut.u_write_data.count_q == '0);
        assert (dut.u_queue.count_q == '0 && dut.grant_q == '0);
        assert (owed_q == '0);
      end
    end
  end

  // induction strengthening: the answer count against the entries written
  always_comb begin
    if (rst_ni) begin
      assert (5'(dut.unanswered_q) == owed_q);
      assert (32'(owed_q) + 32'(dut.u_write_data.count_q) + 32'(dut.cmd_valid_q) <= AnswerDepth);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (restart_q && written_q != '0 && cpl_valid_i != '0);
      if (!restart_q) cover (entry_done && moved_q && landed_q == lap_t'(1));
      cover ((base_write_i || size_write_i) && answer_q && written_q != '0);
      cover (cq_rsp_valid_i && owed_q == 5'd2);
    end
  end
`endif

  // a read cut at a page end inside the ring
  logic [16:0] read_end;

  assign read_end = 17'((desc_rd.addr - {sq_base_q, 5'd0}) >> 5) + 17'(desc_rd.count);

  always_comb begin
    if (rst_ni && !sq_restart_q && desc_rd_valid && desc_rd_ready_i) begin
      cover (8'(desc_rd.addr[11:5]) + 8'(desc_rd.count) == 8'd128
             && read_end < (17'd1 << sq_size_q));
    end
  end

endmodule
