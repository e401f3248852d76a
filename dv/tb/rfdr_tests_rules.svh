// a reset of the block alone, in mid-traffic or in mid-scan, with a host bus that keeps its
// bursts: the first APB access is a write started in the first cycle out of reset, and the
// firmware set-up and a scan are posted inside the quiet time
class rfdr_test_reset_first_access extends rfdr_fault_test;
  bit during_scan;

  function new(rfdr_env env);
    super.new(env);
    max_cycles  = 3_000_000;
    during_scan = $test$plusargs("during_scan");
  endfunction

  // the block is still in reset at the first two edges after rst_ni rises, so no valid or
  // ready output may be high there
  task check_outputs_in_sync();
    for (int unsigned edge_index = 1; edge_index <= 2; edge_index++) begin
      axi_req_t axi;
      @(posedge env.sys.clk_i);
      axi = env.mem.vif.req;
      if (axi.ar_valid || axi.aw_valid || axi.w_valid || axi.r_ready || axi.b_ready)
        rfdr_log::error($sformatf("axi: valid or ready output high at edge %0d after the reset",
                                  edge_index));
      foreach (env.lanes[i]) begin
        flash_req_t flash;
        flash = env.lanes[i].vif.req;
        if (flash.cmd_valid || flash.wr_valid || flash.rd_ready || flash.sts_ready)
          rfdr_log::error($sformatf("lane %0d: valid or ready output high at edge %0d after the reset",
                                    i, edge_index));
      end
    end
  endtask

  // wait for a cycle with host bursts open, then reset
  task reset_with_bursts_open(bit scan_writes);
    bit busy;
    busy = 1'b0;
    while (!busy) begin
      @(posedge env.sys.clk_i);
      if (scan_writes) busy = env.cqmon.scan_writes.size() >= 2 && env.mem.responses.size() > 0;
      else busy = env.mem.reads.size() >= 2 && env.mem.responses.size() > 0;
    end
    rfdr_log::info($sformatf("reset with %0d read bursts, %0d write responses and %0d write bursts open",
                             env.mem.reads.size(), env.mem.responses.size(), env.mem.writes.size()));
    env.stop_traffic = 1'b1;
    env.reset(rng.range(1, 6));
    fork
      check_outputs_in_sync();
    join_none
  endtask

  // a write as the first access, then the set-up and a scan before the quiet time ends
  task first_accesses(output rfdr_cmd scan);
    logic [31:0] marker;
    longint unsigned doorbell;
    marker = 32'h0BAD_C0C0 ^ {rng.next() & 32'h0FFF_FFE0};
    marker[4:0] = 5'd0;
    apb.max_wait = 3;
    apb.write(RegSqBase, marker);
    rfdr_log::info($sformatf("first access after reset, a write, waited %0d cycles", apb.last_wait));
    // the block is still in reset in the access phase of an access set up in the first cycle
    if (apb.last_wait == 0)
      rfdr_log::error("the first access after reset completed without a wait state, inside the reset synchronizer time");
    apb.max_wait = 0;
    apb.check(RegSqBase, marker, 32'hFFFF_FFFF, "SQ_BASE written by the first access after reset");
    stop_traffic();
    fw.init();
    apb.check(RegSqBase, fw.sq_base, 32'hFFFF_FFFF, "SQ_BASE after the set-up");
    apb.check(RegCtrl, 32'h1 << CtrlEnable, 32'h1 << CtrlEnable, "CTRL.ENABLE after the set-up");
    fw.fdr_scan(1'b0, scan);
    doorbell = rfdr_log::now();
    if (env.mem.released_at == 0 || doorbell >= env.mem.released_at + env.mem.quiet_cycles)
      rfdr_log::error($sformatf("scenario not reached: the scan was posted %0d cycles after the reset",
                                doorbell - env.mem.released_at));
    else
      rfdr_log::info($sformatf("scan posted %0d cycles after the reset, inside the quiet time",
                               doorbell - env.mem.released_at));
  endtask

  virtual task run();
    rfdr_cmd scan;
    env.mem.keep_bursts = 1'b1;
    env.mem.set_backpressure(10);
    env.mem.read_jitter = 150;
    env.mem.write_latency = 150;
    fw.init();
    lanes = pick_lanes();
    start_log(lanes);

    if (during_scan) begin
      // a log long enough that the scan is still replaying when the reset comes
      traffic(160, 500, 3000, 6, 3, 0, 20);
      flush();
      restart();
      env.idle(env.mem.quiet_cycles);
      fw.fdr_scan(1'b0, scan);
      reset_with_bursts_open(1'b1);
      if (scan.done) rfdr_log::error("scenario not reached: the scan completed before the reset");
      first_accesses(scan);
      fw.wait_cmd(scan, 4_000_000);
      if (scan.done) sb.check_scan(scan, 0, 1'b1, env.cqmon.scan_writes);
      else rfdr_log::error("the scan posted in the quiet time did not complete");
      rfdr_log::info($sformatf("%0d stray read beats and %0d stray write responses after the reset",
                               env.mem.stray_beats, env.mem.stray_responses));
      return;
    end

    fork
      traffic(100000, 0, 3000, 8, 4, 0, 30);
      begin
        env.idle(rng.range(3000, 30000));
        reset_with_bursts_open(1'b0);
      end
    join_any
    first_accesses(scan);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done) begin
      rfdr_log::error("the scan posted in the quiet time did not complete");
      return;
    end
    if (scan.cpl.status != StsOk) return;
    sb.check_scan(scan, 0, 1'b0, env.cqmon.scan_writes);
    apb.write(RegErrCode, 32'h0);

    // logging resumes behind the log the reset left
    resume(scan);
    start_log(lanes);
    traffic(60, 0, 2000, 8, 4, 3, 30);
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// a host record corrupted in the media, a scan that stops there, a resume and a second
// generation: the second scan must pass the corrupted record and continue at the generation
// that names the last record recovered before it
class rfdr_test_corrupt_resume extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
  endfunction

  task appends(int unsigned count);
    rfdr_cmd cmd;
    for (int unsigned i = 0; i < count; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (rng.percent(10)) fw.fdr_barrier(rng.percent(50), cmd);
    end
  endtask

  // two flips in the header, or one in the stored crc, seen by every later read
  task corrupt(rfdr_ref_scan_result walked, rfdr_ref_record target);
    int unsigned bits[$];
    int unsigned first;
    if ($test$plusargs("crc")) begin
      first = HeaderBytes + target.len;
      bits.push_back(rng.range(0, 31));
    end else begin
      first = 0;
      bits.push_back(rng.range(0, 63));
      bits.push_back((bits[0] + rng.range(1, 63)) % 64);
    end
    foreach (bits[i]) begin
      int unsigned lane;
      int unsigned block;
      int unsigned page;
      int unsigned unit_byte;
      if (!model.locate(walked, target.stripe_index, target.offset + first + bits[i] / 8, lane,
                        block, page, unit_byte)) begin
        rfdr_log::error("record byte not found on the media");
        return;
      end
      rfdr_log::info($sformatf("flip bit %0d of LSN 0x%08x (%s): lane %0d block %0d page %0d byte %0d",
                               first * 8 + bits[i], target.lsn, first == 0 ? "header" : "crc",
                               lane, block, page, unit_byte));
      add_read_flip(lane, block, page, unit_byte * 8 + bits[i] % 8);
    end
  endtask

  virtual task run();
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    rfdr_ref_scan_result predicted;
    rfdr_ref_record target;
    int unsigned count;
    bit closed;
    lanes = pick_lanes();
    env.mem.set_backpressure(10);
    fw.init();
    start_log(lanes);
    appends(rng.range(30, 50));
    flush();
    restart();

    walked = model.walk(0, 0, 0, 1'b0);
    count  = walked.recovered.size();
    if (count < 8) begin
      rfdr_log::error($sformatf("no log to corrupt: %s", walked.summary()));
      return;
    end
    target = walked.recovered[rng.range(count / 2, count - 2)];
    corrupt(walked, target);
    // the records from the corrupted one on are lost although a barrier covered them
    model.declare_fault(target.lsn);

    fw.fdr_scan(1'b0, scan);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done || scan.cpl.status != StsOk) begin
      rfdr_log::error("first scan did not complete with OK");
      return;
    end
    predicted = model.last_prediction;
    if (predicted == null || predicted.entries.size() == 0 ||
        predicted.entries[0].cause != CauseCorruptRecord || predicted.last_lsn != target.lsn - 1) begin
      rfdr_log::error({"scenario not reached: the first scan must stop at the corrupted record: ",
                       predicted == null ? "no prediction" : predicted.summary()});
      return;
    end

    // firmware resumes behind the last record recovered, the corrupted one left in the media.
    // The flips are seen by reads only, so the stored walk of the new generation starts at its
    // own first stripe.
    model.resume_behind_read_fault();
    resume(scan);
    start_log(lanes);
    appends(rng.range(10, 20));
    flush();
    restart();
    scan_check(scan, 1'b0);
    predicted = model.last_prediction;
    if (predicted == null) return;
    closed = 1'b0;
    foreach (predicted.entries[i])
      if (predicted.entries[i].closed && predicted.entries[i].cause == CauseCorruptRecord) closed = 1'b1;
    if (!closed || predicted.gap_count != 0 || predicted.last_lsn != sb.log_last)
      rfdr_log::error($sformatf("the second scan must close the corrupted record and end at 0x%08x: %s",
                                sb.log_last, predicted.summary()));
  endtask
endclass

// a power cut while the lanes stand at different points of one stripe: one lane has finished
// its unit and another is still programming the same page
class rfdr_test_power_cut_skew extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  // program statuses spread over two tail times, command takes stalled now and then
  function void skew(rfdr_flash_lane lane);
    lane.jitter = 1'b1;
    lane.program_tail_min = 1;
    lane.program_tail_max = 2 * (ProgramCycles - UnitBeats);
    lane.cmd_stall_pct = 20;
    lane.array_min = ProgramCycles;
    lane.array_max = ProgramCycles;
    lane.read_gap_permille = 0;
    lane.status_delay_max = 0;
    lane.wr_stall_permille = 0;
  endfunction

  virtual task run();
    int unsigned windows[4] = '{0, 512, 2048, 8192};
    rfdr_cmd scan;
    bit reached;
    int unsigned busy_lane;
    int unsigned done_lane;
    lanes = pick_lanes();
    if (lanes < 2) begin
      rfdr_log::error("the case needs two or more lanes");
      return;
    end
    foreach (env.lanes[i]) skew(env.lanes[i]);
    env.mem.set_backpressure(10);
    fw.init();
    start_log(lanes, 256, windows[rng.range(0, 3)]);
    reached = 1'b0;
    fork
      traffic(100000, 0, 3000, 10, 4, 0, 30);
      begin
        longint unsigned start;
        int unsigned skip;
        // pass over a few such moments, so that the cut does not always meet the first one
        skip = rng.range(0, 6);
        start = rfdr_log::now();
        while (!reached && rfdr_log::now() - start < 2_000_000) begin
          bit seen;
          @(posedge env.sys.clk_i);
          if (model.durable_acks == 0) continue;
          seen = 1'b0;
          for (int unsigned i = 0; i < lanes && !seen; i++) begin
            if (!env.lanes[i].program_active) continue;
            for (int unsigned j = 0; j < lanes && !seen; j++) begin
              if (j != i && env.lanes[j].programmed(env.lanes[i].program_block,
                                                    env.lanes[i].program_page)) begin
                seen = 1'b1;
                busy_lane = i;
                done_lane = j;
              end
            end
          end
          if (!seen) continue;
          if (skip == 0) reached = 1'b1;
          else begin
            skip--;
            env.idle(rng.range(500, 3000));
          end
        end
        if (!reached) rfdr_log::error("scenario not reached: the lanes never stood at different points of one stripe");
        else
          rfdr_log::info($sformatf("cut with lane %0d programming %0d/%0d, which lane %0d has finished",
                                   busy_lane, env.lanes[busy_lane].program_block,
                                   env.lanes[busy_lane].program_page, done_lane));
        env.power_cut(rng.range(2, 20));
        stop_traffic();
      end
    join
    after_cut();
    scan_check(scan, 1'b0);
  endtask
endclass

// a mode command whose generation would pass over the checkpoint block waits with LOG_FULL
// until a checkpoint write moves the checkpoint on, and never erases the blocks passed over
class rfdr_test_mode_ckpt_jump extends rfdr_fault_test;
  localparam epoch_t Epoch = 16'd2;
  localparam block_t CkptBlock = 8;
  localparam block_t HeadBlock = 2;
  localparam page_t HeadPage = 5;
  localparam block_t StartBlock = 16;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  task checkpoint(block_t block, bit refused, string what);
    logic [31:0] irq;
    apb.write(RegIrqStatus, 32'h1 << IrqCkptRefused);
    apb.write(RegCkptLsn, 32'd0);
    apb.write(RegCkptEpoch, {16'd0, Epoch});
    apb.write(RegCkptBlock, {16'd0, block});
    env.idle(4);
    apb.read(RegIrqStatus, irq);
    if (irq[IrqCkptRefused] != refused)
      rfdr_log::error($sformatf("checkpoint %s to block %0d: CKPT_REFUSED %0d, expected %0d", what,
                                block, irq[IrqCkptRefused], refused));
  endtask

  function void check_not_erased(string when);
    for (int unsigned lane = 0; lane < TbCfg.Lanes; lane++)
      for (int unsigned block = 0; block < StartBlock; block++)
        if (env.lanes[lane].erased_at.exists(block))
          rfdr_log::error($sformatf("lane %0d erased block %0d %s, which the generation passes over",
                                    lane, block, when));
  endfunction

  virtual task run();
    rfdr_cmd mode;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    int unsigned segment_kib;
    lanes = pick_lanes();
    segment_kib = 256 << rng.range(0, 4);
    fw.init();

    // checkpoint at block 8 through a head moved there, then the head set back to 2/5
    // the CTRL write of the set-up holds the log busy for a few cycles
    fw.wait_quiesced();
    apb.write(RegHead, {16'd0, CkptBlock});
    checkpoint(CkptBlock, 1'b0, "at the head");
    apb.write(RegHead, {8'd0, HeadPage, HeadBlock});
    apb.check(RegHead, {8'd0, HeadPage, HeadBlock}, 32'h00FF_FFFF, "HEAD");
    model.set_head(HeadBlock, HeadPage);
    model.set_walk_start(StartBlock, 0, Epoch);

    fw.fdr_mode(lanes, segment_kib, 0, Epoch, mode);
    env.idle(30_000);
    if (mode.done)
      rfdr_log::error("the mode command completed while the checkpoint lies in the blocks its generation passes over");
    apb.check(RegStatus, 32'h1 << StatusLogFull, 32'h1 << StatusLogFull,
              "STATUS.LOG_FULL while the mode command waits");
    check_not_erased("while the mode command waits");

    // the checkpoint moved on to the head block releases the mode command
    checkpoint(HeadBlock, 1'b0, "onto the head block");
    fw.wait_cmd(mode, 500_000);
    apb.check(RegStatus, 32'h0, 32'h1 << StatusLogFull, "STATUS.LOG_FULL after the release");
    for (int i = 0; i < 20; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (rng.percent(10)) fw.fdr_barrier(1'b1, cmd);
    end
    flush();
    check_not_erased("at any time");
    for (int unsigned lane = 0; lane < lanes; lane++)
      if (!env.lanes[lane].programmed(StartBlock, 0))
        rfdr_log::error($sformatf("lane %0d did not program page 0 of block %0d", lane, StartBlock));

    restart();
    scan_at(scan, 1'b1, StartBlock, 0, Epoch);
    if (scan.done && scan.cpl.status == StsOk) sb.check_scan(scan, 0, 1'b1, env.cqmon.scan_writes);
  endtask
endclass

// the requirements' padding example: a 178-byte burst over three lanes gives 60 bytes a unit,
// the last group holding two pad bytes, and fill bytes after them
class rfdr_test_pad_three_lanes extends rfdr_fault_test;
  localparam int unsigned Burst = 178;
  localparam int unsigned Group = 60;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 400_000;
  endfunction

  function logic [7:0] unit_byte(int unsigned lane, int unsigned index);
    logic [31:0] word;
    word = env.lanes[lane].peek(0, 0, index / 4);
    return word[8*(index%4)+:8];
  endfunction

  virtual task run();
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_cmd scan;
    bytes_t header;
    int unsigned pads;
    lanes = 3;
    fw.init();
    start_log(lanes);
    fw.wait_quiesced();

    // the record, its commit and the end-of-burst record make the burst
    fw.fdr_append(3, 2, Burst - 3 * RecOverhead, append);
    fw.fdr_barrier(1'b1, barrier);
    fw.wait_cmd(barrier);
    fw.wait_quiesced();
    if (!append.done || append.cpl.status != StsOk) return;

    header = rfdr_header_bytes(4'd3, 4'd2, 16'(Burst - 3 * RecOverhead), append.cpl.result);
    foreach (header[k])
      if (unit_byte(k % lanes, k / lanes) != header[k])
        rfdr_log::error($sformatf("stream byte %0d is 0x%02x on lane %0d, header byte 0x%02x", k,
                                  unit_byte(k % lanes, k / lanes), k % lanes, header[k]));
    pads = 0;
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      for (int unsigned index = 0; index < UnitBodyBytes; index++) begin
        int unsigned k;
        logic [7:0] value;
        k = index * lanes + lane;
        value = unit_byte(lane, index);
        if (index < Group && k >= Burst) begin
          pads++;
          if (value != 8'h00)
            rfdr_log::error($sformatf("pad byte %0d of lane %0d is 0x%02x", index, lane, value));
        end else if (index >= Group && value != 8'hFF) begin
          rfdr_log::error($sformatf("fill byte %0d of lane %0d is 0x%02x", index, lane, value));
          break;
        end
      end
    end
    if (pads != 2) rfdr_log::error($sformatf("%0d pad bytes, expected 2", pads));

    // one barrier on an idle log places one commit, so no second stripe is programmed
    for (int unsigned lane = 0; lane < lanes; lane++)
      if (env.lanes[lane].programmed(0, 1))
        rfdr_log::error($sformatf("lane %0d programmed a second stripe after one durable barrier",
                                  lane));
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

function automatic rfdr_test rfdr_make_rule_test(string name, rfdr_env env);
  case (name)
    "reset_first_access": begin
      rfdr_test_reset_first_access test = new(env);
      return test;
    end
    "corrupt_resume": begin
      rfdr_test_corrupt_resume test = new(env);
      return test;
    end
    "power_cut_skew": begin
      rfdr_test_power_cut_skew test = new(env);
      return test;
    end
    "mode_ckpt_jump": begin
      rfdr_test_mode_ckpt_jump test = new(env);
      return test;
    end
    "pad_three_lanes": begin
      rfdr_test_pad_three_lanes test = new(env);
      return test;
    end
    default: return rfdr_make_check_test(name, env);
  endcase
endfunction
