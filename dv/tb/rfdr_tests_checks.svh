// completion writes as the host bus sees them
class rfdr_cpl_write_watch extends rfdr_mem_observer;
  longint unsigned answered_at[$];

  virtual function void responded(logic [3:0] id, logic [1:0] resp, longint unsigned cycle);
    if (id == AxiIdCplWrite) answered_at.push_back(cycle);
  endfunction
endclass

// program statuses and commands of one lane, sampled at the port
class rfdr_lane_port_watch;
  rfdr_flash_lane lane;
  longint unsigned failed_status_at[$];
  longint unsigned program_command_at[$];
  block_t program_block[$];
  page_t program_page[$];

  function new(rfdr_flash_lane lane);
    this.lane = lane;
  endfunction

  task run();
    forever begin
      flash_req_t req;
      flash_rsp_t rsp;
      @(posedge lane.vif.clk_i);
      req = lane.vif.req;
      rsp = lane.vif.rsp;
      if (!lane.vif.rst_ni) continue;
      if (rsp.sts_valid && req.sts_ready && rsp.sts.op == FlProgram && rsp.sts.fail)
        failed_status_at.push_back(rfdr_log::now());
      if (req.cmd_valid && rsp.cmd_ready && req.cmd.op == FlProgram) begin
        program_command_at.push_back(rfdr_log::now());
        program_block.push_back(req.cmd.block);
        program_page.push_back(req.cmd.page);
      end
    end
  endtask
endclass

// scan rate as firmware sees it, in log bytes from the scan command to its completion
class rfdr_test_perf_scan_user extends rfdr_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles   = 1_500_000;
    erase_cycles = 96_000;
  endfunction

  virtual task run();
    longint unsigned bytes;
    longint unsigned log_bytes;
    longint unsigned cycles;
    real rate;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;

    // the log of top_perf_scan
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

    walked = env.model.walk(0, 0, 0, 1'b0);
    if (walked.stripes.size() == 0 || walked.entries.size() != 0) begin
      rfdr_log::error({"no clean log to scan: ", walked.summary()});
      return;
    end
    log_bytes = 0;
    foreach (walked.stripes[i]) log_bytes += walked.stripes[i].lanes * PageBytes;

    scan_check(scan, 1'b1);
    if (!scan.done || scan.cq_cycle == 0) begin
      rfdr_log::error("the scan did not complete");
      return;
    end
    cycles = scan.cq_cycle - scan.submit_cycle;
    rate = rfdr_perf::mbps(log_bytes, cycles);
    rfdr_log::info($sformatf(
                   "perf: scan of %0d stripes, %0d log bytes in %0d cycles from the scan command to its completion, %.1f MB/s (target >= 720.0 MB/s)",
                   walked.stripes.size(), log_bytes, cycles, rate));
    if (rate < 720.0)
      rfdr_log::error($sformatf("perf: scan rate %.1f MB/s as firmware sees it, below 720.0 MB/s",
                                rate), "perf:scan_rate");
  endtask
endclass

// CQ_BASE and CQ_SIZE writes in the cycles around the completion write of a durable barrier,
// with CTRL.ENABLE at 0. The completion is held until the block takes its write response, 2
// cycles after the handshake, and the rings must then stay idle through the 8 cycles before a
// ring write's setup phase, so a write set up 11 or more cycles after the handshake is accepted
// and one set up earlier is refused.
class rfdr_test_cq_move_sweep extends rfdr_ref_test;
  rfdr_cpl_write_watch watch;
  int first_offset = -12;
  int last_offset = 14;
  int response_taken = 2;
  int ring_quiet = 8;
  addr_t next_base = 32'h1200_0000;
  bit calibrated;
  longint unsigned lead;
  bit reached[int];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
    watch = new();
    env.mem.observers.push_back(watch);
  endfunction

  task wait_fetched();
    logic [31:0] head;
    longint unsigned start;
    start = rfdr_log::now();
    forever begin
      apb.read(RegSqHead, head);
      if (head[15:0] == fw.sq_tail) return;
      if (rfdr_log::now() - start > 20000) begin
        rfdr_log::error($sformatf("SQ_HEAD %0d, the descriptors up to %0d not fetched", head[15:0],
                                  fw.sq_tail));
        return;
      end
      env.idle(4);
    end
  endtask

  task drain_until(rfdr_cmd cmd, longint unsigned timeout);
    longint unsigned start;
    start = rfdr_log::now();
    while (!cmd.done && rfdr_log::now() - start < timeout) begin
      fw.drain_ring();
      env.idle(16);
    end
    if (!cmd.done) rfdr_log::error($sformatf("%s: no completion in the ring", cmd.describe()));
  endtask

  // the ring the test now follows, as the block holds it
  task follow(addr_t base, int unsigned size_log2);
    fw.cq_base = base;
    fw.cq_log2 = size_log2;
    fw.cq_head = 0;
    fw.cq_phase = 1'b1;
    env.mem.fill(base, CplBytes << size_log2, 8'h00);
    env.cqmon.start(base, size_log2);
    apb.write(RegCqHead, 32'h0);
  endtask

  task check_geometry(string what);
    apb.check(RegCqBase, fw.cq_base, 32'hFFFF_FFFF, {"CQ_BASE ", what});
    apb.check(RegCqSize, fw.cq_log2, 32'h1F, {"CQ_SIZE ", what});
  endtask

  // one durable barrier behind one append, and a ring write at offset cycles from the
  // completion write's response
  task attempt(int offset, bit size_write);
    rfdr_cmd append;
    rfdr_cmd barrier;
    int unsigned programs_before;
    int unsigned answered_before;
    longint unsigned anchor;
    longint unsigned issued;
    longint unsigned answered;
    logic [31:0] value;
    logic [31:0] unused;
    logic [31:0] base_now;
    logic [31:0] size_now;
    bit slverr;
    bit dropped;
    bit accept;
    int seen_offset;
    logic [11:0] addr;
    longint unsigned start;
    longint target;
    bit anchored;

    fw.wait_quiesced();
    apb.write(RegCtrl, 32'h1 << CtrlEnable);
    programs_before = env.lanes[0].programs;
    answered_before = watch.answered_at.size();
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(16, 600), append);
    fw.fdr_barrier(1'b1, barrier);
    wait_fetched();
    apb.write(RegCtrl, 32'h0);

    // the barrier's stripe gives the anchor, its status time in the lane model
    start = rfdr_log::now();
    while (!(env.lanes[0].programs > programs_before &&
             !(env.lanes[0].program_active && env.lanes[0].program_beats < UnitBeats)) &&
           rfdr_log::now() - start < 20000)
      @(posedge env.sys.clk_i);
    anchored = env.lanes[0].programs > programs_before && env.lanes[0].program_active;
    anchor = env.lanes[0].program_sts_at;
    if (!anchored)
      rfdr_log::info($sformatf("the barrier's stripe was not seen in its array time (%0d programs)",
                               env.lanes[0].programs - programs_before));

    // the append's completion is written first, then the barrier's
    // a signed sum, because a negative offset would otherwise be taken as unsigned
    target = longint'(anchor) + longint'(lead) + longint'(offset);
    if (calibrated && anchored) env.wait_until(target);
    else begin
      start = rfdr_log::now();
      while (watch.answered_at.size() < answered_before + 2 && rfdr_log::now() - start < 20000)
        @(posedge env.sys.clk_i);
      env.idle(2);
    end

    addr = size_write ? RegCqSize : RegCqBase;
    value = size_write ? (fw.cq_log2 == 4 ? 32'd2 : fw.cq_log2 + 1) : next_base;
    issued = rfdr_log::now();
    apb.access(1'b1, addr, value, unused, slverr, dropped);

    start = rfdr_log::now();
    while (watch.answered_at.size() < answered_before + 2 && rfdr_log::now() - start < 20000)
      @(posedge env.sys.clk_i);
    if (watch.answered_at.size() < answered_before + 2) begin
      rfdr_log::error($sformatf("%0d completion write responses since the append was posted, 2 expected",
                                watch.answered_at.size() - answered_before));
      return;
    end
    answered = watch.answered_at[answered_before+1];
    if (!calibrated && anchored) begin
      lead = answered - anchor;
      calibrated = 1'b1;
      rfdr_log::info($sformatf("completion write response %0d cycles after the lane status time",
                               lead));
    end
    // the setup phase is the edge after the one at which the access starts
    seen_offset = int'(issued) - int'(answered);
    reached[seen_offset] = 1'b1;
    accept = seen_offset + 1 > response_taken + ring_quiet;
    rfdr_log::info($sformatf("%s write of 0x%08x set up %0d cycles from the completion write response: pslverr %0d, expected %0d",
                             size_write ? "CQ_SIZE" : "CQ_BASE", value, seen_offset, slverr,
                             !accept));
    if (slverr == accept)
      rfdr_log::error($sformatf("%s write %0d cycles from the completion write response %s",
                                size_write ? "CQ_SIZE" : "CQ_BASE", seen_offset,
                                accept ? "refused on a quiesced log with CTRL.ENABLE at 0" :
                                "accepted with the completion still owed"));

    // both completions belong to the ring as it was
    drain_until(barrier, 20000);
    if (!append.done) rfdr_log::error({append.describe(), " not found in the ring"});
    apb.read(RegCqBase, base_now);
    apb.read(RegCqSize, size_now);
    if (base_now != fw.cq_base || size_now[4:0] != fw.cq_log2) begin
      if (!accept)
        rfdr_log::error($sformatf("refused write changed the ring to 0x%08x, size %0d",
                                  base_now, size_now[4:0]));
      follow(base_now, size_now[4:0]);
      if (!size_write) next_base += 32'h0010_0000;
    end else if (accept) begin
      rfdr_log::error("accepted write left the ring unchanged");
    end
  endtask

  virtual task run();
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    fw.cq_log2 = 3;
    fw.init();

    // With CTRL.ENABLE set every ring write is refused. The values are the ones already held,
    // so that a write taken by mistake leaves the empty rings as they are.
    apb.access(1'b1, RegCqBase, fw.cq_base, unused, slverr, dropped);
    if (!slverr) rfdr_log::error("CQ_BASE write accepted with CTRL.ENABLE set");
    apb.access(1'b1, RegCqSize, fw.cq_log2, unused, slverr, dropped);
    if (!slverr) rfdr_log::error("CQ_SIZE write accepted with CTRL.ENABLE set");
    apb.access(1'b1, RegSqBase, fw.sq_base, unused, slverr, dropped);
    if (!slverr) rfdr_log::error("SQ_BASE write accepted with CTRL.ENABLE set");
    apb.access(1'b1, RegSqSize, fw.sq_log2, unused, slverr, dropped);
    if (!slverr) rfdr_log::error("SQ_SIZE write accepted with CTRL.ENABLE set");

    start_log(1);
    fw.wait_quiesced();
    fw.drain = 1'b0;
    attempt(4, 1'b0);
    for (int offset = first_offset; offset <= last_offset; offset++)
      attempt(offset, offset % 2 != 0);
    for (int pass = 0; pass < 8; pass++) begin
      int missing;
      missing = first_offset - 1;
      for (int offset = first_offset; offset <= last_offset; offset++)
        if (!reached.exists(offset)) missing = offset;
      if (missing < first_offset) break;
      attempt(missing, pass % 2 != 0);
    end
    for (int offset = first_offset; offset <= last_offset; offset++)
      if (!reached.exists(offset))
        rfdr_log::error($sformatf("scenario not reached: no ring write %0d cycles from a completion write response",
                                  offset));

    apb.write(RegCtrl, 32'h1 << CtrlEnable);
    fw.drain = 1'b1;
    flush();
    check_geometry("at the end");
  endtask
endclass

// BBT_SPARE writes in every cycle around a program fail's spare allocation, all refused because
// the log is not quiesced, and the table read back against the allocations the specification
// gives
class rfdr_test_bbt_write_sweep extends rfdr_fault_test;
  rfdr_lane_port_watch ports[MaxLanes];
  bit table_valid[MaxLanes][int unsigned];
  logic [31:0] table_logical[MaxLanes][int unsigned];
  logic [15:0] table_spare[MaxLanes][int unsigned];
  int unsigned before_status = 24;
  int unsigned after_retry = 24;
  bit reached[int];
  int window_end;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
    foreach (ports[i]) ports[i] = new(env.lanes[i]);
  endfunction

  function bit spare_taken(int unsigned lane, int unsigned spare);
    foreach (table_valid[lane][entry])
      if (table_valid[lane][entry] && table_spare[lane][entry] == spare) return 1'b1;
    return 1'b0;
  endfunction

  function int unsigned lowest_unused_spare(int unsigned lane);
    for (int unsigned spare = first_spare; spare < RfdrDefaultCfg.BlocksPerLane; spare++)
      if (!spare_taken(lane, spare)) return spare;
    return 0;
  endfunction

  // the block's entry for the allocation is not fixed, so the new entry is the one valid entry
  // that the table did not hold before
  task check_table(int unsigned lane, bit expect_new, logic [31:0] want_logical,
                   logic [15:0] want_spare, string what);
    int unsigned added;
    for (int unsigned entry = 0; entry < RfdrDefaultCfg.BbtEntries; entry++) begin
      logic [31:0] logical;
      logic [31:0] spare;
      bit known;
      read_bbt(lane, entry, logical, spare);
      known = table_valid[lane].exists(entry) && table_valid[lane][entry];
      if (known) begin
        if (logical[31:0] != table_logical[lane][entry] || spare[15:0] != table_spare[lane][entry])
          rfdr_log::error($sformatf("%s: lane %0d entry %0d reads 0x%08x spare %0d, expected 0x%08x spare %0d",
                                    what, lane, entry, logical, spare[15:0],
                                    table_logical[lane][entry], table_spare[lane][entry]));
      end else if (logical[31]) begin
        if (expect_new && added == 0 && logical == want_logical && spare[15:0] == want_spare) begin
          added++;
          table_valid[lane][entry] = 1'b1;
          table_logical[lane][entry] = logical;
          table_spare[lane][entry] = spare[15:0];
        end else begin
          rfdr_log::error($sformatf("%s: lane %0d entry %0d reads 0x%08x spare %0d, expected no entry%s",
                                    what, lane, entry, logical, spare[15:0],
                                    expect_new ? $sformatf(" or 0x%08x spare %0d", want_logical,
                                                           want_spare) : ""));
          table_valid[lane][entry] = 1'b1;
          table_logical[lane][entry] = logical;
          table_spare[lane][entry] = spare[15:0];
        end
      end
    end
    if (expect_new && added == 0)
      rfdr_log::error($sformatf("%s: lane %0d has no entry 0x%08x spare %0d", what, lane,
                                want_logical, want_spare));
  endtask

  // one program fail on a lane, with BBT_SPARE writes back to back from before its status to
  // after the retry's command; the first write is set up at an odd or even offset
  task sweep(int unsigned lane, int unsigned parity, output bit done);
    rfdr_cmd append;
    rfdr_cmd barrier;
    rfdr_failed_program failure;
    int unsigned fails_before;
    int unsigned statuses_before;
    int unsigned commands_before;
    longint unsigned anchor;
    longint unsigned issued[$];
    bit refused[$];
    longint unsigned status_at;
    longint unsigned retry_at;
    logic [15:0] want_spare;
    logic [15:0] bait_spare;
    logic [15:0] bait_block;
    int unsigned writes;
    int unsigned accepted;
    int retry_offset;
    int first_accepted;

    done = 1'b0;
    fw.wait_quiesced();
    want_spare = lowest_unused_spare(lane);
    // a written entry that slips through must not break the run, so it names blocks the log
    // never reaches
    bait_spare = RfdrDefaultCfg.BlocksPerLane - 1;
    bait_block = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;
    apb.write(RegBbtIndex, {22'd0, 2'(lane), 4'd0, 4'(RfdrDefaultCfg.BbtEntries - 1)});
    apb.write(RegBbtLogical, {1'b1, 7'd0, 8'd0, bait_block});

    fails_before = env.lanes[lane].failed.size();
    statuses_before = ports[lane].failed_status_at.size();
    env.lanes[lane].fail_from_lsn = sb.next_lsn;
    env.lanes[lane].fail_times = 1;
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(16, 3000), append);
    fw.fdr_barrier(1'b1, barrier);

    anchor = rfdr_log::now();
    while (!(env.lanes[lane].program_active && env.lanes[lane].program_beats == UnitBeats &&
             env.lanes[lane].program_fail)) begin
      @(posedge env.sys.clk_i);
      if (rfdr_log::now() > anchor + 200000) begin
        rfdr_log::error($sformatf("scenario not reached: no program failed on lane %0d", lane));
        return;
      end
    end
    anchor = env.lanes[lane].program_sts_at;
    env.wait_until(anchor - before_status + parity);
    commands_before = ports[lane].program_command_at.size();

    // back to back until the retry has been commanded and the margin has passed
    retry_at = 0;
    forever begin
      logic [31:0] unused;
      bit slverr;
      bit dropped;
      issued.push_back(rfdr_log::now());
      apb.access(1'b1, RegBbtSpare, {16'd0, bait_spare}, unused, slverr, dropped);
      refused.push_back(slverr);
      if (retry_at == 0 && ports[lane].program_command_at.size() > commands_before)
        retry_at = ports[lane].program_command_at[commands_before];
      if (retry_at != 0 && rfdr_log::now() > retry_at + after_retry) break;
      if (rfdr_log::now() > anchor + 20000) break;
    end

    if (ports[lane].failed_status_at.size() <= statuses_before) begin
      rfdr_log::error($sformatf("scenario not reached: lane %0d shows no failed program status",
                                lane));
      return;
    end
    status_at = ports[lane].failed_status_at[statuses_before];
    failure = env.lanes[lane].failed[fails_before];
    writes = 0;
    accepted = 0;
    foreach (issued[i]) begin
      int offset;
      offset = int'(issued[i]) - int'(status_at);
      reached[offset] = 1'b1;
      writes++;
      if (!refused[i]) begin
        if (accepted == 0) first_accepted = offset;
        accepted++;
      end
    end
    if (accepted != 0)
      rfdr_log::error($sformatf("lane %0d: %0d of %0d BBT_SPARE writes accepted while the log is not quiesced, the first set up %0d cycles from the failed status",
                                lane, accepted, writes, first_accepted));
    if (retry_at == 0) begin
      rfdr_log::error($sformatf("lane %0d: no program command within 20,000 cycles of the failed status",
                                lane));
      return;
    end
    retry_offset = int'(retry_at) - int'(status_at);
    if (window_end == 0 || retry_offset + int'(after_retry) < window_end)
      window_end = retry_offset + int'(after_retry);
    rfdr_log::info($sformatf("lane %0d: program of %0d/%0d failed, status at %0d, retry command %0d cycles later to block %0d page %0d; %0d BBT_SPARE writes from %0d to %0d cycles, %0d accepted",
                             lane, failure.block, failure.page, status_at, retry_offset,
                             ports[lane].program_block[commands_before],
                             ports[lane].program_page[commands_before], writes,
                             int'(issued[0]) - int'(status_at),
                             int'(issued[issued.size()-1]) - int'(status_at), accepted));

    fw.wait_cmd(barrier, 200000);
    fw.wait_quiesced(200000);
    done = barrier.done;
    if (ports[lane].program_block[commands_before] != want_spare ||
        ports[lane].program_page[commands_before] != failure.page)
      rfdr_log::error($sformatf("lane %0d: unit of %0d/%0d programmed again at %0d/%0d, expected spare %0d page %0d",
                                lane, failure.block, failure.page,
                                ports[lane].program_block[commands_before],
                                ports[lane].program_page[commands_before], want_spare,
                                failure.page));
    check_table(lane, 1'b1, {1'b1, 7'd0, 8'(failure.page), 16'(failure.block)}, want_spare,
                $sformatf("after the fail on lane %0d", lane));
    for (int unsigned other = 0; other < lanes; other++)
      if (other != lane) check_table(other, 1'b0, 0, 0, $sformatf("lane %0d after the fail on lane %0d", other, lane));
  endtask

  // a write on the quiesced log is taken, and a second one clears the entry again
  task quiesced_write(int unsigned lane);
    logic [15:0] spare;
    logic [15:0] block;
    int unsigned entry;
    fw.wait_quiesced();
    entry = RfdrDefaultCfg.BbtEntries - 1;
    spare = RfdrDefaultCfg.BlocksPerLane - 1;
    block = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;
    apb.write(RegBbtIndex, {22'd0, 2'(lane), 4'd0, 4'(entry)});
    apb.write(RegBbtLogical, {1'b1, 7'd0, 8'd0, block});
    apb.write(RegBbtSpare, {16'd0, spare});
    table_valid[lane][entry] = 1'b1;
    table_logical[lane][entry] = {1'b1, 7'd0, 8'd0, block};
    table_spare[lane][entry] = spare;
    check_table(lane, 1'b0, 0, 0, $sformatf("quiesced write on lane %0d", lane));
    apb.write(RegBbtIndex, {22'd0, 2'(lane), 4'd0, 4'(entry)});
    apb.write(RegBbtLogical, 32'h0);
    apb.write(RegBbtSpare, 32'h0);
    table_valid[lane].delete(entry);
    check_table(lane, 1'b0, 0, 0, $sformatf("quiesced clear on lane %0d", lane));
  endtask

  virtual task run();
    rfdr_cmd scan;
    lanes = TbCfg.Lanes;
    env.mem.set_backpressure(10);
    foreach (ports[i])
      fork
        automatic int unsigned lane = i;
        ports[lane].run();
      join_none
    fw.init();
    start_log(lanes);
    for (int unsigned lane = 0; lane < lanes; lane++) check_table(lane, 1'b0, 0, 0, "after reset");

    // lanes 0 and 2 cover the even offsets, 1 and 3 the odd ones
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      bit done;
      sweep(lane, lane % 2, done);
      if (!done) return;
    end
    for (int offset = -int'(before_status) + 1; offset < window_end; offset++)
      if (!reached.exists(offset))
        rfdr_log::error($sformatf("scenario not reached: no BBT_SPARE write %0d cycles from a failed program status",
                                  offset));
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    quiesced_write(0);

    flush();
    save_bbt();
    restart();
    restore_bbt();
    scan_check(scan, 1'b1);
  endtask
endclass

// erase commands and statuses of one lane at its flash channel, fed to the reference table, and
// every spare erased after a failed erase checked against the spare the table gives
class rfdr_erase_watch;
  rfdr_flash_lane lane;
  rfdr_ref_bbt table_model;
  longint unsigned command_at[$];
  block_t command_block[$];
  longint unsigned status_at[$];
  bit status_fail[$];
  int expect_block = -1;

  function new(rfdr_flash_lane lane, rfdr_ref_bbt table_model);
    this.lane = lane;
    this.table_model = table_model;
  endfunction

  task run();
    forever begin
      flash_req_t req;
      flash_rsp_t rsp;
      @(posedge lane.vif.clk_i);
      req = lane.vif.req;
      rsp = lane.vif.rsp;
      if (!lane.vif.rst_ni) continue;
      if (req.cmd_valid && rsp.cmd_ready && req.cmd.op == FlErase) begin
        if (expect_block >= 0 && int'(req.cmd.block) != expect_block)
          rfdr_log::error($sformatf("lane %0d: block %0d erased after a failed erase, expected spare %0d",
                                    lane.lane, req.cmd.block, expect_block));
        expect_block = -1;
        command_at.push_back(rfdr_log::now());
        command_block.push_back(req.cmd.block);
        table_model.erase_command(lane.lane, req.cmd.block);
      end
      if (rsp.sts_valid && req.sts_ready && rsp.sts.op == FlErase) begin
        status_at.push_back(rfdr_log::now());
        status_fail.push_back(rsp.sts.fail);
        expect_block = table_model.erase_status(lane.lane, rsp.sts.fail);
      end
    end
  endtask
endclass

// BBT_SPARE writes in media fault in every cycle around the remap of a failed erase on a second
// lane, and the table read back against the reference table. Lane 0 has no entry left, so its
// failed erase of block 0 raises the media fault, and lane 1's erase of the same block fails
// later and takes a spare.
class rfdr_test_bbt_fault_sweep extends rfdr_fault_test;
  rfdr_ref_bbt table_model;
  rfdr_erase_watch watches[MaxLanes];
  int unsigned lag = 1000;
  int unsigned before_status = 24;
  int unsigned after_command = 24;
  logic [15:0] bait_block = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;
  logic [15:0] bait_spare = RfdrDefaultCfg.BlocksPerLane - 1;
  bit reached[int];
  int window_end;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 600_000;
    table_model = new();
    foreach (watches[i]) watches[i] = new(env.lanes[i], table_model);
  endfunction

  task check_table(string what);
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      for (int unsigned entry = 0; entry < RfdrDefaultCfg.BbtEntries; entry++) begin
        logic [31:0] logical;
        logic [31:0] spare;
        logic [31:0] want_logical;
        logic [15:0] want_spare;
        read_bbt(lane, entry, logical, spare);
        want_logical = {table_model.valid[lane][entry], 7'd0,
                        8'(table_model.first_page[lane][entry]),
                        16'(table_model.logical[lane][entry])};
        want_spare = 16'(table_model.spare[lane][entry]);
        if (logical != want_logical || spare[15:0] != want_spare)
          rfdr_log::error($sformatf("%s: lane %0d entry %0d reads 0x%08x spare %0d, the reference table gives 0x%08x spare %0d",
                                    what, lane, entry, logical, spare[15:0], want_logical,
                                    want_spare));
      end
    end
  endtask

  // a write judged by the reference table's rule, and taken into it when accepted
  task bbt_write(int unsigned lane, int unsigned entry, bit entry_valid, logic [15:0] block,
                 logic [15:0] spare, string what);
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    bit accept;
    apb.write(RegBbtIndex, {22'd0, 2'(lane), 4'd0, 4'(entry)});
    apb.write(RegBbtLogical, {entry_valid, 7'd0, 8'd0, block});
    accept = table_model.write_accepted(1'b1);
    apb.access(1'b1, RegBbtSpare, {16'd0, spare}, unused, slverr, dropped);
    if (slverr == accept)
      rfdr_log::error($sformatf("%s: BBT_SPARE write %s, the reference table %s it", what,
                                slverr ? "refused" : "accepted", accept ? "accepts" : "refuses"));
    if (!slverr) table_model.write(lane, entry, entry_valid, block, 0, spare);
  endtask

  // one generation that ends in the media fault, with BBT_SPARE writes back to back to the entry
  // that lane 1's remap fills, from before its failed status until after its spare's erase
  task sweep(int unsigned epoch, int unsigned parity, output bit done);
    int index;
    int unsigned statuses_before;
    int unsigned commands_before;
    longint unsigned anchor;
    longint unsigned status_at;
    longint unsigned command_at;
    longint unsigned issued[$];
    bit refused[$];
    bit expected[$];
    int wrong;
    int accepted;
    int command_offset;
    bit seen;

    done = 1'b0;
    index = table_model.append_index(1);
    apb.write(RegBbtIndex, {22'd0, 2'd1, 4'd0, 4'(index)});
    apb.write(RegBbtLogical, {1'b1, 7'd0, 8'd0, bait_block});
    statuses_before = watches[1].status_at.size();
    commands_before = watches[1].command_at.size();
    start_log(lanes, 256, 0, epoch);
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT after the mode command");
    wait_status(StatusMediaFault, 200000, seen);
    if (!seen) begin
      rfdr_log::error("scenario not reached: no media fault after lane 0's failed erase");
      return;
    end
    if (!env.lanes[1].erase_active) begin
      rfdr_log::error("scenario not reached: lane 1 is not erasing at the media fault");
      return;
    end
    anchor = env.lanes[1].erase_sts_at;
    env.wait_until(anchor - before_status + parity);

    forever begin
      logic [31:0] unused;
      bit slverr;
      bit dropped;
      issued.push_back(rfdr_log::now());
      expected.push_back(table_model.write_accepted(1'b1));
      apb.access(1'b1, RegBbtSpare, {16'd0, bait_spare}, unused, slverr, dropped);
      refused.push_back(slverr);
      if (watches[1].command_at.size() > commands_before + 1 &&
          rfdr_log::now() > watches[1].command_at[commands_before + 1] + after_command)
        break;
      if (rfdr_log::now() > anchor + 20000) break;
    end

    if (watches[1].status_at.size() <= statuses_before ||
        !watches[1].status_fail[statuses_before] ||
        watches[1].command_at.size() <= commands_before + 1) begin
      rfdr_log::error("scenario not reached: no failed erase and spare erase on lane 1");
      return;
    end
    status_at = watches[1].status_at[statuses_before];
    command_at = watches[1].command_at[commands_before + 1];
    wrong = 0;
    accepted = 0;
    foreach (issued[i]) begin
      int offset;
      offset = int'(issued[i]) - int'(status_at);
      reached[offset] = 1'b1;
      if (!refused[i]) accepted++;
      if (refused[i] == expected[i]) begin
        if (wrong == 0)
          rfdr_log::error($sformatf("BBT_SPARE write set up %0d cycles from lane 1's failed erase status %s, the reference table %s it",
                                    offset, refused[i] ? "refused" : "accepted",
                                    expected[i] ? "accepts" : "refuses"));
        wrong++;
      end
    end
    if (wrong > 1)
      rfdr_log::error($sformatf("%0d of %0d BBT_SPARE writes judged against the reference table",
                                wrong, issued.size()));
    command_offset = int'(command_at) - int'(status_at);
    if (window_end == 0 || command_offset + int'(after_command) < window_end)
      window_end = command_offset + int'(after_command);
    rfdr_log::info($sformatf("lane 1: erase of %0d failed at %0d in media fault, spare %0d erased %0d cycles later; %0d BBT_SPARE writes from %0d to %0d cycles, %0d accepted",
                             watches[1].command_block[commands_before], status_at,
                             watches[1].command_block[commands_before + 1], command_offset,
                             issued.size(), int'(issued[0]) - int'(status_at),
                             int'(issued[issued.size()-1]) - int'(status_at),
                             accepted));

    // once lane 1's spare is erased, a write in media fault goes through
    while (table_model.table_busy() && rfdr_log::now() < command_at + 4 * lag + 20000)
      @(posedge env.sys.clk_i);
    env.idle(50);
    apb.check(RegStatus, 32'h1 << StatusMediaFault, 32'h1 << StatusMediaFault,
              "STATUS.MEDIA_FAULT after lane 1's spare erase");
    bbt_write(1, RfdrDefaultCfg.BbtEntries - 1, 1'b1, bait_block, bait_spare, "after the erase");
    check_table($sformatf("generation %0d in media fault", epoch));
    bbt_write(1, RfdrDefaultCfg.BbtEntries - 1, 1'b0, 0, 0, "clearing the entry");
    done = 1'b1;
  endtask

  virtual task run();
    bit done;
    int unsigned commands_before;
    lanes = 2;
    foreach (watches[i])
      fork
        automatic int unsigned lane = i;
        watches[lane].run();
      join_none
    fw.init();

    for (int unsigned entry = 0; entry < RfdrDefaultCfg.BbtEntries; entry++) begin
      logic [15:0] block;
      block = first_spare - 1 - entry;
      load_bbt_entry(0, entry, block, 8'd0, 16'(first_spare + entry));
      table_model.write(0, entry, 1'b1, block, 0, first_spare + entry);
    end
    check_table("after the load");
    env.lanes[0].erase_fails_at[0] = 1'b1;
    env.lanes[1].erase_fails_at[0] = 1'b1;
    env.lanes[1].erase_cycles = env.lanes[0].erase_cycles + lag;

    // lane 1 remaps block 0, then the next generation starts on block 0 again and its spare fails
    sweep(1, 0, done);
    if (!done) return;
    env.lanes[1].erase_fails_at[first_spare] = 1'b1;
    sweep(2, 1, done);
    if (!done) return;
    for (int offset = -int'(before_status) + 1; offset < window_end; offset++)
      if (!reached.exists(offset))
        rfdr_log::error($sformatf("scenario not reached: no BBT_SPARE write %0d cycles from lane 1's failed erase status",
                                  offset));
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");

    // A generation with every erase passing erases lane 1's second spare for block 0. It takes
    // no records, because the reference media check matches a generation by its lanes, segment
    // and LSNs, and three empty generations on block 0 are alike.
    env.lanes[0].erase_fails_at.delete();
    env.lanes[1].erase_fails_at.delete();
    commands_before = watches[1].command_at.size();
    start_log(lanes, 256, 0, 3);
    fw.wait_quiesced();
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT at the end");
    if (watches[1].command_at.size() <= commands_before ||
        watches[1].command_block[commands_before] != first_spare + 1)
      rfdr_log::error($sformatf("lane 1: block 0 not erased in spare %0d in the last generation",
                                first_spare + 1));
    check_table("at the end");
  endtask
endclass

// HEAD writes in media fault in every cycle around the remap of a failed erase on a second lane.
// A HEAD write moves the erase pointer, which the remap takes as its log block, so the table is
// read back against the reference table, and after a power cut the table is loaded from the
// reference and the log scanned. The first generation fails its erase of block 0 and the second
// that of block 64, and each sweep moves the head to where the next generation starts.
class rfdr_test_head_fault_sweep extends rfdr_test_bbt_fault_sweep;
  logic [15:0] head_block = 16'd64;
  lsn_t first_lsn = 32'h0000_0100;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  // one generation on block, ending in the media fault, with HEAD writes of target back to back
  // from before lane 1's failed status until after its spare's erase
  task head_sweep(int unsigned epoch, int unsigned parity, logic [15:0] block,
                  logic [15:0] target, output bit done);
    int unsigned statuses_before;
    int unsigned commands_before;
    longint unsigned anchor;
    longint unsigned status_at;
    longint unsigned command_at;
    longint unsigned issued[$];
    bit refused[$];
    bit expected[$];
    logic [31:0] unused;
    int wrong;
    int accepted;
    int command_offset;
    bit slverr;
    bit dropped;
    bit accept;
    bit seen;

    done = 1'b0;
    statuses_before = watches[1].status_at.size();
    commands_before = watches[1].command_at.size();
    start_log(lanes, 256, 0, epoch);
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT after the mode command");
    wait_status(StatusMediaFault, 200000, seen);
    if (!seen) begin
      rfdr_log::error($sformatf("scenario not reached: no media fault after lane 0's failed erase of block %0d",
                                block));
      return;
    end
    if (!env.lanes[1].erase_active) begin
      rfdr_log::error("scenario not reached: lane 1 is not erasing at the media fault");
      return;
    end
    anchor = env.lanes[1].erase_sts_at;
    env.wait_until(anchor - before_status + parity);

    forever begin
      issued.push_back(rfdr_log::now());
      expected.push_back(table_model.write_accepted(1'b1));
      apb.access(1'b1, RegHead, {16'd0, target}, unused, slverr, dropped);
      refused.push_back(slverr);
      if (watches[1].command_at.size() > commands_before + 1 &&
          rfdr_log::now() > watches[1].command_at[commands_before + 1] + after_command)
        break;
      if (rfdr_log::now() > anchor + 20000) break;
    end

    if (watches[1].status_at.size() <= statuses_before ||
        !watches[1].status_fail[statuses_before] ||
        watches[1].command_block[commands_before] != block ||
        watches[1].command_at.size() <= commands_before + 1) begin
      rfdr_log::error($sformatf("scenario not reached: no failed erase of block %0d and spare erase on lane 1",
                                block));
      return;
    end
    status_at = watches[1].status_at[statuses_before];
    command_at = watches[1].command_at[commands_before + 1];
    wrong = 0;
    accepted = 0;
    foreach (issued[i]) begin
      int offset;
      offset = int'(issued[i]) - int'(status_at);
      reached[offset] = 1'b1;
      if (!refused[i]) accepted++;
      if (refused[i] == expected[i]) begin
        if (wrong == 0)
          rfdr_log::error($sformatf("HEAD write set up %0d cycles from lane 1's failed erase status %s, the reference table %s it",
                                    offset, refused[i] ? "refused" : "accepted",
                                    expected[i] ? "accepts" : "refuses"));
        wrong++;
      end
    end
    if (wrong > 1)
      rfdr_log::error($sformatf("%0d of %0d HEAD writes judged wrongly against the reference table",
                                wrong, issued.size()));
    command_offset = int'(command_at) - int'(status_at);
    if (window_end == 0 || command_offset + int'(after_command) < window_end)
      window_end = command_offset + int'(after_command);
    rfdr_log::info($sformatf("lane 1: erase of %0d failed at %0d in media fault, spare %0d erased %0d cycles later; %0d HEAD writes from %0d to %0d cycles, %0d accepted",
                             watches[1].command_block[commands_before], status_at,
                             watches[1].command_block[commands_before + 1], command_offset,
                             issued.size(), int'(issued[0]) - int'(status_at),
                             int'(issued[issued.size()-1]) - int'(status_at), accepted));
    if (accepted == 0) apb.check(RegHead, {16'd0, block}, 32'h00FF_FFFF, "HEAD after the refused writes");

    // once lane 1's spare is erased, the write in media fault goes through
    while (table_model.table_busy() && rfdr_log::now() < command_at + 4 * lag + 20000)
      @(posedge env.sys.clk_i);
    env.idle(50);
    apb.check(RegStatus, 32'h1 << StatusMediaFault, 32'h1 << StatusMediaFault,
              "STATUS.MEDIA_FAULT after lane 1's spare erase");
    accept = table_model.write_accepted(1'b1);
    apb.access(1'b1, RegHead, {16'd0, target}, unused, slverr, dropped);
    if (slverr == accept)
      rfdr_log::error($sformatf("HEAD write after the spare erase %s, the reference table %s it",
                                slverr ? "refused" : "accepted", accept ? "accepts" : "refuses"));
    apb.check(RegHead, {16'd0, target}, 32'h00FF_FFFF, "HEAD after the spare erase");
    model.set_head(target, 0);
    check_table($sformatf("generation %0d in media fault", epoch));
    done = 1'b1;
  endtask

  virtual task run();
    bit done;
    int unsigned commands_before;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    lanes = 2;
    foreach (watches[i])
      fork
        automatic int unsigned lane = i;
        watches[lane].run();
      join_none
    fw.init();

    for (int unsigned entry = 0; entry < RfdrDefaultCfg.BbtEntries; entry++) begin
      logic [15:0] block;
      block = first_spare - 1 - entry;
      load_bbt_entry(0, entry, block, 8'd0, 16'(first_spare + entry));
      table_model.write(0, entry, 1'b1, block, 0, first_spare + entry);
    end
    check_table("after the load");
    env.lanes[1].erase_cycles = env.lanes[0].erase_cycles + lag;

    // lane 1 remaps block 0 with the head moving to head_block, then head_block with it moving back
    env.lanes[0].erase_fails_at[0] = 1'b1;
    env.lanes[1].erase_fails_at[0] = 1'b1;
    head_sweep(1, 0, 0, head_block, done);
    if (!done) return;
    env.lanes[0].erase_fails_at.delete();
    env.lanes[1].erase_fails_at.delete();
    env.lanes[0].erase_fails_at[head_block] = 1'b1;
    env.lanes[1].erase_fails_at[head_block] = 1'b1;
    head_sweep(2, 1, head_block, 0, done);
    if (!done) return;
    for (int offset = -int'(before_status) + 1; offset < window_end; offset++)
      if (!reached.exists(offset))
        rfdr_log::error($sformatf("scenario not reached: no HEAD write %0d cycles from lane 1's failed erase status",
                                  offset));
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");

    // records on block 0, which lane 1 holds in its first spare
    env.lanes[0].erase_fails_at.delete();
    env.lanes[1].erase_fails_at.delete();
    commands_before = watches[1].command_at.size();
    start_log(lanes, 256, 0, 3);

    // The reference media check matches a generation by its lanes, segment and LSNs, and the two
    // empty generations before would match one from LSN 0, so this one starts from first_lsn.
    fw.wait_quiesced();
    apb.write(RegNextLsn, first_lsn);
    apb.check(RegNextLsn, first_lsn, 32'hFFFF_FFFF, "NEXT_LSN");
    sb.resume(first_lsn);
    for (int i = 0; i < 24; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(16, 3000), cmd);
    flush();
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT at the end");
    if (watches[1].command_at.size() <= commands_before ||
        watches[1].command_block[commands_before] != first_spare)
      rfdr_log::error($sformatf("lane 1: block 0 not erased in spare %0d in the last generation",
                                first_spare));
    check_table("after the last generation");

    // the table from the reference after a power cut, then a scan of the log
    env.power_cut(8);
    after_cut();
    for (int unsigned lane = 0; lane < lanes; lane++)
      for (int unsigned entry = 0; entry < RfdrDefaultCfg.BbtEntries; entry++)
        if (table_model.valid[lane][entry])
          load_bbt_entry(lane, entry, 16'(table_model.logical[lane][entry]),
                         8'(table_model.first_page[lane][entry]),
                         16'(table_model.spare[lane][entry]));
    scan_check(scan, 1'b1, first_lsn);
  endtask
endclass

function automatic rfdr_test rfdr_make_check_test(string name, rfdr_env env);
  case (name)
    "perf_scan_user": begin
      rfdr_test_perf_scan_user test = new(env);
      return test;
    end
    "cq_move_sweep": begin
      rfdr_test_cq_move_sweep test = new(env);
      return test;
    end
    "bbt_write_sweep": begin
      rfdr_test_bbt_write_sweep test = new(env);
      return test;
    end
    "bbt_fault_sweep": begin
      rfdr_test_bbt_fault_sweep test = new(env);
      return test;
    end
    "head_fault_sweep": begin
      rfdr_test_head_fault_sweep test = new(env);
      return test;
    end
    default: return rfdr_make_recovery_test(name, env);
  endcase
endfunction
