// loaded barriers over their target, placed against the stripes on the media and the lanes'
// program times, counted in cycles from the cover's completion
class rfdr_late_barriers;
  static function longint unsigned launched(rfdr_env env, rfdr_ref_stripe_view stripe);
    longint unsigned first;
    first = 0;
    for (int unsigned lane = 0; lane < stripe.lanes; lane++) begin
      int unsigned k;
      k = env.lanes[lane].key(stripe.units[lane].block, stripe.page);
      if (!env.lanes[lane].launched_at.exists(k)) return 0;
      if (first == 0 || env.lanes[lane].launched_at[k] < first) first = env.lanes[lane].launched_at[k];
    end
    return first;
  endfunction

  static function longint unsigned programmed(rfdr_env env, rfdr_ref_stripe_view stripe);
    longint unsigned last;
    last = 0;
    for (int unsigned lane = 0; lane < stripe.lanes; lane++) begin
      int unsigned k;
      k = env.lanes[lane].key(stripe.units[lane].block, stripe.page);
      if (!env.lanes[lane].programmed_at.exists(k)) return 0;
      if (env.lanes[lane].programmed_at[k] > last) last = env.lanes[lane].programmed_at[k];
    end
    return last;
  endfunction

  static function string signed_text(longint value);
    return value > 0 ? $sformatf("+%0d", value) : $sformatf("%0d", value);
  endfunction

  static function string since(longint unsigned cycle, longint unsigned staged);
    if (cycle == 0) return "never";
    return signed_text(longint'(cycle) - longint'(staged));
  endfunction

  static function void explain(rfdr_env env, rfdr_scoreboard sb, longint unsigned from_cycle,
                               int unsigned lanes);
    rfdr_ref_scan_result walked;
    int at[lsn_t];
    int unsigned late;
    longint unsigned limit;
    limit = 2 * rfdr_perf::ProgramTime;
    walked = env.model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    late = 0;
    foreach (sb.latencies[i]) begin
      rfdr_cmd barrier;
      rfdr_ref_record record;
      longint unsigned staged;
      int unsigned end_at;
      int commit_stripe;
      string timeline;
      if (!sb.latencies[i].durable || sb.latencies[i].at < from_cycle ||
          sb.latencies[i].cycles <= limit)
        continue;
      late++;
      barrier = sb.latencies[i].barrier;
      staged = barrier.cover_cmd.cq_cycle;
      if (!at.exists(barrier.cover_lsn)) begin
        rfdr_log::error($sformatf("perf: cover 0x%08x of the late %s not found on the media",
                                  barrier.cover_lsn, barrier.describe()));
        continue;
      end
      record = walked.parsed[at[barrier.cover_lsn]];

      // cover position against full stripes, because a closed stripe's walked data holds only its
      // valid bytes
      end_at = record.offset + record.len + RecOverhead;
      for (int s = record.stripe_index; s < record.end_stripe; s++)
        end_at -= walked.stripes[s].lanes * UnitBodyBytes;
      commit_stripe = -1;
      for (int r = at[barrier.cover_lsn] + 1; r < walked.parsed.size(); r++) begin
        if (walked.parsed[r].rtype == RecCommit) begin
          commit_stripe = walked.parsed[r].end_stripe;
          break;
        end
      end
      rfdr_log::info($sformatf(
                     "perf: late barrier at %0d lanes, %0d cycles: cover of %0d payload bytes from byte %0d of its stripe to byte %0d of stripe %s (%0d bytes of room left in it), barrier posted %s cycles from the cover's staging, first commit after the cover ends in stripe %s",
                     lanes, sb.latencies[i].cycles, record.len, record.offset, end_at,
                     signed_text(record.end_stripe - record.stripe_index),
                     walked.stripes[record.end_stripe].lanes * UnitBodyBytes - end_at,
                     signed_text(longint'(barrier.submit_cycle) - longint'(staged)),
                     commit_stripe < 0 ? "none" : signed_text(commit_stripe - record.stripe_index)));
      if (commit_stripe < 0)
        rfdr_log::error($sformatf("perf: no commit on the media after the cover of the late %s",
                                  barrier.describe()));

      // launch and last program status of each stripe from the one ahead of the cover's
      timeline = "";
      for (int s = record.stripe_index - 1; s <= (commit_stripe < 0 ? record.end_stripe : commit_stripe); s++) begin
        if (s < 0) continue;
        timeline = {timeline, $sformatf(" stripe %s launched %s programmed %s,",
                                        signed_text(s - record.stripe_index),
                                        since(launched(env, walked.stripes[s]), staged),
                                        since(programmed(env, walked.stripes[s]), staged))};
      end
      rfdr_log::info($sformatf("perf: late barrier at %0d lanes, cycles from the cover's staging:%s completed %0d",
                               lanes, timeline, sb.latencies[i].cycles));
    end
    rfdr_log::info($sformatf("perf: %0d loaded barriers over the %0d-cycle target since the warm-up", late, limit));
  endfunction
endclass

// loaded durable barriers placed where the staging window is weakest, one per 256 KiB on average
class rfdr_test_loaded_barrier extends rfdr_test;
  int unsigned lanes;
  bit full_unit;
  int unsigned barriers;

  function new(rfdr_env env, int unsigned lanes, bit full_unit);
    super.new(env);
    this.lanes     = lanes;
    this.full_unit = full_unit;
    erase_cycles   = 96_000;
    if (!$value$plusargs("barriers=%d", barriers)) barriers = full_unit ? 3 : (lanes == 1 ? 4 : 6);
    max_cycles = 400_000 + longint'(barriers) * (lanes == 1 ? 180_000 : 60_000);
  endfunction

  // the covers on the media must start their stripes, or the case was not built
  function void check_stripe_starts(rfdr_cmd measured[$]);
    rfdr_ref_scan_result walked;
    int unsigned starting;
    int at[lsn_t];
    walked = env.model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    starting = 0;
    foreach (measured[i]) begin
      if (!measured[i].has_cover || !at.exists(measured[i].cover_lsn)) continue;
      if (walked.parsed[at[measured[i].cover_lsn]].offset == 0) starting++;
    end
    rfdr_log::info($sformatf("%0d of %0d covers start their stripe", starting, measured.size()));
    if (starting == 0) rfdr_log::error("scenario not reached: no cover starts its stripe");
  endfunction

  virtual task run();
    longint unsigned since_barrier;
    longint unsigned since_first;
    longint unsigned window_start;
    longint unsigned load_end;
    longint unsigned second_after;
    longint unsigned stripe;
    int unsigned issued;
    bit second_due;
    bit in_window;
    bit last_of_group;
    rfdr_cmd cmd;
    rfdr_cmd measured[$];
    longint unsigned gaps[$];
    env.mem.set_backpressure(10);
    fw.sq_log2 = 7;
    fw.cq_log2 = 7;
    fw.init();
    start_log(lanes, lanes == 1 ? 256 : 512);
    stripe = lanes * UnitBodyBytes;

    // 20,000 cycles of warm-up once the lanes program, then the measured barriers
    window_start  = 0;
    since_barrier = 0;
    second_due    = 1'b0;
    issued        = 0;
    while (issued < barriers || second_due) begin
      int unsigned len;
      if (window_start == 0 && env.lanes[0].programs >= 2) window_start = rfdr_log::now() + 20_000;
      in_window = window_start != 0 && rfdr_log::now() >= window_start;

      // the record that ends each 256 KiB leaves no room for a commit in its one-lane stripe
      len = rng.range(256, 4096);
      last_of_group = since_barrier + len >= (full_unit ? 256 : 512) * 1024;
      if (full_unit && last_of_group) len = rng.range(4041, 4052);
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
      since_barrier += len;
      since_first += len + RecOverhead;

      if (second_due && since_first >= second_after) begin
        fw.fdr_barrier(1'b1, cmd);
        second_due = 1'b0;
        if (in_window) begin
          measured.push_back(cmd);
          gaps.push_back(since_first);
          issued++;
        end
      end
      if (last_of_group) begin
        fw.fdr_barrier(1'b1, cmd);
        since_barrier = 0;
        // pairs every 512 KiB, the second barrier within two stripes of the first
        if (!full_unit) begin
          second_due   = 1'b1;
          since_first  = 0;
          second_after = rng.range(1, 2 * stripe - 4096 - RecOverhead);
        end
        if (in_window) begin
          measured.push_back(cmd);
          gaps.push_back(0);
          issued++;
        end
      end
    end
    load_end = rfdr_log::now();
    fw.wait_all();

    foreach (measured[i]) begin
      if (!measured[i].done || !measured[i].has_cover || measured[i].cover_cmd.cq_cycle == 0)
        continue;
      rfdr_log::info($sformatf(
                     "perf: loaded barrier at %0d lanes, %s: %0d cycles",
                     lanes,
                     full_unit ? $sformatf("behind a %0d-byte record", measured[i].cover_cmd.desc.w1[15:0])
                               : (gaps[i] == 0 ? "first of a pair" :
                                  $sformatf("%0d stream bytes after the first of its pair", gaps[i])),
                     measured[i].cq_cycle - measured[i].cover_cmd.cq_cycle
                     ));
    end
    if (full_unit) check_stripe_starts(measured);
    void'(rfdr_perf::throughput(sb, window_start, load_end, lanes, 1'b0));
    rfdr_perf::barrier_latency(sb, window_start, 1'b1, lanes, 1'b1);
    rfdr_late_barriers::explain(env, sb, window_start, lanes);
    env.report();
  endtask
endclass

// loaded durable barriers whose cover ends a few bytes into the next stripe, posted once the
// cover is placed, so that only the cover's CRC waits for that stripe's staging window
class rfdr_test_loaded_turnaround extends rfdr_test;
  int unsigned lanes;
  int unsigned barriers;
  int unsigned capacity;
  int unsigned near;
  int unsigned spill;

  function new(rfdr_env env);
    super.new(env);
    if (!$value$plusargs("lanes=%d", lanes)) lanes = 1;
    if (!$value$plusargs("barriers=%d", barriers)) barriers = lanes == 1 ? 6 : 8;
    if (!$value$plusargs("near=%d", near)) near = 40;
    // a cover whose payload ends in the stripe ahead has its payload fetched before the window
    // opens, and only its CRC waits
    if (!$value$plusargs("spill=%d", spill)) spill = CrcBytes;
    erase_cycles = 96_000;
    max_cycles   = 400_000 + longint'(barriers) * (lanes == 1 ? 180_000 : 60_000);
  endfunction

  // a record that would end in the last 12 bytes of a stripe is drawn again, because the block
  // closes the stripe ahead of it and the positions would be lost
  function int unsigned draw(int unsigned position, int unsigned low, int unsigned high);
    int unsigned len;
    int unsigned end_at;
    for (int tries = 0; tries < 50; tries++) begin
      len = rng.range(low, high);
      end_at = (position + len + RecOverhead) % capacity;
      if (end_at != 0 && end_at <= capacity - RecOverhead) break;
    end
    return len;
  endfunction

  // the payload fetch of a record shows that the sequencer has placed it
  task wait_placed(rfdr_cmd cmd);
    addr_t low;
    addr_t high;
    longint unsigned start;
    low   = cmd.desc.w2 & ~addr_t'(7);
    high  = cmd.desc.w2 + cmd.desc.w1[15:0];
    start = rfdr_log::now();
    forever begin
      foreach (env.mem.reads[i]) begin
        if (env.mem.reads[i].ax.id < AxiIdDescRead && env.mem.reads[i].ax.addr >= low &&
            env.mem.reads[i].ax.addr < high)
          return;
      end
      if (rfdr_log::now() - start > 1_000_000) begin
        rfdr_log::error($sformatf("no payload fetch of %s after 1,000,000 cycles", cmd.describe()));
        return;
      end
      @(posedge env.sys.clk_i);
    end
  endtask

  // last program status of a walked stripe over its lanes, 0 if a lane did not program it
  function longint unsigned programmed(rfdr_ref_scan_result walked, int index);
    rfdr_ref_stripe_view stripe;
    longint unsigned last;
    if (index < 0 || index >= walked.stripes.size()) return 0;
    stripe = walked.stripes[index];
    last = 0;
    for (int unsigned lane = 0; lane < stripe.lanes; lane++) begin
      int unsigned k;
      k = env.lanes[lane].key(stripe.units[lane].block, stripe.page);
      if (!env.lanes[lane].programmed_at.exists(k)) return 0;
      if (env.lanes[lane].programmed_at[k] > last) last = env.lanes[lane].programmed_at[k];
    end
    return last;
  endfunction

  function bit waiting(rfdr_cmd measured[$]);
    if (measured.size() < barriers) return 1'b1;
    foreach (measured[i]) if (!measured[i].done) return 1'b1;
    return 1'b0;
  endfunction

  // the covers on the media, against the program status of the stripe two ahead of their CRC
  function void check_turnaround(rfdr_cmd measured[$]);
    rfdr_ref_scan_result walked;
    int at[lsn_t];
    int unsigned spanning;
    int unsigned reached;
    longint unsigned worst;
    walked = env.model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    spanning = 0;
    reached = 0;
    worst = 0;
    foreach (measured[i]) begin
      rfdr_ref_record record;
      longint unsigned opened;
      longint after;
      longint unsigned latency;
      int unsigned into;
      if (!measured[i].done || !measured[i].has_cover || measured[i].cover_cmd == null ||
          measured[i].cover_cmd.cq_cycle == 0 || !at.exists(measured[i].cover_lsn)) begin
        rfdr_log::error($sformatf("%s has no cover on the media or no measured latency",
                                  measured[i].describe()));
        continue;
      end
      record = walked.parsed[at[measured[i].cover_lsn]];
      latency = measured[i].cq_cycle - measured[i].cover_cmd.cq_cycle;
      if (record.end_stripe == record.stripe_index) begin
        rfdr_log::info($sformatf(
                       "perf: loaded barrier at %0d lanes, cover within one stripe at offset %0d: %0d cycles",
                       lanes, record.offset, latency));
        continue;
      end
      spanning++;
      into = record.offset + record.len + RecOverhead - walked.stripes[record.stripe_index].data.size();
      opened = programmed(walked, record.end_stripe - 2);
      if (opened == 0) begin
        rfdr_log::error($sformatf("no program status found for the stripe two ahead of the cover of %s",
                                  measured[i].describe()));
        continue;
      end
      after = longint'(measured[i].cover_cmd.cq_cycle) - longint'(opened);
      rfdr_log::info($sformatf(
                     "perf: loaded barrier at %0d lanes, cover %0d bytes into the next stripe, completed %0d cycles after the stripe two ahead was programmed: %0d cycles",
                     lanes, into, after, latency));
      if (after <= longint'(near)) begin
        reached++;
        if (latency > worst) worst = latency;
      end
    end
    rfdr_log::info($sformatf(
                   "perf: %0d of %0d covers end in the next stripe, %0d completed within %0d cycles of its window, worst %0d cycles (target <= %0d)",
                   spanning, measured.size(), reached, near, worst, 2 * rfdr_perf::ProgramTime));
    if (reached == 0)
      rfdr_log::error($sformatf("scenario not reached: no cover completed within %0d cycles of its window",
                                near), "scenario:turnaround_window");
  endfunction

  virtual task run();
    longint unsigned since_barrier;
    longint unsigned window_start;
    longint unsigned load_end;
    int unsigned position;
    rfdr_cmd cmd;
    rfdr_cmd measured[$];
    env.mem.set_backpressure(10);
    fw.sq_log2 = 7;
    fw.cq_log2 = 7;
    fw.init();
    start_log(lanes, lanes == 1 ? 256 : 512);
    capacity = lanes * UnitBodyBytes;

    // 20,000 cycles of warm-up once the lanes program, then the aimed barriers, and the load on
    // until they have completed
    window_start  = 0;
    since_barrier = 0;
    position      = 0;
    while (window_start == 0 || waiting(measured)) begin
      int unsigned len;
      if (window_start == 0 && env.lanes[0].programs >= 2) window_start = rfdr_log::now() + 20_000;
      len = draw(position, 256, 4096);
      if (since_barrier + len >= 256 * 1024 && window_start != 0 && rfdr_log::now() >= window_start &&
          measured.size() < barriers) begin
        int unsigned into;
        int unsigned need;
        into = rng.range(1, spill);
        need = capacity - position + into - RecOverhead;

        // walk the position until the cover is within the load's sizes
        while (need < 256 || need > 4096) begin
          len = need > 4096 ? draw(position, 256, need - 256 - RecOverhead > 4096 ? 4096 :
                                                  need - 256 - RecOverhead)
                            : draw(position, 256, 4096);
          fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
          since_barrier += len;
          position = (position + len + RecOverhead) % capacity;
          need = capacity - position + into - RecOverhead;
        end
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), need, cmd);
        wait_placed(cmd);
        fw.fdr_barrier(1'b1, cmd);
        measured.push_back(cmd);
        env.idle(400);
        since_barrier = 0;
        position = 0;
        continue;
      end
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
      since_barrier += len;
      position = (position + len + RecOverhead) % capacity;
      if (since_barrier >= 256 * 1024) begin
        fw.fdr_barrier(1'b1, cmd);
        env.idle(400);
        since_barrier = 0;
        position = 0;
      end
    end
    load_end = rfdr_log::now();
    fw.wait_all();

    void'(rfdr_perf::throughput(sb, window_start, load_end, lanes, 1'b0));
    rfdr_perf::barrier_latency(sb, window_start, 1'b1, lanes, 1'b1);
    rfdr_late_barriers::explain(env, sb, window_start, lanes);
    check_turnaround(measured);
    env.report();
  endtask
endclass

function automatic rfdr_test rfdr_make_load_test(string name, rfdr_env env);
  case (name)
    "loaded_clustered_4": begin
      rfdr_test_loaded_barrier test = new(env, 4, 1'b0);
      return test;
    end
    "loaded_clustered_1": begin
      rfdr_test_loaded_barrier test = new(env, 1, 1'b0);
      return test;
    end
    "loaded_full_unit_1": begin
      rfdr_test_loaded_barrier test = new(env, 1, 1'b1);
      return test;
    end
    "loaded_turnaround": begin
      rfdr_test_loaded_turnaround test = new(env);
      return test;
    end
    default: return rfdr_make_gap_test(name, env);
  endcase
endfunction
