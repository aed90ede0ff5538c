  // four-core scenario of the C-Lock paper, tiles 0 to 3 in domain 0
  task automatic test_range_c_lock();
    int unsigned d = 0;
    longint unsigned gated_before[4];
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(0, 3);
    for (int unsigned t = 0; t < 4; t++) gated_before[t] = gated_cycles[t];

    range_group(1, 0, d, '{span('h100, 4), span('h104, 4)});
    expect_settle(1, 0, RangeHeld, "T0");

    range_group(3, 0, d, '{span('h100, 4)});
    block_on(3, 0);
    wait_cycles(Step);
    expect_blocked(3, "T1");
    expect_status(1, 0, RangeHeld, "T1");

    range_group(1, 1, d, '{span('h108, 4)});
    expect_settle(1, 1, RangeHeld, "T2");
    expect_blocked(3, "T2");

    range_group(0, 0, d, '{span('h10A, 1)});
    block_on(0, 0);
    wait_cycles(Step);
    expect_blocked(0, "T3");
    expect_blocked(3, "T3");

    range_group(2, 0, d, '{span('h108, 4)});
    block_on(2, 0);
    wait_cycles(Step);
    expect_blocked(0, "T4");
    expect_blocked(2, "T4");
    expect_blocked(3, "T4");
    expect_status(1, 0, RangeHeld, "T4");
    expect_status(1, 1, RangeHeld, "T4");

    range_release(1, 1);
    expect_unblocked(0, RangeHeld, "T5");
    wait_cycles(Step);
    expect_status(0, 0, RangeHeld, "T5");
    expect_status(1, 1, RangeDone, "T5");
    expect_status(1, 0, RangeHeld, "T5");
    expect_blocked(2, "T5");
    expect_blocked(3, "T5");

    range_release(0, 0);
    expect_unblocked(2, RangeHeld, "T6");
    wait_cycles(Step);
    expect_status(2, 0, RangeHeld, "T6");
    expect_status(0, 0, RangeDone, "T6");
    expect_blocked(3, "T6");

    range_release(1, 0);
    expect_unblocked(3, RangeHeld, "T7");
    expect_status(3, 0, RangeHeld, "T7");
    expect_status(2, 0, RangeHeld, "T7");

    range_release(2, 0);
    wait_cycles(Step);
    expect_status(2, 0, RangeDone, "T8");
    expect_status(3, 0, RangeHeld, "T8");

    range_release(3, 0);
    wait_cycles(Step);
    for (int unsigned t = 0; t < 4; t++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        if (t == 1 || w == 0) expect_status(t, w, RangeDone, "T9");
      end
    end

    if (!(gate_at[3] < gate_at[0] && gate_at[0] < gate_at[2])) begin
      error($sformatf("gate order: tile 3 at %0d, tile 0 at %0d, tile 2 at %0d", gate_at[3],
                      gate_at[0], gate_at[2]));
    end
    if (!(done_at[0] < done_at[2] && done_at[2] < done_at[3])) begin
      error($sformatf("grant order: tile 0 at %0d, tile 2 at %0d, tile 3 at %0d", done_at[0],
                      done_at[2], done_at[3]));
    end
    for (int unsigned t = 0; t < 4; t++) begin
      if (t != 1 && gated_cycles[t] == gated_before[t]) error($sformatf("tile %0d never gated", t));
    end
    $display("gated at %0d %0d %0d (tiles 3 0 2), granted at %0d %0d %0d (tiles 0 2 3)", gate_at[3],
             gate_at[0], gate_at[2], done_at[0], done_at[2], done_at[3]);
    check_range_counters();
    u_model.check_drained();
  endtask

  // 1-byte ranges against a held 4-byte range, of the same tile and of others
  task automatic test_range_byte_in_word();
    int unsigned d = 5;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(0, NumTiles - 1);

    range_group(2, 0, d, '{span('h4000, 4)});
    expect_settle(2, 0, RangeHeld, "word");
    range_group(9, 0, d, '{span('h4002, 1)});
    block_on(9, 0);
    wait_cycles(Step);
    expect_blocked(9, "other tile, byte 2");

    // same tile, inside its own word, past a waiter on that byte
    range_group(2, 1, d, '{span('h4002, 1)});
    expect_settle(2, 1, RangeHeld, "same tile, byte 2");
    range_group(11, 0, d, '{span('h4003, 1)});
    block_on(11, 0);
    range_group(12, 0, d, '{span('h4004, 1)});
    expect_settle(12, 0, RangeHeld, "byte after the word");
    range_group(13, 0, d, '{span('h3fff, 1)});
    expect_settle(13, 0, RangeHeld, "byte before the word");
    wait_cycles(Step);
    expect_blocked(9, "byte 2");
    expect_blocked(11, "byte 3");

    // the word goes, the nested byte stays
    range_release(2, 0);
    expect_unblocked(11, RangeHeld, "byte 3 after the word");
    wait_cycles(Step);
    expect_blocked(9, "byte 2 behind the nested byte");
    range_release(2, 1);
    expect_unblocked(9, RangeHeld, "byte 2 after the nested byte");
    range_release(9, 0);
    range_release(11, 0);
    range_release(12, 0);
    range_release(13, 0);

    // a held byte against a word: of another tile it waits, of the same tile it is granted
    range_group(3, 0, d, '{span('h5001, 1)});
    expect_settle(3, 0, RangeHeld, "held byte");
    range_group(4, 0, d, '{span('h5000, 4)});
    block_on(4, 0);
    range_group(3, 1, d, '{span('h5000, 4)});
    wait_cycles(Step);
    expect_status(3, 1, RangePending, "same tile word behind an older waiter");
    range_release(3, 0);
    expect_unblocked(4, RangeHeld, "word after the byte");
    wait_cycles(Step);
    expect_status(3, 1, RangePending, "same tile word behind the granted waiter");
    range_release(4, 0);
    expect_settle(3, 1, RangeHeld, "same tile word last");
    range_release(3, 1);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // nesting inside a held range while other tiles wait on those bytes
  task automatic test_range_nesting();
    int unsigned d = 1;
    logic [5:0] status;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(0, NumTiles - 1);

    range_group(4, 0, d, '{span('h1000, 'h100)});
    expect_settle(4, 0, RangeHeld, "outer");
    range_group(5, 0, d, '{span('h1040, 'h10)});
    block_on(5, 0);
    range_group(6, 0, d, '{span('h10f0, 'h20)});
    block_on(6, 0);
    wait_cycles(Step);
    expect_blocked(5, "waiter inside");
    expect_blocked(6, "waiter across the end");

    range_group(4, 1, d, '{span('h1040, 8), span('h1080, 4)});
    expect_settle(4, 1, RangeHeld, "nested past a waiter");
    range_group(4, 2, d, '{span('h1048, 'h10)});
    expect_settle(4, 2, RangeHeld, "nested over a waiter");
    range_group(4, 3, d, '{span('h10f8, 'h10)});
    wait_cycles(Step);
    expect_status(4, 3, RangePending, "not wholly inside");
    range_group(4, 4, d, '{span('h1000, 'h100)});
    expect_settle(4, 4, RangeHeld, "nested equal to the outer range");

    range_release(4, 1);
    range_release(4, 2);
    range_release(4, 4);
    wait_cycles(Step);
    expect_blocked(5, "outer still held");
    expect_blocked(6, "outer still held");
    expect_status(4, 3, RangePending, "outer still held");

    range_release(4, 0);
    expect_unblocked(5, RangeHeld, "outer released");
    expect_unblocked(6, RangeHeld, "outer released");
    wait_cycles(Step);
    expect_status(4, 3, RangePending, "behind the older waiter, now held");
    range_release(5, 0);
    range_release(6, 0);
    expect_settle(4, 3, RangeHeld, "last");
    range_release(4, 3);

    // an item across two adjacent held ranges is inside neither
    range_group(7, 0, d, '{span('h2000, 'h10), span('h2010, 'h10)});
    expect_settle(7, 0, RangeHeld, "two halves");
    range_group(8, 0, d, '{span('h2008, 'h10)});
    block_on(8, 0);
    range_group(7, 1, d, '{span('h2008, 'h10)});
    range_group(7, 2, d, '{span('h2008, 8)});
    expect_settle(7, 2, RangeHeld, "inside the first half");
    wait_cycles(Step);
    expect_status(7, 1, RangePending, "across both halves");
    expect_blocked(8, "across both halves");
    range_release(7, 2);
    range_release(7, 0);
    expect_unblocked(8, RangeHeld, "halves released");
    wait_cycles(Step);
    expect_status(7, 1, RangePending, "behind the granted waiter");
    range_release(8, 0);
    expect_settle(7, 1, RangeHeld, "after the waiter");
    range_release(7, 1);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // MISUSE and SLVERR rules of the range launches
  task automatic test_range_launch_checks();
    int unsigned d = 2;
    int unsigned t = 3;
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h31_0000);
    logic [6:0] others[6] = '{WinLockAcq, WinLockRel, WinAmo, WinWaitAddr, WinRangeEnd, WinBarrier};
    logic [6:0] launches[9] = '{WinLockAcq, WinLockRel, WinAmo, WinWaitAddr, WinRangeAdd,
                                WinRangeBegin, WinRangeEnd, WinBarrier, WinLockRel};
    logic [5:0] status;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(t, t + 1);

    // first-item MISUSE ends the window at once
    range_add(t, 0, d, 'h100, 0);
    expect_status(t, 0, RangeMisuse, "size 0");
    range_add(t, 0, d, 'h100, 64'h1_0000_0001);
    expect_status(t, 0, RangeMisuse, "size above 2^32");
    range_add(t, 0, d, 40'hff_ffff_fffc, 5);
    expect_status(t, 0, RangeMisuse, "past the top");
    range_add(t, 0, DomainsPerSlice * NumSlices, 'h100, 4);
    expect_status(t, 0, RangeMisuse, "domain beyond the build");
    launch(t, 0, WinRangeBegin, '0);
    expect_status(t, 0, RangeMisuse, "BEGIN without items");
    range_release(t, 0);
    expect_status(t, 0, 6'(StNotHeld), "END on a done window");

    // the largest items are legal
    range_add(t, 1, d, 40'hff_ffff_fffc, 4);
    expect_status(t, 1, RangeIdle, "collecting");
    range_add(t, 1, d, '0, 64'h1_0000_0000);
    launch(t, 1, WinRangeBegin, '0);
    expect_settle(t, 1, RangeHeld, "top byte and 4 GiB");
    range_release(t, 1);
    expect_status(t, 1, RangeDone, "released");

    // later-item MISUSE waits for the home and ends with MISUSE
    range_add(t, 2, d, 'h200, 4);
    range_add(t, 2, d + 1, 'h300, 4);
    expect_settle(t, 2, RangeMisuse, "second item in another domain");
    for (int unsigned i = 0; i < MaxRangeItems; i++) range_add(t, 2, d, 'h1000 + i * 16, 16);
    range_add(t, 2, d, 'h2000, 16);
    expect_settle(t, 2, RangeMisuse, "ninth item");
    range_add(t, 2, d, 'h200, 4);
    range_add(t, 2, d, 'h300, 0);
    expect_settle(t, 2, RangeMisuse, "second item of size 0");

    // COLLECTING takes only RANGE_ADD and RANGE_BEGIN
    range_add(t, 3, d, 'h400, 8);
    foreach (others[i]) launch(t, 3, others[i], '0, AxiRespSlvErr);
    range_add(t, 3, d, 'h408, 8);
    launch(t, 3, WinRangeBegin, '0);
    expect_settle(t, 3, RangeHeld, "group after refused launches");

    // PENDING takes nothing
    range_group(t + 1, 0, d, '{span('h404, 1)});
    wait_cycles(Step);
    expect_status(t + 1, 0, RangePending, "waiting");
    foreach (launches[i]) launch(t + 1, 0, launches[i], '0, AxiRespSlvErr);
    expect_status(t + 1, 0, RangePending, "still waiting");

    // HOLDING a range takes only RANGE_END
    foreach (launches[i]) begin
      if (launches[i] != WinRangeEnd) launch(t, 3, launches[i], '0, AxiRespSlvErr);
    end
    expect_status(t, 3, RangeHeld, "still held");
    range_release(t, 3);
    expect_settle(t + 1, 0, RangeHeld, "waiter after the END");
    range_release(t + 1, 0);

    // HOLDING a lock refuses the range launches
    acquire(t, 4, lock, status);
    launch(t, 4, WinRangeEnd, '0, AxiRespSlvErr);
    launch(t, 4, WinRangeAdd, range_cmd(d, 'h100), AxiRespSlvErr);
    launch(t, 4, WinRangeBegin, '0, AxiRespSlvErr);
    lock_release(t, 4);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // a RANGE_END of the overlapping holder at every distance from another tile's BEGIN
  task automatic test_range_end_race();
    int unsigned d = 0;
    int unsigned pairs[3][2] = '{'{5, 15}, '{15, 0}, '{0, 5}};
    int unsigned sizes[3] = '{1, 4, 8};
    int unsigned runs = 0;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    foreach (pairs[p]) begin
      int unsigned holder = pairs[p][0];
      int unsigned taker = pairs[p][1];
      foreach (sizes[k]) begin
        int unsigned n = sizes[k];
        for (int distance = -3; distance <= int'(n) + 10; distance++) begin
          range_item_t items[$];
          axi_result_t begin_result, end_result;
          int unsigned begin_op, end_op;
          logic [5:0] status;
          add_spread(items, 'h800, n, 'h10);
          range_group(holder, 0, d, items);
          expect_settle(holder, 0, RangeHeld, "holder");
          foreach (items[i]) range_add(taker, 0, d, items[i].base + 8, 'h10);

          @(posedge clk);
          if (distance >= 0) begin
            begin_op = post_write(taker, reg_addr(0, WinRangeBegin), '0);
            wait_cycles(distance);
            end_op = post_write(holder, reg_addr(0, WinRangeEnd), '0);
          end else begin
            end_op = post_write(holder, reg_addr(0, WinRangeEnd), '0);
            wait_cycles(-distance);
            begin_op = post_write(taker, reg_addr(0, WinRangeBegin), '0);
          end
          wait_result(begin_op, begin_result);
          wait_result(end_op, end_result);
          if (begin_result.resp != AxiRespOkay || end_result.resp != AxiRespOkay) begin
            error($sformatf("race %0d items at %0d: BEGIN %0d END %0d", n, distance,
                            begin_result.resp, end_result.resp));
          end
          poll(taker, 0, 3000, status);
          if (status != RangeHeld) begin
            error($sformatf("tile %0d BEGIN of %0d items with tile %0d END %0d cycles later ended %0h",
                            taker, n, holder, distance, status));
          end
          range_release(taker, 0);
          runs++;
        end
      end
    end
    $display("%0d BEGIN and END races", runs);
    wait_cycles(Step);
    u_model.check_drained();
  endtask
