module tb_rfdr_space_mgr_bbt_race;
  import rfdr_pkg::*;

  // geometry of the space manager unit testbench: 20 log blocks of 4 pages, 4 spares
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
  localparam int Spares = 4;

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
  block_t      [MaxLanes-1:0][1:0] spare_next_o;
  logic        [MaxLanes-1:0][1:0] spare_next_valid_o;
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
  logic                            idle_o;

  int                              errors;
  int                              responses;
  spare_rsp_t                      response;

  rfdr_space_mgr #(.Cfg(Cfg)) u_dut (.*);

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  always @(posedge clk_i) begin
    if (rst_ni && spare_rsp_valid_o[0]) begin
      response = spare_rsp_o[0];
      responses++;
    end
  end

  // lowest spare of lane 0 that no valid table entry holds, read from the table itself
  function automatic int lowest_free_spare();
    bit used[Spares];
    for (int j = 0; j < Spares; j++) used[j] = 0;
    for (int i = 0; i < Cfg.BbtEntries; i++) begin
      if (u_dut.table_q[0][i].valid && u_dut.table_q[0][i].spare >= LogBlocks &&
          u_dut.table_q[0][i].spare < LogBlocks + Spares) begin
        used[u_dut.table_q[0][i].spare - LogBlocks] = 1;
      end
    end
    for (int j = 0; j < Spares; j++) begin
      if (!used[j]) return LogBlocks + j;
    end
    return -1;
  endfunction

  // A firmware table write and a program-fail spare request on lane 0, the request raised gap
  // cycles after the write pulse. The request is registered and allocates in the cycle after,
  // and the spare it gets must be the lowest one not in the table at that cycle.
  task automatic write_then_request(input int gap);
    int expected;
    int responses_before;
    bbt_wr_i = 1'b1;
    bbt_lane_i = 2'd0;
    bbt_index_i = 4'd0;
    bbt_wdata_i = '{valid: 1'b1, logical: 16'd5, first_page: '0, spare: 16'(LogBlocks)};
    @(negedge clk_i);
    bbt_wr_i = 1'b0;
    repeat (gap - 1) @(negedge clk_i);
    spare_req_valid_i[0] = 1'b1;
    spare_req_i[0] = '{block: 16'd9, page: 8'd2};
    @(negedge clk_i);
    spare_req_valid_i[0] = 1'b0;
    // the allocation takes place in this cycle, with the table as it stands now
    expected = lowest_free_spare();
    responses_before = responses;
    repeat (3) @(negedge clk_i);
    if (responses != responses_before + 1) begin
      $display("ERROR: %0d spare responses to one request", responses - responses_before);
      errors++;
    end else begin
      $display("request %0d cycles after the table write: spare %0d (ok %0d), lowest free %0d", gap,
               response.spare, response.ok, expected);
      if (!response.ok || int'(response.spare) != expected) begin
        $display("ERROR: spare %0d allocated while spare %0d is the lowest one not in the table",
                 response.spare, expected);
        errors++;
      end
    end
    for (int i = 0; i < Cfg.BbtEntries; i++) begin
      for (int k = i + 1; k < Cfg.BbtEntries; k++) begin
        if (u_dut.table_q[0][i].valid && u_dut.table_q[0][k].valid &&
            u_dut.table_q[0][i].spare == u_dut.table_q[0][k].spare) begin
          $display("ERROR: lane 0 entries %0d and %0d both hold spare %0d", i, k,
                   u_dut.table_q[0][i].spare);
          errors++;
        end
      end
    end
  endtask

  task automatic reset_dut();
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);
  endtask

  initial begin
    errors = 0;
    responses = 0;
    rst_ni = 1'b0;
    mode_i = '{lanes: 3'd1, segment_kib: 16'd32, group_commit: '0, epoch: '0};
    mode_set_i = 1'b0;
    mode_new_i = mode_i;
    loc_take_i = 1'b0;
    erase_ready_i = '0;
    erase_done_valid_i = '0;
    erase_done_i = '0;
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

    // with three cycles or more between the write and the request the list has caught up
    reset_dut();
    write_then_request(3);

    // the request registered in the cycle the write lands, so it allocates a cycle later
    reset_dut();
    write_then_request(1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
