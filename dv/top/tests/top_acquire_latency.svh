  // uncontended acquire from every tile to both homes, core kept clocked
  task automatic test_acquire_latency();
    int unsigned worst_margin = 0;
    int unsigned samples = 0;
    int unsigned lock_index = 0;
    bit seen_h[7];
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) set_gate(t, 1'b0, 0, 0, 1, 1);
    $display("tile slice hops latency limit");
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        logic [LockAddrW-1:0] lock = find_lock(s, -1, lock_index++);
        axi_result_t write_result;
        axi_result_t read_result;
        int unsigned h = hops(t, s);
        int unsigned latency;
        int unsigned limit = 4 * h + 12;
        wait_result(post_write(t, reg_addr(0, WinLockAcq), AxiDataW'(lock)), write_result);
        wait_result(post_read(t, reg_addr(0, WinWait)), read_result);
        latency = read_result.r_first_valid_cycle - write_result.w_last_cycle;
        $display("%4d %5d %4d %7d %5d", t, s, h, latency, limit);
        if (h < 7) seen_h[h] = 1'b1;
        if (read_result.data[0][5:0] != {1'b1, 1'b0, StOk}) begin
          error($sformatf("tile %0d acquire of %0h read %0h", t, lock, read_result.data[0]));
        end
        if (latency > limit) begin
          error($sformatf("tile %0d slice %0d acquire latency %0d above %0d", t, s, latency, limit));
        end
        samples++;
        lock_release(t, 0);
        wait_cycles(40);
      end
    end
    for (int unsigned h = 0; h < 7; h++) begin
      if (!seen_h[h]) $display("no tile is %0d hops from a home in this build", h);
    end
    $display("acquire latency samples %0d", samples);
  endtask
