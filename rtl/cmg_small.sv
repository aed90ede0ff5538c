module cmg_small (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  tile_rst_ni[cmg_pkg::CmgCfgSmall.num_tiles],
    input  cmg_pkg::cmg_axi_req_t axi_req_i  [cmg_pkg::CmgCfgSmall.num_tiles],
    output cmg_pkg::cmg_axi_rsp_t axi_rsp_o  [cmg_pkg::CmgCfgSmall.num_tiles],
    output logic                  wait_req_o [cmg_pkg::CmgCfgSmall.num_tiles],
    input  logic                  wait_ack_i [cmg_pkg::CmgCfgSmall.num_tiles],
    output logic                  wake_o     [cmg_pkg::CmgCfgSmall.num_tiles],
    output logic                  irq_o      [cmg_pkg::CmgCfgSmall.num_tiles],
    input  cmg_pkg::cmg_apb_req_t apb_req_i,
    output cmg_pkg::cmg_apb_rsp_t apb_rsp_o
);

  cmg_top #(
      .Cfg(cmg_pkg::CmgCfgSmall),
      .axi_req_t(cmg_pkg::cmg_axi_req_t),
      .axi_rsp_t(cmg_pkg::cmg_axi_rsp_t),
      .apb_req_t(cmg_pkg::cmg_apb_req_t),
      .apb_rsp_t(cmg_pkg::cmg_apb_rsp_t)
  ) u_top (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tile_rst_ni(tile_rst_ni),
      .axi_req_i(axi_req_i),
      .axi_rsp_o(axi_rsp_o),
      .wait_req_o(wait_req_o),
      .wait_ack_i(wait_ack_i),
      .wake_o(wake_o),
      .irq_o(irq_o),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o)
  );

endmodule
