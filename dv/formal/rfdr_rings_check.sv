module rfdr_rings_check
  import rfdr_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input ring_cfg_t       ring_cfg_i,
    input logic      [3:0] cpl_valid_i,
    input logic      [3:0] cpl_ready_i,
    input cpl_req_t  [3:0] cpl_i,
    input logic            cq_cmd_valid_i,
    input logic            cq_cmd_ready_i,
    input wr_cmd_t         cq_cmd_i,
    input logic            cq_beat_valid_i,
    input logic            cq_beat_ready_i,
    input wr_beat_t        cq_beat_i,
    input logic            cq_rsp_valid_i,
    input logic            cpl_idle_i
);

  localparam int unsigned Sources = 4;

  logic            cmd_fire;
  logic            beat_fire;
  logic            entry_done;
  logic            second_q;
  logic     [15:0] mask;
  logic     [15:0] head_q;
  logic     [15:0] head_step;
  logic     [15:0] head_behind;
  logic     [63:0] first_beat_q;
  int              fired;
  int              written;
  int              owed;
  int              stale;
  logic            stale_cmd_q;
  logic            current_cmd;
  logic            current_beat;
  int              issued;
  int              landed;
  int              consumed;
  int              advance;
  cpl_req_t        accepted     [$];
  logic            none_waiting;
  cpl_t            expected;
  cpl_t            entry;

  assign cmd_fire     = cq_cmd_valid_i && cq_cmd_ready_i;
  assign beat_fire    = cq_beat_valid_i && cq_beat_ready_i;
  assign entry_done   = beat_fire && second_q;
  assign mask         = ~(16'hffff << ring_cfg_i.cq_size_log2);
  assign head_step    = (ring_cfg_i.cq_head - head_q) & mask;
  assign head_behind  = (16'd0 - ring_cfg_i.cq_head) & mask;
  assign advance      = int'(head_step);
  assign current_cmd  = cmd_fire && !stale_cmd_q;
  assign current_beat = beat_fire && stale == int'(stale_cmd_q);

  // entries loaded before the latest move are still written to an earlier ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired       <= 0;
      written     <= 0;
      owed        <= 0;
      stale       <= 0;
      stale_cmd_q <= 1'b0;
    end else begin
      fired   <= fired + int'(cmd_fire);
      written <= written + int'(entry_done);
      owed    <= owed + int'(entry_done) - int'(cq_rsp_valid_i);
      if (ring_cfg_i.cq_restart) begin
        stale       <= fired - written + int'(cq_cmd_valid_i) - int'(entry_done);
        stale_cmd_q <= cq_cmd_valid_i && !cq_cmd_ready_i;
      end else begin
        if (cmd_fire) stale_cmd_q <= 1'b0;
        if (entry_done && !current_beat) stale <= stale - 1;
      end
    end
  end

  // ring counters since the last reset or move; a move leaves the entries from CQ_HEAD up to
  // the new tail of 0 unconsumed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q     <= 1'b0;
      head_q       <= '0;
      first_beat_q <= '0;
      issued       <= 0;
      landed       <= 0;
      consumed     <= 0;
    end else begin
      head_q <= ring_cfg_i.cq_head;
      if (beat_fire) begin
        second_q     <= !second_q;
        first_beat_q <= cq_beat_i.data;
      end
      if (ring_cfg_i.cq_restart) begin
        issued   <= 0;
        landed   <= 0;
        consumed <= -int'(head_behind);
      end else begin
        issued   <= issued + int'(current_cmd);
        landed   <= landed + int'(entry_done && current_beat);
        consumed <= consumed + advance;
      end
    end
  end

  // completions in the order the rings took them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted.delete();
    end else begin
      if (entry_done && accepted.size() != 0) void'(accepted.pop_front());
      for (int unsigned i = 0; i < Sources; i++) begin
        if (cpl_valid_i[i] && cpl_ready_i[i]) accepted.push_back(cpl_i[i]);
      end
    end
  end

  always_comb begin
    none_waiting = accepted.size() == 0;
    expected = '0;
    if (!none_waiting) begin
      expected.result = accepted[0].result;
      expected.tag    = accepted[0].tag;
      expected.status = accepted[0].status;
      expected.opcode = accepted[0].opcode;
      expected.w2     = accepted[0].w2;
      expected.w3     = accepted[0].w3;
    end
    entry = cpl_t'({cq_beat_i.data, first_beat_q});
    entry.phase = 1'b0;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // software and register rules the checks rely on
  assert property (consumed <= landed);
  assert property ($countones(cpl_valid_i & cpl_ready_i) <= 1);
  assert property (cq_rsp_valid_i |-> owed > 0);

  // a completion is in flight from its acceptance until its entry is answered, and a ring moves
  // only with none in flight
  assert property (cpl_idle_i |-> none_waiting && owed == 0)
  else
    $error("completion side idle with %0d taken and %0d written unanswered", accepted.size(), owed);
  assert property (ring_cfg_i.cq_restart |-> none_waiting && owed == 0);

  // no entry overwritten before software consumes it, and at most 2^n - 1 entries held
  assert property (current_cmd && !ring_cfg_i.cq_restart |-> issued - consumed < int'(mask))
  else
    $error(
        "completion written with %0d of %0d entries unconsumed", issued - consumed, int'(mask) + 1
    );
  assert property (current_cmd && !ring_cfg_i.cq_restart |-> cq_cmd_i.addr ==
                   ring_cfg_i.cq_base + {12'd0, 16'(issued) & mask, 4'd0});
  assert property (!ring_cfg_i.cq_restart |-> issued - consumed <= int'(mask));

  // phase 1 on the first lap, inverted on each later one
  assert property (beat_fire |-> cq_beat_i.last == second_q);
  assert property (current_beat && !second_q && !ring_cfg_i.cq_restart |->
                   cq_beat_i.data[63] == !landed[ring_cfg_i.cq_size_log2])
  else $error("entry %0d has phase %0d", landed, cq_beat_i.data[63]);

  // entries written in the order they were taken, each once and unchanged
  assert property (entry_done |-> !none_waiting);
  assert property (entry_done |-> entry == expected)
  else $error("completion written as %h, expected %h", entry, expected);

endmodule
