module cmg_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic synced;

  // a constant one shifted in behind the asynchronous clear
  cmg_sync #(
      .Stages(Stages),
      .ResetValue(1'b0)
  ) u_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(1'b1),
      .q_o(synced)
  );

  // The output is also gated by rst_ni itself, so reset is asserted as a level
  // even where the clear edge is never seen (a reset held low from time zero in
  // simulation). Deassertion stays synchronous.
  assign rst_no = synced && rst_ni;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("reset output high while rst_ni is low");
`endif

endmodule
