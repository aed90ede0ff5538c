  // launch of AMO or WAIT_ADDR
  function automatic void amo_launch(int unsigned t, int unsigned w, logic [6:0] offset,
                                     logic [DataW-1:0] data);
    logic [3:0] opcode = data[CmdAmoOpLsb+:4];
    logic [1:0] wake = data[CmdWakeLsb+:2];
    logic [SyncAddrW-1:0] sync_addr = data[SyncAddrW-1:0];
    logic size64 = data[CmdSizeBit];
    win[t][w].state = WinDone;
    win[t][w].code = StMisuse;
    if (!((size64 && sync_addr[2:0] != 0) || (!size64 && sync_addr[1:0] != 0) ||
          sync_addr >= SyncLimit ||
          (offset == WinAmo && (opcode > AmoCas || wake == 2'd3)))) begin
      win[t][w].state = WinPending;
      win[t][w].op = OpFinal;
      win[t][w].final_code = StUnsupported;
    end
  endfunction
