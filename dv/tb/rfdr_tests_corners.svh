// the head reaches the checkpoint's segment: appends fill the staging ring, a durable barrier
// waits, and checkpoint writes release the log
class rfdr_test_log_full extends rfdr_fault_test;
  localparam block_t CkptBlock = 2;
  localparam int unsigned LogBlocks = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks;
  localparam epoch_t Epoch = 16'd5;
  localparam lsn_t StartLsn = 32'h0000_1000;

  function new(rfdr_env env);
    super.new(env);
    max_cycles   = 2_000_000;
    erase_cycles = 30_000;
  endfunction

  task checkpoint(block_t block, lsn_t lsn, bit refused, string what);
    logic [31:0] previous;
    logic [31:0] irq;
    apb.read(RegCkptLsn, previous);
    apb.write(RegIrqStatus, 32'h1 << IrqCkptRefused);
    apb.write(RegCkptLsn, lsn);
    apb.write(RegCkptEpoch, {16'd0, Epoch});
    apb.write(RegCkptBlock, {16'd0, block});
    env.idle(4);
    apb.read(RegIrqStatus, irq);
    if (irq[IrqCkptRefused] != refused)
      rfdr_log::error($sformatf("checkpoint %s to block %0d: CKPT_REFUSED %0d, expected %0d", what,
                                block, irq[IrqCkptRefused], refused));
    apb.check(RegCkptLsn, refused ? previous : lsn, 32'hFFFF_FFFF, {"CKPT_LSN after a checkpoint ", what});
    if (!refused) model.set_checkpoint(block, Epoch);
  endtask

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd barrier;
    rfdr_cmd scan;
    rfdr_cmd held[$];
    logic [31:0] head;
    block_t head_block;
    bit full;
    bit erasing;
    int unsigned waiting;
    lanes = 1;
    fw.sq_log2 = 7;
    fw.init();

    // the checkpoint is moved two blocks ahead of the log while the head register points there,
    // and the head is then set back to block 0, so that the log fills up after two blocks
    // instead of a whole lap of the ring.
    // the CTRL write of the set-up holds the log busy for a few cycles
    fw.wait_quiesced();
    apb.write(RegNextLsn, StartLsn);
    sb.resume(StartLsn);
    apb.write(RegHead, {16'd0, CkptBlock});
    checkpoint(CkptBlock, StartLsn, 1'b0, "ahead of the log");
    apb.write(RegHead, 32'h0);
    model.set_head(0, 0);
    model.set_walk_start(0, 0, Epoch);
    start_log(lanes, 256, 0, Epoch);

    // fill to segment 0, which holds the checkpoint, keeping room in the submission ring
    full = 1'b0;
    fork
      begin
        int unsigned count;
        count = 0;
        while (!full && fw.up) begin
          if (sb.pending() > 40) begin
            env.idle(50);
            continue;
          end
          fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(3000, 4000), cmd);
          if (++count % 32 == 0) fw.fdr_barrier(1'b1, cmd);
        end
      end
      begin
        wait_status(StatusLogFull, 4_000_000, full);
        if (!full) begin
          rfdr_log::error("the log never became full at the checkpoint's segment");
          full = 1'b1;
        end
      end
    join
    check_irq(IrqLogFull, 1'b1, "IRQ_STATUS.LOG_FULL");
    apb.read(RegHead, head);
    head_block = head[15:0];
    rfdr_log::info($sformatf("log full with the head at %0d/%0d", head[15:0], head[23:16]));

    // appends until staging is full, then a durable barrier that must wait
    for (int i = 0; i < 24; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 4000, cmd);
      held.push_back(cmd);
    end
    fw.fdr_barrier(1'b1, barrier);
    for (int i = 0; i < 4; i++) fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 500, cmd);
    env.idle(30_000);
    waiting = 0;
    foreach (held[i]) if (!held[i].done) waiting++;
    if (waiting == 0) rfdr_log::error("every append completed although the log is full");
    if (barrier.done) rfdr_log::error("the durable barrier was not held by the full log");
    apb.check(RegStatus, 32'h1 << StatusLogFull, 32'h1 << StatusLogFull, "STATUS.LOG_FULL");

    // the whole ring is live once the head has come a full lap around to the checkpoint, so the
    // release moves the checkpoint onto the head block, which empties the live part and lets
    // the segment be erased; a second checkpoint lands during that erase.
    if (head_block != CkptBlock)
      rfdr_log::error($sformatf("log full with the head at block %0d, the checkpoint is at %0d",
                                head_block, CkptBlock));
    checkpoint(head_block, StartLsn + 8, 1'b0, "at the head");
    erasing = 1'b0;
    for (int i = 0; i < 400 && !erasing; i++) begin
      env.idle(10);
      erasing = env.lanes[0].erase_active;
    end
    if (!erasing) rfdr_log::error("no erase started after the checkpoint write");
    checkpoint(head_block, StartLsn + 16, 1'b0, "during the erase");
    if (!env.lanes[0].erase_active)
      rfdr_log::error("the erase ended before the second checkpoint write");

    fw.wait_cmd(barrier, 1_000_000);
    fw.wait_all();
    apb.check(RegStatus, 32'h0, 32'h1 << StatusLogFull, "STATUS.LOG_FULL after the release");

    // forward within the log, then backward and past the head once the head has moved on
    for (int i = 0; i < 50; i++) fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 3000, cmd);
    flush();
    apb.read(RegHead, head);
    rfdr_log::info($sformatf("head at %0d/%0d", head[15:0], head[23:16]));
    if (head[15:0] == head_block)
      rfdr_log::error($sformatf("head at block %0d did not move past block %0d", head[15:0], head_block));
    checkpoint(block_t'(head_block + 1), StartLsn + 24, 1'b0, "forward");
    checkpoint(head_block, StartLsn + 32, 1'b1, "backward");
    checkpoint(block_t'((head[15:0] + 100) % LogBlocks), StartLsn + 40, 1'b1, "past the head");

    restart();
    scan_at(scan, 1'b1, 0, 0, Epoch);
    if (scan.done && scan.cpl.status == StsOk)
      sb.check_scan(scan, StartLsn, 1'b1, env.cqmon.scan_writes);
  endtask
endclass

// a durable barrier whose cover ends less than the commit and end-of-burst records before a
// stripe end needs a second stripe
class rfdr_test_barrier_stripe_end extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  virtual task run();
    int unsigned room[$];
    longint unsigned limit;
    longint unsigned worst;
    rfdr_cmd scan;
    room  = '{0, 1, 4, 8, 12, 16, 20, 23};
    limit = 2 * ProgramCycles + 30;
    worst = 0;
    fw.init();
    for (int unsigned lanes = 1; lanes <= TbCfg.Lanes; lanes++) begin
      int unsigned stripe;
      stripe = lanes * UnitBodyBytes;
      start_log(lanes);
      fw.wait_quiesced();
      foreach (room[i]) begin
        rfdr_cmd append;
        rfdr_cmd barrier;
        longint unsigned latency;
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), stripe - room[i] - RecOverhead, append);
        fw.fdr_barrier(1'b1, barrier);
        fw.wait_cmd(barrier);
        fw.wait_quiesced();
        latency = barrier.cq_cycle - append.cq_cycle;
        rfdr_log::info($sformatf("perf: barrier %0d bytes before the stripe end at %0d lanes: %0d cycles",
                                 room[i], lanes, latency));
        if (latency > worst) worst = latency;
        if (latency > limit)
          rfdr_log::error($sformatf("barrier %0d bytes before the stripe end at %0d lanes took %0d cycles, bound %0d",
                                    room[i], lanes, latency, limit), "perf:stripe_end_latency");
      end
    end
    rfdr_log::info($sformatf("perf: barrier near a stripe end, worst %0d cycles (bound %0d)", worst, limit));
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// power cuts during an erase-ahead and during the retry of a failed program
class rfdr_test_power_cut_during extends rfdr_fault_test;
  bit during_erase;

  function new(rfdr_env env);
    super.new(env);
    during_erase = $test$plusargs("erase");
    if (during_erase) erase_cycles = 150_000;
  endfunction

  virtual task run();
    int unsigned lane;
    int unsigned page;
    bit reached;
    rfdr_cmd scan;
    lanes = pick_lanes();
    lane  = rng.range(0, lanes - 1);
    page  = rng.range(2, 8);
    if (!during_erase) begin
      env.lanes[lane].program_fails_at[env.lanes[lane].key(0, page)] = 1'b1;
      rfdr_log::info($sformatf("program fail at lane %0d page 0/%0d of %0d lanes", lane, page, lanes));
    end
    env.mem.set_backpressure(10);
    fw.init();
    start_log(lanes);
    reached = 1'b0;
    fork
      traffic(100000, 0, 3000, 10, 4, 2, 30);
      begin
        longint unsigned start;
        start = rfdr_log::now();
        while (!reached && rfdr_log::now() - start < 2_000_000) begin
          @(posedge env.sys.clk_i);
          if (during_erase) begin
            foreach (env.lanes[l]) if (env.lanes[l].erase_active && model.durable_acks > 0) reached = 1'b1;
          end else begin
            reached = env.lanes[lane].program_active && env.lanes[lane].program_block == first_spare;
          end
        end
        if (!reached) rfdr_log::error(during_erase ? "no erase in flight after a durable completion"
                                                   : "no retry into the spare");
        env.idle(rng.range(0, during_erase ? 20_000 : 1_500));
        env.power_cut(rng.range(2, 30));
        stop_traffic();
      end
    join
    after_cut();
    scan_check(scan, 1'b0);
  endtask
endclass

// barrier completions against the appends they cover, with slow payload reads, slow completion
// writes and a small completion ring
class rfdr_test_cover_order extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_500_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    env.mem.set_backpressure(rng.range(10, 30));
    env.mem.read_jitter = 600;
    env.mem.write_latency = rng.range(6, 80);
    fw.cq_log2 = 3;
    fw.sq_log2 = 6;
    fw.poll_interval = 150;
    fw.init();
    lanes = pick_lanes();
    start_log(lanes, 256, rng.percent(50) ? 0 : 1024);
    for (int unsigned phase = 0; phase < 40; phase++) begin
      int unsigned short_ones;
      // long reads ahead of short ones, each followed at once by a barrier
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(2000, 9000), cmd);
      short_ones = rng.range(1, 4);
      for (int unsigned i = 0; i < short_ones; i++) begin
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 40), cmd);
        fw.fdr_barrier(rng.percent(30), cmd);
      end
      if (rng.percent(20)) env.idle(rng.range(100, 3000));
    end
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// a reset of the block in mid-burst while the host bus finishes the bursts issued before it
class rfdr_test_reset_mid_burst extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_500_000;
  endfunction

  virtual task run();
    rfdr_cmd scan;
    bit stray_first;
    logic [31:0] err_addr;
    env.mem.keep_bursts = 1'b1;
    env.mem.set_backpressure(10);
    env.mem.read_jitter = 150;
    // slow write responses, so that one is open at the reset
    env.mem.write_latency = 150;
    fw.init();
    lanes = pick_lanes();
    start_log(lanes);
    fork
      traffic(100000, 0, 3000, 8, 4, 2, 30);
      begin
        bit busy;
        env.idle(rng.range(3000, 30000));
        // at a cycle with payload reads and a write response open
        busy = 1'b0;
        while (!busy) begin
          @(posedge env.sys.clk_i);
          busy = env.mem.reads.size() >= 2 && env.mem.responses.size() > 0;
        end
        rfdr_log::info($sformatf("reset with %0d read bursts, %0d write responses and %0d write bursts open",
                                 env.mem.reads.size(), env.mem.responses.size(), env.mem.writes.size()));
        env.reset(rng.range(1, 6));
        apb.max_wait = 3;
        apb.check(RegId, IdValue, 32'hFFFF_FFFF, "ID in the first cycle after reset");
        apb.max_wait = 0;
        stop_traffic();
      end
    join

    // the quiet time, in which the stray beats and responses arrive
    env.idle(env.mem.quiet_cycles + 50);
    if (env.mem.stray_beats == 0 || env.mem.stray_responses == 0) begin
      rfdr_log::error("scenario not reached: read beats and write responses of the earlier bursts must both arrive after the reset");
    end else begin
      rfdr_log::info($sformatf("%0d stray read beats and %0d stray write responses after the reset",
                               env.mem.stray_beats, env.mem.stray_responses));
      apb.check(RegErrCode, ErrStray, 32'hFF, "ERR_CODE after stray responses");
      apb.read(RegErrAddr, err_addr);
      stray_first = 1'b0;
      foreach (env.mem.first_stray_ids[i]) if (err_addr == {28'd0, env.mem.first_stray_ids[i]}) stray_first = 1'b1;
      if (!stray_first)
        rfdr_log::error($sformatf("ERR_ADDR 0x%08x, the first stray response had ID %0d", err_addr,
                                  env.mem.first_stray_ids[0]));
    end
    apb.check(RegIrqStatus, 32'h0, 32'hFF, "IRQ_STATUS after stray responses");
    apb.write(RegErrCode, 32'h0);

    // the log as the reset left it, then logging resumes
    fw.init();
    scan_check(scan, 1'b0);
    if (!scan.done || scan.cpl.status != StsOk) return;
    resume(scan);
    start_log(lanes);
    traffic(60, 0, 2000, 8, 4, 3, 30);
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// the first access after a reset: STATUS reads its reset value and NEXT_LSN and HEAD writes are
// taken, because nothing is in flight
class rfdr_test_first_access extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 50_000;
  endfunction

  virtual task run();
    logic [31:0] data;
    env.reset(8);
    apb.max_wait = 3;
    apb.check(RegStatus, StatusReset, 32'hFFFF_FFFF, "STATUS in the first access after reset");
    apb.max_wait = 0;

    env.reset(8);
    apb.max_wait = 3;
    apb.write(RegNextLsn, 32'h0000_1234);
    apb.max_wait = 0;
    apb.check(RegNextLsn, 32'h0000_1234, 32'hFFFF_FFFF, "NEXT_LSN written in the first access");

    env.reset(8);
    apb.max_wait = 3;
    apb.write(RegHead, 32'h0002_0001);
    apb.max_wait = 0;
    apb.check(RegHead, 32'h0002_0001, 32'h00FF_FFFF, "HEAD written in the first access");

    // the same for accesses started a few cycles later
    for (int unsigned delay = 1; delay <= 6; delay++) begin
      env.reset(8);
      env.idle(delay);
      apb.max_wait = 3;
      apb.read(RegStatus, data);
      apb.max_wait = 0;
      if (data != StatusReset)
        rfdr_log::error($sformatf(
                        "STATUS reads 0x%08x in an access started %0d cycles after the release",
                        data,
                        delay
                        ));
    end
  endtask
endclass

// a descriptor batch whose eight entries straddle a 4 KiB boundary of host memory
class rfdr_test_desc_batch_page extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 300_000;
  endfunction

  virtual task run();
    rfdr_cmd mode;
    rfdr_cmd cmd;
    fw.sq_base = 32'h1000_0F80;
    fw.init();
    fw.hold_doorbell = 1'b1;
    fw.fdr_mode(1, 256, 0, 0, mode);
    for (int unsigned i = 0; i < 7; i++) fw.fdr_append(i, 1, 64 + 8 * i, cmd);
    fw.ring();
    fw.hold_doorbell = 1'b0;
    fw.wait_cmd(mode);
    flush();
  endtask
endclass

function automatic rfdr_test rfdr_make_corner_test(string name, rfdr_env env);
  case (name)
    "log_full": begin
      rfdr_test_log_full test = new(env);
      return test;
    end
    "barrier_stripe_end": begin
      rfdr_test_barrier_stripe_end test = new(env);
      return test;
    end
    "power_cut_during": begin
      rfdr_test_power_cut_during test = new(env);
      return test;
    end
    "reset_mid_burst": begin
      rfdr_test_reset_mid_burst test = new(env);
      return test;
    end
    "cover_order": begin
      rfdr_test_cover_order test = new(env);
      return test;
    end
    "first_access": begin
      rfdr_test_first_access test = new(env);
      return test;
    end
    "desc_batch_page": begin
      rfdr_test_desc_batch_page test = new(env);
      return test;
    end
    default: return rfdr_make_load_test(name, env);
  endcase
endfunction
