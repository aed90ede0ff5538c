`define WAIT_FOR(WHAT, LIMIT, CONDITION) \
  begin \
    int unsigned waited = 0; \
    while (!(CONDITION) && waited < (LIMIT)) begin \
      @(posedge clk); \
      waited++; \
    end \
    if (!(CONDITION)) fail($sformatf("%s not reached in %0d cycles", WHAT, LIMIT)); \
  end

module tb_chi_bfm;
  import cmg_chi_partner_pkg::*;

  localparam int unsigned ReqFlitW = 148;
  localparam int unsigned RspFlitW = 73;
  localparam int unsigned DatFlitW = 388;
  localparam logic [ChiNodeIdW-1:0] RequesterNid = 11'h031;

  logic clk = 1'b0;
  logic chi_rst_n = 1'b0;

  always #5 clk = ~clk;

  // partner to subordinate
  logic partner_sactive;
  logic sub_sactive;
  logic partner_tx_req;
  logic sub_rx_ack;
  logic sub_tx_req;
  logic partner_rx_ack;
  logic req_pend;
  logic req_valid;
  logic [ReqFlitW-1:0] req_flit;
  logic req_credit;
  logic wdat_pend;
  logic wdat_valid;
  logic [DatFlitW-1:0] wdat_flit;
  logic wdat_credit;
  logic rsp_pend;
  logic rsp_valid;
  logic [RspFlitW-1:0] rsp_flit;
  logic rsp_credit;
  logic rdat_pend;
  logic rdat_valid;
  logic [DatFlitW-1:0] rdat_flit;
  logic rdat_credit;

  cmg_chi_partner u_partner (
      .clk_i(clk),
      .chi_rst_ni(chi_rst_n),
      .txsactive_o(partner_sactive),
      .rxsactive_i(sub_sactive),
      .txlinkactivereq_o(partner_tx_req),
      .txlinkactiveack_i(sub_rx_ack),
      .rxlinkactivereq_i(sub_tx_req),
      .rxlinkactiveack_o(partner_rx_ack),
      .txreqflitpend_o(req_pend),
      .txreqflitv_o(req_valid),
      .txreqflit_o(req_flit),
      .txreqlcrdv_i(req_credit),
      .txdatflitpend_o(wdat_pend),
      .txdatflitv_o(wdat_valid),
      .txdatflit_o(wdat_flit),
      .txdatlcrdv_i(wdat_credit),
      .rxrspflitpend_i(rsp_pend),
      .rxrspflitv_i(rsp_valid),
      .rxrspflit_i(rsp_flit),
      .rxrsplcrdv_o(rsp_credit),
      .rxdatflitpend_i(rdat_pend),
      .rxdatflitv_i(rdat_valid),
      .rxdatflit_i(rdat_flit),
      .rxdatlcrdv_o(rdat_credit)
  );

  tb_chi_bfm_sub u_sub (
      .clk_i(clk),
      .chi_rst_ni(chi_rst_n),
      .txsactive_o(sub_sactive),
      .rxsactive_i(partner_sactive),
      .txlinkactivereq_o(sub_tx_req),
      .txlinkactiveack_i(partner_rx_ack),
      .rxlinkactivereq_i(partner_tx_req),
      .rxlinkactiveack_o(sub_rx_ack),
      .rxreqflitpend_i(req_pend),
      .rxreqflitv_i(req_valid),
      .rxreqflit_i(req_flit),
      .rxreqlcrdv_o(req_credit),
      .rxdatflitpend_i(wdat_pend),
      .rxdatflitv_i(wdat_valid),
      .rxdatflit_i(wdat_flit),
      .rxdatlcrdv_o(wdat_credit),
      .txrspflitpend_o(rsp_pend),
      .txrspflitv_o(rsp_valid),
      .txrspflit_o(rsp_flit),
      .txrsplcrdv_i(rsp_credit),
      .txdatflitpend_o(rdat_pend),
      .txdatflitv_o(rdat_valid),
      .txdatflit_o(rdat_flit),
      .txdatlcrdv_i(rdat_credit)
  );

  string test_name = "link";
  localparam logic [6:0] CombinedOpcodes[8] = '{
      ReqWriteNoSnpFullCleanSh,
      ReqWriteNoSnpFullCleanInv,
      ReqWriteNoSnpFullCleanShPerSep,
      ReqWriteNoSnpPtlCleanSh,
      ReqWriteNoSnpPtlCleanInv,
      ReqWriteNoSnpPtlCleanShPerSep,
      ReqWriteNoSnpPtlCleanInvPoPA,
      ReqWriteNoSnpFullCleanInvPoPA
  };
  int unsigned seed = 1;
  int unsigned failures = 0;
  int unsigned operations = 0;
  logic [11:0] txn_counter = 12'h000;

  // expected contents of the subordinate's line
  logic [7:0] model[64];

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $display("ERROR cycle %0d: %s", u_partner.cycle, text);
  endfunction

  function automatic logic [11:0] new_txn_id();
    txn_counter++;
    return txn_counter;
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_link(bit running, int unsigned limit);
    int unsigned waited = 0;
    while ((running ? !u_partner.link_running() : !u_partner.link_stopped()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited == limit) begin
      fail($sformatf("link not %s after %0d cycles", running ? "running" : "stopped", limit));
      dump_state();
    end
  endtask

  task automatic wait_done(int unsigned ticket, int unsigned limit = 20000);
    int unsigned waited = 0;
    while (!u_partner.records[ticket].done && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!u_partner.records[ticket].done) fail($sformatf("ticket %0d not done", ticket));
  endtask

  // expected outcome, kept by the test apart from the subordinate

  function automatic logic [63:0] model_get(int unsigned base, int unsigned bytes, logic endian);
    logic [63:0] value = '0;
    for (int unsigned index = 0; index < bytes; index++) begin
      int unsigned offset = endian ? bytes - 1 - index : index;
      value[8*index+:8] = model[base+offset];
    end
    return value;
  endfunction

  function automatic void model_put(int unsigned base, int unsigned bytes, logic endian,
                                    logic [63:0] value);
    for (int unsigned index = 0; index < bytes; index++) begin
      int unsigned offset = endian ? bytes - 1 - index : index;
      model[base+offset] = value[8*index+:8];
    end
  endfunction

  function automatic longint signed as_signed(logic [63:0] value, int unsigned bytes);
    longint signed result = longint'(value);
    if (bytes < 8 && value[8*bytes-1]) result = result - (longint'(1) << (8 * bytes));
    return result;
  endfunction

  function automatic logic [63:0] apply(logic [2:0] operation, logic [63:0] old,
                                        logic [63:0] operand, int unsigned bytes);
    logic [63:0] mask = bytes == 8 ? 64'hffff_ffff_ffff_ffff : (64'd1 << (8 * bytes)) - 64'd1;
    logic [63:0] result;
    case (operation)
      AtomicAdd: result = old + operand;
      AtomicClr: result = old & ~operand;
      AtomicEor: result = old ^ operand;
      AtomicSet: result = old | operand;
      AtomicSmax: result = as_signed(old, bytes) >= as_signed(operand, bytes) ? old : operand;
      AtomicSmin: result = as_signed(old, bytes) <= as_signed(operand, bytes) ? old : operand;
      AtomicUmax: result = old >= operand ? old : operand;
      default: result = old <= operand ? old : operand;
    endcase
    return result & mask;
  endfunction

  // issues one request, waits for it and checks the outcome against the model
  task automatic run_checked(chi_request_t request);
    int unsigned ticket;
    int unsigned bytes = size_bytes(request.size);
    int unsigned base = int'(request.addr[5:0]) & ~(bytes - 1);
    logic [63:0] expected = '0;
    bit returns_value = 1'b0;
    if (request.opcode == ReqReadNoSnp || request.opcode == ReqReadNoSnpSep) begin
      expected = model_get(int'(request.addr[5:0]), bytes, 1'b0);
      returns_value = 1'b1;
    end else if (request.opcode == ReqWriteNoSnpPtl && !request.cancel) begin
      for (int unsigned lane = 0; lane < ChiBeW; lane++) begin
        if (request.byte_enable[0][lane])
          model[32*request.addr[5]+lane] = request.data[0][8*lane+:8];
      end
    end else if (request.opcode == ReqAtomicCompare) begin
      int unsigned half = bytes / 2;
      int unsigned target = int'(request.addr[5:0]) & ~(half - 1);
      logic [63:0] compare = take_value(ChiAddrW'(target), half, request.endian, request.data[0]);
      logic [63:0] swap = take_value(
          ChiAddrW'(target ^ half), half, request.endian, request.data[0]
      );
      expected = model_get(target, half, request.endian);
      if (expected == compare) model_put(target, half, request.endian, swap);
      returns_value = 1'b1;
    end else if (is_atomic(request.opcode)) begin
      logic [63:0] operand = take_value(request.addr, bytes, request.endian, request.data[0]);
      expected = model_get(base, bytes, request.endian);
      if (request.opcode == ReqAtomicSwap) model_put(base, bytes, request.endian, operand);
      else
        model_put(base, bytes, request.endian, apply(request.opcode[2:0], expected, operand, bytes
                  ));
      returns_value = request.opcode[6:3] != 4'b0101;
    end
    ticket = u_partner.start(request);
    wait_done(ticket);
    operations++;
    if (u_partner.records[ticket].aborted) fail($sformatf("ticket %0d aborted", ticket));
    if (u_partner.completion_error(ticket) != RespErrOk) begin
      fail($sformatf(
           "%s answered with RespErr %0d",
           opcode_name(
               request.opcode
           ),
           u_partner.completion_error(
               ticket
           )
           ));
    end
    if (returns_value && u_partner.returned_value(ticket) !== expected) begin
      fail($sformatf(
           "%s at 0x%0h size %0d endian %0d returned 0x%0h, expected 0x%0h",
           opcode_name(
               request.opcode
           ),
           request.addr,
           bytes,
           request.endian,
           u_partner.returned_value(
               ticket
           ),
           expected
           ));
    end
  endtask

  // a random operation on the 8-byte word that this thread owns
  function automatic chi_request_t random_request(int unsigned word);
    logic [ChiAddrW-1:0] addr = ChiAddrW'(8 * word);
    logic [11:0] txn_id = new_txn_id();
    logic endian = $urandom_range(1, 0);
    logic [63:0] operand = {$urandom, $urandom};
    chi_request_t request;
    case ($urandom_range(
        7, 0
    ))
      0, 1: begin
        logic [2:0] size = $urandom_range(1, 0) ? Size8 : Size4;
        logic [2:0] operation = $urandom_range(7, 0);
        if (size == Size4) addr[2] = $urandom_range(1, 0);
        request = u_partner.atomic_request(
            $urandom_range(
                1, 0
            ) ? ReqAtomicLoad | operation : ReqAtomicStore | operation,
            txn_id,
            addr,
            size,
            endian,
            operand
        );
      end
      2: begin
        logic [2:0] size = $urandom_range(1, 0) ? Size8 : Size4;
        if (size == Size4) addr[2] = $urandom_range(1, 0);
        request = u_partner.atomic_request(ReqAtomicSwap, txn_id, addr, size, endian, operand);
      end
      3: begin
        logic [63:0] current;
        addr[2] = $urandom_range(1, 0);
        current = model_get(int'(addr[5:0]), 4, endian);
        request = u_partner.atomic_request(
            ReqAtomicCompare,
            txn_id,
            addr,
            Size8,
            endian,
            $urandom_range(
                1, 0
            ) ? current : operand,
            {
              $urandom, $urandom
            }
        );
      end
      4, 5: begin
        logic [2:0] size = 3'($urandom_range(3, 0));
        addr[2:0] = 3'($urandom_range(7, 0)) & ~3'((1 << size) - 1);
        request =
            u_partner.read_request(txn_id, addr, size, $urandom_range(3, 0) == 0 ? 2'b01 : 2'b00);
        if ($urandom_range(3, 0) == 0) begin
          request.return_nid = RequesterNid;
          request.return_txn_id = 12'h800 | txn_id;
        end
      end
      6: begin
        request = u_partner.write_request(txn_id, addr, Size8, operand, 8'($urandom));
        if ($urandom_range(3, 0) == 0) begin
          request.do_dwt = 1'b1;
          request.return_nid = RequesterNid;
          request.return_txn_id = 12'h800 | txn_id;
        end
      end
      default: begin
        request = u_partner.new_request(
            $urandom_range(
                1, 0
            ) ? ReqCleanShared : ReqCleanInvalid,
            txn_id,
            addr & ~ChiAddrW'(63),
            Size64
        );
      end
    endcase
    request.data_delay = $urandom_range(3, 0) == 0 ? $urandom_range(6, 0) : 0;
    return request;
  endfunction

  // the outer fork keeps wait fork from waiting for the watchdog
  task automatic traffic(int unsigned threads, int unsigned per_thread);
    fork
      begin
        for (int unsigned thread = 0; thread < threads; thread++) begin
          fork
            automatic int unsigned word = thread;
            begin
              for (int unsigned count = 0; count < per_thread; count++)
              run_checked(random_request(word));
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  task automatic check_line();
    chi_request_t request = u_partner.read_request(new_txn_id(), '0, Size64);
    int unsigned  ticket = u_partner.start(request);
    wait_done(ticket);
    for (int unsigned lane = 0; lane < 64; lane++) begin
      logic [7:0] seen = u_partner.records[ticket].read_data[lane/32][8*(lane%32)+:8];
      if (seen !== model[lane])
        fail($sformatf("line byte %0d is 0x%0h, expected 0x%0h", lane, seen, model[lane]));
    end
  endtask

  task automatic randomize_knobs();
    u_partner.turnaround_min = $urandom_range(4, 1);
    u_partner.turnaround_max = u_partner.turnaround_min + $urandom_range(6, 0);
    u_partner.rsp_credits = $urandom_range(15, 1);
    u_partner.dat_credits = $urandom_range(15, 1);
    u_partner.credit_stall_percent = $urandom_range(30, 0);
    u_partner.req_gap_max = $urandom_range(2, 0);
    u_partner.dat_gap_max = $urandom_range(2, 0);
    u_partner.handshake_delay_max = $urandom_range(4, 0);
    u_partner.pend_always = $urandom_range(1, 0);
    u_sub.exec_delay_max = $urandom_range(4, 0);
    u_sub.send_gap_max = $urandom_range(2, 0);
    u_sub.handshake_delay_max = $urandom_range(4, 0);
    u_sub.req_entries = $urandom_range(8, 2);
    u_sub.dat_buffers = $urandom_range(8, 1);
    $display("knobs: turnaround %0d-%0d, credits rsp %0d dat %0d, stall %0d%%, sub entries %0d",
             u_partner.turnaround_min, u_partner.turnaround_max, u_partner.rsp_credits,
             u_partner.dat_credits, u_partner.credit_stall_percent, u_sub.req_entries);
  endtask

  function automatic void dump_state();
    $display(
        "partner: tx_req %0d tx_ack %0d rx_req %0d rx_ack %0d, credits held %0d %0d given %0d %0d",
        u_partner.tx_req_q, sub_rx_ack, sub_tx_req, u_partner.rx_ack_q, u_partner.tx_credit[0],
        u_partner.tx_credit[1], u_partner.rx_credit[0], u_partner.rx_credit[1]);
    $display("partner: %0d requests and %0d data flits queued, %0d open, cycle %0d",
             u_partner.req_queue.size(), u_partner.dat_queue.size(), u_partner.open_tickets.size(),
             u_partner.cycle);
    foreach (u_partner.open_tickets[index]) begin
      chi_record_t record = u_partner.records[u_partner.open_tickets[index]];
      $display("  open %s TxnID 0x%0h: dbid %0d comp %0d read %0d receipt %0d data sent %0d",
               opcode_name(record.request.opcode), record.request.txn_id, record.dbid_count,
               record.comp_count, record.read_count, record.receipt_count, record.data_sent);
    end
    $display(
        "subordinate: credits held %0d %0d given %0d %0d, %0d busy, %0d RSP and %0d DAT queued",
        u_sub.tx_credit[0], u_sub.tx_credit[1], u_sub.rx_credit[0], u_sub.rx_credit[1],
        u_sub.busy_entries(), u_sub.rsp_queue.size(), u_sub.dat_queue.size());
  endfunction

  // tests

  task automatic test_link();
    cycles(50);
    if (u_partner.tx_activations != 0 || u_partner.rx_activations != 0)
      fail("link came up with no work");

    // the subordinate starts activation, then leaves when idle
    u_sub.activate_now = 1'b1;
    wait_link(1'b1, 100);
    u_sub.idle_deact   = 20;
    u_sub.activate_now = 1'b0;
    wait_link(1'b0, 300);

    // the partner starts it for a request
    run_checked(u_partner.read_request(new_txn_id(), 48'h8, Size8));
    u_sub.idle_deact = 0;

    // deactivation and reactivation at chosen times
    for (int unsigned round = 0; round < 10; round++) begin
      u_partner.handshake_delay_max = round % 4;
      u_sub.handshake_delay_max = (round + 2) % 4;
      u_partner.tx_hold = 1'b1;
      u_partner.tx_deactivate();
      wait_link(1'b0, 300);
      cycles(round * 3);
      u_partner.tx_hold = 1'b0;
      run_checked(u_partner.atomic_request(
                  ReqAtomicLoad | AtomicAdd, new_txn_id(), 48'h10, Size8, round[0], 64'(round + 1)
                  ));
      run_checked(u_partner.new_request(ReqMakeInvalid, new_txn_id(), 48'h0, Size64));
    end
    if (u_partner.tx_deactivations < 10 || u_partner.rx_deactivations < 10) begin
      fail($sformatf(
           "only %0d and %0d deactivations", u_partner.tx_deactivations, u_partner.rx_deactivations
           ));
    end
    check_line();
  endtask

  task automatic test_traffic();
    randomize_knobs();
    traffic(4, 60);
    randomize_knobs();
    u_partner.withhold_rsp = 1'b1;
    fork
      traffic(4, 30);
      begin
        cycles(200);
        u_partner.withhold_rsp = 1'b0;
        u_partner.withhold_dat = 1'b1;
        cycles(200);
        u_partner.withhold_dat = 1'b0;
      end
    join
    check_line();
  endtask

  task automatic test_deact();
    int unsigned tickets[$];
    u_sub.exec_delay_max = 40;
    for (int unsigned word = 0; word < 6; word++) begin
      chi_request_t request = u_partner.atomic_request(
          ReqAtomicLoad | AtomicEor, new_txn_id(), ChiAddrW'(8 * word), Size8, 1'b0, 64'hff
      );
      model_put(8 * word, 8, 1'b0, model_get(8 * word, 8, 1'b0) ^ 64'hff);
      tickets.push_back(u_partner.start(request));
    end

    // down with every transaction still open, while the subordinate owes responses
    `WAIT_FOR("first DBIDResp", 200, u_partner.records[tickets[0]].dbid_count != 0)
    u_partner.tx_hold = 1'b1;
    u_partner.tx_deactivate();
    foreach (tickets[index]) wait_done(tickets[index]);
    u_partner.tx_hold = 1'b0;
    if (u_partner.tx_deactivations == 0) fail("no deactivation");

    // random deactivations of both sides under traffic
    randomize_knobs();
    u_partner.deact_per_mille = 30;
    u_partner.deact_min = 4;
    u_partner.deact_max = 40;
    u_sub.idle_deact = 12;
    traffic(4, 50);
    u_partner.deact_per_mille = 0;
    u_sub.idle_deact = 0;
    $display("deactivations: partner %0d, port side %0d", u_partner.tx_deactivations,
             u_partner.rx_deactivations);
    if (u_partner.tx_deactivations < 5 || u_partner.rx_deactivations < 5)
      fail("too few deactivations");
    check_line();
  endtask

  task automatic test_reverse();
    chi_request_t first;
    chi_request_t second;
    int unsigned first_ticket;
    int unsigned second_ticket;
    logic [1:0][ChiDataW-1:0] line;

    // two writes to one word, the second's data sent first
    first = u_partner.write_request(new_txn_id(), 48'h18, Size8, 64'h1111_1111_1111_1111, 8'hff);
    second = u_partner.write_request(new_txn_id(), 48'h18, Size8, 64'h2222_2222_2222_2222, 8'h0f);
    first.hold_data = 1'b1;
    second.hold_data = 1'b1;
    first_ticket = u_partner.start(first);
    second_ticket = u_partner.start(second);
    `WAIT_FOR(
        "both DBIDResp", 200,
        u_partner.records[second_ticket].dbid_count != 0 && u_partner.records[first_ticket].dbid_count != 0)
    u_partner.release_data(second_ticket);
    cycles(20);
    if (u_partner.records[second_ticket].done)
      fail("second write completed before the first had data");
    u_partner.release_data(first_ticket);
    wait_done(first_ticket);
    wait_done(second_ticket);
    model_put(8'h18, 8, 1'b0, 64'h1111_1111_2222_2222);
    run_checked(u_partner.read_request(new_txn_id(), 48'h18, Size8));

    // a whole line with its two data flits in reverse order
    for (int unsigned lane = 0; lane < 64; lane++) begin
      line[lane/32][8*(lane%32)+:8] = 8'(lane * 7 + 3);
      model[lane] = 8'(lane * 7 + 3);
    end
    first = u_partner.line_write_request(ReqWriteNoSnpFull, new_txn_id(), 48'h0, line, '1);
    first.reverse = 1'b1;
    run_checked(first);
    check_line();

    // a two-flit partial write, reversed, with every other byte enabled
    second = u_partner.line_write_request(ReqWriteNoSnpPtl, new_txn_id(), 48'h0, ~line,
                                          {2{32'h5555_5555}});
    second.reverse = 1'b1;
    for (int unsigned lane = 0; lane < 64; lane += 2) model[lane] = ~model[lane];
    run_checked(second);
    check_line();

    // endianness: memory bytes 00 00 00 ff plus 1, big-endian, must give 00 00 01 00
    model_put(8'h20, 4, 1'b1, 64'h0000_00ff);
    run_checked(u_partner.write_request(new_txn_id(), 48'h20, Size4, 64'hff00_0000, 8'h0f));
    run_checked(u_partner.atomic_request(
                ReqAtomicStore | AtomicAdd, new_txn_id(), 48'h20, Size4, 1'b1, 64'h1));
    if (model_get(8'h20, 4, 1'b0) != 64'h0001_0000) fail("big-endian ADD in the model");
    run_checked(u_partner.read_request(new_txn_id(), 48'h20, Size4));

    // 16-byte compares in both endians
    for (int unsigned endian = 0; endian < 2; endian++) begin
      logic [63:0] current = model_get(8'h28, 8, endian[0]);
      run_checked(u_partner.atomic_request(
                  ReqAtomicCompare,
                  new_txn_id(),
                  48'h28,
                  Size16,
                  endian[0],
                  current,
                  64'h0123_4567_89ab_cdef
                  ));
      run_checked(u_partner.atomic_request(
                  ReqAtomicCompare, new_txn_id(), 48'h28, Size16, endian[0], 64'h5, 64'h6));
    end

    // direct write transfer, and read data returned to the requester with a ReadReceipt
    first = u_partner.write_request(new_txn_id(), 48'h30, Size8, 64'hfeed_f00d_dead_beef, 8'hff);
    first.do_dwt = 1'b1;
    first.return_nid = RequesterNid;
    first.return_txn_id = 12'h9a5;
    run_checked(first);
    second = u_partner.read_request(new_txn_id(), 48'h30, Size8, 2'b01);
    second.return_nid = RequesterNid;
    second.return_txn_id = 12'h9a6;
    run_checked(second);
    check_line();
  endtask

  // a credit returned exactly the turnaround after the flit that used it
  task automatic test_turnaround();
    int unsigned turnarounds[3] = '{1, 4, 7};
    foreach (turnarounds[round]) begin
      int unsigned turnaround = turnarounds[round];
      int unsigned rsp_start;
      int unsigned dat_start;
      int unsigned tickets[$];
      u_partner.tx_hold = 1'b1;
      u_partner.tx_deactivate();
      wait_link(1'b0, 300);
      u_partner.turnaround_min = turnaround;
      u_partner.turnaround_max = turnaround;
      u_partner.rsp_credits = 1;
      u_partner.dat_credits = 1;
      u_partner.tx_hold = 1'b0;
      u_sub.exec_delay_max = 0;
      u_sub.rsp_sent_cycles.delete();
      u_sub.rsp_credit_cycles.delete();
      u_sub.dat_sent_cycles.delete();
      u_sub.dat_credit_cycles.delete();
      for (int unsigned count = 0; count < 16; count++) begin
        tickets.push_back(u_partner.start(
                          u_partner.new_request(ReqCleanShared, new_txn_id(), 48'h0, Size64)));
        tickets.push_back(u_partner.start(u_partner.read_request(new_txn_id(), 48'h8, Size8)));
      end
      foreach (tickets[index]) wait_done(tickets[index]);
      for (int unsigned index = 0; index + 1 < u_sub.rsp_credit_cycles.size(); index++) begin
        if (u_sub.rsp_credit_cycles[index+1] - u_sub.rsp_sent_cycles[index] != turnaround) begin
          fail($sformatf(
               "RSP credit %0d cycles after its flit, turnaround %0d",
               u_sub.rsp_credit_cycles[index+1] - u_sub.rsp_sent_cycles[index],
               turnaround
               ));
          break;
        end
      end
      for (int unsigned index = 0; index + 1 < u_sub.dat_credit_cycles.size(); index++) begin
        if (u_sub.dat_credit_cycles[index+1] - u_sub.dat_sent_cycles[index] != turnaround) begin
          fail($sformatf(
               "DAT credit %0d cycles after its flit, turnaround %0d",
               u_sub.dat_credit_cycles[index+1] - u_sub.dat_sent_cycles[index],
               turnaround
               ));
          break;
        end
      end
      if (u_sub.rsp_credit_cycles.size() < 16 || u_sub.dat_credit_cycles.size() < 16)
        fail("too few credits");
      rsp_start = u_sub.rsp_sent_cycles.size();
      dat_start = u_sub.dat_sent_cycles.size();
      $display("turnaround %0d: %0d RSP and %0d DAT flits checked", turnaround, rsp_start,
               dat_start);
    end

    // rate of one RSP flit per cycle at turnaround 4 with the full credit count
    begin
      int unsigned tickets[$];
      longint unsigned span;
      u_partner.tx_hold = 1'b1;
      u_partner.tx_deactivate();
      wait_link(1'b0, 300);
      u_partner.tx_hold = 1'b0;
      u_partner.turnaround_min = 4;
      u_partner.turnaround_max = 4;
      u_partner.rsp_credits = 15;
      u_sub.rsp_sent_cycles.delete();
      for (int unsigned count = 0; count < 64; count++) begin
        tickets.push_back(u_partner.start(
                          u_partner.new_request(ReqCleanInvalid, new_txn_id(), 48'h0, Size64)));
      end
      foreach (tickets[index]) wait_done(tickets[index]);
      span = u_sub.rsp_sent_cycles[63] - u_sub.rsp_sent_cycles[0] + 1;
      $display("64 Comp flits at turnaround 4 took %0d cycles", span);
      if (span > 80) fail($sformatf("64 Comp flits took %0d cycles", span));
    end
  endtask

  task automatic test_chi_reset();
    int unsigned tickets[$];
    int unsigned after;
    randomize_knobs();
    u_sub.exec_delay_max = 10;
    for (int unsigned count = 0; count < 12; count++) begin
      tickets.push_back(u_partner.start(
                        u_partner.atomic_request(
                            ReqAtomicLoad | AtomicAdd,
                            new_txn_id(),
                            ChiAddrW'(8 * (count % 8)),
                            Size8,
                            1'b0,
                            64'h1)
                        ));
    end
    `WAIT_FOR("some completions", 2000, u_partner.completed >= 3)
    @(negedge clk);
    chi_rst_n = 1'b0;
    cycles(1);
    after = u_partner.start(u_partner.read_request(new_txn_id(), 48'h0, Size8));
    cycles(4);
    @(negedge clk);
    chi_rst_n = 1'b1;
    wait_done(after);
    foreach (tickets[index]) begin
      if (!u_partner.records[tickets[index]].done)
        fail($sformatf("ticket %0d left open by reset", tickets[index]));
    end
    if (u_partner.aborted_count == 0) fail("reset aborted nothing");
    $display("reset: %0d completed and %0d aborted; first request after reset sent in cycle %0d",
             u_partner.completed, u_partner.aborted_count, u_partner.records[after].request_cycle);

    // the subordinate's words are not reset, so the test learns them by reading
    for (int unsigned lane = 0; lane < 64; lane += 8) begin
      chi_request_t request = u_partner.read_request(new_txn_id(), ChiAddrW'(lane), Size8);
      int unsigned  ticket = u_partner.start(request);
      wait_done(ticket);
      model_put(lane, 8, 1'b0, u_partner.returned_value(ticket));
    end
    traffic(4, 20);
    check_line();
  endtask

  // the partner must report every planted fault of the subordinate
  int unsigned log_mark = 0;

  task automatic expect_violation(string prefix, int unsigned limit = 400);
    int unsigned waited = 0;
    bit found = 1'b0;
    while (!found && waited < limit) begin
      @(posedge clk);
      waited++;
      for (int unsigned index = log_mark; index < u_partner.violation_log.size(); index++) begin
        string text = u_partner.violation_log[index];
        if (text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix) found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("no violation \"%s\" reported", prefix));
      dump_state();
    end else $display("reported as expected: %s", prefix);
    cycles(20);
    log_mark = u_partner.violation_log.size();
  endtask

  // the flows of the other opcodes that the port answers
  task automatic test_other();
    chi_request_t request;
    int unsigned ticket;
    logic [1:0][ChiDataW-1:0] line;
    for (int unsigned lane = 0; lane < 64; lane++) line[lane/32][8*(lane%32)+:8] = 8'(lane + 1);

    request = u_partner.read_request(new_txn_id(), 48'h8, Size8, 2'b01);
    request.opcode = ReqReadNoSnpSep;
    u_partner.set_flow(request);
    run_checked(request);
    run_checked(u_partner.new_request(ReqPrefetchTgt, new_txn_id(), 48'h0, Size64));
    run_checked(u_partner.new_request(ReqPcrdReturn, new_txn_id(), 48'h0, Size64));

    request = u_partner.new_request(ReqCleanSharedPersistSep, new_txn_id(), 48'h0, Size64);
    request.return_nid = RequesterNid;
    request.group_id = 8'h5a;
    run_checked(request);

    foreach (CombinedOpcodes[index]) begin
      request = u_partner.line_write_request(CombinedOpcodes[index], new_txn_id(), 48'h0, line, '1);
      request.return_nid = RequesterNid;
      request.group_id = 8'(index);
      request.reverse = index[0];
      ticket = u_partner.start(request);
      wait_done(ticket);
      if (u_partner.records[ticket].comp_cmo_count != 1 ||
          u_partner.records[ticket].persist_count != int'(request.expect_persist)) begin
        fail($sformatf(
             "%s: CompCMO %0d, Persist %0d",
             opcode_name(
                 request.opcode
             ),
             u_partner.records[ticket].comp_cmo_count,
             u_partner.records[ticket].persist_count
             ));
      end
    end
    for (int unsigned lane = 0; lane < 64; lane++) model[lane] = 8'(lane + 1);
    check_line();

    request = u_partner.write_request(new_txn_id(), 48'h10, Size8, 64'h1, 8'hff);
    request.cancel = 1'b1;
    run_checked(request);
    request = u_partner.line_write_request(ReqWriteNoSnpDef, new_txn_id(), 48'h0, ~line, '1);
    run_checked(request);
    for (int unsigned lane = 0; lane < 64; lane++) model[lane] = ~8'(lane + 1);
    check_line();
    run_checked(u_partner.new_request(ReqWriteNoSnpZero, new_txn_id(), 48'h0, Size64));
    foreach (model[lane]) model[lane] = 8'h00;
    check_line();
  endtask

  task automatic test_checker();
    chi_request_t request;
    int unsigned  ticket;
    u_partner.quiet = 1'b1;

    u_sub.fault_double_dbid = 1'b1;
    ticket = u_partner.start(
        u_partner.atomic_request(
            ReqAtomicStore | AtomicAdd, new_txn_id(), 48'h0, Size8, 1'b0, 64'h1)
    );
    expect_violation("second DBIDResp");

    request = u_partner.atomic_request(ReqAtomicStore | AtomicSet, new_txn_id(), 48'h8, Size8, 1'b0,
                                       64'h1);
    request.data_delay = 30;
    u_sub.fault_comp_before_data = 1'b1;
    ticket = u_partner.start(request);
    expect_violation("Comp for AtomicStore");

    u_sub.fault_no_pend = 1'b1;
    cycles(3);
    ticket = u_partner.start(u_partner.new_request(ReqCleanShared, new_txn_id(), 48'h0, Size64));
    expect_violation("RSP flit without FLITPEND");

    u_sub.fault_wrong_txn_id = 1'b1;
    ticket = u_partner.start(u_partner.new_request(ReqCleanShared, new_txn_id(), 48'h0, Size64));
    expect_violation("RSP opcode 0x4 to");

    // drain the subordinate's RSP credits, then send one flit without a credit
    u_partner.withhold_rsp = 1'b1;
    for (int unsigned count = 0; count < 17; count++) begin
      ticket = u_partner.start(u_partner.new_request(ReqCleanShared, new_txn_id(), 48'h0, Size64));
    end
    `WAIT_FOR("subordinate out of RSP credits", 400,
              u_sub.tx_credit[0] == 0 && u_sub.rsp_queue.size() != 0)
    u_sub.fault_no_credit = 1'b1;
    expect_violation("RSP flit without an L-credit");
    u_partner.withhold_rsp = 1'b0;

    // with nothing owed, the subordinate does not bring the link up again
    `WAIT_FOR("subordinate idle", 400, !u_sub.owed())
    u_sub.fault_link_txn_id = 1'b1;
    u_partner.tx_hold = 1'b1;
    u_partner.tx_deactivate();
    expect_violation("RSP link flit with TxnID");
    wait_link(1'b0, 400);

    u_sub.fault_credit_in_stop = 1'b1;
    expect_violation("REQ L-credit while RXLINKACTIVEACK is low");

    u_sub.fault_ack_before_req = 1'b1;
    u_partner.tx_hold = 1'b0;
    ticket = u_partner.start(u_partner.read_request(new_txn_id(), 48'h0, Size8));
    expect_violation("port raised RXLINKACTIVEACK before its TXLINKACTIVEREQ");

    u_sub.fault_extra_credit = 1'b1;
    u_sub.req_entries = 32;
    expect_violation("REQ L-credits held by the partner reach 16");
    u_sub.req_entries = 8;

    u_sub.fault_link_in_run = 1'b1;
    expect_violation("RSP link flit while TXLINKACTIVEREQ is high");

    u_sub.fault_sactive_low = 1'b1;
    cycles(2);
    ticket = u_partner.start(u_partner.new_request(ReqCleanShared, new_txn_id(), 48'h0, Size64));
    expect_violation("RSP protocol flit while TXSACTIVE is low");
    u_sub.fault_sactive_low = 1'b0;

    u_sub.fault_dwt_target = 1'b1;
    request = u_partner.write_request(new_txn_id(), 48'h0, Size8, 64'h1, 8'hff);
    request.do_dwt = 1'b1;
    request.return_nid = RequesterNid;
    request.return_txn_id = 12'h7f1;
    ticket = u_partner.start(request);
    expect_violation("DBIDResp of WriteNoSnpPtl sent to");

    u_sub.fault_data_id = 1'b1;
    ticket = u_partner.start(u_partner.read_request(new_txn_id(), 48'h0, Size8));
    expect_violation("CompData DataID 2");

    u_sub.fault_receipt = 1'b1;
    ticket = u_partner.start(u_partner.read_request(new_txn_id(), 48'h8, Size8));
    expect_violation("ReadReceipt for ReadNoSnp with Order 0");

    `WAIT_FOR("subordinate idle", 400, !u_sub.owed())
    u_partner.timely_limit = 60;
    u_partner.tx_hold = 1'b1;
    u_sub.fault_no_follow = 1'b1;
    u_partner.tx_deactivate();
    expect_violation("port TX has not followed deactivation");
    u_sub.fault_no_follow  = 1'b0;
    u_partner.timely_limit = 512;
    wait_link(1'b0, 400);

    u_sub.fault_early_ack_drop = 1'b1;
    u_partner.tx_hold = 1'b0;
    ticket = u_partner.start(u_partner.read_request(new_txn_id(), 48'h0, Size8));
    wait_link(1'b1, 400);
    cycles(20);
    u_partner.tx_hold = 1'b1;
    u_partner.tx_deactivate();
    expect_violation("RXLINKACTIVEACK fell with");
    u_partner.tx_hold = 1'b0;

    u_sub.fault_comp_for_load = 1'b1;
    ticket = u_partner.start(u_partner.atomic_request(ReqAtomicLoad | AtomicAdd, new_txn_id(),
                                                      48'h0, Size8, 1'b0, 64'h1));
    expect_violation("Comp for AtomicLoad");

    // last, because the two writes never get their data and block the subordinate
    request = u_partner.write_request(new_txn_id(), 48'h0, Size8, 64'h1, 8'hff);
    request.hold_data = 1'b1;
    ticket = u_partner.start(request);
    `WAIT_FOR("DBIDResp", 200, u_partner.records[ticket].dbid_count != 0)
    u_sub.fault_dbid_reuse = 1'b1;
    request = u_partner.write_request(new_txn_id(), 48'h8, Size8, 64'h2, 8'hff);
    request.hold_data = 1'b1;
    ticket = u_partner.start(request);
    expect_violation("DBID 0x");
    $display("partner reported %0d violations in all", u_partner.violations);
  endtask

  initial begin
    bit expect_violations = 1'b0;
    if ($test$plusargs("trace_link")) u_partner.trace_link = 1'b1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    foreach (model[index]) model[index] = 8'h00;
    u_partner.home_nid = 11'h010;
    u_partner.port_nid = 11'h020;
    u_sub.node_id = 11'h020;
    fork
      begin : watchdog
        repeat (400000) @(posedge clk);
        dump_state();
        $display("TEST FAILED: watchdog");
        $fatal(1);
      end
    join_none
    cycles(5);
    @(negedge clk);
    chi_rst_n = 1'b1;
    cycles(2);
    case (test_name)
      "link": test_link();
      "traffic": test_traffic();
      "deact": test_deact();
      "reverse": test_reverse();
      "turnaround": test_turnaround();
      "chi_reset": test_chi_reset();
      "other": test_other();
      "checker": begin
        test_checker();
        expect_violations = 1'b1;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    cycles(50);
    $display(
        "%0d operations checked, %0d completed, %0d aborted, violations %0d, misuse %0d, subordinate errors %0d",
        operations, u_partner.completed, u_partner.aborted_count, u_partner.violations,
        u_partner.usage_errors, u_sub.errors);
    if (!expect_violations && u_partner.violations != 0) fail("partner reported violations");
    if (u_partner.usage_errors != 0 || u_sub.errors != 0) fail("misuse or subordinate errors");
    if (failures != 0) begin
      $display("TEST FAILED: %0d failures", failures);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
