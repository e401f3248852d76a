module tb_rfdr_space_mgr;
  import rfdr_pkg::*;

  `include "tb_space_mgr_harness.svh"

  localparam int GenerationBlocks = 16;
  localparam int Spares = 4;
  localparam int WatchdogCycles = 400000;

  // reference state
  bbt_entry_t                      ref_table          [MaxLanes] [         Entries];
  logic                            erased             [MaxLanes] [       LogBlocks];
  logic                            erase_fail_once    [MaxLanes] [LogBlocks+Spares];
  int                              lane_step_block    [MaxLanes];
  logic                            lane_failed        [MaxLanes];
  int                              lane_erase_due     [MaxLanes];
  logic                            lane_erase_busy    [MaxLanes];
  block_t                          lane_erase_phys    [MaxLanes];
  int                              active_lanes;
  int                              step_block;
  int                              step_lanes;
  int                              step_accepted;
  int                              expect_step;
  head_t                           expect_head;
  logic                            expect_gen_start;
  logic                            live_empty;
  int                              seg_blocks;
  int                              errors;
  int                              cycle;
  int                              takes;
  int                              steps;
  int                              bad_block_pulses;
  int                              refused_pulses;
  int                              erase_fails;
  int                              ckpt_during_erase;
  logic                            fault_expected;
  logic                            take_enable;
  int                              take_rate;

  `include "tb_space_mgr_check.svh"

  function automatic logic chance(input int percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic int segment_of(input int block);
    return block / seg_blocks;
  endfunction

  // ring distance from a forward to b
  function automatic int distance(input int a, input int b);
    return (b - a + LogBlocks) % LogBlocks;
  endfunction

  function automatic int live_span();
    if (ckpt_o.block == head_o.block && !live_empty) return LogBlocks;
    return distance(ckpt_o.block, head_o.block);
  endfunction

  // reference table: the latest matching entry wins
  function automatic int ref_map(input int lane, input int block, input int page);
    int result;
    result = block;
    for (int i = 0; i < Entries; i++) begin
      if (ref_table[lane][i].valid && ref_table[lane][i].logical == block
          && page >= ref_table[lane][i].first_page) begin
        result = ref_table[lane][i].spare;
      end
    end
    return result;
  endfunction

  function automatic int ref_entry(input int lane, input int block);
    int result;
    result = -1;
    for (int i = 0; i < Entries; i++) begin
      if (ref_table[lane][i].valid && ref_table[lane][i].logical == block) result = i;
    end
    return result;
  endfunction

  // the rank-th unused spare of a lane in allocation order, -1 when there is none
  function automatic int ref_spare(input int lane, input int rank);
    logic used  [Spares];
    int   found;
    for (int j = 0; j < Spares; j++) used[j] = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (ref_table[lane][i].valid && ref_table[lane][i].spare >= LogBlocks
          && ref_table[lane][i].spare < LogBlocks + Spares) begin
        used[ref_table[lane][i].spare-LogBlocks] = 1'b1;
      end
    end
    found = 0;
    for (int j = 0; j < Spares; j++) begin
      if (!used[j]) begin
        if (found == rank) return LogBlocks + j;
        found++;
      end
    end
    return -1;
  endfunction

  function automatic int ref_free_spare(input int lane);
    return ref_spare(lane, 0);
  endfunction

  function automatic int ref_append_index(input int lane);
    int index;
    index = 0;
    for (int i = 0; i < Entries; i++) if (ref_table[lane][i].valid) index = i + 1;
    return (index < Entries) ? index : -1;
  endfunction

  // lane engines and stripe writer stand-ins, with the reference checks on each transfer
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (!rst_ni) begin
      erase_ready_i      <= '0;
      erase_done_valid_i <= '0;
      loc_take_i         <= 1'b0;
    end else begin
      if (bad_block_o) bad_block_pulses++;
      if (ckpt_refused_o) refused_pulses++;
      if (erase_fault_o && !fault_expected) fail("erase fault with a spare and an entry left");

      // erases: step order, live range, checkpoint segment, physical block
      for (int lane = 0; lane < MaxLanes; lane++) begin
        erase_done_valid_i[lane] <= 1'b0;
        if (erase_valid_o[lane] && erase_ready_i[lane]) begin
          int logical;
          int expect_phys;
          if (lane >= active_lanes) fail($sformatf("erase on inactive lane %0d", lane));
          if (lane_failed[lane]) begin
            logical = lane_step_block[lane];
            expect_phys = ref_free_spare(lane);
            if (int'(erase_block_o[lane]) != expect_phys) begin
              fail($sformatf(
                   "lane %0d replaces block %0d by %0d, expected spare %0d",
                   lane,
                   logical,
                   erase_block_o[lane],
                   expect_phys
                   ));
            end
            ref_table[lane][ref_append_index(lane)] = '{valid: 1'b1, logical: 16'(logical),
                                                        first_page: '0, spare: erase_block_o[lane]};
            lane_failed[lane] = 1'b0;
          end else begin
            int entry;
            // a step asks every active lane at once, and a lane can finish before another
            // accepts, so a step is counted by its accepts
            if (step_accepted == 0) begin
              if (step_lanes != 0) fail("erase step started before the last one ended");
              step_block = (erase_block_o[lane] < LogBlocks) ? int'(erase_block_o[lane]) : -1;
              for (int i = 0; i < Entries; i++) begin
                if (ref_table[lane][i].valid && ref_table[lane][i].spare == erase_block_o[lane]) begin
                  step_block = ref_table[lane][i].logical;
                end
              end
              if (step_block != expect_step) begin
                fail($sformatf("erase step of block %0d, expected %0d", step_block, expect_step));
              end
              expect_step = (step_block + 1) % LogBlocks;
              steps++;
              // live data runs from the checkpoint to the head, all of the ring when the
              // checkpoint on the head block is from an earlier lap
              if (step_block == int'(head_o.block)) begin
                if (head_o.page != 0 || erased[0][step_block]) begin
                  fail($sformatf("erase of the programmed head block %0d", step_block));
                end else if (step_block == int'(ckpt_o.block) && !live_empty) begin
                  fail($sformatf("erase of checkpoint block %0d a lap behind the head", step_block
                       ));
                end
              end else if (distance(ckpt_o.block, step_block) < live_span()) begin
                fail($sformatf(
                     "erase of block %0d between checkpoint %0d and head %0d",
                     step_block,
                     ckpt_o.block,
                     head_o.block
                     ));
              end
              if (segment_of(
                      step_block
                  ) == segment_of(
                      ckpt_o.block
                  ) && segment_of(
                      step_block
                  ) != segment_of(
                      head_o.block
                  )) begin
                fail($sformatf("erase of block %0d in the checkpoint's segment", step_block));
              end
            end
            logical = step_block;
            lane_step_block[lane] = logical;
            step_lanes++;
            step_accepted = (step_accepted + 1) % active_lanes;
            entry = ref_entry(lane, logical);
            expect_phys = (entry >= 0) ? int'(ref_table[lane][entry].spare) : logical;
            if (int'(erase_block_o[lane]) != expect_phys) begin
              fail($sformatf(
                   "lane %0d erases %0d for block %0d, expected %0d",
                   lane,
                   erase_block_o[lane],
                   logical,
                   expect_phys
                   ));
            end
            if (entry >= 0) ref_table[lane][entry].first_page = '0;
          end
          lane_erase_busy[lane] = 1'b1;
          lane_erase_phys[lane] = erase_block_o[lane];
          lane_erase_due[lane]  = cycle + $urandom_range(30, 4);
        end
        if (lane_erase_busy[lane] && cycle >= lane_erase_due[lane]) begin
          logic fail_now;
          fail_now = erase_fail_once[lane][lane_erase_phys[lane]];
          erase_fail_once[lane][lane_erase_phys[lane]] = 1'b0;
          erase_done_valid_i[lane] <= 1'b1;
          erase_done_i[lane].fail  <= fail_now;
          lane_erase_busy[lane] = 1'b0;
          if (fail_now) begin
            erase_fails++;
            lane_failed[lane] = 1'b1;
          end else begin
            erased[lane][lane_step_block[lane]] = 1'b1;
            step_lanes--;
          end
        end
        erase_ready_i[lane] <= chance(50) && !lane_erase_busy[lane];
      end

      // stripe locations: expected head, erased first on every active lane
      if (loc_take_i) begin
        takes++;
        if (loc_o.block != expect_head.block || loc_o.page != expect_head.page
            || loc_o.epoch != expect_head.epoch || loc_o.gen_start != expect_gen_start
            || loc_o.seg_log2 != 4'($clog2(
                seg_blocks
            ))) begin
          fail($sformatf(
               "location %0d/%0d epoch %0d gen %0d, expected %0d/%0d epoch %0d gen %0d",
               loc_o.block,
               loc_o.page,
               loc_o.epoch,
               loc_o.gen_start,
               expect_head.block,
               expect_head.page,
               expect_head.epoch,
               expect_gen_start
               ));
        end
        if (loc_o.page == 0) begin
          for (int lane = 0; lane < active_lanes; lane++) begin
            if (!erased[lane][loc_o.block]) begin
              fail($sformatf(
                   "block %0d programmed on lane %0d ahead of its erase", loc_o.block, lane));
            end
          end
        end
        expect_gen_start = 1'b0;
        if (expect_head.page == Pages - 1) begin
          for (int lane = 0; lane < MaxLanes; lane++) erased[lane][expect_head.block] = 1'b0;
          live_empty = 1'b0;
          expect_head.page = 0;
          if (expect_head.block == LogBlocks - 1) begin
            expect_head.block = 0;
            expect_head.epoch++;
          end else begin
            expect_head.block++;
          end
        end else begin
          expect_head.page++;
        end
      end
      loc_take_i <= !loc_take_i && loc_valid_o && take_enable && chance(take_rate);
    end
  end

  // The register file takes table and head writes on the idle flag of their own cycle, and they
  // land two cycles later, so the flag must be low in the three cycles before an erase request
  // rises and in the two before a table change.
  logic [2:0] idle_history;
  logic [2:0] ckpt_history;
  logic [MaxLanes-1:0] erase_valid_last;
  int idle_checks;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      idle_history <= '0;
      ckpt_history <= '0;
      erase_valid_last <= '0;
    end else begin
      if ((erase_valid_o & ~erase_valid_last) != '0) begin
        idle_checks++;
        if (idle_history != '0) begin
          fail($sformatf("erase request after idle (idle %b, checkpoint writes %b, oldest left)",
                         idle_history, ckpt_history));
        end
      end
      if (bad_block_o && idle_history[1:0] != '0) begin
        fail($sformatf("table change after idle (idle %b, oldest left)", idle_history));
      end
      idle_history <= {idle_history[1:0], idle_o};
      ckpt_history <= {ckpt_history[1:0], ckpt_wr_i};
      erase_valid_last <= erase_valid_o;
    end
  end

  `include "tb_space_mgr_waits.svh"

  // optionally with a program fail's spare request on alloc_lane in the same cycle
  task automatic write_ckpt(input int block, input logic expect_accept, input int alloc_lane = -1,
                            input int alloc_block = 0, input int alloc_page = 0);
    int pulses_before;
    int spare;
    int index;
    ckpt_t old;
    head_t head_then;
    old = ckpt_o;
    pulses_before = refused_pulses;
    @(negedge clk_i);
    ckpt_wr_i = 1'b1;
    ckpt_wdata_i = '{block: 16'(block), lsn: $urandom, epoch: 16'($urandom)};
    head_then = head_o;
    if (expect_accept && erase_in_flight()) ckpt_during_erase++;
    if (alloc_lane >= 0) begin
      spare = ref_free_spare(alloc_lane);
      index = ref_append_index(alloc_lane);
      spare_req_valid_i[alloc_lane] = 1'b1;
      spare_req_i[alloc_lane] = '{block: 16'(alloc_block), page: 8'(alloc_page)};
    end
    @(negedge clk_i);
    ckpt_wr_i = 1'b0;
    if (alloc_lane >= 0) begin
      spare_req_valid_i[alloc_lane] = 1'b0;
      @(negedge clk_i);
      if (spare < 0 || index < 0) begin
        fail("spare request planted with no spare left");
      end else begin
        if (!spare_rsp_valid_o[alloc_lane] || !spare_rsp_o[alloc_lane].ok
            || int'(spare_rsp_o[alloc_lane].spare) != spare) begin
          fail($sformatf(
               "lane %0d spare %0d, expected %0d", alloc_lane, spare_rsp_o[alloc_lane].spare, spare
               ));
        end
        ref_table[alloc_lane][index] = '{
            valid: 1'b1,
            logical: 16'(alloc_block),
            first_page: 8'(alloc_page),
            spare: 16'(spare)
        };
      end
    end
    if (expect_accept) live_empty = (block == int'(head_then.block)) && head_o == head_then;
    cycles(2);
    if (expect_accept) begin
      if (ckpt_o != ckpt_wdata_i || refused_pulses != pulses_before) begin
        fail($sformatf(
             "checkpoint to block %0d refused (head %0d, checkpoint %0d)",
             block,
             head_o.block,
             old.block
             ));
      end
    end else begin
      if (ckpt_o != old || refused_pulses != pulses_before + 1) begin
        fail($sformatf(
             "checkpoint to block %0d accepted (head %0d, checkpoint %0d)",
             block,
             head_o.block,
             old.block
             ));
      end
    end
  endtask

  function automatic logic erase_in_flight();
    for (int lane = 0; lane < MaxLanes; lane++) begin
      if (lane_erase_busy[lane] || erase_valid_o[lane]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // every entry of every lane reads back as the reference table holds it, a cycle after it is
  // selected
  task automatic check_table();
    for (int lane = 0; lane < MaxLanes; lane++) begin
      for (int i = 0; i < Entries; i++) begin
        @(negedge clk_i);
        bbt_lane_i  = 2'(lane);
        bbt_index_i = 4'(i);
        @(negedge clk_i);
        if (bbt_rdata_o != ref_table[lane][i]) begin
          fail($sformatf(
               "lane %0d entry %0d reads %p, expected %p", lane, i, bbt_rdata_o, ref_table[lane][i]
               ));
        end
      end
    end
  endtask

  task automatic write_bbt(input int lane, input int index, input bbt_entry_t entry);
    @(negedge clk_i);
    bbt_wr_i = 1'b1;
    bbt_lane_i = 2'(lane);
    bbt_index_i = 4'(index);
    bbt_wdata_i = entry;
    @(negedge clk_i);
    bbt_wr_i = 1'b0;
    ref_table[lane][index] = entry;
  endtask

  task automatic check_map(input int lane, input int block, input int page);
    @(negedge clk_i);
    map_req_valid_i[lane] = 1'b1;
    map_req_i[lane] = '{block: 16'(block), page: 8'(page)};
    @(negedge clk_i);
    map_req_valid_i[lane] = 1'b0;
    if (map_rsp_valid_o[lane]) fail("map response in the cycle after the request");
    @(negedge clk_i);
    if (!map_rsp_valid_o[lane] || int'(map_rsp_block_o[lane]) != ref_map(lane, block, page)) begin
      fail($sformatf(
           "lane %0d maps %0d/%0d to %0d, expected %0d",
           lane,
           block,
           page,
           map_rsp_block_o[lane],
           ref_map(
               lane, block, page
           )
           ));
    end
  endtask

  // every spare that is not among the lane's unused ones is held by its table
  task automatic check_spare_used(input int lane);
    logic [Spares-1:0] expected;
    expected = '1;
    for (int rank = 0; rank < Spares; rank++) begin
      if (ref_spare(lane, rank) >= 0) expected[ref_spare(lane, rank)-LogBlocks] = 1'b0;
    end
    if (spare_used_o[lane] !== expected) begin
      fail($sformatf("lane %0d spares held by the table %b, expected %b", lane, spare_used_o[lane],
                     expected));
    end
  endtask

  // program fail: the lane asks for a spare for block/page
  task automatic program_fail(input int lane, input int block, input int page);
    int expected;
    int index;
    int pulses_before;
    wait_idle();
    expected = ref_free_spare(lane);
    index = ref_append_index(lane);
    pulses_before = bad_block_pulses;
    @(negedge clk_i);
    spare_req_valid_i[lane] = 1'b1;
    spare_req_i[lane] = '{block: 16'(block), page: 8'(page)};
    @(negedge clk_i);
    spare_req_valid_i[lane] = 1'b0;
    if (spare_rsp_valid_o[lane]) fail("spare response in the cycle after the request");
    @(negedge clk_i);
    if (!spare_rsp_valid_o[lane]) fail("no spare response");
    if (expected < 0 || index < 0) begin
      if (spare_rsp_o[lane].ok) fail($sformatf("lane %0d got a spare with none left", lane));
    end else begin
      if (!spare_rsp_o[lane].ok || int'(spare_rsp_o[lane].spare) != expected) begin
        fail($sformatf(
             "lane %0d spare %0d ok %b, expected %0d",
             lane,
             spare_rsp_o[lane].spare,
             spare_rsp_o[lane].ok,
             expected
             ));
      end
      ref_table[lane][index] = '{
          valid: 1'b1,
          logical: 16'(block),
          first_page: 8'(page),
          spare: 16'(expected)
      };
    end
    cycles(2);
    if ((bad_block_pulses != pulses_before + 1) != (expected < 0 || index < 0)) begin
      fail("bad-block pulse does not match the allocation");
    end
  endtask

  // two allocations on one lane in consecutive cycles get different spares
  task automatic program_fail_pair(input int lane, input int block);
    int expected[2];
    wait_idle();
    for (int k = 0; k < 2; k++) begin
      expected[k] = ref_free_spare(lane);
      ref_table[lane][ref_append_index(lane)] = '{valid: 1'b1, logical: 16'(block),
                                                  first_page: 8'(k + 1), spare: 16'(expected[k])};
    end
    @(negedge clk_i);
    spare_req_valid_i[lane] = 1'b1;
    spare_req_i[lane] = '{block: 16'(block), page: 8'd1};
    @(negedge clk_i);
    spare_req_i[lane] = '{block: 16'(block), page: 8'd2};
    @(negedge clk_i);
    spare_req_valid_i[lane] = 1'b0;
    if (!spare_rsp_valid_o[lane] || !spare_rsp_o[lane].ok || int'(spare_rsp_o[lane].spare) != expected[0]) begin
      fail($sformatf(
           "first of two allocations gave %0d, expected %0d", spare_rsp_o[lane].spare, expected[0]
           ));
    end
    @(negedge clk_i);
    if (!spare_rsp_valid_o[lane] || !spare_rsp_o[lane].ok || int'(spare_rsp_o[lane].spare) != expected[1]) begin
      fail($sformatf(
           "second of two allocations gave %0d, expected %0d", spare_rsp_o[lane].spare, expected[1]
           ));
    end
    cycles(3);
    check_map(lane, block, 0);
    check_map(lane, block, 1);
    check_map(lane, block, 2);
    check_spare_used(lane);
  endtask

  // where a mode command starts a generation: the first multiple of 16 blocks at or after the head
  // that holds no programmed page, wrapping to block 0 past the last log block
  function automatic int place(input int block, input int page);
    int next;
    if (page == 0 && block % GenerationBlocks == 0) return block;
    next = (block / GenerationBlocks + 1) * GenerationBlocks;
    return (next >= LogBlocks) ? 0 : next;
  endfunction

  task automatic mode_command(input int lanes, input int epoch, input int expect_block,
                              input int segment_blocks = SegBlocks);
    @(negedge clk_i);
    mode_set_i = 1'b1;
    mode_new_i = '{
        lanes: 3'(lanes),
        segment_kib: 16'(segment_blocks * Pages * 4),
        group_commit: '0,
        epoch: 16'(epoch)
    };
    @(negedge clk_i);
    mode_set_i = 1'b0;
    if (!mode_busy_o) fail("mode command not shown busy in the cycle after it");
    mode_i = mode_new_i;
    seg_blocks = segment_blocks;
    active_lanes = lanes;
    live_empty = int'(ckpt_o.block) == expect_block;
    expect_head = '{block: 16'(expect_block), page: '0, epoch: 16'(epoch)};
    expect_gen_start = 1'b1;
    expect_step = expect_block;
    step_lanes = 0;
    step_accepted = 0;
    for (int lane = 0; lane < MaxLanes; lane++) begin
      for (int block = 0; block < LogBlocks; block++) erased[lane][block] = 1'b0;
    end
  endtask

  // records waiting with no generation open ask for one with their lane count and the segment
  // and epoch of the waiting mode command, placed as for a mode command
  task automatic open_generation(input int expect_block, input int epoch, input int segment_blocks);
    int limit;
    @(negedge clk_i);
    gen_request_i = 1'b1;
    mode_new_i = '{
        lanes: 3'(active_lanes),
        segment_kib: 16'(segment_blocks * Pages * 4),
        group_commit: '0,
        epoch: 16'(epoch)
    };
    seg_blocks = segment_blocks;
    @(negedge clk_i);
    if (idle_o) fail("idle while a generation is asked for");
    limit = 0;
    while (!gen_open_o && limit < 1000) begin
      @(negedge clk_i);
      limit++;
    end
    gen_request_i = 1'b0;
    if (!gen_open_o) fail("no generation opened on request");
    live_empty = int'(ckpt_o.block) == expect_block;
    expect_head = '{block: 16'(expect_block), page: '0, epoch: 16'(epoch)};
    expect_gen_start = 1'b1;
    expect_step = expect_block;
    step_lanes = 0;
    step_accepted = 0;
    for (int lane = 0; lane < MaxLanes; lane++) begin
      for (int block = 0; block < LogBlocks; block++) erased[lane][block] = 1'b0;
    end
  endtask

  task automatic lsn_jump();
    @(negedge clk_i);
    lsn_jump_i = 1'b1;
    @(negedge clk_i);
    lsn_jump_i = 1'b0;
    cycles(1);
  endtask

  task automatic head_write(input int block, input int page);
    @(negedge clk_i);
    head_wr_i = 1'b1;
    head_wdata_i = '{block: 16'(block), page: 8'(page), epoch: head_o.epoch};
    @(negedge clk_i);
    head_wr_i  = 1'b0;
    live_empty = block == int'(ckpt_o.block);
    cycles(1);
    if (head_o.block != 16'(block) || head_o.page != 8'(page)) fail("head write not taken");
    if (loc_valid_o) fail("location valid after a head write");
  endtask

  // stripes taken as offered until the log is full or 20,000 cycles have passed
  task automatic take_until_full();
    int limit;
    take_enable = 1'b1;
    limit = 0;
    while (!log_full_o && limit < 20000) begin
      cycles(1);
      limit++;
    end
    take_enable = 1'b0;
  endtask

  // advance the stripe writer by a number of stripes, moving the checkpoint behind the head
  task automatic run_stripes(input int count, input logic move_ckpt);
    int target;
    int limit;
    target = takes + count;
    take_enable = 1'b1;
    limit = 0;
    while (takes < target && limit < 100000) begin
      cycles(1);
      limit++;
      if (move_ckpt && chance(2) && head_o.block != ckpt_o.block) begin
        take_enable = 1'b0;
        cycles(2);
        write_ckpt((ckpt_o.block + $urandom_range(distance(ckpt_o.block, head_o.block), 1
                   )) % LogBlocks, 1'b1);
        take_enable = 1'b1;
      end
    end
    take_enable = 1'b0;
    cycles(3);
    if (takes < target) fail($sformatf("only %0d of %0d stripes taken", takes, target));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    idle_checks = 0;
    takes = 0;
    steps = 0;
    bad_block_pulses = 0;
    refused_pulses = 0;
    erase_fails = 0;
    ckpt_during_erase = 0;
    fault_expected = 1'b0;
    take_enable = 1'b0;
    take_rate = 50;
    active_lanes = 1;
    expect_step = -1;
    step_lanes = 0;
    step_accepted = 0;
    expect_gen_start = 1'b0;
    expect_head = '0;
    live_empty = 1'b1;
    seg_blocks = SegBlocks;
    for (int lane = 0; lane < MaxLanes; lane++) begin
      lane_failed[lane] = 1'b0;
      lane_erase_busy[lane] = 1'b0;
      lane_step_block[lane] = 0;
      for (int i = 0; i < Entries; i++) ref_table[lane][i] = '0;
      for (int block = 0; block < LogBlocks; block++) erased[lane][block] = 1'b0;
      for (int block = 0; block < LogBlocks + Spares; block++) erase_fail_once[lane][block] = 1'b0;
    end
    mode_i = '{lanes: 3'd1, segment_kib: 16'd256, group_commit: '0, epoch: '0};
    mode_set_i = 1'b0;
    mode_new_i = '0;
    clear_requests();
    erase_done_i = '0;

    rst_ni = 1'b0;
    cycles(3);
    if (loc_valid_o || erase_valid_o != '0 || map_rsp_valid_o != '0 || spare_rsp_valid_o != '0
        || bad_block_o || ckpt_refused_o) begin
      fail("valid output high in reset");
    end
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    cycles(3);

    // no generation pulses_before a mode command
    if (loc_valid_o || erase_valid_o != '0) fail("location or erase pulses_before a mode command");
    if (!idle_o) fail("not idle after reset");
    if (head_o != '0 || ckpt_o != '0) fail("head or checkpoint not zero after reset");

    // firmware table entry, map lookups and the spare list
    write_bbt(1, 0, '{valid: 1'b1, logical: 16'd7, first_page: 8'd2, spare: 16'd20});
    bbt_lane_i  = 2'd1;
    bbt_index_i = 4'd0;
    if (bbt_rdata_o != ref_table[1][0]) fail("table entry does not read back");
    check_map(1, 7, 1);
    check_map(1, 7, 2);
    check_map(1, 7, 3);
    check_map(0, 7, 3);
    check_map(1, 8, 0);
    for (int lane = 0; lane < MaxLanes; lane++) check_spare_used(lane);

    // after reset the checkpoint sits on the empty head
    write_ckpt(5, 1'b0);
    write_ckpt(0, 1'b1);
    write_ckpt(1, 1'b0);

    // first generation at the empty head, where the checkpoint is
    erase_fail_once[2][9] = 1'b1;
    erase_fail_once[1][5] = 1'b1;
    erase_fail_once[1][LogBlocks+1] = 1'b1;
    mode_command(3, 5, 0);
    run_stripes(30, 1'b1);
    check_spare_used(1);
    check_spare_used(2);
    check_table();

    // a checkpoint accepted while an erase is in flight
    take_enable = 1'b1;
    begin
      int limit;
      limit = 0;
      while (!erase_in_flight() && limit < 20000) begin
        cycles(1);
        limit++;
      end
    end
    take_enable = 1'b0;
    if (!erase_in_flight()) fail("no erase in flight to meet a checkpoint write");
    write_ckpt((ckpt_o.block + $urandom_range(distance(ckpt_o.block, head_o.block), 0)) % LogBlocks,
               1'b1);
    run_stripes(12, 1'b1);

    // a program fail on lane 0, then laps with conversions and an erase fail
    program_fail(0, head_o.block, 2);
    check_map(0, head_o.block, 1);
    check_map(0, head_o.block, 2);
    check_map(0, head_o.block, 3);
    for (int lane = 0; lane < MaxLanes; lane++) check_spare_used(lane);
    run_stripes(200, 1'b1);
    for (int lane = 0; lane < MaxLanes; lane++) begin
      for (int block = 0; block < LogBlocks; block++) begin
        for (int page = 0; page < Pages; page += 3) check_map(lane, block, page);
      end
    end
    check_table();

    // log full: the checkpoint stops, the head stalls and the interrupt level rises
    take_until_full();
    cycles(40);
    if (!log_full_o) fail("log full never raised");
    if (loc_valid_o) fail("location valid while the log is full");
    if (!idle_o) fail("not idle with only a refused erase left");
    if (head_o.page != 0 || head_o.block % SegBlocks != 0 || segment_of(
            head_o.block
        ) != segment_of(
            ckpt_o.block
        )) begin
      fail($sformatf(
           "log full with head %0d/%0d and checkpoint %0d", head_o.block, head_o.page, ckpt_o.block
           ));
    end

    // an allocation for the block at the waiting erase pointer, in the cycle of the checkpoint
    // write that releases that erase, redirects it
    write_ckpt(head_o.block, 1'b1, 0, expect_step, 2);
    run_stripes(12, 1'b0);
    if (log_full_o) fail("log full after the checkpoint moved");

    // checkpoint refusals: backward and past the head
    write_ckpt((ckpt_o.block + LogBlocks - 1) % LogBlocks, 1'b0);
    write_ckpt((head_o.block + 1) % LogBlocks, 1'b0);
    write_ckpt(LogBlocks + 1, 1'b0);

    // head write in the middle of a segment, then a mode command starts at block 16
    wait_idle();
    head_write(11, 2);
    write_ckpt(11, 1'b1);
    wait_idle();
    mode_command(2, 9, 16);
    run_stripes(40, 1'b1);

    // records that wait after a head write get a generation without a mode command
    wait_idle();
    if (!gen_open_o) fail("running generation not shown open");
    head_write(5, 3);
    write_ckpt(5, 1'b1);
    if (gen_open_o) fail("generation still open after a head write");
    cycles(50);
    if (loc_valid_o || erase_valid_o != '0) fail("location or erase with no generation open");
    open_generation(GenerationBlocks, 21, 1);

    // a new NEXT_LSN leaves a generation open until its first stripe, and ends it after that
    lsn_jump();
    if (!gen_open_o) fail("generation ended by a new NEXT_LSN before its first stripe");
    run_stripes(12, 1'b1);
    wait_idle();
    lsn_jump();
    if (gen_open_o) fail("generation still open after a new NEXT_LSN");
    cycles(50);
    if (loc_valid_o || erase_valid_o != '0) fail("location or erase after a new NEXT_LSN");
    open_generation(place(head_o.block, head_o.page), 22, SegBlocks);
    run_stripes(12, 1'b1);

    // an empty segment start that is not a multiple of 16 blocks is passed over
    wait_idle();
    head_write(2, 0);
    write_ckpt(2, 1'b1);
    mode_command(2, 14, 16);
    run_stripes(10, 1'b1);

    // the next multiple of 16 after block 16 is past the ring, so the start wraps to block 0
    wait_idle();
    head_write(LogBlocks - 3, 3);
    write_ckpt(LogBlocks - 3, 1'b1);
    mode_command(1, 15, 0);
    run_stripes(10, 1'b1);

    // head and checkpoint on the same block at a multiple of 16: nothing is live, so a mode
    // command starts in the checkpoint's segment
    wait_idle();
    head_write(GenerationBlocks, 0);
    write_ckpt(GenerationBlocks, 1'b1);
    mode_command(2, 10, GenerationBlocks);
    run_stripes(12, 1'b1);

    // segments smaller and larger than the last one start on the same boundaries
    wait_idle();
    mode_command(2, 12, place(head_o.block, head_o.page), 1);
    run_stripes(10, 1'b1);
    wait_idle();
    mode_command(3, 13, place(head_o.block, head_o.page), 4);
    run_stripes(14, 1'b1);
    wait_idle();
    mode_command(3, 16, place(head_o.block, head_o.page), SegBlocks);
    run_stripes(10, 1'b1);

    // a checkpoint of the last lap between the head and the boundary holds the mode command until
    // it moves past the boundary's segment
    wait_idle();
    head_write(5, 0);
    write_ckpt(5, 1'b1);
    head_write(3, 2);
    mode_command(2, 17, GenerationBlocks);
    cycles(200);
    if (!log_full_o || loc_valid_o || erase_valid_o != '0)
      fail("mode command jumped over the checkpoint");
    write_ckpt(10, 1'b1);
    cycles(200);
    if (!log_full_o || loc_valid_o || erase_valid_o != '0)
      fail("mode command jumped over the checkpoint");
    if (!mode_busy_o) fail("mode command not shown busy while it passes over the checkpoint");
    write_ckpt(GenerationBlocks + 1, 1'b1);
    cycles(200);
    if (!log_full_o || loc_valid_o || erase_valid_o != '0)
      fail("mode command did not wait for the checkpoint in its segment");
    if (mode_busy_o) fail("mode command shown busy with the checkpoint in its first segment");
    if (!idle_o) fail("not idle while a mode command waits for the checkpoint");
    write_ckpt(LogBlocks - 1, 1'b1);
    run_stripes(10, 1'b1);
    if (mode_busy_o) fail("mode command still shown busy after its generation started");

    // mode command with the checkpoint in the candidate segment waits for the checkpoint
    wait_idle();
    head_write(0, 0);
    write_ckpt(0, 1'b1);
    head_write(LogBlocks - 2, 1);
    mode_command(4, 11, 0);
    cycles(200);
    if (!log_full_o || loc_valid_o || erase_valid_o != '0)
      fail("mode command did not wait for the checkpoint");
    if (mode_busy_o) fail("mode command shown busy with the checkpoint in its first segment");
    if (!idle_o) fail("not idle while a mode command waits for the checkpoint");
    write_ckpt((ckpt_o.block + 2) % LogBlocks, 1'b1);
    run_stripes(SegBlocks * Pages, 1'b0);
    cycles(100);
    if (!log_full_o || loc_valid_o) fail("head passed the checkpoint's segment");

    program_fail_pair(2, 3);

    // spare exhaustion on lane 3
    for (int i = 0; i < Entries + 1; i++) begin
      program_fail(3, 5, i);
      check_spare_used(3);
    end

    // firmware clears an entry, and its spare is free again
    write_bbt(3, 1,
              '{valid: 1'b0, logical: 16'd5, first_page: 8'd1, spare: ref_table[3][1].spare});
    cycles(2);
    check_spare_used(3);
    check_table();

    // an erase fail on lane 3, whose last entry is taken, stops the log until a mode command
    begin
      int entry;
      int limit;
      int pulses_before;
      entry = ref_entry(3, expect_step);
      erase_fail_once[3][(entry>=0)?int'(ref_table[3][entry].spare) : expect_step] = 1'b1;
      pulses_before = bad_block_pulses;
      fault_expected = 1'b1;
      write_ckpt(head_o.block, 1'b1);
      take_enable = 1'b1;
      limit = 0;
      while (!erase_fault_o && limit < 20000) begin
        cycles(1);
        limit++;
      end
      take_enable = 1'b0;
      if (!erase_fault_o) fail("no erase fault after an erase fail with no entry left");
      wait_idle();
      cycles(50);
      if (!erase_fault_o || loc_valid_o || erase_valid_o != '0)
        fail("log not stopped by the erase fault");
      if (bad_block_pulses != pulses_before) fail("bad-block pulse without a table entry");
      check_table();
      lane_failed[3] = 1'b0;
      mode_command(2, 18, place(head_o.block, head_o.page));
      cycles(2);
      if (erase_fault_o) fail("erase fault not cleared by the mode command");
      fault_expected = 1'b0;
      run_stripes(12, 1'b1);
    end

    // with the checkpoint on the head block a full lap behind, every log block lies ahead of it
    wait_idle();
    head_write(0, 0);
    write_ckpt(0, 1'b1);
    mode_command(2, 19, 0);
    take_until_full();
    cycles(40);
    if (!log_full_o || head_o.block != 0 || head_o.page != 0 || ckpt_o.block != 0) begin
      fail($sformatf(
           "no log full with the head wrapped to the checkpoint (head %0d/%0d)",
           head_o.block,
           head_o.page
           ));
    end
    write_ckpt(7, 1'b1);
    run_stripes(8, 1'b0);
    if (log_full_o) fail("log full after the checkpoint moved a lap on");
    write_ckpt(5, 1'b0);
    write_ckpt((head_o.block + 1) % LogBlocks, 1'b0);
    write_ckpt(15, 1'b1);

    $display("%0d stripes, %0d erase steps, %0d erase fails, %0d bad-block pulses, %0d refusals",
             takes, steps, erase_fails, bad_block_pulses, refused_pulses);
    $display("%0d erase requests checked against the idle flag", idle_checks);
    if (idle_checks == 0) fail("no erase request was checked against the idle flag");
    if (steps < 3 * LogBlocks) fail("too few erase steps to cover the ring");
    if (erase_fails < 3) fail("fewer erase fails than planted");
    if (ckpt_during_erase == 0) fail("no checkpoint was accepted while an erase was in flight");
    tb_unit_pkg::finish_test(errors);
  end

endmodule
