module rfdr_crc32
  import rfdr_crc_pkg::*;
#(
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

  localparam int unsigned DataBits = 8 * Bytes;

  // The update is linear, so each result bit is the parity of a constant selection of state and
  // data bits, which gives one balanced xor tree per bit. A data bit of byte b over count bytes
  // acts as that bit alone followed by count - 1 - b zero bytes. The selections are built from
  // zero-byte chains a word or one count at a time, because a function that fills the whole
  // table bit by bit takes minutes to elaborate at 32 bytes.
  typedef logic [7:0][Bytes-1:0][31:0] data_chain_t;

  function automatic data_chain_t make_data_chain();
    data_chain_t chain;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      logic [31:0] column;
      column = 32'd1 << bit_index;
      for (int unsigned step = 0; step < Bytes; step++) begin
        column = zero_byte(column);
        chain[bit_index][step] = column;
      end
    end
    return chain;
  endfunction

  localparam data_chain_t DataChain = make_data_chain();

  // the row over count bytes is the full-width row without its first Bytes - count bytes
  function automatic logic [31:0][DataBits-1:0] make_data_rows();
    logic [31:0][DataBits-1:0] rows;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      for (int unsigned trailing = 0; trailing < Bytes; trailing++) begin
        logic [31:0] column;
        column = DataChain[bit_index][trailing];
        for (int unsigned j = 0; j < 32; j++) rows[j][8*(Bytes-1-trailing)+bit_index] = column[j];
      end
    end
    return rows;
  endfunction

  function automatic logic [Bytes:1][31:0] make_restart();
    logic [Bytes:1][31:0] constants;
    logic [31:0] value;
    value = '1;
    for (int unsigned count = 1; count <= Bytes; count++) begin
      value = zero_byte(value);
      constants[count] = value;
    end
    return constants;
  endfunction

  localparam logic [Bytes:1][31:0] Restart = make_restart();
  localparam logic [31:0][DataBits-1:0] DataRows = make_data_rows();

  logic [31:0] state_q;
  logic [31:0] state_d;
  logic [Bytes:1][31:0] data_part;
  logic [Bytes:1][31:0] state_part;
  logic [31:0] data_term;
  logic [31:0] state_term;
  logic [31:0] restart_term;

  for (genvar count = 1; count <= Bytes; count++) begin : g_count
    localparam rows_t StateRows = zero_rows(count, 1'b0);

    for (genvar result_bit = 0; result_bit < 32; result_bit++) begin : g_bit
      localparam logic [DataBits-1:0] CountRow = DataRows[result_bit] >> (8 * (Bytes - count));

      assign data_part[count][result_bit]  = ^(data_i & CountRow);
      assign state_part[count][result_bit] = ^(state_q & StateRows[result_bit]);
    end
  end

  // The count picks each term before init_i and valid_i pick the result, so those two drive
  // only the last 64 muxes and may arrive late in the cycle.
  always_comb begin
    data_term    = '0;
    state_term   = state_q;
    restart_term = '1;
    for (int unsigned count = 1; count <= Bytes; count++) begin
      if (nbytes_i == CountWidth'(count)) begin
        data_term    = data_part[count];
        state_term   = state_part[count];
        restart_term = Restart[count];
      end
    end
  end

  always_comb begin
    state_d = init_i ? '1 : state_q;
    if (valid_i) begin
      state_d = (init_i ? restart_term : state_term) ^ data_term;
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
