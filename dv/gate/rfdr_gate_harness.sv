module rfdr_gate_harness
  import rfdr_pkg::*;
#(
    localparam int unsigned Controls = 7 + 4 * MaxLanes
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic [Controls-1:0] controls_o
);

  apb_rsp_t                  apb_rsp;
  axi_req_t                  axi_req;
  flash_req_t [MaxLanes-1:0] flash_req;
  logic                      irq;

  // every input idle
  rfdr_top u_top (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .apb_req_i  ('0),
      .apb_rsp_o  (apb_rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  ('0),
      .flash_req_o(flash_req),
      .flash_rsp_i('0),
      .irq_o      (irq)
  );

  // handshake and interrupt outputs
  always_comb begin
    controls_o[0] = apb_rsp.pready;
    controls_o[1] = irq;
    controls_o[2] = axi_req.aw_valid;
    controls_o[3] = axi_req.w_valid;
    controls_o[4] = axi_req.b_ready;
    controls_o[5] = axi_req.ar_valid;
    controls_o[6] = axi_req.r_ready;
    for (int lane = 0; lane < MaxLanes; lane++) begin
      controls_o[7+4*lane]   = flash_req[lane].cmd_valid;
      controls_o[7+4*lane+1] = flash_req[lane].wr_valid;
      controls_o[7+4*lane+2] = flash_req[lane].rd_ready;
      controls_o[7+4*lane+3] = flash_req[lane].sts_ready;
    end
  end

endmodule
