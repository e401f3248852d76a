module tb_rfdr_stream;

  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned Harnesses = 6;
  localparam int unsigned Capacity[Harnesses] = '{1, 2, 3, 4, 5, 2};

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  int unsigned in_rate;
  int unsigned out_rate;
  int unsigned flush_rate;
  logic measure;
  int errors[Harnesses];
  int transfers[Harnesses];
  int measured[Harnesses];
  int unsigned cycles;
  int unsigned resets;
  int unsigned full_rate_phases;
  int failures;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // devices under test, reset through the synchronizer
  rfdr_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // five FIFO depths, then the skid buffer
  for (genvar i = 0; i < Harnesses; i++) begin : gen_harness
    tb_rfdr_stream_harness #(
        .UseSkid(i == Harnesses - 1),
        .Depth  (Capacity[i])
    ) u_harness (
        .clk_i       (clk),
        .rst_ni      (rst_sync_n),
        .in_rate_i   (in_rate),
        .out_rate_i  (out_rate),
        .flush_rate_i(flush_rate),
        .measure_i   (measure),
        .errors_o    (errors[i]),
        .transfers_o (transfers[i]),
        .measured_o  (measured[i])
    );
  end

  // phases of random rates, with resets in mid-traffic
  initial begin
    int unsigned reset_at;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    resets = 0;
    full_rate_phases = 0;
    in_rate = 0;
    out_rate = 0;
    flush_rate = 0;
    measure = 1'b0;

    // an edge on the reset, because flops start from random values
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned phase = 0; phase < cycles / PhaseCycles; phase++) begin
      if (phase % 4 == 1) begin
        in_rate = 100;
        out_rate = 100;
        flush_rate = 0;
        full_rate_phases++;
        repeat (PhaseCycles / 4) @(negedge clk);
        measure = 1'b1;
        repeat (PhaseCycles / 2) @(negedge clk);
        measure = 1'b0;
        repeat (PhaseCycles / 4) @(negedge clk);
      end else begin
        in_rate = $urandom_range(100, 5);
        out_rate = $urandom_range(100, 0);
        flush_rate = ($urandom_range(3, 0) == 0) ? 2 : 0;
        reset_at = ($urandom_range(2, 0) == 0) ? $urandom_range(PhaseCycles - 10, 1) : PhaseCycles;
        for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
          if (cycle == reset_at) begin
            // assert away from the clock edge to exercise the asynchronous path
            #($urandom_range(4, 1));
            rst_n = 1'b0;
            resets++;
            repeat ($urandom_range(3, 1)) @(negedge clk);
            rst_n = 1'b1;
          end else begin
            @(negedge clk);
          end
        end
      end
    end

    failures = 0;
    for (int i = 0; i < Harnesses; i++) begin
      int unsigned window;
      int unsigned expected;
      window   = full_rate_phases * (PhaseCycles / 2);
      expected = (Capacity[i] >= 2) ? window : window / 2 - full_rate_phases;
      $display(
          "harness %0d: capacity %0d, %0d transfers, %0d of %0d expected at full rate, %0d errors",
          i, Capacity[i], transfers[i], measured[i], expected, errors[i]);
      failures += errors[i];
      if (measured[i] < int'(expected)) begin
        $display("ERROR: harness %0d below full-rate throughput", i);
        failures++;
      end
      if (transfers[i] < int'(cycles / 8)) begin
        $display("ERROR: harness %0d moved too little data to judge", i);
        failures++;
      end
    end
    if (resets == 0 || full_rate_phases == 0) begin
      $display("ERROR: run too short for a reset and a full-rate phase");
      failures++;
    end

    tb_unit_pkg::finish_test(failures);
  end

endmodule
