// program commands and statuses as they cross a lane's flash port
class rfdr_program_seen;
  block_t block;
  page_t page;
  longint unsigned command;
  longint unsigned previous;
  longint unsigned status;
  bit fail;
endclass

class rfdr_program_log;
  rfdr_program_seen programs[$];
  longint unsigned last_status;
  int unsigned open;
endclass

class rfdr_program_monitor;
  rfdr_env env;
  rfdr_program_log lanes[MaxLanes];

  function new(rfdr_env env);
    this.env = env;
    foreach (lanes[i]) lanes[i] = new();
  endfunction

  task start();
    fork
      watch(0);
      watch(1);
      watch(2);
      watch(3);
    join_none
  endtask

  task watch(int unsigned lane);
    virtual rfdr_flash_if vif;
    rfdr_program_log log;
    vif = env.lanes[lane].vif;
    log = lanes[lane];
    forever begin
      flash_req_t req;
      flash_rsp_t rsp;
      longint unsigned now;
      @(posedge vif.clk_i);
      req = vif.req;
      rsp = vif.rsp;
      now = rfdr_log::now();
      // a program cut by a reset never answers
      if (!vif.rst_ni) begin
        log.open = log.programs.size();
        log.last_status = 0;
        continue;
      end
      if (rsp.sts_valid && req.sts_ready && rsp.sts.op == FlProgram) begin
        if (log.open < log.programs.size()) begin
          log.programs[log.open].status = now;
          log.programs[log.open].fail = rsp.sts.fail;
          log.open++;
        end else begin
          rfdr_log::error($sformatf("lane %0d: program status with no program open", lane));
        end
        log.last_status = now;
      end
      if (req.cmd_valid && rsp.cmd_ready && req.cmd.op == FlProgram) begin
        rfdr_program_seen seen;
        seen = new();
        seen.block = req.cmd.block;
        seen.page = req.cmd.page;
        seen.command = now;
        seen.previous = log.last_status;
        log.programs.push_back(seen);
      end
    end
  endtask

  // the program of a lane whose command came within slack cycles of a given cycle
  function rfdr_program_seen near(int unsigned lane, longint unsigned at, int unsigned slack);
    foreach (lanes[lane].programs[i]) begin
      rfdr_program_seen seen;
      seen = lanes[lane].programs[i];
      if (seen.command + slack >= at && seen.command <= at + slack) return seen;
    end
    return null;
  endfunction

  // the last failed program at a location
  function rfdr_program_seen failed_at(int unsigned lane, block_t block, page_t page);
    rfdr_program_seen found;
    found = null;
    foreach (lanes[lane].programs[i])
      if (lanes[lane].programs[i].block == block && lanes[lane].programs[i].page == page &&
          lanes[lane].programs[i].status != 0 && lanes[lane].programs[i].fail)
        found = lanes[lane].programs[i];
    return found;
  endfunction

  // the first program of a lane whose command came after a given cycle
  function rfdr_program_seen after(int unsigned lane, longint unsigned at);
    foreach (lanes[lane].programs[i])
      if (lanes[lane].programs[i].command > at) return lanes[lane].programs[i];
    return null;
  endfunction

  // the program of a lane that was under way at a given cycle
  function rfdr_program_seen running(int unsigned lane, longint unsigned at);
    foreach (lanes[lane].programs[i])
      if (lanes[lane].programs[i].command < at &&
          (lanes[lane].programs[i].status == 0 || lanes[lane].programs[i].status > at))
        return lanes[lane].programs[i];
    return null;
  endfunction

  function int unsigned commands_after(longint unsigned at);
    int unsigned count;
    count = 0;
    foreach (lanes[l])
      foreach (lanes[l].programs[i]) if (lanes[l].programs[i].command > at) count++;
    return count;
  endfunction
endclass

// faults that meet a stripe while the next one is staged behind it
class rfdr_series_test extends rfdr_fault_test;
  int unsigned capacity;
  int unsigned max_len = 4096;
  int unsigned barrier_pct = 3;
  // groups of appends that fit below a stripe end, each closed by a durable barrier, so that
  // every stripe holds exactly one group
  bit fitted;
  rfdr_cmd covers[$];
  rfdr_cmd group_barriers[$];
  epoch_t epoch = 0;
  rfdr_program_monitor ports;
  // the case must meet a stripe held in the lanes behind the running one
  bit held;
  // a durable barrier behind every append of the free load, so that each stripe is closed and
  // staged as soon as its record is
  bit close_each;

  // a held command starts within about five cycles of the last status before it, and one that
  // is launched only after that status takes 20 or more
  localparam int unsigned HeldGap = 8;

  function new(rfdr_env env);
    int unsigned tail;
    super.new(env);
    max_cycles = 3_000_000;
    held = $test$plusargs("held");
    ports = new(env);
    // a longer array time lets four lanes stage a whole stripe behind the running one
    if ($value$plusargs("tail=%d", tail)) foreach (env.lanes[i]) env.lanes[i].program_tail = tail;
  endfunction

  // the stripe that a lane's program belongs to was held behind the one before it when its
  // command followed the previous status within HeldGap cycles on every active lane
  function bit launched_ahead(int unsigned lane, rfdr_program_seen anchor, string what);
    string gaps;
    gaps = "";
    for (int unsigned l = 0; l < lanes; l++) begin
      rfdr_program_seen seen;
      seen = l == lane ? anchor : ports.near(l, anchor.command, 16);
      if (seen == null) begin
        rfdr_log::info($sformatf("%s: no program on lane %0d started with it", what, l));
        return 1'b0;
      end
      if (seen.previous == 0) begin
        rfdr_log::info($sformatf("%s: lane %0d had no program before it", what, l));
        return 1'b0;
      end
      gaps = {gaps, $sformatf(" %0d", seen.command - seen.previous)};
      if (seen.command - seen.previous > HeldGap) begin
        rfdr_log::info($sformatf("%s: started %0d cycles after the last status on lane %0d",
                                 what, seen.command - seen.previous, l));
        return 1'b0;
      end
    end
    rfdr_log::info($sformatf("%s: held behind the stripe before it, commands%s cycles after its statuses",
                             what, gaps));
    return 1'b1;
  endfunction

  function int unsigned cap(int unsigned value, int unsigned limit);
    return value > limit ? limit : value;
  endfunction

  task series_load();
    rfdr_cmd cmd;
    env.traffic_running++;
    while (!env.stop_traffic && fw.up) begin
      if (fitted) begin
        int unsigned goal;
        rfdr_cmd last;
        goal = rng.range(capacity / 4, capacity - 2 * RecOverhead - 32);
        last = null;
        while (goal >= 256 + RecOverhead && !env.stop_traffic && fw.up) begin
          int unsigned len;
          len = rng.range(256, cap(max_len, goal - RecOverhead));
          fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
          last = cmd;
          goal -= len + RecOverhead;
        end
        if (last == null || !fw.up) continue;
        fw.fdr_barrier(1'b1, cmd);
        covers.push_back(last);
        group_barriers.push_back(cmd);
      end else begin
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11),
                      rng.range(256, close_each ? 1024 : max_len), cmd);
        if (close_each || rng.percent(barrier_pct)) fw.fdr_barrier(1'b1, cmd);
      end
    end
    env.traffic_running--;
  endtask

  function bit group_ready(lsn_t last, longint unsigned at);
    foreach (covers[i])
      if (covers[i].lsn == last)
        return i + 1 < covers.size() && covers[i+1].cq_cycle != 0 &&
            covers[i+1].cq_cycle + 40 <= at;
    return 1'b0;
  endfunction

  // under the fitted load the group behind a stripe counts as staged once its cover has
  // completed, because its commit and end-of-burst records follow the cover at once
  function bit group_staged(lsn_t last, longint unsigned at, string what);
    int found;
    found = -1;
    foreach (covers[i]) if (covers[i].lsn == last) found = i;
    if (found < 0) begin
      rfdr_log::error($sformatf("scenario not reached: %s ends at LSN 0x%08x, which is no group's cover",
                                what, last));
      return 1'b0;
    end
    if (found + 1 >= covers.size() || covers[found+1].cq_cycle == 0 ||
        covers[found+1].cq_cycle + 40 > at) begin
      rfdr_log::info($sformatf("%s: the group behind LSN 0x%08x was not staged by cycle %0d", what,
                               last, at));
      return 1'b0;
    end
    rfdr_log::info($sformatf("%s: the group behind LSN 0x%08x was staged %0d cycles before cycle %0d",
                             what, last, at - covers[found+1].cq_cycle, at));
    return 1'b1;
  endfunction

  // the log on the media, with the table as the block holds it
  function rfdr_ref_scan_result walk_saved();
    rfdr_ref_scanner scanner;
    scanner = model.make_scanner(model.stored);
    foreach (saved[i])
      scanner.add_remap(saved[i].lane, saved[i].logical[15:0], saved[i].logical[23:16],
                        saved[i].spare);
    return scanner.run(0, 0, epoch);
  endfunction

  function int stripe_at(rfdr_ref_scan_result walked, block_t block, page_t page);
    foreach (walked.stripes[i])
      if (walked.stripes[i].block == block && walked.stripes[i].page == page) return i;
    return -1;
  endfunction

  // under the free load every host record that ends in the stripe behind the failed one must
  // have completed before the fail. The record that runs on past that stripe is not seen,
  // because its CRC cannot be staged while the failed stripe is unprogrammed.
  function bit walk_staged(rfdr_ref_scan_result walked, int index, longint unsigned at,
                           string what);
    int unsigned ending;
    longint unsigned latest;
    if (index < 0 || index + 1 >= walked.stripes.size()) begin
      rfdr_log::info($sformatf("%s: no stripe after it on the media", what));
      return 1'b0;
    end
    ending = 0;
    latest = 0;
    foreach (walked.parsed[i]) begin
      rfdr_cmd rec;
      if (!walked.parsed[i].host() || walked.parsed[i].end_stripe != index + 1) continue;
      ending++;
      if (!sb.records.exists(walked.parsed[i].lsn)) return 1'b0;
      rec = sb.records[walked.parsed[i].lsn];
      if (rec.cq_cycle == 0 || rec.cq_cycle >= at) begin
        rfdr_log::info($sformatf("%s: LSN 0x%08x of %s completed at cycle %0d, the fail came at %0d",
                                 what, rec.lsn, walked.stripes[index+1].where(), rec.cq_cycle, at));
        return 1'b0;
      end
      if (rec.cq_cycle > latest) latest = rec.cq_cycle;
    end
    if (ending == 0) return 1'b0;
    rfdr_log::info($sformatf("%s: %0d records end in %s, the last staged %0d cycles before the fail",
                             what, ending, walked.stripes[index+1].where(), at - latest));
    return 1'b1;
  endfunction

  // the last program status of every unit of a walked stripe, 0 if one is missing
  function longint unsigned programmed(rfdr_ref_stripe_view stripe);
    longint unsigned last;
    last = 0;
    for (int unsigned lane = 0; lane < stripe.lanes; lane++) begin
      int unsigned k;
      k = env.lanes[lane].key(stripe.units[lane].block, stripe.page);
      if (!env.lanes[lane].programmed_at.exists(k)) return 0;
      if (env.lanes[lane].programmed_at[k] > last) last = env.lanes[lane].programmed_at[k];
    end
    return last;
  endfunction

  task groups(int unsigned count);
    fitted = 1'b1;
    fork
      series_load();
      begin
        int unsigned target;
        target = group_barriers.size() + count;
        while (group_barriers.size() < target && fw.up) @(posedge env.sys.clk_i);
        stop_traffic();
      end
    join
  endtask

  task wait_fails(int unsigned lane, int unsigned count, longint unsigned timeout, output bit seen);
    longint unsigned start;
    start = rfdr_log::now();
    while (env.lanes[lane].failed.size() < count && rfdr_log::now() - start < timeout && fw.up)
      @(posedge env.sys.clk_i);
    seen = env.lanes[lane].failed.size() >= count;
  endtask

  task wait_programs(int unsigned count);
    longint unsigned start;
    start = rfdr_log::now();
    while (env.lanes[0].programs < count && rfdr_log::now() - start < 1_000_000 && fw.up)
      @(posedge env.sys.clk_i);
  endtask

  // entries for log blocks the test never reaches, so that the lane has few or no entries left
  task preload_bbt(int unsigned lane, int unsigned entries);
    int unsigned last_log;
    last_log = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;
    for (int unsigned e = 0; e < entries; e++)
      load_bbt_entry(lane, e, 16'(last_log - e), 8'd0, 16'(first_spare + e));
  endtask

  function int unsigned valid_entries(int unsigned lane);
    int unsigned count;
    count = 0;
    foreach (saved[i]) if (saved[i].lane == lane) count++;
    return count;
  endfunction
endclass

// program fails on a stripe while the next one is staged, once or on both spares, and
// optionally on the stripe right after the retried one
class rfdr_test_series_spare extends rfdr_series_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  // the first fail met a stripe held behind the running one, which must start right behind the
  // retry on every lane, at the next page of the spare on the failing lane, and be found whole
  function void held_spare(rfdr_ref_scan_result walked, int unsigned lane);
    rfdr_failed_program failure;
    rfdr_ref_trailer t;
    rfdr_program_seen anchor;
    rfdr_program_seen retry;
    int index;
    string what;
    bit ahead;
    bit staged;
    failure = env.lanes[lane].failed[0];
    t = trailer_of(failure.data);
    what = $sformatf("failed stripe %0d/%0d", t.block, t.page);
    anchor = ports.failed_at(lane, failure.block, failure.page);
    if (anchor == null) begin
      rfdr_log::error($sformatf("%s: the port monitor saw no failed program at %0d/%0d on lane %0d",
                                what, failure.block, failure.page, lane));
      return;
    end
    index = stripe_at(walked, t.block, t.page);
    ahead = launched_ahead(lane, anchor, what);
    staged = index >= 0 && walk_staged(walked, index, failure.reported, what);
    if (!ahead || !staged) begin
      rfdr_log::error("scenario not reached: the fail did not meet a stripe held behind the running one");
      return;
    end

    // the unit again until a program of it passes
    retry = anchor;
    do retry = ports.after(lane, retry.command);
    while (retry != null && retry.page == failure.page && retry.status != 0 && retry.fail);
    if (retry == null || retry.page != failure.page || retry.status == 0) begin
      rfdr_log::error($sformatf("%s: no passing retry of page %0d on lane %0d", what, failure.page,
                                lane));
      return;
    end

    // the stripe ahead behind the retry
    for (int unsigned l = 0; l < lanes; l++) begin
      rfdr_program_seen next;
      rfdr_program_seen first;
      first = l == lane ? retry : ports.near(l, anchor.command, 16);
      next = ports.after(l, retry.command);
      if (first == null || next == null) begin
        rfdr_log::error($sformatf("%s: lane %0d has no program of the stripe ahead", what, l));
        continue;
      end
      if (next.command < retry.status)
        rfdr_log::error($sformatf("%s: lane %0d started %0d/%0d at cycle %0d, before the retry passed at %0d",
                                  what, l, next.block, next.page, next.command, retry.status));
      else if (next.command - retry.status > HeldGap)
        rfdr_log::error($sformatf("%s: the stripe ahead started %0d cycles after the retry's status on lane %0d, so it was not held again behind the retry",
                                  what, next.command - retry.status, l));
      else
        rfdr_log::info($sformatf("%s: the stripe ahead started at %0d/%0d on lane %0d, %0d cycles after the retry's status",
                                 what, next.block, next.page, l, next.command - retry.status));
      if (failure.page + 1 < RfdrDefaultCfg.PagesPerBlock &&
          (next.block != first.block || next.page != failure.page + 1))
        rfdr_log::error($sformatf("%s: the stripe ahead went to %0d/%0d on lane %0d, expected %0d/%0d",
                                  what, next.block, next.page, l, first.block, failure.page + 1));
    end
    if (failure.page + 1 >= RfdrDefaultCfg.PagesPerBlock)
      rfdr_log::info($sformatf("%s: the failed page ends its block, so the stripe ahead is in the next block",
                               what));
    if (index + 1 >= walked.stripes.size() || walked.stripes[index+1].kind != StripeGood)
      rfdr_log::error($sformatf("%s: the stripe ahead is not whole on the media", what));
    else
      rfdr_log::info($sformatf("%s: the stripe ahead %s is whole", what,
                               walked.stripes[index+1].where()));
  endfunction

  virtual task run();
    int unsigned lane;
    int unsigned other;
    int unsigned fails;
    int unsigned target;
    int unsigned reached;
    bit after;
    bit seen;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    int failed_at[$];
    if (!$value$plusargs("fails=%d", fails)) fails = 1;
    after = $test$plusargs("after");
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    max_len = lanes == 1 ? 3000 : 4096;
    lane = rng.range(0, lanes - 1);
    other = lanes > 1 ? (lane + rng.range(1, lanes - 1)) % lanes : lane;
    target = rng.range(24, 40);
    env.lanes[lane].fail_from_lsn = target;
    env.lanes[lane].fail_times = fails;
    rfdr_log::info($sformatf("%0d program fails on lane %0d of %0d from the stripe that ends at LSN %0d%s",
                             fails, lane, lanes, target,
                             after ? $sformatf(", then the next stripe on lane %0d", other) : ""));
    env.mem.set_backpressure(10);
    ports.start();
    fw.init();
    start_log(lanes);

    fork
      series_load();
      begin
        wait_fails(lane, fails, 1_500_000, seen);
        if (!seen) rfdr_log::error($sformatf("lane %0d: %0d of %0d program fails reached",
                                             lane, env.lanes[lane].failed.size(), fails));
        if (seen && after) begin
          rfdr_ref_trailer t;
          int unsigned earlier;
          t = trailer_of(env.lanes[lane].failed[0].data);
          earlier = env.lanes[other].failed.size();
          env.lanes[other].fail_from_lsn = t.last_lsn + 1;
          env.lanes[other].fail_times = 1;
          wait_fails(other, earlier + 1, 500_000, seen);
          if (!seen) rfdr_log::error($sformatf("lane %0d: no program fail after the retried stripe",
                                               other));
        end
        wait_programs(env.lanes[0].programs + 4);
        stop_traffic();
      end
    join
    flush();
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    save_bbt();
    if (valid_entries(lane) + (after && other != lane ? valid_entries(other) : 0) !=
        fails + (after ? 1 : 0))
      rfdr_log::error($sformatf("%0d valid bbt entries on lanes %0d and %0d after %0d program fails",
                                valid_entries(lane), lane, other, fails + (after ? 1 : 0)));

    // where each fail met the load
    walked = walk_saved();
    reached = 0;
    for (int unsigned l = 0; l < lanes; l++) begin
      foreach (env.lanes[l].failed[f]) begin
        rfdr_failed_program failure;
        rfdr_ref_trailer t;
        int index;
        string what;
        failure = env.lanes[l].failed[f];
        t = trailer_of(failure.data);
        index = stripe_at(walked, t.block, t.page);
        what = $sformatf("fail on lane %0d at %0d/%0d (stripe %0d/%0d)", l, failure.block,
                         failure.page, t.block, t.page);
        if (index < 0) begin
          rfdr_log::error({what, ": the stripe is not on the media"});
          continue;
        end
        if (env.lanes[l].programmed_at.exists(env.lanes[l].key(failure.block, failure.page)))
          rfdr_log::error({what, ": the failed page reads as programmed"});
        // the stripe behind is held while the lane moves to a spare, and must follow it there
        if (failure.page + 1 < RfdrDefaultCfg.PagesPerBlock &&
            env.lanes[l].store.exists(env.lanes[l].key(failure.block, failure.page + 1)))
          rfdr_log::error({what, ": the next page was programmed in the failed block"});
        if (walk_staged(walked, index, failure.reported, what)) reached++;
        failed_at.push_back(index);
      end
    end
    if (reached == 0)
      rfdr_log::error("scenario not reached: no fail met a stripe with the next one staged");
    if (held) held_spare(walked, lane);
    if (after && failed_at.size() == fails + 1) begin
      failed_at.sort();
      if (failed_at[fails] != failed_at[0] + 1)
        rfdr_log::error($sformatf("scenario not reached: the second stripe to fail is %0d stripes after the retried one",
                                  failed_at[fails] - failed_at[0]));
    end

    restart();
    restore_bbt();
    scan_check(scan, 1'b1);
    if (model.last_prediction != null && model.last_prediction.gap_count != 0)
      rfdr_log::error({"every retried stripe must be found: ", model.last_prediction.summary()});
  endtask
endclass

// faults that end in media fault while stripes run in series, then a new generation, a power
// cut and a scan over both
class rfdr_series_fault_test extends rfdr_series_test;
  lsn_t resume_lsn;
  int unsigned programs[MaxLanes];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
  endfunction

  task wait_fault(output bit seen);
    sb.fault_window = 1'b1;
    model.open_fault_window();
    fork
      series_load();
      begin
        wait_status(StatusMediaFault, 3_000_000, seen);
        foreach (programs[i]) programs[i] = env.lanes[i].programs;
        stop_traffic();
      end
    join
  endtask

  function void check_head(logic [31:0] head, block_t block, page_t page, string what);
    bit [15:0] next_block;
    bit [7:0] next_page;
    bit [15:0] ignored;
    next_block = block;
    next_page = page;
    ignored = 0;
    model.geometry.step(next_block, next_page, ignored);
    if (head[15:0] != next_block || head[23:16] != next_page)
      rfdr_log::error($sformatf("HEAD %0d/%0d in media fault, %s at %0d/%0d was the last stripe started",
                                head[15:0], head[23:16], what, block, page));
  endfunction

  // the fault settles, the block takes a mode command and logs until a power cut
  task resume_after_fault();
    logic [31:0] next_lsn;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    bit drop_listed;
    bit prev_found;
    lsn_t prev_last;
    int unsigned acks;
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    apb.read(RegNextLsn, next_lsn);
    if (next_lsn != resume_lsn)
      rfdr_log::error($sformatf("NEXT_LSN 0x%08x after the fault, the completions give 0x%08x",
                                next_lsn, resume_lsn));
    check_irq(IrqMediaFault, 1'b1, "IRQ_STATUS.MEDIA_FAULT");
    if (!sb.status_count.exists(StsMediaError))
      rfdr_log::error("no command completed with MEDIA_ERROR");
    apb.check(RegStatus, (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced),
              (32'h1 << StatusMediaFault) | (32'h1 << StatusQuiesced), "STATUS in media fault");
    foreach (programs[i])
      if (env.lanes[i].programs != programs[i])
        rfdr_log::error($sformatf("lane %0d: %0d program commands after the media fault", i,
                                  env.lanes[i].programs - programs[i]));
    save_bbt();

    epoch = 1;
    start_log(lanes, 256, 0, epoch);
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT after the mode command");
    sb.resumed_after_fault(resume_lsn);
    covers.delete();
    group_barriers.delete();
    acks = model.durable_acks;
    fork
      series_load();
      begin
        while (model.durable_acks < acks + 3 && fw.up) @(posedge env.sys.clk_i);
        env.idle(rng.range(0, 6000));
        env.power_cut(rng.range(2, 50));
        stop_traffic();
      end
    join
    after_cut();
    restore_bbt();
    scan_check(scan, 1'b0);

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
          predicted.entries[i].first_lsn == prev_last + 1 &&
          predicted.entries[i].last_lsn == resume_lsn - 1)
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
      rfdr_log::error({"scenario not reached: nothing of the new generation recovered: ",
                       predicted.summary()});
  endtask
endclass

// a program fail with no spare or entry left on the running stripe
class rfdr_test_series_media_fault extends rfdr_series_fault_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    int unsigned lane;
    int unsigned fails;
    int unsigned preload;
    int unsigned target;
    bit seen;
    logic [31:0] head;
    rfdr_failed_program failure;
    rfdr_ref_trailer t;
    rfdr_program_seen anchor;
    bit staged;
    if (!$value$plusargs("fails=%d", fails)) fails = 1;
    if (!$value$plusargs("preload=%d", preload)) preload = RfdrDefaultCfg.BbtEntries;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    fitted = 1'b1;
    lane = rng.range(0, lanes - 1);
    target = rng.range(20, 40);
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    ports.start();
    fw.init();
    preload_bbt(lane, preload);
    env.lanes[lane].fail_from_lsn = target;
    env.lanes[lane].fail_times = fails;
    rfdr_log::info($sformatf("%0d program fails on lane %0d of %0d from LSN %0d, %0d bbt entries taken",
                             fails, lane, lanes, target, preload));
    start_log(lanes, 256, 0, epoch);
    wait_fault(seen);
    if (!seen || env.lanes[lane].failed.size() != fails) begin
      rfdr_log::error($sformatf("no media fault after %0d of %0d program fails",
                                env.lanes[lane].failed.size(), fails));
      return;
    end
    // only a fail that still found an entry raises BAD_BLOCK
    if (preload < RfdrDefaultCfg.BbtEntries) check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");

    failure = env.lanes[lane].failed[fails-1];
    t = trailer_of(failure.data);
    staged = group_staged(t.last_lsn, failure.reported, $sformatf("stripe %0d/%0d", t.block, t.page));
    if (!staged)
      rfdr_log::error("scenario not reached: the fault did not meet a stripe with the next one staged");
    anchor = ports.failed_at(lane, failure.block, failure.page);
    if (anchor == null || anchor.status == 0) begin
      rfdr_log::error($sformatf("the port monitor saw no failed program at %0d/%0d on lane %0d",
                                failure.block, failure.page, lane));
    end else begin
      // the stripe ahead is dropped, so no lane starts another program
      if (ports.commands_after(anchor.status) != 0)
        rfdr_log::error($sformatf("%0d program commands after the last fail's status at cycle %0d",
                                  ports.commands_after(anchor.status), anchor.status));
      if (held && staged && fails == 1 &&
          !launched_ahead(lane, anchor, $sformatf("failed stripe %0d/%0d", t.block, t.page)))
        rfdr_log::error("scenario not reached: the fault did not meet a stripe held behind the running one");
    end
    apb.read(RegHead, head);
    check_head(head, t.block, t.page, "the failed stripe");
    resume_after_fault();
  endtask
endclass

// an erase-ahead fail under load: remapped to a spare, or with the table full a fault that
// stops the generation
class rfdr_test_series_erase extends rfdr_series_fault_test;
  bit aimed;
  lsn_t aimed_last;

  function new(rfdr_env env);
    super.new(env);
  endfunction

  // The erase status is brought forward into the array time of a stripe with the group behind
  // it staged, which a shorter erase of that one block would also give. The erase time is a
  // parameter of the lane model and the channel allows a status at any time.
  task aim_erase(int unsigned lane, longint unsigned programs_before);
    longint unsigned decoded;
    rfdr_ref_trailer t;
    aimed = 1'b0;
    decoded = 0;
    while (env.lanes[lane].erase_active && !aimed) begin
      @(posedge env.sys.clk_i);
      if (env.lanes[0].programs >= programs_before + 2 && env.lanes[0].program_active &&
          env.lanes[0].program_beats == UnitBeats &&
          env.lanes[0].program_sts_at > rfdr_log::now() + 300 &&
          env.lanes[lane].erase_sts_at > rfdr_log::now() + 20) begin
        if (decoded != env.lanes[0].programs) begin
          t = trailer_of(env.lanes[0].program_data);
          decoded = env.lanes[0].programs;
        end
        if (group_ready(t.last_lsn, rfdr_log::now()) &&
            group_staged(t.last_lsn, rfdr_log::now(),
                         $sformatf("running stripe %0d/%0d", t.block, t.page))) begin
          env.lanes[lane].erase_sts_at = rfdr_log::now() + 20;
          aimed = 1'b1;
          aimed_last = t.last_lsn;
          rfdr_log::info($sformatf("erase status brought forward into the array time of stripe %0d/%0d",
                                   t.block, t.page));
        end
      end
    end
    if (!aimed) rfdr_log::info("the erase ended before a stripe ran with the next one staged");
  endtask

  virtual task run();
    int unsigned lane;
    block_t block;
    bit fault;
    bit seen;
    int unsigned during;
    longint unsigned failed_at;
    logic [31:0] head;
    rfdr_cmd scan;
    fault = $test$plusargs("fault");
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    fitted = fault;
    lane = rng.range(0, lanes - 1);
    block = rng.range(2, 3);
    env.lanes[lane].erase_fails_at[block] = 1'b1;
    rfdr_log::info($sformatf("erase fail at lane %0d block %0d of %0d lanes%s", lane, block, lanes,
                             fault ? " with the table full" : ""));
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    ports.start();
    fw.init();
    if (fault) preload_bbt(lane, RfdrDefaultCfg.BbtEntries);
    start_log(lanes, 256, 0, epoch);

    // the erase against the programs around it
    failed_at = 0;
    during = 0;
    seen = 1'b0;
    if (fault) begin
      sb.fault_window = 1'b1;
      model.open_fault_window();
    end
    fork
      series_load();
      begin
        longint unsigned start;
        int unsigned earlier;
        start = rfdr_log::now();

        // The free load stages a full four-lane stripe only every 2,000 cycles or more, which
        // leaves the lanes idle between stripes. From 32 stripes before the erase, which starts
        // as the head enters the block before, every stripe is closed after one short record,
        // so stripes queue up behind the running one and start right after each status. The
        // submission ring still holds up to about nine full stripes of the earlier load then.
        if (!fitted && !held) begin
          while (!(env.lanes[0].program_active && env.lanes[0].program_block == block - 2 &&
                   env.lanes[0].program_page >= 32) && rfdr_log::now() - start < 2_000_000)
            @(posedge env.sys.clk_i);
          close_each = 1'b1;
          rfdr_log::info($sformatf("each stripe closed by a durable barrier from %0d/%0d on",
                                   env.lanes[0].program_block, env.lanes[0].program_page));
        end
        while (!(env.lanes[lane].erase_active && env.lanes[lane].erase_block == block) &&
               rfdr_log::now() - start < 2_000_000)
          @(posedge env.sys.clk_i);
        if (env.lanes[lane].erase_active) begin
          rfdr_log::info($sformatf("erase of block %0d on lane %0d started", block, lane));
          earlier = env.lanes[0].programs;
          if (held) aim_erase(lane, earlier);
          while (env.lanes[lane].erase_active) @(posedge env.sys.clk_i);
          failed_at = rfdr_log::now();
          during = env.lanes[0].programs - earlier;
          rfdr_log::info($sformatf("erase of block %0d on lane %0d failed", block, lane));
        end
        if (fault && failed_at != 0) begin
          logic [31:0] status;
          wait_status(StatusMediaFault, 200_000, seen);
          foreach (programs[i]) programs[i] = env.lanes[i].programs;
          apb.read(RegStatus, status);
          rfdr_log::info($sformatf("STATUS 0x%08x %0d cycles after the erase fail, lane 0 at %0d programs",
                                   status, rfdr_log::now() - failed_at, env.lanes[0].programs));
        end else if (failed_at != 0) begin
          wait_programs(env.lanes[0].programs + 6);
        end
        stop_traffic();
      end
    join
    if (failed_at == 0) begin
      rfdr_log::error($sformatf("no erase of block %0d on lane %0d", block, lane));
      return;
    end
    begin
      string starts;
      starts = "";
      foreach (ports.lanes[0].programs[i])
        if (ports.lanes[0].programs[i].command + 6000 > failed_at &&
            ports.lanes[0].programs[i].command < failed_at + 3000)
          starts = {starts, $sformatf(" %0d", ports.lanes[0].programs[i].command)};
      rfdr_log::info($sformatf("%0d stripes started on lane 0 during the erase, program commands at%s",
                               during, starts));
    end
    if (during < 2)
      rfdr_log::error("scenario not reached: fewer than two stripes programmed during the erase");
    if (held) begin
      rfdr_program_seen running;
      running = ports.running(0, failed_at);
      if (!aimed || running == null || !launched_ahead(0, running, "stripe running at the erase fail") ||
          !group_staged(aimed_last, failed_at, "stripe running at the erase fail"))
        rfdr_log::error("scenario not reached: the erase fail did not meet a stripe held behind the running one");
    end
    // only an aimed status leaves no doubt about a stripe that starts as the status arrives
    if (fault && held && ports.commands_after(failed_at) != 0)
      rfdr_log::error($sformatf("%0d program commands after the erase fail with the table full",
                                ports.commands_after(failed_at)));
    for (int unsigned p = 0; p < RfdrDefaultCfg.PagesPerBlock; p++)
      if (env.lanes[lane].programmed_at.exists(env.lanes[lane].key(block, p)))
        rfdr_log::error($sformatf("lane %0d: page %0d of the failed block %0d programmed", lane, p,
                                  block));

    if (fault) begin
      rfdr_ref_scan_result walked;
      rfdr_ref_stripe_view last;
      longint unsigned ended;
      if (!seen) begin
        rfdr_log::error("no media fault within 200,000 cycles of the erase fail with the table full");
        return;
      end
      // the generation ends with the stripe that was running, and the group behind it is dropped
      walked = model.walk(0, 0, epoch, 1'b0);
      if (walked.stripes.size() == 0) begin
        rfdr_log::error("no stripe on the media");
        return;
      end
      last = walked.stripes[walked.stripes.size()-1];
      ended = programmed(last);
      if (!group_staged(last.head.last_lsn, ended, $sformatf("last %s", last.where())))
        rfdr_log::error("scenario not reached: the fault did not meet a stripe with the next one staged");
      apb.read(RegHead, head);
      check_head(head, last.block, last.page, "the last programmed stripe");
      resume_after_fault();
      return;
    end

    flush();
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    save_bbt();
    if (valid_entries(lane) != 1 || saved[0].logical != {1'b1, 15'd0, 16'(block)} ||
        saved[0].spare != first_spare)
      rfdr_log::error($sformatf("%0d bbt entries, expected block %0d from page 0 to spare %0d on lane %0d",
                                saved.size(), block, first_spare, lane));
    restart();
    restore_bbt();
    scan_check(scan, 1'b1);
  endtask
endclass

// a power cut in the array time of a stripe with the next one staged behind it
class rfdr_test_series_cut extends rfdr_series_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit reached;
    bit ahead;
    lsn_t running_last;
    lsn_t durable_last;
    bit any_durable;
    longint unsigned cut_at;
    rfdr_cmd scan;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    fitted = 1'b1;
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    ports.start();
    fw.init();
    start_log(lanes, 256, 0, epoch);

    reached = 1'b0;
    fork
      series_load();
      begin
        longint unsigned start;
        start = rfdr_log::now();
        while (model.durable_acks < 3 && rfdr_log::now() - start < 1_000_000)
          @(posedge env.sys.clk_i);
        for (int tries = 0; tries < 40 && !reached; tries++) begin
          bit in_array;
          rfdr_ref_trailer t;
          // the next time every lane has its last beat
          in_array = 1'b0;
          while (!in_array && rfdr_log::now() - start < 2_000_000) begin
            @(posedge env.sys.clk_i);
            in_array = 1'b1;
            for (int unsigned l = 0; l < lanes; l++)
              if (!env.lanes[l].program_active || env.lanes[l].program_beats != UnitBeats)
                in_array = 1'b0;
          end
          if (!in_array) break;
          t = trailer_of(env.lanes[0].program_data);
          running_last = t.last_lsn;
          reached = group_staged(running_last, rfdr_log::now(),
                                 $sformatf("running stripe %0d/%0d", t.block, t.page));
          if (reached && held) begin
            rfdr_program_seen running;
            running = ports.running(0, rfdr_log::now());
            reached = running != null &&
                launched_ahead(0, running, $sformatf("running stripe %0d/%0d", t.block, t.page));
          end
          if (reached) begin
            longint unsigned left;
            left = env.lanes[0].program_sts_at - rfdr_log::now();
            env.idle(rng.range(0, left > 4 ? left - 4 : 0));
            rfdr_log::info($sformatf("power cut %0d cycles before the status of stripe %0d/%0d",
                                     env.lanes[0].program_sts_at - rfdr_log::now(), t.block,
                                     t.page));
            cut_at = rfdr_log::now();
            env.power_cut(rng.range(2, 50));
          end else begin
            while (env.lanes[0].program_active) @(posedge env.sys.clk_i);
          end
        end
        if (!reached) begin
          rfdr_log::error({"scenario not reached: no array time with the next stripe ",
                           held ? "held" : "staged"});
          cut_at = rfdr_log::now();
          env.power_cut(8);
        end
        stop_traffic();
      end
    join
    after_cut();
    scan_check(scan, 1'b0);
    if (reached && scan.done && scan.cpl.status == StsOk &&
        (!scan.cpl.w3[17] || rfdr_lsn_before(running_last, scan.cpl.w2)))
      rfdr_log::error($sformatf("the scan recovers up to 0x%08x (flag %0d), the cut stripe ended at 0x%08x",
                                scan.cpl.w2, scan.cpl.w3[17], running_last));

    // Every group whose barrier completed before the cut is durable, and the cut stripe is torn,
    // so the scan ends at the last durable cover. The tear can keep a whole unit, and only if it
    // kept every unit of the cut stripe does the scan end at that stripe instead.
    if (!held || !reached || !scan.done || scan.cpl.status != StsOk) return;
    any_durable = 1'b0;
    foreach (group_barriers[i])
      if (group_barriers[i].done && group_barriers[i].cq_cycle != 0 &&
          group_barriers[i].cq_cycle < cut_at && group_barriers[i].cpl.status == StsOk) begin
        durable_last = covers[i].lsn;
        any_durable = 1'b1;
      end
    if (!any_durable)
      rfdr_log::error("no durable barrier completed before the cut");
    else if (scan.cpl.w3[17] && scan.cpl.w2 == running_last)
      rfdr_log::info($sformatf("the cut stripe kept every unit, the scan ends at its last LSN 0x%08x",
                               running_last));
    else if (!scan.cpl.w3[17] || scan.cpl.w2 != durable_last)
      rfdr_log::error($sformatf("the scan recovers up to 0x%08x (flag %0d), the last durable record is 0x%08x",
                                scan.cpl.w2, scan.cpl.w3[17], durable_last));
    else
      rfdr_log::info($sformatf("the scan recovers exactly the durable records, up to 0x%08x",
                               durable_last));
  endtask
endclass

// a durable barrier whose cover ends a stripe under load, so that its commit lies in the next
// stripe, with a program fail on the cover's stripe
class rfdr_test_series_barrier_end extends rfdr_series_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  // a record that would end in the last 12 bytes of a stripe is drawn again, because the block
  // closes the stripe ahead of it
  function int unsigned draw(int unsigned position, int unsigned low, int unsigned high);
    int unsigned len;
    int unsigned end_at;
    for (int tries = 0; tries < 50; tries++) begin
      len = rng.range(low, high);
      end_at = (position + len + RecOverhead) % capacity;
      if (end_at != 0 && end_at <= capacity - RecOverhead) break;
    end
    return len;
  endfunction

  // the payload fetch shows that the sequencer has placed the record
  task wait_placed(rfdr_cmd cmd);
    addr_t low;
    addr_t high;
    longint unsigned start;
    low   = cmd.desc.w2 & ~addr_t'(7);
    high  = cmd.desc.w2 + cmd.desc.w1[15:0];
    start = rfdr_log::now();
    forever begin
      foreach (env.mem.reads[i])
        if (env.mem.reads[i].ax.id < AxiIdDescRead && env.mem.reads[i].ax.addr >= low &&
            env.mem.reads[i].ax.addr < high)
          return;
      if (rfdr_log::now() - start > 1_000_000) begin
        rfdr_log::error($sformatf("no payload fetch of %s after 1,000,000 cycles", cmd.describe()));
        return;
      end
      @(posedge env.sys.clk_i);
    end
  endtask

  virtual task run();
    int unsigned lane;
    int unsigned position;
    int unsigned into;
    longint unsigned done_at;
    bit seen;
    rfdr_cmd covering;
    rfdr_cmd barrier;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    rfdr_ref_trailer t;
    int at;
    int commit_at;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    lane = rng.range(0, lanes - 1);
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    fw.init();
    start_log(lanes, 256, 0, epoch);
    groups(rng.range(6, 10));

    // the last group's barrier closed its stripe, so the next record starts one. At one lane a
    // cover of 4,041 to 4,052 payload bytes leaves no room for its commit. Elsewhere the cover
    // runs 1 to 24 bytes into the next stripe, and its barrier follows once it is placed.
    if (lanes == 1) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(4041, 4052), covering);
      env.lanes[lane].fail_from_lsn = covering.lsn;
      env.lanes[lane].fail_times = 1;
      fw.fdr_barrier(1'b1, barrier);
    end else begin
      rfdr_cmd cmd;
      int unsigned need;
      into = rng.range(1, 24);
      position = 0;
      need = capacity - position + into - RecOverhead;
      while (need > 4096) begin
        int unsigned len;
        len = draw(position, 256, cap(4096, need - 256 - RecOverhead));
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
        position += len + RecOverhead;
        need = capacity - position + into - RecOverhead;
      end
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), need, covering);
      env.lanes[lane].fail_from_lsn = covering.lsn;
      env.lanes[lane].fail_times = 1;
      wait_placed(covering);
      fw.fdr_barrier(1'b1, barrier);
    end
    rfdr_log::info($sformatf("cover LSN 0x%08x of %0d bytes, program fail on lane %0d of %0d",
                             covering.lsn, covering.desc.w1[15:0], lane, lanes));
    groups(rng.range(4, 6));
    wait_fails(lane, 1, 100_000, seen);
    if (!seen) rfdr_log::error($sformatf("lane %0d: no program fail on the cover's stripe", lane));
    flush();
    save_bbt();

    // the cover's stripe and the commit's stripe against the barrier's completion
    walked = walk_saved();
    at = -1;
    commit_at = -1;
    foreach (walked.parsed[i]) begin
      if (walked.parsed[i].host() && walked.parsed[i].lsn == covering.lsn) at = i;
      if (at >= 0 && commit_at < 0 && walked.parsed[i].rtype == RecCommit) commit_at = i;
    end
    if (at < 0 || commit_at < 0) begin
      rfdr_log::error($sformatf("cover LSN 0x%08x or its commit not on the media", covering.lsn));
      return;
    end
    if (walked.parsed[commit_at].end_stripe != walked.parsed[at].stripe_index + 1)
      rfdr_log::error($sformatf("scenario not reached: the cover starts in stripe %0d and its commit ends in %0d",
                                walked.parsed[at].stripe_index, walked.parsed[commit_at].end_stripe));
    if (seen) begin
      t = trailer_of(env.lanes[lane].failed[0].data);
      if (stripe_at(walked, t.block, t.page) != walked.parsed[at].stripe_index)
        rfdr_log::error($sformatf("scenario not reached: the fail met stripe %0d/%0d, not the cover's",
                                  t.block, t.page));
    end
    done_at = barrier.cq_cycle != 0 ? barrier.cq_cycle : barrier.done_cycle;
    for (int s = walked.parsed[at].stripe_index; s <= walked.parsed[commit_at].end_stripe; s++) begin
      longint unsigned last;
      last = programmed(walked.stripes[s]);
      if (last == 0)
        rfdr_log::error($sformatf("a unit of %s has no program status", walked.stripes[s].where()));
      else if (!barrier.done || last > done_at)
        rfdr_log::error($sformatf("%s completed at cycle %0d, %s was programmed at %0d",
                                  barrier.describe(), done_at, walked.stripes[s].where(), last));
      else
        rfdr_log::info($sformatf("%s programmed %0d cycles before the barrier completed",
                                 walked.stripes[s].where(), done_at - last));
    end

    restart();
    restore_bbt();
    scan_check(scan, 1'b1);
  endtask
endclass

// lane-count changes that reach the block as soon as the log is idle behind stripes in series
class rfdr_test_series_lane_change extends rfdr_series_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
  endfunction

  // stripes of the present generation whose commands followed the statuses before them within
  // HeldGap cycles on every active lane
  function int unsigned held_stripes(longint unsigned from_cycle);
    int unsigned count;
    count = 0;
    foreach (ports.lanes[0].programs[i]) begin
      rfdr_program_seen seen;
      bit ahead;
      seen = ports.lanes[0].programs[i];
      if (seen.command < from_cycle || seen.previous < from_cycle) continue;
      ahead = 1'b1;
      for (int unsigned l = 0; l < lanes; l++) begin
        rfdr_program_seen other;
        other = l == 0 ? seen : ports.near(l, seen.command, 16);
        if (other == null || other.previous == 0 || other.command - other.previous > HeldGap)
          ahead = 1'b0;
      end
      if (ahead) count++;
    end
    return count;
  endfunction

  // the first multiple of 16 blocks at or after the head that holds no programmed page
  function block_t generation_block(logic [31:0] head);
    block_t block;
    block = head[15:0];
    if (head[23:16] == 0 && block % 16 == 0) return block;
    return (block / 16 + 1) * 16;
  endfunction

  // a generation starts on every active lane at page 0 of the block expected, and the lanes it
  // leaves take no program
  function void check_generation(longint unsigned from_cycle, block_t expected,
                                 logic [31:0] head);
    for (int unsigned l = 0; l < TbCfg.Lanes; l++) begin
      rfdr_program_seen first;
      first = ports.after(l, from_cycle);
      if (l >= lanes && first != null)
        rfdr_log::error($sformatf("lane %0d: program of %0d/%0d at cycle %0d, outside the %0d lanes of the generation",
                                  l, first.block, first.page, first.command, lanes));
      else if (l < lanes && first == null)
        rfdr_log::error($sformatf("lane %0d: no program in the %0d-lane generation", l, lanes));
      else if (l < lanes && (first.block != expected || first.page != 0))
        rfdr_log::error($sformatf("lane %0d: the %0d-lane generation starts at %0d/%0d, expected %0d/0 (HEAD was %0d/%0d)",
                                  l, lanes, first.block, first.page, expected, head[15:0],
                                  head[23:16]));
    end
  endfunction

  virtual task run();
    int unsigned changes;
    longint unsigned started;
    block_t expected;
    logic [31:0] head;
    rfdr_cmd scan;
    changes = 3;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    fitted = 1'b1;
    env.mem.set_backpressure(10);
    fw.sq_log2 = 6;
    ports.start();
    fw.init();
    start_log(lanes, 256, 0, epoch);
    started = rfdr_log::now();
    groups(rng.range(5, 8));

    for (int change = 0; change < changes; change++) begin
      int unsigned next_lanes;
      int unsigned busy;
      int unsigned count;
      logic [31:0] status;
      longint unsigned idle_at;
      longint unsigned last_status;
      rfdr_cmd mode;

      // the groups are posted and still programming, and the mode goes in as soon as STATUS
      // shows the log quiesced
      busy = 0;
      status = '0;
      while (!status[StatusQuiesced] && rfdr_log::now() - started < 1_000_000) begin
        apb.read(RegStatus, status);
        if (!status[StatusQuiesced]) busy++;
      end
      idle_at = rfdr_log::now();
      if (!status[StatusQuiesced]) begin
        rfdr_log::error($sformatf("log not quiesced 1,000,000 cycles into the %0d-lane generation (STATUS 0x%08x)",
                                  lanes, status));
        return;
      end
      if (change > 0) check_generation(started, expected, head);
      apb.read(RegHead, head);
      next_lanes = (lanes - 1 + rng.range(1, TbCfg.Lanes - 1)) % TbCfg.Lanes + 1;
      fw.fdr_mode(next_lanes, 256, 0, epoch, mode);
      fw.wait_cmd(mode);

      last_status = 0;
      foreach (ports.lanes[l])
        if (ports.lanes[l].last_status > last_status) last_status = ports.lanes[l].last_status;
      if (busy == 0)
        rfdr_log::error("scenario not reached: the log was idle before the first STATUS read");
      count = held_stripes(started);
      if (count == 0)
        rfdr_log::error($sformatf("scenario not reached: no stripe of the %0d-lane generation was held behind the one before it",
                                  lanes));
      rfdr_log::info($sformatf("%0d lanes to %0d: %0d stripes held, STATUS.QUIESCED read %0d cycles after the last program status, mode completed %0d cycles after it",
                               lanes, next_lanes, count, idle_at - last_status,
                               mode.cq_cycle - last_status));
      apb.check(RegMode, {16'd256, 13'd0, 3'(next_lanes)}, 32'hFFFF_0007, "MODE after the change");

      expected = generation_block(head);
      started = idle_at;
      lanes = next_lanes;
      capacity = lanes * UnitBodyBytes;
      groups(change + 1 == changes ? rng.range(3, 5) : rng.range(5, 8));
    end

    flush();
    check_generation(started, expected, head);
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

function automatic rfdr_test rfdr_make_series_test(string name, rfdr_env env);
  case (name)
    "series_spare": begin
      rfdr_test_series_spare test = new(env);
      return test;
    end
    "series_media_fault": begin
      rfdr_test_series_media_fault test = new(env);
      return test;
    end
    "series_erase": begin
      rfdr_test_series_erase test = new(env);
      return test;
    end
    "series_cut": begin
      rfdr_test_series_cut test = new(env);
      return test;
    end
    "series_barrier_end": begin
      rfdr_test_series_barrier_end test = new(env);
      return test;
    end
    "series_lane_change": begin
      rfdr_test_series_lane_change test = new(env);
      return test;
    end
    default: return rfdr_make_rule_test(name, env);
  endcase
endfunction
