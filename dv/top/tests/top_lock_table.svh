  // Every NACK that reaches a tile agent is checked against the lock-table occupancy of the
  // model. NACKs are not visible at the ports, so they are taken from the response input of
  // the agent inside cmg_top.
  if (Large) begin : g_nack_large
    for (genvar t = 0; t < NumTiles; t++) begin : g_tile
      always @(posedge clk) begin
        if (rst_n && g_large.u_dut.u_top.gen_node[t].agent_rsp_in_valid &&
            g_large.u_dut.u_top.gen_node[t].agent_rsp_in.hdr.mtype == MsgNack)
          u_model.lock_nack(t);
      end
    end
  end else if (Reduced) begin : g_nack_reduced
    for (genvar t = 0; t < NumTiles; t++) begin : g_tile
      always @(posedge clk) begin
        if (rst_n && g_reduced.u_dut.gen_node[t].agent_rsp_in_valid &&
            g_reduced.u_dut.gen_node[t].agent_rsp_in.hdr.mtype == MsgNack)
          u_model.lock_nack(t);
      end
    end
  end else begin : g_nack_small
    for (genvar t = 0; t < NumTiles; t++) begin : g_tile
      always @(posedge clk) begin
        if (rst_n && g_small.u_dut.u_top.gen_node[t].agent_rsp_in_valid &&
            g_small.u_dut.u_top.gen_node[t].agent_rsp_in.hdr.mtype == MsgNack)
          u_model.lock_nack(t);
      end
    end
  end

  // random locks on a reduced home with two ways per set: three locks on each of two sets
  // per slice keep the sets full, so that ACQs are NACKed and retried
  task automatic test_random_locks_reduced();
    logic [LockAddrW-1:0] pool[$];
    int unsigned nacks_before = u_model.nack_seen;
    wait_init();
    csr_write(CsrNackBackoff, 32'd4);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned set = 0; set < 2; set++) begin
        for (int unsigned i = 0; i <= Cfg.lock_ways; i++) pool.push_back(find_lock(s, 3 + 5 * set, i));
      end
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(3, 0), $urandom_range(40, 0));
      set_gate(t, 1'b1, 0, $urandom_range(3, 0), 1, $urandom_range(3, 1));
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        random_thread(tile, 0, 4, 200, pool, 1'b1);
      join_none
    end
    wait fork;
    wait_cycles(200);
    u_model.check_drained();
    $display("grants observed %0d, NACKs observed %0d, poisoned evictions logged %0d",
             u_model.grant_log.size(), u_model.nack_seen - nacks_before, u_model.evictions_seen);
    if (u_model.nack_seen - nacks_before < 1000) begin
      error($sformatf("only %0d NACKs, the test needs at least 1000", u_model.nack_seen - nacks_before));
    end
  endtask
