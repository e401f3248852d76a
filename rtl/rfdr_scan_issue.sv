module rfdr_scan_issue
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              start_i,
    input  block_t                                            start_block_i,
    input  page_t                                             start_page_i,
    input  logic                                              stop_i,
    input  logic                                              limit_i,
    input  logic         [          2:0]                      limit_seq_i,
    input  logic                                              unlimit_i,
    input  logic                                              jump_i,
    input  block_t                                            jump_block_i,
    input  logic                                              lap_room_i,
    output logic                                              alloc_o,
    output logic         [          2:0]                      alloc_seq_o,
    output logic         [          2:0]                      free_seq_o,
    input  logic                                              free_i,
    input  logic         [          2:0]                      eval_seq_i,
    output logic         [ScanSlots-1:0]                      slot_wait_o,
    input  logic                                              finish_i,
    output logic                                              held_o,
    input  logic         [ MaxLanes-1:0][Cfg.SpareBlocks-1:0] spare_used_i,
    output logic         [ MaxLanes-1:0]                      lane_cmd_valid_o,
    input  logic         [ MaxLanes-1:0]                      lane_cmd_ready_i,
    output scan_rd_t     [ MaxLanes-1:0]                      lane_cmd_o,
    output logic         [ MaxLanes-1:0]                      lane_release_o,
    output logic         [ MaxLanes-1:0]                      lane_drop_o,
    input  logic         [ MaxLanes-1:0]                      lane_done_valid_i,
    input  scan_unit_t   [ MaxLanes-1:0]                      lane_done_i,
    input  logic                                              probe_wait_i,
    input  logic                                              probe_busy_i,
    input  logic         [ MaxLanes-1:0]                      probe_valid_i,
    output logic         [ MaxLanes-1:0]                      probe_ready_o,
    input  scan_rd_t     [ MaxLanes-1:0]                      probe_i,
    input  logic         [ MaxLanes-1:0]                      probe_end_i,
    input  logic         [ MaxLanes-1:0]                      adopt_valid_i,
    input  spare_index_t [ MaxLanes-1:0]                      adopt_index_i,
    input  block_t                                            adopt_block_i,
    input  scan_spares_t [ MaxLanes-1:0]                      mark_i,
    output scan_spares_t [ MaxLanes-1:0]                      probe_spares_o,
    input  slot_t                                             slot_i,
    output block_t                                            slot_block_o,
    output page_t                                             slot_page_o,
    output logic         [ MaxLanes-1:0]                      slot_done_o,
    output logic         [ MaxLanes-1:0]                      slot_fail_o,
    output logic         [ MaxLanes-1:0]                      slot_crc_ok_o,
    output scan_phys_t   [ MaxLanes-1:0]                      slot_phys_o,
    output logic         [ MaxLanes-1:0]                      slot_reread_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Pages = Cfg.PagesPerBlock;
  localparam int unsigned LogBlocks = Cfg.BlocksPerLane - Cfg.SpareBlocks;
  localparam int unsigned Spares = Cfg.SpareBlocks;
  localparam int unsigned BlockBits = $clog2(Cfg.BlocksPerLane);
  localparam block_t LastBlock = block_t'(LogBlocks - 1);
  localparam page_t LastPage = page_t'(Pages - 1);

  typedef logic [2:0] seq_t;
  typedef logic [AheadBits-1:0] ahead_t;
  typedef logic [BlockBits-1:0] lane_block_t;

  function automatic block_t spare_block(input spare_index_t index);
    return block_t'(LogBlocks) + block_t'(index);
  endfunction

  logic                                     issuing_q;
  logic                                     limited_q;
  seq_t                                     stop_seq_q;
  block_t                                   block_q;
  page_t                                    page_q;
  seq_t                                     alloc_q;
  seq_t                                     free_q;
  logic                                     probing;
  logic                                     can_alloc;
  logic                                     alloc_wanted;
  logic                                     past_stop_q;
  logic                                     free_room_q;
  logic                                     limited_next;
  seq_t                                     stop_next;
  seq_t                                     alloc_after;
  logic                                     eval_room_q;
  logic                                     remap_moved_q;
  logic                                     eval_two_q;
  seq_t                                     alloc_next;
  logic         [ MaxLanes-1:0]             lanes_ready_q;
  logic         [ MaxLanes-1:0]             alloc_ready;
  scan_rd_t     [ MaxLanes-1:0]             alloc_cmd;
  scan_phys_t   [ MaxLanes-1:0]             alloc_phys;
  block_t       [ MaxLanes-1:0]             alloc_block;
  logic         [ScanSlots-1:0]             wait_q;

  // Spares adopted by probes, each for one block, and the latest adoption of each block.
  // Every spare of the pool has its own place, so a lane can adopt all of them. Taken spares are
  // the adopted ones and those that a probe found lost or continuing without using them.
  logic         [ MaxLanes-1:0][Spares-1:0] held_q;
  logic         [ MaxLanes-1:0][Spares-1:0] taken_q;
  logic         [ MaxLanes-1:0][Spares-1:0] serve_q;
  lane_block_t  [ MaxLanes-1:0][Spares-1:0] remap_block_q;
  logic         [ MaxLanes-1:0][Spares-1:0] serve_hit;
  logic         [ MaxLanes-1:0][Spares-1:0] block_held_q;
  lane_block_t                              slot_block_next;
  logic         [ MaxLanes-1:0][Spares-1:0] pick_free;
  logic         [ MaxLanes-1:0][Spares-1:0] pick_first;
  logic         [ MaxLanes-1:0][Spares-1:0] pick_second;
  scan_spares_t [ MaxLanes-1:0]             picks;
  scan_spares_t [ MaxLanes-1:0]             picks_q;

  // reads queued ahead at the end of a log
  logic         [ MaxLanes-1:0]             ahead_q;
  ahead_t       [ MaxLanes-1:0]             ahead_next_q;
  ahead_t       [ MaxLanes-1:0]             ahead_used_q;
  slot_t        [ MaxLanes-1:0]             ahead_slot_q;
  page_t        [ MaxLanes-1:0]             ahead_page_q;
  page_t        [ MaxLanes-1:0]             ahead_page_next_q;
  block_t       [ MaxLanes-1:0]             ahead_seg_q;
  block_t       [ MaxLanes-1:0][       1:0] ahead_spare_q;
  scan_rd_t     [ MaxLanes-1:0]             ahead_head;
  scan_rd_t     [ MaxLanes-1:0]             ahead_offer;
  logic         [ MaxLanes-1:0]             want;
  logic         [ MaxLanes-1:0]             held;
  logic         [ MaxLanes-1:0]             match;
  logic         [ MaxLanes-1:0]             hit;
  logic         [ MaxLanes-1:0]             alloc_match;
  logic         [ MaxLanes-1:0]             alloc_take_q;
  logic         [ MaxLanes-1:0]             alloc_miss_q;
  logic         [ MaxLanes-1:0]             alloc_free_q;
  logic         [ MaxLanes-1:0]             ahead_moved;
  logic         [ MaxLanes-1:0]             taken;
  logic         [ MaxLanes-1:0]             ahead_start;
  logic         [ MaxLanes-1:0]             ahead_stop;
  logic         [ MaxLanes-1:0]             offer;
  block_t                                   seg_block;

  block_t                                   slot_block_q      [ScanSlots];
  page_t                                    slot_page_q       [ScanSlots];
  scan_phys_t   [ MaxLanes-1:0]             slot_phys_q       [ScanSlots];
  logic         [ MaxLanes-1:0]             unit_done_q       [ScanSlots];
  logic         [ MaxLanes-1:0]             unit_fail_q       [ScanSlots];
  logic         [ MaxLanes-1:0]             unit_crc_ok_q     [ScanSlots];

  // reads issued ahead of an adoption in the same block
  logic         [ MaxLanes-1:0]             adopted_q;
  spare_index_t [ MaxLanes-1:0]             adopted_index_q;
  block_t                                   adopted_block_q;
  seq_t                                     seq_seen_q;
  slot_t                                    slot_ahead;
  scan_phys_t   [ MaxLanes-1:0]             adopted_phys;
  logic         [ MaxLanes-1:0]             reread_set        [ScanSlots];
  logic         [ MaxLanes-1:0]             reread_q          [ScanSlots];
  logic         [ MaxLanes-1:0]             slot_reread_q;

  // Lanes remapped by a probe read that block from the spare. A block serves from its latest
  // adoption only, so at most one spare matches. The lookup is registered, to keep the remap
  // compare off the lane commands, and no stripe read goes out in the cycle after the block or a
  // remap moves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remap_moved_q <= 1'b1;
    end else begin
      remap_moved_q <= start_i || jump_i || (adopt_valid_i != '0) ||
          (can_alloc && (page_q == LastPage));
    end
  end

  // lowest set bit as a one-hot mask, and the index of a one-hot mask
  function automatic logic [Spares-1:0] lowest(input logic [Spares-1:0] bits);
    logic [Spares-1:0] below;
    for (int j = 0; j < Spares; j++) below[j] = (bits & ~({Spares{1'b1}} << j)) != '0;
    return bits & ~below;
  endfunction

  function automatic spare_index_t encode(input logic [Spares-1:0] onehot);
    spare_index_t index;
    index = '0;
    for (int j = 0; j < Spares; j++) begin
      if (onehot[j]) index |= spare_index_t'(j);
    end
    return index;
  endfunction

  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      for (int j = 0; j < Spares; j++) begin
        serve_hit[l][j] = serve_q[l][j] && (remap_block_q[l][j] == lane_block_t'(block_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < MaxLanes; l++) begin
      alloc_phys[l]  <= '{spare: (serve_hit[l] != '0), index: encode(serve_hit[l])};
      alloc_block[l] <= (serve_hit[l] != '0) ? spare_block(encode(serve_hit[l])) : block_q;
    end
  end

  // The evaluated block's probes read the two lowest spares that the table does not hold and no
  // probe has taken, above every spare that the block has adopted, because the block took its
  // spares in that order. The choice is registered. It follows the evaluated slot two cycles late
  // and an adoption or a stripe's marks three cycles late, and the check probes a slot, or a lane
  // after its adoption, only several cycles after that. The marks come with the stripe's verdict,
  // so they never move the two spares of a probe under way. The spares adopted for the evaluated
  // block are matched as its slot is read out, counting this cycle's adoption, so the match is
  // registered beside slot_block_o and the pick starts from flops with the same timing.
  assign slot_block_next = lane_block_t'(slot_block_q[slot_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_held_q <= '0;
    end else begin
      for (int l = 0; l < MaxLanes; l++) begin
        for (int j = 0; j < Spares; j++) begin
          block_held_q[l][j] <= !start_i &&
              ((held_q[l][j] && (remap_block_q[l][j] == slot_block_next)) ||
               (adopt_valid_i[l] && (32'(adopt_index_i[l]) == j) &&
                (lane_block_t'(adopt_block_i) == slot_block_next)));
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      for (int j = 0; j < Spares; j++) begin
        pick_free[l][j] = (l < Lanes) && !taken_q[l][j] && !spare_used_i[l][j] &&
            ((block_held_q[l] >> (j + 1)) == '0);
      end
      pick_first[l]  = lowest(pick_free[l]);
      pick_second[l] = lowest(pick_free[l] & ~pick_first[l]);
      picks[l].valid = {pick_second[l] != '0, pick_first[l] != '0};
      picks[l].index = {encode(pick_second[l]), encode(pick_first[l])};
    end
  end

  always_ff @(posedge clk_i) begin
    picks_q <= picks;
  end

  // A spare adopted for a page serves every later page of the block on that lane. Reads of those
  // pages already issued from another block are moved to the spare and read again before they
  // are judged. No stripe read goes out between a probe and its verdict, so the marking, a cycle
  // after the adoption, meets no new read. Only slots ahead of the evaluated one are marked, and
  // each is evaluated, and its mark cleared, before its slot is issued again, so no stripe read
  // needs to clear a mark.
  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      adopted_phys[l] = '{spare: 1'b1, index: adopted_index_q[l]};
    end
    for (int s = 0; s < ScanSlots; s++) begin
      slot_ahead = slot_t'(s) - seq_seen_q[SlotBits-1:0];
      for (int l = 0; l < MaxLanes; l++) begin
        reread_set[s][l] = adopted_q[l] && (slot_ahead != '0) &&
            (seq_t'(slot_ahead) < (alloc_q - seq_seen_q)) &&
            (slot_block_q[s] == adopted_block_q) && (slot_phys_q[s][l] != adopted_phys[l]);
      end
    end
  end

  // The evaluated slot's mark is selected by a registered copy of the slot, two cycles behind it,
  // to keep it off the evaluation step's select. The check reaches its first judgement of a slot
  // several cycles after the slot moves.
  always_ff @(posedge clk_i) begin
    adopted_index_q <= adopt_index_i;
    adopted_block_q <= adopt_block_i;
    seq_seen_q      <= eval_seq_i;
    slot_reread_q   <= reread_q[seq_seen_q[SlotBits-1:0]];
  end

  // probes go first, a stripe position goes to every lane at once
  assign probing = probe_busy_i;
  // no stripe read goes out while a probe is under way, so the probes do not queue behind reads
  // ahead, and a limit holds from its stop position on, wherever the reads ahead already are
  // A read can go out one stripe ahead of the free slots once the stripe in its slot has its
  // verdict. Its lanes then hold the page in the flash until the slot is freed, so its array time
  // runs while the de-striper empties the slot.
  assign alloc_wanted = issuing_q && !probing && !probe_wait_i && free_room_q && eval_room_q &&
      lap_room_i && !past_stop_q && !remap_moved_q;
  assign can_alloc = alloc_wanted && (&alloc_ready[Lanes-1:0]);
  assign alloc_next = alloc_q + seq_t'(can_alloc);

  // The reads ahead of the evaluated stripe are counted in flops, to keep the evaluation sequence
  // off the lane commands. They count this cycle's read, and a step of the evaluation reaches them
  // a cycle late, which only holds a read back for that cycle. The evaluation does not step while
  // a probe is under way, where the reads ahead at a log end use the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_room_q <= 1'b0;
      eval_two_q  <= 1'b0;
    end else if (start_i || jump_i) begin
      eval_room_q <= 1'b1;
      eval_two_q  <= 1'b0;
    end else begin
      eval_room_q <= ((alloc_next - eval_seq_i) < seq_t'(ScanSlots));
      eval_two_q  <= ((alloc_next - eval_seq_i) >= seq_t'(2));
    end
  end

  // the free slots and the stop position, from the values of the next cycle
  always_comb begin
    limited_next = limited_q;
    stop_next    = stop_seq_q;
    alloc_after  = alloc_next;
    if (limit_i) begin
      limited_next = 1'b1;
      stop_next    = limit_seq_i;
    end else if (unlimit_i) begin
      limited_next = 1'b0;
    end
    if (start_i) begin
      limited_next = 1'b0;
      alloc_after  = '0;
    end else if (jump_i) begin
      limited_next = 1'b1;
      stop_next    = 3'd1;
      alloc_after  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_room_q <= 1'b1;
      past_stop_q <= 1'b0;
    end else begin
      free_room_q <= (start_i || jump_i) ||
          ((alloc_next - (free_q + seq_t'(free_i))) <= seq_t'(ScanSlots));
      past_stop_q <= limited_next && ((alloc_after - stop_next) < seq_t'(ScanSlots));
    end
  end

  // The lane queues' readiness is registered, so no lane ready reaches a lane valid. A queue that
  // had room and took nothing still has room, and any command offered clears the flag for a
  // cycle, so a stripe read goes out at most every other cycle. A lane whose read is already
  // held in it needs no room.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_ready_q <= '0;
    end else begin
      lanes_ready_q <= lane_cmd_ready_i & ~lane_cmd_valid_o;
    end
  end

  // stripe read of each lane
  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      alloc_cmd[l]              = '0;
      alloc_cmd[l].cmd.block    = alloc_block[l];
      alloc_cmd[l].cmd.page     = page_q;
      alloc_cmd[l].cmd.physical = alloc_phys[l].spare;
      alloc_cmd[l].slot         = alloc_q[SlotBits-1:0];
    end
  end

  // First block of the next generation search, as the controller works it out after the end of
  // the log.
  always_comb begin
    logic [16:0] next_seg;
    next_seg  = ((({1'b0, slot_block_o} >> SearchLog2) + 17'd1) << SearchLog2);
    seg_block = (next_seg >= 17'(LogBlocks)) ? '0 : next_seg[15:0];
  end

  // Reads ahead at the end of a log. A lane whose unit reads erased is probed, and it then reads
  // on, held, what a clean log end reads next: the second spare, both spares at the next stripe,
  // page 0 of the next generation search and both its spares. The controller's next read of the
  // lane takes the oldest held read when they are the same, and drops every held read otherwise,
  // so the scan reads what it read before and only the time changes.
  function automatic scan_rd_t ahead_read(ahead_t index, slot_t slot, page_t page, page_t page_next,
                                          block_t seg, block_t spare0, block_t spare1);
    scan_rd_t read;
    read              = '0;
    read.cmd.physical = 1'b1;
    case (index)
      ahead_t'(1): begin
        read.cmd.block = spare1;
        read.cmd.page  = page;
        read.slot      = slot;
      end
      ahead_t'(2): begin
        read.cmd.block = spare0;
        read.cmd.page  = page_next;
        read.slot      = slot + 1'b1;
      end
      ahead_t'(3): begin
        read.cmd.block = spare1;
        read.cmd.page  = page_next;
        read.slot      = slot + 1'b1;
      end
      ahead_t'(4): begin
        read.cmd.block    = seg;
        read.cmd.physical = 1'b0;
      end
      ahead_t'(5): read.cmd.block = spare0;
      default: read.cmd.block = spare1;
    endcase
    return read;
  endfunction

  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      ahead_head[l] = ahead_read(
        ahead_used_q[l],
        ahead_slot_q[l],
        ahead_page_q[l],
        ahead_page_next_q[l],
        ahead_seg_q[l],
        ahead_spare_q[l][0],
        ahead_spare_q[l][1]
      );
      ahead_offer[l] = ahead_read(
        ahead_next_q[l],
        ahead_slot_q[l],
        ahead_page_q[l],
        ahead_page_next_q[l],
        ahead_seg_q[l],
        ahead_spare_q[l][0],
        ahead_spare_q[l][1]
      );
      ahead_offer[l].hold = 1'b1;
      want[l] = (l < Lanes) && (probing ? probe_valid_i[l] : alloc_wanted);
      held[l] = ahead_q[l] && (ahead_next_q[l] != ahead_used_q[l]);
      match[l] = ahead_q[l] && (ahead_used_q[l] != ahead_t'(AheadReads)) &&
          (probe_i[l].cmd == ahead_head[l].cmd) && (probe_i[l].slot == ahead_head[l].slot);
      alloc_match[l] = ahead_q[l] && (ahead_used_q[l] != ahead_t'(AheadReads)) &&
          !alloc_phys[l].spare && !ahead_head[l].cmd.physical &&
          (block_q == ahead_head[l].cmd.block) && (page_q == ahead_head[l].cmd.page) &&
          (alloc_q[SlotBits-1:0] == ahead_head[l].slot);
      hit[l] = probing ? match[l] : alloc_take_q[l];
      alloc_ready[l] = (lanes_ready_q[l] && (alloc_free_q[l] || alloc_miss_q[l])) ||
          alloc_take_q[l];
      lane_drop_o[l] = held[l] && ((want[l] && !hit[l] && (probing || alloc_miss_q[l])) ||
                                   finish_i);
      offer[l] = ahead_q[l] && (ahead_next_q[l] != ahead_t'(AheadReads)) && !want[l] &&
          !finish_i && lane_cmd_ready_i[l];
    end
  end

  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      lane_release_o[l] = (probing ? probe_valid_i[l] : can_alloc) && hit[l] && held[l];
    end
  end

  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      lane_cmd_valid_o[l] = 1'b0;
      lane_cmd_o[l]       = '0;
      probe_ready_o[l]    = 1'b0;
      taken[l]            = 1'b0;
      if (l < Lanes) begin
        if (offer[l]) begin
          lane_cmd_valid_o[l] = 1'b1;
          lane_cmd_o[l]       = ahead_offer[l];
        end else if (probing) begin
          lane_cmd_valid_o[l] = probe_valid_i[l] && !lane_release_o[l];
          lane_cmd_o[l]       = probe_i[l];
          probe_ready_o[l]    = lane_cmd_ready_i[l] || lane_release_o[l];
          taken[l]            = probe_valid_i[l] && probe_ready_o[l];
        end else begin
          lane_cmd_valid_o[l] = can_alloc && !lane_release_o[l];
          lane_cmd_o[l]       = alloc_cmd[l];
          taken[l]            = can_alloc;
        end
      end
      // a lane that reads nothing ahead has no held read to release, so its probe is taken
      // whenever its queue has room
      ahead_start[l] = (l < Lanes) && probing && probe_valid_i[l] && lane_cmd_ready_i[l] &&
          probe_end_i[l] && !ahead_q[l] && eval_two_q && (picks_q[l].valid == 2'b11);
      ahead_stop[l] = lane_drop_o[l] || (taken[l] && !hit[l]) || finish_i;
      ahead_moved[l] = can_alloc || start_i || jump_i || (adopt_valid_i != '0) || taken[l] ||
          offer[l] || ahead_stop[l] || ahead_start[l];
    end
  end

  // The compare of a stripe read with the oldest held read, and whether a lane holds a read, are
  // registered, to keep them off the stripe read's valid. They are left out for a cycle after
  // anything that they depend on moves, so a stripe read waits a cycle after such a change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_take_q <= '0;
      alloc_miss_q <= '0;
      alloc_free_q <= '0;
    end else begin
      alloc_take_q <= ~ahead_moved & held & alloc_match;
      alloc_miss_q <= ~ahead_moved & held & ~alloc_match;
      alloc_free_q <= ~ahead_moved & ~held;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q      <= '0;
      ahead_next_q <= '0;
      ahead_used_q <= '0;
    end else begin
      for (int l = 0; l < MaxLanes; l++) begin
        if (offer[l]) begin
          ahead_next_q[l] <= ahead_next_q[l] + 1'b1;
        end
        if (taken[l] && hit[l]) begin
          ahead_used_q[l] <= ahead_used_q[l] + 1'b1;
          if (!held[l]) ahead_next_q[l] <= ahead_next_q[l] + 1'b1;
        end
        if (ahead_stop[l] || start_i) begin
          ahead_q[l] <= 1'b0;
        end
        if (ahead_start[l]) begin
          ahead_q[l]      <= 1'b1;
          ahead_next_q[l] <= ahead_t'(1);
          ahead_used_q[l] <= ahead_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < MaxLanes; l++) begin
      if (ahead_start[l]) begin
        ahead_slot_q[l]      <= probe_i[l].slot;
        ahead_page_q[l]      <= probe_i[l].cmd.page;
        ahead_page_next_q[l] <= slot_page_q[probe_i[l].slot+1'b1];
        ahead_seg_q[l]       <= seg_block;
        ahead_spare_q[l][0]  <= spare_block(picks_q[l].index[0]);
        ahead_spare_q[l][1]  <= spare_block(picks_q[l].index[1]);
      end
    end
  end

  assign held_o = (held[Lanes-1:0] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q  <= 1'b0;
      limited_q  <= 1'b0;
      stop_seq_q <= '0;
      block_q    <= '0;
      page_q     <= '0;
      alloc_q    <= '0;
      free_q     <= '0;
      held_q     <= '0;
      taken_q    <= '0;
      serve_q    <= '0;
      wait_q     <= '0;
      adopted_q  <= '0;
      for (int s = 0; s < ScanSlots; s++) begin
        unit_done_q[s] <= '0;
        unit_fail_q[s] <= '0;
        reread_q[s]    <= '0;
      end
    end else begin
      adopted_q <= adopt_valid_i;
      for (int s = 0; s < ScanSlots; s++) begin
        reread_q[s] <= reread_q[s] | reread_set[s];
      end
      for (int l = 0; l < MaxLanes; l++) begin
        if (lane_done_valid_i[l]) begin
          unit_done_q[lane_done_i[l].slot][l] <= 1'b1;
          unit_fail_q[lane_done_i[l].slot][l] <= lane_done_i[l].fail;
        end
        if (probe_valid_i[l] && probe_ready_o[l]) begin
          unit_done_q[probe_i[l].slot][l] <= 1'b0;
          reread_q[probe_i[l].slot][l]    <= 1'b0;
        end
        if (adopt_valid_i[l]) begin
          for (int j = 0; j < Spares; j++) begin
            if (held_q[l][j] && (remap_block_q[l][j] == lane_block_t'(adopt_block_i))) begin
              serve_q[l][j] <= 1'b0;
            end
          end
          held_q[l][adopt_index_i[l]]  <= 1'b1;
          taken_q[l][adopt_index_i[l]] <= 1'b1;
          serve_q[l][adopt_index_i[l]] <= 1'b1;
        end
        for (int k = 0; k < 2; k++) begin
          if (mark_i[l].valid[k]) taken_q[l][mark_i[l].index[k]] <= 1'b1;
        end
      end
      if (free_i) begin
        free_q <= free_q + 1'b1;
        wait_q[free_q[SlotBits-1:0]] <= 1'b0;
      end
      if (can_alloc) begin
        unit_done_q[alloc_q[SlotBits-1:0]] <= '0;
        wait_q[alloc_q[SlotBits-1:0]] <= ((alloc_q - free_q) == seq_t'(ScanSlots)) && !free_i;
        alloc_q <= alloc_q + 1'b1;
        if (page_q == LastPage) begin
          page_q  <= '0;
          block_q <= (block_q == LastBlock) ? '0 : block_q + 1'b1;
        end else begin
          page_q <= page_q + 1'b1;
        end
      end
      if (limit_i) begin
        limited_q  <= 1'b1;
        stop_seq_q <= limit_seq_i;
      end else if (unlimit_i) begin
        limited_q <= 1'b0;
      end
      if (stop_i) begin
        issuing_q <= 1'b0;
      end
      if (start_i) begin
        issuing_q <= 1'b1;
        limited_q <= 1'b0;
        block_q   <= start_block_i;
        page_q    <= start_page_i;
        alloc_q   <= '0;
        free_q    <= '0;
        held_q    <= '0;
        taken_q   <= '0;
        serve_q   <= '0;
        wait_q    <= '0;
        adopted_q <= '0;
        for (int s = 0; s < ScanSlots; s++) reread_q[s] <= '0;
      end else if (jump_i) begin
        issuing_q  <= 1'b1;
        limited_q  <= 1'b1;
        stop_seq_q <= 3'd1;
        block_q    <= jump_block_i;
        page_q     <= '0;
        alloc_q    <= '0;
        free_q     <= '0;
        wait_q     <= '0;
        for (int s = 0; s < ScanSlots; s++) reread_q[s] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < MaxLanes; l++) begin
      if (lane_done_valid_i[l]) begin
        unit_crc_ok_q[lane_done_i[l].slot][l] <= lane_done_i[l].crc_ok;
      end
      if (adopt_valid_i[l]) begin
        remap_block_q[l][adopt_index_i[l]] <= lane_block_t'(adopt_block_i);
      end
    end
    for (int s = 0; s < ScanSlots; s++) begin
      for (int l = 0; l < MaxLanes; l++) begin
        if (reread_set[s][l]) slot_phys_q[s][l] <= adopted_phys[l];
      end
    end
    if (can_alloc) begin
      slot_block_q[alloc_q[SlotBits-1:0]] <= block_q;
      slot_page_q[alloc_q[SlotBits-1:0]]  <= page_q;
      slot_phys_q[alloc_q[SlotBits-1:0]]  <= alloc_phys;
    end
  end

  // The evaluated slot is read out through flops, to keep the evaluation sequence's select off
  // the trailer check. Its units' flags take this cycle's updates, so the check's wait for the
  // units never sees a flag that a probe has just cleared. Its position and read places change
  // only while the slot is not evaluated, and the check starts on a slot a cycle after it moves.
  always_ff @(posedge clk_i) begin
    slot_block_o <= slot_block_q[slot_i];
    slot_page_o  <= slot_page_q[slot_i];
    slot_phys_o  <= slot_phys_q[slot_i];
    for (int l = 0; l < MaxLanes; l++) begin
      slot_done_o[l]   <= unit_done_q[slot_i][l];
      slot_fail_o[l]   <= unit_fail_q[slot_i][l];
      slot_crc_ok_o[l] <= unit_crc_ok_q[slot_i][l];
      if (lane_done_valid_i[l] && (lane_done_i[l].slot == slot_i)) begin
        slot_done_o[l]   <= 1'b1;
        slot_fail_o[l]   <= lane_done_i[l].fail;
        slot_crc_ok_o[l] <= lane_done_i[l].crc_ok;
      end
      if (probe_valid_i[l] && probe_ready_o[l] && (probe_i[l].slot == slot_i)) begin
        slot_done_o[l] <= 1'b0;
      end
      if (can_alloc && (alloc_q[SlotBits-1:0] == slot_i)) slot_done_o[l] <= 1'b0;
    end
  end

  assign slot_wait_o    = wait_q;
  assign alloc_o        = can_alloc;
  assign alloc_seq_o    = alloc_q;
  assign free_seq_o     = free_q;
  assign slot_reread_o  = slot_reread_q;

  assign probe_spares_o = picks_q;

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (1'b1 ##1 ((alloc_q - free_q) <= seq_t'(ScanSlots + 1)));
  assert property (1'b1 ##1 ((alloc_q - eval_seq_i) <= seq_t'(ScanSlots)));
  assert property (1'b1 ##1 (eval_room_q) |-> ((alloc_q - eval_seq_i) < seq_t'(ScanSlots)));
  assert property (1'b1 ##1 (free_room_q == ((alloc_q - free_q) <= seq_t'(ScanSlots))));
  assert property (1'b1 ##1 (past_stop_q == (limited_q && ((alloc_q - stop_seq_q) <
                                                            seq_t'(ScanSlots)))));
  assert property (1'b1 ##1 (probing) |-> (eval_two_q == ((alloc_q - eval_seq_i) >= seq_t'(2))));
  assert property (1'b1 ##1 (jump_i) |-> (wait_q == '0));
  assert property (1'b1 ##1 (free_i) |-> alloc_q != free_q);
  assert property (1'b1 ##1 (!(start_i && jump_i)));
  assert property (probe_busy_i == (probe_valid_i[Lanes-1:0] != '0));
  assert property (1'b1 ##1 (can_alloc) |-> (&(lane_cmd_ready_i[Lanes-1:0] |
                                                  lane_release_o[Lanes-1:0])));
  assert property (1'b1 ##1 ((lane_release_o & lane_drop_o) == '0));
  assert property (1'b1 ##1 (adopted_q != '0) |-> !can_alloc && !start_i && !jump_i);
  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane_checks
    // each adoption of a lane takes a spare of the pool that no earlier one holds
    assert property (1'b1 ##1 (adopt_valid_i[l]) |-> (32'(adopt_index_i[l]) < Spares) &&
                     !taken_q[l][adopt_index_i[l]]);
    // a spare left taken by a probe was one that neither the table nor the scan held
    for (genvar k = 0; k < 2; k++) begin : g_mark_checks
      assert property (1'b1 ##1 (mark_i[l].valid[k]) |-> (32'(mark_i[l].index[k]) < Spares) &&
                       !spare_used_i[l][mark_i[l].index[k]]);
    end
    assert property (1'b1 ##1 $onehot0(serve_hit[l]));
    assert property (lane_cmd_valid_o[l] && !lane_cmd_ready_i[l] |=> lane_cmd_valid_o[l] && $stable(
        lane_cmd_o[l]
    ));
    assert property (1'b1 ##1 (offer[l]) |-> !want[l] && lane_cmd_ready_i[l]);
    assert property (1'b1 ##1 (ahead_q[l]) |-> ((ahead_next_q[l] - ahead_used_q[l]) <=
                                                 ahead_t'(AheadReads - 1)));
  end

endmodule
