`ifdef TOP_QLOCK

  function automatic bit rw_random_known(string name);
    case (name)
      "top_rw_random_small", "top_rw_random_small_2", "top_rw_random_large",
          "top_rw_random_reduced", "top_rw_fairness_small", "top_rw_fairness_large":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic rw_random_test(string name);
    case (name)
      "top_rw_random_reduced": test_rw_random_reduced();
      "top_rw_fairness_small", "top_rw_fairness_large": test_rw_fairness();
      default: test_rw_random();
    endcase
  endtask

  bit rw_stop = 1'b0;
  int unsigned rw_granted_shared = 0;
  int unsigned rw_granted_exclusive = 0;
  int unsigned rw_refused = 0;
  int unsigned rw_cut = 0;

  function automatic logic [AxiDataW-1:0] rw_command(logic [LockAddrW-1:0] lock, bit shared);
    logic [AxiDataW-1:0] data = AxiDataW'(lock);
    data[CmdSharedBit] = shared;
    return data;
  endfunction

  // STATUS or WAIT with the shared bit; a read cut by a tile reset returns IDLE
  task automatic rw_read_status(int unsigned t, int unsigned w, bit wait_read,
                                output logic [6:0] status);
    axi_result_t result;
    wait_result(post_read(t, reg_addr(w, wait_read ? WinWait : WinStatus)), result);
    status = result.aborted || result.data.size() == 0 ? 7'(StIdle) : result.data[0][6:0];
  endtask

  // The master keeps a launch presented during the tile reset and sends it after the reset,
  // so a window that the thread took as cut can still wait for or hold its lock.
  task automatic rw_after_reset(int unsigned t);
    while (!tile_rst_n[t]) @(posedge clk);
    wait_cycles(4);
    for (int unsigned w = 0; w < 4; w++) begin
      logic [6:0] status;
      do begin
        rw_read_status(t, w, 1'b1, status);
      end while (status[3:0] == StPending);
      if (status[3:0] == StOk && status[5]) lock_release(t, w);
    end
  endtask

  // one tile holds at most one lock at a time, so that no two tiles wait for each other
  task automatic rw_thread(int unsigned t, int unsigned operations, logic [LockAddrW-1:0] pool[$],
                           int unsigned shared_percent, int unsigned hold_max);
    logic [LockAddrW-1:0] lock = pool[0];
    for (int unsigned n = 0; n < operations && !rw_stop; n++) begin
      int unsigned w = $urandom_range(3, 0);
      bit shared = $urandom_range(99, 0) < shared_percent;
      longint unsigned resets = tile_reset_cycles[t];
      logic [6:0] status;

      // the same lock again right after its release now and then, while its register releases
      if ($urandom_range(3, 0) != 0) lock = pool[$urandom_range(pool.size() - 1, 0)];
      launch(t, w, WinLockAcq, rw_command(lock, shared));
      do begin
        rw_read_status(t, w, $urandom_range(2, 0) != 0, status);
      end while (status[3:0] == StPending && tile_reset_cycles[t] == resets);
      if (tile_reset_cycles[t] != resets) begin
        rw_cut++;
        rw_after_reset(t);
        continue;
      end
      if (status[3:0] != StOk || !status[5]) begin
        rw_refused++;
        continue;
      end
      if (shared) rw_granted_shared++;
      else rw_granted_exclusive++;

      // a second acquire of the held lock in either mode is refused
      if ($urandom_range(4, 0) == 0) begin
        int unsigned other = (w + 1 + $urandom_range(2, 0)) % 4;
        launch(t, other, WinLockAcq, rw_command(lock, $urandom_range(1, 0)));
        rw_read_status(t, other, 1'b0, status);
      end

      wait_cycles($urandom_range(hold_max, 0));
      if (tile_reset_cycles[t] != resets) begin
        rw_cut++;
        rw_after_reset(t);
        continue;
      end
      lock_release(t, w, $urandom_range(1, 0));
      if (tile_reset_cycles[t] != resets) rw_after_reset(t);
    end
  endtask

  // tile resets of random tiles, each under a policy chosen before it
  task automatic rw_resets(int unsigned count, int unsigned gap);
    for (int unsigned i = 0; i < count && !rw_stop; i++) begin
      int unsigned t = $urandom_range(NumTiles - 1, 0);
      wait_cycles($urandom_range(gap, gap / 2));
      if (rw_stop) break;
      csr_write(CsrRecovery, $urandom_range(1, 0));
      wait_cycles(20);
      @(negedge clk);
      tile_rst_n[t] = 1'b0;
      wait_cycles($urandom_range(12, 2));
      @(negedge clk);
      tile_rst_n[t] = 1'b1;
    end
  endtask

  task automatic rw_check_counters();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      logic [31:0] acq, shared, contended, drain, low, high, max;
      read_counter(s, CntAcq, acq);
      read_counter(s, CntAcqShared, shared);
      read_counter(s, CntAcqContended, contended);
      read_counter(s, CntDrainGrant, drain);
      read_counter(s, CntWaitSumLo, low);
      read_counter(s, CntWaitSumHi, high);
      read_counter(s, CntWaitMax, max);
      u_model.check_lock_counters(s, acq, shared, contended, drain, {high, low}, max);
      $display("slice %0d: ACQ %0d ACQ_SHARED %0d ACQ_CONTENDED %0d DRAIN_GRANT %0d WAIT_SUM %0d WAIT_MAX %0d",
               s, acq, shared, contended, drain, {high, low}, max);
    end
  endtask

  task automatic rw_traffic(logic [LockAddrW-1:0] pool[$], int unsigned operations,
                            int unsigned resets, int unsigned reset_gap, int unsigned hold_max,
                            int unsigned stall_max);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(3, 0), $urandom_range(stall_max, 0));
      set_gate(t, 1'b1, 0, $urandom_range(3, 0), 1, $urandom_range(3, 1));
      knob_restart_max[t] = $urandom_range(3, 0);
      knob_drop_max[t] = $urandom_range(3, 0);
    end
    rw_stop = 1'b0;
    fork
      rw_resets(resets, reset_gap);
      begin
        for (int unsigned t = 0; t < NumTiles; t++) begin
          fork
            automatic int unsigned tile = t;
            rw_thread(tile, operations, pool, $urandom_range(80, 30), hold_max);
          join_none
        end
        wait fork;
        rw_stop = 1'b1;
      end
    join
  endtask

  task automatic rw_finish(string what);
    wait_cycles(300);
    u_model.check_drained();
    rw_check_counters();
    $display("%s: %0d shared and %0d exclusive grants, %0d refused, %0d cut by a tile reset, %0d drain grants",
             what, rw_granted_shared, rw_granted_exclusive, rw_refused, rw_cut,
             u_model.drain_grants_seen);
    if (rw_granted_shared == 0 || rw_granted_exclusive == 0) error("one of the modes was never granted");
  endtask

  task automatic test_rw_random();
    logic [LockAddrW-1:0] pool[$];
    int unsigned operations = NumTiles > 16 ? 16 : 60;
    void'($value$plusargs("operations=%d", operations));
    wait_init();
    for (int unsigned i = 0; i < 5; i++) pool.push_back(find_lock(i % NumSlices, -1, 600 + i));
    rw_traffic(pool, operations, NumTiles > 16 ? 6 : 8, 1500, 40, 60);
    rw_finish(test_name);
  endtask

  // two locks more than ways on each of two sets per slice keep the sets full
  task automatic test_rw_random_reduced();
    logic [LockAddrW-1:0] pool[$];
    int unsigned nacks = u_model.nack_seen;
    int unsigned shared_nacks = u_model.nack_shared_seen;
    int unsigned goal = 1000;
    int unsigned shared_goal = 400;
    void'($value$plusargs("nacks=%d", goal));
    void'($value$plusargs("shared_nacks=%d", shared_goal));
    wait_init();
    csr_write(CsrNackBackoff, 32'd4);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned set = 0; set < 2; set++) begin
        for (int unsigned i = 0; i < Cfg.lock_ways + 2; i++) pool.push_back(find_lock(s, 4 + 7 * set, i));
      end
    end
    rw_traffic(pool, 120, 6, 4000, 30, 40);
    rw_finish(test_name);
    nacks = u_model.nack_seen - nacks;
    shared_nacks = u_model.nack_shared_seen - shared_nacks;
    $display("NACKs observed %0d, %0d of them to tiles waiting shared only, poisoned evictions logged %0d",
             nacks, shared_nacks, u_model.evictions_seen);
    if (nacks < goal || shared_nacks < shared_goal) begin
      error($sformatf("%0d NACKs, %0d of them shared, the test needs %0d and %0d", nacks,
                      shared_nacks, goal, shared_goal));
    end
  endtask

  // every tile on one lock with a 20-cycle hold, half of them readers
  task automatic rw_fairness_thread(int unsigned t, logic [LockAddrW-1:0] lock, bit shared,
                                    int unsigned rounds);
    logic [6:0] status;
    wait_cycles(4 * t);
    for (int unsigned r = 0; r < rounds; r++) begin
      launch(t, 0, WinLockAcq, rw_command(lock, shared));
      do begin
        rw_read_status(t, 0, 1'b1, status);
      end while (status[3:0] == StPending);
      if (status[3:0] != StOk || !status[5]) begin
        error($sformatf("tile %0d acquire of %0h ended with %0h", t, lock, status));
      end
      wait_cycles(20);
      lock_release(t, 0);
      wait_cycles($urandom_range(3, 0));
    end
  endtask

  typedef struct {
    int unsigned     first;
    int unsigned     last;
    longint unsigned grant_cycle;
    longint unsigned end_cycle;
  } rw_group_t;

  task automatic test_rw_fairness();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h57_0000);
    int unsigned rounds = NumTiles > 16 ? 3 : 6;
    int unsigned order[NumTiles];
    bit shared[NumTiles];
    rw_group_t groups[$];
    int unsigned group_of[int unsigned];
    int unsigned worst_groups = 0;
    longint unsigned worst_wait = 0;
    int unsigned worst_tile = 0;
    int unsigned worst_groups_tile = 0;
    int unsigned readers = 0;

    // seeded shuffle, first half shared
    foreach (order[i]) order[i] = i;
    for (int unsigned i = NumTiles - 1; i > 0; i--) begin
      int unsigned j = $urandom_range(i, 0);
      int unsigned keep = order[i];
      order[i] = order[j];
      order[j] = keep;
    end
    foreach (order[i]) shared[order[i]] = i < NumTiles / 2;
    void'($value$plusargs("rounds=%d", rounds));

    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        rw_fairness_thread(tile, lock, shared[tile], rounds);
      join_none
    end
    wait fork;
    wait_cycles(50);

    // groups in grant order: one writer, or readers with no writer granted between them
    foreach (u_model.grant_log[i]) begin
      if (u_model.grant_log[i].lock != lock) continue;
      if (u_model.grant_log[i].shared) readers++;
      if (groups.size() == 0 || !u_model.grant_log[i].shared ||
          !u_model.grant_log[groups[$].last].shared) begin
        groups.push_back('{first: i, last: i, grant_cycle: u_model.grant_log[i].grant_cycle,
                           end_cycle: u_model.grant_log[i].release_cycle});
      end else begin
        groups[$].last = i;
        if (u_model.grant_log[i].release_cycle > groups[$].end_cycle) begin
          groups[$].end_cycle = u_model.grant_log[i].release_cycle;
        end
      end
      group_of[i] = groups.size() - 1;
    end

    // A waiter counts the other groups first granted after its W beat that still hold, or are
    // not yet granted, when its ACQ can first reach the home.
    foreach (u_model.grant_log[i]) begin
      int unsigned tile = u_model.grant_log[i].tile;
      longint unsigned launched = u_model.grant_log[i].launch_cycle;
      longint unsigned granted = u_model.grant_log[i].grant_cycle;
      longint unsigned arrival = launched + 2 * hops(tile, slice_of(lock)) + 4;
      int unsigned count = 0;
      int unsigned own;
      if (u_model.grant_log[i].lock != lock) continue;
      own = group_of[i];
      foreach (groups[g]) begin
        if (g == own || groups[g].grant_cycle >= granted) continue;
        if (groups[g].grant_cycle > launched && groups[g].end_cycle > arrival) count++;
      end
      if (granted - launched > worst_wait) begin
        worst_wait = granted - launched;
        worst_tile = tile;
      end
      if (count > worst_groups) begin
        worst_groups = count;
        worst_groups_tile = tile;
      end
      if (count > NumTiles - 1) begin
        error($sformatf("tile %0d %s, launched at %0d and granted at %0d, waited %0d groups", tile,
                        u_model.grant_log[i].shared ? "reader" : "writer", launched, granted,
                        count));
        foreach (groups[g]) begin
          if (g == own || groups[g].grant_cycle >= granted) continue;
          if (groups[g].grant_cycle <= launched || groups[g].end_cycle <= arrival) continue;
          for (int unsigned k = groups[g].first; k <= groups[g].last; k++) begin
            if (u_model.grant_log[k].lock != lock) continue;
            $display("  group %0d: tile %0d granted at %0d", g, u_model.grant_log[k].tile,
                     u_model.grant_log[k].grant_cycle);
          end
        end
      end
    end
    $display("rw fairness: %0d tiles, %0d grants (%0d shared) in %0d groups, worst %0d groups at tile %0d (limit %0d), worst wait %0d cycles at tile %0d",
             NumTiles, group_of.size(), readers, groups.size(), worst_groups, worst_groups_tile,
             NumTiles - 1, worst_wait, worst_tile);
    if (group_of.size() != NumTiles * rounds) error("grant count differs from the acquires");
    u_model.check_drained();
    rw_check_counters();
  endtask

`endif
