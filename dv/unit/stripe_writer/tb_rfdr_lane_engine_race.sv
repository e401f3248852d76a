module tb_rfdr_lane_engine_race;
  import rfdr_pkg::*;

  localparam int unsigned Lane = 0;
  localparam int unsigned ProgramTail = 200;
  localparam int unsigned FirstBlock = 5;
  localparam int unsigned FirstPage = 3;
  localparam int unsigned SpareBlock = 300;
  localparam longint Watchdog = 40000;

  `include "tb_lane_engine_harness.svh"

  longint      cycle;
  int          errors;
  int          offset;

  // no drop, erase or read
  assign prog_drop    = 1'b0;
  assign erase_valid  = 1'b0;
  assign erase_block  = '0;
  assign rd_cmd_valid = 1'b0;
  assign rd_cmd       = '0;
  assign rd_ready     = 1'b1;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // bad-block table as the space manager keeps it: an entry written by a spare allocation is
  // seen by the lookups compared from the cycle after the allocation
  typedef struct {
    int unsigned logical;
    int unsigned first_page;
    int unsigned spare;
  } remap_t;

  remap_t remaps[$];

  function automatic int unsigned physical(int unsigned block, int unsigned page);
    int unsigned result;
    result = block;
    foreach (remaps[i]) begin
      if (remaps[i].logical == block && page >= remaps[i].first_page) result = remaps[i].spare;
    end
    return result;
  endfunction

  // map port: registered, compared in the next cycle, answered in the one after
  logic     map_pending;
  map_req_t map_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_pending   <= 1'b0;
      map_rsp_valid <= 1'b0;
    end else begin
      map_pending   <= map_req_valid;
      map_rsp_valid <= map_pending;
      if (map_req_valid) map_held <= map_req;
      if (map_pending) map_rsp_block <= block_t'(physical(32'(map_held.block), 32'(map_held.page)));
    end
  end

  // spare port: allocated in the cycle after the request, answered in the one after that
  logic     spare_pending;
  map_req_t spare_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_pending   <= 1'b0;
      spare_rsp_valid <= 1'b0;
      remaps.delete();
    end else begin
      spare_pending   <= spare_req_valid;
      spare_rsp_valid <= spare_pending;
      if (spare_req_valid) spare_held <= spare_req;
      if (spare_pending) begin
        remaps.push_back('{logical: 32'(spare_held.block), first_page: 32'(spare_held.page),
                           spare: SpareBlock});
        spare_rsp <= '{ok: 1'b1, spare: block_t'(SpareBlock)};
      end
    end
  end

  // flash model: every command is taken at once, the status of a program comes a fixed time
  // after its last beat, and the first program fails
  int unsigned programs;
  bit          collecting;
  int unsigned beats_in;
  longint      status_due;
  bit          status_fail;
  bit          status_valid;
  block_t      program_block [$];
  page_t       program_page  [$];

  always_comb begin
    flash_rsp           = '0;
    flash_rsp.cmd_ready = !collecting && status_due == 0 && !status_valid;
    flash_rsp.wr_ready  = collecting;
    flash_rsp.sts_valid = status_valid;
    flash_rsp.sts       = '{op: FlProgram, fail: status_fail};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      programs     <= 0;
      collecting   <= 1'b0;
      beats_in     <= 0;
      status_due   <= 0;
      status_valid <= 1'b0;
      status_fail  <= 1'b0;
    end else begin
      if (flash_req.cmd_valid && flash_rsp.cmd_ready) begin
        if (flash_req.cmd.op != FlProgram) fail("command other than a program");
        program_block.push_back(flash_req.cmd.block);
        program_page.push_back(flash_req.cmd.page);
        collecting <= 1'b1;
        beats_in   <= 0;
      end
      if (collecting && flash_req.wr_valid) begin
        beats_in <= beats_in + 1;
        if (beats_in == UnitBeats - 1) begin
          collecting  <= 1'b0;
          status_due  <= cycle + longint'(ProgramTail);
          status_fail <= programs == 0;
          programs    <= programs + 1;
        end
      end
      if (status_due != 0 && cycle + 1 == status_due) begin
        status_valid <= 1'b1;
        status_due   <= 0;
      end
      if (status_valid && flash_req.sts_ready) status_valid <= 1'b0;
    end
  end

  // The first unit is started at once. The second is handed to the lane at a cycle given by
  // +offset relative to the cycle in which the failing status is on the channel, and started
  // once the first unit is done, as the stripe writer does.
  function automatic prog_cmd_t unit_command(int unsigned page);
    prog_cmd_t command;
    command                       = '0;
    command.body_bytes            = 13'(UnitBodyBytes);
    command.trailer.first_lsn     = 32'(page);
    command.trailer.last_lsn      = 32'(page);
    command.trailer.block         = block_t'(FirstBlock);
    command.trailer.page          = page_t'(page);
    command.trailer.lane          = 2'(Lane);
    command.trailer.valid_bytes   = 16'(UnitBodyBytes);
    return command;
  endfunction

  int unsigned feed_beat;
  bit          second_given;
  longint      fail_due;
  longint      second_take;
  longint      fail_status_cycle;
  int unsigned dones;
  int unsigned replays;

  assign wdata_valid = cycle >= 10 && feed_beat < BodyBeats;
  assign wdata       = 32'hA500_0000 | 32'(feed_beat);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_valid   <= 1'b0;
      prog_go      <= 1'b0;
      feed_beat    <= 0;
      second_given <= 1'b0;
      fail_due     <= 0;
      dones        <= 0;
      replays      <= 0;
    end else begin
      prog_go <= 1'b0;
      if (prog_valid && prog_ready) prog_valid <= 1'b0;
      if (prog_valid && prog_ready && second_given) second_take <= cycle;
      if (wdata_valid && wdata_ready) feed_beat <= feed_beat + 1;

      // first unit
      if (cycle == 5) begin
        prog_valid <= 1'b1;
        prog       <= unit_command(FirstPage);
      end
      if (cycle == 8) prog_go <= 1'b1;

      // second unit, in the same logical block one page on
      if (status_due != 0 && status_fail && fail_due == 0) fail_due <= status_due;
      if (!second_given && fail_due != 0 && cycle + 1 == fail_due + longint'(offset)) begin
        prog_valid   <= 1'b1;
        prog         <= unit_command(FirstPage + 1);
        second_given <= 1'b1;
      end

      // the retry takes the first unit again from its first beat
      if (replay_req) begin
        replays   <= replays + 1;
        feed_beat <= 0;
      end

      // the second unit starts once the first is done, from its own first beat
      if (done_valid) begin
        dones <= dones + 1;
        if (dones == 0) begin
          if (done.fail) fail("first unit reported a fail after its retry");
          if (!second_given) fail("second unit was not handed to the lane before the first ended");
          feed_beat <= 0;
          prog_go   <= 1'b1;
        end else if (done.fail) begin
          fail("second unit reported a fail");
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && flash_rsp.sts_valid && flash_req.sts_ready && status_fail)
      fail_status_cycle <= cycle;
  end

  initial begin
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    wait (dones == 2 || cycle > Watchdog - 10);
    repeat (20) @(posedge clk);

    // expected placement from the table as it stands after the spare
    if (replays != 1) fail($sformatf("%0d replays, expected 1", replays));
    if (program_block.size() != 3) begin
      fail($sformatf("%0d programs, expected 3", program_block.size()));
    end else begin
      if (32'(program_block[0]) != FirstBlock || 32'(program_page[0]) != FirstPage)
        fail($sformatf("first program at %0d/%0d", program_block[0], program_page[0]));
      if (32'(program_block[1]) != physical(FirstBlock, FirstPage))
        fail($sformatf("retry at block %0d, the spare is %0d", program_block[1], SpareBlock));
      if (32'(program_block[2]) != physical(FirstBlock, FirstPage + 1) ||
          32'(program_page[2]) != FirstPage + 1)
        fail($sformatf("held unit, page %0d of logical block %0d, programmed at block %0d page %0d, the table maps it to block %0d",
                       FirstPage + 1, FirstBlock, program_block[2], program_page[2],
                       physical(FirstBlock, FirstPage + 1)));
    end
    $display("offset %0d: held unit taken in cycle %0d, failing status taken in cycle %0d",
             offset, second_take, fail_status_cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
