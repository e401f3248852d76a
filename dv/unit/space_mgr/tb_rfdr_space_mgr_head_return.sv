module tb_rfdr_space_mgr_head_return;
  import rfdr_pkg::*;
  import tb_unit_pkg::*;

  `include "tb_space_mgr_harness.svh"

  localparam int GenerationBlocks = 16;
  localparam int EraseCycles = 20;
  localparam int ProgramCycles = 60;
  localparam int LongProgramCycles = 200;
  localparam int WaitLimit = 5000;
  localparam int Watchdog = 400000;
  // logical blocks that fill lane 0's table, away from every block that the cases erase
  localparam int TableBase = 8;

  typedef enum int {
    ProgramFirst,
    ProgramFirstHeadWrite,
    ProgramSecond,
    EraseLateTake,
    EraseRunningFirst,
    EraseProgrammed,
    EraseBeforeTake
  } case_e;

  int     cycle;
  int     errors;
  string  name;

  // The head as the specification moves it. Every take of the stand-in is of a standing offer or
  // of the offer of an erase fault's cycle, and moves the head one page.
  head_t  model_head;

  always @(posedge clk_i) begin
    if (rst_ni && loc_take_i) model_head.page = model_head.page + 8'd1;
  end

  `include "tb_space_mgr_check.svh"

  function automatic void fail(input string message);
    errors++;
    $display("ERROR in %s at cycle %0d: %s", name, cycle, message);
  endfunction

  function automatic string show(input head_t head);
    return $sformatf("%0d/%0d epoch %0d", head.block, head.page, head.epoch);
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      finish_test(errors + 1);
    end
  end

  // Lane 0 erases every block in EraseCycles cycles. The erase of fail_block fails once when armed,
  // and with lane 0's table full that is an erase fault.
  bit     erase_busy;
  int     erase_due;
  bit     erase_fail;
  int     fail_block;
  bit     fail_armed;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_ready_i      <= '0;
      erase_done_valid_i <= '0;
      erase_done_i       <= '0;
      erase_busy         <= 1'b0;
    end else begin
      erase_ready_i      <= 4'b0001 & {4{!erase_busy}};
      erase_done_valid_i <= '0;
      erase_done_i       <= '0;
      if (erase_valid_o[0] && erase_ready_i[0]) begin
        erase_busy <= 1'b1;
        erase_due  <= cycle + EraseCycles;
        erase_fail <= fail_armed && int'(erase_block_o[0]) == fail_block;
      end
      if (erase_busy && cycle == erase_due) begin
        erase_busy            <= 1'b0;
        erase_done_valid_i[0] <= 1'b1;
        erase_done_i[0].fail  <= erase_fail;
        if (erase_fail) fail_armed = 1'b0;
      end
    end
  end

  // Stripe writer stand-in with the writer's timing: a start (go) takes the offer a cycle later, a
  // release without a fail pulses stripe_done_i a cycle later and lets the next stripe start in
  // its own cycle. A failed release raises the media fault a cycle later, and an erase fault raises
  // it a cycle after no stripe is running. With start_in_fault the stand-in starts its stripe only
  // in the cycle in which the space manager turns a failed erase into an erase fault.
  int     starts_left;
  int     fail_start;
  int     program_cycles;
  bit     start_in_fault;
  int     started;
  bit     running;
  bit     run_fails;
  int     run_left;
  logic   go;
  logic   release_now;

  always_comb begin
    release_now = running && run_left == 0;
    go = starts_left != 0 && loc_valid_o && !media_fault_i && !erase_fault_o
        && (!running || (release_now && !run_fails)) && (!start_in_fault || u_dut.erase_fault);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_take_i    <= 1'b0;
      stripe_done_i <= 1'b0;
      media_fault_i <= 1'b0;
      running       <= 1'b0;
      run_left      <= 0;
    end else begin
      loc_take_i    <= go;
      stripe_done_i <= release_now && !run_fails;
      if (running && run_left != 0) run_left <= run_left - 1;
      if (release_now) running <= 1'b0;
      if (go) begin
        running     <= 1'b1;
        run_left    <= program_cycles;
        run_fails   <= started == fail_start;
        started     = started + 1;
        starts_left = starts_left - 1;
      end
      if (mode_set_i) begin
        media_fault_i <= 1'b0;
        running       <= 1'b0;
      end else if ((release_now && run_fails) || (erase_fault_o && !running)) begin
        media_fault_i <= 1'b1;
      end
    end
  end

  `include "tb_space_mgr_waits.svh"

  // A generation starts at the first multiple of 16 blocks at or after the head that holds no
  // programmed page, and at block 0 past the ring end.
  function automatic int placement(input head_t head);
    int block;
    if (head.page == 0 && head.block % GenerationBlocks == 0) return int'(head.block);
    block = (int'(head.block) / GenerationBlocks + 1) * GenerationBlocks;
    return (block >= LogBlocks) ? 0 : block;
  endfunction

  // a checkpoint on the head block keeps a placement from waiting for one
  task automatic ckpt_to_head();
    @(negedge clk_i);
    ckpt_wr_i = 1'b1;
    ckpt_wdata_i = '{block: model_head.block, lsn: '0, epoch: model_head.epoch};
    @(negedge clk_i);
    ckpt_wr_i = 1'b0;
    if (ckpt_refused_o) fail("checkpoint on the head block refused");
  endtask

  // a mode command and the first offer of its generation, placed by the rule above
  task automatic mode_command(input epoch_t epoch, output head_t placed);
    head_t from;
    int    limit;
    from = model_head;
    if (head_o != from) fail($sformatf("HEAD reads %0s, expected %0s", show(head_o), show(from)));
    ckpt_to_head();
    @(negedge clk_i);
    mode_set_i = 1'b1;
    mode_new_i = '{
        lanes: 3'd1,
        segment_kib: 16'(SegBlocks * Pages * 4),
        group_commit: '0,
        epoch: epoch
    };
    @(negedge clk_i);
    mode_set_i = 1'b0;
    mode_i = mode_new_i;
    limit = 0;
    while (!loc_valid_o && limit < WaitLimit) begin
      cycles(1);
      limit++;
    end
    placed = '{block: 16'(placement(from)), page: '0, epoch: epoch};
    model_head = placed;
    if (!loc_valid_o) begin
      fail($sformatf("no location offered after a mode command at head %0s", show(from)));
    end else if (loc_o.block != placed.block || loc_o.page != '0 || loc_o.epoch != epoch
                 || !loc_o.gen_start) begin
      fail($sformatf("mode command at head %0s offers %0d/%0d epoch %0d start %0b, expected %0s",
                     show(from), loc_o.block, loc_o.page, loc_o.epoch, loc_o.gen_start,
                     show(placed)));
    end
    if (head_o != placed) fail($sformatf("HEAD reads %0s, expected %0s", show(head_o), show(placed)));
  endtask

  // stripes of the open generation, one after the other, all programmed
  task automatic program_stripes(input int count);
    int limit;
    started        = 0;
    fail_start     = -1;
    program_cycles = ProgramCycles;
    start_in_fault = 1'b0;
    starts_left    = count;
    limit          = 0;
    while ((starts_left != 0 || running || loc_take_i || stripe_done_i) && limit < WaitLimit) begin
      cycles(1);
      limit++;
    end
    if (starts_left != 0) fail($sformatf("%0d of %0d stripes started", count - starts_left, count));
  endtask

  task automatic run_case(input case_e kind);
    head_t placed;
    head_t taken;
    head_t written;
    epoch_t epoch;
    int limit;
    int programmed;

    name = kind.name();
    epoch = epoch_t'(100 * (int'(kind) + 1));
    starts_left = 0;
    start_in_fault = 1'b0;
    fail_armed = 1'b0;
    rst_ni = 1'b0;
    model_head = '0;
    cycles(3);
    rst_ni = 1'b1;
    cycles(2);

    // lane 0's table full, with blocks that no case erases
    for (int i = 0; i < Entries; i++) begin
      @(negedge clk_i);
      bbt_wr_i = 1'b1;
      bbt_lane_i = 2'd0;
      bbt_index_i = 4'(i);
      bbt_wdata_i = '{valid: 1'b1, logical: 16'(TableBase + i), first_page: '0,
                      spare: 16'(LogBlocks + i)};
      @(negedge clk_i);
      bbt_wr_i = 1'b0;
    end

    // a first generation at block 0 with three stripes programmed
    mode_command(epoch, placed);
    program_stripes(3);
    wait_idle();

    // the generation under test, placed at 16
    mode_command(epoch + 1, placed);
    if (placed.block != 16'(GenerationBlocks)) fail("test generation not placed at block 16");
    started = 0;
    fail_start = -1;
    program_cycles = ProgramCycles;
    unique case (kind)
      ProgramFirst, ProgramFirstHeadWrite: begin
        fail_start  = 0;
        starts_left = 1;
      end
      ProgramSecond: begin
        fail_start  = 1;
        starts_left = 2;
      end
      EraseLateTake: begin
        fail_start     = 0;
        starts_left    = 1;
        start_in_fault = 1'b1;
        fail_block     = GenerationBlocks + 1;
        fail_armed     = 1'b1;
      end
      EraseRunningFirst: begin
        fail_start     = 0;
        starts_left    = 1;
        program_cycles = LongProgramCycles;
        fail_block     = GenerationBlocks + 1;
        fail_armed     = 1'b1;
      end
      EraseProgrammed: begin
        starts_left    = 1;
        program_cycles = LongProgramCycles;
        fail_block     = GenerationBlocks + 1;
        fail_armed     = 1'b1;
      end
      EraseBeforeTake: begin
        fail_block = GenerationBlocks + 1;
        fail_armed = 1'b1;
      end
    endcase
    limit = 0;
    programmed = 0;
    while (!media_fault_i && limit < WaitLimit) begin
      if (stripe_done_i) programmed++;
      cycles(1);
      limit++;
    end
    taken = model_head;
    if (!media_fault_i) fail("no media fault");
    if (kind != EraseBeforeTake && taken.page == 0) fail("no stripe started before the fault");
    if (started != ((kind == ProgramSecond) ? 2 : (kind == EraseBeforeTake) ? 0 : 1)) begin
      fail($sformatf("%0d stripes started", started));
    end
    if ((kind == EraseLateTake || kind == EraseRunningFirst || kind == EraseProgrammed
         || kind == EraseBeforeTake) && !erase_fault_o) begin
      fail("media fault without an erase fault");
    end
    cycles(3);

    // before a stripe is programmed on every lane the head returns to the generation's first
    // page, and after one it stays where the last start left it
    if (programmed != ((kind == ProgramSecond || kind == EraseProgrammed) ? 1 : 0)) begin
      fail($sformatf("%0d stripes programmed before the fault", programmed));
    end
    if (programmed == 0) model_head = placed;
    $display("%s: %0d stripes started, %0d programmed, head %0s after the starts, HEAD reads %0s, expected %0s",
             name, started, programmed, show(taken), show(head_o), show(model_head));
    if (head_o != model_head) begin
      fail($sformatf("HEAD reads %0s in media fault, expected %0s", show(head_o),
                     show(model_head)));
    end

    // a HEAD write in media fault sets the head as written
    if (kind == ProgramFirstHeadWrite) begin
      written = '{block: 16'(GenerationBlocks), page: 8'd3, epoch: epoch + 7};
      wait_idle();
      @(negedge clk_i);
      head_wr_i = 1'b1;
      head_wdata_i = written;
      @(negedge clk_i);
      head_wr_i = 1'b0;
      model_head = written;
      cycles(1);
      if (head_o != written) fail($sformatf("HEAD reads %0s after a HEAD write of %0s",
                                            show(head_o), show(written)));
      cycles(50);
      if (head_o != written) fail($sformatf("HEAD reads %0s 50 cycles after a HEAD write of %0s",
                                            show(head_o), show(written)));
    end

    // the mode command in media fault starts its generation by the placement rule
    mode_command(epoch + 2, placed);
    $display("%s: the mode command in media fault starts its generation at %0s", name, show(placed));
    program_stripes(2);
    if (media_fault_i) fail("media fault after the mode command");
    wait_idle();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    name = "reset";
    mode_i = '{
        lanes: 3'd1,
        segment_kib: 16'(SegBlocks * Pages * 4),
        group_commit: '0,
        epoch: '0
    };
    mode_set_i = 1'b0;
    mode_new_i = mode_i;
    starts_left = 0;
    started = 0;
    fail_start = -1;
    program_cycles = ProgramCycles;
    start_in_fault = 1'b0;
    fail_armed = 1'b0;
    fail_block = -1;
    clear_requests();
    for (int kind = ProgramFirst; kind <= EraseBeforeTake; kind++) run_case(case_e'(kind));
    finish_test(errors);
  end

endmodule
