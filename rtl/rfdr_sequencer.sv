module rfdr_sequencer
  import rfdr_pkg::*;
  import rfdr_sequencer_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       desc_valid_i,
    output logic       desc_ready_o,
    input  desc_t      desc_i,
    input  logic       desc_append_i,
    input  logic       desc_stop_i,
    input  logic       ring_append_i,
    input  mode_t      mode_i,
    input  logic       quiesced_i,
    input  logic       fault_start_i,
    output lsn_t       next_lsn_o,
    input  logic       lsn_wr_i,
    input  lsn_t       lsn_wdata_i,
    output logic       mode_set_o,
    output mode_t      mode_new_o,
    input  logic       mode_busy_i,
    input  logic       gen_open_i,
    output logic       gen_request_o,
    output logic       mode_adopt_o,
    output logic       scan_valid_o,
    input  logic       scan_ready_i,
    output scan_cmd_t  scan_o,
    input  logic       scan_busy_i,
    output logic       pay_cmd_valid_o,
    input  logic       pay_cmd_ready_i,
    output pay_cmd_t   pay_cmd_o,
    output logic       rec_valid_o,
    input  logic       rec_ready_i,
    output rec_cmd_t   rec_o,
    input  logic       abort_valid_i,
    output logic       abort_ready_o,
    input  abort_req_t abort_i,
    output logic       barrier_valid_o,
    input  logic       barrier_ready_i,
    output barrier_t   barrier_o,
    input  logic       commit_req_i,
    output logic       commit_done_o,
    output pos_t       commit_end_o,
    output pos_t       seq_pos_o,
    output logic       append_waiting_o,
    output logic       stripe_tight_o,
    input  pos_t       prog_pos_i,
    input  logic       writer_idle_i,
    output pos_t       admit_pos_o,
    output pos_t       fetch_pos_o,
    output logic       cpl_valid_o,
    input  logic       cpl_ready_i,
    output cpl_req_t   cpl_o,
    output logic       idle_o
);

  localparam int unsigned InputDepth = 2;
  localparam int unsigned OutputDepth = 2;
  localparam int unsigned InputCountWidth = $clog2(InputDepth + 1);
  localparam int unsigned OutputCountWidth = $clog2(OutputDepth + 1);

  localparam int unsigned CommitRoom = 2 * RecOverhead;
  localparam int unsigned AbortBytes = RecOverhead + 4;
  localparam int unsigned BlockKib = Cfg.PagesPerBlock * PageBytes / 1024;
  localparam int unsigned LsnSplit = $bits(lsn_t) / 2;

  typedef logic [LsnSplit:0] lsn_low_t;
  typedef logic [$bits(lsn_t)-LsnSplit-1:0] lsn_high_t;

  function automatic logic segment_ok(input logic [15:0] segment_kib);
    logic ok;
    ok = 1'b0;
    for (int unsigned shift = 0; shift < 5; shift++) begin
      if ((BlockKib << shift) <= 32'hFFFF && segment_kib == 16'(BlockKib << shift)) begin
        ok = 1'b1;
      end
    end
    return ok;
  endfunction

  function automatic pos_t align_line(input pos_t pos);
    return pos & ~pos_t'(LineBytes - 1);
  endfunction

  function automatic decoded_t decode_head(input desc_t desc, input tail_split_t split,
                                           input logic [2:0] lanes);
    decoded_t head;
    head = '0;
    head.desc = desc;
    case (desc.opcode)
      OpAppend: head.kind = KindAppend;
      OpDurable: head.kind = KindDurable;
      OpLazy: head.kind = KindLazy;
      OpMode: head.kind = KindMode;
      OpScan: head.kind = KindScan;
      default: head.kind = KindBadOpcode;
    endcase
    head.reserved = desc.ident[3:0] >= RecCommit;
    head.size = size_t'(desc.w1[15:0]) + size_t'(RecOverhead);
    head.tail = stripe_tail(split, lanes);
    head.need = room_t'(desc.w1[15:0]) + room_t'(RecOverhead + CommitRoom);
    head.mode_ok = desc.w1[2:0] != 3'd0 && 32'(desc.w1[2:0]) <= Cfg.Lanes &&
        32'(desc.w1[2:0]) <= MaxLanes && segment_ok(desc.w1[31:16]);
    return head;
  endfunction

  function automatic tail_split_t split_of(input logic [15:0] length);
    return stripe_split(size_t'(length) + size_t'(RecOverhead));
  endfunction

  typedef struct packed {
    desc_t       desc;
    tail_split_t split;
  } queued_t;

  // what a command means to group commit, a host append or a mode or scan command
  typedef struct packed {
    logic append;
    logic stop;
  } wait_kind_t;

  function automatic wait_kind_t wait_kind(input kind_e kind, input logic reserved);
    wait_kind_t meaning;
    meaning.append = kind == KindAppend && !reserved;
    meaning.stop   = kind inside {KindMode, KindScan};
    return meaning;
  endfunction

  // input queue
  logic input_valid;
  logic input_ready;
  queued_t input_push;
  queued_t input_head;
  desc_t input_desc;
  logic [InputCountWidth-1:0] input_count;
  logic input_take;
  wait_kind_t queued_wait_q[InputDepth];
  wait_kind_t queued_wait_d[InputDepth];

  // head register
  decoded_t head_q;
  decoded_t head_d;
  logic head_valid_q;
  logic head_consume;
  logic [2:0] lanes_q;
  logic head_load;
  wait_kind_t head_wait_q;
  wait_kind_t head_wait_d;
  logic head_held;

  // media fault
  logic media_fault_q;
  logic drop_fault_q;

  // log state
  lsn_t next_lsn_q;
  lsn_t last_lsn_q;
  lsn_low_t lsn_low_next_q;
  lsn_high_t lsn_high_next_q;
  lsn_t lsn_after;
  logic has_cover_q;
  pos_t cover_end_q;
  pos_t seq_pos;
  pos_t append_end;
  pos_t commit_end;
  pos_t header_pos;
  pos_t admit_pos;
  pos_t fetch_pos;
  logic durable_open_q;
  logic marker_open_q;
  logic host_open_q;
  logic eob_owed_q;
  logic commit_done_q;
  pos_t commit_end_q;
  logic scan_wait;
  logic mode_wait_q;
  logic gen_open_q;
  logic gen_closed_q;
  logic [2:0] closed_age_q;
  logic no_generation;
  logic gen_missing_q;
  logic gen_request_q;
  logic gen_hold_q;
  logic gen_adopt_q;
  mode_t gen_mode_q;
  mode_t command_mode;
  logic mode_adopt;
  logic adopt_decided_q;
  mode_t mode_prev;
  logic append_waiting_q;
  logic append_waiting_d;
  logic stripe_tight_q;
  logic idle_q;
  logic idle;

  // output registers and queues
  logic barrier_valid_q;
  logic barrier_slot;
  barrier_t barrier_q;
  logic scan_valid;
  logic rec_push;
  logic rec_space;
  rec_cmd_t rec_push_data;
  logic [OutputCountWidth-1:0] rec_count;
  logic pay_push;
  logic pay_space;
  pay_cmd_t pay_push_data;
  logic [OutputCountWidth-1:0] pay_count;
  logic cpl_push;
  logic cpl_space;
  cpl_req_t cpl_push_data;
  logic [OutputCountWidth-1:0] cpl_count;
  logic abort_valid;
  logic abort_pop;
  abort_req_t abort_req;

  // dispatch
  dispatch_t decided;
  logic decided_none;
  dispatch_t dispatch;
  logic [7:0] complete_status;
  logic catching_up;
  logic settled;
  logic tight;
  logic idle_close;
  logic commit_close;
  logic header_admitted;
  logic window_ok;
  logic window_fresh;
  logic flush_space;
  logic host_append;

  assign input_push.desc  = desc_i;
  assign input_push.split = split_of(desc_i.w1[15:0]);

  rfdr_fifo #(
      .data_t(queued_t),
      .Depth (InputDepth)
  ) u_input (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(desc_valid_i),
      .ready_o(desc_ready_o),
      .data_i (input_push),
      .valid_o(input_valid),
      .ready_i(input_ready),
      .data_o (input_head),
      .count_o(input_count)
  );

  // The media fault is held here beside its loads, set by the stripe writer's fault start and
  // cleared by a mode set as the stripe writer's own flag is, so the wire across the block ends
  // on a flop input. The copy that drops a dispatch drives the wide enables of the carry-out, and
  // keep stops synthesis from merging it with the one the decision and the state read.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      media_fault_q <= 1'b0;
    end else if (mode_set_o) begin
      media_fault_q <= 1'b0;
    end else if (fault_start_i) begin
      media_fault_q <= 1'b1;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_fault_q <= 1'b0;
    end else if (mode_set_o) begin
      drop_fault_q <= 1'b0;
    end else if (fault_start_i) begin
      drop_fault_q <= 1'b1;
    end
  end

  // head decode
  assign input_desc = input_head.desc;
  assign head_d = decode_head(input_desc, input_head.split, lanes_q);

  // the lane count of the open stripe, which changes only while a mode command holds the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q <= 3'd1;
    end else if (dispatch.mode) begin
      lanes_q <= head_q.desc.w1[2:0];
    end
  end

  assign head_load   = input_valid && (!head_valid_q || head_consume);
  assign input_ready = !head_valid_q || head_consume;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
    end else if (head_consume) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= head_d;
    end
  end

  // dispatch
  rfdr_sequencer_dispatch u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lsn_wr_i       (lsn_wr_i),
      .head_valid_i   (head_valid_q),
      .head_i         (head_q),
      .head_load_i    (head_load),
      .lanes_i        (lanes_q),
      .next_durable_i (input_valid && input_desc.opcode == OpDurable),
      .stepping_i     (catching_up),
      .scan_wait_i    (scan_wait),
      .mode_wait_i    (mode_wait_q),
      .mode_done_i    (!mode_set_o && !mode_busy_i),
      .mode_hold_i    (gen_missing_q || gen_hold_q),
      .gen_adopt_i    (gen_hold_q && gen_adopt_q),
      .settled_i      (settled),
      .eob_owed_i     (eob_owed_q),
      .marker_open_i  (marker_open_q),
      .host_open_i    (host_open_q),
      .durable_open_i (durable_open_q),
      .commit_req_i   (commit_req_i),
      .commit_done_i  (commit_done_q),
      .abort_valid_i  (abort_valid),
      .media_fault_i  (media_fault_q),
      .quiesced_i     (quiesced_i),
      .writer_idle_i  (writer_idle_i),
      .idle_i         (idle),
      .scan_valid_i   (scan_valid),
      .rec_space_i    (rec_space),
      .pay_space_i    (pay_space),
      .cpl_space_i    (cpl_space),
      .flush_space_i  (flush_space),
      .barrier_space_i(barrier_slot),
      .tight_i        (tight),
      .idle_close_i   (idle_close),
      .commit_close_i (commit_close),
      .header_ok_i    (header_admitted),
      .gen_closed_i   (gen_closed_q && &closed_age_q),
      .window_ok_i    (window_ok),
      .window_fresh_i (window_fresh),
      .barrier_full_i (!barrier_ready_i && !barrier_valid_q),
      .dispatch_o     (decided),
      .dispatch_none_o(decided_none),
      .status_o       (complete_status)
  );

  assign host_append = head_q.kind == KindAppend && !head_q.reserved && !media_fault_q;

  // An append decided in the cycle before a media fault is dropped when the fault arrives and is
  // decided again, as a MEDIA_ERROR completion, because no append takes an LSN in media fault.
  // The record queues write their free slot ahead, so the fault reaches only their pointers.
  // A held mode command's completion meets the fault the same way and is decided again as a
  // mode command, which clears the fault.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adopt_decided_q <= 1'b0;
    end else begin
      adopt_decided_q <= mode_adopt;
    end
  end

  always_comb begin
    dispatch          = decided;
    dispatch.append   = decided.append && !drop_fault_q;
    dispatch.complete = decided.complete && !(adopt_decided_q && drop_fault_q);
  end

  assign head_consume = dispatch.append || dispatch.barrier || dispatch.complete || dispatch.scan;

  // Appends waiting for group commit, in the order of the head, the input queue and the rings. A
  // commit waits for an append anywhere in that order unless a mode or scan command, or a barrier
  // held by a full tracker, comes before it, because the append could not be sequenced before
  // the log is quiesced or a barrier completes. The rings' flag lags a cycle, so a descriptor
  // handed over in this or the last cycle is counted there and here, which moves no verdict.
  assign input_take = desc_valid_i && desc_ready_o;
  assign head_held = head_valid_q && head_q.kind inside {KindDurable, KindLazy} &&
      !barrier_ready_i && !barrier_valid_q && !no_generation && !head_consume;

  always_comb begin
    for (int unsigned entry = 0; entry < InputDepth; entry++) begin
      queued_wait_d[entry] = queued_wait_q[entry];
      if (head_load) begin
        queued_wait_d[entry] = (entry + 1 < InputDepth) ? queued_wait_q[entry+1] : '0;
      end
    end
    if (input_take) begin
      queued_wait_d[32'(input_count)-32'(head_load)].append = desc_append_i;
      queued_wait_d[32'(input_count)-32'(head_load)].stop   = desc_stop_i;
    end
    head_wait_d = head_wait_q;
    if (head_load) begin
      head_wait_d = queued_wait_q[0];
    end else if (head_consume) begin
      head_wait_d = '0;
    end
  end

  always_comb begin
    append_waiting_d = ring_append_i;
    for (int entry = InputDepth - 1; entry >= 0; entry--) begin
      if (queued_wait_d[entry].stop) append_waiting_d = 1'b0;
      if (queued_wait_d[entry].append) append_waiting_d = 1'b1;
    end
    if (head_wait_d.stop || head_held) append_waiting_d = 1'b0;
    if (head_wait_d.append) append_waiting_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_wait_q    <= '{default: '0};
      head_wait_q      <= '0;
      append_waiting_q <= 1'b0;
    end else begin
      queued_wait_q    <= queued_wait_d;
      head_wait_q      <= head_wait_d;
      append_waiting_q <= append_waiting_d;
    end
  end

  assign abort_pop = dispatch.abort_marker;

  // stream position, open stripe and admission
  rfdr_sequencer_stream u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .put_append_i  (decided.append),
      .drop_append_i (drop_fault_q),
      .put_commit_i  (dispatch.commit),
      .put_abort_i   (dispatch.abort_marker),
      .put_eob_i     (dispatch.eob),
      .put_mode_i    (dispatch.mode),
      .mode_lanes_i  (head_q.desc.w1[2:0]),
      .head_size_i   (head_q.size),
      .head_tail_i   (head_q.tail),
      .head_need_i   (head_q.need),
      .prog_pos_i    (prog_pos_i),
      .seq_pos_o     (seq_pos),
      .append_end_o  (append_end),
      .commit_end_o  (commit_end),
      .header_pos_o  (header_pos),
      .admit_pos_o   (admit_pos),
      .fetch_pos_o   (fetch_pos),
      .stepping_o    (catching_up),
      .tight_o       (tight),
      .idle_close_o  (idle_close),
      .commit_close_o(commit_close),
      .header_ok_o   (header_admitted),
      .window_ok_o   (window_ok),
      .window_fresh_o(window_fresh),
      .flush_space_o (flush_space)
  );

  // records to the framer
  always_comb begin
    rec_push_data = '0;
    rec_push_data.pos = seq_pos;
    rec_push_data.lsn = last_lsn_q;
    rec_push_data.rtype = RecEob;
    if (decided.commit) begin
      rec_push_data.rtype = RecCommit;
    end
    if (decided.abort_marker) begin
      rec_push_data.rtype = RecAbort;
      rec_push_data.stream = abort_req.stream;
      rec_push_data.len = 16'(AbortBytes - RecOverhead);
      rec_push_data.aux = abort_req.lsn;
    end
    if (decided.append) begin
      rec_push_data.rtype = head_q.desc.ident[3:0];
      rec_push_data.stream = head_q.desc.ident[7:4];
      rec_push_data.len = head_q.desc.w1[15:0];
      rec_push_data.lsn = next_lsn_q;
      rec_push_data.addr_lo = head_q.desc.w2[2:0];
      rec_push_data.tag = head_q.desc.tag;
    end
  end

  assign rec_push = dispatch.eob || dispatch.commit || dispatch.abort_marker || dispatch.append;
  assign pay_push = dispatch.append && head_q.desc.w1[15:0] != '0;
  assign pay_push_data = '{addr: head_q.desc.w2, len: head_q.desc.w1[15:0], pos: header_pos};

  // completions decided here
  always_comb begin
    cpl_push_data        = '0;
    cpl_push_data.opcode = head_q.desc.opcode[3:0];
    cpl_push_data.status = complete_status;
    cpl_push_data.tag    = head_q.desc.tag;
    if (mode_wait_q) begin
      cpl_push_data.result = {mode_prev.segment_kib, 13'd0, mode_prev.lanes};
      cpl_push_data.w2     = mode_prev.group_commit;
      cpl_push_data.w3     = {16'd0, mode_prev.epoch};
    end else if (mode_adopt) begin
      cpl_push_data.result = {mode_i.segment_kib, 13'd0, mode_i.lanes};
      cpl_push_data.w2     = mode_i.group_commit;
      cpl_push_data.w3     = {16'd0, mode_i.epoch};
    end
  end

  assign cpl_push = dispatch.complete;

  // A mode command keeps the head until the space manager has placed the new generation, which
  // can wait for a checkpoint write, and only then completes with the mode it replaced.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_wait_q <= 1'b0;
    end else if (dispatch.mode) begin
      mode_wait_q <= 1'b1;
    end else if (dispatch.complete) begin
      mode_wait_q <= 1'b0;
    end
  end

  // No generation is open from reset, and from a head write or a next-lsn jump until a mode
  // command opens one. Both of these come on a quiesced log. An erase fault also ends the
  // generation, and the media fault follows only once the lanes stop, so a close that leaves
  // records to program is not counted and appends and barriers wait for the fault as before.
  // The window is judged only once admit_pos has followed prog_pos for three cycles, because a
  // media fault and the mode command that ends it move prog_pos.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_open_q   <= 1'b0;
      gen_closed_q <= 1'b1;
      closed_age_q <= '0;
    end else begin
      gen_open_q   <= gen_open_i;
      closed_age_q <= {closed_age_q[1:0], gen_closed_q && !media_fault_q};
      if (gen_open_i) begin
        gen_closed_q <= 1'b0;
      end else if (gen_open_q) begin
        gen_closed_q <= seq_pos == prog_pos_i;
      end
    end
  end

  assign no_generation = gen_closed_q && !media_fault_q && &closed_age_q;

  // Records staged with no generation open would keep a mode command out for good, so the command
  // waits for them instead and asks the space manager for a generation to program them in, with
  // its own segment size and epoch and the lane count the records were sequenced for. With that
  // lane count the generation is the command's own, and the command completes once the log is
  // quiesced without a mode_set, which would restart the stripe writer and mark a second start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_missing_q <= 1'b0;
      gen_request_q <= 1'b0;
      gen_hold_q    <= 1'b0;
      gen_adopt_q   <= 1'b0;
    end else begin
      gen_missing_q <= !gen_open_i && seq_pos != prog_pos_i && !media_fault_q;
      gen_request_q <= head_valid_q && head_q.kind == KindMode && head_q.mode_ok && !mode_wait_q
          && gen_missing_q;
      if (dispatch.mode || head_consume) begin
        gen_hold_q <= 1'b0;
      end else if (gen_request_q) begin
        gen_hold_q <= 1'b1;
      end
      gen_adopt_q <= head_q.desc.w1[2:0] == lanes_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_valid_q && !mode_wait_q) begin
      gen_mode_q <= '{
          lanes: lanes_q,
          segment_kib: head_q.desc.w1[31:16],
          group_commit: head_q.desc.w2,
          epoch: head_q.desc.w3[15:0]
      };
    end
  end

  assign mode_adopt   = gen_hold_q && gen_adopt_q && !media_fault_q;
  assign mode_new_o   = (gen_request_q || gen_hold_q) ? gen_mode_q : command_mode;
  assign mode_adopt_o = dispatch.complete && mode_adopt;

  rfdr_fifo #(
      .data_t    (rec_cmd_t),
      .Depth     (OutputDepth),
      .WriteAhead(1'b1)
  ) u_rec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(rec_push),
      .ready_o(rec_space),
      .data_i (rec_push_data),
      .valid_o(rec_valid_o),
      .ready_i(rec_ready_i),
      .data_o (rec_o),
      .count_o(rec_count)
  );

  rfdr_fifo #(
      .data_t    (pay_cmd_t),
      .Depth     (OutputDepth),
      .WriteAhead(1'b1)
  ) u_pay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(pay_push),
      .ready_o(pay_space),
      .data_i (pay_push_data),
      .valid_o(pay_cmd_valid_o),
      .ready_i(pay_cmd_ready_i),
      .data_o (pay_cmd_o),
      .count_o(pay_count)
  );

  rfdr_fifo #(
      .data_t(cpl_req_t),
      .Depth (OutputDepth)
  ) u_cpl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(cpl_push),
      .ready_o(cpl_space),
      .data_i (cpl_push_data),
      .valid_o(cpl_valid_o),
      .ready_i(cpl_ready_i),
      .data_o (cpl_o),
      .count_o(cpl_count)
  );

  rfdr_skid #(
      .data_t(abort_req_t)
  ) u_abort (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(abort_valid_i),
      .ready_o(abort_ready_o),
      .data_i (abort_i),
      .valid_o(abort_valid),
      .ready_i(abort_pop),
      .data_o (abort_req)
  );

  // The next lsn is incremented in halves a cycle ahead, and the low carry picks the upper half
  // at the append. No append is carried out in the cycle after the lsn moves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsn_low_next_q  <= '0;
      lsn_high_next_q <= '0;
    end else begin
      lsn_low_next_q  <= lsn_low_t'(split_low(word_t'(next_lsn_q), word_t'(1), LsnSplit));
      lsn_high_next_q <= lsn_high_t'(increment(word_t'(next_lsn_q) >> LsnSplit));
    end
  end

  assign lsn_after = lsn_t'(split_join(
      word_t'(lsn_low_next_q), word_t'(next_lsn_q) >> LsnSplit, word_t'(lsn_high_next_q), LsnSplit
  ));

  // lsn register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_lsn_q  <= '0;
      last_lsn_q  <= '1;
      has_cover_q <= 1'b0;
      cover_end_q <= '0;
    end else if (lsn_wr_i) begin
      next_lsn_q  <= lsn_wdata_i;
      // lsn_wdata_i arrives late in the cycle, hence the decrement with a reduction per bit
      last_lsn_q  <= lsn_t'(decrement(word_t'(lsn_wdata_i)));
      has_cover_q <= 1'b0;
    end else if (dispatch.append) begin
      next_lsn_q  <= lsn_after;
      last_lsn_q  <= next_lsn_q;
      has_cover_q <= 1'b1;
      cover_end_q <= append_end;
    end
  end

  // commit placement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eob_owed_q     <= 1'b0;
      marker_open_q  <= 1'b0;
      host_open_q    <= 1'b0;
      commit_done_q  <= 1'b0;
      commit_end_q   <= '0;
      durable_open_q <= 1'b0;
    end else begin
      commit_done_q <= dispatch.commit;
      // An abort marker alone in the open stripe would wait there for traffic that may never
      // come, so the stripe is closed once the input runs dry. A stripe that also holds a host
      // record waits for that record's durable barrier, whose commit closes it.
      if (dispatch.eob || dispatch.append || dispatch.mode) begin
        marker_open_q <= 1'b0;
      end else if (dispatch.abort_marker && !host_open_q) begin
        marker_open_q <= 1'b1;
      end
      if (dispatch.eob || dispatch.mode) begin
        host_open_q <= 1'b0;
      end else if (dispatch.append) begin
        host_open_q <= 1'b1;
      end
      if (dispatch.commit) begin
        eob_owed_q   <= 1'b1;
        commit_end_q <= commit_end;
      end else if (dispatch.eob) begin
        eob_owed_q <= 1'b0;
      end
      // a durable barrier still waiting for the tracker misses this commit and needs the next
      if (media_fault_q || dispatch.mode) begin
        durable_open_q <= 1'b0;
      end else if (dispatch.barrier && head_q.kind == KindDurable) begin
        durable_open_q <= 1'b1;
      end else if (dispatch.commit) begin
        durable_open_q <= barrier_valid_q && !barrier_ready_i && barrier_q.durable &&
            !barrier_q.media_error;
      end
    end
  end

  // barrier to the tracker
  // A barrier is decided only while the tracker has a free slot, which stays free until the
  // barrier arrives two cycles later. A 17th barrier thus waits at the head with the commands
  // behind it, and every barrier reaches the tracker at the stream position it was sequenced at.
  assign barrier_slot = barrier_ready_i && !barrier_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_valid_q <= 1'b0;
    end else if (dispatch.barrier) begin
      barrier_valid_q <= 1'b1;
    end else if (barrier_ready_i) begin
      barrier_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch.barrier) begin
      barrier_q <= '{
          tag: head_q.desc.tag,
          durable: head_q.kind == KindDurable,
          media_error: media_fault_q,
          has_cover: has_cover_q,
          cover_lsn: has_cover_q ? last_lsn_q : '0,
          cover_end: cover_end_q
      };
    end
  end

  // mode and scan handoff
  rfdr_sequencer_command u_command (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dispatch_i  (dispatch != '0),
      .mode_go_i   (dispatch.mode),
      .scan_go_i   (dispatch.scan),
      .desc_i      (head_q.desc),
      .settled_o   (settled),
      .scan_wait_o (scan_wait),
      .mode_set_o  (mode_set_o),
      .mode_new_o  (command_mode),
      .mode_i      (mode_i),
      .mode_prev_o (mode_prev),
      .scan_valid_o(scan_valid),
      .scan_ready_i(scan_ready_i),
      .scan_o      (scan_o),
      .scan_busy_i (scan_busy_i)
  );

  // status to the tracker and the register file
  // A decision is not waited for in idle_q but in the dispatch flags it sets a cycle later, which
  // gives the same idle flag without a path from the inputs through the decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stripe_tight_q <= 1'b0;
      idle_q         <= 1'b1;
    end else begin
      stripe_tight_q <= head_valid_q && host_append && !catching_up && durable_open_q && tight;
      idle_q <= decided == '0 && !rec_valid_o && !pay_cmd_valid_o && !barrier_valid_q &&
          !scan_valid && !abort_valid && !eob_owed_q && !commit_done_q && !mode_set_o &&
          !mode_wait_q && !scan_wait && seq_pos == prog_pos_i;
    end
  end

  assign next_lsn_o       = next_lsn_q;
  assign scan_valid_o     = scan_valid;
  assign barrier_valid_o  = barrier_valid_q;
  assign barrier_o        = barrier_q;
  assign commit_done_o    = commit_done_q;
  assign gen_request_o    = gen_request_q;
  assign commit_end_o     = commit_end_q;
  assign seq_pos_o        = seq_pos;
  assign append_waiting_o = append_waiting_q;
  assign stripe_tight_o   = stripe_tight_q;
  assign admit_pos_o      = admit_pos;
  assign fetch_pos_o      = fetch_pos;
  assign idle             = idle_q && decided_none;
  assign idle_o           = idle;

  // assertions
  // yosys defines SYNTHESIS for the proofs too, so the checker state is kept under FORMAL
`ifdef FORMAL
  `define RFDR_SEQUENCER_CHECKS
`elsif SYNTHESIS
`else
  `define RFDR_SEQUENCER_CHECKS
`endif

`ifdef RFDR_SEQUENCER_CHECKS
  // the record stream as the framer sees it
  logic rec_take;
  logic rec_host;
  pos_t rec_next;
  lsn_t check_lsn_q;
  pos_t check_pos_q;
  logic check_eob_q;
  pos_t check_commit_end_q;
  pos_t check_commit_end;
  logic window_kept;

  assign rec_take = rec_valid_o && rec_ready_i;
  assign rec_host = rec_o.rtype < RecCommit;
  assign rec_next = (rec_o.rtype == RecEob) ? align_line(
      rec_o.pos + pos_t'(RecOverhead + LineBytes - 1)
  ) : rec_o.pos + pos_t'(RecOverhead) + pos_t'(rec_o.len);
  assign check_commit_end = commit_done_o ? commit_end_o : check_commit_end_q;
  assign window_kept = $signed(admit_pos - append_end) >= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_lsn_q        <= '0;
      check_pos_q        <= '0;
      check_eob_q        <= 1'b0;
      check_commit_end_q <= '0;
    end else begin
      if (lsn_wr_i) begin
        check_lsn_q <= lsn_wdata_i;
      end else if (rec_take && rec_host) begin
        check_lsn_q <= check_lsn_q + 1'b1;
      end
      if (rec_take) begin
        check_pos_q <= rec_next;
        check_eob_q <= rec_o.rtype == RecCommit;
      end else if (mode_set_o) begin
        check_pos_q <= align_line(check_pos_q + pos_t'(LineBytes - 1));
      end
      if (commit_done_o) begin
        check_commit_end_q <= commit_end_o;
      end
    end
  end

`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (barrier_valid_o && !barrier_ready_i |=> barrier_valid_o && $stable(barrier_o));

  // A media fault clears only after a mode command, and no barrier waits in the handoff register
  // then, so none can miss the fault there.
  assert property (dispatch.mode || mode_wait_q |-> !barrier_valid_q);
  assert property (drop_fault_q == media_fault_q);
  assert property (mode_wait_q |-> !eob_owed_q);
  assert property (mode_set_o |-> mode_wait_q);
  assert property (dispatch.mode |-> $past(quiesced_i));
  assert property (dispatch.complete && mode_wait_q |-> $past(!mode_busy_i && !mode_set_o));
  assert property (dispatch.complete && gen_hold_q |-> mode_adopt);
  assert property (commit_done_o |=> !commit_done_o);

  // lsns are issued consecutively, each once, to host types only
  assert property (dispatch.append && !lsn_wr_i |=> next_lsn_q == $past(next_lsn_q) + 1'b1);
  assert property (!dispatch.append && !lsn_wr_i |=> $stable(next_lsn_q));
  assert property (last_lsn_q == next_lsn_q - 1'b1);
  assert property (dispatch.append |-> head_q.desc.ident[3:0] < RecCommit);
  assert property (rec_take && rec_host |-> rec_o.lsn == check_lsn_q);
  assert property (rec_take && !rec_host |-> rec_o.lsn == check_lsn_q - 1'b1);
  assert property (rec_take |-> rec_o.rtype != RecReserved);
  assert property (pay_push |-> pay_push_data.pos == rec_push_data.pos + pos_t'(HeaderBytes));

  // records are packed back to back, with a line boundary after each end-of-burst
  assert property (rec_take |-> rec_o.pos == check_pos_q);

  // a commit is followed at once by an end-of-burst record, and its end is reported
  assert property (rec_take && check_eob_q |-> rec_o.rtype == RecEob);
  assert property (rec_take && rec_o.rtype == RecCommit |->
                   check_commit_end == rec_o.pos + pos_t'(RecOverhead));
  assert property (dispatch.commit |=> eob_owed_q);
  assert property (eob_owed_q |-> dispatch == '0 || dispatch.eob);

  // the open stripe follows the mode
  assert property (mode_set_o |->
                   32'(u_stream.capacity_q) == 32'(mode_new_o.lanes) * UnitBodyBytes);
  assert property (!mode_set_o |-> 32'(u_stream.capacity_q) == 32'(mode_i.lanes) * UnitBodyBytes);

  // with no generation open a record staged ends inside the staging window
  assert property (dispatch.append |-> !$past(no_generation) || window_kept);

  // commit room is kept while a durable barrier waits, and headers stay inside admission
  assert property (dispatch.append && durable_open_q |-> u_stream.room_q >= head_q.need);
  // an append is decided a cycle before it is carried out, with its header inside admission
  assert property (dispatch.append |-> $past(header_admitted));

  // dispatch only on flags taken from the state as it stands
  assert property (dispatch != '0 |-> $past(dispatch) == '0);

  assert property (32'(input_count) <= InputDepth);

  // the kinds kept for group commit belong to the commands they stand for
  assert property (head_valid_q |-> head_wait_q == wait_kind(head_q.kind, head_q.reserved));
  assert property (!head_valid_q |-> head_wait_q == '0);
  assert property (input_valid |-> queued_wait_q[0] == wait_kind(head_d.kind, head_d.reserved));
  for (genvar entry = 0; entry < InputDepth; entry++) begin : g_queued_wait
    assert property (32'(input_count) <= entry |-> queued_wait_q[entry] == '0);
  end
  assert property (input_valid |-> input_head.split == split_of(input_head.desc.w1[15:0]));
  assert property (head_valid_q && !mode_wait_q |-> head_q == decode_head(
      head_q.desc, split_of(head_q.desc.w1[15:0]), lanes_q
  ));
  assert property (32'(lanes_q) * UnitBodyBytes == 32'(u_stream.capacity_q));
  assert property (32'(rec_count) <= OutputDepth);
  assert property (32'(pay_count) <= OutputDepth);
  assert property (32'(cpl_count) <= OutputDepth);
`else
  always_comb begin
    if (rst_ni) begin
      assert (last_lsn_q == next_lsn_q - 1'b1);
      if (dispatch.append) assert (head_q.desc.ident[3:0] < RecCommit);
      if (rec_take && rec_host) assert (rec_o.lsn == check_lsn_q);
      if (rec_take && !rec_host) assert (rec_o.lsn == check_lsn_q - 1'b1);
      if (rec_take) assert (rec_o.rtype != RecReserved);
      if (pay_push) assert (pay_push_data.pos == rec_push_data.pos + pos_t'(HeaderBytes));
      if (rec_take) assert (rec_o.pos == check_pos_q);
      if (rec_take && check_eob_q) assert (rec_o.rtype == RecEob);
      if (rec_take && rec_o.rtype == RecCommit) begin
        assert (check_commit_end == rec_o.pos + pos_t'(RecOverhead));
      end
      if (eob_owed_q) assert (dispatch == '0 || dispatch.eob);
      if (eob_owed_q || dispatch.commit) assert (flush_space);
      if (dispatch.append && durable_open_q) assert (u_stream.room_q >= head_q.need);
      if (input_valid) assert (input_head.split == split_of(input_head.desc.w1[15:0]));
      if (head_valid_q) assert (head_wait_q == wait_kind(head_q.kind, head_q.reserved));
      if (!head_valid_q) assert (head_wait_q == '0);
      if (head_valid_q && !mode_wait_q) begin
        assert (head_q == decode_head(head_q.desc, split_of(head_q.desc.w1[15:0]), lanes_q));
      end
      if (dispatch.mode || mode_wait_q) assert (!barrier_valid_q);
      if (mode_wait_q) assert (!eob_owed_q);
      if (mode_set_o) assert (mode_wait_q);
      assert (32'(lanes_q) * UnitBodyBytes == 32'(u_stream.capacity_q));
      assert (32'(rec_count) <= OutputDepth);
      assert (32'(pay_count) <= OutputDepth);
      assert (32'(cpl_count) <= OutputDepth);
    end
  end

  // consecutive lsns at the issue point
  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni)) begin
      if ($past(dispatch.append && !lsn_wr_i)) assert (next_lsn_q == $past(next_lsn_q) + 1'b1);
      if ($past(!dispatch.append && !lsn_wr_i)) assert (next_lsn_q == $past(next_lsn_q));
      if ($past(dispatch.commit)) assert (eob_owed_q);
      if ($past(barrier_valid_o && !barrier_ready_i)) begin
        assert (barrier_valid_o && barrier_o == $past(barrier_o));
      end
      if (dispatch.append) assert ($past(header_admitted));
    end
  end
`endif
  `undef RFDR_SEQUENCER_CHECKS
`endif

endmodule
