  // small geometry: 20 log blocks of 4 pages, 4 spares, segments of 2 blocks at 32 KiB
  localparam rfdr_cfg_t Cfg = '{
      Lanes: 32'd4,
      PagesPerBlock: 32'd4,
      BlocksPerLane: 32'd24,
      SpareBlocks: 32'd4,
      BbtEntries: 32'd4,
      StagingLines: 32'd2048,
      BurstsInFlight: 32'd8,
      BarrierSlots: 32'd16,
      AddrWidth: 32'd32
  };
  localparam int LogBlocks = 20;
  localparam int Pages = 4;
  localparam int SegBlocks = 2;
  localparam int Entries = 4;

  logic                            clk_i;
  logic                            rst_ni;
  mode_t                           mode_i;
  logic                            mode_set_i;
  mode_t                           mode_new_i;
  logic                            loc_valid_o;
  stripe_loc_t                     loc_o;
  logic                            loc_take_i;
  logic        [MaxLanes-1:0]      erase_valid_o;
  logic        [MaxLanes-1:0]      erase_ready_i;
  block_t      [MaxLanes-1:0]      erase_block_o;
  logic        [MaxLanes-1:0]      erase_done_valid_i;
  erase_done_t [MaxLanes-1:0]      erase_done_i;
  logic        [MaxLanes-1:0]      map_req_valid_i;
  map_req_t    [MaxLanes-1:0]      map_req_i;
  logic        [MaxLanes-1:0]      map_rsp_valid_o;
  block_t      [MaxLanes-1:0]      map_rsp_block_o;
  logic        [MaxLanes-1:0]      spare_req_valid_i;
  map_req_t    [MaxLanes-1:0]      spare_req_i;
  logic        [MaxLanes-1:0]      spare_rsp_valid_o;
  spare_rsp_t  [MaxLanes-1:0]      spare_rsp_o;
  logic        [MaxLanes-1:0][Cfg.SpareBlocks-1:0] spare_used_o;
  head_t                           head_o;
  logic                            head_wr_i;
  head_t                           head_wdata_i;
  ckpt_t                           ckpt_o;
  logic                            ckpt_wr_i;
  ckpt_t                           ckpt_wdata_i;
  logic                            ckpt_refused_o;
  logic                            bbt_wr_i;
  logic        [         1:0]      bbt_lane_i;
  logic        [         3:0]      bbt_index_i;
  bbt_entry_t                      bbt_wdata_i;
  bbt_entry_t                      bbt_rdata_o;
  logic                            bad_block_o;
  logic                            log_full_o;
  logic                            erase_fault_o;
  logic                            mode_busy_o;
  logic                            gen_request_i = 1'b0;
  logic                            gen_open_o;
  logic                            lsn_jump_i = 1'b0;
  logic                            gen_used_o;
  logic                            idle_o;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  rfdr_space_mgr #(.Cfg(Cfg)) u_dut (.*);

  // lookups, spares, head, checkpoint and table writes at rest
  task automatic clear_requests();
    map_req_valid_i = '0;
    map_req_i = '0;
    spare_req_valid_i = '0;
    spare_req_i = '0;
    head_wr_i = 1'b0;
    head_wdata_i = '0;
    ckpt_wr_i = 1'b0;
    ckpt_wdata_i = '0;
    bbt_wr_i = 1'b0;
    bbt_lane_i = '0;
    bbt_index_i = '0;
    bbt_wdata_i = '0;
  endtask
