  // every tile on one barrier, back to back, with one tile late in the second episode
  task automatic test_barrier_all();
    int unsigned barriers[$];
    int unsigned episodes = Large ? 4 : 6;
    int unsigned late = $urandom_range(NumTiles - 1, 0);
    int unsigned gated = 0;
    longint unsigned gated_before[NumTiles];
    barriers = Large ? '{3, 64 + 7, 7 * 64 + 63} : '{3, 64 + 7};
    wait_init();
    foreach (barriers[i]) u_model.set_barrier_exact(barriers[i], 1'b1);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(2, 0), $urandom_range(30, 0));
      gated_before[t] = gated_cycles[t];
    end

    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        for (int unsigned e = 0; e < episodes; e++) begin
          int unsigned barrier = barriers[(e / 2) % barriers.size()];
          logic [5:0] status;
          if (e == 1 && tile == late) wait_cycles(300);
          else if (e % 2 == 0) wait_cycles($urandom_range(30, 0));
          barrier_arrive(tile, e % 3, barrier, NumTiles);
          settle(tile, e % 3, status);
          if (status != RangeDone) begin
            error($sformatf("tile %0d episode %0d on barrier %0d ended %0h", tile, e, barrier, status));
          end
        end
      join_none
    end
    wait fork;
    for (int unsigned t = 0; t < NumTiles; t++) if (gated_cycles[t] != gated_before[t]) gated++;
    if (gated < NumTiles - 1) error($sformatf("only %0d tiles were gated at the barrier", gated));
    $display("%0d episodes of %0d tiles, tile %0d late once, %0d tiles gated, %0d releases seen",
             episodes, NumTiles, late, gated, u_model.barrier_releases_seen);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // groups of four on their own barriers, back to back, and one-member barriers between
  task automatic test_barrier_episodes();
    int unsigned groups = NumTiles / 4;
    wait_init();
    for (int unsigned g = 0; g < groups; g++) begin
      u_model.set_barrier_exact(g < groups / 2 ? 10 + g : 70 + g, 1'b1);
      u_model.set_barrier_exact(40 + g, 1'b1);
    end
    range_backpressure(0, NumTiles - 1);

    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        automatic int unsigned group = t / 4;
        for (int unsigned e = 0; e < 8; e++) begin
          int unsigned barrier = group < groups / 2 ? 10 + group : 70 + group;
          logic [5:0] status;
          if (e % 2 == 1) begin
            barrier_arrive(tile, 7, 40 + group, 1);
            expect_settle(tile, 7, RangeDone, "one member");
          end
          barrier_arrive(tile, e % 2, barrier, 4);
          settle(tile, e % 2, status);
          if (status != RangeDone) begin
            error($sformatf("tile %0d episode %0d of its group ended %0h", tile, e, status));
          end
        end
      join_none
    end
    wait fork;
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // MISUSE at launch and at the home, and the refused launches on a waiting window
  task automatic test_barrier_misuse();
    int unsigned b = 10;
    logic [6:0] refused[4] = '{WinLockAcq, WinRangeAdd, WinRangeEnd, WinBarrier};
    wait_init();
    u_model.set_barrier_exact(b, 1'b1);
    u_model.set_barrier_exact(BarriersPerSlice * NumSlices - 1, 1'b1);
    range_backpressure(0, 7);

    barrier_arrive(0, 0, b, 0);
    expect_status(0, 0, RangeMisuse, "m = 0");
    barrier_arrive(0, 0, b, NumTiles + 1);
    expect_status(0, 0, RangeMisuse, "m above the tile count");
    barrier_arrive(0, 0, b, 127);
    expect_status(0, 0, RangeMisuse, "m = 127");
    barrier_arrive(0, 0, BarriersPerSlice * NumSlices, 1);
    expect_status(0, 0, RangeMisuse, "first barrier beyond the build");
    barrier_arrive(0, 0, 511, 2);
    expect_status(0, 0, RangeMisuse, "barrier 511");
    barrier_arrive(0, 0, BarriersPerSlice * NumSlices - 1, 1);
    expect_settle(0, 0, RangeDone, "last barrier of the build");

    barrier_arrive(0, 0, b, 3);
    wait_cycles(Step);
    barrier_arrive(1, 0, b, 4);
    expect_settle(1, 0, RangeMisuse, "other member count");
    barrier_arrive(0, 1, b, 3);
    expect_settle(0, 1, RangeMisuse, "second arrival of one tile");
    barrier_arrive(2, 0, b, 1);
    expect_settle(2, 0, RangeMisuse, "m = 1 during an episode of 3");
    expect_status(0, 0, RangePending, "first arrival");
    foreach (refused[i]) launch(0, 0, refused[i], barrier_cmd(b, 3), AxiRespSlvErr);
    range_add(3, 0, 0, 'h100, 4);
    launch(3, 0, WinBarrier, barrier_cmd(b, 3), AxiRespSlvErr);
    launch(3, 0, WinRangeBegin, '0);
    expect_settle(3, 0, RangeHeld, "group after a refused BARRIER");
    launch(3, 0, WinBarrier, barrier_cmd(b, 3), AxiRespSlvErr);
    range_release(3, 0);
    wait_cycles(Step);
    expect_status(0, 0, RangePending, "after the refusals");

    barrier_arrive(1, 1, b, 3);
    wait_cycles(Step);
    expect_status(0, 0, RangePending, "two of three");
    expect_status(1, 1, RangePending, "two of three");
    barrier_arrive(2, 1, b, 3);
    expect_settle(2, 1, RangeDone, "third of three");
    expect_settle(0, 0, RangeDone, "first of three");
    expect_settle(1, 1, RangeDone, "second of three");

    // the next episode takes a new count
    barrier_arrive(3, 1, b, 2);
    block_on(3, 1);
    barrier_arrive(4, 1, b, 2);
    expect_settle(4, 1, RangeDone, "second of two");
    expect_unblocked(3, RangeDone, "first of two");
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // the last arrival's tile arrives again at once, so its next-episode arrival meets the
  // release engine while it still sends
  task automatic test_barrier_next_during_release();
    int unsigned b = Large ? 2 * 64 + 5 : 64 + 9;
    int unsigned last = NumTiles - 1;
    int unsigned closing_op, next_op;
    axi_result_t closing, next;
    longint unsigned first_release = '1;
    longint unsigned last_release = 0;
    wait_init();
    u_model.set_barrier_exact(b, 1'b1);
    range_backpressure(0, NumTiles - 1);
    set_traffic(last, 0, 0);

    for (int unsigned t = 0; t < last; t++) begin
      barrier_arrive(t, 0, b, NumTiles);
      block_on(t, 0);
    end
    wait_cycles(Step);
    for (int unsigned t = 0; t < last; t++) expect_blocked(t, "before the last arrival");

    closing_op = post_write(last, reg_addr(0, WinBarrier), barrier_cmd(b, NumTiles));
    next_op = post_write(last, reg_addr(1, WinBarrier), barrier_cmd(b, NumTiles));
    wait_result(closing_op, closing);
    wait_result(next_op, next);
    if (closing.resp != AxiRespOkay || next.resp != AxiRespOkay) begin
      error($sformatf("last tile launches answered %0d and %0d", closing.resp, next.resp));
    end
    for (int unsigned t = 0; t < last; t++) begin
      expect_unblocked(t, RangeDone, "released");
      if (done_at[t] < first_release) first_release = done_at[t];
      if (done_at[t] > last_release) last_release = done_at[t];
    end
    expect_settle(last, 0, RangeDone, "last arrival");
    wait_cycles(Step);
    expect_status(last, 1, RangePending, "next episode, one of all");

    // the tiles released first come back while others are still being woken
    for (int unsigned t = 0; t < last; t++) begin
      barrier_arrive(t, 1, b, NumTiles);
      if (t + 1 < last) block_on(t, 1);
    end
    expect_settle(last, 1, RangeDone, "next episode complete");
    for (int unsigned t = 0; t + 1 < last; t++) expect_unblocked(t, RangeDone, "next episode");
    expect_settle(last - 1, 1, RangeDone, "next episode, closing tile");
    $display("second arrival W beat at %0d, gated tiles woken from %0d to %0d", next.w_last_cycle,
             first_release, last_release);
    if (next.w_last_cycle >= last_release) begin
      error("the next-episode arrival was not launched before the last release was seen");
    end
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask
