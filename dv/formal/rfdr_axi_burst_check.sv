module rfdr_axi_burst_check
  import rfdr_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    valid_i,
    input logic    ready_i,
    input axi_ax_t ax_i
);

  // bursts: INCR of 8-byte beats, at most 32, inside a 4 KiB page, held until taken
`ifdef FORMAL
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni && valid_i) begin
      assert (ax_i.len < 8'd32);
      assert (ax_i.addr[2:0] == 3'b000);
      assert (10'(ax_i.addr[11:3]) + 10'(ax_i.len) < 10'd512);
      assert (ax_i.size == 3'd3 && ax_i.burst == 2'b01);
      assert (ax_i.lock == 1'b0 && ax_i.cache == '0 && ax_i.prot == '0 && ax_i.qos == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      if ($past(valid_i && !ready_i)) assert (valid_i && ax_i == $past(ax_i));
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (valid_i |-> ax_i.len < 8'd32 && ax_i.addr[2:0] == 3'b000);
  assert property (valid_i |-> 10'(ax_i.addr[11:3]) + 10'(ax_i.len) < 10'd512);
  assert property (valid_i |-> ax_i.size == 3'd3 && ax_i.burst == 2'b01);
  assert property (valid_i |-> ax_i.lock == 1'b0 && ax_i.cache == '0 && ax_i.prot == '0 &&
                   ax_i.qos == '0);
  assert property (valid_i && !ready_i |=> valid_i && $stable(ax_i));
`endif

endmodule
