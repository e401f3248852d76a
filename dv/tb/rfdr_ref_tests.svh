class rfdr_ref_test extends rfdr_test;
  rfdr_ref_checker model;
  int unsigned lanes;

  function new(rfdr_env env);
    super.new(env);
    model = env.model;
    max_cycles = 3_000_000;
  endfunction

  function int unsigned pick_lanes();
    int unsigned value;
    if (!$value$plusargs("lanes=%d", value)) value = rng.range(1, TbCfg.Lanes);
    return value;
  endfunction

  // traffic until a power cut: at a random cycle, a few cycles after a durable completion, or at
  // a random cycle once a durable barrier has completed
  typedef enum int {
    CutRandom,
    CutAfterAck,
    CutAfterSomeAck
  } cut_e;

  task traffic_until_cut(cut_e when, int unsigned max_len);
    fork
      traffic(100000, 0, max_len, 8, 6, 3, 30);
      begin
        if (when != CutRandom) begin
          int unsigned target;
          target = model.durable_acks + (when == CutAfterAck ? rng.range(1, 6) : 1);
          while (model.durable_acks < target) @(posedge env.sys.clk_i);
        end
        if (when == CutAfterAck) env.idle(rng.range(0, 40));
        else env.idle(rng.range(2000, 60000));
        rfdr_log::info($sformatf("power cut after %0d durable completions", model.durable_acks));
        env.power_cut(rng.range(2, 50));
        stop_traffic();
      end
    join
  endtask

  // through a copy, because Verilator cannot push onto a queue held in an associative array here
  function void add_read_flip(int unsigned lane, int unsigned block, int unsigned page,
                              int unsigned bit_index);
    int unsigned k;
    int unsigned list[$];
    k = env.lanes[lane].key(block, page);
    if (env.lanes[lane].read_flips.exists(k)) list = env.lanes[lane].read_flips[k];
    list.push_back(bit_index);
    env.lanes[lane].read_flips[k] = list;
  endfunction

  // the first access out of reset may see up to three wait states (the reset synchronizer)
  task after_cut();
    apb.max_wait = 3;
    apb.check(RegId, IdValue, 32'hFFFF_FFFF, "ID in the first cycle after a power cut");
    apb.max_wait = 0;
    fw.init();
  endtask

  task scan_at(output rfdr_cmd scan, input bit from_position, input block_t block,
               input page_t page, input epoch_t epoch);
    fw.fdr_scan(from_position, scan, -1, block, page, epoch);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done) rfdr_log::error("scan did not complete");
  endtask
endclass

// random power cuts under random traffic, then a scan
class rfdr_test_power_cut_lanes extends rfdr_ref_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd scan;
    lsn_t first_lsn;
    int unsigned segments[2] = '{256, 512};
    int unsigned windows[4] = '{0, 512, 2048, 8192};
    lanes = pick_lanes();
    env.mem.set_backpressure(10);
    // failing 8-byte host beats among the first payload buffers: records with zeros and abort markers
    if ($test$plusargs("read_errors")) begin
      for (int i = 0; i < 48; i++) begin
        addr_t beat;
        beat = (fw.heap_base + rng.range(0, 400_000)) & ~addr_t'(7);
        env.mem.read_errors.push_back('{low: beat, high: beat + 8});
      end
    end
    fw.init();
    // LSNs that cross 2^32 during the traffic
    first_lsn = 32'h0;
    if ($value$plusargs("start_lsn=%h", first_lsn)) begin
      // the CTRL write of the set-up holds the log busy for a few cycles
      fw.wait_quiesced();
      apb.write(RegNextLsn, first_lsn);
      apb.check(RegNextLsn, first_lsn, 32'hFFFF_FFFF, "NEXT_LSN");
      sb.resume(first_lsn);
    end
    start_log(lanes, segments[rng.range(0, 1)], windows[rng.range(0, 3)]);
    traffic_until_cut($test$plusargs("cut_after_barrier") ? CutAfterAck : CutRandom,
                      rng.range(300, 4000));
    after_cut();
    scan_check(scan, 1'b0, first_lsn);
    if (first_lsn != 0 && model.last_prediction != null &&
        !(model.last_prediction.any && model.last_prediction.last_lsn < first_lsn))
      rfdr_log::error({"scenario not reached: the recovered LSNs do not cross 2^32: ",
                       model.last_prediction.summary()});
  endtask
endclass

// a power cut, a scan and a resume, a second power cut, and a scan over both generations
class rfdr_test_power_cut_twice extends rfdr_ref_test;
  function new(rfdr_env env);
    super.new(env);
    max_cycles = 5_000_000;
  endfunction

  virtual task run();
    rfdr_cmd scan;
    int unsigned window;
    int unsigned first_segment;
    int unsigned second_segment;
    lanes = pick_lanes();
    window = rng.percent(50) ? 0 : 2048;
    // the second generation may take another segment size
    if (!$value$plusargs("segment=%d", first_segment)) first_segment = 256;
    if (!$value$plusargs("next_segment=%d", second_segment)) second_segment = first_segment;
    env.mem.set_backpressure(10);
    fw.init();
    start_log(lanes, first_segment, window);
    traffic_until_cut(CutAfterSomeAck, rng.range(300, 3000));
    after_cut();
    scan_check(scan, 1'b0);
    if (!scan.done || scan.cpl.status != StsOk) return;

    resume(scan);
    start_log(lanes, second_segment, window);
    traffic_until_cut($test$plusargs("cut_after_barrier") ? CutAfterAck : CutAfterSomeAck,
                      rng.range(300, 3000));
    after_cut();
    scan_check(scan, 1'b0);
    // both generations must have had acknowledged durable records for the check to mean anything
    if (model.model.generations.size() < 2 ||
        model.model.generations[model.model.generations.size()-2].durable_upto == 0 ||
        model.model.generations[model.model.generations.size()-1].durable_upto == 0)
      rfdr_log::error("the two generations did not both get durable records before their cuts");
  endtask
endclass

// LSNs wrap and the head wraps to block 0 with the next epoch, next to a stale block whose CRCs are
// all valid; generations start on multiples of 16 blocks, so this one starts 16 blocks before the wrap
class rfdr_test_lsn_wrap_stale extends rfdr_ref_test;
  localparam int unsigned Payload = UnitBodyBytes - RecOverhead;
  localparam epoch_t Epoch = 16'd7;
  localparam block_t StartBlock = 224;
  localparam lsn_t StartLsn = 32'hFFFF_FFC0;

  function new(rfdr_env env);
    super.new(env);
    max_cycles = 9_000_000;
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    logic [31:0] status;
    bit full;
    rfdr_ref_scan_result predicted;
    fw.sq_log2 = 6;
    fw.init();

    // blocks 0 and 1 of epoch 7, one record per one-lane stripe
    start_log(1, 256, 0, Epoch);
    for (int i = 0; i < 70; i++) fw.fdr_append(rng.range(0, 15), rng.range(0, 11), Payload, cmd);
    flush();

    // checkpoint in block 1 keeps that block from being erased on the next lap
    apb.write(RegCkptLsn, 32'd0);
    apb.write(RegCkptEpoch, {16'd0, Epoch});
    apb.write(RegCkptBlock, 32'd1);
    apb.check(RegIrqStatus, 32'h0, 32'h1 << IrqCkptRefused, "IRQ_STATUS.CKPT_REFUSED");

    // a new generation near the end of the ring with LSNs near the wrap
    apb.write(RegNextLsn, StartLsn);
    apb.write(RegHead, {16'd0, StartBlock});
    sb.resume(StartLsn);
    model.set_head(StartBlock, 0);
    model.forget_generations();
    model.set_walk_start(StartBlock, 0, Epoch);
    model.log_check.allow_stale_end = 1'b1;
    start_log(1, 256, 0, Epoch);

    // fill blocks 224 to 239 and block 0 until block 1 cannot be erased
    full = 1'b0;
    fork
      begin
        for (int i = 0; i < 1200 && fw.up; i++) begin
          fw.fdr_append(rng.range(0, 15), rng.range(0, 11), Payload, cmd);
          if (i % 32 == 31) fw.fdr_barrier(1'b1, cmd);
        end
      end
      begin
        while (!full && rfdr_log::now() < 6_000_000) begin
          env.idle(2000);
          apb.read(RegStatus, status);
          full = status[StatusLogFull];
        end
        if (!full) rfdr_log::error("the log never became full at the checkpoint's block");
        env.idle(3000);
        env.power_cut(8);
      end
    join

    after_cut();
    scan_at(scan, 1'b1, StartBlock, 0, Epoch);
    if (!scan.done || scan.cpl.status != StsOk) return;
    sb.check_scan(scan, StartLsn, 1'b0, env.cqmon.scan_writes);

    // the scenario itself, from the prediction
    predicted = model.last_prediction;
    if (predicted == null || predicted.entries.size() == 0 ||
        predicted.entries[predicted.entries.size()-1].cause != CauseStaleEpoch ||
        predicted.end_block != 1 || predicted.end_epoch != Epoch + 1 ||
        !predicted.any || predicted.last_lsn >= StartLsn)
      rfdr_log::error($sformatf("scenario not reached: the log should wrap and end at a stale block 1 (%s)",
                                predicted == null ? "no prediction" : predicted.summary()));
  endtask
endclass

// read bit flips injected through the lane model: header single or double, or one trailer word
class rfdr_test_bit_flip extends rfdr_ref_test;
  function new(rfdr_env env);
    super.new(env);
  endfunction

  virtual task run();
    rfdr_cmd cmd;
    rfdr_cmd scan;
    rfdr_ref_scan_result walked;
    rfdr_ref_record target;
    int unsigned flips;
    bit trailer;
    if (!$value$plusargs("flips=%d", flips)) flips = 1;
    trailer = $test$plusargs("trailer");
    lanes = pick_lanes();
    fw.init();
    start_log(lanes);
    for (int i = 0; i < 40; i++) begin
      fw.fdr_append(rng.range(0, 15), rng.range(0, 11), rng.range(0, 2500), cmd);
      if (rng.percent(15)) fw.fdr_barrier(1'b1, cmd);
    end
    flush();
    restart();

    walked = model.walk(0, 0, 0, 1'b0);
    if (walked.stripes.size() == 0 || walked.recovered.size() < 4) begin
      rfdr_log::error($sformatf("no log to flip bits in: %s", walked.summary()));
      return;
    end
    if (trailer) begin
      int unsigned stripe;
      int unsigned lane;
      int unsigned word;
      int unsigned bit_index;
      stripe = rng.range(0, walked.stripes.size() - 1);
      lane = rng.range(0, walked.stripes[stripe].lanes - 1);
      word = rng.range(0, 3);
      bit_index = (UnitBodyBytes + 8 * word) * 8 + rng.range(0, 63);
      // two flips make the word uncorrectable: a stripe with a successor loses a unit
      if (flips > 1) begin
        stripe = rng.range(0, walked.stripes.size() - 2);
        lane = rng.range(0, walked.stripes[stripe].lanes - 1);
        model.declare_fault(walked.stripes[stripe].head.first_lsn);
      end
      rfdr_log::info($sformatf("flip trailer word %0d bit %0d of %s lane %0d", word,
                               bit_index % 64, walked.stripes[stripe].where(), lane));
      add_read_flip(lane, walked.stripes[stripe].units[lane].block, walked.stripes[stripe].page,
                    bit_index);
      if (flips > 1)
        add_read_flip(lane, walked.stripes[stripe].units[lane].block, walked.stripes[stripe].page,
                      bit_index - bit_index % 64 + (bit_index % 64 + rng.range(1, 63)) % 64);
      rfdr_coverage::get().injected(rfdr_coverage::FaultTrailer);
    end else begin
      int unsigned chosen;
      int unsigned header_bits[$];
      // a host record past the first, so that records before it can be recovered
      chosen = rng.range(1, walked.recovered.size() - 1);
      target = walked.recovered[chosen];
      header_bits.push_back(rng.range(0, 63));
      while (header_bits.size() < flips) begin
        int unsigned another;
        another = rng.range(0, 63);
        if (another != header_bits[0]) header_bits.push_back(another);
      end
      foreach (header_bits[i]) begin
        int unsigned lane;
        int unsigned block;
        int unsigned page;
        int unsigned unit_byte;
        if (!model.locate(walked, target.stripe_index, target.offset + header_bits[i] / 8, lane,
                          block, page, unit_byte)) begin
          rfdr_log::error("header byte not found on the media");
          return;
        end
        rfdr_log::info($sformatf("flip header bit %0d of LSN 0x%08x: lane %0d block %0d page %0d byte %0d",
                                 header_bits[i], target.lsn, lane, block, page, unit_byte));
        add_read_flip(lane, block, page, unit_byte * 8 + header_bits[i] % 8);
      end
      if (flips > 1) model.declare_fault(target.lsn);
      rfdr_coverage::get().injected(flips > 1 ? rfdr_coverage::FaultHeaderDouble : rfdr_coverage::FaultHeaderSingle);
    end

    fw.fdr_scan(1'b0, scan);
    fw.wait_cmd(scan, 4_000_000);
    if (!scan.done || scan.cpl.status != StsOk) begin
      rfdr_log::error("scan did not complete with OK");
      return;
    end
    // a double header flip loses the acknowledged records from there on, which the
    // scoreboard's durable check cannot know, so only the model's checks apply then
    if (flips == 1) sb.check_scan(scan, 0, 1'b1, env.cqmon.scan_writes);
    if (model.last_prediction == null) return;
    if (trailer && flips > 1) begin
      if (model.last_prediction.entries.size() == 0 ||
          model.last_prediction.entries[0].cause != CauseDroppedUnit)
        rfdr_log::error({"an uncorrectable trailer word must be a dropped-unit gap: ",
                         model.last_prediction.summary()});
    end else if (flips == 1 || trailer) begin
      if (model.last_prediction.gap_count != 0 || model.last_prediction.last_lsn != walked.last_lsn)
        rfdr_log::error({"a corrected flip must lose nothing: ", model.last_prediction.summary()});
    end else begin
      if (model.last_prediction.entries.size() == 0 ||
          model.last_prediction.entries[0].cause != CauseCorruptRecord ||
          model.last_prediction.last_lsn != target.lsn - 1)
        rfdr_log::error({"a double header flip must be a corrupted-record gap at the record: ",
                         model.last_prediction.summary()});
    end
  endtask
endclass

function automatic rfdr_test rfdr_make_ref_test(string name, rfdr_env env);
  case (name)
    "power_cut_lanes": begin
      rfdr_test_power_cut_lanes test = new(env);
      return test;
    end
    "power_cut_twice": begin
      rfdr_test_power_cut_twice test = new(env);
      return test;
    end
    "lsn_wrap_stale": begin
      rfdr_test_lsn_wrap_stale test = new(env);
      return test;
    end
    "bit_flip": begin
      rfdr_test_bit_flip test = new(env);
      return test;
    end
    default: return rfdr_make_fault_test(name, env);
  endcase
endfunction
