module tb_rfdr_sequencer;
  import rfdr_pkg::*;

  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned ScanCycles = 40;

  typedef struct {
    desc_t desc;
    int    index;
  } sent_t;

  typedef struct {
    rec_cmd_t rec;
    int       index;
  } stream_t;

  typedef struct {
    int       index;
    cpl_req_t cpl;
  } done_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  // sequencer and tracker ports
  logic desc_valid;
  logic desc_ready;
  desc_t desc;
  logic desc_append;
  logic desc_stop;
  logic ring_append;
  mode_t mode;
  logic quiesced;
  logic gen_open;
  logic gen_request;
  logic mode_adopt;
  logic media_fault;
  lsn_t next_lsn;
  logic lsn_wr;
  lsn_t lsn_wdata;
  logic mode_set;
  mode_t mode_new;
  logic mode_busy;
  logic scan_valid;
  logic scan_ready;
  scan_cmd_t scan_cmd;
  logic scan_busy;
  logic pay_cmd_valid;
  logic pay_cmd_ready;
  pay_cmd_t pay_cmd;
  logic rec_valid;
  logic rec_ready;
  rec_cmd_t rec;
  logic abort_valid;
  logic abort_ready;
  abort_req_t abort_req;
  logic barrier_valid;
  logic barrier_ready;
  barrier_t barrier;
  logic commit_req;
  logic commit_done;
  pos_t commit_end;
  pos_t seq_pos;
  logic append_waiting;
  logic stripe_tight;
  pos_t prog_pos;
  pos_t staged_pos;
  logic writer_idle;
  pos_t admit_pos;
  pos_t fetch_pos;
  logic seq_cpl_valid;
  logic seq_cpl_ready;
  cpl_req_t seq_cpl;
  logic seq_idle;
  logic barrier_cpl_valid;
  logic barrier_cpl_ready;
  cpl_req_t barrier_cpl;
  logic barrier_idle;

  // knobs set per phase
  int unsigned rec_ready_pct;
  int unsigned pay_ready_pct;
  int unsigned cpl_ready_pct;
  int unsigned desc_gap_pct;
  int unsigned program_cycles;
  int unsigned abort_pct;
  int abort_tag;
  bit instant_framer;
  bit hold_staged;

  rfdr_sequencer u_seq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .desc_valid_i    (desc_valid),
      .desc_ready_o    (desc_ready),
      .desc_i          (desc),
      .desc_append_i   (desc_append),
      .desc_stop_i     (desc_stop),
      .ring_append_i   (ring_append),
      .mode_i          (mode),
      .quiesced_i      (quiesced),
      .fault_start_i   (fault_start),
      .next_lsn_o      (next_lsn),
      .lsn_wr_i        (lsn_wr),
      .lsn_wdata_i     (lsn_wdata),
      .mode_set_o      (mode_set),
      .mode_new_o      (mode_new),
      .mode_busy_i     (mode_busy),
      .gen_open_i      (gen_open),
      .gen_request_o   (gen_request),
      .mode_adopt_o    (mode_adopt),
      .scan_valid_o    (scan_valid),
      .scan_ready_i    (scan_ready),
      .scan_o          (scan_cmd),
      .scan_busy_i     (scan_busy),
      .pay_cmd_valid_o (pay_cmd_valid),
      .pay_cmd_ready_i (pay_cmd_ready),
      .pay_cmd_o       (pay_cmd),
      .rec_valid_o     (rec_valid),
      .rec_ready_i     (rec_ready),
      .rec_o           (rec),
      .abort_valid_i   (abort_valid),
      .abort_ready_o   (abort_ready),
      .abort_i         (abort_req),
      .barrier_valid_o (barrier_valid),
      .barrier_ready_i (barrier_ready),
      .barrier_o       (barrier),
      .commit_req_i    (commit_req),
      .commit_done_o   (commit_done),
      .commit_end_o    (commit_end),
      .seq_pos_o       (seq_pos),
      .append_waiting_o(append_waiting),
      .stripe_tight_o  (stripe_tight),
      .prog_pos_i      (prog_pos),
      .writer_idle_i   (writer_idle),
      .admit_pos_o     (admit_pos),
      .fetch_pos_o     (fetch_pos),
      .cpl_valid_o     (seq_cpl_valid),
      .cpl_ready_i     (seq_cpl_ready),
      .cpl_o           (seq_cpl),
      .idle_o          (seq_idle)
  );

  rfdr_barrier_tracker u_tracker (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .mode_i          (mode),
      .barrier_valid_i (barrier_valid),
      .barrier_ready_o (barrier_ready),
      .barrier_i       (barrier),
      .seq_pos_i       (seq_pos),
      .append_waiting_i(append_waiting),
      .stripe_tight_i  (stripe_tight),
      .commit_req_o    (commit_req),
      .commit_done_i   (commit_done),
      .commit_end_i    (commit_end),
      .staged_pos_i    (staged_pos),
      .prog_pos_i      (prog_pos),
      .media_fault_i   (media_fault),
      .cpl_valid_o     (barrier_cpl_valid),
      .cpl_ready_i     (barrier_cpl_ready),
      .cpl_o           (barrier_cpl),
      .idle_o          (barrier_idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic pos_t align_line(input pos_t pos);
    return (pos + pos_t'(LineBytes - 1)) & ~pos_t'(LineBytes - 1);
  endfunction

  function automatic bit earlier(input pos_t a, input pos_t b);
    return $signed(a - b) < 0;
  endfunction

  function automatic int unsigned capacity_for(input logic [2:0] lanes);
    return 32'(lanes) * UnitBodyBytes;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // record of everything that crossed the ports
  sent_t sent[$];
  stream_t stream[$];
  done_t seq_done[$];
  done_t barrier_done[$];
  int tag_index[int];

  scan_cmd_t scan_seen[int];
  int scans_taken;
  int host_records;
  int mode_marks[$];
  logic fault_start;

  // register file model: mode, quiesced one cycle behind the idle flags
  logic framer_idle;
  logic scanner_idle;
  int unsigned scan_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode     <= '{lanes: 3'd1, segment_kib: 16'd256, group_commit: 32'd0, epoch: 16'd0};
      quiesced <= 1'b1;
    end else begin
      if (mode_set || mode_adopt) mode <= mode_new;
      quiesced <= media_fault || (seq_idle && barrier_idle && framer_idle && writer_idle &&
                                  scanner_idle);
    end
  end

  // space manager model: busy from the cycle after a mode command until the generation is placed,
  // for a few cycles or for mode_hold_cycles when the checkpoint holds it
  int unsigned mode_hold_cycles;
  int unsigned mode_hold_left;
  int unsigned mode_set_cycle;
  int unsigned mode_done_cycle;
  bit mode_busy_seen;
  int mode_waits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_busy <= 1'b0;
      mode_hold_left = 0;
    end else if (mode_set) begin
      mode_busy <= 1'b1;
      mode_hold_left = (mode_hold_cycles != 0) ? mode_hold_cycles : $urandom_range(6, 3);
    end else if (mode_hold_left > 1) begin
      mode_hold_left--;
    end else begin
      mode_hold_left = 0;
      mode_busy <= 1'b0;
    end
  end

  // A generation is open from reset unless a phase closes it, as a head write does. A request
  // opens one after open_delay cycles, and nothing is programmed while none is open.
  bit gen_closed;
  int unsigned open_delay;
  int unsigned open_left;
  int gen_requests;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_open <= 1'b1;
      open_left = 0;
    end else if (mode_set) begin
      gen_open <= 1'b1;
    end else if (gen_closed) begin
      gen_open <= 1'b0;
      gen_closed = 0;
    end else if (gen_request && !gen_open) begin
      if (open_left == 0) gen_requests++;
      open_left++;
      if (open_left > open_delay) begin
        gen_open  <= 1'b1;
        open_left = 0;
      end
    end
  end

  int mode_sets;

  always @(posedge clk) begin
    if (rst_n && mode_set) mode_sets++;
  end

  // nothing moves while the mode command waits, and it completes only once the model is done
  always @(posedge clk) begin
    if (rst_n && mode_set) begin
      mode_set_cycle = cycle;
      mode_busy_seen = 0;
    end
    if (rst_n && mode_busy) mode_busy_seen = 1;
    if (rst_n && (mode_set || mode_busy) && (u_seq.cpl_push || u_seq.rec_push || u_seq.pay_push ||
                                             barrier_valid || scan_valid)) begin
      $display("ERROR: dispatch while a mode command waits for the space manager");
      errors++;
    end
    if (rst_n && (mode_set || mode_adopt) && (rec_valid || pay_cmd_valid)) begin
      $display("ERROR: mode command accepted with records waiting for the framer");
      errors++;
    end
    if (rst_n && u_seq.cpl_push && u_seq.cpl_push_data.opcode == OpMode[3:0] &&
        u_seq.cpl_push_data.status == StsOk) begin
      if (!mode_busy_seen) begin
        $display("ERROR: mode command completed before the space manager took it");
        errors++;
      end
      mode_done_cycle = cycle;
      mode_waits++;
    end
  end

  // scanner model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_left <= 0;
    end else if (scan_valid && scan_ready) begin
      scan_left <= ScanCycles;
      scan_seen[int'(scan_cmd.tag)] = scan_cmd;
      scans_taken++;
    end else if (scan_left != 0) begin
      scan_left <= scan_left - 1;
    end
  end

  assign scanner_idle = scan_left == 0;
  assign scan_busy = !scanner_idle;

  // stripe writer model state
  pos_t stripe_start;
  int unsigned capacity;
  pos_t closed[$];
  int unsigned program_left;
  bit programming;
  pos_t programming_to;
  pos_t last_wr_pos;
  int full_closes;
  int eob_closes;
  int idle_closes;


  // framer model: takes records and payload commands, writes at 8 bytes a cycle below admit_pos
  rec_cmd_t rec_queue[$];
  pay_cmd_t pay_queue[$];
  pos_t wr_pos;
  pos_t cursor;
  bit writing;
  rec_cmd_t current;
  logic abort_pending;

  assign abort_valid = abort_pending;

  always @(posedge clk) begin
    rec_ready <= chance(rec_ready_pct);
    pay_cmd_ready <= chance(pay_ready_pct);
    seq_cpl_ready <= chance(cpl_ready_pct);
    barrier_cpl_ready <= chance(cpl_ready_pct);
    scan_ready <= chance(50);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_queue.delete();
      pay_queue.delete();
      wr_pos  = '0;
      writing = 0;
      abort_pending <= 1'b0;
      writer_reset();
    end else begin
      if (rec_valid && rec_ready) begin
        rec_queue.push_back(rec);
        stream.push_back('{rec: rec, index: -1});
        if (rec.rtype < RecCommit) host_records++;
      end
      if (pay_cmd_valid && pay_cmd_ready) pay_queue.push_back(pay_cmd);
      if (abort_valid && abort_ready) abort_pending <= 1'b0;

      if (!writing && rec_queue.size() != 0) begin
        current = rec_queue[0];
        if (current.rtype >= RecCommit || current.len == 0 || pay_queue.size() != 0) begin
          void'(rec_queue.pop_front());
          if (current.rtype < RecCommit && current.len != 0) begin
            if (pay_queue[0].pos != current.pos + pos_t'(HeaderBytes) ||
                pay_queue[0].len != current.len || pay_queue[0].addr[2:0] != current.addr_lo) begin
              $display("ERROR: payload command %p does not match record %p", pay_queue[0], current);
              errors++;
            end
            void'(pay_queue.pop_front());
          end
          writing = 1;
          cursor  = current.pos;
          wr_pos  = current.pos;
        end
      end

      if (writing) begin
        pos_t stop;
        stop = current.pos + pos_t'(RecOverhead) + pos_t'(current.len);
        if (instant_framer) begin
          cursor = stop;
        end else begin
          cursor = earlier(cursor + 8, stop) ? cursor + 8 : stop;
          if ((current.rtype < RecCommit || current.rtype == RecAbort) && earlier(
                  admit_pos, cursor
              )) begin
            cursor = earlier(admit_pos, wr_pos) ? wr_pos : admit_pos;
          end
        end
        wr_pos = cursor;
        if (cursor == stop) begin
          writing = 0;
          if (current.rtype < RecCommit && current.len != 0 && !abort_pending &&
              (chance(abort_pct) || int'(current.tag) == abort_tag)) begin
            abort_pending <= 1'b1;
            abort_req <= '{stream: current.stream, lsn: current.lsn};
          end
        end
      end
      writer_step();
    end
    // the models drive the units through registers, so both sample the same values
    // a full completion ring holds the append completions, and staged_pos with them
    if (!hold_staged) staged_pos <= wr_pos;
    framer_idle <= rec_queue.size() == 0 && !writing && !abort_pending;
    writer_idle <= !programming && closed.size() == 0;
  end

  // stripe writer model: closes full and end-of-burst stripes, programs them one at a time

  task automatic writer_reset();
    stripe_start = '0;
    capacity = UnitBodyBytes;
    closed.delete();
    programming = 0;
    last_wr_pos = '0;
    prog_pos <= '0;
    media_fault <= 1'b0;
  endtask

  // runs after the framer model in the same clock edge
  task automatic writer_step();
    begin
      // full closes as the written position passes the stripe end
      while (!earlier(
          wr_pos, stripe_start + pos_t'(capacity)
      )) begin
        closed.push_back(stripe_start + pos_t'(capacity));
        stripe_start += pos_t'(capacity);
        full_closes++;
      end
      if (!writing && current.rtype == RecEob && wr_pos != last_wr_pos &&
          wr_pos != stripe_start) begin
        closed.push_back(align_line(wr_pos));
        stripe_start = align_line(wr_pos);
        eob_closes++;
      end
      last_wr_pos = wr_pos;

      if (media_fault) begin
        closed.delete();
        programming = 0;
        prog_pos <= (!writing && current.rtype == RecEob) ? align_line(wr_pos) : wr_pos;
      end else if (programming) begin
        if (program_left != 0) begin
          program_left--;
        end else begin
          prog_pos <= programming_to;
          programming = 0;
        end
      end else if (closed.size() != 0 && gen_open) begin
        programming = 1;
        programming_to = closed.pop_front();
        program_left = program_cycles;
      end

      if (mode_set) begin
        stripe_start = align_line(wr_pos);
        capacity = capacity_for(mode_new.lanes);
        prog_pos <= align_line(wr_pos);
        media_fault <= 1'b0;
      end else if (fault_start) begin
        media_fault <= 1'b1;
      end
    end
  endtask

  // checks where records are sequenced: admission and the close before a record on an idle log
  pos_t push_pos;
  pos_t push_stripe;
  int unsigned push_capacity;
  int idle_close_checks;
  int commit_room_checks;
  bit idle_at_push[int];

  // room left after a record in the stripe where it ends, over as many stripe ends as it crosses
  function automatic int end_room(input pos_t stripe, input int unsigned capacity, input pos_t stop);
    for (int unsigned k = 1; k <= 64; k++) begin
      if (!earlier(stripe + pos_t'(k * capacity), stop)) return int'(stripe + pos_t'(k * capacity) - stop);
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_pos = '0;
      push_stripe = '0;
      push_capacity = UnitBodyBytes;
    end else begin
      if (u_seq.rec_push) begin
        rec_cmd_t r;
        pos_t stop;
        r = u_seq.rec_push_data;
        stop = r.pos + pos_t'(RecOverhead) + pos_t'(r.len);
        if (r.rtype < RecCommit) begin
          if (earlier(fetch_pos, r.pos + pos_t'(HeaderBytes))) begin
            $display("ERROR: record at %0h sequenced above fetch_pos %0h", r.pos, fetch_pos);
            errors++;
          end
          // a record that leaves no commit room from an empty stripe either is placed behind
          if (writer_idle && r.pos != push_stripe &&
              32'(r.len) + 2 * RecOverhead <= push_capacity &&
              earlier(
                  push_stripe + pos_t'(push_capacity), stop
              )) begin
            $display("ERROR: record at %0h crosses the stripe end on an idle log", r.pos);
            errors++;
          end
          if (writer_idle && r.pos != push_stripe) idle_close_checks++;
          idle_at_push[int'(r.tag)] = writer_idle;
          // a record may end where no commit fits only if it would from an empty stripe too
          if (r.pos != push_stripe) begin
            int room;
            int fresh;
            room  = end_room(push_stripe, push_capacity, stop);
            fresh = end_room(r.pos, push_capacity, r.pos + pos_t'(RecOverhead) + pos_t'(r.len));
            if (room >= 0 && room < int'(RecOverhead) && !(fresh >= 0 && fresh < int'(RecOverhead)))
            begin
              $display("ERROR: record at %0h ends %0d bytes before its stripe end", r.pos, room);
              errors++;
            end
            if (room >= 0 && room < int'(3 * RecOverhead)) commit_room_checks++;
          end
          if (media_fault) begin
            $display("ERROR: record at %0h sequenced in media fault", r.pos);
            errors++;
          end
        end
        while (!earlier(
            stop, push_stripe + pos_t'(push_capacity)
        )) begin
          push_stripe += pos_t'(push_capacity);
        end
        push_pos = stop;
        if (r.rtype == RecEob) begin
          push_pos = align_line(stop);
          push_stripe = push_pos;
        end
      end
      if (mode_set) begin
        push_pos = align_line(push_pos);
        push_stripe = push_pos;
        push_capacity = capacity_for(mode_new.lanes);
      end
    end
  end

  // port monitors
  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) begin
      tag_index[int'(desc.tag)] = sent.size();
      sent.push_back('{desc: desc, index: sent.size()});
    end
    // every record sequenced before a mode command has reached the framer when it is accepted
    if (rst_n && (mode_set || mode_adopt)) mode_marks.push_back(stream.size());
    if (rst_n && seq_cpl_valid && seq_cpl_ready) begin
      seq_done.push_back('{index: tag_index[int'(seq_cpl.tag)], cpl: seq_cpl});
    end
    if (rst_n && barrier_cpl_valid && barrier_cpl_ready) begin
      barrier_done.push_back('{index: tag_index[int'(barrier_cpl.tag)], cpl: barrier_cpl});
      check_barrier_time(barrier_cpl);
    end
  end

  // a barrier completion must find its cover staged, or a commit after the cover programmed
  task automatic check_barrier_time(input cpl_req_t cpl);
    int cover_at;
    bit found;
    if (cpl.status != StsOk) return;
    cover_at = -1;
    for (int i = stream.size() - 1; i >= 0; i--) begin
      if (stream[i].rec.rtype < RecCommit && stream[i].rec.lsn == cpl.result && tag_index.exists(
              int'(stream[i].rec.tag)
          ) && tag_index[int'(stream[i].rec.tag)] < tag_index[int'(cpl.tag)]) begin
        cover_at = i;
        break;
      end
    end
    if (cpl.opcode == OpLazy[3:0]) begin
      if (cover_at >= 0 && earlier(
              staged_pos,
              stream[cover_at].rec.pos + pos_t'(RecOverhead) + pos_t'(stream[cover_at].rec.len)
          )) begin
        $display("ERROR: lazy barrier %0d completed before its cover was staged", cpl.tag);
        errors++;
      end
      return;
    end
    found = 0;
    for (int i = cover_at + 1; i < stream.size(); i++) begin
      if (stream[i].rec.rtype == RecCommit && !earlier(
              prog_pos, stream[i].rec.pos + pos_t'(RecOverhead)
          )) begin
        found = 1;
      end
    end
    if (!found) begin
      $display(
          "ERROR: durable barrier %0d completed before a commit after its cover was programmed",
          cpl.tag);
      errors++;
    end
  endtask

  // descriptor source
  int next_tag;
  desc_t pending_desc[$];

  function automatic bit host_append(input desc_t d);
    return d.opcode == OpAppend && d.ident[3:0] < RecCommit;
  endfunction

  function automatic bit mode_or_scan(input desc_t d);
    return d.opcode == OpMode || d.opcode == OpScan;
  endfunction

  // The source stands for the rings, which hold every descriptor not yet taken. Their flag says
  // that an append comes before any mode or scan command among them, a cycle late.
  function automatic bit ring_append_ahead();
    if (desc_valid && mode_or_scan(desc)) return 0;
    if (desc_valid && host_append(desc)) return 1;
    foreach (pending_desc[i]) begin
      if (mode_or_scan(pending_desc[i])) return 0;
      if (host_append(pending_desc[i])) return 1;
    end
    return 0;
  endfunction

  assign desc_append = host_append(desc);
  assign desc_stop   = mode_or_scan(desc);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid  <= 1'b0;
      ring_append <= 1'b0;
    end else begin
      ring_append <= ring_append_ahead();
      if (desc_valid && desc_ready) desc_valid <= 1'b0;
      if ((!desc_valid || desc_ready) && pending_desc.size() != 0 && !chance(desc_gap_pct)) begin
        desc <= pending_desc.pop_front();
        desc_valid <= 1'b1;
      end
    end
  end

  function automatic desc_t make_desc(input logic [7:0] opcode);
    desc_t d;
    d = '0;
    d.opcode = opcode;
    d.tag = 16'(next_tag);
    next_tag++;
    return d;
  endfunction

  task automatic post_append(input int unsigned len, input logic [3:0] rtype);
    desc_t d;
    d = make_desc(OpAppend);
    d.ident = {4'($urandom_range(15, 0)), rtype};
    d.w1 = 32'(len);
    d.w2 = $urandom();
    pending_desc.push_back(d);
  endtask

  task automatic post(input logic [7:0] opcode);
    pending_desc.push_back(make_desc(opcode));
  endtask

  task automatic post_mode(input logic [2:0] lanes, input logic [15:0] segment_kib,
                           input logic [31:0] group_commit, input logic [15:0] epoch);
    desc_t d;
    d = make_desc(OpMode);
    d.w1 = {segment_kib, 13'd0, lanes};
    d.w2 = group_commit;
    d.w3 = {16'd0, epoch};
    pending_desc.push_back(d);
  endtask

  task automatic post_random(input int unsigned count, input int unsigned max_len);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned pick;
      pick = $urandom_range(99, 0);
      if (pick < 70) begin
        int unsigned len;
        len = chance(5) ? $urandom_range(max_len * 8, 0) : $urandom_range(max_len, 0);
        post_append(len, chance(5) ? 4'($urandom_range(15, 12)) : 4'($urandom_range(11, 0)));
      end else if (pick < 84) post(OpDurable);
      else if (pick < 95) post(OpLazy);
      else if (pick < 97) post(8'($urandom_range(255, 5)));
      else if (pick < 99) post_mode(3'd2, 16'd512, 32'd1024, 16'd3);
      else post(OpScan);
    end
  endtask

  string phase;

  task automatic wait_drained(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!(pending_desc.size() == 0 && !desc_valid && quiesced && seq_idle && barrier_idle &&
             !seq_cpl_valid && !barrier_cpl_valid && sent.size() == seq_done.size() +
             barrier_done.size() + host_records + scans_taken)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $display("ERROR: %s: no progress for %0d cycles (%0d sent, %0d records, %0d + %0d done)",
                 phase, limit, sent.size(), host_records, seq_done.size(), barrier_done.size());
        $display("  quiesced %0d, idle: sequencer %0d tracker %0d framer %0d writer %0d", quiesced,
                 seq_idle, barrier_idle, framer_idle, writer_idle);
        $display("  seq_pos %0h, prog_pos %0h, wr_pos %0h", seq_pos, prog_pos, wr_pos);
        for (int i = (stream.size() > 4 ? stream.size() - 4 : 0); i < stream.size(); i++) begin
          $display("  record type %0h len %0d lsn %0h pos %0h", stream[i].rec.rtype,
                   stream[i].rec.len, stream[i].rec.lsn, stream[i].rec.pos);
        end
        $display("  stripe start %0h, desc valid %0d ready %0d pending %0d", stripe_start,
                 desc_valid, desc_ready, pending_desc.size());
        $display("  head %0d kind %0d tag %0d, durable open %0d, tight %0d, room %0d, dispatch %b",
                 u_seq.head_valid_q, u_seq.head_q.kind, u_seq.head_q.desc.tag,
                 u_seq.durable_open_q, u_seq.tight, u_seq.u_stream.room_q, u_seq.dispatch);
        for (int i = sent.size() - 4; i < sent.size(); i++) begin
          $display("  descriptor %0d opcode %0d tag %0d ident %0h", i, sent[i].desc.opcode,
                   sent[i].desc.tag, sent[i].desc.ident);
        end
        if (barrier_done.size() != 0) begin
          $display("  last barrier completion tag %0d status %0d result %0h",
                   barrier_done[$].cpl.tag, barrier_done[$].cpl.status, barrier_done[$].cpl.result);
        end
        if (seq_done.size() != 0) begin
          $display("  last sequencer completion tag %0d status %0d", seq_done[$].cpl.tag,
                   seq_done[$].cpl.status);
        end
        errors++;
        return;
      end
    end
  endtask

  // expected results, computed from the descriptors in order
  lsn_t model_lsn;
  lsn_t model_cover;
  bit model_has_cover;
  mode_t model_mode;
  int checked_sent;
  int checked_stream;
  int checked_seq;
  int checked_barrier;
  pos_t model_pos;
  pos_t model_stripe;
  int unsigned model_capacity;
  bit model_eob_next;
  int stats_tight;
  int stats_not_quiesced;
  int stats_modes;
  int stats_scans;

  task automatic check_phase(input bit fault_phase);
    int record_at;
    int seq_at;
    int barrier_at;
    int open_durable;
    record_at    = checked_stream;
    seq_at       = checked_seq;
    barrier_at   = checked_barrier;
    open_durable = 0;

    for (int s = checked_sent; s < sent.size(); s++) begin
      desc_t d;
      d = sent[s].desc;
      if (d.opcode == OpAppend) begin
        // a host append is a record unless the media fault took it, a reserved one never is
        int host_at;
        host_at = record_at;
        while (host_at < stream.size() && stream[host_at].rec.rtype >= RecCommit) host_at++;
        if (d.ident[3:0] < RecCommit && host_at < stream.size() &&
            stream[host_at].rec.tag == d.tag) begin
          rec_cmd_t r;
          // records between two host records are placed with the second, the lenient choice
          while (record_at < host_at) begin
            check_stream_entry(record_at, open_durable);
            record_at++;
          end
          r = stream[record_at].rec;
          if (r.lsn != model_lsn || r.rtype != d.ident[3:0] || r.stream != d.ident[7:4] ||
              r.len != d.w1[15:0] || r.addr_lo != d.w2[2:0]) begin
            $display("ERROR: record %p for descriptor %0d, expected lsn %0d", r, s, model_lsn);
            errors++;
          end
          check_stream_entry(record_at, open_durable);
          record_at++;
          model_cover = model_lsn;
          model_has_cover = 1;
          model_lsn++;
        end else if (d.ident[3:0] >= RecCommit) begin
          expect_seq(seq_at, s, StsReservedType, 0);
          seq_at++;
        end else begin
          expect_seq(seq_at, s, refused_at(seq_at, s) ? StsNoGeneration : StsMediaError, 0);
          seq_at++;
        end
      end else if ((d.opcode == OpDurable || d.opcode == OpLazy) && refused_at(seq_at, s)) begin
        // a barrier refused with no generation open completes ahead of the barriers in flight
        expect_seq(seq_at, s, StsNoGeneration, 0);
        seq_at++;
      end else if (d.opcode == OpDurable || d.opcode == OpLazy) begin
        cpl_req_t c;
        if (barrier_at >= barrier_done.size() || barrier_done[barrier_at].index != s) begin
          $display("ERROR: barrier %0d completed out of order", d.tag);
          errors++;
        end else begin
          c = barrier_done[barrier_at].cpl;
          if (c.opcode != d.opcode[3:0] || c.result != (model_has_cover ? model_cover : '0) ||
              !(c.status == StsOk || (c.status == StsMediaError && fault_phase))) begin
            $display("ERROR: barrier completion %p, expected cover %0d (%0d)", c, model_cover,
                     model_has_cover);
            errors++;
          end
          if (d.opcode == OpDurable && c.status == StsOk) open_durable = 1;
        end
        barrier_at++;
      end else if (d.opcode == OpMode) begin
        cpl_req_t c;
        c = (seq_at < seq_done.size()) ? seq_done[seq_at].cpl : '0;
        if (c.status == StsOk) begin
          int mark;
          mark = (mode_marks.size() != 0) ? mode_marks.pop_front() : 0;
          while (record_at < mark) begin
            check_stream_entry(record_at, open_durable);
            record_at++;
          end
          expect_seq(seq_at, s, StsOk, {model_mode.segment_kib, 13'd0, model_mode.lanes});
          if (c.w2 != model_mode.group_commit || c.w3 != {16'd0, model_mode.epoch}) begin
            $display("ERROR: mode completion %p, previous mode %p", c, model_mode);
            errors++;
          end
          model_mode = '{
              lanes: d.w1[2:0],
              segment_kib: d.w1[31:16],
              group_commit: d.w2,
              epoch: d.w3[15:0]
          };
          model_pos = align_line(model_pos);
          model_stripe = model_pos;
          model_capacity = capacity_for(d.w1[2:0]);
          stats_modes++;
        end else if (c.status == StsNotQuiesced) begin
          expect_seq(seq_at, s, StsNotQuiesced, 0);
          stats_not_quiesced++;
        end else begin
          expect_seq(seq_at, s, StsBadMode, 0);
        end
        if (c.status != StsNotQuiesced && (c.status == StsOk) != mode_valid(d)) begin
          $display("ERROR: mode %p answered %0d", d.w1, c.status);
          errors++;
        end
        seq_at++;
      end else if (d.opcode == OpScan) begin
        if (seq_at < seq_done.size() && seq_done[seq_at].index == s) begin
          expect_seq(seq_at, s, StsNotQuiesced, 0);
          seq_at++;
        end else if (!scan_seen.exists(
                int'(d.tag)
            ) || scan_seen[int'(d.tag)].dest != d.w2 || scan_seen[int'(d.tag)].result != d.w3 ||
                scan_seen[int'(d.tag)].from_position != d.w1[0]) begin
          $display("ERROR: scan %0d not handed to the scanner as posted", d.tag);
          errors++;
        end else begin
          stats_scans++;
        end
      end else begin
        expect_seq(seq_at, s, StsBadOpcode, 0);
        seq_at++;
      end
    end
    while (record_at < stream.size()) begin
      check_stream_entry(record_at, open_durable);
      record_at++;
    end
    if (seq_at != seq_done.size() || barrier_at != barrier_done.size()) begin
      $display("ERROR: %0d sequencer and %0d barrier completions unaccounted for",
               seq_done.size() - seq_at, barrier_done.size() - barrier_at);
      errors++;
    end
    checked_sent = sent.size();
    checked_stream = record_at;
    checked_seq = seq_at;
    checked_barrier = barrier_at;
  endtask

  // The monitor below checks each NO_GENERATION completion against the state it was decided in,
  // so here it is enough that the completion belongs to this descriptor.
  function automatic bit refused_at(input int at, input int s);
    return at < seq_done.size() && seq_done[at].index == s &&
        seq_done[at].cpl.status == StsNoGeneration;
  endfunction

  function automatic bit mode_valid(input desc_t d);
    bit segment;
    segment = 0;
    for (int shift = 0; shift < 8; shift++) begin
      if (d.w1[31:16] == 16'(256 << shift)) segment = 1;
    end
    return d.w1[2:0] >= 3'd1 && d.w1[2:0] <= 3'd4 && segment;
  endfunction

  task automatic expect_seq(input int at, input int s, input logic [7:0] status,
                            input logic [31:0] result);
    if (at >= seq_done.size() || seq_done[at].index != s ||
        seq_done[at].cpl.status != status || seq_done[at].cpl.result != result ||
        seq_done[at].cpl.opcode != sent[s].desc.opcode[3:0]) begin
      $display("ERROR: descriptor %0d (%p) expected status %0d result %0h, got %p", s,
               sent[s].desc.opcode, status, result, at < seq_done.size() ? seq_done[at].cpl : '0);
      errors++;
    end
  endtask

  // stream layout: packing, line alignment after end-of-burst, commit room in the open stripe
  task automatic check_stream_entry(input int at, inout int open_durable);
    rec_cmd_t r;
    pos_t stop;
    r = stream[at].rec;
    stop = r.pos + pos_t'(RecOverhead) + pos_t'(r.len);
    if (r.pos != model_pos) begin
      $display("ERROR: %s: record %0d (type %0h) at %0h, expected %0h", phase, at, r.rtype, r.pos, model_pos);
      errors++;
    end
    if (model_eob_next != (r.rtype == RecEob) && model_eob_next) begin
      $display("ERROR: commit not followed by an end-of-burst record");
      errors++;
    end
    if (r.rtype < RecCommit && open_durable != 0 && earlier(
            model_stripe + pos_t'(model_capacity) - pos_t'(2 * RecOverhead), stop
        )) begin
      $display("ERROR: record %0d (type %0h, %0d bytes at %0h) leaves no commit room in stripe %0h",
               at, r.rtype, r.len, r.pos, model_stripe);
      for (int i = tag_index[int'(r.tag)] - 6; i <= tag_index[int'(r.tag)]; i++) begin
        $display("  descriptor %0d opcode %0d tag %0d", i, sent[i].desc.opcode, sent[i].desc.tag);
      end
      for (int i = at - 6; i < at; i++) begin
        $display("  record %0d type %0h len %0d pos %0h tag %0d", i, stream[i].rec.rtype,
                 stream[i].rec.len, stream[i].rec.pos, stream[i].rec.tag);
      end
      errors++;
    end
    if (r.rtype >= RecCommit && r.lsn != model_lsn - 1'b1) begin
      $display("ERROR: %0h record carries lsn %0h, expected %0h", r.rtype, r.lsn, model_lsn - 1'b1);
      errors++;
    end
    if (r.rtype == RecCommit) open_durable = 0;
    model_eob_next = r.rtype == RecCommit;
    while (!earlier(
        stop, model_stripe + pos_t'(model_capacity)
    )) begin
      model_stripe += pos_t'(model_capacity);
    end
    model_pos = stop;
    if (r.rtype == RecEob) begin
      model_pos = align_line(stop);
      model_stripe = model_pos;
    end
  endtask

  task automatic write_lsn(input lsn_t value);
    @(negedge clk);
    lsn_wr = 1'b1;
    lsn_wdata = value;
    @(negedge clk);
    lsn_wr = 1'b0;
    model_lsn = value;
    model_has_cover = 0;
  endtask

  task automatic run_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sent.delete();
    stream.delete();
    seq_done.delete();
    barrier_done.delete();
    tag_index.delete();
    pending_desc.delete();
    mode_marks.delete();
    scan_seen.delete();
    host_records = 0;
    scans_taken = 0;
    checked_sent = 0;
    checked_stream = 0;
    checked_seq = 0;
    checked_barrier = 0;
    model_lsn = 0;
    model_has_cover = 0;
    model_pos = 0;
    model_stripe = 0;
    model_capacity = UnitBodyBytes;
    model_eob_next = 0;
    model_mode = '{lanes: 3'd1, segment_kib: 16'd256, group_commit: 32'd0, epoch: 16'd0};
  endtask

  function automatic int stream_at(input int tag, input int from);
    for (int i = from; i < stream.size(); i++) begin
      if (stream[i].rec.rtype < RecCommit && int'(stream[i].rec.tag) == tag) return i;
    end
    return -1;
  endfunction

  // record ending short of a commit at one lane, left in place because it would from an empty
  // stripe too
  task automatic place_short_end();
    int from;
    int host_from;
    int full_tag;
    int short_tag;
    int spill_tag;
    int full_at;
    int short_at;
    int spill_at;
    pos_t short_end;
    from = stream.size();
    host_from = host_records;
    rec_ready_pct = 100;
    pay_ready_pct = 100;
    desc_gap_pct = 0;
    program_cycles = 3000;

    // a full stripe, then one that keeps 10 bytes
    full_tag = next_tag;
    post_append(UnitBodyBytes - RecOverhead, 4'd1);
    short_tag = next_tag;
    post_append(UnitBodyBytes - RecOverhead - 10, 4'd2);

    // The writer must be busy with the full stripe when the third record is sequenced, because
    // on an idle log the stripe is closed before a record that does not fit in it.
    wait (!writer_idle);
    spill_tag = next_tag;
    post_append(UnitBodyBytes - RecOverhead - 1, 4'd3);

    // the barrier waits for the record, as a durable one right behind it closes the stripe too
    wait (host_records == host_from + 3);
    post(OpDurable);
    wait_drained(200000);
    check_phase(0);

    full_at  = stream_at(full_tag, from);
    short_at = stream_at(short_tag, from);
    spill_at = stream_at(spill_tag, from);
    if (full_at < 0 || short_at != full_at + 1 || spill_at < 0) begin
      $display("ERROR: short-end records missing or out of order (%0d %0d %0d)", full_at, short_at,
               spill_at);
      errors++;
      return;
    end
    if (!idle_at_push.exists(spill_tag) || idle_at_push[spill_tag]) begin
      $display("ERROR: the record after the short stripe was sequenced on an idle log");
      errors++;
    end

    // placed 10 bytes before the stripe end the record stops 11 bytes short of the next end, and
    // from an empty stripe 1 byte short of its end
    short_end = stream[short_at].rec.pos + pos_t'(RecOverhead) + pos_t'(stream[short_at].rec.len);
    if (spill_at != short_at + 1 || stream[spill_at].rec.pos != short_end) begin
      $display("ERROR: record of %0d bytes at %0h after %0d other records, expected at %0h",
               stream[spill_at].rec.len, stream[spill_at].rec.pos, spill_at - short_at - 1,
               short_end);
      errors++;
    end
    program_cycles = 200;
  endtask

  // the record of a tag, the record before it and where a record ends
  function automatic pos_t record_end(input int at);
    return stream[at].rec.pos + pos_t'(RecOverhead) + pos_t'(stream[at].rec.len);
  endfunction

  task automatic post_sequenced(input int unsigned len, input logic [3:0] rtype, output int tag);
    int records_then;
    records_then = host_records;
    tag = next_tag;
    post_append(len, rtype);
    wait (host_records == records_then + 1);
  endtask

  // Records 0 to 11 bytes short of a whole number of stripes end there from an empty stripe as
  // well, so they are placed where the stream stands. Records that cross two or more stripe ends
  // and would end short only behind another record are placed in a new stripe instead.
  int stripe_multiples;
  int behind_multiples;
  int far_closes;
  int whole_behind;

  task automatic place_stripe_multiples();
    int tag;
    int lead_tag;
    int at;
    int lead_at;
    int unsigned capacity;
    int unsigned len;
    rec_ready_pct = 100;
    pay_ready_pct = 100;
    desc_gap_pct = 0;
    instant_framer = 1;

    for (int unsigned lanes = 1; lanes <= 4; lanes++) begin
      program_cycles = 4;
      post_mode(3'(lanes), 16'd256, 32'd0, 16'(20 + lanes));
      wait_drained(100000);
      check_phase(0);
      capacity = capacity_for(3'(lanes));

      for (int unsigned stripes = 1; stripes * capacity <= 65535 + RecOverhead + 11; stripes++) begin
        for (int unsigned short_by = 0; short_by < RecOverhead; short_by++) begin
          if (stripes * capacity < RecOverhead + short_by ||
              stripes * capacity - RecOverhead - short_by > 65535) continue;
          len = stripes * capacity - RecOverhead - short_by;

          // from an empty stripe
          program_cycles = 4;
          post_sequenced(len, 4'd1, tag);
          post(OpDurable);
          wait_drained(200000);
          check_phase(0);
          at = stream_at(tag, 0);
          if (at < 1 || stream[at-1].rec.rtype != RecEob ||
              end_room(stream[at].rec.pos, capacity, record_end(at)) != int'(short_by)) begin
            $display("ERROR: %0d lanes, record of %0d bytes at %0h, expected at a stripe start",
                     lanes, len, (at < 0) ? '0 : stream[at].rec.pos);
            errors++;
          end
          stripe_multiples++;

          // Behind a 100-byte record. A record that fits in a stripe is placed behind it only
          // while the writer is busy, so a full stripe goes first and takes 3,000 cycles.
          if (stripes == 1) begin
            program_cycles = 3000;
            post_sequenced(capacity - RecOverhead, 4'd2, lead_tag);
            wait (!writer_idle);
          end
          post_sequenced(100, 4'd3, lead_tag);
          post_sequenced(len, 4'd4, tag);
          post(OpDurable);
          wait_drained(200000);
          check_phase(0);
          lead_at = stream_at(lead_tag, 0);
          at = stream_at(tag, 0);
          if (lead_at < 0 || at != lead_at + 1 || stream[at].rec.pos != record_end(lead_at)) begin
            $display("ERROR: %0d lanes, record of %0d bytes not placed behind the one before it",
                     lanes, len);
            errors++;
          end
          behind_multiples++;
        end
      end

      // Behind a record that leaves 5 bytes of its stripe, a record of whole stripes ends 5 bytes
      // short, as it ends at a stripe end from an empty stripe.
      for (int unsigned stripes = 2; stripes * capacity <= 65535 + RecOverhead; stripes++) begin
        post_sequenced(capacity - RecOverhead - 5, 4'd6, lead_tag);
        post_sequenced(stripes * capacity - RecOverhead, 4'd7, tag);
        post(OpDurable);
        wait_drained(200000);
        check_phase(0);
        lead_at = stream_at(lead_tag, 0);
        at = stream_at(tag, 0);
        if (lead_at < 0 || at != lead_at + 1 || stream[at].rec.pos != record_end(lead_at)) begin
          $display("ERROR: %0d lanes, record of %0d stripes not placed behind the one before it",
                   lanes, stripes);
          errors++;
        end
        whole_behind++;
      end

      // behind a 100-byte record, ending 0, 5 or 11 bytes short after two or more stripe ends
      program_cycles = 4;
      for (int unsigned stripes = 3; stripes <= 16; stripes++) begin
        for (int unsigned pick = 0; pick < 3; pick++) begin
          int unsigned short_by;
          short_by = (pick == 0) ? 0 : (pick == 1) ? 5 : 11;
          len = (capacity - 100 - RecOverhead) + (stripes - 1) * capacity - RecOverhead - short_by;
          if (len > 65535) continue;
          post_sequenced(100, 4'd3, lead_tag);
          post_sequenced(len, 4'd5, tag);
          post(OpDurable);
          wait_drained(200000);
          check_phase(0);
          lead_at = stream_at(lead_tag, 0);
          at = stream_at(tag, 0);
          if (lead_at < 0 || at != lead_at + 2 || stream[at-1].rec.rtype != RecEob) begin
            $display("ERROR: %0d lanes, record of %0d bytes ending %0d bytes short placed %s",
                     lanes, len, short_by, "without a close before it");
            errors++;
          end
          far_closes++;
        end
      end
    end
    instant_framer = 0;
    program_cycles = 200;
    $display("stripe multiples: %0d from an empty stripe, %0d behind a record, %0d closes",
             stripe_multiples, behind_multiples, far_closes);
    $display("%0d records of whole stripes behind a record", whole_behind);
  endtask

  // A durable barrier ahead of a run of appends, then one at its end. The first commit follows
  // the record that brings the bytes sequenced after the barrier to the window.
  task automatic place_group_commit(input logic [2:0] lanes, input int unsigned window,
                                    input int unsigned cover_bytes, input int unsigned record_bytes,
                                    input int unsigned run_records);
    int from;
    int cover_tag;
    int cover_at;
    int last_tag;
    int commits[$];
    int run_before;
    pos_t window_start;
    int unsigned fill;
    int unsigned needed;

    post_mode(lanes, 16'd1024, 32'(window), 16'd1);
    wait_drained(100000);
    check_phase(0);
    from = stream.size();

    cover_tag = next_tag;
    post_append(cover_bytes, 4'd1);
    post(OpDurable);
    for (int unsigned i = 0; i < run_records; i++) begin
      last_tag = next_tag;
      post_append(record_bytes, 4'd2);
    end
    post(OpDurable);
    wait_drained(200000);
    check_phase(0);

    for (int i = from; i < stream.size(); i++) begin
      if (stream[i].rec.rtype == RecCommit) commits.push_back(i);
    end
    cover_at = stream_at(cover_tag, from);
    if (commits.size() != 2 || cover_at < 0) begin
      $display("ERROR: %0d commit records for two durable barriers a run apart, expected 2",
               commits.size());
      errors++;
      return;
    end

    window_start = stream[cover_at].rec.pos + pos_t'(RecOverhead) +
        pos_t'(stream[cover_at].rec.len);
    fill = 32'(stream[commits[0]].rec.pos - window_start);
    run_before = 0;
    for (int i = cover_at + 1; i < commits[0]; i++) begin
      if (stream[i].rec.rtype < RecCommit) run_before++;
    end
    needed = (window + record_bytes + RecOverhead - 1) / (record_bytes + RecOverhead);
    $display("group commit: %0d lanes, window %0d, first commit after %0d bytes and %0d records",
             lanes, window, fill, run_before);
    if (run_before != int'(needed) || fill < window) begin
      $display("ERROR: commit after %0d bytes (%0d records) of a %0d byte window, expected %0d %s",
               fill, run_before, window, needed, "records");
      errors++;
    end

    // the second commit follows the last record, as no append waits behind its barrier
    if (commits[1] < stream_at(last_tag, from)) begin
      $display("ERROR: second commit placed ahead of the end of the run");
      errors++;
    end
  endtask

  // An abort marker shares its stripe with the failed record and the records around it, and the
  // commit of a later durable barrier closes that stripe. Only a marker alone in the open stripe
  // is closed behind at once.
  int marker_cases;

  function automatic int first_of(input logic [3:0] rtype, input int from);
    for (int i = from; i < stream.size(); i++) begin
      if (stream[i].rec.rtype == rtype) return i;
    end
    return -1;
  endfunction

  task automatic place_abort_markers(input logic [2:0] lanes);
    int from;
    int failed_tag;
    int cover_tag;
    int failed_at;
    int cover_at;
    int marker_at;
    int commit_at;
    int unsigned count;
    int unsigned waited;
    rec_ready_pct = 100;
    pay_ready_pct = 100;
    desc_gap_pct = 0;
    program_cycles = 200;
    post_mode(lanes, 16'd1024, 32'd0, 16'd2);
    wait_drained(100000);
    check_phase(0);

    // The failure is known after the next record is placed, the input runs dry and a durable
    // barrier follows. Behind more records the marker lands in a stripe ahead of the cover.
    for (int pick = 0; pick < 2; pick++) begin
      from = stream.size();
      count = (pick == 0) ? 1 : 8;
      failed_tag = next_tag;
      abort_tag = failed_tag;
      post_append(pick == 0 ? 40 : 2000, 4'd1);
      for (int unsigned i = 0; i < count; i++) begin
        cover_tag = next_tag;
        post_append(pick == 0 ? 800 : $urandom_range(2032, 100), 4'd2);
      end
      waited = 0;
      while ((first_of(RecAbort, from) < 0 || stream_at(cover_tag, from) < 0 || seq_cpl_valid ||
              pending_desc.size() != 0) && waited < 100000) begin
        @(negedge clk);
        waited++;
      end
      repeat (300) @(negedge clk);
      post(OpDurable);
      wait_drained(200000);
      check_phase(0);
      abort_tag = -1;

      failed_at = stream_at(failed_tag, from);
      cover_at  = stream_at(cover_tag, from);
      marker_at = first_of(RecAbort, from);
      commit_at = first_of(RecCommit, from);
      if (failed_at < 0 || cover_at < failed_at || marker_at < 0 || commit_at < cover_at ||
          commit_at < marker_at || (pick == 0 && marker_at < cover_at)) begin
        $display("ERROR: %0d lanes, marker case %0d not reached (%0d %0d %0d %0d)", lanes, pick,
                 failed_at, cover_at, marker_at, commit_at);
        errors++;
        continue;
      end
      for (int i = cover_at + 1; i < commit_at; i++) begin
        if (stream[i].rec.rtype == RecEob) begin
          $display("ERROR: %0d lanes, end-of-burst record %0d between the cover %0d and %s %0d",
                   lanes, i, cover_at, "its commit", commit_at);
          errors++;
        end
      end
      marker_cases++;
    end

    // a marker after the commit of the failed record's barrier is closed behind, or the log
    // would never quiesce
    from = stream.size();
    failed_tag = next_tag;
    abort_tag = failed_tag;
    post_append(1500, 4'd3);
    post(OpDurable);
    wait_drained(200000);
    check_phase(0);
    abort_tag = -1;
    marker_at = first_of(RecAbort, from);
    commit_at = first_of(RecCommit, from);
    if (commit_at < 0 || marker_at < commit_at || marker_at + 1 >= stream.size() ||
        stream[marker_at+1].rec.rtype != RecEob) begin
      $display("ERROR: %0d lanes, marker after the commit not closed behind (%0d %0d)", lanes,
               commit_at, marker_at);
      errors++;
    end else begin
      marker_cases++;
    end
  endtask

  // On an idle log a record that leaves no room for its commit even from an empty stripe is
  // placed behind a partly filled stripe rather than after a close.
  int behind_partial;

  task automatic place_behind_partial(input logic [2:0] lanes);
    int lead_tag;
    int tag;
    int lead_at;
    int at;
    int unsigned capacity;
    int unsigned barriers;
    rec_ready_pct = 100;
    pay_ready_pct = 100;
    desc_gap_pct = 0;
    program_cycles = 200;
    post_mode(lanes, 16'd1024, 32'd0, 16'd3);
    wait_drained(100000);
    check_phase(0);
    capacity = capacity_for(lanes);

    for (int unsigned short_by = 0; short_by < RecOverhead; short_by += 3) begin
      barriers = barrier_done.size();
      post_sequenced(1000, 4'd1, lead_tag);
      post(OpLazy);
      wait (barrier_done.size() == barriers + 1);
      repeat (50) @(negedge clk);
      if (!writer_idle) begin
        $display("ERROR: %0d lanes, the writer is busy behind a lazy barrier", lanes);
        errors++;
      end
      // the durable barrier right behind the record, or once it is placed
      if (short_by % 2 == 1) begin
        tag = next_tag;
        post_append(capacity - RecOverhead - short_by, 4'd2);
      end else begin
        post_sequenced(capacity - RecOverhead - short_by, 4'd2, tag);
      end
      post(OpDurable);
      wait_drained(200000);
      check_phase(0);
      lead_at = stream_at(lead_tag, 0);
      at = stream_at(tag, 0);
      if (lead_at < 0 || at != lead_at + 1 || stream[at].rec.pos != record_end(lead_at)) begin
        $display("ERROR: %0d lanes, record ending %0d bytes short placed after a close", lanes,
                 short_by);
        errors++;
      end
      behind_partial++;
    end
  endtask

  // A barrier in the tracker at a media fault must complete with MEDIA_ERROR, also when a mode
  // command clears the fault before its cover is staged. The barrier is a durable one bound to a
  // commit that was not programmed, a durable one with no commit yet, or a lazy one.
  typedef enum int {
    PendingBound,
    PendingUnbound,
    PendingLazy
  } pending_kind_e;

  task automatic fault_mode_pending(input pending_kind_e kind);
    int barrier_tag;
    int modes_before;
    int unsigned waited;
    bit committed;
    program_cycles = 3000;

    // a window far beyond the run keeps the commit back while appends wait
    if (kind == PendingUnbound) begin
      post_mode(3'd1, 16'd256, 32'd65536, 16'd4);
      wait_drained(100000);
    end
    hold_staged = 1;

    post_append(500, 4'd1);
    barrier_tag = next_tag;
    post((kind == PendingLazy) ? OpLazy : OpDurable);
    case (kind)
      PendingBound: begin
        wait (stream.size() != 0 && stream[$].rec.rtype == RecEob);
        repeat (50) @(negedge clk);
        if (prog_pos == seq_pos) begin
          $display("ERROR: the commit stripe was programmed before the fault");
          errors++;
        end
      end
      PendingUnbound: begin
        for (int i = 0; i < 40; i++) post_append(100, 4'd2);
        wait (u_tracker.in_flight_q != 0);
        repeat (4) @(negedge clk);
        foreach (stream[i]) begin
          if (stream[i].rec.rtype == RecCommit) committed = 1;
        end
        if (u_tracker.pending_mask == '0 || committed) begin
          $display("ERROR: the durable barrier has a commit before the fault");
          errors++;
        end
      end
      default: begin
        wait (u_tracker.in_flight_q != 0);
        repeat (20) @(negedge clk);
      end
    endcase

    fault_start = 1'b1;
    @(negedge clk);
    fault_start = 1'b0;
    modes_before = mode_marks.size();
    post_mode(3'd1, 16'd256, 32'd0, 16'd5);
    waited = 0;
    while (mode_marks.size() == modes_before && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    $display("%s: mode accepted %0d, media fault %0d, barrier completions %0d, in tracker %0d",
             kind.name(), mode_marks.size() - modes_before, media_fault, barrier_done.size(),
             u_tracker.in_flight_q);
    if (mode_marks.size() == modes_before || media_fault || barrier_done.size() != 0) begin
      $display("ERROR: case not reached, the mode must clear the fault with the barrier held");
      errors++;
    end

    // the completion ring drains and the cover is staged
    hold_staged = 0;
    waited = 0;
    while (barrier_done.size() == 0 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (barrier_done.size() == 0) begin
      $display("ERROR: the barrier never completed");
      errors++;
    end else begin
      $display("%s: barrier %0d completed with status %0d, cover %0d", kind.name(),
               barrier_done[0].cpl.tag, barrier_done[0].cpl.status, barrier_done[0].cpl.result);
      if (int'(barrier_done[0].cpl.tag) != barrier_tag ||
          barrier_done[0].cpl.status != StsMediaError) begin
        $display("ERROR: barrier %0d pending at the media fault completed with status %0d, %s",
                 barrier_done[0].cpl.tag, barrier_done[0].cpl.status, "expected MEDIA_ERROR");
        errors++;
      end
    end
  endtask

  // A durable barrier behind 16 barriers whose completions cannot be written waits with the
  // appends behind it. Once a slot frees, its commit follows the record that brings the bytes
  // sequenced after it to the group-commit window.
  int held_rounds;

  task automatic held_barrier(input int unsigned record_bytes);
    int unsigned window;
    int unsigned needed;
    int unsigned fill;
    int from;
    int cover_tag;
    int cover_at;
    int run_before;
    int records_then;
    int barriers_then;
    int commits[$];
    pos_t window_start;
    window = 1000;
    rec_ready_pct = 100;
    pay_ready_pct = 100;
    desc_gap_pct = 0;
    program_cycles = 200;
    post_mode(3'd1, 16'd1024, 32'(window), 16'd6);
    wait_drained(100000);
    check_phase(0);
    from = stream.size();

    // 16 lazy barriers fill the tracker while no completion is taken
    post_sequenced(100, 4'd1, cover_tag);
    barriers_then = barrier_done.size();
    cpl_ready_pct = 0;
    for (int i = 0; i < 16; i++) post(OpLazy);
    wait (!barrier_ready);
    repeat (20) @(negedge clk);

    records_then = host_records;
    post(OpDurable);
    for (int i = 0; i < 8; i++) post_append(record_bytes, 4'd2);
    repeat (2000) @(negedge clk);
    if (barrier_ready || barrier_done.size() != barriers_then) begin
      $display("ERROR: case not reached, the tracker must hold 16 barriers");
      errors++;
    end
    if (host_records != records_then) begin
      $display("ERROR: %0d appends behind a 17th barrier sequenced while 16 were in flight",
               host_records - records_then);
      errors++;
    end

    cpl_ready_pct = 80;
    post(OpDurable);
    wait_drained(200000);
    check_phase(0);

    for (int i = from; i < stream.size(); i++) begin
      if (stream[i].rec.rtype == RecCommit) commits.push_back(i);
    end
    cover_at = stream_at(cover_tag, from);
    if (commits.size() != 2 || cover_at < 0) begin
      $display("ERROR: %0d commit records for two durable barriers a run apart, expected 2",
               commits.size());
      errors++;
      return;
    end

    // no record lies between the cover and the barrier, so the window starts at the cover's end
    window_start = record_end(cover_at);
    fill = 32'(stream[commits[0]].rec.pos - window_start);
    run_before = 0;
    for (int i = cover_at + 1; i < commits[0]; i++) begin
      if (stream[i].rec.rtype < RecCommit) run_before++;
    end
    needed = (window + record_bytes + RecOverhead - 1) / (record_bytes + RecOverhead);
    $display("held barrier: %0d-byte records, first commit after %0d bytes and %0d records",
             record_bytes, fill, run_before);
    if (run_before != int'(needed) || fill != needed * (record_bytes + RecOverhead)) begin
      $display("ERROR: commit after %0d bytes (%0d records) of a %0d byte window, expected %0d %s",
               fill, run_before, window, needed, "records");
      errors++;
    end
    held_rounds++;
  endtask

  // A durable barrier ahead of appends, later barriers and other commands, all posted at once so
  // that every descriptor waits in the block before the first is sequenced. The expected commit
  // is taken from Barriers by walking the burst behind the barrier. It follows the append that
  // brings the bytes sequenced after the barrier to the window, or else the last append ahead of
  // a mode or scan command or of a barrier that finds 16 in flight, or else the last append.
  // Barriers complete in order, so none of the burst completes before the commit.
  typedef enum int {
    AheadLazy,
    AheadNeutral,
    AheadMode,
    AheadScan,
    AheadHeld
  } ahead_kind_e;

  int ahead_rounds;
  int ahead_errors;

  function automatic int rule_commit_after(input desc_t burst[$], input int durable_at,
                                           input int unsigned window);
    int unsigned fill;
    int unsigned in_flight;
    int last;
    fill = 0;
    in_flight = 1;
    last = durable_at - 1;
    for (int i = durable_at + 1; i < burst.size(); i++) begin
      if (host_append(burst[i])) begin
        fill += 32'(burst[i].w1[15:0]) + RecOverhead;
        last = i;
        if (fill >= window) return i;
      end else if (mode_or_scan(burst[i])) begin
        return last;
      end else if (burst[i].opcode == OpDurable || burst[i].opcode == OpLazy) begin
        if (in_flight == 16) return last;
        in_flight++;
      end
    end
    return last;
  endfunction

  task automatic commit_ahead(input ahead_kind_e kind);
    desc_t burst[$];
    int durable_at;
    int expected;
    int expected_at;
    int commit_at;
    int cover_at;
    int from;
    int unsigned window;
    int unsigned sizes[3];
    string what;
    rec_ready_pct = 100;
    pay_ready_pct = 100;
    cpl_ready_pct = 100;
    desc_gap_pct = 0;
    program_cycles = 200;
    foreach (sizes[i]) sizes[i] = $urandom_range(600, 200);

    // Lazy and neutral rounds reach the window only with the third append, the others never.
    if (kind inside {AheadLazy, AheadNeutral}) begin
      window = 2 * RecOverhead + sizes[0] + sizes[1] + $urandom_range(sizes[2] + RecOverhead, 1);
    end else begin
      window = 3000;
    end
    post_mode(3'd1, 16'd1024, 32'(window), 16'd7);
    wait_drained(100000);
    check_phase(0);
    from = stream.size();

    burst.push_back(make_desc(OpAppend));
    burst[$].w1 = 32'd100;
    burst.push_back(make_desc(OpDurable));
    durable_at = 1;
    for (int i = 0; i < 2; i++) begin
      burst.push_back(make_desc(OpAppend));
      burst[$].w1 = 32'(sizes[i]);
    end
    case (kind)
      AheadLazy: burst.push_back(make_desc(OpLazy));
      AheadNeutral: begin
        burst.push_back(make_desc(OpAppend));
        burst[$].ident = 8'h0D;
        burst.push_back(make_desc(8'd9));
      end
      AheadMode: begin
        burst.push_back(make_desc(OpMode));
        burst[$].w1 = {16'd1024, 13'd0, 3'd1};
        burst[$].w2 = 32'(window);
        burst[$].w3 = 32'd8;
      end
      AheadScan: burst.push_back(make_desc(OpScan));
      default: for (int i = 0; i < 16; i++) burst.push_back(make_desc(OpLazy));
    endcase
    burst.push_back(make_desc(OpAppend));
    burst[$].w1 = 32'(sizes[2]);
    burst.push_back(make_desc(OpAppend));
    burst[$].w1 = 32'($urandom_range(300, 100));
    burst.push_back(make_desc(OpDurable));
    foreach (burst[i]) begin
      if (burst[i].opcode == OpAppend) begin
        burst[i].ident[7:4] = 4'($urandom_range(15, 0));
        if (burst[i].ident[3:0] < RecCommit) burst[i].ident[3:0] = 4'($urandom_range(11, 0));
        burst[i].w2 = $urandom();
      end
    end
    expected = rule_commit_after(burst, durable_at, window);
    foreach (burst[i]) pending_desc.push_back(burst[i]);
    wait_drained(200000);
    check_phase(0);

    // the first commit of the round and the record ahead of it
    commit_at = -1;
    for (int i = from; i < stream.size(); i++) begin
      if (stream[i].rec.rtype == RecCommit) begin
        commit_at = i;
        break;
      end
    end
    cover_at = stream_at(int'(burst[0].tag), from);
    expected_at = stream_at(int'(burst[expected].tag), from);
    what = $sformatf("%s round, window %0d, appends of %0d, %0d and %0d bytes", kind.name(),
                     window, sizes[0], sizes[1], sizes[2]);
    if (commit_at < 0 || cover_at < 0 || expected_at < 0) begin
      $display("ERROR: %s: records missing (commit %0d, cover %0d, expected %0d)", what,
               commit_at, cover_at, expected_at);
      ahead_errors++;
      errors++;
    end else if (commit_at != expected_at + 1) begin
      int placed;
      int wanted;
      placed = 0;
      for (int i = cover_at + 1; i < commit_at; i++) begin
        if (stream[i].rec.rtype < RecCommit) placed++;
      end
      wanted = 0;
      for (int i = durable_at + 1; i <= expected; i++) begin
        if (host_append(burst[i])) wanted++;
      end
      $display("ERROR: %s: commit after %0d host records behind the cover, expected after %0d",
               what, placed, wanted);
      ahead_errors++;
      errors++;
    end else begin
      $display("%s: commit after descriptor %0d as expected", what, expected);
    end
    ahead_rounds++;
  endtask

  // With no generation open a record is staged only if it ends within the staging window, and
  // NO_GENERATION is given only to an append that would end past it or to a barrier that found
  // the tracker full.
  int   refused_appends;
  int   refused_barriers;
  int   placed_after_refusal;
  logic tracker_full_q;

  always @(posedge clk) begin
    if (rst_n && u_seq.cpl_push && u_seq.cpl_push_data.status == StsNoGeneration) begin
      logic [3:0] opcode;
      opcode = u_seq.cpl_push_data.opcode;
      if (gen_open) begin
        $display("ERROR: NO_GENERATION for tag %0d while a generation is open",
                 u_seq.cpl_push_data.tag);
        errors++;
      end
      if (opcode == OpAppend[3:0]) begin
        if (!earlier(
                admit_pos, seq_pos + pos_t'(RecOverhead) + pos_t'(u_seq.head_q.desc.w1[15:0])
            )) begin
          $display("ERROR: append %0d of %0d bytes at %0h refused, the window ends at %0h",
                   u_seq.cpl_push_data.tag, u_seq.head_q.desc.w1[15:0], seq_pos, admit_pos);
          errors++;
        end
        refused_appends++;
      end else if (opcode == OpDurable[3:0] || opcode == OpLazy[3:0]) begin
        if (!tracker_full_q) begin
          $display("ERROR: barrier %0d refused with a free tracker slot", u_seq.cpl_push_data.tag);
          errors++;
        end
        refused_barriers++;
      end else begin
        $display("ERROR: NO_GENERATION for opcode %0d", opcode);
        errors++;
      end
    end
    if (rst_n && u_seq.rec_push && u_seq.rec_push_data.rtype < RecCommit && !gen_open) begin
      if (earlier(
              admit_pos,
              u_seq.rec_push_data.pos + pos_t'(RecOverhead) + pos_t'(u_seq.rec_push_data.len)
          )) begin
        $display("ERROR: record %0d at %0h ends past the window at %0h with no generation open",
                 u_seq.rec_push_data.tag, u_seq.rec_push_data.pos, admit_pos);
        errors++;
      end
      if (refused_appends != 0) placed_after_refusal++;
    end
    tracker_full_q <= !barrier_ready && rst_n;
  end

  task automatic close_generation();
    gen_closed = 1;
    repeat (4) @(negedge clk);
    if (gen_open) begin
      $display("ERROR: generation model did not close");
      errors++;
    end
  endtask

  // Appends past the window and a barrier past a full tracker complete with NO_GENERATION, and
  // the mode command behind them opens a generation for the records that wait.
  task automatic closed_window(input logic [2:0] lanes);
    int unsigned len;
    int modes_before;
    rec_ready_pct  = 100;
    pay_ready_pct  = 100;
    cpl_ready_pct  = 80;
    desc_gap_pct   = 0;
    program_cycles = 200;
    post_mode(lanes, 16'd256, 32'd0, 16'd10);
    wait_drained(100000);
    check_phase(0);

    // Eight records leave 48 bytes in each of the two stripes, and the first stripe is closed 16
    // bytes on. The ninth record does not fit, a bare header does and leaves room for its commit,
    // and a 300-byte record does not.
    close_generation();
    refused_appends = 0;
    placed_after_refusal = 0;
    modes_before = mode_waits;
    len = capacity_for(lanes) / 4 - 24;
    for (int i = 0; i < 9; i++) post_append(len, 4'(i));
    post_append(0, 4'd9);
    post_append(300, 4'd10);
    post(OpDurable);
    post_mode(lanes, 16'd512, 32'd0, 16'd11);
    wait_drained(200000);
    check_phase(0);
    $display("closed window, %0d lanes: %0d appends refused, %0d placed after a refusal", lanes,
             refused_appends, placed_after_refusal);
    if (refused_appends != 2 || placed_after_refusal != 1 || mode_waits != modes_before + 1) begin
      $display("ERROR: expected 2 refused appends, 1 record behind them and the mode accepted");
      errors++;
    end
  endtask

  task automatic closed_tracker(input logic [2:0] lanes);
    int modes_before;
    int barriers_before;
    rec_ready_pct  = 100;
    pay_ready_pct  = 100;
    cpl_ready_pct  = 80;
    desc_gap_pct   = 0;
    program_cycles = 200;
    post_mode(lanes, 16'd256, 32'd0, 16'd12);
    wait_drained(100000);
    check_phase(0);

    close_generation();
    refused_barriers = 0;
    refused_appends = 0;
    placed_after_refusal = 0;
    modes_before = mode_waits;
    barriers_before = barrier_done.size();
    post_append(100, 4'd1);
    for (int i = 0; i < 17; i++) post(OpDurable);
    post_append(50, 4'd2);
    post_mode(lanes, 16'd256, 32'd0, 16'd13);
    wait_drained(200000);
    check_phase(0);
    $display("closed tracker, %0d lanes: %0d barriers refused, %0d completed", lanes,
             refused_barriers, barrier_done.size() - barriers_before);
    if (refused_barriers != 1 || barrier_done.size() != barriers_before + 16 ||
        mode_waits != modes_before + 1) begin
      $display("ERROR: expected the 17th barrier refused, 16 completed and the mode accepted");
      errors++;
    end
  endtask

  // Durable barriers between appends close a stripe each with their commits, so the window ends
  // after two of them and the commits wait once four closed stripes are held.
  task automatic closed_commits(input logic [2:0] lanes, input int unsigned rounds);
    int modes_before;
    rec_ready_pct  = 100;
    pay_ready_pct  = 100;
    cpl_ready_pct  = 80;
    desc_gap_pct   = 0;
    program_cycles = 200;
    post_mode(lanes, 16'd256, 32'd0, 16'd14);
    wait_drained(100000);
    check_phase(0);

    close_generation();
    refused_appends = 0;
    modes_before = mode_waits;
    for (int unsigned i = 0; i < rounds; i++) begin
      post_append(50, 4'(i));
      post(OpDurable);
    end
    post_mode(lanes, 16'd256, 32'd0, 16'd15);
    wait_drained(200000);
    check_phase(0);
    $display("closed commits, %0d lanes, %0d rounds: %0d appends refused", lanes, rounds,
             refused_appends);
    if (refused_appends != int'(rounds) - 2 || mode_waits != modes_before + 1) begin
      $display("ERROR: expected %0d refused appends and the mode accepted", rounds - 2);
      errors++;
    end
  endtask

  // In media fault the log counts as quiesced, so only the sequencer's own idle flag holds a mode
  // command back until the records sequenced before the fault have reached the framer.
  int queued_modes;

  task automatic fault_mode_queued();
    int modes_before;
    rec_ready_pct = 0;
    post_append(200, 4'd1);
    post_append(300, 4'd2);
    post_append(100, 4'd3);
    wait (rec_valid);
    repeat (50) @(negedge clk);
    fault_start = 1'b1;
    @(negedge clk);
    fault_start = 1'b0;
    modes_before = mode_sets;
    post_mode(3'd2, 16'd512, 32'd0, 16'd7);
    repeat (500) @(negedge clk);
    if (!media_fault || !rec_valid || mode_sets != modes_before) begin
      $display("ERROR: case not reached, the mode command must wait in media fault behind %s",
               "queued records");
      errors++;
    end

    rec_ready_pct = 80;
    wait_drained(100000);
    check_phase(1);
    if (mode_sets != modes_before + 1 || media_fault) begin
      $display("ERROR: mode command not accepted once the records reached the framer");
      errors++;
    end else begin
      queued_modes++;
    end
  endtask

  // A mode command held for records that wait for a generation, with the lane count that MODE
  // reads, meets a media fault before the records are programmed. The fault makes the log count
  // as quiesced, and the next mode command must clear it and start a new generation.
  int held_fault_checks;
  int held_fault_errors;

  task automatic fault_mode_held();
    int modes_before;
    int sets_before;
    int done_before;
    int unsigned waited;
    cpl_req_t mode_cpl;
    bit mode_seen;
    rec_ready_pct  = 100;
    pay_ready_pct  = 100;
    cpl_ready_pct  = 100;
    desc_gap_pct   = 0;
    program_cycles = 200;
    post_mode(3'd1, 16'd256, 32'd0, 16'd1);
    wait_drained(100000);
    check_phase(0);

    // the records wait, and the mode command behind them opens a generation for them
    close_generation();
    program_cycles = 5000;
    for (int i = 0; i < 3; i++) post_append(1500, 4'(i));
    modes_before = mode_waits;
    sets_before = mode_sets;
    done_before = seq_done.size();
    post_mode(3'd1, 16'd512, 32'd0, 16'd2);
    waited = 0;
    while (!(u_seq.gen_hold_q && gen_open && programming) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!(u_seq.gen_hold_q && gen_open && programming) || mode_waits != modes_before) begin
      $display("ERROR: case not reached, the mode command must hold a generation being programmed");
      errors++;
      return;
    end

    // media fault while the first stripe of that generation is programmed
    fault_start = 1'b1;
    @(negedge clk);
    fault_start = 1'b0;
    waited = 0;
    mode_seen = 0;
    while (!mode_seen && waited < 20000) begin
      @(negedge clk);
      waited++;
      for (int i = done_before; i < seq_done.size(); i++) begin
        if (seq_done[i].cpl.opcode == OpMode[3:0]) begin
          mode_cpl = seq_done[i].cpl;
          mode_seen = 1;
        end
      end
    end
    repeat (50) @(negedge clk);
    $display("held mode in media fault: completion seen %0d status %0d, mode_set %0d, fault %0d",
             mode_seen, mode_cpl.status, mode_sets - sets_before, media_fault);
    if (!mode_seen) begin
      $display("ERROR: the mode command held in media fault never completed");
      errors++;
      held_fault_errors++;
    end else if (mode_cpl.status == StsOk && media_fault) begin
      $display("ERROR: the mode command completed OK and left the media fault set");
      errors++;
      held_fault_errors++;
    end else if (mode_cpl.status == StsOk && mode_sets == sets_before) begin
      $display("ERROR: the mode command completed OK in media fault without starting a generation");
      errors++;
      held_fault_errors++;
    end
    held_fault_checks++;
  endtask

  // A media fault swept over the cycles around the decision that completes a held mode command by
  // adopting its generation. A fault that arrives before the completion is written must turn the
  // command into one carried out in media fault, which clears the fault. A later fault finds the
  // command complete and waits for the next mode command.
  int sweep_rounds;
  int sweep_errors;
  int sweep_drops;

  // cycles after a reference, or -1 for an event that did not happen
  function automatic int cycle_after(input int unsigned at, input int unsigned reference);
    return (at == 0) ? -1 : int'(at - reference);
  endfunction

  task automatic adopt_sweep_round(input bit inject, input int offset, inout int unsigned lead);
    int unsigned waited;
    int unsigned programmed_at;
    int unsigned decided_at;
    int unsigned mode_at;
    int unsigned fault_at;
    int unsigned done_at;
    int sets_before;
    int completions;
    int adopt_pulses;
    int drops;
    int mode_tag;
    logic [15:0] epoch;
    cpl_req_t mode_cpl;
    mode_t expected;
    rec_ready_pct  = 100;
    pay_ready_pct  = 100;
    cpl_ready_pct  = 100;
    desc_gap_pct   = 0;
    program_cycles = 200;
    post_mode(3'd1, 16'd256, 32'd0, 16'(2 * sweep_rounds + 20));
    wait_drained(100000);
    check_phase(1);

    // two records and their durable barrier staged with no generation open, and the mode command
    // behind them
    close_generation();
    post_append(300, 4'd1);
    post_append(200, 4'd2);
    post(OpDurable);
    epoch = 16'(2 * sweep_rounds + 21);
    expected = '{lanes: 3'd1, segment_kib: 16'd512, group_commit: 32'd0, epoch: epoch};
    mode_tag = next_tag;
    post_mode(3'd1, 16'd512, 32'd0, epoch);
    sets_before = mode_sets;

    // the held records are programmed in the generation opened for them
    waited = 0;
    while (!(u_seq.gen_hold_q && gen_open && !programming && closed.size() == 0 &&
             prog_pos == seq_pos && pending_desc.size() == 0) && waited < 50000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 50000) begin
      $display("ERROR: case not reached, the mode command must hold a generation for its records");
      errors++;
      sweep_errors++;
      return;
    end
    programmed_at = cycle;

    decided_at = 0;
    mode_at = 0;
    fault_at = 0;
    done_at = 0;
    completions = 0;
    adopt_pulses = 0;
    drops = 0;
    waited = 0;
    while (waited < 3000) begin
      fault_start = inject && cycle + 1 == programmed_at + lead + offset;
      @(negedge clk);
      waited++;
      if (u_seq.head_valid_q && int'(u_seq.head_q.desc.tag) == mode_tag &&
          u_seq.u_dispatch.chosen == rfdr_sequencer_pkg::ActComplete && u_seq.mode_adopt &&
          decided_at == 0)
        decided_at = cycle;
      if (u_seq.head_valid_q && int'(u_seq.head_q.desc.tag) == mode_tag &&
          u_seq.u_dispatch.chosen == rfdr_sequencer_pkg::ActMode && mode_at == 0)
        mode_at = cycle;
      if (media_fault && fault_at == 0) fault_at = cycle;
      if (u_seq.decided.complete && !u_seq.dispatch.complete) drops++;
      if (mode_adopt) adopt_pulses++;
      if (u_seq.cpl_push && int'(u_seq.cpl_push_data.tag) == mode_tag) begin
        completions++;
        done_at = cycle;
        mode_cpl = u_seq.cpl_push_data;
      end
    end
    fault_start = 1'b0;
    if (!inject) lead = decided_at - programmed_at;
    $display("%s: adoption decided %0d, mode decided %0d, fault %0d, completion %0d (%0d in all), %s %0d, adopted %0d, mode_set %0d, fault left %0d",
             inject ? $sformatf("fault %0d cycles after the adoption decision", offset) :
             "no fault", cycle_after(decided_at, programmed_at), cycle_after(mode_at, programmed_at),
             cycle_after(fault_at, programmed_at), cycle_after(done_at, programmed_at), completions,
             "dropped", drops, adopt_pulses, mode_sets - sets_before, media_fault);

    // the round is placed where it was meant to be
    if (decided_at == 0 && !(inject && offset <= 0) ||
        (decided_at != 0 && decided_at != programmed_at + lead) ||
        (inject && fault_at != programmed_at + lead + offset)) begin
      $display("ERROR: case not reached, the fault must come %0d cycles after the decision", offset);
      errors++;
      sweep_errors++;
    end

    // one completion, OK, and the fault cleared exactly when it came before the completion
    if (completions != 1 || mode_cpl.status != StsOk) begin
      $display("ERROR: the held mode command completed %0d times, status %0d", completions,
               mode_cpl.status);
      errors++;
      sweep_errors++;
    end else if (inject && fault_at <= done_at &&
                 (media_fault || mode_sets != sets_before + 1 || adopt_pulses != 0)) begin
      $display("ERROR: the fault came before the completion and was not cleared by the command");
      errors++;
      sweep_errors++;
    end else if ((!inject || fault_at > done_at) &&
                 (mode_sets != sets_before || adopt_pulses != 1 || media_fault != inject)) begin
      $display("ERROR: the command completed before the fault but did not adopt its generation");
      errors++;
      sweep_errors++;
    end
    if (u_seq.gen_hold_q || u_seq.mode_wait_q || u_seq.head_valid_q || mode != expected) begin
      $display("ERROR: state left after the completion: hold %0d wait %0d head %0d mode %p",
               u_seq.gen_hold_q, u_seq.mode_wait_q, u_seq.head_valid_q, mode);
      errors++;
      sweep_errors++;
    end
    sweep_drops += drops;
    wait_drained(100000);
    check_phase(1);
    sweep_rounds++;
  endtask

  task automatic fault_adopt_sweep();
    int unsigned lead;
    lead = 0;
    adopt_sweep_round(0, 0, lead);
    for (int offset = -2; offset <= 3; offset++) adopt_sweep_round(1, offset, lead);
    adopt_sweep_round(0, 0, lead);
    if (sweep_drops != 1) begin
      $display("ERROR: %0d adoption completions dropped at a fault, expected 1", sweep_drops);
      errors++;
      sweep_errors++;
    end
  endtask

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  int unsigned first_record_cycle;
  int unsigned records_before;
  int unsigned measured_records;
  int unsigned measured_cycles;

  task automatic run_traffic();
    phase = "directed";
    // directed: commit room, a barrier right behind its cover, a record that spans stripes
    post_append(4000, 4'd1);
    post(OpDurable);
    post_append(100, 4'd2);
    post_append(3900, 4'd2);
    post(OpDurable);
    post_append(20000, 4'd3);
    post(OpLazy);
    post(OpDurable);
    post_append(0, 4'hC);
    post(8'd9);
    wait_drained(200000);
    check_phase(0);

    phase = "random";
    // random traffic with backpressure and abort markers
    abort_pct = 3;
    for (int round = 0; round < 6; round++) begin
      post_random(300, 600);
      post(OpDurable);
      wait_drained(400000);
      check_phase(0);
    end
    abort_pct = 0;

    phase = "mode";
    // mode changes once quiesced, with a bad one between. The first waits 3,000 cycles for the
    // space manager with appends and a barrier queued behind it.
    mode_hold_cycles = 3000;
    post_mode(3'd4, 16'd1024, 32'd2048, 16'd7);
    post_append(300, 4'd5);
    post(OpDurable);
    wait (mode_busy);
    mode_hold_cycles = 0;
    wait_drained(100000);
    check_phase(0);
    if (mode_done_cycle < mode_set_cycle + 3000) begin
      $display("ERROR: mode command completed %0d cycles after it was taken, held for 3000",
               mode_done_cycle - mode_set_cycle);
      errors++;
    end
    post_mode(3'd5, 16'd1024, 32'd2048, 16'd7);
    post_mode(3'd2, 16'd300, 32'd2048, 16'd7);
    post_random(200, 400);
    post(OpDurable);
    wait_drained(400000);
    check_phase(0);
    post_mode(3'd3, 16'd512, 32'd0, 16'd8);
    wait_drained(100000);
    post_random(200, 2000);
    post(OpDurable);
    wait_drained(400000);
    check_phase(0);

    phase = "no generation";
    // Records staged while no generation is open hold the mode command behind them, which asks
    // for a generation instead of completing with NOT_QUIESCED, and then completes with OK.
    begin
      int refused_before;
      int modes_before;
      int requests_before;
      int mode_sets_before;
      refused_before = stats_not_quiesced;
      modes_before = mode_waits;
      requests_before = gen_requests;
      open_delay = 2000;
      gen_closed = 1;
      repeat (4) @(negedge clk);
      if (gen_open) begin
        $display("ERROR: generation model did not close");
        errors++;
      end
      post_append(10, 4'd1);
      post_append(300, 4'd2);
      post_append(120, 4'd3);
      post_append(64, 4'd4);
      post(OpDurable);
      repeat (5000) @(negedge clk);
      if (prog_pos == seq_pos) begin
        $display("ERROR: records programmed with no generation open");
        errors++;
      end
      post_mode(3'd2, 16'd512, 32'd0, 16'd4);
      wait_drained(100000);
      check_phase(0);
      if (stats_not_quiesced != refused_before) begin
        $display("ERROR: mode command refused while its records waited for a generation");
        errors++;
      end
      if (gen_requests != requests_before + 1) begin
        $display("ERROR: %0d generation requests for one held mode command",
                 gen_requests - requests_before);
        errors++;
      end
      if (mode_waits != modes_before + 1) begin
        $display("ERROR: held mode command not accepted");
        errors++;
      end

      // with the lane count unchanged the generation opened for the records is the command's own,
      // and the command completes without restarting the log
      refused_before = stats_not_quiesced;
      modes_before = mode_waits;
      requests_before = gen_requests;
      mode_sets_before = mode_sets;
      gen_closed = 1;
      repeat (4) @(negedge clk);
      post_append(700, 4'd1);
      post_append(33, 4'd2);
      post(OpDurable);
      repeat (3000) @(negedge clk);
      post_mode(3'd2, 16'd256, 32'd64, 16'd5);
      wait_drained(100000);
      check_phase(0);
      if (stats_not_quiesced != refused_before || gen_requests != requests_before + 1 ||
          mode_waits != modes_before + 1) begin
        $display("ERROR: mode command with the same lanes not held and accepted");
        errors++;
      end
      if (mode_sets != mode_sets_before || mode.epoch != 16'd5 || mode.group_commit != 32'd64) begin
        $display("ERROR: mode command with the same lanes restarted the log or left the mode");
        errors++;
      end
      open_delay = 0;
    end

    phase = "lsn and scan";
    // next-lsn write and scan while quiesced
    write_lsn(32'hFFFF_FFF0);
    post(OpScan);
    post_random(100, 300);
    post(OpDurable);
    wait_drained(400000);
    check_phase(0);

    phase = "media fault";
    // media fault under traffic, then a mode command restarts the log
    post_random(200, 300);
    repeat (300) @(negedge clk);
    fault_start = 1'b1;
    @(negedge clk);
    fault_start = 1'b0;
    post_random(100, 300);
    post(OpDurable);
    wait_drained(400000);
    post_mode(3'd1, 16'd256, 32'd512, 16'd9);
    wait_drained(100000);
    check_phase(1);
    post_random(200, 300);
    post(OpDurable);
    wait_drained(400000);
    check_phase(0);

    phase = "reset in traffic";
    // reset with records, barriers and completions in flight, then traffic from the first cycle
    abort_pct = 3;
    post_random(300, 600);
    repeat ($urandom_range(3000, 500)) @(negedge clk);
    run_reset();
    abort_pct = 0;
    post_append(200, 4'd4);
    post(OpDurable);
    post_random(100, 300);
    post(OpDurable);
    wait_drained(400000);
    check_phase(0);

    phase = "completions held";
    // refused appends and unknown opcodes while the completion queue is full
    cpl_ready_pct = 0;
    for (int i = 0; i < 24; i++) post_append(0, 4'hC);
    for (int i = 0; i < 24; i++) post(8'd9);
    repeat (3000) @(negedge clk);
    cpl_ready_pct = 80;
    wait_drained(200000);
    check_phase(0);

    phase = "rate";
    // rate with a framer and writer that never stall
    rec_ready_pct = 100;
    pay_ready_pct = 100;
    desc_gap_pct = 0;
    program_cycles = 4;
    instant_framer = 1;
    for (int i = 0; i < 2000; i++) post_append($urandom_range(64, 0), 4'($urandom_range(11, 0)));
    post(OpDurable);
    records_before = host_records;
    wait (host_records > records_before);
    first_record_cycle = cycle;
    wait_drained(100000);
    measured_records = host_records - records_before;
    measured_cycles  = cycle - first_record_cycle;
    check_phase(0);
    $display("sequencing rate: %0d records in %0d cycles (%0d.%02d cycles a record)",
             measured_records, measured_cycles, measured_cycles / measured_records,
             (measured_cycles * 100 / measured_records) % 100);
    if (measured_cycles > 4 * measured_records) begin
      $display("ERROR: sequencing slower than one record every four cycles");
      errors++;
    end

    $display("%0d full and %0d end-of-burst stripe closes, %0d modes accepted, %0d refused",
             full_closes, eob_closes, stats_modes, stats_not_quiesced);
    $display("%0d scans, %0d records checked for the idle close, %0d near a stripe end", stats_scans,
             idle_close_checks, commit_room_checks);
    $display("%0d mode completions after the space manager was done", mode_waits);
    if (full_closes == 0 || eob_closes == 0 || stats_modes < 3 || stats_scans == 0 ||
        mode_waits < stats_modes ||
        idle_close_checks == 0 || commit_room_checks == 0) begin
      $display("ERROR: a case this test is for did not happen");
      errors++;
    end
  endtask

  // the verdict in the top-level form, so that a known issue can name the check it waives
  task automatic named_verdict(string check, int check_errors, string what);
    if (errors == 0) return;
    if (check_errors != 0) $display("errors of check %s: %0d", check, check_errors);
    $display("TEST FAILED: %s (%0d errors)", what, errors);
    $fatal(1);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    lsn_wr = 1'b0;
    lsn_wdata = '0;
    fault_start = 1'b0;
    next_tag = 1;
    rec_ready_pct = 80;
    pay_ready_pct = 80;
    cpl_ready_pct = 80;
    desc_gap_pct = 20;
    program_cycles = 200;
    abort_pct = 0;
    instant_framer = 0;
    hold_staged = 0;
    gen_closed = 0;
    open_delay = 0;
    gen_requests = 0;
    mode_sets = 0;
    mode_hold_cycles = 0;
    mode_waits = 0;
    stripe_multiples = 0;
    behind_multiples = 0;
    far_closes = 0;
    whole_behind = 0;
    marker_cases = 0;
    behind_partial = 0;
    held_rounds = 0;
    ahead_rounds = 0;
    ahead_errors = 0;
    refused_appends = 0;
    refused_barriers = 0;
    placed_after_refusal = 0;
    queued_modes = 0;
    held_fault_checks = 0;
    held_fault_errors = 0;
    sweep_rounds = 0;
    sweep_errors = 0;
    sweep_drops = 0;
    abort_tag = -1;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    run_reset();

    if ($test$plusargs("no_generation")) begin
      phase = "closed window";
      closed_window(3'd1);
      closed_window(3'd4);
      phase = "closed tracker";
      closed_tracker(3'd1);
      closed_tracker(3'd2);
      phase = "closed commits";
      closed_commits(3'd1, 8);
      closed_commits(3'd3, 8);
    end else if ($test$plusargs("commit_ahead")) begin
      phase = "commit with commands ahead";
      for (int round = 0; round < 4; round++) begin
        commit_ahead(AheadLazy);
        commit_ahead(AheadNeutral);
        commit_ahead(AheadMode);
        commit_ahead(AheadScan);
        commit_ahead(AheadHeld);
      end
      if (ahead_rounds != 20) begin
        $display("ERROR: %0d of 20 rounds with commands ahead checked", ahead_rounds);
        errors++;
      end
      named_verdict("sequencer:commit_ahead", ahead_errors, "commit with commands ahead");
    end else if ($test$plusargs("held_barrier")) begin
      phase = "held barrier";
      held_barrier(427);
      held_barrier(563);
      held_barrier(467);
      if (held_rounds != 3) begin
        $display("ERROR: %0d of 3 held barrier rounds checked", held_rounds);
        errors++;
      end
    end else if ($test$plusargs("fault_mode_held")) begin
      phase = "held mode command in media fault";
      fault_mode_held();
      if (held_fault_checks != 1) begin
        $display("ERROR: the held mode command in media fault was not checked");
        errors++;
      end
      named_verdict("sequencer:held_mode_fault", held_fault_errors,
                    "held mode command in media fault");
    end else if ($test$plusargs("fault_adopt_sweep")) begin
      phase = "media fault around an adoption";
      fault_adopt_sweep();
      if (sweep_rounds != 8) begin
        $display("ERROR: %0d of 8 adoption rounds checked", sweep_rounds);
        errors++;
      end
      named_verdict("sequencer:adopt_fault_sweep", sweep_errors, "media fault around an adoption");
    end else if ($test$plusargs("fault_mode_queued")) begin
      phase = "mode in media fault behind records";
      fault_mode_queued();
      if (queued_modes != 1) begin
        $display("ERROR: the mode command behind queued records was not checked");
        errors++;
      end
    end else if ($test$plusargs("fault_mode")) begin
      phase = "mode in media fault";
      fault_mode_pending(PendingBound);
      run_reset();
      fault_mode_pending(PendingUnbound);
      run_reset();
      fault_mode_pending(PendingLazy);
    end else if ($test$plusargs("placement")) begin
      phase = "short end";
      place_short_end();
      phase = "group commit";
      place_group_commit(3'd4, 1024, 200, 100, 30);
      place_group_commit(3'd1, 1000, 100, 427, 8);
      place_group_commit(3'd1, 1000, 100, 563, 8);
      place_group_commit(3'd1, 1000, 100, 467, 8);
      phase = "abort markers";
      for (int unsigned lanes = 1; lanes <= 4; lanes++) place_abort_markers(3'(lanes));
      phase = "behind a partly filled stripe";
      for (int unsigned lanes = 1; lanes <= 4; lanes++) place_behind_partial(3'(lanes));
      phase = "stripe multiples";
      place_stripe_multiples();
      if (stripe_multiples != 396 || behind_multiples != 396 || far_closes == 0 ||
          whole_behind == 0 || marker_cases != 12 || behind_partial != 16) begin
        $display("ERROR: %0d and %0d stripe multiples placed, expected 396 each, %0d marker %s",
                 stripe_multiples, behind_multiples, marker_cases, "cases of 12");
        $display("  %0d records behind a partly filled stripe of 16", behind_partial);
        errors++;
      end
    end else begin
      run_traffic();
    end

    tb_unit_pkg::finish_test(errors);
  end

endmodule
