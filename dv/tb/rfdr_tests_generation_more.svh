function automatic string rfdr_write_outcome(bit refused);
  if (refused) return "refused";
  return "accepted";
endfunction

// HEAD and NEXT_LSN written in one quiesced window of a running generation, in either order, then
// appends that wait, a mode command, more logging, a power cut and scans
class rfdr_test_gen_head_lsn extends rfdr_test_next_lsn;
  bit head_first;
  logic [31:0] head;
  bit lsn_refused;

  function new(rfdr_env env);
    string order;
    super.new(env);
    max_cycles = 1_500_000;
    if (!$value$plusargs("order=%s", order)) order = "head";
    head_first = (order == "head");
  endfunction

  task write_head();
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    apb.read(RegHead, head);
    apb.access(1'b1, RegHead, {8'd0, head[23:0]}, unused, slverr, dropped);
    rfdr_log::info($sformatf("HEAD %0d/%0d written back at %0d lanes: pslverr %0d", head[15:0],
                             head[23:16], lanes, slverr));
    if (slverr) begin
      rfdr_log::error("HEAD write refused on a quiesced log", "gen_more:head_write");
      return;
    end
    apb.check(RegHead, {8'd0, head[23:0]}, 32'h00FF_FFFF, "HEAD after the write");
    model.set_head(head[15:0], head[23:16]);
    if (!ends) begin
      model.model.end_generation();
      sb.end_generation();
      ends = 1'b1;
    end
  endtask

  // A write above the value read is refused only while the running generation has a programmed
  // stripe. Once HEAD has ended it, no generation is open and every value is taken.
  task write_lsn();
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    bit refuse;
    kept_records = sb.records;
    kept_last = sb.log_last;
    kept_durable_valid = sb.durable_valid;
    kept_durable_lsn = sb.durable_lsn;
    refuse = !ends && rfdr_lsn_before(read_value, written);
    apb.access(1'b1, RegNextLsn, written, unused, slverr, dropped);
    rfdr_log::info($sformatf("NEXT_LSN 0x%08x written over 0x%08x (%s)%s: pslverr %0d", written,
                             read_value, value, ref_when(ends, " after the HEAD write"), slverr));
    if (slverr != refuse)
      rfdr_log::error($sformatf("NEXT_LSN write of 0x%08x over 0x%08x %s, expected %s", written,
                                read_value, rfdr_write_outcome(slverr),
                                rfdr_write_outcome(refuse)), "gen_more:next_lsn_write");
    lsn_refused = slverr;
    if (slverr) begin
      apb.check(RegNextLsn, read_value, 32'hFFFF_FFFF, "NEXT_LSN after a refused write");
      return;
    end
    apb.check(RegNextLsn, written, 32'hFFFF_FFFF, "NEXT_LSN after the write");
    sb.resume(written);
    if (!ends && rfdr_lsn_before(written, read_value)) begin
      model.model.end_generation();
      sb.end_generation();
      ends = 1'b1;
    end
  endtask

  virtual task run();
    lanes = pick_lanes();
    if (!$value$plusargs("reopen_lanes=%d", reopen_lanes)) reopen_lanes = lanes;
    epoch = epoch_t'(rng.range(0, 200));
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    fw.init();
    start_log(lanes, 256, 0, epoch);
    records(rng.range(8, 20));
    flush();

    apb.read(RegNextLsn, read_value);
    if (read_value != sb.next_lsn)
      rfdr_log::error($sformatf("NEXT_LSN reads 0x%08x, the completions give 0x%08x", read_value,
                                sb.next_lsn));
    written = pick(read_value);
    if (head_first) begin
      write_head();
      write_lsn();
    end else begin
      write_lsn();
      write_head();
    end
    if (!ends) begin
      rfdr_log::error("the writes left the generation running");
      return;
    end

    after_write();
    if (stalled) return;

    // a generation that names the last LSN before it joins the first one's scan
    if (lsn_refused || written == read_value) waiting = -1;
    records(rng.range(6, 16));
    flush();
    env.power_cut();
    after_cut();
    scan_generations();
  endtask
endclass

// helpers for a generation ended on a quiesced log and records that wait for the next one
class rfdr_gen_wait_test extends rfdr_ref_test;
  localparam int unsigned AppendCycles = 5_000;
  int unsigned programs_at_write;
  epoch_t epoch;
  rfdr_cmd staged[$];
  rfdr_cmd durables[$];
  // lazy barriers with no durable barrier ahead of them, which need no generation to complete
  rfdr_cmd lazies[$];
  int unsigned refused_total;

  function new(rfdr_env env);
    super.new(env);
  endfunction

  function int unsigned programs();
    int unsigned count;
    count = 0;
    foreach (env.lanes[i]) count += env.lanes[i].programs;
    return count;
  endfunction

  function void shake(rfdr_flash_lane lane);
    lane.jitter = 1'b1;
    lane.read_gap_permille = 20;
    lane.read_gap_max = 97;
    lane.array_min = 1;
    lane.array_max = 2 * ProgramCycles;
    lane.status_delay_max = 600;
    lane.program_tail_min = 1;
    lane.program_tail_max = 2 * (ProgramCycles - UnitBeats);
    lane.cmd_stall_pct = 30;
    lane.wr_stall_permille = 5;
  endfunction

  task records(int unsigned count, int unsigned max_len = 3000);
    rfdr_cmd cmd;
    for (int unsigned i = 0; i < count; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, max_len), cmd);
      if (rng.percent(15)) fw.fdr_barrier(1'b1, cmd);
    end
  endtask

  task wait_short(rfdr_cmd cmd, int unsigned cycles = AppendCycles);
    for (int unsigned waited = 0; !cmd.done && waited < cycles && fw.up; waited += 50)
      env.idle(50);
  endtask

  // HEAD written back as read, or moved on within its group of 16 blocks, which leaves the
  // start of the next generation where it was
  task write_head(bit forward, bit expect_refused = 1'b0);
    logic [31:0] head;
    logic [31:0] value;
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    bit [15:0] block;
    bit [7:0] page;
    apb.read(RegHead, head);
    block = head[15:0];
    page = head[23:16];
    if (forward && !(page == 0 && block % GenerationBlocks == 0)) begin
      block = rng.range(block, (block / GenerationBlocks + 1) * GenerationBlocks - 1);
      page = 8'(rng.range(block == head[15:0] ? page : 0, RfdrDefaultCfg.PagesPerBlock - 1));
    end
    value = {8'd0, page, block};
    apb.access(1'b1, RegHead, value, unused, slverr, dropped);
    rfdr_log::info($sformatf("HEAD %0d/%0d written over %0d/%0d: pslverr %0d", block, page,
                             head[15:0], head[23:16], slverr));
    if (slverr != expect_refused)
      rfdr_log::error($sformatf("HEAD write of %0d/%0d %s, expected %s", block, page,
                                rfdr_write_outcome(slverr),
                                rfdr_write_outcome(expect_refused)), "gen_more:head_write");
    if (slverr) begin
      apb.check(RegHead, head, 32'h00FF_FFFF, "HEAD after a refused write");
      return;
    end
    apb.check(RegHead, value, 32'h00FF_FFFF, "HEAD after the write");
    model.set_head(block, page);
    model.model.end_generation();
    sb.end_generation();
    programs_at_write = programs();
  endtask

  // An append that the staging window may refuse must complete before the next command, so
  // that the scoreboard can take its LSN back.
  task stage_append(int unsigned len, int expect_status = -1);
    rfdr_cmd cmd;
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd, expect_status);
    staged.push_back(cmd);
    wait_short(cmd);
    if (!cmd.done)
      rfdr_log::error($sformatf("%s with no generation open has no completion after %0d cycles",
                                cmd.describe(), AppendCycles), "gen_more:waiting");
  endtask

  task stage_barrier(bit durable);
    rfdr_cmd cmd;
    fw.fdr_barrier(durable, cmd);
    if (durable) begin
      durables.push_back(cmd);
    end else begin
      if (durables.size() == 0) lazies.push_back(cmd);
      wait_short(cmd, 200);
    end
  endtask

  function int unsigned count_status(rfdr_cmd cmds[$], logic [7:0] status);
    int unsigned count;
    count = 0;
    foreach (cmds[i]) if (cmds[i].done && cmds[i].cpl.status == status) count++;
    return count;
  endfunction

  function int unsigned records_waiting();
    int unsigned count;
    count = 0;
    foreach (staged[i]) if (staged[i].done && staged[i].cpl.status == StsOk) count++;
    return count;
  endfunction

  // nothing is programmed, durable barriers wait and the log is not quiesced
  task check_waiting();
    logic [31:0] status;
    int unsigned done_durables;
    done_durables = 0;
    foreach (durables[i]) if (durables[i].done) done_durables++;
    apb.read(RegStatus, status);
    rfdr_log::info($sformatf(
                   "%0d appends with no generation open, %0d staged, %0d NO_GENERATION, %0d of %0d durable barriers done, %0d units programmed since, STATUS 0x%08x",
                   staged.size(), records_waiting(), count_status(staged, StsNoGeneration),
                   done_durables, durables.size(), programs() - programs_at_write, status));
    if (programs() != programs_at_write)
      rfdr_log::error($sformatf("%0d units programmed with no generation open",
                                programs() - programs_at_write), "gen_more:waiting");
    if (done_durables != 0)
      rfdr_log::error($sformatf("%0d durable barriers completed with no generation open",
                                done_durables), "gen_more:waiting");
    if ((records_waiting() != 0 || durables.size() != 0) && status[StatusQuiesced])
      rfdr_log::error("STATUS.QUIESCED set while records wait for a generation",
                      "gen_more:waiting");
    foreach (lazies[i])
      if (!lazies[i].done)
        rfdr_log::error($sformatf("%s with its cover staged and no barrier ahead has no completion",
                                  lazies[i].describe()), "gen_more:waiting");
  endtask

  // The mode command opens a generation for the records that wait and completes once they are
  // programmed and the log is quiesced, so the barriers that waited complete before it.
  task reopen(int unsigned new_lanes, int unsigned segment_kib, int unsigned window,
              epoch_t new_epoch, output rfdr_cmd mode);
    longint unsigned start;
    bit all_done;
    fw.fdr_mode(new_lanes, segment_kib, window, new_epoch, mode);
    if (fw.hold_doorbell) begin
      fw.hold_doorbell = 1'b0;
      fw.ring();
    end
    start = rfdr_log::now();
    forever begin
      all_done = mode.done;
      foreach (durables[i]) all_done &= durables[i].done;
      if (all_done || !fw.up || rfdr_log::now() - start > 400_000) break;
      env.idle(100);
    end
    if (!all_done) begin
      rfdr_log::error($sformatf("mode command done %0d and %0d of %0d waiting durable barriers done %0d cycles after it was posted",
                                mode.done, durables.size() - count_pending(durables),
                                durables.size(), rfdr_log::now() - start), "gen_more:mode");
      return;
    end
    rfdr_log::info($sformatf("mode command (%0d lanes, %0d KiB, window %0d, epoch %0d) completes %s at cycle %0d",
                             new_lanes, segment_kib, window, new_epoch,
                             rfdr_status_name(mode.cpl.status), mode.cq_cycle));
    if (mode.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("mode command with records waiting completes %s",
                                rfdr_status_name(mode.cpl.status)), "gen_more:mode");
      return;
    end
    foreach (durables[i]) begin
      if (durables[i].cpl.status != StsOk)
        rfdr_log::error($sformatf("%s that waited completes %s", durables[i].describe(),
                                  rfdr_status_name(durables[i].cpl.status)), "gen_more:mode");
      else if (durables[i].cq_cycle > mode.cq_cycle)
        rfdr_log::error($sformatf("%s that waited completes at cycle %0d, after the mode command at %0d",
                                  durables[i].describe(), durables[i].cq_cycle, mode.cq_cycle),
                        "gen_more:mode");
    end
    apb.check(RegMode, {16'(segment_kib), 13'd0, 3'(new_lanes)}, 32'hFFFF_0007,
              "MODE after the mode command");
    apb.check(RegGroupCommit, window, 32'hFFFF_FFFF, "GROUP_COMMIT after the mode command");
    refused_total += count_status(staged, StsNoGeneration);
    staged.delete();
    durables.delete();
    lazies.delete();
  endtask

  function int unsigned count_pending(rfdr_cmd cmds[$]);
    int unsigned count;
    count = 0;
    foreach (cmds[i]) if (!cmds[i].done) count++;
    return count;
  endfunction

  // scan from the first generation, which every later one joins
  task scan_from_start(output rfdr_cmd scan);
    scan_at(scan, 1'b1, 0, 0, epoch);
    if (scan.done && scan.cpl.status == StsOk)
      sb.check_scan(scan, 0, 1'b0, env.cqmon.scan_writes);
    else if (scan.done)
      rfdr_log::error($sformatf("scan completes %s", rfdr_status_name(scan.cpl.status)));
  endtask
endclass

// At two to four lanes and a group-commit window above zero, a HEAD write ends the generation,
// appends and barriers wait, and a mode command with another lane count and window logs them
// ahead of its own generation. With +from_reset they are posted before the first mode command
// after reset, which MODE shows at one lane, and that command opens two to four lanes. Logging
// goes on until a power cut after a durable completion.
class rfdr_test_gen_staged_lanes extends rfdr_gen_wait_test;
  bit from_reset;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
    from_reset = $test$plusargs("from_reset");
  endfunction

  virtual task run();
    int unsigned windows[4] = '{100, 1000, 2048, 8192};
    int unsigned reopen_lanes;
    int unsigned capacity;
    int unsigned count;
    int unsigned waiting;
    rfdr_cmd mode;
    rfdr_cmd scan;
    if (!$value$plusargs("lanes=%d", lanes)) lanes = rng.range(2, TbCfg.Lanes);
    if (!$value$plusargs("reopen_lanes=%d", reopen_lanes))
      reopen_lanes = (lanes + rng.range(0, TbCfg.Lanes - 2)) % TbCfg.Lanes + 1;
    epoch = epoch_t'(rng.range(0, 200));
    env.mem.set_backpressure(10);
    env.mem.read_jitter = 100;
    fw.sq_log2 = 6;
    fw.init();
    if (from_reset) begin
      reopen_lanes = lanes;
      capacity = UnitBodyBytes;
      programs_at_write = programs();
    end else begin
      start_log(lanes, 256, windows[rng.range(0, 3)], epoch);
      records(rng.range(6, 14));
      flush();
      write_head(1'b0);
      capacity = lanes * UnitBodyBytes;
    end
    count = rng.range(4, 10);
    for (int unsigned i = 0; i < count; i++) begin
      stage_append(rng.range(0, capacity / 3));
      if (rng.percent(30)) stage_barrier(1'b1);
      else if (rng.percent(10)) stage_barrier(1'b0);
    end
    stage_barrier(1'b1);
    env.idle(rng.range(100, 3000));
    check_waiting();
    waiting = records_waiting();

    // the scan starts with the first generation's epoch, which after reset is this command's
    reopen(reopen_lanes, rng.percent(50) ? 256 : 512, windows[rng.range(0, 3)],
           from_reset ? epoch : epoch + 1, mode);
    if (!mode.done || mode.cpl.status != StsOk) return;

    traffic_until_cut(CutAfterSomeAck, rng.range(300, 3000));
    after_cut();
    scan_from_start(scan);
    if (model.last_prediction != null && waiting != 0 &&
        model.last_prediction.generation_starts.size() < (from_reset ? 2 : 3))
      rfdr_log::error({"scenario not reached: the scan should pass the generation of the records that waited and the mode command's own: ",
                       model.last_prediction.summary()});
  endtask
endclass

// A power cut while records and durable barriers wait for a generation (+cut=waiting), or at a
// random cycle after the mode command that opens one for them (+cut=mode). The scan must
// recover every acknowledged record. Firmware then resumes at another lane count, logs, cuts
// power again and scans both.
class rfdr_test_gen_cut_waiting extends rfdr_gen_wait_test;
  string cut;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
    if (!$value$plusargs("cut=%s", cut)) cut = "waiting";
  endfunction

  virtual task run();
    int unsigned windows[3] = '{0, 1000, 4096};
    int unsigned reopen_lanes;
    int unsigned delay;
    lsn_t last_programmed;
    rfdr_cmd mode;
    rfdr_cmd scan;
    lanes = pick_lanes();
    if (!$value$plusargs("reopen_lanes=%d", reopen_lanes)) reopen_lanes = rng.range(1, TbCfg.Lanes);
    epoch = epoch_t'(rng.range(0, 200));
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    fw.init();
    start_log(lanes, 256, windows[rng.range(0, 2)], epoch);
    records(rng.range(6, 14));
    flush();
    last_programmed = sb.log_last;

    write_head(rng.percent(50));
    for (int unsigned i = rng.range(3, 8); i > 0; i--) begin
      stage_append(rng.range(0, lanes * UnitBodyBytes / 4));
      if (rng.percent(40)) stage_barrier(1'b1);
    end
    stage_barrier(1'b1);
    check_waiting();

    // The command keeps the lane count, so that the generation it opens for the waiting records
    // is its own and the cut leaves no closed generation part-programmed.
    if (cut == "mode") begin
      fw.fdr_mode(lanes, 256, windows[rng.range(0, 2)], epoch + 1, mode);
      delay = rng.range(0, 20_000);
      // or a few cycles after firmware has taken a waiting barrier's completion
      if (rng.percent(50)) begin
        rfdr_cmd target;
        target = durables[rng.range(0, durables.size() - 1)];
        wait_short(target, 200_000);
        if (!target.done)
          rfdr_log::error($sformatf("%s that waited has no completion after the mode command",
                                    target.describe()), "gen_more:mode");
        delay = rng.range(0, 40);
      end
    end else begin
      delay = rng.range(0, 4_000);
    end
    env.idle(delay);
    rfdr_log::info($sformatf("power cut %0d cycles later, %0d of %0d waiting durable barriers done%s",
                             delay, durables.size() - count_pending(durables), durables.size(),
                             cut == "mode" ? $sformatf(", mode command done %0d", mode.done) : ""));
    env.power_cut(rng.range(2, 50));
    after_cut();
    scan_from_start(scan);
    if (!scan.done || scan.cpl.status != StsOk) return;
    // nothing was programmed while the records waited
    if (cut != "mode" && (scan.cpl.w2 != last_programmed || !scan.cpl.w3[17] || scan.cpl.w3[15:0] != 0))
      rfdr_log::error($sformatf("the scan after a cut with records waiting ends at 0x%08x (any %0d, %0d gaps), the last LSN programmed is 0x%08x",
                                scan.cpl.w2, scan.cpl.w3[17], scan.cpl.w3[15:0], last_programmed),
                      "gen_more:cut_scan");

    staged.delete();
    durables.delete();
    resume(scan);
    start_log(reopen_lanes, 512, windows[rng.range(0, 2)], epoch + 2);
    traffic_until_cut(CutAfterSomeAck, rng.range(300, 3000));
    after_cut();
    scan_from_start(scan);
  endtask
endclass

// Rounds of HEAD writes, one or two in a row and some moved on within their group of blocks,
// some followed by a NEXT_LSN write of the value read, on lanes with random timing. Appends of
// random sizes and barriers behind each reach past the staging window, so that some complete
// NO_GENERATION. While records wait, HEAD and NEXT_LSN writes and a scan command are refused. A
// mode command with random lanes then logs what waits, in some rounds posted in the same
// doorbell as the appends. A power cut after a durable completion ends the run, and one scan
// reads every generation.
class rfdr_test_gen_head_series extends rfdr_gen_wait_test;
  int unsigned rounds;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_000_000;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
  endfunction

  task refused_while_waiting();
    logic [31:0] next;
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    rfdr_cmd scan;
    write_head(rng.percent(50), 1'b1);
    apb.read(RegNextLsn, next);
    apb.access(1'b1, RegNextLsn, next + rng.range(0, 1), unused, slverr, dropped);
    if (!slverr)
      rfdr_log::error("NEXT_LSN write accepted while records wait for a generation",
                      "gen_more:next_lsn_write");
    apb.check(RegNextLsn, next, 32'hFFFF_FFFF, "NEXT_LSN after a write while records wait");
    fw.fdr_scan(1'b0, scan, StsNotQuiesced);
    wait_short(scan);
    if (!scan.done)
      rfdr_log::error("scan command with records waiting has no completion",
                      "gen_more:scan_refused");
  endtask

  // equal to the value read, so that the next generation still names the last LSN before it
  task write_lsn_equal();
    logic [31:0] next;
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    apb.read(RegNextLsn, next);
    apb.access(1'b1, RegNextLsn, next, unused, slverr, dropped);
    rfdr_log::info($sformatf("NEXT_LSN 0x%08x written back with no generation open: pslverr %0d",
                             next, slverr));
    if (slverr) begin
      rfdr_log::error("NEXT_LSN write refused on a quiesced log with no generation open",
                      "gen_more:next_lsn_write");
      return;
    end
    apb.check(RegNextLsn, next, 32'hFFFF_FFFF, "NEXT_LSN after the write");
    sb.resume(next);
  endtask

  // records sure to be staged, a durable barrier and one append past the window, held for one
  // doorbell with the mode command that the caller posts behind them
  task stage_batch(int unsigned capacity);
    rfdr_cmd cmd;
    int unsigned len;
    fw.hold_doorbell = 1'b1;
    for (int i = rng.range(1, 3); i > 0; i--) begin
      len = rng.range(0, capacity / 4);
      if (sb.staged_bytes + RecOverhead + len + 12 > capacity) break;
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd, StsOk);
      staged.push_back(cmd);
    end
    if (rng.percent(50)) fw.fdr_barrier(1'b0, cmd);
    fw.fdr_barrier(1'b1, cmd);
    durables.push_back(cmd);
    len = 2 * capacity - sb.staged_bytes - RecOverhead + rng.range(1, 400);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd, StsNoGeneration);
    staged.push_back(cmd);
    rfdr_log::info($sformatf("%0d appends and the mode command in one doorbell", staged.size()));
  endtask

  task stage_round(int unsigned capacity);
    int unsigned len;
    int unsigned sure;
    // within the first stripe and ahead of any commit every record is staged
    sure = 0;
    for (int i = rng.range(1, 3); i > 0; i--) begin
      len = rng.range(0, capacity / 4);
      if (sb.staged_bytes + RecOverhead + len + 12 > capacity) break;
      stage_append(len, StsOk);
      sure++;
    end
    for (int i = rng.range(1, 5); i > 0; i--) begin
      case (rng.range(0, 5))
        0: stage_barrier(1'b1);
        1: stage_barrier(1'b0);
        default: stage_append(rng.range(0, capacity));
      endcase
    end
    // past two stripes: refused, with no LSN taken
    len = rng.range(1, 400);
    if (sb.staged_bytes + RecOverhead < 2 * capacity) len += 2 * capacity - sb.staged_bytes - RecOverhead;
    stage_append(len, StsNoGeneration);
    stage_append(rng.range(0, 200));
    stage_barrier(1'b1);
  endtask

  virtual task run();
    int unsigned windows[3] = '{0, 512, 2048};
    int unsigned mode_lanes;
    int unsigned next_lanes;
    int unsigned segments[2] = '{256, 512};
    rfdr_cmd mode;
    rfdr_cmd scan;
    lanes = pick_lanes();
    foreach (env.lanes[i]) shake(env.lanes[i]);
    env.mem.set_backpressure(10);
    env.mem.read_jitter = 150;
    epoch = epoch_t'(rng.range(0, 200));
    fw.sq_log2 = 6;
    fw.init();
    start_log(lanes, 256, windows[rng.range(0, 2)], epoch);
    mode_lanes = lanes;
    records(rng.range(4, 10));
    flush();

    for (int unsigned round = 0; round < rounds && fw.up; round++) begin
      write_head(rng.percent(50));
      if (rng.percent(50)) write_head(rng.percent(50));
      if (rng.percent(30)) write_lsn_equal();
      if (rng.percent(40)) begin
        stage_batch(mode_lanes * UnitBodyBytes);
      end else begin
        stage_round(mode_lanes * UnitBodyBytes);
        check_waiting();
        if (records_waiting() != 0) refused_while_waiting();
      end

      next_lanes = rng.range(1, TbCfg.Lanes);
      reopen(next_lanes, segments[rng.range(0, 1)], windows[rng.range(0, 2)],
             epoch + round + 1, mode);
      if (!mode.done || mode.cpl.status != StsOk) return;
      mode_lanes = next_lanes;
      records(rng.range(2, 6));
      flush();
    end
    if (refused_total < rounds)
      rfdr_log::error($sformatf("scenario not reached: %0d appends refused in %0d rounds",
                                refused_total, rounds));

    traffic_until_cut(CutAfterSomeAck, rng.range(300, 3000));
    after_cut();
    scan_from_start(scan);
    if (model.last_prediction != null &&
        model.last_prediction.generation_starts.size() < rounds + 1)
      rfdr_log::error({"scenario not reached: the scan should pass a generation for each round: ",
                       model.last_prediction.summary()});
  endtask
endclass

function automatic rfdr_test rfdr_make_generation_more_test(string name, rfdr_env env);
  case (name)
    "gen_head_lsn": begin
      rfdr_test_gen_head_lsn test = new(env);
      return test;
    end
    "gen_staged_lanes": begin
      rfdr_test_gen_staged_lanes test = new(env);
      return test;
    end
    "gen_cut_waiting": begin
      rfdr_test_gen_cut_waiting test = new(env);
      return test;
    end
    "gen_head_series": begin
      rfdr_test_gen_head_series test = new(env);
      return test;
    end
    default: return rfdr_make_scan_more_test(name, env);
  endcase
endfunction
