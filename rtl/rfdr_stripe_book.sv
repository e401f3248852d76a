module rfdr_stripe_book
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg,
    localparam int unsigned LineWidth = $clog2(Cfg.StagingLines)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic     [         15:0] capacity_i,
    input  logic                     restart_i,
    input  pos_t                     restart_pos_i,
    input  lsn_t                     restart_lsn_i,
    input  logic                     drop_i,
    input  logic                     lsn_load_i,
    input  lsn_t                     lsn_load_value_i,
    input  logic                     rpt_valid_i,
    output logic                     rpt_ready_o,
    input  rec_rpt_t                 rpt_i,
    output logic                     seal_valid_o,
    input  logic                     seal_ready_i,
    output logic     [LineWidth-1:0] seal_line_o,
    output pos_t                     seal_end_o,
    output pos_t                     seal_next_o,
    output logic     [         15:0] seal_valid_bytes_o,
    output logic                     seal_eob_o,
    output lsn_t                     seal_first_lsn_o,
    output lsn_t                     seal_last_lsn_o,
    output lsn_t                     seal_end_lsn_o,
    output logic     [         15:0] seal_first_hdr_o,
    output logic     [         23:0] seal_third_high_o,
    output logic     [         23:0] seal_third_low_o,
    output pos_t                     eob_end_o
);

  localparam int unsigned SealDepth = 2;
  localparam logic [1:0] SettleCycles = 2'd3;
  localparam pos_t LineMask = ~pos_t'(LineBytes - 1);
  localparam int unsigned SpanWidth = 18;

  // Halves of the three-lane reciprocal product of the valid count (V * 0x55 and V * 0x56, see the
  // stripe sizing). They are formed here and queued with the stripe, so the sizing registers after
  // the seal queue take them straight from its storage.
  localparam logic [7:0] ThirdHigh = 8'h55;
  localparam logic [7:0] ThirdLow = 8'h56;

  typedef logic [SpanWidth-1:0] span_t;

  typedef struct packed {
    logic [LineWidth-1:0] line;
    pos_t                 stop;
    pos_t                 next;
    logic [15:0]          valid_bytes;
    logic                 eob;
    lsn_t                 first_lsn;
    lsn_t                 last_lsn;
    lsn_t                 end_lsn;
    logic [15:0]          first_hdr;
    logic [23:0]          third_high;
    logic [23:0]          third_low;
  } seal_t;

  // report input
  rec_rpt_t                           rpt;
  logic                               rpt_valid;
  logic                               rpt_take;

  // record under bookkeeping
  logic                               rec_valid_q;
  pos_t                               rec_pos_q;
  pos_t                               rec_end_q;
  pos_t                               rec_aligned;
  lsn_t                               rec_lsn_q;
  logic                               rec_eob_q;
  logic                               rec_pop;
  logic                               rec_stale;
  logic                               stale_ok_q;

  // record against the open stripe, known a cycle ahead of the step
  logic                               known_q;
  span_t                              span_q;
  span_t                              lead_q;
  logic                               past_q;
  logic                               fits_q;
  logic                               stale_q;
  span_t                              load_span;
  span_t                              load_lead;
  span_t                              check_span;
  span_t                              check_lead;
  logic                               load_known;
  logic                               check;

  // open stripe
  pos_t                               start_q;
  pos_t                               stop_q;
  logic     [                    1:0] settle_q;
  logic                               has_bytes_q;
  lsn_t                               first_lsn_q;
  logic     [                   15:0] first_hdr_q;
  lsn_t                               run_end_lsn_q;
  pos_t                               expect_q;
  pos_t                               eob_end_q;

  // step decode
  logic                               hdr_in;
  logic                               past;
  logic                               closes;
  logic                               eob_close;
  logic                               step;
  lsn_t                               first_lsn_merged;
  logic     [                   15:0] first_hdr_merged;
  lsn_t                               end_lsn_merged;
  logic     [                   15:0] eob_bytes;
  logic     [                   23:0] eob_third_high;
  logic     [                   23:0] eob_third_low;
  logic     [                   23:0] full_third_high;
  logic     [                   23:0] full_third_low;
  seal_t                              seal_in;
  seal_t                              seal_out;
  logic                               seal_push;
  logic                               seal_fifo_ready;
  logic     [$clog2(SealDepth+1)-1:0] seal_count;

  rfdr_skid #(
      .data_t(rec_rpt_t)
  ) u_rpt_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rpt_valid_i),
      .ready_o(rpt_ready_o),
      .data_i (rpt_i),
      .valid_o(rpt_valid),
      .ready_i(rpt_take),
      .data_o (rpt)
  );

  assign rpt_take = !rec_valid_q || rec_pop;

  // record extent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (rpt_take) begin
      rec_valid_q <= rpt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rpt_take && rpt_valid) begin
      rec_pos_q <= rpt.pos;
      rec_end_q <= rpt.pos + pos_t'(rpt.size);
      rec_lsn_q <= rpt.lsn;
      rec_eob_q <= rpt.rtype == RecEob;
    end
  end

  // the line after an end-of-burst record
  assign rec_aligned = (rec_end_q + pos_t'(LineBytes - 1)) & LineMask;

  // A record that is stepped starts at most one record length before the stripe start and ends
  // at most one record length past the stripe end, so its offsets from the start fit SpanWidth
  // bits and the compares need not span the whole position.
  assign load_span = span_t'(rpt.pos) + span_t'(rpt.size) - span_t'(start_q);
  assign load_lead = span_t'(rpt.pos) - span_t'(start_q);
  assign check_span = span_t'(rec_end_q) - span_t'(start_q);
  assign check_lead = span_t'(rec_pos_q) - span_t'(start_q);

  // Flags taken with a report hold only if the start and the capacity stay put in that cycle.
  // Otherwise the record is checked again in the cycle after, which costs one cycle per stripe.
  assign load_known = !(step && closes) && !stale_ok_q && (settle_q == '0) && !restart_i;
  assign check = rec_valid_q && !known_q && (settle_q == '0) && !restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
      span_q  <= '0;
      lead_q  <= '0;
      past_q  <= 1'b0;
      fits_q  <= 1'b0;
      stale_q <= 1'b0;
    end else begin
      if (restart_i) begin
        known_q <= 1'b0;
      end else if (rpt_take) begin
        known_q <= load_known;
      end else if (check) begin
        known_q <= 1'b1;
      end else if (step && closes) begin
        known_q <= 1'b0;
      end

      if (rpt_take) begin
        span_q  <= load_span;
        lead_q  <= load_lead;
        past_q  <= load_span > span_t'(capacity_i);
        fits_q  <= load_span == span_t'(capacity_i);
        stale_q <= 1'b0;
      end else if (check) begin
        span_q  <= check_span;
        lead_q  <= check_lead;
        past_q  <= check_span > span_t'(capacity_i);
        fits_q  <= check_span == span_t'(capacity_i);
        stale_q <= stale_ok_q && $signed(rec_pos_q - expect_q) < 0;
      end
    end
  end

  // step decode
  assign hdr_in = !lead_q[SpanWidth-1];
  assign past = past_q;
  assign eob_close = rec_eob_q && !past;
  assign closes = past || eob_close || fits_q;
  assign eob_bytes = span_q[15:0];

  assign first_lsn_merged = has_bytes_q ? first_lsn_q : rec_lsn_q;
  assign first_hdr_merged = (first_hdr_q == NoHeader && hdr_in) ? lead_q[15:0] : first_hdr_q;
  assign end_lsn_merged = past ? run_end_lsn_q : rec_lsn_q;

  // reports of records sequenced before a restart in media fault lie below the restart position
  // and are dropped like the rest of the old generation
  assign rec_stale = known_q && stale_q;

  // A record that runs past the stripe end stays for the next stripe. A restart comes only on a
  // quiesced log, where the last end-of-burst record has left, or in media fault, where drop_i
  // holds the steps, so the restart is left out of the step.
  assign step = rec_valid_q && known_q && !drop_i && !rec_stale && (settle_q == '0) &&
      (!closes || seal_fifo_ready);
  assign rec_pop = (rec_valid_q && (drop_i || rec_stale)) || (step && !past);
  assign seal_push = step && closes;

  // Both valid counts are multiplied and the close picks a product, to keep the close decode out
  // of the multipliers.
  assign eob_third_high = 24'(eob_bytes) * 24'(ThirdHigh);
  assign eob_third_low = 24'(eob_bytes) * 24'(ThirdLow);
  assign full_third_high = 24'(capacity_i) * 24'(ThirdHigh);
  assign full_third_low = 24'(capacity_i) * 24'(ThirdLow);

  always_comb begin
    seal_in.line        = start_q[LineWidth+4:5];
    seal_in.stop        = eob_close ? rec_end_q : stop_q;
    seal_in.next        = eob_close ? rec_aligned : stop_q;
    seal_in.valid_bytes = eob_close ? eob_bytes : capacity_i;
    seal_in.eob         = eob_close;
    seal_in.first_lsn   = first_lsn_merged;
    seal_in.last_lsn    = rec_lsn_q;
    seal_in.end_lsn     = end_lsn_merged;
    seal_in.first_hdr   = first_hdr_merged;
    seal_in.third_high  = eob_close ? eob_third_high : full_third_high;
    seal_in.third_low   = eob_close ? eob_third_low : full_third_low;
  end

  // open stripe, with the stop following the start a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q       <= '0;
      stop_q        <= '0;
      settle_q      <= SettleCycles;
      has_bytes_q   <= 1'b0;
      first_lsn_q   <= '0;
      first_hdr_q   <= NoHeader;
      run_end_lsn_q <= '1;
      expect_q      <= '0;
      stale_ok_q    <= 1'b0;
      eob_end_q     <= '0;
    end else begin
      stop_q <= start_q + pos_t'(capacity_i);

      if (restart_i) begin
        start_q     <= restart_pos_i;
        settle_q    <= SettleCycles;
        has_bytes_q <= 1'b0;
        first_hdr_q <= NoHeader;
      end else if (settle_q != '0) begin
        // the capacity may follow the mode register a cycle or two after a restart
        settle_q <= settle_q - 1'b1;
      end else if (step) begin
        if (closes) begin
          start_q     <= seal_in.next;
          has_bytes_q <= 1'b0;
          first_hdr_q <= NoHeader;
        end else begin
          has_bytes_q <= 1'b1;
          first_lsn_q <= first_lsn_merged;
          first_hdr_q <= first_hdr_merged;
        end
      end

      if (lsn_load_i) begin
        run_end_lsn_q <= lsn_load_value_i;
      end else if (restart_i) begin
        run_end_lsn_q <= restart_lsn_i;
      end else if (step) begin
        run_end_lsn_q <= end_lsn_merged;
      end

      if (restart_i) begin
        expect_q <= restart_pos_i;
      end else if (rec_pop && !rec_stale) begin
        expect_q <= rec_eob_q ? rec_aligned : rec_end_q;
      end

      if (restart_i) begin
        stale_ok_q <= drop_i;
      end else if (step) begin
        stale_ok_q <= 1'b0;
      end

      if (rec_pop && !rec_stale && rec_eob_q) begin
        eob_end_q <= rec_end_q;
      end
    end
  end

  // sealed stripes
  rfdr_fifo #(
      .data_t(seal_t),
      .Depth (SealDepth)
  ) u_seal_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(drop_i || restart_i),
      .valid_i(seal_push),
      .ready_o(seal_fifo_ready),
      .data_i (seal_in),
      .valid_o(seal_valid_o),
      .ready_i(seal_ready_i),
      .data_o (seal_out),
      .count_o(seal_count)
  );

  assign seal_line_o        = seal_out.line;
  assign seal_end_o         = seal_out.stop;
  assign seal_next_o        = seal_out.next;
  assign seal_valid_bytes_o = seal_out.valid_bytes;
  assign seal_eob_o         = seal_out.eob;
  assign seal_first_lsn_o   = seal_out.first_lsn;
  assign seal_last_lsn_o    = seal_out.last_lsn;
  assign seal_end_lsn_o     = seal_out.end_lsn;
  assign seal_first_hdr_o   = seal_out.first_hdr;
  assign seal_third_high_o  = seal_out.third_high;
  assign seal_third_low_o   = seal_out.third_low;
  assign eob_end_o          = eob_end_q;

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // records arrive packed, and the one after an end-of-burst starts on the next line
  assert property (rec_valid_q && known_q && !drop_i && !rec_stale |-> rec_pos_q == expect_q);
  assert property (step |-> !hdr_in || lead_q < span_t'(capacity_i));
  assert property (start_q[4:0] == '0);
  assert property (seal_push |-> seal_in.valid_bytes != '0 && seal_in.valid_bytes <= capacity_i);
  assert property (seal_push |-> seal_fifo_ready);
  assert property (seal_push |-> seal_in.third_high == 24'(seal_in.valid_bytes) * 24'(ThirdHigh) &&
                   seal_in.third_low == 24'(seal_in.valid_bytes) * 24'(ThirdLow));
  assert property (seal_count <= 2'(SealDepth));
  assert property (step |-> stop_q == start_q + pos_t'(capacity_i));
  assert property (restart_i |-> !step);

  // the narrow flags agree with the whole positions
  assert property (step |-> past_q == ($signed(rec_end_q - stop_q) > 0));
  assert property (step |-> fits_q == (rec_end_q == stop_q));
  assert property (step |-> hdr_in == ($signed(rec_pos_q - start_q) >= 0));
  assert property (step |-> span_q == span_t'(rec_end_q - start_q) && lead_q == span_t'(
      rec_pos_q - start_q
  ));
  assert property (rec_valid_q && known_q |-> stale_q == (stale_ok_q && $signed(
      rec_pos_q - expect_q
  ) < 0));

endmodule
