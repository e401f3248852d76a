module rfdr_sequencer_command
  import rfdr_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      dispatch_i,
    input  logic      mode_go_i,
    input  logic      scan_go_i,
    // only the mode and scan words of the descriptor are used here
    // verilator lint_off UNUSEDSIGNAL
    input  desc_t     desc_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      settled_o,
    output logic      scan_wait_o,
    output logic      mode_set_o,
    output mode_t     mode_new_o,
    input  mode_t     mode_i,
    output mode_t     mode_prev_o,
    output logic      scan_valid_o,
    input  logic      scan_ready_i,
    output scan_cmd_t scan_o,
    input  logic      scan_busy_i
);

  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  logic [SettleWidth-1:0] settle_q;
  logic settled;
  logic scan_wait_q;
  logic mode_set_q;
  mode_t mode_new_q;
  mode_t mode_prev_q;
  logic scan_valid_q;
  scan_cmd_t scan_q;

  assign settled = settle_q == SettleCycles[SettleWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_set_q   <= 1'b0;
      scan_valid_q <= 1'b0;
      scan_wait_q  <= 1'b0;
      settle_q     <= '0;
    end else begin
      mode_set_q <= mode_go_i;
      if (scan_go_i) begin
        scan_valid_q <= 1'b1;
      end else if (scan_ready_i) begin
        scan_valid_q <= 1'b0;
      end
      if (scan_go_i) begin
        scan_wait_q <= 1'b1;
      end else if (settled && !scan_valid_q && !scan_busy_i) begin
        scan_wait_q <= 1'b0;
      end
      // quiesced arrives through registers, so it is trusted only some cycles after a dispatch
      if (dispatch_i || scan_valid_q || mode_set_q) begin
        settle_q <= '0;
      end else if (!settled) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mode_go_i) begin
      mode_new_q <= '{
          lanes: desc_i.w1[2:0],
          segment_kib: desc_i.w1[31:16],
          group_commit: desc_i.w2,
          epoch: desc_i.w3[15:0]
      };
      mode_prev_q <= mode_i;
    end
    if (scan_go_i) begin
      scan_q <= '{
          tag: desc_i.tag,
          dest: desc_i.w2,
          result: desc_i.w3,
          from_position: desc_i.w1[0],
          block: desc_i.w5[15:0],
          page: desc_i.w5[23:16],
          epoch: desc_i.w6[15:0]
      };
    end
  end

  assign settled_o    = settled;
  assign scan_wait_o  = scan_wait_q;
  assign mode_set_o   = mode_set_q;
  assign mode_new_o   = mode_new_q;
  assign mode_prev_o  = mode_prev_q;
  assign scan_valid_o = scan_valid_q;
  assign scan_o       = scan_q;

  // assertions
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (scan_valid_o && !scan_ready_i |=> scan_valid_o && $stable(scan_o));
  assert property (mode_set_o |=> !mode_set_o);
  assert property (!(mode_go_i && scan_go_i));
  assert property (scan_go_i |-> !scan_valid_q);
`else
  always_comb begin
    if (rst_ni) begin
      assert (!(mode_go_i && scan_go_i));
      if (scan_go_i) assert (!scan_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni)) begin
      if ($past(scan_valid_o && !scan_ready_i)) assert (scan_valid_o && scan_o == $past(scan_o));
      if ($past(mode_set_o)) assert (!mode_set_o);
    end
  end
`endif

endmodule
