module rfdr_crc32 #(
    parameter  int unsigned Bytes      = 8,
    localparam int unsigned CountWidth = $clog2(Bytes + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  init_i,
    input  logic                  valid_i,
    input  logic [   8*Bytes-1:0] data_i,
    input  logic [CountWidth-1:0] nbytes_i,
    output logic [          31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hEDB8_8320;
  localparam int unsigned DataBits = 8 * Bytes;

  typedef logic [Bytes:1][31:0][31:0] state_rows_t;
  typedef logic [Bytes:1][31:0][DataBits-1:0] data_rows_t;
  typedef logic [Bytes:1][31:0] restart_t;

  // one byte of zeros through the reflected register
  function automatic logic [31:0] zero_byte(input logic [31:0] value);
    logic [31:0] result;
    result = value;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      result = (result >> 1) ^ (result[0] ? Polynomial : 32'd0);
    end
    return result;
  endfunction

  // The update is linear, so each result bit is the parity of a constant selection of state and
  // data bits. The selections are built here, which gives one balanced xor tree per bit. A data
  // bit of byte b over count bytes acts as that bit alone followed by count - 1 - b zero bytes.
  function automatic state_rows_t make_state_rows();
    state_rows_t rows;
    for (int unsigned i = 0; i < 32; i++) begin
      logic [31:0] column;
      column = 32'd1 << i;
      for (int unsigned count = 1; count <= Bytes; count++) begin
        column = zero_byte(column);
        for (int unsigned j = 0; j < 32; j++) rows[count][j][i] = column[j];
      end
    end
    return rows;
  endfunction

  function automatic data_rows_t make_data_rows();
    data_rows_t rows;
    for (int unsigned count = 1; count <= Bytes; count++) begin
      for (int unsigned j = 0; j < 32; j++) rows[count][j] = '0;
    end
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      logic [31:0] column;
      column = zero_byte(32'd1 << bit_index);
      for (int unsigned trailing = 0; trailing < Bytes; trailing++) begin
        for (int unsigned count = trailing + 1; count <= Bytes; count++) begin
          for (int unsigned j = 0; j < 32; j++) begin
            rows[count][j][8*(count-1-trailing)+bit_index] = column[j];
          end
        end
        column = zero_byte(column);
      end
    end
    return rows;
  endfunction

  function automatic restart_t make_restart();
    restart_t constants;
    logic [31:0] value;
    value = '1;
    for (int unsigned count = 1; count <= Bytes; count++) begin
      value = zero_byte(value);
      constants[count] = value;
    end
    return constants;
  endfunction

  localparam state_rows_t StateRows = make_state_rows();
  localparam data_rows_t DataRows = make_data_rows();
  localparam restart_t Restart = make_restart();

  logic [31:0] state_q;
  logic [31:0] state_d;
  logic [Bytes:1][31:0] data_part;
  logic [Bytes:1][31:0] continued;
  logic [Bytes:1][31:0] restarted;

  // Both results start from the state and the data, so init_i, valid_i and nbytes_i only
  // drive the final muxes and may arrive late in the cycle.
  always_comb begin
    for (int unsigned count = 1; count <= Bytes; count++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        data_part[count][j] = ^(data_i & DataRows[count][j]);
        continued[count][j] = ^(state_q & StateRows[count][j]) ^ data_part[count][j];
        restarted[count][j] = Restart[count][j] ^ data_part[count][j];
      end
    end
  end

  always_comb begin
    state_d = init_i ? '1 : state_q;
    if (valid_i) begin
      for (int unsigned count = 1; count <= Bytes; count++) begin
        if (nbytes_i == CountWidth'(count)) begin
          state_d = init_i ? restarted[count] : continued[count];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '1;
    end else begin
      state_q <= state_d;
    end
  end

  assign crc_o = ~state_q;

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Bytes == 0) begin : gen_bytes_check
    $error("rfdr_crc32 needs at least one byte per cycle");
  end

  assert property (!$isunknown({init_i, valid_i}));
  assert property (valid_i |-> nbytes_i != '0);

  // the range check exists only where the count can exceed Bytes
  if (Bytes + 1 < 2 ** CountWidth) begin : gen_count_range
    assert property (valid_i |-> nbytes_i <= CountWidth'(Bytes));
  end
  assert property (valid_i |-> !$isunknown(nbytes_i));

endmodule
