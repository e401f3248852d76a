typedef struct {
  addr_t low;
  addr_t high;
} rfdr_range_t;

// edges after rst_ni rises at which the block is still held by its reset synchronizer
localparam int unsigned ResetSyncEdges = 3;

class rfdr_mem_observer;
  // a write burst has been applied to memory (or refused with an error response)
  virtual function void written(logic [3:0] id, addr_t addr, int unsigned beats, logic [1:0] resp,
                                longint unsigned aw_cycle, longint unsigned cycle);
  endfunction

  virtual function void responded(logic [3:0] id, logic [1:0] resp, longint unsigned cycle);
  endfunction
endclass

class rfdr_axi_burst;
  axi_ax_t ax;
  longint unsigned due;
  longint unsigned accepted;
  int unsigned beat;
  bit started;
  // write side
  axi_w_t data[$];
  logic [1:0] resp;
  // issued before the block's last reset
  bit stale;
endclass

class rfdr_host_mem;
  virtual rfdr_axi_if vif;
  rfdr_rand rng;

  logic [63:0] words[int unsigned];

  // knobs
  int unsigned read_latency = 200;
  int unsigned read_jitter = 0;
  int unsigned write_latency = 6;
  int unsigned ar_stall_pct = 0;
  int unsigned r_gap_pct = 0;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned b_gap_pct = 0;
  int unsigned max_reads = 64;
  bit interleave = 0;
  rfdr_range_t read_errors[$];
  rfdr_range_t write_errors[$];
  // bursts answered with an error, whole
  rfdr_range_t failed_writes[$];
  rfdr_mem_observer observers[$];
  // the bus is not reset with the block: bursts issued before a reset finish after it
  bit keep_bursts;
  int unsigned quiet_cycles = 1024;

  // statistics
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned read_bursts;
  longint unsigned write_bursts;
  longint unsigned reordered;
  longint unsigned uninitialized_reads;
  longint unsigned read_error_beats;
  longint unsigned stray_beats;
  longint unsigned stray_responses;
  bit stray_seen;
  logic [3:0] first_stray_ids[$];
  longint unsigned stray_cycle;
  bit in_reset;
  longint unsigned released_at;
  int unsigned edges_out_of_reset;

  rfdr_axi_burst reads[$];
  rfdr_axi_burst current;
  rfdr_axi_burst writes[$];
  rfdr_axi_burst responses[$];
  axi_w_t wbeats[$];
  axi_req_t last_req;
  axi_rsp_t last_rsp;
  axi_rsp_t rsp;

  function new(virtual rfdr_axi_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed, 1);
  endfunction

  function void set_backpressure(int unsigned pct);
    ar_stall_pct = pct;
    r_gap_pct = pct;
    aw_stall_pct = pct;
    w_stall_pct = pct;
    b_gap_pct = pct;
  endfunction

  // backdoor

  function logic [7:0] read_byte(addr_t addr);
    logic [63:0] word;
    word = words.exists(addr >> 3) ? words[addr>>3] : 64'h0;
    return word[8*addr[2:0]+:8];
  endfunction

  function void write_byte(addr_t addr, logic [7:0] value);
    logic [63:0] word;
    word = words.exists(addr >> 3) ? words[addr>>3] : 64'h0;
    word[8*addr[2:0]+:8] = value;
    words[addr>>3] = word;
  endfunction

  function bytes_t read_bytes(addr_t addr, int unsigned count);
    bytes_t data;
    for (int unsigned i = 0; i < count; i++) data.push_back(read_byte(addr + i));
    return data;
  endfunction

  function void write_bytes(addr_t addr, const ref bytes_t data);
    foreach (data[i]) write_byte(addr + i, data[i]);
  endfunction

  function logic [31:0] read32(addr_t addr);
    return {read_byte(addr + 3), read_byte(addr + 2), read_byte(addr + 1), read_byte(addr)};
  endfunction

  function void write32(addr_t addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + i, value[8*i+:8]);
  endfunction

  function void fill(addr_t addr, int unsigned count, logic [7:0] value);
    for (int unsigned i = 0; i < count; i++) write_byte(addr + i, value);
  endfunction

  static function bit in_ranges(const ref rfdr_range_t ranges[$], input addr_t low,
                                input addr_t high);
    foreach (ranges[i]) begin
      if (low < ranges[i].high && ranges[i].low < high) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a read beat of this 8-byte aligned address answers with an error
  function bit read_beat_fails(addr_t beat_addr);
    return in_ranges(read_errors, beat_addr & ~addr_t'(7), (beat_addr & ~addr_t'(7)) + 8);
  endfunction

  // model

  task run();
    rsp = '0;
    last_req = '0;
    vif.rsp <= '0;
    forever begin
      @(posedge vif.clk_i);
      step();
      vif.rsp <= rsp;
    end
  endtask

  function void clear();
    reads.delete();
    writes.delete();
    responses.delete();
    wbeats.delete();
    current = null;
    rsp = '0;
  endfunction

  function void step();
    axi_req_t req;
    axi_rsp_t seen;
    longint unsigned now;
    req  = vif.req;
    seen = rsp;
    now  = rfdr_log::now();

    if (vif.rst_ni && edges_out_of_reset < ResetSyncEdges) begin
      edges_out_of_reset++;
      if (req.ar_valid || req.aw_valid || req.w_valid || req.r_ready || req.b_ready)
        rfdr_log::error($sformatf(
                        "axi: valid or ready output high at edge %0d after rst_ni rose, still in reset",
                        edges_out_of_reset));
    end

    if (!vif.rst_ni) begin
      edges_out_of_reset = 0;
      if (req.ar_valid || req.aw_valid || req.w_valid || req.r_ready || req.b_ready)
        rfdr_log::error("axi: valid or ready output high in reset");
      if (!keep_bursts) begin
        clear();
        last_req = req;
        last_rsp = rsp;
        return;
      end
      if (!in_reset) reset_bursts();
      in_reset = 1'b1;
    end else if (in_reset) begin
      in_reset = 1'b0;
      released_at = now;
    end
    if (keep_bursts && vif.rst_ni) check_quiet(req, now);

    if (vif.rst_ni) check_stable(req);

    // transfers at this edge
    if (req.ar_valid && rsp.ar_ready) accept_read(req.ar, now);
    if (rsp.r_valid && req.r_ready) begin
      if (current.stale) stray(current.ax.id, 1'b1);
      finish_read_beat();
    end
    if (req.aw_valid && rsp.aw_ready) accept_write(req.aw, now);
    if (req.w_valid && rsp.w_ready) wbeats.push_back(req.w);
    if (rsp.b_valid && req.b_ready) begin
      if (responses[0].stale) stray(responses[0].ax.id, 1'b0);
      finish_response(now);
    end
    match_writes(now);

    // next outputs
    rsp.ar_ready = (reads.size() < max_reads) && !rng.percent(ar_stall_pct);
    rsp.aw_ready = !rng.percent(aw_stall_pct);
    rsp.w_ready  = !rng.percent(w_stall_pct);
    if (!(rsp.r_valid && !req.r_ready)) drive_read(now);
    if (!(rsp.b_valid && !req.b_ready)) drive_response(now);
    last_req = req;
    last_rsp = seen;
  endfunction

  // write data of a burst cut short is dropped, and every other burst is marked as the past
  function void reset_bursts();
    writes.delete();
    wbeats.delete();
    foreach (reads[i]) reads[i].stale = 1'b1;
    foreach (responses[i]) responses[i].stale = 1'b1;
    stray_seen = 1'b0;
    first_stray_ids.delete();
  endfunction

  // the first stray handshakes after a reset; a read beat and a response in one cycle are both first
  function void stray(logic [3:0] id, bit read);
    if (read) stray_beats++;
    else stray_responses++;
    if (!stray_seen || rfdr_log::now() == stray_cycle) begin
      first_stray_ids.push_back(id);
      stray_cycle = rfdr_log::now();
    end
    stray_seen = 1'b1;
  endfunction

  // no address and both response readies high in the quiet time after a reset
  function void check_quiet(axi_req_t req, longint unsigned now);
    bit stale_left;
    if (released_at == 0 || now >= released_at + quiet_cycles) return;
    if (req.ar_valid || req.aw_valid)
      rfdr_log::error($sformatf("axi: address issued %0d cycles after the reset, within the quiet time",
                                now - released_at));
    if (now >= released_at + 4 && now + 4 < released_at + quiet_cycles && (!req.r_ready || !req.b_ready))
      rfdr_log::error($sformatf("axi: r_ready %0d b_ready %0d %0d cycles after the reset",
                                req.r_ready, req.b_ready, now - released_at));
    if (now + 1 == released_at + quiet_cycles) begin
      stale_left = 1'b0;
      foreach (reads[i]) if (reads[i].stale) stale_left = 1'b1;
      foreach (responses[i]) if (responses[i].stale) stale_left = 1'b1;
      if (stale_left) rfdr_log::error("axi model: a burst from before the reset outlasted the quiet time");
    end
  endfunction

  function void check_stable(axi_req_t req);
    if (last_req.ar_valid && !last_rsp.ar_ready && (!req.ar_valid || req.ar != last_req.ar))
      rfdr_log::error("axi: AR dropped or changed while stalled");
    if (last_req.aw_valid && !last_rsp.aw_ready && (!req.aw_valid || req.aw != last_req.aw))
      rfdr_log::error("axi: AW dropped or changed while stalled");
    if (last_req.w_valid && !last_rsp.w_ready && (!req.w_valid || req.w != last_req.w))
      rfdr_log::error("axi: W dropped or changed while stalled");
  endfunction

  function void check_ax(string channel, axi_ax_t ax);
    addr_t first;
    addr_t last;
    first = ax.addr & ~addr_t'(7);
    last  = first + (addr_t'(ax.len) + 1) * 8 - 1;
    if (ax.burst != 2'b01)
      rfdr_log::error($sformatf("axi: %s burst type %0d, not INCR", channel, ax.burst));
    if (ax.size != 3'd3) rfdr_log::error($sformatf("axi: %s size %0d, not 3", channel, ax.size));
    if (ax.len > 8'd31)
      rfdr_log::error($sformatf("axi: %s len %0d exceeds 32 beats", channel, ax.len));
    if (first[31:12] != last[31:12])
      rfdr_log::error($sformatf(
                      "axi: %s burst at 0x%08x len %0d crosses 4 KiB", channel, ax.addr, ax.len));
    if (ax.lock || ax.cache != 0 || ax.prot != 0 || ax.qos != 0)
      rfdr_log::error($sformatf("axi: %s lock, cache, prot or qos not zero", channel));
  endfunction

  function void accept_read(axi_ax_t ar, longint unsigned now);
    rfdr_axi_burst burst;
    check_ax("AR", ar);
    if (ar.id > AxiIdDescRead) rfdr_log::error($sformatf("axi: AR with id %0d", ar.id));
    if (ar.id < AxiIdDescRead) begin
      foreach (reads[i]) begin
        if (reads[i].ax.id == ar.id)
          rfdr_log::error($sformatf("axi: second payload burst on id %0d in flight", ar.id));
      end
    end
    burst = new();
    burst.ax = ar;
    burst.due = now + read_latency + rng.range(0, read_jitter);
    reads.push_back(burst);
    read_bursts++;
  endfunction

  function void finish_read_beat();
    read_beats++;
    current.beat++;
    if (current.beat > current.ax.len) begin
      foreach (reads[i]) begin
        if (reads[i] == current) begin
          if (i != 0) reordered++;
          reads.delete(i);
          break;
        end
      end
      current = null;
    end else if (interleave) begin
      current = null;
    end
  endfunction

  // the oldest burst of each id may go; with interleave a started burst may also continue
  function void drive_read(longint unsigned now);
    rfdr_axi_burst eligible[$];
    bit seen_id[16];
    addr_t beat_addr;
    rsp.r_valid = 1'b0;
    if (current == null) begin
      foreach (reads[i]) begin
        if (!seen_id[reads[i].ax.id]) begin
          seen_id[reads[i].ax.id] = 1'b1;
          if (reads[i].started || reads[i].due <= now + 1) eligible.push_back(reads[i]);
        end
      end
      if (eligible.size() == 0 || rng.percent(r_gap_pct)) return;
      current = eligible[rng.range(0, eligible.size()-1)];
      current.started = 1'b1;
    end else if (rng.percent(r_gap_pct)) begin
      return;
    end
    beat_addr = (current.ax.addr & ~addr_t'(7)) + current.beat * 8;
    rsp.r_valid = 1'b1;
    rsp.r.id = current.ax.id;
    rsp.r.last = (current.beat == current.ax.len);
    if (read_beat_fails(beat_addr)) begin
      rsp.r.resp = 2'b10;
      rsp.r.data = {rng.next(), rng.next()};
      rfdr_coverage::get().injected(rfdr_coverage::FaultHostRead);
      read_error_beats++;
    end else begin
      rsp.r.resp = 2'b00;
      if (words.exists(beat_addr >> 3)) begin
        rsp.r.data = words[beat_addr>>3];
      end else begin
        rsp.r.data = {~beat_addr, beat_addr};
        uninitialized_reads++;
      end
    end
  endfunction

  function void accept_write(axi_ax_t aw, longint unsigned now);
    rfdr_axi_burst burst;
    check_ax("AW", aw);
    if (aw.id != AxiIdCplWrite && aw.id != AxiIdScanWrite)
      rfdr_log::error($sformatf("axi: AW with id %0d", aw.id));
    burst = new();
    burst.ax = aw;
    burst.accepted = now;
    writes.push_back(burst);
    write_bursts++;
  endfunction

  // W beats follow AW order (AXI4 has no write interleaving); W may run ahead of AW
  function void match_writes(longint unsigned now);
    while (writes.size() > 0 && wbeats.size() > writes[0].ax.len) begin
      rfdr_axi_burst burst;
      addr_t first;
      bit failed;
      burst = writes.pop_front();
      first = burst.ax.addr & ~addr_t'(7);
      for (int unsigned i = 0; i <= burst.ax.len; i++) begin
        axi_w_t beat;
        beat = wbeats.pop_front();
        if (beat.last != (i == burst.ax.len))
          rfdr_log::error($sformatf(
                          "axi: WLAST %0d on beat %0d of a %0d-beat burst at 0x%08x",
                          beat.last,
                          i,
                          burst.ax.len + 1,
                          burst.ax.addr
                          ));
        burst.data.push_back(beat);
      end
      failed = in_ranges(write_errors, first, first + (addr_t'(burst.ax.len) + 1) * 8);
      if (!failed) begin
        foreach (burst.data[i]) begin
          logic [63:0] word;
          addr_t beat_addr;
          beat_addr = first + i * 8;
          word = words.exists(beat_addr >> 3) ? words[beat_addr>>3] : 64'h0;
          for (int b = 0; b < 8; b++) begin
            if (burst.data[i].strb[b]) word[8*b+:8] = burst.data[i].data[8*b+:8];
          end
          words[beat_addr>>3] = word;
        end
      end
      write_beats += burst.ax.len + 1;
      burst.resp = failed ? 2'b10 : 2'b00;
      if (failed) begin
        rfdr_coverage::get().injected(rfdr_coverage::FaultHostWrite);
        failed_writes.push_back('{low: first, high: first + (addr_t'(burst.ax.len) + 1) * 8});
      end
      burst.due  = now + write_latency;
      responses.push_back(burst);
      foreach (observers[i])
      observers[i].written(burst.ax.id, burst.ax.addr, burst.ax.len + 1, burst.resp, burst.accepted,
                           now);
    end
  endfunction

  function void drive_response(longint unsigned now);
    rsp.b_valid = 1'b0;
    if (responses.size() == 0 || responses[0].due > now + 1 || rng.percent(b_gap_pct)) return;
    rsp.b_valid = 1'b1;
    rsp.b.id = responses[0].ax.id;
    rsp.b.resp = responses[0].resp;
  endfunction

  function void finish_response(longint unsigned now);
    rfdr_axi_burst burst;
    burst = responses.pop_front();
    foreach (observers[i]) observers[i].responded(burst.ax.id, burst.resp, now);
  endfunction
endclass
