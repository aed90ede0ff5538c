  task automatic expect_csr(logic [ApbAddrW-1:0] addr, logic [31:0] expected, string name);
    logic [31:0] data;
    csr_read(addr, data);
    if (data !== expected) error($sformatf("%s read %0h, expected %0h", name, data, expected));
  endtask

  task automatic test_csr_access();
    logic [31:0] build = {12'h0, 4'(NumSlices), 4'(Cfg.mesh_y), 4'(Cfg.mesh_x), 8'(NumTiles)};
    logic [ApbAddrW-1:0] undefined[$] = '{12'h034, 12'h038, 12'h03C, 12'h050, 12'h07C, 12'h084,
                                          12'h0FC, 12'h134, 12'h13C, 12'hFFC};
    logic [ApbAddrW-1:0] read_only[$] = '{CsrId, CsrVersion, CsrBuild, CsrInitStatus,
                                          CsrErrLogStatus, CsrErrLogData0, CsrErrLogData1};
    logic [LockAddrW-1:0] lock0 = find_lock(0, -1, 0, 40'h33_0000);
    logic [LockAddrW-1:0] lock1 = find_lock(1, -1, 0, 40'h33_0000);
    logic [5:0] status;
    logic [31:0] value;

    // identification and reset values
    expect_csr(CsrId, CmgIdValue, "ID");
    expect_csr(CsrVersion, CmgVersionValue, "VERSION");
    expect_csr(CsrBuild, build, "BUILD");
    expect_csr(CsrBuild, Large ? 32'h0008_8840 : 32'h0002_4410, "BUILD as documented");
    expect_csr(CsrLeaseLimit, 0, "LEASE_LIMIT");
    expect_csr(CsrRecovery, 0, "RECOVERY");
    expect_csr(CsrNackBackoff, 16, "NACK_BACKOFF");
    expect_csr(CsrErrTarget, 0, "ERR_TARGET");
    expect_csr(CsrEccAddr, 0, "ECC_ADDR");
    expect_csr(CsrEccCtrl, 0, "ECC_CTRL");
    expect_csr(CsrErrLogStatus, 0, "ERRLOG_STATUS");
    expect_csr(CsrDoorbell, 0, "DOORBELL");
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned offset = 0; offset <= CntChiErr; offset += 4) begin
        expect_csr(CsrSliceBase + s * CsrSliceStride + offset, 0,
                   $sformatf("slice %0d counter %0h", s, offset));
      end
    end
    wait_init();
    u_apb.max_wait_states = 0;
    expect_csr(CsrInitStatus, 3, "INIT_STATUS");

    // read/write and byte strobes
    csr_write(CsrLeaseLimit, 32'hdead_beef);
    expect_csr(CsrLeaseLimit, 32'hdead_beef, "LEASE_LIMIT");
    csr_write(CsrLeaseLimit, 32'h1122_3344, 0, 4'b0101);
    expect_csr(CsrLeaseLimit, 32'hde22_be44, "LEASE_LIMIT after PSTRB 0101");
    csr_write(CsrNackBackoff, 32'hffff_0020);
    expect_csr(CsrNackBackoff, 32'h0000_0020, "NACK_BACKOFF");
    csr_write(CsrNackBackoff, 32'h0000_1100, 0, 4'b0010);
    expect_csr(CsrNackBackoff, 32'h0000_1120, "NACK_BACKOFF after PSTRB 0010");
    csr_write(CsrNackBackoff, 16);
    csr_write(CsrErrTarget, 32'hffff_ffff);
    expect_csr(CsrErrTarget, 32'h3f, "ERR_TARGET");
    csr_write(CsrErrTarget, 0);
    csr_write(CsrEccMaskLo, 32'h8765_4321);
    expect_csr(CsrEccMaskLo, 32'h8765_4321, "ECC_MASK_LO");
    csr_write(CsrEccMaskLo, 0);
    csr_write(CsrRecovery, 32'h0000_0003);
    expect_csr(CsrRecovery, 1, "RECOVERY");
    csr_write(CsrRecovery, 0);

    // errors
    foreach (undefined[i]) begin
      csr_write(undefined[i], 32'h1, 1'b1);
      csr_read(undefined[i], value);
    end
    foreach (read_only[i]) csr_write(read_only[i], 32'hffff_ffff, 1'b1);
    for (int unsigned s = NumSlices; s < MaxSlices; s++) csr_read(CsrSliceBase + s * CsrSliceStride, value);
    csr_write(CsrSliceBase, 32'h5, 1'b1);
    expect_csr(CsrId, CmgIdValue, "ID after a write");
    if (u_apb.max_wait_states != 0) error($sformatf("APB wait states %0d", u_apb.max_wait_states));

    // counters move with lock traffic
    acquire(1, 0, lock0, status);
    acquire(2, 0, lock1, status);
    launch(3, 0, WinLockAcq, AxiDataW'(lock0));
    wait_cycles(100);
    lock_release(1, 0);
    do begin
      wait_window(3, 0, status);
    end while (status[3:0] == StPending);
    lock_release(3, 0);
    lock_release(2, 0);
    wait_cycles(100);
    expect_csr(CsrSliceBase + CntAcq, 2, "slice 0 ACQ");
    expect_csr(CsrSliceBase + CntAcqContended, 1, "slice 0 ACQ_CONTENDED");
    expect_csr(CsrSliceBase + CsrSliceStride + CntAcq, 1, "slice 1 ACQ");
    expect_csr(CsrSliceBase + CsrSliceStride + CntAcqContended, 0, "slice 1 ACQ_CONTENDED");
    csr_read(CsrSliceBase + CntWaitMax, value);
    if (value == 0) error("slice 0 WAIT_MAX did not move after a contended grant");
    csr_read(CsrSliceBase + CntWaitSumLo, value);
    if (value == 0) error("slice 0 WAIT_SUM did not move after a contended grant");
    expect_csr(CsrSliceBase + CsrSliceStride + CntWaitMax, 0, "slice 1 WAIT_MAX");
    csr_write(CsrCounterClear, 32'h1);
    expect_csr(CsrSliceBase + CntAcq, 0, "slice 0 ACQ after clear");
    expect_csr(CsrSliceBase + CntWaitMax, 0, "slice 0 WAIT_MAX after clear");
    expect_csr(CsrSliceBase + CsrSliceStride + CntAcq, 1, "slice 1 ACQ after clearing slice 0");

    // doorbell to a tile beyond the build does nothing
    csr_write(CsrDoorbell, 63);
    expect_csr(CsrDoorbell, 0, "DOORBELL");
    u_model.check_drained();
  endtask
