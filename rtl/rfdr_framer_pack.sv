module rfdr_framer_pack
  import rfdr_pkg::*;
#(
    parameter  rfdr_cfg_t   Cfg        = RfdrDefaultCfg,
    localparam int unsigned WordBytes  = 8,
    localparam int unsigned CountWidth = $clog2(WordBytes + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      seg_valid_i,
    output logic                      seg_ready_o,
    input  logic     [          63:0] seg_data_i,
    input  logic     [CountWidth-1:0] seg_count_i,
    input  pos_t                      seg_pos_i,
    input  logic                      seg_end_i,
    output logic                      stg_valid_o,
    input  logic                      stg_ready_i,
    output stg_req_t                  stg_o,
    output pos_t                      wr_pos_o,
    output logic                      idle_o
);

  localparam int unsigned LineWidth = $clog2(Cfg.StagingLines);
  localparam int unsigned OffsetWidth = $clog2(LineBytes);
  localparam int unsigned LineNumberWidth = $bits(pos_t) - OffsetWidth;
  localparam int unsigned PlacedBytes = 2 * WordBytes;
  localparam int unsigned LineBits = 8 * LineBytes;

  typedef logic [LineNumberWidth-1:0] line_number_t;
  typedef logic [LineWidth-1:0] line_t;

  // placed segment
  logic                         placed_valid_q;
  logic     [8*PlacedBytes-1:0] placed_data_q;
  logic     [  PlacedBytes-1:0] placed_mask_q;
  logic     [              1:0] placed_word_q;
  pos_t                         placed_pos_q;
  pos_t                         placed_next_q;
  line_t                        placed_line_q;
  pos_t                         placed_line_end_q;
  logic                         placed_end_q;
  logic                         completes_q;
  logic                         placed_take;
  logic     [    WordBytes-1:0] count_mask;
  logic     [8*PlacedBytes-1:0] rotated_data;
  logic     [  PlacedBytes-1:0] rotated_mask;
  logic     [    LineBytes-1:0] seg_line_mask;

  // line buffer
  logic     [     LineBits-1:0] line_data_q;
  logic     [    LineBytes-1:0] line_mask_q;
  logic                         line_empty_q;
  logic                         line_load;
  line_t                        line_number_q;
  pos_t                         fill_q;
  logic                         line_rec_end_q;
  logic     [     LineBits-1:0] shifted_data;
  logic     [    LineBytes-1:0] shifted_mask;
  logic     [     LineBits-1:0] merged_data;
  logic     [    LineBytes-1:0] merged_mask;
  logic     [  8*WordBytes-1:0] overflow_data;
  logic     [    WordBytes-1:0] overflow_mask;
  logic                         gap_q;
  logic                         gap_next;

  // staging write register
  logic                         write_valid_q;
  stg_req_t                     write_q;
  pos_t                         write_end_q;
  logic                         write_free;
  logic                         emit;
  logic     [     LineBits-1:0] emit_data;
  logic     [    LineBytes-1:0] emit_mask;
  line_t                        emit_line;
  pos_t                         emit_end;
  logic                         jump;
  pos_t                         wr_pos_q;

  // placement within two words
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < WordBytes; byte_index++) begin
      count_mask[byte_index] = CountWidth'(byte_index) < seg_count_i;
    end
  end

  assign rotated_data  = {64'd0, seg_data_i} << (8 * seg_pos_i[2:0]);
  assign rotated_mask  = {8'd0, count_mask} << seg_pos_i[2:0];
  assign seg_line_mask = {16'd0, rotated_mask} << (8 * seg_pos_i[4:3]);
  assign placed_take   = !placed_valid_q || (!gap_q && (!completes_q || write_free));
  assign seg_ready_o   = placed_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_valid_q <= 1'b0;
    end else if (placed_take) begin
      placed_valid_q <= seg_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (placed_take && seg_valid_i) begin
      placed_data_q <= rotated_data;
      placed_mask_q <= rotated_mask;
      placed_word_q <= seg_pos_i[4:3];
      placed_pos_q <= seg_pos_i;
      placed_next_q <= seg_pos_i + pos_t'(seg_count_i);
      placed_line_q <= seg_pos_i[OffsetWidth+:LineWidth];
      placed_line_end_q <= {
        seg_pos_i[$bits(pos_t)-1:OffsetWidth] + line_number_t'(1), OffsetWidth'(0)
      };
      placed_end_q <= seg_end_i;
      completes_q <= seg_line_mask[LineBytes-1];
    end
  end

  // The gap and the line completion are found a cycle ahead, the gap against the fill point
  // that the same edge leaves behind, so the wide line loads start from flops.
  assign gap_next = seg_pos_i != (placed_valid_q ? placed_next_q : fill_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= 1'b0;
    end else if (placed_take) begin
      gap_q <= seg_valid_i && gap_next;
    end else if (gap_q && (line_empty_q || write_free)) begin
      gap_q <= 1'b0;
    end
  end

  // line assembly
  assign shifted_data  = {128'd0, placed_data_q} << (64 * placed_word_q);
  assign shifted_mask  = {16'd0, placed_mask_q} << (8 * placed_word_q);
  assign overflow_data = (placed_word_q == 2'd3) ? placed_data_q[127:64] : '0;
  assign overflow_mask = (placed_word_q == 2'd3) ? placed_mask_q[15:8] : '0;

  // A line goes only into an empty write register, so placement never waits on the staging
  // grant in the same cycle. Lines complete at most every fourth cycle, so no rate is lost.
  assign write_free    = !write_valid_q;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      merged_data[8*byte_index+:8] = shifted_mask[byte_index] ? shifted_data[8*byte_index+:8] :
                                                              line_data_q[8*byte_index+:8];
    end
    merged_mask = line_mask_q | shifted_mask;
  end

  // A partial line is written only at a record end with nothing behind it, so a line in the
  // middle of a record takes one write. A record that starts past the fill point (after an
  // end-of-burst) first writes out what the line holds and moves wr_pos over the gap.
  always_comb begin
    emit      = 1'b0;
    emit_data = line_data_q;
    emit_mask = line_mask_q;
    emit_line = line_number_q;
    emit_end  = fill_q;
    jump      = 1'b0;
    if (placed_valid_q) begin
      if (gap_q) begin
        if (!line_empty_q) begin
          emit     = write_free;
          emit_end = placed_pos_q;
        end else begin
          jump = 1'b1;
        end
      end else if (completes_q && write_free) begin
        emit      = 1'b1;
        emit_data = merged_data;
        emit_mask = merged_mask;
        emit_line = placed_line_q;
        emit_end  = placed_line_end_q;
      end
    end else if (!line_empty_q && line_rec_end_q && write_free) begin
      emit = 1'b1;
    end
  end

  // The empty flag mirrors line_mask_q == '0 from flops, for the idle flag and the emit
  // decisions. A placed segment holds at least one byte, so a merged mask is never empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_mask_q    <= '0;
      line_empty_q   <= 1'b1;
      line_rec_end_q <= 1'b0;
      fill_q         <= '0;
    end else begin
      if (gap_q) begin
        if (line_empty_q || write_free) begin
          line_mask_q  <= '0;
          line_empty_q <= 1'b1;
          fill_q       <= placed_pos_q;
        end
      end else if (placed_valid_q && placed_take) begin
        line_mask_q    <= completes_q ? {24'd0, overflow_mask} : merged_mask;
        line_empty_q   <= completes_q && (overflow_mask == '0);
        line_rec_end_q <= placed_end_q;
        fill_q         <= placed_next_q;
      end else if (emit) begin
        line_mask_q  <= '0;
        line_empty_q <= 1'b1;
      end
    end
  end

  // Only the low word of the line waits for the write register. The rest of the line takes the
  // merge whenever a segment is placed, because a merge that is not taken is made again with the
  // same bytes, and the bytes left behind by a completed line are outside its mask.
  assign line_load = placed_valid_q && !gap_q;

  always_ff @(posedge clk_i) begin
    if (line_load && placed_take) begin
      line_data_q[63:0] <= completes_q ? overflow_data : merged_data[63:0];
      line_number_q     <= completes_q ? placed_line_q + line_t'(1) : placed_line_q;
    end
    if (line_load) begin
      line_data_q[LineBits-1:64] <= merged_data[LineBits-1:64];
    end
  end

  // staging write and wr_pos
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      wr_pos_q    <= '0;
    end else begin
      if (emit) begin
        write_valid_q <= 1'b1;
      end else if (stg_ready_i) begin
        write_valid_q <= 1'b0;
      end

      if (jump && write_free) begin
        wr_pos_q <= placed_pos_q;
      end else if (write_valid_q && stg_ready_i) begin
        wr_pos_q <= write_end_q;
      end
    end
  end

  // the line is loaded whenever the register is free, so its enable comes straight from a flop
  always_ff @(posedge clk_i) begin
    if (write_free) begin
      write_q.we    <= 1'b1;
      write_q.line  <= 16'(emit_line);
      write_q.wdata <= emit_data;
      write_q.wmask <= emit_mask;
    end
    if (emit) begin
      write_end_q <= emit_end;
    end else if (jump && !write_free) begin
      write_end_q <= placed_pos_q;
    end
  end

  assign stg_valid_o = write_valid_q;
  assign stg_o       = write_q;
  assign wr_pos_o    = wr_pos_q;
  assign idle_o      = !placed_valid_q && line_empty_q && !write_valid_q;

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (LineWidth + OffsetWidth != 16) begin : gen_ring_check
    $error("rfdr_framer_pack expects a 64 KiB staging ring");
  end

  assert property (seg_valid_i |-> seg_count_i >= 1 && seg_count_i <= CountWidth'(WordBytes));
  assert property (gap_q == (placed_valid_q && placed_pos_q != fill_q));
  assert property (placed_valid_q |-> completes_q == shifted_mask[LineBytes-1]);
  assert property (placed_valid_q && !gap_q && line_mask_q != '0 |-> line_number_q == placed_line_q);
  assert property (placed_valid_q && !gap_q |-> (line_mask_q & shifted_mask) == '0);
  assert property (emit |-> emit_mask != '0);
  assert property (line_empty_q == (line_mask_q == '0));
  assert property (gap_q |-> $signed(placed_pos_q - fill_q) > 0);
  assert property ($signed(wr_pos_q - $past(wr_pos_q)) >= 0);
  assert property ($signed(fill_q - wr_pos_q) >= 0);
  assert property (stg_valid_o && !stg_ready_i |=> stg_valid_o && $stable(stg_o));

endmodule
