module rfdr_scan_issue
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  block_t                          start_block_i,
    input  page_t                           start_page_i,
    input  logic                            stop_i,
    input  logic                            limit_i,
    input  logic       [          2:0]      limit_seq_i,
    input  logic                            unlimit_i,
    input  logic                            jump_i,
    input  block_t                          jump_block_i,
    input  logic                            lap_room_i,
    output logic                            alloc_o,
    output logic       [          2:0]      alloc_seq_o,
    output logic       [          2:0]      free_seq_o,
    input  logic                            free_i,
    input  logic       [          2:0]      eval_seq_i,
    output logic       [ScanSlots-1:0]      slot_wait_o,
    input  block_t     [ MaxLanes-1:0][1:0] spare_next_i,
    output logic       [ MaxLanes-1:0]      lane_cmd_valid_o,
    input  logic       [ MaxLanes-1:0]      lane_cmd_ready_i,
    output scan_rd_t   [ MaxLanes-1:0]      lane_cmd_o,
    input  logic       [ MaxLanes-1:0]      lane_done_valid_i,
    input  scan_unit_t [ MaxLanes-1:0]      lane_done_i,
    input  logic                            probe_wait_i,
    input  logic                            probe_busy_i,
    input  logic       [ MaxLanes-1:0]      probe_valid_i,
    output logic       [ MaxLanes-1:0]      probe_ready_o,
    input  scan_rd_t   [ MaxLanes-1:0]      probe_i,
    input  logic       [ MaxLanes-1:0]      adopt_valid_i,
    input  logic       [ MaxLanes-1:0]      adopt_index_i,
    input  block_t                          adopt_block_i,
    input  slot_t                           slot_i,
    output block_t                          slot_block_o,
    output page_t                           slot_page_o,
    output logic       [ MaxLanes-1:0]      slot_done_o,
    output logic       [ MaxLanes-1:0]      slot_fail_o,
    output logic       [ MaxLanes-1:0]      slot_crc_ok_o,
    output logic       [ MaxLanes-1:0][1:0] slot_phys_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Pages = Cfg.PagesPerBlock;
  localparam int unsigned LogBlocks = Cfg.BlocksPerLane - Cfg.SpareBlocks;
  localparam block_t LastBlock = block_t'(LogBlocks - 1);
  localparam page_t LastPage = page_t'(Pages - 1);

  typedef logic [2:0] seq_t;

  logic                        issuing_q;
  logic                        limited_q;
  seq_t                        stop_seq_q;
  block_t                      block_q;
  page_t                       page_q;
  seq_t                        alloc_q;
  seq_t                        free_q;
  logic                        probing;
  logic                        can_alloc;
  logic                        past_stop;
  logic                        lanes_ready_q;
  logic   [ MaxLanes-1:0][1:0] alloc_phys;
  block_t [ MaxLanes-1:0]      alloc_block;
  logic   [ MaxLanes-1:0][1:0] remap_valid_q;
  logic   [ScanSlots-1:0]      wait_q;
  block_t [ MaxLanes-1:0][1:0] remap_block_q;

  block_t                      slot_block_q  [ScanSlots];
  page_t                       slot_page_q   [ScanSlots];
  logic   [ MaxLanes-1:0][1:0] slot_phys_q   [ScanSlots];
  logic   [ MaxLanes-1:0]      unit_done_q   [ScanSlots];
  logic   [ MaxLanes-1:0]      unit_fail_q   [ScanSlots];
  logic   [ MaxLanes-1:0]      unit_crc_ok_q [ScanSlots];

  // lanes remapped by a probe read that block from the spare
  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      alloc_phys[l]  = 2'd0;
      alloc_block[l] = block_q;
      if (remap_valid_q[l][1] && (remap_block_q[l][1] == block_q)) begin
        alloc_phys[l]  = 2'd2;
        alloc_block[l] = spare_next_i[l][1];
      end else if (remap_valid_q[l][0] && (remap_block_q[l][0] == block_q)) begin
        alloc_phys[l]  = 2'd1;
        alloc_block[l] = spare_next_i[l][0];
      end
    end
  end

  // probes go first, a stripe position goes to every lane at once
  assign probing = probe_busy_i;
  // no stripe read goes out while a probe is under way, so the probes do not queue behind reads
  // ahead, and a limit holds from its stop position on, wherever the reads ahead already are
  assign past_stop = limited_q && ((alloc_q - stop_seq_q) < seq_t'(ScanSlots));
  // A read can go out one stripe ahead of the free slots once the stripe in its slot has its
  // verdict. Its lanes then hold the page in the flash until the slot is freed, so its array time
  // runs while the de-striper empties the slot.
  assign can_alloc = issuing_q && !probing && !probe_wait_i &&
      ((alloc_q - free_q) <= seq_t'(ScanSlots)) && ((alloc_q - eval_seq_i) < seq_t'(ScanSlots)) &&
      lap_room_i && lanes_ready_q && !past_stop;

  // The lane queues' readiness is registered, so no lane ready reaches a lane valid. A queue that
  // had room and took nothing still has room, and any command offered clears the flag for a
  // cycle, so a stripe read goes out at most every other cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_ready_q <= 1'b0;
    end else begin
      lanes_ready_q <= (&lane_cmd_ready_i[Lanes-1:0]) && (lane_cmd_valid_o[Lanes-1:0] == '0);
    end
  end

  always_comb begin
    for (int l = 0; l < MaxLanes; l++) begin
      lane_cmd_valid_o[l] = 1'b0;
      lane_cmd_o[l]       = '0;
      probe_ready_o[l]    = 1'b0;
      if (l < Lanes) begin
        if (probing) begin
          lane_cmd_valid_o[l] = probe_valid_i[l];
          lane_cmd_o[l]       = probe_i[l];
          probe_ready_o[l]    = lane_cmd_ready_i[l];
        end else begin
          lane_cmd_valid_o[l]        = can_alloc;
          lane_cmd_o[l].cmd.block    = alloc_block[l];
          lane_cmd_o[l].cmd.page     = page_q;
          lane_cmd_o[l].cmd.physical = (alloc_phys[l] != 2'd0);
          lane_cmd_o[l].slot         = alloc_q[SlotBits-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q     <= 1'b0;
      limited_q     <= 1'b0;
      stop_seq_q    <= '0;
      block_q       <= '0;
      page_q        <= '0;
      alloc_q       <= '0;
      free_q        <= '0;
      remap_valid_q <= '0;
      remap_block_q <= '0;
      wait_q        <= '0;
      for (int s = 0; s < ScanSlots; s++) begin
        unit_done_q[s] <= '0;
        unit_fail_q[s] <= '0;
      end
    end else begin
      for (int l = 0; l < MaxLanes; l++) begin
        if (lane_done_valid_i[l]) begin
          unit_done_q[lane_done_i[l].slot][l] <= 1'b1;
          unit_fail_q[lane_done_i[l].slot][l] <= lane_done_i[l].fail;
        end
        if (probe_valid_i[l] && probe_ready_o[l]) begin
          unit_done_q[probe_i[l].slot][l] <= 1'b0;
        end
        if (adopt_valid_i[l]) begin
          remap_valid_q[l][adopt_index_i[l]] <= 1'b1;
          remap_block_q[l][adopt_index_i[l]] <= adopt_block_i;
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
        issuing_q     <= 1'b1;
        limited_q     <= 1'b0;
        block_q       <= start_block_i;
        page_q        <= start_page_i;
        alloc_q       <= '0;
        free_q        <= '0;
        remap_valid_q <= '0;
        wait_q        <= '0;
      end else if (jump_i) begin
        issuing_q  <= 1'b1;
        limited_q  <= 1'b1;
        stop_seq_q <= 3'd1;
        block_q    <= jump_block_i;
        page_q     <= '0;
        alloc_q    <= '0;
        free_q     <= '0;
        wait_q     <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < MaxLanes; l++) begin
      if (lane_done_valid_i[l]) begin
        unit_crc_ok_q[lane_done_i[l].slot][l] <= lane_done_i[l].crc_ok;
      end
    end
    if (can_alloc) begin
      slot_block_q[alloc_q[SlotBits-1:0]] <= block_q;
      slot_page_q[alloc_q[SlotBits-1:0]]  <= page_q;
      slot_phys_q[alloc_q[SlotBits-1:0]]  <= alloc_phys;
    end
  end

  assign slot_wait_o   = wait_q;
  assign alloc_o       = can_alloc;
  assign alloc_seq_o   = alloc_q;
  assign free_seq_o    = free_q;
  assign slot_block_o  = slot_block_q[slot_i];
  assign slot_page_o   = slot_page_q[slot_i];
  assign slot_done_o   = unit_done_q[slot_i];
  assign slot_fail_o   = unit_fail_q[slot_i];
  assign slot_crc_ok_o = unit_crc_ok_q[slot_i];
  assign slot_phys_o   = slot_phys_q[slot_i];

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (1'b1 ##1 ((alloc_q - free_q) <= seq_t'(ScanSlots + 1)));
  assert property (1'b1 ##1 ((alloc_q - eval_seq_i) <= seq_t'(ScanSlots)));
  assert property (1'b1 ##1 (jump_i) |-> (wait_q == '0));
  assert property (1'b1 ##1 (free_i) |-> alloc_q != free_q);
  assert property (1'b1 ##1 (!(start_i && jump_i)));
  assert property (probe_busy_i == (probe_valid_i[Lanes-1:0] != '0));
  assert property (1'b1 ##1 (can_alloc) |-> (&lane_cmd_ready_i[Lanes-1:0]));
  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane_checks
    assert property (lane_cmd_valid_o[l] && !lane_cmd_ready_i[l] |=> lane_cmd_valid_o[l] && $stable(
        lane_cmd_o[l]
    ));
  end

endmodule
