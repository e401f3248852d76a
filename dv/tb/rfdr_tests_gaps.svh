// a gap after the last host record of a generation, closed by the next generation's start: a lost
// unit of a stripe that holds only a commit, or a bad commit or end-of-burst record
class rfdr_test_gap_closed extends rfdr_fault_test;
  bit dropped;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
    dropped = $test$plusargs("dropped");
  endfunction

  task appends(int unsigned count);
    rfdr_cmd cmd;
    for (int unsigned i = 0; i < count; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 3000), cmd);
      if (rng.percent(10)) fw.fdr_barrier(rng.percent(50), cmd);
    end
  endtask

  // two flips in one header word, or one in the stored crc
  task corrupt_record(rfdr_ref_scan_result walked, rfdr_ref_record target);
    int unsigned bits[$];
    int unsigned first;
    string field;
    if ($test$plusargs("header") || (!$test$plusargs("crc") && rng.percent(50))) begin
      field = "header";
      first = 0;
      bits.push_back(rng.range(0, 63));
      bits.push_back((bits[0] + rng.range(1, 63)) % 64);
    end else begin
      field = "crc";
      first = HeaderBytes + target.len;
      bits.push_back(rng.range(0, 31));
    end
    foreach (bits[i]) begin
      int unsigned lane;
      int unsigned block;
      int unsigned page;
      int unsigned unit_byte;
      if (!model.locate(walked, target.stripe_index, target.offset + first + bits[i] / 8, lane,
                        block, page, unit_byte)) begin
        rfdr_log::error("record byte not found on the media");
        return;
      end
      rfdr_log::info($sformatf("flip %s bit %0d of the type %0x record with LSN field 0x%08x: lane %0d block %0d page %0d byte %0d",
                               field, bits[i], target.rtype, target.lsn, lane, block, page,
                               unit_byte));
      add_read_flip(lane, block, page, unit_byte * 8 + bits[i] % 8);
    end
    if (first == 0) rfdr_coverage::get().injected(rfdr_coverage::FaultHeaderDouble);
  endtask

  // a failed page read, or two flips in one trailer word
  task lose_unit(rfdr_ref_stripe_view stripe);
    int unsigned lane;
    int unsigned k;
    lane = rng.range(0, stripe.lanes - 1);
    k = env.lanes[lane].key(stripe.units[lane].block, stripe.page);
    if (rng.percent(50)) begin
      env.lanes[lane].read_fails_at[k] = 1'b1;
      rfdr_log::info($sformatf("read of %s fails on lane %0d", stripe.where(), lane));
    end else begin
      int unsigned word;
      int unsigned first;
      int unsigned second;
      word = rng.range(0, 3);
      first = rng.range(0, 63);
      second = (first + rng.range(1, 63)) % 64;
      add_read_flip(lane, stripe.units[lane].block, stripe.page, (UnitBodyBytes + 8 * word) * 8 + first);
      add_read_flip(lane, stripe.units[lane].block, stripe.page, (UnitBodyBytes + 8 * word) * 8 + second);
      rfdr_log::info($sformatf("flip bits %0d and %0d of trailer word %0d of %s lane %0d", first,
                               second, word, stripe.where(), lane));
      rfdr_coverage::get().injected(rfdr_coverage::FaultTrailer);
    end
  endtask

  virtual task run();
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    rfdr_ref_scan_result predicted;
    int last_host;
    int last_stripe;
    int first_commit;
    int candidates[$];
    bit reached;
    lanes = pick_lanes();
    rfdr_log::info($sformatf("gap after the last host record at %0d lanes", lanes));
    env.mem.set_backpressure(10);
    fw.init();
    start_log(lanes);

    // durable barriers with no append between them, so that the later ones hold a commit alone
    appends(rng.range(20, 40));
    flush();
    flush();
    if (dropped) flush();

    // the next generation names the last LSN of this one
    start_log(lanes);
    appends(rng.range(10, 20));
    flush();
    restart();

    walked = model.walk(0, 0, 0, 1'b0);
    last_host = -1;
    last_stripe = -1;
    foreach (walked.parsed[i])
      if (walked.parsed[i].generation == 0 && walked.parsed[i].host()) last_host = i;
    foreach (walked.stripes[i]) if (walked.stripes[i].generation == 0) last_stripe = i;
    if (last_host < 0 || last_stripe < 2 || walked.generation_starts.size() < 2) begin
      rfdr_log::error($sformatf("no two generations to work on: %s", walked.summary()));
      return;
    end

    if (dropped) begin
      // the stripe before the generation's last one, after the last host record
      if (walked.parsed[last_host].end_stripe >= last_stripe - 1) begin
        rfdr_log::error($sformatf("scenario not reached: the last host record ends in stripe %0d of %0d",
                                  walked.parsed[last_host].end_stripe, last_stripe));
        return;
      end
      lose_unit(walked.stripes[last_stripe-1]);
    end else begin
      // a commit or end-of-burst record behind the first commit after the last host record, so
      // that the durable tail still reaches that record
      first_commit = -1;
      for (int i = last_host + 1; i < walked.parsed.size(); i++) begin
        if (walked.parsed[i].generation != 0) break;
        if (first_commit >= 0 && walked.parsed[i].rtype inside {RecCommit, RecEob})
          candidates.push_back(i);
        if (first_commit < 0 && walked.parsed[i].rtype == RecCommit) first_commit = i;
      end
      if (candidates.size() == 0) begin
        rfdr_log::error($sformatf("scenario not reached: no commit or end-of-burst record to corrupt: %s",
                                  walked.summary()));
        return;
      end
      corrupt_record(walked, walked.parsed[candidates[rng.range(0, candidates.size() - 1)]]);
    end

    // nothing is missing, so the scan must recover every record of both generations
    scan_check(scan, 1'b1);
    predicted = model.last_prediction;
    if (predicted == null) return;
    reached = 1'b0;
    foreach (predicted.entries[i])
      if (predicted.entries[i].closed &&
          predicted.entries[i].cause == (dropped ? CauseDroppedUnit : CauseCorruptRecord))
        reached = 1'b1;
    if (!reached)
      rfdr_log::error({"scenario not reached: no closed ", dropped ? "dropped-unit" : "corrupted-record",
                       " entry: ", predicted.summary()});
  endtask
endclass

function automatic rfdr_test rfdr_make_gap_test(string name, rfdr_env env);
  case (name)
    "gap_closed": begin
      rfdr_test_gap_closed test = new(env);
      return test;
    end
    default: return rfdr_make_pipeline_test(name, env);
  endcase
endfunction
