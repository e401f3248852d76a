module tb_rfdr_lane_engine;
  import rfdr_pkg::*;
  import tb_stripe_pkg::*;

  localparam int unsigned Lane = 1;
  localparam int unsigned SpareFirst = 200;

  logic        clk;
  logic        rst_n;

  flash_req_t  flash_req;
  flash_rsp_t  flash_rsp;
  flash_req_t  model_req;
  flash_rsp_t  model_rsp;
  logic        prog_valid;
  logic        prog_ready;
  prog_cmd_t   prog;
  logic        prog_go;
  logic        prog_drop;
  int unsigned go_wait;
  logic        wdata_valid;
  logic        wdata_ready;
  logic [31:0] wdata;
  logic        done_valid;
  prog_done_t  done;
  logic        replay_req;
  logic        map_req_valid;
  map_req_t    map_req;
  logic        map_rsp_valid;
  block_t      map_rsp_block;
  logic        spare_req_valid;
  map_req_t    spare_req;
  logic        spare_rsp_valid;
  spare_rsp_t  spare_rsp;
  logic        erase_valid;
  logic        erase_ready;
  block_t      erase_block;
  logic        erase_done_valid;
  erase_done_t erase_done;
  logic        rd_cmd_valid;
  logic        rd_cmd_ready;
  read_cmd_t   rd_cmd;
  logic        rd_valid;
  logic        rd_ready;
  fl_beat_t    rd;
  logic        rd_sts_valid;
  read_sts_t   rd_sts;
  logic        idle;

  // run settings and results
  int unsigned units;
  int unsigned seed;
  bit          do_reset;
  bit          do_stall;
  logic [3:0]  stall;
  logic        rd_offered;
  logic        sts_offered;
  int unsigned stalled_cycles;
  int unsigned stall_run;
  longint      cycle;
  int          errors;

  // unit under way
  logic [31:0] beats         [$];
  int unsigned beat_index;
  bit          feeding;
  int unsigned remap         [int unsigned];
  int unsigned spares_left;
  int unsigned spares_taken;
  int unsigned spare_wait;
  int unsigned fail_extra;
  int unsigned replays;
  int unsigned done_count;
  bit          done_fail;
  int unsigned erases_done;
  int unsigned reads_done;
  int unsigned read_beat;
  int unsigned read_key;
  byte unsigned crc_buffer   [65536];
  prog_cmd_t   prog_queue    [$];
  read_cmd_t   read_queue    [$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  rfdr_lane_engine #(
      .Lane(Lane)
  ) u_lane (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flash_req_o       (flash_req),
      .flash_rsp_i       (flash_rsp),
      .prog_valid_i      (prog_valid),
      .prog_ready_o      (prog_ready),
      .prog_i            (prog),
      .prog_go_i         (prog_go),
      .prog_drop_i       (prog_drop),
      .wdata_valid_i     (wdata_valid),
      .wdata_ready_o     (wdata_ready),
      .wdata_i           (wdata),
      .done_valid_o      (done_valid),
      .done_o            (done),
      .replay_req_o      (replay_req),
      .map_req_valid_o   (map_req_valid),
      .map_req_o         (map_req),
      .map_rsp_valid_i   (map_rsp_valid),
      .map_rsp_block_i   (map_rsp_block),
      .spare_req_valid_o (spare_req_valid),
      .spare_req_o       (spare_req),
      .spare_rsp_valid_i (spare_rsp_valid),
      .spare_rsp_i       (spare_rsp),
      .erase_valid_i     (erase_valid),
      .erase_ready_o     (erase_ready),
      .erase_block_i     (erase_block),
      .erase_done_valid_o(erase_done_valid),
      .erase_done_o      (erase_done),
      .rd_cmd_valid_i    (rd_cmd_valid),
      .rd_cmd_ready_o    (rd_cmd_ready),
      .rd_cmd_i          (rd_cmd),
      .rd_valid_o        (rd_valid),
      .rd_ready_i        (rd_ready),
      .rd_o              (rd),
      .rd_sts_valid_o    (rd_sts_valid),
      .rd_sts_o          (rd_sts),
      .idle_o            (idle)
  );

  tb_stripe_flash #(
      .Lane(Lane)
  ) u_flash (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_i         (model_req),
      .rsp_o         (model_rsp),
      .program_tail_i(942),
      .read_time_i   (ProgramCycles),
      .erase_time_i  (3000)
  );

  // With +stall, each stream of the channel (command, write, read, status) is held back at random
  // in a quarter of the cycles. The lane's own streams lose their ready, and the model's streams
  // are delayed before they are offered, because an offered read beat or status stays valid.
  always @(posedge clk) begin
    stall       <= do_stall ? 4'($urandom) & 4'($urandom) : '0;
    rd_offered  <= flash_rsp.rd_valid && !flash_req.rd_ready;
    sts_offered <= flash_rsp.sts_valid && !flash_req.sts_ready;
  end

  always_comb begin
    flash_rsp           = model_rsp;
    flash_rsp.cmd_ready = model_rsp.cmd_ready && !stall[0];
    flash_rsp.wr_ready  = model_rsp.wr_ready && !stall[1];
    flash_rsp.rd_valid  = model_rsp.rd_valid && (!stall[2] || rd_offered);
    flash_rsp.sts_valid = model_rsp.sts_valid && (!stall[3] || sts_offered);
  end

  always_comb begin
    model_req           = flash_req;
    model_req.cmd_valid = flash_req.cmd_valid && !stall[0];
    model_req.wr_valid  = flash_req.wr_valid && !stall[1];
    model_req.rd_ready  = flash_req.rd_ready && (!stall[2] || rd_offered);
    model_req.sts_ready = flash_req.sts_ready && (!stall[3] || sts_offered);
  end

  // write stalls between two beats of a unit, which the model counts as gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      stall_run = 0;
    end else if (model_rsp.wr_ready && u_flash.prog_beats != 0) begin
      if (model_req.wr_valid) begin
        stalled_cycles += stall_run;
        stall_run = 0;
      end else if (stall[1]) begin
        stall_run++;
      end
    end
  end

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 5000000) begin
      $display("ERROR: watchdog at cycle %0d: program state %0d, beat %0d of %0d, %0d done",
               cycle, u_lane.pg_state_q, beat_index, beats.size(), done_count);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  function automatic int unsigned physical(int unsigned block, int unsigned page);
    int unsigned key;
    key = page_key(Lane, block, page);
    return remap.exists(key) ? remap[key] : block;
  endfunction

  // unit data from the writer side, sent again in full on a replay
  assign wdata_valid = feeding && beat_index < beats.size();
  assign wdata       = wdata_valid ? beats[beat_index] : 'x;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= 0;
    end else begin
      if (prog_valid && prog_ready) begin
        beat_index <= 0;
      end else if (replay_req) begin
        if (beat_index != beats.size()) fail("replay before the unit was sent");
        beat_index <= 0;
        replays++;
      end else if (wdata_valid && wdata_ready) begin
        beat_index <= beat_index + 1;
      end
    end
  end

  // space manager side: address lookups next cycle, spares after a few cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rsp_valid   <= 1'b0;
      spare_rsp_valid <= 1'b0;
      spare_wait = 0;
    end else begin
      map_rsp_valid <= map_req_valid;
      map_rsp_block <= 16'(physical(32'(map_req.block), 32'(map_req.page)));
      spare_rsp_valid <= 1'b0;
      if (spare_req_valid) begin
        spare_wait = $urandom_range(6, 1);
      end else if (spare_wait != 0) begin
        spare_wait--;
        if (spare_wait == 0) begin
          spare_rsp_valid <= 1'b1;
          if (spares_left != 0) begin
            int unsigned spare;
            spare = SpareFirst + spares_taken;
            spares_left--;
            spares_taken++;
            for (int unsigned page = 32'(spare_req.page); page < PagesPerBlock; page++) begin
              remap[page_key(Lane, 32'(spare_req.block), page)] = spare;
            end
            if (fail_extra != 0) begin
              fail_set[page_key(Lane, spare, 32'(spare_req.page))] = 1'b1;
              fail_extra--;
            end
            spare_rsp <= '{ok: 1'b1, spare: 16'(spare)};
          end else begin
            spare_rsp <= '{ok: 1'b0, spare: '0};
          end
        end
      end
      if (done_valid) begin
        done_count++;
        done_fail = done.fail;
      end
      if (erase_done_valid) begin
        if (erase_done.fail) fail("erase reported a failure");
        erases_done++;
      end
    end
  end

  // read-back checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ready  <= 1'b0;
      read_beat = 0;
    end else begin
      rd_ready <= $urandom_range(99) < 85;
      if (rd_valid && rd_ready) begin
        if (rd.data !== flash_pages[read_key][read_beat]) begin
          fail($sformatf("read beat %0d: %08x, stored %08x", read_beat, rd.data,
                         flash_pages[read_key][read_beat]));
        end
        if (rd.last != (read_beat == UnitWords - 1)) fail("read last flag");
        read_beat = (read_beat + 1) % UnitWords;
      end
      if (rd_sts_valid) begin
        int unsigned crc;
        for (int unsigned b = 0; b < BodyBytes; b++) begin
          crc_buffer[b] = flash_pages[read_key][b/4][8*(b%4)+:8];
        end
        crc = tb_zlib_crc32(crc_buffer, BodyBytes);
        if (rd_sts.fail || rd_sts.body_crc != crc) begin
          fail($sformatf("read status fail %0b crc %08x, expected %08x", rd_sts.fail,
                         rd_sts.body_crc, crc));
        end
        reads_done++;
      end
    end
  end

  // outputs stay low in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 2) begin
      if (prog_ready || wdata_ready || done_valid || replay_req || map_req_valid ||
          spare_req_valid || erase_ready || erase_done_valid || rd_cmd_ready || rd_valid ||
          rd_sts_valid || flash_req.cmd_valid || flash_req.wr_valid || flash_req.rd_ready ||
          flash_req.sts_ready) begin
        fail("a valid or ready output is high in reset");
      end
    end
  end

  // expected page from the spec's unit layout, with an independent trailer encoder
  function automatic void expected_unit(input byte unsigned body[], input trl_fields_t t,
                                        output unit_t unit);
    logic [55:0] fields[4];
    int unsigned crc;
    for (int unsigned b = 0; b < BodyBytes; b++) begin
      crc_buffer[b] = (b < body.size()) ? body[b] : 8'hFF;
    end
    crc = tb_zlib_crc32(crc_buffer, BodyBytes);
    for (int unsigned w = 0; w < BodyBytes / 4; w++) begin
      unit[w] = {crc_buffer[4*w+3], crc_buffer[4*w+2], crc_buffer[4*w+1], crc_buffer[4*w]};
    end
    fields[0] = {8'h5A, t.epoch, t.first_lsn};
    fields[1] = {t.page, t.block, t.last_lsn};
    fields[2] = {2'b00, t.flags.eob, t.flags.gen_start, t.lane_count_m1, 2'(Lane), t.first_hdr,
                 crc};
    fields[3] = {4'h0, t.seg_log2, t.valid_bytes, t.prev_last_lsn};
    for (int unsigned w = 0; w < 4; w++) begin
      logic [63:0] word;
      word = hsiao_word(fields[w]);
      unit[BodyBytes/4+2*w]   = word[31:0];
      unit[BodyBytes/4+2*w+1] = word[63:32];
    end
  endfunction

  // one unit: fails 0 to 2 pass on a spare, 3 exhaust the two spares, 4 finds the pool empty
  task automatic program_unit(int unsigned index, output bit cut);
    byte unsigned body[];
    trl_fields_t  t;
    int unsigned  fails;
    int unsigned  pick;
    int unsigned  key;
    unit_t        unit;
    longint       start;
    int unsigned  cut_at;
    bit           expect_fail;

    body = new[$urandom_range(99) < 10 ? $urandom_range(4, 1) : $urandom_range(BodyBytes, 1)];
    foreach (body[b]) body[b] = 8'($urandom);
    t                = '0;
    t.first_lsn      = $urandom();
    t.last_lsn       = $urandom();
    t.epoch          = 16'($urandom);
    t.block          = 16'($urandom_range(40));
    t.page           = 8'(index % PagesPerBlock);
    t.lane           = 2'(Lane);
    t.lane_count_m1  = 2'($urandom_range(3, 1));
    t.first_hdr      = 16'($urandom);
    t.valid_bytes    = 16'($urandom);
    t.flags          = 2'($urandom);
    t.prev_last_lsn  = $urandom();
    t.seg_log2       = 4'($urandom_range(4));

    pick  = $urandom_range(99);
    fails = pick < 70 ? 0 : pick < 85 ? 1 : pick < 93 ? 2 : pick < 97 ? 3 : 4;
    spares_left = (fails == 4) ? 0 : 2;
    expect_fail = fails >= 3;
    fail_extra  = (fails == 0 || fails == 4) ? 0 : fails - 1;
    if (fails != 0) fail_set[page_key(Lane, physical(32'(t.block), 32'(t.page)), 32'(t.page))] = 1'b1;

    beats.delete();
    for (int unsigned w = 0; w < (body.size() + 3) / 4; w++) begin
      logic [31:0] beat;
      beat = $urandom();
      for (int unsigned b = 0; b < 4; b++) begin
        if (4 * w + b < body.size()) beat[8*b+:8] = body[4*w+b];
      end
      beats.push_back(beat);
    end

    feeding = 1'b1;
    prog_queue.push_back('{body_bytes: 13'(body.size()), trailer: t});

    start  = cycle;
    cut    = 1'b0;
    cut_at = 700 + 400 * (index % 5);
    done_count = 0;
    while (done_count == 0) begin
      @(posedge clk);
      if (do_reset && index % 7 == 3 && cycle - start == longint'(cut_at)) begin
        cut = 1'b1;
        break;
      end
    end
    feeding = 1'b0;
    if (cut) begin
      prog_queue.delete();
      read_queue.delete();
      fail_set.delete(page_key(Lane, physical(32'(t.block), 32'(t.page)), 32'(t.page)));
      fail_extra = 0;
      return;
    end

    if (done_fail != expect_fail) begin
      fail($sformatf("unit %0d with %0d planned fails reported fail %0b", index, fails,
                     done_fail));
    end
    if (!expect_fail) begin
      key = page_key(Lane, physical(32'(t.block), 32'(t.page)), 32'(t.page));
      expected_unit(body, t, unit);
      if (!flash_pages.exists(key)) begin
        fail($sformatf("unit %0d: nothing programmed at block %0d", index,
                       physical(32'(t.block), 32'(t.page))));
      end else begin
        int unsigned bad;
        bad = 0;
        for (int unsigned w = 0; w < UnitWords; w++) begin
          if (flash_pages[key][w] !== unit[w]) begin
            if (bad < 4) begin
              fail($sformatf("unit %0d beat %0d: %08x, expected %08x", index, w,
                             flash_pages[key][w], unit[w]));
            end
            bad++;
          end
        end
      end

      // read it back, by logical or by physical address
      if ($urandom_range(1) == 0) begin
        read_key = key;
        if ($urandom_range(1) == 0) begin
          read_queue.push_back('{block: 16'(physical(32'(t.block), 32'(t.page))), page: t.page,
                                 physical: 1'b1});
        end else begin
          read_queue.push_back('{block: t.block, page: t.page, physical: 1'b0});
        end
        begin
          int unsigned reads_before;
          reads_before = reads_done;
          while (reads_done == reads_before) @(posedge clk);
        end
      end
    end
    fail_set.delete(page_key(Lane, physical(32'(t.block), 32'(t.page)), 32'(t.page)));
  endtask

  // command drivers, go one to twelve cycles after the command is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_valid   <= 1'b0;
      rd_cmd_valid <= 1'b0;
      prog_go      <= 1'b0;
      prog_drop    <= 1'b0;
      go_wait = 0;
    end else begin
      prog_go <= 1'b0;
      if (go_wait != 0) begin
        go_wait--;
        if (go_wait == 0) prog_go <= 1'b1;
      end
      if (prog_valid && prog_ready) begin
        prog_valid <= 1'b0;
        go_wait = $urandom_range(12, 1);
      end
      if ((!prog_valid || prog_ready) && prog_queue.size() != 0) begin
        prog       <= prog_queue.pop_front();
        prog_valid <= 1'b1;
      end
      if (rd_cmd_valid && rd_cmd_ready) rd_cmd_valid <= 1'b0;
      if ((!rd_cmd_valid || rd_cmd_ready) && read_queue.size() != 0) begin
        rd_cmd       <= read_queue.pop_front();
        rd_cmd_valid <= 1'b1;
      end
    end
  end

  // erases of blocks outside the ones programmed, beside the programs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_valid <= 1'b0;
    end else begin
      if (erase_valid && erase_ready) erase_valid <= 1'b0;
      if (!erase_valid && $urandom_range(3999) == 0) begin
        erase_valid <= 1'b1;
        erase_block <= 16'(100 + $urandom_range(50));
      end
    end
  end

  initial begin
    int unsigned cuts;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("units=%d", units)) units = 60;
    do_reset = $test$plusargs("reset");
    do_stall = $test$plusargs("stall");
    stalled_cycles = 0;
    void'($urandom(seed));
    cycle        = 0;
    errors       = 0;
    model_errors = 0;
    spares_taken = 0;
    replays      = 0;
    erases_done  = 0;
    reads_done   = 0;
    cuts         = 0;
    feeding      = 1'b0;
    gap_cycles[Lane] = 0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int unsigned index = 0; index < units; index++) begin
      bit cut;
      program_unit(index, cut);
      if (cut) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        cuts++;
        @(posedge clk);
      end
    end
    repeat (20000) @(posedge clk);

    $display("%0d units, %0d replays, %0d spares, %0d reads, %0d erases, %0d resets, %0d stalls",
             units, replays, spares_taken, reads_done, erases_done, cuts, stalled_cycles);
    if (gap_cycles[Lane] != stalled_cycles) begin
      fail($sformatf("%0d cycles without a beat inside a unit, %0d of them stalled by the channel",
                     gap_cycles[Lane], stalled_cycles));
    end
    if (do_stall && stalled_cycles == 0) fail("no write beat was stalled");
    if (replays == 0) fail("no replay happened");
    if (erases_done == 0) fail("no erase ran");
    if (reads_done == 0) fail("no read ran");
    if (do_reset && cuts == 0) fail("no reset in mid-unit");
    errors += model_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
  end

endmodule
