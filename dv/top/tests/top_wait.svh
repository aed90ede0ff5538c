  task automatic test_wait_wake();
    logic [SyncAddrW-1:0] halves = sync_addr(NumSlices - 1, 200);
    logic [SyncAddrW-1:0] fifo = sync_addr(NumSlices - 1, 201);
    logic [SyncAddrW-1:0] every = sync_addr(0, 202);
    logic [SyncAddrW-1:0] quiet = sync_addr(0, 203);
    logic [SyncAddrW-1:0] twin = sync_addr(NumSlices - 1, 203);
    logic [63:0] old;
    logic [5:0] status;
    logic [31:0] wait_max;
    logic [31:0] wait_sum;
    int unsigned order[6] = '{1, 2, 3, 6, 7, 8};
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) set_traffic(t, $urandom_range(2, 0), $urandom_range(30, 0));

    // wake-one on the low half leaves the older waiter of the high half asleep
    wait_launch(2, 0, halves + 4, 1'b0, 0);
    wait_cycles(100);
    wait_launch(3, 0, halves, 1'b0, 0);
    wait_cycles(100);
    amo_ok(4, 0, halves, AmoAdd, 1'b0, WakeOne, 5, old);
    expect_woken(3, 0, "wake-one on the low half");
    wait_cycles(100);
    expect_asleep(2, 0, "high-half waiter after a low-half wake-one");
    amo_ok(4, 0, halves + 4, AmoAdd, 1'b0, WakeOne, 1, old);
    expect_woken(2, 0, "wake-one on the high half");

    // wake-one follows arrival order; the 64-bit waiter takes its place in the queue
    foreach (order[i]) begin
      if (i == 2) wait_launch(order[i], 1, fifo, 1'b1, 0);
      else wait_launch(order[i], 1, fifo, 1'b0, 0);
      wait_cycles(80);
    end
    foreach (order[i]) begin
      amo_ok(0, 1, fifo, AmoAdd, 1'b0, WakeOne, 1, old);
      expect_woken(order[i], 1, $sformatf("wake-one %0d in order", i));
      wait_cycles(60);
      for (int unsigned k = i + 1; k < 6; k++) expect_asleep(order[k], 1, $sformatf("after wake-one %0d", i));
    end

    // wake-all wakes every overlapping waiter and no other
    wait_launch(1, 2, every, 1'b0, 0);
    wait_launch(2, 2, every + 4, 1'b0, 0);
    wait_launch(3, 2, every, 1'b1, 0);
    wait_launch(4, 2, every, 1'b0, 0);
    wait_cycles(100);
    amo_ok(0, 2, every, AmoOr, 1'b0, WakeAll, 64'h8000_0000, old);
    expect_woken(1, 2, "wake-all, low half");
    expect_woken(3, 2, "wake-all, 64-bit waiter");
    expect_woken(4, 2, "wake-all, second low-half waiter");
    wait_cycles(60);
    expect_asleep(2, 2, "high-half waiter after a low-half wake-all");
    amo_ok(0, 2, every + 4, AmoSwap, 1'b0, WakeAll, 64'h77, old);
    expect_woken(2, 2, "wake-all, high half");

    // operations that leave the bytes unchanged, or wake nobody, or miss the waiter's bytes
    wait_launch(5, 3, quiet, 1'b0, 0);
    wait_launch(6, 3, twin, 1'b0, 0);
    wait_cycles(100);
    amo_ok(0, 3, quiet, AmoLoad, 1'b0, WakeAll, 0, old);
    amo_ok(0, 3, quiet, AmoOr, 1'b0, WakeAll, 0, old);
    amo_ok(0, 3, quiet, AmoAnd, 1'b0, WakeAll, 64'hffff_ffff, old);
    amo_ok(0, 3, quiet, AmoSwap, 1'b0, WakeOne, 0, old);
    amo_ok(0, 3, quiet, AmoCas, 1'b0, WakeAll, 9, old, 7);
    amo_ok(0, 3, quiet, AmoUmin, 1'b0, WakeAll, 5, old);
    amo_ok(0, 3, quiet, AmoSmax, 1'b0, WakeOne, 64'hffff_ffff, old);
    amo_ok(0, 3, quiet, AmoAdd, 1'b0, WakeAll, 0, old);
    amo_ok(0, 3, quiet, AmoXor, 1'b1, WakeAll, 0, old);
    amo_ok(0, 3, quiet + 4, AmoAdd, 1'b0, WakeAll, 3, old);
    amo_ok(0, 3, quiet, AmoAdd, 1'b0, WakeNone, 3, old);
    amo_ok(0, 3, quiet + 8, AmoAdd, 1'b1, WakeAll, 3, old);
    amo_ok(0, 3, twin + 8, AmoAdd, 1'b1, WakeAll, 3, old);
    wait_cycles(60);
    expect_asleep(5, 3, "after operations that must not wake");
    expect_asleep(6, 3, "after operations that must not wake");

    // a 64-bit AMO that changes only the high half writes both halves, so it wakes a low-half waiter
    amo_ok(0, 3, quiet, AmoAdd, 1'b1, WakeOne, 64'h1_0000_0000, old);
    expect_woken(5, 3, "64-bit wake-one changing the other half");
    amo_ok(0, 3, twin, AmoCas, 1'b0, WakeOne, 4, old, 0);
    expect_woken(6, 3, "CAS that succeeds");

    // waits that do not match end at once, also when only one half differs
    wait_launch(7, 4, quiet, 1'b0, 1);
    expect_woken(7, 4, "32-bit wait on another value", StMismatch);
    amo_ok(0, 3, quiet, AmoLoad, 1'b1, WakeNone, 0, old);
    wait_launch(7, 4, quiet, 1'b1, {old[63:32] + 32'h1, old[31:0]});
    expect_woken(7, 4, "64-bit wait with the high half different", StMismatch);
    wait_launch(7, 4, quiet, 1'b1, old);
    wait_cycles(60);
    expect_asleep(7, 4, "64-bit wait on the current value");

    // a gated waiter is woken through wake_o
    wait_launch(9, 0, quiet, 1'b1, old);
    fork
      begin
        finish_window(9, 0, status);
        if (status != {2'b00, StOk}) error($sformatf("gated waiter ended %0h", status));
      end
      begin
        wait_frozen(9);
        amo_ok(0, 3, quiet, AmoXor, 1'b1, WakeAll, 64'h10, old);
      end
    join
    expect_woken(7, 4, "wake-all of the 64-bit wait");

    check_amo_counters();
    read_counter(NumSlices - 1, CntWaitMax, wait_max);
    read_counter(NumSlices - 1, CntWaitSumLo, wait_sum);
    if (wait_max < 100 || wait_sum < wait_max) begin
      error($sformatf("slice %0d WAIT_MAX %0d WAIT_SUM %0d after waits of over 100 cycles",
                      NumSlices - 1, wait_max, wait_sum));
    end
    $display("slice %0d WAIT_MAX %0d WAIT_SUM %0d", NumSlices - 1, wait_max, wait_sum);
    u_model.check_drained();
  endtask

  // 256 waiters fill one home, the next wait answers FULL, and the entries come back
  task automatic test_wait_full();
    int unsigned slice = 2 % NumSlices;
    int unsigned windows = WaiterEntries / NumTiles;
    logic [31:0] waits;
    logic [63:0] old;
    logic [5:0] status;
    int unsigned tries = 0;
    if (windows + 2 > NumWindows) abort("the full waiter table needs the large build");
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(2, 0), $urandom_range(20, 0));
      set_gate(t, 1'b0, 0, 0, 1, 1);
      fork
        automatic int unsigned tile = t;
        for (int unsigned w = 0; w < windows; w++) begin
          wait_launch(tile, w, sync_addr(slice, (tile * windows + w) % 16, w % 3 == 1), w % 3 == 0, 0);
        end
      join_none
    end
    wait fork;
    do begin
      wait_cycles(50);
      read_counter(slice, CntWait, waits);
      tries++;
    end while (waits < WaiterEntries && tries < 100);
    if (waits != WaiterEntries) error($sformatf("WAIT counter %0d after %0d waits", waits, WaiterEntries));
    expect_asleep(0, 0, "first waiter");
    expect_asleep(NumTiles - 1, windows - 1, "last waiter");

    // one more on the full home, and one on another home
    wait_launch(0, windows, sync_addr(slice, 20), 1'b1, 0);
    expect_woken(0, windows, "wait on a full home", StFull);
    wait_launch(1, windows, sync_addr((slice + 1) % NumSlices, 20), 1'b1, 0);
    wait_cycles(100);
    expect_asleep(1, windows, "wait on another home");

    // every word changes under wake-all
    for (int unsigned i = 0; i < 16; i++) begin
      amo_ok(i % NumTiles, windows + 1, sync_addr(slice, i), AmoSwap, 1'b1, WakeAll, 64'h1_0000_0001, old);
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < windows; w++) expect_woken(t, w, "woken by the wake-all sweep");
    end
    amo_ok(2, windows + 1, sync_addr((slice + 1) % NumSlices, 20), AmoAdd, 1'b1, WakeOne, 1, old);
    expect_woken(1, windows, "wait on another home");

    // the freed entries take new waits
    wait_launch(0, windows, sync_addr(slice, 20), 1'b1, 0);
    wait_cycles(100);
    expect_asleep(0, windows, "wait after the entries were freed");
    amo_ok(3, windows + 1, sync_addr(slice, 20), AmoAdd, 1'b1, WakeAll, 1, old);
    expect_woken(0, windows, "wait after the entries were freed");
    check_amo_counters();
    u_model.check_drained();
  endtask

  // a wake-all meets every cycle of the gate entry of two waiters, for each controller latency
  task automatic test_wait_gate_race();
    int unsigned waker = 0;
    int unsigned waiters[2] = '{6, 9};
    logic [SyncAddrW-1:0] word = sync_addr(0, 300);
    logic [63:0] value = 0;
    int unsigned runs = 0;
    int unsigned entered = 0;
    int unsigned stops_before = g_tile[9].u_ctrl.stops;
    wait_init();
    knob_r_hold_high[9] = 1'b1;
    for (int unsigned latency = 0; latency <= 3; latency++) begin
      for (int unsigned delay = 0; delay <= 30; delay++) begin
        int unsigned entries_before[2];
        int unsigned reads[2];
        int unsigned number;
        logic [1:0] resp;
        logic [5:0] status;
        logic [63:0] old;
        foreach (waiters[i]) begin
          set_gate(waiters[i], 1'b1, latency, latency, latency < 1 ? 1 : latency, latency < 1 ? 1 : latency);
          knob_restart_max[waiters[i]] = latency;
          knob_drop_max[waiters[i]] = latency;
          wait_launch(waiters[i], 0, word, 1'b1, value);
        end
        axi_write(waker, reg_addr(0, WinArg0), 64'h1, resp);
        wait_cycles(60);
        foreach (waiters[i]) entries_before[i] = gate_entries[waiters[i]];
        number = post_write(waker, reg_addr(0, WinAmo), amo_command(word, AmoAdd, 1'b1, WakeAll));
        wait_cycles(delay);
        foreach (waiters[i]) reads[i] = post_read(waiters[i], reg_addr(0, WinWait));
        foreach (waiters[i]) begin
          axi_result_t result;
          wait_result(reads[i], result);
          if (result.data[0][5:0] != {2'b00, StOk}) begin
            error($sformatf("latency %0d delay %0d: tile %0d WAIT returned %0h", latency, delay,
                            waiters[i], result.data[0]));
          end
        end
        begin
          axi_result_t result;
          wait_result(number, result);
        end
        finish_window(waker, 0, status);
        axi_read(waker, reg_addr(0, WinResult), old, resp);
        value++;
        wait_cycles(4);
        foreach (waiters[i]) begin
          int unsigned t = waiters[i];
          if (gate_entries[t] != entries_before[i]) entered++;
          if (frozen[t] || wake[t] || wait_ack[t] || wait_req[t]) begin
            error($sformatf("latency %0d delay %0d: tile %0d left with frozen %0d wake %0d ack %0d req %0d",
                            latency, delay, t, frozen[t], wake[t], wait_ack[t], wait_req[t]));
          end
        end
        runs++;
        wait_cycles(20);
      end
    end
    $display("wake-all gate entry races: %0d runs, %0d waiter entries with wait_ack raised, %0d clock stops of tile 9",
             runs, entered, g_tile[9].u_ctrl.stops - stops_before);
    u_model.check_drained();
  endtask
