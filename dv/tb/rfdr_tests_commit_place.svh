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

  // records between the cover and the commit by the group-commit rule, from the cover's position
  function int unsigned expected_between(int unsigned capacity, int unsigned position,
                                         int unsigned len);
    rfdr_ref_commit_rule rule;
    int unsigned waiting[$];
    bit decided;
    bit by_room;
    rule = new(capacity, Window);
    for (int unsigned i = 0; i < Queued; i++) waiting.push_back(len + RecOverhead);
    return rule.behind(position, waiting, decided, by_room);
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

// one round of the held-barrier test: the barriers that fill the tracker with the appends
// between them, the durable barrier that waits behind them and the appends queued after it
class rfdr_held_round;
  int unsigned window;
  int unsigned pattern;
  bit exact;
  rfdr_cmd ahead[$];
  rfdr_cmd barriers[$];
  rfdr_cmd held;
  longint unsigned held_read;
  int unsigned sizes[$];
  rfdr_cmd queued[$];
  longint unsigned queued_read[$];
  // every command in posting order, and the place of each barrier ahead in it
  ref_queued_t posted[$];
  int unsigned barrier_at[$];
endclass

// The tracker is filled with barriers that have short appends between them while the first waits
// for a slow program, and a durable barrier waits behind them with appends queued after it. Its
// commit must follow the record that brings the bytes sequenced behind it to the group-commit
// window, and no command behind it may complete before the first barrier has.
//
// Only the first barrier and some of the last three are durable. A second commit ahead of the
// last group stops staging until the first barrier's stripe is programmed, and the first barrier
// then completes before the held one is read. The last group and the held barrier go in a
// doorbell of their own, whose first eight descriptors are read in one burst, so that no input
// runs dry between them.
class rfdr_test_commit_window_held extends rfdr_commit_place_test;
  // A descriptor read this many cycles before the first barrier's completion landed was in the
  // block before that barrier completed, and so before the waiting barrier was taken.
  localparam int unsigned Margin = 200;
  localparam int unsigned Group = 3;

  int unsigned rounds;
  int unsigned slots;
  rfdr_held_round plan[$];

  function new(rfdr_env env);
    int unsigned tail;
    super.new(env);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    // slow programs keep the first barrier in flight until the last one has been read
    if (!$value$plusargs("tail=%d", tail)) tail = 3 * ProgramCycles;
    foreach (env.lanes[i]) env.lanes[i].program_tail = tail;
  endfunction

  function addr_t next_slot();
    return fw.sq_base + DescBytes * fw.sq_tail;
  endfunction

  // the pattern's bit 0 is the last barrier ahead of the held one
  function bit durable_at(int unsigned pattern, int unsigned index);
    if (index == 0) return 1'b1;
    if (index + Group < slots) return 1'b0;
    return pattern[slots-1-index];
  endfunction

  // The first records behind the held barrier add up to the window, or pass it by up to 40
  // bytes with its last record, and two or three more follow.
  function void plan_sizes(rfdr_held_round r);
    int unsigned count;
    int unsigned total;
    int unsigned sum;
    count = rng.range(1, 4);
    total = r.window + (r.exact ? 0 : rng.range(1, 40));
    sum = 0;
    for (int unsigned i = 0; i + 1 < count; i++) begin
      int unsigned size;
      size = total / count - total / (8 * count) + rng.range(0, total / (4 * count));
      r.sizes.push_back(size);
      sum += size;
    end
    r.sizes.push_back(total - sum);
    for (int unsigned i = rng.range(2, 3); i > 0; i--)
      r.sizes.push_back(rng.range(60, 400) + RecOverhead);
  endfunction

  // cycle at which the descriptor in a ring slot was read, 0 if it was not
  function longint unsigned read_at(addr_t slot);
    return descriptor_taken.exists(slot) ? descriptor_taken[slot] : 0;
  endfunction

  task append_ahead(rfdr_held_round r);
    rfdr_cmd cmd;
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(8, 120), cmd);
    r.ahead.push_back(cmd);
    r.posted.push_back('{kind: QueuedAppend, size: cmd.desc.w1[15:0] + RecOverhead});
  endtask

  task post_round(rfdr_held_round r);
    rfdr_cmd cmd;
    addr_t held_slot;
    addr_t queued_slots[$];
    fw.hold_doorbell = 1'b1;
    for (int unsigned k = 0; k < slots; k++) begin
      if (k == slots - Group) begin
        while (fw.sq_tail != 0 && fw.sq_tail + 2 * (Group + 1) > (1 << fw.sq_log2))
          append_ahead(r);
        fw.ring();
        env.idle(600);
      end
      append_ahead(r);
      fw.fdr_barrier(durable_at(r.pattern, k), cmd);
      r.barriers.push_back(cmd);
      r.barrier_at.push_back(r.posted.size());
      r.posted.push_back('{kind: QueuedBarrier, size: 0});
    end
    append_ahead(r);
    held_slot = next_slot();
    fw.fdr_barrier(1'b1, r.held);
    r.posted.push_back('{kind: QueuedBarrier, size: 0});
    foreach (r.sizes[i]) begin
      queued_slots.push_back(next_slot());
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), r.sizes[i] - RecOverhead, cmd);
      r.queued.push_back(cmd);
      r.posted.push_back('{kind: QueuedAppend, size: r.sizes[i]});
    end
    fw.hold_doorbell = 1'b0;
    fw.ring();
    fw.wait_cmd(r.held);
    flush();
    r.held_read = read_at(held_slot);
    foreach (queued_slots[i]) r.queued_read.push_back(read_at(queued_slots[i]));
  endtask

  // host records from the one after index up to the next commit, -1 without a commit
  function int hosts_before_commit(rfdr_ref_scan_result walked, int index, output int commit);
    int count;
    count = 0;
    for (int i = index + 1; i < walked.parsed.size(); i++) begin
      if (walked.parsed[i].rtype == RecCommit) begin
        commit = i;
        return count;
      end
      if (walked.parsed[i].host()) count++;
    end
    commit = -1;
    return -1;
  endfunction

  // whether the stripe was closed right behind the record at index
  function bit closed_after(rfdr_ref_scan_result walked, int index);
    return index + 1 < walked.parsed.size() && !walked.parsed[index+1].host() &&
        walked.parsed[index+1].rtype inside {RecCommit, RecEob};
  endfunction

  function string pattern_name(rfdr_held_round r);
    string text;
    text = "";
    foreach (r.barriers[k]) text = {text, r.barriers[k].desc.opcode == OpDurable ? "D" : "l"};
    return text;
  endfunction

  // returns whether the round reached an exact window behind a barrier that waited
  function bit check_round(rfdr_ref_scan_result walked, int at[lsn_t], int unsigned index,
                           rfdr_held_round r);
    rfdr_ref_commit_rule rule;
    rfdr_cmd first;
    lsn_t held_cover;
    int cover_at;
    int unsigned waiting[$];
    int unsigned expected;
    int unsigned fill;
    int between;
    int commit;
    bit pending;
    bit unclear;
    bit decided;
    bit by_room;
    string what;
    string reason;
    what = $sformatf("round %0d (window %0d bytes, barriers %s)", index, r.window,
                     pattern_name(r));

    foreach (r.ahead[i]) begin
      if (!r.ahead[i].takes_lsn || !at.exists(r.ahead[i].lsn)) begin
        rfdr_log::error($sformatf("%s: %s is not on the media", what, r.ahead[i].describe()));
        return 1'b0;
      end
    end
    foreach (r.queued[i]) begin
      if (!r.queued[i].takes_lsn || !at.exists(r.queued[i].lsn)) begin
        rfdr_log::error($sformatf("%s: %s is not on the media", what, r.queued[i].describe()));
        return 1'b0;
      end
    end
    held_cover = r.ahead[r.ahead.size()-1].lsn;
    cover_at = at[held_cover];
    rule = new(walked.stripes[walked.parsed[cover_at].stripe_index].lanes * UnitBodyBytes,
               r.window);

    // Each durable barrier ahead has its commit no later than its own window or room allows,
    // and at the latest behind the held barrier's cover, because the held barrier finds every
    // slot taken and no append behind it waits. With the first barrier in flight, barrier k is
    // sequenced with k + 1 barriers in flight. The input can run dry at the doorbell of the
    // last group, so this is a bound. A barrier at the position of a commit may have been
    // sequenced after it, so the first commit behind the position is taken, which can only be
    // earlier.
    unclear = 1'b0;
    foreach (r.barriers[k]) begin
      lsn_t position;
      ref_queued_t queued[$];
      int unsigned bound;
      int actual;
      bit by_stop;
      if (r.barriers[k].desc.opcode != OpDurable) continue;
      position = r.barriers[k].cover_lsn;
      queued = r.posted[r.barrier_at[k]+1:$];
      fill = closed_after(walked, at[position]) ? 0 : rule.fill_after(walked.parsed[at[position]]);
      bound = rule.place(fill, queued, k + 1, decided, by_room, by_stop);
      actual = hosts_before_commit(walked, at[position], commit);
      if (actual < 0 || actual > int'(bound)) begin
        if (by_stop || !decided) reason = "the wait of the barrier behind the full tracker";
        else if (by_room) reason = "the room rule";
        else reason = "the window";
        rfdr_log::error($sformatf("%s: %s behind LSN 0x%08x has %0d records ahead of its commit, at most %0d by %s",
                                  what, r.barriers[k].describe(), position, actual, bound, reason),
                        decided && !by_stop ? "commit:window" : "commit:held");
        unclear = 1'b1;
      end
    end

    // the held barrier: reached only if it and its queue were read while the tracker was full
    first = r.barriers[0];
    if (r.held_read == 0 || first.cq_index == 0 || r.held_read + Margin >= first.cq_cycle) begin
      rfdr_log::error($sformatf("scenario not reached: %s: the held barrier was read at cycle %0d, the first barrier completed at %0d",
                                what, r.held_read, first.cq_cycle),
                      "scenario:held_barrier");
      return 1'b0;
    end
    foreach (r.queued[i]) begin
      if (r.queued[i].cq_index == 0 || r.queued[i].cq_index < first.cq_index)
        rfdr_log::error($sformatf("%s: %s, queued behind the barrier that waits for a tracker slot, completed at cycle %0d, before %s at %0d",
                                  what, r.queued[i].describe(), r.queued[i].cq_cycle,
                                  first.describe(), first.cq_cycle), "order:held_barrier");
    end
    if (unclear) begin
      rfdr_log::info($sformatf("%s: the held barrier's window is not checked, as a commit ahead of it is late",
                               what));
      return 1'b0;
    end

    waiting.delete();
    foreach (r.queued[i]) begin
      if (r.queued_read[i] == 0 || r.queued_read[i] + Margin >= first.cq_cycle) break;
      waiting.push_back(walked.parsed[at[r.queued[i].lsn]].size());
    end
    fill = closed_after(walked, cover_at) ? 0 : rule.fill_after(walked.parsed[cover_at]);
    expected = rule.behind(fill, waiting, decided, by_room);
    if (!decided) begin
      rfdr_log::error($sformatf("scenario not reached: %s: %0d of %0d queued appends were read before the first barrier completed, and they do not reach the window",
                                what, waiting.size(), r.queued.size()), "scenario:held_window");
      return 1'b0;
    end
    // A commit right behind the cover can belong to a barrier ahead, which the media cannot tell.
    // The held barrier completes once its own commit is programmed, so its commit is the last one
    // behind the cover whose stripe was programmed before the completion.
    commit = -1;
    between = 0;
    pending = 1'b0;
    for (int i = cover_at + 1; i < walked.parsed.size(); i++) begin
      longint unsigned programmed;
      if (walked.parsed[i].rtype != RecCommit) continue;
      programmed = rfdr_late_barriers::programmed(env, walked.stripes[walked.parsed[i].end_stripe]);
      if (programmed == 0 || programmed > r.held.cq_cycle) break;
      if (commit >= 0) pending = 1'b1;
      commit = i;
    end
    if (commit < 0) begin
      rfdr_log::error($sformatf("%s: no commit behind the held barrier's cover was programmed before it completed",
                                what), "commit:window");
      return 1'b0;
    end
    for (int i = cover_at + 1; i < commit; i++) if (walked.parsed[i].host()) between++;
    if (by_room) reason = "the room rule";
    else reason = "the window";
    if (pending) reason = {reason, ", behind a commit of the barriers ahead"};
    rfdr_log::info($sformatf("%s: held barrier read at cycle %0d, %0d of %0d queued appends read by cycle %0d, fill %0d, %0d records between its cover and its commit, expected %0d by %s",
                             what, r.held_read, waiting.size(), r.queued.size(),
                             first.cq_cycle - Margin, fill, between, expected, reason));
    rfdr_log::info($sformatf("%s: first barrier completed at %0d, held at %0d, queued appends at%s; records from the first barrier's cover (H0):%s",
                             what, first.cq_cycle, r.held.cq_cycle, completed_text(r),
                             trace(walked, at[r.ahead[0].lsn], commit + 1, r.ahead[0].lsn)));
    if (between != int'(expected))
      rfdr_log::error($sformatf("%s: %0d records between the held barrier's cover 0x%08x and its commit, expected %0d (queued record sizes%s)",
                                what, between, held_cover, expected, sizes_text(r)), "commit:window");
    return r.exact && !by_room;
  endfunction

  // records from index to last as H (host record, LSN offset from base), C (commit, with the
  // cycle at which its stripe was launched) and E (end-of-burst)
  function string trace(rfdr_ref_scan_result walked, int index, int last, lsn_t base);
    string text;
    text = "";
    for (int i = index; i <= last && i < walked.parsed.size(); i++) begin
      rfdr_ref_record record;
      record = walked.parsed[i];
      if (record.host()) text = {text, $sformatf(" H%0d", record.lsn - base)};
      else if (record.rtype == RecCommit)
        text = {text, $sformatf(" C@%0d", rfdr_late_barriers::launched(
                                env, walked.stripes[record.end_stripe]))};
      else if (record.rtype == RecEob) text = {text, " E"};
      else text = {text, " ?"};
    end
    return text;
  endfunction

  function string completed_text(rfdr_held_round r);
    string text;
    text = "";
    foreach (r.queued[i]) text = {text, $sformatf(" %0d", r.queued[i].cq_cycle)};
    return text;
  endfunction

  function string sizes_text(rfdr_held_round r);
    string text;
    text = "";
    foreach (r.sizes[i]) text = {text, $sformatf(" %0d", r.sizes[i])};
    return text;
  endfunction

  virtual task run();
    logic [31:0] config_word;
    int unsigned windows[$];
    int unsigned patterns[$];
    rfdr_ref_scan_result walked;
    rfdr_cmd scan;
    int at[lsn_t];
    int unsigned reached;
    lanes = pick_lanes();
    patterns = '{0, 7, 1, 4, 2, 6};
    windows = lanes == 1 ? '{360, 1800, 1000, 2400, 600, 1500} :
        '{600, 3000, 1500, 5000, 400, 4000};
    for (int unsigned i = 0; i < rounds; i++) begin
      rfdr_held_round r;
      r = new();
      r.window = windows[i%windows.size()];
      r.pattern = patterns[i%patterns.size()];
      r.exact = i % 3 != 2;
      plan_sizes(r);
      if (i == 0) begin
        start(lanes, r.window);
        apb.read(RegConfig, config_word);
        slots = config_word[23:16];
      end else begin
        start_log(lanes, 256, r.window);
        fw.wait_quiesced();
      end
      post_round(r);
      plan.push_back(r);
    end

    walked = model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    reached = 0;
    foreach (plan[i]) reached += check_round(walked, at, i, plan[i]);
    if (reached == 0)
      rfdr_log::error("scenario not reached: no round met an exact window behind a barrier that waited for a tracker slot",
                      "scenario:held_window");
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
    "commit_window_held": begin
      rfdr_test_commit_window_held test = new(env);
      return test;
    end
    default: return rfdr_make_commit_more_test(name, env);
  endcase
endfunction
