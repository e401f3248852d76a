module tb_rfdr_ref;
  import rfdr_pkg::*;
  import rfdr_ref_pkg::*;

  int unsigned errors;
  int unsigned checks;
  bit [31:0] rng_state;

  function automatic bit [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR %s", message);
  endfunction

  function automatic void expect_equal(string what, longint unsigned seen, longint unsigned want);
    checks++;
    if (seen != want) fail($sformatf("%s: 0x%0x, expected 0x%0x", what, seen, want));
  endfunction

  function automatic ref_bytes_t random_bytes(int unsigned count);
    ref_bytes_t bytes;
    for (int unsigned i = 0; i < count; i++) bytes.push_back(8'(next_random()));
    return bytes;
  endfunction

  function automatic ref_bytes_t text(string value);
    ref_bytes_t bytes;
    for (int i = 0; i < value.len(); i++) bytes.push_back(value[i]);
    return bytes;
  endfunction

  // sec-ded

  task automatic test_secded();
    byte unsigned spec_columns[56] = '{
        8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19, 8'h1A, 8'h1C, 8'h23, 8'h25,
        8'h26, 8'h29, 8'h2A, 8'h2C, 8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
        8'h4A, 8'h4C, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62, 8'h64, 8'h68, 8'h70, 8'h83,
        8'h85, 8'h86, 8'h89, 8'h8A, 8'h8C, 8'h91, 8'h92, 8'h94, 8'h98, 8'hA1, 8'hA2, 8'hA4,
        8'hA8, 8'hB0, 8'hC1, 8'hC2, 8'hC4, 8'hC8, 8'hD0, 8'hE0
    };
    int unsigned single_fixed;
    int unsigned double_seen;

    // the column table as the specification lists it
    foreach (spec_columns[i])
      expect_equal($sformatf("column %0d", i), rfdr_ref_secded::column(i), spec_columns[i]);

    // no data bits, no check bits
    expect_equal("check of zero", rfdr_ref_secded::check(56'h0), 8'h00);
    // data bit 0 alone gives column 0
    expect_equal("check of bit 0", rfdr_ref_secded::check(56'h1), 8'h07);
    // bits 0 and 1 give 0x07 ^ 0x0B
    expect_equal("check of bits 0 and 1", rfdr_ref_secded::check(56'h3), 8'h0C);
    // requirement example, stream 3 type 2 len 178 LSN 0x2A41: bits 1 4 5 9 12 13 15 24 30 33 35 37,
    // columns 0B 13 15 1C 26 29 2C 4A 61 68 83 86 xor to 0x74
    expect_equal("check of the example header", rfdr_ref_secded::check(56'h00_0000_2A41_00B2_32),
                 8'h74);
    // trailer word 0 with first LSN 0x11223344, epoch 0x5566 and the marker
    expect_equal("check of a trailer word", rfdr_ref_secded::check(56'h5A_5566_1122_3344), 8'h2E);

    // against the package function, which the design uses
    for (int n = 0; n < 2000; n++) begin
      bit [55:0] data;
      data = {next_random(), next_random()};
      expect_equal("check against rfdr_pkg::secded_check", rfdr_ref_secded::check(data),
                   secded_check(data));
    end

    // every single flip is corrected
    single_fixed = 0;
    for (int n = 0; n < 300; n++) begin
      bit [55:0] data;
      bit [63:0] word;
      data = {next_random(), next_random()};
      if (n == 0) data = '0;
      if (n == 1) data = '1;
      word = rfdr_ref_secded::encode(data);
      begin
        bit [55:0] out;
        int flipped;
        expect_equal("clean decode", rfdr_ref_secded::decode(word, out, flipped), DecodeClean);
        expect_equal("clean data", out, data);
      end
      for (int b = 0; b < 64; b++) begin
        bit [55:0] out;
        int flipped;
        ref_decode_e outcome;
        outcome = rfdr_ref_secded::decode(word ^ (64'h1 << b), out, flipped);
        expect_equal($sformatf("single flip %0d outcome", b), outcome,
                     b < 56 ? DecodeDataFixed : DecodeCheckFixed);
        expect_equal($sformatf("single flip %0d data", b), out, data);
        expect_equal($sformatf("single flip %0d position", b), flipped, b);
        if (outcome != DecodeFailed && out == data) single_fixed++;
      end
    end
    expect_equal("single flips corrected", single_fixed, 300 * 64);

    // every double flip of a few words, and random pairs, is detected
    double_seen = 0;
    for (int n = 0; n < 1200; n++) begin
      bit [63:0] word;
      word = rfdr_ref_secded::encode({next_random(), next_random()});
      if (n < 3) begin
        for (int a = 0; a < 64; a++) begin
          for (int b = a + 1; b < 64; b++) begin
            bit [55:0] out;
            int flipped;
            if (rfdr_ref_secded::decode(word ^ (64'h1 << a) ^ (64'h1 << b), out, flipped) ==
                DecodeFailed)
              double_seen++;
            else fail($sformatf("double flip %0d %0d not detected", a, b));
          end
        end
      end else begin
        int a;
        int b;
        bit [55:0] out;
        int flipped;
        a = next_random() % 64;
        b = (a + 1 + next_random() % 63) % 64;
        if (rfdr_ref_secded::decode(word ^ (64'h1 << a) ^ (64'h1 << b), out, flipped) ==
            DecodeFailed)
          double_seen++;
        else fail($sformatf("double flip %0d %0d not detected", a, b));
      end
    end
    // three words with all 2016 pairs, then 1197 random pairs
    expect_equal("double flips detected", double_seen, 3 * 2016 + 1197);
  endtask

  // crc

  task automatic test_crc();
    int unsigned lengths[$];
    ref_bytes_t empty;
    ref_bytes_t zero;
    // the standard check value of crc-32
    expect_equal("crc of 123456789", rfdr_ref_crc::compute(text("123456789")), 32'hCBF4_3926);
    // an empty payload has crc 0
    expect_equal("crc of nothing", rfdr_ref_crc::compute(empty), 32'h0);
    zero.push_back(8'h00);
    // one zero byte, a published crc-32 vector
    expect_equal("crc of one zero byte", rfdr_ref_crc::compute(zero), 32'hD202_EF8D);
    // "a", a published crc-32 vector
    expect_equal("crc of a", rfdr_ref_crc::compute(text("a")), 32'hE8B7_BE43);

    lengths = '{0, 1, 2, 7, 8, 9, 255, 256, 257, 511, 4064, 4096, 65534, 65535};
    repeat (50) lengths.push_back(next_random() % 65536);
    foreach (lengths[i]) begin
      ref_bytes_t data;
      bit [31:0] value;
      data  = random_bytes(lengths[i]);
      value = rfdr_ref_crc::compute(data);
      if (i < 20)
        expect_equal($sformatf("bitwise crc of %0d bytes", lengths[i]),
                     rfdr_ref_crc::bitwise_crc(data), value);
    end
  endtask

  // records and trailers

  task automatic test_record();
    rfdr_ref_record r;
    ref_bytes_t bytes;
    ref_bytes_t replay;
    r = rfdr_ref_record::make(4'h2, 4'h3, 32'h0000_2A41, random_bytes(178));
    bytes = r.bytes();
    // 8 header bytes, 178 payload bytes, 4 crc bytes
    expect_equal("record size", bytes.size(), 190);
    // identifier {stream 3, type 2}
    expect_equal("identifier byte", bytes[0], 8'h32);
    // word count 178 little-endian
    expect_equal("count low byte", bytes[1], 8'hB2);
    expect_equal("count high byte", bytes[2], 8'h00);
    // LSN 0x2A41 little-endian in bytes 3-6
    expect_equal("lsn byte 3", bytes[3], 8'h41);
    expect_equal("lsn byte 4", bytes[4], 8'h2A);
    // check byte worked out in test_secded
    expect_equal("check byte", bytes[7], 8'h74);
    expect_equal("crc little-endian", ref_le32(bytes, 186), r.crc());
    replay = r.replay();
    // 8 + 178 = 186 rounds up to 192 with six zeros
    expect_equal("replay size", replay.size(), 192);
    expect_equal("replay pad", replay[191], 8'h00);
  endtask

  task automatic test_trailer();
    rfdr_ref_trailer t;
    rfdr_ref_trailer back;
    ref_bytes_t bytes;
    for (int n = 0; n < 200; n++) begin
      trl_fields_t fields;
      logic [3:0][55:0] words;
      t = new();
      t.first_lsn = next_random();
      t.last_lsn = next_random();
      t.epoch = next_random();
      t.block = next_random();
      t.page = next_random();
      t.body_crc = next_random();
      t.first_hdr = next_random();
      t.lane = next_random();
      t.lane_count_m1 = next_random();
      t.gen_start = next_random();
      t.eob = next_random();
      t.prev_last_lsn = next_random();
      t.valid_bytes = next_random();
      t.seg_log2 = next_random();
      bytes = t.bytes();
      back = rfdr_ref_trailer::parse(bytes, 0);
      expect_equal("trailer round trip", back.differs(t) == "", 1);
      expect_equal("trailer decodes", back.decodes, 1);

      // against the package layout
      fields.first_lsn = t.first_lsn;
      fields.last_lsn = t.last_lsn;
      fields.epoch = t.epoch;
      fields.block = t.block;
      fields.page = t.page;
      fields.lane = t.lane;
      fields.lane_count_m1 = t.lane_count_m1;
      fields.first_hdr = t.first_hdr;
      fields.valid_bytes = t.valid_bytes;
      fields.flags.eob = t.eob;
      fields.flags.gen_start = t.gen_start;
      fields.prev_last_lsn = t.prev_last_lsn;
      fields.seg_log2 = t.seg_log2;
      fields.body_crc = t.body_crc;
      words = trailer_pack(fields);
      for (int w = 0; w < 4; w++)
        expect_equal($sformatf("trailer word %0d against rfdr_pkg::trailer_pack", w),
                     t.word_fields(w), words[w]);

      // one flip per word is corrected, two in one word are not
      begin
        ref_bytes_t flipped;
        int unsigned w;
        flipped = bytes;
        for (w = 0; w < 4; w++) begin
          int unsigned b;
          b = next_random() % 64;
          flipped[8*w+b/8][b%8] ^= 1'b1;
        end
        back = rfdr_ref_trailer::parse(flipped, 0);
        expect_equal("trailer with a flip per word decodes", back.decodes, 1);
        expect_equal("trailer flips corrected", back.corrected, 4);
        expect_equal("trailer fields after correction", back.differs(t) == "", 1);
        w = next_random() % 4;
        flipped = bytes;
        flipped[8*w][0] ^= 1'b1;
        flipped[8*w+5][3] ^= 1'b1;
        back = rfdr_ref_trailer::parse(flipped, 0);
        expect_equal("trailer with a double flip", back.decodes, 0);
      end
    end

    // hand layout: word 0 bytes are first LSN, epoch, marker, check
    t = new();
    t.first_lsn = 32'h1122_3344;
    t.epoch = 16'h5566;
    bytes = t.bytes();
    expect_equal("word 0 byte 0", bytes[0], 8'h44);
    expect_equal("word 0 byte 4", bytes[4], 8'h66);
    expect_equal("word 0 marker", bytes[6], 8'h5A);
    // check of 0x5A_5566_1122_3344, worked out in test_secded
    expect_equal("word 0 check", bytes[7], 8'h2E);
    // erased trailer: all ones decodes but counts as erased
    bytes.delete();
    repeat (32) bytes.push_back(8'hFF);
    back = rfdr_ref_trailer::parse(bytes, 0);
    expect_equal("erased trailer flagged", back.erased, 1);
  endtask

  // stripes

  task automatic test_stripes();
    rfdr_ref_stripe s;
    rfdr_ref_scanner scanner;
    rfdr_ref_geometry geometry;
    rfdr_ref_image image;
    geometry = new();

    // the 178-byte burst over three lanes
    s = new();
    s.lanes = 3;
    s.data = random_bytes(178);
    // ceil(178 / 3)
    expect_equal("group of 178 bytes on 3 lanes", s.group(), 60);
    begin
      ref_bytes_t lane0;
      ref_bytes_t lane1;
      ref_bytes_t lane2;
      int unsigned pads;
      lane0 = s.body(0);
      lane1 = s.body(1);
      lane2 = s.body(2);
      // stream byte 177 = 59 * 3 + 0 lands on lane 0 as unit byte 59
      expect_equal("last valid byte on lane 0", lane0[59], s.data[177]);
      // stream bytes 178 and 179 would be lanes 1 and 2, byte 59: pads
      expect_equal("pad on lane 1", lane1[59], 8'h00);
      expect_equal("pad on lane 2", lane2[59], 8'h00);
      // unit byte 60 onwards is fill
      expect_equal("fill on lane 0", lane0[60], 8'hFF);
      expect_equal("fill on lane 2", lane2[4063], 8'hFF);
      pads = 0;
      for (int k = 178; k < 180; k++) if (k % 3 != 0) pads++;
      expect_equal("two pad bytes", pads, 2);
    end

    // build and merge back at every lane count
    for (int unsigned lanes = 1; lanes <= 4; lanes++) begin
      int unsigned sizes[$];
      sizes = '{1, lanes, lanes + 1, 178, 4064, lanes * 4064 - 1, lanes * 4064};
      repeat (6) sizes.push_back(1 + next_random() % (lanes * 4064));
      foreach (sizes[i]) begin
        rfdr_ref_stripe_view view;
        image = new();
        scanner = new(geometry, image);
        s = new();
        s.lanes = lanes;
        s.block = 3;
        s.page = 7;
        s.epoch = 2;
        s.eob = 1;
        s.first_hdr = 0;
        s.data = random_bytes(sizes[i]);
        for (int unsigned lane = 0; lane < lanes; lane++) begin
          ref_bytes_t unit;
          unit = s.unit(lane);
          expect_equal("unit size", unit.size(), PageBytes);
          image.write_page(lane, 3, 7, unit);
        end
        view = scanner.read_stripe(3, 7, 2, 0);
        expect_equal($sformatf("stripe of %0d bytes on %0d lanes reads good", sizes[i], lanes),
                     view.kind, StripeGood);
        expect_equal($sformatf("stripe of %0d bytes on %0d lanes merges back", sizes[i], lanes),
                     view.data == s.data, 1);
        expect_equal("lane count from lane 0", view.lanes, lanes);
      end
    end
  endtask

  // scans on hand-built images

  function automatic rfdr_ref_log_builder new_log(rfdr_ref_geometry geometry, int unsigned lanes,
                                                  int unsigned block, int unsigned page,
                                                  bit [15:0] epoch, bit [31:0] next_lsn);
    rfdr_ref_log_builder log;
    log = new(geometry);
    log.start(block, page, epoch, lanes, 4'd0, next_lsn);
    return log;
  endfunction

  function automatic rfdr_ref_scan_result scan(rfdr_ref_geometry geometry, rfdr_ref_image image,
                                               int unsigned block, int unsigned page,
                                               bit [15:0] epoch);
    rfdr_ref_scanner scanner;
    rfdr_ref_scan_result result;
    scanner = new(geometry, image);
    scanner.tracing = 1'b1;
    result = scanner.run(block, page, epoch);
    $display("  %s", result.summary());
    return result;
  endfunction

  function automatic void expect_scan(string name, rfdr_ref_scan_result r, int unsigned records,
                                      int unsigned bytes, bit any, bit [31:0] last, bit tail_valid,
                                      bit [31:0] tail, int unsigned gaps, int unsigned entries,
                                      int unsigned end_block, int unsigned end_page,
                                      int unsigned end_epoch);
    expect_equal({name, ": records"}, r.records, records);
    expect_equal({name, ": bytes"}, r.bytes, bytes);
    expect_equal({name, ": bytes match the replay"}, r.replay.size(), bytes);
    expect_equal({name, ": any record"}, r.any, any);
    if (any) expect_equal({name, ": last LSN"}, r.last_lsn, last);
    expect_equal({name, ": tail valid"}, r.tail_valid, tail_valid);
    if (tail_valid) expect_equal({name, ": tail"}, r.tail, tail);
    expect_equal({name, ": gap count"}, r.gap_count, gaps);
    expect_equal({name, ": entries"}, r.entries.size(), entries);
    expect_equal({name, ": end block"}, r.end_block, end_block);
    expect_equal({name, ": end page"}, r.end_page, end_page);
    expect_equal({name, ": end epoch"}, r.end_epoch, end_epoch);
  endfunction

  function automatic void expect_entry(string name, rfdr_ref_scan_result r, int unsigned index,
                                       bit [7:0] cause, bit closed, int unsigned block,
                                       int unsigned page, bit [31:0] first, bit first_fixed,
                                       bit [31:0] last, bit last_fixed);
    if (index >= r.entries.size()) begin
      fail($sformatf("%s: no gap entry %0d", name, index));
      return;
    end
    expect_equal({name, ": cause"}, r.entries[index].cause, cause);
    expect_equal({name, ": closed"}, r.entries[index].closed, closed);
    expect_equal({name, ": where block"}, r.entries[index].block, block);
    expect_equal({name, ": where page"}, r.entries[index].page, page);
    expect_equal({name, ": first fixed"}, r.entries[index].first_fixed, first_fixed);
    if (first_fixed) expect_equal({name, ": first missing"}, r.entries[index].first_lsn, first);
    expect_equal({name, ": last fixed"}, r.entries[index].last_fixed, last_fixed);
    if (last_fixed) expect_equal({name, ": last missing"}, r.entries[index].last_lsn, last);
  endfunction

  // three stripes, each one host record closed by a commit
  function automatic rfdr_ref_log_builder three_stripes(rfdr_ref_geometry geometry,
                                                        int unsigned lanes);
    rfdr_ref_log_builder log;
    log = new_log(geometry, lanes, 0, 0, 0, 0);
    void'(log.host(1, 2, random_bytes(40)));
    log.commit();
    void'(log.host(2, 3, random_bytes(50)));
    log.commit();
    void'(log.host(3, 4, random_bytes(60)));
    log.commit();
    return log;
  endfunction

  function automatic void garbage(rfdr_ref_image image, int unsigned lane, int unsigned block,
                                  int unsigned page);
    ref_bytes_t bytes;
    bytes = random_bytes(PageBytes);
    image.write_page(lane, block, page, bytes);
  endfunction

  task automatic test_scans();
    rfdr_ref_geometry geometry;
    rfdr_ref_log_builder log;
    rfdr_ref_image image;
    rfdr_ref_scan_result r;
    rfdr_ref_scan_result clean;
    geometry = new();

    $display("case clean log");
    log = new_log(geometry, 1, 0, 0, 0, 0);
    void'(log.host(1, 2, random_bytes(100)));
    void'(log.host(2, 0, random_bytes(0)));
    log.commit();
    image = new();
    log.write(image);
    // one stripe of 112 + 12 + 12 + 12 bytes
    expect_equal("clean: one stripe", log.stripes.size(), 1);
    expect_equal("clean: valid bytes", log.stripes[0].data.size(), 148);
    r = scan(geometry, image, 0, 0, 0);
    // LSN 0 replays 8 + 100 -> 112, LSN 1 replays 8, commit 1, ends at the erased stripe 0/1
    expect_scan("clean", r, 2, 120, 1, 1, 1, 1, 0, 0, 0, 1, 0);

    $display("case 178-byte burst on three lanes");
    log = new_log(geometry, 3, 0, 0, 0, 0);
    void'(log.host(5, 1, random_bytes(154)));
    log.end_of_burst();
    // 166-byte record and a 12-byte end-of-burst
    expect_equal("burst: valid bytes", log.stripes[0].data.size(), 178);
    image = new();
    log.write(image);
    r = scan(geometry, image, 0, 0, 0);
    // 8 + 154 = 162 rounds to 168, no commit so no durable tail
    expect_scan("burst", r, 1, 168, 1, 0, 0, 0, 0, 0, 0, 1, 0);
    // no commit: the durable tail word reads 0
    expect_equal("burst: result word 1", r.word(1), 0);

    $display("case dropped unit");
    log = three_stripes(geometry, 2);
    image = new();
    log.write(image);
    clean = scan(geometry, image, 0, 0, 0);
    // 40 -> 48, 50 -> 58 -> 64, 60 -> 68 -> 72
    expect_scan("intact", clean, 3, 184, 1, 2, 1, 2, 0, 0, 0, 3, 0);
    image.erase_page(1, 0, 1);
    r = scan(geometry, image, 0, 0, 0);
    // stripe 0/1 lost on lane 1, 0/2 continues: only LSN 0 before the gap
    expect_scan("dropped", r, 1, 48, 1, 0, 1, 0, 1, 1, 0, 3, 0);
    // one gap, one entry listed
    expect_equal("dropped: result word 5", r.word(5), 32'h0001_0001);
    // first missing LSN 0 + 1, last missing the first LSN field of 0/2, which starts with LSN 2
    expect_entry("dropped", r, 0, CauseDroppedUnit, 0, 0, 1, 1, 1, 2, 1);

    $display("case torn tail");
    image = new();
    log.write(image);
    garbage(image, 1, 0, 2);
    r = scan(geometry, image, 0, 0, 0);
    // LSNs 0 and 1 (48 + 64), the log ends at the torn stripe 0/2
    expect_scan("torn", r, 2, 112, 1, 1, 1, 1, 1, 1, 0, 2, 0);
    expect_entry("torn", r, 0, CauseTornTail, 0, 0, 2, 2, 1, 32'hFFFF_FFFF, 1);

    $display("case torn tail on lane 0");
    image = new();
    log.write(image);
    garbage(image, 0, 0, 2);
    r = scan(geometry, image, 0, 0, 0);
    // lane 0 gives no lane count, the previous stripe's two lanes are used
    expect_scan("torn lane 0", r, 2, 112, 1, 1, 1, 1, 1, 1, 0, 2, 0);
    expect_entry("torn lane 0", r, 0, CauseTornTail, 0, 0, 2, 2, 1, 32'hFFFF_FFFF, 1);

    $display("case single header flip");
    image = new();
    log.write(image);
    // LSN 1 starts stripe 0/1; header byte 3 is stream byte 3 -> lane 1, unit byte 1
    image.flip_on_read(1, 0, 1, 1 * 8 + 0);
    r = scan(geometry, image, 0, 0, 0);
    expect_scan("single flip", r, 3, 184, 1, 2, 1, 2, 0, 0, 0, 3, 0);
    expect_equal("single flip: replay as if clean", r.replay == clean.replay, 1);

    $display("case double header flip");
    image = new();
    log.write(image);
    // header bytes 3 and 4: lane 1 unit byte 1 and lane 0 unit byte 2
    image.flip_on_read(1, 0, 1, 1 * 8 + 0);
    image.flip_on_read(0, 0, 1, 2 * 8 + 0);
    r = scan(geometry, image, 0, 0, 0);
    // uncorrectable header of LSN 1: only LSN 0, the scan goes on to the erased 0/3
    expect_scan("double flip", r, 1, 48, 1, 0, 1, 0, 1, 1, 0, 3, 0);
    // the header does not decode, so the last missing LSN is the first, LSN 1
    expect_entry("double flip", r, 0, CauseCorruptRecord, 0, 0, 1, 1, 1, 1, 1);

    $display("case payload crc");
    image = new();
    log.write(image);
    // payload byte 0 of LSN 2 is stream byte 8 of stripe 0/2 -> lane 0, unit byte 4
    image.flip_on_read(0, 0, 2, 4 * 8 + 5);
    r = scan(geometry, image, 0, 0, 0);
    expect_scan("payload crc", r, 2, 112, 1, 1, 1, 1, 1, 1, 0, 3, 0);
    // the header decodes, so the range is the record's own LSN 2
    expect_entry("payload crc", r, 0, CauseCorruptRecord, 0, 0, 2, 2, 1, 2, 1);

    $display("case first record corrupted");
    for (int variant = 0; variant < 3; variant++) begin
      string name;
      name = $sformatf("first record corrupted %0d", variant);
      image = new();
      log.write(image);
      if (variant != 1) begin
        // payload byte 0 of LSN 0 is stream byte 8 of stripe 0/0 -> lane 0, unit byte 4
        image.flip_on_read(0, 0, 0, 4 * 8 + 1);
        if (variant == 2) garbage(image, 1, 0, 2);
        r = scan(geometry, image, 0, 0, 0);
      end else begin
        // header bytes 3 and 4 of LSN 1, scanned from its own stripe 0/1
        image.flip_on_read(1, 0, 1, 1 * 8 + 0);
        image.flip_on_read(0, 0, 1, 2 * 8 + 0);
        r = scan(geometry, image, 0, 1, 0);
      end
      // with nothing replayed the last recovered LSN is one less than the first stripe's first LSN
      if (variant != 2) begin
        // the scan goes on to the erased 0/3
        expect_scan(name, r, 0, 0, 0, 0, 0, 0, 1, 1, 0, 3, 0);
        expect_entry(name, r, 0, CauseCorruptRecord, 0, 0, variant, variant, 1, variant, 1);
      end else begin
        // and so for every later gap, so the torn 0/2 also starts at LSN 0
        expect_scan(name, r, 0, 0, 0, 0, 0, 0, 2, 2, 0, 2, 0);
        expect_entry(name, r, 0, CauseCorruptRecord, 0, 0, 0, 0, 1, 0, 1);
        expect_entry(name, r, 1, CauseTornTail, 0, 0, 2, 0, 1, 32'hFFFF_FFFF, 1);
      end
    end

    $display("case trailer flip");
    image = new();
    log.write(image);
    // one bit of trailer word 1 on lane 0 of stripe 0/1
    image.flip_on_read(0, 0, 1, (UnitBodyBytes + 8 + 2) * 8 + 3);
    r = scan(geometry, image, 0, 0, 0);
    expect_scan("trailer flip", r, 3, 184, 1, 2, 1, 2, 0, 0, 0, 3, 0);

    $display("case stale epoch");
    image = new();
    log = new_log(geometry, 1, 0, 0, 4, 100);
    for (int i = 0; i < 4; i++) begin
      void'(log.host(1, 1, random_bytes(30)));
      log.commit();
    end
    log.write(image);
    log = new_log(geometry, 1, 0, 0, 5, 200);
    void'(log.host(1, 1, random_bytes(10)));
    log.commit();
    void'(log.host(1, 1, random_bytes(20)));
    log.commit();
    log.write(image);
    r = scan(geometry, image, 0, 0, 5);
    // LSN 200 (18 -> 24) and 201 (28 -> 32), then epoch 4 at 0/2 where 5 is expected
    expect_scan("stale", r, 2, 56, 1, 201, 1, 201, 1, 1, 0, 2, 5);
    expect_entry("stale", r, 0, CauseStaleEpoch, 0, 0, 2, 202, 1, 32'hFFFF_FFFF, 1);

    $display("case generation start after a torn tail");
    for (int variant = 0; variant < 5; variant++) begin
      image = new();
      log = new_log(geometry, 1, 0, 0, 0, 0);
      void'(log.host(1, 1, random_bytes(30)));
      log.commit();
      void'(log.host(1, 1, random_bytes(31)));
      log.commit();
      void'(log.host(1, 1, random_bytes(32)));
      log.commit();
      log.write(image);
      // variant 0 tears 0/2, 1 leaves it erased, 2 names a wrong previous LSN, 3 skips LSNs 2..5,
      // 4 leaves it erased with LSN 1's header broken, so the firmware resumed at LSN 1
      if (variant == 0 || variant == 2) garbage(image, 0, 0, 2);
      else for (int lane = 0; lane < 4; lane++) image.erase_page(lane, 0, 2);
      if (variant == 4) begin
        // header bytes 3 and 4 of LSN 1, at the start of 0/1
        image.flip_on_read(0, 0, 1, 3 * 8);
        image.flip_on_read(0, 0, 1, 4 * 8);
      end
      // the next generation starts at the next multiple of 16 blocks
      log = new_log(geometry, 1, 16, 0, 0, variant == 3 ? 6 : (variant == 4 ? 1 : 2));
      log.prev_last = (variant == 2) ? 32'd7 : (variant == 4 ? 32'd0 : 32'd1);
      if (variant == 4) begin
        void'(log.host(1, 1, random_bytes(33)));
        log.commit();
      end
      void'(log.host(1, 1, random_bytes(33)));
      log.commit();
      void'(log.host(1, 1, random_bytes(34)));
      log.commit();
      log.write(image);
      r = scan(geometry, image, 0, 0, 0);
      case (variant)
        0: begin
          // LSNs 0..3 replay 40 + 40 + 48 + 48, the torn 0/2 is closed up to the previous LSN 1
          expect_scan("closed torn tail", r, 4, 176, 1, 3, 1, 3, 0, 1, 16, 2, 0);
          expect_entry("closed torn tail", r, 0, CauseTornTail, 1, 0, 2, 2, 1, 1, 1);
          // no gap, one closed entry listed
          expect_equal("closed torn tail: result word 5", r.word(5), 32'h0001_0000);
          // epoch 0, durable tail valid, a record recovered
          expect_equal("closed torn tail: result word 7", r.word(7), 32'h0003_0000);
          // end of the log at block 16 page 2
          expect_equal("closed torn tail: result word 6", r.word(6), 32'h0002_0010);
        end
        1: begin
          // an erased end of generation is not listed
          expect_scan("erased end", r, 4, 176, 1, 3, 1, 3, 0, 0, 16, 2, 0);
        end
        2: begin
          // previous LSN 7 does not name LSN 1: the log ends at the torn 0/2
          expect_scan("wrong previous LSN", r, 2, 80, 1, 1, 1, 1, 1, 1, 0, 2, 0);
          expect_entry("wrong previous LSN", r, 0, CauseTornTail, 0, 0, 2, 2, 1, 32'hFFFF_FFFF,
                       1);
        end
        3: begin
          // LSNs 2..5 dropped at a media fault, listed closed at the generation start 16/0
          expect_scan("fault drop", r, 4, 176, 1, 7, 1, 7, 0, 1, 16, 2, 0);
          expect_entry("fault drop", r, 0, CauseFaultDrop, 1, 16, 0, 2, 1, 5, 1);
        end
        default: begin
          // LSN 0 (40), then LSNs 1..3 of the new generation (48 each); the corrupted LSN 1 of
          // 0/1 is closed by the generation start naming LSN 0, and recovery resumes
          expect_scan("resumed after a corrupted record", r, 4, 184, 1, 3, 1, 3, 0, 1, 16, 3, 0);
          expect_entry("resumed after a corrupted record", r, 0, CauseCorruptRecord, 1, 0, 1, 1, 1,
                       1, 1);
        end
      endcase
    end

    $display("case spare probes");
    for (int variant = 0; variant < 2; variant++) begin
      int unsigned spare;
      log = three_stripes(geometry, 1);
      image = new();
      log.write(image);
      // first spare block of lane 0 is 240 (the first of the last 16 of 256)
      spare = 240 + variant;
      for (int page = 1; page <= 2; page++) begin
        ref_bytes_t unit;
        unit = image.read_page(0, 0, page);
        image.write_page(0, spare, page, unit);
        garbage(image, 0, 0, page);
      end
      if (variant == 1) garbage(image, 0, 240, 1);
      r = scan(geometry, image, 0, 0, 0);
      // every record is found through the remap
      expect_scan($sformatf("spare %0d", spare), r, 3, 184, 1, 2, 1, 2, 0, 0, 0, 3, 0);
    end

    $display("case spare with a failed body crc");
    for (int variant = 0; variant < 2; variant++) begin
      log = three_stripes(geometry, 1);
      image = new();
      log.write(image);
      // a program fail at 0/1 moved 0/1 and 0/2 to spare 240, leaving 0/1 garbage and 0/2 erased
      for (int page = 1; page <= 2; page++) image.write_page(0, 240, page, image.read_page(0, 0, page));
      garbage(image, 0, 0, 1);
      image.erase_page(0, 0, 2);
      // one header bit of LSN variant + 1 (stream byte 3, unit byte 3) fails the spare's body crc
      image.flip_on_read(0, 240, variant + 1, 3 * 8 + 2);
      r = scan(geometry, image, 0, 0, 0);
      // every record is found, variant 0 in the spare with no probe passing its body crc, and
      // variant 1 on the page after the one that took the spare
      expect_scan($sformatf("spare with a failed body crc %0d", variant), r, 3, 184, 1, 2, 1, 2, 0,
                  0, 0, 3, 0);
    end

    $display("case one lap");
    begin
      rfdr_ref_geometry tiny;
      tiny = new();
      tiny.blocks_per_lane = 6;
      tiny.spare_blocks = 2;
      tiny.pages_per_block = 4;
      image = new();
      log = new_log(tiny, 1, 0, 0, 3, 0);
      for (int i = 0; i < 16; i++) begin
        void'(log.host(1, 1, random_bytes(10)));
        log.commit();
      end
      log.write(image);
      // 16 positions, all continue; the lap ends back at 0/0 with the epoch advanced once
      expect_equal("lap: stripes", log.stripes.size(), 16);
      r = scan(tiny, image, 0, 0, 3);
      expect_scan("lap", r, 16, 16 * 24, 1, 15, 1, 15, 0, 0, 0, 0, 4);
      expect_equal("lap flagged", r.lap, 1);
    end

    $display("case LSN wrap");
    log = new_log(geometry, 1, 0, 0, 0, 32'hFFFF_FFFE);
    repeat (4) void'(log.host(1, 1, random_bytes(8)));
    log.commit();
    image = new();
    log.write(image);
    r = scan(geometry, image, 0, 0, 0);
    // LSNs FFFFFFFE, FFFFFFFF, 0, 1, each 16 bytes replayed
    expect_scan("lsn wrap", r, 4, 64, 1, 1, 1, 1, 0, 0, 0, 1, 0);

    $display("case records across full stripes");
    log = new_log(geometry, 1, 0, 0, 0, 0);
    void'(log.host(1, 1, random_bytes(4000)));
    void'(log.host(1, 1, random_bytes(100)));
    void'(log.host(1, 1, random_bytes(20)));
    log.commit();
    // LSN 0 is 4012 bytes, LSN 1 runs from 4012 past 4064 with 60 bytes in 0/1
    expect_equal("straddle: stripes", log.stripes.size(), 2);
    expect_equal("straddle: 0/0 full", log.stripes[0].data.size(), 4064);
    expect_equal("straddle: 0/0 no eob", log.stripes[0].eob, 0);
    expect_equal("straddle: 0/0 last LSN", log.stripes[0].last_lsn, 1);
    expect_equal("straddle: 0/1 first header", log.stripes[1].first_hdr, 60);
    expect_equal("straddle: 0/1 first LSN", log.stripes[1].first_lsn, 1);
    // 60 + 32 + 12 + 12
    expect_equal("straddle: 0/1 valid bytes", log.stripes[1].data.size(), 116);
    image = new();
    log.write(image);
    r = scan(geometry, image, 0, 0, 0);
    // 4008 + 112 + 32 replayed
    expect_scan("straddle from 0/0", r, 3, 4152, 1, 2, 1, 2, 0, 0, 0, 2, 0);
    r = scan(geometry, image, 0, 1, 0);
    // from 0/1 the parser starts at the first header, LSN 2
    expect_scan("straddle from 0/1", r, 1, 32, 1, 2, 1, 2, 0, 0, 0, 2, 0);

    $display("case end-of-burst across a stripe end");
    log = new_log(geometry, 1, 0, 0, 0, 0);
    void'(log.host(1, 1, random_bytes(4044)));
    log.end_of_burst();
    // the record ends at 4056, the end-of-burst at 4068: 4 bytes in 0/1
    expect_equal("eob straddle: stripes", log.stripes.size(), 2);
    expect_equal("eob straddle: 0/0 no eob", log.stripes[0].eob, 0);
    expect_equal("eob straddle: 0/1 eob", log.stripes[1].eob, 1);
    expect_equal("eob straddle: 0/1 bytes", log.stripes[1].data.size(), 4);
    expect_equal("eob straddle: 0/1 no header", log.stripes[1].first_hdr, 16'hFFFF);
    image = new();
    log.write(image);
    r = scan(geometry, image, 0, 0, 0);
    // 8 + 4044 = 4052 rounds to 4056
    expect_scan("eob straddle", r, 1, 4056, 1, 0, 0, 0, 0, 0, 0, 2, 0);
  endtask

  // descriptors to completions, and the log checker

  task automatic test_append_model();
    rfdr_ref_append_model model;
    rfdr_ref_prediction p[$];
    rfdr_ref_report report;
    ref_bytes_t payload;
    model = new();
    report = new();

    p.push_back(model.mode({16'd256, 13'd0, 3'd2}, 32'd512, 32'd3, -1));
    // previous mode is the reset mode, lanes 1 and 256 KiB
    expect_equal("mode ok", p[0].status, StsOk);
    expect_equal("mode returns the reset mode", p[0].result, 32'h0100_0001);
    payload = random_bytes(10);
    p.push_back(model.append(8'h12, payload, 1'b0, -1));
    // first LSN after reset
    expect_equal("first append LSN", p[1].result, 0);
    p.push_back(model.append(8'h1C, payload, 1'b0, -1));
    // type 0xC is the block's
    expect_equal("reserved type", p[2].status, StsReservedType);
    expect_equal("reserved type takes no LSN", p[2].takes_lsn, 0);
    p.push_back(model.barrier(1'b1, -1));
    // covers LSN 0, the last append sequenced
    expect_equal("durable cover", p[3].result, 0);
    p.push_back(model.append(8'h21, payload, 1'b1, -1));
    expect_equal("read error status", p[4].status, StsReadError);
    // the failed record keeps its LSN
    expect_equal("read error LSN", p[4].result, 1);
    p.push_back(model.barrier(1'b0, -1));
    expect_equal("lazy cover", p[5].result, 1);
    p.push_back(model.other(8'd5, -1));
    expect_equal("bad opcode", p[6].status, StsBadOpcode);
    p.push_back(model.mode({16'd256, 13'd0, 3'd5}, 0, 0, -1));
    // five lanes with four built
    expect_equal("five lanes", p[7].status, StsBadMode);
    p.push_back(model.mode({16'd768, 13'd0, 3'd1}, 0, 0, -1));
    // three blocks is not a power of two
    expect_equal("768 KiB segment", p[8].status, StsBadMode);

    // completions in order pass, out of order fail
    model.complete(p[1], OpAppend, StsOk, 0, 0, 0, "append", report);
    model.complete(p[3], OpDurable, StsOk, 0, 0, 0, "durable", report);
    expect_equal("in-order completions pass", report.count, 0);
    model.complete(p[5], OpLazy, StsOk, 1, 0, 0, "lazy", report);
    // the lazy barrier covers LSN 1, whose append has not completed
    expect_equal("barrier before its append is caught", report.count, 1);
    report = new();
    model.complete(p[4], OpAppend, StsReadError, 1, 0, 0, "append", report);
    expect_equal("late append passes", report.count, 0);
    expect_equal("durable record count", model.generations[0].durable_upto, 1);
  endtask

  task automatic test_log_checker();
    rfdr_ref_geometry geometry;
    geometry = new();
    for (int variant = 0; variant < 8; variant++) begin
      rfdr_ref_append_model model;
      rfdr_ref_log_builder log;
      rfdr_ref_image image;
      rfdr_ref_scanner scanner;
      rfdr_ref_scan_result walk;
      rfdr_ref_log_checker log_check;
      rfdr_ref_report report;
      rfdr_ref_prediction p;
      rfdr_ref_record r;
      ref_bytes_t none;
      model = new();
      report = new();
      void'(model.mode({16'd256, 13'd0, 3'd2}, 0, 0, -1));
      log = new(geometry);
      log.start(variant == 6 ? 1 : 0, 0, 0, 2, 0, 0);
      for (int i = 0; i < 6; i++) begin
        ref_bytes_t payload;
        payload = random_bytes(1 + next_random() % 3000);
        p = model.append({4'(i), 4'(i % 12)}, payload, i == 2, -1);
        if (variant == 1 && i == 4) payload[0] ^= 8'h01;
        r = log.host(i, i % 12, payload);
        if (i == 2 && variant != 3) void'(log.abort_marker(i, r.lsn));
        if (i == 3) begin
          p = model.barrier(1'b1, -1);
          model.complete(p, OpDurable, StsOk, 3, 0, 0, "durable", report);
          if (variant == 2) log.add(rfdr_ref_record::make(RecCommit, 0, 2, none));
          else log.add(rfdr_ref_record::make(RecCommit, 0, 3, none));
          if (variant != 4) log.end_of_burst();
        end
      end
      log.commit();
      void'(model.mode({16'd256, 13'd0, 3'd2}, 0, 0, -1));
      image = new();
      log.write(image);
      if (variant == 5) image.flip_stored(1, 0, 0, 8 * 4063);
      if (variant == 7) image.erase_page(1, 0, 0);
      scanner = new(geometry, image);
      walk = scanner.run(variant == 6 ? 1 : 0, 0, 0);
      log_check = new(geometry);
      report = new();
      log_check.check(walk, model, report);
      foreach (report.messages[i]) $display("  variant %0d: %s", variant, report.messages[i]);
      // 0 is legal; 1 payload changed, 2 commit LSN behind, 3 marker missing, 4 commit without
      // end-of-burst, 5 fill byte of lane 1 changed, 6 log at block 1 where the head is block 0,
      // 7 lane 1 of the first stripe lost
      if (variant == 0) expect_equal("legal log passes", report.count, 0);
      else expect_equal($sformatf("illegal log %0d is caught", variant), report.count > 0, 1);
    end
  endtask

  initial begin
    rng_state = 32'h2545_F491;
    test_secded();
    test_crc();
    test_record();
    test_trailer();
    test_stripes();
    test_scans();
    test_append_model();
    test_log_checker();
    // every crc above also ran through the table copy
    if (rfdr_ref_crc::mismatches != 0) fail(rfdr_ref_crc::first_mismatch);
    if (rfdr_ref_crc::uses == 0) fail("no crc was cross-checked");
    $display("%0d checks, %0d crcs cross-checked against zlib, %0d errors", checks,
             rfdr_ref_crc::uses, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
