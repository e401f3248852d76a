// A generation's first page that fails on every program on one lane, with one table entry left on
// that lane. The generation at block 16 faults on its first stripe, and so does every generation
// started there again, until firmware writes HEAD past the block (+skip_blocks and +skip_page,
// counted from the stuck block). The next generation must then start at the next multiple of 16
// blocks, and a scan from the checkpoint at block 0 must pass over the failed page and recover it.
// +twice makes the block at 32 stuck as well, with no entry left at all, so the log resumes at 48.
// +no_table scans after a power cut that came before firmware saved the table.
class rfdr_test_fault_stuck extends rfdr_fault_test;
  localparam int unsigned FaultCycles = 400_000;
  localparam int unsigned FarBlock = 200;

  int unsigned capacity;
  int unsigned stuck_lane;
  int unsigned segment_kib;
  int unsigned skip_blocks;
  int unsigned skip_page;
  int unsigned restarts;
  bit twice;
  bit no_table;
  epoch_t epoch;
  lsn_t prev_expected;
  lsn_t resume_lsn;
  block_t last_spare;
  rfdr_cmd last_barriers[$];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
    twice = $test$plusargs("twice");
    no_table = $test$plusargs("no_table");
    if (!$value$plusargs("skip_blocks=%d", skip_blocks)) skip_blocks = GenerationBlocks;
    if (!$value$plusargs("skip_page=%d", skip_page)) skip_page = 0;
    if (!$value$plusargs("restarts=%d", restarts)) restarts = 1;
    last_spare = block_t'(first_spare + RfdrDefaultCfg.BbtEntries - 1);
  endfunction

  function int unsigned stripe_len();
    return rng.range(capacity / 2, capacity - 4 * RecOverhead - 64);
  endfunction

  // every entry but the last, for blocks far from the log
  task load_far_entries();
    for (int unsigned e = 0; e + 1 < RfdrDefaultCfg.BbtEntries; e++)
      load_bbt_entry(stuck_lane, e, 16'(FarBlock + e), 8'd0, 16'(first_spare + e));
  endtask

  function void arm(block_t block);
    env.lanes[stuck_lane].program_fails_at[env.lanes[stuck_lane].key(block, 0)] = 1'b1;
    rfdr_log::info($sformatf("page 0 of block %0d fails on every program on lane %0d of %0d",
                             block, stuck_lane, lanes));
  endfunction

  // A mode command, in media fault or not. Its generation starts at page 0 of start_block, and
  // HEAD reads that position once the command has completed.
  task open_generation(block_t start_block, string what, bit in_fault, output bit reached);
    rfdr_cmd mode;
    block_t placed;
    logic [31:0] status;
    reached = 1'b0;
    epoch++;
    fw.fdr_mode(lanes, segment_kib, 0, epoch, mode);
    fw.wait_cmd(mode, 400_000);
    if (!mode.done) return;
    if (mode.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("the mode command %s completes %s", what,
                                rfdr_status_name(mode.cpl.status)), "fault_stuck:mode");
      return;
    end
    fw.wait_quiesced(200_000);
    apb.read(RegStatus, status);
    if (status[StatusMediaFault])
      rfdr_log::error($sformatf("STATUS 0x%08x after the mode command %s", status, what),
                      "fault_stuck:mode");
    if (in_fault) sb.resumed_after_fault(resume_lsn);
    if (!model.generation_start(model.model.current, placed)) begin
      rfdr_log::error($sformatf("the model does not place the generation of the mode command %s",
                                what), "fault_stuck:head");
      return;
    end
    if (placed != start_block)
      rfdr_log::error($sformatf("the model places the generation of the mode command %s at block %0d, the specification at %0d",
                                what, placed, start_block), "fault_stuck:head");
    expect_head(start_block, 0, {"after the mode command ", what}, "fault_stuck:head");
    reached = 1'b1;
  endtask

  // An append and a durable barrier in the generation at block: its first stripe fails on the
  // stuck lane, fails times in all, and the block enters media fault with HEAD back at block/0.
  task fault_first_stripe(block_t block, int unsigned fails, output bit reached);
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_failed_program failure;
    rfdr_ref_trailer t;
    block_t head_block;
    longint unsigned start;
    int unsigned failed_before;
    logic [31:0] value;
    bit seen;
    reached = 1'b0;
    failed_before = env.lanes[stuck_lane].failed.size();
    sb.fault_window = 1'b1;
    model.open_fault_window();
    durable_append(rng.range(100, 2000), append, barrier);
    start = rfdr_log::now();
    while (env.lanes[stuck_lane].failed.size() < failed_before + fails &&
           rfdr_log::now() - start < FaultCycles && fw.up)
      env.idle(20);
    if (env.lanes[stuck_lane].failed.size() != failed_before + fails) begin
      rfdr_log::error($sformatf("scenario not reached: %0d program fails on lane %0d in the generation at %0d, expected %0d",
                                env.lanes[stuck_lane].failed.size() - failed_before, stuck_lane, block,
                                fails));
      return;
    end
    for (int unsigned i = failed_before; i < failed_before + fails; i++) begin
      failure = env.lanes[stuck_lane].failed[i];
      t = trailer_of(failure.data);
      rfdr_log::info($sformatf("program fail at %0d/%0d on lane %0d, cycle %0d: %s", failure.block,
                               failure.page, stuck_lane, failure.reported, t.describe()));
      if (t.epoch != epoch || t.block != block || t.page != 0 || !t.gen_start) begin
        rfdr_log::error($sformatf("scenario not reached: the failed unit is not the first of the generation of epoch %0d at %0d (%s)",
                                  epoch, block, t.describe()));
        return;
      end
    end
    wait_status(StatusMediaFault, 100_000, seen);
    if (!seen) begin
      rfdr_log::error($sformatf("no media fault after the first stripe at %0d/0 failed on lane %0d with no entry left",
                                block, stuck_lane), "fault_stuck:fault");
      return;
    end

    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    if (barrier.cpl.status != StsMediaError)
      rfdr_log::error($sformatf("%s behind the fault at %0d/0 completes %s, expected MEDIA_ERROR",
                                barrier.describe(), block, rfdr_status_name(barrier.cpl.status)),
                      "fault_stuck:fault");
    apb.check(RegStatus, (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced),
              (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced), "STATUS in media fault");
    apb.read(RegNextLsn, value);
    if (value != resume_lsn)
      rfdr_log::error($sformatf("NEXT_LSN 0x%08x after the fault at %0d/0, the completions give 0x%08x",
                                value, block, resume_lsn), "fault_stuck:fault");

    if (!model.head_in_fault(head_block)) begin
      rfdr_log::error($sformatf("the model does not take the fault at %0d/0 as one before any full stripe",
                                block), "fault_stuck:head");
      return;
    end
    if (head_block != block)
      rfdr_log::error($sformatf("the model sends the head back to block %0d, the generation started at %0d",
                                head_block, block), "fault_stuck:head");
    expect_head(block, 0, $sformatf("in the media fault at %0d/0", block), "fault_stuck:head");
    reached = 1'b1;
  endtask

  // The bad-block table refuses a HEAD write while it is not at rest, so firmware writes again.
  task write_head(block_t block, page_t page, output bit reached);
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    reached = 1'b0;
    for (int tries = 0; tries < 20 && !reached; tries++) begin
      apb.access(1'b1, RegHead, {8'd0, page, block}, unused, slverr, dropped);
      if (!slverr) reached = 1'b1;
      else env.idle(2000);
    end
    if (!reached) begin
      rfdr_log::error($sformatf("HEAD write of %0d/%0d in media fault refused 20 times", block,
                                page), "fault_stuck:head");
      return;
    end
    expect_head(block, page, "after the write in media fault", "fault_stuck:head");
    model.set_head(block, page);
    model.model.end_generation();
    sb.end_generation();
  endtask

  // the generation at block faults, is started there again and faults again, and HEAD is
  // written past it
  task pass_stuck_block(block_t block, int unsigned first_fails, bit in_fault,
                        output bit reached);
    arm(block);
    open_generation(block, $sformatf("at the stuck block %0d", block), in_fault, reached);
    if (!reached) return;
    fault_first_stripe(block, first_fails, reached);
    for (int unsigned r = 0; r < restarts && reached; r++) begin
      open_generation(block, $sformatf("in media fault at the stuck block %0d", block), 1'b1,
                      reached);
      if (reached) fault_first_stripe(block, 1, reached);
    end
    if (!reached) return;
    write_head(block_t'(block + skip_blocks), page_t'(skip_page), reached);
  endtask

  // the entry the first fail took, and no other change
  function void check_table();
    int unsigned found;
    found = 0;
    foreach (saved[i]) begin
      if (saved[i].lane != stuck_lane) continue;
      found++;
      if (saved[i].entry + 1 == RfdrDefaultCfg.BbtEntries &&
          (saved[i].logical[15:0] != GenerationBlocks || saved[i].logical[23:16] != 0 ||
           saved[i].spare != last_spare))
        rfdr_log::error($sformatf("bbt lane %0d entry %0d: block %0d page %0d spare %0d, expected block %0d page 0 spare %0d",
                                  stuck_lane, saved[i].entry, saved[i].logical[15:0],
                                  saved[i].logical[23:16], saved[i].spare, GenerationBlocks,
                                  last_spare), "fault_stuck:table");
    end
    if (found != RfdrDefaultCfg.BbtEntries)
      rfdr_log::error($sformatf("%0d valid bbt entries on lane %0d, expected %0d", found,
                                stuck_lane, RfdrDefaultCfg.BbtEntries), "fault_stuck:table");
  endfunction

  // the scan's own result against the specification: every durable record, the generation after
  // the stuck blocks found, and every gap closed
  task check_scan_result(rfdr_cmd scan, block_t live_block);
    rfdr_ref_scan_result predicted;
    logic [31:0] word5;
    bit found;
    bit dropped;
    word5 = env.mem.read32(scan.desc.w3 + 20);
    if (!scan.cpl.w3[17] || scan.cpl.w2 != last_barriers[1].cover_lsn)
      rfdr_log::error($sformatf("the scan from the checkpoint recovers up to 0x%08x (flag %0d), the last durable LSN is 0x%08x in the generation at %0d",
                                scan.cpl.w2, scan.cpl.w3[17], last_barriers[1].cover_lsn,
                                live_block), "fault_stuck:scan");
    if (word5[15:0] != 0)
      rfdr_log::error($sformatf("the scan lists %0d gaps, none expected", word5[15:0]),
                      "fault_stuck:scan");

    predicted = model.last_prediction;
    if (predicted == null) begin
      rfdr_log::error("no scan prediction", "fault_stuck:scan");
      return;
    end
    rfdr_log::info({"reference scanner: ", predicted.summary()});
    found = 1'b0;
    foreach (predicted.stripes[i]) begin
      rfdr_ref_trailer t;
      t = predicted.stripes[i].head;
      if (predicted.stripes[i].block != live_block || predicted.stripes[i].page != 0 ||
          !t.gen_start)
        continue;
      found = 1'b1;
      if (t.epoch != epoch || t.prev_last_lsn != prev_expected)
        rfdr_log::error($sformatf("the generation at %0d/0 has epoch %0d and names 0x%08x, expected epoch %0d and 0x%08x",
                                  live_block, t.epoch, t.prev_last_lsn, epoch, prev_expected),
                        "fault_stuck:scan");
    end
    if (!found)
      rfdr_log::error($sformatf("the reference scanner does not reach the generation at %0d/0: %s",
                                live_block, predicted.summary()), "fault_stuck:scan");
    if (prev_expected + 1 == resume_lsn) return;
    dropped = 1'b0;
    foreach (predicted.entries[e])
      if (predicted.entries[e].cause == CauseFaultDrop && predicted.entries[e].closed &&
          predicted.entries[e].first_lsn == prev_expected + 1 &&
          predicted.entries[e].last_lsn == resume_lsn - 1)
        dropped = 1'b1;
    if (!dropped)
      rfdr_log::error($sformatf("no closed dropped-at-media-fault entry 0x%08x..0x%08x: %s",
                                prev_expected + 1, resume_lsn - 1, predicted.summary()),
                      "fault_stuck:scan");
  endtask

  virtual task run();
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_cmd scan;
    block_t live_block;
    bit reached;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    if (!$value$plusargs("stuck_lane=%d", stuck_lane)) stuck_lane = rng.range(0, lanes - 1);
    if (stuck_lane >= lanes) begin
      rfdr_log::error($sformatf("stuck lane %0d of %0d active lanes", stuck_lane, lanes));
      return;
    end
    if (skip_blocks > GenerationBlocks || (skip_blocks == GenerationBlocks && skip_page != 0) ||
        (skip_blocks == 0 && skip_page == 0)) begin
      rfdr_log::error($sformatf("HEAD written %0d blocks and %0d pages past the stuck block is not past it and short of the next multiple of 16",
                                skip_blocks, skip_page));
      return;
    end
    segment_kib = rng.percent(50) ? 256 : 512;
    epoch = epoch_t'(rng.range(1, 200));
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    fw.init();
    fw.wait_quiesced();
    load_far_entries();
    rfdr_log::info($sformatf("lane %0d of %0d stuck, HEAD written %0d blocks %0d pages past, %0d restarts, %0d KiB segments%s%s",
                             stuck_lane, lanes, skip_blocks, skip_page, restarts, segment_kib,
                             twice ? ", two stuck blocks" : "", no_table ? ", no table" : ""));

    // first generation, three durable stripes at block 0
    start_log(lanes, segment_kib, 0, epoch);
    for (int i = 0; i < 3; i++) begin
      durable_append(stripe_len(), append, barrier);
      fw.wait_cmd(barrier, 200_000);
      if (barrier.cpl.status != StsOk)
        rfdr_log::error($sformatf("%s in the first generation completes %s", barrier.describe(),
                                  rfdr_status_name(barrier.cpl.status)), "fault_stuck:setup");
    end
    prev_expected = append.lsn;
    fw.wait_all();
    fw.wait_quiesced();

    // the stuck block at 16 takes the last entry with its first fail, and one at 32 finds none
    env.lanes[stuck_lane].program_fails_at[env.lanes[stuck_lane].key(last_spare, 0)] = 1'b1;
    pass_stuck_block(GenerationBlocks, 2, 1'b0, reached);
    if (!reached) return;
    live_block = 2 * GenerationBlocks;
    if (twice) begin
      pass_stuck_block(live_block, 1, 1'b1, reached);
      if (!reached) return;
      live_block += GenerationBlocks;
    end
    save_bbt();
    check_table();

    // the generation behind the HEAD write: four records, durable after the third and fourth
    open_generation(live_block, "behind the HEAD write", 1'b1, reached);
    if (!reached) return;
    for (int i = 0; i < 4; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), stripe_len(), append);
      if (i >= 2) begin
        fw.fdr_barrier(1'b1, barrier);
        last_barriers.push_back(barrier);
      end
    end
    foreach (last_barriers[i]) begin
      fw.wait_cmd(last_barriers[i], 200_000);
      if (last_barriers[i].cpl.status != StsOk)
        rfdr_log::error($sformatf("%s in the generation at %0d completes %s",
                                  last_barriers[i].describe(), live_block,
                                  rfdr_status_name(last_barriers[i].cpl.status)),
                        "fault_stuck:logged");
    end
    fw.wait_all();
    fw.wait_quiesced();
    if (!no_table) save_bbt();

    // power cut, the table as the block left it or none, and a scan from the checkpoint
    env.idle(rng.range(0, 2000));
    env.power_cut(rng.range(2, 50));
    after_cut();
    if (!no_table) restore_bbt();
    fw.fdr_scan(1'b0, scan);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done) return;
    if (scan.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("scan completes %s", rfdr_status_name(scan.cpl.status)),
                      "fault_stuck:scan");
      return;
    end
    sb.check_scan(scan, 0, 1'b0, env.cqmon.scan_writes);
    check_scan_result(scan, live_block);
  endtask
endclass

// A power cut during the first program of a new generation at block 16, behind a generation that
// ended cleanly at block 0. The torn page at 16/0 is lost after its spare probes and page 0 of
// block 32 is erased, so the log ends where the first generation ended: every record of that
// generation recovered, no gap listed and the end at its first erased stripe.
class rfdr_test_fault_stuck_torn extends rfdr_fault_test;
  localparam int unsigned CutCycles = 200_000;

  int unsigned capacity;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_000_000;
  endfunction

  function int unsigned stripe_len();
    return rng.range(capacity / 2, capacity - 4 * RecOverhead - 64);
  endfunction

  // every active lane programming page 0 of block
  function bit all_programming(block_t block);
    for (int unsigned l = 0; l < lanes; l++)
      if (!env.lanes[l].program_active || env.lanes[l].program_block != block ||
          env.lanes[l].program_page != 0)
        return 1'b0;
    return 1'b1;
  endfunction

  virtual task run();
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_cmd mode;
    rfdr_cmd scan;
    block_t placed;
    epoch_t epoch;
    lsn_t last_lsn;
    int unsigned records;
    int unsigned end_page;
    int unsigned segment_kib;
    longint unsigned start;
    logic [31:0] word[8];
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    segment_kib = rng.percent(50) ? 256 : 512;
    epoch = epoch_t'(rng.range(1, 200));
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    fw.init();

    // first generation, durable stripes at block 0
    start_log(lanes, segment_kib, 0, epoch);
    records = rng.range(2, 5);
    for (int unsigned i = 0; i < records; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), stripe_len(), append);
      fw.fdr_barrier(1'b1, barrier);
      fw.wait_cmd(barrier, 200_000);
      if (barrier.cpl.status != StsOk)
        rfdr_log::error($sformatf("%s in the first generation completes %s", barrier.describe(),
                                  rfdr_status_name(barrier.cpl.status)), "fault_stuck:setup");
    end
    last_lsn = append.lsn;
    fw.wait_all();
    fw.wait_quiesced();
    end_page = 0;
    while (end_page < RfdrDefaultCfg.PagesPerBlock && env.lanes[0].programmed(0, end_page))
      end_page++;

    // the next generation and its first program, cut while every lane writes it
    fw.fdr_mode(lanes, segment_kib, 0, epoch + 1, mode);
    fw.wait_cmd(mode, 400_000);
    if (!mode.done) return;
    if (mode.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("the mode command completes %s", rfdr_status_name(mode.cpl.status)),
                      "fault_stuck:setup");
      return;
    end
    if (!model.generation_start(model.model.current, placed) || placed != GenerationBlocks) begin
      rfdr_log::error($sformatf("scenario not reached: the model places the second generation at block %0d",
                                placed));
      return;
    end
    apb.check(RegHead, {16'd0, 16'(GenerationBlocks)}, 32'h00FF_FFFF,
              "HEAD after the second mode command");
    for (int unsigned l = 0; l < lanes; l++) env.lanes[l].tear_keep_bytes = rng.range(0, 2048);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(100, 2000), append);
    fw.fdr_barrier(1'b1, barrier);
    start = rfdr_log::now();
    while (!all_programming(GenerationBlocks) && rfdr_log::now() - start < CutCycles && fw.up)
      @(posedge env.sys.clk_i);
    if (!all_programming(GenerationBlocks)) begin
      rfdr_log::error($sformatf("scenario not reached: the %0d lanes never program %0d/0 together",
                                lanes, GenerationBlocks));
      return;
    end
    env.idle(rng.range(0, 300));
    env.power_cut(rng.range(2, 50));
    for (int unsigned l = 0; l < lanes; l++)
      if (env.lanes[l].programmed_at.exists(env.lanes[l].key(GenerationBlocks, 0)))
        rfdr_log::error($sformatf("scenario not reached: lane %0d finished its program of %0d/0 before the cut",
                                  l, GenerationBlocks));

    after_cut();
    fw.fdr_scan(1'b0, scan);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done) return;
    if (scan.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("scan completes %s", rfdr_status_name(scan.cpl.status)),
                      "fault_stuck:scan");
      return;
    end
    sb.check_scan(scan, 0, 1'b0, env.cqmon.scan_writes);

    // the result of a scan with no torn page behind the generation
    for (int i = 0; i < 8; i++) word[i] = env.mem.read32(scan.desc.w3 + 4 * i);
    if (word[1] != last_lsn || word[2] != last_lsn || word[3] != records ||
        word[7][17:16] != 2'b11)
      rfdr_log::error($sformatf("scan: tail 0x%08x last 0x%08x, %0d records, flags 0x%0x, expected 0x%08x 0x%08x, %0d records, flags 0x3",
                                word[1], word[2], word[3], word[7][17:16], last_lsn, last_lsn,
                                records), "fault_stuck:torn");
    if (word[5] != 0)
      rfdr_log::error($sformatf("scan: %0d gaps and %0d entries past the torn page at %0d/0, expected none",
                                word[5][15:0], word[5][31:16], GenerationBlocks), "fault_stuck:torn");
    if (word[6][23:0] != {8'(end_page), 16'd0} || word[7][15:0] != epoch)
      rfdr_log::error($sformatf("scan: end of the log %0d/%0d epoch %0d, expected 0/%0d epoch %0d",
                                word[6][15:0], word[6][23:16], word[7][15:0], end_page, epoch),
                      "fault_stuck:torn");
  endtask
endclass

function automatic rfdr_test rfdr_make_fault_stuck_test(string name, rfdr_env env);
  case (name)
    "fault_stuck": begin
      rfdr_test_fault_stuck test = new(env);
      return test;
    end
    "fault_stuck_torn": begin
      rfdr_test_fault_stuck_torn test = new(env);
      return test;
    end
    default: return rfdr_make_ref_test(name, env);
  endcase
endfunction
