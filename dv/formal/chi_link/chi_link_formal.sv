module chi_link_formal
  import cmg_chi_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    // both sides cleared at an edge
    input logic              clear_i,
    // partner choices
    input logic              partner_link_move_i,
    input logic              partner_ack_move_i,
    input logic              partner_req_send_i,
    input logic              partner_dat_send_i,
    input cmg_chi_req_flit_t partner_req_flit_i,
    input cmg_chi_dat_flit_t partner_dat_flit_i,
    input logic              partner_rsp_credit_i,
    input logic              partner_dat_credit_i,
    input logic              partner_sactive_i,
    // port choices
    input logic              port_offer_i,
    input logic              port_release_i,
    input logic              port_hold_i,
    input logic              port_rsp_present_i,
    input logic              port_dat_present_i,
    input cmg_chi_rsp_flit_t port_rsp_flit_i,
    input cmg_chi_dat_flit_t port_dat_flit_i,
    input logic              port_owed_i,
    input logic              port_sactive_i
);

  localparam int unsigned CountW = 6;
  localparam logic [CountW-1:0] MaxCredits = CountW'(ChiMaxCredits);
  localparam logic [CountW-1:0] TrackerEntries = CountW'(ChiTrackerEntries);

  // start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // device under test
  logic              rxreq_lcrdv;
  logic              rxdat_lcrdv;
  logic              txrsp_flitpend;
  logic              txrsp_flitv;
  cmg_chi_rsp_flit_t txrsp_flit;
  logic              txdat_flitpend;
  logic              txdat_flitv;
  cmg_chi_dat_flit_t txdat_flit;
  logic              rx_link_ack;
  logic              tx_link_req;
  logic              tx_sactive;
  logic              req_valid;
  cmg_chi_req_flit_t req_flit;
  logic              rx_dat_valid;
  cmg_chi_dat_flit_t rx_dat_flit;
  logic              rsp_ready;
  logic              tx_dat_ready;
  logic              rx_sactive;
  logic              req_credit;

  logic              partner_link_req_q;
  logic              partner_ack_q;
  logic              partner_req_v_q;
  cmg_chi_req_flit_t partner_req_flit_q;
  logic              partner_dat_v_q;
  cmg_chi_dat_flit_t partner_dat_flit_q;
  logic              partner_rsp_lcrdv_q;
  logic              partner_dat_lcrdv_q;
  logic              port_rsp_valid_q;
  cmg_chi_rsp_flit_t port_rsp_flit_q;
  logic              port_dat_valid_q;
  cmg_chi_dat_flit_t port_dat_flit_q;

  cmg_chi_link #(
      .req_flit_t(cmg_chi_req_flit_t),
      .rsp_flit_t(cmg_chi_rsp_flit_t),
      .dat_flit_t(cmg_chi_dat_flit_t)
  ) u_link (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .chi_rst_ni          (rst_ni),
      .rxreq_flitpend_i    (1'b1),
      .rxreq_flitv_i       (partner_req_v_q),
      .rxreq_flit_i        (partner_req_flit_q),
      .rxreq_lcrdv_o       (rxreq_lcrdv),
      .rxdat_flitpend_i    (1'b1),
      .rxdat_flitv_i       (partner_dat_v_q),
      .rxdat_flit_i        (partner_dat_flit_q),
      .rxdat_lcrdv_o       (rxdat_lcrdv),
      .txrsp_flitpend_o    (txrsp_flitpend),
      .txrsp_flitv_o       (txrsp_flitv),
      .txrsp_flit_o        (txrsp_flit),
      .txrsp_lcrdv_i       (partner_rsp_lcrdv_q),
      .txdat_flitpend_o    (txdat_flitpend),
      .txdat_flitv_o       (txdat_flitv),
      .txdat_flit_o        (txdat_flit),
      .txdat_lcrdv_i       (partner_dat_lcrdv_q),
      .rx_link_active_req_i(partner_link_req_q),
      .rx_link_active_ack_o(rx_link_ack),
      .tx_link_active_req_o(tx_link_req),
      .tx_link_active_ack_i(partner_ack_q),
      .rx_sactive_i        (partner_sactive_i),
      .tx_sactive_o        (tx_sactive),
      .req_valid_o         (req_valid),
      .req_ready_i         (1'b1),
      .req_o               (req_flit),
      .req_credit_i        (req_credit),
      .req_hold_i          (port_hold_i),
      .rx_dat_valid_o      (rx_dat_valid),
      .rx_dat_ready_i      (1'b1),
      .rx_dat_o            (rx_dat_flit),
      .rsp_valid_i         (port_rsp_valid_q),
      .rsp_ready_o         (rsp_ready),
      .rsp_i               (port_rsp_flit_q),
      .tx_dat_valid_i      (port_dat_valid_q),
      .tx_dat_ready_o      (tx_dat_ready),
      .tx_dat_i            (port_dat_flit_q),
      .owed_i              (port_owed_i),
      .sactive_i           (port_sactive_i),
      .rx_sactive_o        (rx_sactive)
  );

  // partner: a registered CHI component that may move at any legal point
  logic              partner_tx_run;
  logic              partner_tx_deactivate;
  logic              partner_rx_run;
  logic              partner_rx_deactivate;
  logic              partner_req_send;
  logic              partner_dat_send;
  logic              partner_rsp_give;
  logic              partner_dat_give;
  logic [CountW-1:0] partner_req_credits_q;
  logic [CountW-1:0] partner_dat_credits_q;
  logic [CountW-1:0] partner_rsp_out_q;
  logic [CountW-1:0] partner_dat_out_q;

  assign partner_tx_run = partner_link_req_q && rx_link_ack;
  assign partner_tx_deactivate = !partner_link_req_q && rx_link_ack;
  assign partner_rx_run = tx_link_req && partner_ack_q;
  assign partner_rx_deactivate = !tx_link_req && partner_ack_q;
  assign partner_req_send = partner_req_send_i && (partner_tx_run || partner_tx_deactivate)
      && partner_req_credits_q != '0;
  assign partner_dat_send = partner_dat_send_i && (partner_tx_run || partner_tx_deactivate)
      && partner_dat_credits_q != '0;
  assign partner_rsp_give = partner_rsp_credit_i && partner_rx_run && partner_rsp_out_q != MaxCredits;
  assign partner_dat_give = partner_dat_credit_i && partner_rx_run && partner_dat_out_q != MaxCredits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_link_req_q    <= 1'b0;
      partner_ack_q         <= 1'b0;
      partner_req_v_q       <= 1'b0;
      partner_dat_v_q       <= 1'b0;
      partner_rsp_lcrdv_q   <= 1'b0;
      partner_dat_lcrdv_q   <= 1'b0;
      partner_req_credits_q <= '0;
      partner_dat_credits_q <= '0;
      partner_rsp_out_q     <= '0;
      partner_dat_out_q     <= '0;
    end else if (clear_i) begin
      partner_link_req_q    <= 1'b0;
      partner_ack_q         <= 1'b0;
      partner_req_v_q       <= 1'b0;
      partner_dat_v_q       <= 1'b0;
      partner_rsp_lcrdv_q   <= 1'b0;
      partner_dat_lcrdv_q   <= 1'b0;
      partner_req_credits_q <= '0;
      partner_dat_credits_q <= '0;
      partner_rsp_out_q     <= '0;
      partner_dat_out_q     <= '0;
    end else begin
      if (!partner_link_req_q && !rx_link_ack && !partner_ack_q && partner_link_move_i) begin
        partner_link_req_q <= 1'b1;
      end
      if (partner_tx_run && partner_ack_q && partner_link_move_i) begin
        partner_link_req_q <= 1'b0;
      end
      if (tx_link_req && !partner_ack_q && partner_link_req_q && partner_ack_move_i) begin
        partner_ack_q <= 1'b1;
      end
      if (partner_rx_deactivate && !partner_link_req_q && partner_rsp_out_q == '0 &&
          partner_dat_out_q == '0 && partner_ack_move_i) begin
        partner_ack_q <= 1'b0;
      end
      partner_req_v_q <= partner_req_send;
      partner_dat_v_q <= partner_dat_send;
      partner_rsp_lcrdv_q <= partner_rsp_give;
      partner_dat_lcrdv_q <= partner_dat_give;
      partner_req_credits_q <= partner_req_credits_q + CountW'(rxreq_lcrdv)
          - CountW'(partner_req_send);
      partner_dat_credits_q <= partner_dat_credits_q + CountW'(rxdat_lcrdv)
          - CountW'(partner_dat_send);
      partner_rsp_out_q <= partner_rsp_out_q + CountW'(partner_rsp_give) - CountW'(txrsp_flitv);
      partner_dat_out_q <= partner_dat_out_q + CountW'(partner_dat_give) - CountW'(txdat_flitv);
    end
  end

  always_ff @(posedge clk_i) begin
    partner_req_flit_q <= partner_req_flit_i;
    partner_dat_flit_q <= partner_dat_flit_i;
  end

  // port: offers free tracker entries, takes every flit, holds a presented flit until taken
  logic              [CountW-1:0] free_entries_q;
  logic              [CountW-1:0] busy_entries_q;
  logic                           port_release;
  logic                           port_rsp_take;
  logic                           port_dat_take;
  cmg_chi_rsp_flit_t              port_rsp_next;
  cmg_chi_dat_flit_t              port_dat_next;

  assign req_credit = port_offer_i && free_entries_q != '0;
  assign port_release = port_release_i && busy_entries_q != '0;
  assign port_rsp_take = port_rsp_valid_q && rsp_ready;
  assign port_dat_take = port_dat_valid_q && tx_dat_ready;

  always_comb begin
    port_rsp_next = port_rsp_flit_i;
    port_dat_next = port_dat_flit_i;
    if (port_rsp_next.opcode == '0) begin
      port_rsp_next.opcode = RspComp;
    end
    if (port_dat_next.opcode == '0) begin
      port_dat_next.opcode = DatCompData;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_entries_q   <= TrackerEntries;
      busy_entries_q   <= '0;
      port_rsp_valid_q <= 1'b0;
      port_dat_valid_q <= 1'b0;
    end else if (clear_i) begin
      free_entries_q   <= TrackerEntries;
      busy_entries_q   <= '0;
      port_rsp_valid_q <= 1'b0;
      port_dat_valid_q <= 1'b0;
    end else begin
      free_entries_q <= free_entries_q - CountW'(req_credit) + CountW'(port_release);
      busy_entries_q <= busy_entries_q + CountW'(req_valid) - CountW'(port_release);
      if (!port_rsp_valid_q || rsp_ready) begin
        port_rsp_valid_q <= port_rsp_present_i;
      end
      if (!port_dat_valid_q || tx_dat_ready) begin
        port_dat_valid_q <= port_dat_present_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!port_rsp_valid_q || rsp_ready) begin
      port_rsp_flit_q <= port_rsp_next;
    end
    if (!port_dat_valid_q || tx_dat_ready) begin
      port_dat_flit_q <= port_dat_next;
    end
  end

  // flits on their way: at most one per channel, in the pin or output register
  logic              rx_req_sent_q;
  cmg_chi_req_flit_t rx_req_sent_flit_q;
  logic              rx_dat_sent_q;
  cmg_chi_dat_flit_t rx_dat_sent_flit_q;
  logic              tx_rsp_taken_q;
  cmg_chi_rsp_flit_t tx_rsp_taken_flit_q;
  logic              tx_dat_taken_q;
  cmg_chi_dat_flit_t tx_dat_taken_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_req_sent_q  <= 1'b0;
      rx_dat_sent_q  <= 1'b0;
      tx_rsp_taken_q <= 1'b0;
      tx_dat_taken_q <= 1'b0;
    end else if (clear_i) begin
      rx_req_sent_q  <= 1'b0;
      rx_dat_sent_q  <= 1'b0;
      tx_rsp_taken_q <= 1'b0;
      tx_dat_taken_q <= 1'b0;
    end else begin
      rx_req_sent_q  <= partner_req_v_q && partner_req_flit_q.opcode != '0;
      rx_dat_sent_q  <= partner_dat_v_q && partner_dat_flit_q.opcode != '0;
      tx_rsp_taken_q <= port_rsp_take;
      tx_dat_taken_q <= port_dat_take;
    end
  end

  always_ff @(posedge clk_i) begin
    rx_req_sent_flit_q  <= partner_req_flit_q;
    rx_dat_sent_flit_q  <= partner_dat_flit_q;
    tx_rsp_taken_flit_q <= port_rsp_flit_q;
    tx_dat_taken_flit_q <= port_dat_flit_q;
  end

  // handshake outputs and link states of the cycle before
  logic                tx_link_req_q;
  logic                rx_link_ack_q;
  cmg_chi_link_state_e rx_state_q;
  cmg_chi_link_state_e tx_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_link_req_q <= 1'b0;
      rx_link_ack_q <= 1'b0;
      rx_state_q    <= LinkStop;
      tx_state_q    <= LinkStop;
    end else if (clear_i) begin
      tx_link_req_q <= 1'b0;
      rx_link_ack_q <= 1'b0;
      rx_state_q    <= LinkStop;
      tx_state_q    <= LinkStop;
    end else begin
      tx_link_req_q <= tx_link_req;
      rx_link_ack_q <= rx_link_ack;
      rx_state_q    <= u_link.rx_state;
      tx_state_q    <= u_link.tx_state;
    end
  end

  // properties
  logic rx_stop;
  logic tx_stop;
  logic tx_deactivate;

  assign rx_stop       = u_link.rx_state == LinkStop;
  assign tx_stop       = u_link.tx_state == LinkStop;
  assign tx_deactivate = u_link.tx_state == LinkDeactivate;

  always_comb begin
    if (rst_ni && !first_q) begin
      // credits at each side, on the wire and in registers add up
      assert (6'(u_link.u_rx_req.credit_q) == 6'(partner_req_credits_q) + 6'(partner_req_v_q)
              + 6'(u_link.u_rx_req.flitv_q) + 6'(u_link.u_rx_req.lcrdv_q));
      assert (6'(u_link.u_rx_dat.credit_q) == 6'(partner_dat_credits_q) + 6'(partner_dat_v_q)
              + 6'(u_link.u_rx_dat.flitv_q) + 6'(u_link.u_rx_dat.lcrdv_q));
      assert (6'(partner_rsp_out_q) == 6'(u_link.u_tx_rsp.credit_q) + 6'(txrsp_flitv)
              + 6'(u_link.u_tx_rsp.lcrdv_q) + 6'(partner_rsp_lcrdv_q));
      assert (6'(partner_dat_out_q) == 6'(u_link.u_tx_dat.credit_q) + 6'(txdat_flitv)
              + 6'(u_link.u_tx_dat.lcrdv_q) + 6'(partner_dat_lcrdv_q));

      // never above 15 or below 0
      assert (partner_req_credits_q <= MaxCredits);
      assert (partner_dat_credits_q <= MaxCredits);
      assert (partner_rsp_out_q <= MaxCredits);
      assert (partner_dat_out_q <= MaxCredits);
      assert (!(u_link.u_rx_req.issue_o && !u_link.u_rx_req.flitv_q &&
                u_link.u_rx_req.credit_q == ChiCreditW'(ChiMaxCredits)));
      assert (!(u_link.u_rx_dat.issue_o && !u_link.u_rx_dat.flitv_q &&
                u_link.u_rx_dat.credit_q == ChiCreditW'(ChiMaxCredits)));
      assert (!(u_link.u_tx_rsp.lcrdv_q && !u_link.u_tx_rsp.send &&
                u_link.u_tx_rsp.credit_q == ChiCreditW'(ChiMaxCredits)));
      assert (!(u_link.u_tx_dat.lcrdv_q && !u_link.u_tx_dat.send &&
                u_link.u_tx_dat.credit_q == ChiCreditW'(ChiMaxCredits)));

      // no flit accepted or sent without a credit
      assert (!u_link.u_rx_req.flitv_q || u_link.u_rx_req.credit_q != '0);
      assert (!u_link.u_rx_dat.flitv_q || u_link.u_rx_dat.credit_q != '0);
      assert (!u_link.u_tx_rsp.send || u_link.u_tx_rsp.credit_q != '0);
      assert (!u_link.u_tx_dat.send || u_link.u_tx_dat.credit_q != '0);
      assert (!txrsp_flitv || partner_rsp_out_q != '0);
      assert (!txdat_flitv || partner_dat_out_q != '0);

      // request credits only against offered tracker entries
      assert (8'(u_link.pool_q) + 8'(u_link.u_rx_req.credit_q) + 8'(busy_entries_q)
              + 8'(free_entries_q) == 8'(TrackerEntries));

      // deactivation returns every credit, one link flit per cycle, before STOP
      assert (!tx_deactivate || u_link.u_tx_rsp.credit_q == '0 || u_link.u_tx_rsp.send);
      assert (!tx_deactivate || u_link.u_tx_dat.credit_q == '0 || u_link.u_tx_dat.send);
      assert (!rx_stop || (u_link.u_rx_req.credit_q == '0 && u_link.u_rx_dat.credit_q == '0));
      assert (!rx_stop || (partner_req_credits_q == '0 && partner_dat_credits_q == '0));
      assert (!tx_stop || (u_link.u_tx_rsp.credit_q == '0 && u_link.u_tx_dat.credit_q == '0));

      // no flit lost, changed or made up
      assert (req_valid == rx_req_sent_q);
      assert (!req_valid || req_flit == rx_req_sent_flit_q);
      assert (rx_dat_valid == rx_dat_sent_q);
      assert (!rx_dat_valid || rx_dat_flit == rx_dat_sent_flit_q);
      assert ((txrsp_flitv && txrsp_flit.opcode != '0) == tx_rsp_taken_q);
      assert (!tx_rsp_taken_q || txrsp_flit == tx_rsp_taken_flit_q);
      assert ((txdat_flitv && txdat_flit.opcode != '0) == tx_dat_taken_q);
      assert (!tx_dat_taken_q || txdat_flit == tx_dat_taken_flit_q);

      // supporting invariants for the induction step
      assert (!port_rsp_valid_q || port_rsp_flit_q.opcode != '0);
      assert (!port_dat_valid_q || port_dat_flit_q.opcode != '0);

      // each link moves one step at a time through STOP, ACTIVATE, RUN and DEACTIVATE
      assert (u_link.rx_state == rx_state_q || u_link.rx_state == cmg_chi_link_next(rx_state_q));
      assert (u_link.tx_state == tx_state_q || u_link.tx_state == cmg_chi_link_next(tx_state_q));

      // own handshake outputs in the order of the combined state machines
      assert (!(rx_link_ack && !rx_link_ack_q) || tx_link_req || tx_link_req_q);
      assert (!(!rx_link_ack && rx_link_ack_q) || !tx_link_req || !tx_link_req_q);
      assert (!(tx_link_req && !tx_link_req_q) || !rx_link_ack || !rx_link_ack_q);
      assert (!(!tx_link_req && tx_link_req_q) || rx_link_ack || rx_link_ack_q);
    end
  end

endmodule
