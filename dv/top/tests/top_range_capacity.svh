  // hold n spread entries in domain d on tile t, window w
  task automatic hold_spread(int unsigned t, int unsigned w, int unsigned d, int unsigned n,
                             string step);
    range_item_t items[$];
    add_spread(items, RangeAddrW'(t + 1) << 24 | RangeAddrW'(w) << 20, n);
    range_group(t, w, d, items);
    expect_settle(t, w, RangeHeld, step);
  endtask

  // begin n spread entries without waiting for the outcome
  task automatic begin_spread(int unsigned t, int unsigned w, int unsigned d, int unsigned n);
    range_item_t items[$];
    add_spread(items, RangeAddrW'(t + 1) << 24 | RangeAddrW'(w) << 20, n);
    range_group(t, w, d, items);
  endtask

  // the waiting and collecting entries of a domain fill up between the items of one group
  task automatic test_range_fill_mid_group();
    int unsigned d = 2;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(0, 7);

    for (int unsigned t = 1; t <= 4; t++) begin
      for (int unsigned i = 0; i < 8; i++) range_add(t, 0, d, 'h10_0000 * t + 'h100 * i, 8);
    end
    wait_cycles(Step);
    range_add(0, 0, d, 'h9000, 4);
    wait_cycles(Step);
    launch(1, 0, WinRangeBegin, '0);
    expect_settle(1, 0, RangeHeld, "room made by a grant");
    wait_cycles(Step);
    range_add(0, 0, d, 'h9010, 4);
    expect_status(0, 0, RangeIdle, "collecting");
    launch(0, 0, WinRangeBegin, '0);
    expect_settle(0, 0, RangeFull, "first item discarded");
    range_release(1, 0);

    // room made by a refused group, seven items kept of eight
    for (int unsigned i = 0; i < 8; i++) range_add(5, 0, d, 'h50_0000 + 'h100 * i, 8);
    wait_cycles(Step);
    range_add(0, 1, d, 'h9100, 4);
    wait_cycles(Step);
    range_add(2, 0, d, 'h20_1000, 0);
    expect_settle(2, 0, RangeMisuse, "room made by a MISUSE item");
    wait_cycles(Step);
    for (int unsigned i = 1; i < 8; i++) range_add(0, 1, d, 'h9100 + 'h10 * i, 4);
    launch(0, 1, WinRangeBegin, '0);
    expect_settle(0, 1, RangeFull, "seven of eight items kept");

    // with room again, a group is granted
    range_group(0, 2, d, '{span('h9000, 4), span('h9100, 4)});
    expect_settle(0, 2, RangeHeld, "after the refusals");
    range_release(0, 2);
    for (int unsigned t = 3; t <= 5; t++) begin
      launch(t, 0, WinRangeBegin, '0);
      expect_settle(t, 0, RangeHeld, "collected groups");
    end
    for (int unsigned t = 3; t <= 5; t++) range_release(t, 0);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // a large group must not be starved by small ones at the held cap
  task automatic test_range_cap_starve();
    int unsigned d = 3;
    int unsigned smalls[5] = '{5, 6, 7, 8, 12};
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(0, NumTiles - 1);

    hold_spread(1, 0, d, 8, "holder 1");
    hold_spread(2, 0, d, 8, "holder 2");
    hold_spread(3, 0, d, 8, "holder 3");
    hold_spread(4, 0, d, 2, "holder 4");
    hold_spread(10, 0, d, 2, "holder 10");
    hold_spread(11, 0, d, 2, "holder 11");

    begin_spread(0, 0, d, 8);
    block_on(0, 0);
    for (int unsigned i = 0; i < 4; i++) begin
      begin_spread(smalls[i], 0, d, 1);
      block_on(smalls[i], 0);
    end
    wait_cycles(Step);
    expect_blocked(0, "large group at 30 held");
    for (int unsigned i = 0; i < 4; i++) expect_blocked(smalls[i], "small group behind the large one");

    range_release(4, 0);
    wait_cycles(Step);
    expect_blocked(0, "large group at 28 held");
    for (int unsigned i = 0; i < 4; i++) expect_blocked(smalls[i], "small group at 28 held");
    begin_spread(smalls[4], 0, d, 1);
    block_on(smalls[4], 0);
    begin_spread(2, 1, d, 1);
    expect_settle(2, 1, RangeFull, "holder's group while the domain is blocked");

    range_release(10, 0);
    wait_cycles(Step);
    expect_blocked(0, "large group at 26 held");
    foreach (smalls[i]) expect_blocked(smalls[i], "small group at 26 held");

    range_release(11, 0);
    expect_unblocked(0, RangeHeld, "large group at 24 held");
    wait_cycles(Step);
    foreach (smalls[i]) expect_blocked(smalls[i], "small group at the cap");

    range_release(1, 0);
    foreach (smalls[i]) begin
      expect_unblocked(smalls[i], RangeHeld, "small group after a release");
      if (done_at[smalls[i]] <= done_at[0]) error($sformatf("tile %0d granted before the large group", smalls[i]));
    end
    range_release(0, 0);
    range_release(2, 0);
    range_release(3, 0);
    foreach (smalls[i]) range_release(smalls[i], 0);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // FULL for a compatible group that lacks only room while its tile holds entries
  task automatic test_range_full_holder();
    int unsigned d = 6;
    logic [5:0] status;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(0, NumTiles - 1);

    hold_spread(1, 0, d, 4, "tile 1 entries");
    hold_spread(2, 0, d, 8, "holder 2");
    hold_spread(3, 0, d, 8, "holder 3");
    hold_spread(4, 0, d, 8, "holder 4");
    begin_spread(1, 1, d, 6);
    expect_settle(1, 1, RangeFull, "on arrival at 28 held");

    // a release, so that a pass clears the block before the next decision
    range_release(4, 0);
    wait_cycles(Step);
    range_group(5, 0, d, '{span('h70_0000, 'h10)});
    expect_settle(5, 0, RangeHeld, "X");
    range_group(1, 2, d, '{span('h70_0008, 4), span('h71_0000, 4), span('h71_0100, 4),
                           span('h71_0200, 4)});
    wait_cycles(Step);
    expect_status(1, 2, RangePending, "tile 1 behind X");
    hold_spread(6, 0, d, 8, "holder 6");
    hold_spread(7, 0, d, 3, "holder 7, held reaches 32");
    expect_status(1, 2, RangePending, "tile 1 at 32 held");
    range_release(5, 0);
    poll(1, 2, 2000, status);
    if (status != RangeFull) error($sformatf("tile 1 group in the pass after X ended %0h", status));

    // a tile that holds nothing waits instead
    begin_spread(8, 0, d, 4);
    block_on(8, 0);
    wait_cycles(Step);
    expect_blocked(8, "tile without entries at 31 held");
    range_release(6, 0);
    expect_unblocked(8, RangeHeld, "after a release");
    range_release(1, 0);
    range_release(2, 0);
    range_release(3, 0);
    range_release(7, 0);
    range_release(8, 0);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // the capacity block stays between passes while an older compatible group waits for room
  task automatic test_range_block_between_passes();
    int unsigned d = 7;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(0, NumTiles - 1);

    hold_spread(1, 0, d, 8, "holder 1");
    hold_spread(2, 0, d, 8, "holder 2");
    hold_spread(3, 0, d, 8, "holder 3");
    hold_spread(4, 0, d, 2, "holder 4");
    hold_spread(9, 0, d, 4, "holder 9");

    begin_spread(0, 0, d, 5);
    block_on(0, 0);
    begin_spread(5, 0, d, 1);
    block_on(5, 0);
    wait_cycles(Step);
    expect_blocked(0, "5 entries at 30 held");
    expect_blocked(5, "1 entry behind it");

    range_release(4, 0);
    wait_cycles(Step);
    expect_blocked(0, "5 entries at 28 held");
    expect_blocked(5, "1 entry in the same pass");
    begin_spread(6, 0, d, 1);
    block_on(6, 0);
    begin_spread(2, 1, d, 1);
    expect_settle(2, 1, RangeFull, "holder's entry between passes");
    wait_cycles(Step);
    expect_blocked(6, "1 entry between passes");

    range_release(9, 0);
    expect_unblocked(0, RangeHeld, "5 entries at 24 held");
    expect_unblocked(5, RangeHeld, "1 entry at 29 held");
    expect_unblocked(6, RangeHeld, "1 entry at 30 held");
    range_release(0, 0);
    range_release(1, 0);
    range_release(2, 0);
    range_release(3, 0);
    range_release(5, 0);
    range_release(6, 0);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask

  // a later-item MISUSE after every earlier item was discarded, so the home collected none
  task automatic test_range_misuse_discarded();
    int unsigned d = 2;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    range_backpressure(0, 7);

    for (int unsigned t = 1; t <= 4; t++) begin
      for (int unsigned i = 0; i < 8; i++) range_add(t, 0, d, 'h10_0000 * t + 'h100 * i, 8);
    end
    wait_cycles(Step);
    range_add(0, 0, d, 'h9000, 4);
    range_add(0, 0, d, 'h9004, 4);
    wait_cycles(Step);
    range_add(0, 0, d, 'h9008, 0);
    expect_settle(0, 0, RangeMisuse, "no item collected");
    wait_cycles(Step);
    expect_status(0, 0, RangeMisuse, "after the home answered");

    // with room again, the same window and bytes are granted
    launch(1, 0, WinRangeBegin, '0);
    expect_settle(1, 0, RangeHeld, "room made by a grant");
    range_add(0, 1, d, 'h9000, 4);
    range_add(0, 1, d + 1, 'h9000, 4);
    expect_settle(0, 1, RangeMisuse, "one item collected");
    wait_cycles(Step);
    expect_status(0, 1, RangeMisuse, "after the home answered");
    range_group(0, 0, d, '{span('h9000, 8)});
    expect_settle(0, 0, RangeHeld, "window reused");
    range_group(6, 0, d, '{span('h9004, 4)});
    block_on(6, 0);
    wait_cycles(Step);
    expect_blocked(6, "behind the reused window");
    range_release(0, 0);
    expect_unblocked(6, RangeHeld, "after the release");
    range_release(6, 0);
    range_release(1, 0);
    for (int unsigned t = 2; t <= 4; t++) begin
      launch(t, 0, WinRangeBegin, '0);
      expect_settle(t, 0, RangeHeld, "collected groups");
      range_release(t, 0);
    end
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask
