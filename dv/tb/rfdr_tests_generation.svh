// A HEAD or NEXT_LSN write in a running generation may end it. The records sequenced after the
// write then wait for the next mode command, which must be accepted and have them logged.
class rfdr_generation_test extends rfdr_ref_test;
  int unsigned kept_records;
  int unsigned issue_mark;
  int unsigned programs_at_write;
  int unsigned reopen_lanes;
  int unsigned settle_cycles = 50_000;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  // the model's position at the write
  function void mark_write();
    kept_records = model.model.current == null ? 0 : model.model.current.hosts.size();
    issue_mark = model.model.issued;
    programs_at_write = programs();
  endfunction

  function void move_prediction(rfdr_ref_prediction p, rfdr_ref_generation ended,
                                rfdr_ref_generation waiting);
    if (p.generation == ended && p.issue >= issue_mark) p.generation = waiting;
    if (p.cover_generation == ended && p.cover_index >= kept_records) begin
      p.cover_generation = waiting;
      p.cover_index -= kept_records;
    end
  endfunction

  // move the records sequenced after the write into a generation that waits for a mode command
  function void defer_records();
    rfdr_ref_append_model appends;
    rfdr_ref_generation ended;
    rfdr_ref_generation waiting;
    appends = model.model;
    ended = appends.current;
    if (ended == null || ended.hosts.size() <= kept_records) return;
    waiting = appends.open_generation(1'b0);
    waiting.first_lsn = ended.hosts[kept_records].lsn;
    waiting.prev_last = waiting.first_lsn - 1;
    if (ended.lsn_written && ended.written_index == kept_records)
      waiting.prev_last = ended.written_last;
    while (ended.hosts.size() > kept_records) begin
      waiting.hosts.push_back(ended.hosts[kept_records]);
      waiting.read_error.push_back(ended.read_error[kept_records]);
      ended.hosts.delete(kept_records);
      ended.read_error.delete(kept_records);
    end
    ended.closed = 1'b1;
    appends.current = waiting;
    if (appends.last_generation == ended && appends.last_index >= kept_records) begin
      appends.last_generation = waiting;
      appends.last_index -= kept_records;
    end
    foreach (model.predictions[seq]) move_prediction(model.predictions[seq], ended, waiting);
    foreach (appends.barriers[i]) move_prediction(appends.barriers[i], ended, waiting);
    foreach (model.durable_issued[i]) begin
      move_prediction(model.durable_issued[i], ended, waiting);
      if (model.durable_issued_in[i] == ended && model.durable_issued[i].issue >= issue_mark)
        model.durable_issued_in[i] = waiting;
    end
  endfunction

  task wait_done(rfdr_cmd cmd, int unsigned cycles);
    longint unsigned start;
    start = rfdr_log::now();
    while (!cmd.done && fw.up && rfdr_log::now() - start < cycles) @(posedge env.sys.clk_i);
  endtask

  function int unsigned programs();
    int unsigned count;
    count = 0;
    foreach (env.lanes[i]) count += env.lanes[i].programs;
    return count;
  endfunction

  // The barrier behind the write completes, or it waits because the write ended the generation,
  // and then the next mode command must be accepted and log the records that wait.
  task settle(rfdr_cmd barrier, int unsigned segment_kib, epoch_t epoch, output bit logged);
    rfdr_cmd mode;
    logic [31:0] status;
    wait_done(barrier, settle_cycles);
    logged = barrier.done;
    if (logged) begin
      rfdr_log::info($sformatf("logging goes on after the write: %s completes %s after %0d cycles",
                               barrier.describe(), rfdr_status_name(barrier.cpl.status),
                               barrier.done_cycle - barrier.submit_cycle));
      return;
    end
    apb.read(RegStatus, status);
    rfdr_log::info($sformatf(
                   "%s waits %0d cycles after the write, STATUS 0x%08x, %0d programs since; a mode command follows",
                   barrier.describe(), settle_cycles, status, programs() - programs_at_write));
    // no generation is open, so nothing may be programmed
    if (programs() != programs_at_write)
      rfdr_log::error($sformatf("%0d units programmed after the write, but the barrier behind it waits",
                                programs() - programs_at_write));
    defer_records();
    fw.fdr_mode(reopen_lanes, segment_kib, 0, epoch, mode);
    fw.wait_cmd(mode, 200_000);
    if (!mode.done) return;
    rfdr_log::info($sformatf("the mode command completes %s", rfdr_status_name(mode.cpl.status)));
    fw.wait_cmd(barrier, 200_000);
    logged = barrier.done && mode.cpl.status == StsOk;
  endtask

  task cut_and_scan(epoch_t epoch);
    rfdr_cmd scan;
    fw.wait_quiesced();
    env.power_cut();
    after_cut();
    scan_at(scan, 1'b1, 0, 0, epoch);
    if (scan.done) sb.check_scan(scan, 0, 1'b1, env.cqmon.scan_writes);
  endtask
endclass

// appends and a durable barrier posted before the first mode command after reset
class rfdr_test_gen_staged_before_mode extends rfdr_generation_test;
  localparam epoch_t Epoch = 16'd1;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 800_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd appends[$];
    rfdr_cmd barrier;
    rfdr_cmd mode;
    logic [31:0] status;
    int unsigned completed;
    lanes = 1;
    fw.use_irq = 1'b1;
    fw.init();

    // one doorbell
    fw.hold_doorbell = 1'b1;
    for (int i = 0; i < 4; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(10, 300), cmd);
      appends.push_back(cmd);
    end
    fw.fdr_barrier(1'b1, barrier);
    fw.hold_doorbell = 1'b0;
    fw.ring();
    env.idle(20_000);

    // staged and waiting for a generation
    apb.read(RegStatus, status);
    completed = 0;
    foreach (appends[i]) if (appends[i].done) completed++;
    rfdr_log::info($sformatf("before the mode command: %0d of 4 appends complete, barrier done %0d, STATUS 0x%08x, %0d programs",
                             completed, barrier.done, status, programs()));
    if (barrier.done)
      rfdr_log::error("the durable barrier completed before a mode command, with no stripe programmed");
    if (programs() != 0)
      rfdr_log::error($sformatf("%0d units programmed before the first mode command", programs()));

    fw.fdr_mode(1, 256, 0, Epoch, mode);
    fw.wait_cmd(mode, 200_000);
    if (!mode.done) return;
    rfdr_log::info($sformatf("the mode command completes %s", rfdr_status_name(mode.cpl.status)));
    fw.wait_cmd(barrier, 200_000);
    if (!barrier.done || mode.cpl.status != StsOk) return;
    rfdr_log::info($sformatf("the barrier completes at cycle %0d, the mode command at %0d",
                             barrier.done_cycle, mode.done_cycle));

    // the first generation goes on
    for (int i = 0; i < 6; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
    flush();
    cut_and_scan(Epoch);
  endtask
endclass

// a HEAD write of the value it reads in a running generation, then an append and a durable barrier
class rfdr_test_gen_head_write extends rfdr_generation_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd barrier;
    logic [31:0] head;
    epoch_t epoch;
    bit logged;
    lanes = pick_lanes();
    // the mode command after the write may change the lane count
    if (!$value$plusargs("reopen_lanes=%d", reopen_lanes)) reopen_lanes = lanes;
    epoch = epoch_t'(rng.range(0, 200));
    env.mem.set_backpressure(10);
    fw.init();
    start_log(lanes, 256, 0, epoch);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 100, cmd);
    fw.fdr_barrier(1'b1, barrier);
    fw.wait_cmd(barrier);
    fw.wait_quiesced();

    apb.read(RegHead, head);
    mark_write();
    apb.write(RegHead, {8'd0, head[23:0]});
    model.set_head(head[15:0], head[23:16]);
    rfdr_log::info($sformatf("HEAD %0d/%0d written back at %0d lanes", head[15:0], head[23:16],
                             lanes));

    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 200, cmd);
    fw.fdr_barrier(1'b1, barrier);
    settle(barrier, 256, epoch, logged);
    if (!logged) return;
    for (int i = 0; i < 4; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
    flush();
    cut_and_scan(epoch);
  endtask
endclass

// NEXT_LSN written 2 to 1,000 above its value in a running generation, which either refuses the
// write or recovers every record acknowledged after it
class rfdr_test_gen_next_lsn extends rfdr_generation_test;
  localparam epoch_t Epoch = 16'd4;

  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd barrier;
    logic [31:0] next;
    logic [31:0] unused;
    lsn_t written;
    bit slverr;
    bit dropped;
    bit logged;
    lanes = pick_lanes();
    reopen_lanes = lanes;
    env.mem.set_backpressure(10);
    fw.init();
    start_log(lanes, 256, 0, Epoch);
    for (int i = 0; i < 6; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2000), cmd);
    fw.fdr_barrier(1'b1, barrier);
    fw.wait_cmd(barrier);
    fw.wait_quiesced();

    apb.read(RegNextLsn, next);
    if (next != sb.next_lsn)
      rfdr_log::error($sformatf("NEXT_LSN reads 0x%08x, expected 0x%08x", next, sb.next_lsn));
    written = next + rng.range(2, 1000);
    mark_write();
    apb.access(1'b1, RegNextLsn, written, unused, slverr, dropped);
    if (slverr) begin
      rfdr_log::info($sformatf("NEXT_LSN write of 0x%08x refused at %0d lanes", written, lanes));
      apb.check(RegNextLsn, next, 32'hFFFF_FFFF, "NEXT_LSN after a refused write");
    end else begin
      rfdr_log::info($sformatf("NEXT_LSN write of 0x%08x over 0x%08x accepted at %0d lanes",
                               written, next, lanes));
      apb.check(RegNextLsn, written, 32'hFFFF_FFFF, "NEXT_LSN after the write");
      sb.resume(written);
      // LSNs that were never issued are no gap in the replay
      sb.resumed_after_fault(written);
    end

    for (int i = 0; i < 6; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2000), cmd);
    fw.fdr_barrier(1'b1, barrier);
    settle(barrier, 256, Epoch, logged);
    if (!logged) return;
    cut_and_scan(Epoch);
  endtask
endclass

// A HEAD write that ends the running generation, and at once, in the next APB transfer, a
// NEXT_LSN write above the value read. No generation is open for the second write, so it must be
// accepted like one that comes later.
class rfdr_test_gen_head_then_lsn extends rfdr_generation_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 600_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd barrier;
    logic [31:0] head;
    logic [31:0] next;
    logic [31:0] unused;
    lsn_t written;
    longint unsigned start;
    longint unsigned accesses;
    longint unsigned elapsed;
    bit slverr;
    bit dropped;
    epoch_t epoch;
    lanes = pick_lanes();
    epoch = epoch_t'(rng.range(0, 200));
    fw.init();
    start_log(lanes, 256, 0, epoch);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 100, cmd);
    fw.fdr_barrier(1'b1, barrier);
    fw.wait_cmd(barrier);
    fw.wait_quiesced();
    apb.read(RegHead, head);
    apb.read(RegNextLsn, next);
    written = next + rng.range(2, 1000);

    // two transfers back to back, the second setup phase two cycles after the first
    start = rfdr_log::now();
    accesses = apb.accesses;
    apb.write(RegHead, {8'd0, head[23:0]});
    model.set_head(head[15:0], head[23:16]);
    apb.access(1'b1, RegNextLsn, written, unused, slverr, dropped);
    elapsed = rfdr_log::now() - start;
    rfdr_log::info($sformatf("HEAD %0d/%0d written back, then NEXT_LSN 0x%08x over 0x%08x at %0d lanes, %0d cycles for both: pslverr %0d",
                             head[15:0], head[23:16], written, next, lanes, elapsed, slverr));
    if (apb.accesses != accesses + 2 || elapsed != 4)
      rfdr_log::error($sformatf("scenario not reached: %0d accesses in %0d cycles, not two back to back",
                                apb.accesses - accesses, elapsed));
    if (slverr) begin
      rfdr_log::error($sformatf("NEXT_LSN write of 0x%08x refused in the transfer after the HEAD write that ended the generation",
                                written), "gen:head_then_lsn");
      apb.check(RegNextLsn, next, 32'hFFFF_FFFF, "NEXT_LSN after the refused write");
      // the same write one transfer later
      apb.read(RegStatus, unused);
      apb.access(1'b1, RegNextLsn, written, unused, slverr, dropped);
      rfdr_log::info($sformatf("the same write one transfer later: pslverr %0d", slverr));
      if (slverr) return;
    end
    apb.check(RegNextLsn, written, 32'hFFFF_FFFF, "NEXT_LSN after the write");
    sb.resume(written);
    model.model.end_generation();
    sb.end_generation();
  endtask
endclass

// A reset while host reads or replay writes are open. The host bus is not reset and answers them
// in the quiet time, while STATUS is read and BBT_SPARE written about every 25 cycles.
class rfdr_test_stray_quiesced extends rfdr_ref_test;
  bit replay;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
    replay = $test$plusargs("replay");
  endfunction

  function int unsigned open_read_beats();
    int unsigned beats;
    beats = 0;
    foreach (env.mem.reads[i])
      if (env.mem.reads[i].ax.id < AxiIdDescRead)
        beats += env.mem.reads[i].ax.len + 1 - env.mem.reads[i].beat;
    return beats;
  endfunction

  function int unsigned open_scan_responses();
    int unsigned count;
    count = 0;
    foreach (env.mem.responses[i])
      if (env.mem.responses[i].ax.id == AxiIdScanWrite && !env.mem.responses[i].stale) count++;
    return count;
  endfunction

  task open_reads();
    rfdr_cmd cmd;
    longint unsigned start;
    env.mem.read_latency = 400;
    fw.init();
    start_log(1);
    fw.hold_doorbell = 1'b1;
    for (int i = 0; i < 6; i++) fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 2000, cmd);
    fw.hold_doorbell = 1'b0;
    fw.ring();
    start = rfdr_log::now();
    while (open_read_beats() < 96 && rfdr_log::now() - start < 20_000) @(posedge env.sys.clk_i);
    rfdr_log::info($sformatf("reset with %0d payload read beats open", open_read_beats()));
    if (open_read_beats() == 0) rfdr_log::error("scenario not reached: no payload read open");
  endtask

  task open_replay();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    longint unsigned start;
    fw.init();
    start_log(1);
    for (int i = 0; i < 40; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(500, 3000), cmd);
    flush();
    restart();
    env.idle(env.mem.quiet_cycles);
    env.mem.write_latency = 600;
    fw.fdr_scan(1'b0, scan);
    start = rfdr_log::now();
    while (open_scan_responses() < 2 && rfdr_log::now() - start < 200_000)
      @(posedge env.sys.clk_i);
    rfdr_log::info($sformatf("reset with %0d replay write responses open, scan done %0d",
                             open_scan_responses(), scan.done));
    if (open_scan_responses() == 0)
      rfdr_log::error("scenario not reached: no replay write response open");
  endtask

  virtual task run();
    logic [31:0] status;
    logic [31:0] unused;
    longint unsigned strays_at_start;
    longint unsigned strays_at_end;
    longint unsigned released;
    int unsigned rounds;
    int unsigned bad_status;
    int unsigned refused;
    bit slverr;
    bit dropped;
    string seen;
    env.mem.keep_bursts = 1'b1;
    if (replay) open_replay();
    else open_reads();

    env.reset(3);
    released = rfdr_log::now();
    strays_at_start = env.mem.stray_beats + env.mem.stray_responses;
    apb.max_wait = 3;
    rounds = 0;
    bad_status = 0;
    refused = 0;
    seen = "";
    while (rfdr_log::now() < released + env.mem.quiet_cycles + 40) begin
      apb.access(1'b0, RegStatus, 32'h0, status, slverr, dropped);
      apb.max_wait = 0;
      if (status != StatusReset || slverr) begin
        bad_status++;
        seen = {seen, $sformatf(" 0x%02x@%0d", status, rfdr_log::now() - released)};
      end
      apb.access(1'b1, RegBbtSpare, {16'd0, 16'(RfdrDefaultCfg.BlocksPerLane - 1)}, unused,
                 slverr, dropped);
      if (slverr) begin
        refused++;
        seen = {seen, $sformatf(" pslverr@%0d", rfdr_log::now() - released)};
      end
      rounds++;
      env.idle(21);
    end
    strays_at_end = env.mem.stray_beats + env.mem.stray_responses;
    rfdr_log::info($sformatf(
                   "%0d stray read beats and %0d stray write responses, %0d of them after the first access",
                   env.mem.stray_beats, env.mem.stray_responses, strays_at_end - strays_at_start));
    rfdr_log::info($sformatf("%0d STATUS reads other than 0x01 and %0d refused BBT_SPARE writes in %0d rounds%s",
                             bad_status, refused, rounds, seen));
    if (strays_at_end == strays_at_start)
      rfdr_log::error("scenario not reached: no stray response arrived while the registers were read");
    if (bad_status != 0)
      rfdr_log::error($sformatf("%0d of %0d STATUS reads are not 0x01 while stray responses arrive",
                                bad_status, rounds));
    if (refused != 0)
      rfdr_log::error($sformatf("%0d of %0d BBT_SPARE writes refused while stray responses arrive",
                                refused, rounds));
    apb.check(RegErrCode, ErrStray, 32'hFF, "ERR_CODE after stray responses");
  endtask
endclass

function automatic rfdr_test rfdr_make_generation_test(string name, rfdr_env env);
  case (name)
    "gen_staged_before_mode": begin
      rfdr_test_gen_staged_before_mode test = new(env);
      return test;
    end
    "gen_head_write": begin
      rfdr_test_gen_head_write test = new(env);
      return test;
    end
    "gen_next_lsn": begin
      rfdr_test_gen_next_lsn test = new(env);
      return test;
    end
    "gen_head_then_lsn": begin
      rfdr_test_gen_head_then_lsn test = new(env);
      return test;
    end
    "stray_quiesced": begin
      rfdr_test_stray_quiesced test = new(env);
      return test;
    end
    default: return rfdr_make_commit_place_test(name, env);
  endcase
endfunction
