module cmg_chi_link
  import cmg_chi_pkg::*;
#(
    parameter int unsigned Entries = ChiTrackerEntries,
    parameter type req_flit_t = cmg_chi_req_flit_t,
    parameter type rsp_flit_t = cmg_chi_rsp_flit_t,
    parameter type dat_flit_t = cmg_chi_dat_flit_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clear_i,
    input  logic      chi_rst_ni,
    // inbound request channel
    input  logic      rxreq_flitpend_i,
    input  logic      rxreq_flitv_i,
    input  req_flit_t rxreq_flit_i,
    output logic      rxreq_lcrdv_o,
    // inbound data channel
    input  logic      rxdat_flitpend_i,
    input  logic      rxdat_flitv_i,
    input  dat_flit_t rxdat_flit_i,
    output logic      rxdat_lcrdv_o,
    // outbound response channel
    output logic      txrsp_flitpend_o,
    output logic      txrsp_flitv_o,
    output rsp_flit_t txrsp_flit_o,
    input  logic      txrsp_lcrdv_i,
    // outbound data channel
    output logic      txdat_flitpend_o,
    output logic      txdat_flitv_o,
    output dat_flit_t txdat_flit_o,
    input  logic      txdat_lcrdv_i,
    // link activation and protocol activity
    input  logic      rx_link_active_req_i,
    output logic      rx_link_active_ack_o,
    output logic      tx_link_active_req_o,
    input  logic      tx_link_active_ack_i,
    input  logic      rx_sactive_i,
    output logic      tx_sactive_o,
    // port side
    output logic      req_valid_o,
    input  logic      req_ready_i,
    output req_flit_t req_o,
    input  logic      req_credit_i,
    input  logic      req_hold_i,
    output logic      rx_dat_valid_o,
    input  logic      rx_dat_ready_i,
    output dat_flit_t rx_dat_o,
    input  logic      rsp_valid_i,
    output logic      rsp_ready_o,
    input  rsp_flit_t rsp_i,
    input  logic      tx_dat_valid_i,
    output logic      tx_dat_ready_o,
    input  dat_flit_t tx_dat_i,
    input  logic      owed_i,
    input  logic      sactive_i,
    output logic      rx_sactive_o
);

  localparam logic [ChiEntryCountW-1:0] TrackerEntries = ChiEntryCountW'(Entries);

  logic                                     rx_req_q;
  logic                                     rx_ack_q;
  logic                                     rx_ack_d;
  logic                                     tx_req_q;
  logic                                     tx_req_d;
  logic                                     tx_ack_q;
  cmg_chi_link_state_e                      rx_state;
  cmg_chi_link_state_e                      tx_state;
  logic                                     rx_run;
  logic                                     tx_run;
  logic                                     tx_deactivate;
  logic                                     rx_idle;
  logic                                     req_idle;
  logic                                     rx_dat_idle;
  logic                                     rsp_idle;
  logic                                     tx_dat_idle;
  logic                                     req_grant;
  logic                                     req_issue;
  logic                                     req_return;
  logic                                     rx_dat_issue;
  logic                                     rx_dat_return;
  logic                [ChiEntryCountW-1:0] pool_q;
  logic                                     tx_sactive_q;
  logic                                     rx_sactive_q;

  // link handshake pins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_req_q     <= 1'b0;
      tx_ack_q     <= 1'b0;
      rx_sactive_q <= 1'b0;
      tx_sactive_q <= 1'b0;
    end else if (clear_i) begin
      rx_req_q     <= 1'b0;
      tx_ack_q     <= 1'b0;
      rx_sactive_q <= 1'b0;
      tx_sactive_q <= 1'b0;
    end else begin
      rx_req_q     <= rx_link_active_req_i;
      tx_ack_q     <= tx_link_active_ack_i;
      rx_sactive_q <= rx_sactive_i;
      tx_sactive_q <= sactive_i;
    end
  end

  assign rx_sactive_o  = rx_sactive_q;
  assign tx_sactive_o  = tx_sactive_q;

  // link states
  assign rx_state      = cmg_chi_link_state_e'({rx_req_q, rx_ack_q});
  assign tx_state      = cmg_chi_link_state_e'({tx_req_q, tx_ack_q});
  assign rx_run        = rx_state == LinkRun;
  assign tx_run        = tx_state == LinkRun;
  assign tx_deactivate = tx_state == LinkDeactivate;
  assign rx_idle       = req_idle && rx_dat_idle;

  // The transmit link follows the receive link down and comes up with it or for owed
  // responses. TXLINKACTIVEREQ rises only after RXLINKACTIVEACK has fallen and falls only
  // while it is high, and RXLINKACTIVEACK moves only with or after TXLINKACTIVEREQ.
  always_comb begin
    tx_req_d = tx_req_q;
    if (tx_state == LinkStop && !rx_ack_q && (rx_req_q || owed_i)) begin
      tx_req_d = 1'b1;
    end
    if (tx_state == LinkRun && rx_state == LinkDeactivate) begin
      tx_req_d = 1'b0;
    end
  end

  always_comb begin
    rx_ack_d = rx_ack_q;
    if (rx_state == LinkActivate && tx_req_d) begin
      rx_ack_d = 1'b1;
    end
    if (rx_state == LinkDeactivate && !tx_req_q && rx_idle) begin
      rx_ack_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_req_q <= 1'b0;
      rx_ack_q <= 1'b0;
    end else if (clear_i) begin
      tx_req_q <= 1'b0;
      rx_ack_q <= 1'b0;
    end else begin
      tx_req_q <= tx_req_d;
      rx_ack_q <= rx_ack_d;
    end
  end

  assign tx_link_active_req_o = tx_req_q;
  assign rx_link_active_ack_o = rx_ack_q;

  // request credits come from tracker entries that the port has offered
  assign req_grant = pool_q != '0 && !req_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_q <= '0;
    end else if (clear_i) begin
      pool_q <= '0;
    end else begin
      pool_q <= pool_q + ChiEntryCountW'(req_credit_i) + ChiEntryCountW'(req_return)
          - ChiEntryCountW'(req_issue);
    end
  end

  // receive channels
  cmg_chi_link_rx #(
      .flit_t(req_flit_t)
  ) u_rx_req (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .run_i     (rx_run),
      .grant_i   (req_grant),
      .issue_o   (req_issue),
      .return_o  (req_return),
      .idle_o    (req_idle),
      .flitpend_i(rxreq_flitpend_i),
      .flitv_i   (rxreq_flitv_i),
      .flit_i    (rxreq_flit_i),
      .lcrdv_o   (rxreq_lcrdv_o),
      .valid_o   (req_valid_o),
      .ready_i   (req_ready_i),
      .flit_o    (req_o)
  );

  cmg_chi_link_rx #(
      .flit_t(dat_flit_t)
  ) u_rx_dat (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .run_i     (rx_run),
      .grant_i   (1'b1),
      .issue_o   (rx_dat_issue),
      .return_o  (rx_dat_return),
      .idle_o    (rx_dat_idle),
      .flitpend_i(rxdat_flitpend_i),
      .flitv_i   (rxdat_flitv_i),
      .flit_i    (rxdat_flit_i),
      .lcrdv_o   (rxdat_lcrdv_o),
      .valid_o   (rx_dat_valid_o),
      .ready_i   (rx_dat_ready_i),
      .flit_o    (rx_dat_o)
  );

  // transmit channels
  cmg_chi_link_tx #(
      .flit_t(rsp_flit_t)
  ) u_tx_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .run_i       (tx_run),
      .deactivate_i(tx_deactivate),
      .link_ack_i  (tx_link_active_ack_i),
      .idle_o      (rsp_idle),
      .flitpend_o  (txrsp_flitpend_o),
      .flitv_o     (txrsp_flitv_o),
      .flit_o      (txrsp_flit_o),
      .lcrdv_i     (txrsp_lcrdv_i),
      .valid_i     (rsp_valid_i),
      .ready_o     (rsp_ready_o),
      .flit_i      (rsp_i)
  );

  cmg_chi_link_tx #(
      .flit_t(dat_flit_t)
  ) u_tx_dat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .run_i       (tx_run),
      .deactivate_i(tx_deactivate),
      .link_ack_i  (tx_link_active_ack_i),
      .idle_o      (tx_dat_idle),
      .flitpend_o  (txdat_flitpend_o),
      .flitv_o     (txdat_flitv_o),
      .flit_o      (txdat_flit_o),
      .lcrdv_i     (txdat_lcrdv_i),
      .valid_i     (tx_dat_valid_i),
      .ready_o     (tx_dat_ready_o),
      .flit_i      (tx_dat_i)
  );

  // assertions
`ifndef SYNTHESIS
  // The partner is reset by chi_rst_ni at once, while the link is cleared a few edges later,
  // so the checks are off from the fall of chi_rst_ni.
  logic [ChiEntryCountW:0] req_entries;

  assign req_entries = {1'b0, pool_q} + (ChiEntryCountW + 1)'(u_rx_req.credit_q);

  // Own outputs in the order of the combined state machines. Where one output must not move
  // before the other, both may move in the same cycle.
  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i) $rose(
      rx_ack_q
  ) |-> tx_req_q || $past(
      tx_req_q
  ))
  else $error("RXLINKACTIVEACK rose before TXLINKACTIVEREQ");

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i) $fell(
      rx_ack_q
  ) |-> !tx_req_q || !$past(
      tx_req_q
  ))
  else $error("RXLINKACTIVEACK fell before TXLINKACTIVEREQ");

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i) $rose(
      tx_req_q
  ) |-> !rx_ack_q || !$past(
      rx_ack_q
  ))
  else $error("TXLINKACTIVEREQ rose before RXLINKACTIVEACK fell");

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i) $fell(
      tx_req_q
  ) |-> rx_ack_q || $past(
      rx_ack_q
  ))
  else $error("TXLINKACTIVEREQ fell before RXLINKACTIVEACK rose");

  // each link moves STOP, ACTIVATE, RUN, DEACTIVATE and back to STOP, one step at a time
  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i) rx_state != $past(
      rx_state
  ) |-> rx_state == cmg_chi_link_next(
      $past(rx_state)
  ))
  else $error("receive link moved to %s out of turn", rx_state.name());

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i) tx_state != $past(
      tx_state
  ) |-> tx_state == cmg_chi_link_next(
      $past(tx_state)
  ))
  else $error("transmit link moved to %s out of turn", tx_state.name());

  // every credit home before STOP
  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i) $fell(
      rx_ack_q
  ) |-> $past(
      rx_idle
  ))
  else $error("receive link stopped with credits out");

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i)
                   rx_state == LinkStop |-> rx_idle)
  else $error("receive link in STOP with credits out");

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i)
                   tx_state == LinkStop |-> rsp_idle && tx_dat_idle)
  else $error("transmit link in STOP with credits held");

  // request credits only against tracker entries
  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i)
                   req_entries <= (ChiEntryCountW + 1)'(
      TrackerEntries
  ))
  else $error("more request credits and offered entries than tracker entries");

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i) req_issue |-> pool_q != '0)
  else $error("request credit issued without an offered entry");

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i)
                   req_issue || rx_dat_issue |-> rx_run)
  else $error("receive credit issued outside RUN");

  assert property (@(posedge clk_i) disable iff (!chi_rst_ni || clear_i)
                   req_return || rx_dat_return |-> rx_ack_q)
  else $error("credit returned to a stopped receive link");
`endif

endmodule
