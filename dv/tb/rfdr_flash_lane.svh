class rfdr_page;
  logic [31:0] word[UnitBeats];
endclass

class rfdr_failed_program;
  block_t block;
  page_t page;
  rfdr_page data;
  longint unsigned reported;
endclass

class rfdr_flash_read;
  block_t block;
  page_t page;
  longint unsigned data_at;
  int unsigned beat;
  rfdr_page data;
  bit fail;
endclass

class rfdr_flash_lane;
  virtual rfdr_flash_if vif;
  int unsigned lane;
  rfdr_rand rng;

  // geometry and timing
  int unsigned blocks = RfdrDefaultCfg.BlocksPerLane;
  int unsigned pages_per_block = RfdrDefaultCfg.PagesPerBlock;
  int unsigned program_tail = ProgramCycles - UnitBeats;
  int unsigned read_array = ProgramCycles;
  int unsigned erase_cycles = 96000;

  // page image, kept across resets
  rfdr_page store[int unsigned];
  int last_page[int unsigned];
  longint unsigned programmed_at[int unsigned];
  longint unsigned launched_at[int unsigned];
  longint unsigned erased_at[int unsigned];
  longint unsigned erase_failed_at[int unsigned];

  // fault injection
  bit program_fails_at[int unsigned];
  bit erase_fails_at[int unsigned];
  bit read_fails_at[int unsigned];
  int unsigned program_fail_permille;
  int unsigned erase_fail_permille;
  int unsigned read_flip_permille;
  int unsigned read_flips[int unsigned][$];
  int tear_keep_bytes = -1;
  // a failed program keeps its data with a damaged body, so that its trailer still decodes
  bit fail_keeps_trailer;
  // the next fail_times programs whose trailer names fail_from_lsn or a later last LSN fail, so
  // that a test can aim at a stripe by its records rather than by its page
  lsn_t fail_from_lsn;
  int unsigned fail_times;
  rfdr_failed_program failed[$];

  // response timing away from the contract, off by default
  bit jitter;
  int unsigned read_gap_permille;
  int unsigned read_gap_max;
  int unsigned array_min;
  int unsigned array_max;
  int unsigned status_delay_max;
  int unsigned program_tail_min;
  int unsigned program_tail_max;
  int unsigned cmd_stall_pct;
  int unsigned wr_stall_permille;

  // channel state
  bit program_active;
  block_t program_block;
  page_t program_page;
  bit program_fail;
  int unsigned program_beats;
  rfdr_page program_data;
  longint unsigned program_sts_at;
  bit erase_active;
  block_t erase_block;
  bit erase_fail;
  longint unsigned erase_sts_at;
  rfdr_flash_read reads[$];
  fl_sts_t statuses[$];
  longint unsigned status_due[$];
  flash_req_t last_req;
  flash_rsp_t last_rsp;
  flash_rsp_t rsp;
  int unsigned edges_out_of_reset;

  // statistics
  longint unsigned programs;
  longint unsigned page_reads;
  longint unsigned erases;
  longint unsigned read_beats;
  longint unsigned first_read_cycle;
  longint unsigned last_read_cycle;
  longint unsigned tears;
  longint unsigned flips;
  longint unsigned read_gaps_short;
  longint unsigned read_gaps_long;
  longint unsigned read_runs;
  longint unsigned status_with_data;
  longint unsigned read_stalls;
  longint unsigned wr_stalls;

  function new(virtual rfdr_flash_if vif, int unsigned lane, longint unsigned seed);
    this.vif = vif;
    this.lane = lane;
    rng = new(seed, 16 + lane);
  endfunction

  function int unsigned key(block_t block, page_t page);
    return {16'(block), 8'd0, page};
  endfunction

  // backdoor

  function bit programmed(block_t block, page_t page);
    return store.exists(key(block, page));
  endfunction

  function logic [31:0] peek(block_t block, page_t page, int unsigned beat);
    if (!store.exists(key(block, page))) return 32'hFFFF_FFFF;
    return store[key(block, page)].word[beat];
  endfunction

  function void flip_stored_bit(block_t block, page_t page, int unsigned bit_index);
    if (!store.exists(key(block, page))) begin
      rfdr_log::error($sformatf("lane %0d: bit flip asked on erased page %0d/%0d", lane, block, page
                      ));
      return;
    end
    store[key(block, page)].word[bit_index/32][bit_index%32] ^= 1'b1;
  endfunction

  // what a failed read returns, the same on every read of the page
  static function logic [31:0] failed_word(int unsigned k, int unsigned beat);
    return {16'(k) ^ 16'hA5C3, 16'(beat) ^ 16'h3C5A};
  endfunction

  function rfdr_page random_page();
    rfdr_page page;
    page = new();
    foreach (page.word[i]) page.word[i] = rng.next();
    return page;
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

  // a reset or a power cut abandons the operations under way and tears them
  function void cut();
    if (program_active) begin
      int unsigned keep;
      rfdr_page torn;
      keep = (tear_keep_bytes < 0) ? rng.range(0, PageBytes) : tear_keep_bytes;
      if (keep > program_beats * 4) keep = program_beats * 4;
      torn = random_page();
      for (int unsigned i = 0; i < keep; i++)
      torn.word[i/4][8*(i%4)+:8] = program_data.word[i/4][8*(i%4)+:8];
      store[key(program_block, program_page)] = torn;
      programmed_at.delete(key(program_block, program_page));
      last_page[program_block] = program_page;
      tears++;
      rfdr_log::info($sformatf(
                     "lane %0d: program of %0d/%0d torn after %0d beats, %0d bytes kept",
                     lane,
                     program_block,
                     program_page,
                     program_beats,
                     keep
                     ));
    end
    if (erase_active) begin
      for (int unsigned p = 0; p < pages_per_block; p++)
      store[key(erase_block, page_t'(p))] = random_page();
      last_page[erase_block] = pages_per_block - 1;
      tears++;
      rfdr_log::info($sformatf("lane %0d: erase of block %0d left incomplete", lane, erase_block));
    end
    program_active = 1'b0;
    erase_active   = 1'b0;
    reads.delete();
    statuses.delete();
    status_due.delete();
    rsp = '0;
  endfunction

  function void step();
    flash_req_t req;
    flash_rsp_t seen;
    longint unsigned now;
    req  = vif.req;
    seen = rsp;
    now  = rfdr_log::now();

    if (vif.rst_ni && edges_out_of_reset < ResetSyncEdges) begin
      edges_out_of_reset++;
      if (req.cmd_valid || req.wr_valid || req.rd_ready || req.sts_ready)
        rfdr_log::error($sformatf(
                        "lane %0d: valid or ready output high at edge %0d after rst_ni rose, still in reset",
                        lane, edges_out_of_reset));
    end

    if (!vif.rst_ni) begin
      edges_out_of_reset = 0;
      if (req.cmd_valid || req.wr_valid || req.rd_ready || req.sts_ready)
        rfdr_log::error($sformatf("lane %0d: valid or ready output high in reset", lane));
      cut();
      last_req = req;
      last_rsp = rsp;
      return;
    end

    if (last_req.cmd_valid && !last_rsp.cmd_ready && (!req.cmd_valid || req.cmd != last_req.cmd))
      rfdr_log::error($sformatf("lane %0d: command dropped or changed while stalled", lane));
    if (last_req.wr_valid && !last_rsp.wr_ready && (!req.wr_valid || req.wr != last_req.wr))
      rfdr_log::error($sformatf("lane %0d: write beat dropped or changed while stalled", lane));
    if (program_active && program_beats > 0 && program_beats < UnitBeats && rsp.wr_ready && !req.wr_valid)
      rfdr_log::error($sformatf(
                      "lane %0d: wr_valid low after beat %0d of the unit for %0d/%0d",
                      lane,
                      program_beats,
                      program_block,
                      program_page
                      ));

    // transfers at this edge
    if (req.cmd_valid && rsp.cmd_ready) accept(req.cmd, now);
    if (req.wr_valid && rsp.wr_ready) take_beat(req.wr, now);
    if (rsp.rd_valid && req.rd_ready) finish_read_beat(now);
    if (rsp.sts_valid && req.sts_ready) begin
      void'(statuses.pop_front());
      void'(status_due.pop_front());
    end
    if (rsp.sts_valid && rsp.rd_valid) status_with_data++;
    if (rsp.rd_valid && !req.rd_ready) read_stalls++;

    // array timers, so that a status is seen at the edge it is due
    if (program_active && program_beats == UnitBeats && now + 1 >= program_sts_at) finish_program();
    if (erase_active && now + 1 >= erase_sts_at) finish_erase();

    // next outputs
    rsp.cmd_ready = req.cmd_valid && !(req.cmd_valid && rsp.cmd_ready) &&
        can_accept(req.cmd, now + 1) && !(jitter && rng.percent(cmd_stall_pct));
    rsp.wr_ready = program_active && program_beats < UnitBeats;
    if (rsp.wr_ready && jitter && rng.permille(wr_stall_permille)) begin
      rsp.wr_ready = 1'b0;
      wr_stalls++;
    end
    drive_read(req, now);
    rsp.sts_valid = statuses.size() > 0 && status_due[0] <= now + 1;
    if (rsp.sts_valid) rsp.sts = statuses[0];
    last_req = req;
    last_rsp = seen;
  endfunction

  function bit can_accept(fl_cmd_t cmd, longint unsigned edge_at);
    case (cmd.op)
      FlProgram: return !program_active && reads.size() == 0;
      FlRead:
      return !program_active && (reads.size() == 0 || (reads.size() == 1 && edge_at >= reads[0].data_at));
      FlErase: return !erase_active;
      default: return 1'b1;
    endcase
  endfunction

  function void accept(fl_cmd_t cmd, longint unsigned now);
    int unsigned k;
    k = key(cmd.block, cmd.page);
    if (cmd.block >= blocks || cmd.page >= pages_per_block) begin
      rfdr_log::error($sformatf(
                      "lane %0d: command %s to block %0d page %0d out of range",
                      lane,
                      cmd.op.name(),
                      cmd.block,
                      cmd.page
                      ));
    end
    case (cmd.op)
      FlProgram: begin
        if (store.exists(k)) begin
          rfdr_log::error(
              $sformatf(
              "lane %0d: page %0d/%0d programmed again before an erase", lane, cmd.block, cmd.page
              ));
        end else if (last_page.exists(cmd.block) && int'(cmd.page) <= last_page[cmd.block]) begin
          rfdr_log::error($sformatf(
                          "lane %0d: page %0d/%0d programmed after page %0d",
                          lane,
                          cmd.block,
                          cmd.page,
                          last_page[cmd.block]
                          ));
        end
        if (erase_active && erase_block == cmd.block)
          rfdr_log::error($sformatf("lane %0d: program to block %0d under erase", lane, cmd.block));
        program_active = 1'b1;
        program_block  = cmd.block;
        program_page   = cmd.page;
        program_beats  = 0;
        program_data   = new();
        program_fail   = program_fails_at.exists(k) || rng.permille(program_fail_permille);
        if (program_fail) rfdr_coverage::get().injected(rfdr_coverage::FaultProgram);
        programs++;
        launched_at[k] = now;
      end
      FlRead: begin
        rfdr_flash_read read;
        read = new();
        read.block = cmd.block;
        read.page = cmd.page;
        read.data_at = now + (jitter ? extreme(array_min, array_max) : read_array);
        if (reads.size() > 0 && read.data_at < reads[0].data_at + UnitBeats)
          read.data_at = reads[0].data_at + UnitBeats;
        read.data = new();
        read.fail = read_fails_at.exists(k);
        if (read.fail) rfdr_coverage::get().injected(rfdr_coverage::FaultLaneRead);
        foreach (read.data.word[i])
          read.data.word[i] = read.fail ? failed_word(k, i) : peek(cmd.block, cmd.page, i);
        if (read_flips.exists(k)) begin
          foreach (read_flips[k][i])
          read.data.word[read_flips[k][i]/32][read_flips[k][i]%32] ^= 1'b1;
        end
        if (rng.permille(read_flip_permille)) begin
          int unsigned bit_index;
          bit_index = rng.range(0, PageBytes * 8 - 1);
          read.data.word[bit_index/32][bit_index%32] ^= 1'b1;
          flips++;
        end
        reads.push_back(read);
        page_reads++;
        if (first_read_cycle == 0) first_read_cycle = now;
      end
      FlErase: begin
        if (program_active && program_block == cmd.block)
          rfdr_log::error($sformatf("lane %0d: erase of block %0d under program", lane, cmd.block));
        erase_active = 1'b1;
        erase_block  = cmd.block;
        erase_fail   = erase_fails_at.exists(cmd.block) || rng.permille(erase_fail_permille);
        if (erase_fail) rfdr_coverage::get().injected(rfdr_coverage::FaultErase);
        erase_sts_at = now + erase_cycles;
        erases++;
      end
      default: rfdr_log::error($sformatf("lane %0d: unknown command op %0d", lane, cmd.op));
    endcase
  endfunction

  function void take_beat(fl_beat_t beat, longint unsigned now);
    if (beat.last != (program_beats == UnitBeats - 1))
      rfdr_log::error($sformatf("lane %0d: wr.last %0d on beat %0d", lane, beat.last, program_beats
                      ));
    program_data.word[program_beats] = beat.data;
    if (program_beats == BodyBeats + 2 && fail_times > 0 && !program_fail &&
        !rfdr_lsn_before(beat.data, fail_from_lsn)) begin
      program_fail = 1'b1;
      fail_times--;
      rfdr_coverage::get().injected(rfdr_coverage::FaultProgram);
    end
    program_beats++;
    if (program_beats == UnitBeats)
      program_sts_at = now + (jitter ? extreme(program_tail_min, program_tail_max) : program_tail);
  endfunction

  function void finish_program();
    if (program_fail && fail_keeps_trailer) begin
      rfdr_page damaged;
      damaged = new();
      damaged.word = program_data.word;
      for (int unsigned i = 0; i < 8; i++) begin
        int unsigned beat;
        logic [31:0] flips;
        beat  = rng.range(0, BodyBeats - 1);
        flips = rng.next() | 32'h1;
        damaged.word[beat] ^= flips;
      end
      store[key(program_block, program_page)] = damaged;
    end else begin
      store[key(program_block, program_page)] = program_fail ? random_page() : program_data;
    end
    if (!program_fail) programmed_at[key(program_block, program_page)] = rfdr_log::now();
    if (program_fail) begin
      rfdr_failed_program failure;
      failure = new();
      failure.block = program_block;
      failure.page = program_page;
      failure.data = program_data;
      failure.reported = rfdr_log::now();
      failed.push_back(failure);
    end
    last_page[program_block] = program_page;
    push_status('{op: FlProgram, fail: program_fail}, 0);
    program_active = 1'b0;
  endfunction

  function void finish_erase();
    for (int unsigned p = 0; p < pages_per_block; p++) begin
      if (erase_fail) store[key(erase_block, page_t'(p))] = random_page();
      else store.delete(key(erase_block, page_t'(p)));
      programmed_at.delete(key(erase_block, page_t'(p)));
    end
    if (erase_fail) last_page[erase_block] = pages_per_block - 1;
    else last_page.delete(erase_block);
    if (!erase_fail) erased_at[erase_block] = rfdr_log::now();
    else erase_failed_at[erase_block] = rfdr_log::now();
    push_status('{op: FlErase, fail: erase_fail}, 0);
    erase_active = 1'b0;
  endfunction

  function void drive_read(flash_req_t req, longint unsigned now);
    if (rsp.rd_valid && !req.rd_ready) return;
    rsp.rd_valid = 1'b0;
    if (reads.size() == 0 || reads[0].data_at > now + 1) return;
    rsp.rd_valid = 1'b1;
    rsp.rd.data  = reads[0].data.word[reads[0].beat];
    rsp.rd.last  = (reads[0].beat == UnitBeats - 1);
  endfunction

  function void finish_read_beat(longint unsigned now);
    read_beats++;
    last_read_cycle = now;
    reads[0].beat++;
    if (reads[0].beat == UnitBeats) begin
      push_status('{op: FlRead, fail: reads[0].fail},
                  jitter ? extreme(0, status_delay_max) : 0);
      void'(reads.pop_front());
      if (jitter && reads.size() > 0 && reads[0].data_at <= now + 1) read_runs++;
    end else if (jitter && rng.permille(read_gap_permille)) begin
      int unsigned gap;
      gap = extreme(1, read_gap_max);
      reads[0].data_at = now + 1 + gap;
      if (gap == 1) read_gaps_short++;
      if (gap == read_gap_max) read_gaps_long++;
    end
  endfunction

  // half the draws at either end of the range, the rest spread over it
  function int unsigned extreme(int unsigned low, int unsigned high);
    case (rng.range(0, 3))
      0: return low;
      1: return high;
      default: return rng.range(low, high);
    endcase
  endfunction

  // statuses leave in order, a later one never ahead of a delayed one
  function void push_status(fl_sts_t sts, int unsigned delay);
    longint unsigned due;
    due = rfdr_log::now() + 1 + delay;
    if (status_due.size() > 0 && status_due[$] > due) due = status_due[$];
    statuses.push_back(sts);
    status_due.push_back(due);
  endfunction
endclass
