module rfdr_staging
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             framer_valid_i,
    output logic             framer_ready_o,
    input  stg_req_t         framer_i,
    input  logic             writer_valid_i,
    output logic             writer_ready_o,
    input  stg_req_t         writer_i,
    output logic             writer_rvalid_o,
    output logic     [255:0] writer_rdata_o,
    input  logic             scan_valid_i,
    output logic             scan_ready_o,
    input  stg_req_t         scan_i,
    output logic             scan_rvalid_o,
    output logic     [255:0] scan_rdata_o
);

  localparam int unsigned Clients = 3;
  localparam int unsigned ClientFramer = 0;
  localparam int unsigned ClientWriter = 1;
  localparam int unsigned ClientScan = 2;
  localparam int unsigned MacroLines = 1024;
  localparam int unsigned MacroAddrWidth = $clog2(MacroLines);
  localparam int unsigned MacroBits = 64;
  localparam int unsigned Columns = LineBytes * 8 / MacroBits;
  localparam int unsigned Rows = Cfg.StagingLines / MacroLines;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned LineWidth = $clog2(Cfg.StagingLines);
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned ReadStages = StagingReadLatency - 1;

  typedef logic [Clients-1:0] client_mask_t;
  typedef logic [$clog2(Clients)-1:0] client_t;

  typedef struct packed {
    logic                valid;
    client_t             client;
    logic [RowWidth-1:0] row;
  } read_tag_t;

  stg_req_t     [       Clients-1:0]               request;
  client_mask_t                                    valid;
  client_mask_t                                    grant_q;
  client_mask_t                                    grant_d;
  client_mask_t                                    select_q;
  client_mask_t                                    pending;
  client_mask_t                                    transfer;
  client_t                                         last_q;
  client_t                                         last_d;
  client_t                                         winner;

  // registered request driving the macros
  logic         [          Rows-1:0]               row_req_q;
  logic                                            req_we_q;
  logic         [MacroAddrWidth-1:0]               req_addr_q;
  logic         [      LineBits-1:0]               req_wdata_q;
  logic         [     LineBytes-1:0]               req_wmask_q;
  logic         [      LineBits-1:0]               req_bitmask;
  read_tag_t                                       req_tag_q;
  read_tag_t    [    ReadStages-1:0]               read_tag_q;
  read_tag_t                                       read_tag;
  logic         [          Rows-1:0][LineBits-1:0] row_rdata;
  logic         [      LineBits-1:0]               rdata;

  assign request[ClientFramer] = framer_i;
  assign request[ClientWriter] = writer_i;
  assign request[ClientScan]   = scan_i;
  assign valid                 = {scan_valid_i, writer_valid_i, framer_valid_i};

  // arbitration
  // The grant is a registered token, so no ready depends on the valid of its own channel. A
  // waiting client always keeps its valid, so the token can go to it one cycle ahead.
  assign transfer              = valid & grant_q;
  assign pending               = valid & ~grant_q;

  always_comb begin
    logic found;
    winner = last_q;
    found  = 1'b0;
    for (int unsigned client = 0; client < Clients; client++) begin
      if (!found && pending[client] && client_t'(client) > last_q) begin
        winner = client_t'(client);
        found  = 1'b1;
      end
    end
    for (int unsigned client = 0; client < Clients; client++) begin
      if (!found && pending[client]) begin
        winner = client_t'(client);
        found  = 1'b1;
      end
    end
  end

  always_comb begin
    grant_d = grant_q;
    last_d  = last_q;
    if (pending != '0) begin
      grant_d = client_mask_t'(1) << winner;
      last_d  = winner;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      last_q  <= client_t'(Clients - 1);
    end else begin
      grant_q <= grant_d;
      last_q  <= last_d;
    end
  end

  assign framer_ready_o = grant_q[ClientFramer];
  assign writer_ready_o = grant_q[ClientWriter];
  assign scan_ready_o   = grant_q[ClientScan];

  // granted request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_req_q <= '0;
      req_tag_q <= '0;
    end else begin
      row_req_q <= '0;
      req_tag_q <= '0;
      for (int unsigned client = 0; client < Clients; client++) begin
        if (transfer[client]) begin
          row_req_q[RowWidth'(request[client].line[LineWidth-1:MacroAddrWidth])] <= 1'b1;
          req_tag_q.valid <= !request[client].we;
          req_tag_q.client <= client_t'(client);
          req_tag_q.row <= RowWidth'(request[client].line[LineWidth-1:MacroAddrWidth]);
        end
      end
    end
  end

  // The wide fields follow a copy of the grant alone, valid or not, so no client's valid fans out
  // to them and the grant that drives the readies keeps a small load. They only reach the macros
  // with a row request, which does wait for the valid. The copy is a plain data flop, because a
  // reset copy of the grant would be merged with it.
  always_ff @(posedge clk_i) begin
    select_q <= grant_d;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned client = 0; client < Clients; client++) begin
      if (select_q[client]) begin
        req_we_q    <= request[client].we;
        req_addr_q  <= request[client].line[MacroAddrWidth-1:0];
        req_wdata_q <= request[client].wdata;
        req_wmask_q <= request[client].wmask;
      end
    end
  end

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      req_bitmask[8*byte_index+:8] = {8{req_wmask_q[byte_index]}};
    end
  end

  // macros, four side by side per row
  for (genvar row = 0; row < Rows; row++) begin : g_row
    for (genvar column = 0; column < Columns; column++) begin : g_column
      rfdr_ram_1p u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (row_req_q[row]),
          .we_i   (req_we_q),
          .addr_i (req_addr_q),
          .wdata_i(req_wdata_q[MacroBits*column+:MacroBits]),
          .wmask_i(req_bitmask[MacroBits*column+:MacroBits]),
          .rdata_o(row_rdata[row][MacroBits*column+:MacroBits])
      );
    end
  end

  // read return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q[0] <= req_tag_q;
      for (int unsigned stage = 1; stage < ReadStages; stage++) begin
        read_tag_q[stage] <= read_tag_q[stage-1];
      end
    end
  end

  assign read_tag = read_tag_q[ReadStages-1];
  assign rdata    = row_rdata[read_tag.row];

  assign writer_rvalid_o = read_tag.valid && read_tag.client == client_t'(ClientWriter);
  assign writer_rdata_o  = rdata;
  assign scan_rvalid_o   = read_tag.valid && read_tag.client == client_t'(ClientScan);
  assign scan_rdata_o    = rdata;

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Cfg.StagingLines % MacroLines != 0 || Rows > 2 || Rows == 0) begin : gen_lines_check
    $error("rfdr_staging takes one or two rows of 1024-line macros");
  end
  if (StagingReadLatency != 3) begin : gen_latency_check
    $error("rfdr_staging returns read data three cycles after the grant");
  end

  assert property ($onehot0(grant_q));
  assert property ((transfer != '0) |-> select_q == grant_q);
  assert property ($onehot0(transfer));
  assert property (!$isunknown(valid));
  assert property (framer_valid_i |-> framer_i.we);

  for (genvar client = 0; client < Clients; client++) begin : g_client_check
    assert property (valid[client] |-> !$isunknown(request[client].we));
    assert property (valid[client] |-> request[client].line < 16'(Cfg.StagingLines));
    assert property (valid[client] && !grant_q[client] |=> valid[client]);
    assert property (valid[client] && !grant_q[client] |=> $stable(request[client]));
    assert property (transfer[client] && !request[client].we |-> ##StagingReadLatency
                     read_tag.valid && read_tag.client == client_t'(client));
    assert property (read_tag.valid && read_tag.client == client_t'(client) |-> $past(
        transfer[client] && !request[client].we, StagingReadLatency
    ));
  end

  assert property (!(writer_rvalid_o && scan_rvalid_o));

endmodule
