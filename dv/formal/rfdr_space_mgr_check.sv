module rfdr_space_mgr_check
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       mode_set_i,
    input mode_t                      mode_new_i,
    input logic                       loc_valid_i,
    input stripe_loc_t                loc_i,
    input logic                       loc_take_i,
    input logic                       stripe_done_i,
    input logic                       media_fault_i,
    input logic                       erase_fault_i,
    input logic        [MaxLanes-1:0] erase_valid_i,
    input block_t      [MaxLanes-1:0] erase_block_i,
    input logic        [MaxLanes-1:0] erase_done_valid_i,
    input erase_done_t [MaxLanes-1:0] erase_done_i,
    input logic        [MaxLanes-1:0] map_req_valid_i,
    input map_req_t    [MaxLanes-1:0] map_req_i,
    input logic        [MaxLanes-1:0] map_rsp_valid_i,
    input block_t      [MaxLanes-1:0] map_rsp_block_i,
    input head_t                      head_i,
    input logic                       head_wr_i,
    input head_t                      head_wdata_i,
    input ckpt_t                      ckpt_i,
    input logic                       ckpt_wr_i,
    input logic                       ckpt_refused_i,
    input logic                       step_start_i,
    input logic                       open_start_i,
    input block_t                     erase_ptr_i,
    input bbt_entry_t                 table_i           [Cfg.Lanes][Cfg.BbtEntries]
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Entries = Cfg.BbtEntries;
  localparam int unsigned Pages = Cfg.PagesPerBlock;
  localparam int unsigned LogBlocks = Cfg.BlocksPerLane - Cfg.SpareBlocks;
  localparam block_t LastLogBlock = block_t'(LogBlocks - 1);
  localparam page_t LastPage = page_t'(Pages - 1);
  localparam int unsigned BlockBits = $clog2(LogBlocks);
  localparam int unsigned PageBits = $clog2(Pages);

  // forward ring distance from a to b, both log blocks
  function automatic block_t distance(input block_t a, input block_t b);
    return (b >= a) ? b - a : b + block_t'(LogBlocks) - a;
  endfunction

  logic                                                 take;
  logic                                                 late_take;
  logic                                                 offer_q;
  logic                                                 offer_start_q;
  logic                                                 take_start;
  logic                                                 erase_fault_q;
  logic       [    Lanes-1:0]                           active;
  logic       [          2:0]                           lanes_q;
  epoch_t                                               mode_epoch_q;

  // pages programmed since their block was last erased, per lane, all of them after reset
  logic       [    Lanes-1:0][LogBlocks-1:0][Pages-1:0] dirty_q;
  block_t                                               step_block_q;

  // blocks that hold log between the checkpoint and the head
  logic       [LogBlocks-1:0]                           live_q;
  logic       [LogBlocks-1:0]                           live_now;

  // blocks from the checkpoint block to the head block, a full lap when they meet again
  block_t                                               ahead_q;
  block_t                                               ahead_now;
  block_t                                               ckpt_offset;
  head_t                                                head_prev_q;
  block_t                                               ckpt_prev_q;
  logic                                                 head_landing_q;
  logic                                                 ckpt_wr_q;
  logic                                                 ckpt_to_head;

  // epoch across takes
  logic                                                 take_q;
  epoch_t                                               take_epoch_q;
  logic                                                 take_wrap_q;

  // from the take of a generation's first stripe until a stripe is programmed on every lane, a
  // media fault returns the head to page 0 of the stripe's block
  logic                                                 first_open_q;
  head_t                                                return_head_q;
  logic                                                 fault_q;
  logic                                                 fault_rise;
  logic                                                 head_return;
  logic                                                 returned_q;
  logic                                                 fault_rise_q;
  logic                                                 return_q;

  // bad-block table as each lookup saw it
  logic       [    Lanes-1:0]                           erase_valid_q;
  page_t      [    Lanes-1:0]                           map_page_q;
  page_t      [    Lanes-1:0]                           lookup_page_q;
  bbt_entry_t                                           lookup_table_q [Lanes][Entries];
  logic       [    Lanes-1:0]                           erase_retired;
  logic       [    Lanes-1:0]                           map_retired;

  // a take in the cycle after an erase fault is of the offer that stood in the fault's cycle
  assign late_take = loc_take_i && erase_fault_i && !erase_fault_q && offer_q;
  assign take = loc_take_i && (loc_valid_i || late_take);
  // the erase fault has cleared the generation start of a late take's offer
  assign take_start = take && (late_take ? offer_start_q : loc_i.gen_start);
  assign fault_rise = media_fault_i && !fault_q;
  assign head_return = fault_rise && first_open_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) active[lane] = 3'(lane) < lanes_q;
  end

  // a checkpoint written for the block the head showed frees everything behind the head
  assign ckpt_to_head = ckpt_wr_q && !ckpt_refused_i && (ckpt_i.block == head_prev_q.block);

  // a head write defines the log anew, and a checkpoint move frees the blocks it passes
  always_comb begin
    live_now = live_q;
    if (head_landing_q) begin
      for (int unsigned b = 0; b < LogBlocks; b++) begin
        live_now[b] = (distance(ckpt_i.block, block_t'(b)) < distance(ckpt_i.block, head_i.block))
            || ((block_t'(b) == head_i.block) && (head_i.page != '0));
      end
    end else if (ckpt_to_head) begin
      for (int unsigned b = 0; b < LogBlocks; b++) begin
        live_now[b] = live_q[b] && ((distance(ckpt_i.block, block_t'(b)) < ahead_now) ||
                                    ((block_t'(b) == head_i.block) && (head_i.page != '0)));
      end
    end else if (ckpt_i.block != ckpt_prev_q) begin
      for (int unsigned b = 0; b < LogBlocks; b++) begin
        if (distance(ckpt_prev_q, block_t'(b)) < distance(ckpt_prev_q, ckpt_i.block)) begin
          live_now[b] = 1'b0;
        end
      end
    end
    // the failed first stripe leaves nothing live in its block
    if (head_return) live_now[BlockBits'(return_head_q.block)] = 1'b0;
  end

  assign ahead_now = head_landing_q ? distance(
      ckpt_i.block, head_i.block
  ) : ckpt_to_head ? distance(
      head_prev_q.block, head_i.block
  ) : ahead_q + distance(
      head_prev_q.block, head_i.block
  ) - distance(
      ckpt_prev_q, ckpt_i.block
  );
  assign ckpt_offset = ckpt_i.block & ~(block_t'('1) << loc_i.seg_log2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q        <= 3'd1;
      mode_epoch_q   <= '0;
      dirty_q        <= '1;
      step_block_q   <= '0;
      live_q         <= '0;
      ahead_q        <= '0;
      head_prev_q    <= '0;
      ckpt_prev_q    <= '0;
      head_landing_q <= 1'b0;
      ckpt_wr_q      <= 1'b0;
      take_q         <= 1'b0;
      take_epoch_q   <= '0;
      take_wrap_q    <= 1'b0;
      erase_valid_q  <= '0;
      map_page_q     <= '0;
      lookup_page_q  <= '0;
      first_open_q   <= 1'b0;
      return_head_q  <= '0;
      fault_q        <= 1'b0;
      returned_q     <= 1'b0;
      fault_rise_q   <= 1'b0;
      return_q       <= 1'b0;
      offer_q        <= 1'b0;
      offer_start_q  <= 1'b0;
      erase_fault_q  <= 1'b0;
    end else begin
      if (mode_set_i) begin
        lanes_q      <= mode_new_i.lanes;
        mode_epoch_q <= mode_new_i.epoch;
      end else if (open_start_i) begin
        lanes_q      <= mode_new_i.lanes;
        mode_epoch_q <= mode_new_i.epoch;
      end
      if (step_start_i) step_block_q <= erase_ptr_i;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (erase_done_valid_i[lane] && !erase_done_i[lane].fail && (32'(step_block_q) < LogBlocks)) begin
          dirty_q[lane][BlockBits'(step_block_q)] <= '0;
        end
        if (take && active[lane])
          dirty_q[lane][BlockBits'(loc_i.block)][PageBits'(loc_i.page)] <= 1'b1;
        erase_valid_q[lane] <= erase_valid_i[lane];
        if (map_req_valid_i[lane]) map_page_q[lane] <= map_req_i[lane].page;
        lookup_page_q[lane] <= map_page_q[lane];
      end
      live_q <= live_now;
      if (take) live_q[BlockBits'(loc_i.block)] <= 1'b1;
      ahead_q <= ahead_now;
      head_prev_q <= head_i;
      ckpt_prev_q <= ckpt_i.block;
      head_landing_q <= head_wr_i && (head_wdata_i.block <= LastLogBlock)
          && (head_wdata_i.page <= LastPage);
      ckpt_wr_q <= ckpt_wr_i;
      take_q <= take;
      take_epoch_q <= loc_i.epoch;
      take_wrap_q <= (loc_i.block == LastLogBlock) && (loc_i.page == LastPage);

      offer_q <= loc_valid_i && !loc_take_i;
      offer_start_q <= loc_i.gen_start;
      erase_fault_q <= erase_fault_i;
      fault_q <= media_fault_i;
      fault_rise_q <= fault_rise;
      return_q <= head_return;
      if (take_start) begin
        first_open_q  <= 1'b1;
        return_head_q <= '{block: loc_i.block, page: '0, epoch: loc_i.epoch};
      end else if (stripe_done_i || head_return || head_landing_q || mode_set_i) begin
        first_open_q <= 1'b0;
      end
      if (head_return) begin
        returned_q <= 1'b1;
      end else if (mode_set_i || open_start_i || head_landing_q) begin
        returned_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_table_q <= table_i;
  end

  // A block is retired by an entry that names it as the logical block, and a spare by a later
  // entry of the same logical block with another spare. A lookup is retired from the later
  // entry's first page on.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      erase_retired[lane] = 1'b0;
      map_retired[lane]   = 1'b0;
      for (int unsigned i = 0; i < Entries; i++) begin
        if (table_i[lane][i].valid && (table_i[lane][i].logical == erase_block_i[lane])) begin
          erase_retired[lane] = 1'b1;
        end
        if (lookup_table_q[lane][i].valid
            && (lookup_table_q[lane][i].logical == map_rsp_block_i[lane])
            && (lookup_table_q[lane][i].first_page <= lookup_page_q[lane])) begin
          map_retired[lane] = 1'b1;
        end
        for (int unsigned j = i + 1; j < Entries; j++) begin
          if (table_i[lane][i].valid && table_i[lane][j].valid
              && (table_i[lane][i].spare == erase_block_i[lane])
              && (table_i[lane][j].logical == table_i[lane][i].logical)
              && (table_i[lane][j].spare != erase_block_i[lane])) begin
            erase_retired[lane] = 1'b1;
          end
          if (lookup_table_q[lane][i].valid && lookup_table_q[lane][j].valid
              && (lookup_table_q[lane][i].spare == map_rsp_block_i[lane])
              && (lookup_table_q[lane][j].logical == lookup_table_q[lane][i].logical)
              && (lookup_table_q[lane][j].spare != map_rsp_block_i[lane])
              && (lookup_table_q[lane][j].first_page <= lookup_page_q[lane])) begin
            map_retired[lane] = 1'b1;
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (step_start_i) assert (!live_now[BlockBits'(erase_ptr_i)]);
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (take && active[lane])
          assert (!dirty_q[lane][BlockBits'(loc_i.block)][PageBits'(loc_i.page)]);
        if (erase_valid_i[lane] && !erase_valid_q[lane]) assert (!erase_retired[lane]);
        if (map_rsp_valid_i[lane]) assert (!map_retired[lane]);
      end
      if (take) assert (32'(ahead_now) + 32'(ckpt_offset) < LogBlocks);
      if (take_q && !head_landing_q) assert (head_i.epoch == take_epoch_q + epoch_t'(take_wrap_q));
      if (!take_q && !head_landing_q && !loc_i.gen_start)
        assert (head_i.epoch == head_prev_q.epoch);
      if (loc_i.gen_start && !head_landing_q) assert (head_i.epoch == mode_epoch_q);
      if (return_q && !head_landing_q) assert (head_i == return_head_q);
      if (fault_rise_q && !return_q && !take_q && !head_landing_q) assert (head_i == head_prev_q);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // no erase of a block that holds log
  assert property (step_start_i |-> !live_now[BlockBits'(erase_ptr_i)]);

  // no program of a page that was not erased since it was last programmed
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assert property (take && active[lane] |-> !dirty_q[lane][BlockBits'(loc_i.block)][PageBits'(loc_i.page)]);

    // neither an erase nor a lookup names a retired block
    assert property ($rose(erase_valid_i[lane]) |-> !erase_retired[lane]);
    assert property (map_rsp_valid_i[lane] |-> !map_retired[lane]);
  end

  // the head stays short of the checkpoint's segment one lap on
  assert property (take |-> 32'(ahead_now) + 32'(ckpt_offset) < LogBlocks);

  // one epoch step at each wrap and no other change within a generation
  assert property (take && !head_wr_i |=> head_i.epoch == $past(
      loc_i.epoch
  ) + epoch_t'($past(
      (loc_i.block == LastLogBlock) && (loc_i.page == LastPage)
  )));
  assert property (!take && !head_wr_i |=> loc_i.gen_start || head_i.epoch == $past(head_i.epoch));
  assert property (loc_i.gen_start && !$past(head_wr_i) |-> head_i.epoch == mode_epoch_q);

  // a media fault before the first full program returns the head to the generation's first page,
  // and one after it leaves the head alone
  assert property (head_return && !head_wr_i |=> head_i == $past(return_head_q));
  assert property (fault_rise && !head_return && !take && !head_wr_i |=> head_i == $past(head_i));
`endif

endmodule
