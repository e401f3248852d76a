// the lane models' page storage as the scanner sees it
class rfdr_ref_flash_media extends rfdr_ref_media;
  rfdr_flash_lane lanes[MaxLanes];
  bit with_flips;

  function new(rfdr_flash_lane lanes[MaxLanes], bit with_flips);
    this.lanes = lanes;
    this.with_flips = with_flips;
  endfunction

  virtual function ref_bytes_t read_page(int unsigned lane, int unsigned block,
                                         int unsigned page);
    ref_bytes_t bytes;
    int unsigned k;
    if (lane >= MaxLanes || block >= lanes[lane].blocks || page >= lanes[lane].pages_per_block)
      return super.read_page(lane, block, page);
    k = lanes[lane].key(block, page);
    if (with_flips && lanes[lane].read_fails_at.exists(k)) begin
      for (int unsigned beat = 0; beat < UnitBeats; beat++) begin
        logic [31:0] word;
        word = rfdr_flash_lane::failed_word(k, beat);
        for (int i = 0; i < 4; i++) bytes.push_back(word[8*i+:8]);
      end
      return bytes;
    end
    if (!lanes[lane].store.exists(k)) return super.read_page(lane, block, page);
    for (int unsigned beat = 0; beat < UnitBeats; beat++) begin
      logic [31:0] word;
      word = lanes[lane].store[k].word[beat];
      for (int i = 0; i < 4; i++) bytes.push_back(word[8*i+:8]);
    end
    if (with_flips && lanes[lane].read_flips.exists(k)) begin
      foreach (lanes[lane].read_flips[k][i])
      bytes[lanes[lane].read_flips[k][i]/8][lanes[lane].read_flips[k][i]%8] ^= 1'b1;
    end
    return bytes;
  endfunction
endclass

// reference model hooked to the scoreboard: completions, the media after programs and every scan
class rfdr_ref_checker extends rfdr_checker;
  rfdr_host_mem mem;
  rfdr_flash_lane lanes[MaxLanes];
  rfdr_ref_geometry geometry;
  rfdr_ref_append_model model;
  rfdr_ref_log_checker log_check;
  rfdr_ref_flash_media stored;
  rfdr_ref_flash_media seen;
  rfdr_ref_prediction predictions[int unsigned];

  // firmware state that the scan depends on
  bit [15:0] ckpt_block;
  bit [15:0] ckpt_epoch;

  // where the log starts, for the walk at the end of a test
  bit walk_known;
  bit [15:0] walk_block;
  bit [7:0] walk_page;
  bit [15:0] walk_epoch;

  // a fault a test injects on purpose: durable records from this LSN on may be lost
  bit fault_declared;
  lsn_t fault_lsn;

  // A fault that only the reads show leaves the abandoned records whole in the stored image, so a
  // stored walk never reaches the generation that resumed behind them. From that generation on
  // the image is walked again from the generation's own start.
  int resumed_generation = -1;

  // Set by a test that resumes behind such a fault inside a generation that a mode command opened
  // without a HEAD write, whose first stripe the checker cannot place. The stored image is then
  // not walked at all, and the scans are checked as read.
  bit media_unchecked;

  // bad-block table as firmware loaded it after the last reset
  int unsigned bbt_lane[$];
  int unsigned bbt_logical[$];
  int unsigned bbt_first_page[$];
  int unsigned bbt_spare[$];

  // cycle at which a mode command placed each generation, by index
  longint unsigned placed_at[int unsigned];

  // durable barriers as sequenced, with the generation that was open then
  rfdr_ref_prediction durable_issued[$];
  rfdr_ref_generation durable_issued_in[$];

  // durable completions with a cover, which tests wait on
  rfdr_cmd durable_cmds[$];
  rfdr_ref_prediction durable_predictions[$];
  int unsigned durable_acks;
  rfdr_ref_scan_result last_prediction;
  bit scanned_since_reset;
  bit [15:0] scan_end_block;
  bit [7:0] scan_end_page;
  int unsigned scans_checked;
  int unsigned media_checks;

  function new(rfdr_host_mem mem, rfdr_flash_lane lanes[MaxLanes]);
    this.mem = mem;
    this.lanes = lanes;
    geometry = new();
    geometry.blocks_per_lane = lanes[0].blocks;
    geometry.pages_per_block = lanes[0].pages_per_block;
    model = new();
    log_check = new(geometry);
    stored = new(lanes, 1'b0);
    seen = new(lanes, 1'b1);
  endfunction

  function void flush(rfdr_ref_report report);
    foreach (report.messages[i]) rfdr_log::error({"ref: ", report.messages[i]}, report.checks[i]);
    if (report.count > report.messages.size())
      rfdr_log::info($sformatf("ref: %0d further findings not shown",
                               report.count - report.messages.size()));
  endfunction

  // payload as the block will store it: a failed 8-byte host beat reads as zeros
  function void stored_payload(rfdr_cmd cmd, output ref_bytes_t stored_bytes,
                               output bit read_error);
    addr_t addr;
    addr = cmd.desc.w2;
    stored_bytes.delete();
    read_error = 1'b0;
    foreach (cmd.payload[i]) begin
      if (mem.read_beat_fails(addr + i)) begin
        stored_bytes.push_back(8'h00);
        read_error = 1'b1;
      end else begin
        stored_bytes.push_back(cmd.payload[i]);
      end
    end
  endfunction

  virtual function void submitted(rfdr_cmd cmd);
    rfdr_ref_prediction p;
    int forced;
    forced = cmd.expect_status;
    case (cmd.desc.opcode)
      OpAppend: begin
        ref_bytes_t stored_bytes;
        bit read_error;
        stored_payload(cmd, stored_bytes, read_error);
        p = model.append(cmd.desc.ident, stored_bytes, read_error, forced);
      end
      OpDurable: begin
        p = model.barrier(1'b1, forced);
        if (p.status != StsNoGeneration) begin
          durable_issued.push_back(p);
          durable_issued_in.push_back(model.current);
        end
      end
      OpLazy: p = model.barrier(1'b0, forced);
      OpMode: begin
        p = model.mode(cmd.desc.w1, cmd.desc.w2, cmd.desc.w3, forced);
        if (p.status == StsOk)
          foreach (model.generations[i])
            if (model.generations[i].placed && !placed_at.exists(i)) placed_at[i] = cmd.submit_cycle;
        if (p.status == StsOk && !walk_known) begin
          walk_known = 1'b1;
          walk_block = 0;
          walk_page  = 0;
          walk_epoch = cmd.desc.w3[15:0];
        end
      end
      default: p = model.other(cmd.desc.opcode, forced);
    endcase
    predictions[cmd.seq] = p;
  endfunction

  virtual function void completed(rfdr_cmd cmd);
    rfdr_ref_prediction p;
    rfdr_ref_report report;
    if (!predictions.exists(cmd.seq)) begin
      rfdr_log::error($sformatf("ref: %s completed without a prediction", cmd.describe()));
      return;
    end
    p = predictions[cmd.seq];
    predictions.delete(cmd.seq);
    report = new();
    model.complete(p, cmd.cpl.opcode, cmd.cpl.status, cmd.cpl.result, cmd.cpl.w2, cmd.cpl.w3,
                   cmd.describe(), report);
    if (cmd.desc.opcode == OpDurable && cmd.cpl.status == StsOk && p.has_cover) begin
      durable_acks++;
      durable_cmds.push_back(cmd);
      durable_predictions.push_back(p);
    end
    if (cmd.desc.opcode == OpScan && cmd.cpl.status inside {StsOk, StsWriteError})
      check_scan(cmd, report);
    flush(report);
  endfunction

  virtual function void refused(rfdr_cmd cmd);
    rfdr_ref_prediction p;
    if (!predictions.exists(cmd.seq)) return;
    p = predictions[cmd.seq];
    model.refuse(p);
    foreach (durable_issued[i]) if (durable_issued[i] == p) begin
      durable_issued.delete(i);
      durable_issued_in.delete(i);
      break;
    end
  endfunction

  virtual function void reset();
    model.reset();
    scanned_since_reset = 1'b0;
    predictions.delete();
    ckpt_block = 0;
    ckpt_epoch = 0;
    bbt_lane.delete();
    bbt_logical.delete();
    bbt_first_page.delete();
    bbt_spare.delete();
  endfunction

  function void load_bbt(int unsigned lane, int unsigned logical, int unsigned first_page,
                         int unsigned spare);
    bbt_lane.push_back(lane);
    bbt_logical.push_back(logical);
    bbt_first_page.push_back(first_page);
    bbt_spare.push_back(spare);
  endfunction

  function rfdr_ref_scanner make_scanner(rfdr_ref_media media);
    rfdr_ref_scanner scanner;
    scanner = new(geometry, media);
    foreach (bbt_lane[i]) scanner.add_remap(bbt_lane[i], bbt_logical[i], bbt_first_page[i], bbt_spare[i]);
    return scanner;
  endfunction

  // media fault window: MEDIA_ERROR is also a valid outcome until settled
  function void open_fault_window();
    model.fault_window = 1'b1;
  endfunction

  function void settle_fault();
    rfdr_ref_report report;
    report = new();
    model.settle_fault(report, fault_unstarted(model.window_generation));
    flush(report);
  endfunction

  // The fault came before any stripe of the generation was programmed on every active lane when
  // some lane programmed no unit launched between the generation's placement and the last program
  // or erase fail. A lane programs its units in order and retries a failed unit before the next,
  // so its first unit programmed is the first stripe's. A unit already under program at an erase
  // fail counts, because the block enters media fault only once no stripe is being programmed.
  function bit fault_unstarted(rfdr_ref_generation g);
    longint unsigned placed;
    longint unsigned fault_at;
    if (g == null || !g.placed || !placed_at.exists(g.index)) return 1'b0;
    placed = placed_at[g.index];
    fault_at = 0;
    foreach (lanes[l]) begin
      foreach (lanes[l].failed[i])
        if (lanes[l].failed[i].reported >= placed && lanes[l].failed[i].reported > fault_at)
          fault_at = lanes[l].failed[i].reported;
      foreach (lanes[l].erase_failed_at[b])
        if (lanes[l].erase_failed_at[b] >= placed && lanes[l].erase_failed_at[b] > fault_at)
          fault_at = lanes[l].erase_failed_at[b];
    end
    if (fault_at == 0) fault_at = rfdr_log::now();
    for (int unsigned l = 0; l < g.lanes && l < MaxLanes; l++) begin
      bit programmed;
      programmed = 1'b0;
      foreach (lanes[l].programmed_at[k])
        if (lanes[l].launched_at.exists(k) && lanes[l].launched_at[k] >= placed &&
            lanes[l].launched_at[k] <= fault_at)
          programmed = 1'b1;
      if (!programmed) begin
        rfdr_log::info($sformatf("ref: media fault at cycle %0d before lane %0d programmed a unit of %s",
                                 fault_at, l, g.describe()));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the first block of a generation, from the stored image for one placed behind another
  function bit generation_start(rfdr_ref_generation g, output bit [15:0] block);
    rfdr_ref_scan_result walked;
    rfdr_ref_report ignored;
    walked = null;
    if (walk_known) begin
      ignored = new();
      walked = walk(walk_block, walk_page, walk_epoch, 1'b0);
      log_check.check(walked, model, ignored);
    end
    return log_check.start_of(walked, model, g.index, -1, block);
  endfunction

  // HEAD in a media fault that came before any stripe was programmed on every active lane, until
  // the next mode command: page 0 of the faulted generation's first block
  function bit head_in_fault(output bit [15:0] block);
    if (model.restart_of == null) return 1'b0;
    return generation_start(model.restart_of, block);
  endfunction

  // firmware's resume writes HEAD as the end of the log of the scan just made
  virtual function void resumed(lsn_t lsn);
    model.resume(lsn);
    if (scanned_since_reset) model.set_head(scan_end_block, scan_end_page);
  endfunction

  function void set_head(bit [15:0] block, bit [7:0] page);
    model.set_head(block, page);
  endfunction

  // test controls

  function void set_checkpoint(bit [15:0] block, bit [15:0] epoch);
    ckpt_block = block;
    ckpt_epoch = epoch;
  endfunction

  function void set_walk_start(bit [15:0] block, bit [7:0] page, bit [15:0] epoch);
    walk_known = 1'b1;
    walk_block = block;
    walk_page  = page;
    walk_epoch = epoch;
  endfunction

  // generations so far leave the scope of later scans (their blocks are written over)
  function void forget_generations();
    foreach (model.generations[i]) model.generations[i].in_scope = 1'b0;
  endfunction

  function void declare_fault(lsn_t lsn);
    fault_declared = 1'b1;
    fault_lsn = lsn;
  endfunction

  // call before the mode command that resumes behind a corruption seen on reads only
  function void resume_behind_read_fault();
    resumed_generation = model.generations.size();
  endfunction

  function rfdr_ref_scan_result walk(bit [15:0] block, bit [7:0] page, bit [15:0] epoch,
                                     bit as_read);
    rfdr_ref_scanner scanner;
    scanner = make_scanner(as_read ? seen : stored);
    return scanner.run(block, page, epoch);
  endfunction

  // stripe, lane and unit byte of a stream byte of a walked stripe, following full stripes
  function bit locate(rfdr_ref_scan_result walked, int unsigned stripe, int unsigned offset,
                      output int unsigned lane, output int unsigned block,
                      output int unsigned page, output int unsigned unit_byte);
    while (stripe < walked.stripes.size() && offset >= walked.stripes[stripe].data.size()) begin
      offset -= walked.stripes[stripe].data.size();
      stripe++;
    end
    if (stripe >= walked.stripes.size()) return 1'b0;
    lane = offset % walked.stripes[stripe].lanes;
    unit_byte = offset / walked.stripes[stripe].lanes;
    block = walked.stripes[stripe].units[lane].block;
    page = walked.stripes[stripe].page;
    return 1'b1;
  endfunction

  // media

  function void check_media(bit [15:0] block, bit [7:0] page, bit [15:0] epoch,
                            rfdr_ref_report report);
    rfdr_ref_generation resumed;
    rfdr_ref_scan_result walked;
    bit [15:0] start_block;
    bit [15:0] head_block;
    bit [7:0] head_page;
    bit [15:0] head_epoch;
    if (resumed_generation < 0 || resumed_generation >= model.generations.size()) begin
      check_walk(block, page, epoch, 0, model.generations.size(), report, walked);
      return;
    end

    // up to the abandoned records, then the resumed generations from their first stripe
    resumed = model.generations[resumed_generation];
    check_walk(block, page, epoch, 0, resumed_generation, report, walked);
    if (resumed.from_head) begin
      head_block = resumed.head_block;
      head_page  = resumed.head_page;
    end else if (walked.stripes.size() != 0) begin
      // with no HEAD write, the head as the last stripe on the media leaves it
      head_block = walked.stripes[walked.stripes.size()-1].block;
      head_page  = walked.stripes[walked.stripes.size()-1].page;
      head_epoch = 0;
      geometry.step(head_block, head_page, head_epoch);
    end else begin
      report.fail($sformatf("media: %s resumed with no head written and no stripe before it",
                            resumed.describe()));
      return;
    end
    log_check.boundary(head_block, head_page, start_block);
    check_walk(start_block, 0, resumed.epoch, resumed_generation, model.generations.size(),
               report, walked);
  endfunction

  // one stored walk, held against the generations first to last - 1 only
  function void check_walk(bit [15:0] block, bit [7:0] page, bit [15:0] epoch, int first,
                           int last, rfdr_ref_report report, output rfdr_ref_scan_result walked);
    int unsigned earlier_findings;
    bit in_scope[$];
    foreach (model.generations[i]) begin
      in_scope.push_back(model.generations[i].in_scope);
      if (i < first || i >= last) model.generations[i].in_scope = 1'b0;
    end
    walked = walk(block, page, epoch, 1'b0);
    earlier_findings = report.count;
    log_check.check(walked, model, report);
    media_checks++;
    if (report.count == earlier_findings) begin
      check_commit_times(walked, report);
      check_commit_sources(walked, report);
    end
    foreach (in_scope[i]) model.generations[i].in_scope = in_scope[i];
  endfunction

  // the stream position of a barrier: behind its cover, behind a NEXT_LSN write with no append
  // since, or ahead of every record of its generation
  function lsn_t barrier_position(rfdr_ref_prediction p, rfdr_ref_generation g);
    if (p.has_cover && p.cover_generation == g) return p.result;
    if (p.written_before) return p.position;
    return g.first_lsn - 1;
  endfunction

  // A commit is placed only for a durable barrier that has no commit yet, so every commit must
  // take at least one. A barrier behind the commit's own cover may have been sequenced after the
  // commit, so the check takes one such barrier only when it needs it.
  function void check_commit_sources(rfdr_ref_scan_result walked, rfdr_ref_report report);
    foreach (model.generations[m]) begin
      rfdr_ref_generation g;
      lsn_t positions[$];
      int unsigned next;
      g = model.generations[m];
      if (!g.in_scope || g.matched < 0) continue;
      foreach (durable_issued[i])
        if (durable_issued_in[i] == g) positions.push_back(barrier_position(durable_issued[i], g));
      next = 0;
      foreach (walked.parsed[r]) begin
        rfdr_ref_record commit;
        int unsigned taken;
        commit = walked.parsed[r];
        if (commit.generation != g.matched || commit.rtype != RecCommit) continue;
        taken = 0;
        while (next < positions.size() && ref_lsn_before(positions[next], commit.lsn)) begin
          next++;
          taken++;
        end
        if (taken == 0 && next < positions.size() && positions[next] == commit.lsn) begin
          next++;
          taken++;
        end
        if (taken == 0)
          report.fail($sformatf(
                      "media: %s in %s covers no durable barrier (%0d of %0d sequenced barriers taken by earlier commits)",
                      commit.describe(), walked.stripes[commit.stripe_index].where(), next,
                      positions.size()));
      end
    end
  endfunction

  // a durable completion needs a commit that covers it programmed on every lane beforehand
  function void check_commit_times(rfdr_ref_scan_result walked, rfdr_ref_report report);
    foreach (durable_cmds[d]) begin
      rfdr_ref_prediction p;
      rfdr_cmd cmd;
      int cover_at;
      int commit_at;
      longint unsigned done_at;
      longint unsigned programmed;
      rfdr_ref_stripe_view stripe;
      p = durable_predictions[d];
      cmd = durable_cmds[d];
      if (!p.cover_generation.in_scope || p.cover_generation.matched < 0) continue;
      cover_at = -1;
      foreach (walked.parsed[i]) begin
        if (walked.parsed[i].generation == p.cover_generation.matched &&
            walked.parsed[i].host() && walked.parsed[i].lsn == p.result) begin
          cover_at = i;
          break;
        end
      end
      if (cover_at < 0) continue;
      commit_at = -1;
      for (int i = cover_at + 1; i < walked.parsed.size(); i++) begin
        if (walked.parsed[i].rtype == RecCommit && !ref_lsn_before(walked.parsed[i].lsn, p.result))
        begin
          commit_at = i;
          break;
        end
      end
      if (commit_at < 0) begin
        report.fail($sformatf("media: %s completed, but no commit after LSN 0x%08x is on the media",
                              cmd.describe(), p.result));
        continue;
      end
      stripe = walked.stripes[walked.parsed[commit_at].end_stripe];
      done_at = cmd.cq_cycle != 0 ? cmd.cq_cycle : cmd.done_cycle;
      programmed = 0;
      for (int unsigned lane = 0; lane < stripe.lanes; lane++) begin
        int unsigned k;
        k = lanes[lane].key(stripe.units[lane].block, stripe.page);
        if (!lanes[lane].programmed_at.exists(k)) continue;
        if (lanes[lane].programmed_at[k] > programmed) programmed = lanes[lane].programmed_at[k];
      end
      if (programmed > done_at)
        report.fail($sformatf(
                    "media: %s completed at cycle %0d, its commit in %s was programmed at %0d",
                    cmd.describe(), done_at, stripe.where(), programmed));
    end
  endfunction

  // scans

  function void check_scan(rfdr_cmd scan, rfdr_ref_report report);
    rfdr_ref_scanner scanner;
    rfdr_ref_scan_result r;
    bit [15:0] block;
    bit [7:0] page;
    bit [15:0] epoch;
    addr_t result;
    addr_t dest;
    logic [31:0] word[8];
    string what;
    what = scan.describe();
    if (scan.desc.w1[0]) begin
      block = scan.desc.w5[15:0];
      page  = scan.desc.w5[23:16];
      epoch = scan.desc.w6[15:0];
    end else begin
      block = ckpt_block;
      page  = 0;
      epoch = ckpt_epoch;
    end

    // the log as stored must be what the descriptors made
    if (!media_unchecked) check_media(block, page, epoch, report);

    // the scan as the block reads the lanes
    scanner = make_scanner(seen);
    r = scanner.run(block, page, epoch);
    r.status = scan.expect_status == StsWriteError ? StsWriteError : StsOk;
    last_prediction = r;
    scans_checked++;
    rfdr_log::info({"ref: scan prediction: ", r.summary()});
    result = scan.desc.w3;
    dest = scan.desc.w2;
    for (int i = 0; i < 8; i++) word[i] = mem.read32(result + 4 * i);
    scanned_since_reset = 1'b1;
    scan_end_block = word[6][15:0];
    scan_end_page = word[6][23:16];

    if (scan.cpl.w3 != r.completion_w3())
      report.fail($sformatf("scan: %s completion word 3 0x%08x, predicted 0x%08x", what,
                            scan.cpl.w3, r.completion_w3()), "ref:scan_prediction");
    if (scan.cpl.result != r.tail)
      report.fail($sformatf("scan: %s durable tail 0x%08x, predicted 0x%08x", what,
                            scan.cpl.result, r.tail), "ref:scan_prediction");
    if (scan.cpl.w2 != r.last_lsn)
      report.fail($sformatf("scan: %s last recovered LSN 0x%08x, predicted 0x%08x", what,
                            scan.cpl.w2, r.last_lsn), "ref:scan_prediction");
    for (int w = 0; w < 8; w++) begin
      if (word[w] != r.word(w))
        report.fail($sformatf("scan: %s result word %0d is 0x%08x, predicted 0x%08x", what, w,
                              word[w], r.word(w)), "ref:scan_prediction");
    end

    // gap list: the predicted entries, and nothing written after them
    for (int unsigned i = 0; i < r.listed(); i++) begin
      rfdr_ref_gap g;
      logic [31:0] entry[4];
      g = r.entries[i];
      for (int w = 0; w < 4; w++) entry[w] = mem.read32(result + ResultBytes + GapEntryBytes * i + 4 * w);
      if (entry[2] != {23'd0, g.closed, g.cause} || entry[3] != {8'd0, g.page, g.block})
        report.fail($sformatf(
                    "scan: %s gap entry %0d is cause %0d closed %0d at %0d/%0d, predicted %s",
                    what, i, entry[2][7:0], entry[2][8], entry[3][15:0], entry[3][23:16],
                    g.describe()), "ref:scan_prediction");
      if (g.first_fixed && entry[0] != g.first_lsn)
        report.fail($sformatf("scan: %s gap entry %0d first missing LSN 0x%08x, predicted %s",
                              what, i, entry[0], g.describe()), "ref:scan_prediction");
      if (g.last_fixed && entry[1] != g.last_lsn)
        report.fail($sformatf("scan: %s gap entry %0d last missing LSN 0x%08x, predicted %s",
                              what, i, entry[1], g.describe()), "ref:scan_prediction");
      if (!g.last_fixed && entry[1] != 32'hFFFF_FFFF && ref_lsn_before(entry[1], entry[0]))
        report.fail($sformatf("scan: %s gap entry %0d range 0x%08x..0x%08x runs backwards", what,
                              i, entry[0], entry[1]), "ref:scan_prediction");
    end
    if (r.listed() < MaxGapEntries) begin
      addr_t after;
      after = result + ResultBytes + GapEntryBytes * r.listed();
      for (int w = 0; w < 4; w++) begin
        if (mem.read32(after + 4 * w) != 32'hEEEE_EEEE) begin
          report.fail($sformatf("scan: %s wrote gap entry %0d, %0d predicted", what, r.listed(),
                                r.listed()), "ref:scan_prediction");
          break;
        end
      end
    end

    // gap causes as written
    for (int unsigned i = 0; i < r.listed(); i++) begin
      logic [31:0] cause_word;
      cause_word = mem.read32(result + ResultBytes + GapEntryBytes * i + 8);
      rfdr_coverage::get().gap(cause_word[7:0], cause_word[8]);
    end

    // replayed bytes, except where a write burst failed
    for (int unsigned i = 0; i < r.replay.size(); i++) begin
      logic [7:0] value;
      if (rfdr_host_mem::in_ranges(mem.failed_writes, dest + i, dest + i + 1)) continue;
      value = mem.read_byte(dest + i);
      if (value != r.replay[i]) begin
        report.fail($sformatf("scan: %s replay byte %0d (0x%08x) is 0x%02x, predicted 0x%02x",
                              what, i, dest + i, value, r.replay[i]), "ref:scan_prediction");
        break;
      end
    end

    if (scan.cpl.status == StsOk) check_invariants(scan, report);
  endfunction

  // the requirements' invariants, on what the block wrote
  function void check_invariants(rfdr_cmd scan, rfdr_ref_report report);
    addr_t dest;
    addr_t result;
    addr_t addr;
    int unsigned count;
    int host_at[lsn_t];
    ref_bytes_t payloads[$];
    logic [7:0] idents[$];
    bit any;
    lsn_t last;
    string what;
    what = scan.describe();
    dest = scan.desc.w2;
    result = scan.desc.w3;
    count = mem.read32(result + 12);
    addr = dest;
    any = 1'b0;
    for (int unsigned r = 0; r < count; r++) begin
      bytes_t header;
      ref_bytes_t payload;
      logic [55:0] fields;
      lsn_t lsn;
      logic [15:0] len;
      header = mem.read_bytes(addr, 8);
      for (int i = 0; i < 7; i++) fields[8*i+:8] = header[i];
      lsn = fields[55:24];
      len = fields[23:8];
      if (header[7] != rfdr_ref_secded::check(fields)) begin
        report.fail($sformatf("invariant: %s record %0d has a bad check byte", what, r));
        return;
      end
      for (int unsigned i = 0; i < len; i++) payload.push_back(mem.read_byte(addr + 8 + i));
      if (fields[3:0] <= 4'hB) begin
        // recovered in LSN order, no LSN twice or skipped
        if (any && lsn != last + 1 && !fault_drop_listed(result, last + 1, lsn - 1)) begin
          report.fail($sformatf("invariant: %s replays LSN 0x%08x after 0x%08x", what, lsn, last));
          return;
        end
        any = 1'b1;
        last = lsn;
        host_at[lsn] = payloads.size();
        payloads.push_back(payload);
        idents.push_back(fields[7:0]);
      end
      addr += (8 + len + 7) & ~32'd7;
    end

    // every record an acknowledged durable barrier covers, bit-exact
    foreach (model.generations[g]) begin
      rfdr_ref_generation gen;
      gen = model.generations[g];
      if (!gen.in_scope) continue;
      for (int unsigned i = 0; i < gen.durable_upto; i++) begin
        rfdr_ref_record want;
        want = gen.hosts[i];
        if (fault_declared && !ref_lsn_before(want.lsn, fault_lsn)) break;
        if (!host_at.exists(want.lsn)) begin
          report.fail($sformatf(
                      "invariant: %s lost LSN 0x%08x of %s, covered by an acknowledged durable barrier",
                      what, want.lsn, gen.describe()), "ref:durable_lost");
          break;
        end
        if (idents[host_at[want.lsn]] != {want.stream, want.rtype} ||
            payloads[host_at[want.lsn]] != want.payload) begin
          report.fail($sformatf("invariant: %s replays durable LSN 0x%08x with other contents",
                                what, want.lsn));
          break;
        end
      end
    end

    // nothing past the first gap
    if (mem.read32(result + 20) != 0 && any) begin
      logic [31:0] counts;
      counts = mem.read32(result + 20);
      for (int unsigned i = 0; i < MaxGapEntries && i < counts[31:16]; i++) begin
        logic [31:0] cause_word;
        cause_word = mem.read32(result + ResultBytes + GapEntryBytes * i + 8);
        if (cause_word[8]) continue;
        if (mem.read32(result + ResultBytes + GapEntryBytes * i) != last + 1)
          report.fail($sformatf(
                      "invariant: %s first gap starts at LSN 0x%08x, the replay ends at 0x%08x",
                      what, mem.read32(result + ResultBytes + GapEntryBytes * i), last));
        break;
      end
    end
  endfunction

  function bit fault_drop_listed(addr_t result, lsn_t first, lsn_t last);
    logic [31:0] counts;
    counts = mem.read32(result + 20);
    for (int unsigned i = 0; i < MaxGapEntries && i < counts[31:16]; i++) begin
      addr_t entry;
      logic [31:0] cause_word;
      entry = result + ResultBytes + GapEntryBytes * i;
      cause_word = mem.read32(entry + 8);
      if (cause_word[7:0] == CauseFaultDrop && cause_word[8] && mem.read32(entry) == first &&
          mem.read32(entry + 4) == last)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // every programmed page with its decoded trailer, for a case report
  function void dump_media();
    foreach (lanes[lane]) begin
      foreach (lanes[lane].store[k]) begin
        ref_bytes_t bytes;
        rfdr_ref_trailer t;
        bytes = stored.read_page(lane, k >> 16, k & 8'hFF);
        t = rfdr_ref_trailer::parse(bytes, UnitBodyBytes);
        rfdr_log::info($sformatf("ref: lane %0d block %0d page %0d: %s%s", lane, k >> 16,
                                 k & 8'hFF, t.describe(), ref_when(!t.decodes, " (undecodable)")));
      end
    end
  endfunction

  // end of test: the media as left, and the crc cross-check
  task finish();
    rfdr_ref_report report;
    int unsigned waited;
    report = new();
    waited = 0;
    while (waited < 10000) begin
      bit busy;
      busy = 1'b0;
      foreach (lanes[i]) if (lanes[i].program_active) busy = 1'b1;
      if (!busy) break;
      @(posedge lanes[0].vif.clk_i);
      waited++;
    end
    if ($test$plusargs("ref_dump")) dump_media();
    if (walk_known && !media_unchecked) check_media(walk_block, walk_page, walk_epoch, report);
    if (rfdr_ref_crc::mismatches != 0) report.fail({"crc: ", rfdr_ref_crc::first_mismatch});
    flush(report);
    rfdr_log::info($sformatf(
                   "ref: %0d scans predicted, %0d media checks, %0d durable completions, %0d crcs cross-checked with zlib",
                   scans_checked, media_checks, durable_acks, rfdr_ref_crc::uses));
  endtask
endclass
