  int unsigned range_groups_done = 0;

  function automatic range_item_t random_span(logic [RangeAddrW-1:0] area);
    logic [AxiDataW-1:0] sizes[9] = '{1, 2, 3, 4, 8, 16, 64, 256, 'h1000};
    int unsigned pick = $urandom_range(99, 0);
    if (pick == 0) return span('0, 64'h1_0000_0000);
    if (pick == 1) return span(40'hff_ffff_fff0, 16);
    return span(area + $urandom_range('h3ff, 0), sizes[$urandom_range(8, 0)]);
  endfunction

  // a group inside one item the window holds, which is granted or refused but never waits
  task automatic nested_group(int unsigned t, int unsigned w, int unsigned d, range_item_t outer);
    range_item_t items[$];
    logic [5:0] status;
    int unsigned n = $urandom_range(3, 1);
    longint unsigned resets = tile_reset_cycles[t];
    for (int unsigned i = 0; i < n; i++) begin
      logic [AxiDataW-1:0] offset = outer.size > 1 ? {$urandom} % outer.size : 0;
      logic [AxiDataW-1:0] room = outer.size - offset;
      items.push_back(span(outer.base + offset, room > 1 ? 1 + {$urandom} % room : 1));
    end
    range_group(t, w, d, items, -1);
    settle(t, w, status);
    if (range_halt) return;
    // after a tile reset, MISUSE as in range_thread
    if (status != RangeHeld && status != RangeFull && status != RangeCut &&
        status != RangeIdle && (status != RangeMisuse || tile_reset_cycles[t] == resets)) begin
      error($sformatf("tile %0d nested group ended %0h", t, status));
    end
    if (status == RangeHeld) begin
      wait_cycles($urandom_range(20, 0));
      range_release(t, w, -1);
    end
  endtask

  // groups that never hold while they wait, so the cores cannot deadlock. range_stop lets
  // every thread finish its group. range_halt drops everything at once and stops every launch,
  // because a request queued while rst_ni is low is presented after it.
  task automatic range_thread(int unsigned t, int unsigned groups, int unsigned domains[$]);
    for (int unsigned g = 0; g < groups && !range_stop && !range_halt; g++) begin
      int unsigned w = $urandom_range(3, 0);
      int unsigned d = domains[$urandom_range(domains.size() - 1, 0)];
      int unsigned n = $urandom_range(MaxRangeItems, 1);
      bit misuse = n > 1 && $urandom_range(15, 0) == 0;
      longint unsigned resets = tile_reset_cycles[t];
      range_item_t items[$];
      logic [5:0] status;
      for (int unsigned i = 0; i < n; i++) items.push_back(random_span(40'h1000 * (d + 1)));
      if (misuse) items[n-1].size = $urandom_range(1, 0) ? 0 : 64'h1_0000_0001;
      foreach (items[i]) range_add(t, w, d, items[i].base, items[i].size, -1);
      if (!misuse && !range_halt) launch(t, w, WinRangeBegin, '0, -1);
      if ($urandom_range(2, 0) == 0) poll(t, w, 100000, status);
      else settle(t, w, status);
      if (range_halt) return;
      // a tile reset leaves the window IDLE, which the model checks
      if (status == RangeCut || status == RangeIdle) continue;
      // A launch queued during a tile reset is presented after it. The window then ends MISUSE
      // for a RANGE_ADD that sees the cleared ARG0 or a RANGE_BEGIN with no item, so a group
      // that met a reset may end in any final code, and the model checks which.
      if (tile_reset_cycles[t] != resets) begin
        if (status != RangeHeld && status != RangeFull && status != RangeMisuse) begin
          error($sformatf("tile %0d group of %0d items cut by a tile reset ended %0h", t, n,
                          status));
        end
      end else if (misuse ? status != RangeMisuse :
                   status != RangeHeld && status != RangeFull) begin
        error($sformatf("tile %0d group of %0d items ended %0h", t, n, status));
      end
      if (status == RangeHeld) begin
        wait_cycles($urandom_range(40, 0));
        if (!range_stop && $urandom_range(2, 0) == 0) begin
          nested_group(t, w + 4, d, items[$urandom_range(n - 1, 0)]);
        end
        if (range_halt) return;
        range_release(t, w, -1);
      end
      range_groups_done++;
    end
  endtask

  task automatic test_range_random_overlap();
    int unsigned domains[$] = '{0, 1, 4};
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(3, 0), $urandom_range(50, 0));
      set_gate(t, 1'b1, 0, $urandom_range(3, 0), 1, $urandom_range(3, 1));
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        range_thread(tile, 14, domains);
      join_none
    end
    wait fork;
    wait_cycles(200);
    $display("%0d groups, %0d grants and %0d FULL seen", range_groups_done,
             u_model.range_grants_seen, u_model.range_full_seen);
    if (u_model.range_grants_seen < NumTiles * 8) error("too few grants for the test to mean much");
    u_model.check_drained();
  endtask

  // pulse a tile reset and present a TILE_INFO read in the first cycle after it ends
  task automatic range_tile_pulse(int unsigned t, int unsigned length);
    int unsigned number;
    axi_result_t first;
    bit stopped;
    @(negedge clk);
    tile_rst_n[t] = 1'b0;
    repeat (length) @(posedge clk);
    number = post_read(t, PageTileInfo);
    @(negedge clk);
    tile_rst_n[t] = 1'b1;
    // A core gated when its reset came restarts only after wake, which can be as late as the
    // first edge after a short reset. The core samples frozen at that edge, and the controller
    // may clear it in the same edge, so the value is taken before it.
    stopped = frozen[t];
    @(posedge clk);
    @(negedge clk);
    if (!axi_req[t].ar_valid && !stopped) begin
      error($sformatf("tile %0d access not presented after its reset", t));
    end
    wait_result(number, first);
    if (first.aborted || first.resp != AxiRespOkay) begin
      error($sformatf("tile %0d first read after its reset answered %0d", t, first.resp));
    end
  endtask

  // tile reset of a range holder, a range waiter and barrier members, beside random traffic
  task automatic test_range_tile_reset();
    int unsigned d = 0;
    int unsigned background[$] = '{4, 5};
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    u_model.set_barrier_exact(20, 1'b1);
    u_model.set_barrier_exact(21, 1'b1);
    range_backpressure(0, 7);
    for (int unsigned t = 8; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        range_thread(tile, 1000, background);
      join_none
    end

    // the holder goes, the older waiter is granted and the younger keeps waiting behind it
    range_group(1, 0, d, '{span('h100, 'h10)});
    expect_settle(1, 0, RangeHeld, "holder");
    range_group(2, 0, d, '{span('h108, 4)});
    block_on(2, 0);
    range_group(3, 0, d, '{span('h10a, 1)});
    block_on(3, 0);
    wait_cycles(Step);
    range_tile_pulse(1, 10);
    expect_unblocked(2, RangeHeld, "older waiter after the holder's reset");
    wait_cycles(Step);
    expect_blocked(3, "younger waiter");
    expect_status(1, 0, RangeIdle, "reset holder");
    range_release(2, 0);
    expect_unblocked(3, RangeHeld, "younger waiter");
    range_release(3, 0);

    // a gated waiter goes, and the group behind it no longer waits for it
    range_group(4, 0, d, '{span('h200, 8)});
    expect_settle(4, 0, RangeHeld, "holder");
    range_group(5, 0, d, '{span('h200, 4)});
    block_on(5, 0);
    range_group(6, 0, d, '{span('h202, 4)});
    block_on(6, 0);
    wait_cycles(Step);
    range_tile_pulse(5, 10);
    wait_cycles(Step);
    expect_status(5, 0, RangeIdle, "reset waiter");
    expect_blocked(6, "behind the holder");
    range_release(4, 0);
    expect_unblocked(6, RangeHeld, "after the reset waiter");
    range_group(5, 2, d, '{span('h200, 1)});
    wait_cycles(Step);
    expect_status(5, 2, RangeHeld, "reset tile beside the held range");
    range_release(5, 2);
    range_group(5, 1, d, '{span('h203, 1)});
    block_on(5, 1);
    range_release(6, 0);
    expect_unblocked(5, RangeHeld, "reset tile again");
    range_release(5, 1);

    // a member leaves an episode, which still needs m distinct tiles
    for (int unsigned t = 0; t < 3; t++) begin
      barrier_arrive(t, 2, 20, 4);
      block_on(t, 2);
    end
    range_tile_pulse(1, 10);
    barrier_arrive(3, 2, 20, 4);
    block_on(3, 2);
    wait_cycles(Step);
    expect_blocked(0, "three distinct members");
    expect_blocked(2, "three distinct members");
    expect_blocked(3, "three distinct members");
    expect_status(1, 2, RangeIdle, "reset member");
    barrier_arrive(1, 3, 20, 4);
    expect_settle(1, 3, RangeDone, "fourth member");
    for (int unsigned t = 0; t < 4; t++) if (t != 1) expect_unblocked(t, RangeDone, "released");

    // the only arrival leaves, and the next arrival fixes m again
    barrier_arrive(7, 0, 21, 3);
    wait_cycles(Step);
    range_tile_pulse(7, 10);
    wait_cycles(Step);
    barrier_arrive(6, 0, 21, 2);
    block_on(6, 0);
    barrier_arrive(7, 0, 21, 2);
    expect_settle(7, 0, RangeDone, "second of two");
    expect_unblocked(6, RangeDone, "first of two");

    // a background tile, in the middle of its traffic
    for (int unsigned i = 0; i < 3; i++) begin
      wait_cycles($urandom_range(300, 50));
      range_tile_pulse(12, $urandom_range(12, 3));
    end
    range_stop = 1'b1;
    wait fork;
    range_stop = 1'b0;
    // release what the stopped threads still hold
    for (int unsigned t = 8; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < 8; w++) begin
        logic [5:0] status;
        settle(t, w, status);
        if (status == RangeHeld) range_release(t, w);
      end
    end
    wait_cycles(Step);
    u_model.check_drained();
  endtask

  // rst_ni in the middle of range and barrier traffic, from random power-up state
  task automatic test_range_rst_mid_traffic();
    int unsigned first_ops[NumTiles];
    int unsigned domains[$] = '{2, 6};
    logic [31:0] id;
    logic slverr;

    // before the lock-table sweep ends: nothing may remain from power-up
    u_model.set_range_exact(0, 1'b1);
    u_model.set_barrier_exact(5, 1'b1);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        begin
          range_group(tile, 0, 0, '{span('h100 * tile, 'h100)});
          expect_settle(tile, 0, RangeHeld, "power-up");
          range_release(tile, 0);
          barrier_arrive(tile, 1, 5, NumTiles);
          expect_settle(tile, 1, RangeDone, "power-up episode");
        end
      join_none
    end
    wait fork;

    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        begin
          range_thread(tile, 1000, domains);
        end
        begin
          while (!range_halt) begin
            logic [5:0] status;
            // polled, so that a core gated on its range wait cannot hold up the episode
            barrier_arrive(tile, 8, 70, NumTiles, -1);
            poll(tile, 8, 100000, status);
          end
        end
      join_none
    end
    for (int unsigned t = 0; t < NumTiles; t++) set_traffic(t, $urandom_range(3, 0), $urandom_range(40, 0));
    wait_cycles(2500);

    #1;
    rst_n = 1'b0;
    range_halt = 1'b1;
    fork
      check_quiet_during_reset();
    join_none
    wait_cycles(6);

    // tile 0 sets its ARG0 first
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, 0, 0);
      first_ops[t] = t == 0 ? post_write(0, reg_addr(9, WinArg0), 64'h40) :
          t == 1 ? post_write(1, reg_addr(9, WinBarrier), barrier_cmd(70, 1)) :
          post_read(t, t % 2 ? reg_addr(9, WinStatus) : PageTileInfo);
    end
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      u_apb.read(CsrId, id, slverr);
    join_none
    @(posedge clk);
    @(negedge clk);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (t <= 1 ? !axi_req[t].aw_valid : !axi_req[t].ar_valid) begin
        error($sformatf("tile %0d access not presented in the first cycle after reset", t));
      end
    end
    wait fork;
    range_halt = 1'b0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      axi_result_t result;
      wait_result(first_ops[t], result);
      if (result.aborted || result.resp != AxiRespOkay) begin
        error($sformatf("tile %0d first access after reset answered %0d", t, result.resp));
      end
    end
    if (id != CmgIdValue || slverr) error($sformatf("ID read after reset %0h", id));
    expect_settle(1, 9, RangeDone, "barrier of one in the first cycle");

    // nothing held or arrived survives
    foreach (domains[i]) u_model.set_range_exact(domains[i], 1'b1);
    u_model.set_barrier_exact(70, 1'b1);
    launch(0, 9, WinRangeAdd, range_cmd(domains[0], 'h1000));
    range_add(0, 9, domains[0], '0, 64'h1_0000_0000);
    launch(0, 9, WinRangeBegin, '0);
    expect_settle(0, 9, RangeHeld, "whole area after reset");
    range_group(1, 9, domains[1], '{span('0, 64'h1_0000_0000)});
    expect_settle(1, 9, RangeHeld, "whole area after reset");
    range_release(0, 9);
    range_release(1, 9);
    barrier_arrive(2, 9, 70, 2);
    block_on(2, 9);
    barrier_arrive(3, 9, 70, 2);
    expect_settle(3, 9, RangeDone, "new episode of two");
    expect_unblocked(2, RangeDone, "new episode of two");
    wait_cycles(Step);
    u_model.check_drained();
  endtask
