package rfdr_ref_pkg;
  import rfdr_pkg::*;
  import rfdr_tb_cfg_pkg::*;

  typedef byte unsigned ref_bytes_t[$];

  localparam int unsigned CrcChunk = 256;
  // a generation starts on a multiple of the largest segment
  localparam int unsigned GenerationBlocks = 16;

  import "DPI-C" function int unsigned rfdr_zlib_crc32(
    input int unsigned crc,
    input byte unsigned chunk[CrcChunk],
    input int unsigned length
  );

  typedef enum int {
    DecodeClean,
    DecodeDataFixed,
    DecodeCheckFixed,
    DecodeFailed
  } ref_decode_e;

  typedef enum int {
    UnitGood,
    UnitErased,
    UnitStale,
    UnitLost
  } ref_unit_e;

  typedef enum int {
    StripeGood,
    StripeErased,
    StripeStale,
    StripeLost
  } ref_stripe_e;

  // findings of one check, handed to whoever reports errors
  class rfdr_ref_report;
    string messages[$];
    string checks[$];
    int unsigned count;
    int unsigned limit = 40;

    // a named check is counted apart in the log, so that a known issue can waive it alone
    function void fail(string message, string check = "");
      count++;
      if (messages.size() < limit) begin
        messages.push_back(message);
        checks.push_back(check);
      end
    endfunction

    function bit ok();
      return count == 0;
    endfunction
  endclass

  function automatic bit [31:0] ref_le32(ref_bytes_t data, int unsigned offset);
    return {data[offset+3], data[offset+2], data[offset+1], data[offset]};
  endfunction

  function automatic void ref_push32(ref ref_bytes_t data, input bit [31:0] value);
    for (int i = 0; i < 4; i++) data.push_back(value[8*i+:8]);
  endfunction

  // a string chosen by a condition; a ternary of literals would be padded by $sformatf
  function automatic string ref_when(bit condition, string text);
    return condition ? text : "";
  endfunction

  function automatic bit ref_lsn_before(bit [31:0] a, bit [31:0] b);
    return $signed(a - b) < 0;
  endfunction

  // crc-32 as zlib computes it, and an own table-driven copy that is compared on every use
  class rfdr_ref_crc;
    static bit [31:0] entries[256];
    static bit ready;
    static byte unsigned chunk[CrcChunk];
    static longint unsigned uses;
    static longint unsigned mismatches;
    static string first_mismatch = "";

    static function void setup();
      if (ready) return;
      for (int n = 0; n < 256; n++) begin
        bit [31:0] value;
        value = n;
        repeat (8) value = value[0] ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
        entries[n] = value;
      end
      ready = 1'b1;
    endfunction

    static function bit [31:0] table_crc(ref_bytes_t data);
      bit [31:0] value;
      setup();
      value = 32'hFFFF_FFFF;
      foreach (data[i]) value = entries[value[7:0]^data[i]] ^ (value >> 8);
      return ~value;
    endfunction

    // one bit at a time, straight from the polynomial
    static function bit [31:0] bitwise_crc(ref_bytes_t data);
      bit [31:0] value;
      value = 32'hFFFF_FFFF;
      foreach (data[i]) begin
        value ^= data[i];
        repeat (8) value = value[0] ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
      end
      return ~value;
    endfunction

    static function bit [31:0] zlib_crc(ref_bytes_t data);
      bit [31:0] value;
      int unsigned done;
      value = 32'h0;
      done  = 0;
      while (done < data.size()) begin
        int unsigned count;
        count = data.size() - done;
        if (count > CrcChunk) count = CrcChunk;
        for (int unsigned i = 0; i < count; i++) chunk[i] = data[done+i];
        value = rfdr_zlib_crc32(value, chunk, count);
        done += count;
      end
      return value;
    endfunction

    static function bit [31:0] compute(ref_bytes_t data);
      bit [31:0] expected;
      bit [31:0] own;
      expected = zlib_crc(data);
      own = table_crc(data);
      uses++;
      if (own != expected) begin
        mismatches++;
        if (first_mismatch == "")
          first_mismatch = $sformatf(
              "crc of %0d bytes: zlib 0x%08x, own 0x%08x", data.size(), expected, own);
      end
      return expected;
    endfunction
  endclass

  // hsiao (64,56): column i is the i-th weight-3 byte in ascending order
  class rfdr_ref_secded;
    static byte unsigned columns[56];
    static bit ready;

    static function void setup();
      int n;
      if (ready) return;
      n = 0;
      for (int value = 0; value < 256; value++) begin
        if ($countones(8'(value)) == 3) begin
          columns[n] = value;
          n++;
        end
      end
      ready = 1'b1;
    endfunction

    static function byte unsigned column(int unsigned i);
      setup();
      return columns[i];
    endfunction

    static function bit [7:0] check(bit [55:0] data);
      bit [7:0] value;
      setup();
      value = 8'h0;
      for (int i = 0; i < 56; i++) if (data[i]) value ^= columns[i];
      return value;
    endfunction

    static function bit [63:0] encode(bit [55:0] data);
      return {check(data), data};
    endfunction

    // flipped is the corrected bit (56..63 for check bits), -1 when none
    static function ref_decode_e decode(input bit [63:0] word, output bit [55:0] data,
                                        output int flipped);
      bit [7:0] syndrome;
      setup();
      data = word[55:0];
      flipped = -1;
      syndrome = check(word[55:0]) ^ word[63:56];
      if (syndrome == 8'h0) return DecodeClean;
      if ($countones(syndrome) == 1) begin
        for (int j = 0; j < 8; j++) if (syndrome[j]) flipped = 56 + j;
        return DecodeCheckFixed;
      end
      for (int i = 0; i < 56; i++) begin
        if (syndrome == columns[i]) begin
          data[i] = ~data[i];
          flipped = i;
          return DecodeDataFixed;
        end
      end
      return DecodeFailed;
    endfunction
  endclass

  class rfdr_ref_record;
    bit [3:0] rtype;
    bit [3:0] stream;
    bit [15:0] len;
    bit [31:0] lsn;
    ref_bytes_t payload;

    // as found in a log
    bit [31:0] crc_stored;
    ref_decode_e header_outcome = DecodeClean;
    int stripe_index = -1;
    int end_stripe = -1;
    int offset = -1;
    int generation = -1;

    static function rfdr_ref_record make(bit [3:0] rtype, bit [3:0] stream, bit [31:0] lsn,
                                         ref_bytes_t payload);
      rfdr_ref_record r;
      r = new();
      r.rtype = rtype;
      r.stream = stream;
      r.lsn = lsn;
      r.payload = payload;
      r.len = payload.size();
      r.crc_stored = r.crc();
      return r;
    endfunction

    function rfdr_ref_record copy();
      rfdr_ref_record r;
      r = make(rtype, stream, lsn, payload);
      return r;
    endfunction

    function bit [55:0] fields();
      return {lsn, len, stream, rtype};
    endfunction

    function ref_bytes_t header();
      ref_bytes_t bytes;
      bit [55:0] value;
      value = fields();
      for (int i = 0; i < 7; i++) bytes.push_back(value[8*i+:8]);
      bytes.push_back(rfdr_ref_secded::check(value));
      return bytes;
    endfunction

    function bit [31:0] crc();
      return rfdr_ref_crc::compute(payload);
    endfunction

    function int unsigned size();
      return HeaderBytes + len + CrcBytes;
    endfunction

    function ref_bytes_t bytes();
      ref_bytes_t data;
      data = header();
      foreach (payload[i]) data.push_back(payload[i]);
      ref_push32(data, crc());
      return data;
    endfunction

    // as the scanner writes it: header with a clean check byte, payload, zeros to 8 bytes
    function ref_bytes_t replay();
      ref_bytes_t data;
      data = header();
      foreach (payload[i]) data.push_back(payload[i]);
      while (data.size() % 8 != 0) data.push_back(8'h00);
      return data;
    endfunction

    function int unsigned replay_size();
      return (HeaderBytes + len + 7) & ~32'd7;
    endfunction

    function bit host();
      return rtype <= 4'hB;
    endfunction

    function string describe();
      case (rtype)
        RecCommit: return $sformatf("commit (LSN field 0x%08x)", lsn);
        RecEob: return $sformatf("end-of-burst (LSN field 0x%08x)", lsn);
        RecAbort:
        return $sformatf(
            "abort marker stream %0d (LSN field 0x%08x, len %0d)", stream, lsn, len);
        RecReserved: return $sformatf("reserved record type 0xF (LSN field 0x%08x)", lsn);
        default:
        return $sformatf("host record LSN 0x%08x stream %0d type 0x%0x len %0d", lsn, stream,
                         rtype, len);
      endcase
    endfunction
  endclass

  class rfdr_ref_trailer;
    bit [31:0] first_lsn;
    bit [31:0] last_lsn;
    bit [15:0] epoch;
    bit [15:0] block;
    bit [7:0] page;
    bit [31:0] body_crc;
    bit [15:0] first_hdr = 16'hFFFF;
    bit [1:0] lane;
    bit [1:0] lane_count_m1;
    bit gen_start;
    bit eob;
    bit [31:0] prev_last_lsn;
    bit [15:0] valid_bytes;
    bit [3:0] seg_log2;

    // decode outcome
    bit decodes = 1'b1;
    bit erased;
    int unsigned corrected;
    bit [7:0] marker = 8'h5A;
    bit reserved_set;

    function bit [55:0] word_fields(int unsigned w);
      case (w)
        0: return {8'h5A, epoch, first_lsn};
        1: return {page, block, last_lsn};
        2: return {2'b00, eob, gen_start, lane_count_m1, lane, first_hdr, body_crc};
        default: return {4'h0, seg_log2, valid_bytes, prev_last_lsn};
      endcase
    endfunction

    // decodes with the marker in place, and is not all ones
    function bit valid();
      return decodes && marker == 8'h5A && !erased;
    endfunction

    function ref_bytes_t bytes();
      ref_bytes_t data;
      for (int unsigned w = 0; w < 4; w++) begin
        bit [55:0] value;
        value = word_fields(w);
        for (int i = 0; i < 7; i++) data.push_back(value[8*i+:8]);
        data.push_back(rfdr_ref_secded::check(value));
      end
      return data;
    endfunction

    static function rfdr_ref_trailer parse(ref_bytes_t raw, int unsigned offset);
      rfdr_ref_trailer t;
      t = new();
      t.erased = 1'b1;
      t.decodes = 1'b1;
      t.corrected = 0;
      for (int unsigned i = 0; i < TrailerBytes; i++) if (raw[offset+i] != 8'hFF) t.erased = 1'b0;
      for (int unsigned w = 0; w < 4; w++) begin
        bit [63:0] word;
        bit [55:0] data;
        int flipped;
        ref_decode_e outcome;
        for (int i = 0; i < 8; i++) word[8*i+:8] = raw[offset+8*w+i];
        outcome = rfdr_ref_secded::decode(word, data, flipped);
        if (outcome == DecodeFailed) t.decodes = 1'b0;
        else if (outcome != DecodeClean) t.corrected++;
        case (w)
          0: begin
            t.first_lsn = data[31:0];
            t.epoch = data[47:32];
            t.marker = data[55:48];
          end
          1: begin
            t.last_lsn = data[31:0];
            t.block = data[47:32];
            t.page = data[55:48];
          end
          2: begin
            t.body_crc = data[31:0];
            t.first_hdr = data[47:32];
            t.lane = data[49:48];
            t.lane_count_m1 = data[51:50];
            t.gen_start = data[52];
            t.eob = data[53];
            if (data[55:54] != 0) t.reserved_set = 1'b1;
          end
          default: begin
            t.prev_last_lsn = data[31:0];
            t.valid_bytes = data[47:32];
            t.seg_log2 = data[51:48];
            if (data[55:52] != 0) t.reserved_set = 1'b1;
          end
        endcase
      end
      return t;
    endfunction

    function string describe();
      return $sformatf(
          "epoch %0d pos %0d/%0d lane %0d of %0d lsn 0x%08x..0x%08x hdr 0x%04x V %0d eob %0d gen %0d prev 0x%08x seg %0d crc 0x%08x",
          epoch, block, page, lane, lane_count_m1 + 1, first_lsn, last_lsn, first_hdr,
          valid_bytes, eob, gen_start, prev_last_lsn, seg_log2, body_crc);
    endfunction

    // field by field, naming the first difference
    function string differs(rfdr_ref_trailer other);
      if (first_lsn != other.first_lsn)
        return $sformatf("first LSN 0x%08x, expected 0x%08x", first_lsn, other.first_lsn);
      if (last_lsn != other.last_lsn)
        return $sformatf("last LSN 0x%08x, expected 0x%08x", last_lsn, other.last_lsn);
      if (epoch != other.epoch) return $sformatf("epoch %0d, expected %0d", epoch, other.epoch);
      if (block != other.block) return $sformatf("block %0d, expected %0d", block, other.block);
      if (page != other.page) return $sformatf("page %0d, expected %0d", page, other.page);
      if (body_crc != other.body_crc)
        return $sformatf("body CRC 0x%08x, expected 0x%08x", body_crc, other.body_crc);
      if (first_hdr != other.first_hdr)
        return $sformatf("first header 0x%04x, expected 0x%04x", first_hdr, other.first_hdr);
      if (lane != other.lane) return $sformatf("lane %0d, expected %0d", lane, other.lane);
      if (lane_count_m1 != other.lane_count_m1)
        return $sformatf("lane count %0d, expected %0d", lane_count_m1 + 1,
                         other.lane_count_m1 + 1);
      if (gen_start != other.gen_start)
        return $sformatf("generation start %0d, expected %0d", gen_start, other.gen_start);
      if (eob != other.eob) return $sformatf("end of burst %0d, expected %0d", eob, other.eob);
      if (prev_last_lsn != other.prev_last_lsn)
        return $sformatf("previous last LSN 0x%08x, expected 0x%08x", prev_last_lsn,
                         other.prev_last_lsn);
      if (valid_bytes != other.valid_bytes)
        return $sformatf("valid bytes %0d, expected %0d", valid_bytes, other.valid_bytes);
      if (seg_log2 != other.seg_log2)
        return $sformatf("segment log2 %0d, expected %0d", seg_log2, other.seg_log2);
      return "";
    endfunction
  endclass

  class rfdr_ref_geometry;
    int unsigned blocks_per_lane = RfdrDefaultCfg.BlocksPerLane;
    int unsigned pages_per_block = RfdrDefaultCfg.PagesPerBlock;
    int unsigned spare_blocks = RfdrDefaultCfg.SpareBlocks;

    function int unsigned log_blocks();
      return blocks_per_lane - spare_blocks;
    endfunction

    function int unsigned positions();
      return log_blocks() * pages_per_block;
    endfunction

    function int unsigned index(int unsigned block, int unsigned page);
      return block * pages_per_block + page;
    endfunction

    function void step(inout bit [15:0] block, inout bit [7:0] page, inout bit [15:0] epoch);
      if (page + 1 < pages_per_block) begin
        page++;
        return;
      end
      page = 0;
      if (block + 1 < log_blocks()) begin
        block++;
      end else begin
        block = 0;
        epoch++;
      end
    endfunction

    function int unsigned distance(int unsigned from_block, int unsigned from_page,
                                   int unsigned to_block, int unsigned to_page);
      return (index(to_block, to_page) + positions() - index(from_block, from_page)) % positions();
    endfunction
  endclass

  // one stripe of the stream: its valid bytes and trailer fields
  class rfdr_ref_stripe;
    int unsigned lanes = 1;
    ref_bytes_t data;
    bit [15:0] block;
    bit [7:0] page;
    bit [15:0] epoch;
    bit [3:0] seg_log2;
    bit eob;
    bit gen_start;
    bit [31:0] first_lsn;
    bit [31:0] last_lsn;
    bit [31:0] prev_last_lsn;
    bit [15:0] first_hdr = 16'hFFFF;

    function int unsigned capacity();
      return lanes * UnitBodyBytes;
    endfunction

    function int unsigned group();
      return (data.size() + lanes - 1) / lanes;
    endfunction

    // stream byte k goes to lane k mod N as unit byte k div N, then pad and fill
    function ref_bytes_t body(int unsigned lane);
      ref_bytes_t bytes;
      int unsigned g;
      g = group();
      for (int unsigned j = 0; j < UnitBodyBytes; j++) begin
        int unsigned k;
        k = j * lanes + lane;
        if (j >= g) bytes.push_back(FillByte);
        else if (k < data.size()) bytes.push_back(data[k]);
        else bytes.push_back(PadByte);
      end
      return bytes;
    endfunction

    function rfdr_ref_trailer trailer(int unsigned lane, bit [31:0] body_crc);
      rfdr_ref_trailer t;
      t = new();
      t.first_lsn = first_lsn;
      t.last_lsn = last_lsn;
      t.epoch = epoch;
      t.block = block;
      t.page = page;
      t.body_crc = body_crc;
      t.first_hdr = first_hdr;
      t.lane = lane;
      t.lane_count_m1 = lanes - 1;
      t.gen_start = gen_start;
      t.eob = eob;
      t.prev_last_lsn = gen_start ? prev_last_lsn : 32'h0;
      t.valid_bytes = data.size();
      t.seg_log2 = seg_log2;
      return t;
    endfunction

    function ref_bytes_t unit(int unsigned lane);
      ref_bytes_t bytes;
      ref_bytes_t tail;
      rfdr_ref_trailer t;
      bytes = body(lane);
      t = trailer(lane, rfdr_ref_crc::compute(bytes));
      tail = t.bytes();
      foreach (tail[i]) bytes.push_back(tail[i]);
      return bytes;
    endfunction

    function string where();
      return $sformatf("stripe %0d/%0d", block, page);
    endfunction
  endclass

  // flash contents seen by the scanner, all 0xFF where erased
  virtual class rfdr_ref_media;
    virtual function ref_bytes_t read_page(int unsigned lane, int unsigned block,
                                           int unsigned page);
      ref_bytes_t bytes;
      for (int unsigned i = 0; i < PageBytes; i++) bytes.push_back(8'hFF);
      return bytes;
    endfunction
  endclass

  class rfdr_ref_image extends rfdr_ref_media;
    ref_bytes_t pages[longint unsigned];
    int unsigned flips[longint unsigned][$];

    static function longint unsigned key(int unsigned lane, int unsigned block, int unsigned page);
      return {24'd0, 8'(lane), 16'(block), 16'(page)};
    endfunction

    function void write_page(int unsigned lane, int unsigned block, int unsigned page,
                             ref_bytes_t bytes);
      pages[key(lane, block, page)] = bytes;
    endfunction

    function void erase_page(int unsigned lane, int unsigned block, int unsigned page);
      pages.delete(key(lane, block, page));
    endfunction

    // a bit of the stored page, like a wear fault
    function void flip_stored(int unsigned lane, int unsigned block, int unsigned page,
                              int unsigned bit_index);
      longint unsigned k;
      k = key(lane, block, page);
      if (!pages.exists(k)) pages[k] = super.read_page(lane, block, page);
      pages[k][bit_index/8][bit_index%8] ^= 1'b1;
    endfunction

    // a bit that reads wrong, like the lane model's read hook
    function void flip_on_read(int unsigned lane, int unsigned block, int unsigned page,
                               int unsigned bit_index);
      flips[key(lane, block, page)].push_back(bit_index);
    endfunction

    virtual function ref_bytes_t read_page(int unsigned lane, int unsigned block,
                                           int unsigned page);
      ref_bytes_t bytes;
      longint unsigned k;
      k = key(lane, block, page);
      if (pages.exists(k)) bytes = pages[k];
      else bytes = super.read_page(lane, block, page);
      if (flips.exists(k)) foreach (flips[k][i]) bytes[flips[k][i]/8][flips[k][i]%8] ^= 1'b1;
      return bytes;
    endfunction
  endclass

  // packs records into stripes the way the stream is cut, and places the stripes in the log
  class rfdr_ref_log_builder;
    rfdr_ref_geometry geometry;
    int unsigned lanes = 1;
    bit [3:0] seg_log2;
    bit [15:0] block;
    bit [7:0] page;
    bit [15:0] epoch;
    bit [31:0] next_lsn;
    bit [31:0] last_host;
    bit gen_pending;
    bit [31:0] prev_last;
    rfdr_ref_stripe open;
    rfdr_ref_stripe stripes[$];
    rfdr_ref_record records[$];
    // lsn field of a trailing fragment whose header is not complete, taken from the media
    bit fragment_lsn_known = 1'b1;

    function new(rfdr_ref_geometry geometry);
      this.geometry = geometry;
    endfunction

    function void start(int unsigned block, int unsigned page, bit [15:0] epoch,
                        int unsigned lanes, bit [3:0] seg_log2, bit [31:0] next_lsn);
      this.block = block;
      this.page = page;
      this.epoch = epoch;
      this.lanes = lanes;
      this.seg_log2 = seg_log2;
      this.next_lsn = next_lsn;
      last_host = next_lsn - 1;
      prev_last = next_lsn - 1;
      gen_pending = 1'b1;
      open = null;
    endfunction

    function void open_stripe();
      open = new();
      open.lanes = lanes;
      open.seg_log2 = seg_log2;
    endfunction

    function void close(bit by_eob);
      open.eob = by_eob;
      open.block = block;
      open.page = page;
      open.epoch = epoch;
      open.gen_start = gen_pending;
      open.prev_last_lsn = gen_pending ? prev_last : 32'h0;
      gen_pending = 1'b0;
      stripes.push_back(open);
      geometry.step(block, page, epoch);
      open = null;
    endfunction

    function void add(rfdr_ref_record r);
      ref_bytes_t bytes;
      bytes = r.bytes();
      records.push_back(r);
      foreach (bytes[i]) begin
        if (open == null) open_stripe();
        if (open.data.size() == 0) open.first_lsn = r.lsn;
        if (i == 0) begin
          if (open.first_hdr == 16'hFFFF) open.first_hdr = open.data.size();
          r.stripe_index = stripes.size();
          r.offset = open.data.size();
        end
        open.last_lsn = r.lsn;
        open.data.push_back(bytes[i]);
        if (open.data.size() == open.capacity()) begin
          r.end_stripe = stripes.size();
          close(r.rtype == RecEob && i == bytes.size() - 1);
        end
      end
      if (open != null && open.data.size() > 0) r.end_stripe = stripes.size();
      if (r.rtype == RecEob && open != null && open.data.size() > 0) close(1'b1);
    endfunction

    // the start of a record that runs into a stripe that was never programmed
    function void add_fragment(ref_bytes_t bytes, bit [31:0] lsn_field);
      foreach (bytes[i]) begin
        if (open == null) open_stripe();
        if (open.data.size() == 0) open.first_lsn = lsn_field;
        if (i == 0 && open.first_hdr == 16'hFFFF) open.first_hdr = open.data.size();
        open.last_lsn = lsn_field;
        open.data.push_back(bytes[i]);
        if (open.data.size() == open.capacity()) close(1'b0);
      end
    endfunction

    function rfdr_ref_record host(bit [3:0] stream, bit [3:0] rtype, ref_bytes_t payload);
      rfdr_ref_record r;
      r = rfdr_ref_record::make(rtype, stream, next_lsn, payload);
      last_host = next_lsn;
      next_lsn++;
      add(r);
      return r;
    endfunction

    function rfdr_ref_record abort_marker(bit [3:0] stream, bit [31:0] failed);
      rfdr_ref_record r;
      ref_bytes_t payload;
      ref_push32(payload, failed);
      r = rfdr_ref_record::make(RecAbort, stream, last_host, payload);
      add(r);
      return r;
    endfunction

    function void end_of_burst();
      ref_bytes_t none;
      add(rfdr_ref_record::make(RecEob, 4'h0, last_host, none));
    endfunction

    function void commit();
      ref_bytes_t none;
      add(rfdr_ref_record::make(RecCommit, 4'h0, last_host, none));
      end_of_burst();
    endfunction

    function void write(rfdr_ref_image image);
      foreach (stripes[s]) begin
        for (int unsigned lane = 0; lane < stripes[s].lanes; lane++) begin
          ref_bytes_t bytes;
          bytes = stripes[s].unit(lane);
          image.write_page(lane, stripes[s].block, stripes[s].page, bytes);
        end
      end
    endfunction
  endclass

  class rfdr_ref_remap;
    int unsigned logical;
    int unsigned first_page;
    int unsigned spare;
    bit adopted;
  endclass

  // The bad-block table of every lane. A remap takes the lane's lowest spare block that no valid
  // entry holds and goes after the highest valid entry, and with no spare or entry left it ends
  // the generation. An erase that fails goes on to the spare, so a lane's erase can change the
  // table from its command until an erase passes or finds nothing left, and a table write is
  // refused in that time, media fault or not.
  class rfdr_ref_bbt;
    rfdr_ref_geometry geometry = new();
    bit valid[MaxLanes][RfdrDefaultCfg.BbtEntries];
    int unsigned logical[MaxLanes][RfdrDefaultCfg.BbtEntries];
    int unsigned first_page[MaxLanes][RfdrDefaultCfg.BbtEntries];
    int unsigned spare[MaxLanes][RfdrDefaultCfg.BbtEntries];
    bit erasing[MaxLanes];
    int unsigned erase_logical[MaxLanes];

    function void write(int unsigned lane, int unsigned index, bit entry_valid,
                        int unsigned block, int unsigned page, int unsigned spare_block);
      valid[lane][index] = entry_valid;
      logical[lane][index] = block;
      first_page[lane][index] = page;
      spare[lane][index] = spare_block;
    endfunction

    function int lowest_spare(int unsigned lane);
      for (int unsigned b = geometry.log_blocks(); b < geometry.blocks_per_lane; b++) begin
        bit held;
        held = 1'b0;
        foreach (valid[lane][i]) if (valid[lane][i] && spare[lane][i] == b) held = 1'b1;
        if (!held) return int'(b);
      end
      return -1;
    endfunction

    function int append_index(int unsigned lane);
      int index;
      index = 0;
      foreach (valid[lane][i]) if (valid[lane][i]) index = i + 1;
      return (index < RfdrDefaultCfg.BbtEntries) ? index : -1;
    endfunction

    // the spare taken, or -1 with no spare or entry left
    function int remap(int unsigned lane, int unsigned block, int unsigned page);
      int spare_block;
      int index;
      spare_block = lowest_spare(lane);
      index = append_index(lane);
      if (spare_block < 0 || index < 0) return -1;
      write(lane, index, 1'b1, block, page, spare_block);
      return spare_block;
    endfunction

    // the log block that an erase of a physical block stands for
    function int unsigned logical_of(int unsigned lane, int unsigned block);
      int unsigned found;
      found = block;
      foreach (valid[lane][i]) if (valid[lane][i] && spare[lane][i] == block) found = logical[lane][i];
      return found;
    endfunction

    function void erase_command(int unsigned lane, int unsigned block);
      if (!erasing[lane]) erase_logical[lane] = logical_of(lane, block);
      erasing[lane] = 1'b1;
    endfunction

    // the spare erased next, or -1 when the lane's erase is over
    function int erase_status(int unsigned lane, bit fail);
      int spare_block;
      spare_block = fail ? remap(lane, erase_logical[lane], 0) : -1;
      erasing[lane] = spare_block >= 0;
      return spare_block;
    endfunction

    function bit table_busy();
      foreach (erasing[lane]) if (erasing[lane]) return 1'b1;
      return 1'b0;
    endfunction

    function bit write_accepted(bit quiesced);
      return quiesced && !table_busy();
    endfunction
  endclass

  class rfdr_ref_unit;
    int unsigned lane;
    int unsigned block;
    int unsigned page;
    ref_bytes_t raw;
    rfdr_ref_trailer trailer;
    bit body_ok;
    bit from_probe;
    ref_unit_e kind = UnitLost;

    function ref_bytes_t body();
      ref_bytes_t bytes;
      for (int unsigned i = 0; i < UnitBodyBytes; i++) bytes.push_back(raw[i]);
      return bytes;
    endfunction
  endclass

  class rfdr_ref_stripe_view;
    ref_stripe_e kind;
    bit [15:0] block;
    bit [7:0] page;
    bit [15:0] epoch;
    int unsigned lanes;
    rfdr_ref_unit units[MaxLanes];
    rfdr_ref_trailer head;
    ref_bytes_t data;
    int generation;
    // bytes of a record that was still open when the stripe ended
    ref_bytes_t tail_fragment;

    function string where();
      return $sformatf("stripe %0d/%0d", block, page);
    endfunction
  endclass

  class rfdr_ref_gap;
    bit [31:0] first_lsn;
    bit [31:0] last_lsn;
    bit [7:0] cause;
    bit closed;
    bit [15:0] block;
    bit [7:0] page;
    // whether the specification fixes the value, so that it is compared exactly
    bit first_fixed;
    bit last_fixed;
    int generation;

    function string describe();
      return $sformatf("cause %0d%s at %0d/%0d, LSN 0x%08x%s..0x%08x%s", cause,
                       ref_when(closed, " (closed)"), block, page, first_lsn,
                       ref_when(!first_fixed, "?"), last_lsn, ref_when(!last_fixed, "?"));
    endfunction
  endclass

  class rfdr_ref_scan_result;
    bit [7:0] status;
    bit tail_valid;
    bit [31:0] tail;
    bit any;
    bit [31:0] last_lsn;
    int unsigned records;
    int unsigned bytes;
    rfdr_ref_gap entries[$];
    int unsigned gap_count;
    bit [15:0] end_block;
    bit [7:0] end_page;
    bit [15:0] end_epoch;
    bit lap;
    ref_bytes_t replay;
    rfdr_ref_record recovered[$];

    // the log as walked
    rfdr_ref_stripe_view stripes[$];
    rfdr_ref_record parsed[$];
    int generation_starts[$];
    bit parse_stopped;
    string trace[$];

    function bit [31:0] word(int unsigned w);
      case (w)
        0: return {24'd0, status};
        1: return tail;
        2: return last_lsn;
        3: return records;
        4: return bytes;
        5: return {16'(listed()), gap_count[15:0]};
        6: return {8'd0, end_page, end_block};
        default: return {14'd0, any, tail_valid, end_epoch};
      endcase
    endfunction

    function bit [31:0] completion_w3();
      return {14'd0, any, tail_valid, gap_count[15:0]};
    endfunction

    function int unsigned listed();
      return entries.size() < MaxGapEntries ? entries.size() : MaxGapEntries;
    endfunction

    function string summary();
      string text;
      text = $sformatf(
          "records %0d bytes %0d last 0x%08x (any %0d) tail 0x%08x (valid %0d) gaps %0d entries %0d end %0d/%0d epoch %0d%s",
          records, bytes, last_lsn, any, tail, tail_valid, gap_count, entries.size(), end_block,
          end_page, end_epoch, ref_when(lap, " after one lap"));
      foreach (entries[i]) text = {text, "; ", entries[i].describe()};
      return text;
    endfunction
  endclass

  // the redo scan of the specification, run on a media image
  class rfdr_ref_scanner;
    rfdr_ref_geometry geometry;
    rfdr_ref_media media;
    rfdr_ref_remap remaps[MaxLanes][$];
    // spares that a probe read with a unit that continues the log or is lost, per lane
    int unsigned taken[MaxLanes][$];
    bit tracing;

    rfdr_ref_scan_result result;
    int unsigned lanes_now;
    bit first_stripe;
    bit writing;
    bit need_sync;
    ref_bytes_t carry;
    int carry_where[$];
    int unsigned carry_head;
    bit gen_pending;
    bit [31:0] gen_prev_last;
    bit [15:0] gen_block;
    bit [7:0] gen_page;
    int generation;
    bit any_host;
    bit [31:0] last_host;
    // entries listed since the last recovered record, closed by a generation start
    int unsigned open_from;
    // lsn fields of the first record of the first stripe and of the last record of the last
    // stripe that continued the log
    bit any_good;
    bit [31:0] first_good_lsn;
    bit [31:0] last_good_lsn;

    function new(rfdr_ref_geometry geometry, rfdr_ref_media media);
      this.geometry = geometry;
      this.media = media;
    endfunction

    function void add_remap(int unsigned lane, int unsigned logical, int unsigned first_page,
                            int unsigned spare, bit adopted = 1'b0);
      rfdr_ref_remap entry;
      entry = new();
      entry.logical = logical;
      entry.first_page = first_page;
      entry.spare = spare;
      entry.adopted = adopted;
      remaps[lane].push_back(entry);
    endfunction

    function int unsigned physical(int unsigned lane, int unsigned block, int unsigned page);
      int unsigned where;
      where = block;
      foreach (remaps[lane][i]) begin
        if (remaps[lane][i].logical == block && page >= remaps[lane][i].first_page)
          where = remaps[lane][i].spare;
      end
      return where;
    endfunction

    // The lowest spare blocks that no entry uses and no probe took, in the order the writer takes
    // them. The writer takes the lowest spare outside its table, so every spare below one that
    // the block adopted was already in the table then, a failed spare included, and is skipped.
    // A taken spare does not raise that floor, and neither does a loaded entry.
    function void unused_spares(int unsigned lane, int unsigned block,
                                output int unsigned spares[$]);
      int unsigned first;
      first = geometry.log_blocks();
      foreach (remaps[lane][i])
        if (remaps[lane][i].adopted && remaps[lane][i].logical == block &&
            remaps[lane][i].spare >= first)
          first = remaps[lane][i].spare + 1;
      spares.delete();
      for (int unsigned b = first; b < geometry.blocks_per_lane; b++) begin
        bit used;
        used = 1'b0;
        foreach (remaps[lane][i]) if (remaps[lane][i].spare == b) used = 1'b1;
        foreach (taken[lane][i]) if (taken[lane][i] == b) used = 1'b1;
        if (!used && spares.size() < 2) spares.push_back(b);
      end
    endfunction

    // A spare whose unit continues the log or is lost was taken by the block for that unit. One
    // that reads erased or holds another position's trailer may belong to a later block whose
    // erase failed, so it stays unused.
    function void note_probe(rfdr_ref_unit probe, bit continued);
      if (!continued && (probe.trailer.valid() || probe.trailer.erased)) return;
      foreach (taken[probe.lane][i]) if (taken[probe.lane][i] == probe.block) return;
      taken[probe.lane].push_back(probe.block);
      if (tracing)
        result.trace.push_back($sformatf("lane %0d: spare %0d taken at page %0d", probe.lane,
                                         probe.block, probe.page));
    endfunction

    function rfdr_ref_unit load(int unsigned lane, int unsigned block, int unsigned page);
      rfdr_ref_unit u;
      ref_bytes_t body;
      u = new();
      u.lane = lane;
      u.block = block;
      u.page = page;
      u.raw = media.read_page(lane, block, page);
      u.trailer = rfdr_ref_trailer::parse(u.raw, UnitBodyBytes);
      body = u.body();
      u.body_ok = u.trailer.valid() && rfdr_ref_crc::compute(body) == u.trailer.body_crc;
      return u;
    endfunction

    // the previous generation ends at the last recovered LSN, any value before the first record
    function bit chain_ok(rfdr_ref_trailer t);
      return !result.any || t.prev_last_lsn == result.last_lsn;
    endfunction

    // lane 0 takes any lane count
    function bit continues(rfdr_ref_unit u, int unsigned block, int unsigned page,
                           bit [15:0] epoch, int unsigned lane, int unsigned lanes,
                           bit allow_generation);
      rfdr_ref_trailer t;
      t = u.trailer;
      if (!t.valid()) return 1'b0;
      if (t.block != block || t.page != page || t.lane != lane) return 1'b0;
      if (lanes != 0 && t.lane_count_m1 != lanes - 1) return 1'b0;
      if (t.epoch == epoch) return 1'b1;
      return allow_generation && t.gen_start && chain_ok(t);
    endfunction

    function rfdr_ref_unit resolve(int unsigned lane, int unsigned block, int unsigned page,
                                   bit [15:0] epoch, int unsigned lanes,
                                   bit allow_generation);
      rfdr_ref_unit u;
      rfdr_ref_unit probes[$];
      int unsigned spares[$];
      u = load(lane, physical(lane, block, page), page);
      if (continues(u, block, page, epoch, lane, lanes, allow_generation) && u.body_ok) begin
        u.kind = UnitGood;
        return u;
      end
      // the probe reads up to two spares and stops at the first that passes
      unused_spares(lane, block, spares);
      foreach (spares[i]) begin
        rfdr_ref_unit probe;
        bit continued;
        probe = load(lane, spares[i], page);
        probes.push_back(probe);
        continued = continues(probe, block, page, epoch, lane, lanes, allow_generation);
        note_probe(probe, continued);
        if (continued && probe.body_ok) begin
          add_remap(lane, block, page, spares[i], 1'b1);
          probe.kind = UnitGood;
          probe.from_probe = 1'b1;
          if (tracing)
            result.trace.push_back($sformatf(
                                   "lane %0d: %0d/%0d adopted from spare %0d", lane, block, page,
                                   spares[i]));
          return probe;
        end
      end
      // a trailer that continues the log is kept, records are judged on their own
      if (continues(u, block, page, epoch, lane, lanes, allow_generation)) begin
        u.kind = UnitGood;
        return u;
      end
      foreach (probes[i]) begin
        rfdr_ref_unit probe;
        probe = probes[i];
        if (continues(probe, block, page, epoch, lane, lanes, allow_generation)) begin
          add_remap(lane, block, page, spares[i], 1'b1);
          probe.kind = UnitGood;
          probe.from_probe = 1'b1;
          if (tracing)
            result.trace.push_back($sformatf(
                                   "lane %0d: %0d/%0d adopted from spare %0d with a failed body crc",
                                   lane, block, page, spares[i]));
          return probe;
        end
      end
      if (u.trailer.erased) u.kind = UnitErased;
      else if (u.trailer.valid() && u.trailer.block == block && u.trailer.page == page &&
               u.trailer.lane == lane && (lanes == 0 || u.trailer.lane_count_m1 == lanes - 1) &&
               $signed(16'(u.trailer.epoch - epoch)) < 0)
        u.kind = UnitStale;
      else u.kind = UnitLost;
      return u;
    endfunction

    function rfdr_ref_stripe_view read_stripe(int unsigned block, int unsigned page,
                                              bit [15:0] epoch, int unsigned fallback_lanes);
      rfdr_ref_stripe_view v;
      rfdr_ref_unit u0;
      int unsigned good;
      int unsigned erased;
      int unsigned stale;
      v = new();
      v.block = block;
      v.page = page;
      v.epoch = epoch;
      v.generation = generation;
      u0 = resolve(0, block, page, epoch, 0, 1'b1);
      v.units[0] = u0;
      v.head = u0.trailer;
      if (u0.trailer.valid() && u0.trailer.block == block && u0.trailer.page == page &&
          u0.trailer.lane == 0)
        v.lanes = u0.trailer.lane_count_m1 + 1;
      else v.lanes = fallback_lanes == 0 ? 1 : fallback_lanes;
      // a generation start on lane 0 brings its own epoch
      if (u0.kind == UnitGood) v.epoch = u0.trailer.epoch;
      for (int unsigned lane = 1; lane < v.lanes; lane++)
        v.units[lane] = resolve(lane, block, page, v.epoch, v.lanes, u0.kind != UnitGood);
      good = 0;
      erased = 0;
      stale = 0;
      for (int unsigned lane = 0; lane < v.lanes; lane++) begin
        case (v.units[lane].kind)
          UnitGood: good++;
          UnitErased: erased++;
          UnitStale: stale++;
          default: ;
        endcase
      end
      if (good == v.lanes) v.kind = StripeGood;
      else if (erased == v.lanes) v.kind = StripeErased;
      else if (good + stale == v.lanes) v.kind = StripeStale;
      else v.kind = StripeLost;
      if (v.kind == StripeGood && (u0.trailer.valid_bytes == 0 ||
                                   u0.trailer.valid_bytes > v.lanes * UnitBodyBytes))
        v.kind = StripeLost;
      if (v.kind == StripeGood) begin
        ref_bytes_t bodies[MaxLanes];
        for (int unsigned lane = 0; lane < v.lanes; lane++) bodies[lane] = v.units[lane].raw;
        for (int unsigned k = 0; k < u0.trailer.valid_bytes; k++)
          v.data.push_back(bodies[k%v.lanes][k/v.lanes]);
      end
      return v;
    endfunction

    // gap bookkeeping

    // the last recovered LSN of the gap table: the last record replayed while no gap has been
    // listed since, one less than the first lsn field of the first stripe that continued the log
    // while nothing has been replayed, else the lsn field of the last record that continued the
    // log, else 0
    function bit [31:0] last_reference();
      if (result.any && open_from == result.entries.size()) return result.last_lsn;
      if (!result.any && any_good) return first_good_lsn - 1;
      if (any_good) return last_good_lsn;
      return 32'h0;
    endfunction

    function void add_entry(bit [7:0] cause, bit [15:0] block, bit [7:0] page,
                            bit [31:0] last_lsn);
      rfdr_ref_gap g;
      g = new();
      g.cause = cause;
      g.closed = 1'b0;
      g.block = block;
      g.page = page;
      g.first_lsn = last_reference() + 1;
      g.last_lsn = last_lsn;
      g.first_fixed = 1'b1;
      g.last_fixed = 1'b1;
      g.generation = generation;
      result.entries.push_back(g);
      result.gap_count++;
      writing = 1'b0;
      result.parse_stopped = 1'b1;
      if (tracing) result.trace.push_back($sformatf("entry %s", g.describe()));
    endfunction

    function void add_fault_drop(bit [31:0] first, bit [31:0] last);
      rfdr_ref_gap g;
      g = new();
      g.cause = CauseFaultDrop;
      g.closed = 1'b1;
      g.block = gen_block;
      g.page = gen_page;
      g.first_lsn = first;
      g.last_lsn = last;
      g.first_fixed = 1'b1;
      g.last_fixed = 1'b1;
      g.generation = generation;
      result.entries.push_back(g);
    endfunction

    // a generation start that names the last recovered LSN: nothing listed since is missing
    function void close_entries(bit [31:0] prev_last);
      for (int unsigned i = open_from; i < result.entries.size(); i++) begin
        if (result.entries[i].closed) continue;
        result.entries[i].closed = 1'b1;
        if (result.entries[i].cause == CauseTornTail) result.entries[i].last_lsn = prev_last;
        result.gap_count--;
      end
      writing = 1'b1;
    endfunction

    // record parser

    function void corrupt(rfdr_ref_stripe_view v, bit header_known, bit [31:0] lsn);
      add_entry(CauseCorruptRecord, v.block, v.page,
                header_known ? lsn : last_reference() + 1);
    endfunction

    function void take_record(rfdr_ref_record r, rfdr_ref_stripe_view v);
      ref_bytes_t bytes;
      if (r.host()) begin
        if (gen_pending) begin
          if (r.lsn != gen_prev_last + 1) add_fault_drop(gen_prev_last + 1, r.lsn - 1);
          gen_pending = 1'b0;
        end else if (any_host && r.lsn != last_host + 1) begin
          corrupt(v, 1'b1, r.lsn);
          return;
        end
        any_host  = 1'b1;
        last_host = r.lsn;
      end
      case (r.rtype)
        RecCommit: begin
          result.tail_valid = 1'b1;
          result.tail = r.lsn;
        end
        RecEob: ;
        RecReserved: begin
          corrupt(v, 1'b1, r.lsn);
          return;
        end
        default: begin
          bytes = r.replay();
          foreach (bytes[i]) result.replay.push_back(bytes[i]);
          result.records++;
          result.bytes += bytes.size();
          result.recovered.push_back(r);
          result.any = 1'b1;
          result.last_lsn = r.lsn;
        end
      endcase
      open_from = result.entries.size();
      result.parsed.push_back(r);
    endfunction

    function void parse_stripe(rfdr_ref_stripe_view v, int unsigned stripe_index);
      int unsigned start;
      if (!writing) return;
      start = 0;
      if (need_sync) begin
        if (v.head.first_hdr == 16'hFFFF || v.head.first_hdr >= v.data.size()) return;
        start = v.head.first_hdr;
        restart_stream();
        need_sync = 1'b0;
      end
      for (int unsigned k = start; k < v.data.size(); k++) begin
        carry.push_back(v.data[k]);
        carry_where.push_back(stripe_index * 65536 + k);
      end
      forever begin
        bit [63:0] word;
        bit [55:0] fields;
        int flipped;
        ref_decode_e outcome;
        rfdr_ref_record r;
        int unsigned total;
        if (carry.size() - carry_head < HeaderBytes) break;
        for (int i = 0; i < 8; i++) word[8*i+:8] = carry[carry_head+i];
        outcome = rfdr_ref_secded::decode(word, fields, flipped);
        if (outcome == DecodeFailed) begin
          corrupt(v, 1'b0, 32'h0);
          return;
        end
        total = HeaderBytes + fields[23:8] + CrcBytes;
        if (carry.size() - carry_head < total) break;
        r = new();
        {r.lsn, r.len, r.stream, r.rtype} = fields;
        r.header_outcome = outcome;
        for (int unsigned i = 0; i < r.len; i++) r.payload.push_back(carry[carry_head+8+i]);
        r.crc_stored = {
          carry[carry_head+total-1],
          carry[carry_head+total-2],
          carry[carry_head+total-3],
          carry[carry_head+total-4]
        };
        r.stripe_index = carry_where[carry_head] / 65536;
        r.offset = carry_where[carry_head] % 65536;
        r.end_stripe = stripe_index;
        r.generation = generation;
        if (rfdr_ref_crc::compute(r.payload) != r.crc_stored) begin
          corrupt(v, 1'b1, r.lsn);
          return;
        end
        take_record(r, v);
        if (!writing) return;
        carry_head += total;
      end
      // nothing may be left open at an end-of-burst close
      if (v.head.eob && carry.size() > carry_head) begin
        corrupt(v, 1'b0, 32'h0);
        return;
      end
      for (int unsigned i = carry_head; i < carry.size(); i++) v.tail_fragment.push_back(carry[i]);
      if (carry_head >= carry.size()) begin
        restart_stream();
      end else if (carry_head > 0) begin
        carry = carry[carry_head:$];
        carry_where = carry_where[carry_head:$];
        carry_head = 0;
      end
    endfunction

    function void restart_stream();
      carry.delete();
      carry_where.delete();
      carry_head = 0;
    endfunction

    // a generation start that names the last recovered LSN
    function bit generation_at(bit [15:0] block, bit [7:0] page, bit [15:0] epoch,
                               output rfdr_ref_stripe_view v);
      v = read_stripe(block, page, epoch, lanes_now);
      if (tracing)
        result.trace.push_back($sformatf("generation probe %0d/%0d: kind %0d gen %0d prev 0x%08x",
                                         block, page, v.kind, v.head.gen_start,
                                         v.head.prev_last_lsn));
      return v.kind == StripeGood && v.head.gen_start && chain_ok(v.head);
    endfunction

    function bit holds_lost(rfdr_ref_stripe_view v);
      for (int unsigned lane = 0; lane < v.lanes; lane++)
        if (v.units[lane].kind == UnitLost) return 1'b1;
      return 1'b0;
    endfunction

    // At the end of a generation: the next stripe, then page 0 of the next multiple of 16 blocks.
    // Such a page 0 that holds a lost unit, as a failed generation start leaves, sends the search
    // on to the next multiple, up to one lap.
    function bit find_generation(rfdr_ref_stripe_view ended, output rfdr_ref_stripe_view found);
      rfdr_ref_stripe_view v;
      bit [15:0] block;
      bit [7:0] page;
      bit [15:0] epoch;
      int unsigned own_start;
      int unsigned next_start;
      found = null;
      block = ended.block;
      page  = ended.page;
      epoch = ended.epoch;
      geometry.step(block, page, epoch);
      own_start = ended.block / GenerationBlocks * GenerationBlocks;
      next_start = own_start + GenerationBlocks;
      if (next_start >= geometry.log_blocks()) next_start = 0;
      if (!(next_start == block && page == 0) && generation_at(block, page, ended.epoch, v)) begin
        found = v;
        return 1'b1;
      end
      forever begin
        if (generation_at(16'(next_start), 8'd0, ended.epoch, v)) begin
          found = v;
          return 1'b1;
        end
        if (!holds_lost(v)) return 1'b0;
        next_start += GenerationBlocks;
        if (next_start >= geometry.log_blocks()) next_start = 0;
        if (next_start == own_start) return 1'b0;
      end
    endfunction

    function void accept(rfdr_ref_stripe_view v);
      if (v.head.gen_start) begin
        if (!first_stripe) generation++;
        v.generation = generation;
        restart_stream();
        need_sync = 1'b0;
        gen_pending = 1'b1;
        gen_prev_last = v.head.prev_last_lsn;
        gen_block = v.block;
        gen_page = v.page;
        result.generation_starts.push_back(result.stripes.size());
      end
      lanes_now = v.lanes;
      first_stripe = 1'b0;
      if (!any_good) first_good_lsn = v.head.first_lsn;
      any_good = 1'b1;
      last_good_lsn = v.head.last_lsn;
      result.stripes.push_back(v);
      parse_stripe(v, result.stripes.size() - 1);
    endfunction

    function rfdr_ref_scan_result run(int unsigned block, int unsigned page, bit [15:0] epoch);
      bit [15:0] at_block;
      bit [7:0] at_page;
      bit [15:0] at_epoch;
      int unsigned travelled;
      result = new();
      at_block = block;
      at_page = page;
      at_epoch = epoch;
      travelled = 0;
      lanes_now = 0;
      first_stripe = 1'b1;
      writing = 1'b1;
      need_sync = 1'b1;
      gen_pending = 1'b0;
      generation = 0;
      any_host = 1'b0;
      open_from = 0;
      any_good = 1'b0;
      restart_stream();
      forever begin
        rfdr_ref_stripe_view v;
        rfdr_ref_stripe_view next;
        rfdr_ref_stripe_view found;
        if (travelled >= geometry.positions()) begin
          result.lap = 1'b1;
          break;
        end
        v = read_stripe(at_block, at_page, at_epoch, lanes_now);
        if (tracing)
          result.trace.push_back($sformatf(
                                 "%0d/%0d epoch %0d: kind %0d lanes %0d", at_block, at_page,
                                 at_epoch, v.kind, v.lanes));
        if (v.kind == StripeGood) begin
          at_epoch = v.epoch;
          accept(v);
          geometry.step(at_block, at_page, at_epoch);
          travelled++;
          continue;
        end
        if (v.kind == StripeStale) begin
          add_entry(CauseStaleEpoch, at_block, at_page, 32'hFFFF_FFFF);
          break;
        end

        // one stripe ahead, same epoch, tells a dropped unit from a torn tail
        if (v.kind == StripeLost) begin
          bit [15:0] ahead_block;
          bit [7:0] ahead_page;
          bit [15:0] ahead_epoch;
          ahead_block = at_block;
          ahead_page  = at_page;
          ahead_epoch = at_epoch;
          geometry.step(ahead_block, ahead_page, ahead_epoch);
          next = read_stripe(ahead_block, ahead_page, ahead_epoch, v.lanes);
          if (next.kind == StripeGood && !next.head.gen_start && next.epoch == ahead_epoch) begin
            add_entry(CauseDroppedUnit, at_block, at_page, next.head.first_lsn);
            need_sync = 1'b1;
            geometry.step(at_block, at_page, at_epoch);
            travelled++;
            continue;
          end
          add_entry(CauseTornTail, at_block, at_page, 32'hFFFF_FFFF);
        end

        // end of a generation
        if (find_generation(v, found)) begin
          close_entries(found.head.prev_last_lsn);
          travelled += geometry.distance(at_block, at_page, found.block, found.page);
          if (travelled >= geometry.positions()) begin
            result.lap = 1'b1;
            break;
          end
          at_block = found.block;
          at_page  = found.page;
          at_epoch = found.epoch;
          continue;
        end
        break;
      end
      result.end_block = at_block;
      result.end_page  = at_page;
      result.end_epoch = at_epoch;
      if (!result.any) result.last_lsn = 32'h0;
      if (!result.tail_valid) result.tail = 32'h0;
      if (tracing) result.trace.push_back(result.summary());
      return result;
    endfunction
  endclass

  // what the descriptors make of the log

  class rfdr_ref_generation;
    int unsigned index;
    int unsigned lanes;
    bit [3:0] seg_log2;
    bit [15:0] epoch;
    bit [31:0] prev_last;
    bit [31:0] first_lsn;
    rfdr_ref_record hosts[$];
    bit read_error[$];
    int unsigned durable_upto;
    bit cut;
    bit closed;
    // ended by a media fault, and the generation after one, whose start names the last LSN
    // programmed, which only the media tells
    bit faulted;
    bit prev_unknown;
    // the last NEXT_LSN write while this generation was the newest, as the previous-generation LSN
    // it leaves, and the number of its records sequenced before the write
    bit lsn_written;
    bit [31:0] written_last;
    int unsigned written_index;
    bit in_scope = 1'b1;
    bit placed = 1'b1;
    int matched = -1;
    // where the block must start it: from the head register, or right after the generation before
    bit from_head;
    bit [15:0] head_block;
    bit [7:0] head_page;
    // A media fault before any stripe was programmed on every active lane sends the head back to
    // the generation's first block, and the generation after it starts there again.
    bit unstarted;
    bit restarts;

    function string describe();
      return $sformatf(
          "generation %0d (%0d lanes, seg %0d, epoch %0d, LSN 0x%08x, %0d records, %0d durable%s%s%s)",
          index, lanes, seg_log2, epoch, first_lsn, hosts.size(), durable_upto,
          ref_when(cut, ", cut"), ref_when(closed, ", closed"), ref_when(faulted, ", media fault"));
    endfunction
  endclass

  class rfdr_ref_prediction;
    bit [7:0] opcode;
    bit [7:0] status;
    bit [31:0] result;
    bit [31:0] w2;
    bit [31:0] w3;
    bit takes_lsn;
    bit has_cover;
    int unsigned issue;
    rfdr_ref_generation generation;
    rfdr_ref_record record;
    rfdr_ref_generation cover_generation;
    int unsigned cover_index;
    // a barrier with no cover after a NEXT_LSN write sits behind the written value minus one
    bit written_before;
    bit [31:0] position;
    bit done;
    bit may_fault;
    bit faulted;
    // the append's state before it, to take it back if it is refused
    bit prev_have_last;
    bit prev_lsn_written;
    rfdr_ref_generation prev_last_generation;
    int unsigned prev_last_index;
    bit opened;
  endclass

  class rfdr_ref_append_model;
    int unsigned max_lanes = TbCfg.Lanes;
    bit [31:0] next_lsn;
    bit have_last;
    bit lsn_written;
    rfdr_ref_generation last_generation;
    int unsigned last_index;
    bit [2:0] lanes;
    bit [15:0] segment_kib;
    bit [31:0] group_commit;
    bit [15:0] epoch;
    rfdr_ref_generation generations[$];
    rfdr_ref_generation current;
    rfdr_ref_prediction barriers[$];
    rfdr_ref_prediction open_appends[int unsigned];
    int unsigned issued;
    int unsigned durable_done;
    // the head register, known after reset or a firmware write until a generation starts from it
    bit head_known;
    bit [15:0] head_block;
    bit [7:0] head_page;
    // the generation whose first block the head returned to at a media fault, until a mode
    // command starts the next generation there or a HEAD write moves the head
    rfdr_ref_generation restart_of;
    // media fault window, see the scoreboard
    bit fault_window;
    rfdr_ref_prediction window[$];
    bit window_have_last;
    rfdr_ref_generation window_last_generation;
    int unsigned window_last_index;
    rfdr_ref_generation window_generation;

    function new();
      reset_state();
    endfunction

    function void reset_state();
      next_lsn = 32'h0;
      have_last = 1'b0;
      lsn_written = 1'b0;
      last_generation = null;
      lanes = 3'd1;
      segment_kib = 16'd256;
      group_commit = 32'h0;
      epoch = 16'h0;
      current = null;
      barriers.delete();
      open_appends.delete();
      set_head(0, 0);
    endfunction

    function void set_head(bit [15:0] block, bit [7:0] page);
      head_known = 1'b1;
      head_block = block;
      head_page  = page;
      restart_of = null;
    endfunction

    // a generation placed by a mode command starts from the head register, at the first block of
    // the generation that the head returned to, or behind the generation before it
    function void place(rfdr_ref_generation g);
      g.from_head = head_known;
      g.head_block = head_block;
      g.head_page = head_page;
      g.restarts = !head_known && restart_of != null;
      head_known = 1'b0;
      restart_of = null;
    endfunction

    // a reset or power cut: work in flight is lost, the registers return to reset values
    function void reset();
      if (current != null) current.cut = 1'b1;
      reset_state();
    endfunction

    // A NEXT_LSN write sets the previous-generation LSN to the value minus one. A generation opened
    // by a mode command and still without records starts from the write, and one that has taken
    // records keeps it in case it ends in a media fault.
    function void resume(bit [31:0] lsn);
      next_lsn = lsn;
      have_last = 1'b0;
      lsn_written = 1'b1;
      if (current == null) return;
      if (current.placed && !current.faulted && current.hosts.size() == 0) begin
        current.first_lsn = lsn;
        current.prev_last = lsn - 1;
        current.prev_unknown = 1'b0;
      end else begin
        current.lsn_written = 1'b1;
        current.written_last = lsn - 1;
        current.written_index = current.hosts.size();
      end
    endfunction

    // A NEXT_LSN write below the value read, once a stripe of the generation is programmed and
    // outside media fault, ends the generation. Records after it open one that waits for a mode
    // command, and its start names the written value minus one.
    function void end_generation();
      if (current == null) return;
      current.closed = 1'b1;
      current = null;
    endfunction

    // after a media fault the start names the later of the last full program and the last
    // NEXT_LSN write, which is known here only when no record followed the write
    function bit start_known(rfdr_ref_generation faulted);
      return faulted.lsn_written && faulted.written_index >= faulted.hosts.size();
    endfunction

    static function bit mode_ok(bit [2:0] lanes, bit [15:0] segment_kib, int unsigned max_lanes);
      int unsigned blocks;
      if (lanes < 1 || lanes > max_lanes) return 1'b0;
      if (segment_kib == 0 || segment_kib % 256 != 0) return 1'b0;
      blocks = segment_kib / 256;
      return (blocks & (blocks - 1)) == 0;
    endfunction

    static function bit [3:0] seg_log2_of(bit [15:0] segment_kib);
      bit [3:0] value;
      value = 0;
      while ((256 << value) < segment_kib) value++;
      return value;
    endfunction

    function rfdr_ref_generation open_generation(bit placed);
      rfdr_ref_generation g;
      g = new();
      g.index = generations.size();
      g.lanes = lanes;
      g.seg_log2 = seg_log2_of(segment_kib);
      g.epoch = epoch;
      g.prev_last = next_lsn - 1;
      g.first_lsn = next_lsn;
      g.placed = placed;
      generations.push_back(g);
      return g;
    endfunction

    function rfdr_ref_prediction start(bit [7:0] opcode, int forced);
      rfdr_ref_prediction p;
      p = new();
      p.opcode = opcode;
      p.issue = issued++;
      p.status = forced >= 0 ? 8'(forced) : StsOk;
      if (fault_window && forced < 0 && opcode inside {OpAppend, OpDurable, OpLazy}) begin
        if (window.size() == 0) begin
          window_have_last = have_last;
          window_last_generation = last_generation;
          window_last_index = last_index;
          window_generation = current;
        end
        p.may_fault = 1'b1;
        window.push_back(p);
      end
      return p;
    endfunction

    // stored is the payload as it will be logged, read_error says a beat of it failed
    function rfdr_ref_prediction append(bit [7:0] ident, ref_bytes_t stored, bit read_error,
                                        int forced);
      rfdr_ref_prediction p;
      p = start(OpAppend, forced);
      if (forced < 0) begin
        if (ident[3:0] >= RecCommit) p.status = StsReservedType;
        else if (read_error) p.status = StsReadError;
      end
      p.takes_lsn = (p.status == StsOk || p.status == StsReadError);
      p.prev_have_last = have_last;
      p.prev_lsn_written = lsn_written;
      p.prev_last_generation = last_generation;
      p.prev_last_index = last_index;
      if (p.takes_lsn) begin
        p.opened = (current == null);
        if (current == null) current = open_generation(1'b0);
        p.record = rfdr_ref_record::make(ident[3:0], ident[7:4], next_lsn, stored);
        p.result = next_lsn;
        p.generation = current;
        current.hosts.push_back(p.record);
        current.read_error.push_back(p.status == StsReadError);
        have_last = 1'b1;
        lsn_written = 1'b0;
        last_generation = current;
        last_index = current.hosts.size() - 1;
        next_lsn++;
        open_appends[p.issue] = p;
      end
      return p;
    endfunction

    function rfdr_ref_prediction barrier(bit durable, int forced);
      rfdr_ref_prediction p;
      p = start(durable ? OpDurable : OpLazy, forced);
      if (p.status == StsNoGeneration) return p;
      p.has_cover = have_last;
      p.result = have_last ? last_generation.hosts[last_index].lsn : 32'h0;
      p.cover_generation = last_generation;
      p.cover_index = last_index;
      p.written_before = !have_last && lsn_written;
      p.position = next_lsn - 1;
      barriers.push_back(p);
      return p;
    endfunction

    // An append or barrier predicted to complete OK while no generation is open was refused with
    // NO_GENERATION. An append is taken back only as the last command predicted.
    function void refuse(rfdr_ref_prediction p);
      p.status = StsNoGeneration;
      p.result = 32'h0;
      if (p.opcode != OpAppend) begin
        p.has_cover = 1'b0;
        foreach (barriers[i]) if (barriers[i] == p) begin
          barriers.delete(i);
          break;
        end
        return;
      end
      if (!p.takes_lsn) return;
      p.takes_lsn = 1'b0;
      void'(p.generation.hosts.pop_back());
      void'(p.generation.read_error.pop_back());
      if (p.opened) begin
        void'(generations.pop_back());
        current = null;
      end
      next_lsn = p.record.lsn;
      have_last = p.prev_have_last;
      lsn_written = p.prev_lsn_written;
      last_generation = p.prev_last_generation;
      last_index = p.prev_last_index;
      open_appends.delete(p.issue);
    endfunction

    function rfdr_ref_prediction mode(bit [31:0] w1, bit [31:0] w2, bit [31:0] w3, int forced);
      rfdr_ref_prediction p;
      bit adopted;
      p = start(OpMode, forced);
      if (forced < 0 && !mode_ok(w1[2:0], w1[31:16], max_lanes)) p.status = StsBadMode;
      if (p.status == StsOk) begin
        p.result = {segment_kib, 13'd0, lanes};
        p.w2 = group_commit;
        p.w3 = {16'd0, epoch};
        // Records staged while no generation is open take a generation of the command's segment
        // size and epoch and the lane count in force. With that lane count it is the command's own.
        adopted = 1'b0;
        if (current != null && !current.placed && !current.faulted) begin
          current.placed = 1'b1;
          current.lanes = lanes;
          current.seg_log2 = seg_log2_of(w1[31:16]);
          current.epoch = w3[15:0];
          place(current);
          adopted = (w1[2:0] == lanes);
        end
        lanes = w1[2:0];
        segment_kib = w1[31:16];
        group_commit = w2;
        epoch = w3[15:0];
        if (adopted) return p;
        if (current != null) current.closed = 1'b1;
        current = open_generation(1'b1);
        if (generations.size() > 1 && generations[generations.size()-2].faulted &&
            !start_known(generations[generations.size()-2]))
          current.prev_unknown = 1'b1;
        place(current);
      end
      return p;
    endfunction

    // every window command has completed: faulted appends took no LSN, and the generation ends
    // with a media fault, unstarted when no stripe of it was programmed on every active lane
    function void settle_fault(rfdr_ref_report report, bit unstarted = 1'b0);
      bit any_dropped;
      bit [31:0] first_dropped;
      fault_window = 1'b0;
      any_dropped = 1'b0;
      have_last = window_have_last;
      last_generation = window_last_generation;
      last_index = window_last_index;
      foreach (window[i]) begin
        rfdr_ref_prediction p;
        p = window[i];
        if (!p.done) begin
          report.fail("model: a command of the media fault window has no completion");
          continue;
        end
        if (p.opcode != OpAppend || !p.takes_lsn) continue;
        if (p.faulted) begin
          if (!any_dropped) first_dropped = p.result;
          any_dropped = 1'b1;
          p.takes_lsn = 1'b0;
          foreach (p.generation.hosts[h]) begin
            if (p.generation.hosts[h] == p.record) begin
              p.generation.hosts.delete(h);
              p.generation.read_error.delete(h);
              break;
            end
          end
        end else begin
          have_last = 1'b1;
          last_generation = p.generation;
          last_index = p.generation.hosts.size() - 1;
          foreach (p.generation.hosts[h]) if (p.generation.hosts[h] == p.record) last_index = h;
        end
      end
      if (any_dropped) next_lsn = first_dropped;
      if (window_generation != null) begin
        window_generation.faulted = 1'b1;
        window_generation.unstarted = unstarted;
      end
      // the head is back at the first block of the faulted generation, so the next one starts
      // there, also one that a mode command sent before the window settled has placed
      if (unstarted && window_generation != null) begin
        if (current != null && current != window_generation && current.placed) begin
          if (!current.from_head) current.restarts = 1'b1;
        end else begin
          restart_of = window_generation;
        end
      end
      // a mode command sent before the window settled starts at the settled next LSN
      if (current != null && current != window_generation && current.hosts.size() == 0) begin
        current.first_lsn = next_lsn;
        current.prev_last = next_lsn - 1;
        current.prev_unknown = 1'b1;
        if (window_generation != null && start_known(window_generation)) begin
          current.prev_last = window_generation.written_last;
          current.prev_unknown = 1'b0;
        end
      end
      window.delete();
    endfunction

    function rfdr_ref_prediction other(bit [7:0] opcode, int forced);
      rfdr_ref_prediction p;
      p = start(opcode, forced);
      if (forced < 0 && opcode != OpScan) p.status = StsBadOpcode;
      return p;
    endfunction

    // a completion against its prediction; scan results are checked elsewhere
    function void complete(rfdr_ref_prediction p, bit [3:0] opcode, bit [7:0] status,
                           bit [31:0] result, bit [31:0] w2, bit [31:0] w3, string what,
                           rfdr_ref_report report);
      p.done = 1'b1;
      if (opcode != p.opcode[3:0])
        report.fail($sformatf("model: %s completes with opcode %0d", what, opcode));
      if (p.may_fault && status == StsMediaError) begin
        p.faulted = 1'b1;
        if (p.opcode == OpAppend) begin
          open_appends.delete(p.issue);
          if (result != 0 || w2 != 0 || w3 != 0)
            report.fail($sformatf("model: %s completes MEDIA_ERROR with 0x%08x 0x%08x 0x%08x", what,
                                  result, w2, w3));
          return;
        end
        if (barriers.size() == 0 || barriers[0] != p)
          report.fail($sformatf("model: %s completes out of issue order", what));
        foreach (barriers[i]) if (barriers[i] == p) begin
          barriers.delete(i);
          break;
        end
        foreach (open_appends[issue]) begin
          if (issue < p.issue) begin
            report.fail($sformatf("model: %s completes before the append of LSN 0x%08x it covers",
                                  what, open_appends[issue].result));
            break;
          end
        end
        return;
      end
      if (status != p.status)
        report.fail($sformatf("model: %s completes with status 0x%02x, predicted 0x%02x", what,
                              status, p.status));
      // a barrier refused at once is outside the issue order and covers nothing
      if (p.opcode != OpAppend && p.status == StsNoGeneration) begin
        if (result != 0 || w2 != 0 || w3 != 0)
          report.fail($sformatf("model: %s completes NO_GENERATION with 0x%08x 0x%08x 0x%08x",
                                what, result, w2, w3));
        return;
      end
      if (p.opcode == OpAppend) open_appends.delete(p.issue);
      if (p.opcode == OpDurable || p.opcode == OpLazy) begin
        if (barriers.size() == 0 || barriers[0] != p) begin
          report.fail($sformatf("model: %s completes out of issue order", what));
          foreach (barriers[i]) if (barriers[i] == p) barriers.delete(i);
        end else begin
          void'(barriers.pop_front());
        end
        foreach (open_appends[issue]) begin
          if (issue < p.issue) begin
            report.fail($sformatf(
                        "model: %s completes before the append of LSN 0x%08x it covers", what,
                        open_appends[issue].result));
            break;
          end
        end
        // a later barrier cannot make durable what a media fault has already dropped
        if (p.opcode == OpDurable && status == StsOk && p.has_cover &&
            !p.cover_generation.faulted) begin
          if (p.cover_generation.durable_upto < p.cover_index + 1)
            p.cover_generation.durable_upto = p.cover_index + 1;
          durable_done++;
        end
      end
      if (p.opcode == OpScan || status != p.status) return;
      if (p.opcode == OpAppend || p.opcode == OpDurable || p.opcode == OpLazy ||
          (p.opcode == OpMode && status == StsOk)) begin
        if (result != p.result || w2 != p.w2 || w3 != p.w3)
          report.fail($sformatf(
                      "model: %s returns 0x%08x 0x%08x 0x%08x, predicted 0x%08x 0x%08x 0x%08x",
                      what, result, w2, w3, p.result, p.w2, p.w3));
      end
    endfunction
  endclass

  // a command that stands behind a durable barrier in the block's input
  typedef enum int {
    QueuedAppend,
    QueuedBarrier,
    QueuedMode,
    QueuedScan
  } ref_queued_e;

  // size is the append's stream bytes, record overhead included
  typedef struct {
    ref_queued_e kind;
    int unsigned size;
  } ref_queued_t;

  // The group-commit rule of the oldest durable barrier that has no commit yet: how many of the
  // records queued behind it go ahead of its commit. Sizes include the record overhead, and fill
  // is the open stripe's fill where the barrier is sequenced. The commit follows the record that
  // brings the bytes sequenced behind the barrier to the window, goes ahead of a record that
  // would leave fewer than 24 bytes of the stripe, or follows the last waiting append. When the
  // waiting appends run out before the window or the room decides, decided stays 0: the commit
  // is placed there only if no further append is read in time.
  class rfdr_ref_commit_rule;
    localparam int unsigned CommitRoom = 24;

    int unsigned capacity;
    int unsigned window;
    int unsigned slots = TbCfg.BarrierSlots;

    function new(int unsigned capacity, int unsigned window);
      this.capacity = capacity;
      this.window = window;
    endfunction

    // Appends of the queue that count as waiting: every one up to a mode or scan command, or up
    // to a barrier that finds every slot taken. in_flight is the barrier count in flight once
    // the barrier itself is sequenced, and no barrier is taken to complete meanwhile. stopped
    // says that the queue was cut, so that no append behind the cut waits.
    function void waiting_of(ref_queued_t queued[$], int unsigned in_flight,
                             output int unsigned waiting[$], output bit stopped);
      waiting.delete();
      stopped = 1'b0;
      foreach (queued[i]) begin
        case (queued[i].kind)
          QueuedAppend: waiting.push_back(queued[i].size);
          QueuedBarrier: begin
            if (in_flight >= slots) begin
              stopped = 1'b1;
              return;
            end
            in_flight++;
          end
          default: begin
            stopped = 1'b1;
            return;
          end
        endcase
      end
    endfunction

    // the rule over a queue of commands; by_stop says that the cut of the queue placed the commit
    function int unsigned place(int unsigned fill, ref_queued_t queued[$], int unsigned in_flight,
                                output bit decided, output bit by_room, output bit by_stop);
      int unsigned waiting[$];
      int unsigned count;
      bit stopped;
      waiting_of(queued, in_flight, waiting, stopped);
      count = behind(fill, waiting, decided, by_room);
      by_stop = !decided && stopped;
      if (by_stop) decided = 1'b1;
      return count;
    endfunction

    function int unsigned behind(int unsigned fill, int unsigned waiting[$], output bit decided,
                                 output bit by_room);
      int unsigned sequenced;
      int unsigned count;
      sequenced = 0;
      count = 0;
      decided = 1'b0;
      by_room = 1'b0;
      forever begin
        if (sequenced >= window) begin
          decided = 1'b1;
          return count;
        end
        if (count == waiting.size()) return count;
        if (fill + waiting[count] + CommitRoom > capacity) begin
          decided = 1'b1;
          by_room = 1'b1;
          return count;
        end
        fill += waiting[count];
        sequenced += waiting[count];
        count++;
      end
    endfunction

    // the open stripe's fill right behind a record found on the media, whose stripes in between
    // are full
    function int unsigned fill_after(rfdr_ref_record r);
      return r.offset + r.size() - (r.end_stripe - r.stripe_index) * capacity;
    endfunction
  endclass

  // the log found on the media against the descriptors that made it
  class rfdr_ref_log_checker;
    rfdr_ref_geometry geometry;
    // a stale stripe may end the log only where a test set one up
    bit allow_stale_end;

    function new(rfdr_ref_geometry geometry);
      this.geometry = geometry;
    endfunction

    // the first multiple of 16 blocks at or after a head; the block knows no other programmed pages
    function void boundary(bit [15:0] block, bit [7:0] page, output bit [15:0] start_block);
      int unsigned blocks;
      blocks = GenerationBlocks;
      if (page == 0 && block % blocks == 0) start_block = block;
      else start_block = (block / blocks + 1) * blocks;
      if (start_block >= geometry.log_blocks()) start_block = 0;
    endfunction

    // The start after a generation that ended in a media fault: its last record on the media, if
    // that followed the last NEXT_LSN write, else the write's value minus one, else the LSN it
    // started from. Records are on the media exactly when their last stripe was programmed on
    // every lane, because the walk stops at the first stripe that was not. A generation that the
    // walk did not reach is judged only when none of its records followed the write or its start,
    // or when none of its stripes was programmed on every lane.
    function bit fault_start(rfdr_ref_scan_result walk, rfdr_ref_generation faulted,
                             output bit [31:0] last);
      int unsigned on_media;
      if (!faulted.in_scope) return 1'b0;
      on_media = 0;
      if (faulted.matched >= 0) begin
        foreach (walk.parsed[i]) begin
          if (walk.parsed[i].generation == faulted.matched && walk.parsed[i].host()) begin
            last = walk.parsed[i].lsn;
            on_media++;
          end
        end
      end else if (!faulted.unstarted &&
                   faulted.hosts.size() > (faulted.lsn_written ? faulted.written_index : 0)) begin
        return 1'b0;
      end
      if (on_media > 0 && (!faulted.lsn_written || on_media > faulted.written_index)) return 1'b1;
      if (faulted.lsn_written) begin
        last = faulted.written_last;
        return 1'b1;
      end
      if (faulted.prev_unknown) return 1'b0;
      last = faulted.prev_last;
      return 1'b1;
    endfunction

    // The first block of model generation index: the boundary at or after the head register it
    // started from, the one behind the generation before it on the walk (walk generation follows,
    // or any with -1), or for a generation placed after a media fault that came before any stripe
    // was programmed on every lane, the first block of the faulted generation. Units of that
    // generation still under program at the fault can complete it on the media.
    function bit start_of(rfdr_ref_scan_result walk, rfdr_ref_append_model model, int index,
                          int follows, output bit [15:0] start_block);
      rfdr_ref_generation g;
      rfdr_ref_generation previous;
      rfdr_ref_stripe_view stripes[$];
      bit [15:0] block;
      bit [7:0] page;
      bit [15:0] epoch;
      g = model.generations[index];
      while (!g.from_head && g.restarts && g.index > 0) begin
        g = model.generations[g.index-1];
        if (walk != null && g.matched >= 0) begin
          generation_stripes(walk, g.matched, stripes);
          if (stripes.size() != 0) begin
            start_block = stripes[0].block;
            return 1'b1;
          end
        end
      end
      if (g.from_head) begin
        boundary(g.head_block, g.head_page, start_block);
        return 1'b1;
      end
      if (g.index == 0 || walk == null) return 1'b0;
      previous = model.generations[g.index-1];
      if (previous.matched < 0 || (follows >= 0 && previous.matched != follows)) return 1'b0;
      generation_stripes(walk, previous.matched, stripes);
      if (stripes.size() == 0) return 1'b0;
      block = stripes[stripes.size()-1].block;
      page = stripes[stripes.size()-1].page;
      epoch = 0;
      geometry.step(block, page, epoch);
      boundary(block, page, start_block);
      return 1'b1;
    endfunction

    // records of walk generation index, in order
    function void generation_records(rfdr_ref_scan_result walk, int index,
                                     output rfdr_ref_record records[$]);
      records.delete();
      foreach (walk.parsed[i]) if (walk.parsed[i].generation == index) records.push_back(walk.parsed[i]);
    endfunction

    function void generation_stripes(rfdr_ref_scan_result walk, int index,
                                     output rfdr_ref_stripe_view stripes[$]);
      stripes.delete();
      foreach (walk.stripes[i]) if (walk.stripes[i].generation == index) stripes.push_back(walk.stripes[i]);
    endfunction

    function void check(rfdr_ref_scan_result walk, rfdr_ref_append_model model,
                        rfdr_ref_report report);
      int next_model;
      int walk_generations;

      foreach (model.generations[m]) model.generations[m].matched = -1;

      // faults in the walk; a torn tail is checked against power cuts below
      foreach (walk.entries[i]) begin
        rfdr_ref_gap g;
        g = walk.entries[i];
        if (g.cause == CauseTornTail) continue;
        if (g.cause == CauseFaultDrop && g.closed) continue;
        if (g.cause == CauseStaleEpoch && allow_stale_end && i == walk.entries.size() - 1)
          continue;
        report.fail($sformatf("media: log has a fault, %s", g.describe()));
        return;
      end

      // match each generation on the media to the generation of a mode command
      walk_generations = 0;
      foreach (walk.stripes[i])
      if (walk.stripes[i].generation + 1 > walk_generations)
        walk_generations = walk.stripes[i].generation + 1;
      next_model = 0;
      for (int w = 0; w < walk_generations; w++) begin
        rfdr_ref_record records[$];
        rfdr_ref_stripe_view stripes[$];
        rfdr_ref_generation g;
        rfdr_ref_trailer head;
        bit [31:0] first_host;
        bit any_host;
        generation_records(walk, w, records);
        generation_stripes(walk, w, stripes);
        if (stripes.size() == 0) continue;
        head = stripes[0].head;
        any_host = 1'b0;
        foreach (records[i]) begin
          if (records[i].host()) begin
            first_host = records[i].lsn;
            any_host = 1'b1;
            break;
          end
        end
        g = null;
        for (int m = next_model; m < model.generations.size(); m++) begin
          rfdr_ref_generation c;
          c = model.generations[m];
          if (!c.placed || !c.in_scope) continue;
          if (c.lanes != stripes[0].lanes || c.seg_log2 != head.seg_log2) continue;
          if (c.prev_unknown) begin
            bit [31:0] rule_last;
            if (ref_lsn_before(c.first_lsn - 1, head.prev_last_lsn)) continue;
            if (c.index > 0 && fault_start(walk, model.generations[c.index-1], rule_last) &&
                head.prev_last_lsn != rule_last)
              report.fail($sformatf(
                          "media: %s names 0x%08x as the previous generation's last LSN, the last full program and NEXT_LSN write give 0x%08x",
                          c.describe(), head.prev_last_lsn, rule_last));
            c.prev_last = head.prev_last_lsn;
            if (c.index > 0 && model.generations[c.index-1].durable_upto > 0 &&
                ref_lsn_before(head.prev_last_lsn,
                               model.generations[c.index-1].hosts[model.generations[c.index-1].durable_upto-1].lsn))
              report.fail($sformatf(
                          "media: %s names 0x%08x as the last LSN programmed, before the durable records of %s",
                          c.describe(), head.prev_last_lsn, model.generations[c.index-1].describe()));
          end else if (c.prev_last != head.prev_last_lsn) begin
            continue;
          end
          if (any_host && first_host != c.first_lsn) continue;
          g = c;
          for (int skipped = next_model; skipped < m; skipped++) begin
            if (model.generations[skipped].in_scope && model.generations[skipped].durable_upto > 0)
              report.fail($sformatf(
                          "media: %s has acknowledged durable records but is not on the media",
                          model.generations[skipped].describe()), "ref:durable_lost");
          end
          next_model = m + 1;
          break;
        end
        if (g == null) begin
          report.fail($sformatf(
                      "media: generation at %s (%0d lanes, seg %0d, previous LSN 0x%08x) matches no mode command",
                      stripes[0].where(), stripes[0].lanes, head.seg_log2, head.prev_last_lsn));
          continue;
        end
        g.matched = w;
        if (!head.gen_start)
          report.fail($sformatf("media: first stripe of %s at %s has no generation start flag",
                                g.describe(), stripes[0].where()));
        if (stripes[0].page != 0 || stripes[0].block % GenerationBlocks != 0)
          report.fail($sformatf("media: %s starts at %s, not at a multiple of 16 blocks",
                                g.describe(), stripes[0].where()));
        else begin
          bit [15:0] want;
          if (start_of(walk, model, g.index, w - 1, want) && stripes[0].block != want) begin
            if (g.restarts)
              report.fail($sformatf(
                          "media: %s starts at %s, not at block %0d, where the media fault of %s before any of its stripes was programmed on every lane left the head",
                          g.describe(), stripes[0].where(), want,
                          model.generations[g.index-1].describe()), "ref:fault_restart");
            else
              report.fail($sformatf("media: %s starts at %s, the head gives block %0d",
                                    g.describe(), stripes[0].where(), want));
          end
        end
        if (stripes[0].epoch != g.epoch)
          report.fail($sformatf("media: %s starts with epoch %0d", g.describe(),
                                stripes[0].epoch));
        check_records(g, records, stripes, walk, report);
        check_layout(g, records, stripes, report);
        if (w + 1 < walk_generations && !g.cut && !g.closed)
          report.fail($sformatf("media: %s is followed by another generation", g.describe()));
      end
      // a torn stripe needs a power cut in its generation; one that no generation on the media
      // owns (an erase cut short, say) needs any power cut
      foreach (walk.entries[i]) begin
        bit cut;
        bit owned;
        if (walk.entries[i].cause != CauseTornTail) continue;
        cut = 1'b0;
        owned = 1'b0;
        foreach (model.generations[m]) begin
          if (model.generations[m].matched == walk.entries[i].generation) begin
            owned = 1'b1;
            if (model.generations[m].cut || model.generations[m].faulted) cut = 1'b1;
          end
        end
        if (!owned)
          foreach (model.generations[m])
            if (model.generations[m].cut || model.generations[m].faulted) cut = 1'b1;
        if (!cut)
          report.fail($sformatf("media: torn stripe without a power cut, %s",
                                walk.entries[i].describe()));
      end
      foreach (model.generations[m]) begin
        if (m >= next_model && model.generations[m].in_scope &&
            model.generations[m].durable_upto > 0 && model.generations[m].matched < 0)
          report.fail($sformatf(
                      "media: %s has acknowledged durable records but is not on the media",
                      model.generations[m].describe()), "ref:durable_lost");
      end
    endfunction

    function void check_records(rfdr_ref_generation g, rfdr_ref_record records[$],
                                rfdr_ref_stripe_view stripes[$], rfdr_ref_scan_result walk,
                                rfdr_ref_report report);
      int unsigned next_host;
      bit [31:0] last_host;
      bit after_commit;
      int unsigned markers_due[$];
      next_host = 0;
      last_host = g.first_lsn - 1;
      after_commit = 1'b0;
      foreach (records[i]) begin
        rfdr_ref_record r;
        string where;
        r = records[i];
        where = $sformatf("%s record at stripe %0d/%0d offset %0d", g.describe(),
                          walk.stripes[r.stripe_index].block, walk.stripes[r.stripe_index].page,
                          r.offset);
        if (after_commit && r.rtype != RecEob)
          report.fail($sformatf("media: %s: commit followed by %s, not an end-of-burst", where,
                                r.describe()));
        after_commit = (r.rtype == RecCommit);
        if (r.header_outcome != DecodeClean)
          report.fail($sformatf("media: %s: header check byte wrong", where));
        if (r.host()) begin
          rfdr_ref_record want;
          if (next_host >= g.hosts.size()) begin
            report.fail($sformatf("media: %s: %s was never appended", where, r.describe()));
            return;
          end
          want = g.hosts[next_host];
          if (r.lsn != want.lsn || r.rtype != want.rtype || r.stream != want.stream ||
              r.len != want.len) begin
            report.fail($sformatf("media: %s: found %s, expected %s", where, r.describe(),
                                  want.describe()));
            return;
          end
          if (r.payload != want.payload) begin
            foreach (r.payload[b]) begin
              if (r.payload[b] != want.payload[b]) begin
                report.fail($sformatf("media: %s: LSN 0x%08x payload byte %0d is 0x%02x, appended 0x%02x",
                                      where, r.lsn, b, r.payload[b], want.payload[b]));
                break;
              end
            end
          end
          if (g.read_error[next_host]) markers_due.push_back(next_host);
          last_host = r.lsn;
          next_host++;
        end else if (r.rtype == RecAbort) begin
          bit [31:0] failed;
          failed = (r.len == 4) ? ref_le32(r.payload, 0) : 32'hFFFF_FFFF;
          if (markers_due.size() == 0 || r.len != 4 || failed != g.hosts[markers_due[0]].lsn) begin
            report.fail($sformatf("media: %s: %s naming 0x%08x is not due", where, r.describe(),
                                  failed));
          end else begin
            if (r.stream != g.hosts[markers_due[0]].stream)
              report.fail($sformatf("media: %s: abort marker on stream %0d, record on %0d",
                                    where, r.stream, g.hosts[markers_due[0]].stream));
            void'(markers_due.pop_front());
          end
          if (r.lsn != last_host)
            report.fail($sformatf("media: %s: abort marker LSN field 0x%08x, last host LSN 0x%08x",
                                  where, r.lsn, last_host));
        end else if (r.rtype == RecCommit || r.rtype == RecEob) begin
          if (r.lsn != last_host || r.stream != 0 || r.len != 0)
            report.fail($sformatf("media: %s: %s stream %0d len %0d, last host LSN 0x%08x",
                                  where, r.describe(), r.stream, r.len, last_host));
        end else begin
          report.fail($sformatf("media: %s: %s", where, r.describe()));
        end
      end
      if (next_host < g.durable_upto)
        report.fail($sformatf(
                    "media: %s: only %0d records on the media, %0d acknowledged durable (LSN 0x%08x missing)",
                    g.describe(), next_host, g.durable_upto, g.hosts[next_host].lsn));
      if (g.closed && !g.cut && !g.faulted) begin
        if (next_host != g.hosts.size())
          report.fail($sformatf("media: %s was closed by a mode command with %0d of its records on the media",
                                g.describe(), next_host));
        if (markers_due.size() != 0)
          report.fail($sformatf("media: %s: no abort marker for LSN 0x%08x", g.describe(),
                                g.hosts[markers_due[0]].lsn));
      end
    endfunction

    // rebuild the generation from its records and compare every unit byte for byte
    function void check_layout(rfdr_ref_generation g, rfdr_ref_record records[$],
                               rfdr_ref_stripe_view stripes[$], rfdr_ref_report report);
      rfdr_ref_log_builder builder;
      rfdr_ref_stripe_view last;
      int unsigned limit;
      builder = new(geometry);
      builder.start(stripes[0].block, stripes[0].page, stripes[0].epoch, g.lanes, g.seg_log2,
                    g.first_lsn);
      builder.prev_last = g.prev_last;
      foreach (records[i]) builder.add(records[i].copy());
      last = stripes[stripes.size()-1];
      if (!last.head.eob && last.tail_fragment.size() > 0) begin
        bit [31:0] lsn_field;
        lsn_field = last.head.last_lsn;
        if (last.tail_fragment.size() >= HeaderBytes) lsn_field = ref_le32(last.tail_fragment, 3);
        builder.add_fragment(last.tail_fragment, lsn_field);
      end
      limit = 3;
      foreach (stripes[s]) begin
        rfdr_ref_stripe want;
        if (s >= builder.stripes.size()) begin
          report.fail($sformatf(
                      "media: %s: %s is closed with %0d bytes, where the stream leaves it open",
                      g.describe(), stripes[s].where(), stripes[s].head.valid_bytes));
          return;
        end
        want = builder.stripes[s];
        for (int unsigned lane = 0; lane < g.lanes; lane++) begin
          ref_bytes_t expected;
          rfdr_ref_unit unit;
          expected = want.unit(lane);
          unit = stripes[s].units[lane];
          if (unit.raw != expected) begin
            rfdr_ref_trailer wanted;
            string field;
            int unsigned first;
            first = 0;
            while (first < PageBytes && unit.raw[first] == expected[first]) first++;
            wanted = rfdr_ref_trailer::parse(expected, UnitBodyBytes);
            field = unit.trailer.differs(wanted);
            if (first < UnitBodyBytes)
              field = $sformatf("body byte %0d is 0x%02x, expected 0x%02x (stream byte %0d)", first,
                                unit.raw[first], expected[first], first * g.lanes + lane);
            else if (field == "") field = $sformatf("trailer byte %0d differs", first - UnitBodyBytes);
            report.fail($sformatf("media: %s lane %0d (block %0d): %s", stripes[s].where(), lane,
                                  unit.block, field));
            limit--;
            if (limit == 0) return;
          end
        end
      end
    endfunction
  endclass

endpackage
