module rfdr_space_mgr_formal
  import rfdr_pkg::*;
#(
    parameter int unsigned Lanes = 1,
    parameter int unsigned LogBlocks = 20,
    parameter bit WrapCase = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       mode_set_i,
    input mode_t                      mode_new_i,
    input logic                       loc_take_i,
    input logic        [MaxLanes-1:0] erase_ready_i,
    input logic        [MaxLanes-1:0] erase_done_valid_i,
    input erase_done_t [MaxLanes-1:0] erase_done_i,
    input logic        [MaxLanes-1:0] map_req_valid_i,
    input map_req_t    [MaxLanes-1:0] map_req_i,
    input logic        [MaxLanes-1:0] spare_req_valid_i,
    input map_req_t    [MaxLanes-1:0] spare_req_i,
    input logic                       head_wr_i,
    input head_t                      head_wdata_i,
    input logic                       ckpt_wr_i,
    input ckpt_t                      ckpt_wdata_i,
    input logic                       bbt_wr_i,
    input logic        [         1:0] bbt_lane_i,
    input logic        [         3:0] bbt_index_i,
    input bbt_entry_t                 bbt_wdata_i,
    input logic                       gen_request_i,
    input logic                       lsn_jump_i
);

  // log blocks of 2 pages, 2 spares and 2 table entries per lane
  localparam rfdr_cfg_t FormalCfg = '{
      Lanes: Lanes,
      PagesPerBlock: 32'd2,
      BlocksPerLane: LogBlocks + 2,
      SpareBlocks: 32'd2,
      BbtEntries: 32'd2,
      StagingLines: 32'd2048,
      BurstsInFlight: 32'd8,
      BarrierSlots: 32'd16,
      AddrWidth: 32'd32
  };
  localparam int unsigned Entries = FormalCfg.BbtEntries;
  localparam block_t LastLogBlock = block_t'(LogBlocks - 1);
  localparam page_t LastPage = page_t'(FormalCfg.PagesPerBlock - 1);
  localparam int unsigned BlockKib = FormalCfg.PagesPerBlock * PageBytes / 1024;
  localparam int unsigned BlockBits = $clog2(LogBlocks);

  logic                                                  loc_valid;
  stripe_loc_t                                           loc;
  logic        [MaxLanes-1:0]                            erase_valid;
  block_t      [MaxLanes-1:0]                            erase_block;
  logic        [MaxLanes-1:0]                            map_rsp_valid;
  block_t      [MaxLanes-1:0]                            map_rsp_block;
  logic        [MaxLanes-1:0]                            spare_rsp_valid;
  spare_rsp_t  [MaxLanes-1:0]                            spare_rsp;
  logic        [MaxLanes-1:0][FormalCfg.SpareBlocks-1:0] spare_used;
  head_t                                                 head;
  ckpt_t                                                 ckpt;
  logic                                                  ckpt_refused;
  bbt_entry_t                                            bbt_rdata;
  logic                                                  bad_block;
  logic                                                  log_full;
  logic                                                  erase_fault;
  logic                                                  mode_busy;
  logic                                                  gen_open;
  logic                                                  gen_used;
  logic                                                  idle;
  logic                                                  idle_q;

  rfdr_space_mgr #(
      .Cfg(FormalCfg)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            ('0),
      .mode_set_i        (mode_set_i),
      .mode_new_i        (mode_new_i),
      .loc_valid_o       (loc_valid),
      .loc_o             (loc),
      .loc_take_i        (loc_take_i),
      .erase_valid_o     (erase_valid),
      .erase_ready_i     (erase_ready_i),
      .erase_block_o     (erase_block),
      .erase_done_valid_i(erase_done_valid_i),
      .erase_done_i      (erase_done_i),
      .map_req_valid_i   (map_req_valid_i),
      .map_req_i         (map_req_i),
      .map_rsp_valid_o   (map_rsp_valid),
      .map_rsp_block_o   (map_rsp_block),
      .spare_req_valid_i (spare_req_valid_i),
      .spare_req_i       (spare_req_i),
      .spare_rsp_valid_o (spare_rsp_valid),
      .spare_rsp_o       (spare_rsp),
      .spare_used_o      (spare_used),
      .head_o            (head),
      .head_wr_i         (head_wr_i),
      .head_wdata_i      (head_wdata_i),
      .ckpt_o            (ckpt),
      .ckpt_wr_i         (ckpt_wr_i),
      .ckpt_wdata_i      (ckpt_wdata_i),
      .ckpt_refused_o    (ckpt_refused),
      .bbt_wr_i          (bbt_wr_i),
      .bbt_lane_i        (bbt_lane_i),
      .bbt_index_i       (bbt_index_i),
      .bbt_wdata_i       (bbt_wdata_i),
      .bbt_rdata_o       (bbt_rdata),
      .bad_block_o       (bad_block),
      .log_full_o        (log_full),
      .erase_fault_o     (erase_fault),
      .mode_busy_o       (mode_busy),
      .gen_request_i     (gen_request_i),
      .gen_open_o        (gen_open),
      .lsn_jump_i        (lsn_jump_i),
      .gen_used_o        (gen_used),
      .idle_o            (idle)
  );

  rfdr_space_mgr_check #(
      .Cfg(FormalCfg)
  ) check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_set_i        (mode_set_i),
      .mode_new_i        (mode_new_i),
      .loc_valid_i       (loc_valid),
      .loc_i             (loc),
      .loc_take_i        (loc_take_i),
      .erase_valid_i     (erase_valid),
      .erase_block_i     (erase_block),
      .erase_done_valid_i(erase_done_valid_i),
      .erase_done_i      (erase_done_i),
      .map_req_valid_i   (map_req_valid_i),
      .map_req_i         (map_req_i),
      .map_rsp_valid_i   (map_rsp_valid),
      .map_rsp_block_i   (map_rsp_block),
      .head_i            (head),
      .head_wr_i         (head_wr_i),
      .head_wdata_i      (head_wdata_i),
      .ckpt_i            (ckpt),
      .ckpt_wr_i         (ckpt_wr_i),
      .ckpt_refused_i    (ckpt_refused),
      .step_start_i      (dut.step_start),
      .open_start_i      (dut.open_start),
      .erase_ptr_i       (dut.erase_ptr_q),
      .table_i           (dut.table_q)
  );

  // reset in the first cycle, and again at any later cycle
  logic initial_q = 1'b1;
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
    if (!initial_q && !rst_ni) reset_seen_q <= 1'b1;
  end

  always_comb begin
    if (initial_q) assume (!rst_ni);
  end

  // lane engines: one erase in flight per lane, abandoned at reset
  logic   [MaxLanes-1:0] erase_busy_q;
  logic   [MaxLanes-1:0] map_req_q;
  logic   [MaxLanes-1:0] spare_req_q;
  block_t [MaxLanes-1:0] spare_block_q;
  logic                  register_write_q;
  logic                  head_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_busy_q     <= '0;
      map_req_q        <= '0;
      spare_req_q      <= '0;
      spare_block_q    <= '0;
      register_write_q <= 1'b0;
      head_wr_q        <= 1'b0;
    end else begin
      for (int unsigned lane = 0; lane < MaxLanes; lane++) begin
        if (erase_valid[lane] && erase_ready_i[lane]) begin
          erase_busy_q[lane] <= 1'b1;
        end else if (erase_done_valid_i[lane]) begin
          erase_busy_q[lane] <= 1'b0;
        end
      end
      map_req_q   <= map_req_valid_i;
      spare_req_q <= spare_req_valid_i;
      for (int unsigned lane = 0; lane < MaxLanes; lane++)
      spare_block_q[lane] <= spare_req_i[lane].block;
      register_write_q <= head_wr_i || ckpt_wr_i || bbt_wr_i || lsn_jump_i;
      head_wr_q        <= head_wr_i;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < MaxLanes; lane++) begin
      if (erase_done_valid_i[lane])
        assume (erase_busy_q[lane] && !(erase_valid[lane] && erase_ready_i[lane]));
      if (map_req_valid_i[lane]) begin
        assume (lane < Lanes && !map_req_q[lane]);
        assume (map_req_i[lane].block <= LastLogBlock && map_req_i[lane].page <= LastPage);
      end
      // A program fails only on a page of the log that it programmed, and the checkpoint does not
      // pass that page while it is reprogrammed.
      if (spare_req_q[lane]) assume (check.live_now[spare_block_q[lane]]);
      if (spare_req_valid_i[lane]) begin
        assume (lane < Lanes);
        assume (spare_req_i[lane].block <= LastLogBlock && spare_req_i[lane].page <= LastPage);
        assume (check.live_now[spare_req_i[lane].block]);
        assume (check.dirty_q[lane][spare_req_i[lane].block][spare_req_i[lane].page]);
      end
    end

    // stripe writer
    if (loc_take_i) assume (loc_valid && !head_wr_i && !head_wr_q && !mode_set_i);
    if (mode_set_i || head_wr_i || bbt_wr_i) assume (!check.take_q);

    // Register writes come from separate APB transfers. A new NEXT_LSN has no other condition,
    // because in media fault the register file accepts it whatever the manager is doing.
    assume (32'(head_wr_i) + 32'(ckpt_wr_i) + 32'(bbt_wr_i) + 32'(lsn_jump_i) <= 1);
    if (head_wr_i || ckpt_wr_i || bbt_wr_i || lsn_jump_i) assume (!register_write_q);

    // In media fault a mode command comes whatever the manager is doing, but never while an
    // earlier placement holds mode_busy, because the sequencer completes a mode command only once
    // it has fallen and asks for a generation for waiting records only outside media fault.
    if (mode_set_i) begin
      assume (idle || !mode_busy);
      assume (mode_new_i.lanes >= 3'd1 && 32'(mode_new_i.lanes) <= Lanes);
      assume (mode_new_i.segment_kib == 16'(BlockKib) || mode_new_i.segment_kib == 16'(2 * BlockKib)
              || mode_new_i.segment_kib == 16'(4 * BlockKib));
    end
    // the register file judges a head write on the idle flag of its setup phase
    if (head_wr_i) assume (idle_q);
    if (gen_request_i) begin
      assume (mode_new_i.lanes >= 3'd1 && 32'(mode_new_i.lanes) <= Lanes);
      assume (mode_new_i.segment_kib == 16'(BlockKib) || mode_new_i.segment_kib == 16'(2 * BlockKib)
              || mode_new_i.segment_kib == 16'(4 * BlockKib));
    end

    // Firmware loads well-formed table entries. The register file judges a table write on the
    // idle flag of its setup phase and pulses it a cycle later, so the flag may be low by then.
    if (bbt_wr_i) begin
      assume (idle_q);
      assume (32'(bbt_lane_i) < Lanes && 32'(bbt_index_i) < Entries);
      if (bbt_wdata_i.valid) begin
        assume (bbt_wdata_i.logical <= LastLogBlock && bbt_wdata_i.first_page <= LastPage);
        assume (bbt_wdata_i.spare > LastLogBlock
                && 32'(bbt_wdata_i.spare) < FormalCfg.BlocksPerLane);
      end
    end
  end

  // The wrap task looks for its case in a run without faults, resets after the first or table
  // traffic, with the lanes always ready and the stripe writer taking every location.
  if (WrapCase) begin : g_wrap_run
    always_comb begin
      if (!initial_q) assume (rst_ni);
      assume (!bbt_wr_i && map_req_valid_i == '0 && spare_req_valid_i == '0);
      assume (erase_ready_i[0] && !erase_done_i[0].fail);
      if (erase_busy_q[0]) assume (erase_done_valid_i[0]);
      if (loc_valid && !head_wr_q) assume (loc_take_i);
      if (mode_set_i) assume (mode_new_i.segment_kib == 16'(BlockKib));
    end
  end

  // a generation opened for waiting records, without a mode command
  logic opened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q <= 1'b0;
    end else if (mode_set_i) begin
      opened_q <= 1'b0;
    end else if (dut.open_start) begin
      opened_q <= 1'b1;
    end
  end

  // reachability of the properties' antecedents
  always_comb begin
    if (rst_ni) begin
      cover (dut.step_start && check.live_now != '0);
      cover (erase_valid[0] && !check.erase_valid_q[0] && erase_block[0] > LastLogBlock);
      cover (map_rsp_valid[0] && map_rsp_block[0] > LastLogBlock);
      cover (loc_take_i && reset_seen_q);
      cover (loc_take_i && loc.gen_start && loc.epoch != '0);
      cover (check.ckpt_to_head && check.live_q != '0);
      cover (log_full && !dut.mode_blocked && check.live_now != '0);
      cover (loc_take_i && loc.gen_start && opened_q);
      cover (lsn_jump_i && gen_used && dut.step_active_q);
      cover (lsn_jump_i && mode_busy && !idle_q);
      cover (mode_set_i && dut.step_active_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (gen_open == dut.gen_active_q);
      if (gen_used) assert (gen_open && !loc.gen_start);
    end
  end

  // The register file accepts table and head writes on an idle flag of the same cycle, so no
  // erase step, conversion or allocation may start then or in the next cycle.
  logic idle_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
      idle_before_q <= 1'b0;
    end else begin
      idle_q <= idle;
      idle_before_q <= idle_q;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (idle) assert (!dut.step_start && dut.alloc == '0 && dut.spare_pending_q == '0);
      if (idle_q || idle_before_q) assert (!dut.step_start);
      cover (idle_q && !idle && ckpt_wr_i);
    end
  end

  // a table write meets no allocation or conversion of its lane from its setup phase on
  logic [Lanes-1:0] change;
  logic [Lanes-1:0] change_q;
  logic [Lanes-1:0] change_before_q;

  assign change = (dut.alloc & dut.alloc_ok) | dut.convert;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q        <= '0;
      change_before_q <= '0;
    end else begin
      change_q        <= change;
      change_before_q <= change_q;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (dut.bbt_wr_lane_q[lane]) begin
          assert (!change[lane] && !change_q[lane] && !change_before_q[lane]);
        end
      end
      cover (bbt_wr_i && !idle);
    end
  end

  // an allocation takes the lowest spare that no valid entry of the lane holds
  block_t [MaxLanes-1:0] lowest_free;
  logic   [MaxLanes-1:0] pool_free;

  always_comb begin
    lowest_free = '0;
    pool_free   = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int j = FormalCfg.SpareBlocks - 1; j >= 0; j--) begin
        logic held;
        held = 1'b0;
        for (int unsigned i = 0; i < Entries; i++) begin
          if (dut.table_q[lane][i].valid
              && dut.table_q[lane][i].spare == block_t'(LogBlocks + j)) begin
            held = 1'b1;
          end
        end
        if (!held) begin
          lowest_free[lane] = block_t'(LogBlocks + j);
          pool_free[lane]   = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (dut.alloc[lane] && dut.alloc_ok[lane]) begin
          assert (pool_free[lane] && dut.alloc_spare[lane] == lowest_free[lane]);
        end
        if (dut.alloc[lane] && !dut.alloc_ok[lane]) begin
          assert (!pool_free[lane] || dut.table_q[lane][Entries-1].valid);
        end
      end
      cover (dut.spare_wait[0] && dut.spare_list_stale_q[0]);
    end
  end

  // a ring of 17 blocks reaches a wrap and the checkpoint's segment within the cover depth
  if (LogBlocks < 20) begin : g_short_ring
    always_comb begin
      if (rst_ni) begin
        cover (loc_take_i && 32'(check.ahead_now) + 32'(check.ckpt_offset) == LogBlocks - 1);
        cover (loc_take_i && loc.block == LastLogBlock && loc.page == LastPage);
        cover (check.take_q && check.take_wrap_q && head.epoch == check.take_epoch_q + 16'd1);
      end
    end
  end

`ifndef BOUNDED
  // induction strengthening, with the state encodings of the design
  localparam logic [2:0] ModeIdle = 3'd0;
  localparam logic [2:0] ModeDrain = 3'd1;
  localparam logic [2:0] ModePlace = 3'd2;
  localparam logic [2:0] ModeArm = 3'd4;
  localparam logic [1:0] LaneIdle = 2'd0;
  localparam logic [1:0] LaneRequest = 2'd1;
  localparam logic [1:0] LaneWait = 2'd2;

  function automatic int unsigned distance(input block_t a, input block_t b);
    return (b >= a) ? 32'(b - a) : 32'(b) + LogBlocks - 32'(a);
  endfunction

  function automatic logic [Entries-1:0] spare_slots(input bbt_entry_t entries[Entries]);
    logic [Entries-1:0] slots;
    slots = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (entries[i].valid) slots[entries[i].spare-LogBlocks] = 1'b1;
    end
    return slots;
  endfunction

  block_t      head_block;
  page_t       head_page;
  block_t      ckpt_block;
  int unsigned ahead;
  int unsigned ready;
  int unsigned ckpt_offset;
  int unsigned head_offset;
  int unsigned segment;
  int unsigned erased_ahead;

  assign head_block   = dut.head_q.block;
  assign head_page    = dut.head_q.page;
  assign ckpt_block   = dut.ckpt.block;
  assign ahead        = 32'(check.ahead_now);
  assign ready        = 32'(dut.ready_q);
  assign ckpt_offset  = 32'(ckpt_block & dut.seg_mask);
  assign head_offset  = 32'(head_block & dut.seg_mask);
  assign segment      = 32'(dut.seg_mask) + 1;
  assign erased_ahead = head_offset + ready;

  always_comb begin
    if (rst_ni) begin
      assert (head_block <= LastLogBlock && head_page <= LastPage);
      assert (ckpt_block <= LastLogBlock && dut.erase_ptr_q <= LastLogBlock);
      assert (dut.cand_q <= LastLogBlock && (dut.cand_q & 16'hf) == '0);
      assert (dut.seg_log2_q <= 4'd2);
      assert (dut.todo_q <= 2'd2 && ready <= LogBlocks);
      assert (dut.mode_state_q <= ModeArm);
      if (!dut.gen_active_q) assert (dut.todo_q == '0);
      if (dut.gen_active_q) assert (dut.mode_state_q == ModeIdle);
      if (dut.mode_state_q > ModeDrain) assert (!dut.step_active_q);
      if (dut.mode_state_q > ModePlace) begin
        assert (dut.cand_q == ((head_page == '0 && (head_block & 16'hf) == '0) ? head_block
            : dut.next_segment(head_block, 16'hf)));
      end
      assert (dut.loc_valid_q == (dut.gen_active_q && dut.mode_state_q == ModeIdle && ready != 0));
      assert (32'(head_block) + ready == 32'(dut.erase_ptr_q)
              || 32'(head_block) + ready == 32'(dut.erase_ptr_q) + LogBlocks);
      if (dut.gen_active_q && ready == 0) assert (head_page == '0);
      if (!dut.refused_stale_q) assert (dut.refused_q == dut.refused);
      assert (dut.head_write_q == check.head_landing_q);
      assert (check.lanes_q >= 3'd1 && 32'(check.lanes_q) <= Lanes);
      assert (check.mode_epoch_q == dut.epoch_new_q);
      if (dut.gen_first_q) assert (dut.gen_active_q && dut.head_q.epoch == dut.epoch_new_q);
      if (dut.step_active_q) assert (check.step_block_q == dut.erase_ptr_q);

      // lanes
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        assert (dut.lane_active_q[lane] == (3'(lane) < check.lanes_q));
        assert (erase_busy_q[lane] == (dut.lane_state_q[lane] == LaneWait));
        assert (dut.erase_valid_q[lane] == (dut.lane_state_q[lane] == LaneRequest));
        // a mode command in media fault can leave out a lane that is still erasing
        if (!dut.step_active_q) assert (dut.lane_state_q[lane] == LaneIdle);
        if (dut.erase_fresh_q[lane]) begin
          assert (dut.erase_match_q[lane] == dut.erase_match[lane]);
          assert (dut.erase_phys_q[lane] == dut.erase_block[lane]);
          assert (dut.erase_hit_q[lane] == dut.erase_hit[lane]);
          assert (dut.erase_hit_index_q[lane] == dut.erase_index[lane]);
          assert (dut.erase_partial_q[lane] == dut.erase_partial[lane]);
        end
        assert (dut.spare_used_q[lane] == spare_slots(dut.table_q[lane]));
        assert (dut.bbt_wr_lane_q[lane] == (dut.bbt_wr_q && 32'(dut.bbt_lane_q) == lane));
        if (dut.spare_pending_q[lane]) begin
          assert (dut.spare_req_q[lane].block <= LastLogBlock);
          assert (dut.spare_req_q[lane].page <= LastPage);
        end
        for (int unsigned i = 0; i < Entries; i++) begin
          if (dut.table_q[lane][i].valid) begin
            assert (dut.table_q[lane][i].logical <= LastLogBlock);
            assert (dut.table_q[lane][i].first_page <= LastPage);
            assert (dut.table_q[lane][i].spare > LastLogBlock);
            assert (32'(dut.table_q[lane][i].spare) < FormalCfg.BlocksPerLane);
          end
        end
      end
      for (int unsigned lane = Lanes; lane < MaxLanes; lane++) assert (!erase_busy_q[lane]);

      // head and checkpoint, a lap apart when they meet again
      if (!dut.head_write_q) begin
        assert (ahead <= LogBlocks);
        assert (32'(ckpt_block) + ahead == 32'(head_block)
                || 32'(ckpt_block) + ahead == 32'(head_block) + LogBlocks);
        assert (dut.ckpt_current == (ahead == 0));

        // the erase-ahead stays short of the checkpoint's segment one lap on
        if (dut.gen_active_q) begin
          assert (ahead + ready + ckpt_offset <= LogBlocks);
          if (dut.step_active_q) assert (ahead + ready + ckpt_offset < LogBlocks);
          assert (erased_ahead <= 2 * segment);
          assert (32'(dut.todo_q) == (2 * segment - erased_ahead + segment - 1) >> dut.seg_log2_q);
        end
        if (dut.mode_state_q == ModeArm) begin
          assert (ahead + distance(head_block, dut.cand_q) + ckpt_offset < LogBlocks);
        end

        // log lies between the checkpoint and the head
        for (int unsigned b = 0; b < LogBlocks; b++) begin
          if (check.live_now[b]) begin
            assert (distance(ckpt_block, block_t'(b)) < ahead ||
                    (block_t'(b) == head_block && head_page != '0));
          end
        end

        // a lane that has finished its part of a step has erased the block
        if (dut.gen_active_q && dut.step_active_q) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            if (dut.lane_active_q[lane] && dut.lane_state_q[lane] == LaneIdle) begin
              assert (check.dirty_q[lane][BlockBits'(dut.erase_ptr_q)] == '0);
            end
          end
        end

        // pages from the head to the erase pointer are erased on every active lane
        if (dut.gen_active_q) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            for (int unsigned b = 0; b < LogBlocks; b++) begin
              for (int unsigned p = 0; p < FormalCfg.PagesPerBlock; p++) begin
                if (dut.lane_active_q[lane] && distance(
                        head_block, block_t'(b)
                    ) < ready && (block_t'(b) != head_block || page_t'(p) >= head_page)) begin
                  assert (!check.dirty_q[lane][b][p]);
                end
              end
            end
          end
        end
      end
    end
  end

`endif

endmodule
