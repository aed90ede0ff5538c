  logic [SyncAddrW-1:0] amo_pool[$];
  int unsigned amo_waiting[NumTiles][$];

  function automatic logic [63:0] random_operand();
    case ($urandom_range(7, 0))
      0: return 64'($urandom_range(3, 0));
      1: return {$urandom, $urandom};
      2: return 64'h0 - 64'($urandom_range(3, 1));
      3: return {32'h0, $urandom};
      4: return {32'hffff_ffff, 32'($urandom_range(7, 0))};
      5: return 64'h8000_0000_0000_0000 | 64'($urandom_range(3, 0));
      6: return {32'h0, 32'h8000_0000 | 32'($urandom_range(3, 0))};
      default: return 64'($urandom_range(15, 0));
    endcase
  endfunction

  // a launch that the tile must refuse with MISUSE
  task automatic amo_misuse(int unsigned t, int unsigned w, logic [SyncAddrW-1:0] addr);
    logic [AxiDataW-1:0] command = amo_command(addr, 4'($urandom_range(10, 0)), 1'b0, 2'd0);
    logic [6:0] offset = WinAmo;
    logic [5:0] status;
    case ($urandom_range(NumSlices < MaxSlices ? 5 : 4, 0))
      0: command[1:0] = 2'($urandom_range(3, 1));
      1: begin
        command[2] = 1'b1;
        command[CmdSizeBit] = 1'b1;
      end
      2: command[CmdAmoOpLsb+:4] = 4'($urandom_range(15, 11));
      3: command[CmdWakeLsb+:2] = 2'd3;
      4: begin
        offset = WinWaitAddr;
        command[0] = 1'b1;
      end
      default: begin
        command[SyncAddrW-1:0] = SyncAddrW'(NumSlices * SliceSyncBytes + 8 * $urandom_range(100, 0));
        if ($urandom_range(1, 0)) offset = WinWaitAddr;
      end
    endcase
    launch(t, w, offset, command);
    finish_window(t, w, status);
    if (status != {2'b00, StMisuse} && !amo_stop) error($sformatf("tile %0d launch %0h ended %0h, expected MISUSE", t, command, status));
  endtask

  // one core thread on windows 0 to windows - 1; its waits stay pending until the round ends
  task automatic amo_random_thread(int unsigned t, int unsigned windows, int unsigned operations,
                                   bit waits);
    logic [63:0] seen[logic [SyncAddrW:0]];
    int unsigned w = 0;
    for (int unsigned n = 0; n < operations && !amo_stop; n++) begin
      logic [SyncAddrW-1:0] addr = amo_pool[$urandom_range(amo_pool.size() - 1, 0)];
      bit size64 = addr[2] ? 1'b0 : 1'($urandom_range(1, 0));
      logic [SyncAddrW:0] key = {size64, addr};
      logic [63:0] guess = seen.exists(key) && $urandom_range(3, 0) != 0 ? seen[key] : random_operand();
      int unsigned choice = $urandom_range(99, 0);
      logic [5:0] status;
      logic [63:0] old;

      // next window without a pending wait
      do begin
        w = (w + 1) % windows;
      end while (w inside {amo_waiting[t]});

      if (choice < 3) begin
        amo_misuse(t, w, addr);
      end else if (waits && choice < 23 && amo_waiting[t].size() + 2 < windows) begin
        if (!size64) guess[63:32] = '0;
        wait_launch(t, w, addr, size64, guess);
        amo_waiting[t].push_back(w);
      end else begin
        logic [3:0] opcode = 4'($urandom_range(10, 0));
        logic [1:0] wake = 2'($urandom_range(2, 0));
        logic [63:0] operand = random_operand();
        amo_run(t, w, addr, opcode, size64, wake, operand, guess, status, old);
        if (status != {2'b00, StOk}) begin
          if (!amo_stop) error($sformatf("tile %0d AMO at %0h ended %0h", t, addr, status));
        end else begin
          seen[key] = u_model.amo_compute(opcode, size64, old, operand, guess);
        end
      end
      wait_cycles($urandom_range(6, 0));
    end
  endtask

  // every word of the pool changes under a 64-bit wake-all, so that every wait ends
  task automatic amo_sweep();
    logic [SyncAddrW-1:0] words[$];
    foreach (amo_pool[i]) begin
      logic [SyncAddrW-1:0] word = amo_pool[i] & ~SyncAddrW'(7);
      if (!(word inside {words})) words.push_back(word);
    end
    for (int unsigned t = 0; t < NumTiles; t++) begin
      fork
        automatic int unsigned tile = t;
        begin
          for (int unsigned i = tile; i < words.size(); i += NumTiles) begin
            logic [63:0] old;
            amo_ok(tile, NumWindows - 1, words[i], AmoXor, 1'b1, WakeAll,
                   {$urandom, $urandom} | 64'h1, old);
          end
        end
      join_none
    end
    wait fork;
  endtask

  task automatic amo_collect();
    if (amo_stop) return;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      foreach (amo_waiting[t][i]) begin
        logic [5:0] status;
        poll_window(t, amo_waiting[t][i], 100, status);
        if (status[3:0] == StPending) begin
          error($sformatf("tile %0d window %0d still waiting after a wake-all of its word", t,
                          amo_waiting[t][i]));
          abort("waiter not woken");
        end
      end
      amo_waiting[t].delete();
    end
  endtask

  task automatic amo_random_rounds(int unsigned rounds, int unsigned operations,
                                   int unsigned windows, bit waits);
    for (int unsigned r = 0; r < rounds && !amo_stop; r++) begin
      for (int unsigned t = 0; t < NumTiles; t++) begin
        fork
          automatic int unsigned tile = t;
          amo_random_thread(tile, windows, operations, waits);
        join_none
      end
      wait fork;
      if (amo_stop) return;
      wait_cycles(300);
      amo_sweep();
      amo_collect();
    end
  endtask

  task automatic fill_pool(bit many);
    amo_pool.delete();
    if (!many) begin
      amo_pool = '{sync_addr(0, 8), sync_addr(0, 8, 1), sync_addr(0, 8), sync_addr(NumSlices - 1, 16),
                   sync_addr(NumSlices - 1, 16, 1)};
    end else begin
      for (int unsigned i = 0; i < 96; i++) begin
        amo_pool.push_back(sync_addr($urandom_range(NumSlices - 1, 0),
                                     $urandom_range(SliceSyncWords - 1, 0),
                                     $urandom_range(3, 0) == 0));
      end
    end
  endtask

  task automatic test_amo_random(bit many);
    int unsigned rounds = NumTiles > 16 ? 2 : many ? 4 : 6;
    wait_init();
    fill_pool(many);
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(3, 0), $urandom_range(40, 0));
      set_gate(t, 1'b1, 0, $urandom_range(3, 0), 1, $urandom_range(3, 1));
    end
    amo_random_rounds(rounds, many ? 12 : 8, 6, 1'b1);

    // final values, checked by the model
    foreach (amo_pool[i]) begin
      logic [63:0] old;
      amo_ok(0, 0, amo_pool[i] & ~SyncAddrW'(7), AmoLoad, 1'b1, WakeNone, '0, old);
    end
    check_amo_counters();
    u_model.check_drained();
  endtask
