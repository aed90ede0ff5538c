module cmg_cover_log (
    input logic clk_i,
    input logic rst_ni,
    input logic full,
    input logic drop,
    input logic slice_drop
);

  cov_log_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full);
  cov_log_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop);
  cov_log_slice_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slice_drop);

endmodule
