module tb_rfdr_stripe_writer;
  import rfdr_pkg::*;
  import tb_stripe_pkg::*;

  localparam int unsigned RingSize = 65536;
  localparam int unsigned RingMask = RingSize - 1;

  // staging port behaviour: always ready, random ready, or the token arbiter with framer writes
  localparam int unsigned StgReady = 0;
  localparam int unsigned StgRandom = 1;
  localparam int unsigned StgToken = 2;

  logic                                  clk;
  logic                                  rst_n;

  // writer ports
  mode_t                                 mode;
  logic                                  mode_set;
  lsn_t                                  next_lsn;
  logic                                  lsn_wr;
  logic                                  rpt_valid;
  logic                                  rpt_ready;
  rec_rpt_t                              rpt;
  pos_t                                  wr_pos;
  pos_t                                  restart_pos;
  logic                                  stg_valid;
  logic                                  stg_ready;
  stg_req_t                              stg;
  logic                                  stg_rvalid;
  logic        [    255:0]               stg_rdata;
  logic                                  loc_valid;
  stripe_loc_t                           loc;
  logic                                  loc_take;
  logic        [Lanes-1:0]               prog_valid;
  logic        [Lanes-1:0]               prog_ready;
  prog_cmd_t   [Lanes-1:0]               prog;
  logic        [Lanes-1:0]               prog_go;
  logic        [Lanes-1:0]               prog_drop;
  logic        [Lanes-1:0]               wdata_valid;
  logic        [Lanes-1:0]               wdata_ready;
  logic        [Lanes-1:0][31:0]         wdata;
  logic        [Lanes-1:0]               done_valid;
  prog_done_t  [Lanes-1:0]               done;
  logic        [Lanes-1:0]               replay_req;
  pos_t                                  prog_pos;
  logic                                  stripe_done;
  logic                                  media_fault;
  logic                                  fault_start;
  logic                                  erase_fault;
  logic                                  writer_idle;

  // lane ports
  flash_req_t  [Lanes-1:0]               flash_req;
  flash_rsp_t  [Lanes-1:0]               flash_rsp;
  logic        [Lanes-1:0]               map_req_valid;
  map_req_t    [Lanes-1:0]               map_req;
  logic        [Lanes-1:0]               map_rsp_valid;
  block_t      [Lanes-1:0]               map_rsp_block;
  logic        [Lanes-1:0]               spare_req_valid;
  map_req_t    [Lanes-1:0]               spare_req;
  logic        [Lanes-1:0]               spare_rsp_valid;
  spare_rsp_t  [Lanes-1:0]               spare_rsp;
  logic        [Lanes-1:0]               erase_valid;
  logic        [Lanes-1:0]               erase_ready;
  block_t      [Lanes-1:0]               erase_block;
  logic        [Lanes-1:0]               erase_done_valid;
  erase_done_t [Lanes-1:0]               erase_done;
  logic        [Lanes-1:0]               rd_cmd_valid;
  logic        [Lanes-1:0]               rd_cmd_ready;
  read_cmd_t   [Lanes-1:0]               rd_cmd;
  logic        [Lanes-1:0]               rd_valid;
  logic        [Lanes-1:0]               rd_ready;
  fl_beat_t    [Lanes-1:0]               rd;
  logic        [Lanes-1:0]               rd_sts_valid;
  read_sts_t   [Lanes-1:0]               rd_sts;
  logic        [Lanes-1:0]               lane_idle;
  logic        [Lanes-1:0]               lane_retrying;

  // run settings
  int unsigned                           seed;
  int unsigned                           stg_mode;
  int unsigned                           stg_ready_pct;
  int unsigned                           bursts_per_phase;
  int unsigned                           program_tail;
  int unsigned                           read_time;
  int unsigned                           erase_time;
  int unsigned                           framer_rate;
  int unsigned                           rpt_pct;
  int unsigned                           loc_pct;
  longint                                max_cycles;
  string                                 lane_plan;
  bit                                    do_faults;
  bit                                    do_fault_mode;
  bit                                    do_reset_retry;
  bit                                    do_pool;
  bit                                    do_ahead;
  bit                                    do_erase;
  bit                                    do_idle_fault;
  bit                                    lsn_after_mode;
  bit                                    lsn_before_fault;
  bit                                    lsn_behind;
  bit                                    fail_first;
  int unsigned                           append_gap;
  int unsigned                           held_fails;
  int unsigned                           erase_drops;
  int unsigned                           resets_in_retry;
  int unsigned                           early_modes;
  bit                                    do_reset;
  bit                                    do_wrap;
  bit                                    do_reads;
  bit                                    framer_full;
  int unsigned                           queue_low     [Lanes];

  longint                                cycle;
  int                                    errors;

  // stream of the current phase
  record_t                               records       [$];
  byte unsigned                          phase_bytes   [$];
  stripe_t                               expected      [$];
  int unsigned                           phase_base;
  int unsigned                           seq_pos;
  int unsigned                           next_lsn_value;
  int unsigned                           lanes_now;
  int unsigned                           gen_open;
  bit                                    gen_next;
  int unsigned                           gen_prev_lsn;
  int unsigned                           prev_last_lsn;
  byte unsigned                          crc_buffer    [65536];

  // framer model
  bit                                    framer_on;
  int unsigned                           frame_index;
  int unsigned                           frame_offset;
  int unsigned                           written_pos;
  rec_rpt_t                              report_queue  [$];
  int unsigned                           phantom_lines;
  int unsigned                           line_bytes;
  byte unsigned                          ring          [RingSize];

  // staging model
  logic                                  grant_writer_q;
  logic                                  grant_phantom_q;
  logic                                  last_writer_q;
  logic                                  random_ready_q;
  logic        [      2:0]               rvalid_pipe;
  logic        [      2:0][255:0]        rdata_pipe;
  bit                                    read_window   [64];
  int unsigned                           read_window_count;
  int unsigned                           read_window_max;
  int unsigned                           reads_this_stripe;
  int unsigned                           stripe_line;
  int unsigned                           stripe_lines;
  int unsigned                           replays_this_stripe;
  bit                                    stripe_known;
  int unsigned                           phase_first_take;
  int unsigned                           take_count;

  // space manager stub
  loc_t                                  head;
  loc_t                                  loc_log       [$];
  bit                                    gen_flag_next;
  int unsigned                           remap         [int unsigned];
  int unsigned                           spares_used   [Lanes];
  int unsigned                           spare_budget  [Lanes];
  int unsigned                           spare_wait    [Lanes];
  map_req_t                              spare_pending [Lanes];
  int unsigned                           fail_extra    [int unsigned];
  int unsigned                           fail_plan     [int unsigned];
  int unsigned                           hold_plan     [int unsigned];
  int unsigned                           hold_key;
  bit                                    hold_armed;
  longint                                hold_since;
  int unsigned                           replays_seen;
  int unsigned                           withdraws_seen;
  int unsigned                           drops_seen;
  int unsigned                           erases_sent   [Lanes];
  int unsigned                           erases_done   [Lanes];
  int unsigned                           erase_gap     [Lanes];

  // read-back
  read_cmd_t                             read_queue    [Lanes][$];
  int unsigned                           read_keys     [Lanes][$];
  int unsigned                           read_flight   [Lanes][$];
  int unsigned                           read_beat     [Lanes];
  int unsigned                           reads_checked;
  int unsigned                           rd_ready_pct;

  // pipeline latency around the programs
  longint                                data_done     [$];
  bit                                    data_idle     [$];
  int unsigned                           data_ptr;
  int unsigned                           launch_count;
  int unsigned                           command_lane0;
  longint                                last_status;
  int unsigned                           start_latency_max;
  int unsigned                           start_latency_count;
  int unsigned                           release_latency_max;
  pos_t                                  prog_pos_seen;

  // stripes programmed on every active lane, each reported by one stripe_done pulse
  int unsigned                           takes_seen;
  int unsigned                           take_lanes    [int unsigned];
  bit          [Lanes-1:0]               programmed    [int unsigned];
  int unsigned                           lane_stripe   [Lanes];
  longint                                done_due      [$];
  int unsigned                           done_pulses;

  // coverage
  int unsigned                           cov_eob_mod   [5][16];
  int unsigned                           cov_full      [5];
  int unsigned                           cov_eob       [5];
  int unsigned                           cov_span      [5];
  int unsigned                           cov_zero      [5];
  int unsigned                           cov_straddle  [5];
  int unsigned                           cov_exact     [5];
  int unsigned                           cov_178;
  int unsigned                           stripes_checked;
  int unsigned                           units_checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // devices under test
  rfdr_stripe_writer u_writer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .mode_i       (mode),
      .mode_set_i   (mode_set),
      .next_lsn_i   (next_lsn),
      .lsn_wr_i     (lsn_wr),
      .rpt_valid_i  (rpt_valid),
      .rpt_ready_o  (rpt_ready),
      .rpt_i        (rpt),
      .wr_pos_i     (wr_pos),
      .seq_pos_i    (restart_pos),
      .stg_valid_o  (stg_valid),
      .stg_ready_i  (stg_ready),
      .stg_o        (stg),
      .stg_rvalid_i (stg_rvalid),
      .stg_rdata_i  (stg_rdata),
      .loc_valid_i  (loc_valid),
      .loc_i        (loc),
      .loc_take_o   (loc_take),
      .prog_valid_o (prog_valid),
      .prog_ready_i (prog_ready),
      .prog_o       (prog),
      .prog_go_o    (prog_go),
      .prog_drop_o  (prog_drop),
      .wdata_valid_o(wdata_valid),
      .wdata_ready_i(wdata_ready),
      .wdata_o      (wdata),
      .done_valid_i (done_valid),
      .done_i       (done),
      .replay_req_i (replay_req),
      .erase_fault_i(erase_fault),
      .prog_pos_o   (prog_pos),
      .stripe_done_o(stripe_done),
      .media_fault_o(media_fault),
      .fault_start_o(fault_start),
      .idle_o       (writer_idle)
  );

  rfdr_stripe_deal_check u_deal_check (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (u_writer.u_deal.start_i),
      .mask_i       (u_writer.u_deal.mask_i),
      .lanes_i      (u_writer.u_deal.lanes_i),
      .line_i       (u_writer.u_deal.line_i),
      .valid_bytes_i(u_writer.u_deal.valid_bytes_i),
      .groups_i     (u_writer.u_deal.groups_i),
      .lines_i      (u_writer.u_deal.lines_i),
      .start_hold_i (u_writer.u_deal.start_hold_i),
      .release_i    (u_writer.u_deal.release_i),
      .withdraw_i   (u_writer.u_deal.withdraw_i),
      .stg_valid_i  (stg_valid),
      .stg_ready_i  (stg_ready),
      .stg_i        (stg),
      .stg_rvalid_i (stg_rvalid),
      .stg_rdata_i  (stg_rdata),
      .wdata_valid_i(wdata_valid),
      .wdata_ready_i(wdata_ready),
      .wdata_i      (wdata),
      .busy_i       (u_writer.u_deal.busy_o),
      .extract_i    (u_writer.u_deal.extract)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    rfdr_lane_engine #(
        .Lane(lane)
    ) u_lane (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .flash_req_o       (flash_req[lane]),
        .flash_rsp_i       (flash_rsp[lane]),
        .prog_valid_i      (prog_valid[lane]),
        .prog_ready_o      (prog_ready[lane]),
        .prog_i            (prog[lane]),
        .prog_go_i         (prog_go[lane]),
        .prog_drop_i       (prog_drop[lane]),
        .wdata_valid_i     (wdata_valid[lane]),
        .wdata_ready_o     (wdata_ready[lane]),
        .wdata_i           (wdata[lane]),
        .done_valid_o      (done_valid[lane]),
        .done_o            (done[lane]),
        .replay_req_o      (replay_req[lane]),
        .map_req_valid_o   (map_req_valid[lane]),
        .map_req_o         (map_req[lane]),
        .map_rsp_valid_i   (map_rsp_valid[lane]),
        .map_rsp_block_i   (map_rsp_block[lane]),
        .spare_req_valid_o (spare_req_valid[lane]),
        .spare_req_o       (spare_req[lane]),
        .spare_rsp_valid_i (spare_rsp_valid[lane]),
        .spare_rsp_i       (spare_rsp[lane]),
        .erase_valid_i     (erase_valid[lane]),
        .erase_ready_o     (erase_ready[lane]),
        .erase_block_i     (erase_block[lane]),
        .erase_done_valid_o(erase_done_valid[lane]),
        .erase_done_o      (erase_done[lane]),
        .rd_cmd_valid_i    (rd_cmd_valid[lane]),
        .rd_cmd_ready_o    (rd_cmd_ready[lane]),
        .rd_cmd_i          (rd_cmd[lane]),
        .rd_valid_o        (rd_valid[lane]),
        .rd_ready_i        (rd_ready[lane]),
        .rd_o              (rd[lane]),
        .rd_sts_valid_o    (rd_sts_valid[lane]),
        .rd_sts_o          (rd_sts[lane]),
        .idle_o            (lane_idle[lane])
    );

    assign lane_retrying[lane] = u_lane.spares_used_q != '0 && !prog_ready[lane];

    tb_stripe_flash #(
        .Lane(lane)
    ) u_flash (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .req_i         (flash_req[lane]),
        .rsp_o         (flash_rsp[lane]),
        .program_tail_i(program_tail),
        .read_time_i   (read_time),
        .erase_time_i  (erase_time)
    );
  end

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // framer model: writes the stream into the ring below the admission limit and reports headers
  function automatic bit admitted(record_t r, int unsigned pos);
    int unsigned capacity;
    int unsigned window;
    capacity = lanes_now * BodyBytes;
    window   = (2 * capacity + 8 * 256 < RingSize - 64) ? 2 * capacity + 8 * 256 : RingSize - 64;
    if (r.rtype == 32'(RecCommit) || r.rtype == 32'(RecEob)) window = RingSize - 32;
    return distance(pos, prog_pos) < int'(window);
  endfunction

  always @(posedge clk) begin
    if (rst_n && framer_on) begin
      int unsigned budget;
      if (framer_full) budget = framer_rate;
      else budget = ($urandom_range(99) < 10) ? 0 : $urandom_range(framer_rate, 1);
      while (budget != 0 && frame_index < records.size()) begin
        record_t     r;
        int unsigned pos;
        r   = records[frame_index];
        pos = r.pos + frame_offset;
        if (!admitted(r, pos)) break;
        ring[pos&RingMask] = phase_bytes[pos-phase_base];
        written_pos = pos + 1;
        frame_offset++;
        budget--;
        line_bytes++;
        if (line_bytes == 32 && stg_mode == StgToken) begin
          line_bytes = 0;
          phantom_lines++;
        end
        if (frame_offset == 8) begin
          report_queue.push_back('{pos: r.pos, size: 17'(r.size), lsn: r.lsn, rtype: 4'(r.rtype)});
        end
        if (frame_offset == r.size) begin
          frame_index++;
          frame_offset = 0;
        end
      end
    end
    wr_pos <= written_pos;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_valid <= 1'b0;
    end else begin
      if (rpt_valid && rpt_ready) rpt_valid <= 1'b0;
      if ((!rpt_valid || rpt_ready) && report_queue.size() != 0 && $urandom_range(99) < rpt_pct)
      begin
        rpt       <= report_queue.pop_front();
        rpt_valid <= 1'b1;
      end
    end
  end

  // staging model, data three cycles after the grant
  always_comb begin
    unique case (stg_mode)
      StgRandom: stg_ready = random_ready_q;
      StgToken: stg_ready = grant_writer_q;
      default: stg_ready = 1'b1;
    endcase
  end

  assign stg_rvalid = rvalid_pipe[2];
  assign stg_rdata  = rdata_pipe[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_writer_q  <= 1'b0;
      grant_phantom_q <= 1'b0;
      last_writer_q   <= 1'b0;
      random_ready_q  <= 1'b0;
      rvalid_pipe     <= '0;
    end else begin
      logic phantom_valid;
      logic pending_writer;
      logic pending_phantom;
      random_ready_q  <= $urandom_range(99) < stg_ready_pct;
      phantom_valid   = phantom_lines != 0;
      pending_writer  = stg_valid && !grant_writer_q;
      pending_phantom = phantom_valid && !grant_phantom_q;
      if (phantom_valid && grant_phantom_q) phantom_lines--;
      if (pending_writer && (!pending_phantom || !last_writer_q)) begin
        grant_writer_q  <= 1'b1;
        grant_phantom_q <= 1'b0;
        last_writer_q   <= 1'b1;
      end else if (pending_phantom) begin
        grant_writer_q  <= 1'b0;
        grant_phantom_q <= 1'b1;
        last_writer_q   <= 1'b0;
      end

      // a pass reads the running stripe (a replay) or the one after the last taken, whose
      // location is taken only when it starts on the lanes; its first read follows the start
      if (u_writer.u_deal.start_i) begin
        check_read_pass();
        pass_for_stripe(int'(loc_log.size()) - int'(phase_first_take),
                        32'(u_writer.u_deal.line_i), 32'(u_writer.u_deal.lines_i));
        take_count++;
      end

      rvalid_pipe[0] <= stg_valid && stg_ready;
      rvalid_pipe[1] <= rvalid_pipe[0];
      rvalid_pipe[2] <= rvalid_pipe[1];
      rdata_pipe[1]  <= rdata_pipe[0];
      rdata_pipe[2]  <= rdata_pipe[1];
      if (stg_valid && stg_ready) begin
        for (int unsigned b = 0; b < 32; b++) begin
          rdata_pipe[0][8*b+:8] <= ring[(32'(stg.line)*32+b)&RingMask];
        end
        if (stg.we) fail("stripe writer wrote staging");
        if (stripe_known && ((32'(stg.line) - stripe_line) & 2047) >= stripe_lines) begin
          fail($sformatf("staging read of line %0d outside the stripe at line %0d", stg.line,
                         stripe_line));
        end
        reads_this_stripe++;
      end
    end
  end

  // at most one line read every two cycles on average, measured over a 64-cycle window
  always @(posedge clk) begin
    if (rst_n) begin
      bit now;
      now = stg_valid && stg_ready;
      read_window_count = read_window_count - 32'(read_window[6'(cycle)]) + 32'(now);
      read_window[6'(cycle)] = now;
      if (read_window_count > read_window_max) read_window_max = read_window_count;
    end
  end

  // space manager stub
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_valid <= 1'b0;
    end else begin
      if (loc_take) begin
        int unsigned index;
        index = loc_log.size();
        loc_log.push_back(head);
        if (fail_plan.exists(index)) begin
          int unsigned lane;
          int unsigned count;
          lane  = fail_plan[index] & 3;
          count = fail_plan[index] >> 2;
          fail_set[page_key(lane, remap_block(lane, head.block, head.page), head.page)] = 1'b1;
          fail_extra[page_key(lane, head.block, head.page)] = count - 1;
        end
        if (hold_plan.exists(index)) begin
          hold_key = page_key(hold_plan[index], remap_block(hold_plan[index], head.block, head.page),
                              head.page);
          status_hold[hold_key] = 1'b1;
          hold_armed = 1'b1;
          hold_since = cycle;
        end
        head.gen_start = 1'b0;
        head.page++;
        if (head.page == PagesPerBlock) begin
          head.page = 0;
          head.block++;
          if (head.block == EraseBase) begin
            head.block = 0;
            head.epoch++;
          end
        end
      end
      // like the space manager, an offer stays until it is taken, and an erase fault withdraws it
      if (!loc_valid || loc_take) loc_valid <= $urandom_range(99) < loc_pct;
      if (erase_fault) loc_valid <= 1'b0;
      if (gen_flag_next) begin
        head.gen_start = 1'b1;
        gen_flag_next  = 1'b0;
      end
    end
  end

  always_comb begin
    loc.block     = 16'(head.block);
    loc.page      = 8'(head.page);
    loc.epoch     = 16'(head.epoch);
    loc.gen_start = head.gen_start;
    loc.seg_log2  = 4'(head.seg_log2);
  end

  // each pass reads its stripe's lines once, and only those
  function automatic void check_read_pass();
    if (stripe_known && reads_this_stripe > stripe_lines) begin
      fail($sformatf("%0d staging reads in a pass of a stripe of %0d lines", reads_this_stripe,
                     stripe_lines));
    end
    reads_this_stripe   = 0;
    replays_this_stripe = 0;
    stripe_known        = 1'b0;
  endfunction

  // the pass is for the running stripe (next index - 1) or the one held ahead (next index)
  function automatic void pass_for_stripe(int next, int unsigned line, int unsigned lines);
    bit any;
    any = 1'b0;
    for (int index = next - 1; index <= next; index++) begin
      stripe_t s;
      if (index < 0 || index >= int'(expected.size())) continue;
      any = 1'b1;
      s   = expected[index];
      if (line == ((s.start / 32) & 2047) && lines >= (s.valid + 31) / 32 &&
          lines <= (s.valid + 31) / 32 + 1) begin
        stripe_known = 1'b1;
        stripe_line  = line;
        stripe_lines = lines;
      end
    end
    if (any && !stripe_known) begin
      fail($sformatf("pass from line %0d of %0d lines matches neither the running stripe nor the one ahead",
                     line, lines));
    end
  endfunction

  function automatic int unsigned remap_block(int unsigned lane, int unsigned block,
                                              int unsigned page);
    int unsigned key;
    key = page_key(lane, block, page);
    return remap.exists(key) ? remap[key] : block;
  endfunction

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_stub
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        map_rsp_valid[lane]   <= 1'b0;
        spare_rsp_valid[lane] <= 1'b0;
        erase_valid[lane]     <= 1'b0;
        spare_wait[lane] = 0;
      end else begin
        map_rsp_valid[lane] <= map_req_valid[lane];
        map_rsp_block[lane] <= 16'(remap_block(lane, 32'(map_req[lane].block),
                                               32'(map_req[lane].page)));

        // spares, with the failures still planned for this unit passed on to the spare
        spare_rsp_valid[lane] <= 1'b0;
        if (spare_req_valid[lane]) begin
          spare_pending[lane] = spare_req[lane];
          spare_wait[lane]    = $urandom_range(8, 1);
        end else if (spare_wait[lane] != 0) begin
          spare_wait[lane]--;
          if (spare_wait[lane] == 0) begin
            int unsigned block;
            int unsigned page;
            int unsigned key;
            block = 32'(spare_pending[lane].block);
            page  = 32'(spare_pending[lane].page);
            key   = page_key(lane, block, page);
            spare_rsp_valid[lane] <= 1'b1;
            if (spares_used[lane] < spare_budget[lane]) begin
              int unsigned spare;
              spare = SpareBase + spares_used[lane];
              spares_used[lane]++;
              spare_rsp[lane] <= '{ok: 1'b1, spare: 16'(spare)};
              for (int unsigned later = page; later < PagesPerBlock; later++) begin
                remap[page_key(lane, block, later)] = spare;
              end
              if (fail_extra.exists(key) && fail_extra[key] != 0) begin
                fail_set[page_key(lane, spare, page)] = 1'b1;
                fail_extra[key]--;
              end
            end else begin
              spare_rsp[lane] <= '{ok: 1'b0, spare: '0};
            end
          end
        end

        // erases on blocks outside the log, beside the programs
        if (erase_valid[lane] && erase_ready[lane]) begin
          erase_valid[lane] <= 1'b0;
          erases_sent[lane]++;
        end else if (!erase_valid[lane] && erase_gap[lane] != 0) begin
          erase_gap[lane]--;
          if (erase_gap[lane] == 0) begin
            erase_valid[lane] <= 1'b1;
            erase_block[lane] <= 16'(EraseBase + 10 + $urandom_range(39));
          end
        end
        if (erase_done_valid[lane]) begin
          erases_done[lane]++;
          if (erase_done[lane].fail) fail("erase reported a failure");
          erase_gap[lane] = $urandom_range(20000, 2000);
        end
        if (replay_req[lane]) begin
          replays_seen++;
          replays_this_stripe++;
        end
      end
    end
  end

  // The unit held at its status fails once the stripe behind it is dealt and held, with no spare
  // left for it, so the fault meets a stripe held ahead whatever the timing of the run.
  always @(posedge clk) begin
    if (rst_n && hold_armed) begin
      if (u_writer.held && u_writer.dealt_q && u_writer.run_q) begin
        fail_late[hold_key] = 1'b1;
        status_hold.delete(hold_key);
        hold_armed = 1'b0;
        held_fails++;
        $display("program fail released at cycle %0d with a stripe held ahead", cycle);
      end else if (cycle - hold_since > 200000) begin
        fail("no stripe was dealt ahead of the unit held for its fail");
        status_hold.delete(hold_key);
        hold_armed = 1'b0;
      end
    end
  end

  // stripes dealt ahead and withdrawn for a replay or dropped at a fault
  always @(posedge clk) begin
    if (rst_n && u_writer.u_deal.withdraw_i) withdraws_seen++;
    if (rst_n && prog_drop != '0) drops_seen++;
  end

  // read-back driver and checker
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_read
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_cmd_valid[lane] <= 1'b0;
        rd_ready[lane]     <= 1'b0;
        read_beat[lane] = 0;
      end else begin
        if (rd_cmd_valid[lane] && rd_cmd_ready[lane]) begin
          rd_cmd_valid[lane] <= 1'b0;
        end
        if ((!rd_cmd_valid[lane] || rd_cmd_ready[lane]) && read_queue[lane].size() != 0) begin
          rd_cmd_valid[lane] <= 1'b1;
          rd_cmd[lane]       <= read_queue[lane].pop_front();
          read_flight[lane].push_back(read_keys[lane].pop_front());
        end
        rd_ready[lane] <= $urandom_range(99) < rd_ready_pct;
        if (rd_valid[lane] && rd_ready[lane]) begin
          int unsigned key;
          key = read_flight[lane][0];
          if (rd[lane].data != flash_pages[key][read_beat[lane]]) begin
            fail($sformatf("lane %0d read beat %0d: %08x, stored %08x", lane, read_beat[lane],
                           rd[lane].data, flash_pages[key][read_beat[lane]]));
          end
          if (rd[lane].last != (read_beat[lane] == UnitWords - 1)) begin
            fail($sformatf("lane %0d read last flag on beat %0d", lane, read_beat[lane]));
          end
          read_beat[lane] = (read_beat[lane] + 1) % UnitWords;
        end
        if (rd_sts_valid[lane]) begin
          int unsigned key;
          int unsigned crc;
          key = read_flight[lane].pop_front();
          for (int unsigned b = 0; b < BodyBytes; b++) begin
            crc_buffer[b] = flash_pages[key][b/4][8*(b%4)+:8];
          end
          crc = tb_zlib_crc32(crc_buffer, BodyBytes);
          if (rd_sts[lane].fail || rd_sts[lane].body_crc != crc) begin
            fail($sformatf("lane %0d read status fail %0b crc %08x, expected %08x", lane,
                           rd_sts[lane].fail, rd_sts[lane].body_crc, crc));
          end
          reads_checked++;
        end
      end
    end
  end

  // lowest lane queue level seen as a lane takes a beat of the pass while its bytes are still
  // being dealt
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (wdata_valid[lane] && wdata_ready[lane] && u_writer.u_deal.active_q &&
            u_writer.u_deal.mask_q[lane] && u_writer.u_deal.older_q[lane] == '0 &&
            32'(u_writer.u_deal.lane_count[lane]) < queue_low[lane]) begin
          queue_low[lane] = 32'(u_writer.u_deal.lane_count[lane]);
        end
      end
    end
  end

  // data complete to the first program command of an idle writer, and last status to release
  always @(posedge clk) begin
    if (rst_n && framer_on) begin
      while (data_ptr < expected.size() &&
             distance(wr_pos, expected[data_ptr].start + expected[data_ptr].valid) >= 0) begin
        data_done.push_back(cycle);
        data_idle.push_back(writer_idle && loc_log.size() == phase_first_take + data_ptr);
        data_ptr++;
      end
    end
    if (rst_n && flash_req[0].cmd_valid && flash_rsp[0].cmd_ready &&
        flash_req[0].cmd.op == FlProgram) begin
      int unsigned index;
      index = loc_log.size() - 1 - phase_first_take;
      if (loc_log.size() > command_lane0 && index < data_done.size() && data_idle[index]) begin
        if (cycle - data_done[index] > longint'(start_latency_max)) begin
          start_latency_max = int'(cycle - data_done[index]);
        end
        start_latency_count++;
      end
      command_lane0 = loc_log.size();
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (rst_n && flash_rsp[lane].sts_valid && flash_req[lane].sts_ready &&
          flash_rsp[lane].sts.op == FlProgram && !flash_rsp[lane].sts.fail) begin
        last_status = cycle;
      end
    end
    if (rst_n && prog_pos != prog_pos_seen) begin
      if (!media_fault && !mode_set && last_status != 0 &&
          cycle - last_status > longint'(release_latency_max) && cycle - last_status < 100) begin
        release_latency_max = int'(cycle - last_status);
      end
      prog_pos_seen = prog_pos;
    end
  end

  // A lane programs its stripes in take order, and a stripe is programmed once every lane it was
  // taken for has a program status without fail for it. A lane that fails for good ends the
  // generation, so every lane starts again with the next take after a mode command or reset.
  localparam longint DoneCycles = 64;

  always @(posedge clk) begin
    if (!rst_n || mode_set) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) lane_stripe[lane] = takes_seen;
      if (!rst_n) done_due.delete();
    end else begin
      if (loc_take) begin
        take_lanes[takes_seen] = lanes_now;
        programmed[takes_seen] = '0;
        takes_seen++;
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (flash_rsp[lane].sts_valid && flash_req[lane].sts_ready &&
            flash_rsp[lane].sts.op == FlProgram && !flash_rsp[lane].sts.fail) begin
          int unsigned index;
          index = lane_stripe[lane];
          lane_stripe[lane]++;
          if (!programmed.exists(index) || lane >= take_lanes[index]) begin
            fail($sformatf("lane %0d programmed with no stripe taken for it", lane));
          end else begin
            programmed[index][lane] = 1'b1;
            if (programmed[index] == Lanes'((1 << take_lanes[index]) - 1)) begin
              done_due.push_back(cycle + DoneCycles);
            end
          end
        end
      end
      if (stripe_done) begin
        if (done_due.size() == 0) fail("stripe_done with no stripe programmed on every lane");
        else void'(done_due.pop_front());
        done_pulses++;
      end
      if (done_due.size() != 0 && cycle > done_due[0]) begin
        fail($sformatf("no stripe_done within %0d cycles of a stripe's last program status",
                       DoneCycles));
        void'(done_due.pop_front());
      end
    end
  end

  // outputs stay low while in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 2) begin
      if (prog_valid != '0 || wdata_valid != '0 || stg_valid || rpt_ready || loc_take ||
          prog_ready != '0 || erase_ready != '0 || rd_cmd_ready != '0 || rd_valid != '0 ||
          done_valid != '0 || map_req_valid != '0 || spare_req_valid != '0 ||
          rd_sts_valid != '0 || erase_done_valid != '0 || replay_req != '0) begin
        fail("a valid or ready output is high in reset");
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (flash_req[lane].cmd_valid || flash_req[lane].wr_valid || flash_req[lane].rd_ready ||
            flash_req[lane].sts_ready) begin
          fail("a flash channel output is high in reset");
        end
      end
    end
  end

  // stream generation
  function automatic int unsigned capacity_now();
    return lanes_now * BodyBytes;
  endfunction

  function automatic void add_record(int unsigned rtype, int unsigned length);
    record_t     r;
    logic [55:0] header;
    logic [63:0] word;
    int unsigned crc;
    int unsigned stop;
    r.pos   = seq_pos;
    r.size  = 12 + length;
    r.rtype = rtype;
    if (rtype < 12) begin
      r.lsn = next_lsn_value;
      next_lsn_value++;
    end else begin
      r.lsn = next_lsn_value - 1;
    end
    while (phase_bytes.size() < r.pos - phase_base) phase_bytes.push_back(8'($urandom));

    header = {r.lsn, 16'(length), 4'($urandom_range(15)), 4'(rtype)};
    word   = hsiao_word(header);
    for (int unsigned b = 0; b < 8; b++) phase_bytes.push_back(word[8*b+:8]);
    for (int unsigned b = 0; b < length; b++) begin
      crc_buffer[b] = (rtype == 32'(RecAbort)) ? 8'(r.lsn >> (8 * (b % 4))) : 8'($urandom);
      phase_bytes.push_back(crc_buffer[b]);
    end
    crc = length == 0 ? 0 : tb_zlib_crc32(crc_buffer, length);
    for (int unsigned b = 0; b < 4; b++) phase_bytes.push_back(8'(crc >> (8 * b)));
    records.push_back(r);

    // the generator's own view of the open stripe, used to aim directed cases
    stop = r.pos + r.size;
    while (distance(stop, gen_open + capacity_now()) > 0) gen_open += capacity_now();
    if (stop == gen_open + capacity_now()) gen_open = stop;
    seq_pos = stop;
    if (rtype == 32'(RecEob)) begin
      seq_pos  = align32(stop);
      gen_open = seq_pos;
    end
  endfunction

  function automatic void add_host(int unsigned length);
    while (length > 65535) begin
      add_record($urandom_range(11), 65535);
      length -= 65535 + 12;
    end
    add_record($urandom_range(11), length);
  endfunction

  function automatic void add_flush(bit commit);
    if (commit) add_record(32'(RecCommit), 0);
    add_record(32'(RecEob), 0);
  endfunction

  // leave exactly left bytes in the open stripe
  function automatic void fill_to(int unsigned left);
    int unsigned room;
    room = gen_open + capacity_now() - seq_pos;
    while (room < left + 12) begin
      add_host(room + 40);
      room = gen_open + capacity_now() - seq_pos;
    end
    add_host(room - left - 12);
  endfunction

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 15) return 0;
    if (pick < 50) return $urandom_range(64, 1);
    if (pick < 85) return $urandom_range(2048, 65);
    if (pick < 97) return $urandom_range(8192, 2049);
    return $urandom_range(30000, 8193);
  endfunction

  function automatic void add_random_burst();
    int unsigned count;
    count = $urandom_range(12, 1);
    for (int unsigned i = 0; i < count; i++) add_host(random_length());
    add_flush($urandom_range(9) != 0);
  endfunction

  function automatic void add_directed();
    add_flush(1'b1);
    add_host(0);
    add_host(0);
    add_host(0);
    add_flush(1'b1);
    for (int unsigned x = 1; x <= 12; x++) begin
      fill_to(x);
      add_flush(1'b0);
    end
    fill_to(5);
    add_flush(1'b1);
    fill_to(0);
    add_host(100);
    add_flush(1'b1);
    add_host(2 * capacity_now() + 1234);
    add_flush(1'b1);
    add_host(65535);
    add_host(0);
    add_flush(1'b1);
    for (int unsigned r = 0; r < 4 * lanes_now; r++) begin
      add_host(100 + r);
      add_flush(1'b1);
    end
  endfunction

  // stripes from the contract's rules, worked out over the whole record list
  function automatic void compute_stripes(int unsigned start);
    int unsigned first;
    int unsigned stripe_start;
    int unsigned end_lsn;
    bit          first_of_gen;
    expected.delete();
    first        = 0;
    stripe_start = start;
    end_lsn      = prev_last_lsn;
    while (first < records.size()) begin
      stripe_t     s;
      int unsigned limit;
      bit          found;
      s.start = stripe_start;
      s.lanes = lanes_now;
      limit   = stripe_start + capacity_now();
      found   = 1'b0;
      for (int unsigned i = first; i < records.size(); i++) begin
        int unsigned stop;
        stop = records[i].pos + records[i].size;
        if (distance(records[i].pos, limit) >= 0) break;
        if (records[i].rtype == 32'(RecEob) && distance(stop, limit) <= 0) begin
          found   = 1'b1;
          s.valid = stop - stripe_start;
          s.next  = align32(stop);
          break;
        end
      end
      if (!found) begin
        s.valid = capacity_now();
        s.next  = limit;
      end
      s.eob       = found;
      s.first_hdr = 32'hFFFF;
      s.spans     = 1'b0;
      begin
        bit any;
        any = 1'b0;
        for (int unsigned i = first; i < records.size(); i++) begin
          int unsigned stop;
          stop = records[i].pos + records[i].size;
          if (distance(records[i].pos, stripe_start + s.valid) >= 0) break;
          if (distance(stop, stripe_start) <= 0) continue;
          if (!any) s.first_lsn = records[i].lsn;
          any        = 1'b1;
          s.last_lsn = records[i].lsn;
          if (distance(records[i].pos, stripe_start) >= 0 && s.first_hdr == 32'hFFFF) begin
            s.first_hdr = records[i].pos - stripe_start;
          end
          if (distance(records[i].pos, stripe_start) < 0 ||
              distance(stop, stripe_start + s.valid) > 0) begin
            s.spans = 1'b1;
          end
          if (distance(stop, stripe_start + s.valid) <= 0) end_lsn = records[i].lsn;
        end
        if (!any) fail("empty stripe in the reference");
      end
      s.end_lsn = end_lsn;
      expected.push_back(s);
      stripe_start = s.next;
      while (first < records.size() &&
             distance(records[first].pos + records[first].size, stripe_start) <= 0) begin
        first++;
      end
    end
  endfunction

  // expected unit of one lane, built from the stream bytes
  function automatic void expected_unit(input stripe_t s, input loc_t where, input int unsigned lane,
                                        input bit gen_start, input int unsigned prev_last_lsn,
                                        output unit_t unit);
    int unsigned body_bytes;
    int unsigned crc;
    logic [63:0] words[4];
    body_bytes = (s.valid + s.lanes - 1) / s.lanes;
    for (int unsigned j = 0; j < BodyBytes; j++) begin
      int unsigned k;
      k = j * s.lanes + lane;
      if (j >= body_bytes) crc_buffer[j] = 8'hFF;
      else if (k >= s.valid) crc_buffer[j] = 8'h00;
      else crc_buffer[j] = phase_bytes[s.start+k-phase_base];
    end
    crc = tb_zlib_crc32(crc_buffer, BodyBytes);
    for (int unsigned w = 0; w < BodyBytes / 4; w++) begin
      unit[w] = {crc_buffer[4*w+3], crc_buffer[4*w+2], crc_buffer[4*w+1], crc_buffer[4*w]};
    end
    trailer_words(s, where, lane, gen_start, prev_last_lsn, crc, words);
    for (int unsigned w = 0; w < 4; w++) begin
      unit[BodyBytes/4+2*w]   = words[w][31:0];
      unit[BodyBytes/4+2*w+1] = words[w][63:32];
    end
  endfunction

  function automatic void check_unit(int unsigned index, input stripe_t s, input int unsigned lane,
                                     input bit gen_start, input int unsigned prev_last_lsn);
    loc_t        where;
    unit_t       unit;
    int unsigned key;
    int unsigned bad;
    where = loc_log[index];
    key   = page_key(lane, remap_block(lane, where.block, where.page), where.page);
    expected_unit(s, where, lane, gen_start, prev_last_lsn, unit);
    if (!flash_pages.exists(key)) begin
      fail($sformatf("stripe %0d lane %0d: nothing programmed at block %0d page %0d", index, lane,
                     remap_block(lane, where.block, where.page), where.page));
      return;
    end
    bad = 0;
    for (int unsigned w = 0; w < UnitWords; w++) begin
      if (flash_pages[key][w] !== unit[w]) begin
        if (bad < 4) begin
          fail($sformatf("stripe %0d lane %0d beat %0d: %08x, expected %08x (start %0d valid %0d)",
                         index, lane, w, flash_pages[key][w], unit[w], s.start, s.valid));
        end
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("stripe %0d lane %0d: %0d beats differ", index, lane, bad));
    units_checked++;

    // pads of the three-lane 178-byte burst
    if (s.lanes == 3 && s.valid == 178) begin
      logic [7:0] byte59;
      logic [7:0] byte60;
      byte59 = flash_pages[key][14][31:24];
      byte60 = flash_pages[key][15][7:0];
      if (lane != 0 && byte59 != 8'h00) fail("178-byte burst: pad byte is not zero");
      if (byte60 != 8'hFF) fail("178-byte burst: fill after 60 body bytes is not 0xFF");
      if (lane == 2) cov_178++;
    end
  endfunction

  // checks the stripes of the phase that starts at loc_log[first_take]
  function automatic void check_phase(int unsigned first_take, int unsigned count,
                                      int unsigned failed_stripe, int unsigned failed_lane);
    for (int unsigned i = 0; i < count; i++) begin
      stripe_t     s;
      bit          gen_start;
      int unsigned index;
      s         = expected[i];
      index     = first_take + i;
      gen_start = gen_next && i == 0;
      for (int unsigned lane = 0; lane < s.lanes; lane++) begin
        if (i == failed_stripe && lane == failed_lane) continue;
        check_unit(index, s, lane, gen_start, gen_prev_lsn);
      end
      stripes_checked++;
      if (s.eob) begin
        cov_eob[s.lanes]++;
        cov_eob_mod[s.lanes][s.valid%(4*s.lanes)]++;
        if (s.valid < 12) cov_straddle[s.lanes]++;
      end else begin
        cov_full[s.lanes]++;
      end
      if (s.spans) cov_span[s.lanes]++;
      if (s.eob && s.valid == s.lanes * BodyBytes) cov_exact[s.lanes]++;
    end
    foreach (records[i]) begin
      if (records[i].size == 12 && records[i].rtype < 12) cov_zero[lanes_now]++;
    end
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // waits until the framer has written the phase and the writer has released it
  task automatic wait_settled(int unsigned target, bit faulted);
    longint start;
    start = cycle;
    while (!(frame_index == records.size() && report_queue.size() == 0 && !rpt_valid &&
             prog_pos == target && writer_idle && (faulted || !media_fault))) begin
      @(posedge clk);
      if (cycle - start > 4000000) begin
        $display("ERROR: phase did not settle: prog_pos %0d target %0d written %0d of %0d",
                 prog_pos, target, frame_index, records.size());
        $display("TEST FAILED");
        $fatal(1, "phase hang");
      end
    end
  endtask

  // The previous-generation LSN follows the later of a full program and a NEXT_LSN write, in
  // or out of a media fault.
  task automatic write_next_lsn(int unsigned value);
    @(posedge clk);
    lsn_wr <= 1'b1;
    next_lsn_value = value;
    @(posedge clk);
    lsn_wr   <= 1'b0;
    next_lsn <= next_lsn_value;
    prev_last_lsn = next_lsn_value - 1;
    if (gen_next) gen_prev_lsn = prev_last_lsn;
  endtask

  // A NEXT_LSN write on an idle log, an append sequenced in the next cycle and an erase fault gap
  // cycles after the write. The append is dropped, so the write still counts.
  task automatic append_at_fault(int unsigned gap);
    if (prog_pos != seq_pos || !writer_idle) fail("NEXT_LSN written on a log still programming");
    records.delete();
    phase_bytes.delete();
    phase_base = seq_pos;
    @(posedge clk);
    lsn_wr <= 1'b1;
    next_lsn_value = $urandom();
    prev_last_lsn  = next_lsn_value - 1;
    for (int unsigned c = 1; c <= gap; c++) begin
      @(posedge clk);
      if (c == 1) begin
        lsn_wr   <= 1'b0;
        next_lsn <= next_lsn_value;
        add_host($urandom_range(300, 1));
        frame_index  = 0;
        frame_offset = 0;
        framer_on    = 1'b1;
      end
      if (c == 2) next_lsn <= next_lsn_value;
    end
    erase_fault <= 1'b1;
    @(posedge clk);
    while (!media_fault) @(posedge clk);
    wait_settled(seq_pos, 1'b1);
    framer_on = 1'b0;
    $display("NEXT_LSN 0x%08x written %0d cycles before an erase fault, append 0x%08x dropped",
             prev_last_lsn + 1, gap, records[0].lsn);
  endtask

  // an erase fault on a log with every record programmed drops nothing
  task automatic idle_erase_fault();
    if (prog_pos != seq_pos || !writer_idle) fail("erase fault raised on a log still programming");
    erase_fault <= 1'b1;
    @(posedge clk);
    while (!media_fault) @(posedge clk);
    wait_cycles($urandom_range(40, 5));
    $display("erase fault on an idle log at cycle %0d", cycle);
  endtask

  task automatic mode_command(int unsigned lanes, bit write_lsn);
    if (write_lsn) write_next_lsn($urandom());
    // jumps of under 2^31 keep the order of positions, the last one lands just below 2^32
    if (do_wrap) begin
      int unsigned target;
      target = 32'd0 - 150000 - $urandom_range(60000);
      if (distance(target, written_pos) > 0) written_pos = target;
      else written_pos = written_pos + 32'h6000_0000 + $urandom_range(60000);
      seq_pos = written_pos;
      wait_cycles(3);
    end
    @(posedge clk);
    mode_set      <= 1'b1;
    erase_fault   <= 1'b0;
    restart_pos   <= align32(seq_pos);
    gen_flag_next = 1'($urandom_range(1));
    @(posedge clk);
    mode_set   <= 1'b0;
    mode.lanes <= 3'(lanes);
    lanes_now    = lanes;
    seq_pos      = align32(seq_pos);
    gen_open     = seq_pos;
    gen_next     = 1'b1;
    gen_prev_lsn = prev_last_lsn;
    wait_cycles(4);
    if (prog_pos != seq_pos) fail($sformatf("prog_pos %0d after mode, expected %0d", prog_pos,
                                            seq_pos));
  endtask

  // mode command at the same lane count after a media fault, NEXT_LSN written before it or after
  // it, and a phase without faults
  task automatic resume_after_fault(bit write_lsn);
    mode_command(lanes_now, write_lsn);
    if (lsn_after_mode) begin
      // a scan that recovered less than was programmed, resumed behind its last LSN
      if (lsn_behind) write_next_lsn(prev_last_lsn + 1 - $urandom_range(200, 1));
      else write_next_lsn($urandom());
      wait_cycles(3);
    end
    run_phase(0, 1'b0);
  endtask

  // one phase of records at the current lane count; fault_kind 1 retries, 2 exhausts the spares,
  // 3 exhausts them and issues the mode command while the framer is still writing the phase,
  // 4 empties the spare pool of one lane by earlier retries before the failing unit
  task automatic run_phase(int unsigned fault_kind, bit reset_midway);
    int unsigned first_take;
    int unsigned failed_stripe;
    int unsigned failed_lane;
    records.delete();
    phase_bytes.delete();
    phase_base = seq_pos;
    if (lanes_now == 3) add_record($urandom_range(11), 142);
    if (lanes_now == 3) add_flush(1'b1);
    add_directed();
    for (int unsigned b = 0; b < bursts_per_phase; b++) add_random_burst();
    compute_stripes(phase_base);
    // the sequencer has given out every LSN of the phase, and the phase takes the first stripe
    next_lsn <= next_lsn_value;
    if (lanes_now == 3 && expected[0].valid != 178) fail("178-byte burst not first");

    first_take    = loc_log.size();
    phase_first_take = first_take;
    failed_stripe = '1;
    failed_lane   = 0;
    if (fault_kind == 1) begin
      // a retry that passes on the first spare and one that needs the second
      int unsigned pick;
      pick = first_take + 2 + $urandom_range(expected.size() / 3);
      fail_plan[pick] = (1 << 2) | $urandom_range(lanes_now - 1);
      pick = first_take + 3 + expected.size() / 3 + $urandom_range(expected.size() / 3);
      fail_plan[pick] = (2 << 2) | $urandom_range(lanes_now - 1);
    end
    if (fault_kind >= 2 && fault_kind <= 4) begin
      // both spares fail, or the pool is empty; the stripe before ends inside a record so the
      // last programmed lsn differs from the last lsn of that stripe
      failed_stripe = expected.size() - 5;
      for (int unsigned i = expected.size() / 2; i < expected.size() - 1; i++) begin
        if (!expected[i-1].eob && expected[i].first_hdr != 0 &&
            expected[i-1].end_lsn != expected[i-1].last_lsn) begin
          failed_stripe = i;
          break;
        end
      end
      // the first stripe of the phase leaves no full program after an earlier NEXT_LSN write
      if (fail_first && fault_kind == 2) failed_stripe = 0;
      failed_lane   = $urandom_range(lanes_now - 1);
      if ($urandom_range(1) == 0) begin
        fail_plan[first_take+failed_stripe] = (3 << 2) | failed_lane;
        spare_budget[failed_lane] = spares_used[failed_lane] + 100;
      end else begin
        fail_plan[first_take+failed_stripe] = (1 << 2) | failed_lane;
        spare_budget[failed_lane] = spares_used[failed_lane];
      end
    end
    if (fault_kind == 4) begin
      // one retry on the first spare and one on the second leave no spare for the failing unit
      int unsigned first_retry;
      int unsigned second_retry;
      first_retry  = 1 + $urandom_range(failed_stripe / 2 - 1);
      second_retry = failed_stripe / 2 + $urandom_range(failed_stripe / 2 - 1);
      fail_plan[first_take+first_retry]   = (1 << 2) | failed_lane;
      fail_plan[first_take+second_retry]  = (2 << 2) | failed_lane;
      if (do_ahead) hold_plan[first_take+failed_stripe] = failed_lane;
      else fail_plan[first_take+failed_stripe] = (1 << 2) | failed_lane;
      spare_budget[failed_lane] = spares_used[failed_lane] + 3;
    end

    $display("phase at cycle %0d: %0d lanes, %0d records, %0d stripes, %0d bytes, from %0d",
             cycle, lanes_now, records.size(), expected.size(), phase_bytes.size(), phase_base);
    frame_index  = 0;
    frame_offset = 0;
    data_done.delete();
    data_idle.delete();
    data_ptr      = 0;
    command_lane0 = loc_log.size();
    framer_on    = 1'b1;

    if (reset_midway) begin
      int unsigned replays_before;
      replays_before = replays_seen;
      while (loc_log.size() < first_take + 3) @(posedge clk);
      // with a retry planned, the cut lands while the unit is replayed or programmed on its spare
      if (fault_kind == 1) begin
        while (replays_seen == replays_before) @(posedge clk);
        wait_cycles($urandom_range(1500));
        if (lane_retrying != '0) resets_in_retry++;
      end else begin
        wait_cycles($urandom_range(1500, 10));
      end
      framer_on = 1'b0;
      rst_n <= 1'b0;
      wait_cycles(5);
      reset_models();
      rst_n <= 1'b1;
      wait_cycles(5);
      $display("reset in mid traffic at cycle %0d", cycle);
      return;
    end

    if (fault_kind == 3) begin
      int unsigned left;
      bit          phase_gen;
      int unsigned phase_prev_lsn;
      phase_gen      = gen_next;
      phase_prev_lsn = gen_prev_lsn;
      while (!media_fault) @(posedge clk);
      if (failed_stripe != 0) prev_last_lsn = expected[failed_stripe-1].end_lsn;
      wait_cycles($urandom_range(400));
      left = records.size() - frame_index;
      $display("mode command in media fault at cycle %0d, %0d records of the phase not yet framed",
               cycle, left);
      if (left != 0) early_modes++;
      mode_command(lanes_now, 1'b0);
      wait_settled(seq_pos, 1'b0);
      if (loc_log.size() != first_take + failed_stripe + 1) begin
        fail($sformatf("%0d stripes taken up to the fault and the mode, expected %0d",
                       loc_log.size() - first_take, failed_stripe + 1));
      end
      // the mode command already set up the next generation, this phase belongs to the last one
      gen_next     = phase_gen;
      gen_prev_lsn = phase_prev_lsn;
      check_phase(first_take, failed_stripe + 1, failed_stripe, failed_lane);
      gen_next     = 1'b1;
      gen_prev_lsn = prev_last_lsn;
      spare_budget[failed_lane] = 1000;
      framer_on = 1'b0;
      wait_cycles(2);
      return;
    end

    // An erase fault while a stripe is held ahead of the running one. The running stripe is
    // programmed, the one ahead is dropped without its location, and the rest waits for the mode.
    if (fault_kind == 5) begin
      int unsigned held_index;
      int unsigned drops_before;
      longint      wait_start;
      bit          phase_gen;
      int unsigned phase_prev_lsn;
      phase_gen      = gen_next;
      phase_prev_lsn = gen_prev_lsn;
      drops_before   = drops_seen;
      held_index     = first_take + 1;
      wait_start = cycle;
      while (!(loc_log.size() >= held_index && u_writer.held && u_writer.run_q &&
               !u_writer.release_now)) begin
        @(posedge clk);
        if (cycle - wait_start > 2000000) begin
          $display("ERROR: no stripe held ahead of a running one from stripe %0d",
                   held_index - first_take);
          $display("TEST FAILED");
          $fatal(1, "erase fault phase hang");
        end
      end
      held_index = loc_log.size();
      erase_fault <= 1'b1;
      @(posedge clk);
      while (!media_fault) @(posedge clk);
      wait_cycles($urandom_range(400, 20));
      if (drops_seen == drops_before) fail("the stripe held at the erase fault was not dropped");
      else erase_drops++;
      if (loc_log.size() != held_index) begin
        fail($sformatf("%0d stripes taken up to the erase fault, expected %0d",
                       loc_log.size() - first_take, held_index - first_take));
      end
      $display("erase fault at cycle %0d, %0d of %0d stripes taken", cycle, held_index - first_take,
               expected.size());
      prev_last_lsn = expected[held_index-first_take-1].end_lsn;
      mode_command(lanes_now, 1'b0);
      wait_settled(seq_pos, 1'b0);
      if (loc_log.size() != held_index) fail("a stripe was taken after the erase fault");
      gen_next     = phase_gen;
      gen_prev_lsn = phase_prev_lsn;
      check_phase(first_take, held_index - first_take, '1, 0);
      gen_next     = 1'b1;
      gen_prev_lsn = prev_last_lsn;
      framer_on = 1'b0;
      wait_cycles(2);
      return;
    end

    if (fault_kind == 2 || fault_kind == 4) begin
      wait_settled(seq_pos, 1'b1);
      if (!media_fault) fail("no media fault after both spares failed");
      if (loc_log.size() != first_take + failed_stripe + 1) begin
        fail($sformatf("%0d stripes taken up to the fault, expected %0d",
                       loc_log.size() - first_take, failed_stripe + 1));
      end
      check_phase(first_take, failed_stripe + 1, failed_stripe, failed_lane);
      if (failed_stripe != 0) prev_last_lsn = expected[failed_stripe-1].end_lsn;
      spare_budget[failed_lane] = 1000;
    end else begin
      wait_settled(seq_pos, 1'b0);
      if (loc_log.size() != first_take + expected.size()) begin
        fail($sformatf("%0d stripes taken, expected %0d", loc_log.size() - first_take,
                       expected.size()));
      end
      check_phase(first_take, expected.size(), '1, 0);
      prev_last_lsn = next_lsn_value - 1;
    end
    framer_on = 1'b0;
    gen_next  = 1'b0;
    wait_cycles(2);
    check_read_pass();
  endtask

  task automatic reset_models();
    records.delete();
    report_queue.delete();
    frame_index   = 0;
    frame_offset  = 0;
    written_pos   = 0;
    seq_pos       = 0;
    gen_open      = 0;
    next_lsn_value = 0;
    prev_last_lsn = '1;
    lanes_now     = 1;
    phantom_lines = 0;
    line_bytes    = 0;
    reads_this_stripe = 0;
    replays_this_stripe = 0;
    stripe_known = 1'b0;
    mode.lanes <= 3'd1;
    next_lsn   <= '0;
    restart_pos <= '0;
    mode_set   <= 1'b0;
    lsn_wr     <= 1'b0;
    gen_next   = 1'b0;
  endtask

  // reads every unit of the last phase back through the lane engines
  task automatic read_back();
    int unsigned expected_reads;
    expected_reads = 0;
    reads_checked  = 0;
    for (int unsigned i = loc_log.size() - expected.size(); i < loc_log.size(); i++) begin
      for (int unsigned lane = 0; lane < lanes_now; lane++) begin
        bit          physical;
        int unsigned block;
        physical = 1'($urandom_range(1));
        block    = remap_block(lane, loc_log[i].block, loc_log[i].page);
        read_keys[lane].push_back(page_key(lane, block, loc_log[i].page));
        read_queue[lane].push_back('{
            block: 16'(physical ? block : loc_log[i].block),
            page: 8'(loc_log[i].page),
            physical: physical
        });
        expected_reads++;
      end
    end
    begin
      longint start;
      longint per_lane;
      int unsigned units;
      start = cycle;
      while (reads_checked != expected_reads) @(posedge clk);
      units    = expected_reads / lanes_now;
      per_lane = longint'(units);
      $display("read back %0d units in %0d cycles, %0d cycles a unit on each lane", reads_checked,
               cycle - start, (cycle - start) / per_lane);
      // cache reads overlap the array time with the previous data-out
      if ((cycle - start) / per_lane > longint'(read_time) + 300) begin
        fail("reads do not overlap the array time with the previous data");
      end
    end
  endtask

  initial begin
    string plan;
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("stg_mode=%d", stg_mode)) stg_mode = StgToken;
    if (!$value$plusargs("stg_ready_pct=%d", stg_ready_pct)) stg_ready_pct = 75;
    if (!$value$plusargs("bursts=%d", bursts_per_phase)) bursts_per_phase = 30;
    if (!$value$plusargs("program_tail=%d", program_tail)) program_tail = 942;
    if (!$value$plusargs("read_time=%d", read_time)) read_time = ProgramCycles;
    if (!$value$plusargs("erase_time=%d", erase_time)) erase_time = 9600;
    if (!$value$plusargs("framer_rate=%d", framer_rate)) framer_rate = 8;
    if (!$value$plusargs("rpt_pct=%d", rpt_pct)) rpt_pct = 70;
    if (!$value$plusargs("loc_pct=%d", loc_pct)) loc_pct = 90;
    if (!$value$plusargs("rd_ready_pct=%d", rd_ready_pct)) rd_ready_pct = 80;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 20000000;
    if (!$value$plusargs("lanes=%s", lane_plan)) lane_plan = "1234";
    do_faults = $test$plusargs("faults");
    do_fault_mode = $test$plusargs("fault_mode");
    do_reset_retry = $test$plusargs("reset_retry");
    do_pool = $test$plusargs("pool");
    do_ahead = $test$plusargs("ahead");
    do_erase = $test$plusargs("erase_fault");
    do_idle_fault = $test$plusargs("idle_fault");
    lsn_after_mode = $test$plusargs("lsn_after_mode");
    lsn_before_fault = $test$plusargs("lsn_before_fault");
    lsn_behind = $test$plusargs("lsn_behind");
    fail_first = $test$plusargs("fail_first");
    if (!$value$plusargs("append_gap=%d", append_gap)) append_gap = 0;
    do_reset  = $test$plusargs("reset");
    do_wrap   = $test$plusargs("wrap");
    do_reads  = !$test$plusargs("no_reads");
    framer_full = $test$plusargs("framer_full");
    void'($urandom(seed));
    $display("seed %0d, staging mode %0d, lanes %s", seed, stg_mode, lane_plan);

    cycle          = 0;
    errors         = 0;
    model_errors   = 0;
    framer_on      = 1'b0;
    head           = '{block: 0, page: 0, epoch: 3, gen_start: 1'b0, seg_log2: 1};
    gen_flag_next  = 1'b0;
    replays_seen   = 0;
    withdraws_seen = 0;
    drops_seen     = 0;
    erase_drops    = 0;
    held_fails     = 0;
    hold_armed     = 1'b0;
    erase_fault    = 1'b0;
    early_modes    = 0;
    resets_in_retry = 0;
    read_window_count = 0;
    read_window_max   = 0;
    phase_first_take = 0;
    take_count       = 0;
    foreach (read_window[i]) read_window[i] = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      spares_used[lane]  = 0;
      spare_budget[lane] = 1000;
      erases_sent[lane]  = 0;
      erases_done[lane]  = 0;
      erase_gap[lane]    = $urandom_range(3000, 100);
      gap_cycles[lane]   = 0;
      max_start_delay[lane] = 0;
      units_programmed[lane] = 0;
      queue_low[lane] = 1000;
    end
    for (int unsigned lanes = 0; lanes < 5; lanes++) begin
      cov_full[lanes] = 0;
      cov_eob[lanes] = 0;
      cov_span[lanes] = 0;
      cov_zero[lanes] = 0;
      cov_straddle[lanes] = 0;
      cov_exact[lanes] = 0;
      for (int unsigned r = 0; r < 16; r++) cov_eob_mod[lanes][r] = 0;
    end
    cov_178         = 0;
    start_latency_max   = 0;
    start_latency_count = 0;
    release_latency_max = 0;
    last_status         = 0;
    prog_pos_seen       = '0;
    takes_seen          = 0;
    done_pulses         = 0;
    stripes_checked = 0;
    units_checked   = 0;
    foreach (ring[i]) ring[i] = 8'($urandom);

    rst_n = 1'b0;
    reset_models();
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(5);

    for (int unsigned p = 0; p < lane_plan.len(); p++) begin
      int unsigned lanes;
      lanes = int'(lane_plan[p]) - 48;
      if (lanes < 1 || lanes > 4) begin
        $display("ERROR: bad lane plan %s", lane_plan);
        $fatal(1, "bad lane plan");
      end
      if (lanes != lanes_now || p == 0 || $urandom_range(1) == 0) begin
        mode_command(lanes, $urandom_range(2) == 0);
      end
      run_phase(do_faults ? 1 : 0, 1'b0);
      if (do_faults && p == lane_plan.len() / 2) begin
        // NEXT_LSN must show the written value for a cycle before the phase moves it on
        if (lsn_before_fault) begin
          write_next_lsn($urandom());
          wait_cycles(3);
        end
        run_phase(do_pool ? 4 : 2, 1'b0);
        resume_after_fault($test$plusargs("lsn_in_fault"));
      end
      if (append_gap != 0 && p == lane_plan.len() / 2) begin
        append_at_fault(append_gap);
        resume_after_fault(1'b0);
      end
      if (do_idle_fault && p == lane_plan.len() / 2) begin
        idle_erase_fault();
        resume_after_fault(!lsn_after_mode);
      end
      if (do_fault_mode) begin
        run_phase(3, 1'b0);
        run_phase(0, 1'b0);
      end
      if (do_erase) begin
        run_phase(5, 1'b0);
        run_phase(0, 1'b0);
      end
      if (do_reset && p == lane_plan.len() / 2) begin
        run_phase(do_reset_retry ? 1 : 0, 1'b1);
        mode_command(lanes, 1'b0);
        run_phase(0, 1'b0);
      end
    end
    if (do_reads) read_back();
    wait_cycles(100);
    $display("%0d stripe_done pulses", done_pulses);
    if (done_pulses == 0) fail("no stripe_done pulse");
    if (done_due.size() != 0) fail($sformatf("%0d programmed stripes never reported", done_due.size()));

    // summary
    $display("checked %0d stripes, %0d units; %0d replays", stripes_checked, units_checked,
             replays_seen);
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      $display("lane %0d: %0d units, %0d idle cycles inside units, first beat at most %0d cycles after the command, lowest queue %0d, %0d/%0d erases",
               lane, units_programmed[lane], gap_cycles[lane], max_start_delay[lane],
               queue_low[lane], erases_done[lane], erases_sent[lane]);
      if (gap_cycles[lane] != 0) fail($sformatf("lane %0d starved inside a unit", lane));
      if (erases_sent[lane] > erases_done[lane] + 1) fail($sformatf("lane %0d lost an erase", lane));
      if (erases_done[lane] == 0) fail($sformatf("lane %0d ran no erase", lane));
    end
    $display("staging reads: at most %0d in any 64 cycles", read_window_max);
    $display("idle writer: data complete to program command at most %0d cycles over %0d stripes",
             start_latency_max, start_latency_count);
    $display("last program status to prog_pos at most %0d cycles", release_latency_max);
    if (read_window_max > 32 + 8 + 1) fail("staging reads faster than one line every two cycles");
    for (int unsigned lanes = 1; lanes <= 4; lanes++) begin
      bit used;
      used = 1'b0;
      for (int unsigned p = 0; p < lane_plan.len(); p++) used |= (int'(lane_plan[p]) - 48) == int'(lanes);
      if (!used) continue;
      $display("%0d lanes: %0d full, %0d end-of-burst, %0d spanning, %0d zero-length, %0d straddled, %0d exact",
               lanes, cov_full[lanes], cov_eob[lanes], cov_span[lanes], cov_zero[lanes],
               cov_straddle[lanes], cov_exact[lanes]);
      for (int unsigned r = 0; r < 4 * lanes; r++) begin
        if (cov_eob_mod[lanes][r] == 0) begin
          fail($sformatf("%0d lanes: no end-of-burst stripe with %0d valid bytes modulo %0d",
                         lanes, r, 4 * lanes));
        end
      end
      if (cov_full[lanes] == 0 || cov_span[lanes] == 0 || cov_zero[lanes] == 0 ||
          cov_straddle[lanes] == 0 || cov_exact[lanes] == 0) begin
        fail($sformatf("%0d lanes: a required stripe case was not reached", lanes));
      end
    end
    if (cov_178 == 0 && lane_plan.len() != 0) begin
      for (int unsigned p = 0; p < lane_plan.len(); p++) begin
        if (lane_plan[p] == "3") begin
          fail("the 178-byte three-lane burst was not checked");
          break;
        end
      end
    end
    if (do_faults && replays_seen == 0) fail("no replay happened");
    $display("%0d passes withdrawn, %0d stripes dropped", withdraws_seen, drops_seen);
    if (do_ahead && withdraws_seen == 0) fail("no program fail met a stripe dealt ahead");
    if (do_ahead && do_faults && drops_seen == 0) fail("no stripe held ahead was dropped");
    if (do_ahead && do_pool && held_fails == 0) fail("no fail with the spare pool empty met a stripe held ahead");
    if (do_fault_mode && early_modes == 0) fail("no mode command met a phase still being framed");
    if (do_erase && erase_drops == 0) fail("no erase fault met a stripe held ahead");
    if (do_reset_retry && resets_in_retry == 0) fail("the reset did not land in a retry");
    finish_test(errors);
  end

endmodule
