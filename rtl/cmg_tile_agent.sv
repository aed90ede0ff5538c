module cmg_tile_agent
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type axi_req_t = cmg_axi_req_t,
    parameter type axi_rsp_t = cmg_axi_rsp_t,
    parameter type req_flit_t = cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_rsp_flit_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       tile_clear_i,
    input  logic         [TileIdW-1:0] tile_id_i,
    input  cmg_csr_cfg_t               csr_cfg_i,
    input  logic                       doorbell_i,
    input  logic                       err_irq_i,
    input  axi_req_t                   axi_req_i,
    output axi_rsp_t                   axi_rsp_o,
    output logic                       wait_req_o,
    input  logic                       wait_ack_i,
    output logic                       wake_o,
    output logic                       irq_o,

    // network interface
    output logic      req_valid_o,
    input  logic      req_ready_i,
    output req_flit_t req_o,
    output logic      rsp_out_valid_o,
    input  logic      rsp_out_ready_i,
    output rsp_flit_t rsp_out_o,
    input  logic      fwd_valid_i,
    output logic      fwd_ready_o,
    input  fwd_flit_t fwd_i,
    input  logic      rsp_in_valid_i,
    output logic      rsp_in_ready_o,
    input  rsp_flit_t rsp_in_i,

    // lease records to the error log
    output logic         err_valid_o,
    input  logic         err_ready_i,
    output cmg_err_rec_t err_o
);

  logic           reg_wr_valid;
  logic           reg_wr_ready;
  cmg_reg_wr_t    reg_wr;
  logic           reg_wr_done;
  logic           reg_wr_err;
  logic           reg_rd_valid;
  logic           reg_rd_ready;
  cmg_reg_rd_t    reg_rd;
  logic           reg_rd_rsp_valid;
  logic           reg_rd_rsp_ready;
  cmg_reg_rdata_t reg_rd_rsp;

  logic           enable;
  logic           freeze;
  logic           bus_idle;
  logic           bus_valid;
  logic           r_done;
  logic           wait_held;

  cmg_axi_sub #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi_sub (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (tile_clear_i),
      .enable_i          (enable),
      .freeze_i          (freeze),
      .axi_req_i         (axi_req_i),
      .axi_rsp_o         (axi_rsp_o),
      .reg_wr_valid_o    (reg_wr_valid),
      .reg_wr_ready_i    (reg_wr_ready),
      .reg_wr_o          (reg_wr),
      .reg_wr_done_i     (reg_wr_done),
      .reg_wr_err_i      (reg_wr_err),
      .reg_rd_valid_o    (reg_rd_valid),
      .reg_rd_ready_i    (reg_rd_ready),
      .reg_rd_o          (reg_rd),
      .reg_rd_rsp_valid_i(reg_rd_rsp_valid),
      .reg_rd_rsp_ready_o(reg_rd_rsp_ready),
      .reg_rd_rsp_i      (reg_rd_rsp),
      .bus_idle_o        (bus_idle),
      .bus_valid_o       (bus_valid),
      .r_done_o          (r_done)
  );

  cmg_gate_ctl u_gate_ctl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (tile_clear_i),
      .wait_held_i(wait_held),
      .irq_i      (irq_o),
      .bus_idle_i (bus_idle),
      .bus_valid_i(bus_valid),
      .r_done_i   (r_done),
      .wait_ack_i (wait_ack_i),
      .wait_req_o (wait_req_o),
      .wake_o     (wake_o),
      .freeze_o   (freeze)
  );

  cmg_agent_core #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .fwd_flit_t(fwd_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_core (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (tile_clear_i),
      .tile_id_i         (tile_id_i),
      .csr_cfg_i         (csr_cfg_i),
      .doorbell_i        (doorbell_i),
      .err_irq_i         (err_irq_i),
      .reg_wr_valid_i    (reg_wr_valid),
      .reg_wr_ready_o    (reg_wr_ready),
      .reg_wr_i          (reg_wr),
      .reg_wr_done_o     (reg_wr_done),
      .reg_wr_err_o      (reg_wr_err),
      .reg_rd_valid_i    (reg_rd_valid),
      .reg_rd_ready_o    (reg_rd_ready),
      .reg_rd_i          (reg_rd),
      .reg_rd_rsp_valid_o(reg_rd_rsp_valid),
      .reg_rd_rsp_ready_i(reg_rd_rsp_ready),
      .reg_rd_rsp_o      (reg_rd_rsp),
      .wait_held_o       (wait_held),
      .irq_o             (irq_o),
      .enable_o          (enable),
      .req_valid_o       (req_valid_o),
      .req_ready_i       (req_ready_i),
      .req_o             (req_o),
      .rsp_out_valid_o   (rsp_out_valid_o),
      .rsp_out_ready_i   (rsp_out_ready_i),
      .rsp_out_o         (rsp_out_o),
      .fwd_valid_i       (fwd_valid_i),
      .fwd_ready_o       (fwd_ready_o),
      .fwd_i             (fwd_i),
      .rsp_in_valid_i    (rsp_in_valid_i),
      .rsp_in_ready_o    (rsp_in_ready_o),
      .rsp_in_i          (rsp_in_i),
      .err_valid_o       (err_valid_o),
      .err_ready_i       (err_ready_i),
      .err_o             (err_o)
  );

endmodule
