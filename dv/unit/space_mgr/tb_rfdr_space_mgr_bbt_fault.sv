module tb_rfdr_space_mgr_bbt_fault;
  import rfdr_pkg::*;

  `include "tb_space_mgr_harness.svh"

  localparam int Spares = 4;
  localparam int Lanes = 2;
  localparam int Watchdog = 200000;
  // the space manager is given this many cycles after the last erase status to show idle again
  localparam int SettleCycles = 12;

  localparam bbt_entry_t Bait = '{valid: 1'b1, logical: 16'd7, first_page: 8'd2,
                                  spare: 16'(LogBlocks + Spares - 1)};
  localparam bbt_entry_t Taken = '{valid: 1'b1, logical: 16'd5, first_page: '0,
                                   spare: 16'(LogBlocks)};
  localparam bbt_entry_t Partial = '{valid: 1'b1, logical: 16'd2, first_page: 8'd1,
                                     spare: 16'(LogBlocks)};
  localparam int EraseCycles = 6;

  int         errors;
  int         cycle;
  int         alloc_cycles[$];
  int         answer_cycles[$];
  spare_rsp_t answers[$];
  int         fault_cycle;
  bbt_entry_t ref_table   [Lanes][Entries];
  bit         reached     [string];

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // a table change shows on bad_block_o in the cycle after it
  always @(negedge clk_i) begin
    if (rst_ni && bad_block_o) alloc_cycles.push_back(cycle - 1);
    if (rst_ni && spare_rsp_valid_o[1]) begin
      answer_cycles.push_back(cycle);
      answers.push_back(spare_rsp_o[1]);
    end
    if (rst_ni && erase_fault_o && fault_cycle < 0) fault_cycle = cycle;
  end

  task automatic fail(input string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // reference table
  function automatic int ref_free_spare(input int lane);
    for (int block = LogBlocks; block < LogBlocks + Spares; block++) begin
      bit used;
      used = 0;
      for (int i = 0; i < Entries; i++) begin
        if (ref_table[lane][i].valid && int'(ref_table[lane][i].spare) == block) used = 1;
      end
      if (!used) return block;
    end
    return -1;
  endfunction

  function automatic int ref_append_index(input int lane);
    int index = 0;
    for (int i = 0; i < Entries; i++) begin
      if (ref_table[lane][i].valid) index = i + 1;
    end
    return (index < Entries) ? index : -1;
  endfunction

  // the spare of a remap, -1 with no spare or entry left
  function automatic int ref_remap(input int lane, input int logical, input int page);
    int spare;
    int index;
    spare = ref_free_spare(lane);
    index = ref_append_index(lane);
    if (spare < 0 || index < 0) return -1;
    ref_table[lane][index] = '{valid: 1'b1, logical: 16'(logical), first_page: 8'(page),
                               spare: 16'(spare)};
    return spare;
  endfunction

  function automatic string show(input bbt_entry_t entry);
    return $sformatf("{valid %0d, block %0d, page %0d, spare %0d}", entry.valid, entry.logical,
                     entry.first_page, entry.spare);
  endfunction

  // read back through the table port, one entry a cycle
  task automatic check_table(input string name);
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int i = 0; i < Entries; i++) begin
        @(negedge clk_i);
        bbt_lane_i  = 2'(lane);
        bbt_index_i = 4'(i);
        @(negedge clk_i);
        if (bbt_rdata_o != ref_table[lane][i]) begin
          fail($sformatf("%s: lane %0d entry %0d reads %s, expected %s", name, lane, i,
                         show(bbt_rdata_o), show(ref_table[lane][i])));
        end
      end
    end
  endtask

  // The register file judges a write on idle_o in its setup phase and pulses bbt_wr_i in the
  // cycle after. This is the setup phase, entered at a falling edge.
  task automatic judge_write(output bit accepted);
    #4;
    accepted = idle_o;
  endtask

  // the write's fields, held from its setup phase, and its place in the reference
  function automatic void start_write(input int lane, input int index, input bbt_entry_t entry);
    bbt_lane_i = 2'(lane);
    bbt_index_i = 4'(index);
    bbt_wdata_i = entry;
    ref_table[lane][index] = entry;
  endfunction

  task automatic pulse_write(input int lane, input int index, input bbt_entry_t entry);
    start_write(lane, index, entry);
    @(negedge clk_i);
    bbt_wr_i = 1'b1;
    @(negedge clk_i);
    bbt_wr_i = 1'b0;
  endtask

  task automatic write_when_idle(input string name, input int lane, input int index,
                                 input bbt_entry_t entry);
    bit accepted;
    @(negedge clk_i);
    judge_write(accepted);
    if (!accepted) begin
      fail($sformatf("%s: table write refused on an idle space manager", name));
      return;
    end
    pulse_write(lane, index, entry);
  endtask

  task automatic reset_dut();
    rst_ni = 1'b0;
    clear_requests();
    erase_ready_i = '0;
    erase_done_valid_i = '0;
    erase_done_i = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int i = 0; i < Entries; i++) ref_table[lane][i] = '0;
    end
    alloc_cycles.delete();
    answer_cycles.delete();
    answers.delete();
    fault_cycle = -1;
  endtask

  task automatic wait_erase(input int lane, input string name, output bit seen);
    int limit;
    limit = 0;
    while (!erase_valid_o[lane] && limit < 100) begin
      @(negedge clk_i);
      limit++;
    end
    seen = erase_valid_o[lane];
    if (!seen) fail($sformatf("%s: no erase offered on lane %0d", name, lane));
  endtask

  // Lane 0's table is full, and a generation on two lanes erases block 0 on both. Lane 0's erase
  // fails first and ends the generation with an erase fault. Lane 1's fails later, in cycle
  // fail_cycle, and lane 1 still takes its lowest spare and erases it. A table write to the entry
  // that this remap fills is set up offset cycles after the cycle of the remap, and must be
  // refused, because lane 1's erase is under way in every cycle of the sweep. After lane 1's spare
  // is erased the write goes through.
  task automatic erase_race(input string name, input int offset);
    bit seen;
    bit accepted;
    int fail_cycle;
    int setup_cycle;
    int spare;
    int remap_cycle;
    int pulse_cycle;
    int done_cycle;
    int accept_cycle;
    int tries;

    reset_dut();
    for (int i = 0; i < Entries; i++) begin
      write_when_idle(name, 0, i, '{valid: 1'b1, logical: 16'(LogBlocks - Entries + i),
                                     first_page: '0, spare: 16'(LogBlocks + i)});
    end

    @(negedge clk_i);
    mode_set_i = 1'b1;
    mode_new_i = '{lanes: 3'(Lanes), segment_kib: 16'd32, group_commit: '0, epoch: 16'd1};
    @(negedge clk_i);
    mode_set_i = 1'b0;
    mode_i = mode_new_i;
    wait_erase(0, name, seen);
    if (!seen) return;
    if (!erase_valid_o[1] || erase_block_o[0] != '0 || erase_block_o[1] != '0) begin
      fail($sformatf("%s: block 0 not offered on both lanes", name));
      return;
    end
    erase_ready_i[1:0] = 2'b11;
    @(negedge clk_i);
    erase_ready_i[1:0] = 2'b00;
    repeat (3) @(negedge clk_i);

    // lane 0 fails with nothing left
    erase_done_valid_i[0] = 1'b1;
    erase_done_i[0].fail = 1'b1;
    if (ref_remap(0, 0, 0) >= 0) fail($sformatf("%s: lane 0 has a spare left", name));
    @(negedge clk_i);
    erase_done_valid_i[0] = 1'b0;
    erase_done_i[0].fail = 1'b0;

    // lane 1 fails after the fault, with the write set up around its remap
    fail_cycle = cycle + 8;
    setup_cycle = fail_cycle + 1 + offset;
    spare = -1;
    pulse_cycle = -1;
    while (cycle <= setup_cycle + 1 || cycle <= fail_cycle) begin
      bbt_wr_i = cycle == pulse_cycle;
      if (cycle == fail_cycle) begin
        erase_done_valid_i[1] = 1'b1;
        erase_done_i[1].fail = 1'b1;
        spare = ref_remap(1, 0, 0);
      end
      if (cycle == setup_cycle) begin
        judge_write(accepted);
        if (accepted) begin
          fail($sformatf("%s: table write accepted during lane 1's erase, %0d cycles from the remap",
                         name, offset));
          start_write(1, 0, Bait);
          pulse_cycle = cycle + 1;
        end
      end
      @(negedge clk_i);
      erase_done_valid_i[1] = 1'b0;
      erase_done_i[1].fail = 1'b0;
    end
    bbt_wr_i = 1'b0;

    wait_erase(1, name, seen);
    if (!seen) return;
    @(negedge clk_i);
    if (alloc_cycles.size() != 1) begin
      fail($sformatf("%s: %0d table changes, expected lane 1's remap only", name,
                     alloc_cycles.size()));
      return;
    end
    remap_cycle = alloc_cycles[0];
    reached[$sformatf("erase_%0d", setup_cycle + 1 - remap_cycle)] = 1'b1;
    $display("%s: erase fault in cycle %0d, lane 1 remapped block 0 to spare %0d in cycle %0d,",
             name, fault_cycle, erase_block_o[1], remap_cycle,
             " table write set up in cycle %0d refused", setup_cycle);
    if (fault_cycle < 0 || fault_cycle >= remap_cycle) begin
      fail($sformatf("%s: no erase fault ahead of lane 1's remap", name));
    end
    if (int'(erase_block_o[1]) != spare) begin
      fail($sformatf("%s: lane 1 erases block %0d after its failed erase, expected spare %0d",
                     name, erase_block_o[1], spare));
    end

    // lane 1's spare erases, then the write goes through
    erase_ready_i[1] = 1'b1;
    @(negedge clk_i);
    erase_ready_i[1] = 1'b0;
    repeat (5) @(negedge clk_i);
    for (int k = 0; k < 6; k++) begin
      judge_write(accepted);
      if (accepted) fail($sformatf("%s: table write accepted while lane 1 erases its spare", name));
      repeat (2) @(negedge clk_i);
    end
    erase_done_valid_i[1] = 1'b1;
    erase_done_i[1].fail = 1'b0;
    done_cycle = cycle;
    @(negedge clk_i);
    erase_done_valid_i[1] = 1'b0;
    tries = 0;
    forever begin
      judge_write(accepted);
      accept_cycle = cycle;
      if (accepted || cycle > done_cycle + SettleCycles) break;
      tries++;
      repeat (2) @(negedge clk_i);
    end
    if (!accepted) begin
      fail($sformatf("%s: table write still refused %0d cycles after the last erase status", name,
                     cycle - done_cycle));
      return;
    end
    pulse_write(1, 0, Bait);
    $display("%s: table write accepted %0d cycles after the last erase status, %0d refused before",
             name, accept_cycle - done_cycle, tries);
    repeat (3) @(negedge clk_i);
    if (erase_valid_o != '0) fail($sformatf("%s: an erase offered after the erase fault", name));
    check_table(name);
  endtask

  // A spare request on lane 1, raised in cycle request_cycle, and a table write to the entry it
  // fills, set up offset cycles after the cycle of its remap. The write is refused from the
  // request up to its answer, and otherwise goes through: ahead of the request the remap follows
  // the write, after the answer the write replaces the remap's entry.
  task automatic request_race(input string name, input int offset);
    bit accepted;
    bit refuse;
    int request_cycle;
    int setup_cycle;
    int remap_cycle;
    int answer_cycle;
    int pulse_cycle;
    int spare;
    bit write_first;

    reset_dut();
    @(negedge clk_i);
    mode_set_i = 1'b1;
    mode_new_i = '{lanes: 3'(Lanes), segment_kib: 16'd32, group_commit: '0, epoch: 16'd1};
    @(negedge clk_i);
    mode_set_i = 1'b0;
    mode_i = mode_new_i;

    // the generation's first step, with every erase passing
    for (int lane = 0; lane < Lanes; lane++) begin
      bit seen;
      wait_erase(lane, name, seen);
      if (!seen) return;
    end
    erase_ready_i[1:0] = 2'b11;
    @(negedge clk_i);
    erase_ready_i[1:0] = 2'b00;
    repeat (3) @(negedge clk_i);
    for (int step = 0; step < 4; step++) begin
      int limit;
      erase_done_valid_i[1:0] = 2'b11;
      @(negedge clk_i);
      erase_done_valid_i[1:0] = 2'b00;
      limit = 0;
      while (erase_valid_o[1:0] != 2'b11 && limit < 20) begin
        @(negedge clk_i);
        limit++;
      end
      if (erase_valid_o[1:0] != 2'b11) break;
      erase_ready_i[1:0] = 2'b11;
      @(negedge clk_i);
      erase_ready_i[1:0] = 2'b00;
      repeat (2) @(negedge clk_i);
    end
    repeat (4) @(negedge clk_i);
    if (!idle_o) begin
      fail($sformatf("%s: space manager not idle after the erase-ahead", name));
      return;
    end

    request_cycle = cycle + 4;
    // the remap follows the request by a cycle
    setup_cycle = request_cycle + 1 + offset;
    write_first = 1'b0;
    spare = -1;
    pulse_cycle = -1;
    while (cycle <= setup_cycle + 1 || cycle <= request_cycle) begin
      bbt_wr_i = cycle == pulse_cycle;
      if (cycle == request_cycle) begin
        spare_req_valid_i[1] = 1'b1;
        spare_req_i[1] = '{block: 16'd9, page: 8'd2};
        if (!write_first) spare = ref_remap(1, 9, 2);
      end
      if (cycle == setup_cycle) begin
        judge_write(accepted);
        if (accepted) begin
          write_first = cycle < request_cycle;
          start_write(1, 0, Taken);
          pulse_cycle = cycle + 1;
          if (write_first) spare = ref_remap(1, 9, 2);
        end
      end
      @(negedge clk_i);
      spare_req_valid_i[1] = 1'b0;
    end
    bbt_wr_i = 1'b0;
    repeat (6) @(negedge clk_i);

    if (alloc_cycles.size() != 1 || answer_cycles.size() != 1) begin
      fail($sformatf("%s: %0d table changes and %0d answers to one spare request", name,
                     alloc_cycles.size(), answer_cycles.size()));
      return;
    end
    remap_cycle = alloc_cycles[0];
    answer_cycle = answer_cycles[0];
    refuse = setup_cycle >= request_cycle && setup_cycle <= answer_cycle;
    reached[$sformatf("request_%0d", setup_cycle + 1 - remap_cycle)] = 1'b1;
    $display("%s: request in cycle %0d, remap in cycle %0d, answer in cycle %0d,", name,
             request_cycle, remap_cycle, answer_cycle,
             " write set up in cycle %0d %s, spare %0d", setup_cycle,
             accepted ? "accepted" : "refused", answers[0].spare);
    if (accepted == refuse) begin
      fail($sformatf("%s: table write set up in cycle %0d %s, the request waits from cycle %0d to %0d",
                     name, setup_cycle, accepted ? "accepted" : "refused", request_cycle,
                     answer_cycle));
    end
    if (!answers[0].ok || int'(answers[0].spare) != spare) begin
      fail($sformatf("%s: lane 1 given spare %0d (ok %0d), expected %0d", name,
                     answers[0].spare, answers[0].ok, spare));
    end
    check_table(name);
  endtask

  // Lanes 0 and 1 take every erase offered and pass it EraseCycles later. Lane 1's entry for
  // block 2 starts at page 1, so the erase-ahead converts it when it reaches block 2. A table
  // write to that entry is set up setup cycles after the mode command, or none with setup < 0.
  task automatic convert_run(input string name, input int setup, output int conversion,
                             output bit accepted);
    int start;
    int pulse_cycle;
    int due[Lanes];

    reset_dut();
    write_when_idle(name, 1, 0, Partial);
    @(negedge clk_i);
    start = cycle;
    mode_set_i = 1'b1;
    mode_new_i = '{lanes: 3'(Lanes), segment_kib: 16'd32, group_commit: '0, epoch: 16'd1};
    @(negedge clk_i);
    mode_set_i = 1'b0;
    mode_i = mode_new_i;
    foreach (due[lane]) due[lane] = -1;
    pulse_cycle = -1;
    accepted = 1'b0;
    while (cycle < start + 200) begin
      bbt_wr_i = cycle == pulse_cycle;
      erase_ready_i = '0;
      erase_done_valid_i = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (erase_valid_o[lane]) begin
          erase_ready_i[lane] = 1'b1;
          due[lane] = cycle + EraseCycles;
        end else if (cycle == due[lane]) begin
          erase_done_valid_i[lane] = 1'b1;
        end
      end
      if (setup >= 0 && cycle == start + setup) begin
        judge_write(accepted);
        if (accepted) begin
          start_write(1, 0, Bait);
          pulse_cycle = cycle + 1;
        end
      end
      @(negedge clk_i);
    end
    bbt_wr_i = 1'b0;
    erase_ready_i = '0;
    erase_done_valid_i = '0;
    conversion = (alloc_cycles.size() == 1) ? alloc_cycles[0] - start : -1;
    if (alloc_cycles.size() != 1) begin
      fail($sformatf("%s: %0d table changes, expected the conversion of block 2 only", name,
                     alloc_cycles.size()));
    end
    ref_table[1][0].first_page = '0;
  endtask

  // a table write set up around the conversion is refused, because the erase step that makes it
  // is ready to start or under way
  task automatic convert_race(input int offset);
    int conversion;
    int setup;
    bit accepted;
    string name;
    name = $sformatf("convert_%0d", offset);
    convert_run(name, -1, conversion, accepted);
    if (conversion < 0) return;
    setup = conversion + offset;
    convert_run(name, setup, conversion, accepted);
    reached[$sformatf("convert_%0d", setup + 1 - conversion)] = 1'b1;
    $display("%s: block 2 converted %0d cycles after the mode command, table write set up at %0d %s",
             name, conversion, setup, accepted ? "accepted" : "refused");
    if (accepted) fail($sformatf("%s: table write accepted beside the conversion", name));
    if (!idle_o) fail($sformatf("%s: not idle after the erase-ahead", name));
    check_table(name);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_ni = 1'b0;
    mode_i = '{lanes: 3'd1, segment_kib: 16'd32, group_commit: '0, epoch: '0};
    mode_set_i = 1'b0;
    mode_new_i = mode_i;
    loc_take_i = 1'b0;
    erase_ready_i = '0;
    erase_done_valid_i = '0;
    erase_done_i = '0;
    clear_requests();

    for (int offset = -3; offset <= 2; offset++) begin
      erase_race($sformatf("erase_after_fault_%0d", offset), offset);
    end
    for (int offset = -4; offset <= 2; offset++) begin
      request_race($sformatf("request_%0d", offset), offset);
    end
    for (int offset = -3; offset <= 2; offset++) begin
      convert_race(offset);
    end

    // the table change in the cycle of the write's pulse and in the cycle before it
    foreach (reached[key]) $display("reached %s", key);
    for (int gap = 0; gap <= 1; gap++) begin
      if (!reached.exists($sformatf("erase_%0d", gap)))
        fail($sformatf("no write pulse %0d cycles after lane 1's remap after the fault", gap));
      if (!reached.exists($sformatf("request_%0d", gap)))
        fail($sformatf("no write pulse %0d cycles after a spare request's remap", gap));
      if (!reached.exists($sformatf("convert_%0d", gap)))
        fail($sformatf("no write pulse %0d cycles after a conversion", gap));
    end

    tb_unit_pkg::finish_test(errors);
  end

endmodule
