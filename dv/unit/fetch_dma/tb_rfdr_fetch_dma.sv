module tb_rfdr_fetch_dma;
  import rfdr_pkg::*;

  localparam int unsigned Slots = RfdrDefaultCfg.BurstsInFlight;
  localparam int unsigned GapMax = 43;
  localparam int unsigned HangCycles = 20000;
  localparam longint WatchdogCycles = 2_000_000;

`include "tb_dma_common.svh"

  // one burst as the slave sees it
  class rd_burst;
    logic        [3:0] id;
    addr_t             addr;
    int unsigned       beats;
    int unsigned       sent;
    longint            ready_cycle;
    bit                err         [32];
    bit                desc;
    // payload only: bytes covered and stream position of the last one
    addr_t             first_byte;
    addr_t             end_byte;
    pos_t              last_pos;
    bit                rec_last;
    // issued before the last reset and still owed by the slave
    bit                stale;
  endclass

  // expected payload burst from the splitting rules
  typedef struct {
    addr_t       addr;
    int unsigned beats;
    addr_t       first_byte;
    addr_t       end_byte;
    pos_t        last_pos;
    pos_t        first_pos;
    bit          rec_last;
  } exp_burst_t;

  // stimulus profile of one phase
  typedef struct {
    string       name;
    int unsigned cycles;
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned ar_ready_pct;
    int unsigned r_valid_pct;
    int unsigned r_stick_pct;
    int unsigned err_permille;
    int unsigned err_burst_pct;
    int unsigned pay_ready_pct;
    int unsigned desc_ready_pct;
    int unsigned desc_stall_pct;
    int unsigned cmd_pct;
    int unsigned desc_pct;
    int unsigned cmd_kind;
    int unsigned window;
    int unsigned admit_pct;
    bit          admit_exact;
    bit          reset;
    bit          keep_bursts;
    bit          first_access;
  } phase_t;

  logic         desc_rd_valid;
  logic         desc_rd_ready;
  desc_rd_req_t desc_rd;
  logic         desc_beat_valid;
  logic         desc_beat_ready;
  rd_beat_t     desc_beat;
  logic         pay_cmd_valid;
  logic         pay_cmd_ready;
  pay_cmd_t     pay_cmd;
  pos_t         admit_pos;
  logic         pay_valid;
  logic         pay_ready;
  rd_beat_t     pay;
  logic         ar_valid;
  logic         ar_ready;
  axi_ax_t      ar;
  logic         r_valid;
  logic         r_ready;
  axi_r_t       r;
  logic         idle;
  logic         stray;
  logic   [3:0] stray_id;

  rfdr_fetch_dma #(
      .Cfg(RfdrDefaultCfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .desc_rd_valid_i  (desc_rd_valid),
      .desc_rd_ready_o  (desc_rd_ready),
      .desc_rd_i        (desc_rd),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_ready_i(desc_beat_ready),
      .desc_beat_o      (desc_beat),
      .pay_cmd_valid_i  (pay_cmd_valid),
      .pay_cmd_ready_o  (pay_cmd_ready),
      .pay_cmd_i        (pay_cmd),
      .admit_pos_i      (admit_pos),
      .pay_valid_o      (pay_valid),
      .pay_ready_i      (pay_ready),
      .pay_o            (pay),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready),
      .ar_o             (ar),
      .r_valid_i        (r_valid),
      .r_ready_o        (r_ready),
      .r_i              (r),
      .stray_o          (stray),
      .stray_id_o       (stray_id),
      .idle_o           (idle)
  );

  rfdr_fetch_dma_check #(
      .Ids(Slots)
  ) u_check (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pay_cmd_valid_i(pay_cmd_valid),
      .pay_cmd_ready_i(pay_cmd_ready),
      .pay_cmd_i      (pay_cmd),
      .pay_valid_i    (pay_valid),
      .pay_ready_i    (pay_ready),
      .pay_i          (pay),
      .ar_valid_i     (ar_valid),
      .ar_ready_i     (ar_ready),
      .ar_i           (ar),
      .r_valid_i      (r_valid),
      .r_ready_i      (r_ready),
      .r_i            (r)
  );



  // test state
  phase_t       ph;
  longint       measured_bytes;

  // coverage counters
  longint       pay_beats_checked;
  longint       pay_err_beats;
  longint       desc_beats_checked;
  longint       desc_err_beats;
  longint       bursts_checked;
  longint       cross_4k_cmds;
  longint       offset4_cmds;
  longint       admit_stalls;
  longint       admit_exact_hits;
  longint       records_done;
  longint       reorders;
  longint       stray_beats;
  longint       desc_idle_cycles;
  int unsigned  max_len;

  // slave and scoreboard
  rd_burst      flight_q           [    $];
  rd_burst      pay_order_q        [    $];
  rd_burst      desc_order_q       [    $];
  exp_burst_t   exp_pay_q          [    $];
  desc_rd_req_t desc_req_q         [    $];
  bit           id_busy            [Slots];
  rd_burst      r_burst;
  int unsigned  r_beat;
  int unsigned  pay_out_beat;
  int unsigned  desc_out_beat;
  pos_t         next_pos;
  pos_t         drained_pos;
  pos_t         admit_prev;
  bit           ar_shown;
  int unsigned  desc_stall;
  int unsigned  desc_open;
  int unsigned  payload_clear;
  bit           other_beat;
  addr_t        last_addr;

  // host memory contents are a function of the address
  function automatic logic [7:0] mem_byte(input addr_t address);
    logic [31:0] x;
    x = address * 32'h9E37_79B1;
    x = x ^ (x >> 15);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13) ^ seed;
    return x[7:0];
  endfunction

  function automatic logic [63:0] mem_word(input addr_t address);
    logic [63:0] word;
    for (int i = 0; i < 8; i++) word[8*i+:8] = mem_byte({address[31:3], 3'b000} + addr_t'(i));
    return word;
  endfunction



  // reference split, written from the rule rather than from the design's datapath: up to 32
  // beats from the current beat, never across a 4 KiB page
  task automatic expect_payload(input pay_cmd_t command);
    longint start;
    longint stop;
    longint beat;
    longint cut;
    exp_burst_t burst;
    start = longint'(command.addr);
    stop  = start + longint'(command.len);
    while (start < stop) begin
      beat = start / 8 * 8;
      cut  = beat + 256;
      if (cut > (beat / 4096 + 1) * 4096) cut = (beat / 4096 + 1) * 4096;
      if (cut > stop) cut = stop;
      burst.addr = addr_t'(beat);
      burst.beats = int'((cut - 1) / 8 - beat / 8 + 1);
      burst.first_byte = addr_t'(start);
      burst.end_byte = addr_t'(cut);
      burst.last_pos = command.pos + pos_t'(cut - 1 - longint'(command.addr));
      burst.first_pos = command.pos + pos_t'(beat - longint'(command.addr));
      burst.rec_last = (cut == stop);
      exp_pay_q.push_back(burst);
      start = cut;
    end
  endtask

  // new payload command of the phase's kind
  function automatic pay_cmd_t new_command();
    pay_cmd_t command;
    int unsigned kind;
    addr_t base;
    kind = ph.cmd_kind;
    if (kind == 0) kind = $urandom_range(5, 1);
    base = {4'h1 + 4'($urandom_range(5, 0)), 28'($urandom)};
    case (kind)
      1: begin  // small
        command.addr = base;
        command.len  = 16'($urandom_range(24, 1));
      end
      2: begin  // medium, any alignment
        command.addr = base;
        command.len  = 16'($urandom_range(600, 1));
      end
      3: begin  // 256 bytes at offset 4, and near it
        command.addr = {base[31:8], 8'h04} +
            addr_t'($urandom_range(1, 0) != 0 ? 0 : $urandom_range(12, 0));
        command.len =
            16'(256 + (pct(30) ? $urandom_range(8, 0) : 0) - (pct(30) ? $urandom_range(8, 0) : 0));
      end
      4: begin  // across a 4 KiB boundary
        command.addr = {base[31:12], 12'h000} - addr_t'($urandom_range(300, 1));
        command.len  = 16'($urandom_range(700, 1));
      end
      5: begin  // long, any alignment
        command.addr = base;
        command.len  = pct(20) ? 16'hFFFF : 16'($urandom_range(65535, 1));
      end
      6: begin  // long and 256-byte aligned
        command.addr = {base[31:8], 8'h00};
        command.len  = 16'(256 * $urandom_range(255, 64));
      end
      default: begin  // 256 B to 4 KiB, any alignment
        command.addr = base;
        command.len  = 16'($urandom_range(4096, 256));
      end
    endcase
    if (command.len == '0) command.len = 16'd1;
    command.pos = next_pos;
    return command;
  endfunction

  function automatic desc_rd_req_t new_desc_read();
    desc_rd_req_t request;
    request.count = 4'($urandom_range(8, 1));
    request.addr  = {4'h8, 28'($urandom)} & ~addr_t'(31);
    // keep the batch inside one 4 KiB page
    if (int'(request.addr[11:0]) + 32 * int'(request.count) > 4096) begin
      request.addr[11:0] = 12'(4096 - 32 * int'(request.count));
    end
    return request;
  endfunction

  // Reset drops everything in flight in the block. The slave either drops its bursts too or,
  // as a host bus that is not reset, keeps them and returns them after the reset.
  task automatic reset_models();
    if (ph.keep_bursts) begin
      foreach (flight_q[i]) begin
        flight_q[i].stale = 1'b1;
        flight_q[i].ready_cycle = 0;
      end
    end else begin
      flight_q.delete();
      r_burst = null;
    end
    pay_order_q.delete();
    desc_order_q.delete();
    exp_pay_q.delete();
    desc_req_q.delete();
    foreach (id_busy[i]) id_busy[i] = 1'b0;
    pay_out_beat = 0;
    desc_out_beat = 0;
    next_pos = $urandom_range(3, 0) == 0 ? pos_t'(-$urandom_range(200000, 1)) : pos_t'($urandom);
    drained_pos = next_pos;
    admit_prev = next_pos + pos_t'(ph.window);
    ar_shown = 1'b0;
    desc_stall = 0;
  endtask

  // outstanding work known to the testbench
  function automatic bit stale_pending();
    foreach (flight_q[i]) if (flight_q[i].stale) return 1'b1;
    return stray_expect_q.size() != 0;
  endfunction

  function automatic bit work_pending();
    return pay_cmd_valid || desc_rd_valid || exp_pay_q.size() != 0 ||
        pay_order_q.size() != 0 || desc_req_q.size() != 0 || desc_order_q.size() != 0 ||
        stale_pending();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_rd_valid   <= 1'b0;
      pay_cmd_valid   <= 1'b0;
      ar_ready        <= 1'b0;
      pay_ready       <= 1'b0;
      desc_beat_ready <= 1'b0;
      // a slave that keeps its bursts also holds the beat it offers
      if (!ph.keep_bursts || r_burst == null) r_valid <= 1'b0;
      reset_models();
      // requests that wait through the reset meet the first cycle after it
      if (ph.first_access && !stop_traffic) begin
        pay_cmd       <= new_command();
        pay_cmd_valid <= 1'b1;
        desc_rd       <= new_desc_read();
        desc_rd_valid <= 1'b1;
      end
      admit_pos <= next_pos + pos_t'(ph.window);
      cycles_since_reset <= 0;
      desc_open <= 0;
      payload_clear = 0;
    end else begin
      // payload work accepted before this edge keeps idle_o low, and descriptor reads do not
      if (idle && (exp_pay_q.size() != 0 || pay_order_q.size() != 0)) begin
        error("idle_o high with payload work in flight");
      end
      if (!idle && payload_clear >= 2) begin
        error("idle_o low with no payload work in flight");
      end
      if (idle && (desc_req_q.size() != 0 || desc_order_q.size() != 0)) desc_idle_cycles++;

      // a stray beat is reported with its id, in the order taken
      check_stray(stray, stray_id);

      // no address within the quiet time after reset
      if (ar_valid && cycles_since_reset < longint'(BusQuietCycles)) begin
        error($sformatf("read address %0d cycles after reset", cycles_since_reset));
      end

      // requests taken
      if (pay_cmd_valid && pay_cmd_ready) begin
        if (cycles_since_reset <= 1) first_cycle_cmds++;
        expect_payload(pay_cmd);
        if (int'(pay_cmd.addr[11:0]) + int'(pay_cmd.len) > 4096) cross_4k_cmds++;
        if (pay_cmd.addr[7:0] == 8'h04 && pay_cmd.len == 16'd256) offset4_cmds++;
        if (int'(pay_cmd.len) > max_len) max_len = int'(pay_cmd.len);
        next_pos = pay_cmd.pos + pos_t'(pay_cmd.len) + pos_t'($urandom_range(GapMax, 12));
      end
      if (desc_rd_valid && desc_rd_ready) desc_req_q.push_back(desc_rd);

      // admission, judged against the limit in the cycle the address was loaded
      if (ar_valid && ar.id != AxiIdDescRead && !ar_shown) begin
        if (exp_pay_q.size() == 0) begin
          error("payload burst with no payload outstanding");
        end else if (!($signed(exp_pay_q[0].first_pos - admit_prev) < 0)) begin
          error($sformatf(
                "burst starting at %h issued with admit_pos %h", exp_pay_q[0].first_pos, admit_prev
                ));
        end
      end
      ar_shown = ar_valid && !ar_ready;

      // read address
      if (ar_valid && ar_ready) begin
        rd_burst burst;
        burst = new();
        burst.id = ar.id;
        burst.addr = ar.addr;
        burst.beats = int'(ar.len) + 1;
        burst.sent = 0;
        burst.ready_cycle = cycle + longint'($urandom_range(ph.lat_max, ph.lat_min));
        burst.desc = (ar.id == AxiIdDescRead);
        if (ar.size != 3'd3 || ar.burst != 2'b01) error("burst not INCR with 8-byte beats");
        if (ar.len > 8'd31) error($sformatf("burst of %0d beats", burst.beats));
        if (int'(ar.addr[11:0]) + 8 * burst.beats > 4096) begin
          error($sformatf("burst at %h of %0d beats crosses 4 KiB", ar.addr, burst.beats));
        end
        if (ar.addr[2:0] != 3'b000) error("unaligned burst address");
        if (burst.desc) begin
          if (desc_req_q.size() == 0) begin
            error("descriptor read nobody asked for");
          end else begin
            desc_rd_req_t request;
            request = desc_req_q.pop_front();
            if (ar.addr != request.addr || burst.beats != 4 * int'(request.count)) begin
              error($sformatf(
                    "descriptor read %h/%0d, expected %h/%0d",
                    ar.addr,
                    burst.beats,
                    request.addr,
                    4 * request.count
                    ));
            end
          end
          desc_order_q.push_back(burst);
        end else if (ar.id >= 4'(Slots)) begin
          error($sformatf("payload burst on id %0d", ar.id));
        end else begin
          if (id_busy[ar.id[2:0]]) error($sformatf("id %0d reused while in flight", ar.id));
          id_busy[ar.id[2:0]] = 1'b1;
          if (exp_pay_q.size() == 0) begin
            error("unexpected payload burst");
          end else begin
            exp_burst_t expected;
            expected = exp_pay_q.pop_front();
            if (ar.addr != expected.addr || burst.beats != expected.beats) begin
              error($sformatf(
                    "payload burst %h/%0d, expected %h/%0d",
                    ar.addr,
                    burst.beats,
                    expected.addr,
                    expected.beats
                    ));
            end
            burst.first_byte = expected.first_byte;
            burst.end_byte   = expected.end_byte;
            burst.last_pos   = expected.last_pos;
            burst.rec_last   = expected.rec_last;
          end
          bursts_checked++;
          pay_order_q.push_back(burst);
        end
        flight_q.push_back(burst);
      end

      // read data taken, where a stray beat changes nothing and leaves idle_o alone
      other_beat = 1'b0;
      if (r_valid && r_ready) begin
        other_beat = !r_burst.stale && !r_burst.desc;
        r_burst.sent++;
        if (r_burst.stale) begin
          expect_stray(r_burst.id);
          stray_beats++;
        end
        if (r_burst.sent == r_burst.beats) begin
          foreach (flight_q[i]) begin
            if (flight_q[i] == r_burst) begin
              flight_q.delete(i);
              break;
            end
          end
          if (!r_burst.desc && !r_burst.stale) id_busy[r_burst.id[2:0]] = 1'b0;
        end
      end

      // payload beats against the memory model
      if (pay_valid && pay_ready) begin
        if (pay_order_q.size() == 0) begin
          error("payload beat with no burst issued");
        end else begin
          rd_burst burst;
          addr_t word_addr;
          logic [63:0] expected;
          bit last;
          burst = pay_order_q[0];
          word_addr = burst.addr + addr_t'(8 * pay_out_beat);
          expected = burst.err[pay_out_beat] ? '0 : mem_word(word_addr);
          last = burst.rec_last && (pay_out_beat + 1 == burst.beats);
          if (pay_out_beat >= burst.sent) error("payload beat drained before it returned");
          if (pay.data != expected || pay.err != burst.err[pay_out_beat] || pay.last != last) begin
            error($sformatf(
                  "payload beat at %h: %h err %0d last %0d, expected %h err %0d last %0d",
                  word_addr,
                  pay.data,
                  pay.err,
                  pay.last,
                  expected,
                  burst.err[pay_out_beat],
                  last
                  ));
          end
          pay_beats_checked++;
          if (pay.err) pay_err_beats++;
          if (last) records_done++;
          if (measure) begin
            for (int i = 0; i < 8; i++) begin
              if (word_addr + addr_t'(i) >= burst.first_byte &&
                  word_addr + addr_t'(i) < burst.end_byte)
                measured_bytes++;
            end
          end
          pay_out_beat++;
          if (pay_out_beat == burst.beats) begin
            pay_out_beat = 0;
            drained_pos  = burst.last_pos + 1;
            void'(pay_order_q.pop_front());
          end
        end
        last_progress = cycle;
      end

      // descriptor beats
      if (desc_beat_valid && desc_beat_ready) begin
        if (desc_order_q.size() == 0) begin
          error("descriptor beat with no read issued");
        end else begin
          rd_burst burst;
          addr_t word_addr;
          logic [63:0] expected;
          bit last;
          burst = desc_order_q[0];
          word_addr = burst.addr + addr_t'(8 * desc_out_beat);
          expected = burst.err[desc_out_beat] ? '0 : mem_word(word_addr);
          last = desc_out_beat + 1 == burst.beats;
          if (desc_out_beat >= burst.sent) error("descriptor beat delivered before it returned");
          if (desc_beat.data != expected || desc_beat.err != burst.err[desc_out_beat] ||
              desc_beat.last != last) begin
            error($sformatf(
                  "descriptor beat at %h: %h err %0d last %0d, expected %h err %0d last %0d",
                  word_addr,
                  desc_beat.data,
                  desc_beat.err,
                  desc_beat.last,
                  expected,
                  burst.err[desc_out_beat],
                  last
                  ));
          end
          desc_beats_checked++;
          if (desc_beat.err) desc_err_beats++;
          desc_out_beat++;
          if (desc_out_beat == burst.beats) begin
            desc_out_beat = 0;
            void'(desc_order_q.pop_front());
          end
        end
        last_progress = cycle;
      end

      // cycles since the last payload work
      if (exp_pay_q.size() == 0 && pay_order_q.size() == 0 && !other_beat) begin
        if (payload_clear < 2) payload_clear++;
      end else begin
        payload_clear = 0;
      end

      // ready and progress rules
      if (cycles_since_reset > 1 && desc_open > 16 && !r_ready) begin
        error("r_ready_o low although no destination is full");
      end
      if (work_pending() && cycle - last_progress > longint'(HangCycles)) begin
        error("no progress");
        last_progress = cycle;
      end
      if (exp_pay_q.size() != 0 && !($signed(exp_pay_q[0].first_pos - admit_pos) < 0)) begin
        admit_stalls++;
      end

      // next payload command, valid held until taken
      if (!pay_cmd_valid || pay_cmd_ready) begin
        pay_cmd_valid <= 1'b0;
        if (!stop_traffic && pct(ph.cmd_pct)) begin
          pay_cmd_t command;
          command = new_command();
          pay_cmd <= command;
          pay_cmd_valid <= 1'b1;
        end
      end
      if (!desc_rd_valid || desc_rd_ready) begin
        desc_rd_valid <= 1'b0;
        if (!stop_traffic && pct(ph.desc_pct)) begin
          desc_rd <= new_desc_read();
          desc_rd_valid <= 1'b1;
        end
      end

      // slave read data: random pick among returned bursts, one id in order
      if (!r_valid || r_ready) begin
        rd_burst eligible[$];
        bit desc_seen;
        bit stale;
        r_valid <= 1'b0;
        eligible.delete();
        desc_seen = 1'b0;
        // bursts of before the reset go first and without gaps
        stale = 1'b0;
        foreach (flight_q[i]) begin
          if (flight_q[i].stale && flight_q[i].sent != flight_q[i].beats) begin
            if (!stale || r_burst != flight_q[i]) eligible.delete();
            if (!stale || eligible.size() == 0) eligible.push_back(flight_q[i]);
            stale = 1'b1;
          end
        end
        if (!stale) foreach (flight_q[i]) begin
          if (flight_q[i].desc) begin
            if (!desc_seen && flight_q[i].ready_cycle <= cycle) eligible.push_back(flight_q[i]);
            desc_seen = 1'b1;
          end else if (flight_q[i].ready_cycle <= cycle) begin
            eligible.push_back(flight_q[i]);
          end
        end
        if (eligible.size() != 0 && (stale || pct(ph.r_valid_pct))) begin
          rd_burst pick;
          bit stick;
          pick  = null;
          stick = pct(ph.r_stick_pct) != 0;
          foreach (eligible[i]) if (stick && eligible[i] == r_burst) pick = r_burst;
          if (pick == null) pick = eligible[$urandom_range(eligible.size()-1, 0)];
          if (r_burst != null && pick != r_burst && r_burst.sent != r_burst.beats) reorders++;
          if (!stale && pick.sent == 0 && pct(ph.err_burst_pct)) begin
            for (int i = 0; i < 32; i++) pick.err[i] = 1'b1;
          end else if (!stale && $urandom_range(999, 0) < ph.err_permille) begin
            pick.err[pick.sent] = 1'b1;
          end
          r_burst = pick;
          r_valid <= 1'b1;
          r.id <= pick.id;
          r.last <= pick.sent + 1 == pick.beats;
          if (pick.err[pick.sent]) begin
            r.resp <= $urandom_range(1, 0) != 0 ? 2'b10 : 2'b11;
            r.data <= {$urandom, $urandom};
          end else begin
            r.resp <= 2'b00;
            r.data <= mem_word(pick.addr + addr_t'(8 * pick.sent));
          end
        end
      end

      ar_ready  <= pct(ph.ar_ready_pct) != 0;
      pay_ready <= pct(ph.pay_ready_pct) != 0;

      // descriptor consumer with long stalls in some phases
      if (desc_stall != 0) begin
        desc_stall--;
        desc_beat_ready <= 1'b0;
      end else if (pct(ph.desc_stall_pct) != 0 && $urandom_range(99, 0) == 0) begin
        desc_stall = $urandom_range(600, 50);
        desc_beat_ready <= 1'b0;
      end else begin
        desc_beat_ready <= pct(ph.desc_ready_pct) != 0;
      end

      // admission limit moves forward only
      admit_prev = admit_pos;
      if (pct(ph.admit_pct) != 0) begin
        pos_t target;
        target = drained_pos + pos_t'(ph.window);
        // sometimes stop exactly on the first byte of the next burst, or one past it
        if (ph.admit_exact && exp_pay_q.size() != 0 && pct(50)) begin
          target = exp_pay_q[0].first_pos + pos_t'(pct(30));
          if (target == exp_pay_q[0].first_pos) admit_exact_hits++;
        end
        if ($signed(target - admit_pos) > 0) admit_pos <= target;
      end

      desc_open <= (desc_beat_ready && rst_n) ? desc_open + 1 : 0;
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end



  // nothing is offered or taken while in reset, checked once the flops have seen it
  bit held_in_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && held_in_reset && (ar_valid || r_ready || pay_valid || pay_cmd_ready || desc_rd_ready ||
                   desc_beat_valid)) begin
      error("valid or ready high in reset");
    end
    held_in_reset <= !rst_n;
  end

  function automatic phase_t random_phase(input int unsigned index);
    phase_t p;
    p.name = "random";
    p.cycles = 4000;
    p.lat_min = 0;
    p.lat_max = $urandom_range(200, 0);
    p.lat_min = $urandom_range(p.lat_max, 0);
    p.ar_ready_pct = $urandom_range(100, 20);
    p.r_valid_pct = $urandom_range(100, 30);
    p.r_stick_pct = $urandom_range(90, 0);
    p.err_permille = pct(40) ? $urandom_range(60, 1) : 0;
    p.err_burst_pct = pct(30) ? $urandom_range(10, 1) : 0;
    p.pay_ready_pct = $urandom_range(100, 30);
    p.desc_ready_pct = pct(30) ? 100 : $urandom_range(100, 20);
    p.desc_stall_pct = pct(20) ? 100 : 0;
    p.cmd_pct = $urandom_range(100, 10);
    p.desc_pct = pct(50) ? $urandom_range(10, 1) : 0;
    p.cmd_kind = (index % 7 == 0) ? 3 : (index % 7 == 1) ? 4 : $urandom_range(5, 0);
    p.window = pct(40) ? $urandom_range(1024, 320) : pct(50) ? $urandom_range(8192, 1024) : 65472;
    p.admit_pct = $urandom_range(100, 5);
    p.admit_exact = pct(30);
    p.reset = pct(25) != 0;
    p.keep_bursts = pct(60) != 0;
    p.first_access = pct(50) != 0;
    return p;
  endfunction

  // wait for the traffic of a phase to finish, then expect idle_o
  task automatic drain(input string name);
    int unsigned waited;
    stop_traffic = 1'b1;
    ph.ar_ready_pct = 100;
    ph.r_valid_pct = 100;
    ph.pay_ready_pct = 100;
    ph.desc_ready_pct = 100;
    ph.desc_stall_pct = 0;
    ph.admit_pct = 100;
    ph.window = 65472;
    ph.admit_exact = 1'b0;
    waited = 0;
    while (work_pending() && waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    if (stray_expect_q.size() != 0) error("stray beats taken but not reported");
    if (work_pending()) begin
      error($sformatf(
            "phase %s did not drain: %0d bursts to issue, %0d to drain, %0d at the slave",
            name,
            exp_pay_q.size(),
            pay_order_q.size(),
            flight_q.size()
            ));
    end
    if (!idle) error($sformatf("idle_o low after phase %s drained", name));
    stop_traffic = 1'b0;
  endtask



  real aligned_rate;
  real unaligned_rate;
  real loaded_rate;
  real record_rate;
  real record_whole_rate;
  real record_loaded_rate;
  real small_rate;

  // throughput over a window, with traffic already flowing
  task automatic measure_rate(input int unsigned kind, input int unsigned ar_pct,
                              input int unsigned r_pct, input int unsigned stick_pct,
                              output real rate);
    ph.name = "throughput";
    ph.lat_min = 200;
    ph.lat_max = 200;
    ph.ar_ready_pct = ar_pct;
    ph.r_valid_pct = r_pct;
    ph.r_stick_pct = stick_pct;
    ph.err_permille = 0;
    ph.err_burst_pct = 0;
    ph.pay_ready_pct = 100;
    ph.desc_ready_pct = 100;
    ph.desc_stall_pct = 0;
    ph.cmd_pct = 100;
    ph.desc_pct = 0;
    ph.cmd_kind = kind;
    ph.window = 65472;
    ph.admit_pct = 100;
    ph.admit_exact = 1'b0;
    repeat (3000) @(negedge clk);
    measured_bytes = 0;
    measured_cycles = 0;
    measure = 1'b1;
    repeat (30000) @(negedge clk);
    measure = 1'b0;
    rate = real'(measured_bytes) / real'(measured_cycles);
    drain("throughput");
  endtask

  longint stray_idle_beats;
  longint stray_idle_low;

  // Payload bursts are left owed by the slave across a reset, and no work is offered after it.
  // The slave returns every beat in the quiet time, and idle_o must stay high in every cycle.
  task automatic stray_after_reset();
    longint strays_before;
    ph.name = "stray";
    ph.lat_min = 400;
    ph.lat_max = 400;
    ph.ar_ready_pct = 100;
    ph.r_valid_pct = 100;
    ph.r_stick_pct = 100;
    ph.err_permille = 0;
    ph.err_burst_pct = 0;
    ph.pay_ready_pct = 100;
    ph.desc_ready_pct = 100;
    ph.desc_stall_pct = 0;
    ph.cmd_pct = 100;
    ph.desc_pct = 0;
    ph.cmd_kind = 6;
    ph.window = 65472;
    ph.admit_pct = 100;
    ph.admit_exact = 1'b0;
    ph.keep_bursts = 1'b1;
    ph.first_access = 1'b0;
    repeat (300) @(negedge clk);
    stop_traffic = 1'b1;
    strays_before = stray_beats;
    do_reset();
    @(negedge clk);
    while (stale_pending()) begin
      if (!idle) stray_idle_low++;
      @(negedge clk);
    end
    repeat (10) begin
      if (!idle) stray_idle_low++;
      @(negedge clk);
    end
    stray_idle_beats = stray_beats - strays_before;
    drain("stray");
  endtask

  initial begin
    int unsigned phases;
    init_common();
    if (!$value$plusargs("phases=%d", phases)) phases = 40;
    measured_bytes = 0;
    pay_beats_checked = 0;
    pay_err_beats = 0;
    desc_beats_checked = 0;
    desc_err_beats = 0;
    bursts_checked = 0;
    cross_4k_cmds = 0;
    offset4_cmds = 0;
    admit_stalls = 0;
    admit_exact_hits = 0;
    records_done = 0;
    reorders = 0;
    stray_beats = 0;
    desc_idle_cycles = 0;

    max_len = 0;
    ph = random_phase(0);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned index = 0; index < phases; index++) begin
      int unsigned reset_at;
      ph = random_phase(index);
      reset_at = ph.reset ? $urandom_range(ph.cycles - 1, 1) : ph.cycles;
      for (int unsigned step = 0; step < ph.cycles; step++) begin
        if (step == reset_at) do_reset();
        else @(negedge clk);
      end
      if (index % 5 == 4) drain("random");
    end
    drain("random");

    measure_rate(6, 100, 100, 50, aligned_rate);
    measure_rate(5, 100, 100, 50, unaligned_rate);
    measure_rate(6, 90, 90, 50, loaded_rate);
    measure_rate(7, 100, 100, 50, record_rate);
    measure_rate(7, 100, 100, 100, record_whole_rate);
    measure_rate(7, 90, 90, 100, record_loaded_rate);
    measure_rate(1, 100, 100, 50, small_rate);

    $display("payload: %0d beats checked (%0d with error), %0d bursts, %0d records",
             pay_beats_checked, pay_err_beats, bursts_checked, records_done);
    $display("descriptors: %0d beats checked (%0d with error)", desc_beats_checked, desc_err_beats);
    $display(
        "cases: %0d across 4 KiB, %0d of 256 B at offset 4, longest %0d B, %0d resets, %0d stray beats after them, %0d commands in the first cycle after one",
        cross_4k_cmds, offset4_cmds, max_len, resets, stray_beats, first_cycle_cmds);
    $display(
        "slave: %0d interleaved returns, %0d cycles with a burst held by admission, %0d limits on a burst's last byte",
        reorders, admit_stalls, admit_exact_hits);
    $display("idle: %0d cycles idle with a descriptor read in flight", desc_idle_cycles);
    $display(
        "throughput at 200 cycles latency: aligned %.2f B/cycle, unaligned %.2f B/cycle, aligned with 10%% AR and R backpressure %.2f B/cycle, 256 B to 4 KiB records %.2f B/cycle (%.2f with each burst returned whole, %.2f whole with 10%% AR and R backpressure), 1 B to 24 B records %.2f B/cycle",
        aligned_rate, unaligned_rate, loaded_rate, record_rate, record_whole_rate,
        record_loaded_rate, small_rate);

    if (aligned_rate < 7.92) error("aligned throughput below 8 B/cycle less 1%");
    if (pay_err_beats == 0 || desc_err_beats == 0 || cross_4k_cmds == 0 || offset4_cmds == 0 ||
        resets == 0 || stray_beats == 0 || first_cycle_cmds == 0 || admit_stalls == 0 || admit_exact_hits == 0 || reorders == 0 ||
        desc_idle_cycles == 0 || max_len < 60000) begin
      error("stimulus missed a required case");
    end

    // after the counts above, which judge the random phases alone
    stray_idle_beats = 0;
    stray_idle_low = 0;
    stray_after_reset();
    $display("stray: %0d beats owed from before a reset with nothing in flight, idle_o low in %0d cycles",
             stray_idle_beats, stray_idle_low);
    if (stray_idle_low != 0) error("idle_o low while stray beats returned");
    if (stray_idle_beats < 64) error("too few stray beats after the directed reset");
    tb_unit_pkg::finish_test(errors);
  end



endmodule
