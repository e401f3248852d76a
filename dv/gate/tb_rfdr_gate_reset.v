`timescale 1ns / 10ps

module tb_rfdr_gate_reset;

  localparam integer ResetCycles = 4;
  localparam integer RunCycles = 64;

  reg clk = 1'b0;
  reg rst_ni = 1'b0;
  integer cycle = 0;
  integer failures = 0;
  wire [22:0] controls;

  rfdr_gate_harness u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .controls_o(controls)
  );

  always #5 clk = ~clk;

  // every flop and macro output starts unknown, and reset alone must make the controls known
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle == ResetCycles) rst_ni = 1'b1;
    if (^controls === 1'bx) begin
      failures = failures + 1;
      $display("cycle %0d, reset %b: unknown control outputs %b", cycle, rst_ni, controls);
    end
    if (cycle == ResetCycles + RunCycles) begin
      if (failures == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d cycles with unknown control outputs", failures);
      $finish;
    end
  end

endmodule
