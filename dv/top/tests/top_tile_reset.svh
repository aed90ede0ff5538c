  // pulse one tile reset and present an access in the first cycle after it ends
  task automatic tile_reset_pulse(int unsigned t, int unsigned length, output axi_result_t first);
    int unsigned number;
    longint unsigned end_cycle;
    @(negedge clk);
    tile_rst_n[t] = 1'b0;
    repeat (length) @(posedge clk);
    number = post_read(t, reg_addr(0, WinStatus));
    @(negedge clk);
    tile_rst_n[t] = 1'b1;
    end_cycle = cycle;
    @(posedge clk);
    @(negedge clk);
    if (!axi_req[t].ar_valid) error($sformatf("tile %0d access not presented after its reset", t));
    wait_result(number, first);
    if (first.aborted || first.resp != AxiRespOkay || first.data[0] != 0) begin
      error($sformatf("tile %0d first read after its reset answered %0d data %0h", t, first.resp,
                      first.data.size() != 0 ? first.data[0] : 0));
    end
    $display("tile %0d: first access after reset answered %0d cycles after the reset ended", t,
             first.done_cycle - end_cycle);
  endtask

  task automatic wait_grant(int unsigned t, int unsigned w, output logic [5:0] status);
    do begin
      wait_window(t, w, status);
    end while (status[3:0] == StPending);
  endtask

  task automatic test_tile_reset_holding();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h44_0000);
    logic [LockAddrW-1:0] poisoned = find_lock(1, -1, 0, 40'h45_0000);
    logic [LockAddrW-1:0] alone = find_lock(0, -1, 1, 40'h46_0000);
    logic [5:0] status;
    axi_result_t first;
    wait_init();

    // release policy: the waiter gets a clean grant
    acquire(3, 0, lock, status);
    launch(4, 0, WinLockAcq, AxiDataW'(lock));
    wait_cycles(80);
    tile_reset_pulse(3, 10, first);
    wait_grant(4, 0, status);
    if (status != {1'b1, 1'b0, StOk}) error($sformatf("waiter after release policy got %0h", status));
    launch(3, 0, WinLockAcq, AxiDataW'(lock));
    wait_cycles(50);
    read_status(3, 0, status);
    if (status[3:0] != StPending) error($sformatf("reset tile re-acquire status %0h while held", status));
    lock_release(4, 0);
    wait_grant(3, 0, status);
    lock_release(3, 0);

    // poison policy: poison travels until a release clears it
    csr_write(CsrRecovery, 1);
    acquire(5, 0, poisoned, status);
    launch(6, 0, WinLockAcq, AxiDataW'(poisoned));
    wait_cycles(80);
    tile_reset_pulse(5, 10, first);
    wait_grant(6, 0, status);
    if (status != {1'b1, 1'b1, StOk}) error($sformatf("waiter under poison policy got %0h", status));
    launch(7, 0, WinLockAcq, AxiDataW'(poisoned));
    wait_cycles(80);
    lock_release(6, 0, 1'b0);
    wait_grant(7, 0, status);
    if (status != {1'b1, 1'b1, StOk}) error($sformatf("poison not passed on: %0h", status));
    lock_release(7, 0, 1'b1);
    acquire(8, 0, poisoned, status);
    if (status[4]) error("poison survived a clear-poison release");
    lock_release(8, 0);

    // a poisoned lock released with no waiter keeps its mark
    acquire(9, 0, alone, status);
    tile_reset_pulse(9, 10, first);
    wait_cycles(100);
    acquire(10, 0, alone, status);
    if (status != {1'b1, 1'b1, StOk}) error($sformatf("poison lost with no waiter: %0h", status));
    lock_release(10, 0, 1'b1);
    csr_write(CsrRecovery, 0);
    wait_cycles(100);
    u_model.check_drained();
  endtask

  task automatic test_tile_reset_queued();
    logic [LockAddrW-1:0] lock = find_lock(1, -1, 0, 40'h48_0000);
    logic [LockAddrW-1:0] poison_lock = find_lock(0, -1, 0, 40'h49_0000);
    logic [5:0] status;
    axi_result_t first;
    int unsigned grants_before;
    wait_init();

    // queue 1, 2, 3 behind holder 0, far enough apart for a certain order
    acquire(0, 0, lock, status);
    for (int unsigned t = 1; t <= 3; t++) begin
      launch(t, 0, WinLockAcq, AxiDataW'(lock));
      wait_cycles(100);
    end
    tile_reset_pulse(2, 10, first);
    lock_release(0, 0);
    wait_grant(1, 0, status);
    if (status != {1'b1, 1'b0, StOk}) error($sformatf("tile 1 got %0h", status));
    wait_cycles(50);
    read_status(3, 0, status);
    if (status[3:0] != StPending) error($sformatf("tile 3 status %0h while tile 1 holds", status));
    lock_release(1, 0);
    wait_grant(3, 0, status);
    if (status != {1'b1, 1'b0, StOk}) error($sformatf("tile 3 got %0h", status));
    read_status(2, 0, status);
    if (status != 0) error($sformatf("reset tile 2 window 0 reads %0h", status));
    acquire_retry_dup(2, 0, lock);
    lock_release(3, 0);
    wait_grant(2, 0, status);
    lock_release(2, 0);

    // under the poison policy the abandoned register passes the lock on poisoned
    csr_write(CsrRecovery, 1);
    acquire(4, 0, poison_lock, status);
    for (int unsigned t = 5; t <= 6; t++) begin
      launch(t, 0, WinLockAcq, AxiDataW'(poison_lock));
      wait_cycles(100);
    end
    tile_reset_pulse(5, 10, first);
    lock_release(4, 0);
    wait_grant(6, 0, status);
    if (status != {1'b1, 1'b1, StOk}) error($sformatf("tile 6 after the abandoned tile 5 got %0h", status));
    lock_release(6, 0, 1'b1);
    csr_write(CsrRecovery, 0);
    wait_cycles(100);
    u_model.check_drained();
  endtask

  // the abandoned register may still hold the lock's place, which refuses with DUP_LOCK
  task automatic acquire_retry_dup(int unsigned t, int unsigned w, logic [LockAddrW-1:0] lock);
    logic [5:0] status;
    for (int unsigned tries = 0; tries < 50; tries++) begin
      launch(t, w, WinLockAcq, AxiDataW'(lock));
      read_status(t, w, status);
      if (status[3:0] != StDupLock) return;
      wait_cycles(20);
    end
    error($sformatf("tile %0d kept answering DUP_LOCK for %0h", t, lock));
  endtask
