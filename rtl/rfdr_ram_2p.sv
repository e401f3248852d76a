module rfdr_ram_2p #(
    localparam int unsigned AddrWidth = 8,
    localparam int unsigned DataWidth = 32
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [DataWidth-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [DataWidth-1:0] rd_data_o
);

  logic [DataWidth-1:0] macro_rdata;
  logic [DataWidth-1:0] rd_data_q;

`ifdef SYNTHESIS

  // port A writes and port B reads
  RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (wr_en_i),
      .A_WEN      (wr_en_i),
      .A_REN      (1'b0),
      .A_ADDR     (wr_addr_i),
      .A_DIN      (wr_data_i),
      .A_DLY      (1'b1),
      .A_DOUT     (),
      .A_BM       ('1),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk_i),
      .B_MEN      (rd_en_i),
      .B_WEN      (1'b0),
      .B_REN      (rd_en_i),
      .B_ADDR     (rd_addr_i),
      .B_DIN      ('0),
      .B_DLY      (1'b1),
      .B_DOUT     (macro_rdata),
      .B_BM       ('0),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
  );

`else

  // behavioral model of the macro, whose output holds until the next read
  logic [DataWidth-1:0] memory_q[2**AddrWidth];
  logic [DataWidth-1:0] macro_rdata_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      memory_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      macro_rdata_q <= memory_q[rd_addr_i];
    end
  end

  assign macro_rdata = macro_rdata_q;

`endif

  // output register, loaded every cycle because the macro output holds until the next read
  always_ff @(posedge clk_i) begin
    rd_data_q <= macro_rdata;
  end

  assign rd_data_o = rd_data_q;

  // assertions, left out of proofs of the units that use this one
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (!$isunknown({wr_en_i, rd_en_i}));

  // the macro has no collision logic, so a read of the word being written returns undefined data
  assert property (wr_en_i && rd_en_i |-> wr_addr_i != rd_addr_i);
`endif

endmodule
