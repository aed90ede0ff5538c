  // leases and the lease interrupt

  // a lease may expire once this many cycles have passed since the later of the window's
  // launch and the last LEASE_LIMIT write, because the grant comes after the launch
  longint unsigned lease_written_cycle = 0;
  bit lease_irq_seen[NumTiles];
  int unsigned lease_holds_checked = 0;

  function automatic logic [IrqW-1:0] lease_irq(int unsigned t);
    return lease_irq_seen[t] ? 3'b001 : 3'b000;
  endfunction

  function automatic bit lease_window_open(int unsigned t, int unsigned w);
    window_t now = win[t][w];
    if (now.state == WinHold) return 1'b1;
    if (now.state == WinLoose) return 1'b1;
    return now.state == WinPending && (now.op == OpAcq || now.op == OpRange);
  endfunction

  logic [31:0] lease_last = '0;

  // only a write that changes the value restarts the running leases
  function automatic void lease_write();
    if (csr_lease != lease_last) lease_written_cycle = cycle;
    lease_last = csr_lease;
  endfunction

  function automatic void counters_tick();
    longint unsigned limit = longint'(csr_lease);
    if (csr_lease == 0) return;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (lease_irq_seen[t]) continue;
      for (int unsigned w = 0; w < NumWindows; w++) begin
        longint unsigned start;
        if (!lease_window_open(t, w)) continue;
        start = win[t][w].launch_cycle > lease_written_cycle ? win[t][w].launch_cycle :
            lease_written_cycle;
        if (cycle >= start + limit) begin
          lease_irq_seen[t] = 1'b1;
          errlog_possible = 1;
          lease_holds_checked++;
          break;
        end
      end
    end
  endfunction

  function automatic void counters_tile_reset(int unsigned t);
    // a record logged before the reset stays in the log; only the tile's own bits clear
    lease_irq_seen[t] = 1'b0;
  endfunction

  function automatic void counters_reset_all();
    lease_written_cycle = 0;
    lease_last = '0;
    for (int unsigned t = 0; t < NumTiles; t++) lease_irq_seen[t] = 1'b0;
  endfunction
