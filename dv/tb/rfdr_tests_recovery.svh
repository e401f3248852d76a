// Lane 0 of block 16 holds an older lap written with another lane count, and the unit the new
// generation wrote there lies in the first spare through a remap that was never saved. The older
// lap's program fail makes the remap, and the new generation's first erase then moves the whole
// block into the spare and erases the spare only, so the older units stay in the block. A short
// generation at block 0 comes first, so that the older lap's own generation start at 16/0 does
// not continue the log and lane 0 is found only by the spare probe.
class rfdr_test_spare_lane_count extends rfdr_fault_test;
  localparam block_t Block = 16;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
  endfunction

  function int unsigned other_lanes(int unsigned count);
    if (count != 2) return 2;
    return TbCfg.Lanes > 2 ? TbCfg.Lanes : 1;
  endfunction

  // a few records and a durable barrier at a time, until lane 0 has programmed the page
  task fill_until(block_t block, page_t page, longint unsigned after, string what);
    int unsigned rounds;
    rfdr_cmd cmd;
    rounds = 0;
    while (rounds < 60) begin
      int unsigned k;
      k = env.lanes[0].key(block, page);
      if (env.lanes[0].programmed_at.exists(k) && env.lanes[0].programmed_at[k] > after) break;
      for (int i = 0; i < 4; i++)
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(200, 3000), cmd);
      flush();
      rounds++;
    end
    if (rounds == 60)
      rfdr_log::error($sformatf("%s: lane 0 did not program %0d/%0d", what, block, page));
  endtask

  task check_entry(logic [7:0] first_page, string what);
    logic [31:0] logical;
    logic [31:0] spare;
    read_bbt(0, 0, logical, spare);
    if (logical[31:0] != {1'b1, 7'd0, first_page, Block} || spare[15:0] != first_spare)
      rfdr_log::error($sformatf("%s: bbt lane 0 entry 0 reads 0x%08x spare %0d, expected block %0d from page %0d to spare %0d",
                                what, logical, spare[15:0], Block, first_page, first_spare));
  endtask

  virtual task run();
    int unsigned old_lanes;
    int unsigned page;
    epoch_t old_epoch;
    epoch_t new_epoch;
    lsn_t first_lsn;
    longint unsigned started;
    bit passed_over;
    rfdr_ref_trailer stale;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    lanes = pick_lanes();
    old_lanes = other_lanes(lanes);
    page = rng.range(2, 5);
    old_epoch = epoch_t'(rng.range(1, 1000));
    new_epoch = old_epoch + 1;
    env.lanes[0].program_fails_at[env.lanes[0].key(Block, page)] = 1'b1;
    rfdr_log::info($sformatf("older lap of %0d lanes with a program fail at lane 0 %0d/%0d, new lap of %0d lanes",
                             old_lanes, Block, page, lanes));
    env.mem.set_backpressure(10);
    fw.init();

    // older lap
    // the CTRL write of the set-up holds the log busy for a few cycles
    fw.wait_quiesced();
    apb.write(RegHead, {16'd0, Block});
    model.set_head(Block, 0);
    start_log(old_lanes, 256, 0, old_epoch);
    fill_until(first_spare, page_t'(page + 2), 0, "older lap");
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK after the older lap's program fail");
    check_entry(8'(page), "after the program fail");

    // a short generation at block 0, then the new lap at block 16, the table never saved
    model.forget_generations();
    apb.write(RegIrqStatus, 32'hFF);
    apb.write(RegHead, 32'h0);
    model.set_head(0, 0);
    model.set_walk_start(0, 0, new_epoch);
    first_lsn = sb.next_lsn;
    start_log(lanes, 256, 0, new_epoch);
    for (int i = 0; i < 6; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2000), cmd);
    flush();
    started = rfdr_log::now();
    start_log(lanes, 256, 0, new_epoch);
    fill_until(first_spare, page_t'(page), started, "new lap");
    check_entry(8'd0, "after the new generation's erase");
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK after the entry moved to page 0");
    stale = rfdr_ref_trailer::parse(model.stored.read_page(0, Block, page_t'(page - 1)),
                                    UnitBodyBytes);
    if (!stale.valid() || stale.epoch != old_epoch || stale.lane_count_m1 != 2'(old_lanes - 1) ||
        stale.block != Block || stale.lane != 0)
      rfdr_log::error($sformatf("scenario not reached: lane 0 %0d/%0d holds %s, not the older lap's unit",
                                Block, page - 1, stale.describe()));

    traffic_until_cut(CutAfterAck, rng.range(300, 3000));
    after_cut();
    scan_at(scan, 1'b1, 0, 0, new_epoch);
    if (!scan.done || scan.cpl.status != StsOk) return;
    sb.check_scan(scan, first_lsn, 1'b0, env.cqmon.scan_writes);
    predicted = model.last_prediction;
    if (predicted == null) return;
    passed_over = 1'b0;
    foreach (predicted.stripes[i])
      if (predicted.stripes[i].block == Block && predicted.stripes[i].page == page - 1)
        passed_over = 1'b1;
    if (!passed_over)
      rfdr_log::error({"scenario not reached: the scan must pass the stripes over the older lap: ",
                       predicted.summary()});
  endtask
endclass

// A full one-lane log whose erase of block 1 was refused for the checkpoint there. A checkpoint
// write at the head releases the erase, which fails, and a HEAD write follows after a swept gap.
// The write is accepted only while the log is quiesced in its own cycle, and the table must show
// the spare in any case.
class rfdr_test_head_erase_release extends rfdr_fault_test;
  localparam block_t CkptBlock = 1;
  localparam page_t HeadPage = 5;
  localparam epoch_t Epoch = 16'd3;
  localparam int unsigned Payload = UnitBodyBytes - RecOverhead;
  int unsigned gaps;
  bit watching;
  longint unsigned erase_seen;

  function new(rfdr_env env);
    super.new(env);
    if (!$value$plusargs("gaps=%d", gaps)) gaps = 10;
    max_cycles = 400_000 + longint'(gaps + 1) * 200_000;
  endfunction

  task watch_erase();
    forever begin
      @(posedge env.sys.clk_i);
      if (watching && erase_seen == 0 && env.lanes[0].erase_active &&
          env.lanes[0].erase_block == CkptBlock)
        erase_seen = rfdr_log::now();
    end
  endtask

  // block 0 full of one-stripe records, the head at 1/0 and the log quiesced
  task fill(output lsn_t first_lsn);
    logic [31:0] status;
    rfdr_cmd cmd;
    // the CTRL write of the set-up holds the log busy for a few cycles
    fw.wait_quiesced();
    apb.write(RegHead, {16'd0, CkptBlock});
    apb.write(RegCkptLsn, 32'd0);
    apb.write(RegCkptEpoch, {16'd0, Epoch});
    apb.write(RegCkptBlock, {16'd0, CkptBlock});
    // a CKPT_BLOCK write holds the log busy for a few cycles
    fw.wait_quiesced();
    apb.write(RegHead, 32'h0);
    model.set_head(0, 0);
    model.set_checkpoint(CkptBlock, Epoch);
    model.forget_generations();
    model.set_walk_start(0, 0, Epoch);
    first_lsn = sb.next_lsn;
    erase_seen = 0;
    watching = 1'b1;
    start_log(1, 256, 0, Epoch);
    for (int unsigned i = 0; i < RfdrDefaultCfg.PagesPerBlock; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), Payload, cmd);
    fw.wait_all();
    fw.wait_quiesced();
    apb.check(RegHead, {16'd0, CkptBlock}, 32'h00FF_FFFF, "HEAD with block 0 full");
    check_irq(IrqCkptRefused, 1'b0, "IRQ_STATUS.CKPT_REFUSED after the set-up");
    apb.read(RegStatus, status);
    rfdr_log::info($sformatf("block 0 full, STATUS 0x%02x", status[7:0]));
    if (erase_seen != 0)
      rfdr_log::error($sformatf("lane 0 erased block %0d while it held the checkpoint", CkptBlock));
  endtask

  task check_table(int unsigned gap);
    for (int unsigned lane = 0; lane < TbCfg.Lanes; lane++) begin
      for (int unsigned entry = 0; entry < RfdrDefaultCfg.BbtEntries; entry++) begin
        logic [31:0] logical;
        logic [31:0] spare;
        read_bbt(lane, entry, logical, spare);
        if (lane == 0 && entry == 0) begin
          if (logical != {1'b1, 15'd0, CkptBlock} || spare[15:0] != first_spare)
            rfdr_log::error($sformatf("gap %0d: bbt lane 0 entry 0 reads 0x%08x spare %0d, expected block %0d from page 0 to spare %0d",
                                      gap, logical, spare[15:0], CkptBlock, first_spare));
        end else if (logical[31]) begin
          rfdr_log::error($sformatf("gap %0d: bbt lane %0d entry %0d valid: 0x%08x", gap, lane,
                                    entry, logical));
        end
      end
    end
  endtask

  virtual task run();
    bit refused[$];
    int unsigned accepted;
    lsn_t first_lsn;
    rfdr_cmd scan;
    fw.sq_log2 = 7;
    env.lanes[0].erase_fails_at[CkptBlock] = 1'b1;
    fork
      watch_erase();
    join_none

    for (int unsigned gap = 0; gap <= gaps; gap++) begin
      longint unsigned ckpt_setup;
      longint unsigned head_setup;
      logic [31:0] unused;
      string verdict;
      bit slverr;
      bit dropped;
      if (gap == 0) fw.init();
      else restart();
      fill(first_lsn);
      apb.write(RegIrqStatus, 32'hFF);

      // the two writes, the setup phases gap + 2 cycles apart
      ckpt_setup = rfdr_log::now();
      apb.write(RegCkptBlock, {16'd0, CkptBlock});
      env.idle(gap);
      head_setup = rfdr_log::now();
      apb.access(1'b1, RegHead, {8'd0, HeadPage, CkptBlock}, unused, slverr, dropped);
      refused.push_back(slverr);

      fw.wait_quiesced();
      env.idle(8);
      watching = 1'b0;
      if (erase_seen == 0) begin
        rfdr_log::error($sformatf("gap %0d: no erase of block %0d after the checkpoint write", gap,
                                  CkptBlock));
        continue;
      end
      verdict = slverr ? "refused" : "accepted";
      rfdr_log::info($sformatf("gap %0d: erase taken by lane 0 %0d cycles after the checkpoint write, HEAD write %0d cycles after it %s",
                               gap, erase_seen - ckpt_setup, head_setup - ckpt_setup, verdict));
      if (!slverr && head_setup > erase_seen + 2)
        rfdr_log::error($sformatf("gap %0d: HEAD write accepted %0d cycles after lane 0 took the erase",
                                  gap, head_setup - erase_seen));
      apb.check(RegHead, slverr ? {16'd0, CkptBlock} : {8'd0, HeadPage, CkptBlock}, 32'h00FF_FFFF,
                $sformatf("HEAD after a %s write at gap %0d", verdict, gap));
      apb.check(RegCkptBlock, {16'd0, CkptBlock}, 32'h0000_FFFF, "CKPT_BLOCK");
      check_irq(IrqCkptRefused, 1'b0, "IRQ_STATUS.CKPT_REFUSED after the checkpoint write");
      check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK after the erase fail");
      check_table(gap);
      if (!env.lanes[0].erased_at.exists(first_spare) ||
          env.lanes[0].erased_at[first_spare] < ckpt_setup)
        rfdr_log::error($sformatf("gap %0d: spare %0d not erased after the erase fail", gap,
                                  first_spare));
    end

    // once the erase has started no later write may be accepted
    accepted = 0;
    foreach (refused[i]) begin
      if (!refused[i]) accepted++;
      if (i > 0 && refused[i-1] && !refused[i])
        rfdr_log::error($sformatf("HEAD write refused at gap %0d and accepted at gap %0d", i - 1, i));
    end
    rfdr_log::info($sformatf("HEAD writes accepted at %0d of %0d gaps", accepted, refused.size()));
    if (accepted == refused.size())
      rfdr_log::error("scenario not reached: every HEAD write came before the erase started");

    // the remap holds across a power cut once firmware loads the table
    save_bbt();
    env.power_cut(8);
    after_cut();
    restore_bbt();
    scan_at(scan, 1'b1, 0, 0, Epoch);
    if (scan.done && scan.cpl.status == StsOk)
      sb.check_scan(scan, first_lsn, 1'b1, env.cqmon.scan_writes);
  endtask
endclass

// The previous-generation LSN after a media fault, with a scan between the fault and the next
// generation. With +order=before firmware writes NEXT_LSN on the quiesced log before the fault,
// and with +order=after it writes the last recovered LSN plus one after the scan. +corrupt breaks
// a record header for every read, so that the first scan recovers less than was programmed.
class rfdr_test_gen_fault_lsn extends rfdr_fault_test;
  bit write_early;
  bit corrupt;

  function new(rfdr_env env);
    string order;
    super.new(env);
    max_cycles = 5_000_000;
    if (!$value$plusargs("order=%s", order)) order = "after";
    write_early = (order == "before");
    corrupt = $test$plusargs("corrupt");
  endfunction

  task records(int unsigned count);
    rfdr_cmd cmd;
    for (int unsigned i = 0; i < count; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (rng.percent(10)) fw.fdr_barrier(1'b1, cmd);
    end
  endtask

  // the block and both spares of the lane fail at the page
  function void arm(int unsigned lane, block_t block, page_t page);
    env.lanes[lane].program_fails_at[env.lanes[lane].key(block, page)] = 1'b1;
    env.lanes[lane].program_fails_at[env.lanes[lane].key(first_spare, page)] = 1'b1;
    env.lanes[lane].program_fails_at[env.lanes[lane].key(first_spare + 1, page)] = 1'b1;
    rfdr_log::info($sformatf("program fails at %0d/%0d and both spares of lane %0d", block, page,
                             lane));
  endfunction

  // two flips in the header of a record, seen by every read
  task break_header(rfdr_ref_scan_result walked, rfdr_ref_record target);
    int unsigned bits[2];
    bits[0] = rng.range(0, 63);
    bits[1] = (bits[0] + rng.range(1, 63)) % 64;
    foreach (bits[i]) begin
      int unsigned lane;
      int unsigned block;
      int unsigned page;
      int unsigned unit_byte;
      if (!model.locate(walked, target.stripe_index, target.offset + bits[i] / 8, lane, block,
                        page, unit_byte)) begin
        rfdr_log::error("record header not found on the media");
        return;
      end
      add_read_flip(lane, block, page, unit_byte * 8 + bits[i] % 8);
    end
    rfdr_log::info($sformatf("header of LSN 0x%08x broken", target.lsn));
  endtask

  virtual task run();
    int unsigned lane;
    logic [31:0] head;
    logic [31:0] read_value;
    bit seen;
    lsn_t written;
    lsn_t resume_lsn;
    lsn_t next;
    rfdr_cmd scan;
    rfdr_ref_generation started;
    rfdr_ref_scan_result walked;
    rfdr_ref_scan_result predicted;
    rfdr_ref_record target;
    rfdr_ref_trailer first;
    bit continued;
    bit closed;
    lanes = pick_lanes();
    lane = rng.range(0, lanes - 1);
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    fw.init();
    start_log(lanes, 256, 0, 0);
    records(rng.range(12, 24));
    flush();

    // the fault lands on the head's stripe or up to two stripes later
    apb.read(RegHead, head);
    if (write_early) begin
      apb.read(RegNextLsn, read_value);
      written = read_value;
      apb.write(RegNextLsn, written);
      sb.resume(written);
      rfdr_log::info($sformatf("NEXT_LSN 0x%08x written before the fault", written));
    end
    arm(lane, head[15:0], page_t'(head[23:16] + rng.range(0, 2)));
    sb.fault_window = 1'b1;
    model.open_fault_window();
    fork
      traffic(100000, 0, 3000, 10, 5, 2, 30);
      begin
        wait_status(StatusMediaFault, 2_000_000, seen);
        stop_traffic();
      end
    join
    if (!seen) begin
      rfdr_log::error("no media fault");
      return;
    end
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    save_bbt();
    start_log(lanes, 256, 0, 1);
    started = model.model.current;
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT after the mode command");
    if (write_early) sb.resumed_after_fault(resume_lsn);
    fw.wait_quiesced();

    // scan before the new generation has a stripe
    if (corrupt) begin
      walked = model.walk(0, 0, 0, 1'b0);
      if (walked.recovered.size() < 6) begin
        rfdr_log::error($sformatf("no log to corrupt: %s", walked.summary()));
        return;
      end
      target = walked.recovered[rng.range(walked.recovered.size() / 2,
                                          walked.recovered.size() - 2)];
      break_header(walked, target);
      model.declare_fault(target.lsn);
    end
    fw.fdr_scan(1'b0, scan);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done || scan.cpl.status != StsOk) begin
      rfdr_log::error("the scan after the fault did not complete with OK");
      return;
    end
    if (!corrupt) sb.check_scan(scan, 0, 1'b0, env.cqmon.scan_writes);
    if (!write_early) begin
      next = scan.cpl.w3[17] ? scan.cpl.w2 + 1 : 32'h0;
      // the broken header is seen by reads only, so the stored image no longer tells the log
      if (corrupt) model.media_unchecked = 1'b1;
      fw.wait_quiesced();
      apb.write(RegNextLsn, next);
      apb.check(RegNextLsn, next, 32'hFFFF_FFFF, "NEXT_LSN");
      sb.resume(next);
      rfdr_log::info($sformatf("NEXT_LSN 0x%08x written after the scan, 0x%08x before it", next,
                               resume_lsn));
    end

    // the new generation, cut under traffic
    traffic_until_cut(CutAfterSomeAck, rng.range(300, 3000));
    after_cut();
    restore_bbt();
    scan_check(scan, 1'b0);

    // the start names what the model predicts, and the scan follows into it
    first = rfdr_ref_trailer::parse(model.stored.read_page(0, GenerationBlocks, 0), UnitBodyBytes);
    if (!first.valid() || !first.gen_start || first.epoch != 1)
      rfdr_log::error($sformatf("no generation start at %0d/0: %s", GenerationBlocks,
                                first.describe()));
    else if (!started.prev_unknown && first.prev_last_lsn != started.prev_last)
      rfdr_log::error($sformatf("the generation start names 0x%08x, the model gives 0x%08x",
                                first.prev_last_lsn, started.prev_last));
    else if (started.prev_unknown)
      rfdr_log::info($sformatf("the generation start names 0x%08x, judged by the media check",
                               first.prev_last_lsn));
    else
      rfdr_log::info($sformatf("the generation start names 0x%08x", first.prev_last_lsn));
    predicted = model.last_prediction;
    if (predicted == null) return;
    continued = 1'b0;
    foreach (predicted.stripes[i])
      if (predicted.stripes[i].head.gen_start && predicted.stripes[i].epoch == 1) continued = 1'b1;
    if (!continued || !predicted.any || rfdr_lsn_before(predicted.last_lsn, started.first_lsn))
      rfdr_log::error({"the scan did not continue into the new generation: ", predicted.summary()});
    if (corrupt) begin
      closed = 1'b0;
      foreach (predicted.entries[i])
        if (predicted.entries[i].closed && predicted.entries[i].cause == CauseCorruptRecord)
          closed = 1'b1;
      if (!closed)
        rfdr_log::error({"scenario not reached: no closed corrupted-record entry: ",
                         predicted.summary()});
    end
  endtask
endclass

function automatic rfdr_test rfdr_make_recovery_test(string name, rfdr_env env);
  case (name)
    "spare_lane_count": begin
      rfdr_test_spare_lane_count test = new(env);
      return test;
    end
    "head_erase_release": begin
      rfdr_test_head_erase_release test = new(env);
      return test;
    end
    "gen_fault_lsn": begin
      rfdr_test_gen_fault_lsn test = new(env);
      return test;
    end
    default: return rfdr_make_handoff_test(name, env);
  endcase
endfunction
