  import cmg_chi_partner_pkg::*;

  // the windows of all slices sit side by side above this base
  localparam logic [ChiAddrW-1:0] TrafficWindowBase = 48'h0123_4008_0000;
  localparam int unsigned TrafficEntries = 32;

  typedef struct packed {
    logic req_credit;
    logic dat_credit;
    logic rsp_pend;
    logic rsp_valid;
    logic rdat_pend;
    logic rdat_valid;
    logic tx_req;
    logic rx_ack;
    logic sactive;
  } traffic_outputs_t;

  // requests of these tests, started by g_chi_driver at every falling edge so that a request
  // posted after a rising edge reaches the pins after the next one
  bit traffic_pend_always[NumSlices];
  chi_request_t traffic_start_queue[NumSlices][$];
  int unsigned traffic_start_handles[NumSlices][$];
  int unsigned traffic_release_queue[NumSlices][$];
  int unsigned traffic_handles[NumSlices];
  int unsigned traffic_tickets[NumSlices][int unsigned];
  int unsigned traffic_watched[NumSlices][$];
  chi_record_t traffic_records[NumSlices][int unsigned];
  logic [ChiTxnIdW-1:0] traffic_next_txn[NumSlices];

  // pins and partner state as sampled at the falling edge
  traffic_outputs_t traffic_outputs[NumSlices];
  logic traffic_partner_tx_req[NumSlices];
  logic traffic_req_flit_valid[NumSlices];
  int unsigned traffic_partner_req_credits[NumSlices];
  int unsigned traffic_partner_completed[NumSlices];
  int unsigned traffic_port_activations[NumSlices];
  int unsigned traffic_partner_drops[NumSlices];
  bit traffic_busy[NumSlices];

  // event logs
  bit traffic_logging = 1'b0;
  longint unsigned traffic_req_credit_cycles[NumSlices][$];
  longint unsigned traffic_req_flit_cycles[NumSlices][$];
  longint unsigned traffic_tx_req_cycles[NumSlices][$];
  longint unsigned traffic_rx_ack_cycles[NumSlices][$];
  bit traffic_quiet_check[NumSlices];
  int unsigned traffic_quiet_errors[NumSlices];

  // expected CHI_OP and CHI_ERR counts
  int unsigned traffic_expect_op[NumSlices];
  int unsigned traffic_expect_err[NumSlices];

  initial begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      traffic_pend_always[s] = 1'b0;
      traffic_handles[s] = 0;
      traffic_next_txn[s] = 12'h100;
      traffic_quiet_check[s] = 1'b0;
      traffic_quiet_errors[s] = 0;
      traffic_expect_op[s] = 0;
      traffic_expect_err[s] = 0;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_chi_driver
    always @(negedge clk) begin
      traffic_outputs_t outputs;
      int unsigned keep[$];
      int unsigned handle;
      keep.delete();

      g_chi[s].u_partner.pend_always = traffic_pend_always[s];

      // requests and held data
      while (traffic_start_queue[s].size() != 0) begin
        handle = traffic_start_handles[s].pop_front();
        traffic_tickets[s][handle] = g_chi[s].u_partner.start(traffic_start_queue[s].pop_front());
        traffic_watched[s].push_back(handle);
      end
      while (traffic_release_queue[s].size() != 0) begin
        g_chi[s].u_partner.release_data(traffic_tickets[s][traffic_release_queue[s].pop_front()]);
      end

      // records, copied until done
      foreach (traffic_watched[s][i]) begin
        handle = traffic_watched[s][i];
        traffic_records[s][handle] = g_chi[s].u_partner.records[traffic_tickets[s][handle]];
        if (!traffic_records[s][handle].done) keep.push_back(handle);
      end
      traffic_watched[s] = keep;

      // pins
      outputs.req_credit = g_chi[s].u_partner.txreqlcrdv_i;
      outputs.dat_credit = g_chi[s].u_partner.txdatlcrdv_i;
      outputs.rsp_pend = g_chi[s].u_partner.rxrspflitpend_i;
      outputs.rsp_valid = g_chi[s].u_partner.rxrspflitv_i;
      outputs.rdat_pend = g_chi[s].u_partner.rxdatflitpend_i;
      outputs.rdat_valid = g_chi[s].u_partner.rxdatflitv_i;
      outputs.tx_req = g_chi[s].u_partner.rxlinkactivereq_i;
      outputs.rx_ack = g_chi[s].u_partner.txlinkactiveack_i;
      outputs.sactive = g_chi[s].u_partner.rxsactive_i;
      traffic_outputs[s] = outputs;
      traffic_partner_tx_req[s] = g_chi[s].u_partner.txlinkactivereq_o;
      traffic_req_flit_valid[s] = g_chi[s].u_partner.txreqflitv_o;
      traffic_partner_req_credits[s] = g_chi[s].u_partner.tx_credit[0];
      traffic_partner_completed[s] = g_chi[s].u_partner.completed;
      traffic_port_activations[s] = g_chi[s].u_partner.rx_activations;
      traffic_partner_drops[s] = g_chi[s].u_partner.tx_deactivations;
      traffic_busy[s] = g_chi[s].u_partner.work_pending() || traffic_start_queue[s].size() != 0;

      if (traffic_logging) begin
        if (outputs.req_credit) traffic_req_credit_cycles[s].push_back(cycle);
        if (traffic_req_flit_valid[s]) traffic_req_flit_cycles[s].push_back(cycle);
        if (traffic_partner_tx_req[s]) traffic_tx_req_cycles[s].push_back(cycle);
        if (outputs.rx_ack) traffic_rx_ack_cycles[s].push_back(cycle);
      end
      if (traffic_quiet_check[s] && outputs != '0) begin
        traffic_quiet_errors[s]++;
        if (traffic_quiet_errors[s] <= 3) begin
          error($sformatf("slice %0d CHI outputs %b while its port is in reset", s, outputs));
        end
      end
    end
  end

  // partner control

  function automatic void traffic_set_turnaround(int unsigned s, int unsigned low,
                                                 int unsigned high);
    chi_knob_turnaround_min[s] = low;
    chi_knob_turnaround_max[s] = high;
  endfunction

  function automatic logic [ChiAddrW-1:0] traffic_addr(int unsigned s, int unsigned offset,
                                                       logic [1:0] wake = WakeNone);
    return TrafficWindowBase | ChiAddrW'(s * SliceSyncBytes + offset) | (ChiAddrW'(wake) << 17);
  endfunction

  function automatic int unsigned traffic_submit(int unsigned s, chi_request_t request);
    int unsigned handle = traffic_handles[s]++;
    request.txn_id = traffic_next_txn[s];
    request.return_txn_id = traffic_next_txn[s];
    traffic_next_txn[s]++;
    traffic_start_queue[s].push_back(request);
    traffic_start_handles[s].push_back(handle);
    return handle;
  endfunction

  function automatic bit traffic_done(int unsigned s, int unsigned handle);
    return traffic_records[s].exists(handle) && traffic_records[s][handle].done;
  endfunction

  task automatic traffic_await(int unsigned s, int unsigned handle, int unsigned limit = 4000);
    for (int unsigned n = 0; n < limit && !traffic_done(s, handle); n++) @(posedge clk);
    if (!traffic_done(s, handle)) begin
      abort($sformatf("slice %0d CHI request %0d not done in %0d cycles", s, handle, limit));
    end
  endtask

  task automatic traffic_wait_idle(int unsigned s, int unsigned limit = 20000);
    for (
        int unsigned n = 0;
        n < limit && (traffic_busy[s] || traffic_start_queue[s].size() != 0);
        n++
    ) begin
      @(posedge clk);
    end
    @(negedge clk);
    @(negedge clk);
    if (traffic_busy[s]) abort($sformatf("slice %0d CHI partner still busy", s));
  endtask

  task automatic traffic_wait_all_idle(int unsigned limit = 20000);
    for (int unsigned s = 0; s < NumSlices; s++) traffic_wait_idle(s, limit);
  endtask

  function automatic logic [1:0] traffic_completion_error(chi_record_t record);
    logic [1:0] worst = record.comp_resp_err;
    for (int unsigned i = 0; i < 2; i++) begin
      if (record.read_seen[i] && record.read_resp_err[i] > worst) worst = record.read_resp_err[i];
    end
    return worst;
  endfunction

  function automatic longint unsigned traffic_completion_cycle(chi_record_t record);
    return record.read_count != 0 ? record.read_cycle : record.comp_cycle;
  endfunction

  // brings each link up with one request, so that later figures start from RUN
  task automatic traffic_warm_links();
    int unsigned handles[NumSlices];
    for (int unsigned s = 0; s < NumSlices; s++) begin
      handles[s] = traffic_submit(
          s, g_chi[0].u_partner.new_request(ReqCleanShared, 0, traffic_addr(s, 0), Size8));
    end
    for (int unsigned s = 0; s < NumSlices; s++) traffic_await(s, handles[s], 400);
    wait_cycles(10);
  endtask

  task automatic traffic_check_counters();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      logic [31:0] ops;
      logic [31:0] errors;
      read_counter(s, CntChiOp, ops);
      read_counter(s, CntChiErr, errors);
      $display("slice %0d CHI_OP %0d CHI_ERR %0d, expected %0d and %0d", s, ops, errors,
               traffic_expect_op[s], traffic_expect_err[s]);
      if (ops != traffic_expect_op[s] || errors != traffic_expect_err[s]) begin
        error($sformatf(
              "slice %0d CHI_OP %0d CHI_ERR %0d, expected %0d and %0d",
              s,
              ops,
              errors,
              traffic_expect_op[s],
              traffic_expect_err[s]
              ));
      end
    end
  endtask

  // requests

  function automatic logic [63:0] traffic_operand();
    case ($urandom_range(
        5, 0
    ))
      0: return 64'($urandom_range(3, 0));
      1: return 64'h0 - 64'($urandom_range(3, 1));
      2: return {32'h0, $urandom};
      3: return 64'h8000_0000_0000_0000 | 64'($urandom_range(3, 0));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic chi_request_t traffic_atomic(int unsigned s, logic [6:0] opcode,
                                                  int unsigned word, logic [63:0] operand,
                                                  logic [1:0] wake = WakeNone);
    return g_chi[0].u_partner.atomic_request(opcode, 0, traffic_addr(s, 8 * word, wake), Size8,
                                             1'b0, operand);
  endfunction

  function automatic chi_request_t traffic_read(int unsigned s, int unsigned word,
                                                logic [1:0] order = 2'b00);
    return g_chi[0].u_partner.read_request(0, traffic_addr(s, 8 * word), Size8, order);
  endfunction

  function automatic chi_request_t traffic_write(int unsigned s, int unsigned word,
                                                 logic [63:0] value, logic [1:0] wake = WakeNone);
    return
        g_chi[0].u_partner.write_request(0, traffic_addr(s, 8 * word, wake), Size8, value, 8'hff);
  endfunction

  // one random request on the given words, counted for CHI_OP and CHI_ERR
  function automatic chi_request_t traffic_random_request(int unsigned s, int unsigned words[$],
                                                          bit odd_ones);
    int unsigned word = words[$urandom_range(words.size()-1, 0)];
    logic endian = 1'($urandom_range(1, 0));
    logic [2:0] size = $urandom_range(1, 0) ? Size8 : Size4;
    int unsigned offset = 8 * word + (size == Size4 ? 4 * $urandom_range(1, 0) : 0);
    logic [1:0] wake = 2'($urandom_range(2, 0));
    logic [63:0] operand = traffic_operand();
    int unsigned kind = $urandom_range(odd_ones ? 15 : 11, 0);
    bit executed = 1'b1;
    bit failed = 1'b0;
    chi_request_t request;
    case (kind)
      0, 1, 2: begin
        request = g_chi[0].u_partner.atomic_request(
            ReqAtomicLoad | 7'($urandom_range(
                7, 0
            )),
            0,
            traffic_addr(
                s, offset, wake
            ),
            size,
            endian,
            operand
        );
      end
      3: begin
        request = g_chi[0].u_partner.atomic_request(
            ReqAtomicStore | 7'($urandom_range(
                7, 0
            )),
            0,
            traffic_addr(
                s, offset, wake
            ),
            size,
            endian,
            operand
        );
      end
      4: begin
        request = g_chi[0].u_partner.atomic_request(ReqAtomicSwap, 0, traffic_addr(s, offset, wake),
                                                    size, endian, operand);
      end
      5: begin
        logic [2:0] cas_size = $urandom_range(1, 0) ? Size16 : Size8;
        int unsigned base = cas_size == Size16 ? 8 * word : 8 * word + 4 * $urandom_range(1, 0);
        logic [63:0] compare = $urandom_range(1, 0) ? 64'h0 : operand;
        request = g_chi[0].u_partner.atomic_request(
            ReqAtomicCompare,
            0,
            traffic_addr(
                s, base, wake
            ),
            cas_size,
            endian,
            compare,
            traffic_operand()
        );
      end
      6, 7: begin
        logic [2:0] write_size = 3'($urandom_range(3, 0));
        request = g_chi[0].u_partner.write_request(
            0,
            traffic_addr(
                s, 8 * word + $urandom_range(7, 0), wake
            ),
            write_size,
            operand,
            8'($urandom)
        );
      end
      8, 9, 10: begin
        request = g_chi[0].u_partner.read_request(
            0,
            traffic_addr(
                s, 8 * word + $urandom_range(7, 0)
            ),
            3'($urandom_range(
                3, 0
            )),
            2'($urandom_range(
                1, 0))
        );
      end
      11: begin
        logic [6:0] maintenance[5] = '{
            ReqCleanShared,
            ReqCleanInvalid,
            ReqMakeInvalid,
            ReqCleanSharedPersist,
            ReqCleanSharedPersistSep
        };
        request = g_chi[0].u_partner.new_request(maintenance[$urandom_range(4, 0)], 0,
                                                 traffic_addr(s, 8 * word), Size64);
        executed = 1'b0;
      end
      12: begin
        // refused by alias, slice or size
        request = g_chi[0].u_partner.atomic_request(ReqAtomicLoad, 0, traffic_addr(s, offset, wake),
                                                    size, endian, operand);
        case ($urandom_range(
            2, 0
        ))
          0: request.addr[18:17] = 2'd3;
          1: request.addr[16:14] = 3'((s + 1) % MaxSlices);
          default: request.size = Size2;
        endcase
        executed = 1'b0;
        failed   = 1'b1;
      end
      13: begin
        logic [6:0] refused[4] = '{
            ReqReadNoSnpSep,
            ReqWriteNoSnpFull,
            ReqWriteNoSnpZero,
            ReqWriteNoSnpPtlCleanSh
        };
        request = g_chi[0].u_partner.new_request(refused[$urandom_range(3, 0)], 0,
                                                 traffic_addr(s, 8 * word), Size64);
        request.byte_enable = '1;
        executed = 1'b0;
        failed = 1'b1;
      end
      14: begin
        request = g_chi[0].u_partner.atomic_request(
            ReqAtomicStore, 0, traffic_addr(s, offset, wake), size, endian, operand);
        request.poison[0] = '1;
        executed = 1'b0;
        failed = 1'b1;
      end
      default: begin
        request = g_chi[0].u_partner.write_request(0, traffic_addr(s, 8 * word, wake), Size8,
                                                   operand, 8'hff);
        request.cancel = 1'b1;
        executed = 1'b0;
      end
    endcase
    if (request.opcode == ReqReadNoSnp && $urandom_range(1, 0)) begin
      request.addr &= ~ChiAddrW'(size_bytes(request.size) - 1);
    end
    request.reverse = $urandom_range(1, 0);
    request.data_delay = $urandom_range(3, 0);
    request.qos = 4'($urandom);
    request.trace_tag = 1'($urandom);
    if (executed) traffic_expect_op[s]++;
    if (failed) traffic_expect_err[s]++;
    return request;
  endfunction

  // a stream of random requests on one slice, at most depth open at once
  task automatic traffic_random_stream(int unsigned s, int unsigned count, int unsigned words[$],
                                       bit odd_ones, int unsigned depth = 40,
                                       int unsigned gap_max = 3);
    int unsigned open[$];
    for (int unsigned n = 0; n < count; n++) begin
      while (open.size() >= depth) begin
        int unsigned keep[$];
        @(posedge clk);
        foreach (open[i]) if (!traffic_done(s, open[i])) keep.push_back(open[i]);
        open = keep;
      end
      open.push_back(traffic_submit(s, traffic_random_request(s, words, odd_ones)));
      wait_cycles($urandom_range(gap_max, 0));
    end
  endtask

  // zero-load latency of each request kind on every slice

  task automatic traffic_zero_load(int unsigned s, string name, chi_request_t request,
                                   inout int unsigned worst_early, inout int unsigned worst_late);
    int unsigned handle = traffic_submit(s, request);
    chi_record_t record;
    longint unsigned early;
    longint unsigned late;
    bit first_response = request.expect_dbid || request.expect_receipt;
    traffic_await(s, handle, 400);
    record = traffic_records[s][handle];
    early = record.dbid_count != 0 ? record.dbid_cycle - record.request_cycle :
        record.receipt_cycle - record.request_cycle;
    late = traffic_completion_cycle(record) -
        (request.write_flits != 0 ? record.data_last_cycle : record.request_cycle);
    if (first_response) begin
      $display("slice %0d %s: %0d cycles to %s, %0d cycles to the completion", s, name, early,
               record.dbid_count != 0 ? "DBIDResp" : "ReadReceipt", late);
      if (early > worst_early) worst_early = early;
      if (early > 3)
        error($sformatf("slice %0d %s: %0d cycles to the first response, bound 3", s, name, early));
    end else begin
      $display("slice %0d %s: %0d cycles to the completion", s, name, late);
    end
    if (late > worst_late) worst_late = late;
    if (late > 12)
      error($sformatf("slice %0d %s: %0d cycles to the completion, bound 12", s, name, late));
    if (traffic_completion_error(record) != RespErrOk) begin
      error($sformatf(
            "slice %0d %s completed with RespErr %0d", s, name, traffic_completion_error(record)));
    end
    wait_cycles(8);
  endtask

  task automatic test_chi_latency();
    int unsigned worst_early = 0;
    int unsigned worst_late = 0;
    wait_init();
    traffic_warm_links();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      chi_request_t request;
      traffic_zero_load(s, "AtomicLoad ADD", traffic_atomic(s, ReqAtomicLoad | AtomicAdd, 4, 64'h5),
                        worst_early, worst_late);
      traffic_zero_load(s, "AtomicStore EOR", traffic_atomic(s, ReqAtomicStore | AtomicEor, 5, 64'h3
                        ), worst_early, worst_late);
      traffic_zero_load(s, "AtomicSwap", traffic_atomic(s, ReqAtomicSwap, 6, 64'h77), worst_early,
                        worst_late);
      request = g_chi[0].u_partner.atomic_request(ReqAtomicCompare, 0, traffic_addr(s, 8 * 8),
                                                  Size16, 1'b0, 64'h0, 64'h99);
      traffic_zero_load(s, "AtomicCompare", request, worst_early, worst_late);
      traffic_zero_load(s, "WriteNoSnpPtl", traffic_write(s, 9, 64'h1234_5678), worst_early,
                        worst_late);
      traffic_zero_load(s, "ReadNoSnp", traffic_read(s, 4), worst_early, worst_late);
      traffic_zero_load(s, "ReadNoSnp with Order", traffic_read(s, 9, 2'b01), worst_early,
                        worst_late);
      traffic_zero_load(s, "CleanShared", g_chi[0].u_partner.new_request(
                        ReqCleanShared, 0, traffic_addr(s, 0), Size64), worst_early, worst_late);
    end
    $display(
        "CHI zero-load latency on %0d slices: at most %0d cycles to DBIDResp or ReadReceipt (bound 3), at most %0d cycles to the completion (bound 12)",
        NumSlices, worst_early, worst_late);
    u_model.check_drained();
  endtask

  // throughput

  // the stream kinds: 0 requests that return data, 1 writes, 2 one word
  function automatic chi_request_t traffic_stream_request(int unsigned s, int unsigned kind,
                                                          int unsigned n, int unsigned base);
    int unsigned word = kind == 2 ? base : base + n % 1024;
    case (kind)
      0: begin
        case (n % 4)
          0: return traffic_atomic(s, ReqAtomicLoad | AtomicAdd, word, 64'h1);
          1: return traffic_atomic(s, ReqAtomicSwap, word, 64'(n));
          2:
          return g_chi[0].u_partner.atomic_request(
              ReqAtomicCompare, 0, traffic_addr(s, 8 * word), Size8, 1'b0, 64'h0, 64'(n)
          );
          default: return traffic_read(s, word);
        endcase
      end
      1: begin
        if (n % 2 == 0) return traffic_write(s, word, 64'(n));
        return traffic_atomic(s, ReqAtomicStore | AtomicAdd, word, 64'h1);
      end
      default: begin
        case (n % 4)
          0: return traffic_atomic(s, ReqAtomicLoad | AtomicAdd, word, 64'h1);
          1: return traffic_write(s, word, 64'(n));
          2: return traffic_read(s, word);
          default: return traffic_atomic(s, ReqAtomicStore | AtomicEor, word, 64'(n));
        endcase
      end
    endcase
  endfunction

  string traffic_kind_names[3] = '{
      "requests that return data, distinct words",
      "WriteNoSnpPtl and AtomicStore, distinct words",
      "one word, mixed kinds"
  };
  int unsigned traffic_kind_per[3] = '{1, 2, 2};

  function automatic string traffic_verdict(bit met);
    if (met) return "met";
    return "MISSED";
  endfunction

  function automatic string traffic_target(int unsigned per);
    if (per == 1) return "1 per cycle";
    return $sformatf("1 per %0d cycles", per);
  endfunction

  // A feeder keeps a backlog of requests at the partner until count are sent (0 runs until
  // traffic_feed_stop). The backlog is kept short, because every open request's record is
  // copied at each falling edge.
  bit traffic_feed_stop = 1'b0;
  int unsigned traffic_feed_handles[NumSlices][$];

  task automatic traffic_feed(int unsigned s, int unsigned kind, int unsigned count,
                              int unsigned base);
    int unsigned backlog = 48;
    int unsigned done_before = traffic_partner_completed[s];
    int unsigned sent = 0;
    while (count == 0 ? !traffic_feed_stop : sent < count) begin
      while (sent - (traffic_partner_completed[s] - done_before) < backlog &&
             (count == 0 || sent < count)) begin
        traffic_feed_handles[s].push_back(traffic_submit(
                                          s, traffic_stream_request(s, kind, sent, base)));
        sent++;
      end
      @(posedge clk);
    end
  endtask

  // first to last completion of a finished stream
  task automatic traffic_stream(int unsigned kind, int unsigned count, int unsigned base);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      traffic_feed_handles[s].delete();
      fork
        automatic int unsigned slice = s;
        traffic_feed(slice, kind, count, base);
      join_none
    end
    wait fork;
    traffic_wait_all_idle();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      longint unsigned first = '1;
      longint unsigned last = 0;
      longint unsigned span;
      bit met;
      foreach (traffic_feed_handles[s][i]) begin
        longint unsigned done_at = traffic_completion_cycle(
            traffic_records[s][traffic_feed_handles[s][i]]
        );
        if (done_at < first) first = done_at;
        if (done_at > last) last = done_at;
      end
      span = last - first;
      met  = (count - 1) * traffic_kind_per[kind] >= span;
      $display(
          "top_chi_throughput: slice %0d, %s, %0d completions in %0d cycles, %.3f per cycle, target %s, %s",
          s, traffic_kind_names[kind], count - 1, span, real'(count - 1) / real'(span),
          traffic_target(traffic_kind_per[kind]), traffic_verdict(met));
      if (!met) begin
        error($sformatf(
              "slice %0d %s at %.3f per cycle, below 1 per %0d cycles",
              s,
              traffic_kind_names[kind],
              real'(count - 1) / real'(span),
              traffic_kind_per[kind]
              ));
      end
    end
  endtask

  // tile AMOs from the drivers of top_amo_throughput until traffic_tiles_stop
  bit traffic_tiles_stop = 1'b0;
  int unsigned traffic_tiles_active = 0;

  task automatic traffic_tile_drive(int unsigned t, int unsigned w, bit one_word);
    logic [SyncAddrW-1:0] addr = one_word ? sync_addr(
        0, 40
    ) : sync_addr(
        0, 100 + t * NumWindows + w
    );
    logic [3:0] opcodes[4] = '{AmoAdd, AmoXor, AmoSwap, AmoUmax};
    while (!traffic_tiles_stop) begin
      logic [63:0] old;
      logic [ 3:0] opcode = one_word ? AmoAdd : opcodes[$urandom_range(3, 0)];
      amo_ok(t, w, addr, opcode, 1'b1, WakeNone, {$urandom, $urandom}, old);
    end
    traffic_tiles_active--;
  endtask

  task automatic traffic_tiles_start(bit one_word);
    traffic_tiles_stop = 1'b0;
    foreach (amo_drivers[i]) begin
      set_traffic(amo_drivers[i], 0, 0);
      set_gate(amo_drivers[i], 1'b0, 0, 0, 1, 1);
      for (int unsigned w = 0; w < NumWindows; w++) begin
        traffic_tiles_active++;
        fork
          automatic int unsigned tile = amo_drivers[i];
          automatic int unsigned window = w;
          traffic_tile_drive(tile, window, one_word);
        join_none
      end
    end
  endtask

  // Counts over one window, from APB reads of AMO at its edges and the partner's completions.
  // The reads are a cycle or two off the edges, so two operations of slack are allowed.
  task automatic traffic_window(int unsigned warm, int unsigned length, output int unsigned tiles,
                                output int unsigned requests, output int unsigned cycles);
    logic [31:0] amo_first;
    logic [31:0] amo_last;
    int unsigned chi_first;
    longint unsigned first_cycle;
    wait_cycles(warm);
    read_counter(0, CntAmo, amo_first);
    chi_first   = traffic_partner_completed[0];
    first_cycle = cycle;
    wait_cycles(length);
    read_counter(0, CntAmo, amo_last);
    requests = traffic_partner_completed[0] - chi_first;
    cycles = cycle - first_cycle;
    tiles = amo_last - amo_first;
  endtask

  function automatic bit traffic_rate_met(int unsigned counted, int unsigned cycles,
                                          int unsigned per);
    return (counted + 2) * per >= cycles;
  endfunction

  // the tile figures of top_amo_throughput, with the port idle
  task automatic traffic_tiles_alone(bit one_word);
    int unsigned tiles;
    int unsigned requests;
    int unsigned cycles;
    int unsigned per = one_word ? 2 : 1;
    string words = "distinct words";
    bit met;
    if (one_word) words = "one word";
    traffic_tiles_start(one_word);
    traffic_window(300, 500, tiles, requests, cycles);
    traffic_tiles_stop = 1'b1;
    wait (traffic_tiles_active == 0);
    met = traffic_rate_met(tiles, cycles, per) && requests == 0;
    $display(
        "top_chi_throughput: tile AMOs at slice 0 with the CHI port idle, %s, %0d in %0d cycles, %.3f per cycle, target %s, %s",
        words, tiles, cycles, real'(tiles) / real'(cycles), traffic_target(per), traffic_verdict(
        met));
    if (!met) error($sformatf("tile AMO rate %.3f per cycle", real'(tiles) / real'(cycles)));
  endtask

  // a CHI stream of one kind beside the tile drivers on slice 0, each held to half its own rate
  task automatic traffic_shared(int unsigned kind);
    int unsigned tiles;
    int unsigned requests;
    int unsigned cycles;
    int unsigned tile_per = kind == 2 ? 4 : 2;
    int unsigned chi_per = 2 * traffic_kind_per[kind];
    bit tiles_met;
    bit chi_met;
    traffic_tiles_start(kind == 2);
    traffic_feed_stop = 1'b0;
    traffic_feed_handles[0].delete();
    fork
      traffic_feed(0, kind, 0, kind == 2 ? 40 : 512);
    join_none
    traffic_window(200, 500, tiles, requests, cycles);
    traffic_tiles_stop = 1'b1;
    traffic_feed_stop  = 1'b1;
    wait (traffic_tiles_active == 0);
    traffic_wait_idle(0);
    tiles_met = traffic_rate_met(tiles, cycles, tile_per);
    chi_met   = traffic_rate_met(requests, cycles, chi_per);
    $display(
        "top_chi_throughput: CHI and tiles at slice 0, %s, tile AMOs %0d and CHI requests %0d in %0d cycles, %.3f and %.3f per cycle, targets 1 per %0d and 1 per %0d cycles, %s",
        traffic_kind_names[kind], tiles, requests, cycles, real'(tiles) / real'(cycles),
        real'(requests) / real'(cycles), tile_per, chi_per, traffic_verdict(tiles_met && chi_met));
    if (!tiles_met) begin
      error($sformatf(
            "tile AMOs at %.3f per cycle beside CHI %s",
            real'(tiles) / real'(cycles),
            traffic_kind_names[kind]
            ));
    end
    if (!chi_met) begin
      error($sformatf(
            "CHI %s at %.3f per cycle beside tile AMOs",
            traffic_kind_names[kind],
            real'(requests) / real'(cycles)
            ));
    end
  endtask

  task automatic test_chi_throughput();
    wait_init();
    for (int unsigned s = 0; s < NumSlices; s++) traffic_set_turnaround(s, 4, 4);
    traffic_warm_links();
    traffic_stream(0, 200, 16);
    traffic_stream(1, 100, 16);
    traffic_stream(2, 100, 8);
    for (int unsigned kind = 0; kind < 3; kind++) traffic_shared(kind);
    traffic_tiles_alone(1'b0);
    traffic_tiles_alone(1'b1);
    u_model.check_drained();
  endtask

  // resets

  // open requests of a slice at the time of the call
  function automatic void traffic_open_handles(int unsigned s, output int unsigned handles[$]);
    handles.delete();
    for (int unsigned h = 0; h < traffic_handles[s]; h++)
    if (!traffic_done(s, h)) handles.push_back(h);
  endfunction

  task automatic test_chi_rst();
    int unsigned words[$];
    int unsigned opened[NumSlices][$];
    int unsigned first[NumSlices];
    int unsigned late[NumSlices];
    int unsigned first_ops[4];
    int unsigned held[NumSlices][$];
    longint unsigned fall_cycle;
    longint unsigned rise_cycle;
    longint unsigned unzeroed_cycle = 0;
    int unsigned ZeroingSlack = 4;
    logic [31:0] init;
    wait_init();
    for (int unsigned s = 0; s < NumSlices; s++) traffic_set_turnaround(s, 1, 4);
    traffic_warm_links();
    for (int unsigned w = 0; w < 8; w++) words.push_back(w);
    amo_pool.delete();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned w = 0; w < 8; w++) amo_pool.push_back(sync_addr(s, w, w % 4 == 3));
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(2, 0), $urandom_range(20, 0));
      set_gate(t, 1'b1, 0, 2, 1, 2);
    end

    // tile AMOs and WAITs with a burst of CHI requests on every slice
    fork
      amo_random_rounds(2, 30, 6, 1'b1);
    join_none
    wait_cycles(200);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      fork
        automatic int unsigned slice = s;
        traffic_random_stream(slice, 22, words, 1'b1, 22, 0);
      join_none
    end
    wait_cycles(30);

    // writes whose data is held across the reset
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned n = 0; n < 3; n++) begin
        chi_request_t request = traffic_write(s, 4 + n, 64'h55 << n);
        request.hold_data = 1'b1;
        held[s].push_back(traffic_submit(s, request));
      end
    end
    wait_cycles(12);

    // rst_ni alone, with requests spending the credits that the partners held
    @(negedge clk);
    for (int unsigned s = 0; s < NumSlices; s++) traffic_open_handles(s, opened[s]);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      traffic_req_credit_cycles[s].delete();
      traffic_req_flit_cycles[s].delete();
    end
    traffic_logging = 1'b1;
    rst_n = 1'b0;
    fall_cycle = cycle;
    amo_stop = 1'b1;
    fork
      check_quiet_during_reset();
    join_none
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (traffic_partner_req_credits[s] < 2) begin
        error($sformatf(
              "slice %0d partner holds %0d REQ credits at the reset, the test needs 2",
              s,
              traffic_partner_req_credits[s]
              ));
      end
      void'(traffic_submit(s, traffic_atomic(s, ReqAtomicLoad | AtomicAdd, 2, 64'h10)));
    end
    wait_cycles(5);
    for (int unsigned t = 0; t < 4; t++) begin
      set_traffic(t, 0, 0);
      first_ops[t] = post_read(t, PageTileInfo);
    end
    traffic_pend_always = '{default: 1'b1};
    wait_cycles(2);

    // each partner sends its request in the cycle in which rst_ni rises
    @(posedge clk);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      first[s] = traffic_submit(s, traffic_atomic(s, ReqAtomicLoad | AtomicAdd, 3, 64'h20));
    end
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    rise_cycle = cycle;
    @(posedge clk);
    @(negedge clk);
    for (int unsigned t = 0; t < 4; t++) begin
      if (!axi_req[t].ar_valid) begin
        error($sformatf("tile %0d access not presented in the first cycle after rst_ni", t));
      end
    end

    // No REQ credit from the third cycle of the reset until the zeroing has ended. INIT_STATUS
    // is read over APB, so a credit is counted only when a read started a few cycles after it
    // still showed the zeroing unfinished.
    do begin
      longint unsigned asked = cycle;
      csr_read(CsrInitStatus, init);
      if (!init[1]) unzeroed_cycle = asked;
    end while (!init[1] && cycle < rise_cycle + 6000);

    // the first REQ credit after the zeroing, within 100 cycles
    for (int unsigned wait_count = 0; wait_count < 100; wait_count++) begin
      bit all_resumed = 1'b1;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        bit seen = 1'b0;
        foreach (traffic_req_credit_cycles[s][i]) begin
          if (traffic_req_credit_cycles[s][i] > unzeroed_cycle) seen = 1'b1;
        end
        all_resumed &= seen;
      end
      if (all_resumed) break;
      @(posedge clk);
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      int unsigned early = 0;
      longint unsigned resumed = 0;
      bit first_flit;
      foreach (traffic_req_credit_cycles[s][i]) begin
        longint unsigned at = traffic_req_credit_cycles[s][i];
        if (at >= fall_cycle + 2 && at + ZeroingSlack <= unzeroed_cycle) early++;
        if (at > unzeroed_cycle && resumed == 0) resumed = at;
      end
      if (early != 0) begin
        error(
            $sformatf(
            "slice %0d sent %0d REQ credits between the reset and the end of the zeroing", s, early
            ));
      end
      if (resumed == 0) begin
        error($sformatf("slice %0d sent no REQ credit within 100 cycles of the zeroing's end", s));
      end
      first_flit = 1'b0;
      foreach (traffic_req_flit_cycles[s][i])
      if (traffic_req_flit_cycles[s][i] == rise_cycle) first_flit = 1'b1;
      if (!first_flit) begin
        error($sformatf("slice %0d: no REQ flit at the pins in the first cycle after rst_ni", s));
      end
      $display(
          "slice %0d: REQ credits resumed %0d cycles after rst_ni rose, zeroing seen unfinished until cycle %0d",
          s, resumed == 0 ? -1 : int'(resumed - rise_cycle), int'(unzeroed_cycle - rise_cycle));
    end
    traffic_logging = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      traffic_pend_always[s] = 1'b0;
      foreach (held[s][i]) traffic_release_queue[s].push_back(held[s][i]);
    end

    // every request from before gets its full structure, and the first after the reset NDERR
    wait fork;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      traffic_wait_idle(s);
      foreach (opened[s][i]) begin
        if (!traffic_done(s, opened[s][i]) || traffic_records[s][opened[s][i]].aborted) begin
          error($sformatf(
                "slice %0d request %0d from before rst_ni did not complete", s, opened[s][i]));
        end
      end
      foreach (held[s][i]) begin
        if (traffic_completion_error(traffic_records[s][held[s][i]]) != RespErrNonData) begin
          error($sformatf(
                "slice %0d write with its data held across rst_ni completed with %0d",
                s,
                traffic_completion_error(
                    traffic_records[s][held[s][i]]
                )
                ));
        end
      end
      if (traffic_completion_error(traffic_records[s][first[s]]) != RespErrNonData) begin
        error($sformatf(
              "slice %0d request in the first cycle after rst_ni completed with %0d",
              s,
              traffic_completion_error(
                  traffic_records[s][first[s]]
              )
              ));
      end
      $display("slice %0d: %0d requests open at rst_ni, all completed", s, opened[s].size());
    end
    foreach (first_ops[t]) begin
      axi_result_t result;
      wait_result(first_ops[t], result);
      if (result.aborted || result.resp != AxiRespOkay) begin
        error($sformatf("tile %0d first access after rst_ni answered %0d", t, result.resp));
      end
    end
    amo_stop = 1'b0;
    wait_cycles(300);
    amo_sweep();
    amo_collect();

    // a request after the zeroing executes
    for (int unsigned s = 0; s < NumSlices; s++) begin
      late[s] = traffic_submit(s, traffic_atomic(s, ReqAtomicLoad | AtomicAdd, 3, 64'h1));
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      traffic_await(s, late[s]);
      if (traffic_completion_error(traffic_records[s][late[s]]) != RespErrOk) begin
        error($sformatf("slice %0d request after the zeroing completed with an error", s));
      end
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      fork
        automatic int unsigned slice = s;
        traffic_random_stream(slice, 30, words, 1'b0);
      join_none
    end
    amo_random_rounds(1, 10, 6, 1'b1);
    wait fork;
    traffic_wait_all_idle();
    u_model.check_drained();
  endtask

  // chi_rst_ni of slice 0 alone while the mesh keeps the slice busy
  task automatic test_chi_chi_rst();
    int unsigned words[$];
    int unsigned other[$];
    int unsigned after[$];
    logic [ChiTxnIdW-1:0] first_txn = traffic_next_txn[0];
    longint unsigned fall_cycle;
    longint unsigned rise_cycle;
    longint unsigned mesh_done = 0;
    int unsigned request_at = 0;
    int unsigned ack_at = 0;
    logic [63:0] old;
    logic [5:0] status;
    wait_init();
    for (int unsigned s = 0; s < NumSlices; s++) traffic_set_turnaround(s, 1, 3);
    traffic_warm_links();
    for (int unsigned w = 0; w < 8; w++) words.push_back(w);
    foreach (amo_drivers[i]) begin
      set_traffic(amo_drivers[i], 0, 0);
      set_gate(amo_drivers[i], 1'b0, 0, 0, 1, 1);
    end

    // tile AMOs fill slice 0's AMO unit while both ports take requests
    amo_active = 0;
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned w = 0; w < 8; w++) begin
        amo_active++;
        fork
          automatic int unsigned tile = amo_drivers[i];
          automatic int unsigned window = w;
          amo_drive(tile, window, 6, 1'b0);
        join_none
      end
    end
    for (int unsigned s = 1; s < NumSlices; s++) begin
      for (int unsigned n = 0; n < 24; n++)
      other.push_back(traffic_submit(s, traffic_random_request(s, words, 1'b0)));
    end
    wait_cycles(150);
    for (int unsigned n = 0; n < 28; n++)
      void'(traffic_submit(0, traffic_random_request(0, words, 1'b0)));
    wait_cycles(12);

    // the port's reset, with the mesh served meanwhile
    @(negedge clk);
    chi_rst_n[0] = 1'b0;
    fall_cycle   = cycle;
    @(posedge clk);
    traffic_quiet_check[0] = 1'b1;
    traffic_next_txn[0] = first_txn;
    fork
      begin
        logic [63:0] value;
        set_gate(10, 1'b1, 0, 2, 1, 2);
        wait_launch(10, 2, sync_addr(0, 300), 1'b1, 64'h0);
        amo_ok(11, 2, sync_addr(0, 301), AmoAdd, 1'b1, WakeNone, 64'h3, value);
        amo_ok(12, 2, sync_addr(0, 300), AmoAdd, 1'b1, WakeAll, 64'h1, value);
        finish_window(10, 2, status);
        if (status[3:0] != StOk) error($sformatf("WAIT during chi_rst_ni ended %0h", status));
        mesh_done = cycle;
      end
    join_none
    while (mesh_done == 0) @(posedge clk);

    // requests queued during the reset, reusing the TxnIDs of those it dropped
    for (int unsigned n = 0; n < 4; n++)
      after.push_back(traffic_submit(0, traffic_atomic(0, ReqAtomicLoad | AtomicAdd, 20 + n, 64'h1)
                      ));
    after.push_back(traffic_submit(0, traffic_read(0, 21)));
    traffic_req_flit_cycles[0].delete();
    traffic_tx_req_cycles[0].delete();
    traffic_rx_ack_cycles[0].delete();
    wait_cycles(4);
    @(negedge clk);
    chi_rst_n[0] = 1'b1;
    rise_cycle = cycle;
    traffic_logging = 1'b1;

    // synchronized copy still low in the first cycle after the rise
    @(negedge clk);
    traffic_quiet_check[0] = 1'b0;
    wait_cycles(12);
    traffic_logging = 1'b0;
    if (traffic_tx_req_cycles[0].size() != 0)
      request_at = traffic_tx_req_cycles[0][0] - rise_cycle + 1;
    if (traffic_rx_ack_cycles[0].size() != 0) ack_at = traffic_rx_ack_cycles[0][0] - rise_cycle + 1;
    $display("chi_rst_ni of slice 0 held %0d cycles, mesh WAIT and AMOs done %0d cycles into it",
             rise_cycle - fall_cycle, mesh_done - fall_cycle);
    $display(
        "chi_rst_ni: partner link request in cycle %0d after the rise, acknowledged in cycle %0d",
        request_at, ack_at);
    if (request_at != 2)
      error($sformatf("partner link request in cycle %0d after chi_rst_ni", request_at));
    if (ack_at == 0 || ack_at > request_at + 4) begin
      error($sformatf(
            "link acknowledged in cycle %0d after chi_rst_ni, requested in cycle %0d",
            ack_at,
            request_at
            ));
    end
    foreach (after[i]) begin
      traffic_await(0, after[i]);
      if (traffic_records[0][after[i]].aborted || traffic_completion_error(
              traffic_records[0][after[i]]
          ) != RespErrOk) begin
        error($sformatf(
              "request %0d after chi_rst_ni ended with %0d",
              i,
              traffic_completion_error(
                  traffic_records[0][after[i]]
              )
              ));
      end
    end
    $display(
        "chi_rst_ni: first request after it at the pins %0d cycles after the rise",
        traffic_req_flit_cycles[0].size() == 0 ? -1 : int'(traffic_req_flit_cycles[0][0] - rise_cycle + 1));
    wait fork;
    foreach (other[i]) begin
      traffic_await(1, other[i]);
      if (traffic_records[1][other[i]].aborted) error("slice 1 request aborted by slice 0's reset");
    end

    // words read back through the port and the mesh
    for (int unsigned w = 0; w < 8; w++) void'(traffic_submit(0, traffic_read(0, w)));
    for (int unsigned w = 0; w < 8; w++)
      amo_ok(w, 3, sync_addr(0, w), AmoLoad, 1'b1, WakeNone, '0, old);
    traffic_wait_all_idle();
    u_model.check_drained();
  endtask

  // stress: a full tracker, withheld credits, a busy mesh and link deactivation

  // Cycles in which slice 0's AMO unit offers an answer to the mesh that is not taken, taken
  // from inside cmg_top because the stall shows at no port. Only the small build is probed.
  localparam int unsigned TrafficHomeNode = Cfg.slice_node[0].y * Cfg.mesh_x + Cfg.slice_node[0].x;
  bit traffic_stall_watch = 1'b0;
  int unsigned traffic_amo_stalls = 0;
  int unsigned traffic_amo_stalls_chi = 0;

  if (!Large && !Reduced) begin : g_amo_stall
    always @(posedge clk) begin
      if (traffic_stall_watch && rst_n &&
          g_small.u_dut.u_top.gen_node[TrafficHomeNode].gen_slice.u_slice.u_amo_unit.rsp_valid_o &&
          !g_small.u_dut.u_top.gen_node[TrafficHomeNode].gen_slice.u_slice.u_amo_unit.rsp_ready_i) begin
        traffic_amo_stalls++;
        if (u_model.chi_outstanding(0) != 0) traffic_amo_stalls_chi++;
      end
    end
  end

  task automatic traffic_full_tracker();
    int unsigned held[$];
    int unsigned last;
    int unsigned taken;
    int unsigned credits;
    longint unsigned released;
    for (int unsigned n = 0; n < TrafficEntries; n++) begin
      chi_request_t request = traffic_write(0, 40 + n, 64'(n + 1));
      request.hold_data = 1'b1;
      held.push_back(traffic_submit(0, request));
    end
    last = traffic_submit(0, traffic_read(0, 40, 2'b01));
    wait_cycles(200);
    foreach (held[i]) begin
      if (traffic_records[0][held[i]].dbid_count == 0)
        error($sformatf("held write %0d without DBIDResp", i));
    end
    taken   = u_model.chi_outstanding(0);
    credits = traffic_partner_req_credits[0];
    if (taken != TrafficEntries) error($sformatf("%0d tracker entries taken, expected 32", taken));
    if (credits != 0)
      error($sformatf("partner holds %0d REQ credits with a full tracker", credits));
    if (traffic_records[0][last].request_cycle != 0 || traffic_records[0][last].receipt_count != 0)
      error("33rd request taken with a full tracker");

    // the held data frees the entries
    released = cycle;
    foreach (held[i]) traffic_release_queue[0].push_back(held[i]);
    traffic_await(0, last);
    traffic_wait_idle(0);
    $display(
        "top_chi_stress: full tracker, %0d entries taken and %0d REQ credits at the partner for 200 cycles, 33rd REQ flit %0d cycles after the data release, its ReadReceipt %0d cycles after the flit",
        taken, credits, traffic_records[0][last].request_cycle - released,
        traffic_records[0][last].receipt_cycle - traffic_records[0][last].request_cycle);
  endtask

  // 40 requests with no TXRSP or TXDAT credit returned, so only the credits the port held
  // can carry responses
  task automatic traffic_withheld_credits();
    int unsigned baseline;
    int unsigned stalled;
    int unsigned rsp_left;
    int unsigned dat_left;
    chi_knob_withhold_rsp[0] = 1'b1;
    chi_knob_withhold_dat[0] = 1'b1;
    wait_cycles(2);
    baseline = traffic_partner_completed[0];
    for (int unsigned n = 0; n < 40; n++) begin
      void'(traffic_submit(0, traffic_stream_request(0, n % 2, n, 100)));
    end
    wait_cycles(150);
    stalled = traffic_partner_completed[0] - baseline;
    wait_cycles(150);
    rsp_left = g_chi[0].u_partner.rx_credit[0];
    dat_left = g_chi[0].u_partner.rx_credit[1];
    if (traffic_partner_completed[0] - baseline != stalled)
      error("completions went on with the TX credits withheld");
    if (stalled >= 40) error("every request completed with the TX credits withheld");
    if (rsp_left != 0)
      error($sformatf("port kept %0d TXRSP credits with responses owed", rsp_left));
    $display(
        "top_chi_stress: withheld TX credits, %0d of 40 requests completed on the credits the port held, then none for 150 cycles, %0d TXRSP and %0d TXDAT credits left at the port",
        stalled, rsp_left, dat_left);
    chi_knob_withhold_rsp[0] = 1'b0;
    chi_knob_withhold_dat[0] = 1'b0;
    traffic_wait_idle(0);
    if (traffic_partner_completed[0] - baseline != 40)
      error($sformatf("%0d of 40 requests completed", traffic_partner_completed[0] - baseline));
  endtask

  // Tiles crowd the slice's response injection with AMO answers and wake-all answers while
  // the port streams, and the partner's link is taken down with operations outstanding.
  task automatic traffic_busy_mesh();
    int unsigned activations;
    int unsigned drops;
    int unsigned outstanding;
    longint unsigned dropped_at;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (t == 5) continue;
      set_traffic(t, 0, 60);
      set_gate(t, 1'b1, 0, 2, 1, 2);
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (t == 5) continue;
      for (int unsigned w = 12; w < 14; w++) wait_launch(t, w, sync_addr(0, 700 + w), 1'b1, 64'h0);
    end
    traffic_stall_watch = 1'b1;
    amo_active = 0;
    foreach (amo_drivers[i]) begin
      for (int unsigned w = 0; w < 6; w++) begin
        amo_active++;
        fork
          automatic int unsigned tile = amo_drivers[i];
          automatic int unsigned window = w;
          amo_drive(tile, window, 8, 1'b0);
        join_none
      end
    end
    wait_cycles(200);
    chi_knob_deact[0] = 8;
    for (int unsigned n = 0; n < 300; n++) begin
      void'(traffic_submit(0, traffic_stream_request(0, n % 3 == 2 ? 1 : 0, n, 1200)));
      if (n % 40 == 20) begin
        void'(traffic_submit(0, traffic_write(0, 712, 64'(n + 1), WakeAll)));
        void'(traffic_submit(0, traffic_write(0, 713, 64'(n + 1), WakeAll)));
      end
    end

    // a deactivation with operations outstanding, the partner's TX kept down
    wait_cycles(40);
    chi_knob_deact[0] = 0;
    for (int unsigned n = 0; n < 2000 && !g_chi[0].u_partner.link_running(); n++) @(posedge clk);
    if (!g_chi[0].u_partner.link_running())
      abort("slice 0 link not running after the random deactivations");
    @(negedge clk);
    activations = traffic_port_activations[0];
    drops = traffic_partner_drops[0];
    outstanding = u_model.chi_outstanding(0);
    dropped_at = cycle;
    chi_knob_tx_hold[0] = 1'b1;
    chi_deactivate[0] = 1'b1;
    wait_cycles(300);
    if (outstanding == 0) error("no operation outstanding at the deactivation");
    if (traffic_partner_drops[0] == drops) error("the partner did not take its TX link down");
    if (traffic_port_activations[0] == activations) begin
      error("the port did not activate its TX link again to send what it owed");
    end
    chi_knob_tx_hold[0] = 1'b0;
    wait fork;
    traffic_wait_idle(0);
    traffic_stall_watch = 1'b0;
    $display(
        "top_chi_stress: link deactivation with %0d operations outstanding, the port's TX link raised again %0d times, all completed",
        outstanding, traffic_port_activations[0] - activations);
    $display(
        "top_chi_stress: slice 0 AMO unit answer not taken by the mesh in %0d cycles, %0d of them with CHI operations outstanding",
        traffic_amo_stalls, traffic_amo_stalls_chi);
    if (!Large && !Reduced && traffic_amo_stalls_chi == 0)
      error("the mesh never stalled the AMO unit's answers with CHI operations outstanding");
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (t == 5) continue;
      for (int unsigned w = 12; w < 14; w++) expect_woken(t, w, "WAIT woken by a CHI write");
      set_traffic(t, 0, 0);
    end
  endtask

  task automatic test_chi_stress();
    wait_init();
    traffic_set_turnaround(0, 1, 4);
    traffic_warm_links();
    traffic_full_tracker();
    traffic_withheld_credits();
    traffic_busy_mesh();
    u_model.check_drained();
  endtask

  // random CHI traffic on every slice beside tile AMOs and WAITs on the same words
  task automatic test_chi_random();
    int unsigned words[$];
    int unsigned rounds = NumSlices > 2 ? 1 : 3;
    int unsigned count = NumSlices > 2 ? 40 : 120;
    logic [63:0] old;
    wait_init();
    for (int unsigned w = 0; w < 6; w++) words.push_back(w);
    amo_pool.delete();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      foreach (words[i]) amo_pool.push_back(sync_addr(s, words[i], $urandom_range(3, 0) == 0));
      traffic_set_turnaround(s, $urandom_range(4, 1), $urandom_range(8, 4));
      chi_knob_credit_stall[s] = $urandom_range(30, 0);
      chi_knob_req_gap[s] = $urandom_range(2, 0);
      chi_knob_dat_gap[s] = $urandom_range(2, 0);
      chi_knob_deact[s] = $urandom_range(1, 0) * 4;
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(3, 0), $urandom_range(30, 0));
      set_gate(t, 1'b1, 0, $urandom_range(3, 0), 1, $urandom_range(3, 1));
    end
    for (int unsigned r = 0; r < rounds; r++) begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        fork
          automatic int unsigned slice = s;
          traffic_random_stream(slice, count, words, 1'b1, $urandom_range(40, 4));
        join_none
      end
      for (int unsigned t = 0; t < NumTiles; t++) begin
        fork
          automatic int unsigned tile = t;
          amo_random_thread(tile, 6, NumSlices > 2 ? 4 : 10, 1'b1);
        join_none
      end
      wait fork;
      traffic_wait_all_idle();
      wait_cycles(200);
      amo_sweep();
      amo_collect();
    end
    foreach (amo_pool[i]) begin
      amo_ok(i % NumTiles, 0, amo_pool[i] & ~SyncAddrW'(7), AmoLoad, 1'b1, WakeNone, '0, old);
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      foreach (words[i]) void'(traffic_submit(s, traffic_read(s, words[i])));
      traffic_expect_op[s] += words.size();
    end
    traffic_wait_all_idle();
    wait_cycles(4);
    traffic_check_counters();
    check_amo_counters();
    u_model.check_drained();
  endtask

  // dispatch, one process per test as in the other groups
  function automatic int unsigned traffic_number(string name);
    case (name)
      "top_chi_rst": return 1;
      "top_chi_chi_rst": return 2;
      "top_chi_throughput": return 3;
      "top_chi_latency", "top_chi_latency_large": return 4;
      "top_chi_stress": return 5;
      "top_chi_random", "top_chi_random_large": return 6;
      "top_chi_rst_sweep": return 7;
      "top_rst_alone_sweep": return 8;
      default: return 0;
    endcase
  endfunction

  function automatic bit chi_traffic_known(string name);
    return traffic_number(name) != 0;
  endfunction

  int unsigned traffic_selected = 0;
  bit traffic_finished = 1'b0;

  initial begin
    wait (traffic_selected == 1);
    test_chi_rst();
    traffic_finished = 1'b1;
  end

  initial begin
    wait (traffic_selected == 2);
    test_chi_chi_rst();
    traffic_finished = 1'b1;
  end

  initial begin
    wait (traffic_selected == 3);
    test_chi_throughput();
    traffic_finished = 1'b1;
  end

  initial begin
    wait (traffic_selected == 4);
    test_chi_latency();
    traffic_finished = 1'b1;
  end

  initial begin
    wait (traffic_selected == 5);
    test_chi_stress();
    traffic_finished = 1'b1;
  end

  initial begin
    wait (traffic_selected == 6);
    test_chi_random();
    traffic_finished = 1'b1;
  end

  task automatic chi_traffic_test(string name);
    traffic_selected = traffic_number(name);
    wait (traffic_finished);
    u_model.chi_report();
  endtask
