module rfdr_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // assertions
  if (Stages < 2 || Stages > 3) begin : gen_stages_check
    $error("rfdr_reset_sync takes two or three stages");
  end

  assert property (@(posedge clk_i) rst_ni [* Stages + 1] |-> rst_no);
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, Stages));

endmodule
