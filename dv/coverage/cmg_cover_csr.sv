module cmg_cover_csr #(
    parameter int unsigned Slices = 2,
    parameter int unsigned Counts = 6
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] count_q      [Slices][Counts],
    input logic        wait_sum_full,
    input logic        wait_max_full
);

  function automatic logic saturated(logic [31:0] counts[Slices][Counts], int unsigned kind);
    for (int unsigned s = 0; s < Slices; s++) begin
      if (counts[s][kind] == '1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // per counter of cmg_csr, in its count order
  cov_csr_acq_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated(count_q, 0));
  cov_csr_acq_contended_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated(count_q, 1));
  cov_csr_range_blocked_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated(count_q, 2));
  cov_csr_amo_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated(count_q, 3));
  cov_csr_wait_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated(count_q, 4));
  cov_csr_barrier_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated(count_q, 5));

  // slice 0 stands for every slice
  cov_csr_wait_sum_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_sum_full);
  cov_csr_wait_max_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_max_full);

endmodule
