module rfdr_replay_dma
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           cq_cmd_valid_i,
    output logic           cq_cmd_ready_o,
    input  wr_cmd_t        cq_cmd_i,
    input  logic           cq_beat_valid_i,
    output logic           cq_beat_ready_o,
    input  wr_beat_t       cq_beat_i,
    output logic           cq_rsp_valid_o,
    output wr_rsp_t        cq_rsp_o,
    input  logic           scan_cmd_valid_i,
    output logic           scan_cmd_ready_o,
    input  wr_cmd_t        scan_cmd_i,
    input  logic           scan_beat_valid_i,
    output logic           scan_beat_ready_o,
    input  wr_beat_t       scan_beat_i,
    output logic           scan_rsp_valid_o,
    output wr_rsp_t        scan_rsp_o,
    output logic           aw_valid_o,
    input  logic           aw_ready_i,
    output axi_ax_t        aw_o,
    output logic           w_valid_o,
    input  logic           w_ready_i,
    output axi_w_t         w_o,
    input  logic           b_valid_i,
    output logic           b_ready_o,
    input  axi_b_t         b_i,
    output logic           write_error_o,
    output addr_t          write_error_addr_o,
    output logic           stray_o,
    output logic     [3:0] stray_id_o,
    output logic           idle_o
);

  // clients
  localparam int unsigned Clients = 2;
  localparam int unsigned ClientCq = 0;
  localparam int unsigned ClientScan = 1;

  // burst geometry
  localparam int unsigned BurstBeats = BurstBytes / 8;
  localparam int unsigned BeatWidth = $clog2(BurstBeats);
  localparam int unsigned CmdBeatWidth = $bits(wr_cmd_t) - $bits(addr_t) - 3;
  localparam logic [CmdBeatWidth-BeatWidth-1:0] OffsetSign = '1;

  // queue depths
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned JumpDepth = 4;
  localparam int unsigned CqOutstanding = 8;
  localparam int unsigned ScanOutstanding = 32;
  localparam int unsigned OutstandingWidth = $clog2(CqOutstanding + ScanOutstanding + 1);
  localparam int unsigned QuietCountWidth = $clog2(BusQuietCycles + 1);
  localparam logic [QuietCountWidth-1:0] QuietLast = QuietCountWidth'(BusQuietCycles - 1);

  // axi constants
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSizeBeat = 3'd3;

  // a command as the splitter takes it, with its size decoded ahead of the register
  typedef struct packed {
    logic [31:3]             addr;
    logic [CmdBeatWidth-1:0] beats_m1;
    logic [2:0]              tail_bytes;
    logic                    empty;
  } split_cmd_t;

  // one burst in write data order
  typedef struct packed {
    logic                 client;
    logic [BeatWidth-1:0] beats_m1;
    logic                 cmd_last;
    logic [2:0]           tail_bytes;
  } order_t;

  // One burst waiting for its write response. Its address is the end of the burst before it,
  // unless it starts a command elsewhere, whose address then waits in the jump queue.
  typedef struct packed {
    logic                 jump;
    logic                 cmd_last;
    logic [BeatWidth-1:0] beats_m1;
  } pending_t;

  // client inputs
  logic       [             Clients-1:0] cmd_valid;
  logic       [             Clients-1:0] cmd_ready;
  wr_cmd_t    [             Clients-1:0] cmd;
  logic       [             Clients-1:0] beat_valid;
  logic       [             Clients-1:0] beat_ready;
  wr_beat_t   [             Clients-1:0] beat;
  logic       [             Clients-1:0] cmd_skid_valid;
  logic       [             Clients-1:0] cmd_skid_ready;
  split_cmd_t [             Clients-1:0] cmd_entry;
  split_cmd_t [             Clients-1:0] cmd_skid;
  logic       [             Clients-1:0] beat_skid_valid;
  logic       [             Clients-1:0] beat_skid_ready;
  wr_beat_t   [             Clients-1:0] beat_skid;
  logic       [             Clients-1:0] cmd_empty;
  logic       [             Clients-1:0] take;
  logic       [             Clients-1:0] empty_done;

  // burst splitter of each client
  logic       [             Clients-1:0] split_valid_q;
  logic       [             Clients-1:0] split_jump_q;
  logic       [             Clients-1:0] split_final;
  logic       [             Clients-1:0] split_free;
  logic       [                    31:3] split_addr          [Clients];
  logic       [           BeatWidth-1:0] split_beats_m1      [Clients];
  logic       [                     2:0] split_tail          [Clients];
  logic       [             Clients-1:0] issue_ok;
  logic                                  issue_client;
  logic                                  last_issue_client_q;
  logic                                  aw_issue;
  logic       [             Clients-1:0] client_issue;

  // write address
  logic                                  quiet_q;
  logic       [     QuietCountWidth-1:0] quiet_count_q;
  logic                                  aw_push_ready;
  axi_ax_t                               aw_push;

  // write data order
  logic                                  order_push_ready;
  order_t                                order_push;
  logic                                  order_valid;
  logic                                  order_pop;
  order_t                                order_head;
  logic       [$clog2(OrderDepth+1)-1:0] order_count;

  // write data
  logic                                  w_push_ready;
  axi_w_t                                w_push;
  logic       [           BeatWidth-1:0] w_beat_q;
  logic                                  w_move;
  logic                                  w_burst_last;
  wr_beat_t                              w_source;
  logic                                  w_tail;

  // write responses
  logic       [             Clients-1:0] pending_push_ready;
  logic       [             Clients-1:0] pending_valid;
  logic       [             Clients-1:0] pending_pop;
  pending_t   [             Clients-1:0] pending_head;
  logic       [             Clients-1:0] jump_valid;
  logic       [                    31:3] jump_head           [Clients];
  logic       [                    31:3] resp_next_q         [Clients];
  logic       [    OutstandingWidth-1:0] outstanding_q;
  logic                                  resp_valid;
  axi_b_t                                resp;
  logic                                  resp_client;
  logic                                  resp_known;
  logic                                  resp_taken;
  logic                                  resp_error;
  logic                                  addr_valid_q;
  logic                                  addr_client_q;
  logic                                  addr_jump_q;
  logic       [           BeatWidth-1:0] addr_beats_m1_q;
  logic       [                    31:3] addr_jump_head_q;
  logic                                  addr_error_q;
  logic       [                    31:3] resp_addr;
  logic       [             Clients-1:0] err_acc_q;
  logic       [             Clients-1:0] rsp_valid_q;
  logic       [             Clients-1:0] rsp_err_q;
  logic                                  write_error_q;
  addr_t                                 write_error_addr_q;
  logic                                  stray_q;
  logic       [                     3:0] stray_id_q;
  logic                                  idle_q;

  function automatic logic [7:0] tail_strobe(input logic [2:0] tail_bytes);
    return (tail_bytes == 3'd0) ? 8'hFF : (8'h01 << tail_bytes) - 8'h01;
  endfunction

  // client inputs, each channel registered
  assign cmd_valid[ClientCq]    = cq_cmd_valid_i;
  assign cmd_valid[ClientScan]  = scan_cmd_valid_i;
  assign cmd[ClientCq]          = cq_cmd_i;
  assign cmd[ClientScan]        = scan_cmd_i;
  assign beat_valid[ClientCq]   = cq_beat_valid_i;
  assign beat_valid[ClientScan] = scan_beat_valid_i;
  assign beat[ClientCq]         = cq_beat_i;
  assign beat[ClientScan]       = scan_beat_i;
  assign cq_cmd_ready_o         = cmd_ready[ClientCq];
  assign scan_cmd_ready_o       = cmd_ready[ClientScan];
  assign cq_beat_ready_o        = beat_ready[ClientCq];
  assign scan_beat_ready_o      = beat_ready[ClientScan];

  // No address goes out for BusQuietCycles after reset, so that bursts issued before it can end.
  // The end of the count is compared a cycle ahead, so the address pick starts from a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
      quiet_q       <= 1'b1;
    end else if (quiet_q) begin
      quiet_count_q <= quiet_count_q + 1'b1;
      quiet_q       <= quiet_count_q != QuietLast;
    end
  end

  // address pick, alternating between clients that have a burst and room for its response
  assign issue_ok = split_valid_q & pending_push_ready;
  assign issue_client = (&issue_ok) ? !last_issue_client_q : issue_ok[ClientScan];
  assign aw_issue = !quiet_q && (|issue_ok) && aw_push_ready && order_push_ready;

  always_comb begin
    client_issue = '0;
    client_issue[issue_client] = aw_issue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_issue_client_q <= 1'b0;
    end else if (aw_issue) begin
      last_issue_client_q <= issue_client;
    end
  end

  // per client: command and beat registers, splitter and bursts waiting for a response
  for (genvar client = 0; client < Clients; client++) begin : g_client
    localparam int unsigned Depth = (client == ClientCq) ? CqOutstanding : ScanOutstanding;

    logic [               31:3] addr_q;
    logic [   CmdBeatWidth-1:0] beats_m1_q;
    logic [                2:0] tail_q;
    logic                       final_q;
    logic [      BeatWidth-1:0] to_boundary_m1;
    logic [      BeatWidth-1:0] cmd_to_boundary_m1;
    logic [   CmdBeatWidth-1:0] rest_m1;
    logic [               31:3] expect_q;
    logic                       expect_valid_q;
    logic                       cmd_jump;
    logic                       jump_push;
    logic                       jump_pop;
    logic                       jump_push_ready;
    logic [$clog2(Depth+1)-1:0] count;

    assign cmd_entry[client] = '{
            addr: cmd[client].addr[31:3],
            beats_m1: CmdBeatWidth'((cmd[client].bytes - 17'd1) >> 3),
            tail_bytes: cmd[client].bytes[2:0],
            empty: cmd[client].bytes == '0
        };

    rfdr_skid #(
        .data_t(split_cmd_t)
    ) u_cmd_skid (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cmd_valid[client]),
        .ready_o(cmd_ready[client]),
        .data_i (cmd_entry[client]),
        .valid_o(cmd_skid_valid[client]),
        .ready_i(cmd_skid_ready[client]),
        .data_o (cmd_skid[client])
    );

    rfdr_skid #(
        .data_t(wr_beat_t)
    ) u_beat_skid (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(beat_valid[client]),
        .ready_o(beat_ready[client]),
        .data_i (beat[client]),
        .valid_o(beat_skid_valid[client]),
        .ready_i(beat_skid_ready[client]),
        .data_o (beat_skid[client])
    );

    // an empty command is answered once the client has no burst waiting for a response
    assign cmd_empty[client] = cmd_skid[client].empty;
    assign split_free[client] = !split_valid_q[client] ||
        (client_issue[client] && split_final[client]);
    assign cmd_jump = !expect_valid_q || cmd_skid[client].addr != expect_q;
    assign take[client] = cmd_skid_valid[client] && (cmd_empty[client] ?
        (!split_valid_q[client] && !client_issue[client] && !pending_valid[client]) :
        (split_free[client] && jump_push_ready));
    assign cmd_skid_ready[client] = take[client];
    assign empty_done[client] = take[client] && cmd_empty[client];

    // splitter, cutting at every 256-byte host boundary
    assign to_boundary_m1 = ~addr_q[7:3];
    assign cmd_to_boundary_m1 = ~cmd_skid[client].addr[7:3];
    assign split_final[client] = final_q;
    assign split_addr[client] = addr_q;
    assign split_beats_m1[client] = split_final[client] ? beats_m1_q[BeatWidth-1:0] :
        to_boundary_m1;
    assign split_tail[client] = tail_q;

    // adding the sign-extended word offset subtracts the 32 - offset beats of a full burst
    assign rest_m1 = beats_m1_q + {OffsetSign, addr_q[7:3]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        split_valid_q[client] <= 1'b0;
        split_jump_q[client]  <= 1'b0;
        expect_valid_q        <= 1'b0;
        expect_q              <= '0;
      end else if (take[client] && !cmd_empty[client]) begin
        split_valid_q[client] <= 1'b1;
        split_jump_q[client] <= cmd_jump;
        expect_valid_q <= 1'b1;
        expect_q <= cmd_skid[client].addr + 29'(cmd_skid[client].beats_m1) + 29'd1;
      end else if (client_issue[client]) begin
        split_jump_q[client] <= 1'b0;
        if (split_final[client]) begin
          split_valid_q[client] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take[client] && !cmd_empty[client]) begin
        addr_q     <= cmd_skid[client].addr;
        beats_m1_q <= cmd_skid[client].beats_m1;
        tail_q     <= cmd_skid[client].tail_bytes;
        final_q    <= cmd_skid[client].beats_m1 <= CmdBeatWidth'(cmd_to_boundary_m1);
      end else if (client_issue[client]) begin
        addr_q     <= {addr_q[31:8] + 24'd1, 5'd0};
        beats_m1_q <= rest_m1;
        final_q    <= rest_m1 < CmdBeatWidth'(BurstBeats);
      end
    end

    // start address of each command that does not follow the one before it
    assign jump_push = take[client] && !cmd_empty[client] && cmd_jump;
    assign jump_pop  = pending_pop[client] && pending_head[client].jump;

    // The room in the jump queue is read from its ready, so its count is left open. The queue
    // writes ahead, so the take decision, which waits for the address pick, drives only its
    // pointers and count.
    /* verilator lint_off PINCONNECTEMPTY */
    rfdr_fifo #(
        .data_t    (logic [31:3]),
        .Depth     (JumpDepth),
        .WriteAhead(1'b1)
    ) u_jump_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .valid_i(jump_push),
        .ready_o(jump_push_ready),
        .data_i (cmd_skid[client].addr),
        .valid_o(jump_valid[client]),
        .ready_i(jump_pop),
        .data_o (jump_head[client]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // bursts waiting for their response, in issue order as the id keeps them, written ahead too
    rfdr_fifo #(
        .data_t    (pending_t),
        .Depth     (Depth),
        .WriteAhead(1'b1)
    ) u_pending_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .valid_i(client_issue[client]),
        .ready_o(pending_push_ready[client]),
        .data_i ({split_jump_q[client], split_final[client], split_beats_m1[client]}),
        .valid_o(pending_valid[client]),
        .ready_i(pending_pop[client]),
        .data_o (pending_head[client]),
        .count_o(count)
    );

    // address after the last burst answered
    always_ff @(posedge clk_i) begin
      if (addr_valid_q && (addr_client_q == 1'(client))) begin
        resp_next_q[client] <= resp_addr + 29'(addr_beats_m1_q) + 29'd1;
      end
    end

    // client checks
`ifndef FORMAL
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        split_valid_q[client] |-> final_q == (beats_m1_q <= CmdBeatWidth'(to_boundary_m1)));
    assert property (@(posedge clk_i) disable iff (!rst_ni) jump_push |-> jump_push_ready);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_valid[client] && pending_head[client].jump |-> jump_valid[client]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count) <= int'(outstanding_q));
`endif
  end

  // write address from the picked splitter, registered at the port
  always_comb begin
    aw_push.id    = issue_client ? AxiIdScanWrite : AxiIdCplWrite;
    aw_push.addr  = {split_addr[issue_client], 3'b000};
    aw_push.len   = 8'(split_beats_m1[issue_client]);
    aw_push.size  = AxiSizeBeat;
    aw_push.burst = AxiBurstIncr;
    aw_push.lock  = 1'b0;
    aw_push.cache = 4'd0;
    aw_push.prot  = 3'b000;
    aw_push.qos   = 4'd0;
  end

  rfdr_skid #(
      .data_t(axi_ax_t)
  ) u_aw_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(aw_issue),
      .ready_o(aw_push_ready),
      .data_i (aw_push),
      .valid_o(aw_valid_o),
      .ready_i(aw_ready_i),
      .data_o (aw_o)
  );

  // write data order, pushed with the address so data never waits on aw_ready
  assign order_push.client     = issue_client;
  assign order_push.beats_m1   = split_beats_m1[issue_client];
  assign order_push.cmd_last   = split_final[issue_client];
  assign order_push.tail_bytes = split_tail[issue_client];

  rfdr_fifo #(
      .data_t(order_t),
      .Depth (OrderDepth)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(aw_issue),
      .ready_o(order_push_ready),
      .data_i (order_push),
      .valid_o(order_valid),
      .ready_i(order_pop),
      .data_o (order_head),
      .count_o(order_count)
  );

  // write data, registered at the port
  assign w_source = beat_skid[order_head.client];
  assign w_burst_last = w_beat_q == order_head.beats_m1;
  assign w_move = order_valid && beat_skid_valid[order_head.client] && w_push_ready;
  assign order_pop = w_move && w_burst_last;
  assign w_tail = w_burst_last && order_head.cmd_last;

  always_comb begin
    beat_skid_ready = '0;
    beat_skid_ready[order_head.client] = w_move;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_move) begin
      w_beat_q <= w_burst_last ? '0 : w_beat_q + 1'b1;
    end
  end

  assign w_push.data = w_source.data;
  assign w_push.strb = w_tail ? tail_strobe(order_head.tail_bytes) : 8'hFF;
  assign w_push.last = w_burst_last;

  rfdr_skid #(
      .data_t(axi_w_t)
  ) u_w_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(w_move),
      .ready_o(w_push_ready),
      .data_i (w_push),
      .valid_o(w_valid_o),
      .ready_i(w_ready_i),
      .data_o (w_o)
  );

  // write responses, registered before use
  rfdr_skid #(
      .data_t(axi_b_t)
  ) u_b_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(b_valid_i),
      .ready_o(b_ready_o),
      .data_i (b_i),
      .valid_o(resp_valid),
      .ready_i(1'b1),
      .data_o (resp)
  );

  // a response of no burst waiting is taken and dropped
  assign resp_client = resp.id == AxiIdScanWrite;
  assign resp_known = (resp.id == AxiIdCplWrite || resp.id == AxiIdScanWrite) &&
      pending_valid[resp_client];
  assign resp_taken = resp_valid && resp_known;
  assign resp_error = resp.resp[1];

  // The burst address of a response is worked out in the cycle after it is taken, to keep the
  // pending queue read out of the address adder. Only write errors wait for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= 1'b0;
      addr_error_q <= 1'b0;
    end else begin
      addr_valid_q <= resp_taken;
      addr_error_q <= resp_taken && resp_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_taken) begin
      addr_client_q    <= resp_client;
      addr_jump_q      <= pending_head[resp_client].jump;
      addr_beats_m1_q  <= pending_head[resp_client].beats_m1;
      addr_jump_head_q <= jump_head[resp_client];
    end
  end

  assign resp_addr = addr_jump_q ? addr_jump_head_q : resp_next_q[addr_client_q];

  always_comb begin
    pending_pop = '0;
    pending_pop[resp_client] = resp_taken;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (aw_issue && !resp_taken) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (resp_taken && !aw_issue) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_acc_q     <= '0;
      rsp_valid_q   <= '0;
      rsp_err_q     <= '0;
      write_error_q <= 1'b0;
      stray_q       <= 1'b0;
      stray_id_q    <= '0;
    end else begin
      rsp_valid_q   <= empty_done;
      rsp_err_q     <= '0;
      write_error_q <= addr_error_q;
      stray_q       <= resp_valid && !resp_known;
      if (resp_valid && !resp_known) begin
        stray_id_q <= resp.id;
      end
      if (resp_taken) begin
        if (pending_head[resp_client].cmd_last) begin
          rsp_valid_q[resp_client] <= 1'b1;
          rsp_err_q[resp_client]   <= err_acc_q[resp_client] || resp_error;
          err_acc_q[resp_client]   <= 1'b0;
        end else begin
          err_acc_q[resp_client] <= err_acc_q[resp_client] || resp_error;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (addr_error_q) begin
      write_error_addr_q <= {resp_addr, 3'b000};
    end
  end

  assign cq_rsp_valid_o = rsp_valid_q[ClientCq];
  assign cq_rsp_o.err = rsp_err_q[ClientCq];
  assign scan_rsp_valid_o = rsp_valid_q[ClientScan];
  assign scan_rsp_o.err = rsp_err_q[ClientScan];
  assign write_error_o = write_error_q;
  assign write_error_addr_o = write_error_addr_q;
  assign stray_o = stray_q;
  assign stray_id_o = stray_id_q;

  // A response of a burst waiting is covered by outstanding_q, and a stray one changes nothing,
  // so the response register is left out. The flag is a flop that falls with the command or beat
  // taken and rises a cycle after the work is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !(|(cmd_valid & cmd_ready)) && !(|(beat_valid & beat_ready)) &&
          !(|cmd_skid_valid) && !(|beat_skid_valid) && !(|split_valid_q) && !aw_valid_o &&
          !order_valid && !w_valid_o && (outstanding_q == '0) && !(|rsp_valid_q) &&
          !addr_valid_q && !write_error_q;
    end
  end

  assign idle_o = idle_q;

  // assertions, left out of proofs of the units that use this one
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Cfg.AddrWidth != $bits(addr_t)) begin : gen_addr_check
    $error("rfdr_replay_dma drives 32-bit host addresses");
  end

  // handshakes
  assert property (aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_o));
  assert property (w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o));

  // requests from the clients
  assert property (cq_cmd_valid_i |-> cq_cmd_i.addr[2:0] == 3'b000);
  assert property (scan_cmd_valid_i |-> scan_cmd_i.addr[2:0] == 3'b000);
  assert property (w_move |-> w_source.last == w_tail);

  // burst rules
  assert property (aw_valid_o |-> aw_o.len < 8'(BurstBeats));
  assert property (aw_valid_o |-> {1'b0, aw_o.addr[11:3]} + 10'(aw_o.len) < 10'd512);
  assert property (aw_valid_o |-> aw_o.addr[2:0] == 3'b000);
  assert property (w_valid_o && w_o.strb != 8'hFF |-> w_o.last);
  assert property (aw_issue |-> issue_ok[issue_client]);
  assert property (quiet_q |-> !aw_valid_o && !w_valid_o);
  assert property (quiet_q == (quiet_count_q != QuietCountWidth'(BusQuietCycles)));

  // outstanding bursts
  assert property (outstanding_q <= OutstandingWidth'(CqOutstanding + ScanOutstanding));
  assert property (outstanding_q == '0 |-> pending_valid == '0);
  assert property (OutstandingWidth'(order_count) <= outstanding_q);

  // responses of one client in issue order, empty commands answered after them
  assert property (resp_taken |-> !empty_done[resp_client]);
`endif

endmodule
