module tb_rfdr_ram;

  typedef logic [63:0] wide_t;
  typedef logic [31:0] narrow_t;

  typedef struct {
    bit    valid;
    wide_t data;
    wide_t known;
  } read_t;

  logic              clk;
  logic              rst_n;
  int unsigned       cycles;
  int unsigned       span;
  int                errors;
  int                resets;

  // single-port wrapper
  logic              req;
  logic              we;
  logic        [9:0] addr;
  wide_t             wdata;
  wide_t             wmask;
  wide_t             rdata;
  wide_t             single_memory  [1024];
  wide_t             single_known   [1024];
  read_t             single_pipe    [   2];
  read_t             single_current;
  int                single_checked;

  // two-port wrapper
  logic              wr_en;
  logic        [7:0] wr_addr;
  narrow_t           wr_data;
  logic              rd_en;
  logic        [7:0] rd_addr;
  narrow_t           rd_data;
  narrow_t           dual_memory    [ 256];
  bit                dual_known     [ 256];
  read_t             dual_pipe      [   2];
  read_t             dual_current;
  int                dual_checked;

  rfdr_ram_1p u_ram_1p (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .rdata_o(rdata)
  );

  rfdr_ram_2p u_ram_2p (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned pick_address(int unsigned words);
    return (span >= words) ? $urandom_range(words - 1, 0) : $urandom_range(span - 1, 0);
  endfunction

  function automatic wide_t pick_mask();
    case ($urandom_range(
        3, 0
    ))
      0: return '1;
      1: return '0;
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // stimulus and model, updated on the edge that the wrappers sample
  always @(posedge clk or negedge rst_n) begin
    logic       next_wr_en;
    logic       next_rd_en;
    logic [7:0] next_wr_addr;
    logic [7:0] next_rd_addr;

    if (!rst_n) begin
      req   <= 1'b0;
      wr_en <= 1'b0;
      rd_en <= 1'b0;
      // the wrappers have no reset on the read path, so the latest read still arrives
      if (single_pipe[0].valid) single_current = single_pipe[0];
      else if (single_pipe[1].valid) single_current = single_pipe[1];
      if (dual_pipe[0].valid) dual_current = dual_pipe[0];
      else if (dual_pipe[1].valid) dual_current = dual_pipe[1];
      single_pipe[0].valid = 1'b0;
      single_pipe[1].valid = 1'b0;
      dual_pipe[0].valid   = 1'b0;
      dual_pipe[1].valid   = 1'b0;
    end else begin
      // read data two cycles after the request, held until the next read returns
      if (single_pipe[1].valid) single_current = single_pipe[1];
      if (single_current.valid) begin
        if (((rdata ^ single_current.data) & single_current.known) != '0) begin
          $display("ERROR: %0t rfdr_ram_1p read %h, expected %h under mask %h", $time, rdata,
                   single_current.data, single_current.known);
          errors++;
        end
        if (single_pipe[1].valid && single_current.known != '0) single_checked++;
      end
      single_pipe[1] = single_pipe[0];
      single_pipe[0].valid = 1'b0;

      if (dual_pipe[1].valid) dual_current = dual_pipe[1];
      if (dual_current.valid) begin
        if (rd_data != dual_current.data[31:0] && dual_current.known != '0) begin
          $display("ERROR: %0t rfdr_ram_2p read %h, expected %h", $time, rd_data,
                   dual_current.data[31:0]);
          errors++;
        end
        if (dual_pipe[1].valid && dual_current.known != '0) dual_checked++;
      end
      dual_pipe[1] = dual_pipe[0];
      dual_pipe[0].valid = 1'b0;

      // requests sampled at this edge
      if (req && !we) begin
        single_pipe[0].valid = 1'b1;
        single_pipe[0].data  = single_memory[addr];
        single_pipe[0].known = single_known[addr];
      end
      if (req && we) begin
        single_memory[addr] = (single_memory[addr] & ~wmask) | (wdata & wmask);
        single_known[addr]  = single_known[addr] | wmask;
      end
      if (rd_en) begin
        dual_pipe[0].valid = 1'b1;
        dual_pipe[0].data  = 64'(dual_memory[rd_addr]);
        dual_pipe[0].known = dual_known[rd_addr] ? '1 : '0;
      end
      if (wr_en) begin
        dual_memory[wr_addr] = wr_data;
        dual_known[wr_addr]  = 1'b1;
      end

      // next requests
      req   <= ($urandom_range(3, 0) != 0);
      we    <= 1'($urandom_range(1, 0));
      addr  <= 10'(pick_address(1024));
      wdata <= {$urandom, $urandom};
      wmask <= pick_mask();

      // the two-port macro has no collision logic, so a read never meets a write to its word
      next_wr_en   = 1'($urandom_range(1, 0));
      next_wr_addr = 8'(pick_address(256));
      next_rd_en   = 1'($urandom_range(1, 0));
      next_rd_addr = 8'(pick_address(256));
      if (next_wr_en && next_rd_addr == next_wr_addr) next_rd_en = 1'b0;
      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= $urandom;
      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("span=%d", span)) span = 16;
    errors = 0;
    resets = 0;
    single_checked = 0;
    dual_checked = 0;
    single_current.valid = 1'b0;
    foreach (single_known[i]) single_known[i] = '0;
    foreach (dual_known[i]) dual_known[i] = 1'b0;
    dual_current.valid = 1'b0;

    // an edge on the reset, because flops start from random values
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // resets in mid-traffic, which keep the memory contents
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if ($urandom_range(2999, 0) == 0) begin
        #($urandom_range(4, 1));
        rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end else begin
        @(negedge clk);
      end
    end

    $display("rfdr_ram_1p: %0d reads checked, rfdr_ram_2p: %0d reads checked, %0d resets",
             single_checked, dual_checked, resets);
    if (single_checked < int'(cycles / 10) || dual_checked < int'(cycles / 10)) begin
      $display("ERROR: too few reads of written words to judge");
      errors++;
    end
    tb_unit_pkg::finish_test(errors);
  end

endmodule
