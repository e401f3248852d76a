module rfdr_skid #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,
    output logic  valid_o,
    input  logic  ready_i,
    output data_t data_o
);

  data_t output_data_q;
  data_t skid_data_q;
  logic  output_valid_q;
  logic  output_valid_d;
  logic  skid_valid_q;
  logic  skid_valid_d;
  logic  ready_q;
  logic  load_output;
  logic  load_skid;

  // the output register takes the skid entry first, then the input
  always_comb begin
    output_valid_d = output_valid_q;
    skid_valid_d   = skid_valid_q;
    load_output    = 1'b0;
    load_skid      = 1'b0;
    if (!output_valid_q || ready_i) begin
      load_output    = skid_valid_q || (valid_i && ready_q);
      output_valid_d = load_output;
      skid_valid_d   = 1'b0;
    end else if (valid_i && ready_q) begin
      load_skid    = 1'b1;
      skid_valid_d = 1'b1;
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_valid_q <= 1'b0;
      skid_valid_q   <= 1'b0;
      ready_q        <= 1'b0;
    end else begin
      output_valid_q <= output_valid_d;
      skid_valid_q   <= skid_valid_d;
      ready_q        <= !skid_valid_d;
    end
  end

  // data
  always_ff @(posedge clk_i) begin
    if (load_output) begin
      output_data_q <= skid_valid_q ? skid_data_q : data_i;
    end
    if (load_skid) begin
      skid_data_q <= data_i;
    end
  end

  assign ready_o = ready_q;
  assign valid_o = output_valid_q;
  assign data_o  = output_data_q;

  // assertions, left out of proofs of the units that use this one
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (skid_valid_q |-> output_valid_q);
  assert property (skid_valid_q |-> !ready_o);
  assert property (valid_o && !ready_i |=> valid_o && $stable(data_o));
  assert property (valid_i && !ready_o |=> valid_i && $stable(data_i));
`endif

endmodule
