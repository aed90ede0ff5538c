module cmg_cover_barrier (
    input logic clk_i,
    input logic rst_ni,
    input logic one_member
);

  cov_barrier_one_member :
  cover property (@(posedge clk_i) disable iff (!rst_ni) one_member);

endmodule
