package rfdr_sequencer_pkg;

  import rfdr_pkg::*;

  localparam int unsigned RoomWidth = 18;
  localparam int unsigned SizeWidth = 17;

  typedef logic signed [RoomWidth-1:0] room_t;
  typedef logic [SizeWidth-1:0] size_t;

  // split sums
  localparam int unsigned WordWidth = $bits(lsn_t) > $bits(pos_t) ? $bits(lsn_t) : $bits(pos_t);

  typedef logic [WordWidth-1:0] word_t;

  // A sum with a late operand is taken in two halves. The low half is summed with its carry out,
  // the upper half is kept both as it stands and incremented, and the carry picks between them.
  // Each caller places its registers between these steps where its own timing needs them.
  function automatic word_t low_mask(input int unsigned split);
    return (word_t'(1) << split) - word_t'(1);
  endfunction

  // low halves summed, the carry out in bit split
  function automatic word_t split_low(input word_t value, input word_t addend,
                                      input int unsigned split);
    return (value & low_mask(split)) + (addend & low_mask(split));
  endfunction

  // each bit's carry is a reduction of its own, so a late input bit passes few gates
  function automatic word_t increment(input word_t value);
    word_t result;
    for (int unsigned k = 0; k < WordWidth; k++) begin
      result[k] = value[k] ^ (&(value | ~low_mask(k)));
    end
    return result;
  endfunction

  function automatic word_t decrement(input word_t value);
    return ~increment(~value);
  endfunction

  // high and high_next are the upper half as it stands and incremented, shifted down to bit 0
  function automatic word_t split_join(input word_t low, input word_t high, input word_t high_next,
                                       input int unsigned split);
    return ((low[split] ? high_next : high) << split) | (low & low_mask(split));
  endfunction

  // Size modulo a stripe of a given lane count, for sizes below 2^17. A unit is 32 bytes short of
  // 4 KiB, so the quotient by 4 KiB is the unit count or one less, and the remainder by the stripe
  // adds the units left over past the last whole stripe.
  localparam int unsigned UnitShift = $clog2(UnitBodyBytes);
  localparam int unsigned UnitGap = (1 << UnitShift) - UnitBodyBytes;
  localparam int unsigned UnitCountWidth = SizeWidth - UnitShift + 1;

  // The remainder is taken in two steps. The part that does not depend on the lane count is worked
  // out as a descriptor enters the input queue, and the lane count picks the units left over as it
  // leaves.
  typedef struct packed {
    logic [UnitShift-1:0] rest;
    logic [1:0]           unit_count;
    logic [1:0]           unit_residue;
  } tail_split_t;

  // whole units and the bytes past them, the unit count modulo 4 and modulo 3
  function automatic tail_split_t stripe_split(input size_t size);
    logic [UnitCountWidth-1:0] unit_count;
    logic [UnitShift+1:0] rest;
    tail_split_t split;
    unit_count = UnitCountWidth'(size >> UnitShift);
    rest = (UnitShift + 2)'(size[UnitShift-1:0]) + (UnitShift + 2)'(32'(unit_count) * UnitGap);
    if (rest >= (UnitShift + 2)'(UnitBodyBytes)) begin
      rest = rest - (UnitShift + 2)'(UnitBodyBytes);
      unit_count = unit_count + 1'b1;
    end
    split.rest = UnitShift'(rest);
    split.unit_count = unit_count[1:0];
    split.unit_residue = '0;
    for (int unsigned count = 0; count < (1 << UnitCountWidth); count++) begin
      if (unit_count == UnitCountWidth'(count)) split.unit_residue = 2'(count % 3);
    end
    return split;
  endfunction

  function automatic room_t stripe_tail(input tail_split_t split, input logic [2:0] lanes);
    logic [1:0] unit_count;
    logic [1:0] extra_units;
    unit_count  = split.unit_count;
    extra_units = '0;
    case (lanes)
      3'd2: extra_units = {1'b0, unit_count[0]};
      3'd4: extra_units = unit_count[1:0];
      3'd3: extra_units = split.unit_residue;
      default: extra_units = '0;
    endcase
    return room_t'(split.rest) + room_t'(32'(extra_units) * UnitBodyBytes);
  endfunction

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
    room_t tail;
    room_t need;
    logic  mode_ok;
  } decoded_t;

endpackage
