  // FWD reaches the releasing register before the home handles the REL, and the register
  // is reused at once for a lock another tile also wants
  task automatic test_next_reuse_after_rel();
    int unsigned holder = 15;
    int unsigned requester = 5;
    int unsigned rival = 10;
    wait_init();
    set_gate(holder, 1'b0, 0, 0, 1, 1);
    fill_next(holder, 2, 7, 100);
    for (int offset = -16; offset <= 8; offset++) begin
      logic [LockAddrW-1:0] lock = find_lock(0, -1, 200 + offset + 16);
      logic [LockAddrW-1:0] next_lock = find_lock(0, -1, 300 + offset + 16);
      logic [5:0] status;
      int unsigned refusals;
      acquire(holder, 0, lock, status);
      wait_cycles(20);
      fork
        begin
          if (offset > 0) wait_cycles(offset);
          launch(requester, 0, WinLockAcq, AxiDataW'(lock));
        end
        begin
          if (offset < 0) wait_cycles(-offset);
          lock_release(holder, 0);
          acquire_retry(holder, 1, next_lock, status, refusals);
          launch(rival, 0, WinLockAcq, AxiDataW'(next_lock));
        end
      join
      do begin
        wait_window(requester, 0, status);
      end while (status[3:0] == StPending);
      wait_cycles(60);

      // the rival must still wait while the holder keeps the reused register
      read_status(rival, 0, status);
      if (status[3:0] != StPending) begin
        error($sformatf("offset %0d: rival status %0h while the holder holds %0h", offset,
                        status, next_lock));
      end
      lock_release(requester, 0);
      lock_release(holder, 1);
      do begin
        wait_window(rival, 0, status);
      end while (status[3:0] == StPending);
      lock_release(rival, 0);
      wait_cycles(40);
    end
    drain_next(holder, 2, 7);
    wait_cycles(100);
    u_model.check_drained();
  endtask
