  // from random power-up state, no ACQ may be NACKed on an empty table; a NACK would cost
  // the whole backoff, so the backoff is set to its largest value and every grant timed
  task automatic init_thread(int unsigned t, int unsigned batch, output longint unsigned worst);
    worst = 0;
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned index = batch * NumTiles * 4 + t * 4 + k;
      int unsigned slice = index % NumSlices;
      int unsigned set = (index / NumSlices) % LockSets;
      logic [LockAddrW-1:0] lock = find_lock(slice, set, 0, 40'h1_0000 * (1 + batch));
      axi_result_t write_result, read_result;
      logic [5:0] status;
      longint unsigned start;
      wait_result(post_write(t, reg_addr(k, WinLockAcq), AxiDataW'(lock)), write_result);
      start = write_result.w_last_cycle;
      do begin
        wait_result(post_read(t, reg_addr(k, WinWait)), read_result);
        status = read_result.data[0][5:0];
      end while (status[3:0] == StPending);
      if (read_result.done_cycle - start > worst) worst = read_result.done_cycle - start;
      if (read_result.done_cycle - start > 1000) begin
        error($sformatf("tile %0d lock %0h (slice %0d set %0d) took %0d cycles, as if NACKed", t,
                        lock, slice, set, read_result.done_cycle - start));
      end
    end
    for (int unsigned k = 0; k < 4; k++) lock_release(t, k);
  endtask

  task automatic test_random_init();
    longint unsigned worst[NumTiles];
    longint unsigned overall = 0;
    int unsigned batches = (LockSets * NumSlices + NumTiles * 4 - 1) / (NumTiles * 4);
    logic [31:0] acq[MaxSlices];
    axi_result_t first;

    // the first acquire is launched during the sweep
    wait_result(post_write(0, reg_addr(8, WinLockAcq), AxiDataW'(find_lock(0, 3))), first);
    csr_write(CsrNackBackoff, 32'hffff);
    for (int unsigned b = 0; b < batches; b++) begin
      for (int unsigned t = 0; t < NumTiles; t++) begin
        fork
          automatic int unsigned tile = t;
          init_thread(tile, b, worst[tile]);
        join_none
      end
      wait fork;
      for (int unsigned t = 0; t < NumTiles; t++) if (worst[t] > overall) overall = worst[t];
    end
    begin
      logic [5:0] status;
      wait_window(0, 8, status);
      if (status != {1'b1, 1'b0, StOk}) error($sformatf("acquire during the sweep ended %0h", status));
      lock_release(0, 8);
    end
    wait_cycles(100);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      read_counter(s, CntAcq, acq[s]);
      if (acq[s] != u_model.expected_acq(s)) begin
        error($sformatf("slice %0d ACQ counter %0d, model %0d", s, acq[s], u_model.expected_acq(s)));
      end
    end
    $display("%0d sets per slice acquired, slowest grant %0d cycles", LockSets, overall);
    u_model.check_drained();
  endtask
