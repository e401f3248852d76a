module tb_rfdr_space_mgr_take_fault;
  import rfdr_pkg::*;

  `include "tb_space_mgr_harness.svh"

  localparam int FailingErase = 3;
  localparam longint Watchdog = 20000;

  longint                          cycle;
  int                              errors;
  bit                              race;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Lane 0 erases every block it is asked to after a few cycles. Its erase number FailingErase
  // fails, and with the bad-block table full that ends the generation.
  int unsigned erases;
  longint      erase_due;
  bit          erase_busy;
  bit          erase_fail;
  longint      fail_status_cycle;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_ready_i      <= '0;
      erase_done_valid_i <= '0;
      erase_done_i       <= '0;
      erases             <= 0;
      erase_busy         <= 1'b0;
      fail_status_cycle  <= 0;
    end else begin
      erase_ready_i      <= 4'b0001 & {4{!erase_busy}};
      erase_done_valid_i <= '0;
      if (erase_valid_o[0] && erase_ready_i[0]) begin
        erase_busy <= 1'b1;
        erase_due  <= cycle + 20;
        erase_fail <= erases + 1 == FailingErase;
        erases     <= erases + 1;
      end
      if (erase_busy && cycle == erase_due) begin
        erase_busy            <= 1'b0;
        erase_done_valid_i[0] <= 1'b1;
        erase_done_i[0].fail  <= erase_fail;
        if (erase_fail) fail_status_cycle <= cycle + 1;
      end
    end
  end

  // Stripe writer stand-in: it decides from loc_valid_o and erase_fault_o in one cycle and raises
  // loc_take_i in the next, as go and loc_take_q do. With +race it decides in the cycle after the
  // failing erase status, in which the space manager turns the fail into an erase fault, and
  // without it that one cycle is left out.
  bit     decide;
  bit     taking;
  longint takes;
  longint take_cycle;
  head_t  head_at_take;

  always_comb begin
    decide = 1'b0;
    if (race) begin
      decide = fail_status_cycle != 0 && cycle == fail_status_cycle + 1 && loc_valid_o &&
          !erase_fault_o;
    end else begin
      decide = taking && loc_valid_o && !erase_fault_o && !loc_take_i &&
          (fail_status_cycle == 0 || cycle > fail_status_cycle + 1);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_take_i <= 1'b0;
      takes      <= 0;
    end else begin
      loc_take_i <= decide;
      if (decide) begin
        head_at_take <= head_o;
        take_cycle   <= cycle + 1;
      end
      if (loc_take_i) takes <= takes + 1;
    end
  end

  initial begin
    race = $test$plusargs("race");
    errors = 0;
    cycle = 0;
    taking = 1'b0;
    rst_ni = 1'b0;
    mode_i = '{lanes: 3'd1, segment_kib: 16'(SegBlocks * Pages * 4), group_commit: '0, epoch: '0};
    mode_set_i = 1'b0;
    mode_new_i = mode_i;
    clear_requests();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    // fill lane 0's table with blocks the generation does not reach before the fault
    for (int i = 0; i < Entries; i++) begin
      bbt_wr_i = 1'b1;
      bbt_lane_i = 2'd0;
      bbt_index_i = 4'(i);
      bbt_wdata_i = '{valid: 1'b1, logical: 16'(15 + i), first_page: '0, spare: 16'(LogBlocks + i)};
      @(negedge clk_i);
      bbt_wr_i = 1'b0;
      @(negedge clk_i);
    end

    // one lane from block 0
    mode_set_i = 1'b1;
    mode_new_i = '{lanes: 3'd1, segment_kib: 16'(SegBlocks * Pages * 4), group_commit: '0,
                   epoch: 16'd3};
    @(negedge clk_i);
    mode_set_i = 1'b0;
    mode_i = mode_new_i;

    // without +race the stand-in takes every offer as it comes
    taking = !race;
    wait (erase_fault_o || cycle > Watchdog - 100);
    repeat (20) @(negedge clk_i);

    if (!erase_fault_o) fail("no erase fault");
    $display("erases %0d, failing status in cycle %0d, takes %0d, last take in cycle %0d of %0d/%0d",
             erases, fail_status_cycle, takes, take_cycle, head_at_take.block, head_at_take.page);
    if (race) begin
      if (takes != 1) fail($sformatf("%0d takes, the stand-in took once", takes));
      if (head_o == head_at_take)
        fail($sformatf("a take raised in cycle %0d for location %0d/%0d left the head there",
                       take_cycle, head_at_take.block, head_at_take.page));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
