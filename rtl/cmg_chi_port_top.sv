module cmg_chi_port_top
  import cmg_chi_pkg::*;
#(
    parameter cmg_pkg::cmg_cfg_t Cfg        = cmg_pkg::CmgCfgSmall,
    parameter type               req_flit_t = cmg_chi_req_flit_t,
    parameter type               rsp_flit_t = cmg_chi_rsp_flit_t,
    parameter type               dat_flit_t = cmg_chi_dat_flit_t,
    parameter type               amo_in_t   = cmg_amo_in_t,
    parameter type               ans_t      = cmg_chi_ans_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          chi_rst_ni,
    input  logic                          chi_run_i,
    input  logic         [ChiNodeIdW-1:0] chi_node_id_i,
    input  logic         [ ChiSliceW-1:0] slice_i,
    // CHI pins
    input  logic                          chi_rxreq_flitpend_i,
    input  logic                          chi_rxreq_flitv_i,
    input  req_flit_t                     chi_rxreq_flit_i,
    output logic                          chi_rxreq_lcrdv_o,
    input  logic                          chi_rxdat_flitpend_i,
    input  logic                          chi_rxdat_flitv_i,
    input  dat_flit_t                     chi_rxdat_flit_i,
    output logic                          chi_rxdat_lcrdv_o,
    output logic                          chi_txrsp_flitpend_o,
    output logic                          chi_txrsp_flitv_o,
    output rsp_flit_t                     chi_txrsp_flit_o,
    input  logic                          chi_txrsp_lcrdv_i,
    output logic                          chi_txdat_flitpend_o,
    output logic                          chi_txdat_flitv_o,
    output dat_flit_t                     chi_txdat_flit_o,
    input  logic                          chi_txdat_lcrdv_i,
    input  logic                          chi_rxlinkactivereq_i,
    output logic                          chi_rxlinkactiveack_o,
    output logic                          chi_txlinkactivereq_o,
    input  logic                          chi_txlinkactiveack_i,
    input  logic                          chi_rxsactive_i,
    output logic                          chi_txsactive_o,
    // AMO unit
    output logic                          amo_valid_o,
    input  logic                          amo_ready_i,
    output amo_in_t                       amo_o,
    input  logic                          chi_ans_valid_i,
    input  ans_t                          chi_ans_i,
    input  logic                          chi_amo_idle_i,
    input  logic                          init_done_i,
    // error funnel and counters
    output logic                          log_valid_o,
    output cmg_chi_log_t                  log_o,
    output logic                          chi_err_o
);

  // assertions below disable on the joint reset, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  logic         joint_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic         clear;
  logic         rxreq_lcrdv;
  logic         rxdat_lcrdv;
  logic         txrsp_flitpend;
  logic         txrsp_flitv;
  logic         txdat_flitpend;
  logic         txdat_flitv;
  logic         rx_link_active_ack;
  logic         tx_link_active_req;
  logic         tx_sactive;
  logic         req_valid;
  req_flit_t    req;
  logic         req_credit;
  logic         req_hold;
  logic         rx_dat_valid;
  dat_flit_t    rx_dat;
  logic         rsp_valid;
  logic         rsp_ready;
  rsp_flit_t    rsp;
  logic         tx_dat_valid;
  logic         tx_dat_ready;
  dat_flit_t    tx_dat;
  logic         owed;
  logic         sactive;
  logic         log_valid;
  cmg_chi_log_t log;

  // The port's state is reset asynchronously only while both domains are in reset, and is
  // otherwise cleared at a clock edge, so that the AMO side never sees it change between edges.
  assign joint_rst_n = rst_ni || chi_rst_ni;
  assign clear = !chi_run_i;

  cmg_chi_link #(
      .Entries   (Cfg.chi_entries),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t)
  ) u_link (
      .clk_i               (clk_i),
      .rst_ni              (joint_rst_n),
      .clear_i             (clear),
      .chi_rst_ni          (chi_rst_ni),
      .rxreq_flitpend_i    (chi_rxreq_flitpend_i),
      .rxreq_flitv_i       (chi_rxreq_flitv_i),
      .rxreq_flit_i        (chi_rxreq_flit_i),
      .rxreq_lcrdv_o       (rxreq_lcrdv),
      .rxdat_flitpend_i    (chi_rxdat_flitpend_i),
      .rxdat_flitv_i       (chi_rxdat_flitv_i),
      .rxdat_flit_i        (chi_rxdat_flit_i),
      .rxdat_lcrdv_o       (rxdat_lcrdv),
      .txrsp_flitpend_o    (txrsp_flitpend),
      .txrsp_flitv_o       (txrsp_flitv),
      .txrsp_flit_o        (chi_txrsp_flit_o),
      .txrsp_lcrdv_i       (chi_txrsp_lcrdv_i),
      .txdat_flitpend_o    (txdat_flitpend),
      .txdat_flitv_o       (txdat_flitv),
      .txdat_flit_o        (chi_txdat_flit_o),
      .txdat_lcrdv_i       (chi_txdat_lcrdv_i),
      .rx_link_active_req_i(chi_rxlinkactivereq_i),
      .rx_link_active_ack_o(rx_link_active_ack),
      .tx_link_active_req_o(tx_link_active_req),
      .tx_link_active_ack_i(chi_txlinkactiveack_i),
      .rx_sactive_i        (chi_rxsactive_i),
      .tx_sactive_o        (tx_sactive),
      .req_valid_o         (req_valid),
      .req_ready_i         (1'b1),
      .req_o               (req),
      .req_credit_i        (req_credit),
      .req_hold_i          (req_hold),
      .rx_dat_valid_o      (rx_dat_valid),
      .rx_dat_ready_i      (1'b1),
      .rx_dat_o            (rx_dat),
      .rsp_valid_i         (rsp_valid),
      .rsp_ready_o         (rsp_ready),
      .rsp_i               (rsp),
      .tx_dat_valid_i      (tx_dat_valid),
      .tx_dat_ready_o      (tx_dat_ready),
      .tx_dat_i            (tx_dat),
      .owed_i              (owed),
      .sactive_i           (sactive),
      // the port does not act on RXSACTIVE
      /* verilator lint_off PINCONNECTEMPTY */
      .rx_sactive_o        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cmg_chi_port #(
      .Entries   (Cfg.chi_entries),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t),
      .amo_in_t  (amo_in_t),
      .ans_t     (ans_t)
  ) u_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .joint_rst_ni  (joint_rst_n),
      .clear_i       (clear),
      .node_id_i     (chi_node_id_i),
      .slice_i       (slice_i),
      .req_valid_i   (req_valid),
      .req_i         (req),
      .req_credit_o  (req_credit),
      .req_hold_o    (req_hold),
      .rx_dat_valid_i(rx_dat_valid),
      .rx_dat_i      (rx_dat),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready),
      .rsp_o         (rsp),
      .tx_dat_valid_o(tx_dat_valid),
      .tx_dat_ready_i(tx_dat_ready),
      .tx_dat_o      (tx_dat),
      .owed_o        (owed),
      .sactive_o     (sactive),
      .amo_valid_o   (amo_valid_o),
      .amo_ready_i   (amo_ready_i),
      .amo_o         (amo_o),
      .ans_valid_i   (chi_ans_valid_i),
      .ans_i         (chi_ans_i),
      .amo_idle_i    (chi_amo_idle_i),
      .init_done_i   (init_done_i),
      .log_valid_o   (log_valid),
      .log_o         (log),
      .error_o       (chi_err_o)
  );

  // The error record is registered here, because its valid comes from an AMO answer through
  // the tracker's decide logic and would leave no time for the slice's error funnel.
  always_ff @(posedge clk_i or negedge joint_rst_n) begin
    if (!joint_rst_n) begin
      log_valid_o <= 1'b0;
    end else if (clear) begin
      log_valid_o <= 1'b0;
    end else begin
      log_valid_o <= log_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_valid) begin
      log_o <= log;
    end
  end

  // control pins, low at once with chi_rst_ni
  assign chi_rxreq_lcrdv_o     = rxreq_lcrdv && chi_rst_ni;
  assign chi_rxdat_lcrdv_o     = rxdat_lcrdv && chi_rst_ni;
  assign chi_txrsp_flitpend_o  = txrsp_flitpend && chi_rst_ni;
  assign chi_txrsp_flitv_o     = txrsp_flitv && chi_rst_ni;
  assign chi_txdat_flitpend_o  = txdat_flitpend && chi_rst_ni;
  assign chi_txdat_flitv_o     = txdat_flitv && chi_rst_ni;
  assign chi_rxlinkactiveack_o = rx_link_active_ack && chi_rst_ni;
  assign chi_txlinkactivereq_o = tx_link_active_req && chi_rst_ni;
  assign chi_txsactive_o       = tx_sactive && chi_rst_ni;

  // assertions
`ifndef SYNTHESIS
  logic [ChiEntryCountW:0] credited;

  assign credited = {1'b0, u_link.pool_q} + (ChiEntryCountW + 1)'(u_link.u_rx_req.credit_q);

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || !chi_run_i)
                   credited <= {1'b0, u_port.free_count})
  else
    $error("%0d REQ credits offered or out against %0d free entries", credited, u_port.free_count);

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || !chi_run_i) $past(
      req_hold
  ) |-> !chi_rxreq_lcrdv_o)
  else $error("REQ credit sent while the port holds credits");
`endif

endmodule
