module rfdr_sequencer_formal
  import rfdr_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       desc_valid_i,
    input desc_t      desc_i,
    input logic       desc_append_i,
    input logic       desc_stop_i,
    input logic       ring_append_i,
    input mode_t      mode_i,
    input logic       quiesced_i,
    input logic       fault_start_i,
    input logic       mode_busy_i,
    input logic       gen_open_i,
    input logic       lsn_wr_i,
    input lsn_t       lsn_wdata_i,
    input logic       scan_ready_i,
    input logic       scan_busy_i,
    input logic       pay_cmd_ready_i,
    input logic       rec_ready_i,
    input logic       abort_valid_i,
    input abort_req_t abort_i,
    input logic       barrier_ready_i,
    input logic       commit_req_i,
    input pos_t       prog_pos_i,
    input logic       writer_idle_i,
    input logic       cpl_ready_i
);

  localparam int unsigned Entries = 2;

  logic desc_ready;
  lsn_t next_lsn;
  logic mode_set;
  mode_t mode_new;
  logic scan_valid;
  scan_cmd_t scan;
  logic pay_cmd_valid;
  pay_cmd_t pay_cmd;
  logic rec_valid;
  rec_cmd_t rec;
  logic abort_ready;
  logic barrier_valid;
  barrier_t barrier;
  logic commit_done;
  pos_t commit_end;
  pos_t seq_pos;
  logic append_waiting;
  logic stripe_tight;
  pos_t admit_pos;
  pos_t fetch_pos;
  logic cpl_valid;
  cpl_req_t cpl;
  logic idle;
  logic gen_request;
  logic mode_adopt;

  rfdr_sequencer dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_valid_i    (desc_valid_i),
      .desc_ready_o    (desc_ready),
      .desc_i          (desc_i),
      .desc_append_i   (desc_append_i),
      .desc_stop_i     (desc_stop_i),
      .ring_append_i   (ring_append_i),
      .mode_i          (mode_i),
      .quiesced_i      (quiesced_i),
      .fault_start_i   (fault_start_i),
      .next_lsn_o      (next_lsn),
      .lsn_wr_i        (lsn_wr_i),
      .lsn_wdata_i     (lsn_wdata_i),
      .mode_set_o      (mode_set),
      .mode_new_o      (mode_new),
      .mode_busy_i     (mode_busy_i),
      .gen_open_i      (gen_open_i),
      .gen_request_o   (gen_request),
      .mode_adopt_o    (mode_adopt),
      .scan_valid_o    (scan_valid),
      .scan_ready_i    (scan_ready_i),
      .scan_o          (scan),
      .scan_busy_i     (scan_busy_i),
      .pay_cmd_valid_o (pay_cmd_valid),
      .pay_cmd_ready_i (pay_cmd_ready_i),
      .pay_cmd_o       (pay_cmd),
      .rec_valid_o     (rec_valid),
      .rec_ready_i     (rec_ready_i),
      .rec_o           (rec),
      .abort_valid_i   (abort_valid_i),
      .abort_ready_o   (abort_ready),
      .abort_i         (abort_i),
      .barrier_valid_o (barrier_valid),
      .barrier_ready_i (barrier_ready_i),
      .barrier_o       (barrier),
      .commit_req_i    (commit_req_i),
      .commit_done_o   (commit_done),
      .commit_end_o    (commit_end),
      .seq_pos_o       (seq_pos),
      .append_waiting_o(append_waiting),
      .stripe_tight_o  (stripe_tight),
      .prog_pos_i      (prog_pos_i),
      .writer_idle_i   (writer_idle_i),
      .admit_pos_o     (admit_pos),
      .fetch_pos_o     (fetch_pos),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_o           (cpl),
      .idle_o          (idle)
  );

  function automatic pos_t record_next(input rec_cmd_t record);
    if (record.rtype == RecEob) begin
      return (record.pos + pos_t'(RecOverhead + LineBytes - 1)) & ~pos_t'(LineBytes - 1);
    end
    return record.pos + pos_t'(RecOverhead) + pos_t'(record.len);
  endfunction

  // reset in the first cycle, and again at any later cycle
  logic initial_q = 1'b1;
  logic idle_before_q;

  // a reset after the first one, kept through the reset itself
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
    if (!initial_q && !rst_ni) reset_seen_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) idle_before_q <= 1'b1;
    else idle_before_q <= idle;
  end

  function automatic logic host_append(input desc_t desc);
    return desc.opcode == OpAppend && desc.ident[3:0] < RecCommit;
  endfunction

  function automatic logic mode_or_scan(input desc_t desc);
    return desc.opcode == OpMode || desc.opcode == OpScan;
  endfunction

  // The register file writes the lsn only behind an idle sequencer, and reports quiesced behind
  // one too, except in media fault, when the log counts as quiesced whatever is in flight. The
  // rings give the kinds of the descriptor they offer, and their own flag is left free.
  always_comb begin
    if (initial_q) assume (!rst_ni);
    assume (desc_append_i == host_append(desc_i));
    assume (desc_stop_i == mode_or_scan(desc_i));
    if (lsn_wr_i) assume (idle);
    if (quiesced_i && !dut.media_fault_q) assume (idle_before_q);
  end

  // induction strengthening: the library queues keep their pointers and flags consistent
  always_comb begin
    if (rst_ni) begin
      assert (dut.u_input.count_q <= 2'd2);
      if (dut.u_input.ready_q) assert (dut.u_input.count_q != 2'd2);
      assert (dut.u_input.valid_q == (dut.u_input.count_q != 2'd0));
      assert (dut.u_input.write_ptr_q == dut.u_input.read_ptr_q + dut.u_input.count_q[0]);
      assert (dut.u_rec.count_q <= 2'd2);
      if (dut.u_rec.ready_q) assert (dut.u_rec.count_q != 2'd2);
      assert (dut.u_rec.valid_q == (dut.u_rec.count_q != 2'd0));
      assert (dut.u_rec.write_ptr_q == dut.u_rec.read_ptr_q + dut.u_rec.count_q[0]);
      assert (dut.u_pay.count_q <= 2'd2);
      if (dut.u_pay.ready_q) assert (dut.u_pay.count_q != 2'd2);
      assert (dut.u_pay.valid_q == (dut.u_pay.count_q != 2'd0));
      assert (dut.u_pay.write_ptr_q == dut.u_pay.read_ptr_q + dut.u_pay.count_q[0]);
      assert (dut.u_cpl.count_q <= 2'd2);
      if (dut.u_cpl.ready_q) assert (dut.u_cpl.count_q != 2'd2);
      assert (dut.u_cpl.valid_q == (dut.u_cpl.count_q != 2'd0));
      assert (dut.u_cpl.write_ptr_q == dut.u_cpl.read_ptr_q + dut.u_cpl.count_q[0]);
      if (dut.u_abort.skid_valid_q) assert (dut.u_abort.output_valid_q && !dut.u_abort.ready_q);
    end
  end

  // induction strengthening: the tail parts queued with each descriptor are its own
  always_comb begin
    if (rst_ni) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (entry < 32'(dut.u_input.count_q)) begin
          assert (dut.u_input.storage_q[dut.u_input.read_ptr_q + 1'(entry)].split ==
                  rfdr_sequencer_pkg::stripe_split(
              rfdr_sequencer_pkg::size_t'(dut.u_input.storage_q[dut.u_input.read_ptr_q +
                                                                1'(entry)].desc.w1[15:0]) +
              rfdr_sequencer_pkg::size_t'(RecOverhead)));
        end
      end
    end
  end

  // The append flag against the commands as they stand, decoded here from their descriptors: the
  // head, the input queue and then the rings' flag of the cycle before. A barrier at the head
  // that found the tracker full in the cycle before, with no generation closed, stops the order.
  logic ring_append_q;
  logic head_held_q;
  logic expected_waiting;
  desc_t queued_desc[Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_append_q <= 1'b0;
      head_held_q   <= 1'b0;
    end else begin
      ring_append_q <= ring_append_i;
      head_held_q <= dut.head_valid_q && dut.head_q.desc.opcode inside {OpDurable, OpLazy} &&
          !barrier_ready_i && !barrier_valid && !dut.no_generation && !dut.head_consume;
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_queued_desc
    assign queued_desc[entry] = dut.u_input.storage_q[dut.u_input.read_ptr_q+1'(entry)].desc;
  end

  always_comb begin
    expected_waiting = ring_append_q;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (entry < 32'(dut.u_input.count_q)) begin
        if (mode_or_scan(queued_desc[entry])) expected_waiting = 1'b0;
        if (host_append(queued_desc[entry])) expected_waiting = 1'b1;
      end
    end
    if (dut.head_valid_q) begin
      if (mode_or_scan(dut.head_q.desc) || head_held_q) expected_waiting = 1'b0;
      if (host_append(dut.head_q.desc)) expected_waiting = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (append_waiting == expected_waiting);
      // induction strengthening: the head's kind is its descriptor's, also while a mode waits
      if (dut.head_valid_q) begin
        assert ((dut.head_q.kind == rfdr_sequencer_pkg::KindAppend) ==
                (dut.head_q.desc.opcode == OpAppend));
        assert (dut.head_q.reserved == (dut.head_q.desc.ident[3:0] >= RecCommit));
        assert ((dut.head_q.kind inside {rfdr_sequencer_pkg::KindMode,
                                         rfdr_sequencer_pkg::KindScan}) ==
                mode_or_scan(dut.head_q.desc));
      end
      if (dut.mode_wait_q) begin
        assert (dut.head_valid_q && dut.head_q.kind == rfdr_sequencer_pkg::KindMode);
      end
      // induction strengthening: the kinds queued with each descriptor are its own
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (entry < 32'(dut.u_input.count_q)) begin
          assert (dut.queued_wait_q[entry].append == host_append(queued_desc[entry]));
          assert (dut.queued_wait_q[entry].stop == mode_or_scan(queued_desc[entry]));
        end else begin
          assert (dut.queued_wait_q[entry] == '0);
        end
      end
    end
  end

  // induction strengthening: the records queued for the framer continue the checked stream
  rec_cmd_t queued[Entries];
  logic [1:0] queued_count;

  assign queued_count = dut.u_rec.count_q;
  assign queued[0] = dut.u_rec.storage_q[dut.u_rec.read_ptr_q];
  assign queued[1] = dut.u_rec.storage_q[!dut.u_rec.read_ptr_q];

  always_comb begin
    lsn_t lsn;
    pos_t pos;
    logic eob;
    lsn = dut.check_lsn_q;
    pos = dut.check_pos_q;
    eob = dut.check_eob_q;
    if (rst_ni) begin
      assert (queued_count <= 2'(Entries));
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (entry < 32'(queued_count)) begin
          assert (queued[entry].pos == pos);
          if (queued[entry].rtype < RecCommit) begin
            assert (queued[entry].lsn == lsn);
            lsn = lsn + 1'b1;
          end else begin
            assert (queued[entry].lsn == lsn - 1'b1);
            assert (queued[entry].rtype inside {RecCommit, RecEob, RecAbort});
          end
          if (eob) assert (queued[entry].rtype == RecEob);
          if (queued[entry].rtype == RecCommit) begin
            assert (queued[entry].pos + pos_t'(RecOverhead) == dut.commit_end_q);
          end
          if (queued[entry].rtype == RecAbort) begin
            assert (queued[entry].len == 16'(4));
          end
          if (queued[entry].rtype == RecEob || queued[entry].rtype == RecCommit) begin
            assert (queued[entry].len == '0);
          end
          pos = record_next(queued[entry]);
          eob = queued[entry].rtype == RecCommit;
        end
      end
      assert (lsn == dut.next_lsn_q);
      assert (eob == dut.eob_owed_q);
      if (mode_set) begin
        assert (queued_count == '0);
        assert (((pos + pos_t'(LineBytes - 1)) & ~pos_t'(LineBytes - 1)) == dut.u_stream.seq_pos_q);
      end else begin
        assert (pos == dut.u_stream.seq_pos_q);
      end
      if (!commit_done) assert (dut.check_commit_end_q == dut.commit_end_q);
      if (idle) assert (queued_count == '0 && !dut.eob_owed_q && !mode_set);
      if (dut.eob_owed_q) assert (commit_done || !dut.commit_done_q);
    end
  end

  // While a durable barrier waits, its commit closes the open stripe, so an end-of-burst record
  // that follows no commit is placed only ahead of an append that does not fit.
  always_comb begin
    if (rst_ni && dut.dispatch.eob && !dut.eob_owed_q && dut.durable_open_q) begin
      assert (dut.head_valid_q && dut.head_q.kind == rfdr_sequencer_pkg::KindAppend);
    end
  end

  // An append or barrier completes with NO_GENERATION only as decided with no generation open.
  // That an append placed then ends inside the staging window is asserted in simulation, because
  // the proof would need the stream positions bounded against one another, which this harness
  // does not state.
  logic decided_closed_q;
  logic refused_append;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) decided_closed_q <= 1'b0;
    else decided_closed_q <= dut.no_generation;
  end

  assign refused_append = dut.dispatch.complete && dut.complete_status == StsNoGeneration &&
      dut.head_q.kind == rfdr_sequencer_pkg::KindAppend;

  always_comb begin
    if (rst_ni && dut.dispatch.complete && dut.complete_status == StsNoGeneration) begin
      assert (decided_closed_q);
      assert (dut.head_q.kind inside {rfdr_sequencer_pkg::KindAppend,
                                      rfdr_sequencer_pkg::KindDurable,
                                      rfdr_sequencer_pkg::KindLazy});
    end
  end

  // reachability of the cases the properties are about
  always_comb begin
    if (rst_ni) begin
      cover (reset_seen_q && dut.rec_take && rec.rtype < RecCommit);
      cover (dut.u_dispatch.window_wait_q && dut.head_valid_q &&
             dut.head_q.kind == rfdr_sequencer_pkg::KindAppend && !commit_req_i);
      cover (dut.dispatch.eob && dut.marker_open_q);
      cover (dut.dispatch.append && dut.u_dispatch.no_commit_room_q && dut.idle_close &&
             dut.u_stream.room_q != dut.u_stream.capacity_q);
      cover (dut.rec_take && rec.rtype == RecEob && dut.check_eob_q);
      cover (dut.rec_take && rec.rtype < RecCommit && rec.lsn == 32'd2);
      cover (dut.rec_take && rec.rtype == RecAbort);
      cover (mode_set && dut.u_stream.seq_pos_q != '0);
      cover (dut.rec_push && dut.rec_push_data.rtype == RecEob && !dut.eob_owed_q);
      cover (dut.u_stream.room_q <= 0);
      cover (dut.u_stream.put_eob_i && dut.commit_close && !dut.eob_owed_q);
      cover (dut.u_stream.flush_count_q == 3'd2);
      cover (dut.dispatch.complete && dut.mode_wait_q);
      cover (dut.dispatch.mode && dut.gen_hold_q);
      cover (mode_adopt);
      cover (refused_append);
      cover (dut.dispatch.complete && dut.complete_status == StsNoGeneration &&
             dut.head_q.kind == rfdr_sequencer_pkg::KindDurable);
      cover (dut.dispatch.append && decided_closed_q);
      cover (dut.dispatch != '0 && dut.gen_closed_q && commit_req_i && !dut.commit_done_q);
      cover (append_waiting && dut.head_valid_q && dut.head_q.kind == rfdr_sequencer_pkg::KindLazy
             && !ring_append_q);
      cover (!append_waiting && head_held_q && host_append(queued_desc[0]) &&
             dut.u_input.count_q != '0);
      cover (!append_waiting && dut.head_valid_q && dut.head_q.kind == rfdr_sequencer_pkg::KindMode
             && ring_append_q);
    end
  end

endmodule
