module rfdr_scan_crc
  import rfdr_crc_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        init_i,
    input  logic        valid_i,
    input  logic [63:0] data_i,
    input  logic [ 3:0] nbytes_i,
    input  logic [31:0] stored_i,
    output logic        match_o,
    output logic        settled_o
);

  // data bit t of byte b is followed by 8 - b zero byte steps, its own included
  function automatic logic [31:0][63:0] data_rows();
    logic [31:0][63:0] rows;
    for (int unsigned b = 0; b < 8; b++) begin
      for (int unsigned t = 0; t < 8; t++) begin
        logic [31:0] column;
        column = zero_bytes(32'd1 << t, 8 - b, 1'b0);
        for (int unsigned j = 0; j < 32; j++) rows[j][8*b+t] = column[j];
      end
    end
    return rows;
  endfunction

  localparam rows_t StateRows = zero_rows(8, 1'b0);
  localparam logic [31:0][63:0] DataRows = data_rows();
  localparam logic [31:0] Restart = zero_bytes('1, 8, 1'b0);

  logic [31:0] state_q;
  logic [31:0] state_d;
  logic [3:0] count_q;
  logic [1:0] valid_q;
  logic [31:0] state_term;
  logic [31:0] data_term;
  logic [7:1][31:0] state_back;
  logic [31:0] state_true;
  logic [31:0] true_q;

  // Every step runs eight bytes, the bytes past the count being zero, so after a short last chunk
  // the register holds the crc followed by 8 - count zero bytes. These are taken back out in a
  // cycle of their own, which keeps the count off the step.
  for (genvar j = 0; j < 32; j++) begin : g_bit
    assign state_term[j] = ^(state_q & StateRows[j]);
    assign data_term[j]  = ^(data_i & DataRows[j]);
  end

  always_comb begin
    state_d = state_q;
    if (valid_i) state_d = (init_i ? Restart : state_term) ^ data_term;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '1;
      count_q <= 4'd8;
      valid_q <= '0;
    end else begin
      state_q <= state_d;
      if (valid_i) count_q <= nbytes_i;
      valid_q <= {valid_q[0], valid_i};
    end
  end

  // padding taken out
  for (genvar shift = 1; shift < 8; shift++) begin : g_shift
    localparam rows_t BackRows = zero_rows(shift, 1'b1);
    for (genvar j = 0; j < 32; j++) begin : g_back_bit
      assign state_back[shift][j] = ^(state_q & BackRows[j]);
    end
  end

  always_comb begin
    state_true = state_q;
    for (int unsigned count = 1; count < 8; count++) begin
      if (count_q == 4'(count)) state_true = state_back[8-count];
    end
  end

  always_ff @(posedge clk_i) begin
    true_q <= state_true;
  end

  // the compare is good two cycles after the last step
  assign match_o   = (stored_i == ~true_q);
  assign settled_o = (valid_q == '0);

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (!$isunknown({init_i, valid_i}));
  assert property (init_i |-> valid_i);
  assert property (valid_i |-> (nbytes_i != '0) && (nbytes_i <= 4'd8));
  assert property (valid_i |-> (data_i >> (8 * nbytes_i)) == '0);
  assert property (1'b1 ##1 ((count_q != '0) && (count_q <= 4'd8)));
  assert property (1'b1 ##1 (settled_o) |-> true_q == state_true);

endmodule
