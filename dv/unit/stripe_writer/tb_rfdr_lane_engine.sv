module tb_rfdr_lane_engine;
  import rfdr_pkg::*;
  import tb_stripe_pkg::*;

  localparam int unsigned Lane = 1;
  localparam int unsigned SpareFirst = 200;
  localparam int unsigned TurnaroundLimit = 5;

  class tb_unit;
    int unsigned  index;
    trl_fields_t  t;
    byte unsigned body        [];
    logic  [31:0] beats       [$];
    int unsigned  fails;
    int unsigned  attempts;
    bit           expect_fail;
    int unsigned  sent;
    longint       first_beat;
    longint       take_cycle;
    longint       go_cycle;
    longint       go_due;
    longint       drop_due;
    bit           go_early;
    bit           drop_at_start;
    int unsigned  taken_block;
  endclass

  `include "tb_lane_engine_harness.svh"

  flash_req_t  model_req;
  flash_rsp_t  model_rsp;

  // run settings and results
  int unsigned units;
  int unsigned seed;
  bit          do_reset;
  bit          do_stall;
  bit          do_ahead;
  bit          do_drops;
  logic [3:0]  stall;
  logic        rd_offered;
  logic        sts_offered;
  int unsigned stalled_cycles;
  int unsigned stall_run;
  longint      cycle;
  int          errors;

  // the lane as the stripe writer sees it
  tb_unit      send_queue    [$];
  tb_unit      feed          [$];
  tb_unit      offered;
  tb_unit      pending;
  tb_unit      running;
  tb_unit      presented;
  bit          retry_due;
  bit          cmd_seen;
  bit          ready_armed;
  longint      hide_until;
  longint      replay_cycle;
  bit          drop_with_take;
  bit          drop_starting;
  bit          go_now;
  bit          drop_now;
  int unsigned remap         [int unsigned];
  int unsigned spares_left;
  int unsigned spares_taken;
  int unsigned spare_wait;
  bit          map_staged;
  map_req_t    map_stage;
  int unsigned replays;
  int unsigned finished;
  int unsigned dropped;
  int unsigned erases_done;
  int unsigned reads_done;
  int unsigned read_beat;
  int unsigned read_key;
  byte unsigned crc_buffer   [65536];
  read_cmd_t   read_queue    [$];
  tb_unit      last_good;

  // measured cases
  int unsigned started;
  int unsigned started_ahead;
  int unsigned remapped_ahead;
  int unsigned go_before_ready;
  int unsigned go_after_ready;
  int unsigned drops_held;
  int unsigned drops_after_go;
  int unsigned drops_with_take;
  int unsigned drops_empty;
  int unsigned drops_at_start;
  int unsigned turnarounds;
  int unsigned turnaround_min;
  int unsigned turnaround_max;
  longint      turnaround_from;
  bit          turnaround_armed;
  longint      running_end;

  tb_stripe_flash #(
      .Lane(Lane)
  ) u_flash (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_i         (model_req),
      .rsp_o         (model_rsp),
      .program_tail_i(942),
      .read_time_i   (ProgramCycles),
      .erase_time_i  (3000)
  );

  // With +stall, each stream of the channel (command, write, read, status) is held back at random
  // in a quarter of the cycles. The lane's own streams lose their ready, and the model's streams
  // are delayed before they are offered, because an offered read beat or status stays valid.
  always @(posedge clk) begin
    stall       <= do_stall ? 4'($urandom) & 4'($urandom) : '0;
    rd_offered  <= flash_rsp.rd_valid && !flash_req.rd_ready;
    sts_offered <= flash_rsp.sts_valid && !flash_req.sts_ready;
  end

  always_comb begin
    flash_rsp           = model_rsp;
    flash_rsp.cmd_ready = model_rsp.cmd_ready && !stall[0];
    flash_rsp.wr_ready  = model_rsp.wr_ready && !stall[1];
    flash_rsp.rd_valid  = model_rsp.rd_valid && (!stall[2] || rd_offered);
    flash_rsp.sts_valid = model_rsp.sts_valid && (!stall[3] || sts_offered);
  end

  always_comb begin
    model_req           = flash_req;
    model_req.cmd_valid = flash_req.cmd_valid && !stall[0];
    model_req.wr_valid  = flash_req.wr_valid && !stall[1];
    model_req.rd_ready  = flash_req.rd_ready && (!stall[2] || rd_offered);
    model_req.sts_ready = flash_req.sts_ready && (!stall[3] || sts_offered);
  end

  // write stalls between two beats of a unit, which the model counts as gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      stall_run = 0;
    end else if (model_rsp.wr_ready && u_flash.prog_beats != 0) begin
      if (model_req.wr_valid) begin
        stalled_cycles += stall_run;
        stall_run = 0;
      end else if (stall[1]) begin
        stall_run++;
      end
    end
  end

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 50) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 5000000) begin
      $display("ERROR: watchdog at cycle %0d: program state %0d, %0d finished, %0d dropped", cycle,
               u_lane.pg_state_q, finished, dropped);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  function automatic int unsigned physical(int unsigned block, int unsigned page);
    int unsigned key;
    key = page_key(Lane, block, page);
    return remap.exists(key) ? remap[key] : block;
  endfunction

  function automatic int unsigned unit_block(tb_unit u);
    return physical(32'(u.t.block), 32'(u.t.page));
  endfunction

  function automatic int unsigned unit_key(tb_unit u);
    return page_key(Lane, unit_block(u), 32'(u.t.page));
  endfunction

  // expected page from the spec's unit layout, with an independent trailer encoder
  function automatic void expected_unit(input byte unsigned body[], input trl_fields_t t,
                                        output unit_t unit);
    logic [55:0] fields[4];
    int unsigned crc;
    for (int unsigned b = 0; b < BodyBytes; b++) begin
      crc_buffer[b] = (b < body.size()) ? body[b] : 8'hFF;
    end
    crc = tb_zlib_crc32(crc_buffer, BodyBytes);
    for (int unsigned w = 0; w < BodyBytes / 4; w++) begin
      unit[w] = {crc_buffer[4*w+3], crc_buffer[4*w+2], crc_buffer[4*w+1], crc_buffer[4*w]};
    end
    fields[0] = {8'h5A, t.epoch, t.first_lsn};
    fields[1] = {t.page, t.block, t.last_lsn};
    fields[2] = {2'b00, t.flags.eob, t.flags.gen_start, t.lane_count_m1, 2'(Lane), t.first_hdr,
                 crc};
    fields[3] = {4'h0, t.seg_log2, t.valid_bytes, t.prev_last_lsn};
    for (int unsigned w = 0; w < 4; w++) begin
      logic [63:0] word;
      word = hsiao_word(fields[w]);
      unit[BodyBytes/4+2*w]   = word[31:0];
      unit[BodyBytes/4+2*w+1] = word[63:32];
    end
  endfunction

  function automatic void check_programmed(tb_unit u);
    unit_t       unit;
    int unsigned key;
    int unsigned bad;
    key = unit_key(u);
    expected_unit(u.body, u.t, unit);
    if (!flash_pages.exists(key)) begin
      fail($sformatf("unit %0d: nothing programmed at block %0d", u.index, unit_block(u)));
      return;
    end
    bad = 0;
    for (int unsigned w = 0; w < UnitWords; w++) begin
      if (flash_pages[key][w] !== unit[w]) begin
        if (bad < 4) begin
          fail($sformatf("unit %0d beat %0d: %08x, expected %08x", u.index, w, flash_pages[key][w],
                         unit[w]));
        end
        bad++;
      end
    end
  endfunction

  // fails 0 to 2 pass on a spare, 3 exhaust the two spares, 4 finds the pool empty
  function automatic tb_unit new_unit(int unsigned index, int unsigned block, int unsigned page);
    tb_unit      u;
    int unsigned pick;
    u = new();
    u.index = index;
    u.body = new[$urandom_range(99) < 10 ? $urandom_range(4, 1) : $urandom_range(BodyBytes, 1)];
    foreach (u.body[b]) u.body[b] = 8'($urandom);
    u.t               = '0;
    u.t.first_lsn     = $urandom();
    u.t.last_lsn      = $urandom();
    u.t.epoch         = 16'($urandom);
    u.t.block         = 16'(block);
    u.t.page          = 8'(page);
    u.t.lane          = 2'(Lane);
    u.t.lane_count_m1 = 2'($urandom_range(3, 1));
    u.t.first_hdr     = 16'($urandom);
    u.t.valid_bytes   = 16'($urandom);
    u.t.flags         = 2'($urandom);
    u.t.prev_last_lsn = $urandom();
    u.t.seg_log2      = 4'($urandom_range(4));
    pick = $urandom_range(99);
    u.fails = pick < 70 ? 0 : pick < 85 ? 1 : pick < 93 ? 2 : pick < 97 ? 3 : 4;
    u.expect_fail = u.fails >= 3;
    for (int unsigned w = 0; w < (u.body.size() + 3) / 4; w++) begin
      logic [31:0] beat;
      beat = $urandom();
      for (int unsigned b = 0; b < 4; b++) begin
        if (4 * w + b < u.body.size()) beat[8*b+:8] = u.body[4*w+b];
      end
      u.beats.push_back(beat);
    end
    u.attempts = 0;
    u.sent     = 0;
    u.go_cycle = -1;
    u.go_due   = -1;
    u.drop_due = -1;
    return u;
  endfunction

  function automatic void remove_from_feed(tb_unit u);
    foreach (feed[i]) begin
      if (feed[i] == u) begin
        feed.delete(i);
        return;
      end
    end
    fail($sformatf("unit %0d is not in the lane queue", u.index));
  endfunction

  // the attempt that fails sets its page to fail in the flash model
  function automatic void plan_attempt(tb_unit u);
    int unsigned failing;
    failing = u.fails > 3 ? 1 : u.fails;
    if (u.attempts < failing) fail_set[unit_key(u)] = 1'b1;
    u.attempts++;
  endfunction

  // A new program command must be the retry of the running unit after a spare, or the held unit
  // after its go. The location is the remapped one at the time the command appears.
  function automatic void check_program_command(fl_cmd_t cmd);
    tb_unit u;
    if (running != null && retry_due) begin
      u = running;
      retry_due = 1'b0;
    end else if (running == null && pending != null) begin
      u = pending;
      if (u.go_cycle < 0 || cycle < u.go_cycle + 1) begin
        fail($sformatf("unit %0d programmed without a go", u.index));
      end
      if (unit_block(u) != u.taken_block) remapped_ahead++;
      if (u.take_cycle < running_end) started_ahead++;
      if (turnaround_armed) begin
        int unsigned gap;
        gap = int'(cycle - turnaround_from);
        turnarounds++;
        if (gap < turnaround_min) turnaround_min = gap;
        if (gap > turnaround_max) turnaround_max = gap;
        if (gap > TurnaroundLimit) begin
          fail($sformatf("unit %0d: program command %0d cycles after the last status", u.index,
                         gap));
        end
        turnaround_armed = 1'b0;
      end
      running = u;
      pending = null;
      spares_left = u.fails == 4 ? 0 : 2;
      started++;
    end else begin
      fail($sformatf("program command at block %0d page %0d with no unit to start", cmd.block,
                     cmd.page));
      return;
    end
    if (32'(cmd.block) != unit_block(u) || cmd.page != u.t.page) begin
      fail($sformatf("unit %0d: program at block %0d page %0d, expected block %0d page %0d",
                     u.index, cmd.block, cmd.page, unit_block(u), u.t.page));
    end
    plan_attempt(u);
  endfunction

  // Go for the held unit comes either early, while the unit before it runs, or up to 20 cycles
  // after that unit ended. A unit can be dropped in the cycle of its go on an idle lane, when the
  // lane would start it.
  function automatic void plan_take(tb_unit u);
    u.take_cycle    = cycle;
    u.taken_block   = unit_block(u);
    u.go_early      = do_ahead && $urandom_range(99) < 40;
    u.drop_at_start = do_drops && u.first_beat > cycle + 30 && $urandom_range(99) < 60;
    if (u.go_early || u.drop_at_start) u.go_due = cycle + longint'($urandom_range(3, 1));
    if (do_drops && !u.drop_at_start && $urandom_range(99) < 30) begin
      if ($urandom_range(1) == 0) begin
        u.go_due   = cycle + longint'($urandom_range(3, 1));
        u.drop_due = u.go_due + longint'($urandom_range(20, 1));
      end else begin
        u.go_early = 1'b0;
        u.go_due   = -1;
        u.drop_due = cycle + longint'($urandom_range(40, 1));
      end
    end
  endfunction

  // the held unit, the unit at the channel and the lane queue, followed edge by edge
  always @(posedge clk) begin
    if (!rst_n) begin
      prog_valid  <= 1'b0;
      prog_go     <= 1'b0;
      prog_drop   <= 1'b0;
      wdata_valid <= 1'b0;
      send_queue.delete();
      feed.delete();
      offered          = null;
      pending          = null;
      running          = null;
      presented        = null;
      retry_due        = 1'b0;
      cmd_seen         = 1'b0;
      ready_armed      = 1'b0;
      turnaround_armed = 1'b0;
      hide_until       = 0;
      replay_cycle     = -2;
      fail_set.delete();
    end else begin
      // program commands at the channel port
      if (flash_req.cmd_valid && !cmd_seen && flash_req.cmd.op == FlProgram) begin
        check_program_command(flash_req.cmd);
      end
      cmd_seen = flash_req.cmd_valid && !flash_rsp.cmd_ready;

      // a command is taken exactly when none is held
      if (ready_armed && prog_ready != (pending == null)) begin
        fail($sformatf("ready %0b with %0s held", prog_ready, pending == null ? "no unit" : "a unit"
                       ));
      end
      ready_armed = 1'b1;

      if (prog_valid && prog_ready) begin
        pending = offered;
        offered = null;
        plan_take(pending);
      end

      if (prog_drop) begin
        if (pending != null) begin
          if (drop_with_take) drops_with_take++;
          else if (drop_starting) drops_at_start++;
          else if (pending.go_cycle >= 0) drops_after_go++;
          else drops_held++;
          remove_from_feed(pending);
          pending = null;
          dropped++;
          turnaround_armed = 1'b0;
        end else begin
          drops_empty++;
        end
      end

      // status of a program that ended well with the next unit dealt and started
      if (flash_rsp.sts_valid && flash_req.sts_ready && flash_rsp.sts.op == FlProgram &&
          !flash_rsp.sts.fail && pending != null && pending.go_cycle >= 0 &&
          wdata_valid && presented == pending) begin
        turnaround_armed = 1'b1;
        turnaround_from  = cycle;
      end

      if (done_valid) begin
        if (running == null) begin
          fail("done with no unit started");
        end else begin
          if (done.fail != running.expect_fail) begin
            fail($sformatf("unit %0d with %0d planned fails reported fail %0b", running.index,
                           running.fails, done.fail));
          end
          if (!done.fail) begin
            check_programmed(running);
            last_good = running;
          end
          if (done.fail && pending != null && do_drops && $urandom_range(1) == 0) begin
            pending.drop_due = cycle + longint'($urandom_range(5));
          end
          remove_from_feed(running);
          running   = null;
          retry_due = 1'b0;
          finished++;
        end
        running_end = cycle;
      end

      if (replay_req) begin
        if (running == null || running.sent != running.beats.size()) begin
          fail("replay before the unit was sent");
        end else begin
          running.sent = 0;
          hide_until   = cycle + longint'($urandom_range(4));
          replay_cycle = cycle;
          replays++;
        end
      end

      // the stripe writer has until the second cycle after a replay to withdraw the unit ahead
      if (wdata_valid && wdata_ready) begin
        if (cycle < replay_cycle + 2) fail("beat taken less than two cycles after a replay");
        presented.sent++;
      end

      // go and drop pulses
      go_now         = 1'b0;
      drop_now       = 1'b0;
      drop_with_take = 1'b0;
      drop_starting  = 1'b0;
      if (pending != null && pending.go_cycle < 0) begin
        if (pending.go_due < 0 && running == null) begin
          pending.go_due = cycle;
          if ($urandom_range(99) >= 30) pending.go_due += longint'($urandom_range(20));
        end
        if (pending.drop_due >= 0 && cycle >= pending.drop_due) begin
          drop_now = 1'b1;
        end else if (pending.go_due >= 0 && cycle >= pending.go_due && pending.drop_at_start &&
                     running == null) begin
          go_now        = 1'b1;
          drop_now      = 1'b1;
          drop_starting = 1'b1;
        end else if (pending.go_due >= 0 && cycle >= pending.go_due) begin
          go_now = 1'b1;
          pending.go_cycle = cycle + 1;
          if (running == null && feed.size() != 0 && wdata_valid && presented == pending) begin
            go_after_ready++;
          end else begin
            go_before_ready++;
          end
        end
      end else if (pending != null && pending.drop_due >= 0 && cycle >= pending.drop_due &&
                   running != null) begin
        // after its go a unit can be dropped only while the unit before it still runs, because
        // the lane starts it as soon as it is idle
        drop_now = 1'b1;
      end else if (do_drops && pending == null && offered == null && $urandom_range(9999) == 0) begin
        drop_now = 1'b1;
      end
      if (prog_valid && prog_ready) prog_valid <= 1'b0;

      // next command, with the one before it still running when ahead
      if (!drop_now && !go_now && offered == null && pending == null && send_queue.size() != 0 &&
          (do_ahead || running == null)) begin
        offered = send_queue.pop_front();
        if ($urandom_range(99) < 20 || (do_drops && running == null && $urandom_range(99) < 30))
        begin
          offered.first_beat = cycle + longint'($urandom_range(300, 40));
        end else begin
          offered.first_beat = cycle + longint'($urandom_range(12));
        end
        feed.push_back(offered);
        prog       <= '{body_bytes: 13'(offered.body.size()), trailer: offered.t};
        prog_valid <= 1'b1;
        if (do_drops && prog_ready && $urandom_range(99) < 12) begin
          drop_now       = 1'b1;
          drop_with_take = 1'b1;
        end
      end
      prog_go   <= go_now;
      prog_drop <= drop_now;

      // the lane queue deals the oldest unit that still has beats to send
      presented = null;
      foreach (feed[i]) begin
        if (feed[i].sent < feed[i].beats.size()) begin
          presented = feed[i];
          break;
        end
      end
      if (presented != null && (cycle + 1 < presented.first_beat || cycle + 1 < hide_until)) begin
        presented = null;
      end
      if (presented != null) begin
        wdata_valid <= 1'b1;
        wdata       <= presented.beats[presented.sent];
      end else begin
        wdata_valid <= 1'b0;
        wdata       <= 'x;
      end
    end
  end

  // Space manager side. A lookup is answered in the next cycle or, as the space manager does, in
  // the one after, from the table as it stands in the cycle before the answer. A spare is entered
  // in the table as its answer is registered, after a few cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rsp_valid   <= 1'b0;
      spare_rsp_valid <= 1'b0;
      spare_wait = 0;
      map_staged = 1'b0;
    end else begin
      map_rsp_valid <= 1'b0;
      if (map_staged) begin
        map_rsp_valid <= 1'b1;
        map_rsp_block <= 16'(physical(32'(map_stage.block), 32'(map_stage.page)));
      end
      map_staged = 1'b0;
      if (map_req_valid) begin
        if ($urandom_range(1) == 0) begin
          map_rsp_valid <= 1'b1;
          map_rsp_block <= 16'(physical(32'(map_req.block), 32'(map_req.page)));
        end else begin
          map_staged = 1'b1;
          map_stage  = map_req;
        end
      end
      spare_rsp_valid <= 1'b0;
      if (spare_req_valid) begin
        spare_wait = $urandom_range(6, 1);
      end else if (spare_wait != 0) begin
        spare_wait--;
        if (spare_wait == 0) begin
          spare_rsp_valid <= 1'b1;
          if (spares_left != 0) begin
            int unsigned spare;
            spare = SpareFirst + spares_taken;
            spares_left--;
            spares_taken++;
            for (int unsigned page = 32'(spare_req.page); page < PagesPerBlock; page++) begin
              remap[page_key(Lane, 32'(spare_req.block), page)] = spare;
            end
            retry_due = 1'b1;
            spare_rsp <= '{ok: 1'b1, spare: 16'(spare)};
          end else begin
            spare_rsp <= '{ok: 1'b0, spare: '0};
          end
        end
      end
      if (erase_done_valid) begin
        if (erase_done.fail) fail("erase reported a failure");
        erases_done++;
      end
    end
  end

  // read-back checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ready  <= 1'b0;
      read_beat = 0;
    end else begin
      rd_ready <= $urandom_range(99) < 85;
      if (rd_valid && rd_ready) begin
        if (rd.data !== flash_pages[read_key][read_beat]) begin
          fail($sformatf("read beat %0d: %08x, stored %08x", read_beat, rd.data,
                         flash_pages[read_key][read_beat]));
        end
        if (rd.last != (read_beat == UnitWords - 1)) fail("read last flag");
        read_beat = (read_beat + 1) % UnitWords;
      end
      if (rd_sts_valid) begin
        int unsigned crc;
        for (int unsigned b = 0; b < BodyBytes; b++) begin
          crc_buffer[b] = flash_pages[read_key][b/4][8*(b%4)+:8];
        end
        crc = tb_zlib_crc32(crc_buffer, BodyBytes);
        if (rd_sts.fail || rd_sts.body_crc != crc) begin
          fail($sformatf("read status fail %0b crc %08x, expected %08x", rd_sts.fail,
                         rd_sts.body_crc, crc));
        end
        reads_done++;
      end
    end
  end

  // outputs stay low in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 2) begin
      if (prog_ready || wdata_ready || done_valid || replay_req || map_req_valid ||
          spare_req_valid || erase_ready || erase_done_valid || rd_cmd_ready || rd_valid ||
          rd_sts_valid || flash_req.cmd_valid || flash_req.wr_valid || flash_req.rd_ready ||
          flash_req.sts_ready) begin
        fail("a valid or ready output is high in reset");
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cmd_valid <= 1'b0;
    end else begin
      if (rd_cmd_valid && rd_cmd_ready) rd_cmd_valid <= 1'b0;
      if ((!rd_cmd_valid || rd_cmd_ready) && read_queue.size() != 0) begin
        rd_cmd       <= read_queue.pop_front();
        rd_cmd_valid <= 1'b1;
      end
    end
  end

  // erases of blocks outside the ones programmed, beside the programs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_valid <= 1'b0;
    end else begin
      if (erase_valid && erase_ready) erase_valid <= 1'b0;
      if (!erase_valid && $urandom_range(3999) == 0) begin
        erase_valid <= 1'b1;
        erase_block <= 16'(100 + $urandom_range(50));
      end
    end
  end

  // A burst is one unit, or with +ahead one to five units on consecutive pages of one block, so
  // that a spare taken for one unit remaps the units held behind it.
  task automatic run_burst(int unsigned first, int unsigned count, int unsigned burst,
                           output bit cut);
    int unsigned block;
    int unsigned page;
    int unsigned closed;
    longint      start;
    int unsigned cut_at;

    block = $urandom_range(40);
    page  = $urandom_range(PagesPerBlock - count);
    for (int unsigned k = 0; k < count; k++) begin
      send_queue.push_back(new_unit(first + k, block, page + k));
    end
    closed    = finished + dropped + count;
    last_good = null;
    start     = cycle;
    cut       = 1'b0;
    cut_at    = 700 + 400 * (burst % 5);
    while (finished + dropped < closed) begin
      @(posedge clk);
      if (do_reset && burst % 7 == 3 && cycle - start == longint'(cut_at)) begin
        cut = 1'b1;
        return;
      end
    end

    // read the last good unit back, by logical or by physical address
    if (last_good != null && $urandom_range(1) == 0) begin
      int unsigned reads_before;
      read_key = unit_key(last_good);
      if ($urandom_range(1) == 0) begin
        read_queue.push_back('{block: 16'(unit_block(last_good)), page: last_good.t.page,
                               physical: 1'b1});
      end else begin
        read_queue.push_back('{block: last_good.t.block, page: last_good.t.page, physical: 1'b0});
      end
      reads_before = reads_done;
      while (reads_done == reads_before) @(posedge clk);
    end
  endtask

  initial begin
    int unsigned cuts;
    int unsigned burst;
    int unsigned index;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("units=%d", units)) units = 60;
    do_reset = $test$plusargs("reset");
    do_stall = $test$plusargs("stall");
    do_ahead = $test$plusargs("ahead");
    do_drops = $test$plusargs("drops");
    stalled_cycles = 0;
    void'($urandom(seed));
    cycle            = 0;
    errors           = 0;
    model_errors     = 0;
    spares_taken     = 0;
    replays          = 0;
    erases_done      = 0;
    reads_done       = 0;
    finished         = 0;
    dropped          = 0;
    cuts             = 0;
    running_end      = 0;
    started          = 0;
    started_ahead    = 0;
    remapped_ahead   = 0;
    go_before_ready  = 0;
    go_after_ready   = 0;
    drops_held       = 0;
    drops_after_go   = 0;
    drops_with_take  = 0;
    drops_empty      = 0;
    turnarounds      = 0;
    turnaround_min   = '1;
    turnaround_max   = 0;
    gap_cycles[Lane] = 0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    index = 0;
    burst = 0;
    while (index < units) begin
      int unsigned count;
      bit          cut;
      count = do_ahead ? $urandom_range(5, 1) : 1;
      if (count > units - index) count = units - index;
      run_burst(index, count, burst, cut);
      if (cut) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        read_queue.delete();
        cuts++;
        @(posedge clk);
      end
      index += count;
      burst++;
    end
    repeat (20000) @(posedge clk);

    $display("%0d units, %0d replays, %0d spares, %0d reads, %0d erases, %0d resets, %0d stalls",
             units, replays, spares_taken, reads_done, erases_done, cuts, stalled_cycles);
    $display("%0d started, %0d taken ahead, %0d remapped ahead, go %0d before and %0d after ready",
             started, started_ahead, remapped_ahead, go_before_ready, go_after_ready);
    $display("%0d dropped: %0d held, %0d after go, %0d with the take, %0d at the start",
             dropped, drops_held, drops_after_go, drops_with_take, drops_at_start);
    $display("%0d drops with no unit held", drops_empty);
    if (turnarounds != 0) begin
      $display("last status to next program command: %0d to %0d cycles over %0d programs",
               turnaround_min, turnaround_max, turnarounds);
    end
    if (gap_cycles[Lane] != stalled_cycles) begin
      fail($sformatf("%0d cycles without a beat inside a unit, %0d of them stalled by the channel",
                     gap_cycles[Lane], stalled_cycles));
    end
    if (do_stall && stalled_cycles == 0) fail("no write beat was stalled");
    if (replays == 0) fail("no replay happened");
    if (erases_done == 0) fail("no erase ran");
    if (reads_done == 0) fail("no read ran");
    if (do_reset && cuts == 0) fail("no reset in mid-unit");
    if (go_before_ready == 0 || go_after_ready == 0) fail("go did not come both before and after");
    if (do_ahead) begin
      if (started_ahead == 0) fail("no unit was taken while another ran");
      if (remapped_ahead == 0) fail("no held unit was remapped by a spare");
      if (turnarounds == 0) fail("no program followed a status with go and data waiting");
    end
    if (do_drops) begin
      if (drops_held == 0 || drops_after_go == 0 || drops_with_take == 0 || drops_at_start == 0 ||
          drops_empty == 0) begin
        fail("a kind of drop did not happen");
      end
    end
    finish_test(errors);
  end

endmodule
