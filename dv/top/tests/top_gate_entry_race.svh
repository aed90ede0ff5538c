  // A handoff grant completes the held read at every point of the gate entry, for each
  // controller latency, with RREADY held high while gated. The release goes out first and
  // the WAIT read follows after a swept delay, because the grant arrives a fixed time after
  // the release.
  task automatic test_gate_entry_race();
    int unsigned holder = 6;
    int unsigned waiter = 9;
    int unsigned runs = 0;
    int unsigned entered = 0;
    wait_init();
    knob_r_hold_high[waiter] = 1'b1;
    for (int unsigned latency = 0; latency <= 3; latency++) begin
      for (int unsigned delay = 0; delay <= 20; delay++) begin
        logic [LockAddrW-1:0] lock = find_lock(delay % NumSlices, -1, latency * 30 + delay, 40'h5A_0000);
        logic [5:0] status;
        axi_result_t read_result;
        int unsigned number;
        int unsigned entries_before;
        set_gate(waiter, 1'b1, latency, latency, latency < 1 ? 1 : latency, latency < 1 ? 1 : latency);
        knob_restart_max[waiter] = latency;
        knob_drop_max[waiter] = latency;
        acquire(holder, 0, lock, status);
        launch(waiter, 0, WinLockAcq, AxiDataW'(lock));
        wait_cycles(60);
        entries_before = gate_entries[waiter];
        void'(post_write(holder, reg_addr(0, WinLockRel), 0));
        wait_cycles(delay);
        number = post_read(waiter, reg_addr(0, WinWait));
        wait_result(number, read_result);
        if (read_result.data[0][5:0] != {1'b1, 1'b0, StOk}) begin
          error($sformatf("latency %0d delay %0d: WAIT returned %0h", latency, delay,
                          read_result.data[0]));
        end
        wait_cycles(4);
        if (gate_entries[waiter] != entries_before) entered++;
        if (frozen[waiter] || wake[waiter] || wait_ack[waiter] || wait_req[waiter]) begin
          error($sformatf("latency %0d delay %0d: waiter left with frozen %0d wake %0d ack %0d req %0d",
                          latency, delay, frozen[waiter], wake[waiter], wait_ack[waiter],
                          wait_req[waiter]));
        end
        lock_release(waiter, 0);
        runs++;
        wait_cycles(20);
      end
    end
    $display("gate entry races run: %0d, runs with wait_ack raised %0d, clock stops %0d", runs,
             entered, g_tile[9].u_ctrl.stops);
    u_model.check_drained();
  endtask
