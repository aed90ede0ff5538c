  // windows of a mixed-traffic thread
  localparam int unsigned MixLockWin = 0;
  localparam int unsigned MixRangeWin = 2;
  localparam int unsigned MixAmoWin = 4;
  localparam int unsigned MixWaitWin = 8;
  localparam int unsigned MixBarrierWin = 12;
  localparam int unsigned MixRefuseWin = 13;
  localparam int unsigned MixNestWin = 14;
  localparam int unsigned MixRoundBarrier = 10;

  bit mixed_halt = 1'b0;
  bit mixed_stop = 1'b0;
  int unsigned mixed_ops = 0;
  int unsigned mixed_begins[NumSlices];
  logic [LockAddrW-1:0] mixed_locks[$];
  logic [SyncAddrW-1:0] mixed_words[$];
  int unsigned mixed_domains[$];
  int unsigned mixed_barriers[$];

  function automatic void mixed_prepare();
    mixed_locks.delete();
    mixed_words.delete();
    for (int unsigned i = 0; i < 3 * NumSlices; i++) begin
      mixed_locks.push_back(find_lock(i % NumSlices, -1, i / NumSlices, 40'h90_0000));
    end
    for (int unsigned i = 0; i < 8 * NumSlices; i++) begin
      mixed_words.push_back(sync_addr(i % NumSlices, 100 + $urandom_range(15, 0),
                                      $urandom_range(3, 0) == 0));
    end
    mixed_domains = '{0, 1, DomainsPerSlice * (NumSlices - 1), DomainsPerSlice * (NumSlices - 1) + 1};
    mixed_barriers = '{3, BarriersPerSlice * (NumSlices - 1) + 3};
    foreach (mixed_barriers[i]) u_model.set_barrier_exact(mixed_barriers[i], 1'b1);
    u_model.set_barrier_exact(MixRoundBarrier, 1'b1);
    for (int unsigned s = 0; s < NumSlices; s++) mixed_begins[s] = 0;
    for (int unsigned t = 0; t < NumTiles; t++) amo_waiting[t].delete();
  endfunction

  function automatic void mixed_knobs(int unsigned tiles[$]);
    foreach (tiles[i]) begin
      set_traffic(tiles[i], $urandom_range(3, 0), $urandom_range(50, 0));
      set_gate(tiles[i], 1'b1, 0, $urandom_range(3, 0), 1, $urandom_range(3, 1));
    end
  endfunction

  // WAIT or STATUS reads until the window leaves PENDING
  task automatic mixed_settle(int unsigned t, int unsigned w, output logic [5:0] status);
    do begin
      if ($urandom_range(3, 0) != 0) begin
        wait_window(t, w, status);
      end else begin
        read_status(t, w, status);
        if (status[3:0] == StPending) wait_cycles($urandom_range(12, 2));
      end
      if (mixed_halt) return;
    end while (status[3:0] == StPending);
  endtask

  task automatic mixed_lock(int unsigned t);
    int unsigned w = MixLockWin + $urandom_range(1, 0);
    logic [LockAddrW-1:0] lock = mixed_locks[$urandom_range(mixed_locks.size() - 1, 0)];
    logic [5:0] status;
    launch(t, w, WinLockAcq, AxiDataW'(lock));
    mixed_settle(t, w, status);
    if (mixed_halt || status[5] !== 1'b1) return;
    wait_cycles($urandom_range(40, 0));
    if ($urandom_range(7, 0) == 0) launch(t, w, WinAmo, '0, AxiRespSlvErr);
    if (mixed_halt) return;
    lock_release(t, w, $urandom_range(1, 0));
  endtask

  task automatic mixed_amo(int unsigned t);
    int unsigned w = MixAmoWin + $urandom_range(3, 0);
    logic [SyncAddrW-1:0] addr = mixed_words[$urandom_range(mixed_words.size() - 1, 0)];
    bit size64 = addr[2] ? 1'b0 : 1'($urandom_range(1, 0));
    logic [63:0] known;
    logic [63:0] compare = random_operand();
    logic [5:0] status;
    logic [63:0] old;
    if ($urandom_range(1, 0) && u_model.amo_value(addr, known)) begin
      compare = size64 ? known : {32'h0, addr[2] ? known[63:32] : known[31:0]};
    end
    amo_run(t, w, addr, 4'($urandom_range(10, 0)), size64, 2'($urandom_range(2, 0)),
            random_operand(), compare, status, old);
  endtask

  // waits stay open until the round's sweep changes every word
  task automatic mixed_wait(int unsigned t);
    logic [SyncAddrW-1:0] addr = mixed_words[$urandom_range(mixed_words.size() - 1, 0)];
    bit size64 = addr[2] ? 1'b0 : 1'($urandom_range(1, 0));
    logic [63:0] expected = random_operand();
    logic [63:0] known;
    int unsigned w = MixWaitWin;
    if (amo_waiting[t].size() >= 4) return;
    while (w inside {amo_waiting[t]}) w++;
    if ($urandom_range(3, 0) != 0 && u_model.amo_value(addr, known)) begin
      expected = size64 ? known : {32'h0, addr[2] ? known[63:32] : known[31:0]};
    end
    if (!size64) expected[63:32] = '0;
    wait_launch(t, w, addr, size64, expected);
    amo_waiting[t].push_back(w);
  endtask

  task automatic mixed_range(int unsigned t);
    int unsigned w = MixRangeWin + $urandom_range(1, 0);
    int unsigned d = mixed_domains[$urandom_range(mixed_domains.size() - 1, 0)];
    int unsigned n = $urandom_range(4, 1);
    range_item_t items[$];
    logic [5:0] status;
    for (int unsigned i = 0; i < n; i++) items.push_back(random_span(40'h1000 * (d + 1)));
    foreach (items[i]) range_add(t, w, d, items[i].base, items[i].size, -1);
    launch(t, w, WinRangeBegin, '0, -1);
    mixed_begins[d/DomainsPerSlice]++;
    mixed_settle(t, w, status);
    if (mixed_halt) return;
    if (status != RangeHeld && status != RangeFull) begin
      error($sformatf("tile %0d mixed range group ended %0h", t, status));
    end
    if (status != RangeHeld) return;
    wait_cycles($urandom_range(30, 0));
    if ($urandom_range(3, 0) == 0) begin
      mixed_begins[d/DomainsPerSlice]++;
      nested_group(t, MixNestWin, d, items[$urandom_range(n - 1, 0)]);
    end
    if (mixed_halt) return;
    range_release(t, w, -1);
  endtask

  task automatic mixed_barrier(int unsigned t);
    logic [5:0] status;
    barrier_arrive(t, MixBarrierWin,
                   mixed_barriers[$urandom_range(mixed_barriers.size() - 1, 0)], 1);
    mixed_settle(t, MixBarrierWin, status);
    if (!mixed_halt && status != RangeDone) begin
      error($sformatf("tile %0d barrier of one ended %0h", t, status));
    end
  endtask

  // launches that the tile refuses or that end with a code at once
  task automatic mixed_refuse(int unsigned t);
    int unsigned w = MixRefuseWin;
    logic [5:0] status;
    logic [5:0] expected;
    case ($urandom_range(5, 0))
      0: begin
        launch(t, w, WinLockRel, '0);
        expected = 6'(StNotHeld);
      end
      1: begin
        launch(t, w, WinRangeEnd, '0);
        expected = 6'(StNotHeld);
      end
      2: begin
        launch(t, w, WinRangeBegin, '0);
        expected = 6'(StMisuse);
      end
      3: begin
        launch(t, w, WinBarrier, barrier_cmd(4, 0));
        expected = 6'(StMisuse);
      end
      4: begin
        launch(t, w, WinLockAcq, AxiDataW'(mixed_locks[0] | 40'h4));
        expected = 6'(StMisuse);
      end
      default: begin
        amo_misuse(t, w, mixed_words[0]);
        return;
      end
    endcase
    mixed_settle(t, w, status);
    if (!mixed_halt && status != expected) begin
      error($sformatf("tile %0d refused launch ended %0h, expected %0h", t, status, expected));
    end
  endtask

  task automatic mixed_thread(int unsigned t, int unsigned operations);
    for (int unsigned n = 0; n < operations && !mixed_stop && !mixed_halt; n++) begin
      int unsigned pick = $urandom_range(99, 0);
      if (pick < 25) mixed_lock(t);
      else if (pick < 45) mixed_amo(t);
      else if (pick < 55) mixed_wait(t);
      else if (pick < 75) mixed_range(t);
      else if (pick < 85) mixed_barrier(t);
      else mixed_refuse(t);
      mixed_ops++;
      wait_cycles($urandom_range(8, 0));
    end
  endtask

  // every word changes under a wake-all, so every open wait ends; then all tiles meet
  task automatic mixed_round_end(int unsigned tiles[$]);
    if (mixed_halt) return;
    amo_pool = mixed_words;
    amo_sweep();
    amo_collect();
    foreach (tiles[i]) begin
      fork
        automatic int unsigned tile = tiles[i];
        automatic int unsigned members = tiles.size();
        begin
          logic [5:0] status;
          barrier_arrive(tile, MixBarrierWin, MixRoundBarrier, members);
          mixed_settle(tile, MixBarrierWin, status);
          if (!mixed_halt && status != RangeDone) begin
            error($sformatf("tile %0d round barrier ended %0h", tile, status));
          end
        end
      join_none
    end
    wait fork;
  endtask

  task automatic mixed_round(int unsigned tiles[$], int unsigned operations);
    foreach (tiles[i]) begin
      fork
        automatic int unsigned tile = tiles[i];
        mixed_thread(tile, operations);
      join_none
    end
    wait fork;
    mixed_round_end(tiles);
  endtask

  function automatic void all_tiles(ref int unsigned tiles[$]);
    tiles.delete();
    for (int unsigned t = 0; t < NumTiles; t++) tiles.push_back(t);
  endfunction

  task automatic test_mixed_traffic();
    int unsigned tiles[$];
    int unsigned rounds = NumTiles > 16 ? 1 : 3;
    int unsigned operations = NumTiles > 16 ? 20 : 40;
    cnt_model_t base[NumSlices];
    wait_init();
    mixed_prepare();
    all_tiles(tiles);
    mixed_knobs(tiles);
    model_counts(base);
    for (int unsigned r = 0; r < rounds; r++) begin
      mixed_round(tiles, operations);
      $display("round %0d done at cycle %0d, %0d operations", r, cycle, mixed_ops);
    end
    wait_cycles(200);
    u_model.check_drained();
    check_counters_after(base, "after mixed traffic", 1'b1);
    u_model.amo_report();
    $display("%0d range grants, %0d FULL, %0d barrier releases, %0d lock grants seen",
             u_model.range_grants_seen, u_model.range_full_seen, u_model.barrier_releases_seen,
             u_model.grant_log.size());
  endtask
