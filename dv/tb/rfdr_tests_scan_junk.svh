// Unsaved remaps on one lane past spares that a failed program or erase left lost. The device
// takes the lowest spare outside its table, and no table is loaded before the scan, as after a
// power cut before firmware saved it. Every acknowledged record must come back, and the reference
// scanner must take and skip the spares that Redo scan names.
class rfdr_scan_junk_test extends rfdr_fault_test;
  int unsigned lane;
  int unsigned first_page;
  int unsigned second_page;
  int unsigned min_len = 0;
  int unsigned max_len = 1500;
  int unsigned appended;

  // what the table must hold on the lane, and what the reference scanner must make of it
  int unsigned entry_block[$];
  int unsigned entry_page[$];
  int unsigned entry_spare[$];
  int unsigned adopt_block[$];
  int unsigned adopt_page[$];
  int unsigned adopt_spare[$];
  int unsigned taken_spares[$];

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 5_000_000;
  endfunction

  function void pick(int unsigned first_low, int unsigned first_high);
    lanes = pick_lanes();
    lane = $test$plusargs("other_lane") ? lanes - 1 : 0;
    if (!$value$plusargs("first_page=%d", first_page)) first_page = rng.range(first_low, first_high);
    if (!$value$plusargs("second_page=%d", second_page)) second_page = rng.range(1, 8);
  endfunction

  function void arm(int unsigned block, int unsigned page);
    env.lanes[lane].program_fails_at[env.lanes[lane].key(block, page)] = 1'b1;
  endfunction

  function void expect_entry(int unsigned block, int unsigned page, int unsigned spare);
    entry_block.push_back(block);
    entry_page.push_back(page);
    entry_spare.push_back(spare);
  endfunction

  function void expect_adopted(int unsigned block, int unsigned page, int unsigned spare);
    adopt_block.push_back(block);
    adopt_page.push_back(page);
    adopt_spare.push_back(spare);
  endfunction

  function bit programmed(int unsigned block, int unsigned page);
    return env.lanes[lane].programmed_at.exists(env.lanes[lane].key(block, page));
  endfunction

  // two records and a durable barrier at a time until the lane has programmed the page
  task fill_until(int unsigned block, int unsigned page, output bit reached);
    rfdr_cmd cmd;
    longint unsigned start;
    start = rfdr_log::now();
    reached = 1'b1;
    while (!programmed(block, page)) begin
      if (rfdr_log::now() - start > 3_000_000) begin
        rfdr_log::error($sformatf("scenario not reached: lane %0d never programmed %0d/%0d", lane,
                                  block, page));
        reached = 1'b0;
        return;
      end
      for (int unsigned i = 0; i < 2; i++) begin
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(min_len, max_len), cmd);
        appended++;
      end
      fw.fdr_barrier(1'b1, cmd);
      fw.wait_cmd(cmd);
      if (cmd.cpl.status != StsOk) begin
        rfdr_log::error($sformatf("scenario not reached: a durable barrier completes %s",
                                  rfdr_status_name(cmd.cpl.status)));
        reached = 1'b0;
        return;
      end
    end
  endtask

  // the table as the lane left it
  task check_table(output bit reached);
    int unsigned found;
    save_bbt();
    reached = 1'b1;
    found = 0;
    foreach (saved[i]) begin
      int unsigned e;
      if (saved[i].lane != lane) continue;
      e = saved[i].entry;
      found++;
      if (e >= entry_block.size() || saved[i].logical[15:0] != entry_block[e] ||
          saved[i].logical[23:16] != entry_page[e] || saved[i].spare != entry_spare[e]) begin
        rfdr_log::error($sformatf("scenario not reached: bbt lane %0d entry %0d holds block %0d page %0d spare %0d",
                                  lane, e, saved[i].logical[15:0], saved[i].logical[23:16],
                                  saved[i].spare));
        reached = 1'b0;
      end
    end
    if (found != entry_block.size()) begin
      rfdr_log::error($sformatf("scenario not reached: %0d valid bbt entries on lane %0d, expected %0d",
                                found, lane, entry_block.size()));
      reached = 1'b0;
    end
  endtask

  function bit listed(int unsigned value, int unsigned values[$]);
    foreach (values[i]) if (values[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // the reference scanner's walk of the media as read, its adopted and taken spares
  function void check_model();
    rfdr_ref_scanner scanner;
    rfdr_ref_scan_result walked;
    scanner = model.make_scanner(model.seen);
    walked = scanner.run(0, 0, 0);
    foreach (adopt_block[a]) begin
      bit found;
      found = 1'b0;
      foreach (scanner.remaps[lane][r])
        if (scanner.remaps[lane][r].adopted && scanner.remaps[lane][r].logical == adopt_block[a] &&
            scanner.remaps[lane][r].first_page == adopt_page[a] &&
            scanner.remaps[lane][r].spare == adopt_spare[a])
          found = 1'b1;
      if (!found)
        rfdr_log::error($sformatf("reference scanner lane %0d: block %0d not adopted from page %0d in spare %0d: %s",
                                  lane, adopt_block[a], adopt_page[a], adopt_spare[a],
                                  walked.summary()));
    end
    foreach (taken_spares[t])
      if (!listed(taken_spares[t], scanner.taken[lane]))
        rfdr_log::error($sformatf("reference scanner lane %0d: spare %0d not taken", lane,
                                  taken_spares[t]));
    foreach (scanner.remaps[lane][r])
      if (scanner.remaps[lane][r].adopted)
        rfdr_log::info($sformatf("reference scanner lane %0d: block %0d from page %0d in spare %0d",
                                 lane, scanner.remaps[lane][r].logical,
                                 scanner.remaps[lane][r].first_page, scanner.remaps[lane][r].spare));
  endfunction

  // power cut with no table saved, then the scan from the checkpoint
  task scan_all(bit every_record);
    rfdr_cmd scan;
    logic [31:0] records;
    logic [31:0] word5;
    logic [31:0] word6;
    restart();
    scan_check(scan, 1'b0);
    if (!scan.done) return;
    records = env.mem.read32(scan.desc.w3 + 12);
    word5 = env.mem.read32(scan.desc.w3 + 20);
    word6 = env.mem.read32(scan.desc.w3 + 24);
    rfdr_log::info($sformatf("scan: %0d records (%0d appended), %0d gaps, end %0d/%0d; reference scanner: %s",
                             records, appended, word5[15:0], word6[15:0], word6[23:16],
                             model.last_prediction == null ? "no prediction" :
                             model.last_prediction.summary()));
    if (word5[15:0] != 0 || (every_record && records != appended)) begin
      rfdr_show_gaps(env.mem, scan, "junk spares");
      rfdr_log::error($sformatf("%0d of %0d appended records recovered, %0d gaps", records,
                                appended, word5[15:0]), "scan:junk_spare_blocks");
    end
    check_model();
  endtask
endclass

// Block 0 moves from page +first_page past a failed spare X to X+1, and block 1 from page
// +second_page past a failed X+2 to X+3. With +kept a failed program keeps a decodable trailer over
// a damaged body.
class rfdr_test_scan_junk_spares extends rfdr_scan_junk_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit reached;
    pick(1, 62);
    if ($test$plusargs("kept")) begin
      env.lanes[lane].fail_keeps_trailer = 1'b1;
      // full units, so that the damaged body meets a record
      min_len = 600 * lanes;
      max_len = 1400 * lanes;
    end
    arm(0, first_page);
    arm(first_spare, first_page);
    arm(1, second_page);
    arm(first_spare + 2, second_page);
    expect_entry(0, first_page, first_spare);
    expect_entry(0, first_page, first_spare + 1);
    expect_entry(1, second_page, first_spare + 2);
    expect_entry(1, second_page, first_spare + 3);
    expect_adopted(0, first_page, first_spare + 1);
    expect_adopted(1, second_page, first_spare + 3);
    taken_spares = '{first_spare, first_spare + 2};
    rfdr_log::info($sformatf("lane %0d of %0d%s: block 0 to spare %0d from page %0d, block 1 to spare %0d from page %0d, each past a failed spare",
                             lane, lanes, ref_when(env.lanes[lane].fail_keeps_trailer,
                                                   ", failed programs keep their trailer"),
                             first_spare + 1, first_page, first_spare + 3, second_page));
    fw.init();
    start_log(lanes);
    fill_until(first_spare + 3, second_page + 4, reached);
    if (!reached) return;
    flush();
    check_table(reached);
    if (!reached) return;
    scan_all(1'b1);
  endtask
endclass

// Page +first_page of block 0 fails in the block and in both spares X and X+1, so the block enters
// media fault. The next generation starts at block 16, which moves from page +second_page to X+2,
// and the scan must find it there past both failed spares.
class rfdr_test_scan_junk_fault extends rfdr_scan_junk_test;
  localparam int unsigned NextBlock = 16;

  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    bit reached;
    bit faulted;
    bit continued;
    lsn_t resume_lsn;
    pick(1, 62);
    arm(0, first_page);
    arm(first_spare, first_page);
    arm(first_spare + 1, first_page);
    arm(NextBlock, second_page);
    expect_entry(0, first_page, first_spare);
    expect_entry(0, first_page, first_spare + 1);
    expect_entry(NextBlock, second_page, first_spare + 2);
    expect_adopted(NextBlock, second_page, first_spare + 2);
    taken_spares = '{first_spare, first_spare + 1};
    rfdr_log::info($sformatf("lane %0d of %0d: page %0d of block 0 fails in it and spares %0d and %0d, block %0d moves to spare %0d from page %0d in the next generation",
                             lane, lanes, first_page, first_spare, first_spare + 1, NextBlock,
                             first_spare + 2, second_page));
    fw.init();
    start_log(lanes);

    // the first generation up to its media fault
    sb.fault_window = 1'b1;
    model.open_fault_window();
    faulted = 1'b0;
    while (!faulted) begin
      if (rfdr_log::now() > 3_000_000) begin
        rfdr_log::error("scenario not reached: no media fault");
        return;
      end
      for (int unsigned i = 0; i < 2; i++)
        fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(min_len, max_len), cmd);
      fw.fdr_barrier(1'b1, cmd);
      fw.wait_cmd(cmd);
      faulted = cmd.cpl.status == StsMediaError;
    end
    fw.wait_all();
    sb.settle_fault();
    model.settle_fault();
    resume_lsn = sb.next_lsn;
    check_irq(IrqMediaFault, 1'b1, "IRQ_STATUS.MEDIA_FAULT");

    // the next generation, with no table saved in between
    start_log(lanes, 256, 0, 1);
    sb.resumed_after_fault(resume_lsn);
    appended = 0;
    fill_until(first_spare + 2, second_page + 4, reached);
    if (!reached) return;
    flush();
    check_table(reached);
    if (!reached) return;
    scan_all(1'b0);

    // the scan must reach the second generation and recover what it appended
    continued = 1'b0;
    if (model.last_prediction != null)
      foreach (model.last_prediction.stripes[i])
        if (model.last_prediction.stripes[i].head.gen_start &&
            model.last_prediction.stripes[i].block == NextBlock)
          continued = 1'b1;
    if (!continued)
      rfdr_log::error("scenario not reached: the reference scanner did not reach the second generation");
    if (model.last_prediction != null &&
        (!model.last_prediction.any || model.last_prediction.last_lsn != resume_lsn + appended - 1))
      rfdr_log::error($sformatf("reference scanner ends at LSN 0x%08x, the second generation at 0x%08x",
                                model.last_prediction.last_lsn, resume_lsn + appended - 1));
  endtask
endclass

// The erase of block +erase_block fails, and then that of spare X, so the block is programmed in
// X+1. The next block moves from page +second_page past a failed X+2 to X+3.
class rfdr_test_scan_junk_erase extends rfdr_scan_junk_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    int unsigned block;
    bit reached;
    pick(1, 62);
    if (!$value$plusargs("erase_block=%d", block)) block = rng.range(0, 1);
    env.lanes[lane].erase_fails_at[block] = 1'b1;
    env.lanes[lane].erase_fails_at[first_spare] = 1'b1;
    arm(block + 1, second_page);
    arm(first_spare + 2, second_page);
    expect_entry(block, 0, first_spare);
    expect_entry(block, 0, first_spare + 1);
    expect_entry(block + 1, second_page, first_spare + 2);
    expect_entry(block + 1, second_page, first_spare + 3);
    expect_adopted(block, 0, first_spare + 1);
    expect_adopted(block + 1, second_page, first_spare + 3);
    taken_spares = '{first_spare, first_spare + 2};
    rfdr_log::info($sformatf("lane %0d of %0d: block %0d erased in spare %0d after block %0d and spare %0d failed their erase, block %0d to spare %0d from page %0d past a failed %0d",
                             lane, lanes, block, first_spare + 1, block, first_spare, block + 1,
                             first_spare + 3, second_page, first_spare + 2));
    fw.init();
    start_log(lanes);
    fill_until(first_spare + 3, second_page + 4, reached);
    if (!reached) return;
    flush();
    check_table(reached);
    if (!reached) return;
    scan_all(1'b1);
  endtask
endclass

// The erase-ahead of block 1 fails, so block 1 is programmed in spare X, and block 0 then moves from
// page +first_page to X+1. The probe of block 0 reads X with block 1's unit there, or erased with
// +erased, so X stays unused and block 1 must still be found in it.
class rfdr_test_scan_junk_guard extends rfdr_scan_junk_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit erased;
    bit reached;
    string held;
    pick(8, 62);
    erased = $test$plusargs("erased");
    held = erased ? "is erased" : "holds block 1";
    env.lanes[lane].erase_fails_at[1] = 1'b1;
    arm(0, first_page);
    expect_entry(1, 0, first_spare);
    expect_entry(0, first_page, first_spare + 1);
    expect_adopted(0, first_page, first_spare + 1);
    expect_adopted(1, 0, first_spare);
    rfdr_log::info($sformatf("lane %0d of %0d: block 1 erased in spare %0d after its erase-ahead failed, then block 0 to spare %0d from page %0d; spare %0d at that page %s",
                             lane, lanes, first_spare, first_spare + 1, first_page, first_spare,
                             held));
    fw.init();
    start_log(lanes);
    fill_until(first_spare, erased ? first_page - 6 : first_page + 2, reached);
    if (!reached) return;
    flush();
    check_table(reached);
    if (!reached) return;
    if (programmed(first_spare, first_page) == erased) begin
      rfdr_log::error($sformatf("scenario not reached: lane %0d page %0d of spare %0d %s", lane,
                                first_page, first_spare,
                                erased ? "programmed" : "not programmed"));
      return;
    end
    scan_all(1'b1);
  endtask
endclass

function automatic rfdr_test rfdr_make_scan_junk_test(string name, rfdr_env env);
  case (name)
    "scan_junk_spares": begin
      rfdr_test_scan_junk_spares test = new(env);
      return test;
    end
    "scan_junk_fault": begin
      rfdr_test_scan_junk_fault test = new(env);
      return test;
    end
    "scan_junk_erase": begin
      rfdr_test_scan_junk_erase test = new(env);
      return test;
    end
    "scan_junk_guard": begin
      rfdr_test_scan_junk_guard test = new(env);
      return test;
    end
    default: return rfdr_make_next_lsn_test(name, env);
  endcase
endfunction
