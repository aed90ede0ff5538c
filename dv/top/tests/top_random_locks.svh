  bit stop_traffic = 1'b0;

  function automatic logic [AxiDataW-1:0] random_command(logic [6:0] offset);
    logic [AxiDataW-1:0] data = {$urandom, $urandom};
    case (offset)
      WinAmo, WinWaitAddr: begin
        data[16:0] = $urandom_range(3, 0) == 0 ? 17'($urandom) : 17'($urandom_range(4095, 0) * 8);
        data[39:32] = 8'($urandom_range(12, 0));
        data[45:44] = 2'($urandom_range(3, 0));
      end
      WinBarrier: begin
        data[8:0] = 9'($urandom_range(160, 0));
        data[22:16] = 7'($urandom_range(3, 0) == 0 ? NumTiles + $urandom_range(2, 1) :
                         $urandom_range(1, 0));
      end
      WinRangeAdd: data[52:48] = 5'($urandom_range(DomainsPerSlice * NumSlices + 1, 0));
      default: ;
    endcase
    return data;
  endfunction

  // one core thread: locks on its own windows, plus other launches that end in codes. Only one
  // thread of a tile takes locks, because a core gated on one thread's WAIT read cannot run the
  // release of a lock that its other thread holds, which would be a deadlock of the software.
  // The other launches are those that end without help from another tile (AMOs, barriers of
  // one member or with a bad member count, releases of nothing), because waits, range groups
  // and barriers of many members would wait for partners that this traffic never sends. The
  // mixed traffic tests drive those.
  task automatic random_thread(int unsigned t, int unsigned first_window, int unsigned windows,
                               int unsigned operations, logic [LockAddrW-1:0] pool[$],
                               bit lock_only = 1'b0, bit no_locks = 1'b0);
    logic [5:0] status;
    for (int unsigned n = 0; n < operations && !stop_traffic; n++) begin
      int unsigned w = first_window + $urandom_range(windows - 1, 0);
      int unsigned kind = lock_only ? 0 : no_locks ? $urandom_range(9, 6) : $urandom_range(9, 0);
      if (kind < 6) begin
        logic [LockAddrW-1:0] lock = pool[$urandom_range(pool.size() - 1, 0)];
        if ($urandom_range(30, 0) == 0) lock[1:0] = 2'b01;
        launch(t, w, WinLockAcq, AxiDataW'(lock));
        do begin
          if ($urandom_range(1, 0)) wait_window(t, w, status);
          else read_status(t, w, status);
          if (stop_traffic) return;
        end while (status[3:0] == StPending);
        if (status[5]) begin
          if ($urandom_range(3, 0) == 0) begin
            // a second acquire of a held lock is refused
            int unsigned other = first_window + (w - first_window + 1) % windows;
            launch(t, other, WinLockAcq, AxiDataW'(lock), -1);
            read_status(t, other, status);
          end
          wait_cycles($urandom_range(40, 0));

          // after a subsystem reset the window is IDLE, so the expected SLVERR no longer holds
          if (stop_traffic) return;
          if ($urandom_range(5, 0) == 0) launch(t, w, WinAmo, '0, AxiRespSlvErr);
          lock_release(t, w, $urandom_range(1, 0));
        end
      end else begin
        logic [6:0] offsets[4] = '{WinAmo, WinRangeEnd, WinBarrier, WinLockRel};
        logic [6:0] offset = offsets[$urandom_range(3, 0)];
        logic [1:0] resp;
        if ($urandom_range(1, 0)) begin
          axi_write(t, reg_addr(w, WinArg0), {$urandom_range(1, 0) ? 32'h1 : $urandom, $urandom},
                    resp);
        end
        if (offset == WinRangeBegin) launch(t, w, WinRangeAdd, random_command(WinRangeAdd), -1);
        launch(t, w, offset, random_command(offset), -1);
        do begin
          wait_window(t, w, status);
          if (stop_traffic) return;
        end while (status[3:0] == StPending);
        if (status[3:0] == StIdle) begin
          launch(t, w, WinRangeBegin, '0, -1);
          do begin
            wait_window(t, w, status);
            if (stop_traffic) return;
          end while (status[3:0] == StPending);
        end
      end
    end
  endtask

  task automatic random_traffic(int unsigned operations, int unsigned lock_count);
    logic [LockAddrW-1:0] pool[$];
    for (int unsigned i = 0; i < lock_count; i++) pool.push_back(find_lock(i % NumSlices, -1, 400 + i));
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(3, 0), $urandom_range(60, 0));
      set_gate(t, 1'b1, 0, $urandom_range(3, 0), 1, $urandom_range(3, 1));
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        random_thread(tile, 0, 4, operations, pool);
        random_thread(tile, 4, 4, operations, pool, 1'b0, 1'b1);
      join_none
    end
    wait fork;
  endtask

  task automatic test_random_locks();
    wait_init();
    random_traffic(60, 6);
    wait_cycles(200);
    u_model.check_drained();
    $display("grants observed %0d", u_model.grant_log.size());
  endtask
