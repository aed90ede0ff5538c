module cmg_cover_waiter (
    input logic clk_i,
    input logic rst_ni,
    input logic full_push
);

  cov_waiter_table_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_push);

endmodule
