module rfdr_ram_1p #(
    localparam int unsigned AddrWidth = 10,
    localparam int unsigned DataWidth = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [DataWidth-1:0] wdata_i,
    input  logic [DataWidth-1:0] wmask_i,
    output logic [DataWidth-1:0] rdata_o
);

  logic [DataWidth-1:0] macro_rdata;
  logic [DataWidth-1:0] rdata_q;
  logic                 read;

  assign read = req_i && !we_i;

`ifdef SYNTHESIS

  RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (req_i),
      .A_WEN      (we_i),
      .A_REN      (read),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (macro_rdata),
      .A_BM       (wmask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

`else

  // behavioral model of the macro, whose output holds until the next read
  logic [DataWidth-1:0] memory_q[2**AddrWidth];
  logic [DataWidth-1:0] macro_rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      memory_q[addr_i] <= (memory_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
    if (read) begin
      macro_rdata_q <= memory_q[addr_i];
    end
  end

  assign macro_rdata = macro_rdata_q;

`endif

  // output register, loaded every cycle because the macro output holds until the next read
  always_ff @(posedge clk_i) begin
    rdata_q <= macro_rdata;
  end

  assign rdata_o = rdata_q;

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (!$isunknown(req_i));
  assert property (req_i |-> !$isunknown({we_i, addr_i}));

endmodule
