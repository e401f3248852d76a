module tb_rfdr_space_mgr_bbt_race;
  import rfdr_pkg::*;

  `include "tb_space_mgr_harness.svh"

  localparam int Spares = 4;
  // a spare request is answered two cycles after it is raised, or up to two cycles later when it
  // meets a firmware write to the lane's table
  localparam int MaxSpareLatency = 4;

  // lane 0 table entries written by firmware
  localparam bbt_entry_t Held0 = '{valid: 1'b1, logical: 16'd5, first_page: 8'd1,
                                   spare: 16'(LogBlocks)};
  localparam bbt_entry_t Held1 = '{valid: 1'b1, logical: 16'd6, first_page: 8'd3,
                                   spare: 16'(LogBlocks + 1)};
  localparam bbt_entry_t Taken = '{valid: 1'b1, logical: 16'd5, first_page: '0,
                                   spare: 16'(LogBlocks)};
  localparam bbt_entry_t Freed = '{valid: 1'b0, logical: 16'd5, first_page: 8'd1,
                                   spare: 16'(LogBlocks)};

  int                              errors;
  int                              cycle;
  int                              responses;
  int                              response_cycle;
  spare_rsp_t                      response;
  int                              bad_block_pulses;
  bbt_entry_t                      ref_table        [Entries];

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni && spare_rsp_valid_o[0]) begin
      response = spare_rsp_o[0];
      response_cycle = cycle;
      responses++;
    end
    if (rst_ni && bad_block_o) bad_block_pulses++;
  end

  task automatic fail(input string message);
    $display("ERROR: %s", message);
    errors++;
  endtask

  // reference table of lane 0
  function automatic int ref_free_spare();
    for (int block = LogBlocks; block < LogBlocks + Spares; block++) begin
      bit used;
      used = 0;
      for (int i = 0; i < Entries; i++) begin
        if (ref_table[i].valid && int'(ref_table[i].spare) == block) used = 1;
      end
      if (!used) return block;
    end
    return -1;
  endfunction

  // a new entry goes after the highest valid one
  function automatic int ref_append_index();
    int index = 0;
    for (int i = 0; i < Entries; i++) begin
      if (ref_table[i].valid) index = i + 1;
    end
    return (index < Entries) ? index : -1;
  endfunction

  function automatic string show(input bbt_entry_t entry);
    return $sformatf("{valid %0d, block %0d, page %0d, spare %0d}", entry.valid, entry.logical,
                     entry.first_page, entry.spare);
  endfunction

  task automatic check_table(input string name);
    for (int i = 0; i < Entries; i++) begin
      if (u_dut.table_q[0][i] != ref_table[i]) begin
        fail($sformatf("%s: lane 0 entry %0d holds %s, expected %s", name, i,
                       show(u_dut.table_q[0][i]), show(ref_table[i])));
      end
    end
    for (int i = 0; i < Entries; i++) begin
      for (int k = i + 1; k < Entries; k++) begin
        if (u_dut.table_q[0][i].valid && u_dut.table_q[0][k].valid &&
            u_dut.table_q[0][i].spare == u_dut.table_q[0][k].spare) begin
          fail($sformatf("%s: lane 0 entries %0d and %0d both hold spare %0d", name, i, k,
                         u_dut.table_q[0][i].spare));
        end
      end
    end
  endtask

  // firmware write pulse, driven after a falling edge
  task automatic pulse_bbt(input int index, input bbt_entry_t entry);
    bbt_wr_i = 1'b1;
    bbt_lane_i = 2'd0;
    bbt_index_i = 4'(index);
    bbt_wdata_i = entry;
    ref_table[index] = entry;
  endtask

  task automatic write_bbt(input int index, input bbt_entry_t entry);
    @(negedge clk_i);
    pulse_bbt(index, entry);
    @(negedge clk_i);
    bbt_wr_i = 1'b0;
    repeat (4) @(negedge clk_i);
  endtask

  task automatic reset_dut();
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);
    for (int i = 0; i < Entries; i++) ref_table[i] = '0;
  endtask

  // A firmware table write and a program-fail spare request on lane 0, the request raised gap
  // cycles after the write pulse (0 is the pulse's own cycle). The write counts as in the table
  // from the cycle after its pulse, and every allocation here comes after that.
  task automatic write_then_request(input string name, input int index, input bbt_entry_t entry,
                                    input int gap);
    int expected;
    int append;
    int responses_before;
    int request_cycle;
    int latency;
    @(negedge clk_i);
    pulse_bbt(index, entry);
    expected = ref_free_spare();
    append = ref_append_index();
    responses_before = responses;
    for (int k = 0; k <= gap; k++) begin
      if (k == gap) begin
        spare_req_valid_i[0] = 1'b1;
        spare_req_i[0] = '{block: 16'd9, page: 8'd2};
        request_cycle = cycle;
      end
      @(negedge clk_i);
      bbt_wr_i = 1'b0;
      spare_req_valid_i[0] = 1'b0;
    end
    repeat (MaxSpareLatency + 2) @(negedge clk_i);
    if (responses != responses_before + 1) begin
      fail($sformatf("%s: %0d spare responses to one request", name, responses - responses_before));
      return;
    end
    // the monitor counts the edge that samples the response, a cycle after it is shown
    latency = response_cycle - request_cycle - 1;
    $display("%s: request %0d cycles after the table write, spare %0d (ok %0d) %0d cycles later,",
             name, gap, response.spare, response.ok, latency, " expected %0d", expected);
    if (latency < 2 || latency > MaxSpareLatency) begin
      fail($sformatf("%s: spare response %0d cycles after the request", name, latency));
    end
    if (expected < 0 || append < 0) begin
      if (response.ok) fail($sformatf("%s: spare %0d given with none left", name, response.spare));
    end else begin
      if (!response.ok || int'(response.spare) != expected) begin
        fail($sformatf("%s: spare %0d (ok %0d) given while spare %0d is the lowest unused one",
                       name, response.spare, response.ok, expected));
      end
      ref_table[append] = '{valid: 1'b1, logical: 16'd9, first_page: 8'd2, spare: 16'(expected)};
    end
    check_table(name);
  endtask

  // A generation on lane 0 whose first erase (block 0) fails, and a firmware table write whose
  // pulse comes gap cycles before the failing status. The failed block takes the lowest spare not
  // in the table with the written entry, and that spare is erased next.
  task automatic write_then_erase_fail(input string name, input int index, input bbt_entry_t entry,
                                       input int gap);
    int expected;
    int append;
    int limit;
    int pulses_before;
    @(negedge clk_i);
    mode_set_i = 1'b1;
    mode_new_i = '{lanes: 3'd1, segment_kib: 16'd32, group_commit: '0, epoch: 16'd1};
    @(negedge clk_i);
    mode_set_i = 1'b0;
    mode_i = mode_new_i;
    limit = 0;
    while (!erase_valid_o[0] && limit < 100) begin
      @(negedge clk_i);
      limit++;
    end
    if (!erase_valid_o[0] || erase_block_o[0] != '0) begin
      fail($sformatf("%s: no erase of block 0 after the mode command", name));
      return;
    end
    erase_ready_i[0] = 1'b1;
    @(negedge clk_i);
    erase_ready_i[0] = 1'b0;
    repeat (3) @(negedge clk_i);

    pulses_before = bad_block_pulses;
    pulse_bbt(index, entry);
    expected = ref_free_spare();
    append = ref_append_index();
    for (int k = 0; k <= gap; k++) begin
      if (k == gap) begin
        erase_done_valid_i[0] = 1'b1;
        erase_done_i[0].fail = 1'b1;
      end
      @(negedge clk_i);
      bbt_wr_i = 1'b0;
      erase_done_valid_i[0] = 1'b0;
      erase_done_i[0].fail = 1'b0;
    end
    limit = 0;
    while (!erase_valid_o[0] && limit < 10) begin
      @(negedge clk_i);
      limit++;
    end
    if (!erase_valid_o[0]) begin
      fail($sformatf("%s: no spare erased after the failed erase", name));
      return;
    end
    $display("%s: erase fail %0d cycles after the table write, spare %0d erased, expected %0d",
             name, gap, erase_block_o[0], expected);
    if (int'(erase_block_o[0]) != expected) begin
      fail($sformatf("%s: failed erase took spare %0d while spare %0d is the lowest unused one",
                     name, erase_block_o[0], expected));
    end
    ref_table[append] = '{valid: 1'b1, logical: 16'd0, first_page: 8'd0, spare: 16'(expected)};
    erase_ready_i[0] = 1'b1;
    @(negedge clk_i);
    erase_ready_i[0] = 1'b0;
    repeat (3) @(negedge clk_i);
    erase_done_valid_i[0] = 1'b1;
    erase_done_i[0].fail = 1'b0;
    @(negedge clk_i);
    erase_done_valid_i[0] = 1'b0;
    repeat (3) @(negedge clk_i);
    if (bad_block_pulses != pulses_before + 1) begin
      fail($sformatf("%s: %0d bad-block pulses for one remap", name,
                     bad_block_pulses - pulses_before));
    end
    if (erase_fault_o) fail($sformatf("%s: erase fault with a spare left", name));
    check_table(name);
  endtask

  // the race at every gap from the pulse's own cycle to three cycles after it, after the first
  // held entries of the table are written
  task automatic race_at_gaps(input string name, input bit erase, input int held,
                              input bbt_entry_t entry);
    for (int gap = 0; gap <= 3; gap++) begin
      reset_dut();
      if (held > 0) write_bbt(0, Held0);
      if (held > 1) write_bbt(1, Held1);
      if (erase) write_then_erase_fail($sformatf("%s_%0d", name, gap), 0, entry, gap);
      else write_then_request($sformatf("%s_%0d", name, gap), 0, entry, gap);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    responses = 0;
    bad_block_pulses = 0;
    rst_ni = 1'b0;
    mode_i = '{lanes: 3'd1, segment_kib: 16'd32, group_commit: '0, epoch: '0};
    mode_set_i = 1'b0;
    mode_new_i = mode_i;
    loc_take_i = 1'b0;
    erase_ready_i = '0;
    erase_done_valid_i = '0;
    erase_done_i = '0;
    clear_requests();

    // program fail after firmware takes or frees the lowest spare
    race_at_gaps("program_take", 1'b0, 0, Taken);
    race_at_gaps("program_free", 1'b0, 2, Freed);

    // erase fail after firmware takes or frees the lowest spare
    race_at_gaps("erase_take", 1'b1, 0, Taken);
    race_at_gaps("erase_free", 1'b1, 1, Freed);

    tb_unit_pkg::finish_test(errors);
  end

endmodule
