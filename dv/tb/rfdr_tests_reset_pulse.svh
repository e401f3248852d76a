// Low pulses of rst_ni that begin and end between two rising edges of clk_i, on a quiesced log.
// No edge samples rst_ni low, so only the asynchronous reset of the synchronizer takes the block
// into reset. The block must leave it at the third edge after the pulse and log on from the
// scanned end of its log.
class rfdr_test_reset_pulse extends rfdr_test;
  int unsigned lanes;
  time half_period;
  int unsigned pulses;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
  endfunction

  function logic [31:0] reset_value(logic [11:0] offset);
    case (offset)
      RegId: return IdValue;
      RegConfig:
      return {
        8'(RfdrDefaultCfg.BbtEntries),
        8'(RfdrDefaultCfg.BarrierSlots),
        8'(RfdrDefaultCfg.PagesPerBlock),
        5'd0,
        3'(TbCfg.Lanes)
      };
      RegStatus: return StatusReset;
      RegMode: return ModeReset;
      default: return 32'h0;
    endcase
  endfunction

  // outputs that a block in reset must hold low
  function string outputs_high();
    string high;
    axi_req_t axi;
    high = "";
    axi  = env.mem.vif.req;
    if (env.apb.vif.rsp.pready) high = {high, " pready"};
    if (axi.ar_valid || axi.aw_valid || axi.w_valid) high = {high, " axi valid"};
    if (axi.r_ready || axi.b_ready) high = {high, " axi ready"};
    foreach (env.lanes[i]) begin
      flash_req_t req;
      req = env.lanes[i].vif.req;
      if (req.cmd_valid || req.wr_valid || req.rd_ready || req.sts_ready)
        high = {high, $sformatf(" lane %0d", i)};
    end
    if (env.sys.irq) high = {high, " irq_o"};
    return high;
  endfunction

  task measure_clock();
    time rise;
    @(posedge env.sys.clk_i);
    rise = $time;
    @(negedge env.sys.clk_i);
    half_period = $time - rise;
    rfdr_log::info($sformatf("clock phases of %0t time units", half_period));
  endtask

  // no burst open on the host bus, whose model sees rst_ni only at clock edges
  task wait_host_idle();
    longint unsigned start;
    start = rfdr_log::now();
    while (env.mem.reads.size() != 0 || env.mem.writes.size() != 0 ||
           env.mem.responses.size() != 0 || env.mem.wbeats.size() != 0) begin
      @(posedge env.sys.clk_i);
      if (rfdr_log::now() - start > 100_000) begin
        rfdr_log::error("host bursts still open 100,000 cycles after the log quiesced");
        return;
      end
    end
  endtask

  task check_running_registers();
    int unsigned changed;
    logic [31:0] data;
    changed = 0;
    foreach (MappedOffsets[i]) begin
      apb.read(MappedOffsets[i], data);
      if (data != reset_value(MappedOffsets[i])) changed++;
      if (MappedOffsets[i] inside {RegMode, RegSqBase, RegCtrl, RegNextLsn} &&
          data == reset_value(MappedOffsets[i]))
        rfdr_log::error($sformatf("scenario not reached: register 0x%03x at its reset value before the pulse",
                                  MappedOffsets[i]), "scenario:running");
    end
    rfdr_log::info($sformatf("%0d of %0d registers away from their reset values before the pulse",
                             changed, $size(MappedOffsets)));
  endtask

  task watch_release();
    for (int unsigned edge_count = 1; edge_count <= ResetSyncEdges; edge_count++) begin
      string high;
      @(posedge env.sys.clk_i);
      high = outputs_high();
      if (high != "")
        rfdr_log::error($sformatf("outputs high at edge %0d after the pulse, still in reset:%s",
                                  edge_count, high), "reset_pulse:held");
    end
  endtask

  // rst_ni low for width from offset after the edge that opens the phase, so that it rises before
  // the next rising edge
  task pulse(bit high_phase, time offset, time width, string where);
    longint unsigned cycle;
    string high;
    if (offset == 0 || offset + width >= half_period)
      rfdr_log::error($sformatf("pulse of %0t at %0t does not fit inside a phase of %0t", width,
                                offset, half_period));
    apb.bus.get(1);
    apb.generation++;
    fw.down();
    if (high_phase) @(posedge env.sys.clk_i);
    else @(negedge env.sys.clk_i);
    if (!env.apb.vif.rsp.pready)
      rfdr_log::error("scenario not reached: pready low before the pulse", "scenario:running");
    repeat (offset) #1;
    cycle = env.sys.cycle;
    env.sys.rst_ni = 1'b0;
    sb.reset();
    repeat (width) #1;
    high = outputs_high();
    if (high != "")
      rfdr_log::error($sformatf("outputs high at the end of the pulse %s:%s", where, high),
                      "reset_pulse:held");
    env.sys.rst_ni = 1'b1;
    if (env.sys.cycle != cycle)
      rfdr_log::error($sformatf("the pulse %s spans a rising edge of clk_i", where));
    pulses++;
    rfdr_log::info($sformatf("rst_ni low for %0t time units %s, from %0t to %0t", width, where,
                             $time - width, $time));
    apb.bus.put(1);
    fork
      watch_release();
    join_none
  endtask

  // an access at once after the pulse, then every register at its reset value
  task check_reset_registers();
    apb.max_wait = 3;
    apb.check(RegId, IdValue, 32'hFFFF_FFFF, "ID in the first access after the pulse");
    rfdr_log::info($sformatf("first access after the pulse waited %0d cycles", apb.last_wait));
    apb.max_wait = 0;
    foreach (MappedOffsets[i])
      apb.check(MappedOffsets[i], reset_value(MappedOffsets[i]), 32'hFFFF_FFFF,
                "reset value after the pulse of");
  endtask

  virtual task run();
    rfdr_cmd scan;
    env.mem.set_backpressure(10);
    fw.use_irq = rng.percent(50);
    measure_clock();
    fw.init();
    lanes = rng.range(1, TbCfg.Lanes);
    start_log(lanes);

    for (int unsigned round = 0; round < 4; round++) begin
      traffic(40, 0, 2000, 10, 4, 3, 30);
      flush();
      wait_host_idle();
      check_running_registers();

      // the shortest pulse is one time unit, the precision of the testbench
      case (round)
        0: pulse(1'b0, half_period - 2, 1, "late in the low phase");
        1: pulse(1'b0, (half_period - 1) / 2, 1, "across the middle of the low phase");
        2: pulse(1'b0, 1, half_period - 2, "over most of the low phase");
        default: pulse(1'b1, (half_period - 1) / 2, 1, "in the high phase");
      endcase
      check_reset_registers();

      fw.init();
      scan_check(scan, 1'b1);
      if (!scan.done || scan.cpl.status != StsOk) return;
      resume(scan);
      start_log(lanes);
    end

    traffic(40, 0, 2000, 10, 4, 3, 30);
    flush();
    restart();
    scan_check(scan, 1'b1);
    if (pulses != 4) rfdr_log::error($sformatf("%0d of 4 pulses driven", pulses));
  endtask
endclass

function automatic rfdr_test rfdr_make_reset_pulse_test(string name, rfdr_env env);
  if (name == "reset_pulse") begin
    rfdr_test_reset_pulse test = new(env);
    return test;
  end
  return null;
endfunction
