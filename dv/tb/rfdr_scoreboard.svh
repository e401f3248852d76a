class rfdr_cmd;
  desc_t desc;
  int unsigned seq;
  bytes_t payload;
  bytes_t stored;
  int expect_status = -1;
  bit takes_lsn;
  lsn_t lsn;
  bit has_cover;
  lsn_t cover_lsn;
  rfdr_cmd cover_cmd;
  mode_t prev_mode;
  bit done;
  cpl_t cpl;
  longint unsigned submit_cycle;
  longint unsigned cq_cycle;
  // place among the completions written to the ring, from 1
  longint unsigned cq_index;
  longint unsigned done_cycle;

  // submitted while a media fault was due: MEDIA_ERROR is also a valid outcome
  bit may_fault;
  bit faulted;

  // may complete NO_GENERATION, and the state it changed to undo if it does
  bit may_refuse;
  bit prev_have_last;
  rfdr_cmd prev_last_append;

  // abort marker of a failed append
  bit marker_due;
  bit marker_replayed;
  lsn_t marker_bound;
  int unsigned marker_seq;

  function logic [3:0] opcode();
    return desc.opcode[3:0];
  endfunction

  function string describe();
    case (desc.opcode)
      OpAppend:
      return $sformatf(
          "append tag %0d stream %0d type 0x%0x len %0d",
          desc.tag,
          desc.ident[7:4],
          desc.ident[3:0],
          desc.w1[15:0]
      );
      OpDurable: return $sformatf("durable barrier tag %0d", desc.tag);
      OpLazy: return $sformatf("lazy barrier tag %0d", desc.tag);
      OpMode: return $sformatf("mode tag %0d lanes %0d", desc.tag, desc.w1[2:0]);
      OpScan: return $sformatf("scan tag %0d", desc.tag);
      default: return $sformatf("opcode 0x%02x tag %0d", desc.opcode, desc.tag);
    endcase
  endfunction
endclass

// hooks for a model that predicts more than this scoreboard does
class rfdr_checker;
  virtual function void submitted(rfdr_cmd cmd);
  endfunction
  virtual function void completed(rfdr_cmd cmd);
  endfunction
  virtual function void reset();
  endfunction
  virtual function void resumed(lsn_t lsn);
  endfunction
  virtual function void refused(rfdr_cmd cmd);
  endfunction
endclass

typedef struct {
  bit durable;
  longint unsigned cycles;
  int unsigned cover_len;
  longint unsigned at;
  rfdr_cmd barrier;
} rfdr_latency_t;

class rfdr_scoreboard;
  // a host record never ends in the last 11 bytes of a stripe
  localparam int unsigned StripeEndRoom = 12;

  rfdr_host_mem mem;
  rfdr_checker checkers[$];

  // prediction state since the last reset
  int unsigned seq;
  lsn_t next_lsn;
  bit have_last;
  rfdr_cmd last_append;
  mode_t mode;
  rfdr_cmd outstanding[int unsigned];
  rfdr_cmd barriers[$];

  // the log as appended, kept across resets
  rfdr_cmd records[lsn_t];
  bit log_any;
  lsn_t log_last;
  bit durable_valid;
  lsn_t durable_lsn;
  bit durable_any;
  int unsigned durable_seq;

  // measurements
  rfdr_latency_t latencies[$];
  rfdr_cmd appended[$];
  bit keep_appended = 1'b1;
  int unsigned completions;
  longint unsigned landings;
  int unsigned status_count[int unsigned];

  // media fault: commands submitted in the window may complete with MEDIA_ERROR, appends as a
  // suffix in submission order and barriers as a suffix in issue order
  bit fault_window;
  rfdr_cmd window_cmds[$];
  rfdr_cmd window_last_append;
  bit window_have_last;
  int ok_append_seq = -1;
  int err_append_seq = -1;
  int ok_barrier_seq = -1;
  int err_barrier_seq = -1;
  // first LSNs of generations started after a fault
  lsn_t fault_resume[$];
  // commands up to here were sequenced before the last settled fault
  bit fault_settled;
  int unsigned settled_seq;

  // From reset or the end of a generation until the next mode command, records wait in the
  // staging window. staged_bytes counts their records with no alignment, and commits_behind says
  // that a durable barrier has been posted since, whose commit can close a stripe.
  bit no_generation;
  int unsigned staged_bytes;
  bit commits_behind;

  function new(rfdr_host_mem mem);
    this.mem = mem;
    reset();
  endfunction

  static function mode_t reset_mode();
    mode_t m;
    m.lanes = 3'd1;
    m.segment_kib = 16'd256;
    m.group_commit = 32'd0;
    m.epoch = 16'd0;
    return m;
  endfunction

  static function bit mode_ok(logic [2:0] lanes, logic [15:0] segment_kib);
    int unsigned blocks;
    if (lanes < 1 || lanes > TbCfg.Lanes) return 1'b0;
    if (segment_kib == 0 || segment_kib % 256 != 0) return 1'b0;
    blocks = segment_kib / 256;
    return (blocks & (blocks - 1)) == 0;
  endfunction

  // a reset loses every command in flight
  function void reset();
    foreach (outstanding[tag]) bound_marker(outstanding[tag]);
    outstanding.delete();
    barriers.delete();
    next_lsn = 0;
    have_last = 1'b0;
    last_append = null;
    mode = reset_mode();
    no_generation = 1'b1;
    staged_bytes = 0;
    commits_behind = 1'b0;
    foreach (checkers[i]) checkers[i].reset();
  endfunction

  // a HEAD or NEXT_LSN write on a quiesced log ended the generation
  function void end_generation();
    no_generation = 1'b1;
    staged_bytes = 0;
    commits_behind = 1'b0;
  endfunction

  // The window ends at most two whole stripes (at the lane count MODE reads) past the last stripe
  // programmed, so a record whose unaligned end lies beyond that is refused. A stripe closed early
  // by an end-of-burst record may count as one of the two, and the sequencer may close a stripe
  // ahead of a record that does not fit in it, so a record is sure to be staged only within the
  // first stripe and before any commit. Between the two bounds either outcome is accepted.
  function void judge_window(rfdr_cmd cmd);
    int unsigned stripe;
    int unsigned record_end;
    int unsigned durables;
    stripe = mode.lanes * UnitBodyBytes;
    case (cmd.desc.opcode)
      OpAppend: begin
        if (cmd.desc.ident[3:0] >= RecCommit) return;
        record_end = staged_bytes + RecOverhead + cmd.desc.w1[15:0];
        if (record_end > 2 * stripe) cmd.expect_status = StsNoGeneration;
        else if (commits_behind || record_end + StripeEndRoom > stripe) cmd.may_refuse = 1'b1;
      end
      OpDurable, OpLazy: begin
        // durable barriers cannot complete before a generation opens, lazy ones can
        durables = 0;
        foreach (barriers[i]) if (barriers[i].desc.opcode == OpDurable) durables++;
        if (durables >= TbCfg.BarrierSlots) cmd.expect_status = StsNoGeneration;
        else if (barriers.size() >= TbCfg.BarrierSlots) cmd.may_refuse = 1'b1;
        if (cmd.desc.opcode == OpDurable && cmd.expect_status < 0) commits_behind = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // A command the window or the barrier slots may refuse was refused. Its LSN can be taken back
  // only while nothing has been submitted behind it, so tests wait for such an append.
  function void withdraw(rfdr_cmd cmd);
    if (cmd.desc.opcode == OpAppend && cmd.takes_lsn && cmd.seq + 1 != seq) begin
      rfdr_log::error($sformatf("sb: %s completes NO_GENERATION after %0d later commands were predicted",
                                cmd.describe(), seq - cmd.seq - 1));
      return;
    end
    cmd.expect_status = StsNoGeneration;
    foreach (checkers[i]) checkers[i].refused(cmd);
    if (cmd.desc.opcode != OpAppend) begin
      foreach (barriers[i]) if (barriers[i] == cmd) begin
        barriers.delete(i);
        break;
      end
      cmd.has_cover = 1'b0;
      cmd.cover_lsn = 32'h0;
      cmd.cover_cmd = null;
      return;
    end
    if (!cmd.takes_lsn) return;
    records.delete(cmd.lsn);
    next_lsn = cmd.lsn;
    have_last = cmd.prev_have_last;
    last_append = cmd.prev_last_append;
    log_last = next_lsn - 1;
    log_any = records.exists(log_last);
    if (keep_appended && appended.size() != 0 && appended[$] == cmd) void'(appended.pop_back());
    staged_bytes -= RecOverhead + cmd.desc.w1[15:0];
    cmd.takes_lsn = 1'b0;
  endfunction

  // firmware has set NEXT_LSN after a scan: LSNs from there on are issued again
  function void resume(lsn_t lsn);
    lsn_t stale[$];
    next_lsn = lsn;
    foreach (records[k]) if (!rfdr_lsn_before(k, lsn)) stale.push_back(k);
    foreach (stale[i]) records.delete(stale[i]);
    // a marker the last scan did not replay was lost with the torn end, and new records follow it
    foreach (records[k]) begin
      if (!records[k].marker_due) continue;
      if (!records[k].marker_replayed) records[k].marker_due = 1'b0;
      else if (!rfdr_lsn_before(records[k].marker_bound, lsn)) records[k].marker_bound = lsn - 1;
    end
    log_any  = records.exists(lsn - 1);
    log_last = lsn - 1;
    // a barrier has no cover until an append follows the write
    have_last = 1'b0;
    last_append = null;
    foreach (checkers[i]) checkers[i].resumed(lsn);
  endfunction

  function void submitted(rfdr_cmd cmd);
    cmd.seq = seq++;
    cmd.submit_cycle = rfdr_log::now();
    if (outstanding.exists(cmd.desc.tag))
      rfdr_log::error($sformatf("sb: tag %0d reused while outstanding", cmd.desc.tag));
    outstanding[cmd.desc.tag] = cmd;
    if (fault_window && cmd.expect_status < 0 &&
        cmd.desc.opcode inside {OpAppend, OpDurable, OpLazy}) begin
      if (window_cmds.size() == 0) begin
        window_have_last = have_last;
        window_last_append = last_append;
      end
      cmd.may_fault = 1'b1;
      window_cmds.push_back(cmd);
    end
    if (no_generation && !fault_window && cmd.expect_status < 0) judge_window(cmd);
    // checkers see the command before this scoreboard fills in its own expectations
    foreach (checkers[i]) checkers[i].submitted(cmd);
    case (cmd.desc.opcode)
      OpAppend: begin
        predict_append(cmd);
        rfdr_coverage::get().append(cmd.desc.w1[15:0], cmd.desc.w2);
      end
      OpDurable, OpLazy: begin
        if (cmd.expect_status < 0) cmd.expect_status = StsOk;
        if (cmd.expect_status == StsNoGeneration) return;
        cmd.has_cover = have_last;
        cmd.cover_lsn = have_last ? last_append.lsn : 32'h0;
        cmd.cover_cmd = last_append;
        barriers.push_back(cmd);
        rfdr_coverage::get().barrier(cmd.desc.opcode == OpDurable, barriers.size());
      end
      OpMode: begin
        cmd.prev_mode = mode;
        if (cmd.expect_status < 0)
          cmd.expect_status = mode_ok(cmd.desc.w1[2:0], cmd.desc.w1[31:16]) ? StsOk : StsBadMode;
        if (cmd.expect_status == StsOk) begin
          no_generation = 1'b0;
          mode.lanes = cmd.desc.w1[2:0];
          mode.segment_kib = cmd.desc.w1[31:16];
          mode.group_commit = cmd.desc.w2;
          mode.epoch = cmd.desc.w3[15:0];
        end
      end
      OpScan:   if (cmd.expect_status < 0) cmd.expect_status = StsOk;
      default:  if (cmd.expect_status < 0) cmd.expect_status = StsBadOpcode;
    endcase
  endfunction

  function void predict_append(rfdr_cmd cmd);
    bit failed;
    addr_t addr;
    addr = cmd.desc.w2;
    cmd.stored = cmd.payload;
    failed = 1'b0;
    foreach (cmd.payload[i]) begin
      if (mem.read_beat_fails(addr + i)) begin
        cmd.stored[i] = 8'h00;
        failed = 1'b1;
      end
    end
    if (cmd.expect_status < 0) begin
      if (cmd.desc.ident[3:0] >= RecCommit) cmd.expect_status = StsReservedType;
      else if (failed) cmd.expect_status = StsReadError;
      else cmd.expect_status = StsOk;
    end
    cmd.takes_lsn = (cmd.expect_status == StsOk || cmd.expect_status == StsReadError);
    cmd.prev_have_last = have_last;
    cmd.prev_last_append = last_append;
    if (cmd.takes_lsn && no_generation) staged_bytes += RecOverhead + cmd.desc.w1[15:0];
    if (cmd.takes_lsn) begin
      cmd.lsn = next_lsn++;
      have_last = 1'b1;
      last_append = cmd;
      records[cmd.lsn] = cmd;
      log_any = 1'b1;
      log_last = cmd.lsn;
      if (keep_appended) appended.push_back(cmd);
    end
  endfunction

  // the completion monitor saw the entry land in host memory
  function void landed(logic [15:0] tag, longint unsigned cycle);
    landings++;
    if (outstanding.exists(tag) && outstanding[tag].cq_cycle == 0) begin
      outstanding[tag].cq_cycle = cycle;
      outstanding[tag].cq_index = landings;
    end
  endfunction

  function void completed(cpl_t cpl);
    rfdr_cmd cmd;
    string   what;
    completions++;
    if (!outstanding.exists(cpl.tag)) begin
      rfdr_log::error($sformatf(
                      "sb: completion with tag %0d matches no outstanding descriptor (status %s)",
                      cpl.tag,
                      rfdr_status_name(
                          cpl.status
                      )
                      ));
      return;
    end
    cmd = outstanding[cpl.tag];
    outstanding.delete(cpl.tag);
    bound_marker(cmd);
    cmd.done = 1'b1;
    cmd.cpl = cpl;
    cmd.done_cycle = rfdr_log::now();
    what = cmd.describe();
    rfdr_coverage::get().completion(cpl.status);
    if (status_count.exists(cpl.status)) status_count[cpl.status]++;
    else status_count[cpl.status] = 1;
    rfdr_log::debug(
        $sformatf(
        "sb: %s completes %s result 0x%08x", what, rfdr_status_name(cpl.status), cpl.result));

    if (cpl.opcode != cmd.opcode())
      rfdr_log::error($sformatf("sb: %s completes with opcode %0d", what, cpl.opcode));
    if (cmd.may_refuse && cpl.status == StsNoGeneration) withdraw(cmd);
    if (cmd.may_fault && !window_outcome(cmd)) begin
      foreach (checkers[i]) checkers[i].completed(cmd);
      return;
    end
    if (cmd.expect_status >= 0 && cpl.status != cmd.expect_status)
      rfdr_log::error($sformatf(
                      "sb: %s completes %s, expected %s",
                      what,
                      rfdr_status_name(
                          cpl.status
                      ),
                      rfdr_status_name(
                          cmd.expect_status
                      )
                      ));

    case (cmd.desc.opcode)
      OpAppend: begin
        if (cpl.result != (cmd.takes_lsn ? cmd.lsn : 32'h0))
          rfdr_log::error($sformatf(
                          "sb: %s completes with LSN 0x%08x, expected 0x%08x",
                          what,
                          cpl.result,
                          cmd.takes_lsn ? cmd.lsn : 32'h0
                          ));
        if (cpl.w2 != 0 || cpl.w3 != 0)
          rfdr_log::error($sformatf("sb: %s extra words not zero", what));
      end
      OpDurable, OpLazy: check_barrier(cmd);
      OpMode: begin
        if (cpl.status == StsOk) begin
          rfdr_coverage::get().mode(cmd.desc.w1[2:0]);
          if (cpl.result != {cmd.prev_mode.segment_kib, 13'd0, cmd.prev_mode.lanes} ||
              cpl.w2 != cmd.prev_mode.group_commit || cpl.w3 != {16'd0, cmd.prev_mode.epoch})
            rfdr_log::error($sformatf(
                            "sb: %s returns 0x%08x 0x%08x 0x%08x, expected previous mode 0x%08x 0x%08x 0x%08x",
                            what,
                            cpl.result,
                            cpl.w2,
                            cpl.w3,
                            {
                              cmd.prev_mode.segment_kib, 13'd0, cmd.prev_mode.lanes
                            },
                            cmd.prev_mode.group_commit,
                            {
                              16'd0, cmd.prev_mode.epoch
                            }
                            ));
        end
      end
      default: ;
    endcase
    foreach (checkers[i]) checkers[i].completed(cmd);
  endfunction

  function void check_barrier(rfdr_cmd cmd);
    string what;
    what = cmd.describe();
    // refused at once, with no cover and outside the issue order
    if (cmd.expect_status == StsNoGeneration) begin
      if (cmd.cpl.result != 0 || cmd.cpl.w2 != 0 || cmd.cpl.w3 != 0)
        rfdr_log::error($sformatf("sb: %s completes NO_GENERATION with 0x%08x 0x%08x 0x%08x",
                                  what, cmd.cpl.result, cmd.cpl.w2, cmd.cpl.w3));
      return;
    end
    if (barriers.size() == 0 || barriers[0] != cmd) begin
      rfdr_log::error($sformatf(
                      "sb: %s completes out of issue order (oldest pending is %s)",
                      what,
                      barriers.size() ? barriers[0].describe() : "none"
                      ));
      foreach (barriers[i]) if (barriers[i] == cmd) barriers.delete(i);
    end else begin
      void'(barriers.pop_front());
    end
    if (cmd.cpl.result != cmd.cover_lsn)
      rfdr_log::error(
          $sformatf(
          "sb: %s returns cover_lsn 0x%08x, expected 0x%08x", what, cmd.cpl.result, cmd.cover_lsn));
    if (cmd.cpl.w2 != 0 || cmd.cpl.w3 != 0)
      rfdr_log::error($sformatf("sb: %s extra words not zero", what));
    foreach (outstanding[tag]) begin
      if (outstanding[tag].takes_lsn && outstanding[tag].seq < cmd.seq)
        rfdr_log::error(
            $sformatf("sb: %s completes before the %s it covers", what, outstanding[tag].describe()
            ));
    end
    if (cmd.has_cover && cmd.cover_cmd.cq_cycle != 0 && cmd.cq_cycle != 0) begin
      rfdr_latency_t lat;
      lat.durable = (cmd.desc.opcode == OpDurable);
      lat.cycles = cmd.cq_cycle - cmd.cover_cmd.cq_cycle;
      lat.cover_len = cmd.cover_cmd.desc.w1[15:0];
      lat.at = cmd.cq_cycle;
      lat.barrier = cmd;
      latencies.push_back(lat);
    end
    if (cmd.desc.opcode == OpDurable && cmd.cpl.status == StsOk) begin
      durable_any = 1'b1;
      durable_seq = cmd.seq;
    end
    if (cmd.desc.opcode == OpDurable && cmd.cpl.status == StsOk && cmd.has_cover &&
        !(fault_settled && cmd.cover_cmd != null && cmd.cover_cmd.seq < settled_seq)) begin
      durable_valid = 1'b1;
      durable_lsn   = cmd.cover_lsn;
    end
  endfunction

  // a window command's outcome; returns 0 when the command faulted and is settled later
  function bit window_outcome(rfdr_cmd cmd);
    bit is_append;
    is_append = (cmd.desc.opcode == OpAppend);
    if (cmd.cpl.status == StsMediaError) begin
      cmd.faulted = 1'b1;
      if (is_append) begin
        if (err_append_seq < 0 || int'(cmd.seq) < err_append_seq) err_append_seq = cmd.seq;
        if (cmd.cpl.result != 0 || cmd.cpl.w2 != 0 || cmd.cpl.w3 != 0)
          rfdr_log::error($sformatf("sb: %s completes MEDIA_ERROR with result 0x%08x 0x%08x 0x%08x",
                                    cmd.describe(), cmd.cpl.result, cmd.cpl.w2, cmd.cpl.w3));
      end else begin
        if (err_barrier_seq < 0 || int'(cmd.seq) < err_barrier_seq) err_barrier_seq = cmd.seq;
        if (barriers.size() == 0 || barriers[0] != cmd)
          rfdr_log::error($sformatf("sb: %s completes out of issue order", cmd.describe()));
        foreach (barriers[i]) if (barriers[i] == cmd) begin
          barriers.delete(i);
          break;
        end
        foreach (outstanding[tag]) begin
          if (outstanding[tag].desc.opcode == OpAppend && outstanding[tag].seq < cmd.seq)
            rfdr_log::error($sformatf("sb: %s completes before the %s it covers", cmd.describe(),
                                      outstanding[tag].describe()));
        end
      end
    end else if (cmd.cpl.status == cmd.expect_status) begin
      if (is_append && int'(cmd.seq) > ok_append_seq) ok_append_seq = cmd.seq;
      if (!is_append && int'(cmd.seq) > ok_barrier_seq) ok_barrier_seq = cmd.seq;
    end
    if (err_append_seq >= 0 && ok_append_seq > err_append_seq)
      rfdr_log::error($sformatf("sb: an append completed OK after an earlier one completed MEDIA_ERROR (%s)",
                                cmd.describe()));
    if (err_barrier_seq >= 0 && ok_barrier_seq > err_barrier_seq)
      rfdr_log::error($sformatf("sb: a barrier completed OK after an earlier one completed MEDIA_ERROR (%s)",
                                cmd.describe()));
    return !cmd.faulted;
  endfunction

  // every window command has completed: the faulted appends took no LSN, and a faulted
  // barrier's cover is the last append before it that kept its LSN
  function void settle_fault();
    lsn_t first_dropped;
    bit any_dropped;
    bit kept;
    rfdr_cmd last_kept;
    fault_window = 1'b0;
    fault_settled = 1'b1;
    settled_seq = seq;
    any_dropped = 1'b0;
    kept = window_have_last;
    last_kept = window_last_append;
    foreach (window_cmds[i]) begin
      rfdr_cmd cmd;
      cmd = window_cmds[i];
      if (!cmd.done) begin
        rfdr_log::error($sformatf("sb: %s has no completion after the media fault", cmd.describe()));
        continue;
      end
      if (cmd.desc.opcode == OpAppend) begin
        if (cmd.faulted && cmd.takes_lsn) begin
          if (!any_dropped) first_dropped = cmd.lsn;
          any_dropped = 1'b1;
          records.delete(cmd.lsn);
          cmd.takes_lsn = 1'b0;
        end else if (cmd.takes_lsn) begin
          kept = 1'b1;
          last_kept = cmd;
        end
      end else if (cmd.faulted) begin
        lsn_t cover_lsn;
        cover_lsn = kept ? last_kept.lsn : 32'h0;
        if (cmd.cpl.result != cover_lsn || cmd.cpl.w2 != 0 || cmd.cpl.w3 != 0)
          rfdr_log::error($sformatf("sb: %s completes MEDIA_ERROR with 0x%08x 0x%08x 0x%08x, expected cover_lsn 0x%08x",
                                    cmd.describe(), cmd.cpl.result, cmd.cpl.w2, cmd.cpl.w3, cover_lsn));
      end
    end
    if (any_dropped) next_lsn = first_dropped;
    have_last = kept;
    last_append = last_kept;
    log_last = next_lsn - 1;
    window_cmds.delete();
    ok_append_seq = -1;
    err_append_seq = -1;
    ok_barrier_seq = -1;
    err_barrier_seq = -1;
  endfunction

  // the generation after a fault starts at next_lsn; the replay may jump to it from any earlier
  // record, because the durable check bounds what the jump may leave out
  function void resumed_after_fault(lsn_t first);
    fault_resume.push_back(first);
  endfunction

  function bit jump_allowed(lsn_t from_lsn, lsn_t to_lsn);
    foreach (fault_resume[i]) if (fault_resume[i] == to_lsn && rfdr_lsn_before(from_lsn, to_lsn)) return 1'b1;
    return 1'b0;
  endfunction

  // The marker is sequenced once the payload read fails, which is before the completion is
  // posted or the reset that loses it, so it lies behind no host record issued after that point
  // and ahead of every barrier submitted after it.
  function void bound_marker(rfdr_cmd cmd);
    if (cmd.desc.opcode != OpAppend || !cmd.takes_lsn || cmd.expect_status != StsReadError ||
        cmd.marker_due)
      return;
    cmd.marker_due = 1'b1;
    cmd.marker_bound = next_lsn - 1;
    cmd.marker_seq = seq;
  endfunction

  // a power cut may lose a marker that only the replay's torn end or no durable barrier followed
  function bit marker_required(rfdr_cmd rec, lsn_t last_host);
    if (!rec.marker_due) return 1'b0;
    if (rfdr_lsn_before(rec.marker_bound, last_host)) return 1'b1;
    return durable_any && durable_seq >= rec.marker_seq;
  endfunction

  function int unsigned pending();
    return outstanding.size();
  endfunction

  function void check_drained(string when);
    if (outstanding.size() != 0) begin
      foreach (outstanding[tag]) begin
        rfdr_log::error($sformatf("sb: %s: %s has no completion", when, outstanding[tag].describe()
                        ));
        break;
      end
    end
  endfunction

  // scan output against the appended records: records replayed from first_lsn on, in LSN order, bit-exact
  function void check_scan(rfdr_cmd scan, lsn_t first_lsn, bit clean, rfdr_range_t scan_writes[$]);
    logic [31:0] word[8];
    addr_t dest;
    addr_t result;
    addr_t addr;
    bit any_host;
    lsn_t last_host;
    int unsigned gap_count;
    addr_t replay_end;
    string what;
    what   = scan.describe();
    dest   = scan.desc.w2;
    result = scan.desc.w3;
    for (int i = 0; i < 8; i++) word[i] = mem.read32(result + 4 * i);
    rfdr_log::info($sformatf(
                   "scan result: status %s tail 0x%08x last 0x%08x records %0d bytes %0d gaps %0d end %0d/%0d flags 0x%0x",
                   rfdr_status_name(
                       word[0][7:0]
                   ),
                   word[1],
                   word[2],
                   word[3],
                   word[4],
                   word[5],
                   word[6][15:0],
                   word[6][23:16],
                   word[7][17:16]
                   ));
    if (scan.cpl.status != StsOk) return;

    // result block against the completion
    if (word[0] != {24'd0, scan.cpl.status})
      rfdr_log::error($sformatf("scan: result status 0x%08x", word[0]));
    if (word[1] != scan.cpl.result || word[2] != scan.cpl.w2)
      rfdr_log::error($sformatf(
                      "scan: result tail 0x%08x last 0x%08x, completion 0x%08x 0x%08x",
                      word[1],
                      word[2],
                      scan.cpl.result,
                      scan.cpl.w2
                      ));
    if (word[5][15:0] != scan.cpl.w3[15:0] || word[7][17:16] != scan.cpl.w3[17:16])
      rfdr_log::error($sformatf(
                      "scan: result gaps %0d flags 0x%0x, completion word 3 0x%08x",
                      word[5],
                      word[7][17:16],
                      scan.cpl.w3
                      ));
    gap_count = word[5][15:0];
    check_gap_list(result, gap_count, word[5][31:16]);

    // replayed records
    addr = dest;
    any_host = 1'b0;
    last_host = 32'h0;
    for (int unsigned r = 0; r < word[3]; r++) begin
      bytes_t header;
      bytes_t payload;
      logic [3:0] rtype;
      logic [3:0] stream;
      logic [15:0] len;
      lsn_t lsn;
      int unsigned padded;
      header = mem.read_bytes(addr, 8);
      {lsn, len, stream, rtype} = {
        header[6], header[5], header[4], header[3], header[2], header[1], header[0]
      };
      if (header[7] != secded_check({lsn, len, stream, rtype})) begin
        rfdr_log::error($sformatf(
                        "scan: record %0d at 0x%08x has check byte 0x%02x, expected 0x%02x",
                        r,
                        addr,
                        header[7],
                        secded_check(
                            {lsn, len, stream, rtype}
                        )
                        ));
        return;
      end
      payload = mem.read_bytes(addr + 8, len);
      padded  = (8 + len + 7) & ~7;
      for (int unsigned i = 8 + len; i < padded; i++) begin
        if (mem.read_byte(addr + i) != 8'h00) begin
          rfdr_log::error($sformatf("scan: record %0d pad byte %0d not zero", r, i));
          break;
        end
      end
      if (rtype <= 4'hB) begin
        lsn_t expected;
        rfdr_cmd rec;
        expected = any_host ? last_host + 1 : first_lsn;
        if (any_host && lsn != expected && jump_allowed(last_host, lsn)) expected = lsn;
        if (lsn != expected) begin
          rfdr_log::error($sformatf(
                          "scan: record %0d has LSN 0x%08x, expected 0x%08x", r, lsn, expected));
          return;
        end
        if (!records.exists(lsn)) begin
          rfdr_log::error($sformatf("scan: record %0d LSN 0x%08x was never appended", r, lsn));
          return;
        end
        rec = records[lsn];
        if (rec.desc.ident != {stream, rtype} || rec.desc.w1[15:0] != len)
          rfdr_log::error($sformatf(
                          "scan: LSN 0x%08x replayed as stream %0d type 0x%0x len %0d, appended %s",
                          lsn,
                          stream,
                          rtype,
                          len,
                          rec.describe()
                          ));
        else if (payload != rec.stored) begin
          foreach (payload[i]) begin
            if (payload[i] != rec.stored[i]) begin
              rfdr_log::error($sformatf(
                              "scan: LSN 0x%08x payload byte %0d is 0x%02x, appended 0x%02x",
                              lsn,
                              i,
                              payload[i],
                              rec.stored[i]
                              ));
              break;
            end
          end
        end
        any_host  = 1'b1;
        last_host = lsn;
      end else if (rtype == RecAbort) begin
        lsn_t failed;
        if (len != 4) begin
          rfdr_log::error($sformatf("scan: abort marker with length %0d", len));
          return;
        end
        failed = rfdr_le32(payload, 0);
        if (!records.exists(failed) || records[failed].expect_status != StsReadError)
          rfdr_log::error($sformatf(
                          "scan: abort marker names LSN 0x%08x, which had no read error", failed));
        else if (records[failed].desc.ident[7:4] != stream)
          rfdr_log::error($sformatf("scan: abort marker for 0x%08x on stream %0d", failed, stream));
        if (!any_host || lsn != last_host)
          rfdr_log::error(
              $sformatf(
              "scan: abort marker LSN field 0x%08x, last host LSN before it 0x%08x", lsn, last_host
              ));
      end else begin
        rfdr_log::error($sformatf("scan: record %0d of type 0x%0x replayed", r, rtype));
      end
      addr += padded;
    end
    if (addr - dest != word[4])
      rfdr_log::error($sformatf("scan: %0d bytes replayed, result says %0d", addr - dest, word[4]));
    if (word[7][17] != any_host || (any_host && word[2] != last_host))
      rfdr_log::error($sformatf(
                      "scan: result last recovered 0x%08x flag %0d, replay ends at 0x%08x (%0d)",
                      word[2],
                      word[7][17],
                      last_host,
                      any_host
                      ));

    // durable records
    if (durable_valid) begin
      if (!any_host || rfdr_lsn_before(last_host, durable_lsn))
        rfdr_log::error(
            $sformatf(
            "scan: durable LSN 0x%08x acknowledged, replay ends at 0x%08x", durable_lsn, last_host
            ), "scan:durable");
      if (!word[7][16] || rfdr_lsn_before(word[1], durable_lsn))
        rfdr_log::error($sformatf(
                        "scan: durable tail 0x%08x (valid %0d) behind acknowledged 0x%08x",
                        word[1],
                        word[7][16],
                        durable_lsn
                        ), "scan:durable");
    end
    if (word[7][16] && (!any_host || rfdr_lsn_before(last_host, word[1])))
      rfdr_log::error($sformatf("scan: durable tail 0x%08x past the last recovered record", word[1]
                      ));

    // abort markers of the replayed range
    if (any_host) begin
      for (lsn_t l = first_lsn; l != last_host + 1; l++) begin
        if (records.exists(l) && records[l].expect_status == StsReadError) begin
          if (marker_seen(dest, word[3], l)) records[l].marker_replayed = 1'b1;
          else if (marker_required(records[l], last_host))
            rfdr_log::error($sformatf("scan: no abort marker for LSN 0x%08x", l));
        end
      end
    end

    // writes outside the replay and result areas; the one record at which recovery stopped may
    // already be written past the extent, bounded by its own header when that reads back intact
    replay_end = dest + word[4];
    if (!clean) begin
      bytes_t stopped;
      logic [55:0] fields;
      stopped = mem.read_bytes(replay_end, 8);
      fields = {stopped[6], stopped[5], stopped[4], stopped[3], stopped[2], stopped[1], stopped[0]};
      if (stopped[7] == secded_check(fields)) replay_end += (8 + fields[23:8] + 7) & ~7;
      else replay_end += (8 + MaxPayload + 7) & ~7;
    end
    foreach (scan_writes[i]) begin
      bit within_area;
      within_area = (scan_writes[i].low >= dest && scan_writes[i].high <= replay_end) ||
          (scan_writes[i].low >= result && scan_writes[i].high <= result + ResultBytes + MaxGapEntries * GapEntryBytes);
      if (!within_area)
        rfdr_log::error($sformatf(
                        "scan: write to 0x%08x-0x%08x outside the replay and result areas",
                        scan_writes[i].low,
                        scan_writes[i].high - 1
                        ));
    end

    if (clean) begin
      if (gap_count != 0)
        rfdr_log::error($sformatf("scan: %0d gaps in a clean log", gap_count), "scan:clean_log");
      if (log_any && (!any_host || last_host != log_last))
        rfdr_log::error(
            $sformatf("scan: clean log ends at 0x%08x, last appended 0x%08x", last_host, log_last),
            "scan:clean_log");
    end
  endfunction

  // listed entries: gaps and closed faults, every gap listed while there is room
  function void check_gap_list(addr_t result, int unsigned gaps, int unsigned listed);
    int unsigned open_entries;
    if (listed > MaxGapEntries) begin
      rfdr_log::error($sformatf("scan: %0d gap-list entries, at most %0d", listed, MaxGapEntries));
      return;
    end
    for (int unsigned e = 0; e < listed; e++) begin
      logic [31:0] flags;
      flags = mem.read32(result + ResultBytes + GapEntryBytes * e + 8);
      if (flags[7:0] < CauseTornTail || flags[7:0] > CauseFaultDrop)
        rfdr_log::error($sformatf("scan: gap entry %0d has cause %0d", e, flags[7:0]));
      rfdr_coverage::get().gap(flags[7:0], flags[8]);
      if (!flags[8]) open_entries++;
    end
    if (open_entries > gaps || (listed < MaxGapEntries && open_entries != gaps))
      rfdr_log::error($sformatf(
                      "scan: %0d gaps counted, %0d listed entries of %0d are not closed",
                      gaps,
                      open_entries,
                      listed
                      ));
  endfunction

  function bit marker_seen(addr_t dest, int unsigned count, lsn_t failed);
    addr_t addr;
    addr = dest;
    for (int unsigned r = 0; r < count; r++) begin
      bytes_t header;
      logic [15:0] len;
      header = mem.read_bytes(addr, 8);
      len = {header[2], header[1]};
      if (header[0][3:0] == RecAbort && len == 4 && mem.read32(addr + 8) == failed) return 1'b1;
      addr += (8 + len + 7) & ~7;
    end
    return 1'b0;
  endfunction
endclass
