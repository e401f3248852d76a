typedef struct {
  int unsigned lane;
  int unsigned entry;
  logic [31:0] logical;
  logic [15:0] spare;
} rfdr_bbt_entry_t;

class rfdr_fault_test extends rfdr_ref_test;
  int unsigned first_spare = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks;
  rfdr_bbt_entry_t saved[$];

  function new(rfdr_env env);
    super.new(env);
  endfunction

  task wait_status(int unsigned index, longint unsigned timeout, output bit seen);
    longint unsigned start;
    logic [31:0] status;
    start = rfdr_log::now();
    seen  = 1'b0;
    while (!seen && rfdr_log::now() - start < timeout && fw.up) begin
      env.idle(100);
      apb.read(RegStatus, status);
      seen = status[index];
    end
  endtask

  function rfdr_ref_trailer trailer_of(rfdr_page data);
    ref_bytes_t bytes;
    for (int unsigned beat = 0; beat < UnitBeats; beat++)
      for (int i = 0; i < 4; i++) bytes.push_back(data.word[beat][8*i+:8]);
    return rfdr_ref_trailer::parse(bytes, UnitBodyBytes);
  endfunction

  task durable_append(int unsigned len, output rfdr_cmd append, output rfdr_cmd barrier);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, append);
    fw.fdr_barrier(1'b1, barrier);
  endtask

  // HEAD against the expected position, an error under the named check
  task expect_head(block_t block, page_t page, string what, string check);
    logic [31:0] head;
    apb.read(RegHead, head);
    rfdr_log::info($sformatf("HEAD %0d/%0d %s", head[15:0], head[23:16], what));
    if (head[23:0] != {page, block})
      rfdr_log::error($sformatf("HEAD %0d/%0d %s, expected %0d/%0d", head[15:0], head[23:16],
                                what, block, page), check);
  endtask

  task check_irq(int unsigned index, bit expected, string what);
    apb.check(RegIrqStatus, expected << index, 32'h1 << index, what);
  endtask

  task read_bbt(int unsigned lane, int unsigned entry, output logic [31:0] logical,
                output logic [31:0] spare);
    apb.write(RegBbtIndex, {22'd0, 2'(lane), 4'd0, 4'(entry)});
    apb.read(RegBbtLogical, logical);
    apb.read(RegBbtSpare, spare);
  endtask

  // firmware saves the valid entries of the table
  task save_bbt();
    saved.delete();
    for (int unsigned lane = 0; lane < TbCfg.Lanes; lane++) begin
      for (int unsigned entry = 0; entry < RfdrDefaultCfg.BbtEntries; entry++) begin
        logic [31:0] logical;
        logic [31:0] spare;
        read_bbt(lane, entry, logical, spare);
        if (logical[31]) begin
          saved.push_back('{lane: lane, entry: entry, logical: logical, spare: spare[15:0]});
          rfdr_log::info($sformatf("bbt lane %0d entry %0d: block %0d from page %0d to spare %0d",
                                   lane, entry, logical[15:0], logical[23:16], spare[15:0]));
        end
      end
    end
  endtask

  task load_bbt_entry(int unsigned lane, int unsigned entry, logic [15:0] logical,
                      logic [7:0] first_page, logic [15:0] spare);
    apb.write(RegBbtIndex, {22'd0, 2'(lane), 4'd0, 4'(entry)});
    apb.write(RegBbtLogical, {1'b1, 7'd0, first_page, logical});
    apb.write(RegBbtSpare, {16'd0, spare});
    apb.check(RegBbtLogical, {1'b1, 7'd0, first_page, logical}, 32'h80FF_FFFF, "BBT_LOGICAL");
    apb.check(RegBbtSpare, {16'd0, spare}, 32'h0000_FFFF, "BBT_SPARE");
    model.load_bbt(lane, logical, first_page, spare);
  endtask

  // after a reset, before a scan
  task restore_bbt();
    foreach (saved[i])
      load_bbt_entry(saved[i].lane, saved[i].entry, saved[i].logical[15:0],
                     saved[i].logical[23:16], saved[i].spare);
  endtask
endclass

// mode commands outside the lane counts built or the segment sizes change nothing
class rfdr_test_bad_mode extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 600_000;
  endfunction

  virtual task run();
    int unsigned bad_lanes[$];
    int unsigned bad_segments[$];
    int unsigned rejected;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    lanes = pick_lanes();
    fw.init();
    start_log(lanes, 512, 1024, 3);
    for (int i = 0; i < 8; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
    flush();

    bad_lanes = '{0};
    for (int unsigned l = TbCfg.Lanes + 1; l < 8; l++) bad_lanes.push_back(l);
    bad_segments = '{0, 128, 384, 768, 1280, 3072, 8192, 65535};
    rejected = 0;
    foreach (bad_lanes[i]) begin
      fw.fdr_mode(bad_lanes[i], 256, 0, 9, cmd, StsBadMode);
      fw.wait_cmd(cmd);
      rejected++;
    end
    foreach (bad_segments[i]) begin
      fw.fdr_mode(rng.range(1, TbCfg.Lanes), bad_segments[i], 0, 9, cmd, StsBadMode);
      fw.wait_cmd(cmd);
      rejected++;
    end
    // appends after the refused modes stay in the same generation
    for (int i = 0; i < 4; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 800), cmd);
    fw.wait_all();
    apb.check(RegMode, {16'd512, 13'd0, 3'(lanes)}, 32'hFFFF_0007, "MODE after refused modes");
    apb.check(RegGroupCommit, 32'd1024, 32'hFFFF_FFFF, "GROUP_COMMIT after refused modes");
    apb.check(RegEpoch, 32'd3, 32'h0000_FFFF, "EPOCH after refused modes");
    if (sb.status_count[StsBadMode] != rejected)
      rfdr_log::error($sformatf("%0d BAD_MODE completions, expected %0d",
                                sb.status_count[StsBadMode], rejected));
    flush();

    start_log(rng.range(1, TbCfg.Lanes), 1024, 0, 4);
    for (int i = 0; i < 8; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// a host write error in the replay area: the scan runs to its end and completes WRITE_ERROR
class rfdr_test_scan_write_error extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    addr_t dest;
    addr_t bad;
    logic [31:0] err_addr;
    lanes = pick_lanes();
    fw.init();
    start_log(lanes);
    for (int i = 0; i < 40; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (rng.percent(15)) fw.fdr_barrier(rng.percent(50), cmd);
    end
    flush();
    restart();

    walked = model.walk(0, 0, 0, 1'b1);
    if (walked.replay.size() < 64) begin
      rfdr_log::error($sformatf("no replay to fail a write in: %s", walked.summary()));
      return;
    end
    dest = fw.scan_base + fw.scans * 32'h0100_0000 + 32'h1000;
    bad  = dest + (rng.range(0, walked.replay.size() - 8) & ~32'd7);
    rfdr_log::info($sformatf("host write error at 0x%08x of a %0d-byte replay", bad,
                             walked.replay.size()));
    env.mem.write_errors.push_back('{low: bad, high: bad + 8});
    env.mem.failed_writes.delete();
    fw.fdr_scan(1'b0, scan, StsWriteError);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done) return;
    if (env.mem.failed_writes.size() == 0) begin
      rfdr_log::error("the scan wrote nothing over the failing address");
      return;
    end
    check_irq(IrqWriteError, 1'b1, "IRQ_STATUS.WRITE_ERROR");
    check_irq(IrqScanDone, 1'b1, "IRQ_STATUS.SCAN_DONE");
    apb.check(RegErrCode, ErrHostWrite, 32'hFF, "ERR_CODE");
    apb.read(RegErrAddr, err_addr);
    if (err_addr != env.mem.failed_writes[0].low)
      rfdr_log::error($sformatf("ERR_ADDR 0x%08x, the first failed burst starts at 0x%08x",
                                err_addr, env.mem.failed_writes[0].low));

    // the log is unchanged, and a scan without the error is clean
    env.mem.write_errors.delete();
    apb.write(RegErrCode, 32'h0);
    apb.write(RegIrqStatus, 32'hFF);
    fw.wait_quiesced();
    scan_check(scan, 1'b1);
  endtask
endclass

// an erase fail remaps the whole block to a spare, which is erased before use
class rfdr_test_erase_fail extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_000_000;
  endfunction

  virtual task run();
    int unsigned lane;
    int unsigned block;
    int unsigned spare;
    longint unsigned first_program;
    logic [31:0] logical;
    logic [31:0] spare_word;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    lanes = pick_lanes();
    lane  = rng.range(0, lanes - 1);
    // block 0 fails in the first mode command's erase, block 1 in erase-ahead
    block = rng.range(0, 1);
    spare = first_spare;
    env.lanes[lane].erase_fails_at[block] = 1'b1;
    rfdr_log::info($sformatf("erase fail at lane %0d block %0d of %0d lanes", lane, block, lanes));
    fw.init();
    start_log(lanes);
    while (env.lanes[0].programs < (block + 1) * RfdrDefaultCfg.PagesPerBlock + 6) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(500, 4000), cmd);
      if (rng.percent(5)) fw.fdr_barrier(1'b1, cmd);
    end
    flush();

    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    read_bbt(lane, 0, logical, spare_word);
    if (logical != {1'b1, 15'd0, 16'(block)} || spare_word[15:0] != spare)
      rfdr_log::error($sformatf("bbt lane %0d entry 0 reads 0x%08x spare %0d, expected block %0d from page 0 to spare %0d",
                                lane, logical, spare_word[15:0], block, spare));
    foreach (env.lanes[l]) begin
      for (int unsigned e = (l == lane) ? 1 : 0; e < RfdrDefaultCfg.BbtEntries; e++) begin
        read_bbt(l, e, logical, spare_word);
        if (logical[31]) rfdr_log::error($sformatf("bbt lane %0d entry %0d valid: 0x%08x", l, e, logical));
      end
    end

    // no program reaches the failed block, and the spare is erased before its first program
    for (int unsigned p = 0; p < RfdrDefaultCfg.PagesPerBlock; p++) begin
      if (env.lanes[lane].programmed_at.exists(env.lanes[lane].key(block, p)))
        rfdr_log::error($sformatf("lane %0d: page %0d of the failed block %0d programmed", lane, p, block));
    end
    first_program = 0;
    for (int unsigned p = 0; p < RfdrDefaultCfg.PagesPerBlock; p++) begin
      int unsigned k;
      k = env.lanes[lane].key(spare, p);
      if (env.lanes[lane].programmed_at.exists(k) &&
          (first_program == 0 || env.lanes[lane].programmed_at[k] < first_program))
        first_program = env.lanes[lane].programmed_at[k];
    end
    if (first_program == 0) rfdr_log::error($sformatf("lane %0d: spare %0d never programmed", lane, spare));
    else if (!env.lanes[lane].erased_at.exists(spare) ||
             env.lanes[lane].erased_at[spare] > first_program - ProgramCycles)
      rfdr_log::error($sformatf("lane %0d: spare %0d programmed before it was erased", lane, spare));

    // firmware saves the table and loads it before the scan
    save_bbt();
    restart();
    restore_bbt();
    scan_check(scan, 1'b1);
  endtask
endclass

// a failed program whose trailer survives with a bad body, the retry passing in the spare, and a
// power cut before firmware saves the table: the scan takes the spare's copy
class rfdr_test_program_fail_trailer extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  virtual task run();
    int unsigned lane;
    int unsigned page;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    lanes = pick_lanes();
    lane  = rng.range(0, lanes - 1);
    page  = rng.range(1, 5);
    env.lanes[lane].program_fails_at[env.lanes[lane].key(0, page)] = 1'b1;
    env.lanes[lane].fail_keeps_trailer = 1'b1;
    rfdr_log::info($sformatf("program fail with a surviving trailer at lane %0d page 0/%0d of %0d lanes",
                             lane, page, lanes));
    env.mem.set_backpressure(10);
    fw.init();
    start_log(lanes);
    while (env.lanes[0].programs < page + 5) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(100, 4000), cmd);
      if (rng.percent(15)) fw.fdr_barrier(1'b1, cmd);
      if (rng.percent(10)) fw.wait_cmd(cmd);
    end
    flush();
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    env.power_cut(rng.range(2, 40));
    after_cut();
    scan_check(scan, 1'b1);
    if (model.last_prediction != null && model.last_prediction.gap_count != 0)
      rfdr_log::error({"the spare's copy must be found: ", model.last_prediction.summary()});
  endtask
endclass

// program fails on both spares of one unit, or on as many spares as the table has entries: media
// fault, then a new generation, a power cut and a scan over both
class rfdr_test_media_fault extends rfdr_fault_test;
  bit exhaust;
  bit early_mode;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
    exhaust = $test$plusargs("exhaust");
    early_mode = $test$plusargs("early_mode");
  endfunction

  task arm(int unsigned lane);
    if (!exhaust) begin
      int unsigned page;
      page = rng.range(2, 6);
      env.lanes[lane].program_fails_at[env.lanes[lane].key(0, page)] = 1'b1;
      env.lanes[lane].program_fails_at[env.lanes[lane].key(first_spare, page)] = 1'b1;
      env.lanes[lane].program_fails_at[env.lanes[lane].key(first_spare + 1, page)] = 1'b1;
      rfdr_log::info($sformatf("program fails at page %0d of block 0 and both spares on lane %0d",
                               page, lane));
    end else begin
      // each fail moves the lane on to the next spare, one entry each, until no entry is left
      int unsigned block;
      block = 0;
      for (int unsigned i = 0; i <= RfdrDefaultCfg.BbtEntries; i++) begin
        env.lanes[lane].program_fails_at[env.lanes[lane].key(block, 1 + 2 * i)] = 1'b1;
        block = first_spare + i;
      end
      rfdr_log::info($sformatf("%0d program fails on lane %0d, one a spare",
                               RfdrDefaultCfg.BbtEntries + 1, lane));
    end
  endtask

  task check_exhausted_table(int unsigned lane);
    int unsigned found;
    found = 0;
    foreach (saved[i]) begin
      int unsigned e;
      if (saved[i].lane != lane) continue;
      e = saved[i].entry;
      found++;
      if (saved[i].logical[15:0] != 0 || saved[i].logical[23:16] != 1 + 2 * e ||
          saved[i].spare != first_spare + e)
        rfdr_log::error($sformatf("bbt lane %0d entry %0d: block %0d page %0d spare %0d, expected block 0 page %0d spare %0d",
                                  lane, e, saved[i].logical[15:0], saved[i].logical[23:16],
                                  saved[i].spare, 1 + 2 * e, first_spare + e));
    end
    if (found != RfdrDefaultCfg.BbtEntries)
      rfdr_log::error($sformatf("%0d valid bbt entries on lane %0d, expected %0d", found, lane,
                                RfdrDefaultCfg.BbtEntries));
  endtask

  virtual task run();
    int unsigned lane;
    int unsigned window;
    bit seen;
    lsn_t resume_lsn;
    logic [31:0] next_lsn;
    rfdr_cmd cmd;
    rfdr_cmd mode;
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    bit drop_listed;
    bit prev_found;
    lsn_t prev_last;
    lanes = pick_lanes();
    lane = rng.range(0, lanes - 1);
    window = rng.percent(50) ? 0 : 2048;
    arm(lane);
    env.mem.set_backpressure(10);
    env.mem.read_jitter = 200;
    fw.sq_log2 = 6;
    fw.init();
    start_log(lanes, 256, window);

    // traffic until the media fault, every outcome open
    sb.fault_window = 1'b1;
    model.open_fault_window();
    fork
      traffic(100000, 0, early_mode ? 20000 : 3000, 10, 5, 2, 30);
      begin
        wait_status(StatusMediaFault, 3_000_000, seen);
        stop_traffic();
      end
    join
    if (!seen) begin
      rfdr_log::error("no media fault");
      return;
    end
    rfdr_log::info("media fault seen");
    if (early_mode) begin
      // records sequenced before the fault may still be in the framer
      fw.fdr_mode(lanes, 256, window, 1, mode);
    end
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    apb.read(RegNextLsn, next_lsn);
    if (next_lsn != resume_lsn)
      rfdr_log::error($sformatf("NEXT_LSN 0x%08x after the fault, the completions give 0x%08x",
                                next_lsn, resume_lsn));
    check_irq(IrqMediaFault, 1'b1, "IRQ_STATUS.MEDIA_FAULT");
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    if (!sb.status_count.exists(StsMediaError))
      rfdr_log::error("no command completed with MEDIA_ERROR");

    if (!early_mode) begin
      apb.check(RegStatus, (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced),
                (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced), "STATUS in media fault");
      // new commands in media fault
      for (int i = 0; i < 6; i++) begin
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2000), cmd, StsMediaError);
        if (i % 2 == 1) fw.fdr_barrier(i % 4 == 1, cmd, StsMediaError);
      end
      fw.wait_all();
      apb.check(RegNextLsn, resume_lsn, 32'hFFFF_FFFF, "NEXT_LSN after appends in media fault");
      save_bbt();
      if (exhaust) check_exhausted_table(lane);
      start_log(lanes, 256, window, 1);
    end else begin
      save_bbt();
    end
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT after the mode command");
    sb.resumed_after_fault(resume_lsn);

    // the new generation, cut under traffic
    traffic_until_cut(CutAfterSomeAck, rng.range(300, 3000));
    after_cut();
    restore_bbt();
    scan_check(scan, 1'b0);

    // the generation start names the last LSN programmed, and the LSNs after it are listed
    predicted = model.last_prediction;
    if (predicted == null) return;
    drop_listed = 1'b0;
    prev_found = 1'b0;
    foreach (predicted.stripes[i]) begin
      if (predicted.stripes[i].head.gen_start && predicted.stripes[i].generation == 1) begin
        prev_last = predicted.stripes[i].head.prev_last_lsn;
        prev_found = 1'b1;
      end
    end
    foreach (predicted.entries[i])
      if (predicted.entries[i].cause == CauseFaultDrop && predicted.entries[i].closed &&
          predicted.entries[i].first_lsn == prev_last + 1 && predicted.entries[i].last_lsn == resume_lsn - 1)
        drop_listed = 1'b1;
    if (!prev_found)
      rfdr_log::error({"scenario not reached: the scan did not continue into the new generation: ",
                       predicted.summary()});
    else if (drop_listed != (prev_last != resume_lsn - 1))
      rfdr_log::error($sformatf("the new generation names 0x%08x and starts at 0x%08x, dropped-at-media-fault entry listed %0d: %s",
                                prev_last, resume_lsn, drop_listed, predicted.summary()));
    else rfdr_log::info($sformatf("LSNs 0x%08x to 0x%08x dropped at the media fault", prev_last + 1,
                                  resume_lsn - 1));
    if (!predicted.any || rfdr_lsn_before(predicted.last_lsn, resume_lsn))
      rfdr_log::error({"scenario not reached: nothing of the new generation recovered: ", predicted.summary()});
  endtask
endclass

// page reads that fail during a scan, on one lane or on several: the units read as lost
class rfdr_test_scan_read_fail extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    bit several;
    int unsigned failures;
    int unsigned first_stripe;
    several = $test$plusargs("several");
    lanes = several ? rng.range(2, TbCfg.Lanes) : pick_lanes();
    fw.init();
    start_log(lanes);
    for (int i = 0; i < 60; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (rng.percent(15)) fw.fdr_barrier(1'b1, cmd);
    end
    flush();
    restart();

    walked = model.walk(0, 0, 0, 1'b0);
    if (walked.stripes.size() < 4) begin
      rfdr_log::error($sformatf("no log to fail reads in: %s", walked.summary()));
      return;
    end
    // one unit of one stripe, or units on several lanes of one stripe and of a later one
    failures = several ? rng.range(2, lanes) : 1;
    first_stripe = rng.range(1, walked.stripes.size() - 3);
    for (int unsigned i = 0; i < failures; i++) begin
      int unsigned stripe;
      int unsigned lane;
      stripe = (several && i == failures - 1) ? first_stripe + 2 : first_stripe;
      lane = several ? i % lanes : rng.range(0, lanes - 1);
      env.lanes[lane].read_fails_at[env.lanes[lane].key(walked.stripes[stripe].units[lane].block,
                                                        walked.stripes[stripe].page)] = 1'b1;
      rfdr_log::info($sformatf("read of %s fails on lane %0d", walked.stripes[stripe].where(), lane));
    end
    model.declare_fault(walked.stripes[first_stripe].head.first_lsn);

    fw.fdr_scan(1'b0, scan);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done || scan.cpl.status != StsOk) begin
      rfdr_log::error("scan did not complete with OK");
      return;
    end
    if (model.last_prediction == null) return;
    if (model.last_prediction.entries.size() == 0 ||
        !(model.last_prediction.entries[0].cause inside {CauseDroppedUnit, CauseTornTail}))
      rfdr_log::error({"a failed read must lose its unit: ", model.last_prediction.summary()});
  endtask
endclass

// A durable barrier issued before a media fault must complete with MEDIA_ERROR. Here the
// completion ring is left full, so the cover's append completion is held and the barrier is still
// waiting when a mode command clears the fault. The first stripe fails on its block and on both
// spares of lane 0.
class rfdr_test_fault_mode_held extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_000_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd barrier;
    rfdr_cmd mode;
    bit seen;
    logic [31:0] status;
    longint unsigned start;
    fw.cq_log2 = 1;
    fw.init();
    env.lanes[0].program_fails_at[env.lanes[0].key(0, 0)] = 1'b1;
    env.lanes[0].program_fails_at[env.lanes[0].key(first_spare, 0)] = 1'b1;
    env.lanes[0].program_fails_at[env.lanes[0].key(first_spare + 1, 0)] = 1'b1;
    start_log(1);

    // the ring holds one completion and is not read from here on
    sb.fault_window = 1'b1;
    model.open_fault_window();
    fw.drain = 1'b0;
    for (int i = 0; i < 8; i++) fw.fdr_append(1, 1, 200, cmd);
    fw.fdr_barrier(1'b1, barrier, StsMediaError);
    wait_status(StatusMediaFault, 200_000, seen);
    if (!seen) begin
      rfdr_log::error("no media fault");
      fw.drain = 1'b1;
      return;
    end
    rfdr_log::info("media fault seen");

    fw.fdr_mode(1, 256, 0, 1, mode);
    start = rfdr_log::now();
    do begin
      env.idle(100);
      apb.read(RegStatus, status);
    end while (status[StatusMediaFault] && rfdr_log::now() - start < 200_000);
    if (status[StatusMediaFault]) begin
      rfdr_log::error("scenario not reached: the mode command did not clear the media fault");
    end else begin
      rfdr_log::info("the mode command cleared the media fault with the completion ring full");
    end

    fw.drain = 1'b1;
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    if (!barrier.done) rfdr_log::error("the durable barrier did not complete");
    else if (barrier.cpl.status != StsMediaError)
      rfdr_log::error($sformatf("durable barrier issued before the media fault completes %s, expected MEDIA_ERROR",
                                rfdr_status_name(barrier.cpl.status)));
  endtask
endclass

function automatic rfdr_test rfdr_make_fault_test(string name, rfdr_env env);
  case (name)
    "fault_mode_held": begin
      rfdr_test_fault_mode_held test = new(env);
      return test;
    end
    "bad_mode": begin
      rfdr_test_bad_mode test = new(env);
      return test;
    end
    "scan_write_error": begin
      rfdr_test_scan_write_error test = new(env);
      return test;
    end
    "erase_fail": begin
      rfdr_test_erase_fail test = new(env);
      return test;
    end
    "program_fail_trailer": begin
      rfdr_test_program_fail_trailer test = new(env);
      return test;
    end
    "scan_read_fail": begin
      rfdr_test_scan_read_fail test = new(env);
      return test;
    end
    "media_fault": begin
      rfdr_test_media_fault test = new(env);
      return test;
    end
    default: return rfdr_make_corner_test(name, env);
  endcase
endfunction
