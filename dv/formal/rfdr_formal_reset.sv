module rfdr_formal_reset (
    input  logic clk_i,
    input  logic rst_ni,
    output logic first_cycle_o,
    output logic reset_seen_o
);

  // reset in the first cycle, and at any later cycle
  logic first_cycle_q = 1'b1;
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    if (!first_cycle_q && !rst_ni) reset_seen_q <= 1'b1;
  end

  always_comb begin
    if (first_cycle_q) assume (!rst_ni);
  end

  assign first_cycle_o = first_cycle_q;
  assign reset_seen_o  = reset_seen_q;

endmodule
