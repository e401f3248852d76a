module rfdr_framer
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       rec_valid_i,
    output logic       rec_ready_o,
    input  rec_cmd_t   rec_i,
    input  logic       pay_valid_i,
    output logic       pay_ready_o,
    input  rd_beat_t   pay_i,
    input  pos_t       admit_pos_i,
    output logic       stg_valid_o,
    input  logic       stg_ready_i,
    output stg_req_t   stg_o,
    output logic       rpt_valid_o,
    input  logic       rpt_ready_i,
    output rec_rpt_t   rpt_o,
    output pos_t       wr_pos_o,
    output pos_t       staged_pos_o,
    output logic       cpl_valid_o,
    input  logic       cpl_ready_i,
    output cpl_req_t   cpl_o,
    output logic       abort_valid_o,
    input  logic       abort_ready_i,
    output abort_req_t abort_o,
    output logic       idle_o
);

  localparam int unsigned RecordDepth = 2;
  localparam int unsigned ReportDepth = 4;
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned CountWidth = $clog2(WordBytes + 1);
  localparam int unsigned SizeWidth = 17;

  localparam int unsigned HighWidth = $bits(pos_t) - SizeWidth;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SizeWidth:0] low_t;
  typedef logic [HighWidth-1:0] high_t;

  typedef enum logic [1:0] {
    PhaseHeader,
    PhaseWords,
    PhaseCrc
  } phase_e;

  // record as queued for the segment mux
  typedef struct packed {
    rec_cmd_t             cmd;
    pos_t                 hdr_end;
    logic [SizeWidth-1:0] size;
    logic                 host;
    logic                 marker;
    logic                 has_words;
  } rec_entry_t;

  // a record end as queued, the low bits summed with their carry
  typedef struct packed {
    rec_entry_t entry;
    low_t       hdr_low;
    low_t       tail_low;
  } queued_t;

  typedef struct packed {
    rec_rpt_t rpt;
    pos_t     hdr_end;
  } rpt_entry_t;

  typedef struct packed {
    logic [63:0] data;
    count_t      count;
    pos_t        pos;
    logic        rec_end;
  } segment_t;

  typedef struct packed {
    pos_t        tail_end;
    lsn_t        lsn;
    logic [15:0] tag;
    logic [3:0]  stream;
    logic        host;
    logic        err;
  } retire_entry_t;

  // record queue
  rec_entry_t           rec_entry;
  queued_t              queued;
  queued_t              rec_queue_out;
  high_t                pos_high;
  pos_t                 tail_end;
  logic                 rec_queue_ready;
  logic                 rec_queue_valid;
  logic                 rec_queue_pop;
  rec_entry_t           rec_queue_head;

  // payload words
  logic                 words_ready;
  logic                 word_valid;
  logic                 word_take;
  logic          [63:0] word_data;
  count_t               word_count;
  logic                 word_last;
  logic                 word_err;
  logic          [31:0] crc_value;
  logic                 words_idle;

  // next record
  pos_t                 admit_pos_q;
  logic                 next_valid_q;
  rec_entry_t           next_entry_q;
  logic          [63:0] next_header_q;
  pos_t                 next_tail_end_q;
  logic                 next_hdr_ok_q;
  logic                 next_tail_ok_q;
  logic                 next_load;
  logic          [55:0] hdr_fields;

  // segment mux
  logic                 current_valid_q;
  phase_e               current_phase_q;
  rec_entry_t           current_entry_q;
  logic          [63:0] current_header_q;
  pos_t                 current_tail_end_q;
  pos_t                 current_pos_q;
  logic                 current_hdr_ok_q;
  logic                 current_tail_ok_q;
  logic          [31:0] crc_hold_q;
  logic                 current_err_q;
  logic                 current_load;
  logic                 emit_crc;
  logic                 emit_header;
  logic                 emit_word;
  logic                 hdr_admitted;
  logic                 tail_admitted;

  // segment buffer
  logic                 seg_take;
  logic                 seg_load;
  segment_t             seg_d;
  logic                 seg_valid;
  logic                 seg_ready;
  segment_t             seg;

  // reports and retirement
  logic                 rpt_queue_ready;
  logic                 rpt_queue_valid;
  logic                 rpt_queue_pop;
  logic                 rpt_written_q;
  rpt_entry_t           rpt_queue_head;
  rpt_entry_t           rpt_entry;
  logic                 rpt_valid_q;
  rec_rpt_t             rpt_q;
  logic                 retire_queue_ready;
  logic                 retire_queue_valid;
  logic                 retire_queue_pop;
  retire_entry_t        retire_queue_head;
  retire_entry_t        retire_entry;
  logic                 retire_written_q;
  logic                 cpl_valid_q;
  cpl_req_t             cpl_q;
  pos_t                 cpl_end_q;
  logic                 abort_valid_q;
  abort_req_t           abort_q;
  pos_t                 staged_pos_q;
  logic                 idle_q;

  // packer
  pos_t                 wr_pos;
  logic                 pack_idle;

  // queue occupancy is not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // record intake
  // The record ends are summed in two parts, the low bits here and their carry at the queue head.
  always_comb begin
    rec_entry = '0;
    rec_entry.cmd = rec_i;
    rec_entry.size = SizeWidth'(rec_i.len) + SizeWidth'(RecOverhead);
    rec_entry.host = rec_i.rtype < RecCommit;
    rec_entry.marker = rec_i.rtype == RecAbort;
    rec_entry.has_words = (rec_entry.host && rec_i.len != '0) || rec_entry.marker;
    queued.entry = rec_entry;
    queued.hdr_low = low_t'(rec_i.pos[SizeWidth-1:0]) + low_t'(HeaderBytes);
    queued.tail_low = low_t'(rec_i.pos[SizeWidth-1:0]) + low_t'(rec_i.len) + low_t'(RecOverhead);
  end

  assign pos_high = rec_queue_out.entry.cmd.pos[$bits(pos_t)-1:SizeWidth];

  always_comb begin
    rec_queue_head = rec_queue_out.entry;
    rec_queue_head.hdr_end = {
      pos_high + high_t'(rec_queue_out.hdr_low[SizeWidth]), rec_queue_out.hdr_low[SizeWidth-1:0]
    };
    tail_end = {
      pos_high + high_t'(rec_queue_out.tail_low[SizeWidth]), rec_queue_out.tail_low[SizeWidth-1:0]
    };
  end

  assign rec_ready_o = rec_queue_ready && words_ready;

  rfdr_fifo #(
      .data_t(queued_t),
      .Depth (RecordDepth)
  ) u_rec_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(rec_valid_i && words_ready),
      .ready_o(rec_queue_ready),
      .data_i (queued),
      .valid_o(rec_queue_valid),
      .ready_i(rec_queue_pop),
      .data_o (rec_queue_out),
      .count_o()
  );

  // payload words and their crc
  rfdr_framer_words u_words (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (rec_valid_i && rec_queue_ready && rec_entry.has_words),
      .cmd_ready_o  (words_ready),
      .cmd_marker_i (rec_entry.marker),
      .cmd_len_i    (rec_i.len),
      .cmd_addr_lo_i(rec_i.addr_lo),
      .cmd_aux_i    (rec_i.aux),
      .pay_valid_i  (pay_valid_i),
      .pay_ready_o  (pay_ready_o),
      .pay_i        (pay_i),
      .word_valid_o (word_valid),
      .word_ready_i (word_take),
      .word_data_o  (word_data),
      .word_count_o (word_count),
      .word_last_o  (word_last),
      .word_err_o   (word_err),
      .crc_o        (crc_value),
      .idle_o       (words_idle)
  );

  // next record, header and admission limits
  // The limits are compared with a registered admit_pos, one cycle late, which is safe because
  // admit_pos only moves forward.
  assign hdr_fields = {
    rec_queue_head.cmd.lsn,
    rec_queue_head.cmd.len,
    rec_queue_head.cmd.stream,
    rec_queue_head.cmd.rtype
  };
  assign next_load = rec_queue_valid && (!next_valid_q || current_load);
  assign rec_queue_pop = next_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_pos_q    <= '0;
      next_valid_q   <= 1'b0;
      next_hdr_ok_q  <= 1'b0;
      next_tail_ok_q <= 1'b0;
    end else begin
      admit_pos_q <= admit_pos_i;
      if (next_load) begin
        next_valid_q <= 1'b1;
      end else if (current_load) begin
        next_valid_q <= 1'b0;
      end
      if (next_load) begin
        next_hdr_ok_q  <= 1'b0;
        next_tail_ok_q <= 1'b0;
      end else begin
        next_hdr_ok_q  <= next_hdr_ok_q || $signed(next_entry_q.hdr_end - admit_pos_q) <= 0;
        next_tail_ok_q <= next_tail_ok_q || $signed(next_tail_end_q - admit_pos_q) <= 0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_load) begin
      next_entry_q <= rec_queue_head;
      next_header_q <= {secded_check(hdr_fields), hdr_fields};
      next_tail_end_q <= tail_end;
    end
  end

  // segment mux: header, payload words, crc
  assign hdr_admitted  = !current_entry_q.host && !current_entry_q.marker ||
                         (current_entry_q.marker ? current_tail_ok_q : current_hdr_ok_q);
  assign tail_admitted = !current_entry_q.host && !current_entry_q.marker || current_tail_ok_q;

  assign emit_header = current_valid_q && current_phase_q == PhaseHeader && seg_take &&
                       rpt_queue_ready && hdr_admitted;
  assign emit_word = current_valid_q && current_phase_q == PhaseWords && word_valid && seg_take;
  assign emit_crc = current_valid_q && current_phase_q == PhaseCrc && seg_take &&
                    retire_queue_ready && tail_admitted;
  assign word_take = emit_word;
  assign current_load = next_valid_q && (!current_valid_q || emit_crc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q   <= 1'b0;
      current_phase_q   <= PhaseHeader;
      current_hdr_ok_q  <= 1'b0;
      current_tail_ok_q <= 1'b0;
    end else begin
      if (current_load) begin
        current_valid_q <= 1'b1;
      end else if (emit_crc) begin
        current_valid_q <= 1'b0;
      end

      if (current_load) begin
        current_phase_q <= PhaseHeader;
      end else if (emit_header) begin
        current_phase_q <= current_entry_q.has_words ? PhaseWords : PhaseCrc;
      end else if (emit_word && word_last) begin
        current_phase_q <= PhaseCrc;
      end

      if (current_load) begin
        current_hdr_ok_q  <= next_hdr_ok_q;
        current_tail_ok_q <= next_tail_ok_q;
      end else begin
        current_hdr_ok_q <= current_hdr_ok_q || $signed(current_entry_q.hdr_end - admit_pos_q) <= 0;
        current_tail_ok_q <= current_tail_ok_q || $signed(current_tail_end_q - admit_pos_q) <= 0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (current_load) begin
      current_entry_q    <= next_entry_q;
      current_header_q   <= next_header_q;
      current_tail_end_q <= next_tail_end_q;
      current_err_q      <= 1'b0;
    end
    if (emit_header) begin
      current_pos_q <= current_entry_q.hdr_end;
    end else if (emit_word) begin
      current_pos_q <= current_pos_q + pos_t'(word_count);
    end
    if (emit_word && word_last) begin
      crc_hold_q    <= crc_value;
      current_err_q <= word_err;
    end
  end

  always_comb begin
    seg_load      = emit_header || emit_word || emit_crc;
    seg_d.data    = word_data;
    seg_d.count   = word_count;
    seg_d.pos     = current_pos_q;
    seg_d.rec_end = 1'b0;
    if (emit_header) begin
      seg_d.data  = current_header_q;
      seg_d.count = count_t'(HeaderBytes);
      seg_d.pos   = current_entry_q.cmd.pos;
    end else if (emit_crc) begin
      seg_d.data    = current_entry_q.has_words ? 64'(crc_hold_q) : '0;
      seg_d.count   = count_t'(CrcBytes);
      seg_d.rec_end = 1'b1;
    end
  end

  // The segments pass a skid buffer, so the segment mux and the crc stage behind it never see
  // the packer's ready in the same cycle.
  rfdr_skid #(
      .data_t(segment_t)
  ) u_seg_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(seg_load),
      .ready_o(seg_take),
      .data_i (seg_d),
      .valid_o(seg_valid),
      .ready_i(seg_ready),
      .data_o (seg)
  );

  rfdr_framer_pack #(
      .Cfg(Cfg)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .seg_valid_i(seg_valid),
      .seg_ready_o(seg_ready),
      .seg_data_i (seg.data),
      .seg_count_i(seg.count),
      .seg_pos_i  (seg.pos),
      .seg_end_i  (seg.rec_end),
      .stg_valid_o(stg_valid_o),
      .stg_ready_i(stg_ready_i),
      .stg_o      (stg_o),
      .wr_pos_o   (wr_pos),
      .idle_o     (pack_idle)
  );

  assign wr_pos_o = wr_pos;

  // reports, once the header is written
  always_comb begin
    rpt_entry           = '0;
    rpt_entry.rpt.pos   = current_entry_q.cmd.pos;
    rpt_entry.rpt.size  = current_entry_q.size;
    rpt_entry.rpt.lsn   = current_entry_q.cmd.lsn;
    rpt_entry.rpt.rtype = current_entry_q.cmd.rtype;
    rpt_entry.hdr_end   = current_entry_q.hdr_end;
  end

  rfdr_fifo #(
      .data_t(rpt_entry_t),
      .Depth (ReportDepth)
  ) u_rpt_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(emit_header),
      .ready_o(rpt_queue_ready),
      .data_i (rpt_entry),
      .valid_o(rpt_queue_valid),
      .ready_i(rpt_queue_pop),
      .data_o (rpt_queue_head),
      .count_o()
  );

  // The written flags of both queues compare the head with wr_pos a cycle ahead and hold only
  // while that head stays, and a pop waits for its output register to be empty rather than for
  // the ready, so the pop and the wide loads behind it start from registers. Records leave at
  // most every other cycle, so no rate is lost.
  assign rpt_queue_pop = rpt_written_q && !rpt_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_written_q <= 1'b0;
      rpt_valid_q   <= 1'b0;
    end else begin
      rpt_written_q <= rpt_queue_valid && !rpt_queue_pop && $signed(
          wr_pos - rpt_queue_head.hdr_end
      ) >= 0;
      if (rpt_queue_pop) begin
        rpt_valid_q <= 1'b1;
      end else if (rpt_ready_i) begin
        rpt_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rpt_queue_pop) rpt_q <= rpt_queue_head.rpt;
  end

  assign rpt_valid_o = rpt_valid_q;
  assign rpt_o       = rpt_q;

  // retirement, once the crc is written
  always_comb begin
    retire_entry          = '0;
    retire_entry.tail_end = current_tail_end_q;
    retire_entry.lsn      = current_entry_q.cmd.lsn;
    retire_entry.tag      = current_entry_q.cmd.tag;
    retire_entry.stream   = current_entry_q.cmd.stream;
    retire_entry.host     = current_entry_q.host;
    retire_entry.err      = current_err_q;
  end

  rfdr_fifo #(
      .data_t(retire_entry_t),
      .Depth (RetireDepth)
  ) u_retire_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(emit_crc),
      .ready_o(retire_queue_ready),
      .data_i (retire_entry),
      .valid_o(retire_queue_valid),
      .ready_i(retire_queue_pop),
      .data_o (retire_queue_head),
      .count_o()
  );

  // A host record leaves through the completion register and moves staged_pos when the rings
  // take it. Other records move staged_pos directly, so they wait for that register to drain.
  assign retire_queue_pop = retire_written_q && !cpl_valid_q &&
                            (!retire_queue_head.host || !retire_queue_head.err || !abort_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      abort_valid_q <= 1'b0;
      staged_pos_q <= '0;
      retire_written_q <= 1'b0;
    end else begin
      retire_written_q <= retire_queue_valid && !retire_queue_pop && $signed(
          wr_pos - retire_queue_head.tail_end
      ) >= 0;

      if (retire_queue_pop && retire_queue_head.host) begin
        cpl_valid_q <= 1'b1;
      end else if (cpl_ready_i) begin
        cpl_valid_q <= 1'b0;
      end

      if (retire_queue_pop && retire_queue_head.err) begin
        abort_valid_q <= 1'b1;
      end else if (abort_ready_i) begin
        abort_valid_q <= 1'b0;
      end

      if (cpl_valid_q && cpl_ready_i) begin
        staged_pos_q <= cpl_end_q;
      end else if (retire_queue_pop && !retire_queue_head.host) begin
        staged_pos_q <= retire_queue_head.tail_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_queue_pop && retire_queue_head.host) begin
      cpl_q        <= '0;
      cpl_q.opcode <= OpAppend[3:0];
      cpl_q.status <= retire_queue_head.err ? StsReadError : StsOk;
      cpl_q.tag    <= retire_queue_head.tag;
      cpl_q.result <= retire_queue_head.lsn;
      cpl_end_q    <= retire_queue_head.tail_end;
    end
    if (retire_queue_pop && retire_queue_head.err) begin
      abort_q.stream <= retire_queue_head.stream;
      abort_q.lsn    <= retire_queue_head.lsn;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;
  assign abort_valid_o = abort_valid_q;
  assign abort_o = abort_q;
  assign staged_pos_o = staged_pos_q;

  // Idle is registered, because it is gathered from every stage and leaves for the register
  // file. A record or beat taken in this cycle counts, so idle never lags an arrival.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !(rec_valid_i && rec_ready_o || pay_valid_i && pay_ready_o || rec_queue_valid ||
                  !words_idle || next_valid_q || current_valid_q || seg_valid || !pack_idle ||
                  rpt_queue_valid || rpt_valid_q || retire_queue_valid || cpl_valid_q ||
                  abort_valid_q);
    end
  end

  assign idle_o = idle_q;

  /* verilator lint_on PINCONNECTEMPTY */

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (rec_valid_i |-> rec_i.rtype != RecReserved);
  assert property (rec_valid_i && (rec_i.rtype == RecCommit || rec_i.rtype == RecEob) |->
                   rec_i.len == '0);
  assert property (rec_valid_i && rec_i.rtype == RecAbort |-> rec_i.len == 16'(CrcBytes));
  assert property (emit_crc |-> current_pos_q == current_tail_end_q - pos_t'(CrcBytes));
  assert property (emit_word |-> current_pos_q != current_tail_end_q - pos_t'(CrcBytes));
  assert property ($signed(staged_pos_q - wr_pos) <= 0);
  assert property ($signed($past(staged_pos_q) - staged_pos_q) <= 0);
  assert property (rpt_written_q |-> rpt_queue_valid && $signed(
      wr_pos - rpt_queue_head.hdr_end
  ) >= 0);
  assert property (retire_written_q |-> retire_queue_valid && $signed(
      wr_pos - retire_queue_head.tail_end
  ) >= 0);

  assert property (rpt_valid_o && !rpt_ready_i |=> rpt_valid_o && $stable(rpt_o));
  assert property (cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o));
  assert property (abort_valid_o && !abort_ready_i |=> abort_valid_o && $stable(abort_o));
  assert property (rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(rec_i));
  assert property (pay_valid_i && !pay_ready_o |=> pay_valid_i && $stable(pay_i));

endmodule
