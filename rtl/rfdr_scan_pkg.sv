package rfdr_scan_pkg;

  import rfdr_pkg::*;

  // staging as the scanner uses it: four stripe slots of four 4 KiB unit regions
  localparam int unsigned ScanSlots = 4;
  localparam int unsigned SlotBits = 2;
  localparam int unsigned UnitLines = 128;
  localparam int unsigned UnitLineBits = 7;
  localparam int unsigned ScanLineBits = 11;
  localparam logic [UnitLineBits-1:0] TrailerLine = 7'd127;

  // a new generation is searched for at multiples of 2^SearchLog2 blocks
  localparam int unsigned SearchLog2 = 4;

  // reads queued ahead per lane at the end of a log
  localparam int unsigned AheadReads = 7;
  localparam int unsigned AheadBits = 3;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [ScanLineBits-1:0] scan_line_t;

  // one read for a lane, with the slot its unit lands in. A held read keeps its page in the flash
  // until the controller either takes it or drops it.
  typedef struct packed {
    read_cmd_t cmd;
    slot_t     slot;
    logic      hold;
  } scan_rd_t;

  // spares are named by their place in the lane's spare pool, the first spare being index 0
  localparam int unsigned SpareBits = $clog2(RfdrDefaultCfg.SpareBlocks);

  typedef logic [SpareBits-1:0] spare_index_t;

  // where a lane's unit of a slot is read from, its own block or a spare of the pool
  typedef struct packed {
    logic         spare;
    spare_index_t index;
  } scan_phys_t;

  // two spares of a lane's probe, the two it reads next or the two it has left no longer unused
  typedef struct packed {
    logic [1:0]         valid;
    spare_index_t [1:0] index;
  } scan_spares_t;

  // a unit fully written to staging, with its read status and whether its body crc matches the
  // one in its trailer
  typedef struct packed {
    slot_t slot;
    logic  fail;
    logic  crc_ok;
  } scan_unit_t;

  // a checked stripe handed to the de-striper
  typedef struct packed {
    slot_t       slot;
    logic        parse;
    logic        restart;
    logic        gen;
    logic [1:0]  lanes_m1;
    logic [15:0] valid_bytes;
    logic [15:0] first_hdr;
    lsn_t        last_lsn;
    lsn_t        prev_last;
    block_t      block;
    page_t       page;
  } scan_stripe_t;

  // eight stream bytes for the parser, restart only on the first word of a restarting stripe
  typedef struct packed {
    logic [63:0] data;
    logic [3:0]  nbytes;
    logic        first;
    logic        restart;
    logic        gen;
    logic [15:0] skip;
    lsn_t        last_lsn;
    lsn_t        prev_last;
    block_t      block;
    page_t       page;
  } scan_word_t;

  // one gap list entry
  typedef struct packed {
    lsn_t       first;
    lsn_t       last;
    logic       closed;
    logic [7:0] cause;
    block_t     block;
    page_t      page;
  } scan_gap_t;

  // parser results
  typedef struct packed {
    lsn_t        tail;
    logic        tail_valid;
    lsn_t        last;
    logic        last_valid;
    logic [31:0] records;
    logic [31:0] bytes;
  } scan_stats_t;

  // a checked stripe as the controller sees it, fields from the reference unit
  typedef struct packed {
    logic        all_ok;
    logic        stale;
    logic        all_erased;
    logic        lost;
    logic        gen;
    logic        adopt;
    logic [1:0]  lanes_m1;
    epoch_t      epoch;
    lsn_t        first_lsn;
    lsn_t        last_lsn;
    logic [15:0] first_hdr;
    logic [15:0] valid_bytes;
    lsn_t        prev_last;
  } scan_verdict_t;

  localparam lsn_t LsnOpen = 32'hFFFF_FFFF;

endpackage
