module rfdr_formal_quiet (
    input logic clk_i,
    input logic rst_ni,
    input logic running_i,
    input logic quiet_i
);

  // The quiet counter is cut to a free value by the proof script, because no search reaches
  // past 1,024 cycles. It is held high from reset until it first falls, and low from then on.
  logic quiet_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_over_q <= 1'b0;
    end else if (!quiet_i) begin
      quiet_over_q <= 1'b1;
    end
  end

  always_comb begin
    if (quiet_over_q) assume (!quiet_i);
    if (!running_i) assume (quiet_i);
  end

endmodule
