// NEXT_LSN written below, above or at the value read in a running generation, or below it in
// media fault while an erase is under way, then logging, a power cut and scans
class rfdr_test_next_lsn extends rfdr_fault_test;
  localparam int unsigned WaitCycles = 30_000;
  localparam int unsigned AppendCycles = 5_000;
  string value;
  bit fault;
  int unsigned reopen_lanes;
  epoch_t epoch;
  lsn_t read_value;
  lsn_t written;
  bit ends;
  // the generation of the first record after the write, when that is not the running one
  int waiting = -1;
  int unsigned programs_at_write;
  bit stalled;
  // durable barriers behind the appends, 16 filling the barrier slots and a 17th refused
  int unsigned durable_count;

  // the log as the scoreboard held it before the write, for a scan that stops ahead of it
  rfdr_cmd kept_records[lsn_t];
  lsn_t kept_last;
  bit kept_durable_valid;
  lsn_t kept_durable_lsn;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
    if (!$value$plusargs("value=%s", value)) value = "one";
    fault = $test$plusargs("fault");
    if (!$value$plusargs("barriers=%d", durable_count)) durable_count = 1;
    // the erase-ahead of the second segment is still under way when the media fault is seen
    if (fault) erase_cycles = 200_000;
  endfunction

  function int unsigned programs();
    int unsigned count;
    count = 0;
    foreach (env.lanes[i]) count += env.lanes[i].programs;
    return count;
  endfunction

  function bit erasing();
    foreach (env.lanes[i]) if (env.lanes[i].erase_active) return 1'b1;
    return 1'b0;
  endfunction

  task records(int unsigned count);
    rfdr_cmd cmd;
    for (int unsigned i = 0; i < count; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (rng.percent(15)) fw.fdr_barrier(1'b1, cmd);
    end
  endtask

  function lsn_t pick(lsn_t from);
    case (value)
      "many": return from - rng.range(2, from - 1);
      "zero": return 32'h0;
      "above": return from + rng.range(1, 1000);
      "equal": return from;
      default: return from - 1;
    endcase
  endfunction

  // swap the scoreboard's log for the one kept at the write, and back
  function void swap_log();
    rfdr_cmd records_now[lsn_t];
    lsn_t last_now;
    bit durable_valid_now;
    lsn_t durable_lsn_now;
    records_now = sb.records;
    last_now = sb.log_last;
    durable_valid_now = sb.durable_valid;
    durable_lsn_now = sb.durable_lsn;
    sb.records = kept_records;
    sb.log_last = kept_last;
    sb.log_any = sb.records.exists(kept_last);
    sb.durable_valid = kept_durable_valid;
    sb.durable_lsn = kept_durable_lsn;
    kept_records = records_now;
    kept_last = last_now;
    kept_durable_valid = durable_valid_now;
    kept_durable_lsn = durable_lsn_now;
  endfunction

  task write_next_lsn();
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    kept_records = sb.records;
    kept_last = sb.log_last;
    kept_durable_valid = sb.durable_valid;
    kept_durable_lsn = sb.durable_lsn;
    apb.access(1'b1, RegNextLsn, written, unused, slverr, dropped);
    rfdr_log::info($sformatf("NEXT_LSN 0x%08x written over 0x%08x (%s) at %0d lanes%s: pslverr %0d",
                             written, read_value, value, lanes,
                             ref_when(fault, " in media fault"), slverr));

    // refused above the value read once a stripe is programmed, outside media fault
    if (value == "above" && !fault) begin
      if (!slverr)
        rfdr_log::error($sformatf("NEXT_LSN write of 0x%08x above 0x%08x accepted after a programmed stripe",
                                  written, read_value), "next_lsn:refused");
      apb.check(RegNextLsn, read_value, 32'hFFFF_FFFF, "NEXT_LSN after a refused write");
      return;
    end
    if (slverr)
      rfdr_log::error($sformatf("NEXT_LSN write of 0x%08x over 0x%08x refused", written,
                                read_value), "next_lsn:refused");
    apb.check(RegNextLsn, written, 32'hFFFF_FFFF, "NEXT_LSN after the write");
    sb.resume(written);
    ends = !fault && rfdr_lsn_before(written, read_value);
    if (ends) begin
      model.model.end_generation();
      sb.end_generation();
    end
  endtask

  // An append behind the end of a generation may be refused, which the scoreboard can take back
  // only before the next command, so each is given time to complete.
  task wait_short(rfdr_cmd cmd);
    for (int unsigned waited = 0; !cmd.done && waited < AppendCycles; waited += 100) env.idle(100);
  endtask

  function int unsigned refused(rfdr_cmd cmds[$]);
    int unsigned count;
    count = 0;
    foreach (cmds[i]) if (cmds[i].done && cmds[i].cpl.status == StsNoGeneration) count++;
    return count;
  endfunction

  // appends and durable barriers behind the write, then a mode command
  task after_write();
    rfdr_cmd appends[$];
    rfdr_cmd cmd;
    rfdr_cmd barrier;
    rfdr_cmd lone;
    rfdr_cmd durables[$];
    rfdr_cmd mode;
    logic [31:0] status;
    int unsigned waited;
    int unsigned bytes;
    programs_at_write = programs();

    // an accepted write leaves the next barrier without a cover, a refused one keeps it
    fw.fdr_barrier(!ends, lone);
    bytes = 0;
    for (int i = rng.range(3, 8); i > 0; i--) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      appends.push_back(cmd);
      bytes += RecOverhead + cmd.payload.size();
      if (ends) wait_short(cmd);
    end
    if (ends) waiting = model.model.current.index;

    // the lone barrier leaves its slot before the durable ones fill the tracker
    if (ends) wait_short(lone);
    for (int i = 0; i < durable_count; i++) begin
      fw.fdr_barrier(1'b1, cmd);
      durables.push_back(cmd);
      if (cmd.expect_status != StsNoGeneration) barrier = cmd;
    end

    // the commands behind a refused barrier go on
    if (ends && durable_count > TbCfg.BarrierSlots) begin
      for (int i = 0; i < 2; i++) begin
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
        appends.push_back(cmd);
        bytes += RecOverhead + cmd.payload.size();
        wait_short(cmd);
      end
    end
    waited = 0;
    while (!barrier.done && waited < WaitCycles) begin
      env.idle(100);
      waited += 100;
    end
    if (!lone.done)
      rfdr_log::error($sformatf("%s right after the write not complete after %0d cycles",
                                lone.describe(), waited), "next_lsn:cover");
    else
      rfdr_log::info($sformatf("%s right after the write completes %s with cover 0x%08x",
                               lone.describe(), rfdr_status_name(lone.cpl.status),
                               lone.cpl.result));

    if (ends) begin
      // no generation is open: the appends complete or are refused, the barriers and the records
      // wait, and a barrier that finds every slot taken is refused
      foreach (appends[i])
        if (!appends[i].done)
          rfdr_log::error($sformatf("%s behind the write has no completion after %0d cycles",
                                    appends[i].describe(), WaitCycles), "next_lsn:waiting");
      foreach (durables[i]) begin
        if (durables[i].expect_status == StsNoGeneration) begin
          if (!durables[i].done)
            rfdr_log::error($sformatf("%s behind %0d waiting barriers has no completion",
                                      durables[i].describe(), TbCfg.BarrierSlots),
                            "next_lsn:waiting");
        end else if (durables[i].done && durables[i].cpl.status != StsNoGeneration) begin
          rfdr_log::error($sformatf("%s completed %0d cycles after it was posted, with no generation open",
                                    durables[i].describe(),
                                    durables[i].done_cycle - durables[i].submit_cycle),
                          "next_lsn:waiting");
        end
      end
      if (programs() != programs_at_write)
        rfdr_log::error($sformatf("%0d units programmed after the write ended the generation",
                                  programs() - programs_at_write), "next_lsn:waiting");
      apb.read(RegStatus, status);
      if (status[StatusQuiesced])
        rfdr_log::error("STATUS.QUIESCED set while records wait for a generation",
                        "next_lsn:waiting");
      rfdr_log::info($sformatf("%0d appends of %0d stream bytes and %0d durable barriers behind the write (%0d a stripe), %0d appends and %0d barriers refused, last waiting barrier done %0d after %0d cycles, STATUS 0x%08x",
                               appends.size(), bytes, durables.size(), lanes * UnitBodyBytes,
                               refused(appends), refused(durables), barrier.done, waited, status));
      if (durable_count > TbCfg.BarrierSlots && refused(durables) == 0)
        rfdr_log::error("scenario not reached: no barrier refused for want of a slot",
                        "scenario:slots_full");
    end else if (!barrier.done) begin
      rfdr_log::error($sformatf("%s behind the write not complete after %0d cycles",
                                barrier.describe(), WaitCycles), "next_lsn:waiting");
    end

    fw.fdr_mode(reopen_lanes, 256, 0, epoch + 1, mode);
    waited = 0;
    while (!(mode.done && barrier.done) && waited < 500_000) begin
      env.idle(100);
      waited += 100;
    end
    if (!mode.done || !barrier.done) begin
      rfdr_log::error($sformatf("mode command done %0d and %s done %0d after %0d cycles",
                                mode.done, barrier.describe(), barrier.done, waited),
                      "next_lsn:mode");
      stalled = 1'b1;
      return;
    end
    rfdr_log::info($sformatf("mode command completes %s at cycle %0d, the barrier %s at %0d",
                             rfdr_status_name(mode.cpl.status), mode.cq_cycle,
                             rfdr_status_name(barrier.cpl.status), barrier.cq_cycle));
    if (mode.cpl.status != StsOk)
      rfdr_log::error($sformatf("mode command after the write completes %s",
                                rfdr_status_name(mode.cpl.status)), "next_lsn:mode");
    // the command waits for the log to be quiesced, which no completion still to be written allows
    else if (ends && barrier.cq_cycle > mode.cq_cycle)
      rfdr_log::error($sformatf("the barrier that waited completes at cycle %0d, after the mode command at %0d",
                                barrier.cq_cycle, mode.cq_cycle), "next_lsn:mode");
  endtask

  task reach_fault();
    int unsigned lane;
    int unsigned page;
    bit seen;
    lane = rng.range(0, lanes - 1);
    page = rng.range(1, 3);
    env.lanes[lane].program_fails_at[env.lanes[lane].key(0, page)] = 1'b1;
    env.lanes[lane].program_fails_at[env.lanes[lane].key(first_spare, page)] = 1'b1;
    env.lanes[lane].program_fails_at[env.lanes[lane].key(first_spare + 1, page)] = 1'b1;
    rfdr_log::info($sformatf("program fails at page %0d of block 0 and both spares on lane %0d",
                             page, lane));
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
  endtask

  // first block of a generation opened behind the first one of the walk
  function block_t next_start(rfdr_ref_scan_result walked);
    bit [15:0] block;
    bit [7:0] page;
    bit [15:0] unused;
    bit [15:0] start;
    foreach (walked.stripes[i]) begin
      if (walked.stripes[i].generation != 0) break;
      block = walked.stripes[i].block;
      page = walked.stripes[i].page;
    end
    unused = 0;
    model.geometry.step(block, page, unused);
    model.log_check.boundary(block, page, start);
    return start;
  endfunction

  // A scan from the first generation follows into the next only where its start names the last
  // LSN recovered, so the generation opened behind a write below it is scanned from its own start.
  task scan_generations();
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    rfdr_ref_generation opened;
    bit joined;
    bit any_before;
    lsn_t last_before;
    block_t start;

    if (waiting < 0) begin
      scan_at(scan, 1'b1, 0, 0, epoch);
      if (scan.done && scan.cpl.status == StsOk)
        sb.check_scan(scan, 0, !fault, env.cqmon.scan_writes);
      if (model.last_prediction != null &&
          (!model.last_prediction.any || model.last_prediction.last_lsn != sb.log_last ||
           model.last_prediction.generation_starts.size() < 2))
        rfdr_log::error({"scenario not reached: the scan does not reach the last record appended: ",
                         model.last_prediction.summary()});
      return;
    end

    opened = model.model.generations[waiting];
    walked = model.walk(0, 0, epoch, 1'b0);
    any_before = 1'b0;
    foreach (walked.parsed[i]) begin
      if (walked.parsed[i].generation == 0 && walked.parsed[i].host()) begin
        last_before = walked.parsed[i].lsn;
        any_before = 1'b1;
      end
    end
    if (walked.stripes.size() == 0 || !any_before) begin
      rfdr_log::error({"no record of the first generation on the media: ", walked.summary()});
      return;
    end
    joined = opened.prev_last == last_before;
    rfdr_log::info($sformatf("the first generation ends at LSN 0x%08x and %s names 0x%08x%s",
                             last_before, opened.describe(), opened.prev_last,
                             ref_when(joined, ", so one scan reads both")));
    if (!fault && joined)
      rfdr_log::error("the generation opened behind the write names the last LSN of the one before");

    // from the first generation's start
    foreach (model.model.generations[i]) model.model.generations[i].in_scope = joined || i < waiting;
    scan_at(scan, 1'b1, 0, 0, epoch);
    if (scan.done && scan.cpl.status == StsOk) begin
      if (!joined) swap_log();
      sb.check_scan(scan, 0, !fault, env.cqmon.scan_writes);
      if (!joined) swap_log();
    end
    if (!fault && model.last_prediction != null &&
        (!model.last_prediction.any || model.last_prediction.last_lsn != read_value - 1))
      rfdr_log::error($sformatf("scenario not reached: the first scan should end at LSN 0x%08x: %s",
                                read_value - 1, model.last_prediction.summary()));

    // from the start of the generation opened behind the write
    start = next_start(walked);
    foreach (model.model.generations[i]) model.model.generations[i].in_scope = i >= waiting;
    scan_at(scan, 1'b1, start, 0, opened.epoch);
    if (scan.done && scan.cpl.status == StsOk)
      sb.check_scan(scan, written, 1'b1, env.cqmon.scan_writes);
    if (model.last_prediction != null &&
        (!model.last_prediction.any || model.last_prediction.last_lsn != sb.log_last))
      rfdr_log::error($sformatf("scenario not reached: the scan from block %0d should end at LSN 0x%08x: %s",
                                start, sb.log_last, model.last_prediction.summary()));

    // the check at the end walks the stored image from the first generation, then from this one
    foreach (model.model.generations[i]) model.model.generations[i].in_scope = 1'b1;
    if (!joined) model.resumed_generation = waiting;
  endtask

  virtual task run();
    rfdr_cmd mode;
    lanes = pick_lanes();
    if (!$value$plusargs("reopen_lanes=%d", reopen_lanes)) reopen_lanes = lanes;
    epoch = epoch_t'(rng.range(0, 200));
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    fw.init();
    start_log(lanes, 256, 0, epoch);

    if (!fault) begin
      records(rng.range(8, 20));
      flush();
    end else begin
      reach_fault();
      if (!fw.up || rfdr_log::errors != 0) return;
    end
    apb.read(RegNextLsn, read_value);
    if (read_value != sb.next_lsn)
      rfdr_log::error($sformatf("NEXT_LSN reads 0x%08x, the completions give 0x%08x", read_value,
                                sb.next_lsn));
    written = pick(read_value);
    // the last recovered LSN plus one, as firmware writes it after a scan
    if (value == "recovered") begin
      rfdr_ref_scan_result walked;
      walked = model.walk(0, 0, epoch, 1'b0);
      if (walked.any && rfdr_lsn_before(walked.last_lsn + 1, read_value))
        written = walked.last_lsn + 1;
      else
        rfdr_log::error($sformatf("scenario not reached: the last LSN on the media, 0x%08x, is not two below 0x%08x",
                                  walked.last_lsn, read_value), "scenario:recovered_below");
    end

    if (!fault) begin
      write_next_lsn();
      after_write();
      // a power cut would lose what waits, and a scan cannot tell it from the stall
      if (stalled) return;
    end else begin
      if (!erasing())
        rfdr_log::error("scenario not reached: no erase under way in media fault",
                        "scenario:manager_busy");
      write_next_lsn();
      save_bbt();
      fw.fdr_mode(reopen_lanes, 256, 0, epoch + 1, mode);
      waiting = model.model.current.index;
      fw.wait_cmd(mode, 1_000_000);
      if (!mode.done) return;
      if (mode.cpl.status != StsOk)
        rfdr_log::error($sformatf("mode command after the fault completes %s",
                                  rfdr_status_name(mode.cpl.status)), "next_lsn:mode");
      apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault,
                "STATUS.MEDIA_FAULT after the mode command");
    end

    records(rng.range(6, 16));
    flush();
    env.power_cut();
    after_cut();
    restore_bbt();
    scan_generations();
  endtask
endclass

function automatic rfdr_test rfdr_make_next_lsn_test(string name, rfdr_env env);
  case (name)
    "next_lsn": begin
      rfdr_test_next_lsn test = new(env);
      return test;
    end
    default: return rfdr_make_reset_more_test(name, env);
  endcase
endfunction
