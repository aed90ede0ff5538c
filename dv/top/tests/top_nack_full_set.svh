  // five locks of one set of one slice: the fifth waits out NACKs until a way frees
  task automatic test_nack_full_set();
    int unsigned set = 77;
    logic [LockAddrW-1:0] locks[5];
    logic [5:0] status;
    logic [31:0] acq_before, acq_after;
    longint unsigned release_cycle;
    wait_init();
    for (int unsigned i = 0; i < 5; i++) begin
      locks[i] = find_lock(0, set, i);
      $display("lock %0d: %010h slice %0d set %0d", i, locks[i], slice_of(locks[i]),
               u_model.lock_set(locks[i]));
    end
    read_counter(0, CntAcq, acq_before);
    for (int unsigned i = 0; i < 4; i++) acquire(i, 0, locks[i], status);
    launch(4, 0, WinLockAcq, AxiDataW'(locks[4]));

    // still pending after many backoff periods
    for (int unsigned poll = 0; poll < 10; poll++) begin
      wait_cycles(50);
      read_status(4, 0, status);
      if (status[3:0] != StPending) begin
        error($sformatf("fifth lock of a full set ended with %0h while four ways are held",
                        status));
        break;
      end
    end
    lock_release(2, 0);
    release_cycle = cycle;
    do begin
      wait_window(4, 0, status);
    end while (status[3:0] == StPending);
    $display("fifth lock granted %0d cycles after a way was freed", cycle - release_cycle);
    if (status[5:0] != {1'b1, 1'b0, StOk}) error($sformatf("fifth lock status %0h", status));
    if (cycle - release_cycle > 200) error("fifth lock not granted within 200 cycles of the release");
    lock_release(4, 0);
    for (int unsigned i = 0; i < 4; i++) if (i != 2) lock_release(i, 0);
    wait_cycles(60);
    read_counter(0, CntAcq, acq_after);
    if (acq_after - acq_before != 5) begin
      error($sformatf("slice 0 ACQ counter moved by %0d, expected 5 (NACKed tries do not count)",
                      acq_after - acq_before));
    end
    u_model.check_drained();
  endtask
