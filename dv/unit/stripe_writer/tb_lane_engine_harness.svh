  logic        clk;
  logic        rst_n;

  flash_req_t  flash_req;
  flash_rsp_t  flash_rsp;
  logic        prog_valid;
  logic        prog_ready;
  prog_cmd_t   prog;
  logic        prog_go;
  logic        prog_drop;
  logic        wdata_valid;
  logic        wdata_ready;
  logic [31:0] wdata;
  logic        done_valid;
  prog_done_t  done;
  logic        replay_req;
  logic        map_req_valid;
  map_req_t    map_req;
  logic        map_rsp_valid;
  block_t      map_rsp_block;
  logic        spare_req_valid;
  map_req_t    spare_req;
  logic        spare_rsp_valid;
  spare_rsp_t  spare_rsp;
  logic        erase_valid;
  logic        erase_ready;
  block_t      erase_block;
  logic        erase_done_valid;
  erase_done_t erase_done;
  logic        rd_cmd_valid;
  logic        rd_cmd_ready;
  read_cmd_t   rd_cmd;
  logic        rd_valid;
  logic        rd_ready;
  fl_beat_t    rd;
  logic        rd_sts_valid;
  read_sts_t   rd_sts;
  logic        idle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  rfdr_lane_engine #(
      .Lane(Lane)
  ) u_lane (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flash_req_o       (flash_req),
      .flash_rsp_i       (flash_rsp),
      .prog_valid_i      (prog_valid),
      .prog_ready_o      (prog_ready),
      .prog_i            (prog),
      .prog_go_i         (prog_go),
      .prog_drop_i       (prog_drop),
      .wdata_valid_i     (wdata_valid),
      .wdata_ready_o     (wdata_ready),
      .wdata_i           (wdata),
      .done_valid_o      (done_valid),
      .done_o            (done),
      .replay_req_o      (replay_req),
      .map_req_valid_o   (map_req_valid),
      .map_req_o         (map_req),
      .map_rsp_valid_i   (map_rsp_valid),
      .map_rsp_block_i   (map_rsp_block),
      .spare_req_valid_o (spare_req_valid),
      .spare_req_o       (spare_req),
      .spare_rsp_valid_i (spare_rsp_valid),
      .spare_rsp_i       (spare_rsp),
      .erase_valid_i     (erase_valid),
      .erase_ready_o     (erase_ready),
      .erase_block_i     (erase_block),
      .erase_done_valid_o(erase_done_valid),
      .erase_done_o      (erase_done),
      .rd_cmd_valid_i    (rd_cmd_valid),
      .rd_cmd_ready_o    (rd_cmd_ready),
      .rd_cmd_i          (rd_cmd),
      .rd_valid_o        (rd_valid),
      .rd_ready_i        (rd_ready),
      .rd_o              (rd),
      .rd_sts_valid_o    (rd_sts_valid),
      .rd_sts_o          (rd_sts),
      .idle_o            (idle)
  );
