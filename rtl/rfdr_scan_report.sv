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
  localparam int unsigned RamAddrBits = 8;

  typedef enum logic [1:0] {
    FtRead,
    FtWait,
    FtData
  } fetch_e;

  // entry words in the macro, the closed flags beside it
  logic      [  RamAddrBits-1:0] ram_wr_addr;
  logic      [             31:0] ram_wr_data;
  logic                          ram_wr_en;
  logic      [  RamAddrBits-1:0] ram_rd_addr;
  logic                          ram_rd_en;
  logic      [             31:0] ram_rd_data;
  logic      [MaxGapEntries-1:0] closed_q;

  // intake
  logic      [      EntryBits:0] listed_q;
  logic      [             15:0] count_q;
  logic      [              1:0] word_q;
  logic                          src_parse_q;
  logic                          src_parse;
  logic                          in_valid;
  scan_gap_t                     incoming;
  logic                          list_full;
  logic                          in_last;
  logic                          take;

  // result writer
  logic                          writing_q;
  logic                          cmd_pending_q;
  logic      [    EntryBits+1:0] beat_q;
  logic      [    EntryBits+1:0] beats_total;
  logic      [             63:0] beat_data;
  logic      [    EntryBits-1:0] entry_index;
  logic                          entry_beat;
  logic                          beat_avail;
  logic                          beat_load;
  fetch_e                        fetch_q;
  logic                          part_q;
  logic      [             31:0] low_word_q;
  logic      [             31:0] count_word;

  // gap intake, three macro words an entry, the parser first when both arrive together
  assign src_parse         = (word_q == '0) ? parse_gap_valid_i : src_parse_q;
  assign incoming          = src_parse ? parse_gap_i : ctrl_gap_i;
  assign in_valid          = src_parse ? parse_gap_valid_i : ctrl_gap_valid_i;
  assign list_full         = (listed_q == (EntryBits + 1)'(MaxGapEntries));
  assign in_last           = list_full || (word_q == 2'd2);
  assign take              = in_valid && in_last;
  assign parse_gap_ready_o = take && src_parse;
  assign ctrl_gap_ready_o  = take && !src_parse;

  assign ram_wr_en         = in_valid && !list_full;
  assign ram_wr_addr       = RamAddrBits'({listed_q[EntryBits-1:0], word_q});
  always_comb begin
    case (word_q)
      2'd0:    ram_wr_data = incoming.first;
      2'd1:    ram_wr_data = incoming.last;
      default: ram_wr_data = {incoming.page, incoming.block, incoming.cause};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q    <= '0;
      count_q     <= '0;
      word_q      <= '0;
      src_parse_q <= 1'b0;
      closed_q    <= '0;
    end else if (start_i) begin
      listed_q <= '0;
      count_q  <= '0;
      word_q   <= '0;
    end else begin
      if (close_i) begin
        count_q <= '0;
      end else if (take && !incoming.closed && (count_q != '1)) begin
        count_q <= count_q + 1'b1;
      end
      if (ram_wr_en) begin
        word_q      <= in_last ? '0 : word_q + 1'b1;
        src_parse_q <= src_parse;
      end

      // every entry listed since the last recovered record, which is every open one
      for (int i = 0; i < MaxGapEntries; i++) begin
        if (close_i && ((EntryBits + 1)'(i) < listed_q)) closed_q[i] <= 1'b1;
      end
      if (take && !list_full) begin
        closed_q[listed_q[EntryBits-1:0]] <= incoming.closed;
        listed_q <= listed_q + 1'b1;
      end
    end
  end

  rfdr_ram_2p u_list (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data)
  );

  assign count_word = {16'(listed_q), count_q};
  assign gap_count_o = count_q;

  // result block then the listed entries, one command
  assign beats_total = (EntryBits + 2)'(ResultBeats) + {listed_q, 1'b0};
  assign entry_index = EntryBits'((beat_q - (EntryBits + 2)'(ResultBeats)) >> 1);
  assign entry_beat = (beat_q >= (EntryBits + 2)'(ResultBeats));

  // an entry beat reads its words one at a time, the macro output holds until the next read
  assign ram_rd_en = writing_q && entry_beat && (beat_q != beats_total) && (fetch_q == FtRead);
  assign ram_rd_addr = RamAddrBits'({entry_index, beat_q[0] ? 2'd2 : {1'b0, part_q}});
  assign beat_avail = !entry_beat || ((fetch_q == FtData) && (beat_q[0] || part_q));
  assign beat_load   = writing_q && (!wr_beat_valid_o || wr_beat_ready_i) &&
      (beat_q != beats_total) && beat_avail;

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
          beat_data = {8'd0, ram_rd_data[31:8], 23'd0, closed_q[entry_index], ram_rd_data[7:0]};
        end else begin
          beat_data = {ram_rd_data, low_word_q};
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q       <= 1'b0;
      cmd_pending_q   <= 1'b0;
      beat_q          <= '0;
      fetch_q         <= FtRead;
      part_q          <= 1'b0;
      wr_cmd_valid_o  <= 1'b0;
      wr_beat_valid_o <= 1'b0;
    end else begin
      if (write_i && !writing_q) begin
        writing_q      <= 1'b1;
        cmd_pending_q  <= 1'b1;
        wr_cmd_valid_o <= 1'b1;
        beat_q         <= '0;
        fetch_q        <= FtRead;
        part_q         <= 1'b0;
      end
      if (wr_cmd_valid_o && wr_cmd_ready_i) begin
        wr_cmd_valid_o <= 1'b0;
        cmd_pending_q  <= 1'b0;
      end
      if (writing_q && entry_beat && (beat_q != beats_total)) begin
        case (fetch_q)
          FtRead: fetch_q <= FtWait;
          FtWait: fetch_q <= FtData;
          default: begin
            if (!beat_q[0] && !part_q) begin
              part_q  <= 1'b1;
              fetch_q <= FtRead;
            end else if (beat_load) begin
              part_q  <= 1'b0;
              fetch_q <= FtRead;
            end
          end
        endcase
      end
      if (beat_load) begin
        wr_beat_valid_o <= 1'b1;
        beat_q          <= beat_q + 1'b1;
      end else if (wr_beat_ready_i) begin
        wr_beat_valid_o <= 1'b0;
      end
      if (writing_q && (beat_q == beats_total) && (!wr_beat_valid_o || wr_beat_ready_i) &&
          !cmd_pending_q) begin
        writing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i && !writing_q) begin
      wr_cmd_o.addr  <= result_addr_i;
      wr_cmd_o.bytes <= 17'(ResultBytes) + 17'({listed_q, 4'd0});
    end
    if ((fetch_q == FtData) && !beat_q[0] && !part_q) begin
      low_word_q <= ram_rd_data;
    end
    if (beat_load) begin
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
  assert property (1'b1 ##1 (ram_wr_en) |-> !writing_q);
  assert property (1'b1 ##1 (word_q != '0) |-> in_valid);
  assert property (parse_gap_valid_i && !parse_gap_ready_o |=> parse_gap_valid_i && $stable(
      parse_gap_i
  ));
  assert property (ctrl_gap_valid_i && !ctrl_gap_ready_o |=> ctrl_gap_valid_i && $stable(
      ctrl_gap_i
  ));

endmodule
