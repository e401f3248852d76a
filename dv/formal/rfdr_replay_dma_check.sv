module rfdr_replay_dma_check
  import rfdr_pkg::*;
#(
    localparam int unsigned Clients = 2
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    cmd_valid_i[Clients],
    input logic    cmd_ready_i[Clients],
    input wr_cmd_t cmd_i      [Clients],
    input logic    rsp_valid_i[Clients],
    input logic    aw_valid_i,
    input logic    aw_ready_i,
    input axi_ax_t aw_i,
    input logic    w_valid_i,
    input logic    w_ready_i,
    input axi_w_t  w_i,
    input logic    b_valid_i,
    input logic    b_ready_i,
    input axi_b_t  b_i
);

  logic        aw_take;
  logic        w_take;
  logic        b_take;
  logic [ 7:0] aw_lens     [$];
  logic [ 7:0] w_counts    [$];
  int unsigned w_beat;
  longint      need        [Clients][$];
  longint      bursts      [Clients];
  longint      answered    [Clients];
  logic        aw_waiting_q;
  logic [ 7:0] aw_head_q;
  logic        w_waiting_q;
  logic [ 7:0] w_head_q;
  logic        need_waiting_q [Clients];
  longint      need_head_q    [Clients];

  assign aw_take = aw_valid_i && aw_ready_i;
  assign w_take  = w_valid_i && w_ready_i;
  assign b_take  = b_valid_i && b_ready_i;

  // Burst lengths in address order and beat counts in data order, matched as both arrive. A
  // command of B bytes at A is cut at every 256-byte boundary, so it has
  // ceil((A mod 256 + B) / 256) bursts, and its response waits for all of them and those before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lens.delete();
      w_counts.delete();
      w_beat <= 0;
      for (int unsigned client = 0; client < Clients; client++) begin
        need[client].delete();
        bursts[client]         <= 0;
        answered[client]       <= 0;
        need_waiting_q[client] <= 1'b0;
        need_head_q[client]    <= 0;
      end
      aw_waiting_q <= 1'b0;
      aw_head_q    <= '0;
      w_waiting_q  <= 1'b0;
      w_head_q     <= '0;
    end else begin
      if (aw_take) begin
        if (w_counts.size() != 0) void'(w_counts.pop_front());
        else aw_lens.push_back(aw_i.len);
      end
      if (w_take) begin
        w_beat <= w_i.last ? 0 : w_beat + 1;
        if (w_i.last) begin
          if (aw_lens.size() != 0) void'(aw_lens.pop_front());
          else w_counts.push_back(8'(w_beat));
        end
      end
      for (int unsigned client = 0; client < Clients; client++) begin
        if (cmd_valid_i[client] && cmd_ready_i[client]) begin
          longint count;
          count = (cmd_i[client].bytes == '0) ? 0 :
              ((longint'(cmd_i[client].addr[7:0]) + longint'(cmd_i[client].bytes) - 1) >> 8) + 1;
          bursts[client] <= bursts[client] + count;
          need[client].push_back(bursts[client] + count);
        end
        if (rsp_valid_i[client] && need[client].size() != 0) void'(need[client].pop_front());
      end
      if (b_take && (b_i.id == AxiIdCplWrite || b_i.id == AxiIdScanWrite)) begin
        answered[b_i.id == AxiIdScanWrite] <= answered[b_i.id == AxiIdScanWrite] + 1;
      end

      // The queues change at once above, so the assertions read copies of their heads, taken
      // after the changes and so holding the state before the next edge.
      aw_waiting_q <= aw_lens.size() != 0;
      aw_head_q    <= (aw_lens.size() != 0) ? aw_lens[0] : '0;
      w_waiting_q  <= w_counts.size() != 0;
      w_head_q     <= (w_counts.size() != 0) ? w_counts[0] : '0;
      for (int unsigned client = 0; client < Clients; client++) begin
        need_waiting_q[client] <= need[client].size() != 0;
        need_head_q[client]    <= (need[client].size() != 0) ? need[client][0] : 0;
      end
    end
  end

  rfdr_axi_burst_check u_aw_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(aw_valid_i),
      .ready_i(aw_ready_i),
      .ax_i   (aw_i)
  );

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // write ids, and write data held until taken
  assert property (aw_valid_i |-> aw_i.id == AxiIdCplWrite || aw_i.id == AxiIdScanWrite);
  assert property (w_valid_i && !w_ready_i |=> w_valid_i && $stable(w_i));

  // AWLEN + 1 beats a burst, WLAST on the last
  assert property (w_take && aw_waiting_q |-> w_i.last == (w_beat == 32'(aw_head_q)));
  assert property (w_take && !aw_waiting_q |-> w_beat < 32);
  assert property (aw_take && w_waiting_q |-> aw_i.len == w_head_q);
  assert property (aw_take && !w_waiting_q && !aw_waiting_q && w_beat != 0 |->
                   32'(aw_i.len) >= w_beat);
  assert property (aw_take && w_take && w_i.last && !aw_waiting_q && !w_waiting_q
                   |-> 32'(aw_i.len) == w_beat);

  // a client's response follows the write responses of its command and every earlier one
  for (genvar client = 0; client < Clients; client++) begin : g_client
    assert property (rsp_valid_i[client] |-> need_waiting_q[client]);
    assert property (rsp_valid_i[client] |-> answered[client] >= need_head_q[client]);
  end

endmodule
