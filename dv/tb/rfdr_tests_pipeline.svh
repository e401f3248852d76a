// flash responses with gaps of both extremes on every lane, then a scan
class rfdr_test_flash_timing extends rfdr_ref_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
  endfunction

  function void shake(rfdr_flash_lane lane);
    lane.jitter = 1'b1;
    lane.read_gap_permille = 20;
    lane.read_gap_max = 97;
    lane.array_min = 1;
    lane.array_max = 2 * ProgramCycles;
    lane.status_delay_max = 600;
    lane.program_tail_min = 1;
    lane.program_tail_max = 2 * (ProgramCycles - UnitBeats);
    lane.cmd_stall_pct = 30;
    lane.wr_stall_permille = 5;
  endfunction

  virtual task run();
    int unsigned windows[3] = '{0, 512, 4096};
    int unsigned stripes;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    lanes = pick_lanes();
    foreach (env.lanes[i]) shake(env.lanes[i]);
    fw.sq_log2 = 6;
    fw.init();
    start_log(lanes, 256, windows[rng.range(0, 2)]);

    // zero-length and small records between long ones, so that records end in every beat
    stripes = 36;
    while (env.lanes[0].programs < stripes) begin
      int unsigned len;
      case (rng.range(0, 3))
        0: len = rng.range(0, 16);
        1: len = rng.range(17, 300);
        default: len = rng.range(300, 6000);
      endcase
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
      if (rng.percent(8)) fw.fdr_barrier(1'b1, cmd);
      else if (rng.percent(4)) fw.fdr_barrier(1'b0, cmd);
      if (rng.percent(3)) fw.wait_cmd(cmd);
    end
    flush();
    restart();
    scan_check(scan, 1'b1);

    // the corners must have been reached on every active lane
    for (int unsigned i = 0; i < lanes; i++) begin
      rfdr_flash_lane lane;
      lane = env.lanes[i];
      rfdr_log::info($sformatf(
                     "lane %0d: %0d short and %0d long read gaps, %0d pages back to back, %0d cycles of status beside read data, %0d write stalls",
                     i, lane.read_gaps_short, lane.read_gaps_long, lane.read_runs,
                     lane.status_with_data, lane.wr_stalls));
      if (lane.read_gaps_short == 0 || lane.read_gaps_long == 0 || lane.read_runs == 0 ||
          lane.status_with_data == 0 || lane.wr_stalls == 0)
        rfdr_log::error($sformatf("scenario not reached on lane %0d", i));
    end
  endtask
endclass

// replay writes held back hard, so that the scanner stops taking read data
class rfdr_test_scan_backpressure extends rfdr_ref_test;
  bit scanning;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
  endfunction

  // whole stops of the write channels between stretches of heavy stalls
  task choke();
    while (scanning) begin
      int unsigned stop;
      stop = rng.percent(50) ? 100 : 90;
      env.mem.aw_stall_pct = stop;
      env.mem.w_stall_pct = stop;
      env.mem.b_gap_pct = stop == 100 ? 100 : 60;
      for (int unsigned i = rng.range(1000, 12000); i > 0 && scanning; i--) @(posedge env.sys.clk_i);
      env.mem.aw_stall_pct = 70;
      env.mem.w_stall_pct = 70;
      env.mem.b_gap_pct = 30;
      for (int unsigned i = rng.range(200, 3000); i > 0 && scanning; i--) @(posedge env.sys.clk_i);
    end
    env.mem.set_backpressure(0);
  endtask

  virtual task run();
    longint unsigned bytes;
    longint unsigned target;
    longint unsigned since_barrier;
    longint unsigned stalls_before[MaxLanes];
    rfdr_cmd cmd;
    rfdr_cmd scan;
    lanes = pick_lanes();
    fw.sq_log2 = 7;
    fw.cq_log2 = 7;
    fw.init();
    start_log(lanes, 512);

    // many short records, which cost the replay the most per log byte
    target = lanes == 1 ? 320 * 1024 : 900 * 1024;
    bytes = 0;
    since_barrier = 0;
    while (bytes < target) begin
      int unsigned len;
      len = rng.percent(40) ? rng.range(0, 40) : rng.range(41, 4096);
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
      bytes += len + RecOverhead;
      since_barrier += len + RecOverhead;
      if (since_barrier >= 64 * 1024) begin
        fw.fdr_barrier(1'b1, cmd);
        since_barrier = 0;
      end
    end
    flush();
    restart();

    foreach (env.lanes[i]) stalls_before[i] = env.lanes[i].read_stalls;
    env.mem.write_latency = 400;
    scanning = 1'b1;
    fork
      begin
        scan_check(scan, 1'b1);
        scanning = 1'b0;
      end
      choke();
    join

    for (int unsigned i = 0; i < lanes; i++) begin
      longint unsigned stalls;
      stalls = env.lanes[i].read_stalls - stalls_before[i];
      rfdr_log::info($sformatf("lane %0d: read data held for %0d cycles", i, stalls));
      if (stalls < UnitBeats)
        rfdr_log::error($sformatf("scenario not reached: lane %0d read data held for only %0d cycles",
                                  i, stalls));
    end
  endtask
endclass

// generations at changing lane counts, with bursts whose stripes end at every offset of a
// staging line and of a lane group
class rfdr_test_lane_change_lines extends rfdr_ref_test;
  bit queued;
  rfdr_cmd durables[$];

  function new(rfdr_env env);
    super.new(env);
    queued = $test$plusargs("queued");
    max_cycles = 4_000_000;
  endfunction

  function int unsigned period(int unsigned lanes);
    return lanes == 3 ? 96 : 32;
  endfunction

  // records of the given total stream bytes, the commit and end-of-burst records included
  task records(int unsigned total, int unsigned count);
    int unsigned payload;
    rfdr_cmd cmd;
    payload = total - 2 * RecOverhead - count * RecOverhead;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned len;
      len = (i == count - 1) ? payload : rng.range(0, payload);
      payload -= len;
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
    end
  endtask

  task barrier();
    rfdr_cmd cmd;
    fw.fdr_barrier(1'b1, cmd);
    durables.push_back(cmd);
    if (!queued) fw.wait_cmd(cmd);
  endtask

  // a burst that ends its stripe at the residue, sometimes behind one that spans stripes
  task burst(int unsigned lanes, int unsigned residue);
    int unsigned capacity;
    int unsigned count;
    int unsigned total;
    int unsigned base;
    capacity = lanes * UnitBodyBytes;
    if (rng.percent(15)) begin
      count = rng.range(1, 3);
      records(rng.range(capacity + 1, 5 * capacity / 2), count);
      barrier();
    end
    count = rng.range(1, 3);
    base = rng.range(0, capacity - 32 - period(lanes));
    total = base - base % period(lanes) + residue;
    while (total < 2 * RecOverhead + count * RecOverhead) total += period(lanes);
    records(total, count);
    barrier();
  endtask

  // with a window of zero bytes the commit follows each durable barrier's cover at once
  function void check_commit_order(rfdr_ref_scan_result walked);
    int at[lsn_t];
    int unsigned late;
    late = 0;
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    foreach (durables[d]) begin
      int i;
      if (!durables[d].has_cover || !at.exists(durables[d].cover_lsn)) continue;
      for (i = at[durables[d].cover_lsn] + 1; i < walked.parsed.size(); i++) begin
        if (walked.parsed[i].rtype == RecCommit) break;
        if (walked.parsed[i].host()) begin
          if (late < 8)
            rfdr_log::error($sformatf("%s: host LSN 0x%08x is placed between its cover 0x%08x and its commit, with a window of 0 bytes",
                                      durables[d].describe(), walked.parsed[i].lsn, durables[d].cover_lsn));
          late++;
          break;
        end
      end
    end
    rfdr_log::info($sformatf("%0d of %0d durable barriers have a host record between cover and commit",
                             late, durables.size()));
  endfunction

  virtual task run();
    int unsigned order[$];
    bit seen[int unsigned][int unsigned];
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    epoch_t first_epoch;
    int unsigned last;
    order = '{1, 2, 3, 4};
    order.shuffle();
    last = rng.range(1, 3);
    order.push_back(last >= order[3] ? last + 1 : last);
    fw.sq_log2 = 6;
    fw.init();
    first_epoch = epoch_t'(rng.range(0, 100));
    foreach (order[g]) begin
      int unsigned residues[$];
      lanes = order[g];
      rfdr_log::info($sformatf("generation %0d at %0d lanes", g, lanes));
      start_log(lanes, 256, 0, first_epoch + g);
      for (int unsigned r = 0; r < period(lanes); r++) residues.push_back(r);
      residues.shuffle();
      foreach (residues[i]) burst(lanes, residues[i]);
      fw.wait_cmd(durables[$]);
      fw.wait_quiesced();
      env.check_lanes_quiet();
    end
    restart();
    scan_check(scan, 1'b1);

    // the stripes on the media must end at every residue of every lane count
    walked = model.walk(0, 0, first_epoch, 1'b0);
    check_commit_order(walked);
    foreach (walked.stripes[i])
      if (walked.stripes[i].head.eob)
        seen[walked.stripes[i].lanes][walked.stripes[i].head.valid_bytes % period(walked.stripes[i].lanes)] = 1'b1;
    for (int unsigned lanes = 1; lanes <= TbCfg.Lanes; lanes++) begin
      int unsigned hit;
      hit = seen.exists(lanes) ? seen[lanes].num() : 0;
      rfdr_log::info($sformatf("%0d lanes: stripes closed at %0d of %0d residues", lanes, hit,
                               period(lanes)));
      if (hit != period(lanes) && !queued)
        rfdr_log::error($sformatf("scenario not reached: %0d lanes, stripes end at %0d of %0d residues",
                                  lanes, hit, period(lanes)));
    end
  endtask
endclass

// durable barriers behind records that leave 0 to 32 bytes of their stripe, on an idle log and
// under the throughput load
class rfdr_test_barrier_room extends rfdr_ref_test;
  bit loaded;
  int unsigned rounds;
  int unsigned rooms[$];
  rfdr_cmd measured[$];
  int unsigned intended[$];
  int unsigned behind[$];
  longint unsigned limit;

  function new(rfdr_env env);
    string set;
    super.new(env);
    loaded = $test$plusargs("loaded");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("rooms=%s", set)) set = "all";
    case (set)
      "near": rooms = '{0, 1, 12};
      "far": rooms = '{13, 16, 32};
      default: rooms = '{0, 1, 12, 13, 16, 32};
    endcase
    limit = loaded ? 2 * rfdr_perf::ProgramTime : rfdr_perf::ProgramTime + 96;
    max_cycles = loaded ? 600_000 + longint'(rounds * rooms.size()) * 250_000 : 1_500_000;
    if (loaded) erase_cycles = 96_000;
  endfunction

  // length of the record that ends room bytes before the end of its stripe
  function int unsigned fit(int unsigned capacity, int unsigned position, int unsigned room);
    return (2 * capacity - room - position - RecOverhead) % capacity;
  endfunction

  // a load record that would end in the last 12 bytes of a stripe is drawn again, because the
  // block may close the stripe ahead of it and the aim would be lost
  function int unsigned draw(int unsigned capacity, int unsigned position, int unsigned low,
                             int unsigned high);
    int unsigned len;
    int unsigned end_at;
    for (int tries = 0; tries < 50; tries++) begin
      len = rng.range(low, high);
      end_at = (position + len + RecOverhead) % capacity;
      if (end_at != 0 && end_at <= capacity - RecOverhead) break;
    end
    return len;
  endfunction

  // a short pause after each barrier of the load, so that its commit is placed before the next
  // record and the next record starts a stripe
  task barrier_in_load(output rfdr_cmd cmd);
    fw.fdr_barrier(1'b1, cmd);
    env.idle(400);
  endtask

  task idle_case(int unsigned capacity, int unsigned room, bit lead);
    rfdr_cmd cmd;
    rfdr_cmd barrier;
    int unsigned position;
    position = 0;
    if (lead) begin
      for (int unsigned i = rng.range(1, 3); i > 0; i--) begin
        int unsigned len;
        len = rng.range(0, capacity / 4);
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
        position += len + RecOverhead;
      end
    end
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), fit(capacity, position, room), cmd);
    fw.fdr_barrier(1'b1, barrier);
    measured.push_back(barrier);
    intended.push_back(room);
    behind.push_back(position);
    fw.wait_cmd(barrier);
    fw.wait_quiesced();
    env.idle(100);
  endtask

  // the throughput load, with the record before each barrier fitted to the room
  task loaded_run(int unsigned capacity);
    longint unsigned since_barrier;
    longint unsigned window_start;
    int unsigned position;
    int unsigned placed;
    rfdr_cmd cmd;
    env.mem.set_backpressure(10);
    window_start  = 0;
    since_barrier = 0;
    position = 0;
    placed = 0;
    while (placed < rounds * rooms.size()) begin
      int unsigned len;
      if (window_start == 0 && env.lanes[0].programs >= 2) window_start = rfdr_log::now() + 20_000;
      len = draw(capacity, position, 256, 4096);
      if (since_barrier + len >= 256 * 1024 && window_start != 0 && rfdr_log::now() >= window_start) begin
        int unsigned room;
        int unsigned need;
        room = rooms[placed % rooms.size()];
        need = fit(capacity, position, room);
        // walk the position until the fitting record is within the load's sizes
        while (need < 256 || need > 4096) begin
          int unsigned high;
          high = need > 4096 ? need - 256 - RecOverhead : need + capacity - 256 - RecOverhead;
          len = draw(capacity, position, 256, high < 4096 ? high : 4096);
          fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
          position = (position + len + RecOverhead) % capacity;
          need = fit(capacity, position, room);
        end
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), need, cmd);
        barrier_in_load(cmd);
        measured.push_back(cmd);
        intended.push_back(room);
        behind.push_back(position);
        placed++;
        since_barrier = 0;
        position = 0;
        continue;
      end
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), len, cmd);
      since_barrier += len;
      position = (position + len + RecOverhead) % capacity;
      if (since_barrier >= 256 * 1024) begin
        barrier_in_load(cmd);
        since_barrier = 0;
        position = 0;
      end
    end
    fw.wait_all();
    void'(rfdr_perf::throughput(sb, window_start, rfdr_log::now(), lanes, 1'b0));
    rfdr_perf::barrier_latency(sb, window_start, 1'b1, lanes, 1'b1);
  endtask

  // every room must be reached by a cover that ends where it was aimed; a cover can also start a
  // stripe of its own where the block closed the stripe ahead of it, and under load an earlier
  // close can move a cover off its aim
  function void check_rooms(int unsigned capacity);
    rfdr_ref_scan_result walked;
    int at[lsn_t];
    int unsigned closed_ahead;
    int unsigned aimed;
    int unsigned missed;
    bit reached[int unsigned];
    closed_ahead = 0;
    aimed = 0;
    missed = 0;
    walked = model.walk(0, 0, 0, 1'b0);
    foreach (walked.parsed[i]) if (walked.parsed[i].host()) at[walked.parsed[i].lsn] = i;
    foreach (measured[i]) begin
      rfdr_ref_record record;
      int unsigned end_at;
      if (!measured[i].has_cover || !at.exists(measured[i].cover_lsn)) begin
        rfdr_log::error($sformatf("scenario not reached: the cover of %s is not on the media",
                                  measured[i].describe()));
        continue;
      end
      record = walked.parsed[at[measured[i].cover_lsn]];
      end_at = record.offset + record.len + RecOverhead;
      while (end_at > capacity) end_at -= capacity;
      if (capacity - end_at != intended[i] && record.offset == 0 && behind[i] != 0) begin
        rfdr_log::info($sformatf("the stripe was closed ahead of the cover of %s, %0d bytes after its start",
                                 measured[i].describe(), behind[i]));
        closed_ahead++;
      end else if (capacity - end_at == intended[i]) begin
        aimed++;
        reached[intended[i]] = 1'b1;
      end else begin
        rfdr_log::info($sformatf("the cover of %s ends %0d bytes before its stripe end, aimed at %0d",
                                 measured[i].describe(), capacity - end_at, intended[i]));
        missed++;
      end
    end
    rfdr_log::info($sformatf("%0d of %0d covers end where aimed, %0d behind a stripe closed ahead of them, %0d elsewhere",
                             aimed, measured.size(), closed_ahead, missed));
    if (!loaded && missed > 0)
      rfdr_log::error($sformatf("scenario not reached: %0d idle covers end off their aim", missed));
    foreach (rooms[i])
      if (!reached.exists(rooms[i]) && !(rooms[i] < RecOverhead && closed_ahead > 0))
        rfdr_log::error($sformatf("scenario not reached: no cover ends %0d bytes before its stripe end",
                                  rooms[i]));
  endfunction

  virtual task run();
    int unsigned capacity;
    longint unsigned worst[int unsigned];
    int unsigned over;
    rfdr_cmd scan;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    if (loaded) begin
      fw.sq_log2 = 7;
      fw.cq_log2 = 7;
    end
    fw.init();
    start_log(lanes, loaded && lanes > 1 ? 512 : 256);
    fw.wait_quiesced();
    if (loaded) begin
      loaded_run(capacity);
    end else begin
      for (int unsigned round = 0; round < rounds; round++)
        foreach (rooms[i]) idle_case(capacity, rooms[i], round % 2 == 1);
    end
    flush();

    // per barrier, against the limit of its load
    over = 0;
    foreach (measured[i]) begin
      longint unsigned latency;
      if (!measured[i].done || measured[i].cq_cycle == 0 || measured[i].cover_cmd == null ||
          measured[i].cover_cmd.cq_cycle == 0) begin
        rfdr_log::error($sformatf("%s has no measured latency", measured[i].describe()));
        continue;
      end
      latency = measured[i].cq_cycle - measured[i].cover_cmd.cq_cycle;
      rfdr_log::info($sformatf("perf: %s barrier %0d bytes before the stripe end at %0d lanes: %0d cycles (target <= %0d)",
                               loaded ? "loaded" : "idle", intended[i], lanes, latency, limit));
      if (!worst.exists(intended[i]) || latency > worst[intended[i]]) worst[intended[i]] = latency;
      if (latency > limit) over++;
    end
    foreach (worst[room])
      rfdr_log::info($sformatf("perf: %0d bytes before the stripe end, worst %0d cycles", room, worst[room]));
    if (over > 0)
      rfdr_log::error($sformatf("perf: %0d of %0d barriers over the %0d-cycle target", over,
                                measured.size(), limit), "perf:barrier_latency");
    check_rooms(capacity);

    // the loaded log is checked on the media at the end of the test, without a scan
    if (loaded) return;
    restart();
    scan_check(scan, 1'b1);
  endtask
endclass

function automatic rfdr_test rfdr_make_pipeline_test(string name, rfdr_env env);
  case (name)
    "flash_timing": begin
      rfdr_test_flash_timing test = new(env);
      return test;
    end
    "scan_backpressure": begin
      rfdr_test_scan_backpressure test = new(env);
      return test;
    end
    "lane_change_lines": begin
      rfdr_test_lane_change_lines test = new(env);
      return test;
    end
    "barrier_room": begin
      rfdr_test_barrier_room test = new(env);
      return test;
    end
    default: return rfdr_make_series_test(name, env);
  endcase
endfunction
