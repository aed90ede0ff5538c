module cmg_cover_axi
  import cmg_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input cmg_axi_req_t axi_req_i,
    input cmg_axi_rsp_t axi_rsp_o
);

  logic aw_fire;
  logic ar_fire;
  logic w_fire;

  assign aw_fire = axi_req_i.aw_valid && axi_rsp_o.aw_ready;
  assign ar_fire = axi_req_i.ar_valid && axi_rsp_o.ar_ready;
  assign w_fire  = axi_req_i.w_valid && axi_rsp_o.w_ready;

  // burst type against narrow beats, per direction, sampled by each instance (see
  // cmg_cover_window)
  covergroup cg_axi_write with function sample (logic [1:0] burst, logic narrow);
    cp_burst: coverpoint burst {
      bins fixed = {AxiBurstFixed}; bins incr = {AxiBurstIncr}; bins wrap = {AxiBurstWrap};
    }
    cp_narrow: coverpoint narrow;
    x_burst_narrow: cross cp_burst, cp_narrow;
  endgroup

  covergroup cg_axi_read with function sample (logic [1:0] burst, logic narrow);
    cp_burst: coverpoint burst {
      bins fixed = {AxiBurstFixed}; bins incr = {AxiBurstIncr}; bins wrap = {AxiBurstWrap};
    }
    cp_narrow: coverpoint narrow;
    x_burst_narrow: cross cp_burst, cp_narrow;
  endgroup

  cg_axi_write u_write = new;
  cg_axi_read  u_read = new;

  always @(posedge clk_i) begin
    if (rst_ni && aw_fire) u_write.sample(axi_req_i.aw.burst, axi_req_i.aw.size != 3'd3);
    if (rst_ni && ar_fire) u_read.sample(axi_req_i.ar.burst, axi_req_i.ar.size != 3'd3);
  end

  cov_axi_partial_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  w_fire && axi_req_i.w.strb != '0 && axi_req_i.w.strb != '1);
  cov_axi_exclusive_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && axi_req_i.aw.lock);
  cov_axi_exclusive_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ar_fire && axi_req_i.ar.lock);

endmodule
