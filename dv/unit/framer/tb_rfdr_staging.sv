module tb_rfdr_staging;
  import rfdr_pkg::*;

  localparam int unsigned Clients = 3;
  localparam int unsigned Lines = RingBytes / LineBytes;
  localparam int unsigned MaxWait = Clients;

  typedef struct {
    int unsigned  client;
    longint       due;
    logic [255:0] data;
    logic [31:0]  known;
  } read_t;

  logic clk;
  logic rst_n;

  logic [Clients-1:0] valid;
  logic [Clients-1:0] ready;
  stg_req_t [Clients-1:0] request;
  logic writer_rvalid;
  logic [255:0] writer_rdata;
  logic scan_rvalid;
  logic [255:0] scan_rdata;

  rfdr_staging u_staging (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .framer_valid_i (valid[0]),
      .framer_ready_o (ready[0]),
      .framer_i       (request[0]),
      .writer_valid_i (valid[1]),
      .writer_ready_o (ready[1]),
      .writer_i       (request[1]),
      .writer_rvalid_o(writer_rvalid),
      .writer_rdata_o (writer_rdata),
      .scan_valid_i   (valid[2]),
      .scan_ready_o   (ready[2]),
      .scan_i         (request[2]),
      .scan_rvalid_o  (scan_rvalid),
      .scan_rdata_o   (scan_rdata)
  );

  // knobs and model
  int unsigned rate[Clients];
  int unsigned period[Clients];
  int unsigned span;
  logic [255:0] memory[Lines];
  logic [31:0] known[Lines];
  read_t reads[$];
  int unsigned recent_lines[$];
  int unsigned waited[Clients];
  int unsigned max_waited;
  longint cycle;
  longint grants[Clients];
  longint phase_cycles;
  longint phase_grants;
  longint phase_busy;
  int unsigned reads_checked;
  int unsigned writes;
  int unsigned resets;
  int errors;
  bit in_reset;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  `include "tb_framer_common.svh"

  function automatic stg_req_t make_request(input int unsigned client);
    stg_req_t r;
    r.line = 16'((span >= Lines) ? $urandom_range(Lines - 1, 0) : $urandom_range(span - 1, 0));
    r.line[10] = ($urandom_range(1, 0) == 1);
    case (client)
      0: r.we = 1'b1;
      1: r.we = 1'b0;
      default: r.we = ($urandom_range(1, 0) == 1);
    endcase
    for (int unsigned i = 0; i < 8; i++) r.wdata[32*i+:32] = $urandom;
    case ($urandom_range(
        3, 0
    ))
      0: r.wmask = '1;
      1: r.wmask = 32'($urandom) & 32'($urandom);
      default: r.wmask = $urandom;
    endcase
    return r;
  endfunction

  // requests are offered in the first cycle after each reset
  always @(posedge clk or negedge rst_n or posedge rst_n) begin
    if (rst_n && in_reset) begin
      in_reset = 1'b0;
      for (int unsigned client = 0; client < Clients; client++) begin
        valid[client]   <= 1'b1;
        request[client] <= make_request(client);
      end
    end else if (!rst_n) begin
      in_reset = 1'b1;
      valid <= '0;
      reads.delete();
      // a write granted just before the reset may not have reached the macros
      foreach (recent_lines[i]) known[recent_lines[i]] = '0;
      foreach (waited[i]) waited[i] = 0;
    end else begin
      int unsigned handshakes;
      cycle++;
      phase_cycles++;
      if (valid != '0) phase_busy++;

      // read returns due on this edge
      for (int unsigned client = 1; client < Clients; client++) begin
        logic rvalid;
        logic [255:0] rdata;
        int found;
        rvalid = (client == 1) ? writer_rvalid : scan_rvalid;
        rdata  = (client == 1) ? writer_rdata : scan_rdata;
        found  = -1;
        foreach (reads[i]) if (reads[i].client == client && reads[i].due == cycle) found = i;
        if (rvalid && found < 0)
          error($sformatf("read data for client %0d without a read", client));
        if (!rvalid && found >= 0)
          error($sformatf(
                "read data for client %0d missing %0d cycles after the grant",
                client,
                StagingReadLatency
                ));
        if (rvalid && found >= 0) begin
          for (int unsigned b = 0; b < LineBytes; b++) begin
            if (reads[found].known[b] && rdata[8*b+:8] != reads[found].data[8*b+:8])
              error($sformatf(
                    "client %0d read byte %0d as %h, expected %h",
                    client,
                    b,
                    rdata[8*b+:8],
                    reads[found].data[8*b+:8]
                    ));
          end
          reads_checked++;
        end
      end
      while (reads.size() > 0 && reads[0].due <= cycle) void'(reads.pop_front());

      // grants, one per cycle, each client served within its bound
      handshakes = 0;
      recent_lines.delete();
      for (int unsigned client = 0; client < Clients; client++) begin
        if (valid[client] && ready[client]) begin
          stg_req_t r;
          r = request[client];
          handshakes++;
          grants[client]++;
          phase_grants++;
          waited[client] = 0;
          if (r.we) begin
            for (int unsigned b = 0; b < LineBytes; b++) begin
              if (r.wmask[b]) begin
                memory[r.line[10:0]][8*b+:8] = r.wdata[8*b+:8];
                known[r.line[10:0]][b] = 1'b1;
              end
            end
            recent_lines.push_back(32'(r.line));
            writes++;
          end else begin
            read_t pending;
            pending.client = client;
            pending.due = cycle + longint'(StagingReadLatency);
            pending.data = memory[r.line[10:0]];
            pending.known = known[r.line[10:0]];
            reads.push_back(pending);
          end
        end else if (valid[client]) begin
          waited[client]++;
          if (waited[client] > max_waited) max_waited = waited[client];
          if (waited[client] > MaxWait)
            error($sformatf("client %0d waited %0d cycles", client, waited[client]));
        end
      end
      if (handshakes > 1) error("more than one grant in a cycle");

      // new requests, held until granted
      for (int unsigned client = 0; client < Clients; client++) begin
        if (!valid[client] || ready[client]) begin
          bit want;
          if (period[client] != 0) want = cycle % longint'(period[client]) == 0;
          else want = $urandom_range(99, 0) < rate[client];
          valid[client]   <= want;
          request[client] <= make_request(client);
        end
      end
    end
  end

  // outputs that must stay low in reset
  function automatic bit outputs_high();
    return ready != '0;
  endfunction

  task automatic run_phase(input int unsigned cycles);
    phase_cycles = 0;
    phase_grants = 0;
    phase_busy   = 0;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    cycle = 0;
    resets = 0;
    reads_checked = 0;
    writes = 0;
    max_waited = 0;
    foreach (known[i]) known[i] = '0;
    foreach (grants[i]) grants[i] = 0;
    foreach (period[i]) period[i] = 0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random traffic on all three ports, with resets in mid-traffic
    for (int unsigned round = 0; round < 40; round++) begin
      foreach (rate[i]) rate[i] = $urandom_range(100, 0);
      span = ($urandom_range(1, 0) == 1) ? 8 : Lines;
      run_phase(2000);
      if (round % 10 == 9) pulse_reset();
    end

    // every client always asking: the port is used on every cycle
    foreach (rate[i]) rate[i] = 100;
    span = 16;
    run_phase(5000);
    $display("saturated: %0d grants in %0d cycles", phase_grants, phase_cycles);
    if (phase_grants < phase_cycles - 2) error("the port idled while requests were waiting");

    // logging pattern: framer every fourth cycle, writer every other cycle
    period[0] = 4;
    period[1] = 2;
    rate[2]   = 0;
    begin
      longint framer_before;
      longint writer_before;
      framer_before = grants[0];
      writer_before = grants[1];
      run_phase(8000);
      $display("logging pattern: framer %0d and writer %0d grants in %0d cycles",
               grants[0] - framer_before, grants[1] - writer_before, phase_cycles);
      if (grants[0] - framer_before < phase_cycles / 4 - 4 ||
          grants[1] - writer_before < phase_cycles / 2 - 4)
        error("the logging pattern was not served at its rate");
    end

    $display("%0d reads checked, %0d writes, %0d resets, longest wait %0d cycles, read latency %0d",
             reads_checked, writes, resets, max_waited, StagingReadLatency);
    if (reads_checked < 10000) error("too few reads checked");
    tb_unit_pkg::finish_test(errors);
  end

  initial begin
    #(2_000_000 * 10);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
