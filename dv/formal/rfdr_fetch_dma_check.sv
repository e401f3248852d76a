module rfdr_fetch_dma_check
  import rfdr_pkg::*;
#(
    parameter int unsigned Ids = 8
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     pay_cmd_valid_i,
    input logic     pay_cmd_ready_i,
    input pay_cmd_t pay_cmd_i,
    input logic     pay_valid_i,
    input logic     pay_ready_i,
    input rd_beat_t pay_i,
    input logic     ar_valid_i,
    input logic     ar_ready_i,
    input axi_ax_t  ar_i,
    input logic     r_valid_i,
    input logic     r_ready_i,
    input axi_r_t   r_i
);

  typedef struct {
    logic [31:3] addr;
    int unsigned beats;
  } span_t;

  typedef struct {
    logic [63:0] data;
    logic        err;
  } word_t;

  logic                     cmd_take;
  logic                     ar_take;
  logic                     ar_payload;
  logic                     r_take;
  logic                     r_payload;
  logic                     pay_take;
  logic        [ Ids-1:0]   busy_q;
  logic        [    31:3]   next_addr_q [Ids];
  span_t                    ar_spans    [$];
  span_t                    pay_spans   [$];
  int unsigned              ar_done;
  int unsigned              pay_done;
  word_t                    returned    [logic [31:3]];
  logic                     ar_waiting_q;
  logic        [    31:3]   ar_expect_q;
  int unsigned              ar_left_q;
  logic                     pay_waiting_q;
  logic                     pay_known_q;
  logic        [    31:3]   pay_expect_q;
  rd_beat_t                 pay_beat_q;

  assign cmd_take   = pay_cmd_valid_i && pay_cmd_ready_i;
  assign ar_take    = ar_valid_i && ar_ready_i;
  assign ar_payload = ar_i.id < 4'(Ids);
  assign r_take     = r_valid_i && r_ready_i;
  assign r_payload  = r_i.id < 4'(Ids) && busy_q[r_i.id[2:0]];
  assign pay_take   = pay_valid_i && pay_ready_i;

  // Beats each payload touches, kept twice: once for the read addresses, once for the framer.
  // The queues change at once, so the assertions read copies of the next expected burst and
  // beat, loaded behind the changes and so holding the state before each edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      ar_spans.delete();
      pay_spans.delete();
      returned.delete();
      ar_done       = 0;
      pay_done      = 0;
      ar_waiting_q  <= 1'b0;
      ar_expect_q   <= '0;
      ar_left_q     <= 0;
      pay_waiting_q <= 1'b0;
      pay_known_q   <= 1'b0;
      pay_expect_q  <= '0;
      pay_beat_q    <= '0;
    end else begin
      logic [31:3] expect_addr;
      rd_beat_t    beat;

      if (cmd_take) begin
        span_t span;
        span.addr  = pay_cmd_i.addr[31:3];
        span.beats = int'((33'(pay_cmd_i.addr) + 33'(pay_cmd_i.len) - 33'd1) >> 3) -
            int'(pay_cmd_i.addr[31:3]) + 1;
        ar_spans.push_back(span);
        pay_spans.push_back(span);
      end
      if (ar_take && ar_payload && ar_spans.size() != 0) begin
        busy_q[ar_i.id[2:0]] <= 1'b1;
        next_addr_q[ar_i.id[2:0]] <= ar_i.addr[31:3];
        ar_done = ar_done + 32'(ar_i.len) + 1;
        if (ar_done >= ar_spans[0].beats) begin
          void'(ar_spans.pop_front());
          ar_done = 0;
        end
      end
      if (r_take && r_payload) begin
        returned[next_addr_q[r_i.id[2:0]]] = '{data: r_i.data, err: r_i.resp[1]};
        next_addr_q[r_i.id[2:0]] <= next_addr_q[r_i.id[2:0]] + 1'b1;
        if (r_i.last) busy_q[r_i.id[2:0]] <= 1'b0;
      end
      if (pay_take && pay_spans.size() != 0) begin
        pay_done = pay_done + 1;
        if (pay_done == pay_spans[0].beats) begin
          void'(pay_spans.pop_front());
          pay_done = 0;
        end
      end

      ar_waiting_q <= ar_spans.size() != 0;
      if (ar_spans.size() != 0) begin
        ar_expect_q <= ar_spans[0].addr + 29'(ar_done);
        ar_left_q   <= ar_spans[0].beats - ar_done;
      end
      pay_waiting_q <= pay_spans.size() != 0;
      if (pay_spans.size() != 0) begin
        expect_addr = pay_spans[0].addr + 29'(pay_done);
        beat        = '0;
        beat.last   = pay_done + 1 == pay_spans[0].beats;
        if (returned.exists(expect_addr)) begin
          beat.err  = returned[expect_addr].err;
          beat.data = beat.err ? '0 : returned[expect_addr].data;
        end
        pay_expect_q <= expect_addr;
        pay_known_q  <= returned.exists(expect_addr);
        pay_beat_q   <= beat;
      end
    end
  end

  rfdr_axi_burst_check u_ar_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ar_valid_i),
      .ready_i(ar_ready_i),
      .ax_i   (ar_i)
  );

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // payload ids and the descriptor read's own
  assert property (ar_valid_i |-> ar_payload || ar_i.id == AxiIdDescRead);

  // one payload burst per id in flight, so no more than Ids
  assert property (ar_take && ar_payload |-> !busy_q[ar_i.id[2:0]]);
  assert property ($countones(busy_q) <= Ids);

  // payload beats read in address order and each handed to the framer once, in that order
  assert property (ar_take && ar_payload |-> ar_waiting_q && ar_i.addr[31:3] == ar_expect_q);
  assert property (ar_take && ar_payload |-> 32'(ar_i.len) + 1 <= ar_left_q);
  assert property (pay_take |-> pay_waiting_q && pay_known_q);
  assert property (pay_take |-> pay_i == pay_beat_q)
  else $error("payload beat at %08x: %p, expected %p", {pay_expect_q, 3'b000}, pay_i, pay_beat_q);

endmodule
