  // resets of slice 0 swept across CHI and tile operations that meet at its AMO unit

  int unsigned sweep_tiles[4] = '{1, 4, 6, 9};
  localparam int unsigned SweepWaiter = 2;
  localparam int unsigned SweepReader = 3;
  localparam int unsigned ChiResetFirst = 2;
  localparam int unsigned ChiResetOffsets = 30;
  localparam int unsigned RstAloneOffsets = 24;

  // the last RXDAT data flit at slice 0 and whether its link stayed up, sampled mid-cycle
  longint unsigned sweep_last_data = 0;
  bit sweep_link_watch = 1'b0;
  int unsigned sweep_link_drops = 0;

  always @(negedge clk) begin
    if (chi_rxdat_flitv[0] && chi_rxdat_flit[0][52:49] != 4'h0) sweep_last_data = cycle;
    if (sweep_link_watch && !(chi_rxlinkactiveack[0] && chi_txlinkactivereq[0])) begin
      sweep_link_drops++;
      if (sweep_link_drops <= 3) error("slice 0 CHI link left RUN during rst_ni");
    end
  end

  // ARG0 and ARG1 of window 0 of each sweep tile, so that the launches alone go out together
  task automatic sweep_tile_args(logic [63:0] operands[4], logic [63:0] compare);
    logic [1:0] resp;
    foreach (sweep_tiles[i]) begin
      axi_write(sweep_tiles[i], reg_addr(0, WinArg0), operands[i], resp);
      axi_write(sweep_tiles[i], reg_addr(0, WinArg1), compare, resp);
    end
  endtask

  function automatic void sweep_tile_launch(logic [SyncAddrW-1:0] addr[4], logic [3:0] opcodes[4],
                                            logic [1:0] wakes[4]);
    foreach (sweep_tiles[i]) begin
      void'(post_write(sweep_tiles[i], reg_addr(0, WinAmo),
                       amo_command(addr[i], opcodes[i], 1'b1, wakes[i])));
    end
  endfunction

  // each tile AMO ends OK once, and its old value goes through the model
  task automatic sweep_tile_collect(string what);
    foreach (sweep_tiles[i]) begin
      logic [5:0] status;
      logic [63:0] old;
      logic [1:0] resp;
      finish_window(sweep_tiles[i], 0, status);
      if (status != {2'b00, StOk}) error($sformatf("%s: tile %0d AMO ended %0h", what,
                                                   sweep_tiles[i], status));
      axi_read(sweep_tiles[i], reg_addr(0, WinResult), old, resp);
    end
  endtask

  task automatic sweep_counters(string what);
    logic [31:0] value;
    read_counter(0, CntChiOp, value);
    u_model.chi_check_counter(0, 1'b0, value);
    read_counter(0, CntChiErr, value);
    u_model.chi_check_counter(0, 1'b1, value);
    if (value != 0) error($sformatf("%s: CHI_ERR %0d without a failed request", what, value));
  endtask

  // a few requests after the sweep, with values from request order alone
  task automatic sweep_new_requests(int unsigned word, string what);
    int unsigned handles[3];
    logic [63:0] value = 64'h0123_4567_0000_0042;
    handles[0] = traffic_submit(0, traffic_write(0, word, value));
    handles[1] = traffic_submit(0, traffic_atomic(0, ReqAtomicLoad | AtomicAdd, word, 64'h5));
    handles[2] = traffic_submit(0, traffic_read(0, word));
    foreach (handles[i]) begin
      traffic_await(0, handles[i]);
      if (traffic_records[0][handles[i]].aborted ||
          traffic_completion_error(traffic_records[0][handles[i]]) != RespErrOk)
        error($sformatf("%s: request %0d did not complete OK", what, i));
    end
    if (chi_value(traffic_records[0][handles[1]]) != value)
      error($sformatf("%s: AtomicLoad returned %0h, expected %0h", what,
                      chi_value(traffic_records[0][handles[1]]), value));
    if (chi_value(traffic_records[0][handles[2]]) != value + 5)
      error($sformatf("%s: ReadNoSnp returned %0h, expected %0h", what,
                      chi_value(traffic_records[0][handles[2]]), value + 5));
  endtask

  task automatic sweep_setup();
    wait_init();
    traffic_set_turnaround(0, 1, 1);
    traffic_warm_links();
    foreach (sweep_tiles[i]) begin
      set_traffic(sweep_tiles[i], 0, 0);
      set_gate(sweep_tiles[i], 1'b0, 0, 0, 1, 1);
    end
    set_traffic(SweepWaiter, 0, 0);
    set_traffic(SweepReader, 0, 0);
  endtask

  // chi_rst_ni of slice 0 alone, 4 cycles low, at 30 offsets from a burst of CHI operations on
  // one word and tile AMOs on that word and the next
  task automatic test_chi_rst_sweep();
    int unsigned worst_credit = 0;
    sweep_setup();

    for (int unsigned offset = ChiResetFirst; offset < ChiResetFirst + ChiResetOffsets;
         offset++) begin
      int unsigned word = 300 + 4 * offset;
      string what = $sformatf("offset %0d", offset);
      logic [SyncAddrW-1:0] addr[4] = '{sync_addr(0, word), sync_addr(0, word),
                                        sync_addr(0, word + 1), sync_addr(0, word + 1)};
      logic [3:0] opcodes[4] = '{AmoAdd, AmoSwap, AmoCas, AmoAdd};
      logic [1:0] wakes[4] = '{WakeAll, WakeNone, WakeOne, WakeNone};
      logic [63:0] operands[4] = '{64'h0000_0000_0001_0000, 64'h00a5_0000_0000_0000 | 64'(offset),
                                   64'h0000_0000_7700_0000, 64'h0000_0000_0000_0100};
      int unsigned burst[$];
      int unsigned dropped = 0;
      int unsigned first;
      int unsigned reads[2];
      longint unsigned rise;
      longint unsigned drain;
      longint unsigned bound;
      int request_at = -1;
      int ack_at = -1;
      int credit_at = -1;
      logic [63:0] old;
      chi_request_t request;

      // a waiter on the CHI word, then the tile arguments
      wait_launch(SweepWaiter, 0, sync_addr(0, word), 1'b1, 64'h0);
      sweep_tile_args(operands, 64'h0);
      wait_cycles(30);

      // the burst, all posted at one falling edge
      @(negedge clk);
      burst.push_back(traffic_submit(0, traffic_atomic(0, ReqAtomicLoad | AtomicAdd, word,
                                                       64'h1)));
      burst.push_back(traffic_submit(0, traffic_atomic(0, ReqAtomicSwap, word,
                                                       64'h5a00_0000_0000_0000 | 64'(offset << 8))));
      request = g_chi[0].u_partner.atomic_request(ReqAtomicCompare, 0, traffic_addr(0, 8 * word),
                                                  Size16, 1'b0, 64'h0, 64'h0000_3300_0000_0000);
      burst.push_back(traffic_submit(0, request));
      request = g_chi[0].u_partner.write_request(0, traffic_addr(0, 8 * word + 4), Size4,
                                                 64'hcafe_0000_0000_0000, 8'hf0);
      burst.push_back(traffic_submit(0, request));
      burst.push_back(traffic_submit(0, traffic_atomic(0, ReqAtomicStore | AtomicAdd, word,
                                                       64'h0000_0000_0000_0200, WakeAll)));
      sweep_tile_launch(addr, opcodes, wakes);

      // chi_rst_ni at the falling edge, offset cycles after the posting
      repeat (offset) @(negedge clk);
      chi_rst_n[0] = 1'b0;
      repeat (4) @(posedge clk);

      // the first request after the reset is queued while it is low
      first = traffic_submit(0, traffic_read(0, word));
      traffic_req_credit_cycles[0].delete();
      traffic_tx_req_cycles[0].delete();
      traffic_rx_ack_cycles[0].delete();
      traffic_logging = 1'b1;
      @(negedge clk);
      chi_rst_n[0] = 1'b1;
      rise = cycle;

      // The partner's request is acknowledged at most 4 cycles after it, and REQ credits
      // follow in the next cycle unless the drain wait is longer. Every operation from before
      // the reset has its data by the last data flit, so it leaves the AMO unit within twice
      // the 12-cycle completion bound (the tile AMOs may take half the unit), and the port
      // then needs a cycle to see the level and one to send the credit.
      drain = sweep_last_data + 2 * 12 + 2;
      wait_cycles(60);
      traffic_logging = 1'b0;
      if (traffic_tx_req_cycles[0].size() != 0)
        request_at = int'(traffic_tx_req_cycles[0][0] - rise + 1);
      if (traffic_rx_ack_cycles[0].size() != 0)
        ack_at = int'(traffic_rx_ack_cycles[0][0] - rise + 1);
      if (traffic_req_credit_cycles[0].size() != 0)
        credit_at = int'(traffic_req_credit_cycles[0][0] - rise + 1);
      bound = request_at + 5;
      if (drain > rise && drain - rise + 1 > bound) bound = drain - rise + 1;
      if (request_at < 0 || ack_at < 0 || ack_at > request_at + 4)
        error($sformatf("%s: link requested in cycle %0d and acknowledged in cycle %0d", what,
                        request_at, ack_at));
      if (credit_at < 0 || credit_at > bound)
        error($sformatf("%s: first REQ credit in cycle %0d after chi_rst_ni, bound %0d", what,
                        credit_at, bound));
      if (credit_at > int'(worst_credit)) worst_credit = credit_at;

      // The partner ends every request open at the reset and reports any later response to
      // it, and a request it had not started yet goes out after the reset.
      foreach (burst[i]) begin
        traffic_await(0, burst[i]);
        if (traffic_records[0][burst[i]].aborted) dropped++;
        else if (traffic_completion_error(traffic_records[0][burst[i]]) != RespErrOk)
          error($sformatf("%s: request %0d completed with an error", what, i));
      end
      traffic_await(0, first);
      if (traffic_completion_error(traffic_records[0][first]) != RespErrOk)
        error($sformatf("%s: first request after the reset failed", what));
      sweep_tile_collect(what);
      expect_woken(SweepWaiter, 0, what);

      // both words read back by a tile and by the port
      amo_ok(SweepReader, 1, sync_addr(0, word), AmoLoad, 1'b1, WakeNone, '0, old);
      amo_ok(SweepReader, 1, sync_addr(0, word + 1), AmoLoad, 1'b1, WakeNone, '0, old);
      reads[0] = traffic_submit(0, traffic_read(0, word));
      reads[1] = traffic_submit(0, traffic_read(0, word + 1));
      foreach (reads[i]) traffic_await(0, reads[i]);
      traffic_wait_idle(0);
      sweep_counters(what);
      $display("%s: %0d of %0d requests open at chi_rst_ni, link request in cycle %0d, ack %0d, first REQ credit %0d (bound %0d)",
               what, dropped, burst.size(), request_at, ack_at, credit_at, bound);
    end

    sweep_new_requests(290, "after the sweep");
    $display("top_chi_rst_sweep: %0d offsets, first REQ credit at most %0d cycles after chi_rst_ni",
             ChiResetOffsets, worst_credit);
    check_amo_counters();
    u_model.check_drained();
  endtask

  // rst_ni alone, 4 cycles low, at 24 offsets from CHI atomics and writes with tile AMOs on
  // the same slice
  task automatic test_rst_alone_sweep();
    sweep_setup();

    for (int unsigned offset = 0; offset < RstAloneOffsets; offset++) begin
      int unsigned word = 600 + 4 * offset;
      int unsigned chi_word = word + 2;
      string what = $sformatf("offset %0d", offset);
      logic [SyncAddrW-1:0] addr[4] = '{sync_addr(0, word), sync_addr(0, word + 1),
                                        sync_addr(0, word), sync_addr(0, word + 1)};
      logic [3:0] opcodes[4] = '{AmoAdd, AmoSwap, AmoCas, AmoAdd};
      logic [1:0] wakes[4] = '{WakeNone, WakeNone, WakeNone, WakeAll};
      logic [63:0] operands[4] = '{64'h0000_0000_0001_0000, 64'h00a5_0000_0000_0000,
                                   64'h0000_0000_7700_0000, 64'h0000_0000_0000_0100};
      int unsigned burst[$];
      int unsigned normal = 0;
      int unsigned reads[3];
      int unsigned after[2];
      longint unsigned fall;
      longint unsigned zeroed;
      logic [63:0] old;
      logic [5:0] status;
      chi_request_t request;

      sweep_tile_args(operands, 64'h0);
      if (!chi_link_running[0]) error($sformatf("%s: slice 0 link not running", what));
      wait_cycles(20);

      @(negedge clk);
      burst.push_back(traffic_submit(0, traffic_atomic(0, ReqAtomicLoad | AtomicAdd, word,
                                                       64'h1)));
      burst.push_back(traffic_submit(0, traffic_write(0, chi_word, 64'h1111_2222_3333_4444)));
      burst.push_back(traffic_submit(0, traffic_atomic(0, ReqAtomicSwap, word,
                                                       64'h5a00_0000_0000_0000)));
      burst.push_back(traffic_submit(0, traffic_atomic(0, ReqAtomicStore | AtomicEor, chi_word,
                                                       64'h0f0f)));
      request = g_chi[0].u_partner.atomic_request(ReqAtomicCompare, 0, traffic_addr(0, 8 * word),
                                                  Size16, 1'b0, 64'h0, 64'h0000_3300_0000_0000);
      burst.push_back(traffic_submit(0, request));
      sweep_tile_launch(addr, opcodes, wakes);

      // rst_ni at the falling edge, offset + 1 cycles after the posting
      repeat (offset + 1) @(negedge clk);
      sweep_link_watch = 1'b1;
      rst_n = 1'b0;
      fall = cycle;
      repeat (4) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;

      // every request gets one completion, normal or NDERR as the model allows
      foreach (burst[i]) begin
        chi_record_t record;
        traffic_await(0, burst[i]);
        record = traffic_records[0][burst[i]];
        if (record.aborted || record.comp_count + record.read_count != 1 ||
            !(traffic_completion_error(record) inside {RespErrOk, RespErrNonData}))
          error($sformatf("%s: request %0d ended aborted %0d with %0d completions, RespErr %0d",
                          what, i, record.aborted, record.comp_count + record.read_count,
                          traffic_completion_error(record)));
        if (traffic_completion_error(record) == RespErrOk) normal++;
      end

      // the zeroing, then REQ credits again
      traffic_req_credit_cycles[0].delete();
      traffic_logging = 1'b1;
      wait_init();
      zeroed = cycle;
      sweep_link_watch = 1'b0;
      wait_cycles(100);
      traffic_logging = 1'b0;
      if (traffic_req_credit_cycles[0].size() == 0 && g_chi[0].u_partner.tx_credit[0] == 0)
        error($sformatf("%s: no REQ credit within 100 cycles of the zeroing", what));
      if (g_chi[0].u_partner.tx_credit[1] != 15)
        error($sformatf("%s: partner holds %0d RXDAT credits, expected 15", what,
                        g_chi[0].u_partner.tx_credit[1]));

      // launches cut by the reset, or sent after it, end before their windows are used again
      foreach (sweep_tiles[i]) finish_window(sweep_tiles[i], 0, status);

      // the CHI-only word is zero, and the others agree with the model
      reads[0] = traffic_submit(0, traffic_read(0, chi_word));
      reads[1] = traffic_submit(0, traffic_read(0, word));
      reads[2] = traffic_submit(0, traffic_read(0, word + 1));
      foreach (reads[i]) begin
        traffic_await(0, reads[i]);
        if (traffic_completion_error(traffic_records[0][reads[i]]) != RespErrOk)
          error($sformatf("%s: read %0d after the zeroing failed", what, i));
      end
      if (chi_value(traffic_records[0][reads[0]]) != 0)
        error($sformatf("%s: CHI word reads %0h after rst_ni", what,
                        chi_value(traffic_records[0][reads[0]])));
      amo_ok(SweepReader, 1, sync_addr(0, chi_word), AmoLoad, 1'b1, WakeNone, '0, old);
      if (old != 0) error($sformatf("%s: tile LOAD of the CHI word reads %0h", what, old));
      amo_ok(SweepReader, 1, sync_addr(0, word), AmoLoad, 1'b1, WakeNone, '0, old);
      amo_ok(SweepReader, 1, sync_addr(0, word + 1), AmoLoad, 1'b1, WakeNone, '0, old);

      // a CHI atomic and a tile AMO on the zeroed word
      after[0] = traffic_submit(0, traffic_atomic(0, ReqAtomicLoad | AtomicAdd, chi_word, 64'h5));
      traffic_await(0, after[0]);
      if (traffic_completion_error(traffic_records[0][after[0]]) != RespErrOk ||
          chi_value(traffic_records[0][after[0]]) != 0)
        error($sformatf("%s: AtomicLoad after the zeroing ended %0d with %0h", what,
                        traffic_completion_error(traffic_records[0][after[0]]),
                        chi_value(traffic_records[0][after[0]])));
      amo_ok(SweepReader, 1, sync_addr(0, chi_word), AmoAdd, 1'b1, WakeNone, 64'h30, old);
      if (old != 5) error($sformatf("%s: tile ADD after the CHI atomic saw %0h", what, old));
      after[1] = traffic_submit(0, traffic_read(0, chi_word));
      traffic_await(0, after[1]);
      if (chi_value(traffic_records[0][after[1]]) != 64'h35)
        error($sformatf("%s: CHI word reads %0h, expected 35", what,
                        chi_value(traffic_records[0][after[1]])));
      traffic_wait_idle(0);
      sweep_counters(what);
      $display("%s: %0d of %0d requests completed OK, INIT_STATUS read 3 %0d cycles after rst_ni",
               what, normal, burst.size(), zeroed - fall);
    end

    sweep_new_requests(590, "after the sweep");
    check_amo_counters();
    u_model.check_drained();
  endtask

  initial begin
    wait (traffic_selected == 7);
    test_chi_rst_sweep();
    traffic_finished = 1'b1;
  end

  initial begin
    wait (traffic_selected == 8);
    test_rst_alone_sweep();
    traffic_finished = 1'b1;
  end
