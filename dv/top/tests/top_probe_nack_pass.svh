  // an ACQ of another tile passes one that waits out a NACK, and the retry then queues
  task automatic test_probe_nack_pass();
    logic [LockAddrW-1:0] lock = find_lock(0, 90, 0, 40'hF0_0000);
    int unsigned backoff = 800;
    longint unsigned nack_launch;
    longint unsigned start;
    logic [5:0] status;
    logic [31:0] acq_before, acq_after, contended_before, contended_after;
    wait_init();
    csr_write(CsrNackBackoff, backoff);
    read_counter(0, CntAcq, acq_before);
    read_counter(0, CntAcqContended, contended_before);

    // tile 0 holds the other four ways of the set, so tile 1 is NACKed
    fill_set(0, lock);
    nack_launch = cycle;
    launch(1, 0, WinLockAcq, AxiDataW'(lock));
    wait_cycles(40);
    read_status(1, 0, status);
    if (status[3:0] != StPending) error($sformatf("NACKed acquire ended %0h with the set full", status));

    // a way frees while tile 1 is still backing off
    lock_release(0, 0);
    wait_cycles(20);
    start = cycle;
    acquire(2, 0, lock, status);
    $display("tile 2 granted %0d cycles after its launch, %0d cycles after tile 1 was NACKed",
             cycle - start, cycle - nack_launch);
    if (cycle - start > 300) error("tile 2 did not take the free way ahead of the NACKed tile 1");
    read_status(1, 0, status);
    if (status[3:0] != StPending) error($sformatf("tile 1 ended %0h during its backoff", status));
    if (cycle - nack_launch >= backoff) abort("tile 2 was granted after tile 1 may have retried");

    // the retry finds the lock held and is forwarded to tile 2, with no second NACK
    start = cycle;
    do begin
      wait_cycles(50);
      read_counter(0, CntAcqContended, contended_after);
    end while (contended_after == contended_before && cycle - start < 4 * backoff);
    $display("tile 1 retry forwarded within %0d cycles of tile 2's grant", cycle - start);
    if (contended_after == contended_before) error("tile 1 never retried its NACKed acquire");
    read_status(1, 0, status);
    if (status[3:0] != StPending) error($sformatf("tile 1 ended %0h while tile 2 holds", status));
    lock_release(2, 0);
    start = cycle;
    wait_grant(1, 0, status);
    $display("tile 1 granted %0d cycles after tile 2 released", cycle - start);
    if (status != {1'b1, 1'b0, StOk}) error($sformatf("tile 1 granted with %0h", status));
    if (cycle - start > 300) error("tile 1 was not granted by tile 2's release");

    lock_release(1, 0);
    for (int unsigned w = 1; w < LockWays; w++) lock_release(0, w);
    wait_cycles(60);

    // the four ways, tile 2 and the retry, with NACKed tries not counted
    read_counter(0, CntAcq, acq_after);
    read_counter(0, CntAcqContended, contended_after);
    if (acq_after - acq_before != LockWays + 2) begin
      error($sformatf("ACQ counter moved by %0d, expected %0d", acq_after - acq_before, LockWays + 2));
    end
    if (contended_after - contended_before != 1) begin
      error($sformatf("ACQ_CONTENDED counter moved by %0d, expected 1",
                      contended_after - contended_before));
    end
    csr_write(CsrNackBackoff, NackBackoffReset);
    u_model.check_drained();
  endtask
