module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  // One word is kept, at an address the solver picks once. A read of any other address returns
  // a free value, which the proof script makes of the undriven free_word.
  logic [ 7:0] watch_addr_q;
  logic [31:0] watch_word_q;
  logic [31:0] free_word;
  logic [31:0] a_dout_q;
  logic [31:0] b_dout_q;

  always_ff @(posedge A_CLK) begin
    watch_addr_q <= watch_addr_q;
    if (A_MEN && A_WEN && A_ADDR == watch_addr_q) begin
      watch_word_q <= (watch_word_q & ~A_BM) | (A_DIN & A_BM);
    end
    if (A_MEN && A_REN) begin
      a_dout_q <= (A_ADDR == watch_addr_q) ? watch_word_q : free_word;
    end
  end

  // port B reads the word as it was before a write in the same cycle
  always_ff @(posedge B_CLK) begin
    if (B_MEN && B_REN) begin
      b_dout_q <= (B_ADDR == watch_addr_q) ? watch_word_q : free_word;
    end
  end

  assign A_DOUT = a_dout_q;
  assign B_DOUT = b_dout_q;

endmodule
