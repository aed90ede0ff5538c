  // directed cases from the message and home-pipeline model counterexamples

  // eight acquires of free locks must all complete OK, so no NEXT register was left busy
  task automatic expect_all_next_free(int unsigned t, int unsigned base_index);
    logic [5:0] status;
    for (int unsigned w = 0; w < NumNext; w++) begin
      launch(t, 8 + w, WinLockAcq, AxiDataW'(find_lock(w % NumSlices, -1, base_index + w, 40'h90_0000)));
    end
    for (int unsigned w = 0; w < NumNext; w++) begin
      wait_grant(t, 8 + w, status);
      if (status != {1'b1, 1'b0, StOk}) begin
        error($sformatf("tile %0d acquire %0d after recovery ended %0h", t, w, status));
      end
    end
    for (int unsigned w = 0; w < NumNext; w++) lock_release(t, 8 + w);
  endtask

  task automatic tile_reset_quiet(int unsigned t, int unsigned length);
    axi_result_t first;
    tile_reset_pulse(t, length, first);
  endtask

  // four locks of the set of lock, held by tile holder in windows 0 to 3
  task automatic fill_set(int unsigned holder, logic [LockAddrW-1:0] lock);
    logic [5:0] status;
    int unsigned n = 0;
    for (int unsigned i = 0; n < LockWays; i++) begin
      logic [LockAddrW-1:0] other = find_lock(slice_of(lock), u_model.lock_set(lock), i, 40'hA0_0000);
      if (other == lock) continue;
      acquire(holder, n, other, status);
      n++;
    end
  endtask

  task automatic murphi_fwd_to_abandoned();
    int unsigned index = 0;
    for (int policy = 0; policy <= 1; policy++) begin
      csr_write(CsrRecovery, policy);
      for (int unsigned step = 0; step < 16; step++) begin
        logic [LockAddrW-1:0] lock = find_lock(step % NumSlices, -1, index++, 40'hB0_0000);
        logic [5:0] status;
        acquire(0, 0, lock, status);
        launch(1, 0, WinLockAcq, AxiDataW'(lock));
        wait_cycles(40);
        launch(2, 0, WinLockAcq, AxiDataW'(lock));
        wait_cycles(step);
        tile_reset_quiet(1, 4);
        lock_release(0, 0);
        wait_grant(2, 0, status);
        if (status != {1'b1, 1'(policy), StOk}) begin
          error($sformatf("policy %0d step %0d: T2 granted with %0h", policy, step, status));
        end
        lock_release(2, 0, 1'b1);
        expect_all_next_free(1, index * 8);
      end
    end
    csr_write(CsrRecovery, 0);
  endtask

  task automatic murphi_nack_to_abandoned();
    for (int unsigned step = 0; step < 24; step++) begin
      logic [LockAddrW-1:0] lock = find_lock(0, 40 + step, 0, 40'hC0_0000);
      fill_set(0, lock);
      launch(1, 0, WinLockAcq, AxiDataW'(lock));
      wait_cycles(step);
      tile_reset_quiet(1, 4);
      for (int unsigned w = 0; w < LockWays; w++) lock_release(0, w);
      expect_all_next_free(1, 200 + step * 8);
    end
  endtask

  task automatic murphi_backoff_reset();
    logic [LockAddrW-1:0] lock = find_lock(1, 99, 0, 40'hC8_0000);
    csr_write(CsrNackBackoff, 1000);
    fill_set(0, lock);
    launch(1, 0, WinLockAcq, AxiDataW'(lock));
    wait_cycles(200);
    tile_reset_quiet(1, 4);
    expect_all_next_free(1, 500);
    for (int unsigned w = 0; w < LockWays; w++) lock_release(0, w);
    csr_write(CsrNackBackoff, 16);
  endtask

  // second waiter must not be granted while the first holds
  task automatic expect_still_waiting(int unsigned t, int unsigned w, string where);
    logic [5:0] status;
    wait_cycles(60);
    read_status(t, w, status);
    if (status[3:0] != StPending) error($sformatf("%s: tile %0d status %0h while another holds", where, t, status));
  endtask

  task automatic murphi_release_before_fwd();
    for (int unsigned step = 0; step < 24; step++) begin
      logic [LockAddrW-1:0] lock = find_lock(step % NumSlices, -1, step, 40'hD0_0000);
      logic [5:0] status;
      acquire(0, 0, lock, status);
      launch(1, 0, WinLockAcq, AxiDataW'(lock));
      fork
        begin
          wait_cycles(step);
          lock_release(0, 0);
        end
        begin
          wait_cycles(2);
          launch(2, 0, WinLockAcq, AxiDataW'(lock));
        end
      join
      wait_grant(1, 0, status);
      expect_still_waiting(2, 0, $sformatf("step %0d", step));
      lock_release(1, 0);
      wait_grant(2, 0, status);
      lock_release(2, 0);
    end
  endtask

  task automatic murphi_reuse_in_order();
    for (int unsigned step = 0; step < 24; step++) begin
      logic [LockAddrW-1:0] lock = find_lock(step % NumSlices, -1, step, 40'hD8_0000);
      logic [5:0] status;
      acquire(0, 0, lock, status);
      launch(1, 0, WinLockAcq, AxiDataW'(lock));
      wait_cycles(step);
      lock_release(0, 0);
      launch(0, 1, WinLockAcq, AxiDataW'(lock));
      wait_grant(1, 0, status);
      expect_still_waiting(0, 1, $sformatf("step %0d", step));
      launch(2, 0, WinLockAcq, AxiDataW'(lock));
      expect_still_waiting(2, 0, $sformatf("step %0d", step));
      lock_release(1, 0);
      wait_grant(0, 1, status);
      expect_still_waiting(2, 0, $sformatf("step %0d", step));
      lock_release(0, 1);
      wait_grant(2, 0, status);
      lock_release(2, 0);
    end
  endtask

  // Tiles 1, 4 and 6 are one hop from slice 0 and launch with the given offsets, so their
  // ACQs reach the home in launch order at zero load.
  task automatic same_distance_launch(logic [LockAddrW-1:0] lock, int unsigned offsets[3],
                                      output int unsigned order[3]);
    int unsigned tiles[3] = '{1, 4, 6};
    logic [5:0] status;
    for (int unsigned i = 0; i < 3; i++) begin
      fork
        automatic int unsigned k = i;
        begin
          wait_cycles(offsets[k]);
          void'(post_write(tiles[k], reg_addr(0, WinLockAcq), AxiDataW'(lock)));
        end
      join_none
    end
    wait fork;
    wait_cycles(80);
    for (int unsigned round = 0; round < 3; round++) begin
      int granted = -1;
      for (int unsigned i = 0; i < 3; i++) begin
        read_status(tiles[i], 0, status);
        if (status[3:0] == StOk && status[5]) begin
          if (granted >= 0) error($sformatf("tiles %0d and %0d hold %0h at once", tiles[granted], tiles[i], lock));
          granted = i;
        end
      end
      if (granted < 0) begin
        error($sformatf("no tile holds %0h in round %0d", lock, round));
        return;
      end
      order[round] = tiles[granted];
      lock_release(tiles[granted], 0);
      wait_cycles(60);
    end
  endtask

  task automatic murphi_pipe_merge(bit three);
    int unsigned index = 0;
    for (int unsigned first_gap = 0; first_gap <= 2; first_gap++) begin
      for (int unsigned second_gap = 1; second_gap <= (three ? 4 : 1); second_gap++) begin
        logic [LockAddrW-1:0] lock = find_lock(0, -1, index++, 40'hE0_0000);
        int unsigned offsets[3];
        int unsigned order[3];
        offsets[0] = 0;
        offsets[1] = first_gap;
        offsets[2] = three ? first_gap + second_gap : 400;
        same_distance_launch(lock, offsets, order);
        $display("gaps %0d %0d: grant order %0d %0d %0d", first_gap, second_gap, order[0],
                 order[1], order[2]);
        if (first_gap != 0 && order[0] != 1) error($sformatf("gap %0d: tile 1 was not granted first", first_gap));
        if (three && first_gap != 0 && (order[1] != 4 || order[2] != 6)) begin
          error($sformatf("gaps %0d %0d: grants %0d %0d %0d differ from the launch order", first_gap,
                          second_gap, order[0], order[1], order[2]));
        end
      end
    end
  endtask

  // launched in the first cycle after rst_ni ends, from random table contents
  int unsigned sweep_numbers[4];
  longint unsigned init_seen_cycle = 0;
  longint unsigned init_clear_cycle = 0;

  task automatic murphi_sweep_end_prepare();
    int unsigned sets[4] = '{127, 255, 126, 254};
    for (int unsigned i = 0; i < 4; i++) begin
      sweep_numbers[i] = post_write(i, reg_addr(0, WinLockAcq), AxiDataW'(find_lock(i % NumSlices, sets[i])));
    end
    fork
      begin
        logic [31:0] data;
        while (!rst_n) @(posedge clk);
        forever begin
          csr_read(CsrInitStatus, data);
          if (data[0]) begin
            init_seen_cycle = cycle;
            break;
          end
          init_clear_cycle = cycle;
        end
      end
    join_none
  endtask

  task automatic murphi_sweep_end();
    int unsigned read_numbers[4];
    for (int unsigned i = 0; i < 4; i++) begin
      axi_result_t write_result;
      wait_result(sweep_numbers[i], write_result);
    end
    for (int unsigned i = 0; i < 4; i++) read_numbers[i] = post_read(i, reg_addr(0, WinWait));
    for (int unsigned i = 0; i < 4; i++) begin
      axi_result_t write_result, read_result;
      int unsigned h = hops(i, i % NumSlices);
      wait_result(sweep_numbers[i], write_result);
      wait_result(read_numbers[i], read_result);
      while (init_seen_cycle == 0) @(posedge clk);
      $display("tile %0d: W accepted at %0d, INIT_STATUS last 0 at %0d, first 1 at %0d, grant at %0d",
               i, write_result.w_last_cycle, init_clear_cycle, init_seen_cycle,
               read_result.r_first_valid_cycle);
      if (read_result.data[0][5:0] != {1'b1, 1'b0, StOk}) error($sformatf("tile %0d status %0h", i, read_result.data[0]));
      if (read_result.r_first_valid_cycle <= init_clear_cycle) begin
        error($sformatf("tile %0d granted before the sweep ended", i));
      end
      if (read_result.r_first_valid_cycle > init_seen_cycle + 2 * (h + 1) + 6 + 3) begin
        error($sformatf("tile %0d granted %0d cycles after INIT_STATUS read 1, as if NACKed", i,
                        read_result.r_first_valid_cycle - init_seen_cycle));
      end
      lock_release(i, 0);
    end
  endtask

  task automatic murphi_pre_reset(string name);
    if (name == "top_murphi_sweep_end") murphi_sweep_end_prepare();
  endtask

  function automatic bit murphi_known(string name);
    case (name)
      "top_murphi_fwd_to_abandoned", "top_murphi_nack_to_abandoned", "top_murphi_backoff_reset",
          "top_murphi_release_before_fwd", "top_murphi_reuse_in_order",
          "top_murphi_pipe_merge_stage1", "top_murphi_pipe_merge_stage2",
          "top_murphi_sweep_end":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic murphi_test(string name);
    if (name != "top_murphi_sweep_end") wait_init();
    case (name)
      "top_murphi_fwd_to_abandoned": murphi_fwd_to_abandoned();
      "top_murphi_nack_to_abandoned": murphi_nack_to_abandoned();
      "top_murphi_backoff_reset": murphi_backoff_reset();
      "top_murphi_release_before_fwd": murphi_release_before_fwd();
      "top_murphi_reuse_in_order": murphi_reuse_in_order();
      "top_murphi_pipe_merge_stage1": murphi_pipe_merge(1'b1);
      "top_murphi_pipe_merge_stage2": murphi_pipe_merge(1'b0);
      "top_murphi_sweep_end": murphi_sweep_end();
      default: ;
    endcase
    wait_cycles(100);
    u_model.check_drained();
  endtask
