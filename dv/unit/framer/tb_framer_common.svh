  function automatic void error(input string text);
    $display("ERROR: %0t cycle %0d %s", $time, cycle, text);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endfunction

  task automatic pulse_reset();
    repeat ($urandom_range(4, 1)) #1;
    rst_n = 1'b0;
    resets++;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // the first edge of the power-on reset is skipped, because the reset may have had no edge
  int unsigned reset_edges;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges = 0;
    end else begin
      reset_edges++;
      if (reset_edges > 1 && outputs_high()) error("a valid or ready output is high in reset");
    end
  end
