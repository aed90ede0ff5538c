  // every READY and VALID output and PREADY low while rst_ni is low
  task automatic check_quiet_during_reset();
    while (!rst_n) begin
      @(posedge clk);
      for (int unsigned t = 0; t < NumTiles; t++) begin
        if (!rst_n && (axi_rsp[t].aw_ready || axi_rsp[t].w_ready || axi_rsp[t].ar_ready ||
                       axi_rsp[t].b_valid || axi_rsp[t].r_valid)) begin
          error($sformatf("tile %0d AXI READY or VALID high during rst_ni", t));
        end
      end
      if (!rst_n && apb_rsp.pready) error("PREADY high during rst_ni");
    end
  endtask

  task automatic test_rst_mid_traffic();
    int unsigned first_ops[NumTiles];
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h77_0000);
    logic [31:0] id;
    logic slverr;
    wait_init();
    fork
      random_traffic(1000, 5);
    join_none
    wait_cycles(1500);

    // reset lands mid-traffic, asynchronously
    #1;
    rst_n = 1'b0;
    stop_traffic = 1'b1;
    fork
      check_quiet_during_reset();
    join_none
    wait_cycles(6);

    // queued now, presented by every core in the first cycle after rst_ni rises
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, 0, 0);
      first_ops[t] = t == 0 ? post_write(0, reg_addr(0, WinLockAcq), AxiDataW'(lock)) :
          post_read(t, t % 2 ? reg_addr(t % NumWindows, WinStatus) : PageTileInfo);
    end
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      u_apb.read(CsrId, id, slverr);
    join_none
    @(posedge clk);
    @(negedge clk);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (t == 0 ? !axi_req[t].aw_valid : !axi_req[t].ar_valid) begin
        error($sformatf("tile %0d access not presented in the first cycle after reset", t));
      end
    end
    if (!apb_req.psel) error("APB access not presented in the first cycle after reset");
    wait fork;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      axi_result_t result;
      wait_result(first_ops[t], result);
      if (result.aborted || result.resp != AxiRespOkay) begin
        error($sformatf("tile %0d first access after reset answered %0d", t, result.resp));
      end
    end
    if (id != CmgIdValue || slverr) error($sformatf("ID read after reset %0h", id));
    stop_traffic = 1'b0;
    begin
      logic [5:0] status;
      do begin
        wait_window(0, 0, status);
      end while (status[3:0] == StPending);
      if (status != {1'b1, 1'b0, StOk}) error($sformatf("acquire after reset ended %0h", status));
      lock_release(0, 0);
    end
    random_traffic(20, 4);
    wait_cycles(100);
    u_model.check_drained();
  endtask
