module cmg_cover_range (
    input logic clk_i,
    input logic rst_ni,
    input logic nested,
    input logic block_set,
    input logic block_cleared,
    input logic full_on_arrival,
    input logic full_in_pass,
    input logic grant_in_pass,
    input logic purge_held
);

  cov_range_nesting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nested);
  cov_range_block_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) block_set);
  cov_range_block_cleared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) block_cleared);
  cov_range_full_on_arrival :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_on_arrival);
  cov_range_full_in_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_in_pass);
  cov_range_grant_in_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_in_pass);

  // a tile reset releases its held groups here, because the reset clears its windows first
  cov_range_purge_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) purge_held);

endmodule
