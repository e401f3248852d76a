package rfdr_crc_pkg;

  localparam logic [31:0] Polynomial = 32'hEDB8_8320;

  typedef logic [31:0][31:0] rows_t;

  // one byte of zeros through the reflected register
  function automatic logic [31:0] zero_byte(input logic [31:0] value);
    logic [31:0] result;
    result = value;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      result = (result >> 1) ^ (result[0] ? Polynomial : 32'd0);
    end
    return result;
  endfunction

  // the same byte taken back out, the polynomial's top bit telling the bit shifted out
  function automatic logic [31:0] unzero_byte(input logic [31:0] value);
    logic [31:0] result;
    result = value;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      result = ((result ^ (result[31] ? Polynomial : 32'd0)) << 1) | 32'(result[31]);
    end
    return result;
  endfunction

  function automatic logic [31:0] zero_bytes(input logic [31:0] value, input int unsigned count,
                                             input bit backwards);
    logic [31:0] result;
    result = value;
    for (int unsigned step = 0; step < count; step++) begin
      result = backwards ? unzero_byte(result) : zero_byte(result);
    end
    return result;
  endfunction

  // row j of the map that runs count zero bytes through the register
  function automatic rows_t zero_rows(input int unsigned count, input bit backwards);
    rows_t rows;
    for (int unsigned i = 0; i < 32; i++) begin
      logic [31:0] column;
      column = zero_bytes(32'd1 << i, count, backwards);
      for (int unsigned j = 0; j < 32; j++) rows[j][i] = column[j];
    end
    return rows;
  endfunction

endpackage
