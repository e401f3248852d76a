module tb_rfdr_framer;
  import rfdr_pkg::*;

  import "DPI-C" function int unsigned tb_zlib_crc32(
    input int unsigned  crc,
    input byte unsigned data [],
    input int unsigned  count
  );

  localparam int unsigned MaxWindow = RingBytes - 64;
  localparam int unsigned Alignments = 8;
  localparam int unsigned Offsets = LineBytes;
  localparam pos_t HighStart = 32'h7FFF_FF00;

  typedef enum int unsigned {
    PhaseRandom,
    PhaseLatency,
    PhaseThroughput
  } phase_e;

  class tb_record;
    rec_cmd_t     cmd;
    int unsigned  size;
    pos_t         tail_end;
    bit           host;
    bit           marker;
    bit           has_err;
    byte unsigned image            [];
    bit           written          [];
    byte unsigned beat_bytes       [];
    bit           beat_err         [];
    int unsigned  beats;
    bit           cpl_done;
    longint       accept_cycle;
    longint       first_beat_cycle;
    longint       last_beat_cycle;
  endclass

  typedef struct {
    logic [3:0] stream;
    lsn_t       lsn;
  } abort_t;

  logic       clk;
  logic       rst_n;

  // device under test
  logic       rec_valid;
  logic       rec_ready;
  rec_cmd_t   rec;
  logic       pay_valid;
  logic       pay_ready;
  rd_beat_t   pay;
  pos_t       admit_pos;
  logic       stg_valid;
  logic       stg_ready;
  stg_req_t   stg;
  logic       rpt_valid;
  logic       rpt_ready;
  rec_rpt_t   rpt;
  pos_t       wr_pos;
  pos_t       staged_pos;
  logic       cpl_valid;
  logic       cpl_ready;
  cpl_req_t   cpl;
  logic       abort_valid;
  logic       abort_ready;
  abort_req_t abort_req;
  logic       idle;

  rfdr_framer u_framer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rec_valid_i  (rec_valid),
      .rec_ready_o  (rec_ready),
      .rec_i        (rec),
      .pay_valid_i  (pay_valid),
      .pay_ready_o  (pay_ready),
      .pay_i        (pay),
      .admit_pos_i  (admit_pos),
      .stg_valid_o  (stg_valid),
      .stg_ready_i  (stg_ready),
      .stg_o        (stg),
      .rpt_valid_o  (rpt_valid),
      .rpt_ready_i  (rpt_ready),
      .rpt_o        (rpt),
      .wr_pos_o     (wr_pos),
      .staged_pos_o (staged_pos),
      .cpl_valid_o  (cpl_valid),
      .cpl_ready_i  (cpl_ready),
      .cpl_o        (cpl),
      .abort_valid_o(abort_valid),
      .abort_ready_i(abort_ready),
      .abort_o      (abort_req),
      .idle_o       (idle)
  );

  // knobs, percentages of cycles
  int unsigned        rec_rate;
  int unsigned        pay_rate;
  int unsigned        stg_rate;
  int unsigned        rpt_rate;
  int unsigned        cpl_rate;
  int unsigned        abort_rate;
  int unsigned        prog_rate;
  int unsigned        err_rate;
  int unsigned        marker_rate;
  int unsigned        window;
  int unsigned        prog_step;
  int unsigned        length_cap;
  int unsigned        ahead;
  int unsigned        fixed_len;
  bit                 use_fixed_len;
  phase_e             phase;

  // sequencer model
  tb_record           seq_queue          [           $];
  tb_record           dma_queue          [           $];
  tb_record           flight             [           $];
  tb_record           rpt_expect         [           $];
  tb_record           cpl_expect         [           $];
  tb_record           abort_expect       [           $];
  abort_t             abort_pending      [           $];
  int unsigned        gen_budget;
  pos_t               next_pos;
  lsn_t               next_lsn;
  bit                 eob_due;
  bit                 last_marker;
  int unsigned        beat_index;
  pos_t               prog_pos;
  pos_t               accepted_end;
  bit                 accepted_now;
  bit                 seq_has_err;

  // observed state
  pos_t               last_wr_pos;
  pos_t               last_staged_pos;
  byte unsigned       stage_memory       [   RingBytes];
  pos_t               stage_owner        [   RingBytes];
  bit                 stage_known        [   RingBytes];
  logic         [7:0] hsiao_columns      [          56];
  byte unsigned       crc_buffer         [MaxPayload+1];

  // coverage and statistics
  bit                 align_cover        [  Alignments] [Offsets];
  int unsigned        steer_align;
  int unsigned        steer_offset;
  bit                 steer_valid;
  int                 errors;
  longint             cycle;
  longint             last_progress;
  int unsigned        resets;
  bit                 verbose;
  int unsigned        resets_in_record;
  int unsigned        early_offers;
  bit                 in_reset;
  int unsigned        made_host;
  int unsigned        made_empty;
  int unsigned        made_abort;
  int unsigned        made_commit;
  int unsigned        made_eob;
  int unsigned        made_err;
  int unsigned        made_large;
  int unsigned        staged_records;
  int unsigned        bytes_checked;
  int unsigned        bytes_overwritten;
  int unsigned        rpt_checked;
  int unsigned        cpl_checked;
  int unsigned        aborts_checked;
  int unsigned        admit_stalls;
  int unsigned        max_len;
  longint             latency_last_min;
  longint             latency_last_max;
  longint             latency_first_min;
  longint             latency_first_max;
  longint             latency_marker_min;
  longint             latency_marker_max;
  int unsigned        latency_samples;
  longint             tput_start;
  longint             tput_end;
  longint             tput_bytes;
  longint             tput_bound;
  int unsigned        tput_records;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // independent hsiao (64,56) from its definition
  function automatic logic [7:0] hsiao_check(input logic [55:0] data);
    logic [7:0] check;
    check = '0;
    for (int unsigned j = 0; j < 8; j++) begin
      for (int unsigned i = 0; i < 56; i++) begin
        if (hsiao_columns[i][j]) check[j] ^= data[i];
      end
    end
    return check;
  endfunction

  `include "tb_framer_common.svh"

  function automatic int unsigned percent();
    return $urandom_range(99, 0);
  endfunction

  function automatic int unsigned pick_length();
    int unsigned choice;
    if (use_fixed_len) return fixed_len;
    choice = $urandom_range(999, 0);
    if (choice < 150) return $urandom_range(16, 0);
    if (choice < 450) return $urandom_range(300, 17);
    if (choice < 850) return $urandom_range(4096, 301);
    if (choice < 994) return $urandom_range(20000, 4097);
    if (choice < 997) return MaxPayload;
    return $urandom_range(MaxPayload, 60000);
  endfunction

  function automatic void pick_steer();
    int unsigned start;
    steer_valid = 1'b0;
    start = $urandom_range(Alignments * Offsets - 1, 0);
    for (int unsigned k = 0; k < Alignments * Offsets; k++) begin
      int unsigned bin;
      bin = (start + k) % (Alignments * Offsets);
      if (!align_cover[bin/Offsets][bin%Offsets]) begin
        steer_align  = bin / Offsets;
        steer_offset = bin % Offsets;
        steer_valid  = 1'b1;
        return;
      end
    end
  endfunction

  function automatic void build_image(input tb_record r);
    logic [55:0] fields;
    int unsigned crc;
    byte unsigned payload[];
    fields = {r.cmd.lsn, r.cmd.len, r.cmd.stream, r.cmd.rtype};
    r.size = RecOverhead + 32'(r.cmd.len);
    r.tail_end = r.cmd.pos + r.size;
    r.image = new[r.size];
    r.written = new[r.size];
    for (int unsigned i = 0; i < 7; i++) r.image[i] = fields[8*i+:8];
    r.image[7] = hsiao_check(fields);
    payload = new[32'(r.cmd.len)];
    if (r.marker) begin
      for (int unsigned i = 0; i < 4; i++) payload[i] = r.cmd.aux[8*i+:8];
    end else if (r.host) begin
      for (int unsigned i = 0; i < r.cmd.len; i++) begin
        int unsigned host_offset;
        host_offset = 32'(r.cmd.addr_lo) + i;
        payload[i]  = r.beat_err[host_offset/8] ? 8'h00 : r.beat_bytes[host_offset];
      end
    end
    for (int unsigned i = 0; i < 32'(r.cmd.len); i++) r.image[HeaderBytes+i] = payload[i];
    for (int unsigned i = 0; i < r.cmd.len; i++) crc_buffer[i] = payload[i];
    crc = tb_zlib_crc32(0, crc_buffer, 32'(r.cmd.len));
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned index;
      index = HeaderBytes + 32'(r.cmd.len) + i;
      r.image[index] = crc[8*i+:8];
    end
  endfunction

  function automatic tb_record make_record();
    tb_record r;
    r = new;
    r.cmd.pos = next_pos;
    r.cmd.tag = 16'($urandom);
    r.cmd.addr_lo = 3'($urandom);
    r.cmd.aux = $urandom;
    r.cmd.stream = 4'($urandom);
    r.beats = 0;
    if (abort_pending.size() > 0 && !eob_due) begin
      abort_t failed;
      failed = abort_pending.pop_front();
      r.marker = 1'b1;
      r.cmd.rtype = RecAbort;
      r.cmd.stream = failed.stream;
      r.cmd.len = 16'(CrcBytes);
      r.cmd.lsn = next_lsn - 1;
      r.cmd.aux = failed.lsn;
      made_abort++;
      last_marker = 1'b0;
    end else if (eob_due || (!last_marker && percent() < marker_rate)) begin
      r.cmd.rtype = eob_due || percent() < 50 ? RecEob : RecCommit;
      r.cmd.stream = '0;
      r.cmd.len = '0;
      r.cmd.lsn = next_lsn - 1;
      eob_due = r.cmd.rtype == RecCommit;
      last_marker = 1'b1;
      if (r.cmd.rtype == RecEob) made_eob++;
      else made_commit++;
    end else begin
      int unsigned len;
      r.host = 1'b1;
      r.cmd.rtype = 4'($urandom_range(11, 0));
      r.cmd.lsn = next_lsn;
      next_lsn++;
      len = pick_length();
      if (len > length_cap) len = $urandom_range(length_cap, 0);
      if (phase == PhaseRandom && length_cap == MaxPayload && made_host % 250 == 17)
        len = MaxPayload;
      if (phase == PhaseRandom && percent() < 60) begin
        if (!steer_valid) pick_steer();
        if (steer_valid && next_pos % Offsets == steer_offset) begin
          r.cmd.addr_lo = 3'(steer_align);
          steer_valid   = 1'b0;
        end else if (steer_valid && len > 0) begin
          // land the next record on the wanted offset
          len = (len & ~(Offsets - 1)) | ((steer_offset - next_pos - RecOverhead) % Offsets);
          if (len > MaxPayload) len -= Offsets;
        end
      end
      r.cmd.len   = 16'(len);
      last_marker = 1'b0;
      made_host++;
      if (len == 0) made_empty++;
      if (len > 16384) made_large++;
      if (len > max_len) max_len = len;
      if (len > 0) begin
        r.beats = (32'(r.cmd.addr_lo) + len + 7) / 8;
        r.beat_bytes = new[r.beats * 8];
        r.beat_err = new[r.beats];
        foreach (r.beat_bytes[i]) r.beat_bytes[i] = 8'($urandom);
        if (percent() < err_rate) begin
          foreach (r.beat_err[i]) r.beat_err[i] = $urandom_range(3, 0) == 0;
          r.beat_err[$urandom_range(r.beats-1, 0)] = 1'b1;
          r.has_err = 1'b1;
          made_err++;
        end
        align_cover[r.cmd.addr_lo][next_pos%Offsets] = 1'b1;
        dma_queue.push_back(r);
      end
    end
    build_image(r);
    next_pos = r.tail_end;
    if (r.cmd.rtype == RecEob) next_pos = (next_pos + 31) & ~32'd31;
    return r;
  endfunction

  function automatic tb_record find_record(input pos_t position);
    foreach (flight[i]) begin
      if ($signed(position - flight[i].cmd.pos) >= 0 && $signed(position - flight[i].tail_end) < 0)
        return flight[i];
    end
    return null;
  endfunction

  function automatic bit all_written(input tb_record r);
    foreach (r.written[i]) if (!r.written[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void verify_staged(input tb_record r);
    if (r.host && !r.cpl_done)
      error($sformatf("record at %h staged before its completion", r.cmd.pos));
    if (!all_written(r)) error($sformatf("record at %h staged with bytes unwritten", r.cmd.pos));
    for (int unsigned i = 0; i < r.size; i++) begin
      pos_t position;
      int unsigned index;
      position = r.cmd.pos + i;
      index = 32'(position[15:0]);
      if (!stage_known[index] || stage_owner[index] != position) begin
        bytes_overwritten++;
      end else if (stage_memory[index] != r.image[i]) begin
        error($sformatf(
              "staging byte %h of record at %h is %h, expected %h",
              position,
              r.cmd.pos,
              stage_memory[index],
              r.image[i]
              ));
      end else begin
        bytes_checked++;
      end
    end
    staged_records++;
  endfunction

  function automatic bit beat_admitted(input tb_record r, input int unsigned index);
    int unsigned last_byte;
    pos_t position;
    last_byte = 8 * index + 7 - 32'(r.cmd.addr_lo);
    if (last_byte > 32'(r.cmd.len) - 1) last_byte = 32'(r.cmd.len) - 1;
    position = r.cmd.pos + HeaderBytes + last_byte;
    return $signed(position - admit_pos) < 0;
  endfunction

  function automatic void clear_model();
    seq_queue.delete();
    dma_queue.delete();
    flight.delete();
    rpt_expect.delete();
    cpl_expect.delete();
    abort_expect.delete();
    abort_pending.delete();
    beat_index = 0;
    // positions start just below 2^31 once, behind an end-of-burst record so that staged_pos
    // follows wr_pos across the jump
    eob_due = resets == 1;
    last_marker = 1'b0;
    last_wr_pos = '0;
    last_staged_pos = '0;
    accepted_end = '0;
    next_pos = (resets == 1) ? HighStart : '0;
    prog_pos = next_pos;
    admit_pos   <= next_pos + window;
    rec_valid   <= 1'b0;
    pay_valid   <= 1'b0;
    stg_ready   <= 1'b0;
    rpt_ready   <= 1'b0;
    cpl_ready   <= 1'b0;
    abort_ready <= 1'b0;
  endfunction

  // checks and stimulus, sampled on the edge the design uses
  // a record and its first beat are offered in the first cycle after each reset
  always @(posedge clk or negedge rst_n or posedge rst_n) begin
    if (!rst_n) begin
      clear_model();
      in_reset = 1'b1;
    end else if (in_reset) begin
      in_reset = 1'b0;
      if (gen_budget > 0) begin
        seq_queue.push_back(make_record());
        gen_budget--;
        rec_valid <= 1'b1;
        rec <= seq_queue[0].cmd;
        if (dma_queue.size() > 0 && beat_admitted(dma_queue[0], 0)) begin
          pay_valid <= 1'b1;
          for (int unsigned i = 0; i < 8; i++) pay.data[8*i+:8] <= dma_queue[0].beat_bytes[i];
          pay.err  <= dma_queue[0].beat_err[0];
          pay.last <= dma_queue[0].beats == 1;
        end
        early_offers++;
      end
    end else begin
      cycle++;

      // record handshake
      accepted_now = rec_valid && rec_ready;
      if (accepted_now) begin
        tb_record r;
        r = seq_queue.pop_front();
        r.accept_cycle = cycle;
        flight.push_back(r);
        rpt_expect.push_back(r);
        if (r.host) cpl_expect.push_back(r);
        if (r.has_err) abort_expect.push_back(r);
        seq_has_err  = r.has_err;
        accepted_end = r.tail_end;
      end

      // payload handshake
      if (pay_valid && pay_ready) begin
        tb_record r;
        r = dma_queue[0];
        if (beat_index == 0) r.first_beat_cycle = cycle;
        beat_index++;
        if (beat_index == r.beats) begin
          r.last_beat_cycle = cycle;
          void'(dma_queue.pop_front());
          beat_index = 0;
        end
      end

      // staging write
      if (stg_valid && stg_ready) begin
        if (!stg.we) error("framer issued a staging read");
        if (stg.line >= 16'(RingBytes / LineBytes))
          error($sformatf("line %h out of range", stg.line));
        if (stg.wmask == '0) error("staging write with an empty mask");
        for (int unsigned b = 0; b < LineBytes; b++) begin
          if (stg.wmask[b]) begin
            logic [15:0] index;
            pos_t position;
            tb_record r;
            index = {stg.line[10:0], 5'(b)};
            position = last_wr_pos + pos_t'(16'(index - last_wr_pos[15:0]));
            r = find_record(position);
            if (r == null) begin
              error($sformatf("write to %h outside every record in flight", position));
            end else begin
              int unsigned offset;
              offset = position - r.cmd.pos;
              if (r.written[offset]) error($sformatf("byte %h written twice", position));
              if (stg.wdata[8*b+:8] != r.image[offset])
                error($sformatf(
                      "byte %h written %h, expected %h (record at %h offset %0d)",
                      position,
                      stg.wdata[8*b+:8],
                      r.image[offset],
                      r.cmd.pos,
                      offset
                      ));
              if ((r.host || r.marker) && $signed(position - admit_pos) >= 0)
                error($sformatf("byte %h written at or past admit_pos %h", position, admit_pos));
              r.written[offset] = 1'b1;
            end
            stage_memory[index] = stg.wdata[8*b+:8];
            stage_owner[index]  = position;
            stage_known[index]  = 1'b1;
          end
        end
      end

      // wr_pos covers only written bytes
      if (wr_pos != last_wr_pos) begin
        if ($signed(wr_pos - last_wr_pos) < 0) error($sformatf("wr_pos went back to %h", wr_pos));
        if ($signed(wr_pos - accepted_end) > 0)
          error($sformatf("wr_pos %h past every accepted record (%h)", wr_pos, accepted_end));
        foreach (flight[i]) begin
          tb_record r;
          int first;
          int last;
          r = flight[i];
          first = $signed(last_wr_pos - r.cmd.pos);
          last = $signed(wr_pos - r.cmd.pos);
          if (first < 0) first = 0;
          if (last > int'(r.size)) last = r.size;
          for (int offset = first; offset < last; offset++) begin
            if (!r.written[offset])
              error($sformatf(
                    "wr_pos %h passed unwritten byte %0d of record at %h", wr_pos, offset, r.cmd.pos
                    ));
          end
        end
        last_wr_pos   = wr_pos;
        last_progress = cycle;
      end

      // reports in order once the header is written
      if (rpt_valid && rpt_ready) begin
        if (rpt_expect.size() == 0) begin
          error("unexpected report");
        end else begin
          tb_record r;
          r = rpt_expect.pop_front();
          if (rpt.pos != r.cmd.pos || rpt.size != 17'(r.size) || rpt.lsn != r.cmd.lsn ||
              rpt.rtype != r.cmd.rtype)
            error($sformatf(
                  "report %p, expected record at %h size %0d lsn %h type %h",
                  rpt,
                  r.cmd.pos,
                  r.size,
                  r.cmd.lsn,
                  r.cmd.rtype
                  ));
          for (int unsigned i = 0; i < HeaderBytes; i++) begin
            if (!r.written[i])
              error($sformatf("report of record at %h before its header", r.cmd.pos));
          end
          rpt_checked++;
        end
      end

      // completions in order once the crc is written
      if (cpl_valid && cpl_ready) begin
        if (cpl_expect.size() == 0) begin
          error("unexpected completion");
        end else begin
          tb_record r;
          r = cpl_expect.pop_front();
          if (cpl.opcode != 4'(OpAppend) || cpl.status != (r.has_err ? StsReadError : StsOk) ||
              cpl.tag != r.cmd.tag || cpl.result != r.cmd.lsn || cpl.w2 != '0 || cpl.w3 != '0)
            error($sformatf(
                  "completion %p, expected tag %h lsn %h err %0d",
                  cpl,
                  r.cmd.tag,
                  r.cmd.lsn,
                  r.has_err
                  ));
          if (!all_written(r))
            error($sformatf("completion of record at %h before its crc", r.cmd.pos));
          r.cpl_done = 1'b1;
          cpl_checked++;
        end
      end

      // abort requests for records with read errors
      if (abort_valid && abort_ready) begin
        if (abort_expect.size() == 0) begin
          error("unexpected abort request");
        end else begin
          tb_record r;
          abort_t   failed;
          r = abort_expect.pop_front();
          if (abort_req.stream != r.cmd.stream || abort_req.lsn != r.cmd.lsn)
            error($sformatf(
                  "abort %p, expected stream %h lsn %h", abort_req, r.cmd.stream, r.cmd.lsn));
          if (!all_written(r)) error("abort request before the record is written");
          failed.stream = abort_req.stream;
          failed.lsn = abort_req.lsn;
          abort_pending.push_back(failed);
          aborts_checked++;
        end
      end

      // staged_pos moves to record ends
      if (staged_pos != last_staged_pos) begin
        int unsigned popped;
        pos_t last_end;
        popped = 0;
        if ($signed(staged_pos - last_staged_pos) < 0) error("staged_pos went back");
        if ($signed(staged_pos - wr_pos) > 0) error("staged_pos passed wr_pos");
        while (flight.size() > 0 && $signed(
            flight[0].tail_end - staged_pos
        ) <= 0) begin
          tb_record r;
          r = flight.pop_front();
          verify_staged(r);
          popped++;
          last_end = r.tail_end;
          if (phase == PhaseLatency) begin
            longint latency;
            if (r.beats > 0) begin
              latency = cycle - r.last_beat_cycle;
              if (verbose)
                $display(
                    "latency: addr_lo %0d len %0d offset %0d beats %0d last beat to staged %0d",
                    r.cmd.addr_lo,
                    r.cmd.len,
                    r.cmd.pos % LineBytes,
                    r.beats,
                    latency
                );
              if (latency < latency_last_min) latency_last_min = latency;
              if (latency > latency_last_max) latency_last_max = latency;
              if (r.beats == 1) begin
                latency = cycle - r.first_beat_cycle;
                if (latency < latency_first_min) latency_first_min = latency;
                if (latency > latency_first_max) latency_first_max = latency;
              end
              latency_samples++;
            end else begin
              latency = cycle - r.accept_cycle;
              if (latency < latency_marker_min) latency_marker_min = latency;
              if (latency > latency_marker_max) latency_marker_max = latency;
            end
          end
          if (phase == PhaseThroughput) begin
            int unsigned slots;
            tput_end = cycle;
            tput_bytes += longint'(r.cmd.len);
            slots = (r.size + 7) / 8 + 1;
            tput_bound += longint'(slots);
            tput_records++;
          end
        end
        if (popped == 0 || last_end != staged_pos)
          error($sformatf("staged_pos %h is not the end of a record", staged_pos));
        last_staged_pos = staged_pos;
        last_progress   = cycle;
      end

      // idle means nothing accepted before this edge is left
      if (idle && (flight.size() > accepted_now || rpt_expect.size() > accepted_now ||
                   abort_expect.size() > (accepted_now && seq_has_err)))
        error($sformatf("idle with %0d records in flight", flight.size()));

      // sequencer
      if (!rec_valid || rec_ready) begin
        while (gen_budget > 0 && seq_queue.size() < ahead) begin
          seq_queue.push_back(make_record());
          gen_budget--;
        end
        if (abort_pending.size() > 0 && seq_queue.size() == 0) begin
          seq_queue.push_back(make_record());
        end
        if (seq_queue.size() > 0 && percent() < rec_rate) begin
          rec_valid <= 1'b1;
          rec <= seq_queue[0].cmd;
        end else begin
          rec_valid <= 1'b0;
        end
      end

      // fetch dma, which issues nothing at or past admit_pos
      if (!pay_valid || pay_ready) begin
        if (dma_queue.size() > 0 && beat_admitted(
                dma_queue[0], beat_index
            ) && percent() < pay_rate) begin
          tb_record r;
          r = dma_queue[0];
          pay_valid <= 1'b1;
          for (int unsigned i = 0; i < 8; i++) pay.data[8*i+:8] <= r.beat_bytes[8*beat_index+i];
          pay.err  <= r.beat_err[beat_index];
          pay.last <= beat_index == r.beats - 1;
        end else begin
          if (dma_queue.size() > 0 && !beat_admitted(dma_queue[0], beat_index)) admit_stalls++;
          pay_valid <= 1'b0;
          pay <= rd_beat_t'({$urandom, $urandom, 2'($urandom)});
        end
      end

      // consumers
      stg_ready   <= (stg_rate == 0) ? !stg_ready : percent() < stg_rate;
      rpt_ready   <= percent() < rpt_rate;
      cpl_ready   <= percent() < cpl_rate;
      abort_ready <= percent() < abort_rate;

      // programming drains behind wr_pos and opens admission
      if ($signed(last_wr_pos - prog_pos) > 0 && percent() < prog_rate) begin
        int unsigned step;
        step = $urandom_range(prog_step, 1);
        if (step > last_wr_pos - prog_pos) step = last_wr_pos - prog_pos;
        prog_pos = prog_pos + step;
      end
      if ($signed(prog_pos + window - admit_pos) > 0) admit_pos <= prog_pos + window;

      if (cycle - last_progress > 400000) begin
        error("no progress for 400000 cycles");
        $display("TEST FAILED: hang");
        $fatal(1);
      end
    end
  end

  // outputs that must stay low in reset
  function automatic bit outputs_high();
    return rec_ready || pay_ready || stg_valid || rpt_valid || cpl_valid || abort_valid;
  endfunction

  // coverage of the framer's own admission checks on headers and crcs
  int unsigned header_waits;
  int unsigned crc_waits;

  always @(posedge clk) begin
    if (rst_n && u_framer.current_valid_q && !u_framer.hdr_admitted &&
        u_framer.current_phase_q == u_framer.PhaseHeader)
      header_waits++;
    if (rst_n && u_framer.current_valid_q && !u_framer.tail_admitted &&
        u_framer.current_phase_q == u_framer.PhaseCrc)
      crc_waits++;
  end

  // crc engine against zlib at 32, 8, 4 and 1 bytes a cycle
  localparam int unsigned CrcUnits = 4;
  localparam int unsigned CrcWidths[CrcUnits] = '{32, 8, 4, 1};

  logic        [CrcUnits-1:0]        crc_init;
  logic        [CrcUnits-1:0]        crc_valid;
  logic        [CrcUnits-1:0][255:0] crc_data;
  logic        [CrcUnits-1:0][  5:0] crc_count;
  logic        [CrcUnits-1:0][ 31:0] crc_out;
  int unsigned                       crc_expect   [CrcUnits][2];
  int unsigned                       crc_checks;
  int unsigned                       crc_restarts;

  for (genvar unit = 0; unit < CrcUnits; unit++) begin : g_crc
    localparam int unsigned Width = CrcWidths[unit];
    rfdr_crc32 #(
        .Bytes(Width)
    ) u_crc (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .init_i  (crc_init[unit]),
        .valid_i (crc_valid[unit]),
        .data_i  (crc_data[unit][8*Width-1:0]),
        .nbytes_i(crc_count[unit][$clog2(Width+1)-1:0]),
        .crc_o   (crc_out[unit])
    );
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_init  <= '0;
      crc_valid <= '0;
      for (int unsigned unit = 0; unit < CrcUnits; unit++) begin
        crc_expect[unit][0] = 0;
        crc_expect[unit][1] = 0;
      end
    end else begin
      for (int unsigned unit = 0; unit < CrcUnits; unit++) begin
        int unsigned count;
        bit init;
        bit valid;
        logic [255:0] data;
        byte unsigned bytes[32];
        if (crc_out[unit] != crc_expect[unit][1]) begin
          error($sformatf(
                "rfdr_crc32 of %0d bytes gave %h, zlib %h",
                CrcWidths[unit],
                crc_out[unit],
                crc_expect[unit][1]
                ));
        end
        crc_checks++;
        init  = percent() < 4;
        valid = percent() < 70;
        count = $urandom_range(CrcWidths[unit], 1);
        for (int unsigned i = 0; i < 8; i++) data[32*i+:32] = $urandom;
        crc_expect[unit][1] = crc_expect[unit][0];
        if (init) begin
          crc_expect[unit][0] = 0;
          crc_restarts++;
        end
        if (valid) begin
          for (int unsigned i = 0; i < count; i++) bytes[i] = data[8*i+:8];
          crc_expect[unit][0] = tb_zlib_crc32(crc_expect[unit][0], bytes, count);
        end
        crc_init[unit]  <= init;
        crc_valid[unit] <= valid;
        crc_data[unit]  <= data;
        crc_count[unit] <= 6'(count);
      end
    end
  end

  task automatic randomize_knobs(input bit slow);
    int unsigned choice;
    rec_rate    = (percent() < 50) ? 100 : $urandom_range(100, 10);
    pay_rate    = (percent() < 50) ? 100 : $urandom_range(100, 20);
    stg_rate    = (percent() < 30) ? 100 : $urandom_range(100, 10);
    rpt_rate    = (percent() < 50) ? 100 : $urandom_range(100, 5);
    cpl_rate    = (percent() < 50) ? 100 : $urandom_range(100, 5);
    abort_rate  = (percent() < 50) ? 100 : $urandom_range(100, 5);
    prog_rate   = $urandom_range(100, 1);
    err_rate    = $urandom_range(15, 2);
    marker_rate = $urandom_range(30, 5);
    ahead       = $urandom_range(3, 1);
    choice      = percent();
    // small windows that open a few bytes at a time put admit_pos inside headers and crcs
    prog_step   = 4096;
    length_cap  = MaxPayload;
    if (slow) begin
      window = $urandom_range(96, 64);
      prog_step = $urandom_range(8, 1);
      prog_rate = $urandom_range(50, 10);
      length_cap = 600;
    end else if (choice < 25) window = $urandom_range(256, 64);
    else if (choice < 50) window = $urandom_range(8192, 257);
    else window = $urandom_range(MaxWindow, 8193);
  endtask

  task automatic wait_drained();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (gen_budget == 0 && seq_queue.size() == 0 && flight.size() == 0 &&
          abort_pending.size() == 0 && rpt_expect.size() == 0 && abort_expect.size() == 0 &&
          !rec_valid && idle)
        quiet++;
      else quiet = 0;
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned records;
    int unsigned reset_count;
    int unsigned latency_records;

    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("records=%d", records)) records = 1500;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 4;
    verbose = $test$plusargs("verbose");
    process::self().srandom(seed);

    begin
      int unsigned count;
      count = 0;
      for (int unsigned value = 0; value < 256; value++) begin
        if ($countones(8'(value)) == 3 && count < 56) begin
          hsiao_columns[count] = 8'(value);
          count++;
        end
      end
    end

    errors = 0;
    header_waits = 0;
    crc_waits = 0;
    cycle = 0;
    last_progress = 0;
    resets = 0;
    resets_in_record = 0;
    early_offers = 0;
    gen_budget = 0;
    next_lsn = $urandom;
    phase = PhaseRandom;
    use_fixed_len = 1'b0;
    latency_last_min = 1 << 30;
    latency_last_max = 0;
    latency_first_min = 1 << 30;
    latency_first_max = 0;
    latency_marker_min = 1 << 30;
    latency_marker_max = 0;
    foreach (stage_known[i]) stage_known[i] = 1'b0;
    randomize_knobs(1'b0);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random traffic, with resets in mid-record
    $display("random phase: %0d records, seed %0d", records, seed);
    for (int unsigned batch = 0; batch < records / 100; batch++) begin
      randomize_knobs(batch % 4 == 2);
      gen_budget = 100;
      for (int unsigned k = 0; k < reset_count; k++) begin
        if (batch == (k + 1) * (records / 100) / (reset_count + 1)) begin
          repeat ($urandom_range(400, 20)) @(posedge clk);
          if (flight.size() > 0) resets_in_record++;
          pulse_reset();
        end
      end
      while (gen_budget > 0) @(posedge clk);
    end
    wait_drained();
    if (resets != reset_count)
      error($sformatf("%0d resets applied, %0d planned", resets, reset_count));

    // latency, one record at a time without backpressure
    phase = PhaseLatency;
    rec_rate = 100;
    pay_rate = 100;
    stg_rate = 100;
    rpt_rate = 100;
    cpl_rate = 100;
    abort_rate = 100;
    prog_rate = 100;
    prog_step = 4096;
    length_cap = MaxPayload;
    err_rate = 0;
    marker_rate = 10;
    window = MaxWindow;
    ahead = 1;
    latency_records = 0;
    latency_samples = 0;
    for (int unsigned k = 0; k < 96; k++) begin
      gen_budget = 1;
      use_fixed_len = 1'b1;
      fixed_len = (k < 64) ? k % 8 + 1 : $urandom_range(600, 9);
      wait_drained();
      latency_records++;
    end
    use_fixed_len = 1'b0;

    // throughput on long records
    phase = PhaseThroughput;
    marker_rate = 0;
    err_rate = 0;
    ahead = 3;
    use_fixed_len = 1'b1;
    for (int unsigned run = 0; run < 2; run++) begin
      // the second run leaves the staging port to another client on every other cycle
      stg_rate = (run == 0) ? 100 : 0;
      tput_bytes = 0;
      tput_bound = 0;
      tput_records = 0;
      fixed_len = 4096;
      tput_start = cycle;
      gen_budget = 40;
      wait_drained();
      $display(
          "throughput, staging ready %s: %0d records of %0d B, %0d B in %0d cycles, %.3f B/cycle (bound %0d cycles)",
          (run == 0) ? "always" : "every other cycle", tput_records, fixed_len, tput_bytes,
          tput_end - tput_start, real'(tput_bytes) / real'(tput_end - tput_start), tput_bound);
      if (tput_end - tput_start > tput_bound + 64)
        error("more than one bubble per record on long records");
    end

    // coverage
    begin
      int unsigned hit;
      hit = 0;
      foreach (align_cover[a, o]) if (align_cover[a][o]) hit++;
      $display("alignment bins (addr_lo x stream offset): %0d of %0d", hit, Alignments * Offsets);
      if (hit != Alignments * Offsets) error("not every alignment was covered");
    end

    $display(
        "records: %0d host (%0d empty, %0d over 16 KiB, longest %0d B, %0d with read errors), %0d abort markers, %0d commits, %0d end-of-burst",
        made_host, made_empty, made_large, max_len, made_err, made_abort, made_commit, made_eob);
    $display(
        "checked: %0d records staged, %0d bytes compared in staging (%0d overwritten by later ones), %0d reports, %0d completions, %0d abort requests, %0d resets (%0d with records in flight, %0d with a record offered as reset ended)",
        staged_records, bytes_checked, bytes_overwritten, rpt_checked, cpl_checked, aborts_checked,
        resets, resets_in_record, early_offers);
    $display("crc engine: %0d comparisons with zlib, %0d restarts", crc_checks, crc_restarts);
    $display("admission held a payload beat on %0d cycles, a header on %0d, a crc on %0d",
             admit_stalls, header_waits, crc_waits);
    $display(
        "latency (%0d records): last payload beat to staged_pos %0d..%0d cycles, single-beat record first beat to staged_pos %0d..%0d, empty record accepted to staged_pos %0d..%0d",
        latency_samples, latency_last_min, latency_last_max, latency_first_min, latency_first_max,
        latency_marker_min, latency_marker_max);

    if (made_err == 0 || made_abort == 0 || made_commit == 0 || made_eob == 0 || made_empty == 0 ||
        max_len != MaxPayload || latency_samples == 0 || header_waits == 0 || crc_waits == 0)
      error("a record class was not exercised");
    tb_unit_pkg::finish_test(errors);
  end

  initial begin
    int unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20_000_000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", limit);
    $fatal(1);
  end

endmodule
