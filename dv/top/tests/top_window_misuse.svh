  // Every launch that a COLLECTING window or a window holding a range group refuses, each with
  // a well-formed command that would act if it were taken. A refused launch answers SLVERR and
  // has no effect, so the lock stays free, the sync word keeps its value, no waiter or barrier
  // arrival reaches a home, and the window goes on with its group afterwards.
  task automatic window_misuse_tile(int unsigned t, int unsigned u);
    int unsigned d = 1;
    int unsigned w = 5;
    int unsigned barrier = 9;
    logic [RangeAddrW-1:0] base = RangeAddrW'('h8000 + t * 'h100);
    logic [LockAddrW-1:0] lock = find_lock(0, -1, t, 40'h52_0000);
    logic [SyncAddrW-1:0] word = sync_addr(0, 40 + t);
    logic [63:0] value = 64'h5a5a_0000_0000_0100 + t;
    logic [6:0] held_refused[7] = '{WinLockAcq, WinLockRel, WinAmo, WinWaitAddr, WinBarrier,
                                    WinRangeAdd, WinRangeBegin};
    logic [6:0] collect_refused[6] = '{WinLockAcq, WinLockRel, WinAmo, WinWaitAddr, WinBarrier,
                                       WinRangeEnd};
    logic [63:0] old;
    logic [5:0] status;
    logic [1:0] resp;

    amo_ok(t, 6, word, AmoSwap, 1'b1, WakeNone, value, old);

    // refusals in COLLECTING
    range_add(t, w, d, base, 8);
    expect_status(t, w, RangeIdle, "collecting");
    foreach (collect_refused[i]) begin
      axi_write(t, reg_addr(w, WinArg0), value, resp);
      launch(t, w, collect_refused[i], misuse_command(collect_refused[i], lock, word, barrier),
             AxiRespSlvErr);
      expect_status(t, w, RangeIdle, "collecting after a refused launch");
    end
    range_add(t, w, d, base + 'h10, 8);
    launch(t, w, WinRangeBegin, '0);
    expect_settle(t, w, RangeHeld, "group collected around refused launches");

    // refusals while the group is held
    foreach (held_refused[i]) begin
      axi_write(t, reg_addr(w, WinArg0), value, resp);
      launch(t, w, held_refused[i], misuse_command(held_refused[i], lock, word, barrier),
             AxiRespSlvErr);
      expect_status(t, w, RangeHeld, "held after a refused launch");
    end

    // another tile's overlapping group must still wait behind the held one
    range_group(u, 0, d, '{span(base + 'h14, 1)});
    wait_cycles(Step);
    expect_status(u, 0, RangePending, "overlapping group behind the held one");
    range_release(t, w);
    expect_status(t, w, RangeDone, "released");
    expect_settle(u, 0, RangeHeld, "overlapping group after the END");
    range_release(u, 0);

    // nothing of the refused launches took effect
    acquire(t, 7, lock, status);
    lock_release(t, 7);
    amo_ok(t, 6, word, AmoLoad, 1'b1, WakeNone, '0, old);
    if (old !== value) begin
      error($sformatf("tile %0d sync word %0h holds %0h after refused AMOs, expected %0h", t,
                      word, old, value));
    end

    // the window takes every launch again
    acquire(t, w, lock, status);
    lock_release(t, w);
    expect_status(t, w, RangeDone, "lock released from the reused window");
    amo_ok(t, w, word, AmoAdd, 1'b1, WakeNone, 64'd1, old);
    if (old !== value) error($sformatf("tile %0d AMO after the refusals read %0h", t, old));
    barrier_arrive(t, w, barrier, 1);
    expect_settle(t, w, RangeDone, "barrier of one member from the reused window");
    range_group(t, w, d, '{span(base, 4)});
    expect_settle(t, w, RangeHeld, "group from the reused window");
    range_release(t, w);
  endtask

  function automatic logic [AxiDataW-1:0] misuse_command(logic [6:0] offset,
                                                         logic [LockAddrW-1:0] lock,
                                                         logic [SyncAddrW-1:0] word,
                                                         int unsigned barrier);
    case (offset)
      WinLockAcq: return AxiDataW'(lock);
      WinLockRel: return AxiDataW'(1);
      WinAmo: return amo_command(word, AmoAdd, 1'b1, WakeAll);
      WinWaitAddr: return wait_command(word, 1'b1);
      WinBarrier: return barrier_cmd(barrier, 1);
      WinRangeAdd: return range_cmd(1, 'h100);
      default: return '0;
    endcase
  endfunction

  task automatic test_window_misuse();
    wait_init();
    u_model.set_range_exact(1, 1'b1);
    u_model.set_barrier_exact(9, 1'b1);
    window_misuse_tile(0, NumTiles - 1);
    window_misuse_tile(NumTiles - 1, 0);
    window_misuse_tile(Cfg.mesh_x + 1, 2);
    wait_cycles(Step);
    check_range_counters();
    check_amo_counters();
    u_model.check_drained();
  endtask
