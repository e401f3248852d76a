// Records that wait for a generation, the mode command that opens one for them held until they
// are programmed, and program fails on one lane of that generation until its spares or its
// bad-block entries run out. The held command must then be carried out as a mode command in
// media fault: it clears the fault, drops every record sequenced before it that is not on the
// media and starts a generation of its own.
class rfdr_fault_wait_test extends rfdr_fault_test;
  localparam int unsigned AppendCycles = 5_000;

  int unsigned wait_lanes;
  int unsigned mode_lanes;
  int unsigned segment_kib;
  int unsigned fail_lane;
  int unsigned preload;
  int unsigned fails;
  int unsigned fail_page;
  bit fault;
  bit later;
  bit stuck;
  bit stuck_ckpt;
  epoch_t first_epoch;
  epoch_t mode_epoch;
  block_t wait_block;
  block_t own_block;
  int unsigned programs_at_write;

  // the last record programmed in full before the fault, as the new generation must name it
  bit prev_known;
  lsn_t prev_expected;

  lsn_t first_waiting;
  lsn_t resume_lsn;
  rfdr_cmd appends[$];
  rfdr_cmd barriers[$];
  logic [7:0] barrier_expected[$];
  rfdr_cmd last_of_first;
  rfdr_cmd mode;
  rfdr_ref_generation waiting;
  longint unsigned fault_cycle;
  longint unsigned programs_at_fault;

  // where the scan after the power cut starts, as firmware saved the checkpoint
  block_t scan_block;
  epoch_t scan_epoch;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_000_000;
    later = $test$plusargs("later");
    stuck_ckpt = $test$plusargs("stuck_ckpt");
    stuck = stuck_ckpt || $test$plusargs("stuck");
    if (!$value$plusargs("preload=%d", preload)) preload = RfdrDefaultCfg.BbtEntries;
    // each fail takes the next spare until two have failed for the unit or the table is full
    fails = RfdrDefaultCfg.BbtEntries + 1 - preload;
    if (fails > 3) fails = 3;
    if ($test$plusargs("shake")) shake();
  endfunction

  // lane timing away from the contract, within the channel rules
  function void shake();
    foreach (env.lanes[i]) begin
      env.lanes[i].jitter = 1'b1;
      env.lanes[i].read_gap_permille = 20;
      env.lanes[i].read_gap_max = 97;
      env.lanes[i].array_min = 1;
      env.lanes[i].array_max = 2 * ProgramCycles;
      env.lanes[i].status_delay_max = 600;
      env.lanes[i].program_tail_min = 1;
      env.lanes[i].program_tail_max = 2 * (ProgramCycles - UnitBeats);
      env.lanes[i].cmd_stall_pct = 30;
      env.lanes[i].wr_stall_permille = 5;
    end
  endfunction

  function int unsigned programs();
    int unsigned count;
    count = 0;
    foreach (env.lanes[i]) count += env.lanes[i].programs;
    return count;
  endfunction

  // entries for log blocks the test never reaches
  task preload_bbt();
    int unsigned last_log;
    last_log = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;
    for (int unsigned e = 0; e < preload; e++)
      load_bbt_entry(fail_lane, e, 16'(last_log - e), 8'd0, 16'(first_spare + e));
  endtask

  task wait_short(rfdr_cmd cmd, int unsigned cycles = AppendCycles);
    for (int unsigned waited = 0; !cmd.done && waited < cycles && fw.up; waited += 50)
      env.idle(50);
  endtask

  // A write the register rules refuse while the table is not at rest is written again.
  task write_again(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    for (int tries = 0; tries < 20; tries++) begin
      apb.access(1'b1, addr, value, unused, slverr, dropped);
      if (!slverr) return;
      env.idle(2000);
    end
    rfdr_log::error($sformatf("%s of 0x%08x refused 20 times on a quiesced log", what, value),
                    "fault_wait:setup");
  endtask

  // HEAD written back as read, which ends the running generation
  task end_by_head();
    logic [31:0] head;
    apb.read(RegHead, head);
    write_again(RegHead, {8'd0, head[23:0]}, "HEAD write");
    apb.check(RegHead, {8'd0, head[23:0]}, 32'h00FF_FFFF, "HEAD after the write");
    model.set_head(head[15:0], head[23:16]);
    model.model.end_generation();
    sb.end_generation();
    model.log_check.boundary(head[15:0], head[23:16], wait_block);
    rfdr_log::info($sformatf("HEAD %0d/%0d written back at %0d lanes", head[15:0], head[23:16],
                             wait_lanes));
  endtask

  function void expect_barrier(rfdr_cmd cmd, logic [7:0] status);
    barriers.push_back(cmd);
    barrier_expected.push_back(status);
  endfunction

  // Appends that are sure to be staged: the first group within half a stripe, a durable barrier
  // whose commit closes that stripe, one append within the next stripe and a durable barrier
  // behind it. A lazy barrier ahead of the first durable one needs no generation, and one behind
  // the last waits for it.
  task stage_waiting();
    rfdr_cmd cmd;
    int unsigned capacity;
    int unsigned room;
    int unsigned len;
    capacity = wait_lanes * UnitBodyBytes;
    room = capacity / 2;
    programs_at_write = programs();
    for (int i = rng.range(1, 4); i > 0; i--) begin
      len = rng.range(0, room / 3);
      if (len + RecOverhead > room) break;
      room -= len + RecOverhead;
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd, StsOk);
      appends.push_back(cmd);
      wait_short(cmd);
      if (appends.size() == 1) first_waiting = cmd.lsn;
    end
    last_of_first = cmd;
    waiting = model.model.current;
    fw.fdr_barrier(1'b0, cmd, StsOk);
    wait_short(cmd, 500);
    if (!cmd.done)
      rfdr_log::error($sformatf("%s with its cover staged and no barrier ahead has no completion",
                                cmd.describe()), "fault_wait:waiting");

    // from here on any append or barrier may meet the fault
    if (fault) begin
      sb.fault_window = 1'b1;
      model.open_fault_window();
    end
    fw.fdr_barrier(1'b1, cmd);
    expect_barrier(cmd, (fault && !later) ? StsMediaError : StsOk);
    env.idle(500);
    len = later ? rng.range(capacity / 2, capacity - 4 * RecOverhead - 64) :
                  rng.range(0, capacity / 2);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
    appends.push_back(cmd);
    wait_short(cmd);
    fw.fdr_barrier(1'b1, cmd);
    expect_barrier(cmd, fault ? StsMediaError : StsOk);
    fw.fdr_barrier(1'b0, cmd);
    expect_barrier(cmd, fault ? StsMediaError : StsOk);
    env.idle(rng.range(200, 3000));
  endtask

  // nothing is programmed, every append has completed OK and the barriers that need a
  // generation wait, so the log is not quiesced
  task check_waiting();
    logic [31:0] status;
    apb.read(RegStatus, status);
    rfdr_log::info($sformatf("%0d appends and %0d barriers wait for a generation at %0d lanes, STATUS 0x%08x",
                             appends.size(), barriers.size(), wait_lanes, status));
    foreach (appends[i])
      if (!appends[i].done || appends[i].cpl.status != StsOk)
        rfdr_log::error($sformatf("%s with no generation open: done %0d status %s",
                                  appends[i].describe(), appends[i].done,
                                  rfdr_status_name(appends[i].cpl.status)), "fault_wait:waiting");
    foreach (barriers[i])
      if (barriers[i].done)
        rfdr_log::error($sformatf("%s completes %s with no generation open", barriers[i].describe(),
                                  rfdr_status_name(barriers[i].cpl.status)), "fault_wait:waiting");
    if (programs() != programs_at_write)
      rfdr_log::error($sformatf("%0d units programmed with no generation open",
                                programs() - programs_at_write), "fault_wait:waiting");
    if (status[StatusQuiesced] || status[StatusMediaFault] || status[StatusLogFull])
      rfdr_log::error($sformatf("STATUS 0x%08x while records wait, expected QUIESCED, MEDIA_FAULT and LOG_FULL clear",
                                status), "fault_wait:waiting");
  endtask

  // The first program of the unit fails in the log block, and every retry in the next spare.
  // With the first stripe failing nothing of the waiting records reaches the media, and with the
  // second the first group is programmed in full.
  function void arm_fault();
    fail_page = later ? 1 : 0;
    env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(wait_block, fail_page)] = 1'b1;
    for (int unsigned i = 0; i + 1 < fails; i++)
      env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(first_spare + preload + i,
                                                                       fail_page)] = 1'b1;
    if (later) begin
      prev_known = 1'b1;
      prev_expected = last_of_first.lsn;
    end
    rfdr_log::info($sformatf("%0d program fails at %0d/%0d on lane %0d of %0d, %0d bbt entries taken",
                             fails, wait_block, fail_page, fail_lane, wait_lanes, preload));
  endfunction

  // the fault comes from the generation opened for the waiting records, while the mode
  // command is held
  task wait_fault(output bit reached);
    rfdr_failed_program failure;
    rfdr_ref_trailer t;
    longint unsigned start;
    start = rfdr_log::now();
    reached = 1'b0;
    while (env.lanes[fail_lane].failed.size() < fails && rfdr_log::now() - start < 400_000 && fw.up)
      env.idle(20);
    if (env.lanes[fail_lane].failed.size() != fails) begin
      rfdr_log::error($sformatf("scenario not reached: %0d of %0d program fails on lane %0d",
                                env.lanes[fail_lane].failed.size(), fails, fail_lane));
      return;
    end
    failure = env.lanes[fail_lane].failed[fails-1];
    fault_cycle = failure.reported;
    t = trailer_of(failure.data);
    rfdr_log::info($sformatf("last program fail at %0d/%0d reported at cycle %0d: %s, mode done %0d",
                             failure.block, failure.page, fault_cycle, t.describe(), mode.done));
    if (t.epoch != mode_epoch || t.block != wait_block || t.page != fail_page ||
        t.gen_start != (fail_page == 0) || rfdr_lsn_before(t.last_lsn, first_waiting)) begin
      rfdr_log::error($sformatf("scenario not reached: the failed unit is not of the generation opened for the waiting records (%s)",
                                t.describe()));
      return;
    end
    if (mode.done && mode.cq_cycle <= fault_cycle) begin
      rfdr_log::error($sformatf("scenario not reached: the mode command completed at cycle %0d, before the fault",
                                mode.cq_cycle));
      return;
    end
    programs_at_fault = programs();
    reached = 1'b1;
  endtask

  // the held command, decided again in media fault, starts a generation of its own, where the
  // model took the one it opened for the waiting records as the command's own
  function void split_adopted();
    rfdr_ref_append_model appends_model;
    rfdr_ref_generation own;
    appends_model = model.model;
    if (appends_model.current != waiting) return;
    waiting.closed = 1'b1;
    own = appends_model.open_generation(1'b1);
    own.prev_unknown = !appends_model.start_known(waiting);
    if (!own.prev_unknown) own.prev_last = waiting.written_last;
    appends_model.place(own);
    appends_model.current = own;
    // the model takes a fault of this generation as one before any full stripe by the units
    // launched since its placement, which came with the fault
    model.placed_at[own.index] = fault_cycle;
  endfunction

  function void check_table();
    int unsigned found;
    found = 0;
    foreach (saved[i]) begin
      int unsigned e;
      if (saved[i].lane != fail_lane || saved[i].entry < preload) continue;
      e = saved[i].entry - preload;
      found++;
      if (saved[i].logical[15:0] != wait_block || saved[i].logical[23:16] != fail_page ||
          saved[i].spare != first_spare + preload + e)
        rfdr_log::error($sformatf("bbt lane %0d entry %0d: block %0d page %0d spare %0d, expected block %0d page %0d spare %0d",
                                  fail_lane, saved[i].entry, saved[i].logical[15:0],
                                  saved[i].logical[23:16], saved[i].spare, wait_block, fail_page,
                                  first_spare + preload + e), "fault_wait:table");
    end
    if (found != fails - 1)
      rfdr_log::error($sformatf("%0d bbt entries added on lane %0d, expected %0d", found, fail_lane,
                                fails - 1), "fault_wait:table");
  endfunction

  // every completion and register after the held command has cleared the fault
  task check_after_fault();
    logic [31:0] next_lsn;
    logic [31:0] status;
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    rfdr_log::info($sformatf("mode command completes %s at cycle %0d, %0d cycles after the fault",
                             rfdr_status_name(mode.cpl.status), mode.cq_cycle,
                             mode.cq_cycle - fault_cycle));
    if (mode.cpl.status != StsOk)
      rfdr_log::error($sformatf("the held mode command completes %s after the media fault",
                                rfdr_status_name(mode.cpl.status)), "fault_wait:mode");
    foreach (barriers[i])
      if (barriers[i].cpl.status != barrier_expected[i])
        rfdr_log::error($sformatf("%s completes %s at cycle %0d, expected %s (fault at %0d)",
                                  barriers[i].describe(), rfdr_status_name(barriers[i].cpl.status),
                                  barriers[i].cq_cycle, rfdr_status_name(barrier_expected[i]),
                                  fault_cycle), "fault_wait:barriers");
    foreach (appends[i])
      if (appends[i].cpl.status != StsOk)
        rfdr_log::error($sformatf("%s completes %s", appends[i].describe(),
                                  rfdr_status_name(appends[i].cpl.status)), "fault_wait:waiting");

    fw.wait_quiesced(200_000);
    apb.read(RegStatus, status);
    if (status != StatusReset)
      rfdr_log::error($sformatf("STATUS 0x%08x after the mode command, expected 0x%08x", status,
                                StatusReset), "fault_wait:status");
    check_irq(IrqMediaFault, 1'b1, "IRQ_STATUS.MEDIA_FAULT");
    check_irq(IrqBadBlock, fails > 1, "IRQ_STATUS.BAD_BLOCK");
    apb.check(RegMode, {16'(segment_kib), 13'd0, 3'(mode_lanes)}, 32'hFFFF_0007,
              "MODE after the held mode command");
    apb.check(RegGroupCommit, 32'd0, 32'hFFFF_FFFF, "GROUP_COMMIT after the held mode command");
    apb.check(RegEpoch, {16'd0, mode_epoch}, 32'h0000_FFFF, "EPOCH after the held mode command");
    apb.read(RegNextLsn, next_lsn);
    if (next_lsn != resume_lsn)
      rfdr_log::error($sformatf("NEXT_LSN 0x%08x after the fault, the completions give 0x%08x",
                                next_lsn, resume_lsn), "fault_wait:status");
    if (programs() != programs_at_fault)
      rfdr_log::error($sformatf("%0d units programmed after the fault and before any new append",
                                programs() - programs_at_fault), "fault_wait:dropped");

    save_bbt();
    check_table();
    split_adopted();

    // The new generation starts again at the failed generation's first block after a fault on
    // its first stripe, else at the next group of 16 blocks, and HEAD reads its first page.
    if (!model.generation_start(model.model.current, own_block)) begin
      rfdr_log::error("the model does not place the generation after the fault", "fault_wait:head");
    end else begin
      logic [31:0] head;
      apb.read(RegHead, head);
      if (head[23:0] != {8'd0, own_block})
        rfdr_log::error($sformatf("HEAD %0d/%0d after the mode command, the generation after the fault starts at %0d/0",
                                  head[15:0], head[23:16], own_block), "fault_wait:head");
    end

    // The failed pages are good again, so that a generation started again at the same block
    // does not meet the same fault with no entry left. With +stuck they fail for good.
    if (!stuck) env.lanes[fail_lane].program_fails_at.delete();
    sb.resumed_after_fault(resume_lsn);
  endtask

  task submit_checkpoint(block_t block, epoch_t epoch, lsn_t lsn, string what);
    logic [31:0] irq;
    apb.write(RegIrqStatus, 32'h1 << IrqCkptRefused);
    apb.write(RegCkptLsn, lsn);
    apb.write(RegCkptEpoch, {16'd0, epoch});
    apb.write(RegCkptBlock, {16'd0, block});
    env.idle(4);
    apb.read(RegIrqStatus, irq);
    rfdr_log::info($sformatf("checkpoint %s, block %0d epoch %0d: CKPT_REFUSED %0d", what, block,
                             epoch, irq[IrqCkptRefused]));
    if (irq[IrqCkptRefused])
      rfdr_log::error($sformatf("checkpoint %s to block %0d refused", what, block),
                      "fault_wait:checkpoint");
    else model.set_checkpoint(block, epoch);
  endtask

  // The generation started again at the faulted block meets the same failed page with no spare
  // or entry left, so it faults on its first stripe too and HEAD stays at that block. Firmware
  // then writes HEAD to the next group of 16 blocks, optionally after moving the checkpoint onto
  // the stuck block (+stuck_ckpt), and starts a generation there.
  task stuck_restart(output bit reached);
    rfdr_cmd cmd;
    rfdr_cmd early[$];
    rfdr_cmd late[$];
    rfdr_cmd restart;
    rfdr_failed_program failure;
    rfdr_ref_trailer t;
    rfdr_bbt_entry_t table_before[$];
    block_t head_block;
    block_t moved_block;
    longint unsigned start;
    int unsigned failed_before;
    logic [31:0] value;
    bit seen;
    reached = 1'b0;
    if (own_block != wait_block) begin
      rfdr_log::error($sformatf("scenario not reached: the generation after the fault starts at %0d, not again at %0d",
                                own_block, wait_block));
      return;
    end

    // the restarted generation's first stripe
    failed_before = env.lanes[fail_lane].failed.size();
    sb.fault_window = 1'b1;
    model.open_fault_window();
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(100, 2000), cmd);
    early.push_back(cmd);
    fw.fdr_barrier(1'b1, cmd);
    early.push_back(cmd);
    start = rfdr_log::now();
    while (env.lanes[fail_lane].failed.size() == failed_before && rfdr_log::now() - start < 400_000 &&
           fw.up)
      env.idle(20);
    if (env.lanes[fail_lane].failed.size() != failed_before + 1) begin
      rfdr_log::error($sformatf("scenario not reached: %0d program fails on lane %0d after the restart, expected 1",
                                env.lanes[fail_lane].failed.size() - failed_before, fail_lane));
      return;
    end
    failure = env.lanes[fail_lane].failed[failed_before];
    t = trailer_of(failure.data);
    rfdr_log::info($sformatf("program fail of the restarted generation at %0d/%0d on lane %0d, cycle %0d: %s",
                             failure.block, failure.page, fail_lane, failure.reported,
                             t.describe()));
    if (t.epoch != mode_epoch || t.block != wait_block || t.page != 0 || !t.gen_start) begin
      rfdr_log::error($sformatf("scenario not reached: the failed unit is not the first of the generation restarted at %0d (%s)",
                                wait_block, t.describe()));
      return;
    end
    wait_status(StatusMediaFault, 100_000, seen);
    if (!seen) begin
      rfdr_log::error($sformatf("no media fault after the restarted generation's first stripe failed at %0d/0 on lane %0d with no entry left",
                                wait_block, fail_lane), "fault_wait:stuck");
      return;
    end

    // an append and a barrier posted in the fault
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2000), cmd);
    late.push_back(cmd);
    fw.fdr_barrier(1'b1, cmd);
    late.push_back(cmd);
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    if (early[1].cpl.status != StsMediaError)
      rfdr_log::error($sformatf("%s of the restarted generation completes %s, expected MEDIA_ERROR",
                                early[1].describe(), rfdr_status_name(early[1].cpl.status)),
                      "fault_wait:stuck");
    foreach (late[i])
      if (late[i].cpl.status != StsMediaError)
        rfdr_log::error($sformatf("%s posted in media fault completes %s, expected MEDIA_ERROR",
                                  late[i].describe(), rfdr_status_name(late[i].cpl.status)),
                        "fault_wait:stuck");
    apb.check(RegStatus, (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced),
              (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced),
              "STATUS after the restarted generation's fault");
    apb.read(RegNextLsn, value);
    if (value != resume_lsn)
      rfdr_log::error($sformatf("NEXT_LSN 0x%08x after the second fault, the completions give 0x%08x",
                                value, resume_lsn), "fault_wait:stuck");

    // HEAD back at the same block, page 0
    if (!model.head_in_fault(head_block)) begin
      rfdr_log::error("the model does not take the restarted generation's fault as one before any full stripe",
                      "fault_wait:stuck");
      return;
    end
    if (head_block != wait_block)
      rfdr_log::error($sformatf("the model sends the head back to block %0d, the generation restarted at %0d",
                                head_block, wait_block), "fault_wait:stuck");
    apb.read(RegHead, value);
    rfdr_log::info($sformatf("HEAD %0d/%0d after the restarted generation's fault", value[15:0],
                             value[23:16]));
    if (value[23:0] != {8'd0, head_block})
      rfdr_log::error($sformatf("HEAD %0d/%0d after the restarted generation's fault, expected %0d/0",
                                value[15:0], value[23:16], head_block), "fault_wait:stuck");

    // with no entry left the second fault adds none
    table_before = saved;
    save_bbt();
    if (saved.size() != table_before.size())
      rfdr_log::error($sformatf("%0d bbt entries after the second fault, %0d before it", saved.size(),
                                table_before.size()), "fault_wait:table");

    if (stuck_ckpt) begin
      // the records behind the checkpoint leave the scope of the scan and of the media walk
      submit_checkpoint(wait_block, mode_epoch, resume_lsn, "onto the stuck block");
      model.forget_generations();
      model.set_walk_start(wait_block, 0, mode_epoch);
      scan_block = wait_block;
      scan_epoch = mode_epoch;
    end

    // HEAD past the stuck block, and a generation there
    moved_block = wait_block + GenerationBlocks;
    if (moved_block >= first_spare) moved_block = 0;
    write_again(RegHead, {16'd0, moved_block}, "HEAD write in media fault");
    apb.check(RegHead, {16'd0, moved_block}, 32'h00FF_FFFF, "HEAD after the write in media fault");
    model.set_head(moved_block, 0);
    model.model.end_generation();
    sb.end_generation();
    mode_epoch++;
    fw.fdr_mode(mode_lanes, segment_kib, 0, mode_epoch, restart);
    fw.wait_cmd(restart, 400_000);
    if (!restart.done) return;
    if (restart.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("the mode command after the HEAD write completes %s",
                                rfdr_status_name(restart.cpl.status)), "fault_wait:stuck");
      return;
    end
    fw.wait_quiesced(200_000);
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault,
              "STATUS.MEDIA_FAULT after the mode command behind the HEAD write");
    sb.resumed_after_fault(resume_lsn);
    if (!model.generation_start(model.model.current, own_block) || own_block != moved_block)
      rfdr_log::error($sformatf("the model places the generation behind the HEAD write at %0d, HEAD was written to %0d/0",
                                own_block, moved_block), "fault_wait:stuck");
    apb.check(RegHead, {16'd0, moved_block}, 32'h00FF_FFFF,
              "HEAD after the mode command behind the HEAD write");
    rfdr_log::info($sformatf("generation of epoch %0d at %0d/0 after the HEAD write, LSN 0x%08x",
                             mode_epoch, moved_block, resume_lsn));
    reached = 1'b1;
  endtask

  // logging in the generation of the mode command, a power cut after a durable completion and a
  // scan from the first generation
  task cut_and_scan(block_t start_block, epoch_t start_epoch, lsn_t first_lsn);
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    bit own_found;
    bit drop_found;
    for (int i = rng.range(2, 6); i > 0; i--)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2500), cmd);
    fw.fdr_barrier(1'b1, cmd, StsOk);
    fw.wait_cmd(cmd);
    traffic_until_cut(CutAfterSomeAck, rng.range(300, 3000));
    after_cut();
    restore_bbt();
    scan_at(scan, 1'b1, start_block, 0, start_epoch);
    if (!scan.done) return;
    if (scan.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("scan completes %s", rfdr_status_name(scan.cpl.status)));
      return;
    end
    sb.check_scan(scan, first_lsn, 1'b0, env.cqmon.scan_writes);
    predicted = model.last_prediction;
    if (predicted == null || !fault) return;

    // the new generation names the last record programmed in full, and what lies between is
    // listed as dropped
    own_found = 1'b0;
    foreach (predicted.stripes[i]) begin
      rfdr_ref_trailer t;
      t = predicted.stripes[i].head;
      if (predicted.stripes[i].block != own_block || predicted.stripes[i].page != 0 || !t.gen_start)
        continue;
      own_found = 1'b1;
      rfdr_log::info($sformatf("generation after the fault at %0d/0: epoch %0d, previous last LSN 0x%08x, first LSN 0x%08x",
                               own_block, t.epoch, t.prev_last_lsn, t.first_lsn));
      if (t.epoch != mode_epoch || t.lane_count_m1 + 1 != mode_lanes)
        rfdr_log::error($sformatf("the generation after the fault has epoch %0d and %0d lanes, the mode command %0d and %0d",
                                  t.epoch, t.lane_count_m1 + 1, mode_epoch, mode_lanes), "fault_wait:scan");
      if (prev_known && t.prev_last_lsn != prev_expected)
        rfdr_log::error($sformatf("the generation after the fault names 0x%08x, the last LSN programmed in full is 0x%08x",
                                  t.prev_last_lsn, prev_expected), "fault_wait:scan");
      drop_found = 1'b0;
      foreach (predicted.entries[e])
        if (predicted.entries[e].cause == CauseFaultDrop && predicted.entries[e].closed &&
            predicted.entries[e].first_lsn == t.prev_last_lsn + 1 &&
            predicted.entries[e].last_lsn == resume_lsn - 1)
          drop_found = 1'b1;
      if (!drop_found)
        rfdr_log::error($sformatf("no closed dropped-at-media-fault entry 0x%08x..0x%08x: %s",
                                  t.prev_last_lsn + 1, resume_lsn - 1, predicted.summary()),
                        "fault_wait:scan");
    end
    if (!own_found)
      rfdr_log::error({"the scan does not reach the generation of the mode command: ",
                       predicted.summary()}, "fault_wait:scan");
    else if (!predicted.any || rfdr_lsn_before(predicted.last_lsn, resume_lsn))
      rfdr_log::error({"nothing of the generation after the fault recovered: ", predicted.summary()},
                      "fault_wait:scan");
  endtask
endclass

// Records wait after reset (+from_reset, MODE at one lane) or after a HEAD write in a running
// generation. The mode command keeps the lane count that MODE reads or sets another
// (+mode_lanes), and the generation it opens for the records fails on its first stripe or, with
// +later, on its second, after a durable barrier has been made durable in the first.
class rfdr_test_fault_wait_held extends rfdr_fault_wait_test;
  function new(rfdr_env env);
    super.new(env);
    fault = 1'b1;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    bit from_reset;
    bit reached;
    from_reset = $test$plusargs("from_reset");
    lanes = pick_lanes();
    wait_lanes = from_reset ? 1 : lanes;
    if (!$value$plusargs("mode_lanes=%d", mode_lanes)) mode_lanes = wait_lanes;
    segment_kib = rng.percent(50) ? 256 : 512;
    first_epoch = epoch_t'(rng.range(0, 200));
    mode_epoch = from_reset ? first_epoch : first_epoch + 1;
    env.mem.set_backpressure(10);
    env.mem.read_jitter = 150;
    fw.sq_log2 = 6;
    fw.init();
    fail_lane = rng.range(0, wait_lanes - 1);

    if (from_reset) begin
      wait_block = 0;
      fw.wait_quiesced();
      preload_bbt();
    end else begin
      start_log(lanes, 256, 0, first_epoch);
      for (int i = rng.range(4, 10); i > 0; i--)
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      flush();
      preload_bbt();
      end_by_head();
      prev_known = 1'b1;
      prev_expected = sb.log_last;
    end
    stage_waiting();
    check_waiting();
    arm_fault();
    fw.fdr_mode(mode_lanes, segment_kib, 0, mode_epoch, mode);
    wait_fault(reached);
    if (!reached) return;
    fw.wait_cmd(mode, 400_000);
    if (!mode.done) return;
    check_after_fault();
    scan_block = 0;
    scan_epoch = first_epoch;
    if (stuck) begin
      stuck_restart(reached);
      if (!reached) return;
    end
    // with nothing of the waiting records on the media the scan starts with the generation
    // after the fault
    cut_and_scan(scan_block, scan_epoch,
                 ((from_reset && !later) || stuck_ckpt) ? resume_lsn : 0);
  endtask
endclass

// Records wait after a HEAD write, with the checkpoint between the head and the group of 16
// blocks where their generation starts. The mode command must wait with LOG_FULL until a
// checkpoint write moves the checkpoint onto the head block, and a move that leaves it in
// between must not release it. Then the records are logged, or with +fault their generation
// meets a media fault as above.
class rfdr_test_fault_wait_ckpt extends rfdr_fault_wait_test;
  localparam block_t CkptBlock = 8;
  localparam block_t LaterCkpt = 12;

  rfdr_cmd behind[$];
  longint unsigned posted;
  longint unsigned released;

  function new(rfdr_env env);
    super.new(env);
    fault = $test$plusargs("fault");
  endfunction

  task checkpoint(block_t block, string what);
    logic [31:0] irq;
    apb.write(RegIrqStatus, 32'h1 << IrqCkptRefused);
    apb.write(RegCkptLsn, 32'd0);
    apb.write(RegCkptEpoch, {16'd0, first_epoch});
    apb.write(RegCkptBlock, {16'd0, block});
    env.idle(4);
    apb.read(RegIrqStatus, irq);
    rfdr_log::info($sformatf("checkpoint %s, block %0d: CKPT_REFUSED %0d", what, block,
                             irq[IrqCkptRefused]));
    if (irq[IrqCkptRefused])
      rfdr_log::error($sformatf("checkpoint %s to block %0d refused", what, block),
                      "fault_wait:checkpoint");
  endtask

  // the command waits for the checkpoint with nothing programmed or erased in the blocks its
  // generation passes over, and the commands behind it wait too
  task check_held(logic [31:0] head, string when);
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    apb.read(RegStatus, status);
    rfdr_log::info($sformatf("%s: mode command done %0d, STATUS 0x%08x, %0d programs since the write",
                             when, mode.done, status, programs() - programs_at_write));
    if (mode.done)
      rfdr_log::error($sformatf("%s: the mode command completes %s while the checkpoint lies in the blocks its generation passes over",
                                when, rfdr_status_name(mode.cpl.status)), "fault_wait:held");
    if (!status[StatusLogFull] || status[StatusQuiesced] || status[StatusMediaFault])
      rfdr_log::error($sformatf("%s: STATUS 0x%08x, expected LOG_FULL set, QUIESCED and MEDIA_FAULT clear",
                                when, status), "fault_wait:held");
    check_irq(IrqLogFull, 1'b1, "IRQ_STATUS.LOG_FULL while the mode command waits");
    apb.check(RegHead, head, 32'h00FF_FFFF, "HEAD while the mode command waits");
    if (programs() != programs_at_write)
      rfdr_log::error($sformatf("%s: %0d units programmed", when, programs() - programs_at_write),
                      "fault_wait:held");
    foreach (env.lanes[l])
      for (int unsigned block = 1; block < wait_block; block++)
        if (env.lanes[l].erased_at.exists(block) && env.lanes[l].erased_at[block] > posted)
          rfdr_log::error($sformatf("%s: lane %0d erased block %0d, which the generation passes over",
                                    when, l, block), "fault_wait:held");
    foreach (barriers[i])
      if (barriers[i].done)
        rfdr_log::error($sformatf("%s: %s completes %s", when, barriers[i].describe(),
                                  rfdr_status_name(barriers[i].cpl.status)), "fault_wait:held");
    foreach (behind[i])
      if (behind[i].done)
        rfdr_log::error($sformatf("%s: %s behind the mode command completes %s", when,
                                  behind[i].describe(), rfdr_status_name(behind[i].cpl.status)),
                        "fault_wait:held");

    // the log is not quiesced, so writes that need it are refused
    apb.read(RegNextLsn, value);
    apb.access(1'b1, RegNextLsn, value, unused, slverr, dropped);
    if (!slverr)
      rfdr_log::error($sformatf("%s: NEXT_LSN write accepted while the mode command waits", when),
                      "fault_wait:held");
    apb.access(1'b1, RegHead, head, unused, slverr, dropped);
    if (!slverr)
      rfdr_log::error($sformatf("%s: HEAD write accepted while the mode command waits", when),
                      "fault_wait:held");
  endtask

  task check_logged();
    foreach (barriers[i]) begin
      if (!barriers[i].done || barriers[i].cpl.status != StsOk)
        rfdr_log::error($sformatf("%s that waited: done %0d status %s", barriers[i].describe(),
                                  barriers[i].done, rfdr_status_name(barriers[i].cpl.status)),
                        "fault_wait:logged");
      else if (barriers[i].cq_cycle > mode.cq_cycle)
        rfdr_log::error($sformatf("%s that waited completes at cycle %0d, after the mode command at %0d",
                                  barriers[i].describe(), barriers[i].cq_cycle, mode.cq_cycle),
                        "fault_wait:logged");
    end
    if (mode.cpl.status != StsOk)
      rfdr_log::error($sformatf("the mode command completes %s after the release",
                                rfdr_status_name(mode.cpl.status)), "fault_wait:mode");
    fw.wait_all();
    fw.wait_quiesced(200_000);
    apb.check(RegStatus, StatusReset, 32'hFFFF_FFFF, "STATUS after the release");
    apb.check(RegMode, {16'(segment_kib), 13'd0, 3'(mode_lanes)}, 32'hFFFF_0007,
              "MODE after the release");
    apb.check(RegEpoch, {16'd0, mode_epoch}, 32'h0000_FFFF, "EPOCH after the release");
  endtask

  virtual task run();
    rfdr_cmd cmd;
    logic [31:0] head;
    bit reached;
    lanes = pick_lanes();
    wait_lanes = lanes;
    if (!$value$plusargs("mode_lanes=%d", mode_lanes)) mode_lanes = wait_lanes;
    segment_kib = rng.percent(50) ? 256 : 512;
    first_epoch = epoch_t'(rng.range(0, 200));
    mode_epoch = first_epoch + 1;
    env.mem.set_backpressure(10);
    env.mem.read_jitter = 150;
    fw.sq_log2 = 6;
    fw.init();
    fail_lane = rng.range(0, wait_lanes - 1);
    start_log(lanes, 256, 0, first_epoch);
    for (int i = rng.range(4, 10); i > 0; i--)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
    flush();
    if (fault) preload_bbt();

    // checkpoint at block 8 through a head moved there, then the head set back
    apb.read(RegHead, head);
    head &= 32'h00FF_FFFF;
    write_again(RegHead, {16'd0, CkptBlock}, "HEAD write");
    model.model.end_generation();
    sb.end_generation();
    checkpoint(CkptBlock, "at the moved head");
    write_again(RegHead, head, "HEAD write");
    apb.check(RegHead, head, 32'h00FF_FFFF, "HEAD written back");
    model.set_head(head[15:0], head[23:16]);
    model.log_check.boundary(head[15:0], head[23:16], wait_block);
    prev_known = 1'b1;
    prev_expected = sb.log_last;
    rfdr_log::info($sformatf("checkpoint %0d between the head %0d/%0d and block %0d at %0d lanes",
                             CkptBlock, head[15:0], head[23:16], wait_block, lanes));

    stage_waiting();
    check_waiting();
    if (fault) arm_fault();
    apb.write(RegIrqStatus, 32'h1 << IrqLogFull);
    posted = rfdr_log::now();
    fw.fdr_mode(mode_lanes, segment_kib, 0, mode_epoch, mode);
    if (!fault) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2000), cmd, StsOk);
      behind.push_back(cmd);
      fw.fdr_barrier(1'b1, cmd, StsOk);
      behind.push_back(cmd);
    end
    env.idle(20_000);
    check_held(head, "checkpoint at block 8");
    checkpoint(LaterCkpt, "moved on within the blocks passed over");
    env.idle(5_000);
    check_held(head, "checkpoint at block 12");

    released = rfdr_log::now();
    checkpoint(head[15:0], "onto the head block");
    scan_block = 0;
    scan_epoch = first_epoch;
    if (fault) begin
      wait_fault(reached);
      if (!reached) return;
      fw.wait_cmd(mode, 400_000);
      if (!mode.done) return;
      check_after_fault();
      if (stuck) begin
        stuck_restart(reached);
        if (!reached) return;
      end
    end else begin
      fw.wait_cmd(mode, 400_000);
      if (!mode.done) return;
      rfdr_log::info($sformatf("mode command completes %s at cycle %0d, %0d cycles after the release",
                               rfdr_status_name(mode.cpl.status), mode.cq_cycle,
                               mode.cq_cycle - released));
      foreach (behind[i]) fw.wait_cmd(behind[i], 200_000);
      check_logged();
    end
    cut_and_scan(scan_block, scan_epoch, stuck_ckpt ? resume_lsn : 0);
  endtask
endclass

function automatic rfdr_test rfdr_make_fault_more_test(string name, rfdr_env env);
  case (name)
    "fault_wait_held": begin
      rfdr_test_fault_wait_held test = new(env);
      return test;
    end
    "fault_wait_ckpt": begin
      rfdr_test_fault_wait_ckpt test = new(env);
      return test;
    end
    default: return rfdr_make_hold_more_test(name, env);
  endcase
endfunction
