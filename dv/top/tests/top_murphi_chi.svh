  // replays of the CHI port model's counterexamples, on slice 0's port

  localparam int unsigned MurphiChiEntries = 32;
  localparam logic [47:0] MurphiChiAlias3 = 48'h6_0000;

  typedef cmg_chi_partner_pkg::chi_request_t murphi_chi_request_t;

  int unsigned murphi_chi_adds_launched = 0;
  int unsigned murphi_chi_adds_done = 0;

  // REQ credits against busy entries, and the first credit and CompData after a release
  bit murphi_chi_watch = 1'b0;
  bit murphi_chi_released = 1'b0;
  longint unsigned murphi_chi_first_credit = 0;
  longint unsigned murphi_chi_first_data = 0;
  int unsigned murphi_chi_credits_seen = 0;

  function automatic bit murphi_chi_known(string name);
    return name inside {"top_murphi_chi_comp_with_dbid", "top_murphi_chi_credit_busy_entry",
                        "top_murphi_chi_gen_not_checked", "top_murphi_chi_issue_any_ready",
                        "top_murphi_chi_no_drain_wait", "top_murphi_chi_no_tx_reactivation"};
  endfunction

  task automatic murphi_chi_test(string name);
    // The model's own initial block can run after the bench's and clear the node ID, so the
    // ID is set again here.
    u_model.chi_set_node(0, 11'h020);
    wait_init();
    case (name)
      "top_murphi_chi_comp_with_dbid": test_murphi_chi_comp_with_dbid();
      "top_murphi_chi_credit_busy_entry": test_murphi_chi_credit_busy_entry();
      "top_murphi_chi_gen_not_checked": test_murphi_chi_gen_not_checked();
      "top_murphi_chi_issue_any_ready": test_murphi_chi_issue_any_ready();
      "top_murphi_chi_no_drain_wait": test_murphi_chi_no_drain_wait();
      "top_murphi_chi_no_tx_reactivation": test_murphi_chi_no_tx_reactivation();
      default: abort("unknown test");
    endcase
    chi_final_check();
    u_model.check_drained();
  endtask

  always @(negedge clk) begin
    if (murphi_chi_watch && chi_rst_n[0]) begin
      int unsigned held;
      int unsigned busy;
      held = g_chi[0].u_partner.tx_credit[0];
      if (chi_rxreq_flitv[0] && chi_rxreq_flit[0][68:62] != 7'h00) held++;
      busy = u_model.chi_outstanding(0);
      if (held + busy > MurphiChiEntries) begin
        error($sformatf("%0d REQ credits out with %0d entries busy", held, busy));
      end
    end
  end

  always @(posedge clk) begin
    if (murphi_chi_watch && chi_rst_n[0]) begin
      if (chi_rxreq_lcrdv[0]) murphi_chi_credits_seen++;
      if (murphi_chi_released && chi_rxreq_lcrdv[0] && murphi_chi_first_credit == 0) begin
        murphi_chi_first_credit = cycle;
      end
      if (murphi_chi_released && chi_txdat_flitv[0] && chi_txdat_flit[0][52:49] != 4'h0 &&
          murphi_chi_first_data == 0) begin
        murphi_chi_first_data = cycle;
      end
    end
  end

  function automatic logic [47:0] murphi_chi_address(int unsigned word, bit refused = 1'b0);
    return 48'(sync_addr(0, word)) | (refused ? MurphiChiAlias3 : 48'h0);
  endfunction

  function automatic murphi_chi_request_t murphi_chi_request(logic [6:0] opcode, int unsigned word,
                                                             logic [63:0] operand = '0);
    logic [47:0] addr = murphi_chi_address(word);
    case (opcode)
      cmg_chi_partner_pkg::ReqReadNoSnp:
      return g_chi[0].u_partner.read_request(chi_txn(), addr, cmg_chi_partner_pkg::Size8);
      cmg_chi_partner_pkg::ReqWriteNoSnpPtl:
      return g_chi[0].u_partner.write_request(
          chi_txn(), addr, cmg_chi_partner_pkg::Size8, operand, 8'hff
      );
      default:
      return g_chi[0].u_partner.atomic_request(
          opcode, chi_txn(), addr, cmg_chi_partner_pkg::Size8, 1'b0, operand
      );
    endcase
  endfunction

  function automatic string murphi_chi_name(logic [6:0] opcode);
    return cmg_chi_partner_pkg::opcode_name(opcode);
  endfunction

  // the value an operation reports, with the word updated, in request order
  function automatic logic [63:0] murphi_chi_apply(logic [6:0] opcode, logic [63:0] operand,
                                                   ref logic [63:0] word);
    logic [63:0] old = word;
    if (opcode == cmg_chi_partner_pkg::ReqWriteNoSnpPtl) word = operand;
    else if (opcode != cmg_chi_partner_pkg::ReqReadNoSnp) word = word + operand;
    return old;
  endfunction

  function automatic bit murphi_chi_returns_data(logic [6:0] opcode);
    return opcode inside {cmg_chi_partner_pkg::ReqReadNoSnp, cmg_chi_partner_pkg::ReqAtomicLoad};
  endfunction

  task automatic murphi_chi_finish(int unsigned ticket, string what, int unsigned limit = 4000);
    for (int unsigned i = 0; i < limit && !g_chi[0].u_partner.records[ticket].done; i++) begin
      @(posedge clk);
    end
    if (!g_chi[0].u_partner.records[ticket].done) begin
      error($sformatf("%s not completed within %0d cycles", what, limit));
    end else if (g_chi[0].u_partner.records[ticket].aborted) begin
      error($sformatf("%s aborted", what));
    end
  endtask

  task automatic murphi_chi_expect_ok(int unsigned ticket, string what);
    logic [1:0] resp_err = g_chi[0].u_partner.completion_error(ticket);
    if (resp_err != cmg_chi_partner_pkg::RespErrOk) begin
      error($sformatf("%s completed with RespErr %0d", what, resp_err));
    end
  endtask

  task automatic murphi_chi_write_word(int unsigned word, logic [63:0] value);
    int unsigned ticket;
    ticket = g_chi[0].u_partner.start(
        murphi_chi_request(cmg_chi_partner_pkg::ReqWriteNoSnpPtl, word, value));
    murphi_chi_finish(ticket, "WriteNoSnpPtl");
    murphi_chi_expect_ok(ticket, "WriteNoSnpPtl");
  endtask

  task automatic murphi_chi_read_word(int unsigned word, output logic [63:0] value);
    int unsigned ticket;
    ticket = g_chi[0].u_partner.start(murphi_chi_request(cmg_chi_partner_pkg::ReqReadNoSnp, word));
    murphi_chi_finish(ticket, "ReadNoSnp");
    murphi_chi_expect_ok(ticket, "ReadNoSnp");
    value = g_chi[0].u_partner.returned_value(ticket);
  endtask

  // Credits that the partner gives only at activation are set here, so the port's link is
  // reset and comes up again with the new knobs on the partner's next request.
  task automatic murphi_chi_relink(int unsigned rsp_credits, bit withhold_rsp, bit withhold_dat);
    g_chi[0].u_partner.rsp_credits = rsp_credits;
    chi_knob_withhold_rsp[0] = withhold_rsp;
    chi_knob_withhold_dat[0] = withhold_dat;
    wait_cycles(2);
    chi_reset(0);
  endtask

  task automatic murphi_chi_tile_add(int unsigned t, int unsigned w, int unsigned word);
    logic [5:0] status;
    murphi_chi_adds_launched++;
    amo_launch_only(t, w, sync_addr(0, word), AmoAdd, 1'b1, 2'b00, 64'd1);
    finish_window(t, w, status);
    if (status[3:0] == StOk) murphi_chi_adds_done++;
    else error($sformatf("tile %0d ADD at word %0d ended %0h", t, word, status));
  endtask

  // COMP_WITH_DBID: a write answered by CompDBIDResp before its data

  task automatic test_murphi_chi_comp_with_dbid();
    localparam int unsigned Word = 40;
    logic [6:0] opcodes[2] = '{
        cmg_chi_partner_pkg::ReqWriteNoSnpPtl,
        cmg_chi_partner_pkg::ReqAtomicStore
    };
    logic [63:0] operands[2] = '{64'h0123_4567_89ab_cdef, 64'h0000_0000_0011_0101};
    logic [63:0] expected = '0;
    logic [63:0] value;

    // one TXRSP credit, as in the trace
    murphi_chi_relink(1, 1'b0, 1'b0);

    foreach (opcodes[i]) begin
      murphi_chi_request_t request;
      cmg_chi_partner_pkg::chi_record_t record;
      int unsigned ticket;
      string what = murphi_chi_name(opcodes[i]);

      request = murphi_chi_request(opcodes[i], Word, operands[i]);
      request.hold_data = 1'b1;
      ticket = g_chi[0].u_partner.start(request);
      for (int unsigned wait_count = 0; wait_count < 2000; wait_count++) begin
        if (g_chi[0].u_partner.records[ticket].dbid_count != 0) break;
        @(posedge clk);
      end

      // nothing but DBIDResp while the data is held
      wait_cycles(64);
      record = g_chi[0].u_partner.records[ticket];
      if (record.dbid_count == 0) error($sformatf("%s got no DBIDResp", what));
      if (record.combined) error($sformatf("%s got CompDBIDResp", what));
      if (record.comp_count != 0) error($sformatf("%s got Comp before its data", what));

      g_chi[0].u_partner.release_data(ticket);
      murphi_chi_finish(ticket, what);
      murphi_chi_expect_ok(ticket, what);
      record = g_chi[0].u_partner.records[ticket];
      if (record.comp_cycle <= record.data_last_cycle || record.comp_cycle <= record.dbid_cycle) begin
        error($sformatf(
              "%s Comp at %0d, DBIDResp at %0d, data at %0d",
              what,
              record.comp_cycle,
              record.dbid_cycle,
              record.data_last_cycle
              ));
      end
      void'(murphi_chi_apply(opcodes[i], operands[i], expected));
    end

    murphi_chi_read_word(Word, value);
    if (value != expected) error($sformatf("word reads %h, expected %h", value, expected));
  endtask

  // CREDIT_BUSY_ENTRY: a REQ credit for an entry whose answer is in but whose CompData is not sent

  task automatic test_murphi_chi_credit_busy_entry();
    localparam int unsigned Word = 41;
    localparam int unsigned Requests = MurphiChiEntries + 8;
    localparam logic [63:0] Value = 64'hfeed_0000_c0de_0041;
    int unsigned tickets[$];
    int unsigned credits_before;
    logic [63:0] value;
    bit full = 1'b0;

    // no TXDAT credit until every entry is taken
    murphi_chi_relink(15, 1'b0, 1'b1);
    murphi_chi_write_word(Word, Value);

    murphi_chi_watch = 1'b1;
    for (int unsigned i = 0; i < Requests; i++) begin
      murphi_chi_request_t request;
      request = murphi_chi_request(cmg_chi_partner_pkg::ReqReadNoSnp, Word);
      if (i % 3 == 0) request.addr |= MurphiChiAlias3;
      tickets.push_back(g_chi[0].u_partner.start(request));
    end
    for (int unsigned wait_count = 0; wait_count < 4000 && !full; wait_count++) begin
      full = u_model.chi_outstanding(0) == MurphiChiEntries;
      @(posedge clk);
    end
    if (!full) begin
      error($sformatf("only %0d entries taken", u_model.chi_outstanding(0)));
    end

    // the answers and refusals are in, the completions are not
    credits_before = murphi_chi_credits_seen;
    wait_cycles(300);
    if (murphi_chi_credits_seen != credits_before) begin
      error($sformatf(
            "%0d REQ credits with every entry taken", murphi_chi_credits_seen - credits_before));
    end
    if (g_chi[0].u_partner.tx_credit[0] != 0) begin
      error($sformatf("partner kept %0d REQ credits", g_chi[0].u_partner.tx_credit[0]));
    end

    murphi_chi_released = 1'b1;
    chi_knob_withhold_dat[0] = 1'b0;
    foreach (tickets[i]) begin
      string what = $sformatf("ReadNoSnp %0d%s", i, i % 3 == 0 ? " to alias 3" : "");
      murphi_chi_finish(tickets[i], what);
      if (i % 3 == 0) begin
        if (g_chi[0].u_partner.completion_error(tickets[i]) != cmg_chi_partner_pkg::RespErrNonData)
          error($sformatf("%s not completed with NDERR", what));
      end else begin
        murphi_chi_expect_ok(tickets[i], what);
        value = g_chi[0].u_partner.returned_value(tickets[i]);
        if (value != Value) error($sformatf("%s returned %h, expected %h", what, value, Value));
      end
    end
    if (murphi_chi_first_credit != 0 && murphi_chi_first_credit < murphi_chi_first_data) begin
      error($sformatf(
            "REQ credit at cycle %0d before CompData at %0d",
            murphi_chi_first_credit,
            murphi_chi_first_data
            ));
    end
    murphi_chi_watch = 1'b0;
  endtask

  // ISSUE_ANY_READY: a younger request issued past an older one whose data is not in

  task automatic test_murphi_chi_issue_any_ready();
    logic [6:0] older[3] = '{
        cmg_chi_partner_pkg::ReqWriteNoSnpPtl,
        cmg_chi_partner_pkg::ReqAtomicStore,
        cmg_chi_partner_pkg::ReqAtomicLoad
    };
    logic [6:0] younger[4] = '{
        cmg_chi_partner_pkg::ReqReadNoSnp,
        cmg_chi_partner_pkg::ReqWriteNoSnpPtl,
        cmg_chi_partner_pkg::ReqAtomicStore,
        cmg_chi_partner_pkg::ReqAtomicLoad
    };

    murphi_chi_relink(15, 1'b0, 1'b0);

    foreach (older[i]) begin
      foreach (younger[j]) begin
        int unsigned word = 64 + 4 * i + j;
        logic [63:0] start_value = 64'h1000_0000_0000_0000 + 64'(word) * 64'h100;
        logic [63:0] operand_older = 64'h0505_0000_0000_0000 + 64'(word);
        logic [63:0] operand_younger = 64'h0000_0000_0707_0000 + 64'(word);
        logic [63:0] expected = start_value;
        logic [63:0] want_older;
        logic [63:0] want_younger;
        logic [63:0] value;
        longint unsigned done_cycle;
        murphi_chi_request_t request;
        cmg_chi_partner_pkg::chi_record_t first;
        cmg_chi_partner_pkg::chi_record_t second;
        int unsigned ticket_older;
        int unsigned ticket_younger;
        string what = $sformatf(
            "%s then %s at word %0d", murphi_chi_name(older[i]), murphi_chi_name(younger[j]), word
        );

        murphi_chi_write_word(word, start_value);
        want_older = murphi_chi_apply(older[i], operand_older, expected);
        want_younger = murphi_chi_apply(younger[j], operand_younger, expected);

        // both REQ flits back to back, the older request's data held
        request = murphi_chi_request(older[i], word, operand_older);
        request.hold_data = 1'b1;
        ticket_older = g_chi[0].u_partner.start(request);
        ticket_younger =
            g_chi[0].u_partner.start(murphi_chi_request(younger[j], word, operand_younger));
        wait_cycles(96);
        first  = g_chi[0].u_partner.records[ticket_older];
        second = g_chi[0].u_partner.records[ticket_younger];
        if (first.request_cycle == 0 || second.request_cycle != first.request_cycle + 1) begin
          error($sformatf(
                "%s: REQ flits at %0d and %0d", what, first.request_cycle, second.request_cycle));
        end
        if (second.comp_count != 0 || second.read_count != 0) begin
          error($sformatf("%s: younger request completed before the older one's data", what));
        end

        g_chi[0].u_partner.release_data(ticket_older);
        murphi_chi_finish(ticket_older, what);
        murphi_chi_finish(ticket_younger, what);
        murphi_chi_expect_ok(ticket_older, what);
        murphi_chi_expect_ok(ticket_younger, what);
        first = g_chi[0].u_partner.records[ticket_older];
        second = g_chi[0].u_partner.records[ticket_younger];
        done_cycle = second.comp_count != 0 ? second.comp_cycle : second.read_cycle;
        if (done_cycle <= first.data_last_cycle) begin
          error(
              $sformatf(
              "%s: younger done at %0d, older data at %0d", what, done_cycle, first.data_last_cycle
              ));
        end

        // values of request order
        value = g_chi[0].u_partner.returned_value(ticket_older);
        if (murphi_chi_returns_data(older[i]) && value != want_older) begin
          error($sformatf("%s: older returned %h, expected %h", what, value, want_older));
        end
        value = g_chi[0].u_partner.returned_value(ticket_younger);
        if (murphi_chi_returns_data(younger[j]) && value != want_younger) begin
          error($sformatf("%s: younger returned %h, expected %h", what, value, want_younger));
        end
        murphi_chi_read_word(word, value);
        if (value != expected) error($sformatf("%s: word %h, expected %h", what, value, expected));
      end
    end
  endtask

  // A CHI ReadNoSnp is sent among tile ADDs on its word and chi_rst_ni is pulsed a sweep of
  // cycles after its REQ flit, so the reset meets the read before its issue, inside the AMO
  // unit or with its answer in the entry. A new ReadNoSnp follows as soon as the link is up,
  // in some passes behind a refused request that takes and frees the old entry first. Its
  // value must count every ADD that had finished before it was sent, which a stale answer from
  // the old read would not. Returns whether CHI_OP counted the old read.
  task automatic murphi_chi_stale_pass(int unsigned word, int unsigned pulses, int unsigned lead,
                                       int unsigned offset, bit refused_first, output bit counted);
    logic [31:0] operations_before;
    logic [31:0] operations_after;
    int unsigned old_ticket;
    int unsigned refused_ticket;
    int unsigned new_ticket;
    int unsigned floor;
    int unsigned ceiling;
    logic [63:0] value;
    string what = $sformatf("ReadNoSnp after %0d pulses at offset %0d", pulses, offset);

    read_counter(0, CntChiOp, operations_before);

    // tile ADDs, the old read among them
    for (int unsigned t = 0; t < 8; t++) begin
      automatic int unsigned tile = t;
      fork
        murphi_chi_tile_add(tile, 0, word);
      join_none
    end
    wait_cycles(lead);
    old_ticket =
        g_chi[0].u_partner.start(murphi_chi_request(cmg_chi_partner_pkg::ReqReadNoSnp, word));
    for (int unsigned wait_count = 0; wait_count < 2000; wait_count++) begin
      if (g_chi[0].u_partner.records[old_ticket].request_cycle != 0) break;
      @(posedge clk);
    end
    if (g_chi[0].u_partner.records[old_ticket].request_cycle == 0) begin
      error("old ReadNoSnp never sent");
    end

    // each pulse spans three rising edges, the least that the port's synchronizers allow
    wait_cycles(offset);
    for (int unsigned pulse = 0; pulse < pulses; pulse++) begin
      if (pulse != 0) wait_cycles(4);
      chi_reset(0, 3);
    end

    // new read at once, and one more ADD that may land between the two reads
    if (refused_first) begin
      murphi_chi_request_t request;
      request = murphi_chi_request(cmg_chi_partner_pkg::ReqReadNoSnp, word);
      request.addr |= MurphiChiAlias3;
      refused_ticket = g_chi[0].u_partner.start(request);
    end
    floor = murphi_chi_adds_done;
    new_ticket =
        g_chi[0].u_partner.start(murphi_chi_request(cmg_chi_partner_pkg::ReqReadNoSnp, word));
    fork
      murphi_chi_tile_add(8, 1, word);
    join_none

    murphi_chi_finish(new_ticket, what);
    murphi_chi_expect_ok(new_ticket, what);
    ceiling = murphi_chi_adds_launched;
    value   = g_chi[0].u_partner.returned_value(new_ticket);
    if (value < 64'(floor) || value > 64'(ceiling)) begin
      error($sformatf("%s returned %0d, expected %0d to %0d", what, value, floor, ceiling));
    end
    if (refused_first) murphi_chi_finish(refused_ticket, "refused ReadNoSnp");
    wait fork;

    read_counter(0, CntChiOp, operations_after);
    counted = operations_after - operations_before == 2;
  endtask

  task automatic murphi_chi_stale_sweep(int unsigned word, int unsigned pulses, int unsigned passes,
                                        bit refused_first);
    int unsigned counted_passes = 0;
    murphi_chi_adds_launched = 0;
    murphi_chi_adds_done = 0;
    for (int unsigned pass = 0; pass < passes; pass++) begin
      bit counted;
      murphi_chi_stale_pass(word, pulses, $urandom_range(48, 0), pass * 2,
                            refused_first && pass % 2 == 1, counted);
      counted_passes += counted;
    end
    $display("%0d chi_rst_ni pulses: old ReadNoSnp counted in CHI_OP in %0d of %0d passes", pulses,
             counted_passes, passes);
  endtask

  // GEN_NOT_CHECKED: the drain wait keeps a new entry from meeting an old answer, so the
  // generation check cannot be isolated at the pins and the pass runs with one pulse
  task automatic test_murphi_chi_gen_not_checked();
    murphi_chi_stale_sweep(42, 1, 16, 1'b1);
  endtask

  // NO_DRAIN_WAIT: two pulses as in the trace, and eight, which bring the 3-bit generation
  // back to the old read's value
  task automatic test_murphi_chi_no_drain_wait();
    murphi_chi_stale_sweep(43, 2, 10, 1'b0);
    murphi_chi_stale_sweep(44, 8, 10, 1'b1);
  endtask

  // NO_TX_REACTIVATION: both links stopped with DBIDResp owed

  task automatic test_murphi_chi_no_tx_reactivation();
    localparam int unsigned Word = 45;
    localparam logic [63:0] Value = 64'h7a7a_0000_0000_0045;
    int unsigned write_ticket;
    int unsigned read_ticket;
    int unsigned deactivations;
    int unsigned activations;
    logic [63:0] value;
    bit stopped = 1'b0;

    // the port holds no TXRSP or TXDAT credit, so it cannot answer before the deactivation
    murphi_chi_relink(15, 1'b1, 1'b1);
    write_ticket = g_chi[0].u_partner.start(
        murphi_chi_request(cmg_chi_partner_pkg::ReqWriteNoSnpPtl, Word, Value));
    read_ticket =
        g_chi[0].u_partner.start(murphi_chi_request(cmg_chi_partner_pkg::ReqReadNoSnp, Word));

    // partner link down in the cycle after the read's REQ flit, and kept down
    for (int unsigned wait_count = 0; wait_count < 2000; wait_count++) begin
      @(negedge clk);
      if (g_chi[0].u_partner.records[read_ticket].request_cycle != 0) break;
    end
    deactivations = g_chi[0].u_partner.rx_deactivations;
    activations   = g_chi[0].u_partner.rx_activations;
    g_chi[0].u_partner.tx_deactivate();
    chi_knob_tx_hold[0] = 1'b1;

    // the port follows, with the write's DBIDResp and the read's CompData owed
    for (int unsigned wait_count = 0; wait_count < 2000 && !stopped; wait_count++) begin
      @(posedge clk);
      stopped = g_chi[0].u_partner.rx_deactivations != deactivations;
    end
    if (!stopped) error("port transmit link did not follow the partner's deactivation");
    if (g_chi[0].u_partner.records[write_ticket].dbid_count != 0) begin
      error("DBIDResp sent before the deactivation, so the trace's state was not reached");
    end
    chi_knob_withhold_rsp[0] = 1'b0;
    chi_knob_withhold_dat[0] = 1'b0;

    murphi_chi_finish(write_ticket, "WriteNoSnpPtl");
    murphi_chi_finish(read_ticket, "ReadNoSnp");
    murphi_chi_expect_ok(write_ticket, "WriteNoSnpPtl");
    murphi_chi_expect_ok(read_ticket, "ReadNoSnp");
    if (g_chi[0].u_partner.rx_activations == activations) begin
      error("port did not raise TXLINKACTIVEREQ again");
    end
    value = g_chi[0].u_partner.returned_value(read_ticket);
    if (value != Value) error($sformatf("ReadNoSnp returned %h, expected %h", value, Value));
    chi_knob_tx_hold[0] = 1'b0;
  endtask
