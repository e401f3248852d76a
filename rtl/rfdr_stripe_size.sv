module rfdr_stripe_size
  import rfdr_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [ 2:0] lanes_i,
    input  logic [15:0] valid_bytes_i,
    output logic [23:0] third_high_o,
    output logic [23:0] third_low_o,
    input  logic [23:0] third_high_i,
    input  logic [23:0] third_low_i,
    output logic [12:0] body_bytes_o,
    output logic [ 9:0] groups_o,
    output logic [ 9:0] lines_o
);

  // Three lanes divide by a reciprocal: (V + 2) / 3 and (V + 11) / 12 share the product V * 21846,
  // exact for every valid count of a three-lane stripe. The product is formed from its two byte
  // halves (V * 0x55 * 256 + V * 0x56), which are registered outside, so the multiply is split
  // over two cycles.
  localparam logic [7:0] ThirdHigh = 8'h55;
  localparam logic [7:0] ThirdLow = 8'h56;
  localparam logic [31:0] ThirdBodyRound = 32'd43692;
  localparam logic [31:0] ThirdGroupRound = 32'd240306;
  localparam int unsigned Digits = 8;

  logic [ 1:0] digit_residue [  Digits];
  logic [ 1:0] pair_residue  [Digits/2];
  logic [ 1:0] half_residue  [Digits/4];
  logic [ 1:0] residue;
  logic [31:0] third_product;
  logic [ 1:0] low_pad;
  logic [ 3:0] pad;
  logic [16:0] line_round;
  logic        line_carry;
  logic [ 9:0] lines_even;
  logic [ 9:0] lines_next;

  function automatic logic [1:0] mod3_sum(input logic [1:0] a, input logic [1:0] b);
    logic [2:0] sum;
    sum = 3'(a) + 3'(b);
    return (sum >= 3'd3) ? 2'(sum - 3'd3) : 2'(sum);
  endfunction

  assign third_high_o  = 24'(valid_bytes_i) * 24'(ThirdHigh);
  assign third_low_o   = 24'(valid_bytes_i) * 24'(ThirdLow);
  assign third_product = {third_high_i, 8'h00} + 32'(third_low_i);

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

  // V mod 3 from the base-4 digits, since 4 is 1 mod 3
  always_comb begin
    for (int unsigned d = 0; d < Digits; d++) begin
      digit_residue[d] = (valid_bytes_i[2*d+:2] == 2'd3) ? 2'd0 : valid_bytes_i[2*d+:2];
    end
    for (int unsigned d = 0; d < Digits / 2; d++) begin
      pair_residue[d] = mod3_sum(digit_residue[2*d], digit_residue[2*d+1]);
    end
    for (int unsigned d = 0; d < Digits / 4; d++) begin
      half_residue[d] = mod3_sum(pair_residue[2*d], pair_residue[2*d+1]);
    end
    residue = mod3_sum(half_residue[0], half_residue[1]);
  end

  // pad bytes that round V up to whole three-lane groups, (-V) mod 12
  assign low_pad = 2'd0 - valid_bytes_i[1:0];

  always_comb begin
    pad = '0;
    for (int unsigned p = 0; p < 12; p++) begin
      if (2'(p % 3) == 2'((3 - 32'(residue)) % 3) && 2'(p) == low_pad) begin
        pad = 4'(p);
      end
    end
  end

  // staging lines that hold the groups, ceil(4NG / 32). Groups of 4, 8 and 16 bytes tile a line,
  // so that is ceil(V / 32). Three lanes add the pad, and the carry it makes past the line
  // boundary picks the next line count, so the count does not wait for the residue.
  assign line_round = 17'(valid_bytes_i) + 17'd31;
  assign line_carry = 6'(line_round[4:0]) + 6'(pad) >= 6'd32;
  assign lines_even = 10'(line_round >> 5);
  assign lines_next = 10'((17'(valid_bytes_i) + 17'd63) >> 5);

  always_comb begin
    if (lanes_i == 3'd3 && line_carry) begin
      lines_o = lines_next;
    end else begin
      lines_o = lines_even;
    end
  end

  // assertions
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [31:0] lanes;
  logic [31:0] valid;
  logic        sized;
  logic        divided;

  assign lanes = 32'(lanes_i);
  assign valid = 32'(valid_bytes_i);
  assign sized = lanes_i >= 3'd1 && lanes_i <= 3'(MaxLanes) && valid_bytes_i != '0 &&
      valid <= lanes * UnitBodyBytes;
  assign divided = sized && (lanes_i != 3'd3 || (third_high_i == third_high_o &&
      third_low_i == third_low_o));

  assert property (divided |-> lanes * 32'(body_bytes_o) >= valid &&
                   lanes * 32'(body_bytes_o) < valid + lanes);
  assert property (divided |-> 4 * lanes * 32'(groups_o) >= valid &&
                   4 * lanes * 32'(groups_o) < valid + 4 * lanes);
  assert property (divided |-> LineBytes * 32'(lines_o) >= 4 * lanes * 32'(groups_o) &&
                   LineBytes * 32'(lines_o) < 4 * lanes * 32'(groups_o) + LineBytes);
`endif

endmodule
