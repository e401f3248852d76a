module tb_rfdr_replay_dma;
  import rfdr_pkg::*;

  localparam int unsigned Clients = 2;
  localparam int unsigned ClientCq = 0;
  localparam int unsigned ClientScan = 1;
  localparam int unsigned HangCycles = 20000;
  localparam longint WatchdogCycles = 1_000_000;

`include "tb_dma_common.svh"

  // one command as a client issued it
  class wr_command;
    int unsigned        client;
    addr_t              addr;
    int unsigned        bytes;
    int unsigned        beats;
    logic        [63:0] data        [$];
    // progress seen on the bus
    addr_t              next_addr;
    int unsigned        beats_left;
    int unsigned        bursts;
    int unsigned        bursts_done;
    bit                 err;
    bit                 queued;
    longint             taken;
  endclass

  // one burst as the slave sees it
  class wr_burst;
    logic        [ 3:0] id;
    addr_t              addr;
    int unsigned        beats;
    wr_command          command;
    int unsigned        first_beat;
    logic        [63:0] data        [$];
    logic        [ 7:0] strb        [$];
    longint             ready_cycle;
    bit                 err;
    // written before the last reset, response still owed by the slave
    bit                 stale;
  endclass

  typedef struct {
    int unsigned cycles;
    int unsigned cmd_pct[Clients];
    int unsigned beat_pct[Clients];
    bit          beats_after_cmd;
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned b_valid_pct;
    int unsigned lat_max;
    int unsigned err_pct;
    int unsigned scan_kind;
    bit          reset;
    bit          keep_bursts;
    bit          first_access;
    bit          hold_scan_b;
  } phase_t;
  logic     cmd_valid        [Clients];
  logic     cmd_ready        [Clients];
  wr_cmd_t  cmd              [Clients];
  logic     beat_valid       [Clients];
  logic     beat_ready       [Clients];
  wr_beat_t beat             [Clients];
  logic     rsp_valid        [Clients];
  wr_rsp_t  rsp              [Clients];
  logic     aw_valid;
  logic     aw_ready;
  axi_ax_t  aw;
  logic     w_valid;
  logic     w_ready;
  axi_w_t   w;
  logic     b_valid;
  logic     b_ready;
  axi_b_t   b;
  logic     write_error;
  addr_t    write_error_addr;
  logic     stray;
  logic     [3:0] stray_id;
  logic     idle;

  rfdr_replay_dma #(
      .Cfg(RfdrDefaultCfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cq_cmd_valid_i    (cmd_valid[ClientCq]),
      .cq_cmd_ready_o    (cmd_ready[ClientCq]),
      .cq_cmd_i          (cmd[ClientCq]),
      .cq_beat_valid_i   (beat_valid[ClientCq]),
      .cq_beat_ready_o   (beat_ready[ClientCq]),
      .cq_beat_i         (beat[ClientCq]),
      .cq_rsp_valid_o    (rsp_valid[ClientCq]),
      .cq_rsp_o          (rsp[ClientCq]),
      .scan_cmd_valid_i  (cmd_valid[ClientScan]),
      .scan_cmd_ready_o  (cmd_ready[ClientScan]),
      .scan_cmd_i        (cmd[ClientScan]),
      .scan_beat_valid_i (beat_valid[ClientScan]),
      .scan_beat_ready_o (beat_ready[ClientScan]),
      .scan_beat_i       (beat[ClientScan]),
      .scan_rsp_valid_o  (rsp_valid[ClientScan]),
      .scan_rsp_o        (rsp[ClientScan]),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (aw_ready),
      .aw_o              (aw),
      .w_valid_o         (w_valid),
      .w_ready_i         (w_ready),
      .w_o               (w),
      .b_valid_i         (b_valid),
      .b_ready_o         (b_ready),
      .b_i               (b),
      .write_error_o     (write_error),
      .write_error_addr_o(write_error_addr),
      .stray_o           (stray),
      .stray_id_o        (stray_id),
      .idle_o            (idle)
  );

  rfdr_replay_dma_check u_check (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_i      (cmd),
      .rsp_valid_i(rsp_valid),
      .aw_valid_i (aw_valid),
      .aw_ready_i (aw_ready),
      .aw_i       (aw),
      .w_valid_i  (w_valid),
      .w_ready_i  (w_ready),
      .w_i        (w),
      .b_valid_i  (b_valid),
      .b_ready_i  (b_ready),
      .b_i        (b)
  );



  phase_t             ph;
  longint             measured_beats;

  // scoreboard
  logic        [ 7:0] memory          [ addr_t];
  wr_command          issued_q        [Clients] [$];
  logic        [64:0] beat_q          [Clients] [$];
  wr_command          offered         [Clients];
  wr_burst            aw_order_q      [      $];
  int unsigned        w_group_q       [      $];
  int unsigned        w_group_beats;
  wr_burst            b_wait_q        [      $];
  addr_t              error_addr_q    [      $];
  logic        [63:0] w_data_q        [      $];
  logic        [ 7:0] w_strb_q        [      $];
  wr_burst            b_burst;
  addr_t              next_addr       [Clients];
  int unsigned        outstanding;

  // coverage counters
  longint             responses       [Clients];
  longint             error_responses;
  longint             bursts_seen;
  longint             partial_beats;
  longint             empty_commands;
  longint             early_w_beats;
  int unsigned        max_outstanding;
  longint             cq_wait;
  longint             stray_responses;
  int unsigned        scan_outstanding;
  bit                 scan_full_in_hold;
  longint             cq_hold_worst;
  longint             cq_hold_responses;
  longint             cq_hold_stalled;



  function automatic wr_command new_command(input int unsigned client);
    wr_command command;
    command = new();
    command.client = client;
    if (client == ClientCq) begin
      command.bytes = pct(3) ? 0 : pct(80) ? 16 : $urandom_range(64, 1);
    end else begin
      case (ph.scan_kind)
        1: command.bytes = 4096;
        2: command.bytes = 8 * $urandom_range(512, 1);
        3: command.bytes = 8 * $urandom_range(16, 1);
        default:
        command.bytes = pct(6) ? 0 : pct(5) ? $urandom_range(70000, 4097) : $urandom_range(600, 1);
      endcase
    end
    command.addr  = next_addr[client];
    command.beats = (command.bytes + 7) / 8;
    for (int i = 0; i < int'(command.beats); i++) command.data.push_back({$urandom, $urandom});
    command.next_addr = command.addr;
    command.beats_left = command.beats;
    command.bursts = 0;
    command.bursts_done = 0;
    command.err = 1'b0;
    command.queued = 1'b0;
    // addresses only grow, so no two commands share a byte
    next_addr[client] = (command.addr + addr_t'(command.bytes) + 7) & ~addr_t'(7);
    if (ph.scan_kind == 0 && pct(20)) next_addr[client] += addr_t'(8 * $urandom_range(40, 1));
    if (client == ClientCq && pct(10))
      next_addr[client] += addr_t'(4096 - 16 * $urandom_range(3, 1));
    return command;
  endfunction

  task automatic queue_beats(input wr_command command);
    command.queued = 1'b1;
    foreach (command.data[i]) begin
      beat_q[command.client].push_back({i + 1 == command.data.size(), command.data[i]});
    end
  endtask

  // a new command on the client's port, its beats queued now or after acceptance
  task automatic offer_command(input int unsigned client);
    wr_command command;
    command = new_command(client);
    offered[client] = command;
    cmd[client].addr  <= command.addr;
    cmd[client].bytes <= 17'(command.bytes);
    cmd_valid[client] <= 1'b1;
    if (!ph.beats_after_cmd) queue_beats(command);
  endtask

  // Reset drops everything in flight in the block. The slave drops every burst whose address or
  // data the reset cut short and either drops or keeps the written bursts whose response is owed.
  task automatic reset_models();
    for (int client = 0; client < Clients; client++) begin
      issued_q[client].delete();
      beat_q[client].delete();
      next_addr[client] += addr_t'(8192);
    end
    aw_order_q.delete();
    w_group_q.delete();
    w_group_beats = 0;
    if (ph.keep_bursts) begin
      foreach (b_wait_q[i]) begin
        b_wait_q[i].stale = 1'b1;
        b_wait_q[i].ready_cycle = 0;
      end
    end else begin
      b_wait_q.delete();
      b_burst = null;
    end
    error_addr_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    outstanding = 0;
    scan_outstanding = 0;
  endtask

  function automatic bit stale_pending();
    foreach (b_wait_q[i]) if (b_wait_q[i].stale) return 1'b1;
    return stray_expect_q.size() != 0;
  endfunction

  function automatic bit work_pending();
    for (int client = 0; client < Clients; client++) begin
      if (cmd_valid[client] || issued_q[client].size() != 0 || beat_q[client].size() != 0)
        return 1'b1;
    end
    return aw_order_q.size() != 0 || b_wait_q.size() != 0 || error_addr_q.size() != 0 ||
        stale_pending();
  endfunction

  // the slave writes a burst once its address and all its data are in
  task automatic write_burst(input wr_burst burst);
    for (int beat_index = 0; beat_index < int'(burst.beats); beat_index++) begin
      int unsigned command_beat;
      logic [7:0] strobe;
      command_beat = burst.first_beat + beat_index;
      strobe = 8'hFF;
      if (command_beat + 1 == burst.command.beats && burst.command.bytes % 8 != 0) begin
        strobe = 8'((1 << (burst.command.bytes % 8)) - 1);
      end
      if (burst.strb[beat_index] != strobe) begin
        error($sformatf(
              "strobe %h at %h, expected %h",
              burst.strb[beat_index],
              burst.addr + addr_t'(8 * beat_index),
              strobe
              ));
      end
      if (command_beat < burst.command.data.size() &&
          burst.data[beat_index] != burst.command.data[command_beat][63:0]) begin
        error($sformatf("data at %h is not the client's beat", burst.addr + addr_t'(8 * beat_index)
              ));
      end
      if (burst.strb[beat_index] != 8'hFF) partial_beats++;
      for (int i = 0; i < 8; i++) begin
        if (burst.strb[beat_index][i]) begin
          memory[burst.addr+addr_t'(8*beat_index+i)] = burst.data[beat_index][8*i+:8];
        end
      end
    end
    burst.ready_cycle = cycle + longint'($urandom_range(ph.lat_max, 0));
    b_wait_q.push_back(burst);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < Clients; client++) begin
        cmd_valid[client]  <= 1'b0;
        beat_valid[client] <= 1'b0;
      end
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      // a slave that keeps its bursts also holds the response it offers
      if (!ph.keep_bursts || b_burst == null) b_valid <= 1'b0;
      reset_models();
      // commands that wait through the reset meet the first cycle after it
      if (ph.first_access && !stop_traffic) begin
        for (int client = 0; client < Clients; client++) begin
          offer_command(client);
        end
      end
      cycles_since_reset <= 0;
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;

      // a stray response is reported with its id, in the order taken
      check_stray(stray, stray_id);

      // no address or data within the quiet time after reset
      if ((aw_valid || w_valid) && cycles_since_reset < longint'(BusQuietCycles)) begin
        error($sformatf("write address or data %0d cycles after reset", cycles_since_reset));
      end

      // outstanding commands keep idle_o low
      if (idle && (issued_q[ClientCq].size() != 0 || issued_q[ClientScan].size() != 0)) begin
        error("idle_o high with a command outstanding");
      end

      for (int client = 0; client < Clients; client++) begin
        // commands taken
        if (cmd_valid[client] && cmd_ready[client]) begin
          wr_command command;
          if (cycles_since_reset <= 1) first_cycle_cmds++;
          command = offered[client];
          command.taken = cycle;
          issued_q[client].push_back(command);
          if (!command.queued) queue_beats(command);
          if (command.bytes == 0) empty_commands++;
        end

        // data beats taken, in command order
        if (beat_valid[client] && beat_ready[client]) begin
          void'(beat_q[client].pop_front());
          last_progress = cycle;
        end

        // responses in command order
        if (rsp_valid[client]) begin
          if (issued_q[client].size() == 0) begin
            error($sformatf("client %0d response with no command outstanding", client));
          end else begin
            wr_command command;
            command = issued_q[client].pop_front();
            if (command.beats_left != 0 || command.bursts_done != command.bursts) begin
              error(
                  $sformatf(
                  "client %0d response for %h before all its writes completed", client, command.addr
                  ));
            end
            if (rsp[client].err != command.err) begin
              error($sformatf(
                    "client %0d response err %0d for %h, expected %0d",
                    client,
                    rsp[client].err,
                    command.addr,
                    command.err
                    ));
            end
            for (int i = 0; i < int'(command.beats) * 8; i++) begin
              addr_t address;
              address = command.addr + addr_t'(i);
              if (i < int'(command.bytes)) begin
                if (!memory.exists(
                        address
                    ) || memory[address] != command.data[i/8][8*(i%8)+:8]) begin
                  error($sformatf(
                        "memory at %h wrong after client %0d command at %h",
                        address,
                        client,
                        command.addr
                        ));
                  break;
                end
              end else if (memory.exists(address)) begin
                error($sformatf(
                      "byte %h past the end of the command at %h was written", address, command.addr
                      ));
              end
            end
            responses[client]++;
            if (command.err) error_responses++;
            if (client == ClientCq && ph.hold_scan_b) begin
              cq_hold_responses++;
              if (cycle - command.taken > cq_hold_worst) cq_hold_worst = cycle - command.taken;
            end
          end
          last_progress = cycle;
        end
      end

      // write address against the commands of its id
      if (aw_valid && aw_ready) begin
        wr_burst burst;
        wr_command command;
        int unsigned client;
        burst = new();
        burst.id = aw.id;
        burst.addr = aw.addr;
        burst.beats = int'(aw.len) + 1;
        bursts_seen++;
        if (aw.size != 3'd3 || aw.burst != 2'b01) error("burst not INCR with 8-byte beats");
        if (aw.len > 8'd31) error($sformatf("burst of %0d beats", burst.beats));
        if (int'(aw.addr[11:0]) + 8 * burst.beats > 4096) begin
          error($sformatf("burst at %h of %0d beats crosses 4 KiB", aw.addr, burst.beats));
        end
        if (aw.id != AxiIdScanWrite && aw.id != AxiIdCplWrite) error("write on an unknown id");
        client  = (aw.id == AxiIdScanWrite) ? ClientScan : ClientCq;
        command = null;
        foreach (issued_q[client][i]) begin
          if (issued_q[client][i].beats_left != 0) begin
            command = issued_q[client][i];
            break;
          end
        end
        if (command == null) begin
          error($sformatf("client %0d burst at %h with no command to serve", client, aw.addr));
          command = new();
          command.beats = burst.beats;
          command.bytes = 8 * burst.beats;
        end else begin
          if (aw.addr != command.next_addr || burst.beats > command.beats_left) begin
            error($sformatf(
                  "client %0d burst %h/%0d, expected at %h with %0d beats left",
                  client,
                  aw.addr,
                  burst.beats,
                  command.next_addr,
                  command.beats_left
                  ));
          end
          burst.first_beat = command.beats - command.beats_left;
          if (client == ClientCq && burst.first_beat == 0 && measure &&
              cycle - command.taken > cq_wait) begin
            cq_wait = cycle - command.taken;
          end
          command.next_addr += addr_t'(8 * burst.beats);
          command.beats_left -= (burst.beats > command.beats_left) ? command.beats_left :
              burst.beats;
          command.bursts++;
        end
        burst.command = command;
        aw_order_q.push_back(burst);
        outstanding++;
        if (client == ClientScan) scan_outstanding++;
        if (ph.hold_scan_b && scan_outstanding >= 32 && issued_q[ClientCq].size() != 0) begin
          scan_full_in_hold = 1'b1;
        end
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      // write data, grouped by wlast; a group may come before its address
      if (w_valid && w_ready) begin
        w_data_q.push_back(w.data);
        w_strb_q.push_back(w.strb);
        w_group_beats++;
        if (w.last) begin
          w_group_q.push_back(w_group_beats);
          w_group_beats = 0;
          if (w_group_q.size() > aw_order_q.size()) early_w_beats++;
        end
        if (measure) measured_beats++;
        last_progress = cycle;
      end
      while (w_group_q.size() != 0 && aw_order_q.size() != 0) begin
        wr_burst burst;
        int unsigned beats;
        burst = aw_order_q.pop_front();
        beats = w_group_q.pop_front();
        if (beats != burst.beats) begin
          error($sformatf(
                "burst at %h has %0d data beats, expected %0d", burst.addr, beats, burst.beats));
        end
        for (int i = 0; i < int'(beats); i++) begin
          burst.data.push_back(w_data_q.pop_front());
          burst.strb.push_back(w_strb_q.pop_front());
        end
        while (burst.data.size() < int'(burst.beats)) begin
          burst.data.push_back('0);
          burst.strb.push_back('0);
        end
        write_burst(burst);
      end

      // write response taken
      if (b_valid && b_ready) begin
        if (b_burst.stale) begin
          expect_stray(b_burst.id);
          stray_responses++;
        end else begin
          b_burst.command.bursts_done++;
          if (b_burst.err) begin
            b_burst.command.err = 1'b1;
            error_addr_q.push_back(b_burst.addr);
          end
          outstanding--;
          if (b_burst.id == AxiIdScanWrite) scan_outstanding--;
        end
        foreach (b_wait_q[i]) begin
          if (b_wait_q[i] == b_burst) begin
            b_wait_q.delete(i);
            break;
          end
        end
        b_burst = null;
      end

      // write error pulses, one per failing response
      if (write_error) begin
        if (error_addr_q.size() == 0) begin
          error("write_error_o with no failing response");
        end else begin
          addr_t expected;
          expected = error_addr_q.pop_front();
          if (write_error_addr != expected) begin
            error($sformatf("write_error_addr_o %h, expected %h", write_error_addr, expected));
          end
        end
      end

      if (work_pending() && cycle - last_progress > longint'(HangCycles)) begin
        error("no progress");
        last_progress = cycle;
      end

      // next commands and beats
      for (int client = 0; client < Clients; client++) begin
        if (!cmd_valid[client] || cmd_ready[client]) begin
          cmd_valid[client] <= 1'b0;
          if (!stop_traffic && pct(
                  ph.cmd_pct[client]
              ) && (client == ClientCq || beat_q[client].size() < 8192)) begin
            offer_command(client);
          end
        end
        if (!beat_valid[client] || beat_ready[client]) begin
          beat_valid[client] <= 1'b0;
          if (beat_q[client].size() != 0 && pct(ph.beat_pct[client])) begin
            beat_valid[client] <= 1'b1;
            beat[client].data  <= beat_q[client][0][63:0];
            beat[client].last  <= beat_q[client][0][64];
          end
        end
      end

      // write response: one id in order, ids in any order
      if (!b_valid || b_ready) begin
        wr_burst eligible[$];
        bit seen[Clients];
        b_valid <= 1'b0;
        eligible.delete();
        seen[ClientCq]   = 1'b0;
        seen[ClientScan] = 1'b0;
        // responses of before the reset go first and without gaps
        foreach (b_wait_q[i]) begin
          if (b_wait_q[i].stale && eligible.size() == 0) eligible.push_back(b_wait_q[i]);
        end
        if (eligible.size() == 0) foreach (b_wait_q[i]) begin
          int unsigned client;
          client = (b_wait_q[i].id == AxiIdScanWrite) ? ClientScan : ClientCq;
          if (!seen[client] && b_wait_q[i].ready_cycle <= cycle &&
              !(ph.hold_scan_b && client == ClientScan)) begin
            eligible.push_back(b_wait_q[i]);
          end
          seen[client] = 1'b1;
        end
        if (eligible.size() != 0 && (eligible[0].stale || pct(ph.b_valid_pct))) begin
          b_burst = eligible[$urandom_range(eligible.size()-1, 0)];
          b_burst.err = pct(ph.err_pct) != 0;
          b_valid <= 1'b1;
          b.id <= b_burst.id;
          b.resp <= b_burst.err ? ($urandom_range(1, 0) != 0 ? 2'b10 : 2'b11) : 2'b00;
        end
      end

      aw_ready <= pct(ph.aw_ready_pct) != 0;
      w_ready  <= pct(ph.w_ready_pct) != 0;
    end
  end



  // nothing is offered or taken while in reset, checked once the flops have seen it
  bit held_in_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && held_in_reset && (aw_valid || w_valid || b_ready || cmd_ready[0] || cmd_ready[1] ||
                   beat_ready[0] || beat_ready[1] || rsp_valid[0] || rsp_valid[1])) begin
      error("valid or ready high in reset");
    end
    held_in_reset <= !rst_n;
  end

  function automatic phase_t random_phase();
    phase_t p;
    p.cycles = 3000;
    p.cmd_pct[ClientCq] = pct(30) ? 0 : $urandom_range(30, 1);
    p.cmd_pct[ClientScan] = $urandom_range(100, 5);
    p.beat_pct[ClientCq] = $urandom_range(100, 20);
    p.beat_pct[ClientScan] = $urandom_range(100, 20);
    p.beats_after_cmd = pct(50) != 0;
    p.aw_ready_pct = pct(20) ? $urandom_range(5, 2) : $urandom_range(100, 20);
    p.w_ready_pct = $urandom_range(100, 20);
    p.b_valid_pct = $urandom_range(100, 20);
    p.lat_max = $urandom_range(200, 0);
    p.err_pct = pct(50) ? $urandom_range(20, 1) : 0;
    p.scan_kind = $urandom_range(2, 0);
    p.reset = pct(25) != 0;
    p.keep_bursts = pct(60) != 0;
    p.first_access = pct(50) != 0;
    p.hold_scan_b = 1'b0;
    return p;
  endfunction

  task automatic drain();
    int unsigned waited;
    stop_traffic = 1'b1;
    ph.aw_ready_pct = 100;
    ph.w_ready_pct = 100;
    ph.b_valid_pct = 100;
    ph.beat_pct[ClientCq] = 100;
    ph.beat_pct[ClientScan] = 100;
    waited = 0;
    while (work_pending() && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    if (stray_expect_q.size() != 0) error("stray responses taken but not reported");
    if (work_pending()) error("traffic did not drain");
    if (!idle) error("idle_o low after the traffic drained");
    stop_traffic = 1'b0;
  endtask



  real scan_rate;
  real record_rate;
  real small_rate;
  int unsigned small_outstanding;
  int unsigned throughput_outstanding;
  int unsigned record_outstanding;

  task automatic measure_scan(input int unsigned kind, output real rate,
                              output int unsigned most_outstanding);
    ph.cycles = 0;
    // completions beside the scan stream, except in the run whose rate is checked
    ph.cmd_pct[ClientCq] = (kind == 1) ? 0 : 1;
    ph.cmd_pct[ClientScan] = 100;
    ph.beat_pct[ClientCq] = 100;
    ph.beat_pct[ClientScan] = 100;
    ph.beats_after_cmd = 1'b0;
    ph.aw_ready_pct = 100;
    ph.w_ready_pct = 100;
    ph.b_valid_pct = 100;
    ph.lat_max = 200;
    ph.err_pct = 0;
    ph.scan_kind = kind;
    repeat (2000) @(negedge clk);
    max_outstanding = 0;
    measured_beats = 0;
    measured_cycles = 0;
    measure = 1'b1;
    repeat (20000) @(negedge clk);
    measure = 1'b0;
    // a completion command still without an address counts too
    foreach (issued_q[ClientCq][i]) begin
      if (issued_q[ClientCq][i].bursts == 0 && cycle - issued_q[ClientCq][i].taken > cq_wait) begin
        cq_wait = cycle - issued_q[ClientCq][i].taken;
      end
    end
    most_outstanding = max_outstanding;
    rate = real'(measured_beats) / real'(measured_cycles);
    drain();
  endtask

  // scan responses held while completions go on beside long scan commands
  task automatic hold_scan_responses();
    ph = random_phase();
    ph.cmd_pct[ClientCq] = 2;
    ph.cmd_pct[ClientScan] = 100;
    ph.beat_pct[ClientCq] = 100;
    ph.beat_pct[ClientScan] = 100;
    ph.beats_after_cmd = 1'b0;
    ph.aw_ready_pct = 100;
    ph.w_ready_pct = 100;
    ph.b_valid_pct = 100;
    ph.lat_max = 50;
    ph.err_pct = 0;
    ph.scan_kind = 1;
    ph.hold_scan_b = 1'b1;
    repeat (5000) @(negedge clk);
    // completions still unanswered long after they were taken
    foreach (issued_q[ClientCq][i]) begin
      if (cycle - issued_q[ClientCq][i].taken > 1000) cq_hold_stalled++;
    end
    ph.hold_scan_b = 1'b0;
    drain();
  endtask

  longint stray_idle_responses;
  longint stray_idle_low;

  // Write responses are left owed by the slave across a reset, and no work is offered after it.
  // The slave returns every response in the quiet time, and idle_o must stay high in every cycle.
  task automatic stray_after_reset();
    longint strays_before;
    ph.cycles = 0;
    ph.cmd_pct[ClientCq] = 20;
    ph.cmd_pct[ClientScan] = 100;
    ph.beat_pct[ClientCq] = 100;
    ph.beat_pct[ClientScan] = 100;
    ph.beats_after_cmd = 1'b0;
    ph.aw_ready_pct = 100;
    ph.w_ready_pct = 100;
    ph.b_valid_pct = 100;
    ph.lat_max = 2000;
    ph.err_pct = 0;
    ph.scan_kind = 1;
    ph.reset = 1'b0;
    ph.keep_bursts = 1'b1;
    ph.first_access = 1'b0;
    ph.hold_scan_b = 1'b0;
    repeat (400) @(negedge clk);
    stop_traffic = 1'b1;
    strays_before = stray_responses;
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
    stray_idle_responses = stray_responses - strays_before;
    drain();
  endtask

  initial begin
    int unsigned phases;
    init_common();
    if (!$value$plusargs("phases=%d", phases)) phases = 30;
    measured_beats = 0;
    responses[0] = 0;
    responses[1] = 0;
    error_responses = 0;
    bursts_seen = 0;
    partial_beats = 0;
    empty_commands = 0;
    early_w_beats = 0;
    max_outstanding = 0;
    cq_wait = 0;
    stray_responses = 0;
    scan_outstanding = 0;
    scan_full_in_hold = 1'b0;
    cq_hold_worst = 0;
    cq_hold_responses = 0;
    cq_hold_stalled = 0;
    next_addr[ClientCq] = 32'h4000_0000;
    next_addr[ClientScan] = 32'h9000_0000;
    ph = random_phase();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned index = 0; index < phases; index++) begin
      int unsigned reset_at;
      ph = random_phase();
      reset_at = ph.reset ? $urandom_range(ph.cycles - 1, 1) : ph.cycles;
      for (int unsigned step = 0; step < ph.cycles; step++) begin
        if (step == reset_at) do_reset();
        else @(negedge clk);
      end
      if (index % 4 == 3) drain();
    end
    drain();
    hold_scan_responses();

    // long scan streams at 200 cycles of write response latency
    measure_scan(1, scan_rate, throughput_outstanding);
    measure_scan(2, record_rate, record_outstanding);
    measure_scan(3, small_rate, small_outstanding);

    $display(
        "responses: %0d completion, %0d scan, %0d with error; %0d bursts, %0d partial beats, %0d empty commands, %0d data bursts ahead of their address, %0d resets",
        responses[ClientCq], responses[ClientScan], error_responses, bursts_seen, partial_beats,
        empty_commands, early_w_beats, resets);
    $display(
        "scan stream at 200 cycles of response latency: 4 KiB commands %.3f W beats per cycle (%0d writes outstanding at most), 8 B to 4 KiB commands with completions beside them %.3f (%0d), 8 B to 128 B commands with completions %.3f (%0d)",
        scan_rate, throughput_outstanding, record_rate, record_outstanding, small_rate,
        small_outstanding);
    $display(
        "completion writes behind the scan stream: first address at most %0d cycles after the command",
        cq_wait);
    $display(
        "reset: %0d stray responses after it, %0d commands in the first cycle after it; scan responses held: %0d completions answered, at most %0d cycles after the command, %0d waiting longer",
        stray_responses, first_cycle_cmds, cq_hold_responses, cq_hold_worst, cq_hold_stalled);
    if (cq_wait > 1500) error("completion writes starved behind the scan stream");
    if (cq_hold_responses == 0 || cq_hold_worst > 1000 || cq_hold_stalled != 0) begin
      error("completion writes stalled while the scan client had no response room");
    end
    if (scan_rate < 0.99) error("scan stream below one W beat per cycle less 1%");
    if (throughput_outstanding < 8) error("fewer than 8 writes outstanding");
    if (error_responses == 0 || partial_beats == 0 || empty_commands == 0 || resets == 0 ||
        stray_responses == 0 || first_cycle_cmds == 0 || !scan_full_in_hold ||
        early_w_beats == 0 ||
        responses[ClientCq] == 0) begin
      error("stimulus missed a required case");
    end

    // after the counts above, which judge the random phases alone
    stray_idle_responses = 0;
    stray_idle_low = 0;
    stray_after_reset();
    $display(
        "stray: %0d write responses owed from before a reset with nothing in flight, idle_o low in %0d cycles",
        stray_idle_responses, stray_idle_low);
    if (stray_idle_low != 0) error("idle_o low while stray write responses returned");
    if (stray_idle_responses < 8) error("too few stray write responses after the directed reset");
    tb_unit_pkg::finish_test(errors);
  end



endmodule
