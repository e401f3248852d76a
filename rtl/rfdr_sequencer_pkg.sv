package rfdr_sequencer_pkg;

  import rfdr_pkg::*;

  localparam int unsigned RoomWidth = 18;
  localparam int unsigned SizeWidth = 17;

  typedef logic signed [RoomWidth-1:0] room_t;
  typedef logic [SizeWidth-1:0] size_t;

  typedef enum logic [2:0] {
    KindAppend,
    KindDurable,
    KindLazy,
    KindMode,
    KindScan,
    KindBadOpcode
  } kind_e;

  typedef enum logic [3:0] {
    ActNone,
    ActEob,
    ActCommit,
    ActAbort,
    ActAppend,
    ActBarrier,
    ActComplete,
    ActMode,
    ActScan
  } action_e;

  // a dispatch as carried out, one flag per action
  typedef struct packed {
    logic eob;
    logic commit;
    logic abort_marker;
    logic append;
    logic barrier;
    logic complete;
    logic mode;
    logic scan;
  } dispatch_t;

  // descriptor decoded on its way into the head register
  typedef struct packed {
    desc_t desc;
    kind_e kind;
    logic  reserved;
    size_t size;
    room_t need;
    logic  mode_ok;
  } decoded_t;

endpackage
