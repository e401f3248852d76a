  // clock, reset and run state
  logic        clk;
  logic        rst_n;
  int          errors;
  longint      cycle;
  longint      cycles_since_reset;
  longint      last_progress;
  int unsigned seed;
  bit          stop_traffic;
  bit          measure;
  longint      measured_cycles;
  int unsigned resets;
  longint      first_cycle_cmds;
  logic  [3:0] stray_expect_q     [$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (measure) measured_cycles <= measured_cycles + 1;
  end

  function automatic bit pct(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  task automatic error(input string message);
    $display("ERROR: %0t cycle %0d: %s", $time, cycle, message);
    errors++;
  endtask

  task automatic do_reset();
    #($urandom_range(4, 1));
    rst_n = 1'b0;
    resets++;
    repeat ($urandom_range(3, 1)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // a stray response is reported with its id, in the order the bus handed it over
  task automatic check_stray(input logic stray_pulse, input logic [3:0] id);
    logic [3:0] expected_id;
    if (!stray_pulse) return;
    if (stray_expect_q.size() == 0) begin
      error($sformatf("stray_o for id %0d with no stray response taken", id));
      return;
    end
    expected_id = stray_expect_q.pop_front();
    if (id != expected_id) error($sformatf("stray_id_o %0d, expected %0d", id, expected_id));
  endtask

  // the bus may hand over a stray response only within the quiet time
  task automatic expect_stray(input logic [3:0] id);
    stray_expect_q.push_back(id);
    if (cycles_since_reset >= longint'(BusQuietCycles)) begin
      error("slave returned a response of before the reset after the quiet time");
    end
  endtask

  task automatic init_common();
    errors = 0;
    cycle = 0;
    cycles_since_reset = 0;
    last_progress = 0;
    resets = 0;
    first_cycle_cmds = 0;
    stop_traffic = 1'b0;
    measure = 1'b0;
    measured_cycles = 0;
    // the simulator seed drives the stimulus unless +seed picks another
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else seed = $urandom;
  endtask

  // cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = WatchdogCycles;
    wait (cycle > limit);
    $display("TEST FAILED: watchdog at %0d cycles", cycle);
    $fatal(1);
  end
