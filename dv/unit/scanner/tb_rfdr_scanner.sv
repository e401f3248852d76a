module tb_rfdr_scanner;
  import rfdr_pkg::*;
  import rfdr_ref_pkg::*;

  localparam rfdr_cfg_t Cfg = RfdrDefaultCfg;
  localparam int unsigned LogBlocks = Cfg.BlocksPerLane - Cfg.SpareBlocks;
  localparam int unsigned Pages = Cfg.PagesPerBlock;
  localparam int unsigned ArrayCycles = 1966;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam addr_t Dest = 32'h9000_0000;
  localparam addr_t ResultAddr = 32'h8800_0000;
  localparam int unsigned SpareBase = LogBlocks;
  localparam int unsigned Capacity4 = 4 * UnitBodyBytes;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  // dut ports
  logic scan_valid;
  logic scan_ready;
  scan_cmd_t scan_cmd;
  ckpt_t ckpt;
  logic [MaxLanes-1:0][Cfg.SpareBlocks-1:0] spare_used;
  logic [MaxLanes-1:0] rd_cmd_valid;
  logic [MaxLanes-1:0] rd_cmd_ready;
  read_cmd_t [MaxLanes-1:0] rd_cmd;
  logic [MaxLanes-1:0] rd_valid;
  logic [MaxLanes-1:0] rd_ready;
  fl_beat_t [MaxLanes-1:0] rd;
  logic [MaxLanes-1:0] rd_sts_valid;
  read_sts_t [MaxLanes-1:0] rd_sts;
  logic stg_valid;
  logic stg_ready;
  stg_req_t stg;
  logic stg_rvalid;
  logic [255:0] stg_rdata;
  logic other_valid;
  logic other_ready;
  stg_req_t other;
  logic other_rvalid;
  logic [255:0] other_rdata;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  wr_cmd_t wr_cmd;
  logic wr_beat_valid;
  logic wr_beat_ready;
  wr_beat_t wr_beat;
  logic wr_rsp_valid;
  wr_rsp_t wr_rsp;
  logic cpl_valid;
  logic cpl_ready;
  cpl_req_t cpl;
  logic idle;

  // environment knobs
  int unsigned other_pct;
  int unsigned wr_ready_pct;
  int unsigned rsp_latency_min;
  int unsigned rsp_latency_max;
  bit wr_err_inject;
  bit wr_err_late;
  int unsigned late_errors;

  // the media and the model that predicts the scan
  rfdr_ref_geometry geometry;
  rfdr_ref_image image;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  rfdr_scanner #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .scan_valid_i      (scan_valid),
      .scan_ready_o      (scan_ready),
      .scan_i            (scan_cmd),
      .ckpt_i            (ckpt),
      .spare_used_i      (spare_used),
      .rd_cmd_valid_o    (rd_cmd_valid),
      .rd_cmd_ready_i    (rd_cmd_ready),
      .rd_cmd_o          (rd_cmd),
      .rd_valid_i        (rd_valid),
      .rd_ready_o        (rd_ready),
      .rd_i              (rd),
      .rd_sts_valid_i    (rd_sts_valid),
      .rd_sts_i          (rd_sts),
      .stg_valid_o       (stg_valid),
      .stg_ready_i       (stg_ready),
      .stg_o             (stg),
      .stg_rvalid_i      (stg_rvalid),
      .stg_rdata_i       (stg_rdata),
      .wr_cmd_valid_o    (wr_cmd_valid),
      .wr_cmd_ready_i    (wr_cmd_ready),
      .wr_cmd_o          (wr_cmd),
      .wr_beat_valid_o   (wr_beat_valid),
      .wr_beat_ready_i   (wr_beat_ready),
      .wr_beat_o         (wr_beat),
      .wr_rsp_valid_i    (wr_rsp_valid),
      .wr_rsp_i          (wr_rsp),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_o             (cpl),
      .idle_o            (idle)
  );

  // the staging ring, with reads on the writer port competing for it
  rfdr_staging #(
      .Cfg(Cfg)
  ) u_staging (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .framer_valid_i (1'b0),
      .framer_ready_o (),
      .framer_i       ('0),
      .writer_valid_i (other_valid),
      .writer_ready_o (other_ready),
      .writer_i       (other),
      .writer_rvalid_o(other_rvalid),
      .writer_rdata_o (other_rdata),
      .scan_valid_i   (stg_valid),
      .scan_ready_o   (stg_ready),
      .scan_i         (stg),
      .scan_rvalid_o  (stg_rvalid),
      .scan_rdata_o   (stg_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_valid <= 1'b0;
      other <= '0;
    end else if (!other_valid || other_ready) begin
      other_valid <= ($urandom_range(0, 99) < other_pct);
      other.we <= 1'b0;
      other.line <= 16'($urandom_range(0, 2047));
    end
  end

  // the loaded bad-block table, in entry order, and the spares that it holds
  typedef struct {
    int unsigned logical;
    int unsigned first_page;
    int unsigned spare;
  } bbt_entry_model_t;

  bbt_entry_model_t bbt[MaxLanes][$];

  function automatic void load_entry(int lane, int logical, int first_page, int spare);
    bbt[lane].push_back('{logical, first_page, spare});
    spare_used[lane][spare-SpareBase] = 1'b1;
  endfunction

  // a logical read goes where the table's highest matching entry points
  function automatic int unsigned mapped_block(int lane, read_cmd_t cmd);
    int unsigned where;
    where = cmd.block;
    if (!cmd.physical) begin
      foreach (bbt[lane][i]) begin
        if ((bbt[lane][i].logical == cmd.block) && (cmd.page >= bbt[lane][i].first_page))
          where = bbt[lane][i].spare;
      end
    end
    return where;
  endfunction

  // the reference scanner, given the loaded table
  function automatic rfdr_ref_scanner table_model();
    rfdr_ref_scanner model;
    model = new(geometry, image);
    for (int l = 0; l < MaxLanes; l++) begin
      foreach (bbt[l][i]) begin
        model.add_remap(l, bbt[l][i].logical, bbt[l][i].first_page, bbt[l][i].spare);
      end
    end
    return model;
  endfunction

  // Lane engine stand-in, with the read timing of the flash channel. Data starts one array time
  // after the command, and the next read is taken once the previous one is sending (cache read),
  // so its array time runs under that data-out.
  bit fail_page[longint unsigned];

  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane_model
    read_cmd_t reads[$];
    longint unsigned data_at[$];
    bit loaded;
    int out_beat;
    ref_bytes_t out_data;
    int unsigned out_crc;
    bit out_fail;
    longint unsigned page_reads;
    longint unsigned last_beat;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads.delete();
        data_at.delete();
        loaded   = 0;
        out_beat = 0;
        page_reads = 0;
        last_beat = 0;
        rd_cmd_ready[l] <= 1'b0;
        rd_valid[l] <= 1'b0;
        rd[l] <= '0;
        rd_sts_valid[l] <= 1'b0;
        rd_sts[l] <= '0;
      end else begin
        rd_sts_valid[l] <= 1'b0;

        // transfers at this edge
        if (rd_valid[l] && rd_ready[l]) begin
          out_beat++;
          last_beat = cycle;
          if (out_beat == UnitBeats) begin
            rd_sts_valid[l] <= 1'b1;
            rd_sts[l].fail <= out_fail;
            rd_sts[l].body_crc <= out_crc;
            void'(reads.pop_front());
            void'(data_at.pop_front());
            loaded = 0;
          end
        end
        if (rd_cmd_valid[l] && rd_cmd_ready[l]) begin
          longint unsigned at;
          at = cycle + ArrayCycles;
          if ((data_at.size() != 0) && (at < data_at[0] + UnitBeats)) at = data_at[0] + UnitBeats;
          reads.push_back(rd_cmd[l]);
          data_at.push_back(at);
          page_reads++;
        end

        // page into the data register once its array time is over
        if (!loaded && (reads.size() != 0) && (cycle + 1 >= data_at[0])) begin
          ref_bytes_t body;
          int unsigned where;
          body.delete();
          where = mapped_block(l, reads[0]);
          out_data = image.read_page(l, where, reads[0].page);
          for (int i = 0; i < UnitBodyBytes; i++) body.push_back(out_data[i]);
          out_crc  = rfdr_ref_crc::compute(body);
          out_fail = fail_page.exists(rfdr_ref_image::key(l, where, reads[0].page));
          loaded   = 1;
          out_beat = 0;
        end

        // next outputs
        if (!rd_valid[l] || rd_ready[l]) begin
          rd_valid[l] <= loaded;
          if (loaded) begin
            rd[l].data <= {
              out_data[4*out_beat+3],
              out_data[4*out_beat+2],
              out_data[4*out_beat+1],
              out_data[4*out_beat]
            };
            rd[l].last <= (out_beat == UnitBeats - 1);
          end
        end
        rd_cmd_ready[l] <= (reads.size() == 0) || ((reads.size() == 1) && (cycle + 1 >= data_at[0]));
      end
    end
  end

  // cycles in which lane 0 has a page ready and a line free but its slot is still in use
  longint unsigned held_cycles;

  always @(posedge clk) begin
    if (u_dut.g_lane[0].g_used.u_lane.beat_valid && !u_dut.g_lane[0].g_used.u_lane.beat_ready &&
        !u_dut.g_lane[0].g_used.u_lane.pend_valid_q &&
        (u_dut.g_lane[0].g_used.u_lane.tag_beat_q != u_dut.g_lane[0].g_used.u_lane.tag_wr_q) &&
        !u_dut.g_lane[0].g_used.u_lane.beat_undecided && !u_dut.g_lane[0].g_used.u_lane.beat_drop)
      held_cycles++;
  end

  // write sink and host memory
  byte unsigned host_mem[longint unsigned];
  longint unsigned wq_addr[$];
  int wq_beats[$];
  int beat_index;
  longint unsigned rsp_due[$];
  longint unsigned rsp_addr[$];
  bit replay_ended;
  int protocol_errors;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_addr.delete();
      wq_beats.delete();
      rsp_due.delete();
      rsp_addr.delete();
      replay_ended = 0;
      beat_index = 0;
      wr_cmd_ready <= 1'b0;
      wr_beat_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      wr_rsp <= '0;
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) begin
        if ((wr_cmd.bytes[2:0] != 0) || (wr_cmd.bytes == 0) || (wr_cmd.addr[2:0] != 0)) begin
          protocol_errors++;
          $display("%0d: bad write command addr %h bytes %0d", cycle, wr_cmd.addr, wr_cmd.bytes);
        end
        wq_addr.push_back(longint'(wr_cmd.addr));
        wq_beats.push_back(int'(wr_cmd.bytes) / 8);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        for (int b = 0; b < 8; b++) host_mem[wq_addr[0]+8*beat_index+b] = wr_beat.data[8*b+:8];
        if (wr_beat.last != (beat_index == wq_beats[0] - 1)) begin
          protocol_errors++;
          $display("%0d: write beat %0d of %0d has last %0b", cycle, beat_index, wq_beats[0],
                   wr_beat.last);
        end
        beat_index++;
        if (beat_index == wq_beats[0]) begin
          beat_index = 0;
          rsp_addr.push_back(wq_addr[0]);
          void'(wq_addr.pop_front());
          void'(wq_beats.pop_front());
          rsp_due.push_back(cycle + $urandom_range(rsp_latency_min, rsp_latency_max));
        end
      end
      // With wr_err_late, replay writes answered after the scan controller is done fail. It is
      // done once the parser has handed over its last write, and the result block is not yet due.
      if (u_dut.ctrl_done) replay_ended = 1;
      wr_rsp_valid <= 1'b0;
      if ((rsp_due.size() != 0) && (cycle >= rsp_due[0])) begin
        bit late;
        late = wr_err_late && replay_ended && (rsp_addr[0] >= longint'(Dest));
        if (late) late_errors++;
        void'(rsp_due.pop_front());
        void'(rsp_addr.pop_front());
        wr_rsp_valid <= 1'b1;
        wr_rsp.err   <= wr_err_inject || late;
      end
      wr_cmd_ready  <= ($urandom_range(0, 99) < wr_ready_pct);
      wr_beat_ready <= ($urandom_range(0, 99) < wr_ready_pct) && (wq_addr.size() != 0);
    end
  end

  // no gap is offered between reset and the first start
  bit scan_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_started <= 1'b0;
    end else begin
      if (scan_valid && scan_ready) scan_started <= 1'b1;
      if (!scan_started && (u_dut.ctrl_gap_valid || u_dut.parse_gap_valid)) begin
        $display("%0d: a gap is offered before the first scan after reset", cycle);
        errors++;
      end
    end
  end

  // checks against the reference scan
  function automatic bit [31:0] host_word(longint unsigned addr);
    bit [31:0] value;
    for (int b = 0; b < 4; b++)
    value[8*b+:8] = host_mem.exists(addr + b) ? host_mem[addr+b] : 8'hXX;
    return value;
  endfunction

  longint unsigned scan_cycles;
  longint unsigned scan_end;

  task automatic check_scan(string name, int unsigned block, int unsigned page, bit [15:0] epoch,
                            bit [7:0] status);
    rfdr_ref_scanner scanner;
    scanner = table_model();
    check_result(name, scanner.run(block, page, epoch), status);
  endtask

  // the scan just run against an expected result
  task automatic check_result(string name, rfdr_ref_scan_result r, bit [7:0] status);
    int mismatches;
    int errors_before;
    errors_before = errors;
    r.status = status;

    mismatches = 0;
    foreach (r.replay[i]) begin
      if (!host_mem.exists(Dest + i) || (host_mem[Dest+i] !== r.replay[i])) mismatches++;
    end
    if (mismatches != 0) begin
      $display("%s: %0d of %0d replayed bytes differ", name, mismatches, r.replay.size());
      errors++;
    end
    for (int w = 0; w < 8; w++) begin
      if (host_word(ResultAddr + 4 * w) !== r.word(w)) begin
        $display("%s: result word %0d is %h, model %h", name, w, host_word(ResultAddr + 4 * w),
                 r.word(w));
        errors++;
      end
    end
    for (int i = 0; i < r.listed(); i++) begin
      rfdr_ref_gap g;
      bit [31:0] got[4];
      g = r.entries[i];
      for (int w = 0; w < 4; w++)
      got[w] = host_word(ResultAddr + ResultBytes + GapEntryBytes * i + 4 * w);
      if ((got[2] !== {23'd0, g.closed, g.cause}) || (got[3] !== {8'd0, g.page, g.block}) ||
          (g.first_fixed && (got[0] !== g.first_lsn)) || (g.last_fixed && (got[1] !== g.last_lsn)) ||
          (!g.last_fixed && (got[1] != 32'hFFFF_FFFF) && ref_lsn_before(
              got[1], got[0]
          ))) begin
        $display("%s: gap %0d is %h %h %h %h, model %s", name, i, got[0], got[1], got[2], got[3],
                 g.describe());
        errors++;
      end
    end
    if (host_mem.exists(ResultAddr + ResultBytes + GapEntryBytes * r.listed())) begin
      $display("%s: more gap entries written than the model lists", name);
      errors++;
    end
    if ((cpl.opcode !== OpScan[3:0]) || (cpl.status !== status) || (cpl.tag !== 16'h5C00) ||
        (cpl.result !== r.tail) || (cpl.w2 !== r.last_lsn) || (cpl.w3 !== r.completion_w3())) begin
      $display("%s: completion %p, model tail %h last %h w3 %h", name, cpl, r.tail, r.last_lsn,
               r.completion_w3());
      errors++;
    end
    if (protocol_errors != 0) begin
      $display("%s: %0d write protocol errors", name, protocol_errors);
      errors++;
    end
    if (rfdr_ref_crc::mismatches != 0) begin
      $display("%s: crc self check: %s", name, rfdr_ref_crc::first_mismatch);
      errors++;
    end
    if (errors != errors_before) $display("%s: model %s", name, r.summary());
    if (errors == errors_before) $display("%s: ok, %0d cycles, %s", name, scan_cycles, r.summary());
    else $display("%s: FAILED", name);
  endtask

  task automatic run_scan(string name, bit from_position, int block, int page, int epoch);
    longint unsigned start;
    scan_cmd = '0;
    scan_cmd.tag = 16'h5C00;
    scan_cmd.dest = Dest;
    scan_cmd.result = ResultAddr;
    scan_cmd.from_position = from_position;
    scan_cmd.block = block_t'(block);
    scan_cmd.page = page_t'(page);
    scan_cmd.epoch = epoch_t'(epoch);
    scan_valid <= 1'b1;
    do @(posedge clk); while (!scan_ready);
    start = cycle;
    scan_valid <= 1'b0;
    while (!(cpl_valid && cpl_ready)) begin
      @(posedge clk);
      if (cycle - start > WatchdogCycles) begin
        $display("%s: watchdog after %0d cycles", name, cycle - start);
        $display("TEST FAILED");
        $fatal(1);
      end
    end
    scan_cycles = cycle - start;
    scan_end = cycle;
    @(posedge clk);
    if (!idle) begin
      $display("%s: not idle after the completion", name);
      errors++;
    end
  endtask

  // scan from a position and check it against the model
  task automatic scan_and_check(string name, int block, int page, int epoch,
                                bit [7:0] status = StsOk);
    run_scan(name, 1'b1, block, page, epoch);
    check_scan(name, block, page, epoch, status);
  endtask

  task automatic reset_env();
    rst_n <= 1'b0;
    scan_valid <= 1'b0;
    cpl_ready <= 1'b1;
    image = new();
    host_mem.delete();
    fail_page.delete();
    protocol_errors = 0;
    wr_err_inject = 0;
    wr_err_late = 0;
    late_errors = 0;
    other_pct = 10;
    wr_ready_pct = 85;
    rsp_latency_min = 10;
    rsp_latency_max = 120;
    ckpt = '0;
    spare_used = '0;
    for (int l = 0; l < MaxLanes; l++) bbt[l].delete();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  function automatic ref_bytes_t payload(int unsigned len);
    ref_bytes_t bytes;
    for (int unsigned i = 0; i < len; i++) bytes.push_back(byte'($urandom));
    return bytes;
  endfunction

  // record mix: sizes from 0 to a few KiB, an abort marker now and then, a commit every few
  function automatic void fill_log(rfdr_ref_log_builder b, int stripes, int max_len, int burst);
    int in_burst;
    in_burst = 0;
    while (b.stripes.size() < stripes) begin
      rfdr_ref_record r;
      int len;
      len = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, max_len);
      r   = b.host(4'($urandom_range(0, 15)), 4'($urandom_range(0, 11)), payload(len));
      if ($urandom_range(0, 29) == 0) void'(b.abort_marker(r.stream, r.lsn));
      in_burst++;
      if (in_burst >= burst) begin
        b.commit();
        in_burst = 0;
      end
    end
    if (b.open != null) b.commit();
  endfunction

  function automatic rfdr_ref_log_builder new_log(int block, int page, int epoch, int lanes,
                                                  int seg_log2, bit [31:0] next_lsn);
    rfdr_ref_log_builder b;
    b = new(geometry);
    b.start(block, page, epoch, lanes, 4'(seg_log2), next_lsn);
    return b;
  endfunction

  // an older lap of generation 10 written at 60/0, and a four-lane log of generation 11 over it
  // built but not written
  function automatic void laps_at_60(int old_lanes, output rfdr_ref_log_builder old,
                                     output rfdr_ref_log_builder b);
    old = new_log(60, 0, 10, old_lanes, 1, 32'h0A00_0000);
    fill_log(old, 6, 3000, 6);
    old.write(image);
    b = new_log(60, 0, 11, 4, 1, 32'h0000_9000);
    fill_log(b, 6, 3000, 50);
  endfunction

  // flip one bit of stream byte k of a stripe where it sits in flash
  function automatic void flip_stream(rfdr_ref_log_builder b, int s, int k, int bit_index);
    int lanes;
    lanes = b.stripes[s].lanes;
    image.flip_stored(k % lanes, b.stripes[s].block, b.stripes[s].page,
                      (k / lanes) * 8 + bit_index);
  endfunction

  function automatic void garble(int lane, int block, int page);
    ref_bytes_t bytes;
    for (int i = 0; i < PageBytes; i++) bytes.push_back(byte'($urandom));
    image.write_page(lane, block, page, bytes);
  endfunction

  function automatic void write_stripe(rfdr_ref_log_builder b, int s);
    for (int lane = 0; lane < b.stripes[s].lanes; lane++) begin
      image.write_page(lane, b.stripes[s].block, b.stripes[s].page, b.stripes[s].unit(lane));
    end
  endfunction

  // a lane's units of a block from a page on, moved by an unsaved remap to a spare
  function automatic void move_to_spare(rfdr_ref_log_builder b, int lane, int block, int first,
                                        int spare);
    for (int s = 0; s < b.stripes.size(); s++) begin
      if ((b.stripes[s].block != block) || (b.stripes[s].page < first)) continue;
      image.write_page(lane, spare, b.stripes[s].page, b.stripes[s].unit(lane));
      image.erase_page(lane, block, b.stripes[s].page);
    end
  endfunction

  // a lane's units of a block from a page on, moved from one spare to another after a program fail
  // in the first, whose unit at that page is left garbled
  function automatic void move_between_spares(rfdr_ref_log_builder b, int lane, int block,
                                              int first, int from, int to);
    for (int s = 0; s < b.stripes.size(); s++) begin
      if ((b.stripes[s].block != block) || (b.stripes[s].page < first)) continue;
      image.write_page(lane, to, b.stripes[s].page, b.stripes[s].unit(lane));
      image.erase_page(lane, from, b.stripes[s].page);
    end
    garble(lane, from, first);
  endfunction

  // One step of a chain of remaps that a block makes on program fails, none of them saved. The
  // program of a lane's unit at a page fails where the block's pages are, and the unit and the
  // later pages go to a spare. Where a spare failed in between, its page holds junk too.
  function automatic void remap_step(rfdr_ref_log_builder b, int lane, int block, int page,
                                     int from, int to, int failed);
    if (from == block) begin
      move_to_spare(b, lane, block, page, to);
      garble(lane, block, page);
    end else begin
      move_between_spares(b, lane, block, page, from, to);
    end
    if (failed >= 0) garble(lane, failed, page);
  endfunction

  // host records of up to max_len bytes, a commit after every burst of them
  function automatic void fill_records(rfdr_ref_log_builder b, int records, int max_len, int burst);
    for (int i = 1; i <= records; i++) begin
      void'(b.host(4'($urandom_range(0, 15)), 4'($urandom_range(0, 11)),
                   payload($urandom_range(0, max_len))));
      if (i % burst == 0) b.commit();
    end
    if (b.open != null) b.commit();
  endfunction

  // one header bit of the first record that starts in a stripe, flipped in a lane's stored unit
  function automatic void flip_header(rfdr_ref_log_builder b, int s, int lane, int block);
    int lanes;
    lanes = b.stripes[s].lanes;
    foreach (b.records[i]) begin
      int k;
      if ((b.records[i].stripe_index != s) ||
          (b.records[i].offset + HeaderBytes > b.stripes[s].data.size()))
        continue;
      k = b.records[i].offset;
      while (k % lanes != lane) k++;
      image.flip_stored(lane, block, b.stripes[s].page, (k / lanes) * 8 + 3);
      return;
    end
    $display("no record header starts in stripe %0d", s);
    errors++;
  endfunction

  // host records and abort markers of a log
  function automatic int replayed_records(rfdr_ref_log_builder b);
    int count;
    count = 0;
    foreach (b.records[i]) if (!(b.records[i].rtype inside {RecCommit, RecEob})) count++;
    return count;
  endfunction

  // a model result that recovers the whole log
  function automatic void expect_whole(string name, rfdr_ref_log_builder b,
                                       rfdr_ref_scan_result r);
    if ((r.gap_count != 0) || (r.records != replayed_records(b))) begin
      $display("%s: the model recovers %0d of %0d records with %0d gaps", name, r.records,
               replayed_records(b), r.gap_count);
      errors++;
    end
  endfunction

  // LSN field of the last record that ends before a stripe of a log
  function automatic bit [31:0] last_before(rfdr_ref_log_builder b, int stripe);
    bit [31:0] lsn;
    lsn = b.prev_last;
    foreach (b.records[i]) if (b.records[i].end_stripe < stripe) lsn = b.records[i].lsn;
    return lsn;
  endfunction

  function automatic rfdr_ref_gap gap_entry(bit [7:0] cause, bit closed, int block, int page,
                                            bit [31:0] first, bit [31:0] last);
    rfdr_ref_gap g;
    g = new();
    g.cause = cause;
    g.closed = closed;
    g.block = 16'(block);
    g.page = 8'(page);
    g.first_lsn = first;
    g.last_lsn = last;
    g.first_fixed = 1'b1;
    g.last_fixed = 1'b1;
    return g;
  endfunction

  // The result of a scan that reads logs back one after another, each up to the stripe given
  // (its first stripe not read back, or its length), and ends where the last one stops. Every
  // record that ends before that stripe is recovered, and the entries given are listed.
  function automatic rfdr_ref_scan_result expect_logs(rfdr_ref_log_builder logs[$], int kept[$],
                                                      rfdr_ref_gap entries[$]);
    rfdr_ref_scan_result r;
    rfdr_ref_log_builder b;
    int last;
    r = new();
    foreach (logs[g]) begin
      foreach (logs[g].records[i]) begin
        rfdr_ref_record rec;
        ref_bytes_t bytes;
        rec = logs[g].records[i];
        if (rec.end_stripe >= kept[g]) continue;
        if (rec.rtype == RecCommit) begin
          r.tail_valid = 1'b1;
          r.tail = rec.lsn;
        end else if (rec.rtype != RecEob) begin
          bytes = rec.replay();
          foreach (bytes[k]) r.replay.push_back(bytes[k]);
          r.records++;
          r.bytes += bytes.size();
          r.any = 1'b1;
          r.last_lsn = rec.lsn;
        end
      end
    end
    foreach (entries[i]) begin
      r.entries.push_back(entries[i]);
      if (!entries[i].closed) r.gap_count++;
    end
    b = logs[$];
    last = kept[$];
    if (last < b.stripes.size()) begin
      r.end_block = b.stripes[last].block;
      r.end_page  = b.stripes[last].page;
      r.end_epoch = b.stripes[last].epoch;
    end else begin
      r.end_block = b.block;
      r.end_page  = b.page;
      r.end_epoch = b.epoch;
    end
    return r;
  endfunction

  function automatic bit want(string name);
    string only;
    string skip;
    if ($value$plusargs("skip=%s", skip) && (skip == name)) return 1'b0;
    if (!$value$plusargs("only=%s", only)) return 1'b1;
    return only == name;
  endfunction

  // a test that runs only when it is named with +only
  function automatic bit want_named(string name);
    string only;
    return $value$plusargs("only=%s", only) && (only == name);
  endfunction

  int unsigned seed;

  initial begin
    rfdr_ref_log_builder b;
    rfdr_ref_log_builder b2;
    rfdr_ref_log_builder old;
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    // the simulator seeds the generator from +verilator+seed, +seed= overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    geometry = new();

    // clean logs at every lane count, from the checkpoint and from a later stripe
    for (int lanes = 1; lanes <= 4; lanes++) begin
      string name;
      name = $sformatf("clean_%0d_lanes", lanes);
      if (!want(name)) continue;
      reset_env();
      b = new_log(5, 0, 3, lanes, 1, 32'h0000_1000);
      fill_log(b, 6, 3000, 5);
      b.write(image);
      ckpt.block = 5;
      ckpt.epoch = 3;
      run_scan(name, 1'b0, 0, 0, 0);
      check_scan(name, 5, 0, 3, StsOk);
      host_mem.delete();
      scan_and_check({name, "_mid"}, b.stripes[2].block, b.stripes[2].page, 3);
    end

    // single header bit flip: corrected, nothing lost
    if (want("header_flip")) begin
      rfdr_ref_record r;
      reset_env();
      b = new_log(10, 0, 1, 4, 1, 32'h0000_2000);
      fill_log(b, 5, 2500, 4);
      b.write(image);
      r = b.records[7];
      flip_stream(b, r.stripe_index, r.offset + 3, 2);
      scan_and_check("header_flip", 10, 0, 1);
    end

    // single flip in trailer words
    if (want("trailer_flip")) begin
      reset_env();
      b = new_log(12, 4, 2, 3, 1, 32'h0000_3000);
      fill_log(b, 4, 2000, 6);
      b.write(image);
      image.flip_stored(1, b.stripes[1].block, b.stripes[1].page, (UnitBodyBytes + 8 + 2) * 8 + 4);
      image.flip_stored(0, b.stripes[2].block, b.stripes[2].page, (UnitBodyBytes + 24 + 7) * 8);
      scan_and_check("trailer_flip", 12, 4, 2);
    end

    // lsn wrap with an epoch advance, an older lap's stripes with valid crcs behind the end
    if (want("lsn_wrap")) begin
      reset_env();
      old = new_log(0, 0, 6, 4, 1, 32'h0100_0000);
      fill_log(old, 8, 2000, 3);
      old.write(image);
      b = new_log(LogBlocks - 1, Pages - 3, 6, 4, 1, 32'hFFFF_FFF0);
      fill_log(b, 6, 2500, 3);
      b.write(image);
      scan_and_check("lsn_wrap", LogBlocks - 1, Pages - 3, 6);
    end

    // next generation at the next segment, new epoch and lane count, lsns dropped at a fault
    if (want("gen_start")) begin
      reset_env();
      b = new_log(20, 0, 4, 4, 4, 32'h0000_5000);
      fill_log(b, 3, 3000, 4);
      b.write(image);
      b2 = new_log(32, 0, 9, 2, 4, b.next_lsn + 3);
      b2.prev_last = b.last_host;
      fill_log(b2, 3, 2000, 3);
      b2.write(image);
      ckpt.block = 20;
      ckpt.epoch = 4;
      run_scan("gen_start", 1'b0, 0, 0, 0);
      check_scan("gen_start", 20, 0, 4, StsOk);
    end

    // torn tail: the last stripe reached two of four lanes
    if (want("torn_tail")) begin
      int t;
      reset_env();
      b = new_log(30, 0, 2, 4, 1, 32'h0000_6000);
      fill_log(b, 5, 6000, 20);
      b.write(image);
      t = b.stripes.size() - 1;
      image.erase_page(2, b.stripes[t].block, b.stripes[t].page);
      image.erase_page(3, b.stripes[t].block, b.stripes[t].page);
      scan_and_check("torn_tail", 30, 0, 2);
    end

    // torn tail closed by the next generation
    if (want("torn_closed")) begin
      int t;
      rfdr_ref_scanner probe;
      rfdr_ref_scan_result first;
      reset_env();
      b = new_log(80, 0, 3, 4, 4, 32'h0000_B000);
      fill_log(b, 4, 6000, 20);
      b.write(image);
      t = b.stripes.size() - 1;
      image.erase_page(1, b.stripes[t].block, b.stripes[t].page);
      image.erase_page(3, b.stripes[t].block, b.stripes[t].page);
      probe = new(geometry, image);
      first = probe.run(80, 0, 3);
      b2 = new_log(96, 0, 12, 3, 4, first.last_lsn + 1);
      fill_log(b2, 3, 2500, 4);
      b2.write(image);
      scan_and_check("torn_closed", 80, 0, 3);
    end

    // dropped unit: one unit garbage, the log continues behind it
    if (want("dropped_unit")) begin
      reset_env();
      b = new_log(40, 0, 5, 4, 1, 32'h0000_7000);
      fill_log(b, 6, 3000, 6);
      b.write(image);
      garble(1, b.stripes[2].block, b.stripes[2].page);
      scan_and_check("dropped_unit", 40, 0, 5);
    end

    // corrupted record: two header bits flipped
    if (want("corrupt_record")) begin
      rfdr_ref_record r;
      reset_env();
      b = new_log(50, 0, 8, 2, 1, 32'h0000_8000);
      fill_log(b, 5, 1500, 5);
      b.write(image);
      r = null;
      foreach (b.records[i]) begin
        if ((r == null) && b.records[i].host() && (b.records[i].stripe_index == 2) &&
            (b.records[i].offset > 64))
          r = b.records[i];
      end
      flip_stream(b, 2, r.offset + 1, 0);
      flip_stream(b, 2, r.offset + 4, 5);
      scan_and_check("corrupt_record", 50, 0, 8);
    end

    // corrupted record: one payload bit flipped, so its crc fails
    if (want("payload_flip")) begin
      rfdr_ref_record r;
      reset_env();
      b = new_log(150, 0, 7, 4, 1, 32'h0003_0000);
      fill_log(b, 5, 2000, 5);
      b.write(image);
      r = null;
      foreach (b.records[i]) begin
        if ((r == null) && b.records[i].host() && (b.records[i].len > 100) &&
            (b.records[i].stripe_index == 2))
          r = b.records[i];
      end
      flip_stream(b, 2, r.offset + 8 + 50, 6);
      scan_and_check("payload_flip", 150, 0, 7);
    end

    // stale epoch: one stripe still holds the previous lap
    if (want("stale_epoch")) begin
      reset_env();
      laps_at_60(4, old, b);
      for (int s = 0; s < b.stripes.size(); s++) if (s != 2) write_stripe(b, s);
      scan_and_check("stale_epoch", 60, 0, 11);
    end

    // the three-lane padding example, then a burst whose end-of-burst record is cut in two
    if (want("padding")) begin
      reset_env();
      b = new_log(140, 0, 5, 3, 1, 32'h0002_0000);
      void'(b.host(4'd3, 4'd1, payload(142)));
      b.commit();
      if (b.stripes[0].data.size() != 178) begin
        $display("padding: the burst is %0d bytes", b.stripes[0].data.size());
        errors++;
      end
      void'(b.host(4'd1, 4'd2, payload(2000)));
      while (3 * UnitBodyBytes - b.open.data.size() > 3000)
      void'(b.host(4'd1, 4'd2, payload(2000)));
      void'(b.host(4'd1, 4'd2, payload(3 * UnitBodyBytes - b.open.data.size() - 12 - 18)));
      b.commit();
      if ((b.stripes[$].data.size() != 6) || !b.stripes[$].eob || (b.stripes[$].first_hdr != 16'hFFFF)) begin
        $display("padding: no stripe holding only the end of an end-of-burst record");
        errors++;
      end
      fill_log(b, b.stripes.size() + 2, 1000, 3);
      b.write(image);
      scan_and_check("padding", 140, 0, 5);
    end

    // unsaved remaps: the unit failed at its block and at the first spare, the second has it
    if (want("spare_probe")) begin
      int blk;
      reset_env();
      b = new_log(70, Pages - 6, 2, 4, 1, 32'h0000_A000);
      fill_log(b, 8, 3000, 5);
      b.write(image);
      blk = b.stripes[2].block;
      for (int s = 2; s < b.stripes.size(); s++) begin
        if (b.stripes[s].block == blk) begin
          image.write_page(2, SpareBase + 1, b.stripes[s].page, b.stripes[s].unit(2));
          if (s == 2) begin
            garble(2, blk, b.stripes[s].page);
            garble(2, SpareBase, b.stripes[s].page);
          end else begin
            image.erase_page(2, blk, b.stripes[s].page);
          end
        end
      end
      scan_and_check("spare_probe", 70, Pages - 6, 2);
    end

    // unsaved remaps where no other unit of the stripe continues the log: one lane whose block was
    // remapped whole at an erase fail and still holds the previous lap, one lane whose program
    // failed on an erased page, and two lanes with one of each
    if (want("spare_alone")) begin
      for (int variant = 0; variant < 3; variant++) begin
        string name;
        int lanes;
        int blk;
        int first_page;
        name  = $sformatf("spare_alone_%0d", variant);
        lanes = (variant == 2) ? 2 : 1;
        blk   = 200 + variant;
        reset_env();
        old = new_log(blk, 0, 4, lanes, 4, 32'h0600_0000);
        fill_log(old, 10, 3000, 4);
        if (variant != 1) old.write(image);
        b = new_log(blk - 1, Pages - 3, 5, lanes, 4, 32'h0006_0000 + 32'(variant) * 32'h1000);
        fill_log(b, 12, 3000, 4);
        b.write(image);
        first_page = (variant == 1) ? 4 : 0;
        for (int s = 0; s < b.stripes.size(); s++) begin
          if ((b.stripes[s].block != blk) || (b.stripes[s].page < first_page)) continue;
          for (int lane = 0; lane < lanes; lane++) begin
            image.write_page(lane, SpareBase, b.stripes[s].page, b.stripes[s].unit(lane));
            if ((variant != 1) && (lane == 0) && (b.stripes[s].page < old.stripes.size()))
              image.write_page(lane, blk, b.stripes[s].page, old.stripes[b.stripes[s].page].unit(
                               lane));
            else image.erase_page(lane, blk, b.stripes[s].page);
          end
        end
        scan_and_check(name, blk - 1, Pages - 3, 5);
      end
    end

    // a program whose trailer survived with a wrong body, the retry in the first spare, the rest of
    // the block there too, and a power cut that tore the last stripe before the table was saved
    if (want("spare_body_crc")) begin
      rfdr_ref_scanner probe;
      rfdr_ref_scan_result expected;
      int s_bad;
      int t;
      bit [31:0] durable;
      reset_env();
      b = new_log(220, Pages - 6, 3, 4, 4, 32'h0007_0000);
      fill_log(b, 10, 3000, 4);
      b.write(image);
      s_bad = 3;
      t = b.stripes.size() - 1;
      for (int s = s_bad; s < t; s++) begin
        if (b.stripes[s].block != b.stripes[s_bad].block) continue;
        image.write_page(1, SpareBase, b.stripes[s].page, b.stripes[s].unit(1));
        if (s != s_bad) image.erase_page(1, b.stripes[s].block, b.stripes[s].page);
      end
      for (int k = 0; k < 4; k++) begin
        image.flip_stored(1, b.stripes[s_bad].block, b.stripes[s_bad].page,
                          $urandom_range(0, UnitBodyBytes * 8 - 1));
      end
      image.erase_page(2, b.stripes[t].block, b.stripes[t].page);
      image.erase_page(3, b.stripes[t].block, b.stripes[t].page);

      // every commit before the torn stripe is durable
      durable = 0;
      foreach (b.records[i]) begin
        if ((b.records[i].rtype == RecCommit) && (b.records[i].end_stripe < t))
          durable = b.records[i].lsn;
      end
      probe = new(geometry, image);
      expected = probe.run(220, Pages - 6, 3);
      if (!expected.tail_valid || (expected.tail != durable)) begin
        $display("spare_body_crc: the model recovers up to tail %h, the last durable commit is %h",
                 expected.tail, durable);
        errors++;
      end
      scan_and_check("spare_body_crc", 220, Pages - 6, 3);
    end

    // An unsaved remap of lane 0 from page p of a block after a program fail, with one header bit
    // flipped in the spare's unit of page p + 1. The pages after p are read ahead from the block
    // before the probe at p adopts the spare.
    if (want_named("spare_read_ahead")) begin
      for (int lanes = 1; lanes <= 4; lanes++) begin
        for (int p = 1; p <= 4; p++) begin
          string name;
          rfdr_ref_scanner model;
          rfdr_ref_scan_result expected;
          name = $sformatf("spare_read_ahead_%0d_lanes_page_%0d", lanes, p);
          reset_env();
          b = new_log(30, 0, 6, lanes, 4, 32'h0008_0000 + 32'(lanes * 16 + p) * 32'h100);
          fill_log(b, p + 4, 1500, 2);
          b.write(image);
          move_to_spare(b, 0, 30, p, SpareBase);
          garble(0, 30, p);
          flip_header(b, p + 1, 0, SpareBase);
          model = new(geometry, image);
          expected = model.run(30, 0, 6);
          expect_whole(name, b, expected);
          run_scan(name, 1'b1, 30, 0, 6);
          check_result(name, expected, StsOk);
        end
      end
    end

    // A block whose erase failed on every lane holds junk, and its pages are in the first spare,
    // not saved. The log ends a few pages into the spare, which is a clean end wherever it lies.
    if (want_named("spare_erase_fail")) begin
      int ends[7];
      ends = '{1, 2, 3, 4, 5, 8, 12};
      for (int lanes = 1; lanes <= 4; lanes++) begin
        foreach (ends[e]) begin
          string name;
          int last_page;
          rfdr_ref_scanner model;
          rfdr_ref_scan_result expected;
          reset_env();
          b = new_log(47, Pages - 3, 7, lanes, 4, 32'h000A_0000 + 32'(lanes * 16 + e) * 32'h100);
          fill_log(b, ends[e] + 3, 3000, 4);
          b.write(image);
          last_page = b.stripes[$].page;
          name = $sformatf("spare_erase_fail_%0d_lanes_%0d_end_%0d", lanes, e, last_page + 1);
          for (int lane = 0; lane < lanes; lane++) begin
            move_to_spare(b, lane, 48, 0, SpareBase);
            for (int page = 0; page <= last_page + 2; page++) garble(lane, 48, page);
          end
          model = new(geometry, image);
          expected = model.run(47, Pages - 3, 7);
          expect_whole(name, b, expected);
          run_scan(name, 1'b1, 47, Pages - 3, 7);
          check_result(name, expected, StsOk);
        end
      end
    end

    // The unit read first at page p does not continue, and the spare that holds it has a header
    // bit flipped, so that its body crc fails. The first spare whose unit continues is taken:
    // the first spare, the second behind a garbled first, or the first where both hold it. The
    // rest of the block follows in the spare taken, and every record is recovered.
    if (want_named("spare_crc_only")) begin
      for (int lanes = 1; lanes <= 4; lanes++) begin
        for (int variant = 0; variant < 3; variant++) begin
          for (int lane = 0; lane < lanes; lane += (lanes > 1) ? lanes - 1 : 1) begin
            string name;
            int spare;
            rfdr_ref_scanner model;
            rfdr_ref_scan_result expected;
            name = $sformatf("spare_crc_only_%0d_lanes_lane_%0d_variant_%0d", lanes, lane, variant);
            reset_env();
            b = new_log(100, 0, 8, lanes, 4, 32'h000B_0000 + 32'(lanes * 16 + variant) * 32'h100);
            fill_log(b, 6, 1500, 2);
            b.write(image);
            spare = (variant == 1) ? SpareBase + 1 : SpareBase;
            move_to_spare(b, lane, 100, 2, spare);
            garble(lane, 100, 2);
            if (variant == 1) garble(lane, SpareBase, 2);
            if (variant == 2) image.write_page(lane, SpareBase + 1, 2, b.stripes[2].unit(lane));
            // expected from the same flash without the flip, where the spare passes its crc
            model = new(geometry, image);
            expected = model.run(100, 0, 8);
            expect_whole(name, b, expected);
            flip_header(b, 2, lane, spare);
            if (variant == 2) flip_header(b, 2, lane, SpareBase + 1);
            run_scan(name, 1'b1, 100, 0, 8);
            check_result(name, expected, StsOk);
          end
        end
      end
    end

    // A page read from a spare that a probe adopted for an earlier page of its block fails there,
    // and the block's later pages are in a spare further on. The probes read the next two spares
    // above the adopted one that neither the table nor an adoption holds: the third behind an
    // adopted first and a garbled second, the fourth behind an adopted second and a garbled third,
    // the second itself, the first case with two spares held by the loaded table, and a later block
    // after another block's adoption.
    if (want_named("adopted_probe")) begin
      for (int lanes = 1; lanes <= 4; lanes++) begin
        for (int variant = 0; variant < 5; variant++) begin
          for (int lane = 0; lane < lanes; lane += (lanes > 1) ? lanes - 1 : 1) begin
            string name;
            int spares[4];
            int block;
            int start;
            int first;
            int later;
            rfdr_ref_scanner model;
            rfdr_ref_scan_result expected;
            name = $sformatf("adopted_probe_%0d_lanes_lane_%0d_variant_%0d", lanes, lane, variant);
            reset_env();
            spares = '{SpareBase, SpareBase + 1, SpareBase + 2, SpareBase + 3};
            if (variant == 3) begin
              spares = '{SpareBase + 1, SpareBase + 3, SpareBase + 4, SpareBase + 5};
              for (int l = 0; l < MaxLanes; l++) begin
                load_entry(l, 200, 0, SpareBase);
                load_entry(l, 201, 0, SpareBase + 2);
              end
            end
            block = 40;
            start = (variant == 4) ? Pages - 4 : 0;
            first = (variant == 4) ? Pages - 3 : 2;
            later = 5;
            b = new_log(block, start, 5, lanes, 4,
                        32'h000C_0000 + 32'(lanes * 16 + variant) * 32'h100);
            fill_log(b, 10, 1500, 2);
            b.write(image);
            case (variant)
              1: begin
                garble(lane, spares[0], first);
                move_to_spare(b, lane, block, first, spares[1]);
                move_between_spares(b, lane, block, later, spares[1], spares[2]);
                move_between_spares(b, lane, block, later, spares[2], spares[3]);
              end
              2: begin
                move_to_spare(b, lane, block, first, spares[0]);
                move_between_spares(b, lane, block, later, spares[0], spares[1]);
              end
              4: begin
                move_to_spare(b, lane, block, first, spares[0]);
                move_to_spare(b, lane, block + 1, 2, spares[1]);
                move_between_spares(b, lane, block + 1, 2, spares[1], spares[2]);
                garble(lane, block + 1, 2);
              end
              default: begin
                move_to_spare(b, lane, block, first, spares[0]);
                move_between_spares(b, lane, block, later, spares[0], spares[1]);
                move_between_spares(b, lane, block, later, spares[1], spares[2]);
              end
            endcase
            garble(lane, block, first);
            model = table_model();
            expected = model.run(block, start, 5);
            expect_whole(name, b, expected);
            run_scan(name, 1'b1, block, start, 5);
            check_result(name, expected, StsOk);
          end
        end
      end
    end

    // Chains of unsaved remaps up the spare pool on one lane, or on every lane, of block 30: the
    // chain at pages 3, 5 and 7 into spares 240, 242 and 244, the same at pages 2, 5 and 8, a
    // block remapped whole to 240 by the loaded table whose chain goes on into 241, 243, 245 and
    // 247, and a chain into 240, 243 and 246 around two spares that the table holds for other
    // blocks. A probe above an adopted spare reads the next two spares above it that neither the
    // table nor an adoption holds, so every record is recovered.
    if (want_named("spare_chain")) begin
      for (int lanes = 1; lanes <= 4; lanes++) begin
        for (int variant = 0; variant < 5; variant++) begin
          for (int lane = 0; lane < lanes; lane += (lanes > 1) ? lanes - 1 : 1) begin
            string name;
            int pages[$];
            int taken[$];
            int failed[$];
            int from;
            int last_page;
            rfdr_ref_scanner model;
            rfdr_ref_scan_result expected;
            if ((variant == 4) && ((lanes == 1) || (lane != 0))) continue;
            name = (variant == 4) ? $sformatf("spare_chain_%0d_lanes_every_lane", lanes) :
                $sformatf("spare_chain_%0d_lanes_lane_%0d_variant_%0d", lanes, lane, variant);
            reset_env();
            case (variant)
              1: begin
                pages  = '{2, 5, 8};
                taken  = '{SpareBase, SpareBase + 2, SpareBase + 4};
                failed = '{-1, SpareBase + 1, SpareBase + 3};
              end
              2: begin
                pages  = '{2, 4, 6, 8};
                taken  = '{SpareBase + 1, SpareBase + 3, SpareBase + 5, SpareBase + 7};
                failed = '{-1, SpareBase + 2, SpareBase + 4, SpareBase + 6};
                load_entry(lane, 30, 0, SpareBase);
              end
              3: begin
                pages  = '{2, 4, 6};
                taken  = '{SpareBase, SpareBase + 3, SpareBase + 6};
                failed = '{-1, SpareBase + 1, SpareBase + 4};
                for (int l = 0; l < MaxLanes; l++) begin
                  load_entry(l, 200, 0, SpareBase + 2);
                  load_entry(l, 201, 0, SpareBase + 5);
                end
              end
              default: begin
                pages  = '{3, 5, 7};
                taken  = '{SpareBase, SpareBase + 2, SpareBase + 4};
                failed = '{-1, SpareBase + 1, SpareBase + 3};
              end
            endcase
            b = new_log(30, 0, 6, lanes, 4, 32'h000E_0000 + 32'(lanes * 16 + variant) * 32'h100);
            fill_records(b, 45 * lanes, 2000, 2);
            while ((b.stripes[$].block == 30) && (b.stripes[$].page < pages[$] + 2))
              fill_records(b, 2, 2000, 2);
            b.write(image);
            last_page = b.stripes[$].page;
            for (int l = 0; l < lanes; l++) begin
              if ((l != lane) && (variant != 4)) continue;
              from = 30;
              if (variant == 2) begin
                move_to_spare(b, l, 30, 0, SpareBase);
                for (int page = 0; page <= last_page + 2; page++) garble(l, 30, page);
                from = SpareBase;
              end
              foreach (pages[k]) begin
                remap_step(b, l, 30, pages[k], from, taken[k], failed[k]);
                from = taken[k];
              end
            end
            model = table_model();
            expected = model.run(30, 0, 6);
            expect_whole(name, b, expected);
            run_scan(name, 1'b1, 30, 0, 6);
            check_result(name, expected, StsOk);
          end
        end
      end
    end

    // The first record of the scan is corrupted and no record is recovered, so its entry starts
    // at its own lsn: a failed payload crc, a header with two bits flipped, and such a header
    // with a torn tail after it. The first stripe carries a generation start or not.
    if (want_named("first_record")) begin
      for (int lanes = 1; lanes <= 4; lanes++) begin
        for (int kind = 0; kind < 3; kind++) begin
          for (int gen = 0; gen < 2; gen++) begin
            string name;
            rfdr_ref_record first;
            rfdr_ref_scanner model;
            rfdr_ref_scan_result expected;
            name = $sformatf("first_record_%0d_lanes_kind_%0d_gen_%0d", lanes, kind, gen);
            reset_env();
            b = new_log(110, 0, 9, lanes, 4, 32'h8E70_9512 + 32'(lanes * 16 + kind * 2 + gen));
            b.gen_pending = gen[0];
            first = b.host(4'd1, 4'd2, payload(200));
            fill_log(b, 4, 1500, 2);
            b.write(image);
            if (kind == 0) begin
              flip_stream(b, 0, HeaderBytes + 17, 5);
            end else begin
              flip_stream(b, 0, 0, 1);
              flip_stream(b, 0, 0, 6);
            end
            if (kind == 2) garble(0, b.stripes[$].block, b.stripes[$].page);
            model = new(geometry, image);
            expected = model.run(110, 0, 9);
            if ((expected.entries.size() == 0) || expected.any ||
                (expected.entries[0].cause != CauseCorruptRecord) ||
                (expected.entries[0].first_lsn != first.lsn) ||
                (expected.entries[0].last_lsn != first.lsn)) begin
              $display("%s: the model does not list the first record alone, at its own lsn", name);
              errors++;
            end
            run_scan(name, 1'b1, 110, 0, 9);
            check_result(name, expected, StsOk);
          end
        end
      end
    end

    // one lane of a stripe still holds the previous lap and its spares hold nothing: a stale stripe
    if (want("stale_lane")) begin
      reset_env();
      old = new_log(230, 0, 8, 4, 1, 32'h0B00_0000);
      fill_log(old, 6, 3000, 6);
      old.write(image);
      b = new_log(230, 0, 9, 4, 1, 32'h0008_0000);
      fill_log(b, 6, 3000, 6);
      b.write(image);
      image.write_page(2, 230, b.stripes[2].page, old.stripes[2].unit(2));
      scan_and_check("stale_lane", 230, 0, 9);
    end

    // torn tail on the last stripe of a segment, the next stripe being the segment start itself
    if (want("torn_segment_end")) begin
      int t;
      reset_env();
      b = new_log(47, Pages - 4, 3, 4, 4, 32'h0009_0000);
      fill_log(b, 4, 3000, 5);
      b.write(image);
      t = -1;
      foreach (b.stripes[s]) begin
        if ((b.stripes[s].block == 47) && (b.stripes[s].page == Pages - 1)) t = s;
      end
      for (int s = t + 1; s < b.stripes.size(); s++) begin
        for (int lane = 0; lane < 4; lane++) begin
          image.erase_page(lane, b.stripes[s].block, b.stripes[s].page);
        end
      end
      image.erase_page(2, b.stripes[t].block, b.stripes[t].page);
      image.erase_page(3, b.stripes[t].block, b.stripes[t].page);
      scan_and_check("torn_segment_end", 47, Pages - 4, 3);
    end

    // a log that ends in the last segment of the ring, so the search wraps to block 0
    if (want("end_at_ring_end")) begin
      reset_env();
      b = new_log(LogBlocks - 5, Pages - 3, 6, 2, 4, 32'h000A_0000);
      fill_log(b, 5, 3000, 4);
      b.write(image);
      scan_and_check("end_at_ring_end", LogBlocks - 5, Pages - 3, 6);
    end

    // a generation start on the stripe after the erased one that ends the previous generation,
    // found while slow host writes keep the parser busy
    if (want("gen_next_stripe")) begin
      int last_page;
      reset_env();
      wr_ready_pct = 10;
      b = new_log(120, 0, 2, 4, 4, 32'h000B_0000);
      fill_log(b, 4, 4000, 3);
      b.write(image);
      last_page = b.stripes[$].page;
      b2 = new_log(120, last_page + 2, 3, 2, 4, b.next_lsn);
      b2.prev_last = b.last_host;
      fill_log(b2, 3, 2000, 3);
      b2.write(image);
      scan_and_check("gen_next_stripe", 120, 0, 2);
    end

    // a chain of generations, one a segment, once around the ring, so the search for a further
    // generation stops after one lap
    if (want("lap_chain")) begin
      bit [31:0] prev;
      reset_env();
      prev = 32'h000C_0000 - 1;
      for (int segment = 0; segment < LogBlocks / 16; segment++) begin
        b = new_log(16 * segment, 0, 2 + segment, 1, 4, prev + 1);
        if (segment != 0) b.prev_last = prev;
        fill_log(b, 1, 600, 2);
        b.write(image);
        prev = b.last_host;
      end
      scan_and_check("lap_chain", 0, 0, 2);
    end

    // host write errors: the scan runs to its end and reports them
    if (want("write_error")) begin
      reset_env();
      wr_err_inject = 1;
      b = new_log(90, 0, 1, 2, 1, 32'h0000_C000);
      fill_log(b, 3, 2000, 4);
      b.write(image);
      scan_and_check("write_error", 90, 0, 1, StsWriteError);
    end

    // more gaps than the list holds: every other stripe has a dropped unit
    if (want("many_gaps")) begin
      reset_env();
      // every spare is held, so no unit is probed
      spare_used = '1;
      b = new_log(100, 0, 4, 2, 1, 32'h0000_D000);
      fill_log(b, 40, 2500, 1000);
      b.write(image);
      for (int s = 1; s < b.stripes.size() - 1; s += 2)
      garble(1, b.stripes[s].block, b.stripes[s].page);
      scan_and_check("many_gaps", 100, 0, 4);
    end

    // reset in the middle of a scan, then a scan from the first cycle after reset
    if (want("reset_mid_scan")) begin
      reset_env();
      b = new_log(110, 0, 6, 4, 1, 32'h0000_E000);
      fill_log(b, 5, 3000, 4);
      b.write(image);
      scan_cmd = '0;
      scan_cmd.tag = 16'h5C00;
      scan_cmd.dest = Dest;
      scan_cmd.result = ResultAddr;
      scan_cmd.from_position = 1'b1;
      scan_cmd.block = 110;
      scan_cmd.epoch = 6;
      scan_valid <= 1'b1;
      do @(posedge clk); while (!scan_ready);
      scan_valid <= 1'b0;
      repeat (6000) @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      if ((rd_cmd_valid != 0) || (rd_ready != 0) || stg_valid || wr_cmd_valid || wr_beat_valid ||
          cpl_valid || scan_ready) begin
        $display("reset_mid_scan: an output valid or ready is high in reset");
        errors++;
      end
      rst_n <= 1'b1;
      host_mem.delete();
      scan_and_check("reset_mid_scan", 110, 0, 6);
    end

    // two scans back to back without a reset between them
    if (want("back_to_back")) begin
      reset_env();
      b = new_log(120, 0, 2, 1, 1, 32'h0000_F000);
      fill_log(b, 3, 3000, 3);
      b.write(image);
      b2 = new_log(130, 5, 3, 3, 1, 32'h0001_F000);
      fill_log(b2, 3, 3000, 3);
      b2.write(image);
      scan_and_check("back_to_back_1", 120, 0, 2);
      host_mem.delete();
      scan_and_check("back_to_back_2", 130, 5, 3);
    end

    // a dropped unit, then the generation ends and the next one names the last recovered LSN:
    // every gap since that record is closed and recovery resumes
    if (want("gen_resume")) begin
      rfdr_ref_scanner probe;
      rfdr_ref_scan_result first;
      reset_env();
      b = new_log(160, 0, 2, 2, 4, 32'h0004_0000);
      fill_log(b, 5, 2500, 6);
      b.write(image);
      garble(1, b.stripes[2].block, b.stripes[2].page);
      probe = new(geometry, image);
      first = probe.run(160, 0, 2);
      b2 = new_log(176, 0, 3, 4, 4, first.last_lsn + 1);
      fill_log(b2, 3, 2500, 4);
      b2.write(image);
      scan_and_check("gen_resume", 160, 0, 2);
    end

    // random damage: bit flips anywhere in the pages, a garbled or erased unit now and then
    if (want("random_faults")) begin
      int unsigned rounds;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
      for (int round = 0; round < rounds; round++) begin
        int lanes;
        int faults;
        reset_env();
        lanes = $urandom_range(1, 4);
        b = new_log(180, 0, 5, lanes, 4, 32'h0005_0000 + 32'(round) * 32'h1000);
        fill_log(b, 6, 3000, 4);
        b.write(image);
        faults = $urandom_range(1, 4);
        for (int f = 0; f < faults; f++) begin
          int s;
          int lane;
          int kind;
          int bit_index;
          s = $urandom_range(0, b.stripes.size() - 1);
          lane = $urandom_range(0, lanes - 1);
          kind = $urandom_range(0, 11);
          if (kind < 2) bit_index = 0;
          else if (kind < 4)
            bit_index = UnitBodyBytes * 8 + $urandom_range(0, TrailerBytes * 8 - 1);
          else bit_index = $urandom_range(0, UnitBodyBytes * 8 - 1);
          if ($test$plusargs("verbose")) begin
            $display("random_faults_%0d: fault %0d on stripe %0d lane %0d bit %0d of %0d lanes",
                     round, kind, s, lane, bit_index, lanes);
          end
          case (kind)
            0: garble(lane, b.stripes[s].block, b.stripes[s].page);
            1: image.erase_page(lane, b.stripes[s].block, b.stripes[s].page);
            10: begin
              // an unsaved remap from this page on, to the first or the second spare
              int spare;
              int blk;
              spare = $urandom_range(0, 1);
              blk   = b.stripes[s].block;
              for (int t = s; t < b.stripes.size(); t++) begin
                if (b.stripes[t].block == blk) begin
                  image.write_page(lane, SpareBase + spare, b.stripes[t].page, b.stripes[t].unit(
                                   lane));
                  image.erase_page(lane, blk, b.stripes[t].page);
                end
              end
              garble(lane, blk, b.stripes[s].page);
              if (spare == 1) garble(lane, SpareBase, b.stripes[s].page);
            end
            11: begin
              // the last stripe reached only some lanes
              for (int l = 1; l < lanes; l++) begin
                if ($urandom_range(0, 1) == 0) begin
                  image.erase_page(l, b.stripes[$].block, b.stripes[$].page);
                end
              end
            end
            default: image.flip_stored(lane, b.stripes[s].block, b.stripes[s].page, bit_index);
          endcase
        end
        scan_and_check($sformatf("random_faults_%0d", round), 180, 0, 5);
      end
    end

    // A replay write that fails after the parser has handed over its last write, so the
    // completion reports WRITE_ERROR and result word 0 must give the same status. The log ends at
    // a stale stripe, which needs no further read once the slow host writes have drained the
    // parser.
    if (want_named("write_error_late")) begin
      reset_env();
      wr_ready_pct = 10;
      wr_err_late = 1;
      laps_at_60(4, old, b);
      for (int s = 0; s < b.stripes.size(); s++) if (s != 2) write_stripe(b, s);
      scan_and_check("write_error_late", 60, 0, 11, StsWriteError);
      if (late_errors == 0) begin
        $display("write_error_late: no replay write was answered after the parser was done");
        errors++;
      end else begin
        $display("write_error_late: %0d replay writes answered with an error after it was done",
                 late_errors);
      end
    end

    // a stale stripe whose lane 0 holds an older lap written with fewer lanes than the stripe
    // before it: the lane count is lane 0's, so the stripe is stale and the log ends there
    if (want_named("stale_fewer_lanes")) begin
      for (int old_lanes = 1; old_lanes <= 2; old_lanes++) begin
        string name;
        name = $sformatf("stale_fewer_lanes_%0d", old_lanes);
        reset_env();
        laps_at_60(old_lanes, old, b);
        if (old.stripes[2].page != b.stripes[2].page) begin
          $display("%s: the older lap has no stripe at page %0d", name, b.stripes[2].page);
          errors++;
        end
        for (int s = 0; s < b.stripes.size(); s++) if (s != 2) write_stripe(b, s);
        scan_and_check(name, 60, 0, 11);
      end
    end

    // Lane 0 of a four-lane log was remapped at 60/2 to its first spare, unsaved, and its own
    // block still holds an older lap written with two lanes. The spare's unit gives the lane count,
    // so lane 1 must be judged against four lanes, not the two of the unit first read.
    if (want_named("spare_lane_count")) begin
      rfdr_ref_scanner probe;
      rfdr_ref_scan_result expected;
      reset_env();
      laps_at_60(2, old, b);
      b.write(image);
      for (int s = 2; s < b.stripes.size(); s++) begin
        if (b.stripes[s].block != 60) continue;
        image.write_page(0, SpareBase, b.stripes[s].page, b.stripes[s].unit(0));
        if (b.stripes[s].page < old.stripes.size())
          image.write_page(0, 60, b.stripes[s].page, old.stripes[b.stripes[s].page].unit(0));
        else image.erase_page(0, 60, b.stripes[s].page);
      end
      probe = new(geometry, image);
      expected = probe.run(60, 0, 11);
      if (expected.entries.size() != 0) begin
        $display("spare_lane_count: the model lists %0d gaps, the spare was not taken",
                 expected.entries.size());
        errors++;
      end
      scan_and_check("spare_lane_count", 60, 0, 11);
    end

    // More stripes whose lane 0 is taken from a spare with another reference than its first read:
    // an older lap of one lane, the unit in the second spare behind a garbled first, a lane of the
    // same stripe dropped and probed against the spare's lane count, and a generation start of a
    // newer epoch over an older lap of four lanes, which moves only the epoch.
    if (want_named("spare_reference")) begin
      for (int variant = 0; variant < 4; variant++) begin
        string name;
        rfdr_ref_scanner probe;
        rfdr_ref_scan_result expected;
        int spare;
        int first_page;
        name  = $sformatf("spare_reference_%0d", variant);
        spare = (variant == 1) ? 1 : 0;
        reset_env();
        old = new_log(60, 0, 10, (variant == 0) ? 1 : ((variant == 3) ? 4 : 2), 1, 32'h0A00_0000);
        fill_log(old, 6, 3000, 6);
        old.write(image);
        if (variant == 3) begin
          b2 = new_log(60, 0, 11, 4, 1, 32'h0000_9000);
          fill_log(b2, 2, 3000, 50);
          b2.write(image);
          b = new_log(60, b2.stripes.size(), 12, 4, 1, b2.next_lsn);
          b.prev_last = b2.last_host;
          fill_log(b, 4, 3000, 50);
        end else begin
          // the new log covers every page of the older lap, so no stale unit shows past its end
          b = new_log(60, 0, 11, 4, 1, 32'h0000_9000);
          fill_log(b, old.stripes.size(), 3000, 50);
        end
        b.write(image);
        first_page = (variant == 3) ? b.stripes[0].page : 2;
        for (int s = 0; s < b.stripes.size(); s++) begin
          if ((b.stripes[s].block != 60) || (b.stripes[s].page < first_page)) continue;
          image.write_page(0, SpareBase + spare, b.stripes[s].page, b.stripes[s].unit(0));
          if (spare == 1) garble(0, SpareBase, b.stripes[s].page);
          if (b.stripes[s].page < old.stripes.size())
            image.write_page(0, 60, b.stripes[s].page, old.stripes[b.stripes[s].page].unit(0));
          else image.erase_page(0, 60, b.stripes[s].page);
        end
        if (variant == 2) garble(2, 60, 2);
        probe = new(geometry, image);
        expected = probe.run(60, 0, 11);
        if ((variant != 2) && (expected.entries.size() != 0)) begin
          $display("%s: the model lists %0d gaps, the spare was not taken", name,
                   expected.entries.size());
          errors++;
        end
        scan_and_check(name, 60, 0, 11);
      end
    end

    // Slow host writes keep every slot full, so each read goes out a stripe ahead and its lanes hold
    // the page until the de-striper frees the slot. A unit dropped near the end makes the probes
    // queue behind such a read.
    if (want_named("held_reads")) begin
      reset_env();
      wr_ready_pct = 25;
      held_cycles = 0;
      b = new_log(20, Pages - 9, 6, 4, 4, 32'h000D_0000);
      fill_log(b, 24, 3000, 6);
      b.write(image);
      garble(3, b.stripes[b.stripes.size() - 4].block, b.stripes[b.stripes.size() - 4].page);
      scan_and_check("held_reads", 20, Pages - 9, 6);
      if (held_cycles == 0) begin
        $display("held_reads: no page was held for a slot, the case is not reached");
        errors++;
      end else begin
        $display("held_reads: lane 0 held a page for its slot in %0d cycles", held_cycles);
      end
    end

    // No table is loaded. On one lane the program at 0/p0 fails, and again in spare 240, so block
    // 0 goes on from p0 in 241. The program at 1/p1 fails, and again in 242, so block 1 goes on
    // from p1 in 243. The probe at 0/p0 leaves 240 taken, lost as it is, so the probe at 1/p1
    // reads 242 and 243 and every record is recovered.
    if (want_named("spare_lost_mark")) begin
      for (int lanes = 1; lanes <= 4; lanes += 3) begin
        for (int lane = 0; lane < lanes; lane += (lanes > 1) ? lanes - 1 : 1) begin
          string name;
          int p0;
          int p1;
          rfdr_ref_log_builder logs[$];
          int kept[$];
          rfdr_ref_gap entries[$];
          name = $sformatf("spare_lost_mark_%0d_lanes_lane_%0d", lanes, lane);
          reset_env();
          logs.delete();
          kept.delete();
          entries.delete();
          p0 = Pages - 4;
          p1 = 3;
          b = new_log(0, Pages - 6, 3, lanes, 4, 32'h0010_0000 + 32'(lanes * 16 + lane) * 32'h100);
          while ((b.stripes.size() == 0) || (b.stripes[$].block == 0) ||
                 (b.stripes[$].page < p1 + 3))
            fill_records(b, 4, 3000, 2);
          b.write(image);
          remap_step(b, lane, 0, p0, 0, SpareBase + 1, SpareBase);
          remap_step(b, lane, 1, p1, 1, SpareBase + 3, SpareBase + 2);
          logs.push_back(b);
          kept.push_back(b.stripes.size());
          run_scan(name, 1'b1, 0, Pages - 6, 3);
          check_result(name, expect_logs(logs, kept, entries), StsOk);
        end
      end
    end

    // On one lane the program at 4/3 fails, and again in spares 240 and 241, and the generation
    // ends in a media fault. The next one starts at 16 and names the last LSN programmed. Its
    // program at 16/2 fails on that lane, so block 16 goes on from page 2 in 242, the lowest
    // spare outside the device's table. The probe at 4/3 leaves both spares taken and uses
    // neither, the torn tail at 4/3 is closed at 16, and the probe at 16/2 reads 242.
    if (want_named("spare_lost_unused")) begin
      for (int lanes = 1; lanes <= 4; lanes += 3) begin
        string name;
        int lane;
        int t;
        bit [31:0] prev;
        rfdr_ref_log_builder logs[$];
        int kept[$];
        rfdr_ref_gap entries[$];
        lane = lanes - 1;
        name = $sformatf("spare_lost_unused_%0d_lanes", lanes);
        reset_env();
        logs.delete();
        kept.delete();
        entries.delete();
        b = new_log(4, 0, 6, lanes, 4, 32'h0011_0000 + 32'(lanes) * 32'h100);
        while (b.stripes.size() < 5) fill_records(b, 4, 3000, 2);
        t = 3;
        for (int s = 0; s <= t; s++) write_stripe(b, s);
        garble(lane, 4, b.stripes[t].page);
        garble(lane, SpareBase, b.stripes[t].page);
        garble(lane, SpareBase + 1, b.stripes[t].page);
        prev = last_before(b, t);
        b2 = new_log(16, 0, 7, lanes, 4, prev + 1);
        b2.prev_last = prev;
        while (b2.stripes.size() < 6) fill_records(b2, 4, 3000, 2);
        b2.write(image);
        remap_step(b2, lane, 16, 2, 16, SpareBase + 2, -1);
        logs.push_back(b);
        logs.push_back(b2);
        kept.push_back(t);
        kept.push_back(b2.stripes.size());
        entries.push_back(gap_entry(CauseTornTail, 1'b1, 4, b.stripes[t].page, prev + 1, prev));
        run_scan(name, 1'b1, 4, 0, 6);
        check_result(name, expect_logs(logs, kept, entries), StsOk);
      end
    end

    // Segments of one block. On one lane the program at 30/63 fails, and again in spare 240, so
    // 241 holds the page. The erase ahead of block 32 fails and takes 242 for the whole block,
    // and the program at 31/2 fails, so block 31 goes on in 243. The probe at 30/63 leaves 240
    // taken. The probe at 31/2 finds block 32's unit in 242, which leaves it unused, and block 32
    // is then found in 242.
    if (want_named("spare_other_block")) begin
      for (int lanes = 1; lanes <= 4; lanes += 3) begin
        for (int lane = 0; lane < lanes; lane += (lanes > 1) ? lanes - 1 : 1) begin
          string name;
          int last_page;
          rfdr_ref_log_builder logs[$];
          int kept[$];
          rfdr_ref_gap entries[$];
          name = $sformatf("spare_other_block_%0d_lanes_lane_%0d", lanes, lane);
          reset_env();
          logs.delete();
          kept.delete();
          entries.delete();
          b = new_log(30, Pages - 2, 5, lanes, 0, 32'h0012_0000 + 32'(lanes * 16 + lane) * 32'h100);
          while ((b.stripes.size() == 0) || (b.stripes[$].block < 32) ||
                 (b.stripes[$].page < 4))
            fill_records(b, 4, 3000, 2);
          b.write(image);
          last_page = b.stripes[$].page;
          remap_step(b, lane, 30, Pages - 1, 30, SpareBase + 1, SpareBase);
          move_to_spare(b, lane, 32, 0, SpareBase + 2);
          for (int page = 0; page <= last_page + 2; page++) garble(lane, 32, page);
          remap_step(b, lane, 31, 2, 31, SpareBase + 3, -1);
          logs.push_back(b);
          kept.push_back(b.stripes.size());
          run_scan(name, 1'b1, 30, Pages - 2, 5);
          check_result(name, expect_logs(logs, kept, entries), StsOk);
        end
      end
    end

    // The generation at 16 fails on its first page on one lane, in block 16 and in 247, the spare
    // of the lane's last table entry, and ends in a media fault. Firmware writes HEAD 32/0 and the
    // next generation starts at 32, naming the last LSN of the generation at block 0. The other
    // lanes of 16/0 hold its generation start. The scan from the checkpoint at block 0 passes over
    // 16/0 to 32 and lists the LSNs dropped at the fault.
    if (want_named("gen_failed_start")) begin
      for (int lanes = 1; lanes <= 4; lanes *= 2) begin
        for (int lane = 0; lane < lanes; lane += (lanes > 1) ? lanes - 1 : 1) begin
          string name;
          rfdr_ref_log_builder failed;
          rfdr_ref_log_builder logs[$];
          int kept[$];
          rfdr_ref_gap entries[$];
          name = $sformatf("gen_failed_start_%0d_lanes_lane_%0d", lanes, lane);
          reset_env();
          logs.delete();
          kept.delete();
          entries.delete();
          for (int i = 0; i < 7; i++) load_entry(lane, 200 + i, 0, SpareBase + i);
          load_entry(lane, 16, 0, SpareBase + 7);
          b = new_log(0, 0, 3, lanes, 4, 32'h0013_0000 + 32'(lanes * 16 + lane) * 32'h100);
          fill_log(b, 4, 3000, 4);
          b.write(image);
          failed = new_log(16, 0, 4, lanes, 4, b.next_lsn);
          failed.prev_last = b.last_host;
          fill_records(failed, 2 * lanes, 3000, 2);
          for (int l = 0; l < lanes; l++) begin
            if (l != lane) image.write_page(l, 16, 0, failed.stripes[0].unit(l));
          end
          garble(lane, 16, 0);
          garble(lane, SpareBase + 7, 0);
          b2 = new_log(32, 0, 5, lanes, 4, failed.next_lsn);
          b2.prev_last = b.last_host;
          fill_log(b2, 3, 3000, 4);
          b2.write(image);
          logs.push_back(b);
          logs.push_back(b2);
          kept.push_back(b.stripes.size());
          kept.push_back(b2.stripes.size());
          entries.push_back(gap_entry(CauseFaultDrop, 1'b1, 32, 0, b.last_host + 1,
                                      failed.next_lsn - 1));
          ckpt.block = 0;
          ckpt.epoch = 3;
          run_scan(name, 1'b0, 0, 0, 0);
          check_result(name, expect_logs(logs, kept, entries), StsOk);
        end
      end
    end

    // Two generations in a row fail on their first page on one lane, at 16 as above and at 32,
    // where the lane has no table entry left, before the generation at 48 names the last LSN
    // programmed. The log at block 0 ends erased, or in a torn tail that the generation at 48
    // closes, listed once.
    if (want_named("gen_failed_twice")) begin
      for (int lanes = 1; lanes <= 4; lanes += 3) begin
        for (int torn = 0; torn < 2; torn++) begin
          string name;
          int lane;
          int t;
          bit [31:0] prev;
          rfdr_ref_log_builder failed;
          rfdr_ref_log_builder failed2;
          rfdr_ref_log_builder logs[$];
          int kept[$];
          rfdr_ref_gap entries[$];
          lane = lanes - 1;
          name = $sformatf("gen_failed_twice_%0d_lanes_torn_%0d", lanes, torn);
          reset_env();
          logs.delete();
          kept.delete();
          entries.delete();
          for (int i = 0; i < 7; i++) load_entry(lane, 200 + i, 0, SpareBase + i);
          load_entry(lane, 16, 0, SpareBase + 7);
          b = new_log(0, 0, 3, lanes, 4, 32'h0014_0000 + 32'(lanes * 16 + torn) * 32'h100);
          fill_log(b, 4, 3000, 4);
          b.write(image);
          t = b.stripes.size();
          prev = b.last_host;
          if (torn != 0) begin
            t = b.stripes.size() - 1;
            prev = last_before(b, t);
            if (lanes == 1) begin
              garble(0, b.stripes[t].block, b.stripes[t].page);
            end else begin
              image.erase_page(2, b.stripes[t].block, b.stripes[t].page);
              image.erase_page(3, b.stripes[t].block, b.stripes[t].page);
            end
          end
          failed = new_log(16, 0, 4, lanes, 4, b.next_lsn);
          failed.prev_last = prev;
          fill_records(failed, 2 * lanes, 3000, 2);
          failed2 = new_log(32, 0, 5, lanes, 4, failed.next_lsn);
          failed2.prev_last = prev;
          fill_records(failed2, 2 * lanes, 3000, 2);
          for (int l = 0; l < lanes; l++) begin
            if (l == lane) continue;
            image.write_page(l, 16, 0, failed.stripes[0].unit(l));
            image.write_page(l, 32, 0, failed2.stripes[0].unit(l));
          end
          garble(lane, 16, 0);
          garble(lane, SpareBase + 7, 0);
          garble(lane, 32, 0);
          b2 = new_log(48, 0, 6, lanes, 4, failed2.next_lsn);
          b2.prev_last = prev;
          fill_log(b2, 3, 3000, 4);
          b2.write(image);
          logs.push_back(b);
          logs.push_back(b2);
          kept.push_back(t);
          kept.push_back(b2.stripes.size());
          if (torn != 0) begin
            entries.push_back(gap_entry(CauseTornTail, 1'b1, b.stripes[t].block,
                                        b.stripes[t].page, prev + 1, prev));
          end
          entries.push_back(gap_entry(CauseFaultDrop, 1'b1, 48, 0, prev + 1, failed2.next_lsn - 1));
          ckpt.block = 0;
          ckpt.epoch = 3;
          run_scan(name, 1'b0, 0, 0, 0);
          check_result(name, expect_logs(logs, kept, entries), StsOk);
        end
      end
    end

    // The log ends erased in block 20, and a generation started at 32 behind it was torn on its
    // first page, one lane garbled and the lanes from 2 on erased. The search passes over 32/0 to
    // 48/0, which is erased or holds an older lap's generation start, and the scan ends at the
    // end of the log at block 20 as it does without the torn page.
    if (want_named("gen_torn_page0")) begin
      for (int lanes = 1; lanes <= 4; lanes += 3) begin
        for (int variant = 0; variant < 2; variant++) begin
          string name;
          int lane;
          rfdr_ref_log_builder torn;
          rfdr_ref_log_builder logs[$];
          int kept[$];
          rfdr_ref_gap entries[$];
          lane = lanes - 1;
          name = $sformatf("gen_torn_page0_%0d_lanes_variant_%0d", lanes, variant);
          reset_env();
          logs.delete();
          kept.delete();
          entries.delete();
          if (variant == 1) begin
            old = new_log(48, 0, 2, lanes, 4, 32'h0700_0000);
            fill_log(old, 2, 3000, 4);
            old.write(image);
          end
          b = new_log(20, 0, 6, lanes, 4, 32'h0015_0000 + 32'(lanes * 16 + variant) * 32'h100);
          fill_log(b, 4, 3000, 4);
          b.write(image);
          torn = new_log(32, 0, 7, lanes, 4, b.next_lsn);
          torn.prev_last = b.last_host;
          fill_records(torn, 2 * lanes, 3000, 2);
          for (int l = 0; (l < 2) && (l < lane); l++) begin
            image.write_page(l, 32, 0, torn.stripes[0].unit(l));
          end
          garble(lane, 32, 0);
          logs.push_back(b);
          kept.push_back(b.stripes.size());
          run_scan(name, 1'b1, 20, 0, 6);
          check_result(name, expect_logs(logs, kept, entries), StsOk);
        end
      end
    end

    // scan rate: a clean four-lane 2 MiB log, no host backpressure, 200 cycles of host latency
    if (want("scan_rate")) begin
      real mbps;
      int  errors_before;
      errors_before = errors;
      reset_env();
      other_pct = 0;
      wr_ready_pct = 100;
      rsp_latency_min = 200;
      rsp_latency_max = 200;
      b = new_log(64, 0, 1, 4, 1, 32'h0001_0000);
      while (b.stripes.size() < 127) begin
        void'(b.host(4'($urandom_range(0, 15)), 4'd2, payload($urandom_range(256, 4096))));
        if ((b.stripes.size() % 16 == 15) && (b.open != null) && (b.open.data.size() > 12000))
          b.commit();
      end
      b.commit();
      b.write(image);
      scan_and_check("scan_rate", 64, 0, 1);
      mbps = real'(b.stripes.size()) * 4.0 * 4096.0 * 96.0 / real'(scan_cycles);
      $display("scan_rate: %0d page reads on lane 0, its last data beat %0d cycles before the end",
               g_lane_model[0].page_reads, scan_end - g_lane_model[0].last_beat);
      $display(
          "scan_rate: %0d stripes (%0d bytes read) in %0d cycles = %0.1f MB/s, target 720 MB/s",
          b.stripes.size(), b.stripes.size() * 4 * 4096, scan_cycles, mbps);
      if (mbps < 720.0) begin
        $display("scan_rate: below the target");
        errors++;
      end
    end

    tb_unit_pkg::finish_test(errors);
  end

endmodule
