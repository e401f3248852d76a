module tb_rfdr_regs;
  import rfdr_pkg::*;

  localparam rfdr_cfg_t Cfg = RfdrDefaultCfg;
  localparam int unsigned WatchdogCycles = 60000;
  localparam logic [31:0] ConfigValue = 32'h0810_4004;
  localparam logic [31:0] ModeResetValue = 32'h0100_0001;
  localparam int unsigned QuietCycles = 8;
  localparam int unsigned StartCycles = 3;
  localparam int unsigned IdleUnits = 9;
  localparam int unsigned SpaceUnit = 3;
  localparam int unsigned CplFlag = IdleUnits;
  localparam int unsigned DescFlag = IdleUnits + 1;
  localparam int unsigned Flags = IdleUnits + 2;

  // byte offsets
  localparam logic [11:0] Id = 12'h000;
  localparam logic [11:0] Config = 12'h004;
  localparam logic [11:0] Ctrl = 12'h008;
  localparam logic [11:0] Status = 12'h00C;
  localparam logic [11:0] SqBase = 12'h010;
  localparam logic [11:0] SqSize = 12'h014;
  localparam logic [11:0] SqTail = 12'h018;
  localparam logic [11:0] SqHead = 12'h01C;
  localparam logic [11:0] CqBase = 12'h020;
  localparam logic [11:0] CqSize = 12'h024;
  localparam logic [11:0] CqHead = 12'h028;
  localparam logic [11:0] CqTail = 12'h02C;
  localparam logic [11:0] Mode = 12'h030;
  localparam logic [11:0] GroupCommit = 12'h034;
  localparam logic [11:0] Epoch = 12'h038;
  localparam logic [11:0] NextLsn = 12'h040;
  localparam logic [11:0] Head = 12'h044;
  localparam logic [11:0] CkptBlock = 12'h050;
  localparam logic [11:0] CkptLsn = 12'h054;
  localparam logic [11:0] CkptEpoch = 12'h058;
  localparam logic [11:0] BbtIndex = 12'h060;
  localparam logic [11:0] BbtLogical = 12'h064;
  localparam logic [11:0] BbtSpare = 12'h068;
  localparam logic [11:0] IrqStatus = 12'h070;
  localparam logic [11:0] IrqEnable = 12'h074;
  localparam logic [11:0] ErrCode = 12'h078;
  localparam logic [11:0] ErrAddr = 12'h07C;

  logic                       clk_i;
  logic                       rst_ni;
  apb_req_t                   apb_req_i;
  apb_rsp_t                   apb_rsp_o;
  ring_cfg_t                  ring_cfg_o;
  ring_sts_t                  ring_sts_i;
  mode_t                      mode_o;
  logic                       mode_set_i;
  mode_t                      mode_new_i;
  lsn_t                       next_lsn_i;
  logic                       lsn_jump_o;
  logic                       gen_used_i;
  logic                       mode_adopt_i;
  logic                       lsn_wr_o;
  lsn_t                       lsn_wdata_o;
  head_t                      head_i;
  logic                       head_wr_o;
  head_t                      head_wdata_o;
  ckpt_t                      ckpt_i;
  logic                       ckpt_wr_o;
  ckpt_t                      ckpt_wdata_o;
  logic                       bbt_wr_o;
  logic        [         1:0] bbt_lane_o;
  logic        [         3:0] bbt_index_o;
  bbt_entry_t                 bbt_wdata_o;
  bbt_entry_t                 bbt_rdata_i;
  logic        [         8:0] unit_idle_i;
  logic                       cpl_idle_i;
  logic                       desc_idle_i;
  logic                       media_fault_i;
  logic                       log_full_i;
  logic                       scanning_i;
  logic                       quiesced_o;
  logic        [IrqCount-1:0] irq_event_i;
  logic        [IrqCount-1:0] irq_pulse;
  logic                       err_valid_i;
  logic        [         7:0] err_code_i;
  addr_t                      err_addr_i;
  logic                       irq_o;

  bbt_entry_t                 bbt_model       [4][16];
  int                         errors;
  int                         checks;
  int unsigned                cycle;
  int unsigned                lsn_pulses;
  int unsigned                jump_pulses;
  int unsigned                head_pulses;
  int unsigned                ckpt_pulses;
  int unsigned                bbt_pulses;
  int unsigned                sq_restarts;
  int unsigned                cq_restarts;
  ring_cfg_t                  last_ring_cfg;
  lsn_t                       last_lsn_wdata;
  head_t                      last_head_wdata;
  ckpt_t                      last_ckpt_wdata;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  rfdr_regs #(
      .Cfg(Cfg)
  ) u_dut (.*);

  // level causes come from the status inputs, as in the top level
  always_comb begin
    irq_event_i                = irq_pulse;
    irq_event_i[IrqLogFull]    = log_full_i;
    irq_event_i[IrqMediaFault] = media_fault_i;
  end

  // bad-block table stand-in, written by the pulses and read at the selected entry
  assign bbt_rdata_i = bbt_model[bbt_lane_o][bbt_index_o];

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (rst_ni && bbt_wr_o) bbt_model[bbt_lane_o][bbt_index_o] <= bbt_wdata_o;
    if (rst_ni && lsn_jump_o) jump_pulses <= jump_pulses + 1;
    if (rst_ni && lsn_wr_o) begin
      lsn_pulses <= lsn_pulses + 1;
      last_lsn_wdata <= lsn_wdata_o;
    end
    if (rst_ni && head_wr_o) begin
      head_pulses <= head_pulses + 1;
      last_head_wdata <= head_wdata_o;
    end
    if (rst_ni && ckpt_wr_o) begin
      ckpt_pulses <= ckpt_pulses + 1;
      last_ckpt_wdata <= ckpt_wdata_o;
    end
    if (rst_ni && bbt_wr_o) bbt_pulses <= bbt_pulses + 1;
    if (rst_ni) begin
      last_ring_cfg <= ring_cfg_o;
      if (ring_cfg_o.sq_restart) sq_restarts <= sq_restarts + 1;
      if (ring_cfg_o.cq_restart) cq_restarts <= cq_restarts + 1;
      if ((ring_cfg_o.sq_base != last_ring_cfg.sq_base
           || ring_cfg_o.sq_size_log2 != last_ring_cfg.sq_size_log2) != ring_cfg_o.sq_restart) begin
        errors++;
        $display("ERROR at cycle %0d: sq_restart does not mark a new base or size", cycle);
      end
      if ((ring_cfg_o.cq_base != last_ring_cfg.cq_base
           || ring_cfg_o.cq_size_log2 != last_ring_cfg.cq_size_log2) != ring_cfg_o.cq_restart) begin
        errors++;
        $display("ERROR at cycle %0d: cq_restart does not mark a new base or size", cycle);
      end
    end else begin
      last_ring_cfg <= '0;
    end
  end

  task automatic check(input logic condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic check_value(input string name, input logic [31:0] actual,
                             input logic [31:0] expected);
    check(actual === expected, $sformatf("%s read 0x%08x, expected 0x%08x", name, actual, expected
          ));
  endtask

  // one apb transfer: setup, then access until pready
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic slverr);
    @(negedge clk_i);
    apb_req_i.psel    = 1'b1;
    apb_req_i.penable = 1'b0;
    apb_req_i.pwrite  = write;
    apb_req_i.paddr   = addr;
    apb_req_i.pwdata  = wdata;
    apb_req_i.pstrb   = 4'hF;
    apb_req_i.pprot   = 3'd0;
    @(negedge clk_i);
    apb_req_i.penable = 1'b1;
    #1;
    while (!apb_rsp_o.pready) begin
      @(negedge clk_i);
      #1;
    end
    rdata  = apb_rsp_o.prdata;
    slverr = apb_rsp_o.pslverr;
    @(posedge clk_i);
    #1;
    apb_req_i.psel    = 1'b0;
    apb_req_i.penable = 1'b0;
    apb_req_i.pwdata  = $urandom;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b1, addr, wdata, rdata, slverr);
    check(!slverr, $sformatf("write to 0x%03x gave PSLVERR", addr));
  endtask

  task automatic expect_read(input string name, input logic [11:0] addr,
                             input logic [31:0] expected);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b0, addr, '0, rdata, slverr);
    check(!slverr, $sformatf("read of %s gave PSLVERR", name));
    check_value(name, rdata, expected);
  endtask

  task automatic expect_error(input logic write, input logic [11:0] addr);
    logic [31:0] rdata;
    logic slverr;
    apb(write, addr, $urandom, rdata, slverr);
    check(slverr, $sformatf("%s of 0x%03x gave no PSLVERR", write ? "write" : "read", addr));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic wait_quiet();
    wait_cycles(QuietCycles + 2);
  endtask

  task automatic set_flag(input int unsigned flag, input logic value);
    if (flag == CplFlag) cpl_idle_i = value;
    else if (flag == DescFlag) desc_idle_i = value;
    else unit_idle_i[flag] = value;
  endtask

  function automatic string flag_name(input int unsigned flag);
    if (flag == CplFlag) return "completion";
    if (flag == DescFlag) return "descriptor";
    return $sformatf("unit %0d", flag);
  endfunction

  // A write whose setup phase ends at posedge T, with one idle flag low only at posedge
  // T - lead (after the write for a negative lead). Inputs change at negedges.
  task automatic write_near_busy(input logic [11:0] addr, input logic [31:0] wdata,
                                 input int unsigned flag, input int lead, output logic slverr);
    int first;
    first = (lead > 0) ? -lead : 0;
    slverr = 1'b0;
    for (int step = first; step <= 3; step++) begin
      @(negedge clk_i);
      set_flag(flag, step != -lead);
      if (step == 0) begin
        apb_req_i.psel    = 1'b1;
        apb_req_i.penable = 1'b0;
        apb_req_i.pwrite  = 1'b1;
        apb_req_i.paddr   = addr;
        apb_req_i.pwdata  = wdata;
      end else if (step == 1) begin
        apb_req_i.penable = 1'b1;
        #1;
        check(apb_rsp_o.pready, "write near a busy cycle waited");
        slverr = apb_rsp_o.pslverr;
      end else if (step == 2) begin
        apb_req_i = '0;
      end
    end
    set_flag(flag, 1'b1);
  endtask

  // refused when the flag was low in the setup phase or the QuietCycles cycles before it
  function automatic logic refused_near_busy(input int lead);
    return lead >= 0 && lead <= int'(QuietCycles);
  endfunction

  // refused when the setup phase is at most StartCycles after that of a write that can start
  // work
  function automatic logic refused_after_start(input int unsigned distance);
    return distance <= StartCycles;
  endfunction

  localparam logic [11:0] Starts[3] = '{CkptBlock, SqTail, Ctrl};
  localparam logic [11:0] Targets[4] = '{NextLsn, Head, BbtSpare, CqBase};
  localparam logic [11:0] FaultTargets[3] = '{NextLsn, Head, BbtSpare};

  // the count that an accepted write to the target moves
  function automatic int unsigned target_pulses(input logic [11:0] addr);
    case (addr)
      NextLsn: return lsn_pulses;
      Head: return head_pulses;
      BbtSpare: return bbt_pulses;
      default: return cq_restarts;
    endcase
  endfunction

  // a fresh value for each write, so that every accepted CQ_BASE write moves the ring
  function automatic logic [31:0] target_word(input logic [11:0] addr, input int unsigned salt);
    if (addr == CqBase) return {ring_cfg_o.cq_base[31:12] + 20'd1, 8'(salt), 4'd0};
    return {16'd0, 8'(salt), 8'h5A};
  endfunction

  function automatic logic [31:0] head_word(input head_t value);
    return {8'd0, value.page, value.block};
  endfunction

  // every register at its reset value, with the inputs as the testbench drives them
  task automatic check_reset_values();
    expect_read("ID", Id, 32'h5246_4452);
    expect_read("CONFIG", Config, ConfigValue);
    expect_read("CTRL", Ctrl, '0);
    expect_read("SQ_BASE", SqBase, '0);
    expect_read("SQ_SIZE", SqSize, '0);
    expect_read("SQ_TAIL", SqTail, '0);
    expect_read("SQ_HEAD", SqHead, {16'd0, ring_sts_i.sq_head});
    expect_read("CQ_BASE", CqBase, '0);
    expect_read("CQ_SIZE", CqSize, '0);
    expect_read("CQ_HEAD", CqHead, '0);
    expect_read("CQ_TAIL", CqTail, {16'd0, ring_sts_i.cq_tail});
    expect_read("MODE", Mode, ModeResetValue);
    expect_read("GROUP_COMMIT", GroupCommit, '0);
    expect_read("EPOCH", Epoch, {16'd0, head_i.epoch});
    expect_read("NEXT_LSN", NextLsn, next_lsn_i);
    expect_read("HEAD", Head, head_word(head_i));
    expect_read("CKPT_BLOCK", CkptBlock, {16'd0, ckpt_i.block});
    expect_read("CKPT_LSN", CkptLsn, ckpt_i.lsn);
    expect_read("CKPT_EPOCH", CkptEpoch, {16'd0, ckpt_i.epoch});
    expect_read("BBT_INDEX", BbtIndex, '0);
    expect_read("BBT_LOGICAL", BbtLogical, {
                bbt_model[0][0].valid, 7'd0, bbt_model[0][0].first_page, bbt_model[0][0].logical});
    expect_read("BBT_SPARE", BbtSpare, {16'd0, bbt_model[0][0].spare});
    expect_read("IRQ_STATUS", IrqStatus, '0);
    expect_read("IRQ_ENABLE", IrqEnable, '0);
    expect_read("ERR_CODE", ErrCode, '0);
    expect_read("ERR_ADDR", ErrAddr, '0);
    check(!irq_o, "irq_o high after reset");
    check(ring_cfg_o == '0, "ring configuration not zero after reset");
  endtask

  task automatic pulse_event(input int unsigned cause);
    @(negedge clk_i);
    irq_pulse[cause] = 1'b1;
    @(negedge clk_i);
    irq_pulse[cause] = 1'b0;
  endtask

  task automatic drive_cause(input int unsigned cause, input logic value);
    if (cause == IrqLogFull) log_full_i = value;
    else if (cause == IrqMediaFault) media_fault_i = value;
    else irq_pulse[cause] = value;
  endtask

  initial begin
    int unsigned first_lsn_pulses;
    int unsigned first_jump_pulses;
    int unsigned first_bbt_pulses;

    errors = 0;
    checks = 0;
    cycle = 0;
    lsn_pulses = 0;
    jump_pulses = 0;
    head_pulses = 0;
    ckpt_pulses = 0;
    bbt_pulses = 0;
    sq_restarts = 0;
    cq_restarts = 0;
    for (int lane = 0; lane < 4; lane++) begin
      for (int i = 0; i < 16; i++) bbt_model[lane][i] = bbt_entry_t'({$urandom, $urandom});
    end

    apb_req_i     = '0;
    ring_sts_i    = '{sq_head: 16'($urandom), cq_tail: 16'($urandom), sq_stopped: 1'b0};
    mode_set_i    = 1'b0;
    mode_new_i    = '0;
    next_lsn_i    = $urandom;
    gen_used_i    = 1'b0;
    mode_adopt_i  = 1'b0;
    head_i        = '{block: 16'($urandom), page: 8'($urandom), epoch: 16'($urandom)};
    ckpt_i        = '{block: 16'($urandom), lsn: $urandom, epoch: 16'($urandom)};
    unit_idle_i   = '1;
    cpl_idle_i    = 1'b1;
    desc_idle_i   = 1'b1;
    media_fault_i = 1'b0;
    log_full_i    = 1'b0;
    scanning_i    = 1'b0;
    irq_pulse   = '0;
    err_valid_i   = 1'b0;
    err_code_i    = 8'd1;
    err_addr_i    = '0;

    // pready stays low in reset, even with a transfer waiting
    rst_ni       = 1'b0;
    wait_cycles(2);
    apb_req_i.psel   = 1'b1;
    apb_req_i.pwrite = 1'b0;
    apb_req_i.paddr  = Id;
    wait_cycles(1);
    apb_req_i.penable = 1'b1;
    for (int i = 0; i < 4; i++) begin
      #1;
      check(!apb_rsp_o.pready, "PREADY high in reset");
      check(!irq_o && !lsn_wr_o && !head_wr_o && !ckpt_wr_o && !bbt_wr_o, "output pulse in reset");
      wait_cycles(1);
    end

    // the transfer started in reset completes once reset is released
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    #1;
    check(!apb_rsp_o.pready, "PREADY high in the cycle reset is released");
    @(posedge clk_i);
    #1;
    check(apb_rsp_o.pready, "PREADY low after reset");
    check(apb_rsp_o.prdata == 32'h5246_4452 && !apb_rsp_o.pslverr, "pending ID read wrong");
    @(posedge clk_i);
    #1;
    apb_req_i = '0;

    check_reset_values();

    // software registers: base low bits read zero, sizes saturate at 15
    write_ok(SqBase, 32'h1234_567F);
    expect_read("SQ_BASE", SqBase, 32'h1234_5660);
    write_ok(SqSize, 32'hFFFF_FFEC);
    expect_read("SQ_SIZE", SqSize, 32'd12);
    write_ok(SqSize, 32'd31);
    expect_read("SQ_SIZE saturated", SqSize, 32'd15);
    write_ok(CqBase, 32'h8765_4327);
    expect_read("CQ_BASE", CqBase, 32'h8765_4320);
    write_ok(CqSize, 32'd3);
    expect_read("CQ_SIZE", CqSize, 32'd3);
    write_ok(CqSize, 32'd16);
    expect_read("CQ_SIZE saturated", CqSize, 32'd15);
    write_ok(Ctrl, 32'hFFFF_FFFF);
    expect_read("CTRL", Ctrl, 32'h1);
    check(ring_cfg_o.enable, "ring enable not set");
    write_ok(SqTail, 32'hABCD_1234);
    expect_read("SQ_TAIL", SqTail, 32'h0000_1234);
    write_ok(CqHead, 32'hFFFF_0042);
    expect_read("CQ_HEAD", CqHead, 32'h0000_0042);
    check(
        ring_cfg_o.sq_base == 32'h1234_5660 && ring_cfg_o.sq_size_log2 == 5'd15
          && ring_cfg_o.sq_tail == 16'h1234 && ring_cfg_o.cq_base == 32'h8765_4320
          && ring_cfg_o.cq_size_log2 == 5'd15 && ring_cfg_o.cq_head == 16'h0042,
        "ring configuration does not follow the registers");

    // ring moves are refused while the ring is enabled
    wait_quiet();
    expect_error(1'b1, SqBase);
    expect_error(1'b1, SqSize);
    expect_error(1'b1, CqBase);
    expect_error(1'b1, CqSize);
    expect_read("SQ_BASE after a refused write", SqBase, 32'h1234_5660);
    expect_read("CQ_SIZE after a refused write", CqSize, 32'd15);
    write_ok(Ctrl, 32'h0);
    expect_read("CTRL", Ctrl, 32'h0);

    // a rewrite of the same base or size restarts nothing
    wait_quiet();
    write_ok(SqBase, 32'h1234_5660);
    write_ok(SqSize, 32'd16);
    write_ok(CqBase, 32'h8765_432F);
    write_ok(CqSize, 32'd15);
    wait_cycles(2);
    check(sq_restarts == 3 && cq_restarts == 3,
          $sformatf("%0d and %0d ring restarts, expected 3 and 3", sq_restarts, cq_restarts));

    // read-only registers ignore writes without an error
    write_ok(Id, 32'h0);
    write_ok(Config, 32'h0);
    write_ok(Status, 32'hFFFF_FFFF);
    write_ok(SqHead, 32'hFFFF_FFFF);
    write_ok(CqTail, 32'hFFFF_FFFF);
    write_ok(Mode, 32'h0);
    write_ok(GroupCommit, 32'hFFFF_FFFF);
    write_ok(Epoch, 32'hFFFF_FFFF);
    write_ok(ErrAddr, 32'hFFFF_FFFF);
    expect_read("ID", Id, 32'h5246_4452);
    expect_read("CONFIG", Config, ConfigValue);
    expect_read("MODE", Mode, ModeResetValue);
    expect_read("GROUP_COMMIT", GroupCommit, '0);

    // values from other units
    ring_sts_i = '{sq_head: 16'h0123, cq_tail: 16'h0456, sq_stopped: 1'b1};
    next_lsn_i = 32'hDEAD_BEEF;
    head_i     = '{block: 16'h00AB, page: 8'h3F, epoch: 16'h0777};
    ckpt_i     = '{block: 16'h0021, lsn: 32'h0000_2A41, epoch: 16'h0009};
    expect_read("SQ_HEAD", SqHead, 32'h0000_0123);
    expect_read("CQ_TAIL", CqTail, 32'h0000_0456);
    expect_read("NEXT_LSN", NextLsn, 32'hDEAD_BEEF);
    expect_read("HEAD", Head, 32'h003F_00AB);
    expect_read("EPOCH", Epoch, 32'h0000_0777);
    expect_read("CKPT_BLOCK", CkptBlock, 32'h0000_0021);
    expect_read("CKPT_LSN", CkptLsn, 32'h0000_2A41);
    expect_read("CKPT_EPOCH", CkptEpoch, 32'h0000_0009);

    // a read returns the value of its setup phase
    @(negedge clk_i);
    apb_req_i.psel   = 1'b1;
    apb_req_i.pwrite = 1'b0;
    apb_req_i.paddr  = CqTail;
    @(negedge clk_i);
    apb_req_i.penable = 1'b1;
    ring_sts_i.cq_tail = 16'h0457;
    #1;
    check(apb_rsp_o.pready && !apb_rsp_o.pslverr, "read of CQ_TAIL waited or failed");
    check_value("CQ_TAIL sampled in the setup phase", apb_rsp_o.prdata, 32'h0000_0456);
    @(negedge clk_i);
    apb_req_i = '0;
    #1;
    check(apb_rsp_o.prdata == '0 && !apb_rsp_o.pslverr, "response held after the access phase");
    expect_read("CQ_TAIL", CqTail, 32'h0000_0457);

    // status bits and quiescence
    media_fault_i = 1'b1;
    log_full_i    = 1'b1;
    scanning_i    = 1'b1;
    unit_idle_i   = '0;
    cpl_idle_i    = 1'b0;
    desc_idle_i   = 1'b0;
    wait_cycles(2);
    check(quiesced_o, "media fault does not quiesce");
    expect_read("STATUS", Status, 32'h1F);
    media_fault_i = 1'b0;
    log_full_i    = 1'b0;
    scanning_i    = 1'b0;
    ring_sts_i.sq_stopped = 1'b0;
    unit_idle_i   = 9'h1FF;
    cpl_idle_i    = 1'b1;
    desc_idle_i   = 1'b1;
    wait_cycles(QuietCycles - 1);
    check(!quiesced_o, "quiesced before the quiet time");
    wait_quiet();
    check(quiesced_o, "all units idle does not quiesce");
    expect_read("STATUS", Status, 32'h01);
    for (int flag = 0; flag < Flags; flag++) begin
      unit_idle_i = '1;
      cpl_idle_i  = 1'b1;
      desc_idle_i = 1'b1;
      wait_quiet();
      set_flag(flag, 1'b0);
      wait_cycles(2);
      check(quiesced_o == (flag == DescFlag),
            $sformatf("mode and scan quiescence wrong with the %s flag busy", flag_name(flag)));
      expect_read($sformatf("STATUS with the %s flag busy", flag_name(flag)), Status, 32'h00);
    end
    unit_idle_i = 9'h1FE;
    cpl_idle_i  = 1'b1;
    desc_idle_i = 1'b1;

    // guarded writes while busy: error, no pulse
    first_lsn_pulses = lsn_pulses;
    first_jump_pulses = jump_pulses;
    expect_error(1'b1, NextLsn);
    expect_error(1'b1, Head);
    expect_error(1'b1, BbtSpare);
    wait_cycles(2);
    check(lsn_pulses == first_lsn_pulses && head_pulses == 0 && bbt_pulses == 0,
          "guarded write pulsed while busy");
    expect_read("NEXT_LSN after refused write", NextLsn, 32'hDEAD_BEEF);

    // guarded writes while quiesced
    unit_idle_i = 9'h1FF;
    wait_quiet();
    write_ok(NextLsn, 32'h0000_2A42);
    wait_cycles(2);
    check(lsn_pulses == first_lsn_pulses + 1 && last_lsn_wdata == 32'h0000_2A42,
          "NEXT_LSN write pulse wrong");
    write_ok(Head, 32'hFF12_0034);
    wait_cycles(2);
    check(
        head_pulses == 1 && last_head_wdata.block == 16'h0034
          && last_head_wdata.page == 8'h12 && last_head_wdata.epoch == 16'h0777,
        "HEAD write pulse wrong");

    // a NEXT_LSN write of another value than the one it reads ends the generation
    check(jump_pulses == first_jump_pulses + 1, "NEXT_LSN write of a new value not flagged");
    write_ok(NextLsn, 32'hDEAD_BEEF);
    wait_cycles(2);
    check(lsn_pulses == first_lsn_pulses + 2 && jump_pulses == first_jump_pulses + 1,
          "NEXT_LSN write of the value it reads flagged as a new value");
    first_lsn_pulses++;

    // once the generation has programmed a stripe, a value above the present one is refused, and
    // one below it ends the generation
    gen_used_i = 1'b1;
    wait_cycles(2);
    begin
      logic [31:0] rdata;
      logic slverr;
      apb(1'b1, NextLsn, 32'hDEAD_BEEF + 32'd1, rdata, slverr);
      check(slverr, "NEXT_LSN one above the present one accepted");
      apb(1'b1, NextLsn, 32'hDEAD_BEEF + 32'h7FFF_FFFF, rdata, slverr);
      check(slverr, "NEXT_LSN far above the present one accepted");
    end
    wait_cycles(2);
    check(lsn_pulses == first_lsn_pulses + 1, "NEXT_LSN above the present one written");
    write_ok(NextLsn, 32'hDEAD_BEEF - 32'd7);
    wait_cycles(2);
    check(lsn_pulses == first_lsn_pulses + 2 && jump_pulses == first_jump_pulses + 2,
          "NEXT_LSN below the present one refused or not flagged");
    first_lsn_pulses++;
    gen_used_i = 1'b0;

    media_fault_i = 1'b1;
    unit_idle_i   = '0;
    desc_idle_i   = 1'b0;
    wait_cycles(2);
    write_ok(NextLsn, 32'h0000_0001);
    wait_cycles(2);
    check(lsn_pulses == first_lsn_pulses + 2, "NEXT_LSN write in media fault refused");

    // in media fault HEAD and BBT_SPARE still need the space manager idle in the setup phase
    unit_idle_i = 9'h1FF;
    desc_idle_i = 1'b1;
    for (int lead = -2; lead <= 2; lead++) begin
      foreach (FaultTargets[target_index]) begin
        logic slverr;
        int unsigned earlier;
        int unsigned later;
        logic expect_refused;
        earlier = target_pulses(FaultTargets[target_index]);
        write_near_busy(FaultTargets[target_index],
                        target_word(FaultTargets[target_index], 32'(lead + 40)), SpaceUnit, lead,
                        slverr);
        wait_cycles(2);
        later = target_pulses(FaultTargets[target_index]);
        expect_refused = (lead == 0) && (FaultTargets[target_index] != NextLsn);
        check(slverr == expect_refused && (later == earlier + 1) == !expect_refused,
              $sformatf("write to 0x%03x in media fault with the space manager busy %0d cycles before it %s",
                        FaultTargets[target_index], lead,
                        expect_refused ? "accepted" : "refused"));
      end
    end
    unit_idle_i = '0;
    desc_idle_i = 1'b0;
    wait_cycles(2);

    // a ring move needs idle rings also in media fault
    expect_error(1'b1, CqBase);
    desc_idle_i = 1'b1;
    cpl_idle_i  = 1'b0;
    wait_quiet();
    expect_error(1'b1, SqSize);
    cpl_idle_i = 1'b1;
    wait_quiet();
    write_ok(CqBase, 32'h8765_4330);
    wait_cycles(2);
    check(cq_restarts == 4, "CQ_BASE write in media fault with idle rings did not move the ring");
    write_ok(CqBase, 32'h8765_4320);
    media_fault_i = 1'b0;
    unit_idle_i   = 9'h1FF;
    wait_quiet();

    // checkpoint shadows and commit
    write_ok(CkptLsn, 32'h1111_2222);
    write_ok(CkptEpoch, 32'hFFFF_0033);
    check(ckpt_pulses == 0, "checkpoint shadow write pulsed");
    write_ok(CkptBlock, 32'hFFFF_0044);
    wait_cycles(2);
    check(
        ckpt_pulses == 1 && last_ckpt_wdata.block == 16'h0044
          && last_ckpt_wdata.lsn == 32'h1111_2222 && last_ckpt_wdata.epoch == 16'h0033,
        "checkpoint write pulse wrong");
    expect_read("CKPT_LSN reads the current checkpoint", CkptLsn, 32'h0000_2A41);

    // bad-block entries through the index, shadow and spare registers
    first_bbt_pulses = bbt_pulses;
    write_ok(BbtIndex, 32'hFFFF_FE05);
    expect_read("BBT_INDEX", BbtIndex, 32'h0000_0205);
    check(bbt_lane_o == 2'd2 && bbt_index_o == 4'd5, "BBT selection wrong");
    expect_read("BBT_LOGICAL", BbtLogical, {
                bbt_model[2][5].valid, 7'd0, bbt_model[2][5].first_page, bbt_model[2][5].logical});
    write_ok(BbtLogical, 32'h8017_0099);
    check(bbt_pulses == first_bbt_pulses, "BBT shadow write pulsed");
    write_ok(BbtSpare, 32'hFFFF_00F3);
    wait_cycles(2);
    check(bbt_pulses == first_bbt_pulses + 1, "BBT_SPARE write did not pulse once");
    expect_read("BBT_LOGICAL", BbtLogical, 32'h8017_0099);
    expect_read("BBT_SPARE", BbtSpare, 32'h0000_00F3);
    write_ok(BbtLogical, 32'h0003_0005);
    write_ok(BbtIndex, 32'h0000_0300);
    write_ok(BbtSpare, 32'h0000_00F4);
    wait_cycles(2);
    expect_read("BBT_LOGICAL", BbtLogical, 32'h0003_0005);
    expect_read("BBT_SPARE", BbtSpare, 32'h0000_00F4);

    // quiesced-only writes and STATUS at each distance after a write that can start work
    for (int start_index = 0; start_index < 3; start_index++) begin
      for (int target_index = 0; target_index < 4; target_index++) begin
        for (int gap = 0; gap <= QuietCycles; gap++) begin
          logic [31:0] rdata;
          logic slverr;
          int unsigned earlier;
          int unsigned later;
          int unsigned distance;
          logic expect_refused;
          distance = 2 + gap;
          // a ring move waits for the rings alone, which a checkpoint write does not start
          expect_refused = refused_after_start(distance)
              && !(Targets[target_index] == CqBase && Starts[start_index] == CkptBlock);
          wait_quiet();
          earlier = target_pulses(Targets[target_index]);
          write_ok(Starts[start_index], 32'h0000_0000);
          wait_cycles(gap);
          apb(1'b1, Targets[target_index], target_word(Targets[target_index], distance), rdata,
              slverr);
          wait_cycles(2);
          later = target_pulses(Targets[target_index]);
          check(slverr == expect_refused && (later == earlier + 1) == !expect_refused,
                $sformatf("write to 0x%03x %0d cycles after a write to 0x%03x %s",
                          Targets[target_index], distance, Starts[start_index],
                          expect_refused ? "accepted" : "refused"));
        end
      end
      for (int gap = 0; gap <= QuietCycles; gap++) begin
        wait_quiet();
        write_ok(Starts[start_index], 32'h0000_0000);
        wait_cycles(gap);
        expect_read($sformatf("STATUS %0d cycles after a write to 0x%03x", 2 + gap,
                              Starts[start_index]), Status,
                    {31'd0, !refused_after_start(2 + gap)});
      end
    end

    // mode and scan commands see a checkpoint write from its setup phase, and descriptor
    // reads not at all
    for (int start_index = 0; start_index < 3; start_index++) begin
      wait_quiet();
      for (int step = 0; step <= QuietCycles + 3; step++) begin
        @(negedge clk_i);
        if (step == 0) begin
          apb_req_i.psel   = 1'b1;
          apb_req_i.pwrite = 1'b1;
          apb_req_i.paddr  = Starts[start_index];
          apb_req_i.pwdata = '0;
        end else if (step == 1) begin
          apb_req_i.penable = 1'b1;
        end else if (step == 2) begin
          apb_req_i = '0;
        end
        #1;
        check(quiesced_o == (Starts[start_index] != CkptBlock || step > StartCycles),
              $sformatf("quiesced_o %0d cycles after the setup of a write to 0x%03x", step,
                        Starts[start_index]));
      end
    end

    // quiesced-only writes with one idle flag low in a single cycle around the setup phase
    for (int flag = 0; flag < Flags; flag++) begin
      for (int lead = -2; lead <= int'(QuietCycles) + 2; lead++) begin
        for (int target_index = 0; target_index < 4; target_index++) begin
          logic slverr;
          int unsigned earlier;
          int unsigned later;
          logic expect_refused;
          if (!(Targets[target_index] == NextLsn
                || (Targets[target_index] == BbtSpare && flag == SpaceUnit)
                || Targets[target_index] == CqBase))
            continue;
          wait_quiet();
          earlier = target_pulses(Targets[target_index]);
          write_near_busy(Targets[target_index],
                          target_word(Targets[target_index], 32'(lead + 16)), flag, lead,
                          slverr);
          wait_cycles(2);
          later = target_pulses(Targets[target_index]);
          expect_refused = refused_near_busy(lead)
              && (Targets[target_index] != CqBase || flag inside {CplFlag, DescFlag});
          check(slverr == expect_refused && (later == earlier + 1) == !expect_refused,
                $sformatf("write to 0x%03x with the %s flag low %0d cycles before it %s",
                          Targets[target_index], flag_name(flag), lead,
                          expect_refused ? "accepted" : "refused"));
        end
      end
    end

    // mode register loads on mode_set
    @(negedge clk_i);
    mode_set_i = 1'b1;
    mode_new_i = '{lanes: 3'd3, segment_kib: 16'd512, group_commit: 32'd2048, epoch: 16'd9};
    @(negedge clk_i);
    mode_set_i = 1'b0;
    mode_new_i = '{lanes: 3'd2, segment_kib: 16'd1024, group_commit: 32'd7, epoch: 16'd1};
    expect_read("MODE", Mode, 32'h0200_0003);
    expect_read("GROUP_COMMIT", GroupCommit, 32'd2048);
    check(mode_o.lanes == 3'd3 && mode_o.epoch == 16'd9, "mode output wrong");

    // interrupts: event causes, w1c, enable
    expect_read("IRQ_STATUS after the status inputs rose", IrqStatus, 32'h18);
    write_ok(IrqStatus, 32'hFF);
    pulse_event(IrqCompletion);
    pulse_event(IrqBadBlock);
    expect_read("IRQ_STATUS", IrqStatus, 32'h21);
    check(!irq_o, "irq_o with nothing enabled");
    write_ok(IrqEnable, 32'hFFFF_FF20);
    expect_read("IRQ_ENABLE", IrqEnable, 32'h20);
    wait_cycles(1);
    check(irq_o, "irq_o low with an enabled cause");
    write_ok(IrqStatus, 32'h0000_0001);
    expect_read("IRQ_STATUS", IrqStatus, 32'h20);
    check(irq_o, "irq_o dropped on clearing another cause");
    write_ok(IrqStatus, 32'hFFFF_FFFF);
    expect_read("IRQ_STATUS", IrqStatus, 32'h00);
    wait_cycles(1);
    check(!irq_o, "irq_o stays high after clearing");

    // level causes latch on the rising edge only
    @(negedge clk_i);
    log_full_i = 1'b1;
    wait_cycles(3);
    expect_read("IRQ_STATUS after log full", IrqStatus, 32'h08);
    write_ok(IrqStatus, 32'h08);
    wait_cycles(3);
    expect_read("IRQ_STATUS with log full held", IrqStatus, 32'h00);
    log_full_i = 1'b0;
    wait_cycles(2);
    log_full_i = 1'b1;
    media_fault_i = 1'b1;
    wait_cycles(1);
    expect_read("IRQ_STATUS after a second edge", IrqStatus, 32'h18);
    log_full_i = 1'b0;
    media_fault_i = 1'b0;
    write_ok(IrqStatus, 32'hFF);

    // a hardware set in the cycle of a clear wins, and a write lands in its setup phase
    for (int cause = 0; cause < IrqCount; cause++) begin
      write_ok(IrqEnable, 32'd1 << cause);
      @(negedge clk_i);
      apb_req_i.psel   = 1'b1;
      apb_req_i.pwrite = 1'b1;
      apb_req_i.paddr  = IrqStatus;
      apb_req_i.pwdata = 32'hFF;
      drive_cause(cause, 1'b1);
      @(negedge clk_i);
      apb_req_i.penable = 1'b1;
      drive_cause(cause, 1'b0);
      @(negedge clk_i);
      apb_req_i = '0;
      expect_read($sformatf("IRQ_STATUS set beats clear, cause %0d", cause), IrqStatus,
                  32'd1 << cause);
      check(irq_o, $sformatf("irq_o low for cause %0d", cause));
      write_ok(IrqStatus, 32'hFF);
      expect_read("IRQ_STATUS cleared", IrqStatus, 32'h0);
    end
    write_ok(IrqEnable, 32'h0);

    // first error since cleared
    @(negedge clk_i);
    err_valid_i = 1'b1;
    err_code_i  = 8'd1;
    err_addr_i  = 32'h0000_1000;
    @(negedge clk_i);
    err_code_i = 8'd2;
    err_addr_i = 32'h0000_2000;
    @(negedge clk_i);
    err_valid_i = 1'b0;
    expect_read("ERR_CODE", ErrCode, 32'd1);
    expect_read("ERR_ADDR", ErrAddr, 32'h0000_1000);
    write_ok(ErrCode, 32'h0);
    expect_read("ERR_CODE cleared", ErrCode, 32'd0);
    expect_read("ERR_ADDR cleared", ErrAddr, 32'd0);
    write_ok(ErrCode, 32'hFF);
    expect_read("ERR_CODE after a write of ones", ErrCode, 32'd0);

    // an error in the cycle of the clear is kept
    @(negedge clk_i);
    err_valid_i = 1'b1;
    err_code_i  = 8'd2;
    err_addr_i  = 32'h0000_3000;
    @(negedge clk_i);
    err_valid_i = 1'b0;
    @(negedge clk_i);
    apb_req_i.psel   = 1'b1;
    apb_req_i.pwrite = 1'b1;
    apb_req_i.paddr  = ErrCode;
    apb_req_i.pwdata = 32'h0;
    err_valid_i = 1'b1;
    err_code_i = 8'd1;
    err_addr_i = 32'h0000_4000;
    @(negedge clk_i);
    apb_req_i.penable = 1'b1;
    err_valid_i = 1'b0;
    @(negedge clk_i);
    apb_req_i = '0;
    expect_read("ERR_CODE caught in the clear", ErrCode, 32'd1);
    expect_read("ERR_ADDR caught in the clear", ErrAddr, 32'h0000_4000);

    // unmapped offsets
    expect_error(1'b0, 12'h03C);
    expect_error(1'b1, 12'h03C);
    expect_error(1'b0, 12'h048);
    expect_error(1'b0, 12'h04C);
    expect_error(1'b0, 12'h05C);
    expect_error(1'b1, 12'h06C);
    expect_error(1'b0, 12'h080);
    expect_error(1'b0, 12'h400);
    expect_error(1'b1, 12'hFFC);
    expect_read("ID after unmapped writes", Id, 32'h5246_4452);

    // reset in mid-traffic, then an access in the first cycle after it
    write_ok(Ctrl, 32'h1);
    write_ok(IrqEnable, 32'hFF);
    pulse_event(IrqScanDone);
    @(negedge clk_i);
    apb_req_i.psel   = 1'b1;
    apb_req_i.pwrite = 1'b1;
    apb_req_i.paddr  = SqTail;
    apb_req_i.pwdata = 32'h0000_0055;
    @(negedge clk_i);
    apb_req_i.penable = 1'b1;
    #2;
    rst_ni = 1'b0;
    #1;
    check(!apb_rsp_o.pready, "PREADY high after reset assertion");
    check(!irq_o, "irq_o high in reset");
    apb_req_i = '0;
    wait_cycles(3);
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    apb_req_i.psel    = 1'b1;
    apb_req_i.pwrite  = 1'b0;
    apb_req_i.paddr   = SqTail;
    @(posedge clk_i);
    #1;
    apb_req_i.penable = 1'b1;
    #1;
    check(apb_rsp_o.pready, "PREADY low in the first access after reset");
    check(apb_rsp_o.prdata == 32'h0 && !apb_rsp_o.pslverr,
          "SQ_TAIL not reset or mid-reset write landed");
    @(posedge clk_i);
    #1;
    apb_req_i = '0;
    check_reset_values();

    // a write in the first cycle after reset
    @(negedge clk_i);
    rst_ni = 1'b0;
    wait_cycles(2);
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    apb_req_i.psel    = 1'b1;
    apb_req_i.pwrite  = 1'b1;
    apb_req_i.paddr   = CqHead;
    apb_req_i.pwdata  = 32'h0000_0777;
    @(posedge clk_i);
    #1;
    apb_req_i.penable = 1'b1;
    #1;
    check(apb_rsp_o.pready && !apb_rsp_o.pslverr, "write in the first cycle after reset stalled");
    @(posedge clk_i);
    #1;
    apb_req_i = '0;
    expect_read("CQ_HEAD written right after reset", CqHead, 32'h0000_0777);

    $display("%0d checks, %0d errors", checks, errors);
    tb_unit_pkg::finish_test(errors);
  end

endmodule
