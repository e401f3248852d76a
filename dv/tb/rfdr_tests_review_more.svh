// Unsaved remaps of two blocks on one lane, each with a spare that failed for its unit. Block 0
// moves from page 62 to spare 241 after its program in 240 failed, and block 1 moves from page 2
// to spare 243 after its program in 242 failed. The device takes the lowest spare that its table
// does not hold, so both chains are legal. No table is loaded before the scan, as after a power
// cut before firmware saved it, and every record acknowledged before the cut must come back.
class rfdr_test_scan_spare_junk_blocks extends rfdr_fault_test;
  localparam int unsigned FirstPage = 62;
  localparam int unsigned SecondPage = 2;

  int unsigned lane;
  int unsigned appended;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 4_000_000;
  endfunction

  function void arm(int unsigned block, int unsigned page);
    env.lanes[lane].program_fails_at[env.lanes[lane].key(block, page)] = 1'b1;
  endfunction

  // the table as the lane left it, against the fails armed
  task check_table(output bit reached);
    int unsigned blocks[4];
    int unsigned pages[4];
    int unsigned spares[4];
    int unsigned found;
    blocks = '{0, 0, 1, 1};
    pages = '{FirstPage, FirstPage, SecondPage, SecondPage};
    spares = '{first_spare, first_spare + 1, first_spare + 2, first_spare + 3};
    save_bbt();
    reached = 1'b1;
    found = 0;
    foreach (saved[i]) begin
      int unsigned e;
      if (saved[i].lane != lane) continue;
      e = saved[i].entry;
      found++;
      if (e >= 4 || saved[i].logical[15:0] != blocks[e] || saved[i].logical[23:16] != pages[e] ||
          saved[i].spare != spares[e]) begin
        rfdr_log::error($sformatf("scenario not reached: bbt lane %0d entry %0d holds block %0d page %0d spare %0d",
                                  lane, e, saved[i].logical[15:0], saved[i].logical[23:16],
                                  saved[i].spare));
        reached = 1'b0;
      end
    end
    if (found != 4) begin
      rfdr_log::error($sformatf("scenario not reached: %0d valid bbt entries on lane %0d, expected 4",
                                found, lane));
      reached = 1'b0;
    end
  endtask

  // the lane's units past each fail are programmed in the spare taken, and junk is left where a
  // program failed
  function bit placed(int unsigned block, int unsigned first, int unsigned last, int unsigned spare,
                      int unsigned failed);
    placed = 1'b1;
    for (int unsigned page = first; page <= last; page++) begin
      if (!env.lanes[lane].programmed_at.exists(env.lanes[lane].key(spare, page)) ||
          env.lanes[lane].programmed_at.exists(env.lanes[lane].key(block, page))) begin
        rfdr_log::error($sformatf("scenario not reached: lane %0d page %0d of block %0d not in spare %0d",
                                  lane, page, block, spare));
        placed = 1'b0;
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      int unsigned holder;
      int unsigned k;
      holder = (i == 0) ? block : failed;
      k = env.lanes[lane].key(holder, first);
      if (!env.lanes[lane].store.exists(k) || env.lanes[lane].programmed_at.exists(k)) begin
        rfdr_log::error($sformatf("scenario not reached: lane %0d page %0d of block %0d is not junk",
                                  lane, first, holder));
        placed = 1'b0;
      end
    end
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    logic [31:0] records;
    logic [31:0] word5;
    logic [31:0] word6;
    bit reached;
    lanes = pick_lanes();
    lane = $test$plusargs("other_lane") ? lanes - 1 : 0;
    fw.init();
    arm(0, FirstPage);
    arm(first_spare, FirstPage);
    arm(1, SecondPage);
    arm(first_spare + 2, SecondPage);
    rfdr_log::info($sformatf("lane %0d of %0d: block 0 to spare %0d from page %0d past a failed %0d, block 1 to spare %0d from page %0d past a failed %0d",
                             lane, lanes, first_spare + 1, FirstPage, first_spare,
                             first_spare + 3, SecondPage, first_spare + 2));
    start_log(lanes);

    // two records and a durable barrier a stripe, well into block 1
    appended = 0;
    while (env.lanes[lane].programs < RfdrDefaultCfg.PagesPerBlock + SecondPage + 10) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 1500), cmd);
      appended += 2;
      fw.fdr_barrier(1'b1, cmd);
      fw.wait_cmd(cmd);
      if (cmd.cpl.status != StsOk) begin
        rfdr_log::error($sformatf("scenario not reached: a durable barrier completes %s",
                                  rfdr_status_name(cmd.cpl.status)));
        return;
      end
    end
    flush();
    check_table(reached);
    if (!reached) return;
    if (!placed(0, FirstPage, RfdrDefaultCfg.PagesPerBlock - 1, first_spare + 1, first_spare) ||
        !placed(1, SecondPage, SecondPage + 4, first_spare + 3, first_spare + 2))
      return;

    // Power cut, no table, scan from the checkpoint. The stored-image walk finds unsaved remaps
    // with the probes of Redo scan, so it cannot place block 1 either and is left out. The
    // placement is checked above from the lane's own programs instead.
    restart();
    model.media_unchecked = 1'b1;
    scan_check(scan, 1'b0);
    if (!scan.done) return;
    predicted = model.last_prediction;
    records = env.mem.read32(scan.desc.w3 + 12);
    word5 = env.mem.read32(scan.desc.w3 + 20);
    word6 = env.mem.read32(scan.desc.w3 + 24);
    rfdr_log::info($sformatf("scan: %0d of %0d records, %0d gaps, end %0d/%0d; reference scanner: %s",
                             records, appended, word5[15:0], word6[15:0], word6[23:16],
                             predicted == null ? "no prediction" : predicted.summary()));
    if (records != appended || word5[15:0] != 0) begin
      rfdr_show_gaps(env.mem, scan, "junk spares in two blocks");
      rfdr_log::error($sformatf("%0d of %0d acknowledged records recovered, %0d gaps", records,
                                appended, word5[15:0]), "scan:junk_spare_blocks");
    end
  endtask
endclass

function automatic rfdr_test rfdr_make_review_more_test(string name, rfdr_env env);
  case (name)
    "scan_spare_junk_blocks": begin
      rfdr_test_scan_spare_junk_blocks test = new(env);
      return test;
    end
    default: return rfdr_make_ref_test(name, env);
  endcase
endfunction
