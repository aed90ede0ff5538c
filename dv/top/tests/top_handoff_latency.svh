  // holder releases to a gated waiter; the home counters must not move
  task automatic test_handoff_latency();
    int unsigned pairs[$] = '{0, 1, 1, 0, 0, 2, 3, 1, 0, 3, 12, 15, 0, 7, 15, 8, 0, 11, 14, 3, 0,
                              15, 15, 0, 5, 10, 10, 5};
    int unsigned lock_index = 0;
    wait_init();
    $display("holder waiter hops latency limit");
    for (int unsigned p = 0; p + 1 < pairs.size(); p += 2) begin
      int unsigned holder = pairs[p] % NumTiles;
      int unsigned waiter = pairs[p+1] % NumTiles;
      int unsigned h = tile_hops(holder, waiter);
      int unsigned limit = 2 * h + 10;
      logic [LockAddrW-1:0] lock = find_lock(lock_index % NumSlices, -1, lock_index);
      int unsigned slice = slice_of(lock);
      logic [31:0] acq_before, acq_after, contended_before, contended_after;
      logic [5:0] status;
      axi_result_t release_result;
      axi_result_t wait_result_data;
      int unsigned wait_number;
      longint unsigned wake_cycle;
      lock_index++;
      set_gate(waiter, 1'b1, 0, 1, 1, 1);
      acquire(holder, 0, lock, status);
      launch(waiter, 1, WinLockAcq, AxiDataW'(lock));
      wait_number = post_read(waiter, reg_addr(1, WinWait));

      // the waiter is gated and the FWD has long reached the holder
      wait_frozen(waiter);
      wait_cycles(60);
      read_counter(slice, CntAcq, acq_before);
      read_counter(slice, CntAcqContended, contended_before);
      wait_result(post_write(holder, reg_addr(0, WinLockRel), 0), release_result);
      wake_cycle = 0;
      while (wake_cycle == 0) begin
        @(posedge clk);
        if (wake[waiter]) wake_cycle = cycle;
      end
      wait_result(wait_number, wait_result_data);
      read_counter(slice, CntAcq, acq_after);
      read_counter(slice, CntAcqContended, contended_after);
      $display("%6d %6d %4d %7d %5d", holder, waiter, h, wake_cycle - release_result.w_last_cycle,
               limit);
      if (wake_cycle - release_result.w_last_cycle > limit) begin
        error($sformatf("handoff %0d to %0d took %0d cycles, limit %0d", holder, waiter,
                        wake_cycle - release_result.w_last_cycle, limit));
      end
      if (wait_result_data.data[0][5:0] != {1'b1, 1'b0, StOk}) begin
        error($sformatf("waiter %0d WAIT returned %0h", waiter, wait_result_data.data[0]));
      end
      if (acq_after != acq_before || contended_after != contended_before) begin
        error($sformatf("slice %0d ACQ counters moved during the handoff (%0d/%0d to %0d/%0d)",
                        slice, acq_before, contended_before, acq_after, contended_after));
      end
      lock_release(waiter, 1);
      wait_cycles(40);
    end
  endtask
