  // LOCK_REL of a poisoned lock meets another tile's ACQ; returns 1 if the ACQ was forwarded
  task automatic probe_poison_pass(int unsigned holder, int unsigned acquirer,
                                   logic [LockAddrW-1:0] lock, int offset, bit clear,
                                   output bit forwarded);
    logic [31:0] count_before, count_after;
    logic [5:0] status;
    read_counter(slice_of(lock), CntAcqContended, count_before);
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        lock_release(holder, 0, clear);
      end
      begin
        if (offset < 0) wait_cycles(-offset);
        launch(acquirer, 0, WinLockAcq, AxiDataW'(lock));
      end
    join
    wait_grant(acquirer, 0, status);
    if (status != {1'b1, !clear, StOk}) begin
      error($sformatf("offset %0d: tile %0d granted %0h after a release with clear %0d", offset,
                      acquirer, status, clear));
    end
    read_counter(slice_of(lock), CntAcqContended, count_after);
    forwarded = count_after != count_before;
  endtask

  // Every race of a release and an acquire must hand on the same poison bit. One reset of a
  // tile holding eight locks poisons a batch of them under the poison policy.
  task automatic test_probe_poison_race();
    int unsigned victim = 9;
    int unsigned tiles[3] = '{4, 6, 1};
    int offsets[$] = '{-30, -6, -5, -4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 30};
    int unsigned paths[2][2] = '{default: 0};
    string outcome = "";
    wait_init();
    csr_write(CsrRecovery, 1);
    for (int unsigned first = 0; first < offsets.size(); first += NumNext) begin
      int unsigned count = offsets.size() - first < NumNext ? offsets.size() - first : NumNext;
      logic [LockAddrW-1:0] locks[NumNext];
      logic [5:0] status;
      axi_result_t reset_read;

      for (int unsigned i = 0; i < count; i++) begin
        locks[i] = find_lock(0, -1, first + i, 40'hF8_0000);
        acquire(victim, i, locks[i], status);
      end
      tile_reset_pulse(victim, 10, reset_read);
      wait_cycles(40);

      for (int unsigned i = 0; i < count; i++) begin
        int offset = offsets[first + i];
        bit forwarded;
        acquire(tiles[0], 0, locks[i], status);
        if (!status[4]) error($sformatf("offset %0d: lock granted clean after a reset holder", offset));

        // passed on without the clear, then with it
        probe_poison_pass(tiles[0], tiles[1], locks[i], offset, 1'b0, forwarded);
        paths[0][forwarded]++;
        outcome = {outcome, forwarded ? "f" : "h"};
        probe_poison_pass(tiles[1], tiles[2], locks[i], offset, 1'b1, forwarded);
        paths[1][forwarded]++;
        outcome = {outcome, forwarded ? "f " : "h "};
        lock_release(tiles[2], 0);
      end
    end
    $display("paths per offset, h freed at the home and f forwarded: %s", outcome);
    $display("keep poison: %0d freed, %0d forwarded; clear poison: %0d freed, %0d forwarded",
             paths[0][0], paths[0][1], paths[1][0], paths[1][1]);
    foreach (paths[i]) begin
      if (paths[i][0] == 0 || paths[i][1] == 0) error("the offsets did not reach both release paths");
    end
    csr_write(CsrRecovery, 0);
    wait_cycles(100);
    u_model.check_drained();
  endtask
