module cmg_cover_qlock_home (
    input logic clk_i,
    input logic rst_ni,
    input logic decide,
    input logic bypass_first,
    input logic bypass_second,
    input logic acq_hit_free_tail,
    input logic acq_hit_tail,
    input logic acq_alloc_free,
    input logic acq_alloc_evict,
    input logic acq_nack,
    input logic rel_from_tail,
    input logic rel_dropped,
    input logic rel_poison,
    input logic poisoned_grant
);

  // rows of the home action table
  cov_home_acq_hit_no_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_hit_free_tail);
  cov_home_acq_hit_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_hit_tail);
  cov_home_acq_alloc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_alloc_free);
  cov_home_acq_evict_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_alloc_evict);
  cov_home_acq_nack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_nack);
  cov_home_rel_from_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rel_from_tail && !rel_poison);
  cov_home_rel_poison :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rel_from_tail && rel_poison);
  cov_home_rel_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rel_dropped);
  cov_home_poisoned_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && poisoned_grant);

  // same-set bypass from each write in flight
  cov_home_bypass_first_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && bypass_first);
  cov_home_bypass_second_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && bypass_second && !bypass_first);

endmodule
