  // fill the other seven NEXT registers of a tile so that a new acquire must reuse the one
  // that was just released
  task automatic fill_next(int unsigned t, int unsigned first_window, int unsigned count,
                           int unsigned lock_base);
    logic [5:0] status;
    for (int unsigned i = 0; i < count; i++) begin
      acquire(t, first_window + i, find_lock(i % NumSlices, -1, lock_base + i, 40'h80_0000),
              status);
    end
  endtask

  task automatic drain_next(int unsigned t, int unsigned first_window, int unsigned count);
    for (int unsigned i = 0; i < count; i++) lock_release(t, first_window + i);
  endtask

  // acquire on a window whose tile may still be releasing its last NEXT register
  task automatic acquire_retry(int unsigned t, int unsigned w, logic [LockAddrW-1:0] lock,
                               output logic [5:0] status, output int unsigned refusals);
    refusals = 0;
    forever begin
      launch(t, w, WinLockAcq, AxiDataW'(lock));
      do begin
        wait_window(t, w, status);
      end while (status[3:0] == StPending);
      if (status[3:0] != StNoNext) break;
      refusals++;
      if (refusals > 200) begin
        error($sformatf("tile %0d never got a NEXT register back", t));
        break;
      end
    end
  endtask

  task automatic test_release_races_forward();
    int unsigned holder = 3;
    int unsigned requester = 12;
    wait_init();
    set_gate(holder, 1'b0, 0, 0, 1, 1);
    fill_next(holder, 2, 7, 0);
    for (int offset = -12; offset <= 12; offset++) begin
      logic [LockAddrW-1:0] lock = find_lock(offset & 1, -1, 20 + offset + 12);
      logic [LockAddrW-1:0] other = find_lock(1 - (offset & 1), -1, 60 + offset + 12);
      logic [5:0] status;
      int unsigned refusals;
      int unsigned grants_before;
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
          acquire_retry(holder, 1, other, status, refusals);
        end
      join
      do begin
        wait_window(requester, 0, status);
      end while (status[3:0] == StPending);
      if (status[5:0] != {1'b1, 1'b0, StOk}) begin
        error($sformatf("offset %0d: requester status %0h", offset, status));
      end
      grants_before = u_model.grants_of_window[requester][0];
      wait_cycles(100);
      read_status(requester, 0, status);
      if (u_model.grants_of_window[requester][0] != grants_before) begin
        error($sformatf("offset %0d: requester granted twice", offset));
      end
      $display("offset %0d: holder reacquired after %0d NO_NEXT refusals", offset, refusals);
      lock_release(requester, 0);
      lock_release(holder, 1);
      wait_cycles(30);
    end
    drain_next(holder, 2, 7);
    wait_cycles(100);
    u_model.check_drained();
  endtask
