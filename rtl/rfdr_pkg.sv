package rfdr_pkg;

  // build-time sizes
  typedef struct packed {
    int unsigned Lanes;
    int unsigned PagesPerBlock;
    int unsigned BlocksPerLane;
    int unsigned SpareBlocks;
    int unsigned BbtEntries;
    int unsigned StagingLines;
    int unsigned BurstsInFlight;
    int unsigned BarrierSlots;
    int unsigned AddrWidth;
  } rfdr_cfg_t;

  localparam rfdr_cfg_t RfdrDefaultCfg = '{
      Lanes: 32'd4,
      PagesPerBlock: 32'd64,
      BlocksPerLane: 32'd256,
      SpareBlocks: 32'd16,
      BbtEntries: 32'd8,
      StagingLines: 32'd2048,
      BurstsInFlight: 32'd8,
      BarrierSlots: 32'd16,
      AddrWidth: 32'd32
  };

  // fixed format sizes
  localparam int unsigned MaxLanes = 4;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned UnitBodyBytes = 4064;
  localparam int unsigned TrailerBytes = 32;
  localparam int unsigned UnitBeats = 1024;
  localparam int unsigned BodyBeats = 1016;
  localparam int unsigned TrailerBeats = 8;
  localparam int unsigned LineBytes = 32;
  localparam int unsigned RingBytes = 65536;
  localparam int unsigned HeaderBytes = 8;
  localparam int unsigned CrcBytes = 4;
  localparam int unsigned RecOverhead = HeaderBytes + CrcBytes;
  localparam int unsigned MaxPayload = 65535;
  localparam int unsigned BurstBytes = 256;
  localparam int unsigned DescBytes = 32;
  localparam int unsigned CplBytes = 16;
  localparam int unsigned MaxGapEntries = 16;
  localparam int unsigned ResultBytes = 32;
  localparam int unsigned GapEntryBytes = 16;
  localparam int unsigned StagingReadLatency = 3;
  localparam int unsigned ProgramCycles = 1966;
  localparam int unsigned BusQuietCycles = 1024;

  // axi ids
  localparam logic [3:0] AxiIdDescRead = 4'd8;
  localparam logic [3:0] AxiIdCplWrite = 4'd9;
  localparam logic [3:0] AxiIdScanWrite = 4'd10;

  typedef logic [31:0] lsn_t;
  typedef logic [31:0] pos_t;
  typedef logic [31:0] addr_t;
  typedef logic [15:0] block_t;
  typedef logic [7:0] page_t;
  typedef logic [15:0] epoch_t;

  // record types
  localparam logic [3:0] RecCommit = 4'hC;
  localparam logic [3:0] RecEob = 4'hD;
  localparam logic [3:0] RecAbort = 4'hE;
  localparam logic [3:0] RecReserved = 4'hF;

  // record header, byte 0 in bits 7:0
  typedef struct packed {
    logic [7:0]  ecc;
    lsn_t        lsn;
    logic [15:0] len;
    logic [3:0]  stream;
    logic [3:0]  rtype;
  } rec_hdr_t;

  // hsiao (64,56) columns: the 56 weight-3 bytes in ascending order
  localparam logic [55:0][7:0] SecdedColumns = {
    8'hE0,
    8'hD0,
    8'hC8,
    8'hC4,
    8'hC2,
    8'hC1,
    8'hB0,
    8'hA8,
    8'hA4,
    8'hA2,
    8'hA1,
    8'h98,
    8'h94,
    8'h92,
    8'h91,
    8'h8C,
    8'h8A,
    8'h89,
    8'h86,
    8'h85,
    8'h83,
    8'h70,
    8'h68,
    8'h64,
    8'h62,
    8'h61,
    8'h58,
    8'h54,
    8'h52,
    8'h51,
    8'h4C,
    8'h4A,
    8'h49,
    8'h46,
    8'h45,
    8'h43,
    8'h38,
    8'h34,
    8'h32,
    8'h31,
    8'h2C,
    8'h2A,
    8'h29,
    8'h26,
    8'h25,
    8'h23,
    8'h1C,
    8'h1A,
    8'h19,
    8'h16,
    8'h15,
    8'h13,
    8'h0E,
    8'h0D,
    8'h0B,
    8'h07
  };

  function automatic logic [7:0] secded_check(input logic [55:0] data);
    logic [7:0] check;
    check = '0;
    for (int unsigned i = 0; i < 56; i++) begin
      if (data[i]) check ^= SecdedColumns[i];
    end
    return check;
  endfunction

  typedef struct packed {
    logic [55:0] data;
    logic        corrected;
    logic        uncorrectable;
  } secded_dec_t;

  function automatic secded_dec_t secded_decode(input logic [63:0] word);
    secded_dec_t result;
    logic [7:0] syndrome;
    syndrome = secded_check(word[55:0]) ^ word[63:56];
    result.data = word[55:0];
    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    if (syndrome != '0) begin
      if ($countones(syndrome) == 1) begin
        result.corrected = 1'b1;
      end else begin
        result.uncorrectable = 1'b1;
        for (int unsigned i = 0; i < 56; i++) begin
          if (syndrome == SecdedColumns[i]) begin
            result.data[i] = ~word[i];
            result.corrected = 1'b1;
            result.uncorrectable = 1'b0;
          end
        end
      end
    end
    return result;
  endfunction

  // trailer: four 64-bit words, each seven field bytes and a secded byte
  localparam logic [7:0] TrailerMark = 8'h5A;
  localparam logic [15:0] NoHeader = 16'hFFFF;

  typedef struct packed {
    logic eob;
    logic gen_start;
  } trl_flags_t;

  typedef struct packed {
    lsn_t        first_lsn;
    lsn_t        last_lsn;
    epoch_t      epoch;
    block_t      block;
    page_t       page;
    logic [1:0]  lane;
    logic [1:0]  lane_count_m1;
    logic [15:0] first_hdr;
    logic [15:0] valid_bytes;
    trl_flags_t  flags;
    lsn_t        prev_last_lsn;
    logic [3:0]  seg_log2;
    logic [31:0] body_crc;
  } trl_fields_t;

  // trailer word w (0..3) fields, ecc added on top in byte 7
  function automatic logic [3:0][55:0] trailer_pack(input trl_fields_t t);
    logic [3:0][55:0] w;
    w[0] = {TrailerMark, t.epoch, t.first_lsn};
    w[1] = {t.page, t.block, t.last_lsn};
    w[2] = {2'd0, t.flags, t.lane_count_m1, t.lane, t.first_hdr, t.body_crc};
    w[3] = {4'd0, t.seg_log2, t.valid_bytes, t.prev_last_lsn};
    return w;
  endfunction

  function automatic trl_fields_t trailer_unpack(input logic [3:0][55:0] w);
    trl_fields_t t;
    t.first_lsn = w[0][31:0];
    t.epoch = w[0][47:32];
    t.last_lsn = w[1][31:0];
    t.block = w[1][47:32];
    t.page = w[1][55:48];
    t.body_crc = w[2][31:0];
    t.first_hdr = w[2][47:32];
    t.lane = w[2][49:48];
    t.lane_count_m1 = w[2][51:50];
    t.flags = w[2][53:52];
    t.prev_last_lsn = w[3][31:0];
    t.valid_bytes = w[3][47:32];
    t.seg_log2 = w[3][51:48];
    return t;
  endfunction

  // pad and fill bytes
  localparam logic [7:0] PadByte = 8'h00;
  localparam logic [7:0] FillByte = 8'hFF;

  // descriptor opcodes
  localparam logic [7:0] OpAppend = 8'd0;
  localparam logic [7:0] OpDurable = 8'd1;
  localparam logic [7:0] OpLazy = 8'd2;
  localparam logic [7:0] OpMode = 8'd3;
  localparam logic [7:0] OpScan = 8'd4;

  // descriptor, byte 0 in bits 7:0
  typedef struct packed {
    logic [31:0] w7;
    logic [31:0] w6;
    logic [31:0] w5;
    logic [31:0] w4;
    logic [31:0] w3;
    logic [31:0] w2;
    logic [31:0] w1;
    logic [15:0] tag;
    logic [7:0]  ident;
    logic [7:0]  opcode;
  } desc_t;

  // completion status codes
  localparam logic [7:0] StsOk = 8'h00;
  localparam logic [7:0] StsReservedType = 8'h01;
  localparam logic [7:0] StsReadError = 8'h02;
  localparam logic [7:0] StsMediaError = 8'h03;
  localparam logic [7:0] StsNotQuiesced = 8'h04;
  localparam logic [7:0] StsBadMode = 8'h05;
  localparam logic [7:0] StsWriteError = 8'h06;
  localparam logic [7:0] StsBadOpcode = 8'h07;
  localparam logic [7:0] StsNoGeneration = 8'h08;

  // completion entry, byte 0 in bits 7:0
  typedef struct packed {
    logic [31:0] w3;
    logic [31:0] w2;
    logic        phase;
    logic [2:0]  rsvd;
    logic [3:0]  opcode;
    logic [7:0]  status;
    logic [15:0] tag;
    logic [31:0] result;
  } cpl_t;

  // completion request from a unit, phase added by the rings
  typedef struct packed {
    logic [31:0] w3;
    logic [31:0] w2;
    logic [3:0]  opcode;
    logic [7:0]  status;
    logic [15:0] tag;
    logic [31:0] result;
  } cpl_req_t;

  // run-time mode
  typedef struct packed {
    logic [2:0]  lanes;
    logic [15:0] segment_kib;
    logic [31:0] group_commit;
    epoch_t      epoch;
  } mode_t;

  // gap causes
  localparam logic [7:0] CauseTornTail = 8'd1;
  localparam logic [7:0] CauseDroppedUnit = 8'd2;
  localparam logic [7:0] CauseCorruptRecord = 8'd3;
  localparam logic [7:0] CauseStaleEpoch = 8'd4;
  localparam logic [7:0] CauseFaultDrop = 8'd5;

  // apb4
  typedef struct packed {
    logic [11:0] paddr;
    logic [2:0]  pprot;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
  } apb_rsp_t;

  // axi4, 64-bit data
  typedef struct packed {
    logic [3:0] id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } axi_w_t;

  typedef struct packed {
    logic [3:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] data;
    logic [1:0]  resp;
    logic        last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // flash channel
  typedef enum logic [1:0] {
    FlProgram = 2'd0,
    FlRead = 2'd1,
    FlErase = 2'd2
  } fl_op_e;

  typedef struct packed {
    fl_op_e op;
    block_t block;
    page_t  page;
  } fl_cmd_t;

  typedef struct packed {
    logic [31:0] data;
    logic        last;
  } fl_beat_t;

  typedef struct packed {
    fl_op_e op;
    logic   fail;
  } fl_sts_t;

  typedef struct packed {
    logic     cmd_valid;
    fl_cmd_t  cmd;
    logic     wr_valid;
    fl_beat_t wr;
    logic     rd_ready;
    logic     sts_ready;
  } flash_req_t;

  typedef struct packed {
    logic     cmd_ready;
    logic     wr_ready;
    logic     rd_valid;
    fl_beat_t rd;
    logic     sts_valid;
    fl_sts_t  sts;
  } flash_rsp_t;

  // ring configuration from the register file, the restart flags mark the first cycle of a new
  // base or size
  typedef struct packed {
    logic        enable;
    addr_t       sq_base;
    logic [4:0]  sq_size_log2;
    logic [15:0] sq_tail;
    logic        sq_restart;
    addr_t       cq_base;
    logic [4:0]  cq_size_log2;
    logic [15:0] cq_head;
    logic        cq_restart;
  } ring_cfg_t;

  typedef struct packed {
    logic [15:0] sq_head;
    logic [15:0] cq_tail;
    logic        sq_stopped;
  } ring_sts_t;

  // host read: descriptor client request and returned beats
  typedef struct packed {
    addr_t      addr;
    logic [3:0] count;
  } desc_rd_req_t;

  typedef struct packed {
    logic [63:0] data;
    logic        err;
    logic        last;
  } rd_beat_t;

  // sequencer to fetch dma: one record's payload
  typedef struct packed {
    addr_t       addr;
    logic [15:0] len;
    pos_t        pos;
  } pay_cmd_t;

  // sequencer to framer: one record to frame
  typedef struct packed {
    logic [3:0]  rtype;
    logic [3:0]  stream;
    logic [15:0] len;
    lsn_t        lsn;
    pos_t        pos;
    logic [2:0]  addr_lo;
    logic [15:0] tag;
    logic [31:0] aux;
  } rec_cmd_t;

  // framer to sequencer: payload read error on a host record
  typedef struct packed {
    logic [3:0] stream;
    lsn_t       lsn;
  } abort_req_t;

  // framer to stripe writer: a record whose header has been written
  typedef struct packed {
    pos_t        pos;
    logic [16:0] size;
    lsn_t        lsn;
    logic [3:0]  rtype;
  } rec_rpt_t;

  // sequencer to barrier tracker
  typedef struct packed {
    logic [15:0] tag;
    logic        durable;
    logic        media_error;
    logic        has_cover;
    lsn_t        cover_lsn;
    pos_t        cover_end;
  } barrier_t;

  // staging port request, read data returns StagingReadLatency cycles after the grant
  typedef struct packed {
    logic         we;
    logic [15:0]  line;
    logic [255:0] wdata;
    logic [31:0]  wmask;
  } stg_req_t;

  // where the next stripe goes, from the space manager
  typedef struct packed {
    block_t     block;
    page_t      page;
    epoch_t     epoch;
    logic       gen_start;
    logic [3:0] seg_log2;
  } stripe_loc_t;

  // stripe writer to lane engine: one unit to program
  typedef struct packed {
    logic [12:0] body_bytes;
    trl_fields_t trailer;
  } prog_cmd_t;

  typedef struct packed {logic fail;} prog_done_t;

  // scanner to lane engine: one page to read
  typedef struct packed {
    block_t block;
    page_t  page;
    logic   physical;
  } read_cmd_t;

  typedef struct packed {
    logic        fail;
    logic [31:0] body_crc;
  } read_sts_t;

  // lane engine to space manager
  typedef struct packed {
    block_t block;
    page_t  page;
  } map_req_t;

  typedef struct packed {
    logic   ok;
    block_t spare;
  } spare_rsp_t;

  typedef struct packed {logic fail;} erase_done_t;

  // bad-block table entry
  typedef struct packed {
    logic   valid;
    block_t logical;
    page_t  first_page;
    block_t spare;
  } bbt_entry_t;

  // checkpoint
  typedef struct packed {
    block_t block;
    lsn_t   lsn;
    epoch_t epoch;
  } ckpt_t;

  // log head
  typedef struct packed {
    block_t block;
    page_t  page;
    epoch_t epoch;
  } head_t;

  // scan command
  typedef struct packed {
    logic [15:0] tag;
    addr_t       dest;
    addr_t       result;
    logic        from_position;
    block_t      block;
    page_t       page;
    epoch_t      epoch;
  } scan_cmd_t;

  // replay dma write client: command, then data beats, one response per command
  typedef struct packed {
    addr_t       addr;
    logic [16:0] bytes;
  } wr_cmd_t;

  typedef struct packed {
    logic [63:0] data;
    logic        last;
  } wr_beat_t;

  typedef struct packed {logic err;} wr_rsp_t;

  // interrupt causes
  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqDescError = 1;
  localparam int unsigned IrqWriteError = 2;
  localparam int unsigned IrqLogFull = 3;
  localparam int unsigned IrqMediaFault = 4;
  localparam int unsigned IrqBadBlock = 5;
  localparam int unsigned IrqCkptRefused = 6;
  localparam int unsigned IrqScanDone = 7;
  localparam int unsigned IrqCount = 8;

endpackage
