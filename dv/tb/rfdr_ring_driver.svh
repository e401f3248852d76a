class rfdr_ring_driver;
  virtual rfdr_sys_if sys;
  rfdr_apb_driver apb;
  rfdr_host_mem mem;
  rfdr_scoreboard sb;
  rfdr_cq_monitor cqmon;
  rfdr_rand rng;

  addr_t sq_base = 32'h1000_0000;
  addr_t cq_base = 32'h1100_0000;
  addr_t heap_base = 32'h2000_0000;
  addr_t heap_size = 32'h1000_0000;
  addr_t scan_base = 32'h9000_0000;
  int unsigned sq_log2 = 5;
  int unsigned cq_log2 = 5;
  bit use_irq;
  bit drain = 1'b1;
  bit hold_doorbell;
  int unsigned poll_interval = 24;
  int unsigned irq_timeout = 4000;

  bit up;
  logic [15:0] sq_tail;
  logic [15:0] sq_head;
  logic [15:0] cq_head;
  bit cq_phase;
  logic [15:0] next_tag;
  addr_t heap;
  int unsigned scans;
  std::semaphore sq_lock;

  function new(virtual rfdr_sys_if sys, rfdr_apb_driver apb, rfdr_host_mem mem, rfdr_scoreboard sb,
               rfdr_cq_monitor cqmon, longint unsigned seed);
    this.sys = sys;
    this.apb = apb;
    this.mem = mem;
    this.sb = sb;
    this.cqmon = cqmon;
    rng = new(seed, 2);
    sq_lock = new(1);
    heap = heap_base;
    next_tag = 16'(rng.next());
  endfunction

  function logic [15:0] sq_mask();
    return 16'((1 << sq_log2) - 1);
  endfunction

  function logic [15:0] cq_mask();
    return 16'((1 << cq_log2) - 1);
  endfunction

  // the block has just left reset: every index is zero again
  task init();
    mem.fill(cq_base, CplBytes << cq_log2, 8'h00);
    sq_tail  = 0;
    sq_head  = 0;
    cq_head  = 0;
    cq_phase = 1'b1;
    cqmon.start(cq_base, cq_log2);
    apb.write(RegSqBase, sq_base);
    apb.write(RegSqSize, sq_log2);
    apb.write(RegCqBase, cq_base);
    apb.write(RegCqSize, cq_log2);
    apb.write(RegIrqEnable, use_irq ? (32'h1 << IrqCompletion) : 32'h0);
    apb.write(RegCtrl, 32'h1 << CtrlEnable);
    up = 1'b1;
  endtask

  function void down();
    up = 1'b0;
    cqmon.stop();
  endfunction

  task ring();
    apb.write(RegSqTail, {16'd0, sq_tail});
  endtask

  task post(rfdr_cmd cmd);
    bytes_t raw;
    sq_lock.get(1);
    if (!up) begin
      sq_lock.put(1);
      return;
    end
    while (((sq_tail + 1) & sq_mask()) == sq_head) begin
      logic [31:0] head;
      apb.read(RegSqHead, head);
      sq_head = head[15:0];
      if (((sq_tail + 1) & sq_mask()) == sq_head) repeat (16) @(posedge sys.clk_i);
      if (!up) begin
        sq_lock.put(1);
        return;
      end
    end
    while (sb.outstanding.exists(next_tag)) next_tag++;
    cmd.desc.tag = next_tag++;
    for (int i = 0; i < DescBytes; i++) raw.push_back(cmd.desc[8*i+:8]);
    mem.write_bytes(sq_base + DescBytes * sq_tail, raw);
    sb.submitted(cmd);
    sq_tail = (sq_tail + 1) & sq_mask();
    if (!hold_doorbell) ring();
    sq_lock.put(1);
  endtask

  // completion ring

  function bit entry_ready();
    logic [31:0] word1;
    word1 = mem.read32(cq_base + CplBytes * cq_head + 4);
    return word1[31] == cq_phase;
  endfunction

  task drain_ring();
    int unsigned count;
    while (up && entry_ready()) begin
      cpl_t  cpl;
      addr_t entry;
      entry = cq_base + CplBytes * cq_head;
      {cpl.phase, cpl.rsvd, cpl.opcode, cpl.status, cpl.tag} = mem.read32(entry + 4);
      cpl.result = mem.read32(entry);
      cpl.w2 = mem.read32(entry + 8);
      cpl.w3 = mem.read32(entry + 12);
      cqmon.consumed(cq_head);
      cq_head = (cq_head + 1) & cq_mask();
      if (cq_head == 0) cq_phase = !cq_phase;
      sb.completed(cpl);
      count++;
    end
    if (count > 0 && up) apb.write(RegCqHead, {16'd0, cq_head});
  endtask

  task poll();
    forever begin
      if (use_irq) wait_irq();
      else repeat (poll_interval) @(posedge sys.clk_i);
      if (up && drain && sys.rst_ni) drain_ring();
    end
  endtask

  task wait_irq();
    int unsigned waited;
    waited = 0;
    while (!(up && sys.irq)) begin
      @(posedge sys.clk_i);
      waited++;
      if (waited >= irq_timeout) begin
        if (up && drain && entry_ready())
          rfdr_log::error("irq: completion in the ring but no interrupt");
        return;
      end
    end
    apb.write(RegIrqStatus, 32'h1 << IrqCompletion);
  endtask

  // host buffers

  function addr_t alloc(int unsigned bytes, int unsigned max_offset = 300);
    addr_t addr;
    addr = heap + rng.range(0, max_offset);
    if (addr + bytes >= heap_base + heap_size) addr = heap_base + rng.range(0, max_offset);
    heap = addr + bytes;
    return addr;
  endfunction

  // firmware calls

  task fdr_append(int unsigned stream, int unsigned rtype, int unsigned len, output rfdr_cmd cmd,
                  input int expect_status = -1, input addr_t addr = 0);
    cmd = new();
    cmd.desc = '0;
    cmd.desc.opcode = OpAppend;
    cmd.desc.ident = {4'(stream), 4'(rtype)};
    cmd.desc.w1 = {16'd0, 16'(len)};
    if (addr == 0) addr = alloc(len);
    cmd.desc.w2 = addr;
    for (int unsigned i = 0; i < len; i++) cmd.payload.push_back(8'(rng.next()));
    mem.write_bytes(addr, cmd.payload);
    cmd.expect_status = expect_status;
    post(cmd);
  endtask

  task fdr_barrier(bit durable, output rfdr_cmd cmd, input int expect_status = -1);
    cmd = new();
    cmd.desc = '0;
    cmd.desc.opcode = durable ? OpDurable : OpLazy;
    cmd.expect_status = expect_status;
    post(cmd);
  endtask

  task fdr_mode(int unsigned lanes, int unsigned segment_kib, int unsigned group_commit,
                int unsigned epoch, output rfdr_cmd cmd, input int expect_status = -1);
    cmd = new();
    cmd.desc = '0;
    cmd.desc.opcode = OpMode;
    cmd.desc.w1 = {16'(segment_kib), 13'd0, 3'(lanes)};
    cmd.desc.w2 = group_commit;
    cmd.desc.w3 = {16'd0, 16'(epoch)};
    cmd.expect_status = expect_status;
    post(cmd);
  endtask

  // each scan gets fresh output areas, so that a stale replay cannot pass for a new one
  task fdr_scan(bit from_position, output rfdr_cmd cmd, input int expect_status = -1,
                input block_t block = 0, input page_t page = 0, input epoch_t epoch = 0);
    addr_t dest;
    addr_t result;
    result = scan_base + scans * 32'h0100_0000;
    dest   = result + 32'h1000;
    scans++;
    mem.fill(result, ResultBytes + MaxGapEntries * GapEntryBytes, 8'hEE);
    cmd = new();
    cmd.desc = '0;
    cmd.desc.opcode = OpScan;
    cmd.desc.w1 = {31'd0, from_position};
    cmd.desc.w2 = dest;
    cmd.desc.w3 = result;
    cmd.desc.w5 = {8'd0, page, block};
    cmd.desc.w6 = {16'd0, epoch};
    cmd.expect_status = expect_status;
    cqmon.scan_writes.delete();
    post(cmd);
  endtask

  task wait_cmd(rfdr_cmd cmd, longint unsigned timeout = 2_000_000);
    longint unsigned start;
    start = rfdr_log::now();
    while (!cmd.done && up) begin
      @(posedge sys.clk_i);
      if (rfdr_log::now() - start > timeout) begin
        rfdr_log::error($sformatf("fw: %s not complete after %0d cycles", cmd.describe(), timeout));
        return;
      end
    end
  endtask

  task wait_all(longint unsigned timeout = 4_000_000);
    longint unsigned start;
    start = rfdr_log::now();
    while (sb.pending() != 0 && up) begin
      @(posedge sys.clk_i);
      if (rfdr_log::now() - start > timeout) begin
        sb.check_drained($sformatf("%0d cycles after the last command", timeout));
        return;
      end
    end
  endtask

  task wait_quiesced(longint unsigned timeout = 1_000_000);
    longint unsigned start;
    logic [31:0] status;
    start = rfdr_log::now();
    forever begin
      apb.read(RegStatus, status);
      if (status[StatusQuiesced]) return;
      if (rfdr_log::now() - start > timeout) begin
        rfdr_log::error($sformatf(
                        "fw: log not quiesced after %0d cycles (STATUS 0x%08x)", timeout, status));
        return;
      end
      repeat (64) @(posedge sys.clk_i);
    end
  endtask
endclass
