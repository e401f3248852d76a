interface rfdr_sys_if (
    input logic clk_i
);
  // reset from the first instant, so that no clock edge meets a block out of reset
  logic rst_ni = 1'b0;
  logic irq;
  longint unsigned cycle;
endinterface

interface rfdr_apb_if
  import rfdr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);
  apb_req_t req;
  apb_rsp_t rsp;
endinterface

interface rfdr_axi_if
  import rfdr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);
  axi_req_t req;
  axi_rsp_t rsp;
endinterface

interface rfdr_flash_if
  import rfdr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);
  flash_req_t req;
  flash_rsp_t rsp;
endinterface
