module rfdr_reset_sync #(
    parameter int unsigned Stages = 2,
    parameter int unsigned Copies = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [Copies-1:0] rst_no
);

  logic [Stages-2:0] sync_q;
  logic [Copies-1:0] release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= (Stages - 1)'({sync_q, 1'b1});
    end
  end

  // The last stage is one flop per copy, each placed beside the unit it releases, so that no
  // single reset tree spans the block. keep stops synthesis from merging the copies again. The
  // copies sample a settled stage, never the first, or they could resolve it apart.
  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_q[copy] <= 1'b0;
      end else begin
        release_q[copy] <= sync_q[Stages-2];
      end
    end
  end

  assign rst_no = release_q;

  // assertions
  if (Stages < 2 || Stages > 3) begin : gen_stages_check
    $error("rfdr_reset_sync takes two or three stages");
  end
  if (Copies < 1) begin : gen_copies_check
    $error("rfdr_reset_sync needs one copy or more");
  end
  if (Copies > 1 && Stages < 3) begin : gen_copies_stages_check
    $error("rfdr_reset_sync needs three stages for more than one copy");
  end

`ifndef SYNTHESIS
  // Rising edges since rst_ni last rose, reset with the chain. A pulse of rst_ni between two edges
  // resets the chain without an edge ever sampling it low, so the release is checked against this
  // count rather than against sampled values of rst_ni.
  logic [1:0] edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (edges_q < 2'(Stages)) begin
      edges_q <= edges_q + 2'd1;
    end
  end

  assert property (@(posedge clk_i) edges_q < 2'(Stages) |-> rst_no == '0);
  assert property (@(posedge clk_i) edges_q == 2'(Stages) |-> rst_no == '1);
  assert property (@(posedge clk_i) rst_no == '0 || rst_no == '1);
`endif

endmodule
