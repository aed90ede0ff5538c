module cmg_cover_csr (
    input logic clk_i,
    input logic rst_ni,
    input logic acq_full,
    input logic acq_contended_full,
    input logic range_blocked_full,
    input logic amo_full,
    input logic wait_full,
    input logic barrier_full,
    input logic acq_shared_full,
    input logic drain_grant_full,
    input logic chi_op_full,
    input logic chi_err_full,
    input logic wait_sum_full,
    input logic wait_max_full
);

  cov_csr_acq_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acq_full);
  cov_csr_acq_contended_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acq_contended_full);
  cov_csr_range_blocked_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) range_blocked_full);
  cov_csr_amo_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) amo_full);
  cov_csr_wait_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_full);
  cov_csr_barrier_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) barrier_full);
  cov_csr_acq_shared_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acq_shared_full);
  cov_csr_drain_grant_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_grant_full);
  cov_csr_chi_op_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chi_op_full);
  cov_csr_chi_err_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chi_err_full);
  cov_csr_wait_sum_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_sum_full);
  cov_csr_wait_max_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_max_full);

endmodule
