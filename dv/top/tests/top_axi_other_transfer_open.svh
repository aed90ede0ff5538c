  // an open write keeps the tile out of gating until its B, and executes once
  task automatic test_axi_other_transfer_open();
    int unsigned holder = 5;
    int unsigned waiter = 4;
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h5E_0000);
    logic [LockAddrW-1:0] side = find_lock(1, -1, 0, 40'h5E_0000);
    logic [5:0] status;
    axi_result_t write_result, read_result;
    int unsigned write_number, read_number;
    longint unsigned gated_before;
    logic [31:0] acq_before[2], acq_after[2];
    wait_init();
    for (int unsigned s = 0; s < 2; s++) read_counter(s, CntAcq, acq_before[s]);
    acquire(holder, 0, lock, status);
    launch(waiter, 0, WinLockAcq, AxiDataW'(lock));
    wait_cycles(50);

    // B held back while the WAIT read is issued
    knob_b_hold[waiter] = 1'b1;
    wait_cycles(2);
    write_number = post_write(waiter, reg_addr(1, WinLockAcq), AxiDataW'(side));
    wait_cycles(6);
    read_number = post_read(waiter, reg_addr(0, WinWait));
    gated_before = gated_cycles[waiter];
    repeat (200) begin
      @(posedge clk);
      if (wait_req[waiter]) begin
        error("wait_req high while a write awaits its B");
        break;
      end
    end
    knob_b_hold[waiter] = 1'b0;
    wait_result(write_number, write_result);
    if (write_result.resp != AxiRespOkay) error($sformatf("open write answered %0d", write_result.resp));
    wait_frozen(waiter);
    wait_cycles(30);
    lock_release(holder, 0);
    wait_result(read_number, read_result);
    if (read_result.data[0][5:0] != {1'b1, 1'b0, StOk}) begin
      error($sformatf("WAIT returned %0h", read_result.data[0]));
    end
    if (gated_cycles[waiter] == gated_before) error("waiter never gated after its write completed");
    read_status(waiter, 1, status);
    if (status != {1'b1, 1'b0, StOk}) error($sformatf("the open write's acquire reads %0h", status));

    // a launch that appears at each point of the gate entry cancels or wakes, and runs once
    lock_release(waiter, 1);
    lock_release(waiter, 0);
    for (int unsigned gap = 0; gap < 12; gap++) begin
      logic [LockAddrW-1:0] extra = find_lock(gap % 2, -1, 1 + gap, 40'h5F_0000);
      acquire(holder, 2, side, status);
      launch(waiter, 1, WinLockAcq, AxiDataW'(side));
      read_number = post_read(waiter, reg_addr(1, WinWait));
      wait_cycles(gap);
      write_number = post_write(waiter, reg_addr(2, WinLockAcq), AxiDataW'(extra));

      // a core stopped before the write went out presents it only after its grant
      wait_cycles(30);
      lock_release(holder, 2);
      wait_result(write_number, write_result);
      if (write_result.resp != AxiRespOkay) begin
        error($sformatf("gap %0d: launch during the gate entry answered %0d", gap, write_result.resp));
      end
      wait_result(read_number, read_result);
      if (read_result.data[0][5:0] != {1'b1, 1'b0, StOk}) begin
        error($sformatf("gap %0d: WAIT returned %0h", gap, read_result.data[0]));
      end
      wait_grant(waiter, 2, status);
      if (status != {1'b1, 1'b0, StOk}) error($sformatf("gap %0d: extra lock reads %0h", gap, status));
      lock_release(waiter, 2);
      lock_release(waiter, 1);
      wait_cycles(20);
    end
    wait_cycles(60);
    for (int unsigned s = 0; s < 2; s++) begin
      read_counter(s, CntAcq, acq_after[s]);
      if (acq_after[s] - acq_before[s] != u_model.expected_acq(s)) begin
        error($sformatf("slice %0d ACQ counter moved by %0d, model %0d", s,
                        acq_after[s] - acq_before[s], u_model.expected_acq(s)));
      end
    end
    u_model.check_drained();
  endtask
