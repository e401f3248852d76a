class rfdr_test;
  rfdr_env env;
  rfdr_ring_driver fw;
  rfdr_scoreboard sb;
  rfdr_apb_driver apb;
  rfdr_rand rng;
  longint unsigned max_cycles = 2_000_000;
  int unsigned erase_cycles = 4800;

  function new(rfdr_env env);
    this.env = env;
    fw = env.fw;
    sb = env.sb;
    apb = env.apb;
    rng = new(env.seed, 4);
  endfunction

  virtual task run();
  endtask

  task start_log(int unsigned lanes, int unsigned segment_kib = 256, int unsigned group_commit = 0,
                 int unsigned epoch = 0);
    rfdr_cmd cmd;
    fw.fdr_mode(lanes, segment_kib, group_commit, epoch, cmd);
    fw.wait_cmd(cmd);
  endtask

  // a durable barrier, then the quiesced status
  task flush();
    rfdr_cmd cmd;
    fw.fdr_barrier(1'b1, cmd);
    fw.wait_cmd(cmd);
    fw.wait_quiesced();
    env.check_lanes_quiet();
  endtask

  // the block leaves reset a few cycles after rst_ni rises
  task restart(int unsigned cycles = 8);
    env.reset(cycles);
    env.idle(8);
    fw.init();
  endtask

  task scan_check(output rfdr_cmd scan, input bit clean, input lsn_t first_lsn = 0);
    fw.fdr_scan(1'b0, scan);
    fw.wait_cmd(scan, 4_000_000);
    if (scan.done) sb.check_scan(scan, first_lsn, clean, env.cqmon.scan_writes);
  endtask

  // firmware's resume after a scan: next LSN, head at the end of the log, then a mode command
  task resume(rfdr_cmd scan, lsn_t first_lsn = 0);
    lsn_t next;
    logic [31:0] end_of_log;
    next = scan.cpl.w3[17] ? scan.cpl.w2 + 1 : first_lsn;
    end_of_log = env.mem.read32(scan.desc.w3 + 24);
    // the completion can be in memory before its write response, and a host write keeps the log busy
    fw.wait_quiesced();
    apb.write(RegNextLsn, next);
    apb.write(RegHead, {8'd0, end_of_log[23:0]});
    apb.check(RegNextLsn, next, 32'hFFFF_FFFF, "NEXT_LSN");
    sb.resume(next);
  endtask

  task traffic(int unsigned ops, int unsigned min_len, int unsigned max_len,
               int unsigned durable_pct, int unsigned lazy_pct, int unsigned pause_pct,
               int unsigned wait_pct = 10);
    env.traffic_running++;
    for (int unsigned i = 0; i < ops && !env.stop_traffic && fw.up; i++) begin
      rfdr_cmd cmd;
      int unsigned pick;
      pick = rng.range(0, 99);
      if (pick < durable_pct) begin
        fw.fdr_barrier(1'b1, cmd);
        if (rng.percent(wait_pct)) fw.wait_cmd(cmd);
      end else if (pick < durable_pct + lazy_pct) begin
        fw.fdr_barrier(1'b0, cmd);
      end else begin
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(min_len, max_len), cmd);
      end
      if (rng.percent(pause_pct)) env.idle(rng.range(1, 2000));
    end
    env.traffic_running--;
  endtask

  task stop_traffic();
    env.stop_traffic = 1'b1;
    while (env.traffic_running != 0) @(posedge env.sys.clk_i);
    env.stop_traffic = 1'b0;
  endtask
endclass

class rfdr_test_smoke_one_append extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 200_000;
  endfunction

  virtual task run();
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_cmd scan;
    fw.init();
    apb.check(RegId, IdValue, 32'hFFFF_FFFF, "ID");
    apb.check(RegConfig, {
              8'(RfdrDefaultCfg.BbtEntries),
              8'(RfdrDefaultCfg.BarrierSlots),
              8'(RfdrDefaultCfg.PagesPerBlock),
              5'd0,
              3'(TbCfg.Lanes)
              }, 32'hFFFF_FFFF, "CONFIG");
    apb.check(RegMode, ModeReset, 32'hFFFF_FFFF, "MODE");
    start_log(1);
    fw.fdr_append(3, 2, 178, append);
    fw.fdr_barrier(1'b1, barrier);
    fw.wait_cmd(barrier);
    if (!append.done) rfdr_log::error("append not complete when its barrier completed");
    fw.wait_quiesced();

    restart();
    scan_check(scan, 1'b1);
    if (scan.done) begin
      if (scan.cpl.result != 0 || scan.cpl.w2 != 0 || scan.cpl.w3 != 32'h0003_0000)
        rfdr_log::error($sformatf(
                        "scan completion 0x%08x 0x%08x 0x%08x, expected 0 0 0x00030000",
                        scan.cpl.result,
                        scan.cpl.w2,
                        scan.cpl.w3
                        ));
      if (env.mem.read32(scan.desc.w3 + 12) != 1 || env.mem.read32(scan.desc.w3 + 16) != 192)
        rfdr_log::error("scan did not replay exactly one 192-byte record");
    end
  endtask
endclass

class rfdr_test_appends_sizes extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
  endfunction

  virtual task run();
    int unsigned sizes[5] = '{0, 1, 178, 4096, 65535};
    int unsigned lane_counts[2] = '{1, 4};
    rfdr_cmd cmd;
    rfdr_cmd scan;
    fw.init();
    foreach (lane_counts[l]) begin
      start_log(lane_counts[l]);
      for (int unsigned round = 0; round < 5; round++) begin
        for (int unsigned stream = 0; stream < 16; stream++)
        fw.fdr_append(stream, rng.range(0, 11), sizes[(round+stream)%5], cmd);
      end
      flush();
    end
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

class rfdr_test_reserved_type extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 400_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    fw.use_irq = 1'b1;
    fw.init();
    start_log(1);
    for (int unsigned i = 0; i < 48; i++) begin
      int unsigned rtype;
      rtype = (i % 3 == 1) ? 12 + (i / 3) % 4 : rng.range(0, 11);
      fw.fdr_append(rng.range(0, 15), rtype, rng.range(0, 300), cmd);
    end
    flush();
    if (sb.status_count[StsReservedType] != 16)
      rfdr_log::error($sformatf(
                      "%0d RESERVED_TYPE completions, expected 16", sb.status_count[StsReservedType]
                      ));
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

class rfdr_test_bad_opcode extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 300_000;
  endfunction

  virtual task run();
    logic [7:0] opcodes[4] = '{8'd5, 8'd7, 8'h80, 8'hFF};
    rfdr_cmd cmd;
    rfdr_cmd scan;
    fw.init();
    start_log(1);
    foreach (opcodes[i]) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 200), cmd);
      cmd = new();
      cmd.desc = {224'(rng.next()), 16'd0, 8'(rng.next()), opcodes[i]};
      fw.post(cmd);
    end
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

class rfdr_test_regs_reset extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 50_000;
  endfunction

  virtual task run();
    logic [31:0] data;
    apb.check(RegId, IdValue, 32'hFFFF_FFFF, "ID");
    apb.check(RegStatus, StatusReset, 32'hFFFF_FFFF, "STATUS");
    apb.check(RegMode, ModeReset, 32'hFFFF_FFFF, "MODE");
    foreach (MappedOffsets[i]) begin
      if (MappedOffsets[i] inside {RegId, RegConfig, RegStatus, RegMode}) continue;
      apb.check(MappedOffsets[i], 32'h0, 32'hFFFF_FFFF, "reset value of");
    end

    // read/write fields
    apb.write(RegSqBase, 32'hDEAD_BEEF);
    apb.check(RegSqBase, 32'hDEAD_BEE0, 32'hFFFF_FFFF, "SQ_BASE");
    apb.write(RegCqBase, 32'hCAFE_F00D);
    apb.check(RegCqBase, 32'hCAFE_F000, 32'hFFFF_FFFF, "CQ_BASE");
    apb.write(RegSqSize, 32'h0000_000F);
    apb.check(RegSqSize, 32'h0000_000F, 32'h0000_001F, "SQ_SIZE");
    apb.write(RegIrqEnable, 32'h0000_00A5);
    apb.check(RegIrqEnable, 32'h0000_00A5, 32'h0000_00FF, "IRQ_ENABLE");

    // read-only registers ignore writes
    apb.write(RegId, 32'h0);
    apb.check(RegId, IdValue, 32'hFFFF_FFFF, "ID after a write");
    apb.write(RegMode, 32'h0);
    apb.check(RegMode, ModeReset, 32'hFFFF_FFFF, "MODE after a write");

    // unmapped offsets
    for (int unsigned offset = 0; offset < 12'h100; offset += 4) begin
      bit mapped;
      mapped = 1'b0;
      foreach (MappedOffsets[i]) if (MappedOffsets[i] == offset) mapped = 1'b1;
      if (!mapped) begin
        apb.read(offset[11:0], data, 1'b1);
        apb.write(offset[11:0], 32'hFFFF_FFFF, 1'b1);
      end
    end
    apb.read(12'hFFC, data, 1'b1);
    apb.check(RegStatus, StatusReset, 32'hFFFF_FFFF, "STATUS after the sweep");
  endtask
endclass

class rfdr_test_cq_full extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 400_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    logic [31:0] data;
    fw.cq_log2 = 2;
    fw.init();
    start_log(1);

    fw.drain = 1'b0;
    for (int unsigned i = 0; i < 8; i++) fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 64, cmd);
    fw.fdr_barrier(1'b1, cmd);
    env.idle(20_000);
    if (env.cqmon.unconsumed() != 3)
      rfdr_log::error(
          $sformatf(
          "%0d completions in a 4-entry ring not drained, expected 3", env.cqmon.unconsumed()));
    apb.read(RegCqTail, data);
    if (data[15:0] != ((fw.cq_head + 3) & fw.cq_mask()))
      rfdr_log::error($sformatf(
                      "CQ_TAIL %0d with CQ_HEAD %0d and a full ring", data[15:0], fw.cq_head));
    apb.check(RegIrqStatus, 32'h1 << IrqCompletion, 32'h1 << IrqCompletion,
              "IRQ_STATUS.COMPLETION");

    fw.drain = 1'b1;
    fw.wait_all();
    for (int unsigned i = 0; i < 10; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 500), cmd);
    flush();
    sb.check_drained("end of test");
  endtask
endclass

class rfdr_test_desc_read_error extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 400_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd held[$];
    rfdr_cmd scan;
    logic [15:0] first;
    logic [31:0] head;
    logic [31:0] data;
    addr_t bad;
    fw.init();
    start_log(1);
    for (int unsigned i = 0; i < 3; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 300), cmd);
    fw.wait_all();

    // six descriptors behind one doorbell, the third unreadable
    first = fw.sq_tail;
    bad   = fw.sq_base + DescBytes * ((first + 2) & fw.sq_mask());
    env.mem.read_errors.push_back('{low: bad + 8, high: bad + 16});
    fw.hold_doorbell = 1'b1;
    for (int unsigned i = 0; i < 6; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 300), cmd);
      held.push_back(cmd);
    end
    fw.hold_doorbell = 1'b0;
    fw.ring();
    env.idle(3000);

    apb.check(RegStatus, 32'h1 << StatusSqStopped, 32'h1 << StatusSqStopped, "STATUS.SQ_STOPPED");
    apb.check(RegIrqStatus, 32'h1 << IrqDescError, 32'h1 << IrqDescError, "IRQ_STATUS.DESC_ERROR");
    apb.check(RegErrCode, ErrDescRead, 32'hFF, "ERR_CODE");
    apb.read(RegSqHead, head);
    if (head[15:0] < first || head[15:0] > first + 2)
      rfdr_log::error($sformatf("SQ_HEAD %0d after a read error in slot %0d", head[15:0], first + 2
                      ));
    apb.check(RegErrAddr, fw.sq_base + DescBytes * head[15:0], 32'hFFFF_FFFF,
              "ERR_ADDR (batch address)");
    foreach (held[i]) begin
      if (held[i].done && ((first + i) & fw.sq_mask()) >= head[15:0])
        rfdr_log::error($sformatf("%s completed although its batch was dropped", held[i].describe()
                        ));
    end

    // restart the ring
    env.mem.read_errors.delete();
    apb.write(RegErrCode, 32'h0);
    apb.check(RegErrCode, 32'h0, 32'hFFFF_FFFF, "ERR_CODE after clear");
    apb.check(RegErrAddr, 32'h0, 32'hFFFF_FFFF, "ERR_ADDR after clear");
    apb.write(RegIrqStatus, 32'h1 << IrqDescError);
    apb.write(RegCtrl, 32'h0);
    apb.write(RegCtrl, 32'h1 << CtrlEnable);
    fw.wait_all();
    apb.check(RegStatus, 32'h0, 32'h1 << StatusSqStopped, "STATUS.SQ_STOPPED after restart");
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

class rfdr_test_mode_not_quiesced extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 600_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    logic [31:0] head;
    fw.init();
    start_log(2, 512, 512, 0);
    apb.check(RegMode, {16'd512, 13'd0, 3'd2}, 32'hFFFF_FFFF, "MODE");
    apb.check(RegGroupCommit, 32'd512, 32'hFFFF_FFFF, "GROUP_COMMIT");

    // appends without a barrier leave the log busy
    for (int unsigned i = 0; i < 5; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 400), cmd);
    fw.fdr_mode(4, 256, 0, 0, cmd, StsNotQuiesced);
    fw.wait_cmd(cmd);
    fw.fdr_scan(1'b0, cmd, StsNotQuiesced);
    fw.wait_cmd(cmd);
    fw.wait_all();
    apb.check(RegStatus, 32'h0, 32'h1 << StatusQuiesced, "STATUS.QUIESCED with staged records");
    apb.read(RegHead, head);
    apb.write(RegNextLsn, 32'h1234, 1'b1);
    apb.write(RegHead, head ^ 32'h0001_0010, 1'b1);
    apb.check(RegNextLsn, 32'd5, 32'hFFFF_FFFF, "NEXT_LSN after a refused write");
    apb.check(RegHead, head, 32'h00FF_FFFF, "HEAD after a refused write");
    apb.check(RegMode, {16'd512, 13'd0, 3'd2}, 32'hFFFF_FFFF, "MODE after a refused mode");

    for (int unsigned i = 0; i < 3; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 400), cmd);
    flush();
    start_log(4);
    apb.check(RegMode, {16'd256, 13'd0, 3'd4}, 32'hFFFF_FFFF, "MODE");
    for (int unsigned i = 0; i < 3; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 400), cmd);
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

class rfdr_test_barrier_order extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
  endfunction

  virtual task run();
    int unsigned windows[4] = '{0, 512, 2048, 8192};
    int unsigned lanes;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    env.mem.set_backpressure(rng.range(5, 25));
    env.mem.read_jitter = 64;
    fw.sq_log2 = 6;
    fw.use_irq = rng.percent(50);
    fw.init();
    lanes = rng.range(1, TbCfg.Lanes);
    start_log(lanes, 256, windows[rng.range(0, 3)]);
    for (int unsigned phase = 0; phase < 6; phase++) begin
      traffic(60, 0, 3000, 15, 15, 5);
      // a run of barriers past the 16 that can be in flight
      for (int unsigned i = 0; i < 20; i++) begin
        fw.fdr_barrier(rng.percent(50), cmd);
        if (rng.percent(30))
          fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 64), cmd);
      end
    end
    flush();
    rfdr_perf::barrier_latency(sb, 0, 1'b1, lanes, 1'b0);
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

class rfdr_test_reset_mid_traffic extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_000_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    logic [31:0] data;
    int unsigned lanes;
    env.mem.set_backpressure(10);
    fw.init();
    lanes = rng.range(1, TbCfg.Lanes);
    start_log(lanes);
    fork
      traffic(100000, 0, 2000, 8, 4, 3, 30);
      begin
        env.idle(rng.range(3000, 40000));
        env.reset(rng.range(1, 20));
        // first cycle out of reset
        apb.max_wait = 3;
        apb.check(RegId, IdValue, 32'hFFFF_FFFF, "ID in the first cycle after reset");
        rfdr_log::info($sformatf("first access after reset waited %0d cycles", apb.last_wait));
        apb.max_wait = 0;
        apb.write(RegSqBase, 32'h1000_0040);
        apb.check(RegSqBase, 32'h1000_0040, 32'hFFFF_FFFF, "SQ_BASE after reset");
        apb.check(RegStatus, StatusReset, 32'hFFFF_FFFF, "STATUS after reset");
        stop_traffic();
      end
    join

    fw.init();
    scan_check(scan, 1'b0);
    if (!scan.done || scan.cpl.status != StsOk) return;
    resume(scan);
    start_log(lanes);
    traffic(60, 0, 2000, 8, 4, 3, 30);
    flush();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

class rfdr_test_power_cut_basic extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_000_000;
  endfunction

  virtual task run();
    rfdr_cmd scan;
    int unsigned lanes;
    env.mem.set_backpressure(10);
    fw.init();
    lanes = rng.range(1, TbCfg.Lanes);
    start_log(lanes);
    fork
      traffic(100000, 0, 4000, 10, 3, 2, 40);
      begin
        env.idle(rng.range(5000, 60000));
        env.power_cut(rng.range(2, 50));
        stop_traffic();
      end
    join
    env.idle(8);
    fw.init();
    scan_check(scan, 1'b0);
  endtask
endclass

typedef class rfdr_late_barriers;

// figures of the requirements, measured with the lane model's timing
class rfdr_test_perf_throughput extends rfdr_test;
  int unsigned lanes;
  int unsigned barriers;
  int unsigned window;
  int unsigned span;

  function new(rfdr_env env, int unsigned lanes);
    super.new(env);
    this.lanes = lanes;
    // the registered seeds of a lane count share at least 50 loaded barriers between them
    if (!$value$plusargs("barriers=%d", barriers)) barriers = lanes == 1 ? 8 : 9;
    if (!$value$plusargs("window=%d", window)) window = 0;
    // a longer measurement crosses segments, and erases then run beside the programs
    if (!$value$plusargs("span=%d", span)) span = 96_000;
    max_cycles   = 400_000 + span + longint'(barriers) * (lanes == 1 ? 180_000 : 60_000);
    erase_cycles = 96_000;
  endfunction

  // the architecture's first-segment bound t_e <= F (2k - 1) / k^2 for k blocks a segment, which
  // the stimulus must meet so that a shortfall shows that the bound does not hold under a load
  function void check_erase_bound(int unsigned segment_kib);
    longint unsigned blocks;
    longint unsigned fill;
    longint unsigned bound;
    blocks = segment_kib / 256;
    fill   = blocks * RfdrDefaultCfg.PagesPerBlock * ProgramCycles;
    bound  = fill * (2 * blocks - 1) / (blocks * blocks);
    rfdr_log::info($sformatf("erase time %0d cycles, bound %0d for %0d blocks a segment",
                             env.lanes[0].erase_cycles, bound, blocks));
    if (env.lanes[0].erase_cycles > bound)
      rfdr_log::error($sformatf("erase time %0d cycles is above the bound %0d, so the test cannot expect full rate",
                                env.lanes[0].erase_cycles, bound));
  endfunction

  function bit waiting(rfdr_cmd measured[$]);
    if (measured.size() < barriers) return 1'b1;
    foreach (measured[i]) if (!measured[i].done) return 1'b1;
    return 1'b0;
  endfunction

  virtual task run();
    longint unsigned since_barrier;
    longint unsigned window_start;
    longint unsigned window_end;
    longint unsigned load_end;
    longint unsigned worst;
    int unsigned count;
    rfdr_cmd cmd;
    rfdr_cmd measured[$];
    longint erases_at_start;
    longint erases_at_end;
    erases_at_start = -1;
    erases_at_end = -1;
    env.mem.set_backpressure(10);
    fw.sq_log2 = 7;
    fw.cq_log2 = 7;
    fw.init();
    start_log(lanes, lanes == 1 ? 256 : 512, window);
    if (span > 96_000) check_erase_bound(lanes == 1 ? 256 : 512);

    // 20,000 cycles of warm-up once the lanes program, then 1 ms for the throughput, and the same
    // load on until the barriers issued since the warm-up have completed
    window_start  = 0;
    since_barrier = 0;
    while (window_start == 0 || rfdr_log::now() < window_end || waiting(measured)) begin
      int unsigned len;
      len = rng.range(256, 4096);
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
      since_barrier += len;
      if (since_barrier >= 256 * 1024) begin
        fw.fdr_barrier(1'b1, cmd);
        since_barrier = 0;
        if (window_start != 0 && rfdr_log::now() >= window_start && measured.size() < barriers)
          measured.push_back(cmd);
      end
      if (window_start == 0 && env.lanes[0].programs >= 2) begin
        window_start = rfdr_log::now() + 20_000;
        window_end   = window_start + span;
      end
      if (window_start != 0 && erases_at_start < 0 && rfdr_log::now() >= window_start)
        erases_at_start = env.lanes[0].erases;
      if (window_start != 0 && erases_at_end < 0 && rfdr_log::now() >= window_end)
        erases_at_end = env.lanes[0].erases;
    end
    load_end = rfdr_log::now();
    if (span > 96_000) begin
      int unsigned segment_blocks;
      segment_blocks = (lanes == 1 ? 256 : 512) / 256;
      rfdr_log::info($sformatf("%0d erases on lane 0 within the measured window",
                               erases_at_end - erases_at_start));
      if (erases_at_start < 0 || erases_at_end < 0 ||
          erases_at_end - erases_at_start < segment_blocks)
        rfdr_log::error("scenario not reached: no whole segment is erased within the measured window");
    end
    fw.wait_all();
    void'(rfdr_perf::throughput(sb, window_start, window_end, lanes, 1'b1));
    rfdr_perf::barrier_latency(sb, window_start, 1'b1, lanes, 1'b1);
    rfdr_late_barriers::explain(env, sb, window_start, lanes);

    // barriers that completed while the load ran
    count = 0;
    worst = 0;
    foreach (sb.latencies[i]) begin
      if (!sb.latencies[i].durable || sb.latencies[i].at < window_start || sb.latencies[i].at > load_end)
        continue;
      count++;
      if (sb.latencies[i].cycles > worst) worst = sb.latencies[i].cycles;
    end
    rfdr_log::info($sformatf(
                   "perf: %0d durable barriers completed under the load at %0d lanes (%0d required), worst %0d cycles (target <= %0d)",
                   count,
                   lanes,
                   barriers,
                   worst,
                   2 * rfdr_perf::ProgramTime
                   ));
    if (count < barriers)
      rfdr_log::error($sformatf(
                      "perf: %0d durable barriers measured under the load, %0d required", count,
                      barriers));
    env.report();
  endtask
endclass

class rfdr_test_perf_barrier_idle extends rfdr_test;
  longint unsigned worst;
  int unsigned measured;
  int unsigned over;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  // one record and a durable barrier on an idle log, optionally behind an open stripe holding lead bytes
  task measure(int unsigned lanes, int unsigned len, int unsigned lead, bit enforce);
    rfdr_cmd append;
    rfdr_cmd barrier;
    longint unsigned latency;
    if (lead > 0) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), lead - RecOverhead, append);
      fw.fdr_barrier(1'b0, barrier);
      fw.wait_cmd(barrier);
      env.idle(200);
    end
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, append);
    fw.fdr_barrier(1'b1, barrier);
    fw.wait_cmd(barrier);
    fw.wait_quiesced();
    latency = barrier.cq_cycle - append.cq_cycle;
    rfdr_log::info($sformatf(
                   "perf: idle barrier at %0d lanes, %0d-byte record behind %0d bytes: %0d cycles",
                   lanes,
                   len,
                   lead,
                   latency
                   ));
    if (!enforce) begin
      rfdr_log::info("perf: the case above needs a second program time and is not held to the target");
      return;
    end
    measured++;
    if (latency > worst) worst = latency;
    if (latency > ProgramCycles + 96) over++;
    env.idle(100);
  endtask

  virtual task run();
    fw.init();
    for (int unsigned lanes = 1; lanes <= TbCfg.Lanes; lanes++) begin
      int unsigned stripe;
      int unsigned sizes  [$];
      stripe = lanes * UnitBodyBytes;
      sizes  = '{0, 1, 178, 1000, stripe / 2, stripe - RecOverhead - 64, stripe - RecOverhead - 24};
      start_log(lanes);
      // the new generation's first segment is erased before the log is idle
      fw.wait_quiesced();
      foreach (sizes[i]) measure(lanes, sizes[i], 0, 1'b1);
      // no room for the commit in the record's stripe
      measure(lanes, stripe - RecOverhead, 0, 1'b0);
      // behind a partly filled stripe, fitting in it and then not
      measure(lanes, 500, stripe / 2, 1'b1);
      measure(lanes, stripe / 2 - 200, stripe / 2, 1'b1);
      measure(lanes, stripe / 2 + 200, stripe / 2, 1'b0);
      measure(lanes, stripe + 100, 0, 1'b0);
      flush();
    end
    rfdr_log::info($sformatf(
                   "perf: idle durable barrier latency: %0d barriers, worst %0d cycles (target <= %0d)",
                   measured,
                   worst,
                   ProgramCycles + 96
                   ));
    if (over > 0)
      rfdr_log::error($sformatf(
                      "perf: %0d of %0d idle barriers over the %0d-cycle target",
                      over,
                      measured,
                      ProgramCycles + 96
                      ), "perf:idle_barrier_latency");
  endtask
endclass

class rfdr_test_perf_scan extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles   = 1_500_000;
    erase_cycles = 96_000;
  endfunction

  virtual task run();
    longint unsigned bytes;
    longint unsigned reads_before;
    longint unsigned first_read;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    fw.sq_log2 = 7;
    fw.cq_log2 = 7;
    fw.init();
    start_log(4, 512);
    bytes = 0;
    while (bytes < 2 * 1024 * 1024 - 4096) begin
      int unsigned len;
      len = rng.range(256, 4096);
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
      bytes += len + RecOverhead;
    end
    flush();
    restart();
    foreach (env.lanes[i]) env.lanes[i].first_read_cycle = 0;
    reads_before = 0;
    foreach (env.lanes[i]) reads_before += env.lanes[i].read_beats;
    scan_check(scan, 1'b1);
    bytes = 0;
    first_read = 0;
    foreach (env.lanes[i]) begin
      bytes += env.lanes[i].read_beats * 4;
      if (env.lanes[i].first_read_cycle != 0 && (first_read == 0 || env.lanes[i].first_read_cycle < first_read))
        first_read = env.lanes[i].first_read_cycle;
    end
    bytes -= reads_before * 4;
    rfdr_perf::scan_rate(bytes, env.cqmon.scan_done_cycle - first_read, 4, 1'b1);
  endtask
endclass

class rfdr_test_payload_read_error extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 600_000;
  endfunction

  // one failing 8-byte host beat somewhere in the payload, registered before the append is posted
  task append_failing(int unsigned len);
    rfdr_cmd cmd;
    addr_t   addr;
    addr_t   beat;
    addr = fw.alloc(len);
    beat = (addr + rng.range(0, len - 1)) & ~addr_t'(7);
    env.mem.read_errors.push_back('{low: beat, high: beat + 8});
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd, -1, addr);
  endtask

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    env.mem.read_jitter = 32;
    fw.init();
    start_log(rng.range(1, TbCfg.Lanes));
    for (int unsigned i = 0; i < 40; i++) begin
      if (rng.percent(30)) append_failing(rng.range(1, 3000));
      else fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (rng.percent(10)) fw.fdr_barrier(rng.percent(50), cmd);
    end
    flush();
    if (!sb.status_count.exists(StsReadError))
      rfdr_log::error("no append completed with READ_ERROR");
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

class rfdr_test_program_fail extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_000_000;
  endfunction

  // a program fail on one lane, optionally also on its first spare, then a scan with an empty table
  virtual task run();
    int unsigned lanes;
    int unsigned lane;
    int unsigned page;
    int unsigned first_spare;
    logic [31:0] irq;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    fw.init();
    lanes = rng.range(1, TbCfg.Lanes);
    lane = rng.range(0, lanes - 1);
    page = rng.range(1, TbCfg.Lanes);
    first_spare = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks;
    env.lanes[lane].program_fails_at[env.lanes[lane].key(0, page)] = 1'b1;
    if ($test$plusargs("double"))
      env.lanes[lane].program_fails_at[env.lanes[lane].key(first_spare, page)] = 1'b1;
    rfdr_log::info($sformatf("program fail at lane %0d page 0/%0d of %0d lanes", lane, page, lanes
                   ));
    start_log(lanes);
    while (env.lanes[0].programs < page + 4) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(100, 4000), cmd);
      if (rng.percent(15)) fw.fdr_barrier(1'b1, cmd);
      if (rng.percent(10)) fw.wait_cmd(cmd);
    end
    flush();
    apb.read(RegIrqStatus, irq);
    if (!irq[IrqBadBlock]) rfdr_log::error("no BAD_BLOCK interrupt after a program fail");
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

function automatic rfdr_test rfdr_make_test(string name, rfdr_env env);
  case (name)
    "smoke_one_append": begin
      rfdr_test_smoke_one_append test = new(env);
      return test;
    end
    "appends_sizes": begin
      rfdr_test_appends_sizes test = new(env);
      return test;
    end
    "reserved_type": begin
      rfdr_test_reserved_type test = new(env);
      return test;
    end
    "bad_opcode": begin
      rfdr_test_bad_opcode test = new(env);
      return test;
    end
    "regs_reset": begin
      rfdr_test_regs_reset test = new(env);
      return test;
    end
    "cq_full": begin
      rfdr_test_cq_full test = new(env);
      return test;
    end
    "desc_read_error": begin
      rfdr_test_desc_read_error test = new(env);
      return test;
    end
    "mode_not_quiesced": begin
      rfdr_test_mode_not_quiesced test = new(env);
      return test;
    end
    "barrier_order": begin
      rfdr_test_barrier_order test = new(env);
      return test;
    end
    "reset_mid_traffic": begin
      rfdr_test_reset_mid_traffic test = new(env);
      return test;
    end
    "reset_pulse": return rfdr_make_reset_pulse_test(name, env);
    "scan_spare_junk_blocks": return rfdr_make_review_more_test(name, env);
    "fault_stuck", "fault_stuck_torn": return rfdr_make_fault_stuck_test(name, env);
    "power_cut_basic": begin
      rfdr_test_power_cut_basic test = new(env);
      return test;
    end
    "payload_read_error": begin
      rfdr_test_payload_read_error test = new(env);
      return test;
    end
    "program_fail": begin
      rfdr_test_program_fail test = new(env);
      return test;
    end
    "perf_throughput_4": begin
      rfdr_test_perf_throughput test = new(env, 4);
      return test;
    end
    "perf_throughput_1": begin
      rfdr_test_perf_throughput test = new(env, 1);
      return test;
    end
    "perf_barrier_idle": begin
      rfdr_test_perf_barrier_idle test = new(env);
      return test;
    end
    "perf_scan": begin
      rfdr_test_perf_scan test = new(env);
      return test;
    end
    default: return rfdr_make_ref_test(name, env);
  endcase
endfunction
