module rfdr_replay_dma_formal
  import rfdr_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic    [ 1:0]     cmd_valid_i,
    input wr_cmd_t [ 1:0]     cmd_i,
    input logic    [ 1:0]     beat_valid_i,
    input wr_beat_t [1:0]     beat_i,
    input logic               aw_ready_i,
    input logic               w_ready_i,
    input logic               b_offer_i,
    input logic    [ 3:0]     b_id_i,
    input logic    [ 1:0]     b_resp_i
);

  localparam int unsigned Clients = 2;

  typedef logic [15:0] count_t;

  logic     [Clients-1:0] cmd_ready;
  logic     [Clients-1:0] beat_ready;
  logic     [Clients-1:0] rsp_valid;
  wr_rsp_t  [Clients-1:0] rsp;
  logic                   aw_valid;
  axi_ax_t                aw;
  logic                   w_valid;
  axi_w_t                 w;
  logic                   b_valid;
  logic                   b_ready;
  axi_b_t                 b;
  logic                   write_error;
  addr_t                  write_error_addr;
  logic                   stray;
  logic     [        3:0] stray_id;
  logic                   idle;

  rfdr_replay_dma dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cq_cmd_valid_i    (cmd_valid_i[0]),
      .cq_cmd_ready_o    (cmd_ready[0]),
      .cq_cmd_i          (cmd_i[0]),
      .cq_beat_valid_i   (beat_valid_i[0]),
      .cq_beat_ready_o   (beat_ready[0]),
      .cq_beat_i         (beat_i[0]),
      .cq_rsp_valid_o    (rsp_valid[0]),
      .cq_rsp_o          (rsp[0]),
      .scan_cmd_valid_i  (cmd_valid_i[1]),
      .scan_cmd_ready_o  (cmd_ready[1]),
      .scan_cmd_i        (cmd_i[1]),
      .scan_beat_valid_i (beat_valid_i[1]),
      .scan_beat_ready_o (beat_ready[1]),
      .scan_beat_i       (beat_i[1]),
      .scan_rsp_valid_o  (rsp_valid[1]),
      .scan_rsp_o        (rsp[1]),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (aw_ready_i),
      .aw_o              (aw),
      .w_valid_o         (w_valid),
      .w_ready_i         (w_ready_i),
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

  // reset and quiet counter
  logic first_cycle;
  logic reset_seen;
  logic running_q;

  rfdr_formal_reset u_reset (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_cycle_o(first_cycle),
      .reset_seen_o (reset_seen)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  rfdr_formal_quiet u_quiet (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .running_i(running_q),
      .quiet_i  (dut.quiet_q)
  );

  // clients send 8-byte aligned commands
  always_comb begin
    for (int unsigned client = 0; client < Clients; client++) begin
      if (cmd_valid_i[client]) assume (cmd_i[client].addr[2:0] == 3'b000);
    end
  end

  // handshakes
  logic [Clients-1:0] cmd_take;
  logic [Clients-1:0] beat_take;
  logic               aw_take;
  logic               w_take;
  logic               b_take;
  logic               b_client;
  logic               b_known;

  assign cmd_take = cmd_valid_i & cmd_ready;
  assign beat_take = beat_valid_i & beat_ready;
  assign aw_take = aw_valid && aw_ready_i;
  assign w_take = w_valid && w_ready_i;
  assign b_take = b_valid && b_ready;
  assign b_client = b_id_i == AxiIdScanWrite;
  assign b_known = b_id_i == AxiIdCplWrite || b_id_i == AxiIdScanWrite;

  // bursts in issue order: issued inside, addresses and write data at the port
  count_t issued_q;
  count_t addressed_q;
  count_t written_q;
  logic [7:0] w_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q    <= '0;
      addressed_q <= '0;
      written_q   <= '0;
      w_beat_q    <= '0;
    end else begin
      if (dut.aw_issue) issued_q <= issued_q + 1'b1;
      if (aw_take) addressed_q <= addressed_q + 1'b1;
      if (w_take) begin
        w_beat_q <= w.last ? '0 : w_beat_q + 1'b1;
        if (w.last) written_q <= written_q + 1'b1;
      end
    end
  end

  // slave: a response once the burst's address is taken, per id in order, stalls anywhere
  count_t [Clients-1:0] addressed_of_q;
  count_t [Clients-1:0] answered_q;

  always_comb begin
    b_valid = b_offer_i && (!b_known || addressed_of_q[b_client] != answered_q[b_client]);
    b.id    = b_id_i;
    b.resp  = b_resp_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addressed_of_q <= '0;
      answered_q     <= '0;
    end else begin
      if (aw_take) begin
        addressed_of_q[aw.id == AxiIdScanWrite] <= addressed_of_q[aw.id == AxiIdScanWrite] + 1'b1;
      end
      if (b_take && b_known) answered_q[b_client] <= answered_q[b_client] + 1'b1;
    end
  end

  // one burst, at an issue number the solver picks once, has its length compared at both ports
  count_t     watch_burst_q;
  logic       watch_issued_q;
  logic [4:0] watch_len_q;

  always_ff @(posedge clk_i) begin
    watch_burst_q <= watch_burst_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_issued_q <= 1'b0;
      watch_len_q    <= '0;
    end else if (dut.aw_issue && issued_q == watch_burst_q) begin
      watch_issued_q <= 1'b1;
      watch_len_q    <= dut.aw_push.len[4:0];
    end
  end

  // One command of one client, picked by the solver, against the responses of its bursts. A
  // command of B bytes at A is cut at every 256-byte boundary into ceil((A mod 256 + B) / 256)
  // bursts, and an empty command has none.
  logic                 watch_client_q;
  count_t               watch_cmd_q;
  logic                 watch_taken_q;
  count_t               watch_need_q;
  count_t [Clients-1:0] cmds_q;
  count_t [Clients-1:0] bursts_q;
  count_t [Clients-1:0] rsps_q;
  count_t [Clients-1:0] cmd_bursts;

  always_ff @(posedge clk_i) begin
    watch_client_q <= watch_client_q;
    watch_cmd_q    <= watch_cmd_q;
  end

  for (genvar client = 0; client < Clients; client++) begin : g_bursts
    assign cmd_bursts[client] = (cmd_i[client].bytes == '0) ? '0 :
        count_t'((18'(cmd_i[client].addr[7:0]) + 18'(cmd_i[client].bytes) - 18'd1) >> 8) + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmds_q        <= '0;
      bursts_q      <= '0;
      rsps_q        <= '0;
      watch_taken_q <= 1'b0;
      watch_need_q  <= '0;
    end else begin
      for (int unsigned client = 0; client < Clients; client++) begin
        if (cmd_take[client]) begin
          cmds_q[client]   <= cmds_q[client] + 1'b1;
          bursts_q[client] <= bursts_q[client] + cmd_bursts[client];
        end
        if (rsp_valid[client]) rsps_q[client] <= rsps_q[client] + 1'b1;
      end
      if (cmd_take[watch_client_q] && cmds_q[watch_client_q] == watch_cmd_q) begin
        watch_taken_q <= 1'b1;
        watch_need_q  <= bursts_q[watch_client_q] + cmd_bursts[watch_client_q];
      end
    end
  end

  // properties
  rfdr_axi_burst_check u_aw_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(aw_valid),
      .ready_i(aw_ready_i),
      .ax_i   (aw)
  );

  always_comb begin
    if (rst_ni) begin
      // ids 9 and 10
      if (aw_valid) begin
        assert (aw.id == AxiIdCplWrite || aw.id == AxiIdScanWrite);
        assert (!dut.quiet_q);
      end
      if (w_valid) assert (!dut.quiet_q);

      // the watched burst has AWLEN + 1 beats, WLAST on the last
      if (aw_take && addressed_q == watch_burst_q) begin
        assert (watch_issued_q && aw.len == 8'(watch_len_q));
      end
      if (w_take && written_q == watch_burst_q) begin
        assert (watch_issued_q);
        assert (w_beat_q <= 8'(watch_len_q));
        assert (w.last == (w_beat_q == 8'(watch_len_q)));
      end

      // a client's response only after the responses of every burst of that command and
      // the ones before it
      if (rsp_valid[watch_client_q] && rsps_q[watch_client_q] == watch_cmd_q) begin
        assert (watch_taken_q);
        assert (answered_q[watch_client_q] - watch_need_q < 16'h8000);
      end
      for (int unsigned client = 0; client < Clients; client++) begin
        if (rsp_valid[client]) assert (rsps_q[client] != cmds_q[client]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!first_cycle && rst_ni && $past(rst_ni)) begin
      if ($past(w_valid && !w_ready_i)) assert (w_valid && w == $past(w));

      // idle falls only with a command or beat taken, whatever responses the bus returns
      if ($past(idle && cmd_take == '0 && beat_take == '0)) assert (idle);
    end
  end

  // reachability of the cases the properties are about
  always_comb begin
    if (rst_ni) begin
      cover (aw_take && addressed_q == watch_burst_q && aw.len != '0);
      cover (w_take && written_q == watch_burst_q && w.last && watch_len_q != '0);
      cover (w_take && written_q == watch_burst_q && watch_burst_q == addressed_q);
      cover (aw_valid && !aw_ready_i);
      cover (w_valid && !w_ready_i);
      cover (rsp_valid[watch_client_q] && rsps_q[watch_client_q] == watch_cmd_q &&
             watch_need_q == 16'd2 && watch_cmd_q == 16'd0);
      cover (rsp_valid[1] && rsps_q[1] == 16'd1 && bursts_q[1] == 16'd1 && cmds_q[1] == 16'd2);
      cover (aw_valid && aw.id == AxiIdScanWrite && dut.split_valid_q[0]);
      cover (reset_seen && rsp_valid[0]);
      cover (idle && dut.resp_valid && !dut.resp_known);
    end
  end

endmodule
