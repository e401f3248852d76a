// A media fault in the generation after a first one of three durable stripes, a mode command in
// the fault, four records in the generation after it, a power cut and a scan from the checkpoint.
// The fault comes from three program fails of the first stripe on one lane (+path=program), from
// a failed erase of the generation's first block with the table full, before any stripe can
// start (+path=erase), or from three program fails of the second stripe once the first is
// durable (+path=second). +transient takes the failed pages as good again after the fault.
class rfdr_test_fault_first extends rfdr_fault_test;
  localparam int unsigned FaultCycles = 400_000;

  string path;
  bit transient;
  int unsigned capacity;
  int unsigned fail_lane;
  page_t fail_page;
  epoch_t first_epoch;
  block_t gen_block;
  block_t restart_block;
  lsn_t prev_expected;
  lsn_t resume_lsn;
  rfdr_cmd fault_barrier;
  rfdr_cmd last_barriers[$];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_000_000;
    if (!$value$plusargs("path=%s", path)) path = "program";
    transient = $test$plusargs("transient");
  endfunction

  function int unsigned stripe_len();
    return rng.range(capacity / 2, capacity - 4 * RecOverhead - 64);
  endfunction

  // entries for log blocks the test never reaches, so that no entry is left on the lane
  task fill_bbt();
    int unsigned last_log;
    last_log = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;
    for (int unsigned e = 0; e < RfdrDefaultCfg.BbtEntries; e++)
      load_bbt_entry(fail_lane, e, 16'(last_log - e), 8'd0, 16'(first_spare + e));
  endtask

  task arm_program(page_t page);
    fail_page = page;
    env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(gen_block, page)] = 1'b1;
    env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(first_spare, page)] = 1'b1;
    env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(first_spare + 1, page)] = 1'b1;
    rfdr_log::info($sformatf("program fails at %0d/%0d and at page %0d of spares %0d and %0d on lane %0d of %0d",
                             gen_block, page, page, first_spare, first_spare + 1, fail_lane,
                             lanes));
  endtask

  // the third program fail of the unit, in the failed stripe of the generation at gen_block
  task wait_program_fault(output bit reached);
    longint unsigned start;
    rfdr_failed_program failure;
    rfdr_ref_trailer t;
    reached = 1'b0;
    start = rfdr_log::now();
    while (env.lanes[fail_lane].failed.size() < 3 && rfdr_log::now() - start < FaultCycles && fw.up)
      env.idle(20);
    if (env.lanes[fail_lane].failed.size() != 3) begin
      rfdr_log::error($sformatf("scenario not reached: %0d of 3 program fails on lane %0d",
                                env.lanes[fail_lane].failed.size(), fail_lane));
      return;
    end
    failure = env.lanes[fail_lane].failed[2];
    t = trailer_of(failure.data);
    rfdr_log::info($sformatf("third program fail at %0d/%0d reported at cycle %0d: %s",
                             failure.block, failure.page, failure.reported, t.describe()));
    if (t.epoch != first_epoch + 1 || t.block != gen_block || t.page != fail_page ||
        t.gen_start != (fail_page == 0)) begin
      rfdr_log::error($sformatf("scenario not reached: the failed unit is not stripe %0d/%0d of the generation of epoch %0d (%s)",
                                gen_block, fail_page, first_epoch + 1, t.describe()));
      return;
    end
    reached = 1'b1;
  endtask

  task wait_erase_fault(output bit reached);
    longint unsigned start;
    block_t block;
    reached = 1'b0;
    block = gen_block;
    start = rfdr_log::now();
    while (!env.lanes[fail_lane].erase_failed_at.exists(block) &&
           rfdr_log::now() - start < FaultCycles && fw.up)
      env.idle(20);
    if (!env.lanes[fail_lane].erase_failed_at.exists(block)) begin
      rfdr_log::error($sformatf("scenario not reached: no erase of block %0d failed on lane %0d",
                                block, fail_lane));
      return;
    end
    rfdr_log::info($sformatf("erase of block %0d failed on lane %0d at cycle %0d", block,
                             fail_lane, env.lanes[fail_lane].erase_failed_at[block]));
    reached = 1'b1;
  endtask

  // the generation after the fault, as the scan finds it
  function void check_prediction(block_t start_block);
    rfdr_ref_scan_result predicted;
    bit found;
    bit dropped;
    predicted = model.last_prediction;
    if (predicted == null) begin
      rfdr_log::error("no scan prediction", "fault_first:scan");
      return;
    end
    found = 1'b0;
    foreach (predicted.stripes[i]) begin
      rfdr_ref_trailer t;
      t = predicted.stripes[i].head;
      if (predicted.stripes[i].block != start_block || predicted.stripes[i].page != 0 ||
          !t.gen_start || t.epoch != first_epoch + 2)
        continue;
      found = 1'b1;
      rfdr_log::info($sformatf("generation after the fault at %0d/0: previous last LSN 0x%08x, first LSN 0x%08x",
                               start_block, t.prev_last_lsn, t.first_lsn));
      if (t.prev_last_lsn != prev_expected)
        rfdr_log::error($sformatf("the generation after the fault names 0x%08x, the last LSN programmed in full is 0x%08x",
                                  t.prev_last_lsn, prev_expected), "fault_first:scan");
    end
    if (!found) begin
      rfdr_log::error($sformatf("the scan does not reach the generation after the fault at %0d/0: %s",
                                start_block, predicted.summary()), "fault_first:scan");
      return;
    end
    if (prev_expected + 1 != resume_lsn) begin
      dropped = 1'b0;
      foreach (predicted.entries[e])
        if (predicted.entries[e].cause == CauseFaultDrop && predicted.entries[e].closed &&
            predicted.entries[e].first_lsn == prev_expected + 1 &&
            predicted.entries[e].last_lsn == resume_lsn - 1)
          dropped = 1'b1;
      if (!dropped)
        rfdr_log::error($sformatf("no closed dropped-at-media-fault entry 0x%08x..0x%08x: %s",
                                  prev_expected + 1, resume_lsn - 1, predicted.summary()),
                        "fault_first:scan");
    end
    if (!predicted.any || predicted.last_lsn != last_barriers[1].cover_lsn)
      rfdr_log::error($sformatf("the scan recovers up to 0x%08x, the last durable LSN is 0x%08x: %s",
                                predicted.last_lsn, last_barriers[1].cover_lsn,
                                predicted.summary()), "fault_first:scan");
  endfunction

  virtual task run();
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_cmd mode;
    rfdr_cmd scan;
    bit reached;
    bit unstarted;
    logic [31:0] value;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    fail_lane = rng.range(0, lanes - 1);
    first_epoch = epoch_t'(rng.range(1, 200));
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    fw.init();

    // first generation, three durable stripes at block 0
    start_log(lanes, 256, 0, first_epoch);
    for (int i = 0; i < 3; i++) begin
      durable_append(stripe_len(), append, barrier);
      fw.wait_cmd(barrier, 200_000);
      if (barrier.cpl.status != StsOk)
        rfdr_log::error($sformatf("%s in the first generation completes %s", barrier.describe(),
                                  rfdr_status_name(barrier.cpl.status)), "fault_first:setup");
    end
    prev_expected = append.lsn;
    fw.wait_quiesced();
    if (path == "erase") fill_bbt();

    // the generation that meets the fault
    if (path == "erase") env.lanes[fail_lane].erase_fails_at[GenerationBlocks] = 1'b1;
    fw.fdr_mode(lanes, 256, 0, first_epoch + 1, mode);
    fw.wait_cmd(mode, 200_000);
    if (!mode.done) return;
    if (!model.generation_start(model.model.current, gen_block) || gen_block != GenerationBlocks) begin
      rfdr_log::error($sformatf("scenario not reached: the model places the second generation at block %0d",
                                gen_block));
      return;
    end
    expect_head(gen_block, 0, "after the second mode command", "fault_first:head");
    if (path == "program") arm_program(0);
    if (path == "second") begin
      durable_append(rng.range(100, 2000), append, barrier);
      fw.wait_cmd(barrier, 200_000);
      if (barrier.cpl.status != StsOk)
        rfdr_log::error($sformatf("%s of the first stripe completes %s", barrier.describe(),
                                  rfdr_status_name(barrier.cpl.status)), "fault_first:setup");
      prev_expected = append.lsn;
      arm_program(1);
    end
    sb.fault_window = 1'b1;
    model.open_fault_window();
    durable_append(rng.range(100, 2000), append, fault_barrier);
    if (path == "erase") wait_erase_fault(reached);
    else wait_program_fault(reached);
    if (!reached) return;
    wait_status(StatusMediaFault, 100_000, reached);
    if (!reached) begin
      rfdr_log::error("no media fault");
      return;
    end
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    if (fault_barrier.cpl.status != StsMediaError)
      rfdr_log::error($sformatf("%s behind the fault completes %s, expected MEDIA_ERROR",
                                fault_barrier.describe(), rfdr_status_name(fault_barrier.cpl.status)),
                      "fault_first:barrier");
    apb.check(RegStatus, (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced),
              (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced), "STATUS in media fault");
    apb.read(RegNextLsn, value);
    if (value != resume_lsn)
      rfdr_log::error($sformatf("NEXT_LSN 0x%08x after the fault, the completions give 0x%08x",
                                value, resume_lsn));

    // HEAD in the fault: back at the first block, or past the stripe that failed
    unstarted = model.head_in_fault(restart_block);
    if (unstarted != (path != "second")) begin
      rfdr_log::error($sformatf("scenario not reached: the model takes the fault as %s any stripe was programmed on every lane",
                                unstarted ? "before" : "after"));
      return;
    end
    if (unstarted) begin
      if (restart_block != gen_block)
        rfdr_log::error($sformatf("the model sends the head back to block %0d, the generation started at %0d",
                                  restart_block, gen_block), "fault_first:head");
      expect_head(restart_block, 0, "in media fault", "fault_first:head");
    end else begin
      expect_head(gen_block, fail_page + 1, "in media fault", "fault_first:head");
    end
    if (transient) env.lanes[fail_lane].program_fails_at.delete();
    env.lanes[fail_lane].erase_fails_at.delete();
    save_bbt();

    // a mode command in the fault, and its generation
    fw.fdr_mode(lanes, 256, 0, first_epoch + 2, mode);
    fw.wait_cmd(mode, 200_000);
    if (mode.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("the mode command in media fault completes %s",
                                rfdr_status_name(mode.cpl.status)), "fault_first:mode");
      return;
    end
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT after the mode command");
    sb.resumed_after_fault(resume_lsn);
    if (!model.generation_start(model.model.current, restart_block)) begin
      rfdr_log::error("the model does not place the generation after the fault", "fault_first:head");
      return;
    end
    if (unstarted != (restart_block == gen_block))
      rfdr_log::error($sformatf("the model places the generation after the fault at block %0d, the faulted one is at %0d",
                                restart_block, gen_block), "fault_first:head");
    expect_head(restart_block, 0, "after the mode command in media fault", "fault_first:head");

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
      if (last_barriers[i].cpl.status != StsOk)
        rfdr_log::error($sformatf("%s after the fault completes %s", last_barriers[i].describe(),
                                  rfdr_status_name(last_barriers[i].cpl.status)),
                        "fault_first:barrier");
    end
    fw.wait_all();
    fw.wait_quiesced();
    save_bbt();

    // power cut, the table as the block left it, and a scan from the checkpoint
    env.idle(rng.range(0, 2000));
    env.power_cut(rng.range(2, 50));
    after_cut();
    restore_bbt();
    fw.fdr_scan(1'b0, scan);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done) return;
    if (scan.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("scan completes %s", rfdr_status_name(scan.cpl.status)),
                      "fault_first:scan");
      return;
    end
    sb.check_scan(scan, 0, 1'b0, env.cqmon.scan_writes);
    check_prediction(restart_block);
    if (!scan.cpl.w3[17] || scan.cpl.w2 != last_barriers[1].cover_lsn)
      rfdr_log::error($sformatf("the scan from the checkpoint recovers up to 0x%08x (flag %0d), the last durable LSN is 0x%08x",
                                scan.cpl.w2, scan.cpl.w3[17], last_barriers[1].cover_lsn),
                      "fault_first:scan");
  endtask
endclass

function automatic rfdr_test rfdr_make_fault_first_test(string name, rfdr_env env);
  case (name)
    "fault_first": begin
      rfdr_test_fault_first test = new(env);
      return test;
    end
    default: return rfdr_make_scan_reach_test(name, env);
  endcase
endfunction
