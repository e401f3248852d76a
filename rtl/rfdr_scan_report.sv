module rfdr_scan_report
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    // every unit takes the configuration, this one has no size in it
    /* verilator lint_off UNUSEDPARAM */
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               parse_gap_valid_i,
    output logic               parse_gap_ready_o,
    input  scan_gap_t          parse_gap_i,
    input  logic               close_i,
    input  logic               ctrl_gap_valid_i,
    output logic               ctrl_gap_ready_o,
    input  scan_gap_t          ctrl_gap_i,
    output logic        [15:0] gap_count_o,
    input  logic               write_i,
    input  addr_t              result_addr_i,
    input  logic        [ 7:0] status_i,
    input  scan_stats_t        stats_i,
    input  block_t             end_block_i,
    input  page_t              end_page_i,
    input  epoch_t             end_epoch_i,
    output logic               wr_cmd_valid_o,
    input  logic               wr_cmd_ready_i,
    output wr_cmd_t            wr_cmd_o,
    output logic               wr_beat_valid_o,
    input  logic               wr_beat_ready_i,
    output wr_beat_t           wr_beat_o,
    output logic               busy_o
);

  localparam int unsigned EntryBits = $clog2(MaxGapEntries);
  localparam int unsigned ResultBeats = ResultBytes / 8;

  scan_gap_t                 entry_q       [MaxGapEntries];
  logic      [  EntryBits:0] listed_q;
  logic      [         31:0] count_q;
  logic                      take_parse;
  logic                      take_ctrl;
  scan_gap_t                 incoming;

  logic                      writing_q;
  logic                      cmd_pending_q;
  logic      [EntryBits+1:0] beat_q;
  logic      [EntryBits+1:0] beats_total;
  logic      [         63:0] beat_data;
  scan_gap_t                 entry;
  logic      [EntryBits-1:0] entry_index;
  logic      [         31:0] count_word;

  // gap intake, the parser first when both arrive together
  assign take_parse        = parse_gap_valid_i;
  assign take_ctrl         = ctrl_gap_valid_i && !parse_gap_valid_i;
  assign parse_gap_ready_o = 1'b1;
  assign ctrl_gap_ready_o  = !parse_gap_valid_i;
  assign incoming          = take_parse ? parse_gap_i : ctrl_gap_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      count_q  <= '0;
    end else if (start_i) begin
      listed_q <= '0;
      count_q  <= '0;
    end else begin
      if (close_i) begin
        count_q <= '0;
      end else if ((take_parse || take_ctrl) && !incoming.closed) begin
        count_q <= count_q + 1'b1;
      end
      if ((take_parse || take_ctrl) && (listed_q != (EntryBits + 1)'(MaxGapEntries))) begin
        listed_q <= listed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // every entry listed since the last recovered record, which is every open one
    for (int i = 0; i < MaxGapEntries; i++) begin
      if (close_i && ((EntryBits + 1)'(i) < listed_q)) entry_q[i].closed <= 1'b1;
    end
    if ((take_parse || take_ctrl) && (listed_q != (EntryBits + 1)'(MaxGapEntries))) begin
      entry_q[listed_q[EntryBits-1:0]] <= incoming;
    end
  end

  assign count_word  = {16'(listed_q), gap_count_o};
  assign gap_count_o = (count_q > 32'hFFFF) ? 16'hFFFF : count_q[15:0];

  // result block then the listed entries, one command
  assign beats_total = (EntryBits + 2)'(ResultBeats) + {listed_q, 1'b0};
  assign entry_index = EntryBits'((beat_q - (EntryBits + 2)'(ResultBeats)) >> 1);
  assign entry       = entry_q[entry_index];

  always_comb begin
    case (beat_q)
      (EntryBits + 2)'(0): beat_data = {stats_i.tail, 24'd0, status_i};
      (EntryBits + 2)'(1): beat_data = {stats_i.records, stats_i.last_valid ? stats_i.last : '0};
      (EntryBits + 2)'(2): beat_data = {count_word, stats_i.bytes};
      (EntryBits + 2)'(3): begin
        beat_data = {
          14'd0, stats_i.last_valid, stats_i.tail_valid, end_epoch_i, 8'd0, end_page_i, end_block_i
        };
      end
      default: begin
        if (beat_q[0]) begin
          beat_data = {8'd0, entry.page, entry.block, 23'd0, entry.closed, entry.cause};
        end else begin
          beat_data = {entry.last, entry.first};
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q       <= 1'b0;
      cmd_pending_q   <= 1'b0;
      beat_q          <= '0;
      wr_cmd_valid_o  <= 1'b0;
      wr_beat_valid_o <= 1'b0;
    end else begin
      if (write_i && !writing_q) begin
        writing_q      <= 1'b1;
        cmd_pending_q  <= 1'b1;
        wr_cmd_valid_o <= 1'b1;
        beat_q         <= '0;
      end
      if (wr_cmd_valid_o && wr_cmd_ready_i) begin
        wr_cmd_valid_o <= 1'b0;
        cmd_pending_q  <= 1'b0;
      end
      if (writing_q && (!wr_beat_valid_o || wr_beat_ready_i)) begin
        if (beat_q != beats_total) begin
          wr_beat_valid_o <= 1'b1;
          beat_q          <= beat_q + 1'b1;
        end else begin
          wr_beat_valid_o <= 1'b0;
          if (!cmd_pending_q) writing_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i && !writing_q) begin
      wr_cmd_o.addr  <= result_addr_i;
      wr_cmd_o.bytes <= 17'(ResultBytes) + 17'({listed_q, 4'd0});
    end
    if (writing_q && (!wr_beat_valid_o || wr_beat_ready_i) && (beat_q != beats_total)) begin
      wr_beat_o.data <= beat_data;
      wr_beat_o.last <= (beat_q == beats_total - 1'b1);
    end
  end

  assign busy_o = writing_q;

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (wr_cmd_valid_o && !wr_cmd_ready_i |=> wr_cmd_valid_o && $stable(wr_cmd_o));
  assert property (wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(wr_beat_o));
  assert property (1'b1 ##1 (listed_q <= (EntryBits + 1)'(MaxGapEntries)));
  assert property (1'b1 ##1 (write_i) |-> !parse_gap_valid_i && !ctrl_gap_valid_i);

endmodule
