  // a doorbell ends the held WAIT read with PENDING; the core re-reads and later gets the grant
  task automatic test_interrupt_while_gated();
    int unsigned holder = 1;
    int unsigned waiter = 2;
    logic [LockAddrW-1:0] lock = find_lock(1, -1, 0, 40'h5C_0000);
    logic [5:0] status;
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    axi_result_t read_result;
    int unsigned number;
    longint unsigned gated_before;
    wait_init();
    axi_write(waiter, PageIrqEnable, 64'h4, resp);
    acquire(holder, 0, lock, status);
    launch(waiter, 0, WinLockAcq, AxiDataW'(lock));
    number = post_read(waiter, reg_addr(0, WinWait));
    wait_frozen(waiter);
    gated_before = gated_cycles[waiter];
    wait_cycles(50);
    csr_write(CsrDoorbell, waiter);
    wait_result(number, read_result);
    if (read_result.data[0][5:0] != {1'b0, 1'b0, StPending}) begin
      error($sformatf("WAIT after the doorbell returned %0h", read_result.data[0]));
    end
    if (gated_cycles[waiter] == gated_before) error("waiter not gated before the doorbell");
    if (!irq[waiter]) error("irq_o low with the doorbell pending and enabled");
    axi_read(waiter, PageIrqStatus, data, resp);
    if (data[IrqW-1:0] != 3'b100) error($sformatf("IRQ_STATUS %0h after the doorbell", data));

    // handler clears the doorbell, the core blocks again
    axi_write(waiter, PageIrqStatus, 64'h4, resp);
    wait_cycles(4);
    if (irq[waiter]) error("irq_o still high after the clear");
    gated_before = gated_cycles[waiter];
    number = post_read(waiter, reg_addr(0, WinWait));
    wait_frozen(waiter);
    wait_cycles(40);
    lock_release(holder, 0);
    wait_result(number, read_result);
    if (read_result.data[0][5:0] != {1'b1, 1'b0, StOk}) begin
      error($sformatf("second WAIT returned %0h", read_result.data[0]));
    end
    if (gated_cycles[waiter] == gated_before) error("waiter not gated on its second WAIT");
    lock_release(waiter, 0);

    // a doorbell already pending answers the WAIT at once
    acquire(holder, 0, lock, status);
    launch(waiter, 0, WinLockAcq, AxiDataW'(lock));
    csr_write(CsrDoorbell, waiter);
    wait_cycles(10);
    wait_window(waiter, 0, status);
    if (status != {1'b0, 1'b0, StPending}) error($sformatf("WAIT with a doorbell pending returned %0h", status));
    axi_write(waiter, PageIrqStatus, 64'h4, resp);
    lock_release(holder, 0);
    wait_grant(waiter, 0, status);
    lock_release(waiter, 0);
    wait_cycles(50);
    u_model.check_drained();
  endtask
