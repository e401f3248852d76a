module rfdr_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 4,
    parameter bit WriteAhead = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   valid_i,
    output logic                   ready_o,
    input  data_t                  data_i,
    output logic                   valid_o,
    input  logic                   ready_i,
    output data_t                  data_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  data_t                  storage_q   [Depth];
  logic  [  PtrWidth-1:0] write_ptr_q;
  logic  [  PtrWidth-1:0] read_ptr_q;
  logic  [CountWidth-1:0] count_q;
  logic  [CountWidth-1:0] count_d;
  logic                   ready_q;
  logic                   valid_q;
  logic                   push;
  logic                   pop;

  assign push = valid_i && ready_q;
  assign pop  = valid_q && ready_i;

  // a push in the flush cycle is dropped with the rest of the contents
  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // control, with ready_o registered, so a Depth of one passes a word every other cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      ready_q     <= 1'b0;
      valid_q     <= 1'b0;
    end else begin
      if (flush_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
        end
      end
      count_q <= count_d;
      ready_q <= (count_d != FullCount);
      valid_q <= (count_d != '0);
    end
  end

  // storage
  // With WriteAhead the free slot takes data_i in every cycle with room, so valid_i, which may
  // come late, gates only the pointers and the count.
  always_ff @(posedge clk_i) begin
    if (WriteAhead ? ready_q : push) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

  assign ready_o = ready_q;
  assign valid_o = valid_q;
  assign data_o  = storage_q[read_ptr_q];
  assign count_o = count_q;

  // assertions, left out of proofs of the units that use this one
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Depth == 0) begin : gen_depth_check
    $error("rfdr_fifo needs a Depth of at least one");
  end

  assert property (ready_o |-> count_q != FullCount);
  assert property (valid_o == (count_q != '0));

  // range checks exist only where the register can hold an illegal value
  if (Depth + 1 != 2 ** CountWidth) begin : gen_count_range
    assert property (count_q <= FullCount);
  end
  if (Depth != 2 ** PtrWidth) begin : gen_ptr_range
    assert property (write_ptr_q <= LastPtr);
    assert property (read_ptr_q <= LastPtr);
  end

  assert property (valid_o && !ready_i && !flush_i |=> valid_o && $stable(data_o));
  assert property (valid_i && !ready_o && !flush_i |=> valid_i && $stable(data_i));
`endif

endmodule
