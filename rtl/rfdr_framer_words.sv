module rfdr_framer_words
  import rfdr_pkg::*;
#(
    localparam int unsigned WordBytes  = 8,
    localparam int unsigned CountWidth = $clog2(WordBytes + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  logic                      cmd_marker_i,
    input  logic     [          15:0] cmd_len_i,
    input  logic     [           2:0] cmd_addr_lo_i,
    input  logic     [          31:0] cmd_aux_i,
    input  logic                      pay_valid_i,
    output logic                      pay_ready_o,
    input  rd_beat_t                  pay_i,
    output logic                      word_valid_o,
    input  logic                      word_ready_i,
    output logic     [          63:0] word_data_o,
    output logic     [CountWidth-1:0] word_count_o,
    output logic                      word_last_o,
    output logic                      word_err_o,
    output logic     [          31:0] crc_o,
    output logic                      idle_o
);

  localparam int unsigned CommandDepth = 4;

  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic        marker;
    logic        spills;
    logic [15:0] len;
    logic [2:0]  addr_lo;
    logic [31:0] aux;
  } word_cmd_t;

  // command queue
  word_cmd_t        cmd;
  logic             cmd_valid;
  logic             cmd_pop;
  word_cmd_t        cmd_head;

  // payload beats
  logic             beat_valid;
  logic             beat_take;
  rd_beat_t         beat;
  logic      [63:0] beat_data;

  // builder
  logic             held_valid_q;
  logic      [63:0] held_q;
  logic             started_q;
  logic      [15:0] remain_q;
  logic             more_q;
  logic             err_q;
  logic      [15:0] remain;
  logic      [15:0] next_remain;
  logic      [ 2:0] shift;
  logic             need_beat;
  logic             fits_first;
  logic             from_beat;
  logic             built_valid;
  logic             built_final;
  logic             beat_final;
  logic      [63:0] low_beat;
  logic      [63:0] aligned;
  logic      [63:0] built_data;
  count_t           built_count;

  // word register
  logic             word_valid_q;
  logic      [63:0] word_data_q;
  count_t           word_count_q;
  logic             word_first_q;
  logic             word_last_q;
  logic             word_err_q;
  logic             word_take;

  // word after the crc
  logic             crc_word_valid_q;
  logic      [63:0] crc_word_data_q;
  count_t           crc_word_count_q;
  logic             crc_word_last_q;
  logic             crc_word_err_q;
  logic             crc_take;

  // queue occupancy is not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // whether the payload reaches past its first beat is worked out on entry, so the beat
  // handshake does not wait on a length compare
  assign cmd = '{
          marker: cmd_marker_i,
          spills: cmd_len_i > 16'(WordBytes - cmd_addr_lo_i),
          len: cmd_len_i,
          addr_lo: cmd_addr_lo_i,
          aux: cmd_aux_i
      };

  rfdr_fifo #(
      .data_t(word_cmd_t),
      .Depth (CommandDepth)
  ) u_cmd_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(cmd_valid_i),
      .ready_o(cmd_ready_o),
      .data_i (cmd),
      .valid_o(cmd_valid),
      .ready_i(cmd_pop),
      .data_o (cmd_head),
      .count_o()
  );

  rfdr_skid #(
      .data_t(rd_beat_t)
  ) u_pay_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pay_valid_i),
      .ready_o(pay_ready_o),
      .data_i (pay_i),
      .valid_o(beat_valid),
      .ready_i(beat_take),
      .data_o (beat)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // word builder
  // Host beats hold bytes from addr_lo upward. Each payload word takes the upper bytes of the
  // held beat and the lower bytes of the next one, so a record that is not 8-byte aligned in
  // host memory costs one cycle while its first beat is held.
  assign beat_data = beat.err ? '0 : beat.data;
  assign remain = started_q ? remain_q : cmd_head.len;
  assign shift = cmd_head.addr_lo;
  assign next_remain = remain - 16'(WordBytes);
  assign need_beat = !held_valid_q || (started_q ? more_q : cmd_head.spills);
  assign fits_first = !cmd_head.spills;
  assign from_beat = held_valid_q || shift == '0 || fits_first;
  assign low_beat = held_valid_q ? held_q : beat_data;
  assign aligned = 64'({beat_data, low_beat} >> (8 * shift));
  assign built_data = cmd_head.marker ? 64'(cmd_head.aux) : aligned;
  assign built_count = cmd_head.marker ? count_t'(CrcBytes) :
                      (remain >= 16'(WordBytes)) ? count_t'(WordBytes) : count_t'(remain);
  assign built_final = cmd_head.marker || remain <= 16'(WordBytes);
  assign beat_final = fits_first && !held_valid_q ||
                      (shift == '0 ? remain <= 16'(WordBytes) :
                       held_valid_q && 17'(remain) + 17'(shift) <= 17'(2 * WordBytes));

  always_comb begin
    built_valid = 1'b0;
    beat_take   = 1'b0;
    if (cmd_valid && word_take) begin
      if (cmd_head.marker) begin
        built_valid = 1'b1;
      end else if (!need_beat) begin
        built_valid = 1'b1;
      end else if (beat_valid) begin
        beat_take   = 1'b1;
        built_valid = from_beat;
      end
    end
  end

  assign cmd_pop = built_valid && built_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      started_q    <= 1'b0;
      remain_q     <= '0;
      more_q       <= 1'b0;
      err_q        <= 1'b0;
    end else begin
      if (cmd_pop) begin
        held_valid_q <= 1'b0;
        started_q    <= 1'b0;
        err_q        <= 1'b0;
      end else begin
        if (beat_take) begin
          held_valid_q <= shift != '0;
          err_q        <= err_q || beat.err;
        end
        if (built_valid) begin
          started_q <= 1'b1;
          remain_q  <= next_remain;
          more_q    <= next_remain > 16'(WordBytes - shift);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) held_q <= beat_data;
  end

  // word register
  assign word_take = !word_valid_q || crc_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
    end else if (word_take) begin
      word_valid_q <= built_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_take && built_valid) begin
      word_data_q  <= built_data;
      word_count_q <= built_count;
      word_first_q <= !started_q;
      word_last_q  <= built_final;
      word_err_q   <= err_q || (beat_take && beat.err);
    end
  end

  // payload crc
  assign crc_take = word_valid_q && (!crc_word_valid_q || word_ready_i);

  rfdr_crc32 #(
      .Bytes(WordBytes)
  ) u_crc32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .init_i  (crc_take && word_first_q),
      .valid_i (crc_take),
      .data_i  (word_data_q),
      .nbytes_i(word_count_q),
      .crc_o   (crc_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_word_valid_q <= 1'b0;
    end else if (crc_take) begin
      crc_word_valid_q <= 1'b1;
    end else if (word_ready_i) begin
      crc_word_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crc_take) begin
      crc_word_data_q  <= word_data_q;
      crc_word_count_q <= word_count_q;
      crc_word_last_q  <= word_last_q;
      crc_word_err_q   <= word_err_q;
    end
  end

  assign word_valid_o = crc_word_valid_q;
  assign word_data_o = crc_word_data_q;
  assign word_count_o = crc_word_count_q;
  assign word_last_o = crc_word_last_q;
  assign word_err_o = crc_word_err_q;
  assign idle_o       = !(cmd_valid || beat_valid || started_q || held_valid_q || word_valid_q ||
                          crc_word_valid_q);

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (beat_take |-> beat.last == beat_final);
  assert property (cmd_valid |-> cmd_head.spills == (cmd_head.len > 16'(WordBytes - shift)));
  assert property (started_q |-> more_q == (remain_q > 16'(WordBytes - shift)));
  assert property (word_ready_i |-> word_valid_o);
  assert property (word_valid_o && !word_ready_i |=> word_valid_o && $stable(
      {word_data_o, word_count_o, word_last_o, word_err_o}
  ));

endmodule
