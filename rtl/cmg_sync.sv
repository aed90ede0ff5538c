module cmg_sync #(
    parameter int unsigned Stages = 2,
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q <= {stage_q[Stages-2:0], d_i};
    end
  end

  assign q_o = stage_q[Stages-1];

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2)
    else $fatal(1, "cmg_sync needs at least two stages");
  end
`endif

endmodule
