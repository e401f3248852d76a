module rfdr_stripe_size
  import rfdr_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [ 2:0] lanes_i,
    input  logic [15:0] valid_bytes_i,
    output logic [12:0] body_bytes_o,
    output logic [ 9:0] groups_o,
    input  logic [ 9:0] groups_i,
    output logic [ 9:0] lines_o
);

  // three lanes divide by a reciprocal: (V + 2) / 3 and (V + 11) / 12 share the product V * 21846,
  // exact for every valid count of a three-lane stripe
  localparam logic [15:0] ThirdScale = 16'd21846;
  localparam logic [31:0] ThirdBodyRound = 32'd43692;
  localparam logic [31:0] ThirdGroupRound = 32'd240306;

  logic [31:0] third_product;

  assign third_product = 32'(valid_bytes_i) * 32'(ThirdScale);

  // bytes per unit ceil(V / N) and groups of 4N bytes
  always_comb begin
    case (lanes_i)
      3'd2: begin
        body_bytes_o = 13'((valid_bytes_i + 16'd1) >> 1);
        groups_o     = 10'((valid_bytes_i + 16'd7) >> 3);
      end
      3'd3: begin
        body_bytes_o = 13'((third_product + ThirdBodyRound) >> 16);
        groups_o     = 10'((third_product + ThirdGroupRound) >> 18);
      end
      3'd4: begin
        body_bytes_o = 13'((valid_bytes_i + 16'd3) >> 2);
        groups_o     = 10'((valid_bytes_i + 16'd15) >> 4);
      end
      default: begin
        body_bytes_o = 13'(valid_bytes_i);
        groups_o     = 10'((valid_bytes_i + 16'd3) >> 2);
      end
    endcase
  end

  // staging lines that hold the groups, ceil(4NG / 32), from the registered group count so the
  // reciprocal and this sum sit in separate cycles
  always_comb begin
    case (lanes_i)
      3'd2: lines_o = 10'((11'(groups_i) + 11'd3) >> 2);
      3'd3: lines_o = 10'(({2'b00, groups_i, 1'b0} + {3'b000, groups_i} + 13'd7) >> 3);
      3'd4: lines_o = 10'((11'(groups_i) + 11'd1) >> 1);
      default: lines_o = 10'((11'(groups_i) + 11'd7) >> 3);
    endcase
  end

  // assertions
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [31:0] lanes;
  logic [31:0] valid;
  logic        sized;

  assign lanes = 32'(lanes_i);
  assign valid = 32'(valid_bytes_i);
  assign sized = lanes_i >= 3'd1 && lanes_i <= 3'(MaxLanes) && valid_bytes_i != '0 &&
      valid <= lanes * UnitBodyBytes;

  assert property (sized |-> lanes * 32'(body_bytes_o) >= valid &&
                   lanes * 32'(body_bytes_o) < valid + lanes);
  assert property (sized |-> 4 * lanes * 32'(groups_o) >= valid &&
                   4 * lanes * 32'(groups_o) < valid + 4 * lanes);
  assert property (lanes_i >= 3'd1 && lanes_i <= 3'(MaxLanes) && groups_i != '0 &&
                   32'(groups_i) <= UnitBodyBytes / 4 |->
                   LineBytes * 32'(lines_o) >= 4 * lanes * 32'(groups_i) &&
                   LineBytes * 32'(lines_o) < 4 * lanes * 32'(groups_i) + LineBytes);
`endif

endmodule
