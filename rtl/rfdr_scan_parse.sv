module rfdr_scan_parse
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    // every unit takes the configuration, this one has no size in it
    /* verilator lint_off UNUSEDPARAM */
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  addr_t       dest_i,
    input  logic        abandon_i,
    input  logic        listed_since_i,
    output logic        recovered_o,
    input  logic        word_valid_i,
    output logic        word_ready_o,
    input  scan_word_t  word_i,
    output logic        wr_cmd_valid_o,
    input  logic        wr_cmd_ready_i,
    output wr_cmd_t     wr_cmd_o,
    output logic        wr_beat_valid_o,
    input  logic        wr_beat_ready_i,
    output wr_beat_t    wr_beat_o,
    output logic        gap_valid_o,
    input  logic        gap_ready_i,
    output scan_gap_t   gap_o,
    output scan_stats_t stats_o,
    output logic        faulted_o,
    output logic        blocked_o,
    output logic        idle_o
);

  typedef enum logic [2:0] {
    PsStop,
    PsSkip,
    PsHdr,
    PsPay,
    PsCrc,
    PsFlush
  } state_e;

  typedef enum logic [1:0] {
    GapHeader,
    GapDropped,
    GapCrc
  } gap_kind_e;

  state_e                  state_q;
  logic        [15:0][7:0] buf_q;
  logic        [ 4:0]      cnt_q;

  // current record
  logic        [ 3:0]      rec_type_q;
  logic                    rec_replay_q;
  logic        [15:0]      rec_len_q;
  lsn_t                    rec_base_q;
  logic        [16:0]      rec_size_q;
  logic        [15:0]      rem_q;
  logic                    first_chunk_q;
  logic        [13:0]      beats_left_q;
  logic                    crc_wait_q;
  logic                    crc_ready_q;
  logic                    crc_fresh_q;
  logic                    crc_match_q;
  logic        [15:0]      skip_q;

  // lsn order and results
  lsn_t                    next_lsn_q;
  lsn_t                    field_q;
  logic                    field_valid_q;
  lsn_t                    last_plus1_q;
  logic                    rec_bad_q;
  logic                    rec_jump_q;
  logic                    jump_q;
  lsn_t                    jump_first_q;
  block_t                  jump_block_q;
  page_t                   jump_page_q;
  logic                    faulted_q;
  scan_stats_t             stats_q;
  addr_t                   dest_q;
  logic        [31:0]      dest_off_q;
  lsn_t        [ 1:0]      info_next_q;
  block_t      [ 1:0]      info_block_q;
  page_t       [ 1:0]      info_page_q;
  logic        [ 4:0]      split_q;
  logic                    info_sel;

  // outputs before their skid buffers
  logic                    cmd_valid;
  logic                    cmd_ready;
  wr_cmd_t                 cmd;
  logic                    beat_valid;
  logic                    beat_ready;
  wr_beat_t                beat;
  scan_gap_t               gap;
  logic                    stage_valid_q;
  gap_kind_e               stage_kind_q;
  lsn_t                    stage_first_q;
  lsn_t                    stage_lsn_q;
  lsn_t                    gap_first;
  block_t                  stage_block_q;
  page_t                   stage_page_q;
  logic                    stage_load;
  gap_kind_e               stage_kind;
  logic                    stage_move;
  logic                    stage_free;

  // crc
  logic                    crc_init;
  logic                    crc_valid;
  logic        [ 3:0]      crc_nbytes;
  logic                    crc_match;
  logic                    crc_settled;

  // step decision
  logic                    hdr_short_q;
  logic                    pay_short_q;
  logic                    crc_short_q;
  logic                    skip_short_q;
  logic                    drop;
  logic        [ 4:0]      cnt_d;
  logic        [ 7:0]      pay_above_d;
  logic                    starved;
  logic                    room;
  logic        [ 3:0]      step_bytes;
  logic                    hdr_step;
  logic                    pay_step;
  logic                    crc_step;
  logic                    skip_step;
  logic                    step;
  logic                    fire;
  logic                    restart_take;
  logic                    normal_take;
  logic                    flush_beat;
  logic        [63:0]      head_bytes;
  logic        [63:0]      chunk;
  logic        [ 3:0]      pay_bytes_q;
  logic        [ 3:0]      pay_bytes_d;
  logic        [ 7:0]      pay_above_q;
  logic        [ 4:0]      cnt_step;
  logic        [ 4:0]      cnt_after;
  logic        [15:0][7:0] buf_after;
  logic        [15:0][7:0] word_in;
  logic        [15:0][7:0] word_at_step;
  logic        [15:0][7:0] word_at_hold;
  logic        [ 4:0]      split_step;

  // header decode
  // a corrected header and a clean one are treated alike
  /* verilator lint_off UNUSEDSIGNAL */
  secded_dec_t             hdr_dec;
  secded_dec_t             hdr_dec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ 7:0]      hdr_syndrome;
  logic        [ 7:0]      hdr_check_q;
  logic                    hdr_fresh_q;

  logic        [ 3:0]      hdr_type;
  logic        [15:0]      hdr_len;
  lsn_t                    hdr_lsn;
  logic                    hdr_host;
  logic        [16:0]      hdr_size;
  logic        [31:0]      crc_stored;
  addr_t                   cmd_addr_q;

  // header checks, one cycle ahead of the header step
  logic        [ 3:0]      next_type;
  logic        [15:0]      next_len;
  lsn_t                    next_lsn;
  logic                    next_host;
  logic                    next_len_ok;
  logic                    next_in_order;
  logic                    next_bad;
  logic                    next_replay;
  logic                    hdr_bad_q;
  logic                    hdr_replay_ok_q;
  logic                    hdr_replay_go_q;

  // window on the next eight stream bytes
  assign head_bytes = buf_q[7:0];
  assign hdr_dec = secded_decode(head_bytes);
  assign hdr_syndrome = secded_check(head_bytes[55:0]) ^ head_bytes[63:56];

  // The header is decoded a cycle ahead, so the header step waits until the window has held still
  // for a cycle. The corrected check byte is the one read, unless a check bit itself flipped.
  always_ff @(posedge clk_i) begin
    hdr_dec_q   <= hdr_dec;
    hdr_check_q <= head_bytes[63:56] ^ (($countones(hdr_syndrome) == 1) ? hdr_syndrome : 8'h00);
  end

  assign hdr_type = hdr_dec_q.data[3:0];
  assign hdr_len = hdr_dec_q.data[23:8];
  assign hdr_lsn = hdr_dec_q.data[55:24];
  assign hdr_host = (hdr_type <= 4'hB);
  assign hdr_size = ({1'b0, hdr_len} + 17'd15) & 17'h1FFF8;

  assign next_type = hdr_dec.data[3:0];
  assign next_len = hdr_dec.data[23:8];
  assign next_lsn = hdr_dec.data[55:24];
  assign next_host = (next_type <= 4'hB);
  assign next_in_order = next_host ? (next_lsn == next_lsn_q) : (next_lsn == field_q);

  always_comb begin
    case (next_type)
      RecCommit, RecEob: next_len_ok = (next_len == '0);
      RecAbort: next_len_ok = (next_len == 16'd4);
      RecReserved: next_len_ok = 1'b0;
      default: next_len_ok = 1'b1;
    endcase
  end

  // A bad lsn, type or length is reported where the record ends, as a bad crc would be. The
  // lsn order is taken from registers that only a step, a restart or a start can change, and
  // each of these holds the header step off for a cycle.
  assign next_bad = !next_len_ok || !(!field_valid_q || jump_q || next_in_order);
  assign next_replay = (next_host || (next_type == RecAbort)) && !next_bad;

  always_ff @(posedge clk_i) begin
    hdr_bad_q       <= next_bad;
    hdr_replay_ok_q <= next_replay;
    hdr_replay_go_q <= next_replay && !hdr_dec.uncorrectable;
  end

  // gap entries go out one cycle after the record step that found them
  assign stage_move = stage_valid_q && (!gap_valid_o || gap_ready_i);
  assign stage_free = !stage_valid_q;

  // the first missing lsn follows the last replayed record while nothing was listed since it,
  // else the last lsn field of the stripe being parsed
  assign gap_first = (stats_q.last_valid && !listed_since_i) ? last_plus1_q : info_next_q[info_sel];

  always_comb begin
    gap       = '0;
    gap.block = stage_block_q;
    gap.page  = stage_page_q;
    gap.first = stage_first_q;
    gap.last  = stage_first_q;
    gap.cause = CauseCorruptRecord;
    case (stage_kind_q)
      GapCrc:  gap.last = stage_lsn_q;
      GapDropped: begin
        gap.last   = stage_lsn_q - 1'b1;
        gap.closed = 1'b1;
        gap.cause  = CauseFaultDrop;
      end
      default: ;
    endcase
  end

  // stream bytes below the split came in with the older of the two stripes
  always_comb begin
    info_sel = 1'b1;
    if (state_q == PsHdr) info_sel = (split_q <= 5'd7);
    if (state_q == PsCrc) info_sel = (split_q <= 5'd3);
  end

  assign crc_stored = buf_q[3:0];

  always_comb begin
    case (state_q)
      PsHdr:   starved = hdr_short_q;
      PsPay:   starved = pay_short_q;
      PsCrc:   starved = crc_short_q;
      PsSkip:  starved = skip_short_q;
      default: starved = 1'b0;
    endcase
  end

  assign hdr_step = (state_q == PsHdr) && !hdr_short_q && cmd_ready && beat_ready && stage_free &&
      hdr_fresh_q;
  assign pay_step = (state_q == PsPay) && !pay_short_q && (!rec_replay_q || beat_ready);
  assign crc_step = (state_q == PsCrc) && !crc_short_q && (crc_ready_q || crc_wait_q) &&
      crc_settled && stage_free && crc_fresh_q;
  assign skip_step = (state_q == PsSkip) && !skip_short_q;
  assign step = hdr_step || pay_step || crc_step || skip_step;

  // The abandon is applied to the valids alone. The byte window, the record state and the step
  // sizes take the step without it, because the abandon clears or overrides all of them.
  assign fire = step && !abandon_i;

  always_comb begin
    step_bytes = '0;
    case (state_q)
      PsHdr:   step_bytes = 4'd8;
      PsPay:   step_bytes = pay_bytes_q;
      PsCrc:   step_bytes = 4'd4;
      PsSkip: begin
        step_bytes = (cnt_q > 5'd8) ? 4'd8 : cnt_q[3:0];
        if (skip_q < 16'(step_bytes)) step_bytes = skip_q[3:0];
      end
      default: step_bytes = '0;
    endcase
  end

  // Room for a word once the step has taken its bytes, worked out per step from registers so
  // that no byte count subtraction lies before the word ready.
  always_comb begin
    case (state_q)
      PsPay:   room = (cnt_q <= 5'd8) || pay_above_q[cnt_q[2:0]-3'd1];
      PsCrc:   room = (cnt_q <= 5'd12);
      PsSkip:  room = (cnt_q <= 5'd8) || (skip_q >= 16'(cnt_q - 5'd8));
      default: room = 1'b1;
    endcase
  end

  // a restart waits until the old stream can make no more progress
  assign restart_take = word_valid_i && word_i.restart && !abandon_i && (beats_left_q == '0) &&
      ((state_q == PsStop) || (starved && !crc_wait_q));
  assign normal_take = word_valid_i && !word_i.restart && !abandon_i &&
      ((state_q == PsStop) || ((state_q != PsFlush) && ((cnt_q <= 5'd8) ||
      (step && room))));
  assign word_ready_o = restart_take || normal_take;
  assign flush_beat = (state_q == PsFlush) && beat_ready;

  always_comb begin
    word_in = '0;
    for (int i = 0; i < 8; i++) begin
      if (4'(i) < word_i.nbytes) word_in[i] = word_i.data[8*i+:8];
    end
  end

  // both shifts are formed ahead of the step decision, which then only selects
  assign cnt_step     = cnt_q - {1'b0, step_bytes};
  assign cnt_after    = step ? cnt_step : cnt_q;
  assign buf_after    = step ? (buf_q >> (8 * step_bytes)) : buf_q;
  assign word_at_step = word_in << (8 * cnt_step);
  assign word_at_hold = word_in << (8 * cnt_q);
  assign split_step   = (split_q > 5'(step_bytes)) ? split_q - 5'(step_bytes) : '0;

  always_comb begin
    chunk = '0;
    for (int i = 0; i < 8; i++) begin
      if (pay_above_q[i]) chunk[8*i+:8] = buf_q[i];
    end
  end

  assign crc_valid  = (state_q == PsPay) && !pay_short_q && (!rec_replay_q || beat_ready);
  assign crc_init   = crc_valid && first_chunk_q;
  assign crc_nbytes = pay_bytes_q;

  // Replay data follows the state alone, and the step decision drives only the valids, because
  // the skid buffers take data only with a valid.
  always_comb begin
    cmd.addr  = cmd_addr_q;
    cmd.bytes = hdr_size;
    beat      = '0;
    case (state_q)
      PsHdr: begin
        beat.data = {hdr_check_q, hdr_dec_q.data};
        beat.last = (hdr_len == '0);
      end
      PsPay: begin
        beat.data = chunk;
        beat.last = (rem_q <= 16'd8);
      end
      default: beat.last = (beats_left_q == 14'd1);
    endcase
    stage_kind = GapHeader;
    if (state_q == PsCrc) stage_kind = (!crc_match_q || rec_bad_q) ? GapCrc : GapDropped;
  end

  assign cmd_valid = hdr_step && !abandon_i && hdr_replay_go_q;
  assign beat_valid = cmd_valid || (pay_step && !abandon_i && rec_replay_q) || flush_beat;
  assign stage_load = !abandon_i && ((hdr_step && hdr_dec_q.uncorrectable) ||
      (crc_step && (!crc_match_q || rec_bad_q)) ||
      (crc_step && rec_jump_q && (rec_base_q != jump_first_q)));

  rfdr_skid #(
      .data_t(wr_cmd_t)
  ) u_cmd_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cmd_valid),
      .ready_o(cmd_ready),
      .data_i (cmd),
      .valid_o(wr_cmd_valid_o),
      .ready_i(wr_cmd_ready_i),
      .data_o (wr_cmd_o)
  );

  rfdr_skid #(
      .data_t(wr_beat_t)
  ) u_beat_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat_valid),
      .ready_o(beat_ready),
      .data_i (beat),
      .valid_o(wr_beat_valid_o),
      .ready_i(wr_beat_ready_i),
      .data_o (wr_beat_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_valid_o   <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= stage_load || (stage_valid_q && !stage_move);
      if (stage_move) begin
        gap_valid_o <= 1'b1;
      end else if (gap_ready_i) begin
        gap_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_move) begin
      gap_o <= gap;
    end
    if (stage_load) begin
      stage_kind_q  <= stage_kind;
      stage_first_q <= (stage_kind == GapDropped) ? jump_first_q : gap_first;
      stage_lsn_q   <= rec_base_q;
      stage_block_q <= (stage_kind == GapDropped) ? jump_block_q : info_block_q[info_sel];
      stage_page_q  <= (stage_kind == GapDropped) ? jump_page_q : info_page_q[info_sel];
    end
  end

  // aligner and record state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PsStop;
      buf_q         <= '0;
      cnt_q         <= '0;
      rec_type_q    <= '0;
      rec_replay_q  <= 1'b0;
      rec_len_q     <= '0;
      rec_base_q    <= '0;
      rec_bad_q     <= 1'b0;
      rec_jump_q    <= 1'b0;
      next_lsn_q    <= 32'd1;
      field_q       <= '0;
      field_valid_q <= 1'b0;
      last_plus1_q  <= 32'd1;
      info_next_q   <= '0;
      recovered_o   <= 1'b0;
      jump_first_q  <= '0;
      jump_block_q  <= '0;
      jump_page_q   <= '0;
      split_q       <= '0;
      rec_size_q    <= '0;
      rem_q         <= '0;
      first_chunk_q <= 1'b0;
      beats_left_q  <= '0;
      crc_wait_q    <= 1'b0;
      crc_ready_q   <= 1'b0;
      skip_q        <= '0;
      jump_q        <= 1'b0;
      faulted_q     <= 1'b0;
      stats_q       <= '0;
      dest_q        <= '0;
      dest_off_q    <= '0;
      info_block_q  <= '0;
      info_page_q   <= '0;
    end else begin
      crc_wait_q  <= 1'b0;
      recovered_o <= 1'b0;
      if (crc_wait_q) begin
        crc_ready_q <= 1'b1;
      end

      // bytes in and out
      cnt_q <= cnt_d;
      if (restart_take) begin
        buf_q <= word_in;
      end else if (normal_take && (state_q != PsStop)) begin
        buf_q <= buf_after | (step ? word_at_step : word_at_hold);
      end else begin
        buf_q <= buf_after;
      end
      // stripe info with its first word
      if ((restart_take || normal_take) && word_i.first) begin
        info_block_q <= {word_i.block, info_block_q[1]};
        info_next_q  <= {word_i.last_lsn + 1'b1, info_next_q[1]};
        info_page_q  <= {word_i.page, info_page_q[1]};
        split_q      <= restart_take ? '0 : cnt_after;
      end else begin
        split_q <= fire ? split_step : split_q;
      end

      // record steps
      if (start_i) begin
        state_q       <= PsStop;
        buf_q         <= '0;
        beats_left_q  <= '0;
        jump_q        <= 1'b0;
        faulted_q     <= 1'b0;
        stats_q       <= '0;
        next_lsn_q    <= 32'd1;
        field_valid_q <= 1'b0;
        last_plus1_q  <= 32'd1;
        dest_q        <= dest_i;
        dest_off_q    <= '0;
      end else if (abandon_i) begin
        state_q    <= (beats_left_q != '0) ? PsFlush : PsStop;
        buf_q      <= '0;
        dest_off_q <= stats_q.bytes;
      end else if (restart_take) begin
        state_q      <= (word_i.skip == '0) ? PsHdr : PsSkip;
        skip_q       <= word_i.skip;
        jump_q       <= word_i.gen;
        jump_first_q <= word_i.prev_last + 1'b1;
        jump_block_q <= word_i.block;
        jump_page_q  <= word_i.page;
        faulted_q    <= 1'b0;
        crc_ready_q  <= 1'b0;
        dest_off_q   <= stats_q.bytes;
      end else if (word_valid_i && word_i.restart && starved && (beats_left_q != '0)) begin
        state_q <= PsFlush;
      end else if (step) begin
        case (state_q)
          PsSkip: begin
            skip_q <= skip_q - 16'(step_bytes);
            if (skip_q == 16'(step_bytes)) state_q <= PsHdr;
          end
          PsHdr: begin
            if (hdr_dec_q.uncorrectable) begin
              state_q   <= PsStop;
              faulted_q <= 1'b1;
              buf_q     <= '0;
            end else begin
              state_q       <= (hdr_len == '0) ? PsCrc : PsPay;
              rec_type_q    <= hdr_type;
              rec_replay_q  <= hdr_replay_ok_q;
              rec_bad_q     <= hdr_bad_q;
              rec_jump_q    <= jump_q && hdr_host;
              rec_len_q     <= hdr_len;
              rec_base_q    <= hdr_lsn;
              rec_size_q    <= hdr_size;
              rem_q         <= hdr_len;
              first_chunk_q <= 1'b1;
              crc_ready_q   <= (hdr_len == '0);
              if (hdr_host) jump_q <= 1'b0;
              if (hdr_replay_ok_q) begin
                dest_off_q   <= dest_off_q + 32'd8;
                beats_left_q <= 14'(hdr_len[15:3]) + 14'(hdr_len[2:0] != '0);
              end
            end
          end
          PsPay: begin
            first_chunk_q <= 1'b0;
            rem_q         <= rem_q - 16'(pay_bytes_q);
            if (rec_replay_q) begin
              beats_left_q <= beats_left_q - 1'b1;
              dest_off_q   <= dest_off_q + 32'd8;
            end
            if (rem_q <= 16'd8) begin
              state_q     <= PsCrc;
              crc_wait_q  <= 1'b1;
              crc_ready_q <= 1'b0;
            end
          end
          PsCrc: begin
            crc_ready_q <= 1'b0;
            if (crc_match_q && !rec_bad_q) begin
              state_q       <= PsHdr;
              field_q       <= rec_base_q;
              field_valid_q <= 1'b1;
              next_lsn_q    <= rec_base_q + 1'b1;
              recovered_o   <= 1'b1;
              if (rec_replay_q) begin
                stats_q.last       <= rec_base_q;
                stats_q.last_valid <= 1'b1;
                last_plus1_q       <= rec_base_q + 1'b1;
              end
              if (rec_replay_q) begin
                stats_q.records <= stats_q.records + 1'b1;
                stats_q.bytes   <= stats_q.bytes + 32'(rec_size_q);
              end
              if (rec_type_q == RecCommit) begin
                stats_q.tail       <= rec_base_q;
                stats_q.tail_valid <= 1'b1;
              end
            end else begin
              state_q    <= PsStop;
              faulted_q  <= 1'b1;
              buf_q      <= '0;
              dest_off_q <= stats_q.bytes;
            end
          end
          default: ;
        endcase
      end else if (flush_beat) begin
        beats_left_q <= beats_left_q - 1'b1;
        if (beats_left_q == 14'd1) state_q <= PsStop;
      end
    end
  end

  // The byte count is formed ahead of its register, so that each step's shortage is registered
  // with it and the step decision starts from flops. A start, an abandon or a record fault empties
  // the window.
  assign drop = start_i || abandon_i || (hdr_step && hdr_dec_q.uncorrectable) ||
      (crc_step && (!crc_match_q || rec_bad_q));

  always_comb begin
    if (drop) cnt_d = '0;
    else if (restart_take) cnt_d = {1'b0, word_i.nbytes};
    else if (normal_take && (state_q != PsStop)) cnt_d = cnt_after + {1'b0, word_i.nbytes};
    else cnt_d = cnt_after;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_short_q  <= 1'b1;
      pay_short_q  <= 1'b0;
      crc_short_q  <= 1'b1;
      skip_short_q <= 1'b1;
    end else begin
      hdr_short_q  <= (cnt_d < 5'd8);
      pay_short_q  <= (cnt_d < 5'd8) && pay_above_d[cnt_d[2:0]];
      crc_short_q  <= (cnt_d < 5'd4);
      skip_short_q <= (cnt_d == '0);
    end
  end

  // The payload step size is registered with the remaining length, which changes only in the
  // header and payload steps, to keep the length compare off the step decision. Every payload
  // step but the last takes eight bytes, so the next size comes from the remaining length alone.
  // The size is also kept as a thermometer, which gives the byte mask and the starved compare
  // without an adder.
  always_comb begin
    if (hdr_step) pay_bytes_d = (hdr_len < 16'd8) ? hdr_len[3:0] : 4'd8;
    else pay_bytes_d = (rem_q < 16'd16) ? {1'b0, rem_q[2:0]} : 4'd8;
  end

  always_comb begin
    pay_above_d = pay_above_q;
    if (hdr_step || pay_step) begin
      for (int k = 0; k < 8; k++) begin
        pay_above_d[k] = (pay_bytes_d > 4'(k));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_bytes_q <= '0;
      pay_above_q <= '0;
    end else begin
      if (hdr_step || pay_step) pay_bytes_q <= pay_bytes_d;
      pay_above_q <= pay_above_d;
    end
  end

  // the replay address is registered with the header decode and holds while the window does
  always_ff @(posedge clk_i) begin
    cmd_addr_q <= dest_q + dest_off_q;
  end

  // The crc compare is registered, and the crc step waits until the window's first four bytes
  // have held still for a cycle. The crc holds from the last payload step on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_fresh_q <= 1'b0;
      crc_match_q <= 1'b0;
    end else begin
      crc_fresh_q <= !step && !restart_take && !(normal_take && (cnt_q < 5'd4)) && !start_i &&
          !abandon_i;
      crc_match_q <= (rec_len_q == '0) ? (crc_stored == '0) : crc_match;
    end
  end

  // the window's first eight bytes hold when nothing is consumed and no word lands in them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_fresh_q <= 1'b0;
    end else begin
      hdr_fresh_q <= !step && !restart_take && !(normal_take && (cnt_q < 5'd8)) && !start_i &&
          !abandon_i;
    end
  end

  // The crc steps run without the abandon, because an abandoned record is dropped and the next one
  // starts the crc again. The crc takes the masked chunk, because it runs every step at eight bytes
  // and needs zeros past the count.
  rfdr_scan_crc u_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .init_i  (crc_init),
      .valid_i (crc_valid),
      .data_i  (chunk),
      .nbytes_i(crc_nbytes),
      .stored_i(crc_stored),
      .match_o  (crc_match),
      .settled_o(crc_settled)
  );

  // The blocked flag is registered. The controller takes it as drained only after three cycles
  // in a row with the de-striper idle, and with no word coming in the parser stays blocked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_o <= 1'b0;
    end else begin
      blocked_o <= !word_valid_i && ((state_q == PsStop) || (starved && !crc_wait_q)) &&
          !stage_valid_q && !gap_valid_o;
    end
  end

  assign stats_o = stats_q;
  assign faulted_o = faulted_q;
  assign idle_o = (state_q == PsStop) && !wr_cmd_valid_o && !wr_beat_valid_o && !gap_valid_o &&
      !stage_valid_q &&
      cmd_ready && beat_ready;

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (1'b1 ##1 (cnt_q <= 5'd16));
  assert property (1'b1 ##1 (step) |-> room == (cnt_step <= 5'd8));
  assert property (1'b1 ##1 (hdr_short_q == (cnt_q < 5'd8)));
  assert property (1'b1 ##1 (pay_short_q == ({1'b0, pay_bytes_q} > cnt_q)));
  assert property (1'b1 ##1 (crc_short_q == (cnt_q < 5'd4)));
  assert property (1'b1 ##1 (skip_short_q == (cnt_q == '0)));
  assert property (gap_valid_o && !gap_ready_i |=> gap_valid_o && $stable(gap_o));
  assert property (1'b1 ##1 (cmd_valid) |-> cmd_ready);
  assert property (1'b1 ##1 (beat_valid) |-> beat_ready);
  assert property (1'b1 ##1 (stage_load) |-> stage_free);
  assert property (1'b1 ##1 ((state_q == PsFlush)) |-> beats_left_q != '0);
  assert property (1'b1 ##1 (abandon_i && !start_i) |=> state_q inside {PsStop, PsFlush});
  assert property ((state_q == PsPay) |-> pay_bytes_q == ((rem_q < 16'd8) ? rem_q[3:0] : 4'd8));
  for (genvar k = 0; k < 8; k++) begin : g_pay_checks
    assert property (1'b1 ##1 (pay_above_q[k] == (pay_bytes_q > 4'(k))));
  end
  assert property (fire && (state_q == PsHdr) |-> hdr_dec_q == hdr_dec);
  assert property (fire && (state_q == PsHdr) |-> hdr_bad_q == next_bad);
  assert property (fire && (state_q == PsHdr) |-> hdr_replay_go_q == (hdr_replay_ok_q &&
                   !hdr_dec_q.uncorrectable));
  assert property (fire && (state_q == PsHdr) |-> cmd_addr_q == dest_q + dest_off_q);
  assert property (fire && (state_q == PsCrc) |-> crc_match_q == ((rec_len_q == '0) ?
                   (crc_stored == '0) : crc_match));
  assert property (!abandon_i |-> crc_valid == (fire && (state_q == PsPay)));
  assert property (fire && (state_q == PsHdr) && !hdr_dec.uncorrectable |->
                   hdr_check_q == secded_check(
      hdr_dec.data
  ));

endmodule
