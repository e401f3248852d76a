typedef struct {
  int unsigned barriers;
  int unsigned late;
  lsn_t armed_lsn;
  lsn_t resume_lsn;
  bit waited;
  int cleared_pending;
} rfdr_handoff_round_t;

// A mode command in media fault behind more barriers than the tracker holds. The completion ring
// keeps one entry and is read one entry at a time, so the barriers move into the tracker one by
// one, and the last of them waits in the sequencer's handoff with the mode command behind it.
class rfdr_test_fault_mode_handoff extends rfdr_fault_test;
  int unsigned slots;
  int unsigned settle = 600;
  epoch_t epoch;
  rfdr_handoff_round_t rounds[$];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  // every entry of lane 0 names a log block the test never reaches, so one fail is a media fault
  task fill_bbt();
    int unsigned last_log;
    last_log = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;
    for (int unsigned e = 0; e < RfdrDefaultCfg.BbtEntries; e++)
      load_bbt_entry(0, e, 16'(last_log - e), 8'd0, 16'(first_spare + e));
  endtask

  function int unsigned without_completion(rfdr_cmd group[$]);
    int unsigned count;
    count = 0;
    foreach (group[i]) if (group[i].cq_cycle == 0) count++;
    return count;
  endfunction

  task post_barriers(int unsigned count, ref rfdr_cmd group[$]);
    for (int unsigned i = 0; i < count; i++) begin
      rfdr_cmd cmd;
      fw.fdr_barrier(1'b1, cmd);
      group.push_back(cmd);
    end
  endtask

  task round(int unsigned barriers, int unsigned late);
    rfdr_cmd cmd;
    rfdr_cmd mode;
    rfdr_cmd group[$];
    rfdr_handoff_round_t result;
    logic [31:0] status;
    logic [31:0] next_lsn;
    bit seen;
    bit fault;
    int unsigned steps;

    // records that reach the media, so that the scan follows this generation
    for (int i = 0; i < 3; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(64, 1500), cmd);
    fw.fdr_barrier(1'b1, cmd);
    fw.wait_cmd(cmd, 200_000);

    // the stripe of the next records fails with no entry left
    result.barriers = barriers;
    result.late = late;
    result.armed_lsn = sb.next_lsn;
    result.waited = 1'b0;
    result.cleared_pending = -1;
    env.lanes[0].fail_from_lsn = sb.next_lsn;
    env.lanes[0].fail_times = 1;
    sb.fault_window = 1'b1;
    model.open_fault_window();
    fw.drain = 1'b0;
    fw.hold_doorbell = 1'b1;
    for (int unsigned i = rng.range(1, 3); i > 0; i--)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(64, 600), cmd);
    post_barriers(barriers - late, group);
    fw.ring();
    wait_status(StatusMediaFault, 100_000, seen);
    env.lanes[0].fail_times = 0;
    if (!seen) begin
      rfdr_log::error($sformatf("no media fault with %0d barriers posted", barriers - late));
      fw.hold_doorbell = 1'b0;
      fw.drain = 1'b1;
      return;
    end

    // the rest of the barriers and the mode command behind one doorbell
    post_barriers(late, group);
    epoch++;
    fw.fdr_mode(lanes, 256, 0, epoch, mode);
    fw.ring();
    fw.hold_doorbell = 1'b0;

    // one completion at a time
    fault = 1'b1;
    steps = 0;
    while (fw.up && steps < 4 * barriers) begin
      int unsigned pending;
      env.idle(settle);
      apb.read(RegStatus, status);
      pending = without_completion(group);
      rfdr_log::debug($sformatf("step %0d: STATUS 0x%02x, %0d of %0d barriers without completion",
                                steps, status[7:0], pending, barriers));
      if (steps == 0 && status[StatusMediaFault]) result.waited = 1'b1;
      if (fault && !status[StatusMediaFault]) begin
        fault = 1'b0;
        result.cleared_pending = pending;
      end
      if (pending == 0 && !fault) break;
      fw.drain_ring();
      steps++;
    end
    fw.drain = 1'b1;
    fw.wait_all(200_000);
    if (fault) rfdr_log::error("the mode command did not clear the media fault");

    sb.settle_fault();
    model.settle_fault();
    foreach (group[i]) begin
      if (group[i].done && group[i].cpl.status != StsMediaError)
        rfdr_log::error($sformatf("%s, barrier %0d of %0d before the mode command in media fault, completes %s, expected MEDIA_ERROR",
                                  group[i].describe(), i + 1, barriers,
                                  rfdr_status_name(group[i].cpl.status)));
    end
    if (!mode.done || mode.cpl.status != StsOk)
      rfdr_log::error("the mode command in media fault did not complete with OK");
    result.resume_lsn = sb.next_lsn;
    apb.read(RegNextLsn, next_lsn);
    if (next_lsn != result.resume_lsn)
      rfdr_log::error($sformatf("NEXT_LSN 0x%08x after the fault, the completions give 0x%08x",
                                next_lsn, result.resume_lsn));
    check_irq(IrqMediaFault, 1'b1, "IRQ_STATUS.MEDIA_FAULT");
    apb.write(RegIrqStatus, 32'h1 << IrqMediaFault);
    apb.check(RegStatus, 32'h0, 32'h1 << StatusMediaFault, "STATUS.MEDIA_FAULT after the mode command");
    sb.resumed_after_fault(result.resume_lsn);
    rfdr_log::info($sformatf("%0d barriers (%0d after the fault): mode command waited %0d, fault cleared with %0d without completion, LSNs 0x%08x to 0x%08x dropped",
                             barriers, late, result.waited, result.cleared_pending,
                             result.armed_lsn, result.resume_lsn - 1));
    rounds.push_back(result);
  endtask

  // each generation after a round starts behind the last record programmed before its fault
  function void check_starts(rfdr_ref_scan_result predicted);
    foreach (rounds[r]) begin
      bit found;
      bit listed;
      lsn_t prev_last;
      found = 1'b0;
      foreach (predicted.stripes[i]) begin
        if (predicted.stripes[i].head.gen_start && predicted.stripes[i].generation == r + 1) begin
          prev_last = predicted.stripes[i].head.prev_last_lsn;
          found = 1'b1;
        end
      end
      if (!found) begin
        rfdr_log::error($sformatf("scenario not reached: the scan did not reach the generation of round %0d: %s",
                                  r, predicted.summary()));
        continue;
      end
      if (prev_last != rounds[r].armed_lsn - 1)
        rfdr_log::error($sformatf("round %0d: the generation start names 0x%08x, the last record programmed is 0x%08x",
                                  r, prev_last, rounds[r].armed_lsn - 1));
      listed = 1'b0;
      foreach (predicted.entries[i])
        if (predicted.entries[i].cause == CauseFaultDrop && predicted.entries[i].closed &&
            predicted.entries[i].first_lsn == rounds[r].armed_lsn &&
            predicted.entries[i].last_lsn == rounds[r].resume_lsn - 1)
          listed = 1'b1;
      if (listed != (rounds[r].resume_lsn != rounds[r].armed_lsn))
        rfdr_log::error($sformatf("round %0d: LSNs 0x%08x to 0x%08x dropped, closed entry listed %0d",
                                  r, rounds[r].armed_lsn, rounds[r].resume_lsn - 1, listed));
    end
  endfunction

  virtual task run();
    logic [31:0] config_word;
    rfdr_cmd scan;
    int unsigned counts[$];
    int unsigned late[$];
    bit reached;
    lanes = pick_lanes();
    env.mem.set_backpressure(10);
    fw.cq_log2 = 1;
    fw.sq_log2 = 6;
    fw.init();
    apb.read(RegConfig, config_word);
    slots = config_word[23:16];
    fill_bbt();
    epoch = 0;
    start_log(lanes, 256, 0, epoch);

    // two gap-list entries a round, so that every round stays listed
    counts = '{slots - 1, slots + 2, slots + 4, slots + 6, slots + 8};
    late = '{0, 0, 0, 3, 6};
    foreach (counts[i]) round(counts[i], late[i]);

    reached = 1'b0;
    foreach (rounds[i]) if (rounds[i].waited && rounds[i].cleared_pending > 0) reached = 1'b1;
    if (!reached)
      rfdr_log::error("scenario not reached: no mode command waited behind barriers with the completion ring full");

    // the last generation, cut under traffic, and one scan over all of them
    save_bbt();
    traffic_until_cut(CutAfterSomeAck, rng.range(300, 2000));
    after_cut();
    restore_bbt();
    scan_check(scan, 1'b0);
    if (model.last_prediction != null) check_starts(model.last_prediction);
  endtask
endclass

function automatic rfdr_test rfdr_make_handoff_test(string name, rfdr_env env);
  case (name)
    "fault_mode_handoff": begin
      rfdr_test_fault_mode_handoff test = new(env);
      return test;
    end
    default: return rfdr_make_scan_spare_test(name, env);
  endcase
endfunction
