  // after the threads were cut, every hold is released and every wait woken
  task automatic mixed_cleanup(string what);
    for (int unsigned pass = 0; pass < 4; pass++) begin
      int unsigned open = 0;
      for (int unsigned t = 0; t < NumTiles; t++) begin
        for (int unsigned w = 0; w < NumWindows; w++) begin
          if (u_model.window_holds(t, w)) begin
            if (u_model.range_window(t, w)) range_release(t, w, -1);
            else lock_release(t, w);
          end
        end
      end
      amo_pool = mixed_words;
      amo_sweep();
      for (int unsigned t = 0; t < NumTiles; t++) begin
        for (int unsigned w = 0; w < NumWindows; w++) begin
          logic [5:0] status;
          if (!u_model.window_pending(t, w)) continue;
          poll_window(t, w, 200, status);
          if (status[3:0] == StPending) open++;
        end
      end
      if (open == 0) return;
    end
    error($sformatf("%s: windows still pending after the cleanup", what));
  endtask

  // rst_ni lands in mixed traffic, and every tile presents an access in the first cycle after it
  task automatic test_mixed_rst();
    int unsigned tiles[$];
    int unsigned first_ops[NumTiles];
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'hc8_0000);
    logic [SyncAddrW-1:0] fresh = sync_addr(NumSlices - 1, 900);
    cnt_model_t base[NumSlices];
    logic [5:0] status;
    logic [63:0] old;
    logic [1:0] resp;
    wait_init();
    mixed_prepare();
    all_tiles(tiles);
    mixed_knobs(tiles);
    fork
      mixed_round(tiles, 80);
    join_none
    wait_cycles(1500 + $urandom_range(500, 0));

    // asynchronous assertion, then the first accesses are queued while it is low
    #1;
    rst_n = 1'b0;
    mixed_halt = 1'b1;
    fork
      check_quiet_during_reset();
    join_none
    wait_cycles(6);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, 0, 0);
      case (t)
        0: first_ops[t] = post_write(0, reg_addr(NumWindows - 1, WinAmo),
                                     amo_command(fresh, AmoOr, 1'b1, WakeAll));
        1: first_ops[t] = post_write(1, reg_addr(NumWindows - 1, WinLockAcq), AxiDataW'(lock));
        2: first_ops[t] = post_write(2, reg_addr(NumWindows - 1, WinBarrier),
                                     barrier_cmd(mixed_barriers[0], 1));
        default: first_ops[t] = post_read(t, t % 2 ? reg_addr(t % NumWindows, WinStatus) :
                                          PageTileInfo);
      endcase
    end
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned s = 0; s < NumSlices; s++) mixed_begins[s] = 0;
    @(posedge clk);
    @(negedge clk);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (t < 3 ? !axi_req[t].aw_valid : !axi_req[t].ar_valid) begin
        error($sformatf("tile %0d access not presented in the first cycle after rst_ni", t));
      end
    end
    wait fork;
    mixed_halt = 1'b0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      axi_result_t result;
      wait_result(first_ops[t], result);
      if (result.aborted || result.resp != AxiRespOkay) begin
        error($sformatf("tile %0d first access after rst_ni answered %0d", t, result.resp));
      end
      amo_waiting[t].delete();
    end

    // ARG0 reads zero after rst_ni, so the OR leaves the word at zero
    finish_window(0, NumWindows - 1, status);
    if (status != {2'b00, StOk}) error($sformatf("AMO launched at rst_ni end ended %0h", status));
    axi_read(0, reg_addr(NumWindows - 1, WinResult), old, resp);
    if (old != 0) error($sformatf("AMO launched at rst_ni end saw %0h", old));
    amo_ok(0, NumWindows - 1, fresh, AmoLoad, 1'b1, WakeNone, '0, old);
    if (old != 0) error($sformatf("word after the OR of the zero ARG0 holds %0h", old));
    finish_window(1, NumWindows - 1, status);
    if (status != {1'b1, 1'b0, StOk}) error($sformatf("acquire at rst_ni end ended %0h", status));
    lock_release(1, NumWindows - 1);
    finish_window(2, NumWindows - 1, status);
    if (status != RangeDone) error($sformatf("barrier at rst_ni end ended %0h", status));
    wait_init();

    // what the cut threads launched in the reset's shadow is tidied, then traffic resumes
    mixed_cleanup("after rst_ni");
    foreach (base[s]) base[s] = '{default: 0};
    mixed_round(tiles, 15);
    wait_cycles(200);
    u_model.check_drained();
    check_counters_after(base, "after rst_ni", 1'b1);
    u_model.amo_report();
  endtask

  // one tile reset at a time hits a tile in a given role, while other tiles run mixed traffic
  localparam int unsigned Victim = 1;
  localparam int unsigned Partner = 2;
  localparam int unsigned Third = 3;

  task automatic reset_lock_holder();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'hc0_0000);
    logic [5:0] status;
    axi_result_t first;
    acquire(Victim, 0, lock, status);
    launch(Partner, 0, WinLockAcq, AxiDataW'(lock));
    block_on(Partner, 0);
    tile_reset_pulse(Victim, 8, first);
    expect_unblocked(Partner, {1'b1, 1'b0, StOk}, "waiter after the holder's tile reset");
    lock_release(Partner, 0);
  endtask

  task automatic reset_queued_waiter();
    logic [LockAddrW-1:0] lock = find_lock(NumSlices - 1, -1, 0, 40'hc1_0000);
    logic [5:0] status;
    axi_result_t first;
    acquire(Partner, 1, lock, status);
    launch(Victim, 1, WinLockAcq, AxiDataW'(lock));
    wait_cycles(100);
    launch(Third, 1, WinLockAcq, AxiDataW'(lock));
    block_on(Third, 1);
    tile_reset_pulse(Victim, 8, first);
    lock_release(Partner, 1);
    expect_unblocked(Third, {1'b1, 1'b0, StOk}, "waiter behind a reset waiter");
    lock_release(Third, 1);
  endtask

  // the reset cuts a run of back-to-back AMOs, of which the model accepts any prefix
  task automatic reset_amo_issuer();
    logic [SyncAddrW-1:0] word = sync_addr(0, 950);
    logic [63:0] old;
    logic [1:0] resp;
    axi_result_t first;
    for (int unsigned w = 2; w < 8; w++) begin
      axi_write(Victim, reg_addr(w, WinArg0), 64'(1) << (8 * (w - 2)), resp);
    end
    for (int unsigned w = 2; w < 8; w++) begin
      void'(post_write(Victim, reg_addr(w, WinAmo), amo_command(word, AmoAdd, 1'b1, WakeNone)));
    end
    wait_cycles($urandom_range(12, 2));
    tile_reset_pulse(Victim, 6, first);
    amo_ok(Partner, 2, word, AmoLoad, 1'b1, WakeNone, '0, old);
    $display("AMOs of the reset issuer that reached the home: value %0h", old);
  endtask

  task automatic reset_address_waiter();
    logic [SyncAddrW-1:0] word = sync_addr(NumSlices - 1, 960);
    logic [63:0] old;
    axi_result_t first;
    wait_launch(Victim, 8, word, 1'b1, 0);
    wait_cycles(60);
    wait_launch(Partner, 8, word, 1'b1, 0);
    wait_cycles(60);
    block_on(Victim, 8);
    tile_reset_pulse(Victim, 8, first);
    amo_ok(Third, 8, word, AmoAdd, 1'b1, WakeOne, 1, old);
    expect_woken(Partner, 8, "waiter behind a reset waiter on the word");
  endtask

  task automatic reset_range_holder();
    int unsigned d = 2;
    axi_result_t first;
    u_model.set_range_exact(d, 1'b1);
    range_group(Victim, 9, d, '{span('h700, 'h40)});
    expect_settle(Victim, 9, RangeHeld, "range holder before its tile reset");
    range_group(Partner, 9, d, '{span('h720, 'h8)});
    block_on(Partner, 9);
    tile_reset_pulse(Victim, 8, first);
    expect_unblocked(Partner, RangeHeld, "range waiter after the holder's tile reset");
    range_release(Partner, 9);
  endtask

  task automatic reset_barrier_member();
    int unsigned barrier = BarriersPerSlice * (NumSlices - 1) + 9;
    axi_result_t first;
    u_model.set_barrier_exact(barrier, 1'b1);
    barrier_arrive(Victim, 10, barrier, 3);
    wait_cycles(60);
    barrier_arrive(Partner, 10, barrier, 3);
    block_on(Partner, 10);
    tile_reset_pulse(Victim, 8, first);
    barrier_arrive(Third, 10, barrier, 3);
    wait_cycles(200);
    expect_blocked(Partner, "barrier member after another member's tile reset");
    expect_asleep(Third, 10, "third arrival with one member reset");
    barrier_arrive(Victim, 10, barrier, 3);
    expect_unblocked(Partner, RangeDone, "barrier after the reset member arrived again");
    expect_settle(Third, 10, RangeDone, "barrier after the reset member arrived again");
    expect_settle(Victim, 10, RangeDone, "barrier after the reset member arrived again");
  endtask

  task automatic test_mixed_tile_reset();
    int unsigned background[$];
    cnt_model_t base[NumSlices];
    wait_init();
    mixed_prepare();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (!(t inside {Victim, Partner, Third})) background.push_back(t);
    end
    mixed_knobs(background);
    model_counts(base);
    fork
      while (!mixed_stop) mixed_round(background, 20);
    join_none
    wait_cycles(500);

    reset_lock_holder();
    reset_queued_waiter();
    reset_amo_issuer();
    reset_address_waiter();
    reset_range_holder();
    reset_barrier_member();

    mixed_stop = 1'b1;
    wait fork;
    mixed_stop = 1'b0;
    wait_cycles(200);
    u_model.check_drained();
    check_counters_after(base, "after tile resets", 1'b1);
    u_model.amo_report();
  endtask
