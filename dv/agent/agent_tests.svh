// directed and random tests

localparam logic [LockAddrW-1:0] LockA = 40'h00_1234_5678;
localparam logic [LockAddrW-1:0] LockB = 40'h7f_0000_0040;
localparam logic [LockAddrW-1:0] LockC = 40'h00_0000_1000;
localparam logic [DataW-1:0] AcqShared = DataW'(1) << CmdSharedBit;

task automatic manual_network();
  auto_net = 0;
  auto_window = 0;
  auto_purge = 0;
endtask

task automatic set_operands();
  for (int w = 0; w < NumWindows; w++) begin
    wr(w, WinArg0, {$urandom, $urandom});
    wr(w, WinArg1, {$urandom, $urandom});
  end
endtask

// blocking WAIT read in the background
task automatic wait_read_background(int window);
  fork
    begin
      logic [DataW-1:0] data;
      bit err;
      bit aborted;
      bus_read(win_addr(window, WinWait), data, err, aborted);
    end
  join_none
  while (!(mread.valid && mread.held && mread.window == window)) begin
    @(posedge clk);
  end
endtask

// uncontended acquire and release, with the cycle budgets
task automatic test_smoke();
  int index;
  manual_network();
  acquire(0, LockA, index);
  check_status(0, StPending);
  wait_read_background(0);
  send_grant(index, 1'b0, 1'b0, 3);
  settle(200);
  check_status(0, StOk, 0, 1);
  wr(0, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, index, 4);
  settle(200);
  check_status(0, StOk);

  // the register is reused for another lock
  acquire(1, LockB, index);
  wait_read_background(1);
  send_grant(index, 1'b1, 1'b0, 1);
  settle(200);
  check_status(1, StOk, 1, 1);
  wr(1, WinLockRel, 1);
  step(2);
  send_lock_rsp(MsgRelDone, index, 1);
  settle(200);
endtask

// LOCK_REL presented in this cycle, so that a delivery can be placed around it
task automatic lock_rel_now(int window, logic [DataW-1:0] data);
`ifdef AGENT_TILE
  wr(window, WinLockRel, data);
`else
  // the beat is presented now and accepted at the end of this cycle
  reg_wr_valid = 1'b1;
  reg_wr.word = win_addr(window, WinLockRel) >> 3;
  reg_wr.window = window_select(win_addr(window, WinLockRel));
  reg_wr.data = data;
  reg_wr.strb = '1;
  @(posedge clk);
  if (!reg_wr_ready) begin
    fail("LOCK_REL not accepted in the planned cycle");
  end
  @(negedge clk);
  reg_wr_valid = 1'b0;
`endif
endtask

// forwards, grants and releases crossing in every order
task automatic test_fwd_orders();
  int index;
  manual_network();

  // FWD before GRANT, handoff grant with STAT
  acquire(0, LockA, index);
  send_fwd(index, 9, 3, 1);
  send_grant(index, 1'b0, 1'b1, 6);
  settle(200);
  wr(0, WinLockRel, 0);
  settle(200);

  // FWD while HELD
  acquire(0, LockA, index);
  send_grant(index, 1'b1, 1'b0, 2);
  step(5);
  send_fwd(index, 2, 7, 3);
  settle(200);
  wr(0, WinLockRel, 1);
  settle(200);

  // FWD after REL left, the home drops the REL
  acquire(0, LockA, index);
  send_grant(index, 1'b0, 1'b0, 2);
  settle(200);
  wr(0, WinLockRel, 0);
  step(6);
  send_fwd(index, 11, 1, 2);
  settle(200);

  // REL then REL_DONE
  acquire(0, LockA, index);
  send_grant(index, 1'b0, 1'b0, 2);
  settle(200);
  wr(0, WinLockRel, 0);
  step(4);
  send_lock_rsp(MsgRelDone, index, 1);
  settle(200);

  // FWD arriving in every cycle around the LOCK_REL write
  for (int offset = -3; offset <= 3; offset++) begin
    longint target;
    acquire(2, LockB, index);
    send_grant(index, 1'b0, 1'b0, 2);
    settle(200);
    @(negedge clk);
    target = cyc + 10;
    send_fwd(index, 6, 2, 10 + offset);
    wait_cycle(target);
    lock_rel_now(2, 0);
    settle(200);
  end

  // FWD and GRANT in the same cycle
  acquire(3, LockC, index);
  send_fwd(index, 4, 4, 3);
  send_grant(index, 1'b0, 1'b1, 3);
  settle(200);
  wr(3, WinLockRel, 0);
  settle(200);
endtask

// NACK, backoff and resend
task automatic test_nack();
  int index;
  manual_network();
  csr.nack_backoff = 16'd12;
  acquire(0, LockA, index);
  send_lock_rsp(MsgNack, index, 2);
  settle(200);
  send_lock_rsp(MsgNack, index, 1);
  settle(200);
  csr.nack_backoff = 16'd0;
  send_lock_rsp(MsgNack, index, 1);
  settle(200);
  check_status(0, StPending);
  send_grant(index, 1'b0, 1'b0, 2);
  settle(200);
  check_status(0, StOk, 0, 1);
  wr(0, WinLockRel, 0);
  step(2);
  send_lock_rsp(MsgRelDone, index, 1);
  settle(200);
endtask

// every refusal and every launch rule
task automatic test_refusals();
  int index[8];
  int spare;
  manual_network();
  set_operands();

  // misaligned lock address
  wr_expect(0, WinLockAcq, DataW'(LockA | 40'h4), 0);
  check_status(0, StMisuse);

  // DUP_LOCK while WAITING, BACKOFF and HELD
  csr.nack_backoff = 16'd200;
  acquire(0, LockA, index[0]);
  wr_expect(0, WinRangeAdd, 0, 1);
  wr_expect(0, WinLockRel, 0, 1);
  wr_expect(1, WinLockAcq, DataW'(LockA), 0);
  check_status(1, StDupLock);
  send_lock_rsp(MsgNack, index[0], 1);
  step(5);
  wr_expect(1, WinLockAcq, DataW'(LockA), 0);
  check_status(1, StDupLock);
  settle(400);
  send_grant(index[0], 1'b0, 1'b0, 1);
  settle(200);
  wr_expect(1, WinLockAcq, DataW'(LockA), 0);
  check_status(1, StDupLock);
  csr.nack_backoff = NackBackoffReset;

  // launches refused by the window state
  wr_expect(0, WinLockAcq, DataW'(LockB), 1);
  wr_expect(0, WinAmo, 0, 1);
  wr_expect(0, WinRangeEnd, 0, 1);
  wr_expect(0, WinLockAcq, DataW'(LockB), 0, 8'h00);
  check_status(0, StOk, 0, 1);

  // RELEASING does not count: the same lock again while the REL is out
  wr(0, WinLockRel, 0);
  step(4);
  acquire(1, LockA, spare);
  if (spare == index[0]) begin
    fail("a RELEASING register was reused");
  end
  send_lock_rsp(MsgRelDone, index[0], 2);
  send_grant(spare, 1'b0, 1'b0, 3);
  settle(200);

  // NOT_HELD
  wr_expect(2, WinLockRel, 0, 0);
  check_status(2, StNotHeld);
  wr_expect(2, WinRangeEnd, 0, 0);
  check_status(2, StNotHeld);

  // NO_NEXT with every register held
  for (int w = 2; w < 9; w++) begin
    acquire(w, LockC + 40'(w * 8), index[w-1]);
    send_grant(index[w-1], 1'b0, 1'b0, 1);
  end
  settle(400);
  wr_expect(9, WinLockAcq, DataW'(LockB), 0);
  check_status(9, StNoNext);
  // DUP_LOCK is checked before NO_NEXT
  wr_expect(9, WinLockAcq, DataW'(LockC + 40'(3 * 8)), 0);
  check_status(9, StDupLock);
  for (int w = 1; w < 9; w++) begin
    wr(w, WinLockRel, 0);
  end
  step(10);
  for (int w = 1; w < 9; w++) begin
    send_lock_rsp(MsgRelDone, mwin[w].next, 1);
  end
  settle(400);

  // MISUSE of the other operations
  wr_expect(3, WinAmo, 64'h0000_0000_0000_0002, 0);
  check_status(3, StMisuse);
  wr_expect(3, WinAmo, (64'd11 << CmdAmoOpLsb), 0);
  check_status(3, StMisuse);
  wr_expect(3, WinAmo, (64'd3 << CmdWakeLsb), 0);
  check_status(3, StMisuse);
  wr_expect(3, WinAmo, (64'd1 << CmdSizeBit) | 64'h4, 0);
  check_status(3, StMisuse);
  if (NumSlices < 8) begin
    wr_expect(3, WinAmo, 64'(NumSlices * SliceSyncBytes), 0);
    check_status(3, StMisuse);
  end
  wr_expect(3, WinWaitAddr, 64'h1, 0);
  check_status(3, StMisuse);
  wr_expect(3, WinBarrier, 64'd0 << CmdMembersLsb, 0);
  check_status(3, StMisuse);
  wr_expect(3, WinBarrier, 64'(NumTiles + 1) << CmdMembersLsb, 0);
  check_status(3, StMisuse);
  if (NumSlices < 8) begin
    wr_expect(3, WinBarrier, (64'd1 << CmdMembersLsb) | 64'(NumSlices * BarriersPerSlice), 0);
    check_status(3, StMisuse);
  end
  wr(3, WinArg0, 0);
  wr_expect(3, WinRangeAdd, 64'h100, 0);
  check_status(3, StMisuse);
  wr(3, WinArg0, 64'h1_0000_0001);
  wr_expect(3, WinRangeAdd, 64'h100, 0);
  check_status(3, StMisuse);
  wr(3, WinArg0, 64'h1_0000_0000);
  wr_expect(3, WinRangeAdd, 64'hff_ffff_0000, 0);
  check_status(3, StMisuse);
  wr(3, WinArg0, 64'h10);
  if (NumSlices < 8) begin
    wr_expect(3, WinRangeAdd, 64'(NumSlices * DomainsPerSlice) << CmdDomainLsb, 0);
    check_status(3, StMisuse);
  end
  wr_expect(3, WinRangeBegin, 0, 0);
  check_status(3, StMisuse);

  // register map errors
  begin
    logic [DataW-1:0] data;
    bit err;
    bit aborted;
    for (int offset = 'h68; offset <= 'h78; offset += 8) begin
      wr_expect(4, 7'(offset), 0, 1);
      bus_read(win_addr(4, 7'(offset)), data, err, aborted);
      if (!err || data != 0) begin
        fail("reserved window offset read without SLVERR");
      end
    end
    for (int offset = int'(WinLockAcq); offset <= int'(WinBarrier); offset += 8) begin
      bus_read(win_addr(4, 7'(offset)), data, err, aborted);
      if (!err) begin
        fail("read of a launch register without SLVERR");
      end
    end
    wr_expect(4, WinStatus, 0, 1);
    wr_expect(4, WinResult, 0, 1);
    wr_expect(4, WinWait, 0, 1);
    bus_write(PageTileInfo, 0, err);
    if (!err) begin
      fail("TILE_INFO write without SLVERR");
    end
    bus_write(12'h818, 0, err);
    bus_read(12'hff8, data, err, aborted);
    if (!err) begin
      fail("reserved page read without SLVERR");
    end
    bus_read(PageTileInfo, data, err, aborted);
    if (data[5:0] != tile_id || data[15:8] != 8'(NumTiles) || data[19:16] != 4'd15 ||
        data[23:20] != 4'd7) begin
      fail($sformatf("TILE_INFO %0h", data));
    end
  end
  settle(400);
endtask

// STAT after a handoff, kept off the launch path
task automatic test_stat();
  int index;
  int other;
  manual_network();
  acquire(0, LockA, index);
  step(17);
  send_grant(index, 1'b0, 1'b1, 3);
  // an ACQ launched while the STAT is pending still meets its budget
  step(3);
  acquire(1, LockB, other);
  settle(200);

  // STATs held back by a blocked request output, every free register waiting for its STAT
  req_block = 1;
  send_grant(other, 1'b0, 1'b1, 2);
  step(10);
  wr(0, WinLockRel, 0);
  wr(1, WinLockRel, 0);
  step(5);
  req_block = 0;
  step(20);
  send_lock_rsp(MsgRelDone, index, 1);
  send_lock_rsp(MsgRelDone, other, 1);
  settle(200);

  // STATs held back by a blocked request output while their registers are freed
  for (int w = 0; w < 8; w++) begin
    int reg_index;
    acquire(w, LockC + 40'(w * 64), reg_index);
    send_fwd(reg_index, 3, w, 1);
  end
  settle(400);
  req_block = 1;
  for (int w = 0; w < 8; w++) begin
    send_grant(mwin[w].next, 1'b0, 1'b1, 1);
  end
  step(20);
  for (int w = 0; w < 8; w++) begin
    wr(w, WinLockRel, 0);
  end
  step(5);
  fork
    begin
      int reg_index;
      acquire(8, LockB, reg_index);
      send_grant(reg_index, 1'b0, 1'b0, 1);
    end
  join_none
  step(30);
  if (mwin[8].st != WIdle) begin
    fail("acquire accepted while every free register still owes its STAT");
  end
  hit("acquire_stalled_by_stat");
  req_block = 0;
  settle(400);
  check_status(8, StOk, 0, 1);
  wr(8, WinLockRel, 0);
  step(4);
  send_lock_rsp(MsgRelDone, mwin[8].next, 1);
  settle(200);
endtask

// a handoff GRANT leaves while the request output is blocked
task automatic test_backpressure();
  int index;
  manual_network();
  set_operands();
  acquire(0, LockA, index);
  send_grant(index, 1'b0, 1'b0, 1);
  acquire(1, LockB, index);
  send_grant(index, 1'b0, 1'b0, 1);
  settle(200);
  send_fwd(mwin[0].next, 8, 1, 1);
  step(4);
  req_block = 1;
  for (int w = 4; w < 8; w++) begin
    wr(w, WinAmo, 64'(w * 8) | (64'd1 << CmdSizeBit));
  end
  budget_checks = 1;
  wr(0, WinLockRel, 0);
  step(10);
  if (mreg[mwin[0].next].passing) begin
    fail("handoff GRANT held back by the blocked request output");
  end
  req_block = 0;
  settle(400);
  wr(1, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, mwin[1].next, 2);
  for (int w = 4; w < 8; w++) begin
    send_rsp(rsp_msg(MsgErrRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(w)}),
                     StUnsupported, 1'b0, 1'b0, '0), 2);
  end
  settle(400);
endtask

// tile reset with NEXT registers in every state
task automatic test_reset_states(bit policy);
  int held_plain;
  int held_succ;
  int waiting;
  int waiting_fwd;
  int backoff;
  int releasing;
  int nacked;
  manual_network();
  csr.poison_policy = policy;
  csr.nack_backoff = 16'd300;

  acquire(0, LockA, held_plain);
  send_grant(held_plain, 1'b0, 1'b0, 1);
  acquire(1, LockA + 40'h8, held_succ);
  send_grant(held_succ, 1'b1, 1'b0, 1);
  send_fwd(held_succ, 12, 5, 2);
  acquire(2, LockA + 40'h10, waiting);
  acquire(3, LockA + 40'h18, waiting_fwd);
  send_fwd(waiting_fwd, 7, 6, 2);
  acquire(4, LockA + 40'h20, backoff);
  acquire(5, LockA + 40'h28, releasing);
  send_grant(releasing, 1'b0, 1'b0, 1);
  acquire(6, LockA + 40'h30, nacked);
  settle(300);
  wr(5, WinLockRel, 0);
  settle(300);
  send_lock_rsp(MsgNack, backoff, 1);
  step(5);

  tile_reset(3);
  step(40);
  // answers that cross the reset
  send_grant(waiting, 1'b0, 1'b1, 1);
  send_grant(waiting_fwd, 1'b1, 1'b0, 4);
  send_lock_rsp(MsgNack, nacked, 2);
  send_lock_rsp(MsgRelDone, releasing, 3);
  step(30);
  foreach (pool[i]) begin
    if (pool[i].kind == XPurge) begin
      fail("PURGE still owed 70 cycles after the tile reset");
    end
  end
  // every PURGE_DONE but the last
  for (int s = 0; s < NumSlices - 1; s++) begin
    send_rsp(rsp_msg(MsgPurgeDone, slice_tile(s), tile_node(tile_id), 0, StOk, 1'b0, 1'b0, '0), 1);
  end
  step(20);
  if (`CORE.enable_o) begin
    fail("port enabled with a PURGE_DONE outstanding");
  end
  // a write waiting for the port is taken in the first cycle it opens
  fork
    wr_expect(7, WinLockAcq, DataW'(LockA), 0);
  join_none
  step(3);
  send_rsp(rsp_msg(MsgPurgeDone, slice_tile(NumSlices - 1), tile_node(tile_id), 0, StOk, 1'b0,
                   1'b0, '0), 1);
  step(10);
  // the REL sent for the waiting register drains at the home
  foreach (mreg[i]) begin
    if (mreg[i].st == MReleasing && mreg[i].rel_seen && !mreg[i].passing) begin
      send_lock_rsp(MsgRelDone, i, 1);
    end
  end
  settle(400);
  foreach (mreg[i]) begin
    if (mreg[i].st == MReleasing && mreg[i].rel_seen && !mreg[i].passing) begin
      send_lock_rsp(MsgRelDone, i, 1);
    end
  end
  settle(400);
  if (mwin[7].st != WPending) begin
    fail("acquire after the reset did not launch");
  end
  send_grant(mwin[7].next, 1'b0, 1'b0, 1);
  settle(200);

  // eight acquires need every register free again
  for (int w = 8; w < 15; w++) begin
    int index;
    acquire(w, LockC + 40'(w * 8), index);
    if (index < 0) begin
      fail("register lost across the tile reset");
    end
    send_grant(index, 1'b0, 1'b0, 1);
  end
  settle(400);
  csr.nack_backoff = NackBackoffReset;
  csr.poison_policy = 0;
endtask

// an abandoned register whose FWD arrives after its GRANT, and a reset during recovery traffic
task automatic test_reset_abandoned();
  int index;
  int second;
  manual_network();
  auto_purge = 1;
  acquire(0, LockA, index);
  acquire(1, LockB, second);
  tile_reset(1);
  while (rec_active) begin
    @(posedge clk);
  end
  // a second reset finds both registers abandoned
  tile_reset(2);
  step(5);
  send_grant(index, 1'b0, 1'b0, 2);
  step(10);
  send_fwd(index, 13, 2, 1);
  send_fwd(second, 14, 0, 3);
  step(10);
  send_grant(second, 1'b1, 1'b1, 1);
  settle(400);
  // a reset while a held lock is released straight to a successor
  acquire(2, LockC, index);
  send_grant(index, 1'b0, 1'b0, 1);
  settle(200);
  send_fwd(index, 1, 1, 1);
  step(3);
  tile_reset(6);
  settle(400);
  // a reset in the middle of a NACK backoff
  csr.nack_backoff = 16'd50;
  acquire(3, LockA, index);
  send_lock_rsp(MsgNack, index, 1);
  step(20);
  tile_reset(2);
  settle(400);
  csr.nack_backoff = NackBackoffReset;
endtask

// responses of an older generation are dropped
task automatic test_generation();
  logic [TagW-1:0] old_tag;
  manual_network();
  auto_purge = 1;
  set_operands();
  wr(5, WinAmo, 64'h10 | (64'd2 << CmdAmoOpLsb) | (64'd1 << CmdSizeBit));
  old_tag = {mgen, WindowW'(5)};
  settle(200);
  tile_reset(2);
  settle(400);
  send_rsp(rsp_msg(MsgErrRsp, slice_tile(0), tile_node(tile_id), int'(old_tag), StUnsupported,
                   1'b0, 1'b0, '0), 1);
  settle(200);
  check_status(5, StIdle);
  set_operands();
  wr(5, WinAmo, 64'h10 | (64'd2 << CmdAmoOpLsb) | (64'd1 << CmdSizeBit));
  send_rsp(rsp_msg(MsgAmoRsp, slice_tile(0), tile_node(tile_id), int'(old_tag), StOk, 1'b0, 1'b0,
                   64'hdead), 3);
  step(10);
  check_status(5, StPending);
  send_rsp(rsp_msg(MsgAmoRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(5)}), StOk,
                   1'b1, 1'b0, 64'h1234_5678_9abc_def0), 2);
  settle(200);
  check_status(5, StOk, 1, 0);
  begin
    logic [DataW-1:0] data;
    rd(5, WinResult, data);
    if (data != 64'h1234_5678_9abc_def0) begin
      fail("RESULT does not hold the AMO old value");
    end
  end
  // sixteen resets wrap the generation
  for (int i = 0; i < 16; i++) begin
    tile_reset(1);
    settle(400);
  end
endtask

// AMO, WAIT, range and barrier windows
task automatic test_window_ops();
  logic [DataW-1:0] data;
  manual_network();
  auto_window = 1;
  set_operands();

  wr(0, WinAmo, 64'h18 | (64'd10 << CmdAmoOpLsb) | (64'd1 << CmdSizeBit) | (64'd2 << CmdWakeLsb));
  wr(1, WinAmo, 64'h4 | (64'd6 << CmdAmoOpLsb) | (64'd1 << CmdWakeLsb), 8'h1f);
  wr(2, WinWaitAddr, 64'(SliceSyncBytes) | 64'h8 | (64'd1 << CmdSizeBit));
  wr(3, WinBarrier, 64'(BarriersPerSlice + 3) | (64'd4 << CmdMembersLsb));
  settle(400);

  // range group of three items
  wr(4, WinArg0, 64'h100);
  wr(4, WinRangeAdd, 64'h1000 | (64'd5 << CmdDomainLsb));
  wr(4, WinArg0, 64'h1);
  wr(4, WinRangeAdd, 64'h2000 | (64'd5 << CmdDomainLsb));
  wr(4, WinArg0, 64'h1_0000_0000);
  wr(4, WinRangeAdd, 64'h10_0000_0000 | (64'd5 << CmdDomainLsb));
  check_status(4, StIdle);
  wr_expect(4, WinLockAcq, DataW'(LockA), 1);
  wr_expect(4, WinRangeEnd, 0, 1);
  auto_window = 0;
  wr(4, WinRangeBegin, 0);
  step(5);
  send_rsp(rsp_msg(MsgRangeRsp, slice_tile(1), tile_node(tile_id), int'({mgen, WindowW'(4)}),
                   StOk, 1'b0, 1'b0, '0), 2);
  settle(200);
  check_status(4, StOk, 0, 1);
  wr_expect(4, WinLockRel, 0, 1);
  wr_expect(4, WinRangeEnd, 0, 0);
  check_status(4, StOk);

  // a ninth item ends the group with MISUSE through a BEGIN of count 0
  wr(5, WinArg0, 64'h8);
  for (int i = 0; i < 9; i++) begin
    wr(5, WinRangeAdd, 64'(i * 16));
  end
  step(5);
  send_rsp(rsp_msg(MsgErrRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(5)}),
                   StUnsupported, 1'b0, 1'b0, '0), 2);
  settle(200);
  check_status(5, StMisuse);

  // an item of another domain ends the group the same way
  wr(6, WinArg0, 64'h8);
  wr(6, WinRangeAdd, 64'h40 | (64'd1 << CmdDomainLsb));
  wr(6, WinRangeAdd, 64'h80 | (64'd2 << CmdDomainLsb));
  step(5);
  send_rsp(rsp_msg(MsgRangeRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(6)}),
                   StFull, 1'b0, 1'b0, '0), 2);
  settle(200);
  check_status(6, StMisuse);

  // refused range group
  wr(7, WinArg0, 64'h8);
  wr(7, WinRangeAdd, 64'h40);
  wr(7, WinRangeBegin, 0);
  step(3);
  send_rsp(rsp_msg(MsgRangeRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(7)}),
                   StFull, 1'b0, 1'b0, '0), 2);
  settle(200);
  check_status(7, StFull);

  // unsupported home answers
  auto_window = 1;
  wr(8, WinArg0, 64'h8);
  wr(8, WinRangeAdd, 64'h40);
  wr(8, WinRangeBegin, 0);
  settle(200);
  for (int w = 0; w < 4; w++) begin
    rd(w, WinStatus, data);
    rd(w, WinResult, data);
  end

  // operand merge by strobe and launch data masked by strobe
  wr(9, WinArg0, 64'h1111_1111_1111_1111);
  wr(9, WinArg0, 64'h2222_2222_2222_2222, 8'b1010_0101);
  rd(9, WinArg0, data);
  if (data != 64'h2211_2211_1122_1122) begin
    fail($sformatf("ARG0 strobe merge gave %0h", data));
  end
  wr(9, WinBarrier, 64'hffff_ffff_0002_0001, 8'b0000_0101);
  settle(200);
endtask

// interrupts and the blocking WAIT read
task automatic test_irq_wait();
  logic [DataW-1:0] data;
  bit err;
  manual_network();
  set_operands();
  bus_write(PageIrqEnable, 64'h6, err);
  wr(0, WinAmo, 64'h8 | (64'd1 << CmdSizeBit));
  wait_read_background(0);
  step(20);
  @(negedge clk);
  doorbell = 1'b1;
  @(negedge clk);
  doorbell = 1'b0;
  step(5);
  if (mread.valid) begin
    fail("doorbell did not release the held WAIT read");
  end
  check_status(0, StPending);
  bus_read(PageIrqStatus, data, err, err);
  if (data != 64'h4) begin
    fail($sformatf("IRQ_STATUS %0h after the doorbell", data));
  end
  // with the interrupt still pending a WAIT read returns at once
  rd(0, WinWait, data);
  if (data[3:0] != StPending) begin
    fail("WAIT read with a pending interrupt did not return PENDING");
  end
  bus_write(PageIrqStatus, 64'h4, err);
  if (irq) begin
    fail("irq still high after IRQ_STATUS was cleared");
  end
  wait_read_background(0);
  step(5);
  err_irq = 1'b1;
  step(5);
  if (mread.valid) begin
    fail("error interrupt did not release the held WAIT read");
  end
  // the level keeps the bit set
  bus_write(PageIrqStatus, 64'h2, err);
  bus_read(PageIrqStatus, data, err, err);
  if (data != 64'h2) begin
    fail("error bit cleared while the level is high");
  end
  err_irq = 1'b0;
  bus_write(PageIrqStatus, 64'h2, err);
  bus_write(PageIrqEnable, 64'h0, err);
  // a disabled interrupt does not release
  @(negedge clk);
  doorbell = 1'b1;
  @(negedge clk);
  doorbell = 1'b0;
  wait_read_background(0);
  step(10);
  if (!mread.valid) begin
    fail("disabled interrupt released the WAIT read");
  end
  send_rsp(rsp_msg(MsgAmoRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(0)}),
                   StEcc, 1'b0, 1'b0, 64'h55), 1);
  settle(200);
  check_status(0, StEcc);
  // a tile reset drops the held read and clears the interrupt registers
  auto_purge = 1;
  wr(1, WinAmo, 64'h8 | (64'd1 << CmdSizeBit));
  wait_read_background(1);
  tile_reset(2);
  settle(400);
  bus_read(PageIrqStatus, data, err, err);
  if (data != 0) begin
    fail("IRQ_STATUS kept across the tile reset");
  end
endtask

// this tile is the successor of its own releasing register
task automatic test_self_handoff();
  int first;
  int second;
  manual_network();
  acquire(0, LockA, first);
  send_grant(first, 1'b0, 1'b0, 1);
  settle(200);
  wr(0, WinLockRel, 0);
  step(3);
  acquire(1, LockA, second);
  send_fwd(first, int'(tile_id), second, 2);
  settle(200);
  check_status(1, StOk, 0, 1);
  wr(1, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, second, 1);
  settle(200);
endtask

`ifdef AGENT_TILE
// bursts: one register access per beat, one B for the burst
task automatic burst_write(logic [PageAddrW-1:0] addr, logic [7:0] len, logic [1:0] burst,
                           logic [DataW-1:0] data[$], bit want_err);
  int unsigned ticket;
  int first;
  bit any_err;
  first = wr_err_log.size();
  ticket = u_axi.write_start(next_id++, AxiAddrW'(addr), len, 3'd3, burst, data, '{});
  u_axi.wait_done(ticket);
  if (wr_err_log.size() - first != int'(len) + 1) begin
    fail($sformatf("burst of %0d beats made %0d register writes", len + 1,
                   wr_err_log.size() - first));
  end
  any_err = 0;
  for (int i = first; i < wr_err_log.size(); i++) begin
    any_err = any_err || wr_err_log[i];
  end
  if (any_err != want_err ||
      u_axi.resp[ticket] != (any_err ? AxiRespSlvErr : AxiRespOkay)) begin
    fail($sformatf("burst answered %0d, beats give error %0d", u_axi.resp[ticket], any_err));
  end
endtask

task automatic test_bursts();
  int unsigned ticket;
  manual_network();
  set_operands();
  // ARG0, ARG1, LOCK_ACQ, then LOCK_REL on the pending window
  burst_write(win_addr(2, WinArg0), 8'd3, AxiBurstIncr, '{64'h11, 64'h22, DataW'(LockA), 64'h0},
              1);
  check_status(2, StPending);
  send_grant(mwin[2].next, 1'b0, 1'b0, 1);
  settle(200);
  // FIXED repeats one launch register
  burst_write(win_addr(3, WinAmo), 8'd2, AxiBurstFixed, '{64'h8, 64'h10, 64'h18}, 1);
  // WRAP of four beats inside window 4
  burst_write(win_addr(4, WinArg1), 8'd3, AxiBurstWrap, '{64'h1, 64'h2, 64'h3, 64'h4}, 0);
  // read burst over operands, a launch register and STATUS
  ticket = u_axi.read_start(next_id++, AxiAddrW'(win_addr(2, WinArg0)), 8'd3, 3'd3, AxiBurstIncr);
  u_axi.wait_done(ticket);
  if (u_axi.rdata[ticket][0] != 64'h11 || u_axi.rdata[ticket][1] != 64'h22 ||
      u_axi.rresp[ticket][2] != AxiRespSlvErr || u_axi.resp[ticket] != AxiRespSlvErr) begin
    fail("read burst data or response");
  end
  wr(2, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, mwin[2].next, 1);
  send_rsp(rsp_msg(MsgErrRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(3)}),
                   StUnsupported, 1'b0, 1'b0, '0), 2);
  settle(400);
endtask
`endif

// answer to a WAIT, with the wake-one flag and the waking AMO's word in its data
function automatic cmg_rsp_flit_t wait_answer(int tag, bit wake_one, logic [SyncAddrW-1:0] addr,
                                              bit size64);
  cmg_rsp_flit_t flit;
  cmg_rsp_t body;
  cmg_wake_info_t info;
  info.sync_addr = addr;
  info.size64 = size64;
  flit = rsp_msg(MsgWaitRsp, slice_tile(int'(addr >> SliceSyncAddrW)), tile_node(tile_id), tag,
                 StOk, 1'b0, 1'b0, DataW'(info));
  body = cmg_rsp_t'(flit.payload);
  body.wake_one = wake_one;
  flit.payload = body;
  return flit;
endfunction

task automatic wait_purges_sent();
  while (rec_purges_left != 0) begin
    @(posedge clk);
  end
endtask

task automatic send_purge_dones();
  for (int s = 0; s < NumSlices; s++) begin
    send_rsp(rsp_msg(MsgPurgeDone, slice_tile(s), tile_node(tile_id), 0, StOk, 1'b0, 1'b0, '0),
             1 + s);
  end
endtask

// wake-one answers to windows dropped by a tile reset go back to their home
task automatic test_wake_return();
  logic [SyncAddrW-1:0] addr[4];
  int tags[4];
  manual_network();
  set_operands();
  addr = '{17'h0010, 17'(SliceSyncBytes) | 17'h0024, 17'h0108, 17'(SliceSyncBytes) | 17'h3ff8};
  addr[1] = NumSlices > 1 ? addr[1] : 17'h0024;
  addr[3] = NumSlices > 1 ? addr[3] : 17'h3ff8;
  for (int w = 0; w < 4; w++) begin
    wr(w, WinWaitAddr, 64'(addr[w]) | (64'(w % 2 == 0) << CmdSizeBit));
    tags[w] = int'({mgen, WindowW'(w)});
  end
  settle(200);

  // a wake-one for a live window completes it
  wr(4, WinWaitAddr, 64'h20);
  step(4);
  send_rsp(wait_answer(int'({mgen, WindowW'(4)}), 1'b1, 17'h20, 1'b0), 2);
  settle(200);
  check_status(4, StOk);

  tile_reset(2);
  wait_purges_sent();
  // returns queue up behind a blocked request output
  req_block = 1;
  send_rsp(wait_answer(tags[0], 1'b1, addr[0], 1'b1), 1);
  send_rsp(wait_answer(tags[1], 1'b1, addr[1], 1'b0), 1);
  send_rsp(wait_answer(tags[2], 1'b0, addr[2], 1'b1), 2);
  send_rsp(rsp_msg(MsgErrRsp, slice_tile(0), tile_node(tile_id), tags[3], StUnsupported, 1'b0,
                   1'b0, '0), 2);
  send_rsp(wait_answer(tags[3], 1'b1, addr[3], 1'b0), 3);
  step(10);
  send_purge_dones();
  if (hits("wake_one_returned") != 3) begin
    fail("the model did not owe three WAKE_RETURN requests");
  end
  // a launch once the port opens leaves behind every return
  while (!`CORE.enable_o) begin
    @(posedge clk);
  end
  wr(7, WinAmo, 64'h10 | (64'd2 << CmdAmoOpLsb) | (64'd1 << CmdSizeBit));
  step(5);
  req_block = 0;
  step(10);
  send_rsp(rsp_msg(MsgAmoRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(7)}), StOk,
                   1'b0, 1'b0, 64'h5), 2);
  settle(400);
  if (hits("wake_return") != 3) begin
    fail("three wake-one answers to dropped windows gave other than three WAKE_RETURN requests");
  end
  for (int w = 0; w < 5; w++) begin
    check_status(w, StIdle);
  end
endtask

// an answer from before the reset still dropped after the generation has wrapped
task automatic test_generation_bound();
  logic [TagW-1:0] amo_tag;
  logic [TagW-1:0] wait_tag;
  manual_network();
  set_operands();
  wr(5, WinAmo, 64'h10 | (64'd2 << CmdAmoOpLsb) | (64'd1 << CmdSizeBit));
  wr(6, WinWaitAddr, 64'h40);
  settle(200);
  amo_tag  = {mgen, WindowW'(5)};
  wait_tag = {mgen, WindowW'(6)};
  // sixteen resets in one recovery bring the generation back to its old value
  tile_reset(2);
  wait_purges_sent();
  for (int i = 1; i < 16; i++) begin
    step($urandom_range(4, 1));
    tile_reset($urandom_range(2, 1));
  end
  step(5);
  if (mgen != amo_tag[TagW-1-:GenW]) begin
    fail("test bug: generation not wrapped");
  end
  send_rsp(rsp_msg(MsgAmoRsp, slice_tile(0), tile_node(tile_id), int'(amo_tag), StOk, 1'b1, 1'b0,
                   64'hdead_beef), 1);
  send_rsp(wait_answer(int'(wait_tag), 1'b1, 17'h40, 1'b0), 2);
  step(10);
  send_purge_dones();
  settle(400);
  if (hits("wake_return") != 1 || hits("reset_during_recovery") != 15) begin
    fail("stale answers across sixteen resets not handled as one recovery");
  end
  check_status(5, StIdle);
  check_status(6, StIdle);
  // the port works again in the wrapped generation
  wr(5, WinAmo, 64'h10 | (64'd2 << CmdAmoOpLsb) | (64'd1 << CmdSizeBit));
  step(4);
  send_rsp(rsp_msg(MsgAmoRsp, slice_tile(0), tile_node(tile_id), int'({mgen, WindowW'(5)}), StOk,
                   1'b0, 1'b0, 64'h77), 2);
  settle(200);
  check_status(5, StOk);
endtask

// tile resets while the recovery sequence of an earlier one runs
task automatic test_reset_in_recovery();
  int held;
  int waiting;
  manual_network();
  acquire(0, LockA, held);
  send_grant(held, 1'b0, 1'b0, 1);
  acquire(1, LockB, waiting);
  settle(200);
  // the release is held up, so the second reset lands while the sequence drains
  req_block = 1;
  tile_reset(2);
  step(3);
  tile_reset(1);
  step(6);
  req_block = 0;
  wait_purges_sent();
  // and a third while PURGE_DONE is awaited
  tile_reset(3);
  step(10);
  send_lock_rsp(MsgRelDone, held, 1);
  send_purge_dones();
  step(30);
  if (!`CORE.enable_o) begin
    fail("port closed after every PURGE_DONE arrived");
  end
  send_grant(waiting, 1'b0, 1'b0, 2);
  settle(400);
  foreach (mreg[i]) begin
    if (mreg[i].st == MReleasing && mreg[i].rel_seen && !mreg[i].passing) begin
      send_lock_rsp(MsgRelDone, i, 1);
    end
  end
  settle(400);
  if (hits("reset_during_recovery") != 2) begin
    fail("resets during the recovery sequence not seen");
  end
endtask

// a tile reset at every distance from the end of a NACK backoff
task automatic test_backoff_reset();
  manual_network();
  auto_purge = 1;
  csr.nack_backoff = 16'd12;
  for (int offset = 0; offset < 24; offset++) begin
    int index;
    acquire(offset % 8, LockA + 40'(offset * 8), index);
    send_lock_rsp(MsgNack, index, 1);
    step(2 + offset);
    tile_reset(1 + offset % 3);
    settle(600);
    foreach (mreg[i]) begin
      if (mreg[i].st == MAbandoned) begin
        send_lock_rsp(MsgNack, i, 1);
      end
    end
    settle(600);
  end
  csr.nack_backoff = NackBackoffReset;
endtask

// rst_ni with tile_rst_ni held low across its end keeps the port closed
task automatic test_reset_over_rst();
  int index;
  int hold;
  manual_network();
  auto_purge = 1;
  acquire(0, LockA, index);
  send_grant(index, 1'b0, 1'b0, 1);
  settle(200);
  for (int round = 0; round < 3; round++) begin
    hold = round == 0 ? 1 : $urandom_range(12, 3);
    @(negedge clk);
    clear = 1'b1;
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // an access presented in the first cycle after rst_ni waits for the port
    fork
      wr_expect(1, WinLockAcq, DataW'(LockB), 0);
    join_none
    for (int c = 0; c < hold; c++) begin
      @(posedge clk);
      #0;
      if (`CORE.enable_o || `CORE.reg_wr_ready_o || `CORE.reg_rd_ready_o) begin
        fail("port open while the tile reset held across rst_ni is still low");
      end
`ifdef AGENT_TILE
      if (axi_rsp.aw_ready || axi_rsp.w_ready || axi_rsp.ar_ready) begin
        fail("AXI READY high while the tile reset held across rst_ni is still low");
      end
`endif
    end
    @(negedge clk);
    clear = 1'b0;
    while (mwin[1].st != WPending) begin
      @(posedge clk);
    end
    if (rec_active || hits("purge") != 0) begin
      fail("a tile reset held across rst_ni started a recovery sequence");
    end
    while (mwin[1].next < 0) begin
      @(posedge clk);
    end
    send_grant(mwin[1].next, 1'b0, 1'b0, 1);
    settle(200);
    check_status(1, StOk, 0, 1);
    wr(1, WinLockRel, 0);
    step(3);
    send_lock_rsp(MsgRelDone, mwin[1].next, 1);
    settle(200);
  end
endtask

// ARG0 and ARG1 read zero after rst_ni and after a tile reset, read in the first cycle the port
// accepts, RESULT reads zero after rst_ni, and a RANGE_ADD launched without an ARG0 write has
// size zero
task automatic test_arg_reset();
  manual_network();
  auto_purge = 1;
  for (int round = 0; round < 2; round++) begin
    longint open_at;
    longint read_at;
    logic [DataW-1:0] data;
    for (int w = 0; w < NumWindows; w++) begin
      wr(w, WinArg0, {$urandom, $urandom | 32'd1});
      wr(w, WinArg1, {$urandom | 32'd1, $urandom});
    end
    settle(200);
    if (round == 0) begin
      @(negedge clk);
      rst_n = 1'b0;
      model_reset();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      hit("arg_reset_by_rst");
    end else begin
      tile_reset(3);
      hit("arg_reset_by_tile_reset");
    end

    // the read is presented before the port opens
    open_at = -1;
    read_at = -1;
    fork
      rd(0, WinArg0, data);
    join_none
    while (read_at < 0) begin
      @(posedge clk);
      if (`CORE.enable_o && open_at < 0) begin
        open_at = cyc;
      end
      if (m_rd_fire) begin
        read_at = cyc;
      end
    end
`ifdef AGENT_TILE
    // AR handshake in the first open cycle, register read in the next
    if (read_at != open_at + 1) begin
`else
    if (read_at != open_at) begin
`endif
      fail($sformatf("ARG0 read accepted in cycle %0d, port open since %0d", read_at, open_at));
    end
    while (read_busy) begin
      @(posedge clk);
    end
    if (data !== '0) begin
      fail($sformatf("window 0 ARG0 reads %0h after the reset, test expects zero", data));
    end

    for (int w = 0; w < NumWindows; w++) begin
      rd(w, WinArg0, data);
      if (data !== '0) begin
        fail($sformatf("window %0d ARG0 reads %0h after the reset, test expects zero", w, data));
      end
      rd(w, WinArg1, data);
      if (data !== '0) begin
        fail($sformatf("window %0d ARG1 reads %0h after the reset, test expects zero", w, data));
      end
      if (round == 0) begin
        rd(w, WinResult, data);
        if (data !== '0) begin
          fail($sformatf("window %0d RESULT reads %0h after rst_ni, test expects zero", w, data));
        end
      end
    end

    // size zero
    wr(3, WinRangeAdd, DataW'(40'h00_0000_1000));
    check_status(3, StMisuse);
    settle(200);
  end
endtask

// lease expiry of a held lock and a held range group: record, interrupt, still held
task automatic test_lease();
  int lock_index;
  int early_index;
  int limit;
  longint lock_start;
  longint range_start;
  longint first;
  longint change_at;
  bit err;
  cmg_err_rec_t want_lock;
  cmg_err_rec_t want_range;
  manual_network();
  err_stall_percent = 40;
  limit = 300 + $urandom_range(200, 0);
  csr.lease_limit = 32'(limit);
  step(3);
  bus_write(PageIrqEnable, 64'(1 << IrqLease), err);

  acquire(0, LockA, lock_index);
  send_grant(lock_index, 1'b0, 1'b0, 2);
  while (mwin[0].st != WHoldLock) begin
    @(posedge clk);
  end
  lock_start = cyc;

  wr(1, WinArg0, 64'h40);
  wr(1, WinRangeAdd, 64'h2000 | (64'd5 << CmdDomainLsb));
  wr(1, WinRangeBegin, 0);
  step(3);
  send_rsp(rsp_msg(MsgRangeRsp, slice_tile(1), tile_node(tile_id), int'({mgen, WindowW'(1)}), StOk,
                   1'b0, 1'b0, '0), 2);
  while (mwin[1].st != WHoldRange) begin
    @(posedge clk);
  end
  range_start = cyc;

  // a lock released inside its lease gives no record
  acquire(2, LockB, early_index);
  send_grant(early_index, 1'b0, 1'b0, 1);
  settle(200);
  step(limit / 2);
  wr(2, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, early_index, 1);

  wait_cycle(range_start + limit + limit / 16 + 200);
  want_lock = '0;
  want_lock.code = ErrLeaseExpired;
  want_lock.tile = tile_id;
  want_lock.slice = SliceIdW'(lock_slice(LockA));
  want_lock.addr = LockA;
  want_range = '0;
  want_range.code = ErrLeaseExpired;
  want_range.tile = tile_id;
  want_range.slice = SliceIdW'(5 / DomainsPerSlice);
  want_range.addr = LockAddrW'((1 << 8) | 5);
  if (lease_records.size() != 2) begin
    fail($sformatf("%0d lease records, the test expects 2", lease_records.size()));
  end
  foreach (lease_records[i]) begin
    longint start;
    if (lease_records[i] == want_lock) begin
      start = lock_start;
    end else if (lease_records[i] == want_range) begin
      start = range_start;
    end else begin
      fail($sformatf("lease record %0h matches no hold", lease_records[i]));
    end
    if (lease_record_at[i] < start + limit - 2) begin
      fail("lease record before the lease ran out");
    end
  end
  if (lease_records[0] == lease_records[1]) begin
    fail("two records for one hold");
  end
  first = lock_start < range_start ? lock_start : range_start;
  if (irq_rises.size() != 1 || irq_rises[0] < first + limit - 2 ||
      irq_rises[0] > first + limit + limit / 16 + 24) begin
    fail($sformatf("lease interrupt at %0d, expected from %0d to %0d",
                   irq_rises.size() != 0 ? irq_rises[0] : -1, first + limit,
                   first + limit + limit / 16 + 24));
  end
  mirq_status[IrqLease] = 1'b1;
  hit("lease_expired");

  // nothing else changes: both windows still hold, and a successor still waits
  check_status(0, StOk, 0, 1);
  check_status(1, StOk, 0, 1);
  send_fwd(lock_index, 9, 4, 1);
  step(limit);
  check_status(0, StOk, 0, 1);
  if (lease_records.size() != 2) begin
    fail("a lease expired twice");
  end
  bus_write(PageIrqStatus, 64'(1 << IrqLease), err);
  step(3);
  if (irq) begin
    fail("lease interrupt stays after its clear");
  end
  wr(0, WinLockRel, 0);
  wr(1, WinRangeEnd, 0);
  settle(400);

  // a new LEASE_LIMIT restarts a running lease
  lease_records.delete();
  lease_record_at.delete();
  irq_rises.delete();
  acquire(3, LockC, lock_index);
  send_grant(lock_index, 1'b1, 1'b0, 1);
  while (mwin[3].st != WHoldLock) begin
    @(posedge clk);
  end
  step(limit * 3 / 4);
  @(negedge clk);
  limit = limit + 100;
  csr.lease_limit = 32'(limit);
  change_at = cyc;
  wait_cycle(change_at + limit + limit / 16 + 200);
  if (irq_rises.size() != 1 || irq_rises[0] < change_at + limit - 2 ||
      irq_rises[0] > change_at + limit + limit / 16 + 24) begin
    fail("a restarted lease did not expire within its bounds");
  end
  mirq_status[IrqLease] = 1'b1;
  if (lease_records.size() != 1 || lease_records[0].addr != LockC) begin
    fail("restarted lease gave no single record");
  end
  wr(3, WinLockRel, 1);
  settle(400);

  // LEASE_LIMIT 0 turns leases off
  csr.lease_limit = '0;
  lease_records.delete();
  acquire(4, LockA, lock_index);
  send_grant(lock_index, 1'b0, 1'b0, 1);
  step(4 * limit);
  if (lease_records.size() != 0) begin
    fail("lease record with LEASE_LIMIT 0");
  end
  wr(4, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, lock_index, 1);
  settle(400);
  err_stall_percent = 0;
endtask

// eight LOCK_ACQ launches on free locks, granted and released, so every register must be free
task automatic acquire_every_register(int first_window);
  for (int k = 0; k < NumNext; k++) begin
    wr(first_window + k, WinLockAcq, DataW'(LockC + 40'(k * 8 + 40'h400)));
  end
  settle(400);
  for (int k = 0; k < NumNext; k++) begin
    if (mwin[first_window+k].st != WPending) begin
      fail($sformatf("window %0d not PENDING after LOCK_ACQ on a free lock", first_window + k));
    end
    send_grant(mwin[first_window+k].next, 1'b0, 1'b0, 1);
  end
  settle(400);
  for (int k = 0; k < NumNext; k++) begin
    check_status(first_window + k, StOk, 0, 1);
    wr(first_window + k, WinLockRel, 0);
  end
  step(4);
  for (int k = 0; k < NumNext; k++) begin
    send_lock_rsp(MsgRelDone, mwin[first_window+k].next, 1);
  end
  settle(400);
  hit("every_register_acquired");
endtask

// release of a reader window, with the REL_DONE when the register waits for one
task automatic reader_release(int window, logic [DataW-1:0] data = 0);
  int index;
  index = mwin[window].next;
  wr(window, WinLockRel, data);
  check_status(window, StOk);
  settle(200);
  if (mreg[index].st == MReleasing && mreg[index].rel_seen) begin
    send_lock_rsp(MsgRelDone, index, 1);
    settle(200);
  end
endtask

// a reader passes its grant to a reader successor, and tells the home of every release
task automatic test_rw_reader();
  int index;
  int second;
  longint target;
  manual_network();

  // FWD naming a reader before the GRANT: passed on the GRANT with its poison
  acquire(0, LockA, index, 1);
  check_status(0, StPending);
  send_fwd(index, 9, 3, 1, 1, 0);
  wait_read_background(0);
  send_grant(index, 1'b1, 1'b0, 4);
  settle(200);
  check_status(0, StOk, 1, 1, 1);

  // no second acquire of the lock in either mode
  wr_expect(1, WinLockAcq, DataW'(LockA), 0);
  check_status(1, StDupLock);
  wr_expect(1, WinLockAcq, DataW'(LockA) | AcqShared, 0);
  check_status(1, StDupLock);

  // clear poison is ignored, and the register is free at once
  wr(0, WinLockRel, 1);
  check_status(0, StOk);
  settle(200);
  acquire_every_register(2);

  // GRANT first, then a FWD naming a reader while HELD
  acquire(0, LockA, index, 1);
  send_grant(index, 1'b0, 1'b0, 2);
  settle(200);
  check_status(0, StOk, 0, 1, 1);
  send_fwd(index, 10, 4, 2, 1, 0);
  settle(200);
  reader_release(0);

  // no successor at the release, then a FWD naming a reader while RELEASING
  acquire(0, LockB, index, 1);
  send_grant(index, 1'b1, 1'b0, 2);
  settle(200);
  wr(0, WinLockRel, 1);
  settle(200);
  send_fwd(index, 11, 5, 2, 1, 0);
  settle(200);
  acquire_every_register(2);

  // link-only FWD while HELD and while RELEASING: no GRANT
  acquire(0, LockA, index, 1);
  send_grant(index, 1'b0, 1'b0, 2);
  step(6);
  send_fwd(index, 12, 6, 1, 1, 1);
  settle(200);
  reader_release(0);
  acquire(0, LockA, index, 1);
  send_grant(index, 1'b1, 1'b0, 2);
  settle(200);
  wr(0, WinLockRel, 0);
  settle(200);
  send_fwd(index, 12, 7, 1, 1, 1);
  settle(200);

  // FWD naming a writer while WAITING and while RELEASING: no GRANT
  acquire(1, LockB, index, 1);
  send_fwd(index, 13, 1, 1, 0, 0);
  send_grant(index, 1'b1, 1'b0, 3);
  settle(200);
  reader_release(1);
  acquire(1, LockB, index, 1);
  send_grant(index, 1'b0, 1'b0, 3);
  settle(200);
  wr(1, WinLockRel, 0);
  settle(200);
  send_fwd(index, 13, 2, 1, 0, 0);
  settle(200);

  // REL_DONE ends RELEASING
  acquire(1, LockC, index, 1);
  send_grant(index, 1'b0, 1'b0, 1);
  settle(200);
  reader_release(1);
  acquire_every_register(2);

  // a handoff GRANT from a reader tile gives a STAT, and FWD and GRANT land in one cycle
  acquire(3, LockC, index, 1);
  step(12);
  send_fwd(index, 4, 4, 3, 1, 0);
  send_grant(index, 1'b1, 1'b1, 3);
  settle(200);
  check_status(3, StOk, 1, 1, 1);
  reader_release(3, 1);

  // this tile is the reader successor of its own releasing register
  acquire(0, LockA, index, 1);
  send_grant(index, 1'b0, 1'b0, 1);
  settle(200);
  wr(0, WinLockRel, 0);
  step(3);
  acquire(1, LockA, second, 1);
  send_fwd(index, int'(tile_id), second, 2, 1, 0);
  settle(200);
  check_status(1, StOk, 0, 1, 1);
  reader_release(1);

  // the same window as a writer shows shared 0
  acquire(3, LockB, index);
  send_grant(index, 1'b0, 1'b0, 1);
  settle(200);
  check_status(3, StOk, 0, 1, 0);
  wr(3, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, index, 1);
  settle(200);

  // FWD naming a reader in every cycle around the LOCK_REL write
  for (int offset = -3; offset <= 3; offset++) begin
    acquire(2, LockB, index, 1);
    send_grant(index, 1'(offset & 1), 1'b0, 2);
    settle(200);
    @(negedge clk);
    target = cyc + 10;
    send_fwd(index, 6, 2, 10 + offset, 1, 0);
    wait_cycle(target);
    lock_rel_now(2, 1);
    settle(200);
  end
  acquire_every_register(2);
endtask

// a writer hands the lock to readers: GRANT, ACTIVE, and ACTIVATING until ACTIVE_ACK or COUNT
task automatic test_rw_activating();
  int index;
  int again;
  int size;
  int drain_tile;
  manual_network();
  size = NumTiles - 1;
  drain_tile = NumTiles - 1;

  // FWD naming a reader while WAITING, ACTIVE(open) with the grant's poison
  acquire(0, LockA, index);
  send_fwd(index, 9, 3, 1, 1, 0);
  send_grant(index, 1'b1, 1'b0, 3);
  settle(200);
  check_status(0, StOk, 1, 1);
  wr_expect(1, WinLockAcq, DataW'(LockA) | AcqShared, 0);
  check_status(1, StDupLock);
  wr(0, WinLockRel, 0);

  // ACTIVATING does not count for DUP_LOCK, and the new ACQ follows the ACTIVE
  acquire(1, LockA, again);
  if (again == index) begin
    fail("an ACTIVATING register was reused");
  end
  settle(200);
  check_status(0, StOk);
  send_lock_rsp(MsgActiveAck, index, 2);
  send_grant(again, 1'b0, 1'b0, 3);
  settle(200);
  wr(1, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, again, 1);
  settle(200);

  // clear poison reaches the GRANT and the ACTIVE, and COUNT ends ACTIVATING
  acquire(0, LockB, index);
  send_grant(index, 1'b1, 1'b0, 2);
  settle(200);
  send_fwd(index, 10, 4, 2, 1, 0);
  settle(200);
  wr(0, WinLockRel, 1);
  settle(200);
  send_count(index, size, drain_tile, 5, 3);
  settle(200);

  // COUNT parked in WAITING
  acquire(0, LockC, index);
  send_fwd(index, 11, 1, 1, 1, 0);
  send_count(index, 3, 7, 2, 2);
  send_grant(index, 1'b0, 1'b1, 6);
  settle(200);
  wr(0, WinLockRel, 0);
  settle(200);

  // COUNT parked in HELD, with a group size of 0
  acquire(0, LockA, index);
  send_grant(index, 1'b1, 1'b0, 1);
  settle(200);
  send_fwd(index, 12, 6, 1, 1, 0);
  send_count(index, 0, 2, 7, 3);
  settle(200);
  wr(0, WinLockRel, 0);
  settle(200);
  acquire_every_register(4);

  // RELEASING, then a FWD naming a reader
  acquire(0, LockB, index);
  send_grant(index, 1'b1, 1'b0, 1);
  settle(200);
  wr(0, WinLockRel, 1);
  settle(200);
  send_fwd(index, 13, 0, 2, 1, 0);
  settle(200);
  send_count(index, size, drain_tile, 3, 2);
  settle(200);

  // COUNT while the ACTIVE(open) is still queued behind a blocked request output
  acquire(0, LockC, index);
  send_grant(index, 1'b0, 1'b0, 1);
  send_fwd(index, 14, 3, 2, 1, 0);
  settle(200);
  req_block = 1;
  wr(0, WinLockRel, 0);
  step(10);
  send_count(index, 2, 4, 4, 1);
  step(10);
  req_block = 0;
  settle(200);
  acquire_every_register(4);

  // COUNT in every cycle around the LOCK_REL write
  for (int offset = -3; offset <= 3; offset++) begin
    longint target;
    acquire(2, LockB, index);
    send_grant(index, 1'(offset & 1), 1'b0, 1);
    send_fwd(index, 6, 2, 2, 1, 0);
    settle(200);
    @(negedge clk);
    target = cyc + 10;
    send_count(index, offset + 3, 7, 1, 10 + offset);
    wait_cycle(target);
    lock_rel_now(2, 0);
    settle(200);
  end

  // COUNT parked in ABANDONED, and the grant after the reset goes on with the policy's poison
  auto_purge = 1;
  for (int policy = 0; policy < 2; policy++) begin
    csr.poison_policy = policy[0];
    acquire(0, LockC, index);
    send_fwd(index, 14, 2, 1, 1, 0);
    settle(200);
    tile_reset(2);
    send_count(index, 5, 9, 1, 2);
    settle(400);
    send_grant(index, 1'b0, 1'b0, 1);
    settle(200);

    // without a COUNT the abandoned writer goes ACTIVATING
    acquire(1, LockA, index);
    send_fwd(index, 15, 5, 1, 1, 0);
    settle(200);
    tile_reset(1);
    settle(400);
    send_grant(index, 1'b1, 1'b1, 1);
    settle(200);
    send_lock_rsp(MsgActiveAck, index, 1);
    settle(200);
  end
  csr.poison_policy = 0;
  auto_purge = 0;

  // every register ACTIVATING gives NO_NEXT, and an ACTIVATING lock is not DUP_LOCK
  for (int w = 0; w < NumNext; w++) begin
    acquire(w, LockC + 40'(w * 8), index);
    send_fwd(index, 3, w, 1, 1, 0);
    send_grant(index, 1'b0, 1'b0, 2);
  end
  settle(400);
  for (int w = 0; w < NumNext; w++) begin
    wr(w, WinLockRel, 0);
  end
  settle(400);
  wr_expect(8, WinLockAcq, DataW'(LockB), 0);
  check_status(8, StNoNext);
  send_lock_rsp(MsgActiveAck, mwin[1].next, 1);
  settle(200);
  acquire(8, LockC, index);
  if (index != mwin[1].next) begin
    fail("LOCK_ACQ did not take the register freed by ACTIVE_ACK");
  end
  send_grant(index, 1'b0, 1'b0, 1);
  for (int w = 0; w < NumNext; w++) begin
    if (w != 1) begin
      send_lock_rsp(MsgActiveAck, mwin[w].next, 1 + w);
    end
  end
  settle(400);
  wr(8, WinLockRel, 0);
  step(3);
  send_lock_rsp(MsgRelDone, index, 1);
  settle(200);
  acquire_every_register(0);
endtask

// tile reset with writer registers in every state
task automatic rw_reset_writers(bit policy);
  int held;
  int held_reader;
  int held_count;
  int held_writer;
  int waiting;
  int backoff;
  int activating;
  int releasing;
  csr.poison_policy = policy;
  csr.nack_backoff = 16'd300;

  acquire(0, LockA, held, 0);
  send_grant(held, 1'b0, 1'b0, 1);
  acquire(1, LockA + 40'h8, held_reader, 0);
  send_grant(held_reader, 1'b1, 1'b0, 1);
  send_fwd(held_reader, 12, 5, 2, 1, 0);
  acquire(2, LockA + 40'h10, held_count, 0);
  send_grant(held_count, 1'b0, 1'b0, 1);
  send_fwd(held_count, 7, 1, 2, 1, 0);
  send_count(held_count, 4, 8, 3, 3);
  acquire(3, LockA + 40'h18, held_writer, 0);
  send_grant(held_writer, 1'b1, 1'b0, 1);
  send_fwd(held_writer, 2, 2, 2, 0, 0);
  acquire(4, LockA + 40'h20, waiting, 0);
  send_fwd(waiting, 11, 6, 2, 1, 0);
  acquire(5, LockA + 40'h28, backoff, 0);
  acquire(6, LockA + 40'h30, activating, 0);
  send_grant(activating, 1'b1, 1'b0, 1);
  send_fwd(activating, 3, 0, 2, 1, 0);
  acquire(7, LockA + 40'h38, releasing, 0);
  send_grant(releasing, 1'b1, 1'b0, 1);
  settle(300);
  wr(6, WinLockRel, 0);
  wr(7, WinLockRel, 1);
  settle(300);
  send_lock_rsp(MsgNack, backoff, 1);
  step(5);

  tile_reset(2);
  wait_purges_sent();

  // answers to the registers left running
  send_count(waiting, 6, 10, 4, 1);
  send_grant(waiting, 1'b0, 1'b0, 4);
  send_lock_rsp(MsgActiveAck, held_reader, 2);
  send_count(activating, 7, 13, 5, 2);
  send_lock_rsp(MsgRelDone, held, 3);
  send_fwd(releasing, 9, 7, 3, 1, 0);
  step(20);
  send_purge_dones();
  settle(400);
  send_lock_rsp(MsgActiveAck, releasing, 1);
  settle(400);
  csr.nack_backoff = NackBackoffReset;
  acquire_every_register(8);
endtask

// tile reset with reader registers in every state but ACTIVATING
task automatic rw_reset_readers(bit policy);
  int held;
  int held_reader;
  int held_link;
  int waiting_reader;
  int waiting;
  int backoff;
  int releasing;
  int waiting_writer;
  csr.poison_policy = policy;
  csr.nack_backoff = 16'd300;

  acquire(0, LockB, held, 1);
  send_grant(held, 1'b1, 1'b0, 1);
  acquire(1, LockB + 40'h8, held_reader, 1);
  send_grant(held_reader, 1'b0, 1'b0, 1);
  send_fwd(held_reader, 12, 5, 2, 1, 0);
  acquire(2, LockB + 40'h10, held_link, 1);
  send_grant(held_link, 1'b1, 1'b0, 1);
  send_fwd(held_link, 7, 1, 2, 1, 1);
  acquire(3, LockB + 40'h18, waiting_reader, 1);
  send_fwd(waiting_reader, 2, 2, 2, 1, 0);
  acquire(4, LockB + 40'h20, waiting, 1);
  acquire(5, LockB + 40'h28, backoff, 1);
  acquire(6, LockB + 40'h30, releasing, 1);
  send_grant(releasing, 1'b1, 1'b0, 1);
  acquire(7, LockB + 40'h38, waiting_writer, 1);
  send_fwd(waiting_writer, 4, 3, 2, 0, 0);
  settle(300);
  wr(6, WinLockRel, 0);
  settle(300);
  send_lock_rsp(MsgNack, backoff, 1);
  step(5);

  tile_reset(3);
  wait_purges_sent();

  // abandoned readers pass and release with the poison of their grants only
  send_grant(waiting_reader, 1'b1, 1'b0, 1);
  send_grant(waiting, 1'b0, 1'b1, 2);
  send_grant(waiting_writer, 1'b1, 1'b0, 3);
  send_fwd(releasing, 8, 6, 2, 1, 1);
  send_lock_rsp(MsgRelDone, held, 4);
  step(20);
  send_purge_dones();
  settle(400);
  send_fwd(waiting, 10, 0, 1, 1, 0);
  settle(400);
  csr.nack_backoff = NackBackoffReset;
  acquire_every_register(8);
endtask

// a second reset finds abandoned registers of both modes, and a queued ACTIVE leads the PURGE
task automatic rw_reset_abandoned(bit policy);
  int writer;
  int reader;
  int nacked;
  int queued;
  csr.poison_policy = policy;
  acquire(0, LockC, writer, 0);
  send_fwd(writer, 8, 4, 1, 1, 0);
  acquire(1, LockC + 40'h8, reader, 1);
  send_fwd(reader, 6, 3, 1, 1, 0);
  acquire(2, LockC + 40'h10, nacked, 1);
  settle(300);
  tile_reset(2);
  wait_purges_sent();
  send_purge_dones();
  settle(400);

  acquire(3, LockA, queued, 0);
  send_grant(queued, 1'b1, 1'b0, 1);
  send_fwd(queued, 9, 2, 2, 1, 0);
  settle(300);
  req_block = 1;
  wr(3, WinLockRel, 1);
  step(4);
  tile_reset(1);
  step(6);
  req_block = 0;
  wait_purges_sent();
  send_count(writer, 1, 11, 6, 1);
  send_grant(writer, 1'b0, 1'b1, 2);
  send_grant(reader, 1'b0, 1'b0, 3);
  send_lock_rsp(MsgNack, nacked, 1);
  step(10);
  send_purge_dones();
  settle(400);
  send_lock_rsp(MsgActiveAck, queued, 1);
  settle(400);
  acquire_every_register(8);
endtask

// a COUNT in every cycle around the tile reset that releases a writer leading readers
task automatic rw_reset_count_crossing();
  auto_purge = 1;
  for (int offset = -3; offset <= 3; offset++) begin
    int index;
    longint target;
    acquire(0, LockB, index);
    send_grant(index, 1'(offset & 1), 1'b0, 1);
    send_fwd(index, 10, 6, 2, 1, 0);
    settle(200);
    @(negedge clk);
    target = cyc + 10;
    send_count(index, offset + 3, 11, 2, 10 + offset);
    wait_cycle(target);
    tile_reset(2);
    settle(400);
  end
  auto_purge = 0;
endtask

task automatic test_rw_reset();
  manual_network();
  for (int policy = 0; policy < 2; policy++) begin
    rw_reset_writers(policy[0]);
    rw_reset_readers(policy[0]);
    rw_reset_abandoned(policy[0]);
  end
  rw_reset_count_crossing();
  csr.poison_policy = 0;
endtask

// random traffic with resets, in both lock modes when asked
task automatic test_random(int operations, bit both_modes = 0);
  logic [LockAddrW-1:0] locks[6];
  locks = '{LockA, LockB, LockC, LockC + 40'h8, LockA + 40'h100, 40'hff_ffff_fff8};
  set_operands();
  budget_checks = 0;
  req_stall_percent = $urandom_range(30, 0);
  rsp_stall_percent = $urandom_range(30, 0);
  csr.nack_backoff = 16'($urandom_range(40, 0));
  csr.poison_policy = $urandom_range(1, 0);
  rw_net = both_modes;
  for (int op = 0; op < operations; op++) begin
    int w;
    int pick;
    w = $urandom_range(NumWindows - 1, 0);
    pick = $urandom_range(99, 0);
    if (pick < 2) begin
      bit backoff;
      backoff = 0;
      foreach (mreg[i]) begin
        if (mreg[i].st == MBackoff) begin
          backoff = 1;
        end
      end
      if (backoff) begin
        hit("random_reset_in_backoff");
      end
      if (rec_active) begin
        hit("random_reset_in_recovery");
      end
      if (!read_busy) begin
        tile_reset($urandom_range(5, 1));
        // a second reset while the first one's recovery still runs
        if ($urandom_range(2, 0) == 0) begin
          step($urandom_range(12, 0));
          if (rec_active) begin
            hit("random_reset_in_recovery");
          end
          tile_reset($urandom_range(3, 1));
        end
        set_operands();
      end
    end else if (pick < 4) begin
      @(negedge clk);
      doorbell = 1'b1;
      @(negedge clk);
      doorbell = 1'b0;
    end else if (pick < 6) begin
      bit err;
      bus_write(PageIrqEnable, 64'($urandom_range(7, 0)), err);
    end else if (pick < 8) begin
      bit err;
      bus_write(PageIrqStatus, 64'($urandom_range(7, 0)), err);
    end else if (pick < 14) begin
      if (!read_busy) begin
        fork
          begin
            logic [DataW-1:0] data;
            bit err;
            bit aborted;
            logic [6:0] offset;
            offset = 7'($urandom_range(15, 0) * 8);
            bus_read(win_addr(w, offset), data, err, aborted);
          end
        join_none
      end
    end else if (pick < 20) begin
      wr(w, $urandom_range(1, 0) ? WinArg0 : WinArg1, {$urandom, $urandom}, 8'($urandom));
      wr(w, WinArg0, 64'($urandom_range(300, 0)));
    end else if (pick < 25) begin
      step($urandom_range(30, 1));
    end else begin
      logic [6:0] offset;
      logic [DataW-1:0] data;
      bit may_pass;
      may_pass = 0;
      foreach (mreg[i]) begin
        if (mreg[i].st inside {MReleasing, MAbandoned, MActivating}) begin
          may_pass = 1;
        end
      end
      data = {$urandom, $urandom};
      unique case (mwin[w].st)
        WHoldLock: offset = $urandom_range(9, 0) != 0 ? WinLockRel : WinAmo;
        WHoldRange: offset = WinRangeEnd;
        WCollecting: offset = $urandom_range(3, 0) != 0 ? WinRangeAdd : WinRangeBegin;
        WPending: offset = 7'(($urandom_range(7, 0) + 2) * 8);
        default: offset = 7'(($urandom_range(7, 0) + 2) * 8);
      endcase
      unique case (offset)
        WinLockAcq: begin
          data = DataW'(locks[$urandom_range(5, 0)]);
          if ($urandom_range(19, 0) == 0) begin
            data[2:0] = 3'($urandom_range(7, 1));
          end
          if (both_modes) begin
            data[CmdSharedBit] = 1'($urandom);
          end
        end
        WinLockRel: data = 64'($urandom_range(1, 0));
        WinAmo: begin
          data = 64'($urandom_range(NumSlices * SliceSyncBytes / 8, 0) * 8);
          data[CmdAmoOpLsb+:4] = 4'($urandom_range(11, 0));
          data[CmdSizeBit] = 1'($urandom);
          data[CmdWakeLsb+:2] = 2'($urandom);
        end
        WinWaitAddr: begin
          data = 64'($urandom_range(NumSlices * SliceSyncBytes / 4, 0) * 4);
          data[CmdSizeBit] = 1'($urandom);
        end
        WinRangeAdd: begin
          data = 64'($urandom_range(1000, 0));
          data[CmdDomainLsb+:DomainW] = 5'($urandom_range(NumSlices * DomainsPerSlice, 0));
          if (mwin[w].st == WCollecting && $urandom_range(3, 0) != 0) begin
            data[CmdDomainLsb+:DomainW] = 5'(mwin[w].domain);
          end
        end
        WinBarrier: begin
          data = 64'($urandom_range(NumSlices * BarriersPerSlice, 0));
          data[CmdMembersLsb+:MemberW] = 7'($urandom_range(NumTiles + 1, 0));
        end
        default: ;
      endcase
      // LOCK_ACQ is skipped when no register is FREE and one may start passing its lock on,
      // because a FWD or GRANT that lands while the write is on its way leaves NO_NEXT undecided.
      if (!(offset == WinLockAcq && free_regs() <= 0 && may_pass)) begin
        wr(w, offset, data, $urandom_range(9, 0) == 0 ? 8'($urandom) : 8'hff);
      end
    end
  end
  settle(4000);
  // drain every lock still held
  for (int w = 0; w < NumWindows; w++) begin
    if (mwin[w].st == WHoldLock) begin
      wr(w, WinLockRel, 0);
    end
  end
  settle(4000);
  report_states();
endtask

function automatic void report_states();
  foreach (mreg[i]) begin
    hit($sformatf("final_%s", mreg[i].st.name()));
  end
endfunction

function automatic void report_cover();
  foreach (cover_count[name]) begin
    $display("  cover %-40s %0d", name, cover_count[name]);
  end
endfunction

// cover points a directed test must reach, as one space-separated list
task automatic require_cover(string names);
  string name;
  name = "";
  for (int i = 0; i <= names.len(); i++) begin
    if (i == names.len() || names[i] == " ") begin
      if (name.len() != 0 && hits(name) == 0) begin
        report_cover();
        fail($sformatf("cover point %s not reached", name));
      end
      name = "";
    end else begin
      name = {name, names[i]};
    end
  end
endtask

task automatic run_test(string name);
  case (name)
    "smoke": begin
      test_smoke();
      require_cover("wait_read_complete next_waiting_to_held release_by_rel next_releasing_to_free_by_rel_done");
    end
    "fwd_orders": begin
      test_fwd_orders();
      require_cover("fwd_in_MWaiting fwd_in_MHeld fwd_after_rel_sent release_to_successor grant_after_fwd stat next_releasing_to_free_by_grant");
    end
    "nack": begin
      test_nack();
      require_cover("next_waiting_to_backoff next_backoff_to_waiting");
    end
    "refusals": begin
      test_refusals();
      require_cover("status_StDupLock status_StNoNext status_StNotHeld status_StMisuse launch_refused_WPending launch_refused_WHoldLock launch_without_strobe window_slverr page_slverr");
    end
    "stat": begin
      test_stat();
      require_cover("stat acquire_stalled_by_stat");
    end
    "backpressure": test_backpressure();
    "reset_release": begin
      test_reset_states(1'b0);
      require_cover("reset_in_MHeld reset_in_MWaiting reset_in_MBackoff reset_in_MReleasing next_abandoned_to_releasing next_abandoned_to_free_by_nack next_backoff_to_free reset_held_release_policy recovery_done");
    end
    "reset_poison": begin
      test_reset_states(1'b1);
      require_cover("reset_held_poison_policy recovery_done");
    end
    "reset_abandoned": begin
      test_reset_abandoned();
      require_cover("fwd_in_MAbandoned reset_in_MAbandoned next_backoff_to_free");
    end
    "generation": begin
      test_generation();
      require_cover("old_generation_dropped");
    end
    "window_ops": begin
      test_window_ops();
      require_cover("launch_refused_WHoldRange range_held range_abort window_rsp_MsgErrRsp window_rsp_MsgRangeRsp");
    end
    "wake_return": begin
      test_wake_return();
      require_cover("wake_one_returned wake_return answer_dropped_in_recovery");
    end
    "generation_bound": begin
      test_generation_bound();
      require_cover("reset_during_recovery wake_return");
    end
    "reset_in_recovery": begin
      test_reset_in_recovery();
      require_cover("reset_during_recovery next_abandoned_to_releasing recovery_done");
    end
    "backoff_reset": begin
      test_backoff_reset();
      require_cover("next_backoff_to_free backoff_resend_crossed_reset");
    end
    "reset_over_rst": test_reset_over_rst();
    "arg_reset": begin
      test_arg_reset();
      require_cover("arg_reset_by_rst arg_reset_by_tile_reset status_StMisuse recovery_done");
    end
    "lease": begin
      test_lease();
      require_cover("lease_expired");
    end
    "irq_wait": begin
      test_irq_wait();
      require_cover("wait_read_irq_release");
    end
    "self_handoff": begin
      test_self_handoff();
      require_cover("self_handoff");
    end
`ifdef AGENT_TILE
    "bursts": test_bursts();
`endif
    "random": begin
      test_random(3000);
      require_cover("random_reset_in_recovery random_reset_in_backoff");
    end
    "random_long": test_random(12000);
    "rw_reader": begin
      test_rw_reader();
`ifdef AGENT_TILE
      require_cover("held_read_budget_checked");
`endif
      require_cover("reader_pass_on_grant reader_pass_on_fwd_held reader_pass_on_fwd_releasing reader_freed_by_fwd reader_fwd_link_only reader_fwd_writer reader_release_with_successor reader_release_by_rel reader_clear_ignored reader_pass_sent self_handoff stat every_register_acquired");
    end
    "rw_activating": begin
      test_rw_activating();
      require_cover("active_next_cycle_checked writer_grants_readers_open writer_grants_readers_parked_count count_parked_in_MWaiting count_parked_in_MHeld count_parked_in_MAbandoned count_ends_activating count_while_active_open_owed activating_to_free_by_ack active_open active_count status_StNoNext every_register_acquired");
    end
    "rw_reset": begin
      test_rw_reset();
      require_cover("reset_in_MWaiting_writer reset_in_MBackoff_writer reset_in_MHeld_writer reset_in_MReleasing_writer reset_in_MAbandoned_writer reset_in_MActivating_writer reset_in_MWaiting_reader reset_in_MBackoff_reader reset_in_MHeld_reader reset_in_MReleasing_reader reset_in_MAbandoned_reader reset_with_active_owed reader_pass_on_abandoned_grant reader_abandoned_released count_parked_in_MAbandoned reset_held_poison_policy reset_held_release_policy recovery_done every_register_acquired");
    end
    "rw_random": begin
      test_random(3000, 1);
      require_cover("random_reset_in_recovery reader_pass_on_grant writer_grants_readers_open count_ends_activating activating_to_free_by_ack reader_release_with_successor rel_shared");
    end
    default: fail($sformatf("no test named %s", name));
  endcase
endtask
