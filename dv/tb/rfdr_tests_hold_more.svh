// Appends wait for a generation with no durable barrier among them, from reset or after a HEAD
// write, and a mode command follows (+one_doorbell posts it in the appends' doorbell, +lazy puts
// a lazy barrier right ahead of it). With no commit to close the open stripe the command must
// close it itself, have the records programmed and complete. An append and a durable barrier
// behind it must complete, and a scan after a power cut must recover every record.
class rfdr_test_hold_no_barrier extends rfdr_gen_wait_test;
  localparam int unsigned ModeCycles = 60_000;

  bit from_reset;
  bit one_doorbell;
  bit lazy;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 600_000;
    from_reset = $test$plusargs("from_reset");
    one_doorbell = $test$plusargs("one_doorbell");
    lazy = $test$plusargs("lazy");
  endfunction

  // records that sum to at most half a stripe, so that each is staged and none ends one
  task post_waiting(int unsigned capacity);
    rfdr_cmd cmd;
    int unsigned room;
    int unsigned len;
    room = capacity / 2;
    for (int i = rng.range(2, 6); i > 0; i--) begin
      len = rng.range(0, room / 4);
      room -= len + RecOverhead;
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd, StsOk);
      staged.push_back(cmd);
      if (!one_doorbell) wait_short(cmd);
    end
    if (lazy) begin
      fw.fdr_barrier(1'b0, cmd, StsOk);
      lazies.push_back(cmd);
      if (!one_doorbell) wait_short(cmd, 200);
    end
  endtask

  task wait_bounded(rfdr_cmd cmd, longint unsigned start, int unsigned cycles);
    while (!cmd.done && fw.up && rfdr_log::now() - start < cycles) @(posedge env.sys.clk_i);
  endtask

  virtual task run();
    rfdr_cmd mode;
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_cmd scan;
    logic [31:0] status;
    int unsigned segment_kib;
    int unsigned capacity;
    longint unsigned posted;
    epoch_t first_epoch;
    epoch_t mode_epoch;
    lanes = from_reset ? 1 : pick_lanes();
    segment_kib = rng.percent(50) ? 256 : 512;
    first_epoch = epoch_t'(rng.range(0, 200));
    mode_epoch = from_reset ? first_epoch : first_epoch + 1;
    env.mem.set_backpressure(10);
    env.mem.read_jitter = 100;
    fw.sq_log2 = 6;
    fw.init();

    // records that wait
    if (from_reset) begin
      programs_at_write = programs();
    end else begin
      start_log(lanes, 256, 0, first_epoch);
      records(rng.range(3, 8));
      flush();
      write_head(1'b0);
    end
    capacity = lanes * UnitBodyBytes;
    fw.hold_doorbell = one_doorbell;
    post_waiting(capacity);
    if (!one_doorbell) begin
      env.idle(rng.range(500, 5000));
      check_waiting();
    end

    // the mode command and the commands behind it
    fw.fdr_mode(lanes, segment_kib, 0, mode_epoch, mode);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2000), append, StsOk);
    fw.fdr_barrier(1'b1, barrier, StsOk);
    if (one_doorbell) begin
      fw.hold_doorbell = 1'b0;
      fw.ring();
    end
    posted = rfdr_log::now();
    rfdr_log::info($sformatf("%0d appends and %0d lazy barriers wait at %0d lanes, mode command posted, one doorbell %0d",
                             staged.size(), lazies.size(), lanes, one_doorbell));

    wait_bounded(mode, posted, ModeCycles);
    if (!mode.done) begin
      apb.read(RegStatus, status);
      rfdr_log::error($sformatf(
                      "mode command not complete %0d cycles after it was posted: STATUS 0x%08x, %0d units programmed since the records were staged, append behind done %0d, barrier behind done %0d",
                      ModeCycles, status, programs() - programs_at_write, append.done,
                      barrier.done), "hold:mode_done");
      return;
    end
    rfdr_log::info($sformatf("mode command completes %s after %0d cycles, %0d units programmed",
                             rfdr_status_name(mode.cpl.status), mode.cq_cycle - posted,
                             programs() - programs_at_write));
    if (mode.cpl.status != StsOk)
      rfdr_log::error($sformatf("mode command with records waiting completes %s",
                                rfdr_status_name(mode.cpl.status)), "hold:mode_done");
    if (mode.cpl.result != {mode.prev_mode.segment_kib, 13'd0, mode.prev_mode.lanes} ||
        mode.cpl.result[2:0] != 3'(lanes))
      rfdr_log::error($sformatf("mode command returns previous mode 0x%08x, expected %0d lanes, %0d KiB",
                                mode.cpl.result, lanes, mode.prev_mode.segment_kib),
                      "hold:mode_done");
    if (programs() < programs_at_write + lanes)
      rfdr_log::error($sformatf("mode command complete with %0d units programmed for the records that waited",
                                programs() - programs_at_write), "hold:mode_done");
    foreach (lazies[i])
      if (!lazies[i].done || lazies[i].cpl.status != StsOk)
        rfdr_log::error($sformatf("%s ahead of the mode command: done %0d", lazies[i].describe(),
                                  lazies[i].done), "hold:behind");

    wait_bounded(barrier, posted, 2 * ModeCycles);
    if (!append.done || !barrier.done) begin
      rfdr_log::error($sformatf("behind the mode command the append is done %0d and the durable barrier %0d, %0d cycles after the mode command was posted",
                                append.done, barrier.done, 2 * ModeCycles), "hold:behind");
      return;
    end
    rfdr_log::info($sformatf("%s completes %s %0d cycles after the mode command",
                             barrier.describe(), rfdr_status_name(barrier.cpl.status),
                             barrier.cq_cycle - mode.cq_cycle));

    // quiesced, then a power cut and a clean scan from the first generation
    for (int unsigned waited = 0; waited < ModeCycles; waited += 100) begin
      apb.read(RegStatus, status);
      if (status[StatusQuiesced]) break;
      env.idle(100);
    end
    if (!status[StatusQuiesced]) begin
      rfdr_log::error($sformatf("STATUS 0x%08x %0d cycles after the last durable completion",
                                status, ModeCycles), "hold:status");
      return;
    end
    apb.check(RegMode, {16'(segment_kib), 13'd0, 3'(lanes)}, 32'hFFFF_0007,
              "MODE after the mode command");
    env.power_cut();
    after_cut();
    scan_at(scan, 1'b1, 0, 0, first_epoch);
    if (!scan.done) return;
    if (scan.cpl.status != StsOk) begin
      rfdr_log::error($sformatf("scan completes %s", rfdr_status_name(scan.cpl.status)),
                      "hold:scan");
      return;
    end
    sb.check_scan(scan, 0, 1'b1, env.cqmon.scan_writes);
    if (scan.cpl.w2 != append.lsn || !scan.cpl.w3[17])
      rfdr_log::error($sformatf("scan recovers up to 0x%08x, the last append is 0x%08x",
                                scan.cpl.w2, append.lsn), "hold:scan");
  endtask
endclass

function automatic rfdr_test rfdr_make_hold_more_test(string name, rfdr_env env);
  case (name)
    "hold_no_barrier": begin
      rfdr_test_hold_no_barrier test = new(env);
      return test;
    end
    default: return rfdr_make_fault_first_test(name, env);
  endcase
endfunction
