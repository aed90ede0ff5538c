module tb_chi_link;

  import cmg_chi_pkg::*;

  localparam int unsigned MaxCredits = ChiMaxCredits;
  localparam int unsigned TrackerEntries = ChiTrackerEntries;

  // clock, cycle count and test arguments
  logic   clk;
  longint cycle;
  longint watchdog_limit;
  string  test_name;
  int     seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      fail("watchdog");
    end
  end

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  // device under test, cleared while chi_rst_n is low and also reset asynchronously by
  // joint_rst_n for a reset of both domains
  logic              chi_rst_n;
  logic              joint_rst_n;
  logic              rxreq_flitpend;
  logic              rxreq_flitv;
  cmg_chi_req_flit_t rxreq_flit;
  logic              rxreq_lcrdv;
  logic              rxdat_flitpend;
  logic              rxdat_flitv;
  cmg_chi_dat_flit_t rxdat_flit;
  logic              rxdat_lcrdv;
  logic              txrsp_flitpend;
  logic              txrsp_flitv;
  cmg_chi_rsp_flit_t txrsp_flit;
  logic              txrsp_lcrdv;
  logic              txdat_flitpend;
  logic              txdat_flitv;
  cmg_chi_dat_flit_t txdat_flit;
  logic              txdat_lcrdv;
  logic              rx_link_req;
  logic              rx_link_ack;
  logic              tx_link_req;
  logic              tx_link_ack;
  logic              rx_sactive;
  logic              tx_sactive;
  logic              req_valid;
  cmg_chi_req_flit_t req_flit;
  logic              req_credit;
  logic              req_hold;
  logic              rx_dat_valid;
  cmg_chi_dat_flit_t rx_dat_flit;
  logic              rsp_valid;
  logic              rsp_ready;
  cmg_chi_rsp_flit_t rsp_flit;
  logic              tx_dat_valid;
  logic              tx_dat_ready;
  cmg_chi_dat_flit_t tx_dat_flit;
  logic              owed;
  logic              sactive;
  logic              port_rx_sactive;

  cmg_chi_link #(
      .req_flit_t(cmg_chi_req_flit_t),
      .rsp_flit_t(cmg_chi_rsp_flit_t),
      .dat_flit_t(cmg_chi_dat_flit_t)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (joint_rst_n),
      .clear_i             (!chi_rst_n),
      .chi_rst_ni          (chi_rst_n),
      .rxreq_flitpend_i    (rxreq_flitpend),
      .rxreq_flitv_i       (rxreq_flitv),
      .rxreq_flit_i        (rxreq_flit),
      .rxreq_lcrdv_o       (rxreq_lcrdv),
      .rxdat_flitpend_i    (rxdat_flitpend),
      .rxdat_flitv_i       (rxdat_flitv),
      .rxdat_flit_i        (rxdat_flit),
      .rxdat_lcrdv_o       (rxdat_lcrdv),
      .txrsp_flitpend_o    (txrsp_flitpend),
      .txrsp_flitv_o       (txrsp_flitv),
      .txrsp_flit_o        (txrsp_flit),
      .txrsp_lcrdv_i       (txrsp_lcrdv),
      .txdat_flitpend_o    (txdat_flitpend),
      .txdat_flitv_o       (txdat_flitv),
      .txdat_flit_o        (txdat_flit),
      .txdat_lcrdv_i       (txdat_lcrdv),
      .rx_link_active_req_i(rx_link_req),
      .rx_link_active_ack_o(rx_link_ack),
      .tx_link_active_req_o(tx_link_req),
      .tx_link_active_ack_i(tx_link_ack),
      .rx_sactive_i        (rx_sactive),
      .tx_sactive_o        (tx_sactive),
      .req_valid_o         (req_valid),
      .req_ready_i         (1'b1),
      .req_o               (req_flit),
      .req_credit_i        (req_credit),
      .req_hold_i          (req_hold),
      .rx_dat_valid_o      (rx_dat_valid),
      .rx_dat_ready_i      (1'b1),
      .rx_dat_o            (rx_dat_flit),
      .rsp_valid_i         (rsp_valid),
      .rsp_ready_o         (rsp_ready),
      .rsp_i               (rsp_flit),
      .tx_dat_valid_i      (tx_dat_valid),
      .tx_dat_ready_o      (tx_dat_ready),
      .tx_dat_i            (tx_dat_flit),
      .owed_i              (owed),
      .sactive_i           (sactive),
      .rx_sactive_o        (port_rx_sactive)
  );

  // test knobs, set between clock edges by the tests
  bit partner_up;  // partner keeps its transmit link up
  int partner_dwell;  // least cycles in RUN before the partner deactivates
  bit partner_ignores_sactive;  // partner deactivates while the port still has work
  int handshake_percent;  // chance per cycle that the partner moves a handshake
  int send_percent;  // chance per cycle that the partner sends a flit it has a credit for
  int pend_percent;  // chance that the partner raises FLITPEND with nothing to send
  int deactivate_flit_percent;  // chance of a protocol flit in the partner's first DEACTIVATE cycle
  int credit_limit;  // credits the partner gives each of the port's transmit channels
  int credit_percent;  // chance per cycle that the partner gives a credit
  int late_credit_percent;  // chance of a credit in the partner's first DEACTIVATE cycle
  int tracker_size;  // tracker entries the port offers
  int reset_tracker_size;  // tracker entries the port offers after the next reset
  int free_delay;  // longest cycles a tracker entry stays taken
  int hold_percent;  // chance per cycle that the port holds request credits
  int present_percent;  // chance per cycle that the port presents a queued flit
  int reset_cycles;  // a reset of this many cycles is started at the next edge
  bit reset_joint;  // that reset is asynchronous, else a clear at the edges

  // partner state
  cmg_chi_req_flit_t partner_req_queue[$];
  cmg_chi_dat_flit_t partner_dat_queue[$];
  int partner_req_credits;
  int partner_dat_credits;
  int partner_rsp_out;
  int partner_dat_out;
  int partner_run_cycles;
  bit partner_deactivate_seen;
  bit partner_rx_deactivate_seen;
  logic last_rsp_pend;
  logic last_dat_pend;
  logic last_rx_link_req;
  logic last_rx_link_ack;
  logic last_tx_link_req;
  logic last_tx_link_ack;

  // port state
  cmg_chi_rsp_flit_t port_rsp_queue[$];
  cmg_chi_dat_flit_t port_dat_queue[$];
  longint entry_free_at[$];
  int entries_busy;
  int offers_owed;

  // flits on their way, in order, per channel
  cmg_chi_req_flit_t expect_req[$];
  cmg_chi_dat_flit_t expect_rx_dat[$];
  cmg_chi_rsp_flit_t expect_rsp[$];
  cmg_chi_dat_flit_t expect_tx_dat[$];

  // results
  longint req_received;
  longint rx_dat_received;
  longint rsp_received;
  longint tx_dat_received;
  longint link_flits_sent;
  longint link_flits_received;
  longint partner_deactivations;
  longint port_activations;
  longint resets;
  bit reset_first_cycle;
  bit reset_clearing;

  // stimulus

  function automatic logic [ChiDataW-1:0] random_data();
    logic [ChiDataW-1:0] data;
    for (int word = 0; word < ChiDataW / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic cmg_chi_req_flit_t random_req();
    logic [ChiReqOpcodeW-1:0] opcodes[8] = '{
        ReqReadNoSnp,
        ReqWriteNoSnpPtl,
        ReqAtomicStore,
        ReqAtomicLoad | 7'd5,
        ReqAtomicSwap,
        ReqAtomicCompare,
        ReqCleanShared,
        ReqWriteNoSnpFull
    };
    cmg_chi_req_flit_t flit;
    flit = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    flit.opcode = opcodes[$urandom_range(7)];
    return flit;
  endfunction

  function automatic cmg_chi_dat_flit_t random_dat(logic [ChiDatOpcodeW-1:0] opcode);
    cmg_chi_dat_flit_t flit;
    flit = {$urandom(), $urandom(), $urandom(), $urandom()};
    flit.data = random_data();
    flit.be = $urandom();
    flit.poison = ChiPoisonW'($urandom());
    flit.opcode = opcode;
    return flit;
  endfunction

  function automatic cmg_chi_rsp_flit_t random_rsp();
    logic [ChiRspOpcodeW-1:0] opcodes[4] = '{RspComp, RspDBIDResp, RspReadReceipt, RspCompCMO};
    cmg_chi_rsp_flit_t flit;
    flit = {$urandom(), $urandom(), $urandom()};
    flit.opcode = opcodes[$urandom_range(3)];
    return flit;
  endfunction

  // A link flit carries opcode 0 and TxnID 0, and its other fields may hold anything.
  function automatic cmg_chi_req_flit_t req_link_flit();
    cmg_chi_req_flit_t flit;
    flit = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    flit.opcode = ReqLCrdReturn;
    flit.txn_id = '0;
    return flit;
  endfunction

  function automatic cmg_chi_dat_flit_t dat_link_flit();
    cmg_chi_dat_flit_t flit;
    flit = random_dat(DatLCrdReturn);
    flit.txn_id = '0;
    return flit;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Tests queue flits between clock edges, so that a queue never changes under the model.
  task automatic queue_flits(int requests, int write_data, int responses, int read_data);
    @(negedge clk);
    repeat (requests) partner_req_queue.push_back(random_req());
    repeat (write_data) partner_dat_queue.push_back(random_dat(DatNonCopyBackWriteData));
    repeat (responses) port_rsp_queue.push_back(random_rsp());
    repeat (read_data) port_dat_queue.push_back(random_dat(DatCompData));
  endtask

  // checks at every edge, on the values of the cycle that ends there

  task automatic check_handshake();
    // the port's own outputs in the order of B14.6.3.4, where moving together is allowed
    if (rx_link_ack && !last_rx_link_ack && !tx_link_req && !last_tx_link_req) begin
      fail("RXLINKACTIVEACK rose before TXLINKACTIVEREQ");
    end
    if (!rx_link_ack && last_rx_link_ack && tx_link_req && last_tx_link_req) begin
      fail("RXLINKACTIVEACK fell before TXLINKACTIVEREQ");
    end
    if (tx_link_req && !last_tx_link_req && rx_link_ack && last_rx_link_ack) begin
      fail("TXLINKACTIVEREQ rose before RXLINKACTIVEACK fell");
    end
    if (!tx_link_req && last_tx_link_req && !rx_link_ack && !last_rx_link_ack) begin
      fail("TXLINKACTIVEREQ fell before RXLINKACTIVEACK rose");
    end

    // each link through STOP, ACTIVATE, RUN and DEACTIVATE
    if (rx_link_ack && !last_rx_link_ack && !last_rx_link_req) begin
      fail("RXLINKACTIVEACK rose without a request");
    end
    if (!rx_link_ack && last_rx_link_ack && last_rx_link_req) begin
      fail("RXLINKACTIVEACK fell while the partner still requested the link");
    end
    if (!rx_link_ack && last_rx_link_ack && (partner_req_credits != 0 || partner_dat_credits != 0))
    begin
      fail($sformatf(
           "receive link stopped with %0d request and %0d data credits at the partner",
           partner_req_credits,
           partner_dat_credits
           ));
    end
    if (tx_link_req && !last_tx_link_req && last_tx_link_ack) begin
      fail("TXLINKACTIVEREQ rose in DEACTIVATE");
    end
    if (!tx_link_req && last_tx_link_req && !last_tx_link_ack) begin
      fail("TXLINKACTIVEREQ fell in ACTIVATE");
    end
    if (tx_link_req && !last_tx_link_req && !rx_link_req) begin
      port_activations++;
    end
  endtask

  task automatic check_credits();
    if (rxreq_lcrdv && !rx_link_ack) begin
      fail("request credit before RXLINKACTIVEACK");
    end
    if (rxdat_lcrdv && !rx_link_ack) begin
      fail("data credit before RXLINKACTIVEACK");
    end
    if (partner_req_credits + expect_req.size() + entries_busy > tracker_size) begin
      fail($sformatf(
           "%0d request credits at the partner, %0d requests on the way and %0d taken entries, %0d offered",
           partner_req_credits,
           expect_req.size(),
           entries_busy,
           tracker_size
           ));
    end
  endtask

  // partner transmitter, driving the port's receive channels
  task automatic partner_transmit();
    bit tx_run;
    bit tx_deactivate;
    bit first_deactivate;

    if (rxreq_lcrdv) begin
      partner_req_credits++;
    end
    if (rxdat_lcrdv) begin
      partner_dat_credits++;
    end
    if (partner_req_credits > MaxCredits || partner_dat_credits > MaxCredits) begin
      fail(
          $sformatf(
          "partner holds %0d request and %0d data credits", partner_req_credits, partner_dat_credits
          ));
    end

    tx_run = rx_link_req && rx_link_ack;
    tx_deactivate = !rx_link_req && rx_link_ack;
    first_deactivate = tx_deactivate && !partner_deactivate_seen;
    partner_deactivate_seen = tx_deactivate;

    // request channel
    rxreq_flitv <= 1'b0;
    if (rxreq_flitpend && (tx_run || tx_deactivate) && partner_req_credits != 0) begin
      if (partner_req_queue.size() != 0 && chance(
              send_percent
          ) && (tx_run || (first_deactivate && chance(
              deactivate_flit_percent
          )))) begin
        rxreq_flitv <= 1'b1;
        rxreq_flit  <= partner_req_queue[0];
        expect_req.push_back(partner_req_queue.pop_front());
        partner_req_credits--;
      end else if (tx_deactivate && chance(send_percent)) begin
        rxreq_flitv <= 1'b1;
        rxreq_flit  <= req_link_flit();
        partner_req_credits--;
        link_flits_sent++;
      end
    end

    // data channel
    rxdat_flitv <= 1'b0;
    if (rxdat_flitpend && (tx_run || tx_deactivate) && partner_dat_credits != 0) begin
      if (partner_dat_queue.size() != 0 && chance(
              send_percent
          ) && (tx_run || (first_deactivate && chance(
              deactivate_flit_percent
          )))) begin
        rxdat_flitv <= 1'b1;
        rxdat_flit  <= partner_dat_queue[0];
        expect_rx_dat.push_back(partner_dat_queue.pop_front());
        partner_dat_credits--;
      end else if (tx_deactivate && chance(send_percent)) begin
        rxdat_flitv <= 1'b1;
        rxdat_flit  <= dat_link_flit();
        partner_dat_credits--;
        link_flits_sent++;
      end
    end

    // FLITPEND for the next cycle, sometimes with nothing to send
    rxreq_flitpend <= rx_link_ack && (partner_req_queue.size() != 0 || tx_deactivate ? chance(
        90
    ) : chance(
        pend_percent
    ));
    rxdat_flitpend <= rx_link_ack && (partner_dat_queue.size() != 0 || tx_deactivate ? chance(
        90
    ) : chance(
        pend_percent
    ));

    // link request: up from STOP once the partner's receiver has stopped, when the partner
    // wants the link or the port's transmitter is activating; down from RUN once the
    // partner's receiver runs
    partner_run_cycles = tx_run ? partner_run_cycles + 1 : 0;
    if (!rx_link_req && !rx_link_ack && !tx_link_ack && (partner_up || tx_link_req) && chance(
            handshake_percent
        )) begin
      rx_link_req <= 1'b1;
    end
    if (tx_run && tx_link_ack && partner_run_cycles > partner_dwell && chance(
            handshake_percent
        ) && (!partner_up && (partner_ignores_sactive || !tx_sactive) || !tx_link_req)) begin
      rx_link_req <= 1'b0;
      partner_deactivations++;
    end
  endtask

  // partner receiver, taking the port's transmit channels
  task automatic partner_receive();
    bit rx_run;
    bit rx_deactivate;
    bit first_deactivate;

    rx_run = tx_link_req && tx_link_ack;
    rx_deactivate = !tx_link_req && tx_link_ack;
    first_deactivate = rx_deactivate && !partner_rx_deactivate_seen;
    partner_rx_deactivate_seen = rx_deactivate;

    // response flits
    if (txrsp_flitv) begin
      if (!last_rsp_pend) begin
        fail("response flit without FLITPEND in the cycle before");
      end
      if (partner_rsp_out == 0) begin
        fail("response flit without a credit");
      end
      partner_rsp_out--;
      if (txrsp_flit.opcode == RspLCrdReturn) begin
        if (txrsp_flit.txn_id != '0) begin
          fail("response link flit with a non-zero TxnID");
        end
        if (tx_link_req) begin
          fail("response link flit while the link runs");
        end
        link_flits_received++;
      end else begin
        if (!tx_sactive) begin
          fail("response flit without TXSACTIVE");
        end
        if (expect_rsp.size() == 0) begin
          fail("response flit that the port never sent");
        end
        if (txrsp_flit != expect_rsp[0]) begin
          fail($sformatf("response flit %h, expected %h", txrsp_flit, expect_rsp[0]));
        end
        void'(expect_rsp.pop_front());
        rsp_received++;
      end
    end

    // data flits
    if (txdat_flitv) begin
      if (!last_dat_pend) begin
        fail("data flit without FLITPEND in the cycle before");
      end
      if (partner_dat_out == 0) begin
        fail("data flit without a credit");
      end
      partner_dat_out--;
      if (txdat_flit.opcode == DatLCrdReturn) begin
        if (txdat_flit.txn_id != '0) begin
          fail("data link flit with a non-zero TxnID");
        end
        if (tx_link_req) begin
          fail("data link flit while the link runs");
        end
        link_flits_received++;
      end else begin
        if (!tx_sactive) begin
          fail("data flit without TXSACTIVE");
        end
        if (expect_tx_dat.size() == 0) begin
          fail("data flit that the port never sent");
        end
        if (txdat_flit != expect_tx_dat[0]) begin
          fail("data flit differs from the one the port sent");
        end
        void'(expect_tx_dat.pop_front());
        tx_dat_received++;
      end
    end
    last_rsp_pend = txrsp_flitpend;
    last_dat_pend = txdat_flitpend;

    // credits, in RUN and sometimes in the first cycle of DEACTIVATE
    txrsp_lcrdv <= 1'b0;
    txdat_lcrdv <= 1'b0;
    if (rx_run || (first_deactivate && chance(late_credit_percent))) begin
      if (partner_rsp_out < credit_limit && chance(credit_percent)) begin
        txrsp_lcrdv <= 1'b1;
        partner_rsp_out++;
      end
      if (partner_dat_out < credit_limit && chance(credit_percent)) begin
        txdat_lcrdv <= 1'b1;
        partner_dat_out++;
      end
    end

    // link acknowledge: up once the partner's own request is up, down once every credit
    // is back and the partner's request is down
    if (tx_link_req && !tx_link_ack && rx_link_req && chance(handshake_percent)) begin
      tx_link_ack <= 1'b1;
    end
    if (rx_deactivate && !first_deactivate && partner_rsp_out == 0 && partner_dat_out == 0 &&
        !rx_link_req && chance(
            handshake_percent
        )) begin
      tx_link_ack <= 1'b0;
    end
  endtask

  // port: takes every flit, frees tracker entries, offers them back, presents responses
  task automatic port_step();
    if (req_valid) begin
      if (expect_req.size() == 0) begin
        fail("request that the partner never sent");
      end
      if (req_flit != expect_req[0]) begin
        fail($sformatf("request %h, expected %h", req_flit, expect_req[0]));
      end
      void'(expect_req.pop_front());
      entries_busy++;
      if (entries_busy > tracker_size) begin
        fail("request without a free tracker entry");
      end
      entry_free_at.push_back(cycle + $urandom_range(free_delay, 1));
      req_received++;
    end
    if (rx_dat_valid) begin
      if (expect_rx_dat.size() == 0) begin
        fail("write data that the partner never sent");
      end
      if (rx_dat_flit != expect_rx_dat[0]) begin
        fail("write data differs from the flit the partner sent");
      end
      void'(expect_rx_dat.pop_front());
      rx_dat_received++;
    end

    // entries free in their own time and are offered one per cycle
    for (int index = entry_free_at.size() - 1; index >= 0; index--) begin
      if (entry_free_at[index] <= cycle) begin
        entry_free_at.delete(index);
        entries_busy--;
        offers_owed++;
      end
    end
    req_credit <= 1'b0;
    if (offers_owed != 0 && chance(70)) begin
      req_credit <= 1'b1;
      offers_owed--;
    end
    req_hold <= chance(hold_percent);

    // responses and read data, each held until taken
    if (rsp_valid && rsp_ready) begin
      expect_rsp.push_back(port_rsp_queue.pop_front());
    end
    if (tx_dat_valid && tx_dat_ready) begin
      expect_tx_dat.push_back(port_dat_queue.pop_front());
    end
    if (!(rsp_valid && !rsp_ready)) begin
      rsp_valid <= port_rsp_queue.size() != 0 && chance(present_percent);
      if (port_rsp_queue.size() != 0) begin
        rsp_flit <= port_rsp_queue[0];
      end
    end
    if (!(tx_dat_valid && !tx_dat_ready)) begin
      tx_dat_valid <= port_dat_queue.size() != 0 && chance(present_percent);
      if (port_dat_queue.size() != 0) begin
        tx_dat_flit <= port_dat_queue[0];
      end
    end
    owed <= port_rsp_queue.size() != 0 || port_dat_queue.size() != 0;
    sactive <= port_rsp_queue.size() != 0 || port_dat_queue.size() != 0 || entries_busy != 0;
    rx_sactive <= partner_req_queue.size() != 0 || partner_dat_queue.size() != 0 ||
        expect_req.size() != 0 || chance(
        20
    );
  endtask

  // Every flit on its way is lost with the reset, on both sides, and the port offers its
  // whole tracker again.
  task automatic clear_models();
    partner_req_queue.delete();
    partner_dat_queue.delete();
    port_rsp_queue.delete();
    port_dat_queue.delete();
    expect_req.delete();
    expect_rx_dat.delete();
    expect_rsp.delete();
    expect_tx_dat.delete();
    entry_free_at.delete();
    partner_req_credits = 0;
    partner_dat_credits = 0;
    partner_rsp_out = 0;
    partner_dat_out = 0;
    partner_run_cycles = 0;
    partner_deactivate_seen = 1'b0;
    partner_rx_deactivate_seen = 1'b0;
    entries_busy = 0;
    tracker_size = reset_tracker_size;
    offers_owed = tracker_size;
    last_rsp_pend = 1'b0;
    last_dat_pend = 1'b0;
  endtask

  task automatic drive_idle();
    rxreq_flitpend <= 1'b0;
    rxreq_flitv    <= 1'b0;
    rxdat_flitpend <= 1'b0;
    rxdat_flitv    <= 1'b0;
    txrsp_lcrdv    <= 1'b0;
    txdat_lcrdv    <= 1'b0;
    rx_link_req    <= 1'b0;
    tx_link_ack    <= 1'b0;
    rx_sactive     <= 1'b0;
    req_credit     <= 1'b0;
    req_hold       <= 1'b0;
    rsp_valid      <= 1'b0;
    tx_dat_valid   <= 1'b0;
    owed           <= 1'b0;
    sactive        <= 1'b0;
  endtask

  // Outputs that B14.1.3 requires low in reset, and no transfer at the port.
  task automatic check_in_reset();
    if (rxreq_lcrdv || rxdat_lcrdv || txrsp_flitv || txdat_flitv || tx_link_req || rx_link_ack)
    begin
      fail("LCRDV, FLITV, TXLINKACTIVEREQ or RXLINKACTIVEACK high in reset");
    end
    if (req_valid || rx_dat_valid || rsp_ready || tx_dat_ready) begin
      fail("port transfer possible in reset");
    end
  endtask

  // One process runs the partner, the port and the reset, so that their order at an edge
  // is fixed. A reset starts at an edge and ends at an edge, and the cycle after it ends
  // carries an activation request from the partner and a response at the port. A clear
  // takes effect at the edge after it starts, so it lasts a cycle longer and its first
  // cycle is not checked.
  int reset_left;

  always @(posedge clk) begin
    if (reset_cycles != 0) begin
      chi_rst_n <= 1'b0;
      if (reset_joint) begin
        joint_rst_n <= 1'b0;
      end
      reset_clearing = !reset_joint;
      reset_left = reset_joint ? reset_cycles : reset_cycles + 1;
      reset_cycles = 0;
      clear_models();
      drive_idle();
      resets++;
    end else if (reset_left != 0) begin
      if (!reset_clearing) begin
        check_in_reset();
      end
      reset_clearing = 1'b0;
      reset_left--;
      if (reset_left == 0) begin
        chi_rst_n   <= 1'b1;
        joint_rst_n <= 1'b1;
        port_rsp_queue.push_back(random_rsp());
        rsp_valid <= 1'b1;
        rsp_flit <= port_rsp_queue[0];
        owed <= 1'b1;
        sactive <= 1'b1;
        rx_link_req <= partner_up;
        partner_req_queue.push_back(random_req());
        reset_first_cycle = 1'b1;
      end
    end else if (chi_rst_n) begin
      if (reset_first_cycle && !rsp_valid) begin
        fail("response not presented in the first cycle after reset");
      end
      reset_first_cycle = 1'b0;
      check_handshake();
      check_credits();
      port_step();
      partner_receive();
      partner_transmit();
    end
    last_rx_link_req = rx_link_req;
    last_rx_link_ack = rx_link_ack;
    last_tx_link_req = tx_link_req;
    last_tx_link_ack = tx_link_ack;
  end

  // RXSACTIVE passes to the port one cycle later, and TXSACTIVE follows the port likewise
  logic last_rx_sactive;
  logic last_sactive;
  logic last_chi_rst_n;

  always @(posedge clk) begin
    if (chi_rst_n && last_chi_rst_n) begin
      if (port_rx_sactive !== last_rx_sactive) begin
        fail("RXSACTIVE not passed to the port");
      end
      if (tx_sactive !== last_sactive) begin
        fail("TXSACTIVE does not follow the port");
      end
    end
    last_rx_sactive <= rx_sactive;
    last_sactive <= sactive;
    last_chi_rst_n <= chi_rst_n;
  end

  // The properties of the formal proof, on the partner of this bench. Counts are taken
  // where the proof takes them: a partner counts a credit at the edge after LCRDV and drops
  // it at the edge where it drives the flit.
  logic checking;
  assign checking = chi_rst_n && reset_left == 0;

  assert property (@(posedge clk) disable iff (!checking)
                   int'(u_dut.u_rx_req.credit_q) == partner_req_credits + int'(rxreq_flitv)
                   + int'(u_dut.u_rx_req.flitv_q) + int'(u_dut.u_rx_req.lcrdv_q))
  else fail("request credits at the port and the partner do not add up");

  assert property (@(posedge clk) disable iff (!checking)
                   int'(u_dut.u_rx_dat.credit_q) == partner_dat_credits + int'(rxdat_flitv)
                   + int'(u_dut.u_rx_dat.flitv_q) + int'(u_dut.u_rx_dat.lcrdv_q))
  else fail("write data credits at the port and the partner do not add up");

  assert property (@(posedge clk) disable iff (!checking)
                   partner_rsp_out == int'(u_dut.u_tx_rsp.credit_q) + int'(txrsp_flitv)
                   + int'(u_dut.u_tx_rsp.lcrdv_q) + int'(txrsp_lcrdv))
  else fail("response credits at the port and the partner do not add up");

  assert property (@(posedge clk) disable iff (!checking)
                   partner_dat_out == int'(u_dut.u_tx_dat.credit_q) + int'(txdat_flitv)
                   + int'(u_dut.u_tx_dat.lcrdv_q) + int'(txdat_lcrdv))
  else fail("read data credits at the port and the partner do not add up");

  assert property (@(posedge clk) disable iff (!checking)
                   partner_req_credits <= MaxCredits && partner_dat_credits <= MaxCredits
                   && partner_rsp_out <= MaxCredits && partner_dat_out <= MaxCredits)
  else fail("more than 15 credits on a channel");

  assert property (@(posedge clk) disable iff (!checking)
                   int'(u_dut.pool_q) + int'(u_dut.u_rx_req.credit_q) + entries_busy + offers_owed
                   + int'(req_credit) == tracker_size)
  else fail("request credits and offered tracker entries do not add up");

  assert property (@(posedge clk) disable iff (!checking)
                   !u_dut.rx_req_q && !u_dut.rx_ack_q |->
                   partner_req_credits == 0 && partner_dat_credits == 0)
  else fail("receive link stopped with credits at the partner");

  assert property (@(posedge clk) disable iff (!checking)
                   rxreq_flitv && rxreq_flit.opcode != '0 |=> req_valid && req_flit == $past(
      rxreq_flit
  ))
  else fail("request lost or changed on its way to the port");

  assert property (@(posedge clk) disable iff (!checking) req_valid |-> $past(
      rxreq_flitv && rxreq_flit.opcode != '0
  ))
  else fail("request at the port that the partner never sent");

  assert property (@(posedge clk) disable iff (!checking)
                   rxdat_flitv && rxdat_flit.opcode != '0 |=> rx_dat_valid && rx_dat_flit == $past(
      rxdat_flit
  ))
  else fail("write data lost or changed on its way to the port");

  assert property (@(posedge clk) disable iff (!checking) rx_dat_valid |-> $past(
      rxdat_flitv && rxdat_flit.opcode != '0
  ))
  else fail("write data at the port that the partner never sent");

  assert property (@(posedge clk) disable iff (!checking)
                   rsp_valid && rsp_ready |=> txrsp_flitv && txrsp_flit == $past(
      rsp_flit
  ))
  else fail("response lost or changed on its way to the partner");

  assert property (@(posedge clk) disable iff (!checking)
                   txrsp_flitv && txrsp_flit.opcode != '0 |-> $past(
      rsp_valid && rsp_ready
  ))
  else fail("response at the partner that the port never sent");

  assert property (@(posedge clk) disable iff (!checking)
                   tx_dat_valid && tx_dat_ready |=> txdat_flitv && txdat_flit == $past(
      tx_dat_flit
  ))
  else fail("read data lost or changed on its way to the partner");

  assert property (@(posedge clk) disable iff (!checking)
                   txdat_flitv && txdat_flit.opcode != '0 |-> $past(
      tx_dat_valid && tx_dat_ready
  ))
  else fail("read data at the partner that the port never sent");

  // latencies that the port relies on
  assert property (@(posedge clk) disable iff (!checking)
                   rx_link_req && !last_rx_link_req && !rx_link_ack && !tx_link_req && !tx_link_ack
                   |=> ##1 tx_link_req && rx_link_ack)
  else fail("link not acknowledged exactly two cycles after RXLINKACTIVEREQ");

  assert property (@(posedge clk) disable iff (!checking)
                   owed && !rx_link_req && !rx_link_ack && !tx_link_req && !tx_link_ack
                   && !last_tx_link_ack |=> tx_link_req)
  else fail("owed responses did not raise TXLINKACTIVEREQ in the next cycle");

  assert property (@(posedge clk) disable iff (!checking)
                   !rx_link_req && last_rx_link_req && rx_link_ack && tx_link_req && tx_link_ack
                   |=> tx_link_req ##1 !tx_link_req)
  else fail("TXLINKACTIVEREQ did not fall exactly two cycles after RXLINKACTIVEREQ");

  assert property (@(posedge clk) disable iff (!checking)
                   tx_link_ack |=> txrsp_flitpend && txdat_flitpend)
  else fail("FLITPEND low in the cycle after TXLINKACTIVEACK");

  // test helpers

  function automatic bit all_delivered();
    return partner_req_queue.size() == 0 && partner_dat_queue.size() == 0 &&
        port_rsp_queue.size() == 0 && port_dat_queue.size() == 0 && expect_req.size() == 0 &&
        expect_rx_dat.size() == 0 && expect_rsp.size() == 0 && expect_tx_dat.size() == 0;
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_delivered(int limit);
    int waited;
    waited = 0;
    while (!all_delivered()) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "flits not delivered within %0d cycles: %0d %0d %0d %0d queued, %0d %0d %0d %0d on the way",
             limit,
             partner_req_queue.size(),
             partner_dat_queue.size(),
             port_rsp_queue.size(),
             port_dat_queue.size(),
             expect_req.size(),
             expect_rx_dat.size(),
             expect_rsp.size(),
             expect_tx_dat.size()
             ));
      end
    end
  endtask

  // Both links must reach STOP with every credit home once the partner lets go and the
  // port owes nothing.
  task automatic wait_stopped(int limit);
    int waited;
    int stable;
    waited = 0;
    stable = 0;
    while (stable < 20) begin
      @(negedge clk);
      waited++;
      if (!rx_link_req && !rx_link_ack && !tx_link_req && !tx_link_ack) begin
        stable++;
      end else begin
        stable = 0;
      end
      if (waited > limit) begin
        fail("links did not stop");
      end
    end
    if (partner_req_credits != 0 || partner_dat_credits != 0 || partner_rsp_out != 0 ||
        partner_dat_out != 0) begin
      fail($sformatf(
           "links stopped with credits out: %0d %0d at the partner, %0d %0d at the port",
           partner_req_credits,
           partner_dat_credits,
           partner_rsp_out,
           partner_dat_out
           ));
    end
  endtask

  task automatic start_reset(int cycles, bit joint = chance(50));
    @(negedge clk);
    reset_joint  = joint;
    reset_cycles = cycles;
    @(negedge clk);
    while (reset_left != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic settle();
    partner_up = 1'b1;
    credit_limit = MaxCredits;
    credit_percent = 60;
    send_percent = 80;
    hold_percent = 0;
    wait_delivered(20000);
    partner_up = 1'b0;
    partner_ignores_sactive = 1'b0;
    wait_stopped(5000);
  endtask

  // tests

  // bring the link up, pass flits both ways, take it down
  task automatic test_basic();
    partner_up = 1'b1;
    queue_flits(60, 60, 60, 60);
    wait_delivered(5000);
    partner_up = 1'b0;
    wait_stopped(2000);
    queue_flits(10, 10, 10, 10);
    partner_up = 1'b1;
    wait_delivered(5000);
    settle();
  endtask

  // one credit at a time, long gaps, a small tracker and held request credits
  task automatic test_credits();
    partner_up = 1'b1;
    credit_limit = 1;
    credit_percent = 5;
    reset_tracker_size = 3;
    start_reset(2);
    free_delay   = 40;
    hold_percent = 30;
    send_percent = 30;
    queue_flits(40, 40, 40, 40);
    wait_delivered(40000);
    credit_limit   = 15;
    credit_percent = 100;
    send_percent   = 5;
    queue_flits(40, 40, 40, 40);
    wait_delivered(40000);
    settle();
  endtask

  // the partner takes the link down in mid-traffic, and the port brings it back up for
  // responses it still owes
  task automatic test_deactivate();
    partner_up = 1'b1;
    deactivate_flit_percent = 50;
    late_credit_percent = 50;
    for (int round = 0; round < 12; round++) begin
      queue_flits($urandom_range(20), $urandom_range(20), $urandom_range(20), $urandom_range(20));
      wait_cycles($urandom_range(60, 5));
      partner_up = 1'b0;
      partner_ignores_sactive = 1'b1;
      wait_cycles($urandom_range(200, 20));
      queue_flits(0, 0, $urandom_range(10, 1), $urandom_range(10));
      wait_cycles($urandom_range(200, 20));
      partner_up = 1'b1;
      partner_ignores_sactive = 1'b0;
    end
    settle();
    if (port_activations == 0) begin
      fail("the port never activated the link for owed responses");
    end
  endtask

  // chi_rst_ni in mid-traffic, with a flit presented in the first cycle after each reset
  task automatic test_reset();
    partner_up = 1'b1;
    for (int round = 0; round < 10; round++) begin
      queue_flits(30, 30, 30, 30);
      wait_cycles($urandom_range(80, 1));
      if (round % 3 == 2) begin
        partner_up = 1'b0;
        wait_cycles($urandom_range(10, 1));
      end
      start_reset($urandom_range(4, 1));
      partner_up = 1'b1;
    end
    settle();
  endtask

  // everything at random
  task automatic test_random();
    for (int round = 0; round < 40; round++) begin
      handshake_percent = $urandom_range(100, 20);
      send_percent = $urandom_range(100, 10);
      pend_percent = $urandom_range(100);
      credit_limit = $urandom_range(MaxCredits, 1);
      credit_percent = $urandom_range(100, 5);
      deactivate_flit_percent = $urandom_range(100);
      late_credit_percent = $urandom_range(100);
      hold_percent = $urandom_range(50);
      present_percent = $urandom_range(100, 20);
      free_delay = $urandom_range(60, 1);
      partner_dwell = $urandom_range(30);
      partner_ignores_sactive = chance(30);
      partner_up = chance(70);
      queue_flits($urandom_range(30), $urandom_range(30), $urandom_range(30), $urandom_range(30));
      wait_cycles($urandom_range(300, 10));
      if (chance(15)) begin
        start_reset($urandom_range(5, 1));
      end
    end
    handshake_percent = 60;
    present_percent = 80;
    partner_dwell = 4;
    settle();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "chi_link_basic";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if ($bits(
            cmg_chi_req_flit_t
        ) != 148 || $bits(
            cmg_chi_rsp_flit_t
        ) != 73 || $bits(
            cmg_chi_dat_flit_t
        ) != 388) begin
      fail("flit widths differ from the CHI tables at the chosen options");
    end

    watchdog_limit = 400000;
    cycle = 0;
    partner_up = 1'b0;
    partner_dwell = 4;
    partner_ignores_sactive = 1'b0;
    handshake_percent = 60;
    send_percent = 80;
    pend_percent = 30;
    deactivate_flit_percent = 10;
    credit_limit = MaxCredits;
    credit_percent = 60;
    late_credit_percent = 10;
    reset_tracker_size = TrackerEntries;
    free_delay = 20;
    hold_percent = 0;
    present_percent = 80;
    reset_cycles = 0;
    reset_left = 0;
    chi_rst_n = 1'b0;
    joint_rst_n = 1'b0;
    reset_first_cycle = 1'b0;
    reset_clearing = 1'b0;
    req_received = 0;
    rx_dat_received = 0;
    rsp_received = 0;
    tx_dat_received = 0;
    link_flits_sent = 0;
    link_flits_received = 0;
    partner_deactivations = 0;
    port_activations = 0;
    resets = 0;
    clear_models();
    $display("- test %s seed %0d", test_name, seed);

    start_reset(3, 1'b1);
    resets = 0;
    case (test_name)
      "chi_link_basic": test_basic();
      "chi_link_credits": test_credits();
      "chi_link_deactivate": test_deactivate();
      "chi_link_reset": test_reset();
      "chi_link_random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display(
        "- flits at the port: %0d requests, %0d write data; at the partner: %0d responses, %0d read data",
        req_received, rx_dat_received, rsp_received, tx_dat_received);
    $display("- link flits: %0d sent by the partner, %0d received from the port", link_flits_sent,
             link_flits_received);
    $display("- %0d partner deactivations, %0d activations by the port, %0d resets",
             partner_deactivations, port_activations, resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
