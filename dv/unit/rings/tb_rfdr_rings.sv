module tb_rfdr_rings;
  import rfdr_pkg::*;

  localparam int unsigned CqSizeLog2 = 3;
  localparam int unsigned CqSize = 1 << CqSizeLog2;
  localparam int unsigned Sources = 4;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned AnswerLimit = 16;
  localparam int unsigned PageBytes = 4096;
  localparam addr_t CqBase = 32'h5000_0200;
  localparam addr_t CqBaseMoved = 32'h5000_8000;

  logic                       clk_i;
  logic                       rst_ni;
  ring_cfg_t                  ring_cfg_i;
  ring_sts_t                  ring_sts_o;
  logic                       desc_rd_valid_o;
  logic                       desc_rd_ready_i;
  desc_rd_req_t               desc_rd_o;
  logic                       desc_beat_valid_i;
  logic                       desc_beat_ready_o;
  rd_beat_t                   desc_beat_i;
  logic                       desc_valid_o;
  logic                       desc_ready_i;
  desc_t                      desc_o;
  logic                       desc_append_o;
  logic                       desc_stop_o;
  logic                       append_held_o;
  logic         [Sources-1:0] cpl_valid;
  logic         [Sources-1:0] cpl_ready;
  cpl_req_t     [Sources-1:0] cpl;
  logic                       cq_cmd_valid_o;
  logic                       cq_cmd_ready_i;
  wr_cmd_t                    cq_cmd_o;
  logic                       cq_beat_valid_o;
  logic                       cq_beat_ready_i;
  wr_beat_t                   cq_beat_o;
  logic                       cq_rsp_valid_i;
  wr_rsp_t                    cq_rsp_i;
  logic                       cpl_written_o;
  logic                       desc_error_o;
  addr_t                      desc_error_addr_o;
  logic                       desc_idle_o;
  logic                       cpl_idle_o;

  // test state
  int                         errors;
  int unsigned                cycle;
  int unsigned                desc_total;
  int unsigned                cpl_per_source;
  int unsigned                desc_posted;
  int unsigned                desc_seen;
  desc_t                      posted            [     $];
  desc_t                      sq_mem            [     ];
  int unsigned                sq_tail;
  addr_t                      sq_base;
  int unsigned                sq_size_log2;
  int unsigned                sq_size;
  int unsigned                post_group;
  int unsigned                reads;
  int unsigned                page_ends;
  int unsigned                error_injected;
  int unsigned                error_reported;
  logic                       error_pending;
  addr_t                      error_addr;
  int unsigned                restart_at;
  int unsigned                desc_checks;
  int unsigned                cpl_idle_cycles;
  int unsigned                desc_idle_cycles;

  typedef struct {
    addr_t       addr;
    int unsigned count;
    int unsigned due;
    int          error_beat;
    desc_t       data[8];
    bit          stale;
    int unsigned held;
  } fetch_t;

  // Descriptors the rings hold for the sequencer in ring order, each from its last beat until it
  // is taken or a read error drops its batch. Batches in flight when one fails are dropped too,
  // up to the read of the failed batch again.
  desc_t              held                [      $];
  bit                 dropping;
  int                 taken_cycle;
  desc_t              taken;
  int unsigned        held_checks;
  int unsigned        held_appends;
  int unsigned        held_stopped;

  fetch_t             fetches             [      $];
  int unsigned        beat_index;
  int unsigned        fetch_rate;
  int unsigned        beat_rate;
  int unsigned        accept_rate;

  int unsigned        cpl_sent            [Sources];
  int unsigned        served_while_waiting[Sources] [Sources];
  cpl_req_t           accepted            [      $];
  int unsigned        writes_done;
  int unsigned        writes_expected;
  addr_t              cq_cmd_addrs        [      $];
  logic        [63:0] cq_first_beat;
  logic               cq_second;
  int unsigned        rsp_due             [      $];
  int unsigned        rsp_sent;
  int unsigned        rsp_taken;
  logic               rsp_hold;
  int unsigned        most_unanswered;
  int unsigned        written_pulses;
  cpl_t               cq_mem              [ CqSize];
  logic               cq_unread           [ CqSize];
  int unsigned        cq_head;
  logic               cq_head_phase;
  int unsigned        consumer_rate;
  int unsigned        consumed;
  addr_t              cq_base;
  int unsigned        lap_base;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  rfdr_rings u_dut (
      .seq_cpl_valid_i    (cpl_valid[0]),
      .seq_cpl_ready_o    (cpl_ready[0]),
      .seq_cpl_i          (cpl[0]),
      .framer_cpl_valid_i (cpl_valid[1]),
      .framer_cpl_ready_o (cpl_ready[1]),
      .framer_cpl_i       (cpl[1]),
      .barrier_cpl_valid_i(cpl_valid[2]),
      .barrier_cpl_ready_o(cpl_ready[2]),
      .barrier_cpl_i      (cpl[2]),
      .scan_cpl_valid_i   (cpl_valid[3]),
      .scan_cpl_ready_o   (cpl_ready[3]),
      .scan_cpl_i         (cpl[3]),
      .*
  );

  rfdr_rings_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_cfg_i     (ring_cfg_i),
      .cpl_valid_i    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_i          (cpl),
      .cq_cmd_valid_i (cq_cmd_valid_o),
      .cq_cmd_ready_i (cq_cmd_ready_i),
      .cq_cmd_i       (cq_cmd_o),
      .cq_beat_valid_i(cq_beat_valid_o),
      .cq_beat_ready_i(cq_beat_ready_i),
      .cq_beat_i      (cq_beat_o),
      .cq_rsp_valid_i (cq_rsp_valid_i),
      .cpl_idle_i     (cpl_idle_o)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  function automatic desc_t random_desc(input int unsigned number);
    desc_t value;
    value = desc_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    value.tag = 16'(number);
    if ($urandom_range(9, 0) != 0) value.opcode = 8'($urandom_range(4, 0));
    return value;
  endfunction

  function automatic bit host_append(input desc_t value);
    return value.opcode == OpAppend && value.ident[3:0] < RecCommit;
  endfunction

  function automatic bit mode_or_scan(input desc_t value);
    return value.opcode == OpMode || value.opcode == OpScan;
  endfunction

  // the rings keep only the descriptor words that a command reads and return zeros elsewhere
  function automatic desc_t kept_fields(input desc_t value);
    value.w4 = '0;
    value.w5[31:24] = '0;
    value.w6[31:16] = '0;
    value.w7 = '0;
    return value;
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // host software: posts descriptors, restarts the ring after a read error
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d (%0d of %0d descriptors, %0d of %0d writes)",
               cycle, desc_seen, desc_total, writes_done, writes_expected);
      $fatal(1);
    end
    if (rst_ni) begin
      if (desc_posted < desc_total && chance(
              40
          ) && ((sq_tail + 1) % sq_size) != int'(ring_sts_o.sq_head)) begin
        int unsigned group;
        group = (post_group > 1) ? $urandom_range(post_group, 1) : 1;
        for (int unsigned i = 0; i < group && desc_posted < desc_total
             && ((sq_tail + 1) % sq_size) != int'(ring_sts_o.sq_head); i++) begin
          sq_mem[sq_tail] = posted[desc_posted];
          desc_posted++;
          sq_tail = (sq_tail + 1) % sq_size;
        end
        ring_cfg_i.sq_tail <= 16'(sq_tail);
      end
      if (desc_error_o) begin
        error_reported++;
        if (!error_pending) fail("descriptor error without an injected fault");
        if (desc_error_addr_o != error_addr) begin
          fail($sformatf(
               "descriptor error address 0x%08x, expected 0x%08x", desc_error_addr_o, error_addr));
        end
        restart_at = cycle + $urandom_range(40, 5);
      end
      if (restart_at != 0 && cycle == restart_at) begin
        if (!ring_sts_o.sq_stopped) fail("submission ring not stopped after a read error");
        ring_cfg_i.enable <= 1'b0;
      end
      if (restart_at != 0 && cycle == restart_at + 3) begin
        if (!ring_sts_o.sq_stopped) fail("stop cleared by writing enable 0");
        ring_cfg_i.enable <= 1'b1;
        restart_at = 0;
        error_pending = 1'b0;
      end
    end
  end

  // fetch dma stand-in: in-order batches after a random latency, with read errors
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_rd_ready_i   <= 1'b0;
      desc_beat_valid_i <= 1'b0;
      beat_index = 0;
    end else begin
      if (desc_rd_valid_o && desc_rd_ready_i) begin
        fetch_t request;
        int unsigned index;
        longint unsigned first_byte;
        longint unsigned last_byte;
        request.addr = desc_rd_o.addr;
        request.count = int'(desc_rd_o.count);
        request.due = cycle + $urandom_range(40, 3);
        request.error_beat = -1;
        request.held = 0;
        request.stale = dropping;
        if (dropping && desc_rd_o.addr == error_addr) begin
          request.stale = 1'b0;
          dropping = 1'b0;
        end
        index = (desc_rd_o.addr - sq_base) / DescBytes;
        if (desc_rd_o.addr < sq_base || index + request.count > sq_size || desc_rd_o.count == 0
            || desc_rd_o.count > 8 || (desc_rd_o.addr - sq_base) % DescBytes != 0) begin
          fail($sformatf(
               "bad descriptor read addr 0x%08x count %0d", desc_rd_o.addr, desc_rd_o.count));
        end

        // one read is one burst, so its first and last byte share a page
        first_byte = longint'(desc_rd_o.addr);
        last_byte  = first_byte + longint'(desc_rd_o.count) * DescBytes - 1;
        if (first_byte / longint'(PageBytes) != last_byte / longint'(PageBytes)) begin
          fail($sformatf("descriptor read addr 0x%08x count %0d crosses a 4 KiB page",
                         desc_rd_o.addr, desc_rd_o.count));
        end
        if ((last_byte + 1) % longint'(PageBytes) == 0 && index + request.count < sq_size) begin
          page_ends++;
        end
        reads++;

        for (int i = 0; i < int'(desc_rd_o.count); i++) request.data[i] = sq_mem[(index+i)%sq_size];
        if (!error_pending && error_injected < 6 && chance(6)) begin
          request.error_beat = $urandom_range(desc_rd_o.count * 4 - 1, 0);
          error_pending = 1'b1;
          error_addr = desc_rd_o.addr;
          error_injected++;
        end
        fetches.push_back(request);
      end
      desc_rd_ready_i <= chance(fetch_rate);

      if (desc_beat_valid_i && desc_beat_ready_o) begin
        if (!fetches[0].stale && desc_beat_i.err) begin
          repeat (fetches[0].held) void'(held.pop_back());
          fetches[0].held = 0;
          fetches[0].stale = 1'b1;
          for (int i = 1; i < fetches.size(); i++) fetches[i].stale = 1'b1;
          dropping = 1'b1;
        end else if (!fetches[0].stale && beat_index % 4 == 3) begin
          held.push_back(kept_fields(fetches[0].data[beat_index/4]));
          fetches[0].held++;
        end
        beat_index++;
        if (beat_index == fetches[0].count * 4) begin
          void'(fetches.pop_front());
          beat_index = 0;
        end
      end
      if (!(desc_beat_valid_i && !desc_beat_ready_o)) begin
        if (fetches.size() != 0 && cycle >= fetches[0].due && chance(beat_rate)) begin
          logic [255:0] bits;
          bits = fetches[0].data[beat_index/4];
          desc_beat_valid_i <= 1'b1;
          // a beat with a read error carries zeros, as the fetch dma returns it
          desc_beat_i.err <= (int'(beat_index) == fetches[0].error_beat);
          desc_beat_i.data <= (int'(beat_index) == fetches[0].error_beat) ? '0 :
              bits[64*(beat_index%4)+:64];
          desc_beat_i.last <= (beat_index == fetches[0].count * 4 - 1);
        end else begin
          desc_beat_valid_i <= 1'b0;
          desc_beat_i       <= rd_beat_t'({$urandom, $urandom, $urandom});
        end
      end
    end
  end

  // sequencer stand-in: descriptors must come in ring order, each exactly once
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_ready_i <= 1'b0;
    end else begin
      if (desc_valid_o && desc_ready_i) begin
        if (held.size() == 0 || held[0].tag != desc_o.tag) begin
          fail($sformatf("descriptor %0d taken that the model does not hold", desc_o.tag));
        end else begin
          taken = held.pop_front();
          taken_cycle = cycle;
        end
        if (desc_seen >= desc_total) begin
          fail("more descriptors than posted");
        end else if (desc_o !== kept_fields(posted[desc_seen])) begin
          fail($sformatf(
               "descriptor %0d wrong: tag %0d, expected tag %0d",
               desc_seen,
               desc_o.tag,
               posted[desc_seen].tag
               ));
        end
        desc_seen++;
      end
      desc_ready_i <= chance(accept_rate);
    end
  end

  // completion sources hold valid and payload until ready
  for (genvar source = 0; source < Sources; source++) begin : g_source
    always @(posedge clk_i) begin
      if (!rst_ni) begin
        cpl_valid[source] <= 1'b0;
      end else begin
        if (cpl_valid[source] && cpl_ready[source]) begin
          accepted.push_back(cpl[source]);
          cpl_valid[source] <= 1'b0;
        end
        if (!(cpl_valid[source] && !cpl_ready[source]) && cpl_sent[source] < cpl_per_source
            && chance(
                source == 1 ? 70 : 25
            )) begin
          cpl_req_t value;
          value = cpl_req_t'({$urandom, $urandom, $urandom, $urandom});
          value.result = {8'(source), 24'(cpl_sent[source])};
          cpl[source] <= value;
          cpl_valid[source] <= 1'b1;
          cpl_sent[source]++;
        end
      end
    end
  end

  // round robin: no source is served twice while another waits
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int waiting = 0; waiting < Sources; waiting++) begin
        for (int other = 0; other < Sources; other++) begin
          if (!cpl_valid[waiting] || cpl_ready[waiting]) begin
            served_while_waiting[waiting][other] = 0;
          end else if (other != waiting && cpl_valid[other] && cpl_ready[other]) begin
            served_while_waiting[waiting][other]++;
            if (served_while_waiting[waiting][other] > 1) begin
              fail($sformatf("source %0d served twice while source %0d waited", other, waiting));
            end
          end
        end
      end
    end
  end

  // replay dma stand-in: command, two beats, then a response after a delay
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cq_cmd_ready_i  <= 1'b0;
      cq_beat_ready_i <= 1'b0;
      cq_rsp_valid_i  <= 1'b0;
      cq_second = 1'b0;
    end else begin
      if (cq_rsp_valid_i) rsp_taken++;
      if (cq_cmd_valid_o && cq_cmd_ready_i) begin
        if (cq_cmd_o.bytes != 17'd16) fail("completion write is not 16 bytes");
        cq_cmd_addrs.push_back(cq_cmd_o.addr);
      end
      if (cq_beat_valid_o && cq_beat_ready_i) begin
        if (cq_cmd_addrs.size() == 0) fail("completion beat before its command");
        if (!cq_second) begin
          if (cq_beat_o.last) fail("last on the first completion beat");
          cq_first_beat = cq_beat_o.data;
          cq_second = 1'b1;
        end else begin
          cpl_t entry;
          cpl_t expected;
          int unsigned slot;
          addr_t addr;
          if (!cq_beat_o.last) fail("no last on the second completion beat");
          entry = cpl_t'({cq_beat_o.data, cq_first_beat});
          addr  = cq_cmd_addrs.pop_front();
          slot  = (writes_done - lap_base) % CqSize;
          if (addr != cq_base + slot * CplBytes) begin
            fail($sformatf(
                 "completion %0d written at 0x%08x, expected 0x%08x",
                 writes_done,
                 addr,
                 cq_base + slot * CplBytes
                 ));
          end
          if (accepted.size() == 0) begin
            fail("completion written that no source gave");
          end else begin
            cpl_req_t source_cpl;
            source_cpl = accepted.pop_front();
            expected = '0;
            expected.result = source_cpl.result;
            expected.tag = source_cpl.tag;
            expected.status = source_cpl.status;
            expected.opcode = source_cpl.opcode;
            expected.w2 = source_cpl.w2;
            expected.w3 = source_cpl.w3;
            expected.phase = (((writes_done - lap_base) / CqSize) % 2) == 0;
            if (entry !== expected) begin
              fail($sformatf("completion %0d is %h, expected %h", writes_done, entry, expected));
            end
          end
          if (cq_unread[slot]) fail($sformatf("completion slot %0d overwritten unread", slot));
          cq_mem[slot] = entry;
          cq_unread[slot] = 1'b1;
          writes_done++;
          cq_second = 1'b0;
          rsp_due.push_back(cycle + $urandom_range(30, 2));
        end
      end
      cq_cmd_ready_i  <= chance(60);
      cq_beat_ready_i <= chance(70);
      cq_rsp_valid_i  <= 1'b0;
      if (!rsp_hold && rsp_due.size() != 0 && cycle >= rsp_due[0]) begin
        void'(rsp_due.pop_front());
        cq_rsp_valid_i <= 1'b1;
        cq_rsp_i.err   <= chance(10);
        rsp_sent++;
      end
      if (cpl_written_o) written_pulses++;
    end
  end

  // idle flags against what the stand-ins hold: a completion counts from its offer to the edge
  // that takes its write response, a descriptor from the read request to its hand-over
  always @(negedge clk_i) begin
    if (rst_ni) begin
      desc_checks++;
      if (cpl_idle_o != ((cpl_valid == '0) && (accepted.size() == 0) && (rsp_taken == writes_done)))
      begin
        fail($sformatf("completion idle %b with %0d offered, %0d taken and not written, %0d unanswered",
                       cpl_idle_o, $countones(cpl_valid), accepted.size(), writes_done - rsp_taken));
      end
      if (desc_idle_o != !(desc_rd_valid_o || (fetches.size() != 0) || desc_valid_o)) begin
        fail($sformatf("descriptor idle %b with request %b, %0d reads out, output valid %b",
                       desc_idle_o, desc_rd_valid_o, fetches.size(), desc_valid_o));
      end
      if (writes_done - rsp_taken > most_unanswered) most_unanswered = writes_done - rsp_taken;
      if (writes_done - rsp_taken > AnswerLimit) begin
        fail($sformatf("%0d completions written and not answered", writes_done - rsp_taken));
      end
      if (cpl_idle_o) cpl_idle_cycles++;
      if (desc_idle_o) desc_idle_cycles++;
    end
  end

  // The flag to the sequencer says that an append comes before any mode or scan command among
  // the descriptors held, as they stood after the last edge, with one taken at that edge still
  // counted. The kinds of the descriptor offered are given with it.
  always @(negedge clk_i) begin
    if (rst_ni) begin
      bit expected;
      bit decided;
      bit behind;
      desc_t order[$];
      order = held;
      if (taken_cycle == int'(cycle) - 1) order.push_front(taken);
      expected = 1'b0;
      decided  = 1'b0;
      behind   = 1'b0;
      foreach (order[i]) begin
        if (decided && host_append(order[i])) behind = 1'b1;
        if (!decided && mode_or_scan(order[i])) decided = 1'b1;
        if (!decided && host_append(order[i])) begin
          expected = 1'b1;
          decided  = 1'b1;
        end
      end
      held_checks++;
      if (expected) held_appends++;
      if (!expected && behind) held_stopped++;
      if (append_held_o !== expected) begin
        fail($sformatf("append flag %b with %0d descriptors held, expected %b", append_held_o,
                       order.size(), expected));
      end
      if (desc_valid_o && (desc_append_o !== host_append(desc_o) ||
                           desc_stop_o !== mode_or_scan(desc_o))) begin
        fail($sformatf("kinds %b%b given with descriptor %0d of opcode %0d", desc_append_o,
                       desc_stop_o, desc_o.tag, desc_o.opcode));
      end
    end
  end

  // completion consumer: reads an entry once its phase says it is new
  always @(posedge clk_i) begin
    if (rst_ni && chance(consumer_rate)) begin
      if (cq_unread[cq_head] && cq_mem[cq_head].phase == cq_head_phase) begin
        cq_unread[cq_head] = 1'b0;
        cq_head = (cq_head + 1) % CqSize;
        if (cq_head == 0) cq_head_phase = !cq_head_phase;
        ring_cfg_i.cq_head <= 16'(cq_head);
        consumed++;
      end
    end
  end

  initial begin
    errors = 0;
    cycle = 0;
    desc_total = 400;
    sq_base = 32'h4000_1000;
    sq_size_log2 = 4;
    post_group = 1;
    void'($value$plusargs("sq_base=%h", sq_base));
    void'($value$plusargs("sq_size_log2=%d", sq_size_log2));
    void'($value$plusargs("post_group=%d", post_group));
    sq_size = 1 << sq_size_log2;
    sq_mem = new[sq_size];
    reads = 0;
    page_ends = 0;
    cpl_per_source = 80;
    desc_posted = 0;
    desc_seen = 0;
    sq_tail = 0;
    error_injected = 0;
    error_reported = 0;
    error_pending = 1'b0;
    dropping = 1'b0;
    taken_cycle = -2;
    held_checks = 0;
    held_appends = 0;
    held_stopped = 0;
    restart_at = 0;
    desc_checks = 0;
    cpl_idle_cycles = 0;
    desc_idle_cycles = 0;
    writes_done = 0;
    rsp_sent = 0;
    rsp_taken = 0;
    rsp_hold = 1'b0;
    most_unanswered = 0;
    written_pulses = 0;
    consumed = 0;
    cq_head = 0;
    cq_head_phase = 1'b1;
    lap_base = 0;
    cq_base = CqBase;
    fetch_rate = 70;
    beat_rate = 80;
    accept_rate = 50;
    consumer_rate = 30;
    for (int i = 0; i < Sources; i++) begin
      cpl_sent[i] = 0;
      for (int j = 0; j < Sources; j++) served_while_waiting[i][j] = 0;
    end
    for (int i = 0; i < CqSize; i++) cq_unread[i] = 1'b0;
    for (int i = 0; i < int'(desc_total); i++) posted.push_back(random_desc(i));
    writes_expected = Sources * cpl_per_source;

    ring_cfg_i = '0;
    cq_rsp_i = '0;
    desc_beat_i = '0;
    for (int i = 0; i < Sources; i++) cpl[i] = '0;

    // nothing is accepted in reset
    rst_ni = 1'b0;
    cpl_valid = '1;
    repeat (3) @(negedge clk_i);
    if (desc_beat_ready_o || desc_rd_valid_o || desc_valid_o || cpl_ready != '0 || cq_cmd_valid_o
        || cq_beat_valid_o || cpl_written_o || desc_error_o) begin
      fail("valid or ready output high in reset");
    end
    cpl_valid = '0;
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    ring_cfg_i.sq_base = sq_base;
    ring_cfg_i.sq_size_log2 = 5'(sq_size_log2);
    ring_cfg_i.sq_restart = 1'b1;
    ring_cfg_i.cq_base = CqBase;
    ring_cfg_i.cq_size_log2 = 5'(CqSizeLog2);
    ring_cfg_i.cq_restart = 1'b1;
    ring_cfg_i.enable = 1'b1;
    @(posedge clk_i);
    #1;
    ring_cfg_i.sq_restart = 1'b0;
    ring_cfg_i.cq_restart = 1'b0;

    // traffic with slow and fast consumers in turn
    while (desc_seen < desc_total || writes_done < writes_expected || rsp_sent < writes_done) begin
      repeat (500) @(negedge clk_i);
      consumer_rate = chance(50) ? 5 : 90;
      accept_rate   = chance(50) ? 10 : 100;
    end
    repeat (50) @(negedge clk_i);

    if (ring_sts_o.sq_head != 16'(sq_tail)) fail("SQ_HEAD does not reach the tail");
    if (ring_sts_o.cq_tail != 16'(writes_done % CqSize)) fail("CQ_TAIL wrong at the end");
    if (error_reported != error_injected) begin
      fail($sformatf("%0d read errors injected, %0d reported", error_injected, error_reported));
    end
    if (written_pulses != rsp_sent) begin
      fail($sformatf("%0d write responses, %0d written pulses", rsp_sent, written_pulses));
    end

    // moving the completion ring starts a new first lap at slot 0
    consumer_rate = 100;
    repeat (50) @(negedge clk_i);
    if (!cpl_idle_o) fail("completion ring busy where the test moves it");
    ring_cfg_i.cq_base = CqBaseMoved;
    ring_cfg_i.cq_restart = 1'b1;
    ring_cfg_i.cq_head = '0;
    cq_base = CqBaseMoved;
    lap_base = writes_done;
    cq_head = 0;
    cq_head_phase = 1'b1;
    for (int i = 0; i < CqSize; i++) cq_unread[i] = 1'b0;
    @(negedge clk_i);
    ring_cfg_i.cq_restart = 1'b0;
    if (ring_sts_o.cq_tail != '0) fail("CQ_TAIL not back to zero after the ring moved");
    cpl_per_source += 5;
    writes_expected += Sources * 5;
    while (writes_done < writes_expected || rsp_sent < writes_done) @(negedge clk_i);
    repeat (50) @(negedge clk_i);

    // with the write responses held back the rings stop at the limit of entries awaiting one
    rsp_hold = 1'b1;
    consumer_rate = 100;
    cpl_per_source += 6;
    writes_expected += Sources * 6;
    repeat (400) @(negedge clk_i);
    if (writes_done >= writes_expected) fail("every completion written with the responses held");
    if (cpl_idle_o) fail("completion side idle with the responses held");
    rsp_hold = 1'b0;
    while (writes_done < writes_expected || rsp_sent < writes_done) @(negedge clk_i);
    repeat (50) @(negedge clk_i);

    $display("%0d descriptors, %0d completions, %0d read errors, %0d consumed", desc_seen,
             writes_done, error_injected, consumed);
    $display("%0d descriptor reads, %0d of them end at a page end inside the ring", reads,
             page_ends);
    $display("idle flags checked in %0d cycles, completion side idle in %0d, descriptor side in %0d",
             desc_checks, cpl_idle_cycles, desc_idle_cycles);
    $display("at most %0d completions written and awaiting a response", most_unanswered);
    $display("append flag checked in %0d cycles, high in %0d, low with appends behind a %s in %0d",
             held_checks, held_appends, "mode or scan command", held_stopped);
    if (held_appends == 0 || held_stopped == 0) fail("the append flag kept one value");
    if (cpl_idle_cycles == 0 || cpl_idle_cycles == desc_checks || desc_idle_cycles == 0
        || desc_idle_cycles == desc_checks) begin
      fail("an idle flag kept one value through the whole run");
    end
    if (error_injected == 0) fail("no read error was injected");
    if (sq_base / PageBytes != (sq_base + sq_size * DescBytes - 1) / PageBytes
        && page_ends == 0) begin
      fail("the ring spans a page end but no read ended there");
    end
    tb_unit_pkg::finish_test(errors);
  end

endmodule
