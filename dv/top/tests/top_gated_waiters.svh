  // fifteen waiters block on WAIT reads and must be gated until their grant
  task automatic test_gated_waiters();
    logic [LockAddrW-1:0] lock = find_lock(1, -1, 0, 40'h66_0000);
    logic [5:0] status;
    longint unsigned gated_before[NumTiles];
    wait_init();
    acquire(0, 0, lock, status);
    for (int unsigned t = 1; t < NumTiles; t++) begin
      gated_before[t] = gated_cycles[t];
      fork
        automatic int unsigned tile = t;
        begin
          logic [5:0] tile_status;
          acquire(tile, 3, lock, tile_status);
          if (gated_cycles[tile] == gated_before[tile]) begin
            error($sformatf("tile %0d was never gated while it waited", tile));
          end
          if (frozen[tile]) error($sformatf("tile %0d still frozen after its grant", tile));
          wait_cycles(10);
          lock_release(tile, 3);
        end
      join_none
    end
    wait_cycles(300);
    for (int unsigned t = 1; t < NumTiles; t++) begin
      if (!frozen[t]) error($sformatf("waiter %0d is not gated 300 cycles into its wait", t));
    end
    lock_release(0, 0);
    wait fork;
    for (int unsigned t = 1; t < NumTiles; t++) begin
      $display("tile %0d gated %0d cycles in %0d entries", t, gated_cycles[t] - gated_before[t],
               gate_entries[t]);
    end
    u_model.check_drained();
  endtask
