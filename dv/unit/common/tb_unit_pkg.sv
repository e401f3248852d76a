package tb_unit_pkg;

  // verdict for the test runner
  function automatic void finish_test(int errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  endfunction

endpackage
