  longint unsigned irq_rise[NumTiles];

  // first cycle in which irq_o of each listed tile is seen high, 0 when it stays low
  task automatic irq_watch(int unsigned tiles[$], longint unsigned cycles);
    foreach (tiles[i]) irq_rise[tiles[i]] = 0;
    repeat (cycles) begin
      @(negedge clk);
      foreach (tiles[i]) begin
        if (irq[tiles[i]] === 1'b1 && irq_rise[tiles[i]] == 0) irq_rise[tiles[i]] = cycle;
      end
    end
  endtask

  function automatic longint unsigned lease_late(longint unsigned limit);
    return limit + (limit >> 4) + 24 + IrqSlack;
  endfunction

  // expiry between limit after the earliest and lease_late after the latest possible start
  task automatic check_expiry(string what, int unsigned t, longint unsigned start_low,
                              longint unsigned start_high, longint unsigned limit);
    if (irq_rise[t] == 0) begin
      error($sformatf("%s: irq_o of tile %0d never rose", what, t));
    end else if (irq_rise[t] < start_low + limit || irq_rise[t] > start_high + lease_late(limit)) begin
      error($sformatf("%s: irq_o of tile %0d rose at %0d, expected %0d to %0d", what, t,
                      irq_rise[t], start_low + limit, start_high + lease_late(limit)));
    end else begin
      $display("%s: lease interrupt %0d cycles after the latest start, limit %0d", what,
               irq_rise[t] - start_high, limit);
    end
  endtask

  task automatic expect_irq_bits(int unsigned t, logic [2:0] expected, string what);
    logic [2:0] bits;
    irq_status(t, bits);
    if (bits !== expected) begin
      error($sformatf("%s: tile %0d IRQ_STATUS %0b, expected %0b", what, t, bits, expected));
    end
  endtask

  task automatic expect_log(int unsigned held, int unsigned dropped, string what);
    int unsigned now_held;
    int unsigned now_dropped;
    errlog_status(now_held, now_dropped);
    if (now_held != held || now_dropped != dropped) begin
      error($sformatf("%s: error log holds %0d and dropped %0d, expected %0d and %0d", what,
                      now_held, now_dropped, held, dropped));
    end
  endtask

  task automatic expect_head(lease_hold_t hold, string what);
    errlog_rec_t record;
    errlog_head(record);
    if (!lease_match(record, hold)) begin
      error($sformatf("%s: record %s, expected LeaseExpired addr %0h slice %0d tile %0d", what,
                      record_text(record), hold.addr, hold.slice, hold.tile));
    end
  endtask

  // expiry of a held object with a gated waiter behind it; the holder is tile 1 and the
  // error interrupt goes to tile 7
  task automatic lease_scenario(string what, longint unsigned limit, lease_hold_t hold,
                                longint unsigned start_low, longint unsigned start_high,
                                int unsigned holder_window, logic [5:0] held_status,
                                int unsigned waiter, int unsigned waiter_window);
    int unsigned watched[$] = '{hold.tile, 7};
    logic [5:0] status;
    irq_watch(watched, start_high + lease_late(limit) + 40 - cycle);
    check_expiry(what, hold.tile, start_low, start_high, limit);
    if (irq_rise[7] == 0) error($sformatf("%s: error interrupt of tile 7 never rose", what));
    expect_irq_bits(hold.tile, 3'b001, what);
    expect_irq_bits(7, 3'b010, what);
    expect_log(1, 0, what);
    expect_head(hold, what);

    // nothing else changes
    read_status(hold.tile, holder_window, status);
    if (status !== held_status) error($sformatf("%s: holder STATUS %0h after expiry", what, status));
    expect_blocked(waiter, {what, ", waiter after expiry"});

    // at most once
    wait_cycles(2 * limit + 100);
    expect_log(1, 0, what);

    // the lease bit clears by W1C, the error bit only once the log is empty
    irq_write(hold.tile, 0, 3'b001);
    expect_irq_bits(hold.tile, 3'b000, what);
    wait_cycles(2);
    if (irq[hold.tile] !== 1'b0) error($sformatf("%s: irq_o of the holder high after its clear", what));
    irq_write(7, 0, 3'b010);
    expect_irq_bits(7, 3'b010, {what, ", error bit with a record held"});
    csr_write(CsrErrLogPop, 0);
    expect_log(0, 0, what);
    irq_write(7, 0, 3'b010);
    expect_irq_bits(7, 3'b000, {what, ", error bit after the pop"});
    wait_cycles(2);
    if (irq[7] !== 1'b0) error($sformatf("%s: error irq_o high with the log empty", what));
  endtask

  task automatic lease_setup(longint unsigned limit);
    wait_init();
    csr_write(CsrErrTarget, 7);
    irq_write(7, 8, 3'b010);
    irq_write(1, 8, 3'b001);
    csr_write(CsrLeaseLimit, 32'(limit));
  endtask

  task automatic test_lease_qlock();
    longint unsigned limit = 400;
    logic [LockAddrW-1:0] lock = find_lock(1, -1, 0, 40'h51_0000);
    lease_hold_t hold = '{tile: 1, addr: 40'(lock), slice: slice_of(lock)};
    axi_result_t launched;
    axi_result_t granted;
    logic [5:0] status;
    lease_setup(limit);

    timed_launch(1, 0, WinLockAcq, AxiDataW'(lock), launched);
    timed_settle(1, 0, status, granted);
    if (status != {1'b1, 1'b0, StOk}) error($sformatf("holder acquire ended %0h", status));
    launch(2, 3, WinLockAcq, AxiDataW'(lock));
    block_on(2, 3);
    lease_scenario("queue lock", limit, hold, launched.w_last_cycle, granted.r_first_valid_cycle, 0,
                   {1'b1, 1'b0, StOk}, 2, 3);

    // the waiter gets the lock only from a release, and with leases off keeps it quietly
    csr_write(CsrLeaseLimit, 0);
    lock_release(1, 0);
    expect_unblocked(2, {1'b1, 1'b0, StOk}, "waiter after the release");
    wait_cycles(3 * limit);
    expect_log(0, 0, "lease limit 0");
    expect_irq_bits(2, 3'b000, "lease limit 0");
    lock_release(2, 3);
    wait_cycles(100);
    u_model.check_drained();
  endtask

  task automatic test_lease_range();
    longint unsigned limit = 300;
    int unsigned domains[2] = '{1, DomainsPerSlice * (NumSlices - 1) + 2};
    int unsigned windows[2] = '{5, 9};
    lease_setup(limit);
    foreach (domains[i]) begin
      int unsigned d = domains[i];
      int unsigned w = windows[i];
      lease_hold_t hold = '{tile: 1, addr: 40'({w[3:0], 3'b000, 5'(d)}), slice: d / DomainsPerSlice};
      axi_result_t launched;
      axi_result_t granted;
      logic [5:0] status;
      string what = $sformatf("range group in domain %0d", d);
      u_model.set_range_exact(d, 1'b1);
      range_add(1, w, d, 'h2000, 'h40);
      range_add(1, w, d, 'h3000, 'h8);
      timed_launch(1, w, WinRangeBegin, '0, launched);
      timed_settle(1, w, status, granted);
      if (status != RangeHeld) error($sformatf("%s: holder ended %0h", what, status));
      range_group(2, 4, d, '{span('h3004, 'h10)});
      block_on(2, 4);
      lease_scenario(what, limit, hold, launched.w_last_cycle, granted.r_first_valid_cycle, w,
                     RangeHeld, 2, 4);
      range_release(1, w);
      expect_unblocked(2, RangeHeld, {what, ", waiter after the end"});
      range_release(2, 4);
      // the waiter's own lease may have run out meanwhile
      wait_cycles(lease_late(limit));
      begin
        errlog_rec_t records[$];
        int unsigned dropped;
        errlog_drain(records, dropped);
        foreach (records[k]) begin
          if (records[k].tile != 2 || records[k].code != ErrLeaseExpired) begin
            error($sformatf("%s: unexpected record %s", what, record_text(records[k])));
          end
        end
      end
      irq_write(7, 0, 3'b010);
    end
    wait_cycles(100);
    u_model.check_drained();
  endtask

  // LEASE_LIMIT 0 stops running leases, and a change restarts them from the write
  task automatic test_lease_off_restart();
    longint unsigned limit = 500;
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h52_0000);
    lease_hold_t hold = '{tile: 1, addr: 40'(lock), slice: slice_of(lock)};
    int unsigned watched[$] = '{1};
    axi_result_t launched;
    axi_result_t granted;
    axi_result_t written;
    logic [5:0] status;
    longint unsigned write_low;
    longint unsigned write_high;
    lease_setup(limit);

    // stopped half way, nothing expires
    timed_launch(1, 0, WinLockAcq, AxiDataW'(lock), launched);
    timed_settle(1, 0, status, granted);
    wait_cycles(limit / 2);
    csr_write(CsrLeaseLimit, 0);
    irq_watch(watched, 3 * limit);
    if (irq_rise[1] != 0) error("lease interrupt after LEASE_LIMIT was set to 0");
    expect_log(0, 0, "lease stopped");

    // set again while held: the lease runs from the write
    write_low = cycle;
    csr_write(CsrLeaseLimit, 32'(limit));
    write_high = cycle;
    irq_watch(watched, lease_late(limit) + 40);
    check_expiry("lease restarted by LEASE_LIMIT", 1, write_low, write_high, limit);
    expect_log(1, 0, "lease restarted");
    expect_head(hold, "lease restarted");
    csr_write(CsrErrLogPop, 0);
    irq_write(1, 0, 3'b001);

    // a change during a running lease restarts it
    lock_release(1, 0);
    timed_launch(1, 0, WinLockAcq, AxiDataW'(lock), launched);
    timed_settle(1, 0, status, granted);
    wait_cycles(limit - 100);
    write_low = cycle;
    csr_write(CsrLeaseLimit, 32'(limit + 16));
    write_high = cycle;
    irq_watch(watched, lease_late(limit + 16) + 40);
    check_expiry("lease changed while running", 1, write_low, write_high, limit + 16);
    expect_log(1, 0, "lease changed");
    expect_head(hold, "lease changed");
    csr_write(CsrErrLogPop, 0);
    irq_write(1, 0, 3'b001);
    irq_write(7, 0, 3'b010);
    csr_write(CsrLeaseLimit, 0);
    lock_release(1, 0);
    wait_cycles(100);
    u_model.check_drained();
  endtask

  // lease expiries of one-cycle leases fill the log past its depth
  lease_hold_t lease_made[$];

  task automatic lease_holds(int unsigned t, int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      logic [LockAddrW-1:0] lock = find_lock(t % NumSlices, -1, t * 4 + n % 4, 40'h60_0000);
      logic [5:0] status;
      acquire(t, n % 2, lock, status);
      lease_made.push_back('{tile: t, addr: 40'(lock), slice: slice_of(lock)});
      wait_cycles(lease_late(1) + 30);
      lock_release(t, n % 2);
    end
  endtask

  task automatic lease_burst(int unsigned per_tile, int unsigned tiles);
    for (int unsigned t = 0; t < tiles; t++) begin
      fork
        automatic int unsigned tile = t;
        lease_holds(tile, per_tile);
      join_none
    end
    wait fork;
    wait_cycles(40);
  endtask

  task automatic check_lease_records(int unsigned count, string what);
    for (int unsigned i = 0; i < count; i++) begin
      errlog_rec_t record;
      bit found = 1'b0;
      errlog_head(record);
      foreach (lease_made[k]) if (lease_match(record, lease_made[k])) found = 1'b1;
      if (!found) error($sformatf("%s: record %0d (%s) matches no expired hold", what, i,
                                  record_text(record)));
      csr_write(CsrErrLogPop, 0);
    end
  endtask

  task automatic test_errlog_overflow();
    errlog_rec_t record;
    int unsigned held;
    int unsigned dropped;
    lease_setup(1);
    irq_write(1, 8, 3'b000);

    // 20 expiries: 16 kept, 4 dropped
    lease_burst(1, NumTiles);
    lease_burst(1, 4);
    expect_log(16, 4, "20 expiries");
    if (irq[7] !== 1'b1) error("error interrupt low with a full log");
    check_lease_records(3, "first records");
    expect_log(13, 4, "after 3 pops");

    // past 255 drops
    lease_burst(17, NumTiles);
    expect_log(16, 255, "saturated");
    check_lease_records(16, "after saturation");
    expect_log(0, 255, "emptied");

    // an empty log reads zero and ignores a pop
    errlog_head(record);
    if (record.addr != 0 || record.slice != 0 || record.tile != 0 || record.code != 0) begin
      error($sformatf("empty log head %s", record_text(record)));
    end
    csr_write(CsrErrLogPop, 0);
    expect_log(0, 255, "pop of an empty log");
    // tile 7 held leases of its own in the bursts, so its lease bit is cleared as well
    irq_write(7, 0, 3'b011);
    expect_irq_bits(7, 3'b000, "error bit with the log empty");

    // a target beyond the tiles raises no error bit anywhere
    csr_write(CsrErrTarget, 63);
    lease_made.delete();
    lease_burst(1, 2);
    expect_log(2, 255, "two more");
    for (int unsigned t = 0; t < NumTiles; t++) begin
      logic [2:0] bits;
      irq_status(t, bits);
      if (bits[IrqError]) error($sformatf("tile %0d error bit set with ERR_TARGET 63", t));
    end
    check_lease_records(2, "two more");
    csr_write(CsrLeaseLimit, 0);

    // only rst_ni clears the drop count
    system_reset();
    wait_init();
    expect_log(0, 0, "after rst_ni");
    wait_cycles(20);
    u_model.check_drained();
  endtask
