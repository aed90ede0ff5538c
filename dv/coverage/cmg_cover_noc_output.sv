module cmg_cover_noc_output #(
    parameter int unsigned CreditW = 2
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [        4:0] req_i,
    input logic [CreditW-1:0] credit_req,
    input logic [CreditW-1:0] credit_fwd,
    input logic [CreditW-1:0] credit_rsp
);

  cov_noc_credit_zero_req :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_req == '0);
  cov_noc_credit_zero_fwd :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_fwd == '0);
  cov_noc_credit_zero_rsp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_rsp == '0);
  cov_noc_five_inputs_contend :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &req_i);

endmodule
