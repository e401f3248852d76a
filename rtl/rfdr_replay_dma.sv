module rfdr_replay_dma
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     cq_cmd_valid_i,
    output logic     cq_cmd_ready_o,
    input  wr_cmd_t  cq_cmd_i,
    input  logic     cq_beat_valid_i,
    output logic     cq_beat_ready_o,
    input  wr_beat_t cq_beat_i,
    output logic     cq_rsp_valid_o,
    output wr_rsp_t  cq_rsp_o,
    input  logic     scan_cmd_valid_i,
    output logic     scan_cmd_ready_o,
    input  wr_cmd_t  scan_cmd_i,
    input  logic     scan_beat_valid_i,
    output logic     scan_beat_ready_o,
    input  wr_beat_t scan_beat_i,
    output logic     scan_rsp_valid_o,
    output wr_rsp_t  scan_rsp_o,
    output logic     aw_valid_o,
    input  logic     aw_ready_i,
    output axi_ax_t  aw_o,
    output logic     w_valid_o,
    input  logic     w_ready_i,
    output axi_w_t   w_o,
    input  logic     b_valid_i,
    output logic     b_ready_o,
    input  axi_b_t   b_i,
    output logic     write_error_o,
    output addr_t    write_error_addr_o,
    output logic     idle_o
);

  // clients, the completion queue ahead of the scanner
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
  localparam int unsigned CqOutstanding = 8;
  localparam int unsigned ScanOutstanding = 32;
  localparam int unsigned OutstandingWidth = $clog2(CqOutstanding + ScanOutstanding + 1);

  // axi constants
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSizeBeat = 3'd3;

  // one burst in write data order
  typedef struct packed {
    logic                 client;
    logic [BeatWidth-1:0] beats_m1;
    logic                 cmd_last;
    logic [2:0]           tail_bytes;
  } order_t;

  // one burst waiting for its write response
  typedef struct packed {
    logic [31:3] addr;
    logic        cmd_last;
  } pending_t;

  // client inputs
  logic     [             Clients-1:0] cmd_valid;
  logic     [             Clients-1:0] cmd_ready;
  wr_cmd_t  [             Clients-1:0] cmd;
  logic     [             Clients-1:0] beat_valid;
  logic     [             Clients-1:0] beat_ready;
  wr_beat_t [             Clients-1:0] beat;
  logic     [             Clients-1:0] pick_open;
  logic     [        CmdBeatWidth-1:0] split_rest_m1;
  logic     [             Clients-1:0] pending_room;
  logic                                pick_client;
  logic                                pick_valid;
  logic                                pick_empty;
  logic                                pick_take;
  logic     [             Clients-1:0] empty_done;
  logic     [             Clients-1:0] cmd_skid_valid;
  logic     [             Clients-1:0] cmd_skid_ready;
  wr_cmd_t  [             Clients-1:0] cmd_skid;
  logic     [             Clients-1:0] beat_skid_valid;
  logic     [             Clients-1:0] beat_skid_ready;
  wr_beat_t [             Clients-1:0] beat_skid;

  // burst splitter
  logic                                split_valid_q;
  logic                                split_client_q;
  logic     [                    31:3] split_addr_q;
  logic     [        CmdBeatWidth-1:0] split_beats_m1_q;
  logic     [                     2:0] split_tail_q;
  logic     [           BeatWidth-1:0] to_boundary_m1;
  logic                                split_final;
  logic                                split_free;
  logic                                aw_issue;

  // write address
  logic                                aw_valid_q;
  axi_ax_t                             aw_q;

  // write data order
  logic                                order_push_ready;
  order_t                              order_push;
  logic                                order_valid;
  logic                                order_pop;
  order_t                              order_head;
  logic     [$clog2(OrderDepth+1)-1:0] order_count;

  // write data
  logic                                w_valid_q;
  axi_w_t                              w_q;
  logic     [           BeatWidth-1:0] w_beat_q;
  logic                                w_move;
  logic                                w_burst_last;
  wr_beat_t                            w_source;
  logic     [                     7:0] w_strobe;
  logic                                w_tail;

  // write responses
  logic     [             Clients-1:0] pending_push_ready;
  logic     [             Clients-1:0] pending_valid;
  logic     [             Clients-1:0] pending_pop;
  pending_t [             Clients-1:0] pending_head;
  logic     [    OutstandingWidth-1:0] outstanding_q;
  pending_t                            pending_push;
  logic                                resp_valid;
  axi_b_t                              resp;
  logic                                resp_client;
  logic                                resp_error;
  pending_t                            resp_entry;
  logic     [             Clients-1:0] err_acc_q;
  logic     [             Clients-1:0] rsp_valid_q;
  logic     [             Clients-1:0] rsp_err_q;
  logic                                write_error_q;
  addr_t                               write_error_addr_q;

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

  for (genvar client = 0; client < Clients; client++) begin : g_client
    rfdr_skid #(
        .data_t(wr_cmd_t)
    ) u_cmd_skid (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cmd_valid[client]),
        .ready_o(cmd_ready[client]),
        .data_i (cmd[client]),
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
  end

  // command pick, where a client with no room for another response waits without holding up
  // the other
  assign pick_open = cmd_skid_valid & pending_room;
  assign pick_client = !pick_open[ClientCq];
  assign pick_valid = |pick_open;
  assign pick_empty = cmd_skid[pick_client].bytes == '0;

  // an empty command is answered once the client has no burst waiting for a response
  assign split_free = !split_valid_q || (aw_issue && split_final);
  assign pick_take = pick_valid && (pick_empty ?
      (!split_valid_q && !aw_issue && !pending_valid[pick_client]) : split_free);

  always_comb begin
    cmd_skid_ready = '0;
    cmd_skid_ready[pick_client] = pick_take;
    empty_done = '0;
    empty_done[pick_client] = pick_take && pick_empty;
  end

  // burst splitter, cutting at every 256-byte host boundary
  assign to_boundary_m1 = ~split_addr_q[7:3];
  assign split_final = split_beats_m1_q <= CmdBeatWidth'(to_boundary_m1);

  // adding the sign-extended word offset subtracts the 32 - offset beats of a full burst
  assign split_rest_m1 = split_beats_m1_q + {OffsetSign, split_addr_q[7:3]};
  assign aw_issue = split_valid_q && (!aw_valid_q || aw_ready_i) && order_push_ready &&
      pending_push_ready[split_client_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else if (pick_take && !pick_empty) begin
      split_valid_q <= 1'b1;
    end else if (aw_issue && split_final) begin
      split_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_take && !pick_empty) begin
      split_client_q   <= pick_client;
      split_addr_q     <= cmd_skid[pick_client].addr[31:3];
      split_beats_m1_q <= CmdBeatWidth'((cmd_skid[pick_client].bytes - 17'd1) >> 3);
      split_tail_q     <= cmd_skid[pick_client].bytes[2:0];
    end else if (aw_issue) begin
      split_addr_q <= {split_addr_q[31:8] + 24'd1, 5'd0};
      split_beats_m1_q <= split_rest_m1;
    end
  end

  // write address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_issue) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_issue) begin
      aw_q.id    <= split_client_q ? AxiIdScanWrite : AxiIdCplWrite;
      aw_q.addr  <= {split_addr_q, 3'b000};
      aw_q.len   <= 8'(order_push.beats_m1);
      aw_q.size  <= AxiSizeBeat;
      aw_q.burst <= AxiBurstIncr;
      aw_q.lock  <= 1'b0;
      aw_q.cache <= 4'd0;
      aw_q.prot  <= 3'b000;
      aw_q.qos   <= 4'd0;
    end
  end

  assign aw_valid_o            = aw_valid_q;
  assign aw_o                  = aw_q;

  // write data order, pushed with the address so data never waits on aw_ready
  assign order_push.client     = split_client_q;
  assign order_push.beats_m1   = split_final ? split_beats_m1_q[BeatWidth-1:0] : to_boundary_m1;
  assign order_push.cmd_last   = split_final;
  assign order_push.tail_bytes = split_tail_q;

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

  // write data
  assign w_source = beat_skid[order_head.client];
  assign w_burst_last = w_beat_q == order_head.beats_m1;
  assign w_move = order_valid && beat_skid_valid[order_head.client] && (!w_valid_q || w_ready_i);
  assign order_pop = w_move && w_burst_last;
  assign w_tail = w_burst_last && order_head.cmd_last;
  assign w_strobe = w_tail ? tail_strobe(order_head.tail_bytes) : 8'hFF;

  always_comb begin
    beat_skid_ready = '0;
    beat_skid_ready[order_head.client] = w_move;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_move) begin
        w_valid_q <= 1'b1;
        w_beat_q  <= w_burst_last ? '0 : w_beat_q + 1'b1;
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_move) begin
      w_q.data <= w_source.data;
      w_q.strb <= w_strobe;
      w_q.last <= w_burst_last;
    end
  end

  assign w_valid_o             = w_valid_q;
  assign w_o                   = w_q;

  // bursts waiting for their response, one queue per id
  assign pending_push.addr     = split_addr_q;
  assign pending_push.cmd_last = split_final;

  for (genvar client = 0; client < Clients; client++) begin : g_pending
    localparam int unsigned Depth = (client == ClientCq) ? CqOutstanding : ScanOutstanding;
    logic [$clog2(Depth+1)-1:0] count;
    logic                       push;

    assign push = aw_issue && (split_client_q == 1'(client));

    // room left after a burst that issues this cycle
    assign pending_room[client] = int'(count) + int'(push) < int'(Depth);

    rfdr_fifo #(
        .data_t(pending_t),
        .Depth (Depth)
    ) u_pending_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .valid_i(push),
        .ready_o(pending_push_ready[client]),
        .data_i (pending_push),
        .valid_o(pending_valid[client]),
        .ready_i(pending_pop[client]),
        .data_o (pending_head[client]),
        .count_o(count)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (aw_issue && !resp_valid) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (resp_valid && !aw_issue) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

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

  assign resp_client = resp.id == AxiIdScanWrite;
  assign resp_error  = resp.resp[1];
  assign resp_entry  = pending_head[resp_client];

  always_comb begin
    pending_pop = '0;
    pending_pop[resp_client] = resp_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_acc_q     <= '0;
      rsp_valid_q   <= '0;
      rsp_err_q     <= '0;
      write_error_q <= 1'b0;
    end else begin
      rsp_valid_q   <= empty_done;
      rsp_err_q     <= '0;
      write_error_q <= resp_valid && resp_error;
      if (resp_valid) begin
        if (resp_entry.cmd_last) begin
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
    if (resp_valid && resp_error) begin
      write_error_addr_q <= {resp_entry.addr, 3'b000};
    end
  end

  assign cq_rsp_valid_o = rsp_valid_q[ClientCq];
  assign cq_rsp_o.err = rsp_err_q[ClientCq];
  assign scan_rsp_valid_o = rsp_valid_q[ClientScan];
  assign scan_rsp_o.err = rsp_err_q[ClientScan];
  assign write_error_o = write_error_q;
  assign write_error_addr_o = write_error_addr_q;

  assign idle_o = !(|cmd_skid_valid) && !(|beat_skid_valid) && !split_valid_q && !aw_valid_q &&
      !order_valid && !w_valid_q && (outstanding_q == '0) && !resp_valid && !(|rsp_valid_q);

  // assertions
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

  // outstanding bursts
  assert property (outstanding_q <= OutstandingWidth'(CqOutstanding + ScanOutstanding));
  assert property (outstanding_q == '0 |-> pending_valid == '0);
  assert property (OutstandingWidth'(order_count) <= outstanding_q);
  for (genvar client = 0; client < Clients; client++) begin : g_outstanding_check
    assert property (int'(g_pending[client].count) <= int'(outstanding_q));
  end

  // responses arrive in issue order per id, never unasked
  assert property (resp_valid |-> resp.id inside {AxiIdCplWrite, AxiIdScanWrite});
  assert property (resp_valid |-> pending_valid[resp_client]);
  assert property (resp_valid |-> !empty_done[resp_client]);

endmodule
