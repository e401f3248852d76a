module rfdr_scan_destripe
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 stripe_valid_i,
    output logic                 stripe_ready_o,
    input  scan_stripe_t         stripe_i,
    output logic                 rd_valid_o,
    input  logic                 rd_ready_i,
    output scan_line_t           rd_line_o,
    input  logic                 rd_rvalid_i,
    input  logic         [255:0] rd_rdata_i,
    output logic                 word_valid_o,
    input  logic                 word_ready_i,
    output scan_word_t           word_o,
    output logic                 free_o,
    output logic                 idle_o
);

  localparam int unsigned GroupWords = 4 * MaxLanes;

  logic                                                  queue_valid;
  logic                                                  queue_ready;
  scan_stripe_t                                          queue_head;

  // the controller never has more stripes out than slots, so the queue count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [             1:0]                       queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                  take;

  logic                                                  active_q;

  // the parse flag is only looked at on intake
  /* verilator lint_off UNUSEDSIGNAL */
  scan_stripe_t                                          cur_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                  carry_restart_q;
  logic                                                  carry_gen_q;
  logic                                                  skip_stripe;
  logic                                                  restart_now;

  // read side
  logic         [UnitLineBits-1:0]                       issue_group_q;
  logic         [             1:0]                       issue_lane_q;
  logic         [            15:0]                       issue_base_q;
  logic         [            15:0]                       issue_next_base;
  logic                                                  issue_more_q;
  logic         [             1:0]                       ahead_q;
  logic                                                  issue_last_lane;
  logic                                                  rd_fire;
  logic         [             1:0]                       ret_lane_q;
  logic                                                  ret_buf_q;
  logic                                                  cap_valid_q;
  logic         [             1:0]                       cap_lane_q;
  logic                                                  cap_buf_q;
  logic                                                  cap_last_q;
  logic         [           255:0]                       cap_data_q;
  logic         [             1:0][GroupWords-1:0][63:0] group_q;
  logic         [             1:0]                       full_q;

  // output side
  logic                                                  out_buf_q;
  logic         [             3:0]                       out_word_q;
  logic         [             1:0][GroupWords-1:0]       out_hot_q;
  logic         [            63:0]                       out_data;
  logic         [            15:0]                       bytes_left_q;
  logic                                                  first_word_q;
  logic                                                  load;
  logic                                                  word_ready;
  scan_word_t                                            word;
  logic                                                  last_in_group;
  logic                                                  last_in_stripe;

  if (Cfg.StagingLines < ScanSlots * MaxLanes * UnitLines) begin : gen_staging_check
    $error("the scanner needs four stripes of four units in staging");
  end

  rfdr_fifo #(
      .data_t(scan_stripe_t),
      .Depth (2)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(stripe_valid_i),
      .ready_o(queue_ready),
      .data_i (stripe_i),
      .valid_o(queue_valid),
      .ready_i(take),
      .data_o (queue_head),
      .count_o(queue_count)
  );

  assign stripe_ready_o = queue_ready;

  // stripe intake: a restarting stripe without a header start skips itself and passes the restart on
  assign restart_now = queue_head.restart || carry_restart_q;
  assign skip_stripe = !queue_head.parse || (queue_head.valid_bytes == '0) ||
      (restart_now && (queue_head.first_hdr >= queue_head.valid_bytes));
  assign take = queue_valid && !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      carry_restart_q <= 1'b0;
      carry_gen_q     <= 1'b0;
    end else begin
      if (take && !skip_stripe) begin
        active_q        <= 1'b1;
        carry_restart_q <= 1'b0;
        carry_gen_q     <= 1'b0;
      end else if (take && queue_head.parse) begin
        carry_restart_q <= restart_now;
        carry_gen_q     <= restart_now && (carry_gen_q || queue_head.gen);
      end else if (load && last_in_stripe) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      cur_q         <= queue_head;
      cur_q.restart <= restart_now;
      cur_q.gen     <= queue_head.gen || carry_gen_q;
    end
  end

  // line reads, two line groups of buffer
  assign issue_last_lane = (issue_lane_q == cur_q.lanes_m1);
  assign issue_next_base = issue_base_q + {8'd0, cur_q.lanes_m1 + 3'd1, 5'd0};
  assign rd_valid_o      = issue_more_q && !ahead_q[1];
  assign rd_line_o       = {cur_q.slot, issue_lane_q, issue_group_q};
  assign rd_fire         = rd_valid_o && rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_group_q <= '0;
      issue_lane_q  <= '0;
      issue_base_q  <= '0;
      issue_more_q  <= 1'b0;
      ahead_q       <= '0;
      ret_lane_q    <= '0;
      ret_buf_q     <= 1'b0;
    end else begin
      if (take) begin
        issue_group_q <= '0;
        issue_lane_q  <= '0;
        issue_base_q  <= '0;
        issue_more_q  <= !skip_stripe;
        ahead_q       <= '0;
        ret_lane_q    <= '0;
        ret_buf_q     <= 1'b0;
      end else begin
        if (rd_fire) begin
          if (issue_last_lane) begin
            issue_lane_q  <= '0;
            issue_group_q <= issue_group_q + 1'b1;
            issue_base_q  <= issue_next_base;
            issue_more_q  <= (issue_next_base < cur_q.valid_bytes);
          end else begin
            issue_lane_q <= issue_lane_q + 1'b1;
          end
        end
        case ({
          rd_fire && issue_last_lane, load && last_in_group
        })
          2'b10:   ahead_q <= ahead_q + 1'b1;
          2'b01:   ahead_q <= ahead_q - 1'b1;
          default: ;
        endcase
        if (rd_rvalid_i) begin
          if (ret_lane_q == cur_q.lanes_m1) begin
            ret_lane_q <= '0;
            ret_buf_q  <= !ret_buf_q;
          end else begin
            ret_lane_q <= ret_lane_q + 1'b1;
          end
        end
      end
    end
  end

  // returned lines are registered before they are spread over the group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
      cap_lane_q  <= '0;
      cap_buf_q   <= 1'b0;
      cap_last_q  <= 1'b0;
      full_q      <= '0;
    end else begin
      cap_valid_q <= rd_rvalid_i;
      cap_lane_q  <= ret_lane_q;
      cap_buf_q   <= ret_buf_q;
      cap_last_q  <= (ret_lane_q == cur_q.lanes_m1);
      for (int b = 0; b < 2; b++) begin
        if (cap_valid_q && cap_last_q && (cap_buf_q == 1'(b))) begin
          full_q[b] <= 1'b1;
        end else if (load && last_in_group && (out_buf_q == 1'(b))) begin
          full_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cap_data_q <= rd_rdata_i;
  end

  // Stream byte j of a group is byte j div N of lane j mod N, so each group byte is written from
  // its own lane's line. A group is never written while it is being sent.
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 2; b++) begin
      for (int j = 0; j < 8 * GroupWords; j++) begin
        for (int n = 1; n <= MaxLanes; n++) begin
          if ((cur_q.lanes_m1 == 2'(n - 1)) && (j < 32 * n) && cap_valid_q &&
              (cap_buf_q == 1'(b)) && (cap_lane_q == 2'(j % n))) begin
            group_q[b][j/8][8*(j%8)+:8] <= cap_data_q[8*(j/n)+:8];
          end
        end
      end
    end
  end

  assign last_in_stripe = (bytes_left_q <= 16'd8);
  assign last_in_group = last_in_stripe || (out_word_q == {cur_q.lanes_m1, 2'b11});
  assign load = active_q && full_q[out_buf_q] && word_ready;

  // The word is picked by a one-hot pointer over both groups, so that the load drives the pointer
  // and not the enables of the groups' two thousand flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_buf_q    <= 1'b0;
      out_word_q   <= '0;
      out_hot_q    <= '0;
      bytes_left_q <= '0;
      first_word_q <= 1'b0;
      free_o       <= 1'b0;
    end else begin
      free_o <= 1'b0;
      if (take) begin
        out_buf_q       <= 1'b0;
        out_word_q      <= '0;
        out_hot_q       <= '0;
        out_hot_q[0][0] <= 1'b1;
        bytes_left_q    <= queue_head.valid_bytes;
        first_word_q    <= 1'b1;
        free_o          <= skip_stripe;
      end else if (load) begin
        first_word_q <= 1'b0;
        bytes_left_q <= bytes_left_q - 16'd8;
        if (last_in_group) begin
          out_word_q <= '0;
          out_buf_q <= !out_buf_q;
          out_hot_q <= '0;
          out_hot_q[!out_buf_q][0] <= 1'b1;
        end else begin
          out_word_q <= out_word_q + 1'b1;
          out_hot_q  <= out_hot_q << 1;
        end
        free_o <= last_in_stripe;
      end
    end
  end

  always_comb begin
    out_data = '0;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < GroupWords; w++) begin
        out_data |= group_q[b][w] & {64{out_hot_q[b][w]}};
      end
    end
  end

  always_comb begin
    word           = '0;
    word.data      = out_data;
    word.nbytes    = last_in_stripe ? bytes_left_q[3:0] : 4'd8;
    word.restart   = first_word_q && cur_q.restart;
    word.gen       = first_word_q && cur_q.gen;
    word.first     = first_word_q;
    word.skip      = cur_q.first_hdr;
    word.prev_last = cur_q.prev_last;
    word.last_lsn  = cur_q.last_lsn;
    word.block     = cur_q.block;
    word.page      = cur_q.page;
  end

  // the skid takes the parser's ready off the line buffer and counters
  rfdr_skid #(
      .data_t(scan_word_t)
  ) u_word_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(active_q && full_q[out_buf_q]),
      .ready_o(word_ready),
      .data_i (word),
      .valid_o(word_valid_o),
      .ready_i(word_ready_i),
      .data_o (word_o)
  );

  assign idle_o = !active_q && !queue_valid && !word_valid_o;

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (word_valid_o && !word_ready_i |=> word_valid_o && $stable(word_o));
  assert property (rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(rd_line_o));
  assert property (1'b1 ##1 (rd_rvalid_i) |-> active_q);
  assert property (1'b1 ##1 (active_q) |-> cur_q.valid_bytes != '0);
  assert property (1'b1 ##1 (cap_valid_q) |-> !full_q[cap_buf_q]);
  assert property (1'b1 ##1 (active_q) |-> $onehot(out_hot_q) && out_hot_q[out_buf_q][out_word_q]);

endmodule
