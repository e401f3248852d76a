module tb_rfdr_space_mgr_lsn_end;
  import rfdr_pkg::*;
  import tb_unit_pkg::*;

  `include "tb_space_mgr_harness.svh"

  localparam int LastOffset = 12;
  localparam int PlaceLimit = 200;
  localparam int EraseCycles = 6;
  localparam int Watchdog = 400000;

  int     cycle;
  int     errors;
  int     round;
  int     takes;
  logic   take_enable;
  logic   erase_busy;
  int     erase_due;
  int     mode_cycles;
  int     open_cycles;
  epoch_t epoch;

  `include "tb_space_mgr_check.svh"

  function automatic void fail(input string message);
    errors++;
    $display("ERROR in round %0d at cycle %0d: %s", round, cycle, message);
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      finish_test(errors + 1);
    end
  end

  // lane 0 erases every block in EraseCycles cycles without a fail
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_ready_i      <= '0;
      erase_done_valid_i <= '0;
      erase_done_i       <= '0;
      erase_busy         <= 1'b0;
    end else begin
      erase_ready_i      <= 4'b0001 & {4{!erase_busy}};
      erase_done_valid_i <= '0;
      if (erase_valid_o[0] && erase_ready_i[0]) begin
        erase_busy <= 1'b1;
        erase_due  <= cycle + EraseCycles;
      end
      if (erase_busy && cycle == erase_due) begin
        erase_busy            <= 1'b0;
        erase_done_valid_i[0] <= 1'b1;
      end
    end
  end

  // stripe writer stand-in, one take for every other offer
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_take_i <= 1'b0;
      takes      <= 0;
    end else begin
      loc_take_i <= take_enable && loc_valid_o && !loc_take_i;
      if (loc_take_i) takes <= takes + 1;
    end
  end

  `include "tb_space_mgr_waits.svh"

  task automatic take_stripes(input int count);
    int target;
    int limit;
    target = takes + count;
    take_enable = 1'b1;
    limit = 0;
    while (takes < target && limit < 20000) begin
      cycles(1);
      limit++;
    end
    take_enable = 1'b0;
    cycles(1);
    if (takes < target) fail($sformatf("%0d of %0d stripes taken", count - target + takes, count));
  endtask

  // a checkpoint on the head block keeps the next generation's placement from waiting
  task automatic ckpt_to_head();
    wait_idle();
    @(negedge clk_i);
    ckpt_wr_i = 1'b1;
    ckpt_wdata_i = '{block: head_o.block, lsn: '0, epoch: head_o.epoch};
    @(negedge clk_i);
    ckpt_wr_i = 1'b0;
    if (ckpt_refused_o) fail("checkpoint on the head block refused");
  endtask

  // the first offer of a new generation starts it with the epoch it was placed with
  task automatic check_first_offer(input epoch_t expected, input string what);
    int limit;
    limit = 0;
    while (!loc_valid_o && limit < 5000) begin
      cycles(1);
      limit++;
    end
    if (!loc_valid_o) begin
      fail($sformatf("%s: no location offered", what));
    end else if (!loc_o.gen_start || loc_o.epoch != expected) begin
      fail($sformatf(
           "%s: first offer with generation start %0b and epoch %0d, expected 1 and %0d",
           what,
           loc_o.gen_start,
           loc_o.epoch,
           expected
           ));
    end
  endtask

  // A negative offset sends no pulse. Returns the cycles from the command to an open generation.
  task automatic mode_command(input int offset, input epoch_t new_epoch, output int open_after);
    int limit;
    ckpt_to_head();
    wait_idle();
    @(negedge clk_i);
    mode_set_i = 1'b1;
    mode_new_i = '{
        lanes: 3'd1,
        segment_kib: 16'(SegBlocks * Pages * 4),
        group_commit: '0,
        epoch: new_epoch
    };
    lsn_jump_i = offset == 0;
    @(negedge clk_i);
    mode_set_i = 1'b0;
    lsn_jump_i = 1'b0;
    mode_i = mode_new_i;
    open_after = 1;
    limit = 0;
    while ((mode_busy_o || !gen_open_o) && limit < PlaceLimit) begin
      lsn_jump_i = offset == open_after;
      if (!mode_busy_o && !gen_open_o) begin
        fail($sformatf("mode command done with no generation open (pulse %0d cycles in)", offset));
        limit = PlaceLimit;
      end
      @(negedge clk_i);
      lsn_jump_i = 1'b0;
      open_after++;
      limit++;
    end
    if (!gen_open_o) fail("no generation opened for the mode command");
    for (int elapsed = open_after; elapsed <= offset; elapsed++) begin
      lsn_jump_i = offset == elapsed;
      @(negedge clk_i);
      lsn_jump_i = 1'b0;
    end
    if (!gen_open_o) fail("a new NEXT_LSN ended a generation before its first stripe");
  endtask

  // waiting records ask for a generation until one is open
  task automatic open_generation(input int offset, input epoch_t new_epoch, output int open_after);
    ckpt_to_head();
    wait_idle();
    @(negedge clk_i);
    gen_request_i = 1'b1;
    mode_new_i = '{
        lanes: 3'd1,
        segment_kib: 16'(SegBlocks * Pages * 4),
        group_commit: '0,
        epoch: new_epoch
    };
    open_after = 0;
    while (!gen_open_o && open_after < PlaceLimit) begin
      lsn_jump_i = offset == open_after;
      @(negedge clk_i);
      lsn_jump_i = 1'b0;
      open_after++;
    end
    gen_request_i = 1'b0;
    if (!gen_open_o) fail("no generation opened for waiting records");
    for (int elapsed = open_after; elapsed <= offset; elapsed++) begin
      lsn_jump_i = offset == elapsed;
      @(negedge clk_i);
      lsn_jump_i = 1'b0;
    end
    if (!gen_open_o) fail("a new NEXT_LSN ended a generation before its first stripe");
  endtask

  // a new NEXT_LSN while a used generation erases ends it, and the erase under way is finished
  task automatic end_while_erasing(input int offset);
    int   limit;
    logic erase_valid_before;
    limit = 0;
    take_enable = 1'b1;
    while (!erase_busy && limit < 20000) begin
      cycles(1);
      limit++;
    end
    take_enable = 1'b0;
    cycles(1);
    if (!erase_busy) fail("no erase under way in a running generation");
    cycles(offset % EraseCycles);
    if (!gen_open_o || loc_o.gen_start) fail("generation not running before the pulse");
    lsn_jump_i = 1'b1;
    @(negedge clk_i);
    lsn_jump_i = 1'b0;
    if (gen_open_o) fail("generation still open after a new NEXT_LSN while erasing");

    // an erase request raised by a step started with the pulse is already up here
    erase_valid_before = erase_valid_o[0];
    repeat (4 * EraseCycles) begin
      @(negedge clk_i);
      if (erase_valid_o[0] && !erase_valid_before) fail("erase started after the generation ended");
      erase_valid_before = erase_valid_o[0];
    end
    if (erase_busy || erase_valid_o != '0) fail("erase left under way after the generation ended");
    if (loc_valid_o) fail("location offered after the generation ended");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    take_enable = 1'b0;
    mode_i = '{
        lanes: 3'd1,
        segment_kib: 16'(SegBlocks * Pages * 4),
        group_commit: '0,
        epoch: '0
    };
    mode_set_i = 1'b0;
    mode_new_i = mode_i;
    clear_requests();

    // In media fault a new NEXT_LSN reaches the manager whatever it is doing, so each round sends
    // one a cycle later into each step than the round before. The first round sends none.
    for (round = -1; round <= LastOffset; round++) begin
      int open_after;
      rst_ni = 1'b0;
      cycles(3);
      rst_ni = 1'b1;
      cycles(2);
      epoch = epoch_t'(100 * (round + 2));

      // a first generation that has programmed stripes
      mode_command(-1, epoch, open_after);
      check_first_offer(epoch, "first generation");
      take_stripes(5);

      // a mode command that meets the pulse, then a used generation ended by it while idle
      mode_command(round, epoch + 1, open_after);
      if (round < 0) mode_cycles = open_after;
      else if (open_after != mode_cycles)
        fail($sformatf(
             "mode command opened its generation after %0d cycles, %0d without a pulse",
             open_after,
             mode_cycles
             ));
      check_first_offer(epoch + 1, "mode command");
      take_stripes(3);
      wait_idle();
      lsn_jump_i = 1'b1;
      @(negedge clk_i);
      lsn_jump_i = 1'b0;
      if (gen_open_o) fail("generation still open after a new NEXT_LSN");

      // the generation for waiting records meets the pulse
      open_generation(round, epoch + 2, open_after);
      if (round < 0) open_cycles = open_after;
      else if (open_after != open_cycles)
        fail($sformatf(
             "waiting records got a generation after %0d cycles, %0d without a pulse",
             open_after,
             open_cycles
             ));
      check_first_offer(epoch + 2, "generation for waiting records");
      take_stripes(3);

      if (round >= 0) end_while_erasing(round);
    end
    $display("%0d rounds, %0d cycles to open for a mode command, %0d for waiting records",
             LastOffset + 2, mode_cycles, open_cycles);
    finish_test(errors);
  end

endmodule
