module rfdr_tb_top;
  import rfdr_pkg::*;
  import rfdr_tb_pkg::*;
  import rfdr_tb_cfg_pkg::*;

  logic clk = 1'b0;
  rfdr_sys_if sys (.clk_i(clk));
  rfdr_apb_if apb_if (
      .clk_i (clk),
      .rst_ni(sys.rst_ni)
  );
  rfdr_axi_if axi_if (
      .clk_i (clk),
      .rst_ni(sys.rst_ni)
  );
  rfdr_flash_if flash_if0 (
      .clk_i (clk),
      .rst_ni(sys.rst_ni)
  );
  rfdr_flash_if flash_if1 (
      .clk_i (clk),
      .rst_ni(sys.rst_ni)
  );
  rfdr_flash_if flash_if2 (
      .clk_i (clk),
      .rst_ni(sys.rst_ni)
  );
  rfdr_flash_if flash_if3 (
      .clk_i (clk),
      .rst_ni(sys.rst_ni)
  );

  flash_req_t [MaxLanes-1:0] flash_req;
  flash_rsp_t [MaxLanes-1:0] flash_rsp;

  assign flash_if0.req = flash_req[0];
  assign flash_if1.req = flash_req[1];
  assign flash_if2.req = flash_req[2];
  assign flash_if3.req = flash_req[3];
  assign flash_rsp[0]  = flash_if0.rsp;
  assign flash_rsp[1]  = flash_if1.rsp;
  assign flash_rsp[2]  = flash_if2.rsp;
  assign flash_rsp[3]  = flash_if3.rsp;

  rfdr_top #(
      .Cfg(TbCfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (sys.rst_ni),
      .apb_req_i  (apb_if.req),
      .apb_rsp_o  (apb_if.rsp),
      .axi_req_o  (axi_if.req),
      .axi_rsp_i  (axi_if.rsp),
      .flash_req_o(flash_req),
      .flash_rsp_i(flash_rsp),
      .irq_o      (sys.irq)
  );

  // 96 MHz, counted in cycles
  initial forever #5 clk = ~clk;

  initial sys.cycle = 0;
  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  initial begin
    rfdr_env env;
    rfdr_test test;
    string name;
    longint unsigned seed;
    longint unsigned max_cycles;
    int unsigned erase_cycles;

    // reset is low from the start; a short release before the first clock edge gives every
    // asynchronous reset net a falling edge, whatever its random initial value. Verilator's
    // --x-initial-edge also fires every clock at time 0 on the random initial state, which is no
    // edge of the design, so assertions are off for that instant only.
    $assertoff;
    #1 $asserton;
    sys.rst_ni = 1'b1;
    #1 sys.rst_ni = 1'b0;
    rfdr_log::sys = sys;
    rfdr_log::verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", name)) name = "smoke_one_append";
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;

    env  = new(sys, apb_if, axi_if, flash_if0, flash_if1, flash_if2, flash_if3, seed);
    test = rfdr_make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1);
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = test.max_cycles;
    if (!$value$plusargs("erase_cycles=%d", erase_cycles)) erase_cycles = test.erase_cycles;
    env.set_erase_cycles(erase_cycles);
    $display("test %s seed %0d max_cycles %0d erase_cycles %0d", name, seed, max_cycles,
             erase_cycles);

    env.start();
    repeat (10) @(posedge clk);
    sys.rst_ni <= 1'b1;
    repeat (8) @(posedge clk);

    fork
      test.run();
      begin
        while (sys.cycle < max_cycles) @(posedge clk);
        rfdr_log::error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      end
    join_any

    env.model.finish();
    env.report();
    if (rfdr_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      foreach (rfdr_log::check_errors[check])
        $display("errors of check %s: %0d", check, rfdr_log::check_errors[check]);
      $display("TEST FAILED: %s (%0d errors)", rfdr_log::first_error, rfdr_log::errors);
      $fatal(1);
    end
  end
endmodule
