// numbers separated by commas, empty for no text
function automatic void rfdr_number_list(string text, output int unsigned values[$]);
  int unsigned value;
  bit digits;
  values.delete();
  value  = 0;
  digits = 1'b0;
  for (int i = 0; i < text.len(); i++) begin
    byte c;
    c = text.getc(i);
    if (c >= "0" && c <= "9") begin
      value  = value * 10 + int'(c - "0");
      digits = 1'b1;
    end else begin
      if (digits) values.push_back(value);
      value  = 0;
      digits = 1'b0;
    end
  end
  if (digits) values.push_back(value);
endfunction

// Unsaved remaps that climb the spares of one block on one or more lanes, in a log that the
// testbench writes to the lanes itself: 45 records per lane (+records) of 0 to 2,000 bytes with a
// commit after every second one, from a generation start at block 30, page 0. On a chained lane a
// program fail at the first page of each move (+pages, else 1 to 3 pages apart) moves that page
// and the later ones of the block to the lane's lowest spare not yet taken. From the second move
// on the first spare tried fails as well and the next one takes them (+extra sets 0 or 1 failed
// spare for each move). Failed pages hold junk, or with +kept their unit with a damaged body, and
// pages never programmed are erased. With +held the table holds the spares listed for blocks the
// log never reaches. The scan from block 30, page 0 must recover every record.
//
// A chain up to spare 248 needs nine table entries on its lane, one more than the table has, so
// the block cannot leave it in one run. The scan rule does not depend on the table size and is
// tested on such chains as well.
class rfdr_test_scan_spare_climb extends rfdr_fault_test;
  localparam int unsigned Block = 30;
  localparam int unsigned Unreached = RfdrDefaultCfg.BlocksPerLane - RfdrDefaultCfg.SpareBlocks - 1;

  int unsigned records_per_lane;
  int unsigned moves;
  bit kept;
  int unsigned given_pages[$];
  int unsigned given_extra[$];
  int unsigned held[$];
  int unsigned chained[$];

  // per lane, the block that holds the lane's pages of the block from each first page on
  int unsigned holders[MaxLanes][$];
  int unsigned firsts[MaxLanes][$];
  int unsigned junk_block[MaxLanes][$];
  int unsigned junk_page[MaxLanes][$];

  epoch_t epoch;
  rfdr_ref_log_builder log;
  rfdr_ref_record hosts[$];

  function new(rfdr_env env);
    string text;
    super.new(env);
    max_cycles = 2_000_000;
    if (!$value$plusargs("records=%d", records_per_lane)) records_per_lane = 45;
    if ($value$plusargs("pages=%s", text)) rfdr_number_list(text, given_pages);
    if ($value$plusargs("extra=%s", text)) rfdr_number_list(text, given_extra);
    if ($value$plusargs("held=%s", text)) rfdr_number_list(text, held);
    if (!$value$plusargs("moves=%d", moves)) moves = given_pages.size() != 0 ? given_pages.size() : 3;
    kept = $test$plusargs("kept");
  endfunction

  function bit taken_by(int unsigned spare, int unsigned taken[$]);
    foreach (taken[i]) if (taken[i] == spare) return 1'b1;
    return 1'b0;
  endfunction

  function int lowest_free(int unsigned taken[$]);
    for (int unsigned b = first_spare; b < RfdrDefaultCfg.BlocksPerLane; b++)
      if (!taken_by(b, taken)) return b;
    return -1;
  endfunction

  // the moves of one lane as the block makes them, from the lowest spare outside its table
  function bit plan_lane(int unsigned lane, bit given);
    int unsigned taken[$];
    int unsigned page;
    taken = held;
    holders[lane].delete();
    firsts[lane].delete();
    holders[lane].push_back(Block);
    firsts[lane].push_back(0);
    page = 0;
    for (int unsigned m = 0; m < moves; m++) begin
      int unsigned extra;
      int spare;
      if (given && m < given_pages.size()) page = given_pages[m];
      else page += rng.range(1, 3);
      if (page <= firsts[lane][m] || page + 3 >= RfdrDefaultCfg.PagesPerBlock) begin
        rfdr_log::error($sformatf("move %0d of lane %0d at page %0d does not follow page %0d",
                                  m + 1, lane, page, firsts[lane][m]));
        return 1'b0;
      end
      extra = m < given_extra.size() ? given_extra[m] : (m == 0 ? 0 : 1);
      if (extra > 1) begin
        rfdr_log::error($sformatf("move %0d tries %0d spares, the block tries at most two", m + 1,
                                  extra + 1));
        return 1'b0;
      end
      junk_block[lane].push_back(holders[lane][m]);
      junk_page[lane].push_back(page);
      for (int unsigned e = 0; e <= extra; e++) begin
        spare = lowest_free(taken);
        if (spare < 0) begin
          rfdr_log::error($sformatf("no spare left on lane %0d for move %0d", lane, m + 1));
          return 1'b0;
        end
        taken.push_back(spare);
        if (e < extra) begin
          junk_block[lane].push_back(spare);
          junk_page[lane].push_back(page);
        end
      end
      holders[lane].push_back(spare);
      firsts[lane].push_back(page);
    end
    return 1'b1;
  endfunction

  function int unsigned holder_of(int unsigned lane, int unsigned block, int unsigned page);
    int unsigned where;
    where = block;
    if (block != Block) return where;
    foreach (firsts[lane][i]) if (page >= firsts[lane][i]) where = holders[lane][i];
    return where;
  endfunction

  function int unsigned last_first_page();
    int unsigned last;
    last = 0;
    foreach (chained[i]) last = firsts[chained[i]][moves] > last ? firsts[chained[i]][moves] : last;
    return last;
  endfunction

  function ref_bytes_t payload(int unsigned len);
    ref_bytes_t bytes;
    for (int unsigned i = 0; i < len; i++) bytes.push_back(8'(rng.next()));
    return bytes;
  endfunction

  // a commit after every second record, well past the last move
  function void build_log(lsn_t first_lsn);
    bit committed;
    log = new(model.geometry);
    log.start(Block, 0, epoch, lanes, 4'd0, first_lsn);
    hosts.delete();
    committed = 1'b1;
    while (hosts.size() < records_per_lane * lanes || !committed ||
           (log.block == Block && log.page < last_first_page() + 3)) begin
      hosts.push_back(log.host(4'(rng.range(0, 15)), 4'(rng.range(0, 11)),
                               payload(rng.range(0, 2000))));
      committed = hosts.size() % 2 == 0 || hosts.size() == records_per_lane * lanes;
      if (committed) log.commit();
    end
  endfunction

  function void put(int unsigned lane, int unsigned block, int unsigned page, ref_bytes_t bytes);
    rfdr_page stored;
    stored = new();
    for (int unsigned beat = 0; beat < UnitBeats; beat++)
      stored.word[beat] = {bytes[4*beat+3], bytes[4*beat+2], bytes[4*beat+1], bytes[4*beat]};
    env.lanes[lane].store[env.lanes[lane].key(block_t'(block), page_t'(page))] = stored;
  endfunction

  function void write_image();
    foreach (log.stripes[s]) begin
      for (int unsigned lane = 0; lane < lanes; lane++)
        put(lane, holder_of(lane, log.stripes[s].block, log.stripes[s].page),
            log.stripes[s].page, log.stripes[s].unit(lane));
    end

    // a failed program leaves junk, or with +kept its unit with a broken body
    foreach (chained[i]) begin
      int unsigned lane;
      lane = chained[i];
      foreach (junk_block[lane][j]) begin
        ref_bytes_t bytes;
        bytes = log.stripes[junk_page[lane][j]].unit(lane);
        if (kept) begin
          for (int k = 0; k < 16; k++) bytes[rng.range(0, UnitBodyBytes - 1)] ^= 8'hA5;
        end else begin
          foreach (bytes[k]) bytes[k] = 8'(rng.next());
        end
        put(lane, junk_block[lane][j], junk_page[lane][j], bytes);
      end
    end
  endfunction

  task load_table();
    foreach (held[i])
      for (int unsigned lane = 0; lane < lanes; lane++)
        load_bbt_entry(lane, i, 16'(Unreached - i), 8'd0, 16'(held[i]));
  endtask

  // the reference scanner's own remaps after its walk, and the spares it would probe next
  function void check_model();
    rfdr_ref_scanner scanner;
    rfdr_ref_scan_result walked;
    scanner = model.make_scanner(model.seen);
    walked  = scanner.run(Block, 0, epoch);
    if (walked.records != hosts.size() || walked.gap_count != 0)
      rfdr_log::error($sformatf("reference scanner: %0d of %0d records, %0d gaps: %s",
                                walked.records, hosts.size(), walked.gap_count, walked.summary()));
    foreach (chained[i]) begin
      int unsigned lane;
      int unsigned spares[$];
      int unsigned expected[$];
      int unsigned adopted;
      int unsigned top;
      lane = chained[i];
      adopted = 0;
      foreach (scanner.remaps[lane][r]) begin
        rfdr_ref_remap entry;
        entry = scanner.remaps[lane][r];
        if (!entry.adopted) continue;
        adopted++;
        if (entry.logical != Block || adopted > moves || entry.first_page != firsts[lane][adopted] ||
            entry.spare != holders[lane][adopted])
          rfdr_log::error($sformatf("reference scanner lane %0d: adopted block %0d from page %0d in spare %0d, move %0d is page %0d in spare %0d",
                                    lane, entry.logical, entry.first_page, entry.spare, adopted,
                                    adopted <= moves ? firsts[lane][adopted] : 0,
                                    adopted <= moves ? holders[lane][adopted] : 0));
      end
      if (adopted != moves)
        rfdr_log::error($sformatf("reference scanner lane %0d: %0d spares adopted, %0d moves",
                                  lane, adopted, moves));
      top = holders[lane][moves];
      for (int unsigned b = top + 1; b < RfdrDefaultCfg.BlocksPerLane && expected.size() < 2; b++)
        if (!taken_by(b, held)) expected.push_back(b);
      scanner.unused_spares(lane, Block, spares);
      if (spares != expected)
        rfdr_log::error($sformatf("reference scanner lane %0d: a probe of block %0d reads %0d spares from %0d, expected %0d from %0d",
                                  lane, Block, spares.size(), spares.size() ? spares[0] : 0,
                                  expected.size(), expected.size() ? expected[0] : 0));
    end
  endfunction

  // the scan against the log as written, record by record
  function int unsigned check_replay(rfdr_cmd scan);
    addr_t addr;
    addr = scan.desc.w2;
    foreach (hosts[i]) begin
      ref_bytes_t want;
      want = hosts[i].replay();
      foreach (want[k]) begin
        if (env.mem.read_byte(addr + k) != want[k]) begin
          rfdr_log::error($sformatf("replay of LSN 0x%08x byte %0d is 0x%02x, written 0x%02x",
                                    hosts[i].lsn, k, env.mem.read_byte(addr + k), want[k]),
                          "scan:spare_climb");
          return i;
        end
      end
      addr += want.size();
    end
    return hosts.size();
  endfunction

  virtual task run();
    rfdr_cmd scan;
    rfdr_ref_scan_result predicted;
    logic [31:0] word[8];
    lsn_t first_lsn;
    int unsigned count;
    int unsigned lane;
    int unsigned pool[$];
    string moved;
    lanes = pick_lanes();
    if (!$value$plusargs("chained=%d", count)) count = 1;
    if (count > lanes) begin
      rfdr_log::error($sformatf("%0d chained lanes at %0d lanes", count, lanes));
      return;
    end
    for (int unsigned l = 0; l < lanes; l++) pool.push_back(l);
    if ($value$plusargs("lane=%d", lane)) begin
      if (lane >= lanes) begin
        rfdr_log::error($sformatf("no lane %0d at %0d lanes", lane, lanes));
        return;
      end
      chained.push_back(lane);
      pool.delete(lane);
    end
    while (chained.size() < count) begin
      int unsigned pick;
      pick = rng.range(0, pool.size() - 1);
      chained.push_back(pool[pick]);
      pool.delete(pick);
    end
    foreach (chained[i]) if (!plan_lane(chained[i], i == 0)) return;
    foreach (chained[i]) begin
      lane  = chained[i];
      moved = "";
      foreach (junk_block[lane][j])
        moved = {moved, $sformatf(", %0d/%0d failed", junk_block[lane][j], junk_page[lane][j])};
      for (int unsigned m = 1; m <= moves; m++)
        moved = {moved, $sformatf(", to spare %0d from page %0d", holders[lane][m], firsts[lane][m])};
      rfdr_log::info($sformatf("lane %0d of %0d: block %0d%s", lane, lanes, Block, moved));
    end
    if (held.size() != 0) begin
      moved = "";
      foreach (held[i]) moved = {moved, $sformatf(" %0d", held[i])};
      rfdr_log::info($sformatf("table holds spares%s on every lane", moved));
    end

    // the block did not write this log, so there is no append history to hold it against
    model.media_unchecked = 1'b1;
    epoch = epoch_t'(rng.range(1, 1000));
    first_lsn = rng.next();
    build_log(first_lsn);
    write_image();
    rfdr_log::info($sformatf("log of %0d records in %0d stripes from %0d/0 epoch %0d, next %0d/%0d",
                             hosts.size(), log.stripes.size(), Block, epoch, log.block, log.page));

    fw.init();
    load_table();
    check_model();
    scan_at(scan, 1'b1, Block, 0, epoch);
    if (!scan.done) return;
    predicted = model.last_prediction;
    for (int i = 0; i < 8; i++) word[i] = env.mem.read32(scan.desc.w3 + 4 * i);
    rfdr_log::info($sformatf("%0d of %0d records, %0d gaps, last 0x%08x, end %0d/%0d (expected %0d records, no gap, last 0x%08x, end %0d/%0d)",
                             word[3], hosts.size(), word[5][15:0], word[2], word[6][15:0],
                             word[6][23:16], hosts.size(), log.last_host, log.block, log.page));
    if (predicted == null || predicted.records != hosts.size() || predicted.gap_count != 0 ||
        predicted.end_block != log.block || predicted.end_page != log.page)
      rfdr_log::error($sformatf("reference prediction does not recover the log: %s",
                                predicted == null ? "none" : predicted.summary()));

    if (scan.cpl.status != StsOk)
      rfdr_log::error($sformatf("scan completes %s", rfdr_status_name(scan.cpl.status)),
                      "scan:spare_climb");
    if (word[3] != hosts.size() || word[5][15:0] != 0 || !word[7][17] || word[2] != log.last_host)
      rfdr_log::error($sformatf("%0d of %0d records recovered with %0d gaps, last 0x%08x, written up to 0x%08x",
                                word[3], hosts.size(), word[5][15:0], word[2], log.last_host),
                      "scan:spare_climb");
    if (!word[7][16] || word[1] != log.last_host)
      rfdr_log::error($sformatf("durable tail 0x%08x (valid %0d), the last commit names 0x%08x",
                                word[1], word[7][16], log.last_host), "scan:spare_climb");
    if (word[6][15:0] != log.block || word[6][23:16] != log.page)
      rfdr_log::error($sformatf("log ends at %0d/%0d, written up to %0d/%0d", word[6][15:0],
                                word[6][23:16], log.block, log.page), "scan:spare_climb");
    if (word[5][15:0] != 0) rfdr_show_gaps(env.mem, scan, "climb");
    count = check_replay(scan);
    if (count == hosts.size()) rfdr_log::info("replay matches the log as written");
  endtask
endclass

function automatic rfdr_test rfdr_make_scan_spare_more_test(string name, rfdr_env env);
  case (name)
    "scan_spare_climb": begin
      rfdr_test_scan_spare_climb test = new(env);
      return test;
    end
    default: return rfdr_make_scan_junk_test(name, env);
  endcase
endfunction
