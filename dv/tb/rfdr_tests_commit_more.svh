// one idle durable barrier with the appends of its round, the cover last
class rfdr_idle_round;
  rfdr_cmd appends[$];
  rfdr_cmd barrier;
  addr_t slot;
  int unsigned lanes;
  int unsigned failed;
  int unsigned host_latency;
  // cycles from the last completion to the barrier's post, -1 for the same doorbell
  int delay;
  string aim;
  longint unsigned start;
  longint unsigned read;
endclass

// Idle durable barriers held to the target wherever the cover and its commit can share the open
// stripe, and to the figure of the listed miss otherwise. +lazy leads each cover with lazy
// barriers over a partly filled stripe, else each round starts with appends whose payload reads
// fail. +lanes=N keeps to one lane count, else the lane count steps through the list.
class rfdr_test_commit_idle_more extends rfdr_commit_place_test;
  localparam int unsigned Target = ProgramCycles + 96;
  localparam int unsigned MarkerBytes = RecOverhead + 4;
  // figures of the listed idle misses
  localparam int unsigned PartialFigure = 3631;
  localparam int unsigned LargeFigure = 3939;

  bit lazy_lead;
  int unsigned rounds;
  int unsigned lane_plan[$];
  rfdr_idle_round plan[$];

  function new(rfdr_env env);
    int unsigned value;
    super.new(env);
    max_cycles = 3_000_000;
    lazy_lead = $test$plusargs("lazy");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    if ($value$plusargs("lanes=%d", value)) lane_plan.push_back(value);
    else if (lazy_lead) lane_plan = '{1, 2, 3, 4};
    else lane_plan = '{2, 3, 4};
  endfunction

  // the listed figure of a barrier whose cover leaves no room for its commit in its stripe
  function int unsigned no_room_figure(int unsigned lanes);
    return lanes == 3 ? 3968 : lanes == 4 ? 3967 : 3961;
  endfunction

  task append_broken(int unsigned len, int unsigned beats, output rfdr_cmd cmd);
    addr_t addr;
    addr = fw.alloc(len);
    repeat (beats) begin
      addr_t beat;
      beat = (addr + rng.range(0, len - 1)) & ~addr_t'(7);
      env.mem.read_errors.push_back('{low: beat, high: beat + 8});
    end
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd, -1, addr);
  endtask

  function int unsigned clamp(int value, int unsigned high);
    if (value < 0) return 0;
    if (value > int'(high)) return high;
    return value;
  endfunction

  // the barrier in the cover's doorbell, right after its completion or a while later
  function int pick_delay();
    int unsigned pick;
    pick = rng.range(0, 99);
    if (pick < 25) return -1;
    if (pick < 45) return rng.range(0, 40);
    return rng.range(41, 4000);
  endfunction

  task post_barrier(rfdr_idle_round r);
    r.slot = fw.sq_base + DescBytes * fw.sq_tail;
    fw.fdr_barrier(1'b1, r.barrier);
  endtask

  task finish_round(rfdr_idle_round r);
    if (r.delay < 0) begin
      post_barrier(r);
      fw.hold_doorbell = 1'b0;
      fw.ring();
    end else begin
      fw.hold_doorbell = 1'b0;
      fw.ring();
      foreach (r.appends[i]) fw.wait_cmd(r.appends[i]);
      env.idle(r.delay);
      post_barrier(r);
    end
    fw.wait_cmd(r.barrier);
    if (descriptor_taken.exists(r.slot)) r.read = descriptor_taken[r.slot];
    fw.wait_quiesced();
    env.idle(100);
    plan.push_back(r);
  endtask

  // failed appends, then covers; the last cover is sized to share the stripe with its commit
  // or to spill a little past the room left behind the others
  task abort_round(rfdr_idle_round r);
    int unsigned capacity;
    int unsigned count;
    int unsigned sizes[$];
    bit breaks[$];
    int rest;
    rfdr_cmd cmd;
    capacity = r.lanes * UnitBodyBytes;
    r.failed = rng.range(1, 2);
    for (int unsigned i = 0; i < r.failed; i++) begin
      sizes.push_back(rng.range(8, 1500));
      breaks.push_back(1'b1);
    end
    count = rng.range(1, 3);
    for (int unsigned i = 0; i < count; i++) begin
      sizes.push_back(rng.range(0, 2000));
      breaks.push_back(1'b0);
    end
    if (rng.percent(20)) begin
      breaks[breaks.size()-1] = 1'b1;
      r.failed++;
    end

    rest = r.failed * MarkerBytes;
    for (int unsigned i = 0; i + 1 < sizes.size(); i++) rest += sizes[i] + RecOverhead;
    if (rng.percent(70)) begin
      int unsigned slack;
      slack = rng.percent(40) ? rng.range(0, 28) : rng.range(29, 3000);
      sizes[sizes.size()-1] = clamp(int'(capacity) - rest - 2 * int'(RecOverhead) - int'(slack),
                                    capacity - 3 * RecOverhead);
      r.aim = $sformatf("fit, %0d bytes spare", slack);
    end else begin
      int unsigned over;
      over = rng.range(1, 300);
      sizes[sizes.size()-1] = clamp(int'(capacity) - rest - 2 * int'(RecOverhead) + int'(over),
                                    capacity - 3 * RecOverhead);
      r.aim = $sformatf("spill, %0d bytes over", over);
    end
    if (breaks[breaks.size()-1] && sizes[sizes.size()-1] < 8) sizes[sizes.size()-1] = 8;

    fw.hold_doorbell = 1'b1;
    foreach (sizes[i]) begin
      if (breaks[i]) append_broken(sizes[i], rng.range(1, 3), cmd);
      else fw.fdr_append(rng.range(0, 15), rng.range(0, 11), sizes[i], cmd);
      r.appends.push_back(cmd);
    end
    finish_round(r);
  endtask

  // where the open stripe is expected to stand after a record on an idle log
  function int unsigned advance(int unsigned fill, int unsigned size, int unsigned capacity);
    int unsigned from_empty;
    from_empty = size % capacity;
    if (fill != 0 && (fill + size > capacity - RecOverhead) &&
        !(from_empty == 0 || from_empty > capacity - RecOverhead))
      fill = 0;
    return (fill + size) % capacity;
  endfunction

  // lazy barriers over one to four groups of appends, then a cover aimed at the room left
  task lazy_round(rfdr_idle_round r);
    int unsigned capacity;
    int unsigned fill;
    int unsigned pick;
    int len;
    rfdr_cmd cmd;
    capacity = r.lanes * UnitBodyBytes;
    fill = 0;
    for (int unsigned group = rng.range(1, 4); group > 0; group--) begin
      for (int unsigned i = rng.range(1, 3); i > 0; i--) begin
        int unsigned size;
        size = rng.range(0, capacity / 3);
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), size, cmd);
        fill = advance(fill, size + RecOverhead, capacity);
      end
      fw.fdr_barrier(1'b0, cmd);
      fw.wait_cmd(cmd);
      env.idle(rng.range(50, 1500));
    end
    // stripes closed or filled by the groups are programmed, so the log is idle
    env.idle(2500);

    pick = rng.range(0, 99);
    if (pick < 40) begin
      len = rng.range(0, clamp(int'(capacity) - int'(fill) - 2 * int'(RecOverhead), capacity));
      r.aim = "fit";
    end else if (pick < 55) begin
      int unsigned room;
      room = rng.range(12, 40);
      len = int'(capacity) - int'(fill) - int'(RecOverhead) - int'(room);
      r.aim = $sformatf("fit, %0d bytes of room", room);
    end else if (pick < 80) begin
      int unsigned over;
      over = rng.range(0, 300);
      len = int'(capacity) - int'(fill) - 2 * int'(RecOverhead) + 1 + int'(over);
      r.aim = $sformatf("spill, %0d bytes over", over + 1);
    end else begin
      int unsigned room;
      room = rng.range(0, 11);
      len = int'(capacity) - int'(RecOverhead) - int'(room);
      r.aim = $sformatf("no room from an empty stripe (%0d bytes)", room);
    end
    len = clamp(len, capacity - RecOverhead);

    fw.hold_doorbell = 1'b1;
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
    r.appends.push_back(cmd);
    finish_round(r);
  endtask

  // fill of the open stripe ahead of the record at index, and whether the stripe was closed
  // ahead of it in the round
  function int unsigned fill_ahead(rfdr_ref_scan_result walked, int index, longint unsigned since,
                                   output bit closed);
    rfdr_ref_record record;
    rfdr_ref_stripe_view ahead;
    closed = 1'b0;
    record = walked.parsed[index];
    if (record.offset > 0) return record.offset;
    if (index < 2 || record.stripe_index == 0) return 0;
    ahead = walked.stripes[record.stripe_index-1];
    if (walked.parsed[index-1].rtype != RecEob || walked.parsed[index-2].rtype == RecCommit ||
        rfdr_late_barriers::launched(env, ahead) < since)
      return 0;
    closed = 1'b1;
    return ahead.head.valid_bytes - RecOverhead;
  endfunction

  function void judge(rfdr_ref_scan_result walked, int at[lsn_t], rfdr_idle_round r,
                      inout longint unsigned worst);
    rfdr_ref_record covered;
    rfdr_ref_record first;
    rfdr_cmd last_append;
    int first_at;
    int commit;
    int unsigned capacity;
    int unsigned fill;
    int unsigned sequenced;
    int unsigned limit;
    bit closed;
    bit fits;
    longint unsigned start;
    longint unsigned latency;
    string from;
    string kind;

    last_append = r.appends[r.appends.size()-1];
    foreach (r.appends[i]) begin
      if (!r.appends[i].takes_lsn || !at.exists(r.appends[i].lsn)) begin
        rfdr_log::error($sformatf("%s is not on the media", r.appends[i].describe()));
        return;
      end
    end
    if (!r.barrier.done || r.barrier.cq_cycle == 0 || !r.barrier.has_cover ||
        r.barrier.cover_lsn != last_append.lsn) begin
      rfdr_log::error($sformatf("%s did not complete with the cover 0x%08x", r.barrier.describe(),
                                last_append.lsn));
      return;
    end
    covered = walked.parsed[at[last_append.lsn]];
    first_at = lazy_lead ? at[last_append.lsn] : at[r.appends[0].lsn];
    first = walked.parsed[first_at];
    capacity = walked.stripes[first.stripe_index].lanes * UnitBodyBytes;
    fill = fill_ahead(walked, first_at, r.start, closed);
    sequenced = r.failed * MarkerBytes;
    for (int i = first_at; i <= at[last_append.lsn]; i++)
      if (walked.parsed[i].host()) sequenced += walked.parsed[i].size();
    fits = fill + sequenced + RecOverhead <= capacity;

    commit = -1;
    for (int i = at[last_append.lsn] + 1; i < walked.parsed.size(); i++) begin
      if (walked.parsed[i].rtype == RecCommit) begin
        commit = i;
        break;
      end
    end
    if (commit < 0) begin
      rfdr_log::error($sformatf("%s: no commit behind its cover on the media",
                                r.barrier.describe()), "commit:cover_stripe");
      return;
    end

    // clock from the last completion of the round, the barrier's descriptor and the program of
    // a full stripe ahead
    start = 0;
    from = "the last completion of its round";
    foreach (r.appends[i]) if (r.appends[i].cq_cycle > start) start = r.appends[i].cq_cycle;
    if (r.read > start) begin
      start = r.read;
      from = "the barrier's descriptor read";
    end
    if (!closed && first.stripe_index > 0) begin
      longint unsigned programmed;
      programmed = rfdr_late_barriers::programmed(env, walked.stripes[first.stripe_index-1]);
      if (programmed > start) begin
        start = programmed;
        from = "the program of the stripe ahead";
      end
    end
    latency = r.barrier.cq_cycle - start;

    if (fits) begin
      kind = "shares the open stripe";
      limit = Target;
      if (closed || first.stripe_index != covered.end_stripe ||
          walked.parsed[commit].end_stripe != covered.end_stripe)
        rfdr_log::error($sformatf("%s: %0d bytes behind a fill of %0d leave room for the commit in a %0d-byte stripe, but the round starts in stripe %0d%s, the cover ends in %0d and the commit in %0d; records from the round on (type/stripe):%s",
                                  r.barrier.describe(), sequenced, fill, capacity,
                                  first.stripe_index, closed ? " after a close" : "",
                                  covered.end_stripe, walked.parsed[commit].end_stripe,
                                  listed(walked, first_at, commit + 1)), "commit:cover_stripe");
    end else if (covered.size() > capacity) begin
      kind = "idle_latency:larger_than_stripe";
      limit = LargeFigure;
    end else if (covered.size() % capacity == 0 ||
                 covered.size() % capacity > capacity - RecOverhead) begin
      kind = "idle_latency:no_commit_room, from an empty stripe";
      limit = no_room_figure(r.lanes);
    end else if (fill > 0 || closed || first.stripe_index != covered.stripe_index ||
                 covered.stripe_index != covered.end_stripe) begin
      kind = "idle_latency:behind_partial_stripe";
      limit = PartialFigure;
    end else begin
      kind = "idle_latency:no_commit_room";
      limit = no_room_figure(r.lanes);
    end
    if (latency > worst) worst = latency;
    rfdr_log::info($sformatf("perf: idle %s at %0d lanes (%s, host latency %0d, %s): %0d bytes behind a fill of %0d, cover %0d bytes at byte %0d of stripe %0d to %0d, commit in %0d, %s: %0d cycles from %s (bound %0d)",
                             r.barrier.describe(), r.lanes, r.aim, r.host_latency,
                             r.delay < 0 ? "same doorbell" : $sformatf("posted %0d cycles later", r.delay),
                             sequenced, fill, covered.len, covered.offset, covered.stripe_index,
                             covered.end_stripe, walked.parsed[commit].end_stripe, kind, latency,
                             from, limit));
    if (latency > limit)
      rfdr_log::error($sformatf("%s at %0d lanes took %0d cycles from %s, bound %0d (%s)",
                                r.barrier.describe(), r.lanes, latency, from, limit, kind),
                      "perf:idle_barrier_latency");
  endfunction

  virtual task run();
    rfdr_ref_scan_result walked;
    rfdr_cmd scan;
    int at[lsn_t];
    longint unsigned worst;
    foreach (lane_plan[l]) begin
      if (l == 0) start(lane_plan[l]);
      else begin
        start_log(lane_plan[l]);
        fw.wait_quiesced();
      end
      for (int unsigned i = 0; i < rounds; i++) begin
        rfdr_idle_round r;
        r = new();
        r.lanes = lane_plan[l];
        r.delay = pick_delay();
        r.host_latency = rng.range(20, 600);
        env.mem.read_latency = r.host_latency;
        r.start = rfdr_log::now();
        if (lazy_lead) lazy_round(r);
        else abort_round(r);
      end
    end

    walked = model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    worst = 0;
    foreach (plan[i]) judge(walked, at, plan[i], worst);
    rfdr_log::info($sformatf("perf: %0d idle barriers, worst %0d cycles", plan.size(), worst));
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

// one descriptor burst: the first append, a durable barrier, then appends and barriers
class rfdr_window_round;
  int unsigned window;
  int unsigned host_latency;
  // per descriptor: 0 append, 1 durable barrier, 2 lazy barrier
  int unsigned kinds[$];
  int unsigned sizes[$];
  rfdr_cmd cmds[$];
  addr_t slots[$];
  longint unsigned read[$];
  string aim;
endclass

// The group-commit window over one descriptor burst per round, so that no input runs dry before
// its end. +mixed draws mixed record sizes with further durable and lazy barriers in the burst,
// else every round holds a cover, a durable barrier and six appends of one size aimed at, just
// under or just over the window.
class rfdr_test_commit_window_more extends rfdr_commit_place_test;
  localparam int unsigned Burst = 8;

  bit mixed;
  rfdr_window_round plan[$];
  int unsigned exact_hits;
  int unsigned judged;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
    mixed = $test$plusargs("mixed");
  endfunction

  // stream bytes of the append at place n among the queued appends
  function int unsigned waiting_size(ref_queued_t queued[$], int unsigned n);
    foreach (queued[i]) begin
      if (queued[i].kind != QueuedAppend) continue;
      if (n == 0) return queued[i].size;
      n--;
    end
    return 0;
  endfunction

  // Append index after which the commit of the durable barrier at descriptor index lands, its
  // cover being append cover_index. The burst holds no mode or scan command and too few barriers
  // to fill the slots, so every append behind the barrier waits, and the input runs dry behind
  // the last one.
  function int commit_after(int unsigned fill, rfdr_window_round r, int index, int cover_index,
                            int unsigned capacity, output bit by_window, output string reason);
    rfdr_ref_commit_rule rule;
    ref_queued_t queued[$];
    int unsigned in_flight;
    int unsigned count;
    int unsigned sum;
    bit decided;
    bit by_room;
    bit by_stop;
    in_flight = 0;
    for (int i = 0; i <= index; i++) if (r.kinds[i] != 0) in_flight++;
    for (int i = index + 1; i < r.kinds.size(); i++)
      queued.push_back('{kind: r.kinds[i] == 0 ? QueuedAppend : QueuedBarrier,
                         size: r.kinds[i] == 0 ? r.sizes[i] + RecOverhead : 0});
    rule = new(capacity, r.window);
    count = rule.place(fill, queued, in_flight, decided, by_room, by_stop);
    by_window = decided && !by_room && !by_stop;
    sum = 0;
    for (int unsigned i = 0; i < count; i++) sum += waiting_size(queued, i);
    if (!decided) reason = "the end of the input";
    else if (by_stop) reason = "a cut of the input";
    else if (by_room) reason = "the room rule";
    else if (r.window == 0) reason = "a window of 0";
    else if (sum == r.window) reason = "the exact window";
    else reason = "the window";
    return cover_index + count;
  endfunction

  // stream sizes of the appends, and the append count ahead of each descriptor
  function void shape(rfdr_window_round r, output int unsigned sizes[$], output int ahead[$]);
    int count;
    count = 0;
    foreach (r.kinds[i]) begin
      ahead.push_back(count);
      if (r.kinds[i] == 0) begin
        sizes.push_back(r.sizes[i] + RecOverhead);
        count++;
      end
    end
  endfunction

  // Durable barriers at a window's deciding append would meet the commit in the same cycles,
  // and one with no append behind it would meet the input running dry, so both become lazy.
  // The fill is estimated, with every commit closing its stripe.
  function void settle(rfdr_window_round r, int unsigned capacity);
    int unsigned sizes[$];
    int ahead[$];
    int commit_at;
    bit by_window;
    string reason;
    shape(r, sizes, ahead);
    commit_at = -1;
    by_window = 1'b0;
    foreach (r.kinds[i]) begin
      int cover_index;
      int unsigned fill;
      if (r.kinds[i] != 1) continue;
      cover_index = ahead[i] - 1;
      if (i > 1 && (ahead[i] == sizes.size() || (cover_index == commit_at && by_window))) begin
        r.kinds[i] = 2;
        continue;
      end
      if (commit_at >= cover_index) continue;
      fill = 0;
      for (int j = commit_at + 1; j <= cover_index; j++) fill = (fill + sizes[j]) % capacity;
      commit_at = commit_after(fill, r, i, cover_index, capacity, by_window, reason);
    end
  endfunction

  function rfdr_window_round sweep_round(int unsigned window, int unsigned variant,
                                         int unsigned capacity);
    rfdr_window_round r;
    int unsigned per;
    int unsigned most;
    int unsigned len;
    r = new();
    r.window = window;
    r.kinds = '{0, 1, 0, 0, 0, 0, 0, 0};
    r.sizes.push_back(rng.range(0, 300));
    r.sizes.push_back(0);
    if (window == 0) begin
      len = rng.range(0, 2000);
      r.aim = "no window";
    end else begin
      most = window / (RecOverhead + 1);
      per = rng.range(1, most < 5 ? most : 5);
      len = window / per - RecOverhead;
      case (variant)
        0: r.aim = $sformatf("%0d records reach the window exactly", per);
        1: begin
          len--;
          r.aim = $sformatf("%0d records fall a byte each short of the window", per);
        end
        default: begin
          len++;
          r.aim = $sformatf("%0d records pass the window by a byte each", per);
        end
      endcase
    end
    for (int unsigned i = 0; i < 6; i++) r.sizes.push_back(len);
    return r;
  endfunction

  function rfdr_window_round mixed_round(int unsigned window, int unsigned capacity);
    rfdr_window_round r;
    int unsigned durables;
    int unsigned since;
    r = new();
    r.window = window;
    r.kinds = '{0, 1};
    r.sizes = '{rng.range(0, 300), 0};
    durables = 0;
    since = 0;
    for (int unsigned i = 2; i < Burst; i++) begin
      int unsigned pick;
      int unsigned len;
      pick = rng.range(0, 99);
      if (pick < 18 && durables < 2) begin
        r.kinds.push_back(1);
        r.sizes.push_back(0);
        durables++;
        since = 0;
        continue;
      end
      if (pick < 28) begin
        r.kinds.push_back(2);
        r.sizes.push_back(0);
        continue;
      end
      pick = rng.range(0, 99);
      if (pick < 35) len = rng.range(0, window / 2);
      else if (pick < 55) len = rng.range(0, window + window / 4);
      else if (pick < 80 && since + RecOverhead < window) len = window - since - RecOverhead;
      else len = rng.range(capacity / 6, capacity / 2);
      r.kinds.push_back(0);
      r.sizes.push_back(len);
      since += len + RecOverhead;
    end
    settle(r, capacity);
    r.aim = "";
    foreach (r.kinds[i])
      r.aim = {r.aim, r.kinds[i] == 0 ? $sformatf(" A%0d", r.sizes[i]) : r.kinds[i] == 1 ? " D" : " L"};
    return r;
  endfunction

  task post_round(rfdr_window_round r);
    rfdr_cmd cmd;
    // the burst must not be cut by the ring end
    while (fw.sq_tail != 0 && fw.sq_tail + Burst > (1 << fw.sq_log2)) begin
      fw.fdr_barrier(1'b0, cmd);
      fw.wait_cmd(cmd);
    end
    env.mem.read_latency = r.host_latency;
    fw.hold_doorbell = 1'b1;
    foreach (r.kinds[i]) begin
      r.slots.push_back(fw.sq_base + DescBytes * fw.sq_tail);
      if (r.kinds[i] == 0) fw.fdr_append(rng.range(0, 15), rng.range(0, 11), r.sizes[i], cmd);
      else fw.fdr_barrier(r.kinds[i] == 1, cmd);
      r.cmds.push_back(cmd);
    end
    fw.hold_doorbell = 1'b0;
    fw.ring();
    foreach (r.cmds[i]) fw.wait_cmd(r.cmds[i]);
    foreach (r.slots[i]) r.read.push_back(descriptor_taken.exists(r.slots[i]) ?
                                          descriptor_taken[r.slots[i]] : 0);
    flush();
  endtask

  // host records between the record at index and the next commit, -1 without one
  function int hosts_to_commit(rfdr_ref_scan_result walked, int index, output int commit);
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

  function void judge(rfdr_ref_scan_result walked, int at[lsn_t], int unsigned index,
                      rfdr_window_round r);
    int unsigned sizes[$];
    int ahead[$];
    int places[$];
    int unsigned capacity;
    int commit_at;
    int expected_commits;
    int found;
    bit by_window;
    string what;
    what = $sformatf("round %0d (window %0d, host latency %0d, %s)", index, r.window,
                     r.host_latency, r.aim);

    foreach (r.cmds[i]) begin
      if (r.kinds[i] == 0 && (!r.cmds[i].takes_lsn || !at.exists(r.cmds[i].lsn))) begin
        rfdr_log::error($sformatf("%s: %s is not on the media", what, r.cmds[i].describe()));
        return;
      end
      if (r.read[i] == 0 || r.read[i] != r.read[0]) begin
        rfdr_log::error($sformatf("scenario not reached: %s: descriptor %0d was read at cycle %0d, the first at %0d",
                                  what, i, r.read[i], r.read[0]), "scenario:one_burst");
        return;
      end
    end
    shape(r, sizes, ahead);
    foreach (r.kinds[i]) if (r.kinds[i] == 0) places.push_back(at[r.cmds[i].lsn]);
    capacity = walked.stripes[walked.parsed[places[0]].stripe_index].lanes * UnitBodyBytes;

    commit_at = -1;
    by_window = 1'b0;
    expected_commits = 0;
    foreach (r.kinds[i]) begin
      rfdr_ref_record cover_record;
      int cover_index;
      int expected;
      int actual;
      int commit;
      int unsigned fill;
      string reason;
      string standing;
      if (r.kinds[i] != 1) continue;
      cover_index = ahead[i] - 1;
      if (commit_at >= cover_index) begin
        if (commit_at == cover_index && by_window) begin
          rfdr_log::info($sformatf("%s: the barrier at descriptor %0d meets the commit of the window ahead, the rest of the round is not judged",
                                   what, i));
          return;
        end
        continue;
      end
      cover_record = walked.parsed[places[cover_index]];
      fill = cover_record.offset + cover_record.size() -
          (cover_record.end_stripe - cover_record.stripe_index) * capacity;
      if (fill >= capacity) fill = 0;
      expected = commit_after(fill, r, i, cover_index, capacity, by_window, reason);
      actual = cover_index + hosts_to_commit(walked, places[cover_index], commit);
      judged++;
      if (reason == "the exact window") exact_hits++;
      rfdr_log::info($sformatf("%s: barrier at descriptor %0d behind a fill of %0d, commit after append %0d, expected after %0d by %s",
                               what, i, fill, actual, expected, reason));
      // a commit placed early where later barriers of the burst stood is told apart
      standing = "";
      if (commit >= 0 && actual < expected) begin
        for (int j = i + 1; j < r.kinds.size(); j++)
          if (r.kinds[j] != 0 && ahead[j] - 1 == actual)
            standing = {standing, $sformatf(" %0d (%s)", j, r.kinds[j] == 1 ? "D" : "L")};
      end
      if (standing != "") begin
        rfdr_log::error($sformatf("%s: %0d records between the cover 0x%08x and its commit, expected %0d by %s; the commit lies at the barriers of descriptors%s, with appends queued behind them; records from the first append on (type/stripe):%s",
                                  what, actual - cover_index, cover_record.lsn, expected - cover_index,
                                  reason, standing, listed(walked, places[0], commit + 1)),
                        "commit:barrier_ahead");
        return;
      end
      if (commit < 0 || actual != expected) begin
        rfdr_log::error($sformatf("%s: %0d records between the cover 0x%08x and its commit, expected %0d by %s; records from the first append on (type/stripe):%s",
                                  what, actual - cover_index, cover_record.lsn, expected - cover_index, reason,
                                  listed(walked, places[0], commit < 0 ? places[0] + 12 : commit + 1)),
                        "commit:window");
        return;
      end
      commit_at = expected;
      if (commit_at < int'(sizes.size()) - 1) expected_commits++;
    end

    // no other commit among the round's records
    found = 0;
    for (int i = places[0]; i < places[places.size()-1]; i++)
      if (walked.parsed[i].rtype == RecCommit) found++;
    if (found != expected_commits)
      rfdr_log::error($sformatf("%s: %0d commits among the round's records, expected %0d; records (type/stripe):%s",
                                what, found, expected_commits,
                                listed(walked, places[0], places[places.size()-1])), "commit:count");
  endfunction

  virtual task run();
    int unsigned windows[$];
    int unsigned capacity;
    rfdr_ref_scan_result walked;
    rfdr_cmd scan;
    int at[lsn_t];
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    if (mixed) begin
      for (int unsigned i = 0; i < 5; i++)
        windows.push_back(lanes == 1 ? rng.range(100, 3000) : rng.range(300, 10000));
    end else begin
      windows = lanes == 1 ? '{0, 60, 600, 1200, 2400, 3600} : '{0, 60, 1200, 3600, 7200, 12000};
    end
    fw.sq_log2 = 7;
    foreach (windows[w]) begin
      int unsigned variants[$];
      if (w == 0) start(lanes, windows[w]);
      else begin
        start_log(lanes, 256, windows[w]);
        fw.wait_quiesced();
      end
      variants = windows[w] == 0 ? '{0} : '{0, 1, 2};
      for (int unsigned v = variants.size(); v > 1; v--) begin
        int unsigned other;
        int unsigned held;
        other = rng.range(0, v - 1);
        held = variants[v-1];
        variants[v-1] = variants[other];
        variants[other] = held;
      end
      foreach (variants[v]) begin
        rfdr_window_round r;
        r = mixed ? mixed_round(windows[w], capacity) : sweep_round(windows[w], variants[v], capacity);
        r.host_latency = rng.range(20, 800);
        post_round(r);
        plan.push_back(r);
      end
    end

    walked = model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    foreach (plan[i]) judge(walked, at, i, plan[i]);
    rfdr_log::info($sformatf("%0d windows judged in %0d rounds, %0d reached exactly", judged,
                             plan.size(), exact_hits));
    if (exact_hits == 0)
      rfdr_log::error("scenario not reached: no window was reached exactly at a record's end",
                      "scenario:exact_window");
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

function automatic rfdr_test rfdr_make_commit_more_test(string name, rfdr_env env);
  case (name)
    "commit_idle_more": begin
      rfdr_test_commit_idle_more test = new(env);
      return test;
    end
    "commit_window_more": begin
      rfdr_test_commit_window_more test = new(env);
      return test;
    end
    default: return rfdr_make_scan_spare_test(name, env);
  endcase
endfunction
