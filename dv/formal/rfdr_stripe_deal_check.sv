module rfdr_stripe_deal_check
  import rfdr_pkg::*;
#(
    parameter int unsigned LineWidth = $clog2(RfdrDefaultCfg.StagingLines)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             start_i,
    input logic     [   MaxLanes-1:0]       mask_i,
    input logic     [            2:0]       lanes_i,
    input logic     [  LineWidth-1:0]       line_i,
    input logic     [           15:0]       valid_bytes_i,
    input logic     [            9:0]       groups_i,
    input logic     [            9:0]       lines_i,
    input logic                             start_hold_i,
    input logic                             release_i,
    input logic                             withdraw_i,
    input logic                             stg_valid_i,
    input logic                             stg_ready_i,
    input stg_req_t                         stg_i,
    input logic                             stg_rvalid_i,
    input logic     [8*LineBytes-1:0]       stg_rdata_i,
    input logic     [   MaxLanes-1:0]       wdata_valid_i,
    input logic     [   MaxLanes-1:0]       wdata_ready_i,
    input logic     [   MaxLanes-1:0][31:0] wdata_i,
    input logic                             busy_i,
    input logic                             extract_i
);

  localparam int unsigned StreamBytes = MaxLanes * UnitBodyBytes + LineBytes;
  localparam int unsigned StallLimit = 4;

  // pass
  logic                     seen_q;
  logic [              2:0] lanes_q;
  logic [   MaxLanes-1:0]   mask_q;
  logic [  LineWidth-1:0]   line_q;
  logic [             15:0] bytes_q;
  logic [              9:0] groups_q;
  logic [   MaxLanes-1:0]   handed;
  logic [   MaxLanes-1:0]   older;
  logic [   MaxLanes-1:0]   pop;
  logic                     withdrawn_q;
  logic                     held_q;
  logic [             31:0] older_beats [MaxLanes][$];
  int unsigned              popped      [MaxLanes];
  logic [              7:0] stream      [StreamBytes];
  int unsigned              requested   [$];
  logic [   MaxLanes-1:0][31:0] expected;
  logic [              2:0] mode_lanes_q;
  logic                     quiet;
  logic                     pending;
  logic                     moving;
  logic                     fair;
  int unsigned              stall;

  // beats of a pass before this one leave first, and are checked against their own pass
  always_comb begin
    for (int unsigned l = 0; l < MaxLanes; l++) older[l] = older_beats[l].size() != 0;
  end

  assign handed = wdata_valid_i & wdata_ready_i;
  assign pop = handed & ~older;
  assign quiet = !busy_i && wdata_valid_i == '0 && !stg_valid_i && requested.size() == 0;

  // staging lines of the pass as they return, kept by stream offset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= 1'b0;
      lanes_q      <= 3'd1;
      mask_q       <= '0;
      line_q       <= '0;
      bytes_q      <= '0;
      groups_q     <= '0;
      mode_lanes_q <= 3'd1;
      withdrawn_q  <= 1'b0;
      held_q       <= 1'b0;
      requested.delete();
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        popped[l] <= 0;
        older_beats[l].delete();
      end
    end else begin
      mode_lanes_q <= lanes_i;
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        if (handed[l] && older[l]) begin
          if (wdata_i[l] != older_beats[l][0]) begin
            $error("lane %0d beat of an earlier pass: %08x, expected %08x", l, wdata_i[l],
                   older_beats[l][0]);
          end
          void'(older_beats[l].pop_front());
        end
      end
      if (withdraw_i) withdrawn_q <= 1'b1;
      if (release_i) held_q <= 1'b0;
      if (start_i) begin
        if (seen_q && !withdrawn_q) begin
          for (int unsigned l = 0; l < MaxLanes; l++) begin
            if (!mask_q[l]) continue;
            for (int unsigned j = popped[l] + 32'(pop[l]); j < 32'(groups_q); j++) begin
              older_beats[l].push_back(beat_word(l, j));
            end
          end
        end
        withdrawn_q <= 1'b0;
        held_q      <= start_hold_i;
        seen_q      <= 1'b1;
        lanes_q  <= lanes_i;
        mask_q   <= mask_i;
        line_q   <= line_i;
        bytes_q  <= valid_bytes_i;
        groups_q <= groups_i;
        for (int unsigned l = 0; l < MaxLanes; l++) popped[l] <= 0;
      end else begin
        for (int unsigned l = 0; l < MaxLanes; l++) popped[l] <= popped[l] + 32'(pop[l]);
      end
      if (stg_valid_i && stg_ready_i) begin
        logic [LineWidth-1:0] ring_offset;
        ring_offset = stg_i.line[LineWidth-1:0] - line_q;
        requested.push_back(32'(ring_offset));
      end
      if (stg_rvalid_i && requested.size() == 0) $error("staging data without a read");
      if (stg_rvalid_i && requested.size() != 0) begin
        int unsigned offset;
        offset = LineBytes * requested.pop_front();
        for (int unsigned b = 0; b < LineBytes; b++) begin
          if (offset + b < StreamBytes) stream[offset+b] <= stg_rdata_i[8*b+:8];
        end
      end
    end
  end

  // byte m of beat j on lane l is stream byte N (4j + m) + l, or a pad past the valid count
  function automatic logic [31:0] beat_word(int unsigned l, int unsigned j);
    for (int unsigned m = 0; m < 4; m++) begin
      int unsigned k;
      k = 32'(lanes_q) * (4 * j + m) + l;
      beat_word[8*m+:8] = (k < 32'(bytes_q) && k < StreamBytes) ? stream[k] : PadByte;
    end
  endfunction

  always_comb begin
    for (int unsigned l = 0; l < MaxLanes; l++) expected[l] = beat_word(l, popped[l]);
  end

  // progress while staging and the pass's lanes stay ready
  assign pending = busy_i || (wdata_valid_i & mask_q) != '0;
  // a group dealt into the lane queues counts, because a lane can wait at its port for the prefill
  assign moving = (stg_valid_i && stg_ready_i) || stg_rvalid_i || handed != '0 || extract_i;
  assign fair = stg_ready_i && (wdata_ready_i & mask_q) == mask_q && !held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall <= 0;
    end else if (!pending || moving || !fair || start_i || withdraw_i) begin
      stall <= 0;
    end else begin
      stall <= stall + 1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // the lane count changes only while no pass, read or beat is in flight
  assert property (lanes_i != mode_lanes_q |-> quiet);
  assert property (start_i |-> lanes_i >= 3'd1 && lanes_i <= 3'(MaxLanes) && mask_i != '0);
  assert property (start_i |-> (32'(mask_i) >> lanes_i) == 0);

  // the proof tracks one byte chosen freely, this checks every byte of every pass
  for (genvar l = 0; l < MaxLanes; l++) begin : g_lane
    // byte k of the stripe on lane k mod N as unit byte k div N, nothing lost or duplicated
    assert property (pop[l] |-> seen_q && mask_q[l] && popped[l] < 32'(groups_q));
    assert property (pop[l] |-> !withdrawn_q)
    else $error("lane %0d took a beat of a withdrawn pass", l);
    assert property (pop[l] |-> !held_q)
    else $error("lane %0d took a beat of a held pass before its release", l);
    assert property (pop[l] |-> wdata_i[l] == expected[l])
    else $error("lane %0d beat %0d: %08x, expected %08x", l, popped[l], wdata_i[l], expected[l]);
    assert property (seen_q && mask_q[l] && !withdrawn_q && !held_q && !busy_i &&
                     !wdata_valid_i[l] && !start_i |->
                     popped[l] == 32'(groups_q));
  end

  assert property (stall < StallLimit);
  assert property (start_i |-> 32'(groups_i) * 4 * 32'(lanes_i) <= LineBytes * 32'(lines_i));

endmodule
