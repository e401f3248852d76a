module tb_rfdr_stream_harness #(
    parameter bit UseSkid = 1'b0,
    parameter int unsigned Depth = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned in_rate_i,
    input  int unsigned out_rate_i,
    input  int unsigned flush_rate_i,
    input  logic        measure_i,
    output int          errors_o,
    output int          transfers_o,
    output int          measured_o
);

  typedef logic [15:0] word_t;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                         valid_in;
  logic                         ready_in;
  word_t                        data_in;
  logic                         valid_out;
  logic                         ready_out;
  word_t                        data_out;
  logic                         flush;
  logic        [CountWidth-1:0] count;
  word_t                        model_q            [$];
  int                           errors;
  int                           transfers;
  int                           measured;
  int unsigned                  cycles_after_reset;

  if (UseSkid) begin : gen_skid
    rfdr_skid #(
        .data_t(word_t)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_in),
        .ready_o(ready_in),
        .data_i (data_in),
        .valid_o(valid_out),
        .ready_i(ready_out),
        .data_o (data_out)
    );
    assign count = CountWidth'(model_q.size());
  end else begin : gen_fifo
    rfdr_fifo #(
        .data_t(word_t),
        .Depth (Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush),
        .valid_i(valid_in),
        .ready_o(ready_in),
        .data_i (data_in),
        .valid_o(valid_out),
        .ready_i(ready_out),
        .data_o (data_out),
        .count_o(count)
    );
  end

  task automatic error(input string message);
    $display("ERROR: %m at %0t: %s", $time, message);
    errors++;
  endtask

  initial begin
    errors = 0;
    transfers = 0;
    measured = 0;
    cycles_after_reset = 0;
  end

  // reset drops the model contents and the pending input
  always @(negedge rst_ni) begin
    model_q.delete();
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_in           <= 1'b0;
      ready_out          <= 1'b0;
      flush              <= 1'b0;
      cycles_after_reset <= 0;
    end else begin
      // outputs against the model
      if (valid_out != (model_q.size() != 0)) error("valid_o disagrees with the model");
      if (cycles_after_reset == 0) begin
        if (ready_in) error("ready_o high in the first cycle after reset");
      end else if (ready_in != (model_q.size() < Depth)) begin
        error("ready_o disagrees with the model");
      end
      if (!UseSkid && count != CountWidth'(model_q.size()))
        error("count_o disagrees with the model");

      // output transfer
      if (valid_out && ready_out) begin
        if (model_q.size() == 0) begin
          error("transfer from an empty buffer");
        end else begin
          if (data_out != model_q[0]) begin
            error($sformatf("data %h, expected %h", data_out, model_q[0]));
          end
          void'(model_q.pop_front());
        end
        transfers++;
        if (measure_i) measured++;
      end

      // input transfer, dropped by a flush in the same cycle
      if (valid_in && ready_in) model_q.push_back(data_in);
      if (flush) model_q.delete();

      // next stimulus, valid held until accepted
      if (!valid_in || ready_in) begin
        valid_in <= ($urandom_range(99, 0) < in_rate_i);
        data_in  <= word_t'($urandom);
      end
      ready_out <= ($urandom_range(99, 0) < out_rate_i);
      flush <= !UseSkid && ($urandom_range(99, 0) < flush_rate_i);
      cycles_after_reset <= cycles_after_reset + 1;
    end
  end

  // nothing is offered while in reset, checked once the reset has reached the flops, which
  // in simulation takes an edge of the reset or of the clock
  bit reset_applied = 1'b0;

  always @(negedge rst_ni) reset_applied = 1'b1;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (reset_applied && (valid_out || ready_in)) error("valid_o or ready_o high in reset");
      reset_applied = 1'b1;
    end else begin
      reset_applied = 1'b0;
    end
  end

  assign errors_o    = errors;
  assign transfers_o = transfers;
  assign measured_o  = measured;

endmodule
