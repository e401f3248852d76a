typedef enum int {
  WaitAppend,
  WaitDurable,
  WaitLazy,
  WaitMode,
  WaitScan
} rfdr_wait_kind_e;

// one round: barriers posted ahead to hold slots, then one descriptor batch that starts with a
// cover and the durable barrier under test
class rfdr_wait_round;
  int unsigned window;
  int unsigned host_latency;
  rfdr_cmd ahead[$];
  rfdr_cmd first_ahead;
  int unsigned in_flight;
  longint unsigned ahead_read;
  rfdr_wait_kind_e kinds[$];
  int unsigned sizes[$];
  rfdr_cmd cmds[$];
  addr_t slots[$];
  longint unsigned rung;
  longint unsigned read[$];
endclass

// The commit of the oldest durable barrier without a commit, with appends waiting behind later
// barriers of the same descriptor batch, and with the input cut by a mode or scan command or by
// a barrier that finds all 16 slots taken. Every descriptor of a round's batch is read in one
// burst, and the checks take all of them to be in the block before the barrier under test is
// sequenced, so the appends that wait are known and each commit is checked at the exact record
// the rule names. That holds where the block takes a batch once its burst has been read. A block
// that sequenced the first descriptors of a burst while the later ones were still being read
// could meet the rule with a commit placed earlier, which these checks would report.
//
// +shape picks the batch:
//   issue  100-byte cover, D, A1, A2, lazy, A3, A4, durable, with the window reached at A3
//   mixed  cover, D and six appends and barriers, the window reached behind a barrier
//   mode   a mode command behind D, right behind it or behind a lazy barrier and appends
//   scan   the same with a scan command
//   full   D as the 16th barrier in flight with the 17th right behind it, or as the 15th
//          with a lazy barrier and appends before the 17th
// The mode and scan commands complete with NOT_QUIESCED. For full, a durable barrier with slow
// programs and lazy barriers behind it are posted ahead of the batch, and the batch must be read
// before that barrier completes. Appends behind the 17th barrier are sequenced once slots free,
// and only the durable barrier that ends the batch, with no append behind it, is judged there.
class rfdr_test_commit_wait extends rfdr_commit_place_test;
  localparam int unsigned Batch = 8;
  // a descriptor read this many cycles before a barrier's completion landed was in the block
  // before that barrier completed
  localparam int unsigned Margin = 200;
  localparam longint unsigned Timeout = 300_000;

  string shape;
  int unsigned rounds;
  int unsigned capacity;
  rfdr_wait_round plan[$];
  int unsigned judged;
  int unsigned apart;
  int unsigned stopped;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
    if (!$value$plusargs("shape=%s", shape)) shape = "issue";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    // slow programs keep the first barrier ahead in flight until the batch has been read
    if (shape == "full") foreach (env.lanes[i]) env.lanes[i].program_tail = 3 * ProgramCycles;
  endfunction

  function void add(rfdr_wait_round r, rfdr_wait_kind_e kind, int unsigned len = 0);
    r.kinds.push_back(kind);
    r.sizes.push_back(len);
  endfunction

  function string kinds_text(rfdr_wait_round r);
    string text;
    text = "";
    foreach (r.kinds[i]) begin
      case (r.kinds[i])
        WaitAppend: text = {text, $sformatf(" A%0d", r.sizes[i])};
        WaitDurable: text = {text, " D"};
        WaitLazy: text = {text, " L"};
        WaitMode: text = {text, " M"};
        default: text = {text, " S"};
      endcase
    end
    return text;
  endfunction

  // stream bytes of the appends in the batch, and the append count ahead of each descriptor
  function void stream(rfdr_wait_round r, output int unsigned sizes[$], output int ahead[$]);
    int count;
    count = 0;
    foreach (r.kinds[i]) begin
      ahead.push_back(count);
      if (r.kinds[i] == WaitAppend) begin
        sizes.push_back(r.sizes[i] + RecOverhead);
        count++;
      end
    end
  endfunction

  function bit is_barrier(rfdr_wait_kind_e kind);
    return kind == WaitDurable || kind == WaitLazy;
  endfunction

  // the commands behind descriptor index as the model's queue, and the barriers in flight once
  // the one at index is sequenced
  function void queue_after(rfdr_wait_round r, int index, output ref_queued_t queued[$],
                            output int unsigned in_flight);
    in_flight = r.in_flight;
    for (int i = 0; i <= index; i++) if (is_barrier(r.kinds[i])) in_flight++;
    queued.delete();
    for (int i = index + 1; i < r.kinds.size(); i++) begin
      case (r.kinds[i])
        WaitAppend: queued.push_back('{kind: QueuedAppend, size: r.sizes[i] + RecOverhead});
        WaitMode: queued.push_back('{kind: QueuedMode, size: 0});
        WaitScan: queued.push_back('{kind: QueuedScan, size: 0});
        default: queued.push_back('{kind: QueuedBarrier, size: 0});
      endcase
    end
  endfunction

  // Append index after which the commit of the durable barrier at descriptor index lands, its
  // cover being append cover_index. Past a held barrier the slots are not known, so a barrier
  // there is judged only with nothing behind it.
  function int commit_after(rfdr_wait_round r, int index, int cover_index, int unsigned fill,
                            output string reason, output bit by_stop);
    rfdr_ref_commit_rule rule;
    ref_queued_t queued[$];
    int unsigned in_flight;
    int unsigned count;
    bit decided;
    bit by_room;
    queue_after(r, index, queued, in_flight);
    rule = new(capacity, r.window);
    count = rule.place(fill, queued, in_flight, decided, by_room, by_stop);
    if (by_stop) reason = "the cut of the input";
    else if (!decided) reason = "no append waiting at the end of the batch";
    else if (by_room) reason = "the room rule";
    else reason = "the window";
    return cover_index + count;
  endfunction

  // Where a commit would land if only an append next in the input counted as waiting, to tell
  // whether the round tells the two readings apart.
  function int next_only(rfdr_wait_round r, int index, int cover_index, int unsigned fill);
    int unsigned sequenced;
    int at;
    sequenced = 0;
    at = cover_index;
    for (int i = index + 1; i < r.kinds.size(); i++) begin
      if (sequenced >= r.window || r.kinds[i] != WaitAppend) return at;
      if (fill + r.sizes[i] + RecOverhead + rfdr_ref_commit_rule::CommitRoom > capacity) return at;
      fill += r.sizes[i] + RecOverhead;
      sequenced += r.sizes[i] + RecOverhead;
      at++;
    end
    return at;
  endfunction

  // Durable barriers other than the one under test that would meet a commit in the same cycles
  // become lazy: one right behind the append that places the commit, or right behind the cut.
  // The fill is estimated with every commit closing its stripe, which the walk checks.
  function void settle(rfdr_wait_round r);
    int unsigned sizes[$];
    int ahead[$];
    int commit_at;
    int unsigned fill;
    stream(r, sizes, ahead);
    commit_at = -1;
    foreach (r.kinds[i]) begin
      int cover_index;
      string reason;
      bit by_stop;
      if (r.kinds[i] != WaitDurable) continue;
      cover_index = ahead[i] - 1;
      if (i > 1 && cover_index == commit_at) begin
        r.kinds[i] = WaitLazy;
        continue;
      end
      if (commit_at > cover_index) continue;
      fill = 0;
      for (int j = commit_at + 1; j <= cover_index; j++) fill += sizes[j];
      commit_at = commit_after(r, i, cover_index, fill, reason, by_stop);
    end
  endfunction

  function int unsigned draw_len();
    return capacity == UnitBodyBytes ? rng.range(100, 700) : rng.range(200, 2500);
  endfunction

  // The window is reached by A3, behind the lazy barrier. The first round takes a 1,312-byte
  // window and appends of 564, 539 and 246 bytes.
  function rfdr_wait_round issue_round(int unsigned index);
    rfdr_wait_round r;
    int unsigned a1;
    int unsigned a2;
    int unsigned a3;
    r = new();
    a1 = rng.range(200, 600);
    a2 = rng.range(200, 600);
    r.window = a1 + a2 + 2 * RecOverhead + rng.range(101, 399);
    a3 = r.window - a1 - a2 - 3 * RecOverhead;
    if (rng.percent(70)) a3 += rng.range(1, 200);
    if (index == 0) begin
      a1 = 564;
      a2 = 539;
      a3 = 246;
      r.window = 1312;
    end
    add(r, WaitAppend, 100);
    add(r, WaitDurable);
    add(r, WaitAppend, a1);
    add(r, WaitAppend, a2);
    add(r, WaitLazy);
    add(r, WaitAppend, a3);
    add(r, WaitAppend, rng.range(100, 300));
    add(r, WaitDurable);
    return r;
  endfunction

  // Six descriptors behind D with an append right ahead of a barrier and a later append, and the
  // window reached at the first append behind such a barrier.
  function rfdr_wait_round mixed_round();
    rfdr_wait_round r;
    rfdr_wait_kind_e behind[$];
    int deciding;
    int unsigned leading;
    forever begin
      int unsigned appends;
      behind.delete();
      appends = rng.range(3, 4);
      for (int i = 0; i < 6; i++) behind.push_back(i < appends ? WaitAppend : WaitLazy);
      for (int i = behind.size() - 1; i > 0; i--) begin
        int other;
        rfdr_wait_kind_e held;
        other = rng.range(0, i);
        held = behind[i];
        behind[i] = behind[other];
        behind[other] = held;
      end
      deciding = -1;
      for (int i = 1; i + 1 < behind.size() && deciding < 0; i++) begin
        if (behind[i-1] != WaitAppend || behind[i] == WaitAppend) continue;
        for (int j = i + 1; j < behind.size(); j++) begin
          if (behind[j] == WaitAppend) begin
            deciding = j;
            break;
          end
        end
      end
      if (deciding >= 0) break;
    end
    foreach (behind[i]) if (behind[i] == WaitLazy && rng.percent(45)) behind[i] = WaitDurable;

    r = new();
    add(r, WaitAppend, rng.range(0, 300));
    add(r, WaitDurable);
    leading = 0;
    foreach (behind[i]) begin
      int unsigned len;
      len = behind[i] == WaitAppend ? draw_len() : 0;
      add(r, behind[i], len);
      if (behind[i] == WaitAppend && i < deciding) leading += len + RecOverhead;
      if (i == deciding) begin
        if (rng.percent(25)) r.window = leading + len + RecOverhead;
        else r.window = leading + 1 + rng.range(0, len + RecOverhead - 1);
      end
    end
    settle(r);
    return r;
  endfunction

  // The mode or scan command stands right behind D, or behind an append, a lazy barrier and a
  // second append. Some windows are reached by the first append, ahead of the cut.
  function rfdr_wait_round cut_round(int unsigned index, rfdr_wait_kind_e cut);
    rfdr_wait_round r;
    int unsigned a1;
    int unsigned a2;
    r = new();
    add(r, WaitAppend, rng.range(0, 300));
    add(r, WaitDurable);
    a1 = draw_len();
    a2 = draw_len();
    if (index % 2 == 0) begin
      add(r, cut);
      add(r, WaitAppend, a1);
      add(r, WaitAppend, a2);
      add(r, WaitLazy);
      r.window = a1 + a2 + 2 * RecOverhead + rng.range(1, 400);
    end else begin
      add(r, WaitAppend, a1);
      add(r, WaitLazy);
      add(r, WaitAppend, a2);
      add(r, cut);
      if (index % 4 == 3) r.window = rng.range(1, a1 + RecOverhead);
      else r.window = a1 + a2 + 2 * RecOverhead + rng.range(1, 400);
    end
    add(r, WaitAppend, draw_len());
    add(r, WaitDurable);
    return r;
  endfunction

  // D as the 16th barrier in flight with the 17th right behind it, or as the 15th with an
  // append, a lazy barrier and an append before the 17th
  function rfdr_wait_round full_round(int unsigned index);
    rfdr_wait_round r;
    int unsigned a1;
    int unsigned a2;
    r = new();
    add(r, WaitAppend, rng.range(0, 300));
    add(r, WaitDurable);
    a1 = draw_len();
    a2 = draw_len();
    if (index % 2 == 0) begin
      r.in_flight = TbCfg.BarrierSlots - 1;
      add(r, WaitLazy);
      add(r, WaitAppend, a1);
      add(r, WaitAppend, a2);
      r.window = a1 + a2 + 2 * RecOverhead + rng.range(1, 400);
    end else begin
      r.in_flight = TbCfg.BarrierSlots - 2;
      add(r, WaitAppend, a1);
      add(r, WaitLazy);
      add(r, WaitAppend, a2);
      add(r, WaitLazy);
      if (index % 4 == 3) r.window = rng.range(1, a1 + RecOverhead);
      else r.window = a1 + a2 + 2 * RecOverhead + rng.range(1, 400);
    end
    add(r, WaitAppend, draw_len());
    add(r, WaitDurable);
    return r;
  endfunction

  function rfdr_wait_round make_round(int unsigned index);
    case (shape)
      "mixed": return mixed_round();
      "mode": return cut_round(index, WaitMode);
      "scan": return cut_round(index, WaitScan);
      "full": return full_round(index);
      default: return issue_round(index);
    endcase
  endfunction

  // descriptor index of the first barrier that finds every slot taken, -1 if none does
  function int held_index(rfdr_wait_round r);
    int unsigned in_flight;
    in_flight = r.in_flight;
    foreach (r.kinds[i]) begin
      if (!is_barrier(r.kinds[i])) continue;
      if (in_flight >= TbCfg.BarrierSlots) return i;
      in_flight++;
    end
    return -1;
  endfunction

  function longint unsigned read_at(addr_t slot);
    return descriptor_taken.exists(slot) ? descriptor_taken[slot] : 0;
  endfunction

  // A slot keeps the read of an earlier lap of the ring, so only a read since the doorbell counts.
  task wait_read(addr_t slot, longint unsigned since);
    while (read_at(slot) < since && rfdr_log::now() - since < Timeout) @(posedge env.sys.clk_i);
  endtask

  // the durable barrier whose commit is placed at once, then lazy barriers behind it
  task post_ahead(rfdr_wait_round r);
    rfdr_cmd cmd;
    addr_t slot;
    longint unsigned since;
    fw.hold_doorbell = 1'b1;
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(100, 300), cmd);
    r.ahead.push_back(cmd);
    slot = fw.sq_base + DescBytes * fw.sq_tail;
    fw.fdr_barrier(1'b1, r.first_ahead);
    r.ahead.push_back(r.first_ahead);
    fw.hold_doorbell = 1'b0;
    since = rfdr_log::now();
    fw.ring();
    wait_read(slot, since);
    fw.wait_cmd(cmd, Timeout);
    env.idle(50);
    fw.hold_doorbell = 1'b1;
    for (int unsigned i = 1; i < r.in_flight; i++) begin
      slot = fw.sq_base + DescBytes * fw.sq_tail;
      fw.fdr_barrier(1'b0, cmd);
      r.ahead.push_back(cmd);
    end
    fw.hold_doorbell = 1'b0;
    since = rfdr_log::now();
    fw.ring();
    wait_read(slot, since);
    r.ahead_read = read_at(slot) >= since ? read_at(slot) : 0;
    env.idle(50);
  endtask

  task post_round(rfdr_wait_round r);
    rfdr_cmd cmd;
    int unsigned needed;
    needed = Batch + (r.in_flight > 0 ? r.in_flight + 1 : 0);
    // the batch must not be cut by the ring end
    while (fw.sq_tail != 0 && fw.sq_tail + needed > (1 << fw.sq_log2)) begin
      fw.fdr_barrier(1'b0, cmd);
      fw.wait_cmd(cmd, Timeout);
    end
    env.mem.read_latency = r.host_latency;
    if (r.in_flight > 0) post_ahead(r);
    fw.hold_doorbell = 1'b1;
    foreach (r.kinds[i]) begin
      r.slots.push_back(fw.sq_base + DescBytes * fw.sq_tail);
      case (r.kinds[i])
        WaitAppend: fw.fdr_append(rng.range(0, 15), rng.range(0, 11), r.sizes[i], cmd);
        WaitDurable: fw.fdr_barrier(1'b1, cmd);
        WaitLazy: fw.fdr_barrier(1'b0, cmd);
        WaitMode: fw.fdr_mode(lanes == 1 ? 2 : 1, 512, r.window + 100, 7, cmd, StsNotQuiesced);
        default: fw.fdr_scan(1'b0, cmd, StsNotQuiesced);
      endcase
      r.cmds.push_back(cmd);
    end
    fw.hold_doorbell = 1'b0;
    r.rung = rfdr_log::now();
    fw.ring();
    foreach (r.ahead[i]) fw.wait_cmd(r.ahead[i], Timeout);
    foreach (r.cmds[i]) fw.wait_cmd(r.cmds[i], Timeout);
    foreach (r.slots[i]) r.read.push_back(read_at(r.slots[i]));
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

  // whether the round was posted as planned: every command done, one burst for the batch, and
  // for full the first barrier ahead still in flight when the batch was read
  function bit reached(rfdr_wait_round r, int at[lsn_t], string what);
    foreach (r.ahead[i]) begin
      if (!r.ahead[i].done) begin
        rfdr_log::error($sformatf("%s: %s did not complete", what, r.ahead[i].describe()),
                        "wait:complete");
        return 1'b0;
      end
    end
    foreach (r.cmds[i]) begin
      if (!r.cmds[i].done) begin
        rfdr_log::error($sformatf("%s: %s did not complete", what, r.cmds[i].describe()),
                        "wait:complete");
        return 1'b0;
      end
      if (r.kinds[i] == WaitAppend && (!r.cmds[i].takes_lsn || !at.exists(r.cmds[i].lsn))) begin
        rfdr_log::error($sformatf("%s: %s is not on the media", what, r.cmds[i].describe()));
        return 1'b0;
      end
    end
    foreach (r.read[i]) begin
      if (r.read[i] < r.rung || r.read[i] != r.read[0]) begin
        rfdr_log::error($sformatf("scenario not reached: %s: descriptor %0d was read at cycle %0d, the first at %0d",
                                  what, i, r.read[i], r.read[0]), "scenario:one_burst");
        return 1'b0;
      end
    end
    if (r.in_flight > 0) begin
      if (r.ahead_read == 0 || r.ahead_read >= r.read[0] ||
          r.read[0] + Margin >= r.first_ahead.cq_cycle) begin
        rfdr_log::error($sformatf("scenario not reached: %s: the barriers ahead were read at cycle %0d and the batch at %0d, the first of them completed at %0d",
                                  what, r.ahead_read, r.read[0], r.first_ahead.cq_cycle),
                        "scenario:slots_full");
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void judge(rfdr_ref_scan_result walked, int at[lsn_t], int unsigned index,
                      rfdr_wait_round r);
    int unsigned sizes[$];
    int ahead[$];
    int places[$];
    int commit_at;
    int expected_commits;
    int found;
    int held;
    string what;
    what = $sformatf("round %0d (%0d lanes, window %0d, host latency %0d,%s)", index,
                     capacity / UnitBodyBytes, r.window, r.host_latency, kinds_text(r));
    if (r.in_flight > 0) what = {what, $sformatf(" behind %0d barriers in flight", r.in_flight)};
    if (!reached(r, at, what)) return;

    stream(r, sizes, ahead);
    foreach (r.kinds[i]) if (r.kinds[i] == WaitAppend) places.push_back(at[r.cmds[i].lsn]);
    commit_at = -1;
    expected_commits = 0;
    held = held_index(r);
    foreach (r.kinds[i]) begin
      rfdr_ref_commit_rule rule;
      rfdr_ref_record cover_record;
      int cover_index;
      int expected;
      int actual;
      int commit;
      int unsigned fill;
      string reason;
      string check;
      bit by_stop;
      if (r.kinds[i] != WaitDurable) continue;
      cover_index = ahead[i] - 1;
      if (commit_at >= cover_index) begin
        if (commit_at == cover_index) begin
          rfdr_log::info($sformatf("%s: the barrier at descriptor %0d meets the commit ahead, the rest of the round is not judged",
                                   what, i));
          break;
        end
        continue;
      end
      if (held >= 0 && i > held && i + 1 < r.kinds.size()) begin
        rfdr_log::info($sformatf("%s: the barrier at descriptor %0d follows the barrier held for a slot and has appends behind it, so it is not judged",
                                 what, i));
        continue;
      end
      cover_record = walked.parsed[places[cover_index]];
      rule = new(capacity, r.window);
      fill = rule.fill_after(cover_record);
      if (fill >= capacity) fill = 0;
      expected = commit_after(r, i, cover_index, fill, reason, by_stop);
      if (by_stop) stopped++;
      actual = cover_index + hosts_to_commit(walked, places[cover_index], commit);
      judged++;
      if (i == 1 && next_only(r, i, cover_index, fill) != expected) apart++;
      rfdr_log::info($sformatf("%s: barrier at descriptor %0d behind a fill of %0d, commit after append %0d, expected after %0d by %s",
                               what, i, fill, actual, expected, reason));
      if (commit < 0 || actual != expected) begin
        if (by_stop) check = "commit:stop";
        else if (commit >= 0 && actual < expected) check = "commit:waiting";
        else check = "commit:window";
        rfdr_log::error($sformatf("%s: %0d records between the cover 0x%08x and the commit of the barrier at descriptor %0d, expected %0d by %s; records from the first append on (type/stripe):%s",
                                  what, actual - cover_index, cover_record.lsn, i,
                                  expected - cover_index, reason,
                                  listed(walked, places[0], commit < 0 ? places[0] + 12 : commit + 1)),
                        check);
        return;
      end
      commit_at = expected;
      if (commit_at < int'(sizes.size()) - 1) expected_commits++;
    end

    found = 0;
    for (int i = places[0]; i < places[places.size()-1]; i++)
      if (walked.parsed[i].rtype == RecCommit) found++;
    if (found != expected_commits)
      rfdr_log::error($sformatf("%s: %0d commits among the round's records, expected %0d; records (type/stripe):%s",
                                what, found, expected_commits,
                                listed(walked, places[0], places[places.size()-1])), "commit:count");
  endfunction

  virtual task run();
    rfdr_ref_scan_result walked;
    rfdr_cmd scan;
    int at[lsn_t];
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    for (int unsigned i = 0; i < rounds; i++) begin
      rfdr_wait_round r;
      r = make_round(i);
      r.host_latency = rng.range(20, 800);
      if (i == 0) start(lanes, r.window);
      else begin
        start_log(lanes, 256, r.window);
        fw.wait_quiesced();
      end
      post_round(r);
      plan.push_back(r);
    end

    walked = model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    foreach (plan[i]) judge(walked, at, i, plan[i]);
    rfdr_log::info($sformatf("%0d commits judged in %0d rounds, %0d placed by a cut of the input, %0d rounds where an append next in the input would place it elsewhere",
                             judged, plan.size(), stopped, apart));
    if (apart == 0)
      rfdr_log::error("scenario not reached: no round places the commit away from the first command that is not an append",
                      "scenario:apart");
    if (shape inside {"mode", "scan", "full"} && stopped == 0)
      rfdr_log::error("scenario not reached: no commit was placed by a cut of the input",
                      "scenario:cut");
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

function automatic rfdr_test rfdr_make_commit_wait_test(string name, rfdr_env env);
  case (name)
    "commit_wait": begin
      rfdr_test_commit_wait test = new(env);
      return test;
    end
    default: return rfdr_make_fault_first_test(name, env);
  endcase
endfunction
