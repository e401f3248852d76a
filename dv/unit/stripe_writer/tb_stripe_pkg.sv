package tb_stripe_pkg;

  import "DPI-C" function int unsigned tb_zlib_crc32(
    input byte unsigned data[65536],
    input int unsigned  length
  );

  localparam int unsigned Lanes = 4;
  localparam int unsigned BodyBytes = 4064;
  localparam int unsigned UnitWords = 1024;
  localparam int unsigned PagesPerBlock = 64;
  localparam int unsigned SpareBase = 200;
  localparam int unsigned EraseBase = 150;
  localparam byte unsigned Mark = 8'h5A;

  typedef logic [31:0] unit_t[UnitWords];

  typedef struct {
    int unsigned pos;
    int unsigned size;
    int unsigned lsn;
    int unsigned rtype;
  } record_t;

  typedef struct {
    int unsigned start;
    int unsigned valid;
    int unsigned next;
    bit          eob;
    int unsigned first_lsn;
    int unsigned last_lsn;
    int unsigned end_lsn;
    int unsigned first_hdr;
    int unsigned lanes;
    bit          spans;
  } stripe_t;

  typedef struct {
    int unsigned block;
    int unsigned page;
    int unsigned epoch;
    bit          gen_start;
    int unsigned seg_log2;
  } loc_t;

  // shared between the flash models and the testbench
  unit_t       flash_pages      [int unsigned];
  bit          fail_set         [int unsigned];
  bit          status_hold      [int unsigned];
  bit          fail_late        [int unsigned];
  int unsigned gap_cycles       [Lanes];
  int unsigned units_programmed [Lanes];
  int unsigned max_start_delay  [Lanes];
  int unsigned model_errors;

  function automatic int unsigned page_key(int unsigned lane, int unsigned block,
                                           int unsigned page);
    return (lane << 24) | (block << 8) | page;
  endfunction

  // signed distance on the 32-bit stream
  function automatic int distance(int unsigned to, int unsigned from);
    return int'(to - from);
  endfunction

  function automatic int unsigned align32(int unsigned pos);
    return (pos + 31) & ~32'd31;
  endfunction

  // Hsiao (64,56): data bit i takes the i-th weight-three byte in ascending order
  function automatic logic [7:0] hsiao_check(logic [55:0] data);
    logic [7:0] check;
    int unsigned index;
    check = '0;
    index = 0;
    for (int unsigned value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        if (data[index]) check ^= 8'(value);
        index++;
      end
    end
    return check;
  endfunction

  function automatic logic [63:0] hsiao_word(logic [55:0] data);
    return {hsiao_check(data), data};
  endfunction

  // trailer words as the unit carries them
  function automatic void trailer_words(input stripe_t s, input loc_t loc, input int unsigned lane,
                                        input bit gen_start, input int unsigned prev_last_lsn,
                                        input int unsigned body_crc,
                                        output logic [63:0] words[4]);
    logic [55:0] fields[4];
    fields[0] = {Mark, 16'(loc.epoch), s.first_lsn};
    fields[1] = {8'(loc.page), 16'(loc.block), s.last_lsn};
    fields[2] = {2'b00, s.eob, gen_start, 2'(s.lanes - 1), 2'(lane), 16'(s.first_hdr), body_crc};
    fields[3] = {4'h0, 4'(loc.seg_log2), 16'(s.valid), gen_start ? prev_last_lsn : 32'd0};
    for (int unsigned w = 0; w < 4; w++) begin
      words[w] = hsiao_word(fields[w]);
    end
  endfunction

  // verdict for the test runner, with the errors the flash models found
  function automatic void finish_test(int errors);
    errors += model_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
  endfunction

endpackage
