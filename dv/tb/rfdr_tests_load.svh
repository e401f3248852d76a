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
    default: return rfdr_make_gap_test(name, env);
  endcase
endfunction
