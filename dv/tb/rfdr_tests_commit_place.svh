// where the commit of a durable barrier lands against its cover, read back from the media
class rfdr_commit_place_test extends rfdr_ref_test;
  longint unsigned descriptor_taken[addr_t];
  rfdr_cmd measured[$];
  addr_t slots[$];
  bit second_program[$];
  longint unsigned round_start;
  longint unsigned started[$];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  // last beat of each descriptor read burst, by the address of every descriptor in it
  task watch_descriptors();
    axi_ax_t asked[$];
    forever begin
      @(posedge env.sys.clk_i);
      if (env.mem.vif.req.ar_valid && env.mem.vif.rsp.ar_ready &&
          env.mem.vif.req.ar.id == AxiIdDescRead)
        asked.push_back(env.mem.vif.req.ar);
      if (env.mem.vif.rsp.r_valid && env.mem.vif.req.r_ready &&
          env.mem.vif.rsp.r.id == AxiIdDescRead && env.mem.vif.rsp.r.last && asked.size() != 0) begin
        axi_ax_t burst;
        burst = asked.pop_front();
        for (int unsigned offset = 0; offset < (int'(burst.len) + 1) * 8; offset += DescBytes)
          descriptor_taken[burst.addr+offset] = rfdr_log::now();
      end
    end
  endtask

  task start(int unsigned lanes, int unsigned window = 0);
    fw.sq_log2 = 7;
    fw.init();
    start_log(lanes, 256, window);
    fw.wait_quiesced();
    fork
      watch_descriptors();
    join_none
  endtask

  // one failing 8-byte host beat in the payload
  task append_failing(int unsigned len, output rfdr_cmd cmd);
    addr_t addr;
    addr_t beat;
    addr = fw.alloc(len);
    beat = (addr + rng.range(0, len - 1)) & ~addr_t'(7);
    env.mem.read_errors.push_back('{low: beat, high: beat + 8});
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd, -1, addr);
  endtask

  // a durable barrier posted on its own, remembered with the address of its descriptor
  task durable_alone(bit needs_second_program);
    rfdr_cmd barrier;
    addr_t slot;
    slot = fw.sq_base + DescBytes * fw.sq_tail;
    fw.fdr_barrier(1'b1, barrier);
    measured.push_back(barrier);
    slots.push_back(slot);
    second_program.push_back(needs_second_program);
    started.push_back(round_start);
    fw.wait_cmd(barrier);
    fw.wait_quiesced();
    env.idle(100);
  endtask

  function string listed(rfdr_ref_scan_result walked, int first, int last);
    string text;
    text = "";
    for (int i = first; i <= last && i < walked.parsed.size(); i++)
      text = {text, $sformatf(" 0x%0x/s%0d", walked.parsed[i].rtype, walked.parsed[i].end_stripe)};
    return text;
  endfunction

  // First host record that starts in the stripe of the host record at index. An abort marker
  // is passed over, because it is sequenced when its failure is known and can land between a
  // close and the record that the close was made for.
  function int first_in_stripe(rfdr_ref_scan_result walked, int index);
    int first;
    first = index;
    while (first > 0 && walked.parsed[first-1].stripe_index == walked.parsed[index].stripe_index)
      first--;
    while (!walked.parsed[first].host()) first++;
    return first;
  endfunction

  // whether the stripe before the cover's first stripe was closed ahead of a record that would
  // have left no room for a commit in it
  function bit closed_ahead(rfdr_ref_scan_result walked, int index);
    rfdr_ref_stripe_view ahead;
    int unsigned position;
    ahead = walked.stripes[walked.parsed[index].stripe_index-1];
    position = ahead.head.valid_bytes - RecOverhead;
    return position + walked.parsed[first_in_stripe(walked, index)].len + 2 * RecOverhead >
        ahead.lanes * UnitBodyBytes;
  endfunction

  // The commit must end in the stripe where the cover ends. The clock starts at the latest of
  // the cover's completion, the read of the barrier's descriptor and the program of a full
  // stripe ahead of the cover, because the block can place the commit only once it holds the
  // barrier and program the cover's stripe only once the lanes are free. A cover that crosses a
  // stripe end, that cannot share any stripe with its commit, or that follows a stripe closed
  // ahead of a record in its own round needs a second program time.
  function void check_barriers();
    rfdr_ref_scan_result walked;
    int at[lsn_t];
    longint unsigned worst;
    walked = model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    worst = 0;
    foreach (measured[m]) begin
      rfdr_cmd barrier;
      rfdr_ref_record covered;
      int commit;
      bit spans;
      bit behind;
      longint unsigned start;
      longint unsigned latency;
      longint unsigned limit;
      string from;
      string where;
      barrier = measured[m];
      if (!barrier.done || !barrier.has_cover || barrier.cover_cmd == null ||
          barrier.cover_cmd.cq_cycle == 0 || !at.exists(barrier.cover_lsn)) begin
        rfdr_log::error($sformatf("%s has no cover on the media or no measured latency",
                                  barrier.describe()));
        continue;
      end
      covered = walked.parsed[at[barrier.cover_lsn]];
      commit = -1;
      for (int i = at[barrier.cover_lsn] + 1; i < walked.parsed.size(); i++) begin
        if (walked.parsed[i].rtype == RecCommit) begin
          commit = i;
          break;
        end
      end
      if (commit < 0 || walked.parsed[commit].end_stripe != covered.end_stripe)
        rfdr_log::error($sformatf("%s: cover 0x%08x ends in stripe %0d, its commit ends in stripe %0d; records from the cover on (type/stripe):%s",
                                  barrier.describe(), barrier.cover_lsn, covered.end_stripe,
                                  commit < 0 ? -1 : walked.parsed[commit].end_stripe,
                                  listed(walked, at[barrier.cover_lsn],
                                         commit < 0 ? at[barrier.cover_lsn] + 4 : commit + 1)),
                        "commit:cover_stripe");

      start = barrier.cover_cmd.cq_cycle;
      from = "the cover's completion";
      if (descriptor_taken.exists(slots[m]) && descriptor_taken[slots[m]] > start) begin
        start = descriptor_taken[slots[m]];
        from = "the barrier's descriptor read";
      end
      behind = 1'b0;
      where = "";
      if (covered.stripe_index > 0) begin
        rfdr_ref_stripe_view ahead;
        longint unsigned programmed;
        ahead = walked.stripes[covered.stripe_index-1];
        programmed = rfdr_late_barriers::programmed(env, ahead);
        if (ahead.head.eob) begin
          int first;
          first = first_in_stripe(walked, at[barrier.cover_lsn]);
          where = $sformatf(" after a stripe of %0d bytes closed ahead of a %0d-byte record",
                            ahead.head.valid_bytes, walked.parsed[first].len);
          behind = rfdr_late_barriers::launched(env, ahead) > started[m] &&
                   closed_ahead(walked, at[barrier.cover_lsn]);
        end else if (programmed > start) begin
          start = programmed;
          from = "the program of the full stripe ahead";
        end
      end
      spans = covered.end_stripe != covered.stripe_index;
      limit = spans || behind || second_program[m] ? 2 * ProgramCycles + 30 : ProgramCycles + 96;
      if (spans) where = {$sformatf(" to stripe %0d", covered.end_stripe), where};
      if (behind) where = {where, ", which leaves no room"};
      latency = barrier.cq_cycle - start;
      if (latency > worst) worst = latency;
      rfdr_log::info($sformatf(
                     "perf: idle %s, cover of %0d bytes at byte %0d of stripe %0d%s: %0d cycles from %s, %0d from the cover's completion (bound %0d)",
                     barrier.describe(), covered.len, covered.offset, covered.stripe_index,
                     where, latency, from,
                     barrier.cq_cycle - barrier.cover_cmd.cq_cycle, limit));
      if (latency > limit)
        rfdr_log::error($sformatf("%s took %0d cycles from %s, bound %0d", barrier.describe(),
                                  latency, from, limit), "perf:idle_barrier_latency");
    end
    rfdr_log::info($sformatf("perf: %0d idle barriers, worst %0d cycles", measured.size(), worst));
  endfunction
endclass

// an append whose payload read fails and a cover behind it in one doorbell, then a durable
// barrier on its own; +burst puts eight appends behind the failed one
class rfdr_test_commit_abort extends rfdr_commit_place_test;
  bit burst;
  int unsigned rounds;

  function new(rfdr_env env);
    super.new(env);
    burst = $test$plusargs("burst");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = burst ? 8 : 6;
  endfunction

  virtual task run();
    rfdr_cmd failed;
    rfdr_cmd last_append;
    rfdr_cmd scan;
    lanes = pick_lanes();
    start(lanes);
    for (int unsigned round = 0; round < rounds; round++) begin
      round_start = rfdr_log::now();
      fw.hold_doorbell = 1'b1;
      append_failing(rng.range(8, 1500), failed);
      for (int unsigned i = 0; i < (burst ? 8 : 1); i++)
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), burst ? rng.range(100, 2032) :
                      rng.range(100, 1200), last_append);
      fw.hold_doorbell = 1'b0;
      fw.ring();
      fw.wait_cmd(last_append);
      env.idle(300);
      durable_alone(1'b0);
    end
    check_barriers();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// a lazy barrier leaves a stripe partly filled, then a record that cannot share a stripe with
// its commit from an empty stripe either (4,041 to 4,052 payload bytes at one lane) and a
// durable barrier behind it
class rfdr_test_commit_behind_partial extends rfdr_commit_place_test;
  int unsigned rounds;

  function new(rfdr_env env);
    super.new(env);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    lanes = 1;
    start(lanes);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned lead;
      int unsigned len;
      lead = round == 0 ? 1000 : rng.range(100, 3000);
      len = round == 0 ? 4043 : rng.range(UnitBodyBytes - 2 * RecOverhead + 1,
                                          UnitBodyBytes - RecOverhead);
      round_start = rfdr_log::now();
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), lead, cmd);
      fw.fdr_barrier(1'b0, cmd);
      fw.wait_cmd(cmd);
      env.idle(200);
      fw.hold_doorbell = 1'b1;
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
      fw.hold_doorbell = 1'b0;
      durable_alone(1'b1);
    end
    check_barriers();
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// a durable barrier with appends queued behind it in one doorbell: the commit follows the
// record that brings the bytes sequenced after the barrier to the group-commit window
class rfdr_test_commit_window extends rfdr_commit_place_test;
  localparam int unsigned Window = 1000;
  localparam int unsigned Queued = 8;

  function new(rfdr_env env);
    super.new(env);
  endfunction

  // records between the cover and the commit by the Barriers rule, from the cover's position
  function int unsigned expected_between(int unsigned capacity, int unsigned position,
                                         int unsigned len);
    int unsigned sequenced;
    int unsigned count;
    sequenced = 0;
    count = 0;
    while (count < Queued && sequenced < Window && position + len + RecOverhead + 24 <= capacity)
    begin
      sequenced += len + RecOverhead;
      position += len + RecOverhead;
      count++;
    end
    return count;
  endfunction

  virtual task run();
    int unsigned sizes[$];
    rfdr_cmd covers[$];
    rfdr_ref_scan_result walked;
    rfdr_cmd scan;
    int at[lsn_t];
    sizes = '{427, 563, 467};
    for (int unsigned i = 0; i < 3; i++) sizes.push_back(rng.range(200, 1200));
    lanes = pick_lanes();
    start(lanes, Window);
    foreach (sizes[s]) begin
      rfdr_cmd last_append;
      rfdr_cmd cmd;
      fw.hold_doorbell = 1'b1;
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), 100, last_append);
      fw.fdr_barrier(1'b1, cmd);
      for (int unsigned i = 0; i < Queued; i++)
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), sizes[s], cmd);
      fw.hold_doorbell = 1'b0;
      fw.ring();
      covers.push_back(last_append);
      flush();
    end
    walked = model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    foreach (covers[s]) begin
      int unsigned expected;
      int unsigned between;
      int unsigned first;
      int commit;
      rfdr_ref_record covered;
      if (!covers[s].takes_lsn || !at.exists(covers[s].lsn)) begin
        rfdr_log::error($sformatf("the cover of %0d-byte records is not on the media", sizes[s]));
        continue;
      end
      first = at[covers[s].lsn];
      covered = walked.parsed[first];
      expected = expected_between(walked.stripes[covered.stripe_index].lanes * UnitBodyBytes,
                                  covered.offset + covered.len + RecOverhead, sizes[s]);
      // the window must be reached inside the first descriptor batch, which holds the cover,
      // the barrier and six appends, or the queue can run dry first
      if (expected == 0 || expected > 6)
        rfdr_log::error($sformatf("scenario not reached: %0d-byte records give %0d before the commit",
                                  sizes[s], expected));
      between = 0;
      commit = -1;
      for (int i = first + 1; i < walked.parsed.size(); i++) begin
        if (walked.parsed[i].rtype == RecCommit) begin
          commit = i;
          break;
        end
        if (walked.parsed[i].host()) between++;
      end
      rfdr_log::info($sformatf("window %0d bytes, %0d-byte records: %0d between the cover and the commit, expected %0d",
                               Window, sizes[s], between, expected));
      if (commit < 0 || between != expected)
        rfdr_log::error($sformatf("window %0d bytes, %0d-byte records: %0d records between the cover 0x%08x and its commit, expected %0d",
                                  Window, sizes[s], between, covers[s].lsn, expected),
                        "commit:window");
    end
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

function automatic rfdr_test rfdr_make_commit_place_test(string name, rfdr_env env);
  case (name)
    "commit_abort": begin
      rfdr_test_commit_abort test = new(env);
      return test;
    end
    "commit_behind_partial": begin
      rfdr_test_commit_behind_partial test = new(env);
      return test;
    end
    "commit_window": begin
      rfdr_test_commit_window test = new(env);
      return test;
    end
    default: return rfdr_make_scan_spare_test(name, env);
  endcase
endfunction
