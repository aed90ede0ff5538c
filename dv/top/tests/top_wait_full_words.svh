  // every waiter entry of one slice taken on four words, 64 more waits answered FULL, all
  // woken by one wake-all per word, then the entries reused
  task automatic test_wait_full_words();
    int unsigned words = 4;
    int unsigned extra = 64;
    int unsigned slice = 3 % NumSlices;
    int unsigned windows = (WaiterEntries + extra) / NumTiles;
    int unsigned pending = 0;
    int unsigned full = 0;
    bit asleep[NumTiles][NumWindows];
    logic [63:0] old;
    if (windows * NumTiles != WaiterEntries + extra || windows + 1 > NumWindows) begin
      abort("the full waiter table on a few words needs the large build");
    end
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(2, 0), $urandom_range(20, 0));
      set_gate(t, 1'b0, 0, 0, 1, 1);
      fork
        automatic int unsigned tile = t;
        for (int unsigned w = 0; w < windows; w++) begin
          int unsigned word = (tile + w) % words;
          case ((tile + 3 * w) % 4)
            0: wait_launch(tile, w, sync_addr(slice, word), 1'b1, 0);
            1: wait_launch(tile, w, sync_addr(slice, word), 1'b0, 0);
            2: wait_launch(tile, w, sync_addr(slice, word, 1'b1), 1'b0, 0);
            default: wait_launch(tile, w, sync_addr(slice, word), 1'b1, 0);
          endcase
        end
      join_none
    end
    wait fork;
    wait_cycles(1000);

    // exactly the entries of the home are taken, whichever waits arrived first
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < windows; w++) begin
        logic [5:0] status;
        read_status(t, w, status);
        asleep[t][w] = status[3:0] == StPending;
        if (status[3:0] == StPending) pending++;
        else if (status[3:0] == StFull) full++;
        else error($sformatf("tile %0d window %0d wait ended %0h before any wake", t, w, status));
      end
    end
    $display("%0d waits pending and %0d answered FULL on %0d words of slice %0d", pending, full,
             words, slice);
    if (pending != WaiterEntries || full != extra) begin
      error($sformatf("%0d waits pending and %0d FULL, expected %0d and %0d", pending, full,
                      WaiterEntries, extra));
    end

    // one wake-all per word changes both halves
    for (int unsigned i = 0; i < words; i++) begin
      amo_ok(i, windows, sync_addr(slice, i), AmoSwap, 1'b1, WakeAll, 64'h1_0000_0001, old);
      if (old != 0) error($sformatf("word %0d held %0h before the wake-all", i, old));
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < windows; w++) begin
        if (asleep[t][w]) expect_woken(t, w, "woken by the wake-all of its word");
      end
    end

    // the freed entries take the same number of new waits on one word
    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        for (int unsigned w = 0; w < WaiterEntries / NumTiles; w++) begin
          wait_launch(tile, w, sync_addr(slice, 0), 1'b1, 64'h1_0000_0001);
        end
      join_none
    end
    wait fork;
    wait_cycles(500);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < WaiterEntries / NumTiles; w++) begin
        expect_asleep(t, w, "wait on the refilled home");
      end
    end
    amo_ok(1, windows, sync_addr(slice, 0), AmoAdd, 1'b1, WakeAll, 1, old);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < WaiterEntries / NumTiles; w++) begin
        expect_woken(t, w, "woken on the refilled home");
      end
    end
    check_amo_counters();
    u_model.check_drained();
  endtask
