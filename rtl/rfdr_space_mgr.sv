module rfdr_space_mgr
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // the mode is latched from mode_new_i when it is set, so the register copy is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_t                                           mode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            mode_set_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_t                                           mode_new_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                            loc_valid_o,
    output stripe_loc_t                                     loc_o,
    input  logic                                            loc_take_i,
    output logic        [MaxLanes-1:0]                      erase_valid_o,
    input  logic        [MaxLanes-1:0]                      erase_ready_i,
    output block_t      [MaxLanes-1:0]                      erase_block_o,
    input  logic        [MaxLanes-1:0]                      erase_done_valid_i,
    input  erase_done_t [MaxLanes-1:0]                      erase_done_i,
    input  logic        [MaxLanes-1:0]                      map_req_valid_i,
    input  map_req_t    [MaxLanes-1:0]                      map_req_i,
    output logic        [MaxLanes-1:0]                      map_rsp_valid_o,
    output block_t      [MaxLanes-1:0]                      map_rsp_block_o,
    input  logic        [MaxLanes-1:0]                      spare_req_valid_i,
    input  map_req_t    [MaxLanes-1:0]                      spare_req_i,
    output logic        [MaxLanes-1:0]                      spare_rsp_valid_o,
    output spare_rsp_t  [MaxLanes-1:0]                      spare_rsp_o,
    output logic        [MaxLanes-1:0][Cfg.SpareBlocks-1:0] spare_used_o,
    output head_t                                           head_o,
    input  logic                                            head_wr_i,
    input  head_t                                           head_wdata_i,
    output ckpt_t                                           ckpt_o,
    input  logic                                            ckpt_wr_i,
    input  ckpt_t                                           ckpt_wdata_i,
    output logic                                            ckpt_refused_o,
    input  logic                                            bbt_wr_i,
    input  logic        [         1:0]                      bbt_lane_i,
    input  logic        [         3:0]                      bbt_index_i,
    input  bbt_entry_t                                      bbt_wdata_i,
    output bbt_entry_t                                      bbt_rdata_o,
    output logic                                            bad_block_o,
    output logic                                            log_full_o,
    output logic                                            erase_fault_o,
    output logic                                            mode_busy_o,
    input  logic                                            gen_request_i,
    output logic                                            gen_open_o,
    input  logic                                            lsn_jump_i,
    output logic                                            gen_used_o,
    output logic                                            idle_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Entries = Cfg.BbtEntries;
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned Spares = Cfg.SpareBlocks;
  localparam int unsigned SpareWidth = (Spares > 1) ? $clog2(Spares) : 1;
  localparam int unsigned LogBlocks = Cfg.BlocksPerLane - Cfg.SpareBlocks;
  localparam block_t LastLogBlock = block_t'(LogBlocks - 1);
  localparam block_t FirstSpare = block_t'(LogBlocks);
  localparam block_t LastSpare = block_t'(Cfg.BlocksPerLane - 1);
  localparam page_t LastPage = page_t'(Cfg.PagesPerBlock - 1);
  localparam int unsigned BlockKibLog2 = $clog2(Cfg.PagesPerBlock * PageBytes / 1024);
  localparam logic [1:0] SegmentsAhead = 2'd2;
  localparam int unsigned MaxSegLog2 = 4;
  localparam block_t GenerationMask = block_t'((1 << MaxSegLog2) - 1);

  typedef enum logic [2:0] {
    ModeIdle,
    ModeDrain,
    ModePlace,
    ModeCheck,
    ModeArm
  } mode_state_e;

  typedef enum logic [1:0] {
    LaneIdle,
    LaneRequest,
    LaneWait,
    LaneAlloc
  } lane_state_e;

  // run-time geometry
  logic        [        3:0]                 seg_log2_q;
  logic        [        3:0]                 seg_log2_new;
  epoch_t                                    epoch_new_q;
  block_t                                    seg_mask;

  // head and generation
  head_t                                     head_q;
  head_t                                     head_d;
  logic                                      gen_active_q;
  logic                                      gen_active_d;
  logic                                      gen_first_q;
  logic                                      gen_first_d;
  logic                                      loc_valid_q;
  logic                                      take;
  logic                                      leave_block;
  block_t                                    take_block;
  logic                                      enter_segment;
  logic                                      head_write_q;
  head_t                                     head_wdata_q;

  // mode command placement
  mode_state_e                               mode_state_q;
  mode_state_e                               mode_state_d;
  block_t                                    cand_q;
  block_t                                    cand_d;
  logic                                      at_boundary;
  logic                                      ckpt_skipped;
  logic                                      cand_free;
  logic                                      mode_blocked;
  logic                                      open_start;

  // erase-ahead
  block_t                                    erase_ptr_q;
  block_t                                    erase_ptr_d;
  block_t                                    erase_next;
  logic        [        1:0]                 todo_q;
  logic        [        1:0]                 todo_d;
  block_t                                    ready_q;
  block_t                                    ready_d;
  logic                                      step_active_q;
  logic                                      step_start;
  logic                                      step_done;
  logic                                      refused;
  logic                                      refused_q;
  logic                                      refused_stale_q;
  logic                                      lanes_idle;
  lane_state_e [  Lanes-1:0]                 lane_state_q;
  logic        [  Lanes-1:0]                 lane_active_q;
  logic        [  Lanes-1:0]                 lane_active_d;
  logic        [  Lanes-1:0]                 erase_valid_q;
  block_t      [  Lanes-1:0]                 erase_block_q;
  logic                                      log_full_q;
  logic                                      erase_fault_q;
  logic                                      erase_fault;
  logic                                      late_take_q;
  logic                                      idle_q;
  logic                                      ckpt_release_open;
  logic                                      ckpt_release;
  logic                                      head_release;

  // checkpoint
  ckpt_t                                     ckpt_q;
  ckpt_t                                     ckpt;
  logic                                      ckpt_accept;
  logic                                      ckpt_current_q;
  logic                                      ckpt_current;
  logic                                      ckpt_take_q;
  ckpt_t                                     ckpt_wdata_q;
  logic                                      ckpt_leave_q;
  logic                                      erase_in_ckpt_segment;
  logic                                      erase_in_head_segment;
  logic                                      ckpt_in_head_segment;
  logic                                      ckpt_behind_head;
  logic                                      ckpt_refused_q;

  // bad-block table
  bbt_entry_t                                table_q               [Lanes][Entries];
  logic                                      bbt_wr_q;
  logic        [  Lanes-1:0]                 bbt_wr_lane_q;
  logic        [        1:0]                 bbt_lane_q;
  logic        [        3:0]                 bbt_index_q;
  bbt_entry_t                                bbt_wdata_q;
  logic        [  Lanes-1:0][   Entries-1:0] bbt_select_q;
  bbt_entry_t                                bbt_read;
  logic        [  Lanes-1:0][   Entries-1:0] alloc_entry;
  logic        [  Lanes-1:0][   Entries-1:0] map_match;
  logic        [  Lanes-1:0][   Entries-1:0] map_pick;
  logic        [  Lanes-1:0][   Entries-1:0] erase_match;
  logic        [  Lanes-1:0][   Entries-1:0] erase_pick;
  logic        [  Lanes-1:0][   Entries-1:0] entry_valid;
  block_t      [  Lanes-1:0]                 map_block;
  block_t      [  Lanes-1:0]                 erase_block;
  logic        [  Lanes-1:0]                 erase_hit;
  logic        [  Lanes-1:0][EntryWidth-1:0] erase_index;
  logic        [  Lanes-1:0]                 erase_partial;
  logic        [  Lanes-1:0]                 erase_change;
  logic        [  Lanes-1:0]                 erase_change_q;
  logic        [  Lanes-1:0][   Entries-1:0] erase_match_q;
  logic        [  Lanes-1:0]                 map_pending_q;
  map_req_t    [  Lanes-1:0]                 map_req_q;
  logic        [  Lanes-1:0]                 spare_pending_q;
  map_req_t    [  Lanes-1:0]                 spare_req_q;
  logic        [  Lanes-1:0]                 erase_fresh_q;
  logic        [  Lanes-1:0]                 erase_partial_q;
  logic                                      erase_ptr_moves;
  logic                                      lookups_ready;
  logic        [  Lanes-1:0]                 map_rsp_valid_q;
  block_t      [  Lanes-1:0]                 map_rsp_block_q;
  block_t      [  Lanes-1:0]                 erase_phys_q;
  logic        [  Lanes-1:0]                 erase_hit_q;
  logic        [  Lanes-1:0][EntryWidth-1:0] erase_hit_index_q;
  logic        [  Lanes-1:0]                 convert;
  logic        [  Lanes-1:0][EntryWidth-1:0] append_index;
  logic        [  Lanes-1:0]                 table_full;
  logic        [  Lanes-1:0][    Spares-1:0] spare_used_q;
  logic        [  Lanes-1:0][    Spares-1:0] spare_used_d;
  logic        [ Spares-1:0]                 spare_used_written;
  logic        [Entries-1:0]                 written_valid;
  block_t      [Entries-1:0]                 written_spare;
  logic        [  Lanes-1:0]                 table_write;
  logic        [  Lanes-1:0]                 spare_list_stale_q;
  logic        [  Lanes-1:0]                 alloc_hold;
  logic        [  Lanes-1:0]                 spare_wait;
  block_t      [  Lanes-1:0][           1:0] spare_next_d;
  logic        [  Lanes-1:0][           1:0] spare_next_valid_d;
  block_t      [  Lanes-1:0][           1:0] spare_next_q;
  logic        [  Lanes-1:0][           1:0] spare_next_valid_q;
  logic        [  Lanes-1:0]                 alloc;
  logic        [  Lanes-1:0]                 alloc_ok;
  logic        [  Lanes-1:0]                 alloc_erase;
  logic        [  Lanes-1:0]                 alloc_done_q;
  block_t      [  Lanes-1:0]                 alloc_spare;
  block_t      [  Lanes-1:0]                 alloc_logical;
  page_t       [  Lanes-1:0]                 alloc_page;
  logic        [  Lanes-1:0]                 spare_rsp_valid_q;
  spare_rsp_t  [  Lanes-1:0]                 spare_rsp_q;
  logic                                      bad_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bbt_wr_q <= 1'b0;
      bbt_wr_lane_q <= '0;
    end else begin
      bbt_wr_q <= bbt_wr_i;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        bbt_wr_lane_q[lane] <= bbt_wr_i && (bbt_lane_i == 2'(lane));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bbt_wr_i) begin
      bbt_lane_q  <= bbt_lane_i;
      bbt_index_q <= bbt_index_i;
      bbt_wdata_q <= bbt_wdata_i;
    end
  end

  // spare pool slot that an entry holds, none for an invalid entry or a block outside the pool
  function automatic logic [Spares-1:0] spare_slot(input logic valid, input block_t spare);
    logic [SpareWidth-1:0] offset;
    offset = SpareWidth'(spare - FirstSpare);
    spare_slot = '0;
    if (valid && (spare >= FirstSpare) && (spare <= LastSpare)) spare_slot[offset] = 1'b1;
  endfunction

  // segment arithmetic, a segment is 2^seg_log2 blocks and the last one may be short
  function automatic block_t next_segment(input block_t block, input block_t mask);
    logic [16:0] sum;
    sum = {1'b0, block | mask} + 17'd1;
    return (sum >= 17'(LogBlocks)) ? '0 : block_t'(sum);
  endfunction

  function automatic block_t next_block(input block_t block);
    return (block == LastLogBlock) ? '0 : block + 16'd1;
  endfunction

  function automatic logic same_segment(input block_t a, input block_t b, input block_t mask);
    return ((a ^ b) & ~mask) == '0;
  endfunction

  assign seg_mask = ~(block_t'('1) << seg_log2_q);

  // segment size from segment_kib, a power of two checked by the sequencer
  always_comb begin
    seg_log2_new = '0;
    for (int unsigned i = BlockKibLog2; i < 16; i++) begin
      if (mode_new_i.segment_kib[i]) seg_log2_new = 4'(i - BlockKibLog2);
    end
  end

  // the active lanes are kept decoded, because they gate every table entry
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_active_d[lane] = 3'(lane) < mode_new_i.lanes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_active_q <= Lanes'(1);
      seg_log2_q <= '0;
      epoch_new_q <= '0;
    end else if (mode_set_i || open_start) begin
      lane_active_q <= lane_active_d;
      seg_log2_q <= seg_log2_new;
      epoch_new_q <= mode_new_i.epoch;
    end
  end

  // the erase at the pointer is refused while the checkpoint's segment holds it, except for
  // the rest of the head's own segment when the checkpoint is behind the head in this lap
  assign erase_in_ckpt_segment = same_segment(erase_ptr_q, ckpt.block, seg_mask);
  assign erase_in_head_segment = same_segment(erase_ptr_q, head_q.block, seg_mask);
  assign ckpt_in_head_segment = same_segment(ckpt.block, head_q.block, seg_mask);
  assign ckpt_behind_head = (ckpt.block < head_q.block)
      || ((ckpt.block == head_q.block) && ckpt_current);
  assign refused = erase_in_ckpt_segment
      && !(erase_in_head_segment && ckpt_in_head_segment && ckpt_behind_head);

  assign lanes_idle = lane_state_q == {Lanes{LaneIdle}};
  // the refusal is registered, so an erase waits a cycle after anything that can change it
  assign step_start = (mode_state_q == ModeIdle) && gen_active_q && (todo_q != '0) && !refused_q
      && !refused_stale_q && !step_active_q && lookups_ready;
  assign step_done = step_active_q && lanes_idle;
  assign erase_next = next_block(erase_ptr_q);

  // head advance
  // A stripe writer that starts a stripe in the cycle of an erase fault sees the withdrawn offer
  // only a cycle later, so its take of that last offer is accepted in the cycle after the fault.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_take_q <= 1'b0;
    end else begin
      late_take_q <= erase_fault && loc_valid_q && !loc_take_i;
    end
  end

  assign take = loc_take_i && (loc_valid_q || late_take_q);
  assign leave_block = take && (head_q.page == LastPage);
  assign take_block = next_block(head_q.block);
  assign enter_segment = leave_block && ((take_block & seg_mask) == '0);
  // a head write is checked and registered here, and lands a cycle after its pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_write_q <= 1'b0;
    end else begin
      head_write_q <= head_wr_i && (head_wdata_i.block <= LastLogBlock)
          && (head_wdata_i.page <= LastPage);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_wr_i) begin
      head_wdata_q <= head_wdata_i;
    end
  end

  // mode placement: a scan knows neither segment size, so a generation starts on a boundary of
  // the largest segment, at the head if nothing there is written, else at the next one. the
  // checkpoint's segment waits for a checkpoint write unless the checkpoint is this lap's and on
  // the empty head block, as after reset, where nothing in it is live
  assign at_boundary = (head_q.page == '0) && ((head_q.block & GenerationMask) == '0);

  // the jump to the boundary can pass a checkpoint from the last lap that the erase-ahead kept the
  // head away from, so the start also waits while the checkpoint lies between the head and it
  always_comb begin
    if (cand_q > head_q.block) begin
      ckpt_skipped = (ckpt.block > head_q.block) && (ckpt.block < cand_q);
    end else if (cand_q < head_q.block) begin
      ckpt_skipped = (ckpt.block > head_q.block) || (ckpt.block < cand_q);
    end else begin
      ckpt_skipped = 1'b0;
    end
    if ((ckpt.block == head_q.block) && !ckpt_current && (cand_q != head_q.block)) begin
      ckpt_skipped = 1'b1;
    end
  end

  assign cand_free = !ckpt_skipped && (!same_segment(
      cand_q, ckpt.block, seg_mask
  ) || ((cand_q == ckpt.block) && (ckpt.block == head_q.block) && ckpt_current));
  assign mode_blocked = (mode_state_q == ModeCheck) && !cand_free;

  // A mode command that meets records staged with no generation open asks for one, with the lane
  // count the records were cut for, and it is placed like the generation of a mode command.
  assign open_start = gen_request_i && !gen_active_q && (mode_state_q == ModeIdle) && !step_active_q
      && !erase_fault_q && !head_write_q && !mode_set_i;

  always_comb begin
    mode_state_d = mode_state_q;
    cand_d       = cand_q;
    head_d       = head_q;
    gen_active_d = gen_active_q;
    gen_first_d  = gen_first_q;
    erase_ptr_d  = erase_ptr_q;
    todo_d       = todo_q;
    ready_d      = ready_q;

    // erase steps and head moves
    if (step_done && (todo_q != '0)) begin
      erase_ptr_d = erase_next;
      ready_d     = ready_d + 16'd1;
      if ((erase_next & seg_mask) == '0) todo_d = todo_d - 2'd1;
    end
    if (take) begin
      gen_first_d = 1'b0;
      if (leave_block) begin
        head_d.page  = '0;
        head_d.block = take_block;
        ready_d      = ready_d - 16'd1;
        if (head_q.block == LastLogBlock) head_d.epoch = head_q.epoch + 16'd1;
        if (enter_segment) todo_d = todo_d + 2'd1;
      end else begin
        head_d.page = head_q.page + 8'd1;
      end
    end

    // mode command
    case (mode_state_q)
      ModeIdle: ;
      ModeDrain: begin
        if (!step_active_q && lanes_idle) mode_state_d = ModePlace;
      end
      ModePlace: begin
        cand_d       = at_boundary ? head_q.block : next_segment(head_q.block, GenerationMask);
        mode_state_d = ModeCheck;
      end
      ModeCheck: begin
        if (cand_free) mode_state_d = ModeArm;
      end
      ModeArm: begin
        head_d       = '{block: cand_q, page: '0, epoch: epoch_new_q};
        gen_active_d = 1'b1;
        gen_first_d  = 1'b1;
        erase_ptr_d  = cand_q;
        todo_d       = SegmentsAhead;
        ready_d      = '0;
        mode_state_d = ModeIdle;
      end
      default:  mode_state_d = ModeIdle;
    endcase

    if (open_start) mode_state_d = ModeDrain;

    if (head_write_q) begin
      head_d       = head_wdata_q;
      gen_active_d = 1'b0;
      gen_first_d  = 1'b0;
      erase_ptr_d  = head_wdata_q.block;
      todo_d       = '0;
      ready_d      = '0;
      if (mode_state_q != ModeIdle) mode_state_d = ModeDrain;
    end
    // The first stripe of a generation carries the LSN before its first record, and no later one
    // does, so a new NEXT_LSN after that stripe ends the generation. In media fault the pulse is
    // not held back while the manager is busy, so it ends only an open generation and leaves one
    // being placed to open.
    if (lsn_jump_i && gen_active_q && !gen_first_q) begin
      gen_active_d = 1'b0;
      todo_d       = '0;
    end
    if (erase_fault) begin
      gen_active_d = 1'b0;
      gen_first_d  = 1'b0;
      todo_d       = '0;
    end
    if (mode_set_i) begin
      gen_active_d = 1'b0;
      gen_first_d  = 1'b0;
      todo_d       = '0;
      mode_state_d = ModeDrain;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_state_q    <= ModeIdle;
      cand_q          <= '0;
      head_q          <= '0;
      gen_active_q    <= 1'b0;
      gen_first_q     <= 1'b0;
      erase_ptr_q     <= '0;
      todo_q          <= '0;
      ready_q         <= '0;
      loc_valid_q     <= 1'b0;
      step_active_q   <= 1'b0;
      log_full_q      <= 1'b0;
      refused_q       <= 1'b0;
      refused_stale_q <= 1'b1;
      idle_q          <= 1'b1;
      erase_fault_q   <= 1'b0;
    end else begin
      mode_state_q <= mode_state_d;
      cand_q       <= cand_d;
      head_q       <= head_d;
      gen_active_q <= gen_active_d;
      gen_first_q  <= gen_first_d;
      erase_ptr_q  <= erase_ptr_d;
      todo_q       <= todo_d;
      ready_q      <= ready_d;
      loc_valid_q  <= gen_active_d && (mode_state_d == ModeIdle) && (ready_d != '0);
      if (mode_set_i) begin
        erase_fault_q <= 1'b0;
      end else if (erase_fault) begin
        erase_fault_q <= 1'b1;
      end
      if (step_start) begin
        step_active_q <= 1'b1;
      end else if (step_done) begin
        step_active_q <= 1'b0;
      end
      log_full_q <= (gen_active_q && (ready_q == '0) && (todo_q != '0) && refused) || mode_blocked;
      refused_q <= refused;
      refused_stale_q <= step_done || (mode_state_q == ModeArm) || head_write_q || ckpt_wr_i
          || leave_block || mode_set_i || open_start;
      idle_q <= !step_active_q && lanes_idle && ((todo_q == '0) || refused)
          && ((mode_state_q == ModeIdle) || mode_blocked) && !ckpt_release
          && !head_release && (spare_pending_q == '0) && (spare_req_valid_i[Lanes-1:0] == '0);
    end
  end

  // A checkpoint write or a head move into the next block can release an erase step or a waiting
  // mode command two cycles later, so the idle flag drops from the cycle of the event on, before
  // the refusal is registered again.
  assign ckpt_release_open = (gen_active_q && (todo_q != '0)) || (mode_state_q == ModeCheck);
  assign ckpt_release = ckpt_wr_i && ckpt_accept && ckpt_release_open;
  assign head_release = leave_block && gen_active_q;

  // checkpoint moves forward in ring order and never past the head. a checkpoint on the head
  // block from an earlier lap spans the whole ring, so any block is forward
  always_comb begin
    if ((ckpt.block == head_q.block) && !ckpt_current) begin
      ckpt_accept = 1'b1;
    end else if (ckpt.block <= head_q.block) begin
      ckpt_accept = (ckpt_wdata_i.block >= ckpt.block) && (ckpt_wdata_i.block <= head_q.block);
    end else begin
      ckpt_accept = (ckpt_wdata_i.block >= ckpt.block) || (ckpt_wdata_i.block <= head_q.block);
    end
    if (ckpt_wdata_i.block > LastLogBlock) ckpt_accept = 1'b0;
  end

  // The decision on a checkpoint write is registered with its data, and the write lands a cycle
  // later to keep the compare out of the enable of the checkpoint. Until it lands, ckpt and
  // ckpt_current forward it, so the ports and the erase and mode checks see no delay.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_take_q    <= 1'b0;
      ckpt_refused_q <= 1'b0;
    end else begin
      ckpt_take_q    <= ckpt_wr_i && ckpt_accept;
      ckpt_refused_q <= ckpt_wr_i && !ckpt_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ckpt_wr_i) begin
      ckpt_wdata_q <= ckpt_wdata_i;
      ckpt_leave_q <= leave_block;
    end
  end

  // A checkpoint on the head block counts as this lap's, so nothing is live, from reset on and
  // after the head is written onto it. A checkpoint written as the head enters its block was
  // named a lap earlier, so it leaves the ring full. head_q is already the head that the cycle
  // of the write left behind.
  assign ckpt = ckpt_take_q ? ckpt_wdata_q : ckpt_q;
  assign ckpt_current = ckpt_take_q ? (ckpt_wdata_q.block == head_q.block) && !ckpt_leave_q
      : ckpt_current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_q         <= '0;
      ckpt_current_q <= 1'b1;
    end else begin
      if (ckpt_take_q) begin
        ckpt_q <= ckpt_wdata_q;
      end
      if (mode_state_q == ModeArm) begin
        ckpt_current_q <= cand_q == ckpt.block;
      end else if (head_write_q) begin
        ckpt_current_q <= head_wdata_q.block == ckpt.block;
      end else if (leave_block) begin
        ckpt_current_q <= 1'b0;
      end else begin
        ckpt_current_q <= ckpt_current;
      end
    end
  end

  // Table lookups, the highest matching index being the latest remap. Map requests and the
  // erase pointer have a compare each, and all entries are compared side by side. A map request
  // is registered first and answered in the cycle after that, which the lane engines wait for.
  // The erase pointer is taken as a page past every first page. Its compare and its pick are a
  // cycle apart, so the result is fresh once the table and the pointer have held for two cycles.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      table_full[lane] = table_q[lane][Entries-1].valid;
      for (int unsigned i = 0; i < Entries; i++) begin
        entry_valid[lane][i] = table_q[lane][i].valid;
        map_match[lane][i] = table_q[lane][i].valid
            && (table_q[lane][i].logical == map_req_q[lane].block)
            && (map_req_q[lane].page >= table_q[lane][i].first_page);
        erase_match[lane][i] = table_q[lane][i].valid && (table_q[lane][i].logical == erase_ptr_q);
      end
      for (int unsigned i = 0; i < Entries; i++) begin
        map_pick[lane][i]   = map_match[lane][i] && ((map_match[lane] >> (i + 1)) == '0);
        erase_pick[lane][i] = erase_match_q[lane][i] && ((erase_match_q[lane] >> (i + 1)) == '0);
      end
      map_block[lane]     = (map_match[lane] != '0) ? '0 : map_req_q[lane].block;
      erase_block[lane]   = (erase_match_q[lane] != '0) ? '0 : erase_ptr_q;
      erase_hit[lane]     = erase_match_q[lane] != '0;
      erase_index[lane]   = '0;
      erase_partial[lane] = 1'b0;
      append_index[lane]  = '0;
      for (int unsigned i = 0; i < Entries; i++) begin
        map_block[lane] |= table_q[lane][i].spare & {$bits(block_t) {map_pick[lane][i]}};
        erase_block[lane] |= table_q[lane][i].spare & {$bits(block_t) {erase_pick[lane][i]}};
        erase_index[lane] |= EntryWidth'(i) & {EntryWidth{erase_pick[lane][i]}};
        erase_partial[lane] |= erase_pick[lane][i] && (table_q[lane][i].first_page != '0);
        append_index[lane] |= EntryWidth'(i + 1)
            & {EntryWidth{entry_valid[lane][i] && ((entry_valid[lane] >> (i + 1)) == '0)}};
      end
    end
  end

  assign erase_ptr_moves = (step_done && (todo_q != '0)) || (mode_state_q == ModeArm) || head_write_q;
  assign lookups_ready = &(erase_fresh_q | ~lane_active_q);

  // the spares in use are kept per lane, set on an allocation and rebuilt for the lane that
  // firmware writes from its entries with the written one replaced
  always_comb begin
    spare_used_written = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      written_valid[i] = 1'b0;
      written_spare[i] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (bbt_lane_q == 2'(lane)) begin
          written_valid[i] = table_q[lane][i].valid;
          written_spare[i] = table_q[lane][i].spare;
        end
      end
      if (bbt_index_q == 4'(i)) begin
        written_valid[i] = bbt_wdata_q.valid;
        written_spare[i] = bbt_wdata_q.spare;
      end
      spare_used_written |= spare_slot(written_valid[i], written_spare[i]);
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      spare_used_d[lane] = table_write[lane] ? spare_used_written : spare_used_q[lane];
      if (alloc[lane] && alloc_ok[lane]) begin
        spare_used_d[lane] |= spare_slot(1'b1, alloc_spare[lane]);
      end
    end
  end

  // next two unused spares of each lane, lowest block first
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      spare_next_d[lane]       = '0;
      spare_next_valid_d[lane] = '0;
      for (int unsigned j = 0; j < Spares; j++) begin
        if (!spare_used_q[lane][j]) begin
          if (!spare_next_valid_d[lane][0]) begin
            spare_next_d[lane][0]       = block_t'(LogBlocks + j);
            spare_next_valid_d[lane][0] = 1'b1;
          end else if (!spare_next_valid_d[lane][1]) begin
            spare_next_d[lane][1]       = block_t'(LogBlocks + j);
            spare_next_valid_d[lane][1] = 1'b1;
          end
        end
      end
    end
  end

  // A spare request is registered, like a map request, and allocates and is answered a cycle
  // later. The spare list lags an allocation by a cycle, so the one after it uses the second spare.
  // The list lags a firmware write by two cycles, one on the way into the table and one in the
  // list, so the lane allocates nothing in those cycles and a spare request waits. Otherwise it
  // would take a spare that firmware has just written.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      alloc_hold[lane] = bbt_wr_lane_q[lane] || spare_list_stale_q[lane];
      alloc_erase[lane] = (lane_state_q[lane] == LaneAlloc) && !spare_pending_q[lane]
          && !alloc_hold[lane];
      spare_wait[lane] = spare_pending_q[lane] && alloc_hold[lane];
      alloc[lane] = (spare_pending_q[lane] && !alloc_hold[lane]) || alloc_erase[lane];
      alloc_spare[lane] = alloc_done_q[lane] ? spare_next_q[lane][1] : spare_next_q[lane][0];
      alloc_ok[lane]      = !table_full[lane]
          && (alloc_done_q[lane] ? spare_next_valid_q[lane][1] : spare_next_valid_q[lane][0]);
      alloc_logical[lane] = spare_pending_q[lane] ? spare_req_q[lane].block : erase_ptr_q;
      for (int unsigned i = 0; i < Entries; i++) begin
        alloc_entry[lane][i] = alloc_ok[lane] && (append_index[lane] == EntryWidth'(i));
      end
      alloc_page[lane] = spare_pending_q[lane] ? spare_req_q[lane].page : '0;
      convert[lane] = step_start && lane_active_q[lane] && erase_hit_q[lane] && erase_partial_q[lane];
      // a firmware write loses to a conversion of the same entry
      table_write[lane] = bbt_wr_q && (bbt_lane_q == 2'(lane)) && (32'(bbt_index_q) < Entries)
          && !(convert[lane] && (32'(erase_hit_index_q[lane]) == 32'(bbt_index_q)));
      erase_change[lane] = erase_ptr_moves || (alloc[lane] && alloc_ok[lane]) || convert[lane]
          || (bbt_wr_q && (bbt_lane_q == 2'(lane)));
    end
  end

  // a failed erase with no spare or entry left ends the generation. one that fails while a mode
  // command drains the lanes is dropped, because the new generation erases the block again
  assign erase_fault = |(alloc_erase & ~alloc_ok) && (mode_state_q == ModeIdle);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane

    // table entries: allocation, then whole-block conversion, then firmware, whose write is
    // registered here
    for (genvar i = 0; i < Entries; i++) begin : g_entry
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          table_q[lane][i] <= '0;
        end else if (alloc[lane] && alloc_entry[lane][i]) begin
          table_q[lane][i] <= '{
              valid: 1'b1,
              logical: alloc_logical[lane],
              first_page: alloc_page[lane],
              spare: alloc_spare[lane]
          };
        end else if (convert[lane] && (erase_hit_index_q[lane] == EntryWidth'(i))) begin
          table_q[lane][i].first_page <= '0;
        end else if (bbt_wr_q && (bbt_lane_q == 2'(lane)) && (bbt_index_q == 4'(i))) begin
          table_q[lane][i] <= bbt_wdata_q;
        end
      end
    end

    // erase of one block, and of each spare that replaces it after a failed erase
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_state_q[lane]  <= LaneIdle;
        erase_valid_q[lane] <= 1'b0;
        erase_block_q[lane] <= '0;
      end else begin
        unique case (lane_state_q[lane])
          LaneIdle: begin
            if (step_start && lane_active_q[lane]) begin
              lane_state_q[lane]  <= LaneRequest;
              erase_valid_q[lane] <= 1'b1;
              erase_block_q[lane] <= erase_phys_q[lane];
            end
          end
          LaneRequest: begin
            if (erase_ready_i[lane]) begin
              lane_state_q[lane]  <= LaneWait;
              erase_valid_q[lane] <= 1'b0;
            end
          end
          LaneWait: begin
            if (erase_done_valid_i[lane]) begin
              lane_state_q[lane] <= erase_done_i[lane].fail ? LaneAlloc : LaneIdle;
            end
          end
          LaneAlloc: begin
            if (alloc_erase[lane]) begin
              if (alloc_ok[lane]) begin
                lane_state_q[lane]  <= LaneRequest;
                erase_valid_q[lane] <= 1'b1;
                erase_block_q[lane] <= alloc_spare[lane];
              end else begin
                lane_state_q[lane] <= LaneIdle;
              end
            end
          end
        endcase
      end
    end

    // map and spare responses, the spare list and the erase lookup
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        map_pending_q[lane]      <= 1'b0;
        map_rsp_valid_q[lane]    <= 1'b0;
        spare_pending_q[lane]    <= 1'b0;
        spare_rsp_valid_q[lane]  <= 1'b0;
        spare_list_stale_q[lane] <= 1'b0;
        spare_next_valid_q[lane] <= '0;
        alloc_done_q[lane]       <= 1'b0;
        spare_used_q[lane]       <= '0;
        erase_fresh_q[lane]      <= 1'b0;
        erase_change_q[lane]     <= 1'b1;
        erase_hit_q[lane]        <= 1'b0;
        erase_hit_index_q[lane]  <= '0;
        erase_partial_q[lane]    <= 1'b0;
      end else begin
        erase_change_q[lane]     <= erase_change[lane];
        erase_fresh_q[lane]      <= !erase_change[lane] && !erase_change_q[lane];
        erase_hit_q[lane]        <= erase_hit[lane];
        erase_hit_index_q[lane]  <= erase_index[lane];
        erase_partial_q[lane]    <= erase_partial[lane];
        spare_used_q[lane]       <= spare_used_d[lane];
        map_pending_q[lane]      <= map_req_valid_i[lane];
        map_rsp_valid_q[lane]    <= map_pending_q[lane];
        spare_pending_q[lane]    <= spare_req_valid_i[lane] || spare_wait[lane];
        spare_rsp_valid_q[lane]  <= spare_pending_q[lane] && !alloc_hold[lane];
        spare_list_stale_q[lane] <= bbt_wr_lane_q[lane];
        spare_next_valid_q[lane] <= spare_next_valid_d[lane];
        alloc_done_q[lane]       <= alloc[lane] && alloc_ok[lane];
      end
    end

    always_ff @(posedge clk_i) begin
      erase_match_q[lane] <= erase_match[lane];
      erase_phys_q[lane]  <= erase_block[lane];
      if (map_req_valid_i[lane]) begin
        map_req_q[lane] <= map_req_i[lane];
      end
      if (spare_req_valid_i[lane]) begin
        spare_req_q[lane] <= spare_req_i[lane];
      end
      if (map_pending_q[lane]) begin
        map_rsp_block_q[lane] <= map_block[lane];
      end
      spare_next_q[lane] <= spare_next_d[lane];
      spare_rsp_q[lane]  <= '{ok: alloc_ok[lane], spare: alloc_ok[lane] ? alloc_spare[lane] : '0};
    end

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_block_q <= 1'b0;
    end else begin
      bad_block_q <= |(alloc & alloc_ok) || |convert;
    end
  end

  // outputs
  always_comb begin
    erase_valid_o     = '0;
    erase_block_o     = '0;
    map_rsp_valid_o   = '0;
    map_rsp_block_o   = '0;
    spare_rsp_valid_o = '0;
    spare_rsp_o       = '0;
    spare_used_o      = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      erase_valid_o[lane]     = erase_valid_q[lane];
      erase_block_o[lane]     = erase_block_q[lane];
      map_rsp_valid_o[lane]   = map_rsp_valid_q[lane];
      map_rsp_block_o[lane]   = map_rsp_block_q[lane];
      spare_rsp_valid_o[lane] = spare_rsp_valid_q[lane];
      spare_rsp_o[lane]       = spare_rsp_q[lane];
      spare_used_o[lane]      = spare_used_q[lane];
    end
  end

  // The read selection is registered as a one-hot select, and the port shows a firmware write
  // from the cycle after its pulse, while the write is still on its way into the table. The
  // selection was taken with the write, so it always names the written entry then. A conversion
  // that beats the write to the same entry shows once it lands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bbt_select_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned i = 0; i < Entries; i++) begin
          bbt_select_q[lane][i] <= (bbt_lane_i == 2'(lane)) && (bbt_index_i == 4'(i));
        end
      end
    end
  end

  always_comb begin
    bbt_read = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        bbt_read |= table_q[lane][i] & {$bits(bbt_entry_t) {bbt_select_q[lane][i]}};
      end
    end
    if (bbt_wr_q && (bbt_select_q != '0)) begin
      bbt_read = bbt_wdata_q;
    end
  end

  assign bbt_rdata_o = bbt_read;

  assign loc_valid_o = loc_valid_q;
  assign loc_o = '{
          block: head_q.block,
          page: head_q.page,
          epoch: head_q.epoch,
          gen_start: gen_first_q,
          seg_log2: seg_log2_q
      };
  assign head_o = head_write_q ? head_wdata_q : head_q;
  assign ckpt_o = ckpt;
  assign ckpt_refused_o = ckpt_refused_q;
  assign bad_block_o = bad_block_q;
  assign log_full_o = log_full_q;
  assign erase_fault_o = erase_fault_q;
  // The mode command completes once nothing is passed over. A checkpoint left in the first
  // segment only holds the log, as it would at any segment the head enters.
  assign mode_busy_o = (mode_state_q != ModeIdle)
      && !((mode_state_q == ModeCheck) && !ckpt_skipped && !cand_free);
  assign idle_o = idle_q && !(ckpt_wr_i && ckpt_release_open) && !head_release
      && (spare_req_valid_i[Lanes-1:0] == '0) && !(gen_request_i && !gen_active_q);
  assign gen_open_o = gen_active_q;
  assign gen_used_o = gen_active_q && !gen_first_q && !head_write_q;

  // assertions
  function automatic logic [Spares-1:0] spare_used_of(input bbt_entry_t entries[Entries]);
    spare_used_of = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      spare_used_of |= spare_slot(entries[i].valid, entries[i].spare);
    end
  endfunction

  function automatic block_t lowest_unused(input logic [Spares-1:0] used);
    lowest_unused = '0;
    for (int j = Spares - 1; j >= 0; j--) begin
      if (!used[j]) lowest_unused = block_t'(LogBlocks + j);
    end
  endfunction

  if (Lanes < 1 || Lanes > MaxLanes) begin : gen_lanes_check
    $error("rfdr_space_mgr supports one to %0d lanes", MaxLanes);
  end
  if (Entries < 1 || Entries > 16) begin : gen_entries_check
    $error("rfdr_space_mgr supports one to sixteen bad-block entries per lane");
  end
  if (Cfg.SpareBlocks >= Cfg.BlocksPerLane || Cfg.PagesPerBlock > 256) begin : gen_geometry_check
    $error("rfdr_space_mgr geometry out of range");
  end

`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [Lanes-1:0] table_change;
  assign table_change = (alloc & alloc_ok) | convert;

  assert property (loc_take_i |-> loc_valid_o || late_take_q);
  assert property (late_take_q |-> !loc_valid_o);
  assert property (loc_valid_o && !loc_take_i && !mode_set_i && !head_write_q && !lsn_jump_i
                   && !erase_fault |=>
                   loc_valid_o && $stable(
      loc_o
  ));
  assert property (todo_q <= SegmentsAhead);
  assert property (erase_ptr_d != erase_ptr_q |-> erase_ptr_moves);
  assert property (ready_q <= block_t'(LogBlocks));
  assert property (loc_valid_o |-> gen_active_q && ready_q != '0);
  assert property (step_start |-> lanes_idle);
  assert property (mode_state_q == ModeArm |-> (cand_q & GenerationMask) == '0);
  assert property (ckpt_take_q |-> ckpt_wdata_q.block <= LastLogBlock);
  assert property (ckpt_take_q |-> !ckpt_refused_q);
  assert property (idle_o |-> !step_start && (alloc == '0) && (spare_pending_q == '0));
  assert property (idle_o |=> !step_start ##1 !step_start);
  assert property (mode_set_i |=> mode_busy_o);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_assert
    assert property (erase_valid_o[lane] && !erase_ready_i[lane] |=> erase_valid_o[lane] && $stable(
        erase_block_o[lane]
    ));
    assert property (erase_done_valid_i[lane] |-> lane_state_q[lane] == LaneWait);
    assert property (erase_valid_o[lane] == (lane_state_q[lane] == LaneRequest));
    assert property (map_req_valid_i[lane] |=> ##1 map_rsp_valid_o[lane]);
    assert property (map_req_valid_i[lane] |=> !map_req_valid_i[lane]);
    assert property (spare_req_valid_i[lane] |=> spare_pending_q[lane]);
    assert property (spare_pending_q[lane] && !alloc_hold[lane] |=> spare_rsp_valid_o[lane]);
    assert property (spare_wait[lane] |-> !spare_req_valid_i[lane]);
    assert property (alloc[lane] && alloc_ok[lane] |-> alloc_spare[lane] == lowest_unused(
        spare_used_q[lane]
    ));
    assert property (alloc[lane] && !alloc_ok[lane] |-> table_full[lane] || &spare_used_q[lane]);
    assert property (spare_used_q[lane] == spare_used_of(table_q[lane]));

    // a firmware write accepted on the idle flag meets no change of its lane's table
    assert property (bbt_wr_lane_q[lane] |-> !table_change[lane] && !$past(
        table_change[lane]
    ) && !$past(
        table_change[lane], 2
    ));
  end
`endif

endmodule
