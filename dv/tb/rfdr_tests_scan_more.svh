// faults placed by their records, for the scans below
class rfdr_scan_fault_test extends rfdr_fault_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  function void clear_faults();
    foreach (env.lanes[l]) begin
      env.lanes[l].read_flips.delete();
      env.lanes[l].read_fails_at.delete();
    end
  endfunction

  // one bit of a host record header whose byte lies in the lane's unit of the stripe
  task flip_host_header(rfdr_ref_scan_result walked, int unsigned stripe, int unsigned lane,
                        output bit done);
    int unsigned choices[$];
    int unsigned pick;
    int unsigned header_byte;
    int unsigned found_lane;
    int unsigned block;
    int unsigned page;
    int unsigned unit_byte;
    rfdr_ref_record target;
    done = 1'b0;
    foreach (walked.parsed[i]) begin
      rfdr_ref_record r;
      r = walked.parsed[i];
      if (!r.host() || r.stripe_index != stripe) continue;
      for (int unsigned b = 0; b < HeaderBytes; b++)
        if (r.offset + b < walked.stripes[stripe].data.size() &&
            (r.offset + b) % walked.stripes[stripe].lanes == lane)
          choices.push_back(i * HeaderBytes + b);
    end
    if (choices.size() == 0) return;
    pick = choices[rng.range(0, choices.size() - 1)];
    target = walked.parsed[pick/HeaderBytes];
    header_byte = pick % HeaderBytes;
    if (!model.locate(walked, stripe, target.offset + header_byte, found_lane, block, page,
                      unit_byte) || found_lane != lane) begin
      rfdr_log::error($sformatf("header byte of LSN 0x%08x not found in lane %0d of %s",
                                target.lsn, lane, walked.stripes[stripe].where()));
      return;
    end
    pick = rng.range(0, 7);
    rfdr_log::info($sformatf("flip header byte %0d bit %0d of LSN 0x%08x: lane %0d block %0d page %0d byte %0d",
                             header_byte, pick, target.lsn, lane, block, page, unit_byte));
    add_read_flip(lane, block, page, unit_byte * 8 + pick);
    rfdr_coverage::get().injected(rfdr_coverage::FaultHeaderSingle);
    done = 1'b1;
  endtask

  // two bits of the header, or one bit of the payload (of the stored crc where there is none)
  task corrupt_record(rfdr_ref_scan_result walked, rfdr_ref_record target, bit header);
    int unsigned bits[$];
    string field;
    if (header) begin
      field = "header";
      bits.push_back(rng.range(0, 63));
      bits.push_back((bits[0] + rng.range(1, 63)) % 64);
    end else if (target.len > 0) begin
      field = "payload";
      bits.push_back(HeaderBytes * 8 + rng.range(0, target.len * 8 - 1));
    end else begin
      field = "crc";
      bits.push_back((HeaderBytes + CrcBytes) * 8 - 32 + rng.range(0, 31));
    end
    foreach (bits[i]) begin
      int unsigned lane;
      int unsigned block;
      int unsigned page;
      int unsigned unit_byte;
      if (!model.locate(walked, target.stripe_index, target.offset + bits[i] / 8, lane, block,
                        page, unit_byte)) begin
        rfdr_log::error("record byte not found on the media");
        return;
      end
      rfdr_log::info($sformatf("flip %s bit %0d of %s: lane %0d block %0d page %0d byte %0d",
                               field, bits[i], target.describe(), lane, block, page, unit_byte));
      add_read_flip(lane, block, page, unit_byte * 8 + bits[i] % 8);
    end
    if (header) rfdr_coverage::get().injected(rfdr_coverage::FaultHeaderDouble);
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
      add_read_flip(lane, stripe.units[lane].block, stripe.page,
                    (UnitBodyBytes + 8 * word) * 8 + first);
      add_read_flip(lane, stripe.units[lane].block, stripe.page,
                    (UnitBodyBytes + 8 * word) * 8 + second);
      rfdr_log::info($sformatf("flip bits %0d and %0d of trailer word %0d of %s lane %0d", first,
                               second, word, stripe.where(), lane));
      rfdr_coverage::get().injected(rfdr_coverage::FaultTrailer);
    end
  endtask

  // array times from a quarter to twice a program time, long gaps inside pages and late statuses
  function void slow_reads();
    foreach (env.lanes[l]) begin
      env.lanes[l].jitter = 1'b1;
      env.lanes[l].array_min = ProgramCycles / 4;
      env.lanes[l].array_max = 2 * ProgramCycles;
      env.lanes[l].read_gap_permille = 8;
      env.lanes[l].read_gap_max = 300;
      env.lanes[l].status_delay_max = 500;
      env.lanes[l].program_tail_min = ProgramCycles - UnitBeats;
      env.lanes[l].program_tail_max = ProgramCycles - UnitBeats;
      env.lanes[l].cmd_stall_pct = 20;
      env.lanes[l].wr_stall_permille = 0;
    end
  endfunction

  function void gap_entry(rfdr_cmd scan, int unsigned index, output logic [31:0] entry[4]);
    for (int w = 0; w < 4; w++)
      entry[w] = env.mem.read32(scan.desc.w3 + ResultBytes + GapEntryBytes * index + 4 * w);
  endfunction
endclass

// Unsaved program-fail remaps on two lanes of block 0 at different pages, each moving its lane's
// later pages to that lane's first spare. Correctable header flips go into the page after each
// remap, into each remap's first page, or one of each, and every scan must recover every record.
// With +slow the lanes read slowly and unevenly and the replay writes are held back.
class rfdr_test_scan_two_lane_spares extends rfdr_scan_fault_test;
  localparam int unsigned Pairs = 14;

  int unsigned fail_lane[2];
  int unsigned fail_page[2];
  int unsigned appended;
  bit slow;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_500_000;
    slow = $test$plusargs("slow");
  endfunction

  function int unsigned holder(int unsigned lane, int unsigned page);
    foreach (fail_lane[i]) if (fail_lane[i] == lane && page >= fail_page[i]) return first_spare;
    return 0;
  endfunction

  task check_table();
    int unsigned found;
    save_bbt();
    found = 0;
    foreach (saved[i]) begin
      bit expected;
      expected = 1'b0;
      foreach (fail_lane[f])
        if (saved[i].lane == fail_lane[f] && saved[i].entry == 0 && saved[i].logical[15:0] == 0 &&
            saved[i].logical[23:16] == fail_page[f] && saved[i].spare == first_spare)
          expected = 1'b1;
      if (expected) found++;
      else
        rfdr_log::error($sformatf("bbt lane %0d entry %0d: block %0d page %0d spare %0d, not an expected entry",
                                  saved[i].lane, saved[i].entry, saved[i].logical[15:0],
                                  saved[i].logical[23:16], saved[i].spare));
    end
    if (found != 2) rfdr_log::error($sformatf("%0d of 2 expected bbt entries", found));
  endtask

  task scan_once(string what, output bit clean);
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    logic [31:0] word5;
    logic [31:0] word6;
    clean = 1'b0;
    restart();
    env.mem.set_backpressure(slow ? rng.range(20, 60) : rng.range(0, 40));
    scan_check(scan, 1'b1);
    if (!scan.done) return;
    predicted = model.last_prediction;
    if (predicted == null || predicted.records != appended || predicted.gap_count != 0)
      rfdr_log::error($sformatf("scenario not reached with %s: %s", what,
                                predicted == null ? "no prediction" : predicted.summary()));
    word5 = env.mem.read32(scan.desc.w3 + 20);
    word6 = env.mem.read32(scan.desc.w3 + 24);
    rfdr_log::info($sformatf("%s: %0d of %0d records, %0d gaps, end %0d/%0d (expected %0d records, no gap)",
                             what, env.mem.read32(scan.desc.w3 + 12), appended, word5[15:0],
                             word6[15:0], word6[23:16], appended));
    clean = env.mem.read32(scan.desc.w3 + 12) == appended && word5[15:0] == 0;
    if (!clean) rfdr_show_gaps(env.mem, scan, what);
  endtask

  virtual task run();
    rfdr_cmd cmd;
    rfdr_ref_scan_result walked;
    int unsigned last;
    int unsigned scans;
    int unsigned clean_scans;
    bit clean;
    string names[4] = '{"no flip", "flips on the pages after the remaps",
                        "flips on the first remapped pages", "a flip on each kind of page"};
    lanes = pick_lanes();
    if (lanes < 2) begin
      rfdr_log::error("two lanes at least are needed");
      return;
    end
    fail_lane[0] = rng.range(0, lanes - 1);
    fail_lane[1] = (fail_lane[0] + rng.range(1, lanes - 1)) % lanes;
    fail_page[0] = rng.range(1, 4);
    if (rng.percent(35)) begin
      fail_page[1] = fail_page[0] + 1;
    end else begin
      fail_page[1] = rng.range(1, 5);
      if (fail_page[1] == fail_page[0]) fail_page[1] = fail_page[0] + 2;
    end
    foreach (fail_lane[i])
      env.lanes[fail_lane[i]].program_fails_at[env.lanes[fail_lane[i]].key(0, fail_page[i])] = 1'b1;
    rfdr_log::info($sformatf("%0d lanes: program fails at page 0/%0d of lane %0d and 0/%0d of lane %0d",
                             lanes, fail_page[0], fail_lane[0], fail_page[1], fail_lane[1]));
    fw.init();
    start_log(lanes);

    appended = 0;
    for (int unsigned i = 0; i < Pairs; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
      appended += 2;
      fw.fdr_barrier(1'b1, cmd);
      fw.wait_cmd(cmd);
    end
    flush();
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    check_table();

    // no table is loaded from here on, so every scan finds both remaps by probing
    if (slow) begin
      slow_reads();
      env.mem.write_latency = 300;
    end
    restart();
    walked = model.walk(0, 0, 0, 1'b0);
    last = walked.stripes.size() - 1;
    if (walked.recovered.size() != appended || walked.stripes.size() < 9 ||
        walked.stripes[last].block != 0 || walked.stripes[last].page != last) begin
      rfdr_log::error($sformatf("scenario not reached: no clean log of %0d records in block 0: %s",
                                appended, walked.summary()));
      return;
    end
    for (int unsigned page = 0; page <= last; page++) begin
      foreach (fail_lane[i]) begin
        int unsigned lane;
        lane = fail_lane[i];
        if (walked.stripes[page].units[lane].block != holder(lane, page)) begin
          rfdr_log::error($sformatf("scenario not reached: lane %0d page %0d read from block %0d, not %0d",
                                    lane, page, walked.stripes[page].units[lane].block,
                                    holder(lane, page)));
          return;
        end
      end
    end
    foreach (fail_lane[i]) begin
      int unsigned k;
      k = env.lanes[fail_lane[i]].key(0, fail_page[i]);
      if (!env.lanes[fail_lane[i]].store.exists(k) || env.lanes[fail_lane[i]].programmed_at.exists(k))
        rfdr_log::error($sformatf("scenario not reached: lane %0d page 0/%0d is not junk",
                                  fail_lane[i], fail_page[i]));
    end

    scans = 0;
    clean_scans = 0;
    foreach (names[round]) begin
      bit reached;
      if (slow && round == 0) continue;
      clear_faults();
      reached = 1'b1;
      foreach (fail_lane[i]) begin
        bit on_first;
        bit done;
        int unsigned page;
        case (round)
          0: on_first = 1'b0;
          1: on_first = 1'b0;
          2: on_first = 1'b1;
          default: on_first = (i == 0);
        endcase
        if (round == 0) continue;
        page = on_first ? fail_page[i] : fail_page[i] + 1;
        flip_host_header(walked, page, fail_lane[i], done);
        if (!done) begin
          rfdr_log::error($sformatf("scenario not reached: no host header byte in lane %0d of page %0d",
                                    fail_lane[i], page));
          reached = 1'b0;
        end
      end
      if (!reached) continue;
      scan_once(names[round], clean);
      scans++;
      clean_scans += clean;
    end
    clear_faults();
    if (clean_scans != scans)
      rfdr_log::error($sformatf("%0d of %0d scans do not recover all %0d records with no gap",
                                scans - clean_scans, scans, appended), "scan:two_lane_spares");
  endtask
endclass

// An erase fail of block 1 on a lane other than 0, and with +both on lane 0 too, leaves junk on
// every page of the block and moves it whole to the lane's first spare. The log runs into the
// spare and is cut e pages into it by erasing the pages from e on. One cut is scanned from a page
// inside the block and the others from 1 to 8 pages before it, with no table, on lanes whose array
// times and read gaps vary widely and with the replay writes held back, so that the stripe reads
// go out well ahead of the pages being judged. Every e must give a clean end at 1/e.
class rfdr_test_scan_spare_end_slow extends rfdr_scan_fault_test;
  localparam int unsigned Failed = 1;

  int unsigned failed_lanes[$];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
  endfunction

  function bit failed_on(int unsigned lane);
    foreach (failed_lanes[i]) if (failed_lanes[i] == lane) return 1'b1;
    return 1'b0;
  endfunction

  function void erase_from(int unsigned e);
    for (int unsigned l = 0; l < lanes; l++) begin
      int unsigned block;
      block = failed_on(l) ? first_spare : Failed;
      for (int unsigned q = e; q < RfdrDefaultCfg.PagesPerBlock; q++)
        env.lanes[l].store.delete(env.lanes[l].key(block, q));
    end
  endfunction

  virtual task run();
    int unsigned ends[$];
    int unsigned target;
    int unsigned clean_ends;
    int unsigned in_block;
    string which;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    lanes = pick_lanes();

    if (lanes == 1 || $test$plusargs("both")) failed_lanes.push_back(0);
    if (lanes > 1) failed_lanes.push_back(rng.range(1, lanes - 1));
    which = "";
    foreach (failed_lanes[i]) begin
      env.lanes[failed_lanes[i]].erase_fails_at[Failed] = 1'b1;
      which = {which, $sformatf(" %0d", failed_lanes[i])};
    end
    rfdr_log::info($sformatf("erase fail at block %0d on lanes%s of %0d", Failed, which, lanes));

    // scanned from the longest log down
    ends.push_back(rng.range(6, 10));
    ends.push_back(rng.range(3, 5));
    ends.push_back(2);
    ends.push_back(1);
    in_block = rng.range(0, ends.size() - 1);

    fw.init();
    start_log(lanes);
    target = Failed * RfdrDefaultCfg.PagesPerBlock + ends[0] + 2;
    for (int unsigned i = 1; env.lanes[0].programs < target; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(500, 4000 * lanes), cmd);
      if (rng.percent(5)) fw.fdr_barrier(1'b1, cmd);
      // a short backlog, so that the log stops soon after the target
      if (i % 4 == 0) fw.wait_cmd(cmd);
    end
    flush();
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    foreach (failed_lanes[i]) begin
      rfdr_flash_lane lane;
      lane = env.lanes[failed_lanes[i]];
      for (int unsigned q = 0; q < RfdrDefaultCfg.PagesPerBlock; q++) begin
        if (!lane.store.exists(lane.key(Failed, q)) || lane.programmed_at.exists(lane.key(Failed, q)))
          rfdr_log::error($sformatf("scenario not reached: lane %0d page %0d/%0d is not junk",
                                    failed_lanes[i], Failed, q));
        if (q <= ends[0] && !lane.programmed_at.exists(lane.key(first_spare, q)))
          rfdr_log::error($sformatf("scenario not reached: lane %0d spare page %0d/%0d not programmed",
                                    failed_lanes[i], first_spare, q));
      end
    end

    // The log is cut short and scanned from a later position, so the stored image no longer
    // holds every acknowledged record and the scans are held to the prediction alone.
    model.media_unchecked = 1'b1;
    model.forget_generations();
    slow_reads();
    env.mem.write_latency = 300;
    clean_ends = 0;
    foreach (ends[i]) begin
      int unsigned e;
      int unsigned start_block;
      int unsigned start_page;
      int unsigned last;
      bit [31:0] word5;
      bit [31:0] word6;
      rfdr_ref_scan_result walked;
      rfdr_ref_scan_result predicted;
      e = ends[i];
      if (i == in_block) begin
        start_block = Failed;
        start_page = rng.range(0, e - 1);
      end else begin
        start_block = Failed - 1;
        start_page = RfdrDefaultCfg.PagesPerBlock - rng.range(1, 8);
      end
      erase_from(e);
      restart();
      env.mem.set_backpressure(rng.range(20, 60));
      walked = model.walk(start_block, start_page, 0, 1'b0);
      last = walked.stripes.size() - 1;
      if (walked.stripes.size() == 0 || walked.stripes[last].block != Failed ||
          walked.stripes[last].page != e - 1) begin
        rfdr_log::error($sformatf("scenario not reached: the log does not end at %0d/%0d: %s",
                                  Failed, e - 1, walked.summary()));
        continue;
      end
      rfdr_log::info($sformatf("log ends %0d pages into the spare, scan from %0d/%0d", e,
                               start_block, start_page));
      scan_at(scan, 1'b1, start_block, start_page, 0);
      if (!scan.done) return;
      predicted = model.last_prediction;
      if (predicted == null || predicted.gap_count != 0 || predicted.entries.size() != 0 ||
          predicted.end_block != Failed || predicted.end_page != e)
        rfdr_log::error($sformatf("scenario not reached at e = %0d: %s", e,
                                  predicted == null ? "no prediction" : predicted.summary()));
      word5 = env.mem.read32(scan.desc.w3 + 20);
      word6 = env.mem.read32(scan.desc.w3 + 24);
      rfdr_log::info($sformatf("e = %0d from %0d/%0d: %0d records, last 0x%08x, %0d gaps, end %0d/%0d (expected no gap, end %0d/%0d)",
                               e, start_block, start_page, env.mem.read32(scan.desc.w3 + 12),
                               scan.cpl.w2, word5[15:0], word6[15:0], word6[23:16], Failed, e));
      if (word5 == 0 && word6[15:0] == Failed && word6[23:16] == e) clean_ends++;
      else rfdr_show_gaps(env.mem, scan, $sformatf("e = %0d", e));
    end
    for (int unsigned l = 0; l < lanes; l++)
      rfdr_log::info($sformatf("lane %0d: %0d long read gaps, %0d cycles of read data held",
                               l, env.lanes[l].read_gaps_long, env.lanes[l].read_stalls));
    if (clean_ends != ends.size())
      rfdr_log::error($sformatf("%0d of %0d ends do not read as a clean end with no gap",
                                ends.size() - clean_ends, ends.size()), "scan:erased_spare_end");
  endtask
endclass

// The first record that a scan parses is corrupted, so nothing is recovered, and the gap must
// start one past the first LSN field of the first stripe that continued the log. The scans start
// at the generation start behind a record that spans into the next stripe, at the page of an
// unsaved program-fail remap, at a stripe that starts inside a record, at a stripe that holds no
// record header, and at a stripe that holds only a commit and its end-of-burst record. With
// +remap_page=0 the remap moves the generation start itself, on lane 0 unless +remap_lane says.
class rfdr_test_scan_first_record extends rfdr_scan_fault_test;
  int unsigned fail_lane;
  int unsigned fail_page;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_500_000;
  endfunction

  task durable_wait();
    rfdr_cmd cmd;
    fw.fdr_barrier(1'b1, cmd);
    fw.wait_cmd(cmd);
  endtask

  // the first record with its header at the first header offset of a stripe from the one given on
  function int first_parsed(rfdr_ref_scan_result walked, int unsigned from);
    for (int unsigned s = from; s < walked.stripes.size(); s++) begin
      rfdr_ref_stripe_view v;
      v = walked.stripes[s];
      if (v.head.first_hdr == 16'hFFFF || v.head.first_hdr >= v.data.size()) continue;
      foreach (walked.parsed[i])
        if (walked.parsed[i].stripe_index == s && walked.parsed[i].offset == v.head.first_hdr)
          return i;
      return -1;
    end
    return -1;
  endfunction

  virtual task run();
    lsn_t first_lsn;
    int unsigned capacity;
    int unsigned starts[$];
    int unsigned targets[$];
    string labels[$];
    int unsigned failures;
    int unsigned scans;
    int found;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    lanes = pick_lanes();
    capacity = lanes * UnitBodyBytes;
    if (!$value$plusargs("remap_page=%d", fail_page)) fail_page = rng.range(1, 3);
    if (!$value$plusargs("remap_lane=%d", fail_lane))
      fail_lane = fail_page == 0 ? 0 : rng.range(0, lanes - 1);
    env.lanes[fail_lane].program_fails_at[env.lanes[fail_lane].key(0, fail_page)] = 1'b1;
    first_lsn = rng.next();
    rfdr_log::info($sformatf("%0d lanes, first LSN 0x%08x, program fail at 0/%0d of lane %0d",
                             lanes, first_lsn, fail_page, fail_lane));
    fw.init();
    fw.wait_quiesced();
    apb.write(RegNextLsn, first_lsn);
    apb.check(RegNextLsn, first_lsn, 32'hFFFF_FFFF, "NEXT_LSN");
    sb.resume(first_lsn);
    start_log(lanes);

    // a first record that spans into the next stripe
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(capacity + 100, capacity * 3 / 2), cmd);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 400), cmd);
    durable_wait();

    // records that cross stripe ends
    for (int unsigned i = 0; i < 6; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(200, capacity / 2), cmd);
    durable_wait();

    // a record that fills its stripe, so that its commit starts the next one
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), capacity - RecOverhead, cmd);
    durable_wait();

    // a stripe inside one record, which holds no header
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(capacity * 2 + 200, capacity * 5 / 2), cmd);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 600), cmd);
    fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 600), cmd);
    durable_wait();
    for (int unsigned i = 0; i < 3; i++)
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 1000), cmd);
    flush();
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    restart();

    walked = model.walk(0, 0, 0, 1'b0);
    if (walked.stripes.size() < 8 || walked.stripes.size() > RfdrDefaultCfg.PagesPerBlock ||
        !walked.stripes[0].head.gen_start || walked.stripes[0].head.prev_last_lsn != first_lsn - 1 ||
        walked.stripes[fail_page].units[fail_lane].block != first_spare) begin
      rfdr_log::error($sformatf("scenario not reached: no clean log in block 0 with the remap: %s",
                                walked.summary()));
      return;
    end
    model.declare_fault(first_lsn);

    // the generation start, whose first record spans into stripe 1
    found = first_parsed(walked, 0);
    if (found < 0 || walked.parsed[found].stripe_index != 0 || walked.parsed[found].end_stripe == 0)
      rfdr_log::error("scenario not reached: the first record does not span into the next stripe");
    else begin
      starts.push_back(0);
      targets.push_back(found);
      labels.push_back(fail_page == 0 ? $sformatf("the generation start remapped on lane %0d", fail_lane) :
                       "the generation start");
    end

    // the remapped page
    found = first_parsed(walked, fail_page);
    if (found < 0) rfdr_log::error($sformatf("scenario not reached: no record header from page %0d on",
                                             fail_page));
    else if (fail_page != 0) begin
      starts.push_back(fail_page);
      targets.push_back(found);
      labels.push_back($sformatf("the remapped page %0d of lane %0d", fail_page, fail_lane));
    end

    // a stripe that starts inside a record
    found = -1;
    for (int unsigned s = 1; s < walked.stripes.size() && found < 0; s++) begin
      if (s == fail_page || walked.stripes[s].head.first_hdr == 0 ||
          walked.stripes[s].head.first_hdr >= walked.stripes[s].data.size())
        continue;
      found = first_parsed(walked, s);
      if (found >= 0) begin
        starts.push_back(s);
        targets.push_back(found);
        labels.push_back($sformatf("stripe %0d, first header at byte %0d", s,
                                   walked.stripes[s].head.first_hdr));
      end
    end
    if (found < 0) rfdr_log::error("scenario not reached: no stripe starts inside a record");

    // a stripe with no header
    found = -1;
    for (int unsigned s = 1; s < walked.stripes.size() && found < 0; s++) begin
      if (walked.stripes[s].head.first_hdr != 16'hFFFF) continue;
      found = first_parsed(walked, s);
      if (found >= 0) begin
        starts.push_back(s);
        targets.push_back(found);
        labels.push_back($sformatf("stripe %0d, which holds no header", s));
      end
    end
    if (found < 0) rfdr_log::error("scenario not reached: no stripe without a header");

    // a stripe that holds only a commit, and the host record after it
    found = -1;
    for (int unsigned s = 1; s < walked.stripes.size() && found < 0; s++) begin
      int first;
      if (walked.stripes[s].head.first_hdr != 0) continue;
      first = first_parsed(walked, s);
      if (first < 0 || walked.parsed[first].rtype != RecCommit) continue;
      for (int i = first + 1; i < walked.parsed.size() && found < 0; i++)
        if (walked.parsed[i].host()) found = i;
      if (found >= 0 && walked.parsed[found].stripe_index > s) begin
        starts.push_back(s);
        targets.push_back(found);
        labels.push_back($sformatf("stripe %0d, which starts with a commit", s));
      end else begin
        found = -1;
      end
    end
    if (found < 0) rfdr_log::error("scenario not reached: no stripe that holds only a commit");

    failures = 0;
    scans = 0;
    foreach (starts[n]) begin
      rfdr_ref_stripe_view stripe;
      rfdr_ref_record target;
      rfdr_ref_scan_result predicted;
      bit header;
      lsn_t expect_first;
      lsn_t expect_last;
      logic [31:0] entry[4];
      stripe = walked.stripes[starts[n]];
      target = walked.parsed[targets[n]];
      header = rng.percent(50);
      expect_first = stripe.head.first_lsn;
      expect_last = header ? expect_first : target.lsn;

      // the stored image from a later stripe holds no generation start to match
      model.media_unchecked = starts[n] != 0;
      clear_faults();
      corrupt_record(walked, target, header);
      restart();
      env.mem.set_backpressure(rng.range(0, 30));
      scan_at(scan, 1'b1, stripe.block, stripe.page, 0);
      if (!scan.done) return;
      scans++;
      predicted = model.last_prediction;
      if (predicted == null || predicted.any || predicted.entries.size() == 0 ||
          predicted.entries[0].cause != CauseCorruptRecord ||
          predicted.entries[0].first_lsn != expect_first || predicted.entries[0].last_lsn != expect_last)
        rfdr_log::error($sformatf("scenario not reached: the prediction is not a gap 0x%08x..0x%08x: %s",
                                  expect_first, expect_last,
                                  predicted == null ? "no prediction" : predicted.summary()));
      gap_entry(scan, 0, entry);
      rfdr_log::info($sformatf("%s from %s: gap 0x%08x..0x%08x cause %0d at %0d/%0d, expected 0x%08x..0x%08x cause %0d",
                               header ? "two header bits" : "a payload bit", labels[n], entry[0],
                               entry[1], entry[2][7:0], entry[3][15:0], entry[3][23:16],
                               expect_first, expect_last, CauseCorruptRecord));
      if (entry[0] != expect_first || entry[1] != expect_last || entry[2][7:0] != CauseCorruptRecord ||
          env.mem.read32(scan.desc.w3 + 12) != 0) begin
        failures++;
        rfdr_show_gaps(env.mem, scan, labels[n]);
      end
    end
    clear_faults();
    model.media_unchecked = 1'b0;
    if (failures != 0)
      rfdr_log::error($sformatf("%0d of %0d scans do not list the corrupted first record from the first LSN field",
                                failures, scans), "scan:first_record_gap");
  endtask
endclass

// Two generations. The first loses its first stripe's record or a unit of it, and a later unit or
// its last stripe, so that nothing of it is recovered; the second generation's start closes both
// entries, its records are recovered, and a corrupted record or a lost unit ends recovery. Every
// entry's range, cause and closed flag is held to the specification's gap rules and to the
// reference scanner.
class rfdr_test_scan_gap_chain extends rfdr_scan_fault_test;
  localparam int unsigned FirstStripes = 5;
  localparam int unsigned SecondStripes = 6;
  localparam int unsigned Rounds = 4;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 2_500_000;
  endfunction

  task stripes(int unsigned count);
    rfdr_cmd cmd;
    for (int unsigned s = 0; s < count; s++) begin
      for (int unsigned i = rng.range(2, 3); i > 0; i--)
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 1000), cmd);
      fw.fdr_barrier(1'b1, cmd);
      fw.wait_cmd(cmd);
    end
    fw.wait_quiesced();
    env.check_lanes_quiet();
  endtask

  function rfdr_ref_record pick_host(rfdr_ref_scan_result walked, int unsigned stripe,
                                     bit first_only);
    rfdr_ref_record found[$];
    foreach (walked.parsed[i])
      if (walked.parsed[i].host() && walked.parsed[i].stripe_index == stripe)
        found.push_back(walked.parsed[i]);
    if (found.size() == 0) return null;
    return first_only ? found[0] : found[rng.range(0, found.size() - 1)];
  endfunction

  virtual task run();
    lsn_t first_lsn;
    epoch_t epoch;
    int unsigned second;
    int unsigned mismatches;
    rfdr_ref_scan_result walked;
    lanes = pick_lanes();
    first_lsn = rng.next();
    epoch = 16'(rng.range(0, 1000));
    fw.init();
    fw.wait_quiesced();
    apb.write(RegNextLsn, first_lsn);
    apb.check(RegNextLsn, first_lsn, 32'hFFFF_FFFF, "NEXT_LSN");
    sb.resume(first_lsn);
    model.set_walk_start(0, 0, epoch);
    start_log(lanes, 256, 0, epoch);
    stripes(FirstStripes);
    start_log(lanes, 256, 0, epoch + 16'(rng.range(1, 3)));
    stripes(SecondStripes);
    restart();

    walked = model.walk(0, 0, epoch, 1'b0);
    if (walked.generation_starts.size() != 2 || walked.generation_starts[1] != FirstStripes ||
        walked.stripes.size() != FirstStripes + SecondStripes) begin
      rfdr_log::error($sformatf("scenario not reached: no two generations of %0d and %0d stripes: %s",
                                FirstStripes, SecondStripes, walked.summary()));
      return;
    end
    second = walked.generation_starts[1];
    model.declare_fault(first_lsn);

    mismatches = 0;
    for (int unsigned round = 0; round < Rounds; round++) begin
      rfdr_cmd scan;
      rfdr_ref_scan_result predicted;
      rfdr_ref_record target;
      lsn_t base;
      lsn_t first[3];
      lsn_t last[3];
      logic [7:0] cause[3];
      bit closed[3];
      int unsigned kind;
      int unsigned at;
      string story;
      clear_faults();

      // the first stripe: a payload bit, two header bits, or a lost unit
      kind = round < 3 ? round : rng.range(0, 2);
      if (kind < 2) begin
        target = pick_host(walked, 0, 1'b1);
        corrupt_record(walked, target, kind == 1);
        first[0] = walked.stripes[0].head.first_lsn;
        last[0] = kind == 1 ? first[0] : target.lsn;
        cause[0] = CauseCorruptRecord;
        base = first[0];
        story = kind == 1 ? "first record's header" : "first record's payload";
      end else begin
        lose_unit(walked.stripes[0]);
        first[0] = 32'd1;
        last[0] = walked.stripes[1].head.first_lsn;
        cause[0] = CauseDroppedUnit;
        base = walked.stripes[1].head.first_lsn;
        story = "first stripe's unit";
      end
      closed[0] = 1'b1;

      // later in the first generation: a dropped unit, or a torn last stripe
      if (round == 0 || (round >= 2 && rng.percent(50))) begin
        at = rng.range(2, FirstStripes - 2);
        lose_unit(walked.stripes[at]);
        last[1] = walked.stripes[at+1].head.first_lsn;
        cause[1] = CauseDroppedUnit;
        story = {story, $sformatf(", a unit of stripe %0d", at)};
      end else begin
        lose_unit(walked.stripes[FirstStripes-1]);
        last[1] = walked.stripes[second].head.prev_last_lsn;
        cause[1] = CauseTornTail;
        story = {story, ", the last stripe"};
      end
      first[1] = base;
      closed[1] = 1'b1;

      // the second generation, after some of its records
      at = rng.range(second + 1, second + SecondStripes - 2);
      if (round != 1 && (round != 3 || rng.percent(50))) begin
        bit header;
        header = rng.percent(50);
        target = pick_host(walked, at, 1'b0);
        corrupt_record(walked, target, header);
        first[2] = target.lsn;
        last[2] = target.lsn;
        cause[2] = CauseCorruptRecord;
        story = {story, $sformatf(", a record of stripe %0d", at)};
      end else begin
        lose_unit(walked.stripes[at]);
        first[2] = walked.stripes[at].head.first_lsn;
        last[2] = walked.stripes[at+1].head.first_lsn;
        cause[2] = CauseDroppedUnit;
        story = {story, $sformatf(", a unit of stripe %0d", at)};
      end
      closed[2] = 1'b0;
      rfdr_log::info({"round lost the ", story});

      restart();
      env.mem.set_backpressure(rng.range(0, 30));
      scan_at(scan, 1'b1, 0, 0, epoch);
      if (!scan.done) return;
      predicted = model.last_prediction;
      if (predicted == null || predicted.entries.size() != 3 || predicted.gap_count != 1 ||
          !predicted.any) begin
        rfdr_log::error($sformatf("scenario not reached: the prediction does not hold three entries with one open: %s",
                                  predicted == null ? "no prediction" : predicted.summary()));
        continue;
      end
      for (int unsigned g = 0; g < 3; g++) begin
        logic [31:0] entry[4];
        rfdr_ref_gap p;
        p = predicted.entries[g];
        if (p.first_lsn != first[g] || p.last_lsn != last[g] || p.cause != cause[g] ||
            p.closed != closed[g])
          rfdr_log::error($sformatf("scenario not reached: entry %0d predicted %s, the gap rules give cause %0d closed %0d 0x%08x..0x%08x",
                                    g, p.describe(), cause[g], closed[g], first[g], last[g]));
        gap_entry(scan, g, entry);
        rfdr_log::info($sformatf("entry %0d: 0x%08x..0x%08x cause %0d closed %0d at %0d/%0d, expected 0x%08x..0x%08x cause %0d closed %0d",
                                 g, entry[0], entry[1], entry[2][7:0], entry[2][8], entry[3][15:0],
                                 entry[3][23:16], first[g], last[g], cause[g], closed[g]));
        if (entry[0] != first[g] || entry[1] != last[g] || entry[2] != {23'd0, closed[g], cause[g]} ||
            entry[3] != {8'd0, p.page, p.block})
          mismatches++;
      end
    end
    clear_faults();
    if (mismatches != 0)
      rfdr_log::error($sformatf("%0d of %0d gap entries differ from the gap rules", mismatches,
                                3 * Rounds), "scan:gap_chain");
  endtask
endclass

function automatic rfdr_test rfdr_make_scan_more_test(string name, rfdr_env env);
  case (name)
    "scan_two_lane_spares": begin
      rfdr_test_scan_two_lane_spares test = new(env);
      return test;
    end
    "scan_spare_end_slow": begin
      rfdr_test_scan_spare_end_slow test = new(env);
      return test;
    end
    "scan_first_record": begin
      rfdr_test_scan_first_record test = new(env);
      return test;
    end
    "scan_gap_chain": begin
      rfdr_test_scan_gap_chain test = new(env);
      return test;
    end
    default: return rfdr_make_reset_more_test(name, env);
  endcase
endfunction
