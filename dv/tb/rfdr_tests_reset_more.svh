// Resets of the block alone with host bursts left open. The block issues no address in the quiet
// time after a release, so every read beat and write response taken then is a stray, and the
// registers must read and take writes as after a reset with nothing open.
class rfdr_reset_stray_test extends rfdr_fault_test;
  longint unsigned released;
  int unsigned window;
  int unsigned log_blocks = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks;

  // handshakes seen on the host bus in the quiet time of the last release
  int unsigned stray_beats;
  int unsigned stray_responses;
  int unsigned stray_errors;
  longint unsigned last_stray;
  int unsigned irq_cycles;
  longint unsigned first_address;

  // register rounds since the last release
  int unsigned rounds;
  int unsigned status_reads;
  int unsigned writes;
  int unsigned refused;
  string seen;

  // writes of a round, of which the quiesced ones stop once descriptors are posted
  bit quiesced_writes = 1'b1;
  bit move_head = 1'b1;
  bit ring_writes = 1'b1;

  int unsigned errors_kept;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
  endfunction

  function int unsigned flash_commands();
    int unsigned count;
    count = 0;
    foreach (env.lanes[i]) count += env.lanes[i].programs + env.lanes[i].page_reads + env.lanes[i].erases;
    return count;
  endfunction

  function longint unsigned since_release();
    return rfdr_log::now() - released;
  endfunction

  function bit in_quiet_time();
    return rfdr_log::now() < released + env.mem.quiet_cycles;
  endfunction

  // Every beat and response of the quiet time is a stray, and a later reset ends the watch. The
  // watch starts in the cycle of the release, where rst_ni has not risen yet.
  task watch_quiet_time(int unsigned id);
    int unsigned flash_before;
    flash_before = flash_commands();
    while (window == id && in_quiet_time()) begin
      axi_req_t req;
      axi_rsp_t rsp;
      @(posedge env.sys.clk_i);
      if (window != id || !env.sys.rst_ni) break;
      req = env.mem.vif.req;
      rsp = env.mem.vif.rsp;
      if (rsp.r_valid && req.r_ready) begin
        stray_beats++;
        if (rsp.r.resp != 2'b00) stray_errors++;
        last_stray = since_release();
      end
      if (rsp.b_valid && req.b_ready) begin
        stray_responses++;
        if (rsp.b.resp != 2'b00) stray_errors++;
        last_stray = since_release();
      end
      if (env.sys.irq) begin
        if (irq_cycles == 0)
          rfdr_log::error($sformatf("irq_o high %0d cycles after the reset, with nothing but stray responses",
                                    since_release()), "stray:irq");
        irq_cycles++;
      end
    end
    if (window == id && flash_commands() != flash_before)
      rfdr_log::error($sformatf("%0d flash commands issued in the quiet time, before any command could be read",
                                flash_commands() - flash_before), "stray:flash");
  endtask

  task watch_first_address(int unsigned id);
    first_address = 0;
    while (window == id && first_address == 0) begin
      @(posedge env.sys.clk_i);
      if (!env.sys.rst_ni) break;
      if (env.mem.vif.req.ar_valid || env.mem.vif.req.aw_valid) first_address = since_release();
    end
  endtask

  // reset the block alone while the host bus keeps its bursts, and stop any traffic with it
  task reset_block(int unsigned cycles);
    window++;
    if (env.traffic_running != 0) env.stop_traffic = 1'b1;
    env.reset(cycles);
    released = rfdr_log::now();
    stray_beats = 0;
    stray_responses = 0;
    stray_errors = 0;
    last_stray = 0;
    irq_cycles = 0;
    rounds = 0;
    status_reads = 0;
    writes = 0;
    refused = 0;
    seen = "";
    fork
      watch_quiet_time(window);
      watch_first_address(window);
    join_none
  endtask

  function int unsigned open_beats(bit descriptors);
    int unsigned beats;
    beats = 0;
    foreach (env.mem.reads[i])
      if ((env.mem.reads[i].ax.id == AxiIdDescRead) == descriptors)
        beats += env.mem.reads[i].ax.len + 1 - env.mem.reads[i].beat;
    return beats;
  endfunction

  function int unsigned open_responses(logic [3:0] id);
    int unsigned count;
    count = 0;
    foreach (env.mem.responses[i]) if (env.mem.responses[i].ax.id == id && !env.mem.responses[i].stale) count++;
    return count;
  endfunction

  // error responses on beats of the bursts left open, the first one always when first is set
  function void fail_stale_beats(int unsigned pct, bit first);
    bit marked;
    errors_kept = env.mem.read_errors.size();
    marked = !first;
    foreach (env.mem.reads[i]) begin
      addr_t base;
      if (!env.mem.reads[i].stale) continue;
      base = env.mem.reads[i].ax.addr & ~addr_t'(7);
      for (int unsigned beat = env.mem.reads[i].beat; beat <= env.mem.reads[i].ax.len; beat++) begin
        if (marked && !rng.percent(pct)) continue;
        marked = 1'b1;
        env.mem.read_errors.push_back('{low: base + 8 * beat, high: base + 8 * beat + 8});
      end
    end
  endfunction

  function void fail_stale_responses(int unsigned pct, bit first);
    bit marked;
    marked = !first;
    foreach (env.mem.responses[i]) begin
      if (!env.mem.responses[i].stale) continue;
      if (marked && !rng.percent(pct)) continue;
      marked = 1'b1;
      env.mem.responses[i].resp = rng.percent(50) ? 2'b11 : 2'b10;
    end
  endfunction

  function void clear_stale_errors();
    while (env.mem.read_errors.size() > errors_kept) void'(env.mem.read_errors.pop_back());
  endfunction

  task write_back(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, string name);
    logic [31:0] data;
    bit slverr;
    bit dropped;
    apb.access(1'b1, addr, value, data, slverr, dropped);
    if (dropped) return;
    writes++;
    if (slverr) begin
      refused++;
      seen = {seen, $sformatf(" %s:pslverr@%0d", name, since_release())};
      rfdr_log::error($sformatf("%s write of 0x%08x refused %0d cycles after the reset", name, value,
                                since_release()), "stray:write_refused");
      return;
    end
    apb.access(1'b0, addr, 32'h0, data, slverr, dropped);
    if (dropped) return;
    if (slverr || (data & mask) != (value & mask))
      rfdr_log::error($sformatf("%s reads 0x%08x after a write of 0x%08x, %0d cycles after the reset",
                                name, data, value, since_release()), "stray:readback");
  endtask

  // STATUS, IRQ_STATUS and the writes that need a quiesced log. Before the rings are enabled
  // STATUS must read its reset value, after that only the quiesced bit may differ.
  task round(bit exact);
    logic [31:0] data;
    bit slverr;
    bit dropped;
    string expected_status;
    expected_status = $sformatf("0x%08x", StatusReset);
    apb.access(1'b0, RegStatus, 32'h0, data, slverr, dropped);
    if (dropped) return;
    status_reads++;
    if (slverr || (exact ? data != StatusReset : (data & ~(32'h1 << StatusQuiesced)) != 0)) begin
      seen = {seen, $sformatf(" STATUS:0x%02x@%0d", data, since_release())};
      rfdr_log::error($sformatf("STATUS reads 0x%08x %0d cycles after the reset, expected %s", data,
                                since_release(), exact ? expected_status : "no bit but QUIESCED"),
                      "stray:status");
    end
    if (in_quiet_time()) begin
      apb.access(1'b0, RegIrqStatus, 32'h0, data, slverr, dropped);
      if (dropped) return;
      if (slverr || data != 0) begin
        seen = {seen, $sformatf(" IRQ_STATUS:0x%02x@%0d", data, since_release())};
        rfdr_log::error($sformatf("IRQ_STATUS reads 0x%08x %0d cycles after the reset", data,
                                  since_release()), "stray:irq");
      end
    end
    if (quiesced_writes)
      write_back(RegBbtSpare, {16'd0, 16'(rng.range(first_spare, RfdrDefaultCfg.BlocksPerLane - 1))},
                 32'h0000_FFFF, "BBT_SPARE");
    if (quiesced_writes && move_head) begin
      write_back(RegHead, {8'd0, 8'(rng.range(0, RfdrDefaultCfg.PagesPerBlock - 1)),
                           16'(rng.range(0, log_blocks - 1))}, 32'h00FF_FFFF, "HEAD");
      write_back(RegNextLsn, rng.next(), 32'hFFFF_FFFF, "NEXT_LSN");
    end
    if (ring_writes) begin
      if (rounds % 2 == 0) write_back(RegSqBase, rng.next() & ~32'h1F, 32'hFFFF_FFFF, "SQ_BASE");
      else write_back(RegCqBase, rng.next() & ~32'hF, 32'hFFFF_FFFF, "CQ_BASE");
    end
    rounds++;
  endtask

  task rounds_until(longint unsigned cycle, bit exact);
    while (rfdr_log::now() < cycle) begin
      round(exact);
      env.idle(rng.range(0, 12));
    end
  endtask

  // the state a reset leaves, for firmware's own set-up after the rounds
  task restore_registers();
    apb.write(RegBbtSpare, 32'h0);
    apb.write(RegHead, 32'h0);
    apb.write(RegNextLsn, 32'h0);
  endtask

  function void report_window(string what);
    rfdr_log::info($sformatf(
                   "%s: %0d stray beats and %0d stray responses, %0d with an error response, the last %0d cycles after the release; %0d rounds, %0d STATUS reads, %0d writes, %0d refused%s",
                   what, stray_beats, stray_responses, stray_errors, last_stray, rounds,
                   status_reads, writes, refused, seen));
  endfunction

  // The first error since the reset is the first stray, whatever its response code. A stray
  // taken in the last few cycles may not have reached the register yet, so either value passes.
  task check_stray_error(string what);
    logic [31:0] code;
    logic [31:0] err_addr;
    longint unsigned asked;
    bit first;
    asked = rfdr_log::now();
    apb.read(RegErrCode, code);
    if (!env.mem.stray_seen) begin
      if (code[7:0] != 0)
        rfdr_log::error($sformatf("ERR_CODE %0d %s, with no stray response", code[7:0], what),
                        "stray:err_code");
      return;
    end
    if (code[7:0] == 0 && env.mem.stray_cycle + 8 > asked) return;
    if (code[7:0] != ErrStray) begin
      rfdr_log::error($sformatf("ERR_CODE %0d %s, the first error was a stray response", code[7:0],
                                what), "stray:err_code");
      return;
    end
    apb.read(RegErrAddr, err_addr);
    first = 1'b0;
    foreach (env.mem.first_stray_ids[i]) if (err_addr == {28'd0, env.mem.first_stray_ids[i]}) first = 1'b1;
    if (!first)
      rfdr_log::error($sformatf("ERR_ADDR 0x%08x %s, the first stray response had ID %0d", err_addr,
                                what, env.mem.first_stray_ids[0]), "stray:err_code");
  endtask

  // no stray may raise a descriptor or write error
  task check_no_error_irq(string what);
    apb.check(RegIrqStatus, 32'h0, (32'h1 << IrqDescError) | (32'h1 << IrqWriteError),
              {"IRQ_STATUS DESC_ERROR and WRITE_ERROR ", what});
    apb.check(RegStatus, 32'h0, 32'h1 << StatusSqStopped, {"STATUS.SQ_STOPPED ", what});
  endtask

  // read the log the reset left, resume behind it and log a second generation
  task resume_and_extend();
    rfdr_cmd scan;
    apb.write(RegErrCode, 32'h0);
    scan_check(scan, 1'b0);
    if (!scan.done || scan.cpl.status != StsOk) return;
    resume(scan);
    start_log(lanes, rng.percent(50) ? 256 : 512, rng.percent(50) ? 0 : 2048);
    traffic(rng.range(30, 60), 0, 2500, 8, 4, 2, 30);
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// A descriptor batch left open at the reset with 700 to 940 cycles of host latency, so that its
// beats come back late in the quiet time, the first of them with an error response.
class rfdr_test_reset_stray_desc extends rfdr_reset_stray_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    int unsigned latency;
    longint unsigned start;
    env.mem.keep_bursts = 1'b1;
    env.mem.set_backpressure(10);
    lanes = pick_lanes();
    fw.init();
    start_log(lanes);
    traffic(rng.range(20, 60), 0, 3000, 8, 4, 0, 20);
    flush();

    // one batch in flight
    env.mem.set_backpressure(0);
    latency = rng.range(700, 940);
    env.mem.read_latency = latency;
    fw.hold_doorbell = 1'b1;
    for (int i = 0; i < 8; i++) fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2000), cmd);
    fw.hold_doorbell = 1'b0;
    fw.ring();
    start = rfdr_log::now();
    while (open_beats(1'b1) == 0 && rfdr_log::now() - start < 400) @(posedge env.sys.clk_i);
    if (open_beats(1'b1) == 0 || open_beats(1'b0) != 0) begin
      rfdr_log::error($sformatf("scenario not reached: %0d descriptor and %0d payload beats open",
                                open_beats(1'b1), open_beats(1'b0)));
      return;
    end
    rfdr_log::info($sformatf("reset with %0d descriptor beats open at %0d lanes, host latency %0d",
                             open_beats(1'b1), lanes, latency));
    reset_block(rng.range(1, 6));
    fail_stale_beats(25, 1'b1);

    apb.max_wait = 3;
    apb.write(RegIrqEnable, 32'hFF);
    apb.max_wait = 0;
    rounds_until(released + env.mem.quiet_cycles + 40, 1'b1);
    report_window("after the reset");
    if (stray_beats == 0 || stray_errors == 0 || last_stray < 512)
      rfdr_log::error("scenario not reached: stray descriptor beats with an error response late in the quiet time");
    check_stray_error("after the quiet time");
    check_no_error_irq("after the quiet time");
    apb.check(RegIrqStatus, 32'h0, 32'hFF, "IRQ_STATUS after the quiet time");
    clear_stale_errors();
    restore_registers();

    fw.init();
    resume_and_extend();
  endtask
endclass

// A scan cut in its replay with its write responses due late in the quiet time, the first an
// error. Firmware resumes in the first accesses and posts a mode command and appends at once.
class rfdr_test_reset_replay_resume extends rfdr_reset_stray_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_cmd cut_scan;
    rfdr_cmd mode;
    rfdr_cmd last;
    lsn_t next;
    logic [31:0] end_of_log;
    int unsigned scan_writes;
    int unsigned new_lanes;
    epoch_t epoch;
    longint unsigned start;
    env.mem.keep_bursts = 1'b1;
    env.mem.set_backpressure(10);
    lanes = pick_lanes();
    fw.init();
    start_log(lanes);
    traffic(rng.range(100, 160), 500, 3000, 6, 3, 0, 20);
    flush();
    restart();
    scan_check(scan, 1'b1);
    if (!scan.done || scan.cpl.status != StsOk) return;
    next = scan.cpl.w3[17] ? scan.cpl.w2 + 1 : 32'h0;
    end_of_log = env.mem.read32(scan.desc.w3 + 24);

    // the same scan again, cut once a replay response is open
    env.mem.set_backpressure(0);
    env.mem.write_latency = rng.range(850, 1000);
    fw.fdr_scan(1'b0, cut_scan);
    start = rfdr_log::now();
    while (open_responses(AxiIdScanWrite) == 0 && rfdr_log::now() - start < 400_000)
      @(posedge env.sys.clk_i);
    env.idle(rng.range(0, 60));
    if (cut_scan.done || open_responses(AxiIdScanWrite) == 0) begin
      rfdr_log::error("scenario not reached: the scan must be replaying with a response open at the reset");
      return;
    end
    rfdr_log::info($sformatf("reset with %0d replay responses open, response latency %0d",
                             open_responses(AxiIdScanWrite), env.mem.write_latency));
    scan_writes = env.cqmon.scan_writes.size();
    reset_block(rng.range(1, 6));
    fail_stale_responses(50, 1'b1);
    env.mem.write_latency = 6;
    env.mem.read_latency = rng.range(4, 60);

    // resume in the first accesses out of reset
    apb.max_wait = 3;
    apb.write(RegNextLsn, next);
    apb.max_wait = 0;
    apb.write(RegHead, {8'd0, end_of_log[23:0]});
    apb.check(RegNextLsn, next, 32'hFFFF_FFFF, "NEXT_LSN written out of reset");
    apb.check(RegHead, end_of_log, 32'h00FF_FFFF, "HEAD written out of reset");
    sb.resume(next);
    model.set_head(end_of_log[15:0], end_of_log[23:16]);
    move_head = 1'b0;
    ring_writes = 1'b0;
    repeat (rng.range(1, 3)) round(1'b1);
    apb.write(RegBbtSpare, 32'h0);
    quiesced_writes = 1'b0;

    // the commands, posted at once
    fw.init();
    apb.write(RegIrqEnable, 32'hFF);
    new_lanes = rng.range(1, TbCfg.Lanes);
    epoch = epoch_t'(rng.range(1, 300));
    fw.hold_doorbell = 1'b1;
    fw.fdr_mode(new_lanes, rng.percent(50) ? 256 : 512, rng.percent(50) ? 0 : 1000, epoch, mode);
    for (int i = 0; i < 6; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (i == 2) fw.fdr_barrier(1'b1, cmd);
      if (i == 4) fw.fdr_barrier(1'b0, cmd);
    end
    fw.fdr_barrier(1'b1, last);
    fw.hold_doorbell = 1'b0;
    fw.ring();
    rfdr_log::info($sformatf("mode command and appends posted %0d cycles after the reset",
                             since_release()));
    rounds_until(released + env.mem.quiet_cycles - 8, 1'b0);
    report_window("after the reset");
    if (stray_responses == 0 || stray_errors == 0 || last_stray < 512)
      rfdr_log::error("scenario not reached: stray replay responses with an error response late in the quiet time");

    fw.wait_cmd(last, 400_000);
    rfdr_log::info($sformatf("first address %0d cycles after the reset, mode command %s",
                             first_address, mode.done ? rfdr_status_name(mode.cpl.status) : "open"));
    if (!mode.done || !last.done) return;
    check_stray_error("after the commands");
    check_no_error_irq("after the commands");
    if (env.cqmon.scan_writes.size() != scan_writes)
      rfdr_log::error($sformatf("%0d scan writes after the reset, which cut the scan",
                                env.cqmon.scan_writes.size() - scan_writes), "stray:cut_scan");
    for (int unsigned offset = 0; offset < ResultBytes + MaxGapEntries * GapEntryBytes; offset += 4) begin
      if (env.mem.read32(cut_scan.desc.w3 + offset) != 32'hEEEE_EEEE) begin
        rfdr_log::error($sformatf("the scan cut by the reset wrote its result area at offset %0d",
                                  offset), "stray:cut_scan");
        break;
      end
    end

    traffic(rng.range(20, 40), 0, 2500, 8, 4, 2, 30);
    flush();
    env.power_cut();
    after_cut();
    scan_check(scan, 1'b1);
  endtask
endclass

// Two resets in a row under traffic, the second inside the quiet time of the first, so that
// beats and responses of the bursts before the first reset arrive after each release. Some of
// them carry error responses. A scan is posted inside the second quiet time.
class rfdr_test_reset_twice_stray extends rfdr_reset_stray_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd scan;
    int unsigned first_strays;
    int unsigned wanted;
    env.mem.keep_bursts = 1'b1;
    env.mem.set_backpressure(10);
    env.mem.read_latency = rng.range(250, 450);
    env.mem.read_jitter = rng.range(0, 150);
    env.mem.write_latency = rng.range(150, 400);
    lanes = pick_lanes();
    fw.init();
    start_log(lanes);
    fork
      traffic(100000, 0, 3000, 8, 4, 0, 30);
      begin
        bit busy;
        env.idle(rng.range(3000, 20000));
        busy = 1'b0;
        while (!busy) begin
          @(posedge env.sys.clk_i);
          busy = env.mem.reads.size() >= 2 && open_responses(AxiIdCplWrite) > 0;
        end
        rfdr_log::info($sformatf("first reset with %0d read bursts and %0d write responses open at %0d lanes",
                                 env.mem.reads.size(), env.mem.responses.size(), lanes));
        reset_block(rng.range(1, 6));
      end
    join
    stop_traffic();
    fail_stale_beats(10, 1'b0);
    fail_stale_responses(40, 1'b0);

    apb.max_wait = 3;
    apb.write(RegIrqEnable, 32'hFF);
    apb.max_wait = 0;
    // the second reset once some of the strays are in
    wanted = rng.range(1, 60);
    while (stray_beats + stray_responses < wanted && since_release() < 700) begin
      round(1'b1);
      env.idle(rng.range(0, 12));
    end
    report_window("after the first reset");
    first_strays = stray_beats + stray_responses;
    check_stray_error("before the second reset");

    reset_block(rng.range(8, 120));
    apb.max_wait = 3;
    apb.write(RegIrqEnable, 32'hFF);
    apb.max_wait = 0;
    rounds_until(released + rng.range(600, 850), 1'b1);
    report_window("after the second reset");
    if (first_strays == 0 || stray_beats + stray_responses == 0)
      rfdr_log::error("scenario not reached: stray responses must arrive after both releases");
    check_no_error_irq("in the second quiet time");
    restore_registers();

    // the first doorbell inside the quiet time
    fw.init();
    fw.fdr_scan(1'b0, scan);
    rfdr_log::info($sformatf("scan posted %0d cycles after the second reset", since_release()));
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done) return;
    check_stray_error("after the second reset");
    check_no_error_irq("after the scan");
    clear_stale_errors();
    if (scan.cpl.status != StsOk) return;
    sb.check_scan(scan, 0, 1'b0, env.cqmon.scan_writes);
    resume(scan);
    start_log(lanes, rng.percent(50) ? 256 : 512, rng.percent(50) ? 0 : 2048);
    traffic(rng.range(30, 60), 0, 2500, 8, 4, 2, 30);
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// Payload reads left open at the reset come back late in the quiet time, some with an error
// response. The first access writes NEXT_LSN, and the doorbell of a mode command and appends
// comes 600 to 990 cycles after the release, among the strays. Their own payload bursts use the
// same IDs as the strays.
class rfdr_test_reset_first_doorbell extends rfdr_reset_stray_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_cmd mode;
    rfdr_cmd last;
    int unsigned target;
    int unsigned latency;
    int unsigned new_lanes;
    lsn_t next;
    logic [31:0] head;
    block_t start_block;
    epoch_t epoch;
    longint unsigned start;
    env.mem.keep_bursts = 1'b1;
    lanes = pick_lanes();
    target = rng.range(24, 96);
    latency = rng.range(650, 1000 - target - 60);
    env.mem.read_latency = latency;
    fw.init();
    start_log(lanes, 256, 0, rng.range(0, 100));
    fw.hold_doorbell = 1'b1;
    for (int i = 0; i < 8; i++) fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(300, 2500), cmd);
    fw.hold_doorbell = 1'b0;
    fw.ring();
    start = rfdr_log::now();
    while (open_beats(1'b0) < target && rfdr_log::now() - start < 20_000) @(posedge env.sys.clk_i);
    if (open_beats(1'b0) < target) begin
      rfdr_log::error($sformatf("scenario not reached: %0d payload beats open", open_beats(1'b0)));
      return;
    end
    rfdr_log::info($sformatf("reset with %0d payload beats open at %0d lanes, host latency %0d, %0d units programmed",
                             open_beats(1'b0), lanes, latency, env.lanes[0].programs));
    reset_block(rng.range(1, 6));
    fail_stale_beats(15, 1'b0);
    env.mem.read_latency = rng.range(4, 40);
    // the generation before the reset left no record on the media
    model.forget_generations();

    next = rng.next();
    apb.max_wait = 3;
    apb.write(RegNextLsn, next);
    apb.max_wait = 0;
    apb.check(RegNextLsn, next, 32'hFFFF_FFFF, "NEXT_LSN written in the first access");
    apb.write(RegIrqEnable, 32'hFF);
    rounds_until(released + rng.range(600, 990), 1'b1);

    // resume values, then the doorbell
    head = {8'd0, 8'(rng.range(0, RfdrDefaultCfg.PagesPerBlock - 1)), 16'(rng.range(0, 47))};
    apb.write(RegNextLsn, next);
    apb.write(RegHead, head);
    apb.check(RegHead, head, 32'h00FF_FFFF, "HEAD in the quiet time");
    apb.write(RegBbtSpare, 32'h0);
    sb.resume(next);
    model.set_head(head[15:0], head[23:16]);
    model.log_check.boundary(head[15:0], head[23:16], start_block);
    fw.init();
    apb.write(RegIrqEnable, 32'hFF);
    new_lanes = rng.range(1, TbCfg.Lanes);
    epoch = epoch_t'(rng.range(1, 300));
    fw.hold_doorbell = 1'b1;
    fw.fdr_mode(new_lanes, 256, rng.percent(50) ? 0 : 1000, epoch, mode);
    for (int i = 0; i < 10; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2500), cmd);
      if (i == 4) fw.fdr_barrier(1'b1, cmd);
    end
    fw.fdr_barrier(1'b1, last);
    fw.hold_doorbell = 1'b0;
    fw.ring();
    rfdr_log::info($sformatf("mode command and appends posted %0d cycles after the reset, NEXT_LSN 0x%08x, generation at block %0d",
                             since_release(), next, start_block));
    quiesced_writes = 1'b0;
    ring_writes = 1'b0;
    rounds_until(released + env.mem.quiet_cycles - 8, 1'b0);
    report_window("after the reset");
    if (stray_beats == 0 || stray_errors == 0 || last_stray < 512)
      rfdr_log::error("scenario not reached: stray payload beats with an error response late in the quiet time");

    fw.wait_cmd(last, 400_000);
    rfdr_log::info($sformatf("first address %0d cycles after the reset, mode command %s",
                             first_address, mode.done ? rfdr_status_name(mode.cpl.status) : "open"));
    if (!mode.done || !last.done) return;
    check_stray_error("after the commands");
    check_no_error_irq("after the commands");
    clear_stale_errors();

    traffic(rng.range(10, 30), 0, 2500, 8, 4, 2, 30);
    flush();
    env.power_cut();
    after_cut();
    model.set_walk_start(start_block, 0, epoch);
    scan_at(scan, 1'b1, start_block, 0, epoch);
    if (scan.done) sb.check_scan(scan, next, 1'b1, env.cqmon.scan_writes);
  endtask
endclass

function automatic rfdr_test rfdr_make_reset_more_test(string name, rfdr_env env);
  case (name)
    "reset_stray_desc": begin
      rfdr_test_reset_stray_desc test = new(env);
      return test;
    end
    "reset_replay_resume": begin
      rfdr_test_reset_replay_resume test = new(env);
      return test;
    end
    "reset_twice_stray": begin
      rfdr_test_reset_twice_stray test = new(env);
      return test;
    end
    "reset_first_doorbell": begin
      rfdr_test_reset_first_doorbell test = new(env);
      return test;
    end
    default: return rfdr_make_fault_more_test(name, env);
  endcase
endfunction
