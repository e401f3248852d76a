// Generations that start where Redo scan has to pass over page 0 of failed generation starts, and
// spares that a probe reads as lost although the block took them for a later block.
class rfdr_scan_reach_test extends rfdr_fault_test;
  localparam int unsigned FaultCycles = 400_000;

  int unsigned capacity;
  int unsigned fail_lane;
  epoch_t first_epoch;
  lsn_t resume_lsn;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
  endfunction

  function int unsigned stripe_len();
    return rng.range(capacity / 2, capacity - 4 * RecOverhead - 64);
  endfunction

  // page 0 of the next multiple of 16 blocks, in ring order
  function block_t next_start(block_t block);
    int unsigned next;
    next = (block / GenerationBlocks + 1) * GenerationBlocks;
    if (next >= first_spare) next = 0;
    return block_t'(next);
  endfunction

  // A HEAD write in media fault meets a table that is not at rest while an erase on another
  // lane still runs, and firmware writes it again.
  task write_head(block_t block, page_t page);
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    slverr = 1'b1;
    for (int tries = 0; tries < 20 && slverr; tries++) begin
      apb.access(1'b1, RegHead, {8'd0, page, block}, unused, slverr, dropped);
      if (slverr) env.idle(2000);
    end
    if (slverr) begin
      rfdr_log::error($sformatf("HEAD write of %0d/%0d refused 20 times", block, page),
                      "scan_reach:setup");
      return;
    end
    expect_head(block, page, "after the write", "scan_reach:head");
    model.set_head(block, page);
    model.model.end_generation();
    sb.end_generation();
  endtask

  task submit_checkpoint(block_t block, epoch_t epoch);
    logic [31:0] irq;
    apb.write(RegIrqStatus, 32'h1 << IrqCkptRefused);
    apb.write(RegCkptLsn, 32'd0);
    apb.write(RegCkptEpoch, {16'd0, epoch});
    apb.write(RegCkptBlock, {16'd0, block});
    env.idle(4);
    apb.read(RegIrqStatus, irq);
    if (irq[IrqCkptRefused]) begin
      rfdr_log::error($sformatf("checkpoint at block %0d refused", block), "scan_reach:setup");
      return;
    end
    model.set_checkpoint(block, epoch);
  endtask

  // entries for log blocks the test never reaches, so that no entry is left on the lane
  task fill_bbt();
    for (int unsigned e = 0; e < RfdrDefaultCfg.BbtEntries; e++)
      load_bbt_entry(fail_lane, e, 16'(100 + e), 8'd0, 16'(first_spare + e));
  endtask
endclass

// A first generation at +start (0, or 208 so that the search crosses the ring end), then +stuck
// generations in a row (1 or 2) whose first stripe faults on one lane with the table full, by a
// program fail at page 0 (+path=program) or an erase fail of the first block (+path=erase).
// Firmware writes HEAD to page 0 of the next multiple of 16 blocks after each, the last
// generation takes four records, and a scan from the first generation after a power cut must
// recover every one acknowledged.
class rfdr_test_scan_reach_stuck extends rfdr_scan_reach_test;
  string path;
  int unsigned stuck;
  block_t start_block;
  epoch_t start_epoch;
  block_t gen_block;
  lsn_t prev_expected;
  rfdr_cmd last_barriers[$];

  function new(rfdr_env env);
    int unsigned value;
    super.new(env);
    if (!$value$plusargs("path=%s", path)) path = "program";
    if (!$value$plusargs("stuck=%d", stuck)) stuck = 1;
    if (!$value$plusargs("start=%d", value)) value = 0;
    start_block = block_t'(value);
  endfunction

  // the fault of the generation at gen_block, before any stripe of it is programmed
  task fault_at(bit in_fault, output bit reached);
    rfdr_cmd mode;
    rfdr_cmd append;
    rfdr_cmd barrier;
    block_t placed;
    int unsigned failed_before;
    longint unsigned start;
    reached = 1'b0;
    if (path == "erase") env.lanes[fail_lane].erase_fails_at[gen_block] = 1'b1;
    else env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(gen_block, 0)] = 1'b1;
    failed_before = env.lanes[fail_lane].failed.size();
    rfdr_log::info($sformatf("%s fail at block %0d on lane %0d of %0d, the table full", path,
                             gen_block, fail_lane, lanes));

    fw.fdr_mode(lanes, 256, 0, first_epoch + 1, mode);
    fw.wait_cmd(mode, 200_000);
    if (!mode.done) return;
    if (mode.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("the mode command ahead of block %0d completes %s", gen_block,
                                rfdr_status_name(mode.cpl.status)), "scan_reach:mode");
      return;
    end
    if (in_fault) sb.resumed_after_fault(resume_lsn);
    if (!model.generation_start(model.model.current, placed) || placed != gen_block) begin
      rfdr_log::error($sformatf("scenario not reached: the model places the generation at block %0d, not %0d",
                                placed, gen_block));
      return;
    end
    expect_head(gen_block, 0, "after the mode command", "scan_reach:head");
    first_epoch++;

    sb.fault_window = 1'b1;
    model.open_fault_window();
    durable_append(rng.range(100, 2000), append, barrier);
    start = rfdr_log::now();
    while (rfdr_log::now() - start < FaultCycles && fw.up &&
           (path == "erase" ? !env.lanes[fail_lane].erase_failed_at.exists(gen_block) :
                              env.lanes[fail_lane].failed.size() == failed_before))
      env.idle(20);
    if (path == "erase" ? !env.lanes[fail_lane].erase_failed_at.exists(gen_block) :
                          env.lanes[fail_lane].failed.size() == failed_before) begin
      rfdr_log::error($sformatf("scenario not reached: no %s fail at block %0d on lane %0d", path,
                                gen_block, fail_lane));
      return;
    end
    wait_status(StatusMediaFault, 100_000, reached);
    if (!reached) begin
      rfdr_log::error($sformatf("no media fault after the %s fail at block %0d", path, gen_block),
                      "scan_reach:fault");
      return;
    end
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    if (barrier.cpl.status != StsMediaError)
      rfdr_log::error($sformatf("%s behind the fault completes %s, expected MEDIA_ERROR",
                                barrier.describe(), rfdr_status_name(barrier.cpl.status)),
                      "scan_reach:fault");
    if (!model.head_in_fault(placed) || placed != gen_block) begin
      rfdr_log::error($sformatf("scenario not reached: the model does not send the head back to block %0d",
                                gen_block));
      reached = 1'b0;
      return;
    end
    expect_head(gen_block, 0, "in media fault", "scan_reach:head");
  endtask

  virtual task run();
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_cmd mode;
    rfdr_cmd scan;
    block_t placed;
    bit reached;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    fail_lane = $test$plusargs("other_lane") ? lanes - 1 : 0;
    first_epoch = epoch_t'(rng.range(1, 200));
    start_epoch = first_epoch;
    fw.sq_log2 = 6;
    fw.init();

    // first generation, three durable stripes at the start block
    if (start_block != 0) begin
      fw.wait_quiesced();
      write_head(start_block, 0);
      submit_checkpoint(start_block, first_epoch);
    end
    model.set_walk_start(start_block, 0, first_epoch);
    start_log(lanes, 256, 0, first_epoch);
    for (int i = 0; i < 3; i++) begin
      durable_append(stripe_len(), append, barrier);
      fw.wait_cmd(barrier, 200_000);
      if (barrier.cpl.status != StsOk)
        rfdr_log::error($sformatf("%s in the first generation completes %s", barrier.describe(),
                                  rfdr_status_name(barrier.cpl.status)), "scan_reach:setup");
    end
    prev_expected = append.lsn;
    fw.wait_quiesced();
    fill_bbt();
    save_bbt();

    // generations that fault on their first stripe, HEAD moved on after each
    gen_block = start_block;
    for (int unsigned k = 0; k < stuck; k++) begin
      gen_block = next_start(gen_block);
      if (k > 0) write_head(gen_block, 0);
      fault_at(k > 0, reached);
      if (!reached) return;
    end

    // the generation behind the last HEAD write
    gen_block = next_start(gen_block);
    write_head(gen_block, 0);
    fw.fdr_mode(lanes, 256, 0, first_epoch + 1, mode);
    fw.wait_cmd(mode, 200_000);
    if (!mode.done) return;
    if (mode.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("the mode command behind the HEAD write completes %s",
                                rfdr_status_name(mode.cpl.status)), "scan_reach:mode");
      return;
    end
    sb.resumed_after_fault(resume_lsn);
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault,
              "STATUS.MEDIA_FAULT after the mode command behind the HEAD write");
    if (!model.generation_start(model.model.current, placed) || placed != gen_block) begin
      rfdr_log::error($sformatf("scenario not reached: the model places the last generation at block %0d, not %0d",
                                placed, gen_block));
      return;
    end
    expect_head(gen_block, 0, "after the mode command behind the HEAD write", "scan_reach:head");

    // four records, durable after the third and the fourth
    for (int i = 0; i < 4; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), stripe_len(), append);
      if (i >= 2) begin
        fw.fdr_barrier(1'b1, barrier);
        last_barriers.push_back(barrier);
      end
    end
    foreach (last_barriers[i]) begin
      fw.wait_cmd(last_barriers[i], 200_000);
      if (last_barriers[i].cpl.status != StsOk) begin
        rfdr_log::error($sformatf("%s in the last generation completes %s",
                                  last_barriers[i].describe(),
                                  rfdr_status_name(last_barriers[i].cpl.status)),
                        "scan_reach:setup");
        return;
      end
    end
    fw.wait_all();
    fw.wait_quiesced();

    // power cut, the saved table, and a scan from the first generation
    env.idle(rng.range(0, 2000));
    env.power_cut(rng.range(2, 50));
    after_cut();
    restore_bbt();
    scan_at(scan, 1'b1, start_block, 0, start_epoch);
    if (!scan.done) return;
    if (scan.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("scan completes %s", rfdr_status_name(scan.cpl.status)),
                      "scan_reach:stuck");
      return;
    end
    sb.check_scan(scan, 0, 1'b0, env.cqmon.scan_writes);
    rfdr_log::info($sformatf("scan from %0d/0: last LSN 0x%08x (flag %0d), the last durable LSN 0x%08x at block %0d",
                             start_block, scan.cpl.w2, scan.cpl.w3[17],
                             last_barriers[1].cover_lsn, gen_block));
    if (!scan.cpl.w3[17] || scan.cpl.w2 != last_barriers[1].cover_lsn) begin
      if (model.last_prediction != null)
        rfdr_log::info({"reference scanner: ", model.last_prediction.summary()});
      rfdr_log::error($sformatf("the scan from block %0d past %0d failed generation starts recovers up to 0x%08x (flag %0d), the last durable LSN is 0x%08x",
                                start_block, stuck, scan.cpl.w2, scan.cpl.w3[17],
                                last_barriers[1].cover_lsn), "scan_reach:stuck");
    end
  endtask
endclass

// Block 1 of one lane is remapped whole to spare 240 when its erase ahead of the log fails, and
// block 0 moves from page P to spare 241 after a program fail. The unit of block 1 at page P in
// spare 240 then fails too and block 1 moves on to spare 242 (+path=program), or the power cut
// tears it (+path=torn). No table is loaded before the scan, as after a power cut before firmware
// saved it. A probe of block 0 at page P reads spare 240 there and finds a lost unit, although
// the block took 240 for block 1, and every record acknowledged before the cut must come back.
class rfdr_test_scan_reach_later_spare extends rfdr_scan_reach_test;
  localparam int unsigned FailPage = 4;

  string path;
  int unsigned appended;

  function new(rfdr_env env);
    super.new(env);
    if (!$value$plusargs("path=%s", path)) path = "program";
  endfunction

  task check_table(output bit reached);
    int unsigned blocks[3];
    int unsigned pages[3];
    int unsigned spares[3];
    int unsigned expected;
    int unsigned found;
    blocks = '{1, 0, 1};
    pages = '{0, FailPage, FailPage};
    spares = '{first_spare, first_spare + 1, first_spare + 2};
    expected = path == "torn" ? 2 : 3;
    save_bbt();
    reached = 1'b1;
    found = 0;
    foreach (saved[i]) begin
      int unsigned e;
      if (saved[i].lane != fail_lane) continue;
      e = saved[i].entry;
      found++;
      if (e >= expected || saved[i].logical[15:0] != blocks[e] ||
          saved[i].logical[23:16] != pages[e] || saved[i].spare != spares[e]) begin
        rfdr_log::error($sformatf("scenario not reached: bbt lane %0d entry %0d holds block %0d page %0d spare %0d",
                                  fail_lane, e, saved[i].logical[15:0], saved[i].logical[23:16],
                                  saved[i].spare));
        reached = 1'b0;
      end
    end
    if (found != expected) begin
      rfdr_log::error($sformatf("scenario not reached: %0d valid bbt entries on lane %0d, expected %0d",
                                found, fail_lane, expected));
      reached = 1'b0;
    end
  endtask

  function bit tearing();
    return env.lanes[fail_lane].program_active &&
        env.lanes[fail_lane].program_block == first_spare &&
        env.lanes[fail_lane].program_page == FailPage;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    logic [31:0] records;
    logic [31:0] word5;
    logic [31:0] word6;
    longint unsigned start;
    bit reached;
    bit cut;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    fail_lane = $test$plusargs("other_lane") ? lanes - 1 : 0;
    fw.init();
    env.lanes[fail_lane].erase_fails_at[1] = 1'b1;
    env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(0, FailPage)] = 1'b1;
    if (path == "torn") env.lanes[fail_lane].tear_keep_bytes = 0;
    else env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(first_spare, FailPage)] = 1'b1;
    rfdr_log::info($sformatf("lane %0d of %0d: erase of block 1 fails, block 0 to spare %0d from page %0d, block 1 at page %0d in spare %0d %s",
                             fail_lane, lanes, first_spare + 1, FailPage, FailPage, first_spare,
                             path == "torn" ? "torn by the power cut" : "fails"));
    start_log(lanes);

    // the erase ahead of the log fails before block 0 reaches the failing page
    appended = 0;
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
    appended++;
    fw.fdr_barrier(1'b1, cmd);
    fw.wait_cmd(cmd);
    start = rfdr_log::now();
    while (!env.lanes[fail_lane].erase_failed_at.exists(1) && rfdr_log::now() - start < 200_000)
      env.idle(50);
    if (!env.lanes[fail_lane].erase_failed_at.exists(1) ||
        env.lanes[fail_lane].failed.size() != 0) begin
      rfdr_log::error($sformatf("scenario not reached: erase of block 1 failed %0d, %0d program fails before it",
                                env.lanes[fail_lane].erase_failed_at.exists(1),
                                env.lanes[fail_lane].failed.size()));
      return;
    end

    // two records and a durable barrier a stripe, into block 1 past the failing page
    cut = 1'b0;
    fork
      begin
        while (fw.up && !cut &&
               env.lanes[fail_lane].programs < RfdrDefaultCfg.PagesPerBlock + FailPage + 8) begin
          fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
          fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
          appended += 2;
          fw.fdr_barrier(1'b1, cmd);
          fw.wait_cmd(cmd);
          if (fw.up && !cut && cmd.cpl.status != StsOk) begin
            rfdr_log::error($sformatf("scenario not reached: a durable barrier completes %s",
                                      rfdr_status_name(cmd.cpl.status)));
            break;
          end
        end
      end
      if (path == "torn") begin
        // the table as it stands, one stripe ahead of the unit the cut tears
        start = rfdr_log::now();
        while (env.lanes[fail_lane].programs < RfdrDefaultCfg.PagesPerBlock + FailPage &&
               rfdr_log::now() - start < 1_500_000)
          env.idle(20);
        check_table(reached);
        while (!tearing() && rfdr_log::now() - start < 1_500_000) @(posedge env.sys.clk_i);
        if (tearing()) begin
          cut = 1'b1;
          env.power_cut(rng.range(2, 50));
        end else begin
          rfdr_log::error("scenario not reached: block 1 never programs its failing page in the spare");
        end
      end
    join
    if (path == "torn") begin
      if (!cut || !reached) return;
      after_cut();
    end else begin
      flush();
      check_table(reached);
      if (!reached) return;
      restart();
    end

    // No table, scan from the checkpoint. The stored-image walk cannot place unsaved remaps,
    // so only the scan as read is checked against the reference scanner.
    model.media_unchecked = 1'b1;
    scan_check(scan, 1'b0);
    if (!scan.done) return;
    predicted = model.last_prediction;
    records = env.mem.read32(scan.desc.w3 + 12);
    word5 = env.mem.read32(scan.desc.w3 + 20);
    word6 = env.mem.read32(scan.desc.w3 + 24);
    rfdr_log::info($sformatf("scan: %0d records, %0d gaps, end %0d/%0d; reference scanner: %s",
                             records, word5[15:0], word6[15:0], word6[23:16],
                             predicted == null ? "no prediction" : predicted.summary()));
    if (word6[15:0] < 1 || (word6[15:0] == 1 && word6[23:16] < FailPage)) begin
      rfdr_show_gaps(env.mem, scan, "spare of a later block read as lost");
      rfdr_log::error($sformatf("the scan ends at %0d/%0d, ahead of block 1 page %0d that spare %0d holds",
                                word6[15:0], word6[23:16], FailPage, first_spare),
                      "scan_reach:later_spare");
    end
  endtask
endclass

// A generation of 16-block segments erases blocks 16 to 31 ahead of the log from its start, and a
// power cut tears the erase of block 16 on one lane, so that page 0 there holds a lost unit. The
// search at the end of the generation passes over it, finds nothing at block 32 and must end the
// log at the end of the generation with no gap for the pages read past it.
class rfdr_test_scan_reach_torn_erase extends rfdr_scan_reach_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_000_000;
  endfunction

  function bit erasing();
    return env.lanes[fail_lane].erase_active && env.lanes[fail_lane].erase_block == GenerationBlocks;
  endfunction

  virtual task run();
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    logic [31:0] word6;
    longint unsigned start;
    bit cut;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    fail_lane = $test$plusargs("other_lane") ? lanes - 1 : 0;
    fw.init();
    start_log(lanes, 256 * GenerationBlocks);

    // durable stripes until the erase of block 16 runs on the lane, then the cut
    cut = 1'b0;
    fork
      begin
        while (fw.up && !cut) begin
          durable_append(stripe_len(), append, barrier);
          fw.wait_cmd(barrier, 200_000);
        end
      end
      begin
        start = rfdr_log::now();
        while (!erasing() && rfdr_log::now() - start < 1_000_000) @(posedge env.sys.clk_i);
        if (erasing()) begin
          env.idle(rng.range(10, 4000));
          if (erasing()) begin
            cut = 1'b1;
            env.power_cut(rng.range(2, 50));
          end
        end
        if (!cut) begin
          rfdr_log::error($sformatf("scenario not reached: no cut in the erase of block %0d on lane %0d",
                                    GenerationBlocks, fail_lane));
          cut = 1'b1;
        end
      end
    join
    if (env.lanes[fail_lane].tears == 0) return;
    after_cut();
    scan_check(scan, 1'b0);
    if (!scan.done || scan.cpl.status != StsOk) return;
    predicted = model.last_prediction;
    word6 = env.mem.read32(scan.desc.w3 + 24);
    rfdr_log::info($sformatf("scan end %0d/%0d; reference scanner: %s", word6[15:0], word6[23:16],
                             predicted == null ? "no prediction" : predicted.summary()));
    if (word6[15:0] != 0)
      rfdr_log::error($sformatf("the scan ends at %0d/%0d, past the generation in block 0",
                                word6[15:0], word6[23:16]), "scan_reach:torn_erase");
  endtask
endclass

function automatic rfdr_test rfdr_make_scan_reach_test(string name, rfdr_env env);
  case (name)
    "scan_reach_stuck": begin
      rfdr_test_scan_reach_stuck test = new(env);
      return test;
    end
    "scan_reach_later_spare": begin
      rfdr_test_scan_reach_later_spare test = new(env);
      return test;
    end
    "scan_reach_torn_erase": begin
      rfdr_test_scan_reach_torn_erase test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
