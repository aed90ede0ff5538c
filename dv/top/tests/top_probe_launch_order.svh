  // AMO and WAIT_ADDR of one tile on one word, launched back to back on two windows
  task automatic probe_order_pair(int unsigned t, int unsigned gap, int unsigned kind,
                                  logic [SyncAddrW-1:0] addr);
    int unsigned first_window = 9;
    int unsigned second_window = 2;
    int unsigned wait_w = kind == 0 ? second_window : first_window;
    int unsigned amo_w = kind == 0 ? first_window : second_window;
    logic [3:0] wait_code = kind == 0 ? StMismatch : StOk;
    logic [AxiDataW-1:0] amo = kind == 0 ? amo_command(addr, AmoSwap, 1'b1, WakeNone) :
        amo_command(addr, AmoAdd, 1'b1, kind == 1 ? WakeOne : WakeAll);
    logic [AxiDataW-1:0] commands[2];
    logic [6:0] offsets[2];
    int unsigned numbers[2];
    logic [5:0] status;
    logic [63:0] old;
    logic [1:0] resp;

    axi_write(t, reg_addr(amo_w, WinArg0), kind == 0 ? 64'h5a5a : 64'h1, resp);
    axi_write(t, reg_addr(wait_w, WinArg0), 64'h0, resp);
    if (kind == 0) begin
      commands = '{amo, wait_command(addr, 1'b1)};
      offsets = '{WinAmo, WinWaitAddr};
    end else begin
      commands = '{wait_command(addr, 1'b1), amo};
      offsets = '{WinWaitAddr, WinAmo};
    end

    numbers[0] = post_write(t, reg_addr(first_window, offsets[0]), commands[0]);
    wait_cycles(gap);
    numbers[1] = post_write(t, reg_addr(second_window, offsets[1]), commands[1]);
    foreach (numbers[i]) begin
      axi_result_t result;
      wait_result(numbers[i], result);
      if (result.resp != AxiRespOkay) error($sformatf("tile %0d launch %0d answered %0d", t, i, result.resp));
    end

    poll_window(t, wait_w, 60, status);
    if (status != {2'b00, wait_code}) begin
      error($sformatf("tile %0d gap %0d kind %0d: WAIT_ADDR ended %0h, expected code %0d", t, gap,
                      kind, status, wait_code));
    end

    // a waiter left behind is woken so that the run can go on
    if (status[3:0] == StPending) begin
      amo_ok(0, 0, addr, AmoXor, 1'b1, WakeAll, 64'h100, old);
      finish_window(t, wait_w, status);
    end

    finish_window(t, amo_w, status);
    if (status != {2'b00, StOk}) error($sformatf("tile %0d gap %0d kind %0d: AMO ended %0h", t, gap, kind, status));
    axi_read(t, reg_addr(amo_w, WinResult), old, resp);
    if (old != 0) error($sformatf("tile %0d gap %0d kind %0d: AMO old value %0h, expected 0", t, gap, kind, old));
  endtask

  // two WAITs of one tile on one word, back to back, are woken one at a time in launch order
  task automatic probe_wait_pair(int unsigned t, int unsigned gap, logic [SyncAddrW-1:0] addr);
    int unsigned numbers[2];
    logic [5:0] status;
    logic [63:0] old;
    logic [1:0] resp;

    axi_write(t, reg_addr(9, WinArg0), 64'h0, resp);
    axi_write(t, reg_addr(2, WinArg0), 64'h0, resp);
    numbers[0] = post_write(t, reg_addr(9, WinWaitAddr), wait_command(addr, 1'b1));
    wait_cycles(gap);
    numbers[1] = post_write(t, reg_addr(2, WinWaitAddr), wait_command(addr, 1'b0));
    foreach (numbers[i]) begin
      axi_result_t result;
      wait_result(numbers[i], result);
    end
    wait_cycles(40);

    amo_ok(0, 0, addr, AmoAdd, 1'b1, WakeOne, 64'h1, old);
    poll_window(t, 9, 60, status);
    if (status != {2'b00, StOk}) begin
      error($sformatf("tile %0d gap %0d: older WAIT ended %0h after the first wake-one", t, gap, status));
    end
    read_status(t, 2, status);
    if (status != {2'b00, StPending}) begin
      error($sformatf("tile %0d gap %0d: younger WAIT ended %0h after the first wake-one", t, gap, status));
    end
    amo_ok(0, 0, addr, AmoAdd, 1'b1, WakeOne, 64'h1, old);
    poll_window(t, 2, 60, status);
    if (status != {2'b00, StOk}) begin
      error($sformatf("tile %0d gap %0d: younger WAIT ended %0h after the second wake-one", t, gap, status));
    end

    // waiters left behind are woken so that the run can go on
    if (u_model.window_pending(t, 9) || u_model.window_pending(t, 2)) begin
      amo_ok(0, 0, addr, AmoXor, 1'b1, WakeAll, 64'h100, old);
      finish_window(t, 9, status);
      finish_window(t, 2, status);
    end
  endtask

  // Kind 0 puts a WAIT behind a SWAP that changed its word, which must then end MISMATCH.
  // Kinds 1 and 2 put a wake-one or wake-all AMO behind a WAIT that matched, which it must wake.
  task automatic test_probe_launch_order();
    int unsigned tiles[2] = '{5, 15};
    int unsigned word = 400;
    wait_init();
    foreach (tiles[k]) begin
      for (int unsigned gap = 0; gap <= 3; gap++) begin
        for (int unsigned kind = 0; kind < 3; kind++) begin
          probe_order_pair(tiles[k], gap, kind, sync_addr(0, word++));
        end
        probe_wait_pair(tiles[k], gap, sync_addr(0, word++));
      end
    end
    $display("%0d launch pairs, each on a fresh word", word - 400);
    u_model.check_drained();
  endtask
