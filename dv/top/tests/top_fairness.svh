  // every tile on one lock with a 20-cycle hold
  // First launches are spread out, because in a burst of simultaneous ACQs the order in which
  // they reach the home is free and the count from the W beat would include later re-acquires.
  task automatic fairness_thread(int unsigned t, logic [LockAddrW-1:0] lock, int unsigned rounds);
    logic [5:0] status;
    wait_cycles(4 * t);
    for (int unsigned r = 0; r < rounds; r++) begin
      acquire(t, 0, lock, status);
      wait_cycles(20);
      lock_release(t, 0);
      wait_cycles($urandom_range(3, 0));
    end
  endtask

  task automatic test_fairness();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h55_0000);
    int unsigned rounds = NumTiles > 16 ? 3 : 6;
    int unsigned worst_handoffs = 0;
    longint unsigned worst_wait = 0;
    int unsigned worst_tile = 0;
    int unsigned overtaken_twice = 0;
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        fairness_thread(tile, lock, rounds);
      join_none
    end
    wait fork;

    // handoffs seen by each waiter between its ACQ and its grant
    foreach (u_model.grant_log[i]) begin
      int unsigned handoffs = 0;
      bit twice = 1'b0;
      int unsigned seen[int unsigned];
      longint unsigned wait_cycles_now;
      for (int j = 0; j < i; j++) begin
        if (u_model.grant_log[j].grant_cycle > u_model.grant_log[i].launch_cycle &&
            u_model.grant_log[j].tile != u_model.grant_log[i].tile) begin
          handoffs++;
          if (seen.exists(u_model.grant_log[j].tile)) twice = 1'b1;
          seen[u_model.grant_log[j].tile] = 1;
        end
      end
      wait_cycles_now = u_model.grant_log[i].grant_cycle - u_model.grant_log[i].launch_cycle;
      if (handoffs > worst_handoffs) worst_handoffs = handoffs;
      if (wait_cycles_now > worst_wait) begin
        worst_wait = wait_cycles_now;
        worst_tile = u_model.grant_log[i].tile;
      end
      if (twice) overtaken_twice++;
      if (handoffs > NumTiles - 1) begin
        error($sformatf("tile %0d waited %0d handoffs", u_model.grant_log[i].tile, handoffs));
      end
    end
    $display("fairness: %0d tiles, %0d grants, worst %0d handoffs (limit %0d), worst wait %0d cycles at tile %0d",
             NumTiles, u_model.grant_log.size(), worst_handoffs, NumTiles - 1, worst_wait, worst_tile);
    $display("waits in which another tile was granted twice: %0d", overtaken_twice);
    if (u_model.grant_log.size() != NumTiles * rounds) error("grant count differs from the acquires");
  endtask
