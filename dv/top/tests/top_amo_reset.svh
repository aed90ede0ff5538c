  // rst_ni lands in AMO and wait traffic; afterwards every word reads zero
  task automatic test_amo_rst_mid_traffic();
    int unsigned first_ops[NumTiles];
    logic [SyncAddrW-1:0] hot = sync_addr(0, 2000);
    logic [SyncAddrW-1:0] untouched[$];
    logic [63:0] old;
    logic [5:0] status;
    wait_init();
    fill_pool(1'b0);
    for (int unsigned i = 0; i < 24; i++) begin
      amo_pool.push_back(sync_addr($urandom_range(NumSlices - 1, 0), $urandom_range(1023, 0)));
      untouched.push_back(sync_addr($urandom_range(NumSlices - 1, 0), $urandom_range(1999, 1024)));
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(3, 0), $urandom_range(40, 0));
      set_gate(t, 1'b1, 0, $urandom_range(3, 0), 1, $urandom_range(3, 1));
    end
    fork
      amo_random_rounds(4, 40, 6, 1'b1);
    join_none
    wait_cycles(1500);

    // asynchronous reset, then an AMO and reads presented in the first cycle after it
    #1;
    rst_n = 1'b0;
    amo_stop = 1'b1;
    fork
      check_quiet_during_reset();
    join_none
    wait_cycles(6);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, 0, 0);
      first_ops[t] = t == 0 ? post_write(0, reg_addr(8, WinAmo), amo_command(hot, AmoAdd, 1'b1, WakeAll)) :
          post_read(t, t % 2 ? reg_addr(t % NumWindows, WinStatus) : PageTileInfo);
    end
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (t == 0 ? !axi_req[t].aw_valid : !axi_req[t].ar_valid) begin
        error($sformatf("tile %0d access not presented in the first cycle after reset", t));
      end
    end
    wait fork;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      axi_result_t result;
      wait_result(first_ops[t], result);
      if (result.aborted || result.resp != AxiRespOkay) begin
        error($sformatf("tile %0d first access after reset answered %0d", t, result.resp));
      end
    end
    amo_stop = 1'b0;

    // A launch queued while rst_ni was low is presented after it, so a cut thread can leave a
    // WAIT_ADDR pending on a pool word. A wake-all of every pool word ends it before its window
    // is used again.
    wait_cycles(300);
    amo_sweep();
    amo_collect();

    // the launch waited for the clearing and saw zero
    finish_window(0, 8, status);
    if (status != {2'b00, StOk}) error($sformatf("AMO launched at reset end ended %0h", status));
    begin
      logic [1:0] resp;
      axi_read(0, reg_addr(8, WinResult), old, resp);
      if (old != 0) error($sformatf("AMO launched at reset end saw %0h", old));
    end
    wait_init();

    // launches cut by the reset may still run once it ends, so the pool is left to the model
    foreach (amo_pool[i]) begin
      amo_ok(i % NumTiles, 1, amo_pool[i] & ~SyncAddrW'(7), AmoLoad, 1'b1, WakeNone, '0, old);
    end
    foreach (untouched[i]) begin
      amo_ok(i % NumTiles, 1, untouched[i], AmoLoad, 1'b1, WakeNone, '0, old);
      if (old != 0) error($sformatf("word %0h reads %0h after rst_ni", untouched[i], old));
    end
    amo_random_rounds(1, 10, 6, 1'b1);
    check_amo_counters();
    u_model.check_drained();
  endtask

  // from random power-up state: a launch during the zeroing waits for it, and every word of
  // every slice reads zero
  int unsigned zero_errors = 0;

  task automatic zero_thread(int unsigned t, logic [SyncAddrW-1:0] early);
    for (int unsigned i = t; i < NumSlices * SliceSyncWords; i += NumTiles * 4) begin
      int unsigned numbers[4];
      int unsigned count = 0;
      for (int unsigned k = 0; k < 4 && i + k * NumTiles < NumSlices * SliceSyncWords; k++) begin
        logic [SyncAddrW-1:0] addr = SyncAddrW'((i + k * NumTiles) * 8);
        numbers[k] = post_write(t, reg_addr(k + 1, WinAmo), amo_command(addr, AmoLoad, 1'b1, WakeNone));
        count++;
      end
      for (int unsigned k = 0; k < count; k++) begin
        axi_result_t result;
        logic [5:0] status;
        logic [63:0] old;
        logic [1:0] resp;
        wait_result(numbers[k], result);
        finish_window(t, k + 1, status);
        axi_read(t, reg_addr(k + 1, WinResult), old, resp);
        if (status != {2'b00, StOk} || (old != 0 && (i + k * NumTiles) * 8 != early)) begin
          zero_errors++;
          if (zero_errors < 5) error($sformatf("word %0h after power-up: status %0h value %0h",
                                               (i + k * NumTiles) * 8, status, old));
        end
      end
    end
  endtask

  task automatic test_amo_random_init();
    logic [SyncAddrW-1:0] early = sync_addr(NumSlices - 1, 5);
    logic [31:0] init;
    logic [5:0] status;
    logic [63:0] old;
    logic [1:0] resp;
    longint unsigned start = cycle;
    longint unsigned zeroed = 0;

    // the first launch meets the zeroing
    axi_write(0, reg_addr(0, WinArg0), 64'h1234, resp);
    launch(0, 0, WinAmo, amo_command(early, AmoAdd, 1'b1, WakeNone));
    do begin
      csr_read(CsrInitStatus, init);
      if (init[1] && zeroed == 0) zeroed = cycle - start;
    end while (init[1:0] != 2'b11 && cycle - start < SyncClearAllowance);
    finish_window(0, 0, status);
    axi_read(0, reg_addr(0, WinResult), old, resp);
    if (status != {2'b00, StOk} || old != 0) begin
      error($sformatf("AMO launched during the zeroing ended %0h with old value %0h", status, old));
    end
    $display("INIT_STATUS bit 1 read 1 %0d cycles after the test started", zeroed);

    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        zero_thread(tile, early);
      join_none
    end
    wait fork;
    if (zero_errors != 0) error($sformatf("%0d words not zero after power-up", zero_errors));
    amo_ok(1, 0, early, AmoLoad, 1'b1, WakeNone, '0, old);
    if (old != 64'h1234) error($sformatf("word %0h reads %0h", early, old));
    $display("%0d words read zero", NumSlices * SliceSyncWords);
    u_model.check_drained();
  endtask
