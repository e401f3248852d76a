// the gap list as the block wrote it, for the log of a failing scan
function automatic void rfdr_show_gaps(rfdr_host_mem mem, rfdr_cmd scan, string label);
  logic [31:0] counts;
  counts = mem.read32(scan.desc.w3 + 20);
  for (int unsigned g = 0; g < counts[31:16] && g < MaxGapEntries; g++) begin
    addr_t entry;
    logic [31:0] where;
    entry = scan.desc.w3 + ResultBytes + GapEntryBytes * g;
    where = mem.read32(entry + 12);
    rfdr_log::info($sformatf("%s: gap entry %0d 0x%08x..0x%08x cause word 0x%03x at %0d/%0d", label,
                             g, mem.read32(entry), mem.read32(entry + 4), mem.read32(entry + 8),
                             where[15:0], where[23:16]));
  end
endfunction

// Remaps that firmware had not saved when the scan runs, with no table loaded. A program fail at
// page p of block 0 on lane 0 leaves that page junk, moves it and every later lane-0 page of the
// block to the lane's first spare and leaves the block's later pages erased. A correctable header
// flip in the spare's next page then fails that unit's body crc, and the scan must still recover
// every record.
class rfdr_test_scan_spare_flip extends rfdr_fault_test;
  localparam int unsigned Pairs = 20;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 3_000_000;
  endfunction

  // the remap that a program fail at page p leaves, made on a copy of lane 0's clean pages
  function void remap_lane0(rfdr_page clean[int unsigned], int unsigned p, int unsigned last);
    rfdr_flash_lane lane;
    lane = env.lanes[0];
    lane.store = clean;
    lane.read_flips.delete();
    for (int unsigned q = p; q <= last; q++) begin
      lane.store[lane.key(first_spare, q)] = clean[lane.key(0, q)];
      lane.store.delete(lane.key(0, q));
    end
    lane.store[lane.key(0, p)] = lane.random_page();
  endfunction

  // one bit of a host record header whose byte lies in lane 0's unit of the stripe
  task flip_header(rfdr_ref_scan_result walked, int unsigned stripe);
    int unsigned choices[$];
    int unsigned pick;
    int unsigned header_byte;
    int unsigned lane;
    int unsigned block;
    int unsigned page;
    int unsigned unit_byte;
    rfdr_ref_record target;
    foreach (walked.parsed[i]) begin
      rfdr_ref_record r;
      r = walked.parsed[i];
      if (!r.host() || r.stripe_index != stripe) continue;
      for (int unsigned b = 0; b < HeaderBytes; b++)
        if (r.offset + b < walked.stripes[stripe].data.size() &&
            (r.offset + b) % walked.stripes[stripe].lanes == 0)
          choices.push_back(i * HeaderBytes + b);
    end
    if (choices.size() == 0) begin
      rfdr_log::error($sformatf("scenario not reached: no header byte in lane 0 of %s",
                                walked.stripes[stripe].where()));
      return;
    end
    pick = choices[rng.range(0, choices.size() - 1)];
    target = walked.parsed[pick/HeaderBytes];
    header_byte = pick % HeaderBytes;
    if (!model.locate(walked, stripe, target.offset + header_byte, lane, block, page, unit_byte) ||
        lane != 0) begin
      rfdr_log::error("header byte not found in lane 0");
      return;
    end
    pick = rng.range(0, 7);
    rfdr_log::info($sformatf("flip header byte %0d bit %0d of LSN 0x%08x: lane 0 block %0d page %0d byte %0d",
                             header_byte, pick, target.lsn, first_spare, page, unit_byte));
    add_read_flip(0, first_spare, page, unit_byte * 8 + pick);
    rfdr_coverage::get().injected(rfdr_coverage::FaultHeaderSingle);
  endtask

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    rfdr_ref_scan_result predicted;
    rfdr_page clean[int unsigned];
    int unsigned last;
    lanes = pick_lanes();
    rfdr_log::info($sformatf("unsaved program-fail remap with a header flip at %0d lanes", lanes));
    fw.init();
    start_log(lanes);

    // two records and a durable barrier a stripe
    for (int unsigned i = 0; i < Pairs; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
      fw.fdr_barrier(1'b1, cmd);
      fw.wait_cmd(cmd);
    end
    flush();
    restart();

    walked = model.walk(0, 0, 0, 1'b0);
    last = walked.stripes.size() - 1;
    if (walked.recovered.size() != 2 * Pairs || walked.stripes.size() < 6 ||
        walked.stripes[last].block != 0 || walked.stripes[last].page != last) begin
      rfdr_log::error($sformatf("scenario not reached: no clean log of %0d records in block 0: %s",
                                2 * Pairs, walked.summary()));
      return;
    end
    clean = env.lanes[0].store;

    for (int unsigned p = 1; p <= 4; p++) begin
      remap_lane0(clean, p, last);
      flip_header(walked, p + 1);
      rfdr_log::info($sformatf("lane 0: page 0/%0d junk, pages %0d to %0d in spare %0d, no table",
                               p, p, last, first_spare));
      restart();
      scan_check(scan, 1'b1);
      if (!scan.done) return;
      predicted = model.last_prediction;
      if (predicted == null || predicted.records != 2 * Pairs || predicted.gap_count != 0)
        rfdr_log::error($sformatf("scenario not reached at page %0d: %s", p,
                                  predicted == null ? "no prediction" : predicted.summary()));
      rfdr_log::info($sformatf("page %0d: %0d of %0d records, %0d gaps, end %0d/%0d (expected %0d records, no gap)",
                               p, env.mem.read32(scan.desc.w3 + 12), 2 * Pairs,
                               scan.cpl.w3[15:0], env.mem.read32(scan.desc.w3 + 24) & 16'hFFFF,
                               env.mem.read32(scan.desc.w3 + 24) >> 16 & 8'hFF, 2 * Pairs));
      rfdr_show_gaps(env.mem, scan, $sformatf("page %0d", p));
    end
  endtask
endclass

// An erase fail at block 1 of lane 0 leaves junk on every page of the block and moves it whole
// to the first spare. The log runs from block 0 into the spare and is cut e pages into it by
// erasing the pages from e on. Scanned from four pages before the block with no table, every e
// must give a clean end at 1/e.
class rfdr_test_scan_spare_end extends rfdr_fault_test;
  localparam int unsigned Failed = 1;
  localparam int unsigned Before = 4;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
  endfunction

  // every page from e on erased, on the failed lane in the spare
  function void erase_from(int unsigned e);
    for (int unsigned l = 0; l < lanes; l++) begin
      int unsigned block;
      block = (l == 0) ? first_spare : Failed;
      for (int unsigned q = e; q < RfdrDefaultCfg.PagesPerBlock; q++)
        env.lanes[l].store.delete(env.lanes[l].key(block, q));
    end
  endfunction

  virtual task run();
    int unsigned ends[7] = '{12, 8, 5, 4, 3, 2, 1};
    int unsigned last;
    int unsigned target;
    int unsigned clean_ends;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    rfdr_ref_scan_result predicted;
    lanes = pick_lanes();
    env.lanes[0].erase_fails_at[Failed] = 1'b1;
    rfdr_log::info($sformatf("erase fail at lane 0 block %0d of %0d lanes", Failed, lanes));
    fw.init();
    start_log(lanes);

    // past page 12 of the failed block
    target = Failed * RfdrDefaultCfg.PagesPerBlock + 13;
    while (env.lanes[0].programs < target) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(500, 4000), cmd);
      if (rng.percent(5)) fw.fdr_barrier(1'b1, cmd);
    end
    flush();
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    for (int unsigned q = 0; q < RfdrDefaultCfg.PagesPerBlock; q++) begin
      if (!env.lanes[0].store.exists(env.lanes[0].key(Failed, q)) ||
          env.lanes[0].programmed_at.exists(env.lanes[0].key(Failed, q)))
        rfdr_log::error($sformatf("scenario not reached: lane 0 page %0d/%0d is not junk", Failed, q));
      if (q <= 12 && !env.lanes[0].programmed_at.exists(env.lanes[0].key(first_spare, q)))
        rfdr_log::error($sformatf("scenario not reached: spare page %0d/%0d not programmed",
                                  first_spare, q));
    end

    // the whole log once, from its start with no table
    restart();
    scan_check(scan, 1'b1);
    if (!scan.done) return;

    // From here on the log is cut short and scanned from a later position, so the stored image
    // no longer holds every acknowledged record and the scans are held to the prediction alone.
    model.media_unchecked = 1'b1;
    model.forget_generations();
    clean_ends = 0;
    foreach (ends[i]) begin
      int unsigned e;
      bit [31:0] word5;
      bit [31:0] word6;
      e = ends[i];
      erase_from(e);
      restart();
      walked = model.walk(Failed - 1, RfdrDefaultCfg.PagesPerBlock - Before, 0, 1'b0);
      last = walked.stripes.size() - 1;
      if (walked.stripes.size() == 0 || walked.stripes[last].block != Failed ||
          walked.stripes[last].page != e - 1) begin
        rfdr_log::error($sformatf("scenario not reached: the log does not end at %0d/%0d: %s",
                                  Failed, e - 1, walked.summary()));
        continue;
      end
      rfdr_log::info($sformatf("log ends %0d pages into the spare", e));
      scan_at(scan, 1'b1, Failed - 1, RfdrDefaultCfg.PagesPerBlock - Before, 0);
      if (!scan.done) return;
      predicted = model.last_prediction;
      if (predicted == null || predicted.gap_count != 0 || predicted.entries.size() != 0 ||
          predicted.end_block != Failed || predicted.end_page != e)
        rfdr_log::error($sformatf("scenario not reached at e = %0d: %s", e,
                                  predicted == null ? "no prediction" : predicted.summary()));
      word5 = env.mem.read32(scan.desc.w3 + 20);
      word6 = env.mem.read32(scan.desc.w3 + 24);
      rfdr_log::info($sformatf("e = %0d: %0d records, last 0x%08x, %0d gaps, end %0d/%0d (expected no gap, end %0d/%0d)",
                               e, env.mem.read32(scan.desc.w3 + 12), scan.cpl.w2, word5[15:0],
                               word6[15:0], word6[23:16], Failed, e));
      if (word5 == 0 && word6[15:0] == Failed && word6[23:16] == e) clean_ends++;
      else rfdr_show_gaps(env.mem, scan, $sformatf("e = %0d", e));
    end
    if (clean_ends != $size(ends))
      rfdr_log::error($sformatf("%0d of %0d ends do not read as a clean end with no gap",
                                $size(ends) - clean_ends, $size(ends)));
  endtask
endclass

// The first record that a scan reaches is corrupted, so nothing is recovered. The gap must start
// at that record's own LSN, one more than the last recovered LSN, which is then one less than
// the first LSN field of the first stripe that continued the log. The stripe is the generation's
// first, whose start names the first LSN minus one, or a later stripe that starts with a host
// record, and the record has a bad payload byte or two flipped header bits.
class rfdr_test_scan_first_corrupt extends rfdr_fault_test;
  localparam int unsigned Stripes = 4;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 1_500_000;
  endfunction

  task flip_record(rfdr_ref_scan_result walked, rfdr_ref_record target, bit header);
    int unsigned bits[$];
    string field;
    field = header ? "header" : "payload";
    if (header) begin
      bits.push_back(rng.range(0, 63));
      bits.push_back((bits[0] + rng.range(1, 63)) % 64);
    end else begin
      bits.push_back(HeaderBytes * 8 + rng.range(0, target.len * 8 - 1));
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
      rfdr_log::info($sformatf("flip %s bit %0d of LSN 0x%08x: lane %0d block %0d page %0d byte %0d",
                               field, bits[i], target.lsn, lane, block, page, unit_byte));
      add_read_flip(lane, block, page, unit_byte * 8 + bits[i] % 8);
    end
    if (header) rfdr_coverage::get().injected(rfdr_coverage::FaultHeaderDouble);
  endtask

  virtual task run();
    lsn_t first_lsn;
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    rfdr_ref_scan_result predicted;
    int unsigned failures;
    lanes = pick_lanes();
    first_lsn = rng.next();
    fw.init();
    fw.wait_quiesced();
    apb.write(RegNextLsn, first_lsn);
    apb.check(RegNextLsn, first_lsn, 32'hFFFF_FFFF, "NEXT_LSN");
    sb.resume(first_lsn);
    start_log(lanes);

    // three records and a durable barrier a stripe, so that every stripe starts with a host record
    for (int unsigned s = 0; s < Stripes; s++) begin
      for (int unsigned i = 0; i < 3; i++)
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(1, 1000), cmd);
      fw.fdr_barrier(1'b1, cmd);
      fw.wait_cmd(cmd);
    end
    flush();
    restart();

    walked = model.walk(0, 0, 0, 1'b0);
    if (walked.stripes.size() < Stripes || walked.recovered.size() != 3 * Stripes ||
        !walked.stripes[0].head.gen_start || walked.stripes[1].head.gen_start ||
        walked.stripes[0].head.prev_last_lsn != first_lsn - 1) begin
      rfdr_log::error($sformatf("scenario not reached: no clean log of %0d stripes: %s", Stripes,
                                walked.summary()));
      return;
    end
    // every record from the first on may be lost
    model.declare_fault(first_lsn);

    failures = 0;
    for (int unsigned at = 0; at < 2; at++) begin
      rfdr_ref_stripe_view stripe;
      rfdr_ref_record target;
      stripe = walked.stripes[at];
      target = walked.recovered[3*at];
      if (stripe.head.first_hdr != 0 || target.stripe_index != at || target.offset != 0) begin
        rfdr_log::error($sformatf("scenario not reached: %s does not start with LSN 0x%08x",
                                  stripe.where(), target.lsn));
        return;
      end
      // the stored image from a later stripe holds no generation start to match
      model.media_unchecked = at != 0;
      for (int unsigned header = 0; header < 2; header++) begin
        bit [31:0] entry[4];
        string what;
        string from;
        what = header ? "two header bits" : "a payload bit";
        from = at == 0 ? "the generation start" : "a later stripe";
        foreach (env.lanes[l]) env.lanes[l].read_flips.delete();
        flip_record(walked, target, header);
        restart();
        scan_at(scan, 1'b1, stripe.block, stripe.page, 0);
        if (!scan.done) return;
        predicted = model.last_prediction;
        if (predicted == null || predicted.any || predicted.entries.size() == 0 ||
            predicted.entries[0].cause != CauseCorruptRecord ||
            predicted.entries[0].first_lsn != target.lsn || predicted.entries[0].last_lsn != target.lsn)
          rfdr_log::error($sformatf("scenario not reached: the prediction is not a gap at LSN 0x%08x alone: %s",
                                    target.lsn,
                                    predicted == null ? "no prediction" : predicted.summary()));
        for (int w = 0; w < 4; w++) entry[w] = env.mem.read32(scan.desc.w3 + ResultBytes + 4 * w);
        rfdr_log::info($sformatf("%s from %s: gap 0x%08x..0x%08x cause %0d, expected 0x%08x..0x%08x cause %0d",
                                 what, from, entry[0], entry[1], entry[2][7:0], target.lsn, target.lsn,
                                 CauseCorruptRecord));
        if (entry[0] != target.lsn || entry[1] != target.lsn || entry[2][7:0] != CauseCorruptRecord)
          failures++;
      end
    end
    model.media_unchecked = 1'b0;
    if (failures != 0)
      rfdr_log::error($sformatf("%0d of 4 scans do not list the corrupted first record at its own LSN",
                                failures));
  endtask
endclass

// Unsaved remaps along the spares of one block: a program fail at page p of block 0 on one lane
// moves the block's later pages to the lane's next unused spare, a fail at a later page of that
// spare moves them on to the next one, and so on for +moves fails. With +twice the first fail
// also fails in the first spare, with +double every later fail also fails in the first spare that
// it tries, so that each later move passes over a failed spare, and with +loaded the table
// already holds the lane's first spare for a block the log never reaches, both while logging and
// at every scan. Each scan starts at block 0. The first reads the image as it is, then each spare
// gets a correctable header flip, once on a later page of it and once on the first page that it
// took, where no spare passes its body crc.
class rfdr_test_scan_spare_chain extends rfdr_fault_test;
  localparam int unsigned Unreached = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;

  int unsigned moves;
  bit twice;
  bit doubled;
  bit loaded;
  int unsigned lane;
  int unsigned appended;

  // the block that holds the lane's pages from each first page on
  int unsigned holders[$];
  int unsigned firsts[$];

  // the table entries the writer must leave on the lane, in index order
  int unsigned entry_block[$];
  int unsigned entry_page[$];
  int unsigned entry_spare[$];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
    if (!$value$plusargs("moves=%d", moves)) moves = 2;
    twice  = $test$plusargs("twice");
    doubled = $test$plusargs("double");
    loaded = $test$plusargs("loaded");
  endfunction

  function void arm(int unsigned block, int unsigned page);
    env.lanes[lane].program_fails_at[env.lanes[lane].key(block, page)] = 1'b1;
  endfunction

  function void expect_entry(int unsigned block, int unsigned page, int unsigned spare);
    entry_block.push_back(block);
    entry_page.push_back(page);
    entry_spare.push_back(spare);
  endfunction

  task load_table();
    if (loaded) load_bbt_entry(lane, 0, 16'(Unreached), 8'd0, 16'(first_spare));
  endtask

  // the fails, and where each one leaves the lane's pages
  function void plan();
    int unsigned next;
    int unsigned page;
    next = first_spare;
    if (loaded) begin
      expect_entry(Unreached, 0, first_spare);
      next++;
    end
    holders.push_back(0);
    firsts.push_back(0);
    page = rng.range(1, 4);
    for (int unsigned m = 0; m < moves; m++) begin
      arm(holders[m], page);
      expect_entry(0, page, next);
      if (m == 0 ? twice : doubled) begin
        arm(next, page);
        next++;
        expect_entry(0, page, next);
      end
      holders.push_back(next);
      firsts.push_back(page);
      next++;
      page += rng.range(2, 5);
    end
  endfunction

  function int unsigned holder_of(int unsigned page);
    int unsigned block;
    foreach (firsts[i]) if (page >= firsts[i]) block = holders[i];
    return block;
  endfunction

  // the table as saved against the fails planned
  task check_table();
    int unsigned found;
    save_bbt();
    found = 0;
    foreach (saved[i]) begin
      int unsigned e;
      if (saved[i].lane != lane) continue;
      e = saved[i].entry;
      found++;
      if (e >= entry_block.size() || saved[i].logical[15:0] != entry_block[e] ||
          saved[i].logical[23:16] != entry_page[e] || saved[i].spare != entry_spare[e])
        rfdr_log::error($sformatf("bbt lane %0d entry %0d: block %0d page %0d spare %0d, not an expected entry",
                                  lane, e, saved[i].logical[15:0], saved[i].logical[23:16],
                                  saved[i].spare));
    end
    if (found != entry_block.size())
      rfdr_log::error($sformatf("%0d valid bbt entries on lane %0d, expected %0d", found, lane,
                                entry_block.size()));
  endtask

  // every page of the lane in the block that should hold it, and junk where a program failed
  function bit image_reached(int unsigned last);
    bit reached;
    reached = 1'b1;
    for (int unsigned page = 0; page <= last; page++) begin
      int unsigned k;
      k = env.lanes[lane].key(holder_of(page), page);
      if (!env.lanes[lane].programmed_at.exists(k)) begin
        rfdr_log::error($sformatf("scenario not reached: lane %0d page %0d/%0d not programmed",
                                  lane, holder_of(page), page));
        reached = 1'b0;
      end
    end
    foreach (env.lanes[lane].program_fails_at[k]) begin
      if (!env.lanes[lane].store.exists(k) || env.lanes[lane].programmed_at.exists(k)) begin
        rfdr_log::error($sformatf("scenario not reached: lane %0d page %0d/%0d is not junk", lane,
                                  k >> 16, k & 8'hFF));
        reached = 1'b0;
      end
    end
    return reached;
  endfunction

  // one bit of a host record header whose byte lies in the lane's unit at the page
  task flip_header(rfdr_ref_scan_result walked, int unsigned page, output bit done);
    int unsigned choices[$];
    int unsigned pick;
    int unsigned header_byte;
    int unsigned found_lane;
    int unsigned block;
    int unsigned found_page;
    int unsigned unit_byte;
    rfdr_ref_record target;
    done = 1'b0;
    foreach (walked.parsed[i]) begin
      rfdr_ref_record r;
      r = walked.parsed[i];
      if (!r.host() || r.stripe_index != page) continue;
      for (int unsigned b = 0; b < HeaderBytes; b++)
        if (r.offset + b < walked.stripes[page].data.size() &&
            (r.offset + b) % walked.stripes[page].lanes == lane)
          choices.push_back(i * HeaderBytes + b);
    end
    if (choices.size() == 0) return;
    pick = choices[rng.range(0, choices.size() - 1)];
    target = walked.parsed[pick/HeaderBytes];
    header_byte = pick % HeaderBytes;
    if (!model.locate(walked, page, target.offset + header_byte, found_lane, block, found_page,
                      unit_byte) || found_lane != lane || block != holder_of(page) ||
        found_page != page) begin
      rfdr_log::error($sformatf("header byte of LSN 0x%08x not found in lane %0d at %0d/%0d",
                                target.lsn, lane, holder_of(page), page));
      return;
    end
    pick = rng.range(0, 7);
    rfdr_log::info($sformatf("flip header byte %0d bit %0d of LSN 0x%08x: lane %0d block %0d page %0d byte %0d",
                             header_byte, pick, target.lsn, lane, block, page, unit_byte));
    add_read_flip(lane, block, page, unit_byte * 8 + pick);
    rfdr_coverage::get().injected(rfdr_coverage::FaultHeaderSingle);
    done = 1'b1;
  endtask

  // a page of the range whose lane unit holds a host header byte, tried from a random start
  task flip_in(rfdr_ref_scan_result walked, int unsigned low, int unsigned high,
               output int unsigned page, output bit done);
    int unsigned start;
    done = 1'b0;
    start = rng.range(low, high);
    for (int unsigned i = 0; i <= high - low && !done; i++) begin
      page = low + (start - low + i) % (high - low + 1);
      flip_header(walked, page, done);
    end
  endtask

  task scan_once(string what, output bit clean);
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    logic [31:0] word5;
    logic [31:0] word6;
    clean = 1'b0;
    restart();
    load_table();
    scan_check(scan, 1'b1);
    if (!scan.done) return;
    predicted = model.last_prediction;
    if (predicted == null || predicted.records != appended || predicted.gap_count != 0)
      rfdr_log::error($sformatf("scenario not reached with %s: %s", what,
                                predicted == null ? "no prediction" : predicted.summary()));
    word5 = env.mem.read32(scan.desc.w3 + 20);
    word6 = env.mem.read32(scan.desc.w3 + 24);
    rfdr_log::info($sformatf("%s: %0d of %0d records, %0d gaps, end %0d/%0d (expected %0d records, no gap, end %0d/%0d)",
                             what, env.mem.read32(scan.desc.w3 + 12), appended, word5[15:0],
                             word6[15:0], word6[23:16], appended,
                             predicted == null ? 0 : predicted.end_block,
                             predicted == null ? 0 : predicted.end_page));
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
    string moved;
    lanes = pick_lanes();
    lane = 0;
    if ($test$plusargs("other_lane")) lane = rng.range(1, lanes - 1);
    if (lane >= lanes) begin
      rfdr_log::error($sformatf("no lane other than 0 at %0d lanes", lanes));
      return;
    end
    fw.init();
    load_table();
    plan();
    moved = "";
    for (int unsigned i = 1; i < holders.size(); i++)
      moved = {moved, $sformatf(", to spare %0d from page %0d", holders[i], firsts[i])};
    rfdr_log::info($sformatf("lane %0d of %0d: block 0 moved%s%s%s", lane, lanes, moved,
                             ref_when(twice, ", the first fail also failing in the first spare"),
                             ref_when(loaded, $sformatf(", spare %0d held by the table", first_spare))));
    start_log(lanes);

    // two records and a durable barrier a stripe, well past the last move
    appended = 0;
    while (env.lanes[lane].programs <
           firsts[moves] + moves + 8 + (doubled ? env.lanes[lane].program_fails_at.size() : 0)) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
      appended += 2;
      fw.fdr_barrier(1'b1, cmd);
      fw.wait_cmd(cmd);
    end
    flush();
    check_irq(IrqBadBlock, 1'b1, "IRQ_STATUS.BAD_BLOCK");
    check_table();

    restart();
    load_table();
    walked = model.walk(0, 0, 0, 1'b0);
    last = walked.stripes.size() - 1;
    if (walked.recovered.size() != appended || walked.stripes.size() < firsts[moves] + 3 ||
        walked.stripes[last].block != 0 || walked.stripes[last].page != last) begin
      rfdr_log::error($sformatf("scenario not reached: no clean log of %0d records in block 0: %s",
                                appended, walked.summary()));
      return;
    end
    if (!image_reached(last)) return;
    for (int unsigned page = 0; page <= last; page++) begin
      if (walked.stripes[page].units[lane].block != holder_of(page)) begin
        rfdr_log::error($sformatf("the stored walk reads lane %0d page %0d from block %0d, not %0d",
                                  lane, page, walked.stripes[page].units[lane].block,
                                  holder_of(page)));
        return;
      end
    end

    scans = 0;
    clean_scans = 0;
    foreach (env.lanes[l]) env.lanes[l].read_flips.delete();
    scan_once("no flip", clean);
    scans++;
    clean_scans += clean;

    for (int unsigned i = 1; i < holders.size(); i++) begin
      int unsigned low;
      int unsigned high;
      int unsigned page;
      bit done;
      high = (i + 1 < holders.size()) ? firsts[i+1] - 1 : last;

      // a later page of the spare: its probes find nothing, and the unit read first is used
      low = firsts[i] + 1;
      foreach (env.lanes[l]) env.lanes[l].read_flips.delete();
      flip_in(walked, low, high, page, done);
      if (!done) begin
        rfdr_log::error($sformatf("scenario not reached: no header byte in lane %0d of spare %0d, pages %0d to %0d",
                                  lane, holders[i], low, high));
      end else begin
        scan_once($sformatf("a flip at page %0d of spare %0d", page, holders[i]), clean);
        scans++;
        clean_scans += clean;
      end

      // the spare's first page: the unit read first is junk and no spare passes its body crc
      foreach (env.lanes[l]) env.lanes[l].read_flips.delete();
      flip_header(walked, firsts[i], done);
      if (!done) begin
        rfdr_log::error($sformatf("scenario not reached: no header byte in lane %0d at the first page %0d of spare %0d",
                                  lane, firsts[i], holders[i]));
      end else begin
        scan_once($sformatf("a flip at the first page %0d of spare %0d", firsts[i], holders[i]),
                  clean);
        scans++;
        clean_scans += clean;
      end
    end
    foreach (env.lanes[l]) env.lanes[l].read_flips.delete();
    if (clean_scans != scans)
      rfdr_log::error($sformatf("%0d of %0d scans do not recover all %0d records with no gap",
                                scans - clean_scans, scans, appended), "scan:adopted_spare");
  endtask
endclass

function automatic rfdr_test rfdr_make_scan_spare_test(string name, rfdr_env env);
  case (name)
    "scan_spare_flip": begin
      rfdr_test_scan_spare_flip test = new(env);
      return test;
    end
    "scan_spare_end": begin
      rfdr_test_scan_spare_end test = new(env);
      return test;
    end
    "scan_first_corrupt": begin
      rfdr_test_scan_first_corrupt test = new(env);
      return test;
    end
    "scan_spare_chain": begin
      rfdr_test_scan_spare_chain test = new(env);
      return test;
    end
    default: return rfdr_make_scan_spare_more_test(name, env);
  endcase
endfunction
