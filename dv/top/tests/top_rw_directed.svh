`ifdef TOP_QLOCK

  function automatic bit rw_directed_known(string name);
    case (name)
      "top_rw_evict_reader_holds", "top_rw_poison_late_active", "top_rw_drain_through_home",
          "top_rw_group_order", "top_rw_launch_checks", "top_rw_all_readers",
          "top_rw_nack_both_modes", "top_rw_lease_readers", "top_rw_first_cycle",
          "top_rw_tile_reset_writer", "top_rw_tile_reset_reader":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic rw_directed_test(string name);
    case (name)
      "top_rw_evict_reader_holds": test_rw_evict_reader_holds();
      "top_rw_poison_late_active": test_rw_poison_late_active();
      "top_rw_drain_through_home": test_rw_drain_through_home();
      "top_rw_group_order": test_rw_group_order();
      "top_rw_launch_checks": test_rw_launch_checks();
      "top_rw_all_readers": test_rw_all_readers();
      "top_rw_nack_both_modes": test_rw_nack_both_modes();
      "top_rw_lease_readers": test_rw_lease_readers();
      "top_rw_first_cycle": test_rw_first_cycle();
      "top_rw_tile_reset_writer": test_rw_tile_reset(1'b0);
      "top_rw_tile_reset_reader": test_rw_tile_reset(1'b1);
      default: abort("unknown test");
    endcase
  endtask

  // long enough at zero load for every FWD, REL and ACTIVE of a step to arrive
  localparam int unsigned RwSettle = 60;

  typedef struct {
    logic [31:0] acq;
    logic [31:0] contended;
    logic [31:0] shared;
    logic [31:0] drain;
  } rw_counts_t;

  typedef struct {
    logic [3:0]           code;
    logic [5:0]           tile;
    logic [2:0]           slice;
    logic [LockAddrW-1:0] addr;
  } rw_record_t;

  // NACKs are not seen at the ports, so they are counted where top_lock_table takes them
  int unsigned rw_nacks[NumTiles] = '{default: 0};
  if (!Large && !Reduced) begin : g_rw_nacks
    for (genvar t = 0; t < NumTiles; t++) begin : g_tile
      always @(posedge clk) begin
        if (rst_n && g_small.u_dut.u_top.gen_node[t].agent_rsp_in_valid &&
            g_small.u_dut.u_top.gen_node[t].agent_rsp_in.hdr.mtype == MsgNack) begin
          rw_nacks[t]++;
        end
      end
    end
  end

  // window operations in either mode

  function automatic logic [AxiDataW-1:0] rw_acq_data(logic [LockAddrW-1:0] lock, bit shared);
    logic [AxiDataW-1:0] data = AxiDataW'(lock);
    data[CmdSharedBit] = shared;
    return data;
  endfunction

  function automatic logic [6:0] rw_holding(bit shared, bit poison);
    return {shared, 1'b1, poison, StOk};
  endfunction

  function automatic string rw_mode(bit shared);
    return shared ? "shared" : "exclusive";
  endfunction

  task automatic rw_launch(int unsigned t, int unsigned w, logic [LockAddrW-1:0] lock, bit shared);
    launch(t, w, WinLockAcq, rw_acq_data(lock, shared));
  endtask

  task automatic rw_status(int unsigned t, int unsigned w, output logic [6:0] status);
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    axi_read(t, reg_addr(w, WinStatus), data, resp);
    if (resp != AxiRespOkay) begin
      error($sformatf("tile %0d window %0d STATUS read answered %0d", t, w, resp));
    end
    status = data[6:0];
  endtask

  task automatic rw_wait_grant(int unsigned t, int unsigned w, output logic [6:0] status);
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    do begin
      axi_read(t, reg_addr(w, WinWait), data, resp);
      status = data[6:0];
    end while (status[3:0] == StPending);
  endtask

  task automatic rw_expect_grant(int unsigned t, int unsigned w, bit shared, bit poison,
                                 string what);
    logic [6:0] status;
    rw_wait_grant(t, w, status);
    if (status !== rw_holding(shared, poison)) begin
      error($sformatf("%s: tile %0d window %0d reads %0h, expected %0h (%s, poison %0d)", what, t,
                      w, status, rw_holding(shared, poison), rw_mode(shared), poison));
    end
  endtask

  task automatic rw_acquire(int unsigned t, int unsigned w, logic [LockAddrW-1:0] lock, bit shared,
                            bit poison, string what);
    rw_launch(t, w, lock, shared);
    rw_expect_grant(t, w, shared, poison, what);
  endtask

  task automatic rw_expect_status(int unsigned t, int unsigned w, logic [6:0] expected,
                                  string what);
    logic [6:0] status;
    rw_status(t, w, status);
    if (status !== expected) begin
      error($sformatf("%s: tile %0d window %0d reads %0h, expected %0h", what, t, w, status,
                      expected));
    end
  endtask

  task automatic rw_expect_pending(int unsigned t, int unsigned w, string what);
    rw_expect_status(t, w, 7'(StPending), what);
  endtask

  // counters and the error log

  task automatic rw_read_counts(int unsigned slice, output rw_counts_t counts);
    read_counter(slice, CntAcq, counts.acq);
    read_counter(slice, CntAcqContended, counts.contended);
    read_counter(slice, CntAcqShared, counts.shared);
    read_counter(slice, CntDrainGrant, counts.drain);
  endtask

  // a negative expectation leaves that counter unchecked
  task automatic rw_expect_counts(string what, int unsigned slice, rw_counts_t earlier, int acq,
                                  int contended, int shared, int drain);
    rw_counts_t after;
    int moved[4];
    int expected[4] = '{acq, contended, shared, drain};
    string names[4] = '{"ACQ", "ACQ_CONTENDED", "ACQ_SHARED", "DRAIN_GRANT"};
    rw_read_counts(slice, after);
    moved = '{int'(after.acq - earlier.acq), int'(after.contended - earlier.contended),
              int'(after.shared - earlier.shared), int'(after.drain - earlier.drain)};
    $display("%s: slice %0d ACQ +%0d, ACQ_CONTENDED +%0d, ACQ_SHARED +%0d, DRAIN_GRANT +%0d", what,
             slice, moved[0], moved[1], moved[2], moved[3]);
    for (int i = 0; i < 4; i++) begin
      if (expected[i] >= 0 && moved[i] != expected[i]) begin
        error($sformatf("%s: slice %0d %s moved by %0d, expected %0d", what, slice, names[i],
                        moved[i], expected[i]));
      end
    end
  endtask

  task automatic rw_read_log(output rw_record_t records[$], output int unsigned dropped);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    records.delete();
    csr_read(CsrErrLogStatus, status);
    dropped = status[15:8];
    for (int unsigned i = 0; i < status[7:0]; i++) begin
      rw_record_t record;
      csr_read(CsrErrLogData0, low);
      csr_read(CsrErrLogData1, high);
      record.addr = {high[7:0], low};
      record.slice = high[10:8];
      record.tile = high[16:11];
      record.code = high[20:17];
      records.push_back(record);
      csr_write(CsrErrLogPop, 0);
    end
  endtask

  task automatic rw_expect_log_empty(string what);
    logic [31:0] status;
    csr_read(CsrErrLogStatus, status);
    if (status[15:0] != 0) begin
      error($sformatf("%s: error log holds %0d records, %0d dropped, expected none", what,
                      status[7:0], status[15:8]));
    end
  endtask

  // tile reset with a given low time, waiting until the port answers again
  task automatic rw_tile_reset(int unsigned t, int unsigned length = 6);
    axi_result_t first;
    tile_reset_pulse(t, length, first);
  endtask

  // eight acquires on free locks, one per NEXT register, from a tile that was reset
  task automatic rw_eight_acquires(int unsigned t, bit shared, string what);
    logic [LockAddrW-1:0] locks[8];
    for (int unsigned k = 0; k < 8; k++) begin
      locks[k] = find_lock(k % NumSlices, -1, k, 40'hE0_0000);
      rw_launch(t, 8 + k, locks[k], shared);
    end
    for (int unsigned k = 0; k < 8; k++) begin
      rw_expect_grant(t, 8 + k, shared, 1'b0,
                      $sformatf("%s: acquire %0d after the reset", what, k));
    end
    for (int unsigned k = 0; k < 8; k++) lock_release(t, 8 + k);
  endtask

  // top_rw_drain_through_home

  task automatic test_rw_drain_through_home();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h51_0000);
    int unsigned readers[3] = '{2, 3, 4};
    rw_counts_t start;
    rw_counts_t earlier;
    axi_result_t released[3];
    axi_result_t woken;
    int unsigned wait_number;
    wait_init();
    u_model.set_lock_certain(lock);
    rw_read_counts(0, start);

    // writer to writer
    rw_acquire(0, 0, lock, 1'b0, 1'b0, "first writer");
    rw_launch(1, 0, lock, 1'b0);
    wait_cycles(RwSettle);
    rw_read_counts(0, earlier);
    lock_release(0, 0);
    rw_expect_grant(1, 0, 1'b0, 1'b0, "writer to writer");
    wait_cycles(50);
    rw_expect_counts("writer to writer", 0, earlier, 0, 0, 0, 0);

    // writer to reader, then reader to reader
    foreach (readers[i]) begin
      rw_launch(readers[i], 0, lock, 1'b1);
      wait_cycles(RwSettle);
    end
    rw_read_counts(0, earlier);
    lock_release(1, 0);
    foreach (readers[i]) rw_expect_grant(readers[i], 0, 1'b1, 1'b0, "reader group");
    wait_cycles(RwSettle);
    rw_expect_counts("writer to readers", 0, earlier, 0, 0, 0, 0);

    // the writer behind the group
    rw_launch(7, 0, lock, 1'b0);
    wait_cycles(RwSettle);
    rw_expect_counts("writer queued behind the group", 0, earlier, 1, 1, 0, 0);
    rw_read_counts(0, earlier);
    wait_number = post_read(7, reg_addr(0, WinWait));
    foreach (readers[i]) begin
      wait_result(post_write(readers[i], reg_addr(0, WinLockRel), 0), released[i]);
      if (i < 2) begin
        wait_cycles(RwSettle);
        if (results.exists(wait_number)) begin
          error($sformatf("writer granted after %0d of 3 reader releases", i + 1));
        end
      end
    end
    wait_result(wait_number, woken);
    if (woken.data[0][6:0] !== rw_holding(1'b0, 1'b0)) begin
      error($sformatf("drain writer WAIT returned %0h", woken.data[0][6:0]));
    end
    if (woken.r_first_valid_cycle <= released[2].w_last_cycle) begin
      error($sformatf("drain writer answered at %0d, not after the last LOCK_REL at %0d",
                      woken.r_first_valid_cycle, released[2].w_last_cycle));
    end
    $display("drain writer answered %0d cycles after the last reader's LOCK_REL",
             woken.r_first_valid_cycle - released[2].w_last_cycle);
    wait_cycles(50);
    rw_expect_counts("reader group to writer", 0, earlier, 0, 0, 0, 1);

    lock_release(7, 0);
    wait_cycles(RwSettle);
    rw_expect_counts("whole run", 0, start, 6, 5, 3, 1);
    u_model.check_drained();
  endtask

  // top_rw_group_order

  task automatic test_rw_group_order();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h52_0000);
    int unsigned tiles[7] = '{0, 2, 7, 8, 10, 13, 3};
    bit modes[7] = '{1, 1, 0, 1, 1, 0, 1};
    int unsigned numbers[7];
    axi_result_t launched[7];
    rw_counts_t start;
    wait_init();
    u_model.set_lock_certain(lock);
    rw_read_counts(0, start);
    rw_acquire(5, 0, lock, 1'b0, 1'b0, "holder");

    // R R W R R W R, one cycle apart
    for (int i = 0; i < 7; i++) begin
      numbers[i] = post_write(tiles[i], reg_addr(0, WinLockAcq), rw_acq_data(lock, modes[i]));
      @(posedge clk);
    end
    for (int i = 0; i < 7; i++) begin
      wait_result(numbers[i], launched[i]);
      if (launched[i].resp != AxiRespOkay) begin
        error($sformatf("launch %0d answered %0d", i, launched[i].resp));
      end
      if (i > 0 && (launched[i].w_last_cycle <= launched[i-1].w_last_cycle ||
                    hops(tiles[i], 0) < hops(tiles[i-1], 0))) begin
        error($sformatf("launch %0d (tile %0d, %0d hops) at %0d after %0d, order not certain", i,
                        tiles[i], hops(tiles[i], 0), launched[i].w_last_cycle,
                        launched[i-1].w_last_cycle));
      end
    end
    wait_cycles(RwSettle);
    foreach (tiles[i]) rw_expect_pending(tiles[i], 0, "queued behind the holder");

    // {R, R}
    lock_release(5, 0);
    rw_expect_grant(tiles[0], 0, 1'b1, 1'b0, "first group");
    rw_expect_grant(tiles[1], 0, 1'b1, 1'b0, "first group");
    wait_cycles(RwSettle);
    for (int i = 2; i < 7; i++) rw_expect_pending(tiles[i], 0, "behind the first group");
    lock_release(tiles[0], 0);
    wait_cycles(RwSettle);
    rw_expect_pending(tiles[2], 0, "writer with one reader still holding");

    // W
    lock_release(tiles[1], 0);
    rw_expect_grant(tiles[2], 0, 1'b0, 1'b0, "first writer");
    wait_cycles(RwSettle);
    for (int i = 3; i < 7; i++) rw_expect_pending(tiles[i], 0, "behind the first writer");

    // {R, R}
    lock_release(tiles[2], 0);
    rw_expect_grant(tiles[3], 0, 1'b1, 1'b0, "second group");
    rw_expect_grant(tiles[4], 0, 1'b1, 1'b0, "second group");
    wait_cycles(RwSettle);
    for (int i = 5; i < 7; i++) rw_expect_pending(tiles[i], 0, "behind the second group");
    lock_release(tiles[3], 0);
    lock_release(tiles[4], 0);

    // W
    rw_expect_grant(tiles[5], 0, 1'b0, 1'b0, "second writer");
    wait_cycles(RwSettle);
    rw_expect_pending(tiles[6], 0, "behind the second writer");

    // {R} and a reader that joins it without a release
    lock_release(tiles[5], 0);
    rw_expect_grant(tiles[6], 0, 1'b1, 1'b0, "last group");
    wait_cycles(RwSettle);
    rw_acquire(1, 0, lock, 1'b1, 1'b0, "reader joining the last group");
    rw_expect_status(tiles[6], 0, rw_holding(1'b1, 1'b0), "last group while a reader joins");

    // a reader behind a queued writer waits for it
    rw_launch(4, 0, lock, 1'b0);
    wait_cycles(RwSettle);
    rw_launch(6, 0, lock, 1'b1);
    wait_cycles(RwSettle);
    rw_expect_pending(4, 0, "writer behind the last group");
    rw_expect_pending(6, 0, "reader behind that writer");
    lock_release(tiles[6], 0);
    wait_cycles(RwSettle);
    rw_expect_pending(4, 0, "writer with one reader still holding");
    lock_release(1, 0);
    rw_expect_grant(4, 0, 1'b0, 1'b0, "third writer");
    wait_cycles(RwSettle);
    rw_expect_pending(6, 0, "reader behind the third writer");
    lock_release(4, 0);
    rw_expect_grant(6, 0, 1'b1, 1'b0, "reader after the third writer");
    lock_release(6, 0);

    wait_cycles(RwSettle);
    rw_expect_counts("group order", 0, start, 11, 9, 7, 3);
    u_model.check_drained();
  endtask

  // top_rw_evict_reader_holds

  task automatic test_rw_evict_reader_holds();
    int unsigned set = 91;
    logic [LockAddrW-1:0] locks[5];
    logic [LockAddrW-1:0] lock;
    rw_record_t records[$];
    int unsigned dropped;
    int unsigned nacks;
    for (int unsigned i = 0; i < 5; i++) locks[i] = find_lock(0, set, i, 40'h53_0000);
    lock = locks[0];
    wait_init();
    csr_write(CsrRecovery, 1);

    // a poisoned reader group whose TAIL has left
    rw_acquire(0, 0, lock, 1'b0, 1'b0, "writer");
    rw_launch(1, 0, lock, 1'b1);
    wait_cycles(RwSettle);
    rw_tile_reset(0);
    rw_expect_grant(1, 0, 1'b1, 1'b1, "reader behind the reset writer");
    wait_cycles(RwSettle);
    rw_acquire(2, 0, lock, 1'b1, 1'b1, "reader joining the poisoned group");
    lock_release(2, 0);
    wait_cycles(RwSettle);

    // the rest of the set, a fifth lock and a writer of L
    for (int unsigned i = 1; i < 4; i++) begin
      rw_acquire(7 + i, 0, locks[i], 1'b0, 1'b0, "filling the set");
    end
    nacks = rw_nacks[3];
    rw_launch(3, 0, locks[4], 1'b0);
    rw_launch(4, 0, lock, 1'b0);
    for (int unsigned poll = 0; poll < 8; poll++) begin
      wait_cycles(50);
      rw_expect_pending(3, 0, "fifth lock while a reader holds");
      rw_expect_pending(4, 0, "writer while a reader holds");
    end
    if (rw_nacks[3] - nacks < 2) begin
      error($sformatf("fifth lock NACKed %0d times", rw_nacks[3] - nacks));
    end
    if (rw_nacks[4] != 0) error("writer of a lock with an entry NACKed");
    rw_expect_log_empty("while a reader holds");

    // the writer gets the group's mark and the fifth lock still waits
    lock_release(1, 0);
    rw_expect_grant(4, 0, 1'b0, 1'b1, "writer behind the reader");
    for (int unsigned poll = 0; poll < 4; poll++) begin
      wait_cycles(50);
      rw_expect_pending(3, 0, "fifth lock while the writer holds");
    end
    rw_expect_log_empty("while the writer holds");

    // now idle and poisoned, L is evicted
    lock_release(4, 0, 1'b0);
    rw_expect_grant(3, 0, 1'b0, 1'b0, "fifth lock after the eviction");
    wait_cycles(20);
    rw_read_log(records, dropped);
    if (records.size() != 1 || dropped != 0) begin
      error($sformatf("%0d records and %0d dropped after the eviction, expected one",
                      records.size(), dropped));
    end
    foreach (records[i]) begin
      if (records[i].code != ErrPoisonEvicted || records[i].addr != lock ||
          records[i].slice != 0) begin
        error($sformatf("record code %0d addr %0h slice %0d, expected PoisonEvicted of %0h",
                        records[i].code, records[i].addr, records[i].slice, lock));
      end
    end

    // the mark went with the entry
    lock_release(3, 0);
    for (int unsigned i = 1; i < 4; i++) lock_release(7 + i, 0);
    wait_cycles(50);
    rw_acquire(6, 0, lock, 1'b0, 1'b0, "L after its eviction");
    lock_release(6, 0, 1'b1);
    csr_write(CsrRecovery, 0);
    wait_cycles(RwSettle);
    u_model.check_drained();
  endtask

  // top_rw_poison_late_active

  bit rw_flood_on = 1'b0;

  // Home grants of a reader into a group whose ACTIVE has not arrived are read at the decide
  // stage of slice 0, because the ports show the same grant whichever of the ACQ and the
  // ACTIVE reaches the home first.
  localparam int unsigned RwHomeNode = Cfg.slice_node[0].y * Cfg.mesh_x + Cfg.slice_node[0].x;
  int unsigned rw_open_grants = 0;
  if (!Large && !Reduced) begin : g_rw_open_grants
    logic                            decide;
    cmg_qlock_pkg::cmg_qlock_op_t    op;
    logic                            hit;
    cmg_qlock_pkg::cmg_qlock_entry_t entry;

    assign decide = g_small.u_dut.u_top.gen_node[RwHomeNode].gen_slice.u_slice.u_qlock_home
        .s2_valid_q;
    assign op = g_small.u_dut.u_top.gen_node[RwHomeNode].gen_slice.u_slice.u_qlock_home.s2_q;
    assign hit = |g_small.u_dut.u_top.gen_node[RwHomeNode].gen_slice.u_slice.u_qlock_home
        .u_decide.hit;
    assign entry = g_small.u_dut.u_top.gen_node[RwHomeNode].gen_slice.u_slice.u_qlock_home
        .u_decide.entry;

    // rule 3 with TAIL empty and a leader recorded
    always @(posedge clk) begin
      if (rst_n && decide && op.op == cmg_qlock_pkg::OpAcq && op.shared && hit &&
          entry.leader_valid && !entry.tail_valid) begin
        rw_open_grants++;
      end
    end
  end

  // one window's share of a flood of ADDs on one word of slice 0
  task automatic rw_flood_window(int unsigned t, int unsigned w);
    logic [AxiDataW-1:0] data = '0;
    logic [6:0] status;
    data[CmdAmoOpLsb+:4] = AmoAdd;
    data[CmdSizeBit] = 1'b1;
    while (rw_flood_on) begin
      launch(t, w, WinAmo, data);
      rw_wait_grant(t, w, status);
      if (status !== 7'(StOk)) begin
        error($sformatf("flood AMO of tile %0d window %0d ended %0h", t, w, status));
      end
    end
  endtask

  task automatic rw_flood_start(int unsigned flooders[$]);
    rw_flood_on = 1'b1;
    foreach (flooders[i]) begin
      set_gate(flooders[i], 1'b0, 0, 3, 1, 3);
      for (int unsigned w = 0; w < NumWindows; w++) begin
        fork
          automatic int unsigned tile = flooders[i];
          automatic int unsigned window = w;
          rw_flood_window(tile, window);
        join_none
      end
    end
  endtask

  task automatic rw_flood_stop();
    rw_flood_on = 1'b0;
    wait fork;
  endtask

  // T3 passes L to the reader T5 and its ACTIVE is held back by the flood, while T5 releases
  // and T6 joins
  task automatic rw_late_active_pass(logic [LockAddrW-1:0] lock, int unsigned flooders[$],
                                     int unsigned offset, bit reset_writer);
    string what = $sformatf("%s, T6 %0d cycles after T5's release",
                            reset_writer ? "reset writer" : "clearing writer", offset);
    bit poison = reset_writer;
    rw_acquire(3, 0, lock, 1'b0, !reset_writer, $sformatf("%s: writer", what));
    rw_launch(5, 0, lock, 1'b1);
    wait_cycles(RwSettle);
    rw_flood_start(flooders);
    wait_cycles(60);
    // the port of T3 reopens only behind the flood, so nothing here waits for it
    if (reset_writer) begin
      @(negedge clk);
      tile_rst_n[3] = 1'b0;
      repeat (2) @(posedge clk);
      @(negedge clk);
      tile_rst_n[3] = 1'b1;
    end else begin
      lock_release(3, 0, 1'b1);
    end
    rw_expect_grant(5, 0, 1'b1, poison, $sformatf("%s: T5", what));
    fork
      lock_release(5, 0);
      begin
        wait_cycles(offset);
        rw_launch(6, 0, lock, 1'b1);
      end
    join
    rw_expect_grant(6, 0, 1'b1, poison, $sformatf("%s: T6", what));
    rw_flood_stop();
    lock_release(6, 0);
    wait_cycles(RwSettle);
  endtask

  task automatic test_rw_poison_late_active();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h54_0000);
    int unsigned offsets[3] = '{0, 4, 10};
    int unsigned flooders[$];
    bit reached[2] = '{0, 0};
    wait_init();
    csr_write(CsrRecovery, 1);
    flooders.push_back(1);
    flooders.push_back(2);

    // step the flood and T6's launch until each pass grants T6 into the open group
    for (int unsigned step = 0; step < 6 && !(reached[0] && reached[1]); step++) begin
      if (step == 3) flooders.push_back(0);
      for (int unsigned pass = 0; pass < 2; pass++) begin
        int unsigned hits;
        hits = rw_open_grants;
        rw_late_active_pass(lock, flooders, offsets[step % 3], pass == 0);
        $display("%s pass, %0d flooding tiles, T6 %0d cycles after T5: %0d open-group grants",
                 pass == 0 ? "reset" : "clear", flooders.size(), offsets[step % 3],
                 rw_open_grants - hits);
        if (rw_open_grants != hits) reached[pass] = 1'b1;
      end
    end
    if (!reached[0]) error("no reset pass granted T6 into a group before its ACTIVE");
    if (!reached[1]) error("no clear pass granted T6 into a group before its ACTIVE");
    csr_write(CsrRecovery, 0);
    wait_cycles(RwSettle);
    u_model.check_drained();
  endtask

  // top_rw_launch_checks

  task automatic test_rw_launch_checks();
    logic [LockAddrW-1:0] shared_lock = find_lock(0, -1, 0, 40'h55_0000);
    logic [LockAddrW-1:0] exclusive_lock = find_lock(1, -1, 0, 40'h55_0000);
    logic [LockAddrW-1:0] release_lock = find_lock(0, -1, 1, 40'h55_0000);
    logic [LockAddrW-1:0] activate_lock = find_lock(0, -1, 2, 40'h55_0000);
    logic [LockAddrW-1:0] poison_lock = find_lock(0, -1, 3, 40'h55_0000);
    logic [6:0] dup = 7'(StDupLock);
    logic [6:0] misuse = 7'(StMisuse);
    logic [6:0] done = 7'(StOk);
    wait_init();

    // DUP_LOCK while holding in either mode
    rw_acquire(1, 0, shared_lock, 1'b1, 1'b0, "shared holder");
    rw_acquire(2, 0, exclusive_lock, 1'b0, 1'b0, "exclusive holder");
    for (int unsigned mode = 0; mode < 2; mode++) begin
      rw_launch(1, 1 + mode, shared_lock, mode[0]);
      rw_expect_status(1, 1 + mode, dup, $sformatf("%s acquire while holding shared",
                                                   rw_mode(mode[0])));
      rw_launch(2, 1 + mode, exclusive_lock, mode[0]);
      rw_expect_status(2, 1 + mode, dup, $sformatf("%s acquire while holding exclusive",
                                                   rw_mode(mode[0])));
    end

    // DUP_LOCK while waiting in either mode
    rw_launch(3, 0, shared_lock, 1'b0);
    rw_launch(4, 0, exclusive_lock, 1'b1);
    wait_cycles(50);
    for (int unsigned mode = 0; mode < 2; mode++) begin
      rw_launch(3, 1 + mode, shared_lock, mode[0]);
      rw_expect_status(3, 1 + mode, dup, $sformatf("%s acquire while waiting exclusive",
                                                   rw_mode(mode[0])));
      rw_launch(4, 1 + mode, exclusive_lock, mode[0]);
      rw_expect_status(4, 1 + mode, dup, $sformatf("%s acquire while waiting shared",
                                                   rw_mode(mode[0])));
    end
    rw_expect_pending(3, 0, "writer behind a reader");
    rw_expect_pending(4, 0, "reader behind a writer");

    // MISUSE ahead of DUP_LOCK, in both modes
    for (int unsigned mode = 0; mode < 2; mode++) begin
      rw_launch(1, 3 + mode, shared_lock | 40'h4, mode[0]);
      rw_expect_status(1, 3 + mode, misuse, $sformatf("unaligned %s acquire", rw_mode(mode[0])));
      rw_launch(5, 3 + mode, exclusive_lock | 40'h1, mode[0]);
      rw_expect_status(5, 3 + mode, misuse, $sformatf("unaligned %s acquire", rw_mode(mode[0])));
    end
    rw_expect_status(1, 0, rw_holding(1'b1, 1'b0), "shared holder after the refused launches");
    rw_expect_status(2, 0, rw_holding(1'b0, 1'b0), "exclusive holder after the refused launches");

    lock_release(1, 0, 1'b1);
    rw_expect_status(1, 0, done, "shared window after LOCK_REL");
    rw_expect_grant(3, 0, 1'b0, 1'b0, "writer after the reader");
    lock_release(2, 0);
    rw_expect_grant(4, 0, 1'b1, 1'b0, "reader after the writer");
    lock_release(3, 0);
    lock_release(4, 0);
    rw_expect_status(4, 0, done, "shared window after LOCK_REL");

    // a new acquire while the register is RELEASING, from the tile farthest from slice 0
    for (int unsigned mode = 0; mode < 2; mode++) begin
      int unsigned release_number;
      int unsigned acquire_number;
      axi_result_t released;
      axi_result_t acquired;
      rw_acquire(15, 0, release_lock, mode[0], 1'b0, "releasing holder");
      release_number = post_write(15, reg_addr(0, WinLockRel), 0);
      acquire_number = post_write(15, reg_addr(1, WinLockAcq), rw_acq_data(release_lock, mode[0]));
      wait_result(release_number, released);
      wait_result(acquire_number, acquired);
      if (acquired.w_last_cycle - released.w_last_cycle >= 2 * hops(15, 0) + 4) begin
        error($sformatf("acquire %0d cycles after the release, not while RELEASING",
                        acquired.w_last_cycle - released.w_last_cycle));
      end
      rw_expect_grant(15, 1, mode[0], 1'b0,
                      $sformatf("%s acquire while RELEASING", rw_mode(mode[0])));
      lock_release(15, 1);
      wait_cycles(50);
    end

    // a new acquire while the register is ACTIVATING
    for (int unsigned mode = 0; mode < 2; mode++) begin
      int unsigned release_number;
      int unsigned acquire_number;
      axi_result_t released;
      axi_result_t acquired;
      rw_acquire(12, 0, activate_lock, 1'b0, 1'b0, "writer ahead of a reader");
      rw_launch(13, 0, activate_lock, 1'b1);
      wait_cycles(RwSettle);
      release_number = post_write(12, reg_addr(0, WinLockRel), 0);
      acquire_number = post_write(12, reg_addr(1, WinLockAcq), rw_acq_data(activate_lock, mode[0]));
      wait_result(release_number, released);
      wait_result(acquire_number, acquired);
      if (acquired.w_last_cycle - released.w_last_cycle >= 2 * hops(12, 0) + 5) begin
        error($sformatf("acquire %0d cycles after the release, not while ACTIVATING",
                        acquired.w_last_cycle - released.w_last_cycle));
      end
      rw_expect_grant(13, 0, 1'b1, 1'b0, "reader granted by the writer");
      if (mode[0]) begin
        rw_expect_grant(12, 1, 1'b1, 1'b0, "shared acquire while ACTIVATING");
        lock_release(12, 1);
        lock_release(13, 0);
      end else begin
        wait_cycles(RwSettle);
        rw_expect_pending(12, 1, "exclusive acquire while ACTIVATING, behind the reader");
        lock_release(13, 0);
        rw_expect_grant(12, 1, 1'b0, 1'b0, "exclusive acquire while ACTIVATING");
        lock_release(12, 1);
      end
      wait_cycles(50);
    end

    // clear poison is ignored on a shared window
    csr_write(CsrRecovery, 1);
    rw_acquire(6, 0, poison_lock, 1'b0, 1'b0, "writer to be reset");
    rw_tile_reset(6);
    rw_acquire(7, 0, poison_lock, 1'b1, 1'b1, "reader of the poisoned lock");
    rw_launch(8, 0, poison_lock, 1'b0);
    wait_cycles(RwSettle);
    lock_release(7, 0, 1'b1);
    rw_expect_status(7, 0, done, "shared window after LOCK_REL with clear poison");
    rw_expect_grant(8, 0, 1'b0, 1'b1, "writer behind a reader that asked to clear");
    lock_release(8, 0, 1'b0);
    rw_acquire(9, 0, poison_lock, 1'b1, 1'b1, "reader of the kept entry");
    lock_release(9, 0, 1'b1);
    wait_cycles(50);
    rw_acquire(10, 0, poison_lock, 1'b0, 1'b1, "writer of the kept entry");
    lock_release(10, 0, 1'b1);
    wait_cycles(50);
    rw_acquire(11, 0, poison_lock, 1'b0, 1'b0, "writer after a clear");
    lock_release(11, 0);
    csr_write(CsrRecovery, 0);
    wait_cycles(RwSettle);
    u_model.check_drained();
  endtask

  // top_rw_all_readers

  task automatic test_rw_all_readers();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h56_0000);
    rw_counts_t start;
    int unsigned release_number;
    int unsigned acquire_number;
    axi_result_t result;
    wait_init();
    csr_write(CsrRecovery, 1);
    rw_acquire(0, 0, lock, 1'b0, 1'b0, "writer to be reset");
    rw_tile_reset(0);
    wait_cycles(50);
    rw_read_counts(0, start);

    rw_acquire(0, 0, lock, 1'b0, 1'b1, "writer of the poisoned lock");
    for (int unsigned t = 1; t < NumTiles; t++) begin
      rw_launch(t, 0, lock, 1'b1);
      wait_cycles(4);
    end
    wait_cycles(RwSettle);

    // T0 joins the group that its own release grants
    release_number = post_write(0, reg_addr(0, WinLockRel), 0);
    wait_result(release_number, result);
    acquire_number = post_write(0, reg_addr(1, WinLockAcq), rw_acq_data(lock, 1'b1));
    wait_result(acquire_number, result);
    for (int unsigned t = 1; t < NumTiles; t++) rw_expect_grant(t, 0, 1'b1, 1'b1, "reader");
    rw_expect_grant(0, 1, 1'b1, 1'b1, "releasing writer as a reader");
    for (int unsigned t = 0; t < NumTiles; t++) begin
      rw_expect_status(t, t == 0 ? 1 : 0, rw_holding(1'b1, 1'b1), "all sixteen hold");
    end

    lock_release(0, 1);
    for (int unsigned t = 1; t < NumTiles; t++) lock_release(t, 0);
    wait_cycles(RwSettle);
    rw_acquire(0, 0, lock, 1'b0, 1'b1, "writer after the group, from the kept entry");
    lock_release(0, 0, 1'b1);
    wait_cycles(50);
    rw_expect_counts("all readers", 0, start, 18, 15, 16, 0);
    csr_write(CsrRecovery, 0);
    u_model.check_drained();
  endtask

  // top_rw_nack_both_modes

  task automatic rw_timed_join(int unsigned t, logic [LockAddrW-1:0] lock, int unsigned backoff,
                               string what);
    axi_result_t launched;
    logic [6:0] status;
    longint unsigned latency;
    wait_result(post_write(t, reg_addr(0, WinLockAcq), rw_acq_data(lock, 1'b1)), launched);
    rw_wait_grant(t, 0, status);
    latency = cycle - launched.w_last_cycle;
    $display("%s: tile %0d granted %0d cycles after its W beat", what, t, latency);
    if (status !== rw_holding(1'b1, 1'b0)) begin
      error($sformatf("%s: tile %0d reads %0h", what, t, status));
    end
    if (latency >= backoff) error($sformatf("%s: %0d cycles, as if NACKed", what, latency));
  endtask

  task automatic test_rw_nack_both_modes();
    int unsigned set = 23;
    int unsigned backoff = 300;
    logic [LockAddrW-1:0] locks[6];
    rw_counts_t start;
    int unsigned fifth_tiles[2] = '{8, 9};
    bit fifth_modes[2] = '{1, 0};
    bit granted[2] = '{0, 0};
    for (int unsigned i = 0; i < 6; i++) locks[i] = find_lock(0, set, i, 40'h57_0000);
    wait_init();
    csr_write(CsrNackBackoff, backoff);
    rw_read_counts(0, start);

    // two writers and two reader groups whose TAIL has released
    rw_acquire(1, 0, locks[0], 1'b0, 1'b0, "writer");
    rw_acquire(2, 0, locks[1], 1'b0, 1'b0, "writer");
    rw_acquire(3, 0, locks[2], 1'b1, 1'b0, "reader");
    rw_acquire(4, 0, locks[2], 1'b1, 1'b0, "reader joining");
    lock_release(4, 0);
    rw_acquire(6, 0, locks[3], 1'b1, 1'b0, "reader");
    rw_acquire(7, 0, locks[3], 1'b1, 1'b0, "reader joining");
    lock_release(7, 0);
    wait_cycles(50);

    // a fifth and a sixth lock in each mode wait, and readers still join
    foreach (fifth_tiles[i]) rw_launch(fifth_tiles[i], 0, locks[4 + i], fifth_modes[i]);
    wait_cycles(50);
    rw_timed_join(10, locks[2], backoff, "reader joining a group in a full set");
    rw_timed_join(11, locks[3], backoff, "reader joining a group in a full set");
    for (int unsigned poll = 0; poll < 4; poll++) begin
      wait_cycles(backoff);
      foreach (fifth_tiles[i]) rw_expect_pending(fifth_tiles[i], 0, "lock of a full set");
    end
    foreach (fifth_tiles[i]) begin
      int unsigned t = fifth_tiles[i];
      $display("%s ACQ of a full set NACKed %0d times", rw_mode(fifth_modes[i]), rw_nacks[t]);
      if (rw_nacks[t] < 2) error($sformatf("%s ACQ of a full set NACKed %0d times",
                                           rw_mode(fifth_modes[i]), rw_nacks[t]));
    end
    for (int unsigned t = 10; t < 12; t++) begin
      if (rw_nacks[t] != 0) error($sformatf("joining reader %0d NACKed %0d times", t, rw_nacks[t]));
    end

    // each freed way goes to one of them
    for (int unsigned way = 0; way < 2; way++) begin
      int unsigned count = granted[0] + granted[1];
      lock_release(1 + way, 0);
      for (int unsigned poll = 0; poll < 30 && count == way; poll++) begin
        wait_cycles(25);
        foreach (fifth_tiles[i]) begin
          logic [6:0] status;
          if (granted[i]) continue;
          rw_status(fifth_tiles[i], 0, status);
          if (status[3:0] != StPending) begin
            granted[i] = 1'b1;
            if (status !== rw_holding(fifth_modes[i], 1'b0)) begin
              error($sformatf("lock of a full set, tile %0d reads %0h", fifth_tiles[i], status));
            end
          end
        end
        count = granted[0] + granted[1];
      end
      if (count != way + 1) error($sformatf("%0d of the waiting locks granted after %0d ways freed",
                                            count, way + 1));
    end

    foreach (fifth_tiles[i]) lock_release(fifth_tiles[i], 0);
    lock_release(3, 0);
    lock_release(10, 0);
    lock_release(6, 0);
    lock_release(11, 0);
    wait_cycles(RwSettle);
    rw_expect_counts("full set", 0, start, 10, 0, 7, 0);
    csr_write(CsrNackBackoff, 16);
    u_model.check_drained();
  endtask

  // top_rw_lease_readers

  longint unsigned rw_irq_rise[NumTiles];

  task automatic rw_watch_irq(int unsigned t, longint unsigned last_cycle);
    rw_irq_rise[t] = 0;
    while (cycle < last_cycle) begin
      @(posedge clk);
      if (irq[t] && rw_irq_rise[t] == 0) rw_irq_rise[t] = cycle;
    end
  endtask

  task automatic test_rw_lease_readers();
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h58_0000);
    longint unsigned limit = 400;
    longint unsigned late = limit + limit / 16 + 24;
    int unsigned readers[4] = '{1, 2, 3, 4};
    longint unsigned start_low[4];
    longint unsigned start_high[4];
    longint unsigned deadline;
    rw_record_t records[$];
    int unsigned dropped;
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    wait_init();
    csr_write(CsrLeaseLimit, 32'(limit));
    foreach (readers[i]) begin
      axi_write(readers[i], AxiAddrW'(PageIrqEnable), 64'(1 << IrqLease), resp);
    end

    // four readers, each lease timed from its own grant
    foreach (readers[i]) begin
      axi_result_t launched;
      axi_result_t polled;
      wait_result(post_write(readers[i], reg_addr(0, WinLockAcq), rw_acq_data(lock, 1'b1)),
                  launched);
      do begin
        wait_result(post_read(readers[i], reg_addr(0, WinWait)), polled);
      end while (polled.data[0][3:0] == StPending);
      if (polled.data[0][6:0] !== rw_holding(1'b1, 1'b0)) begin
        error($sformatf("leased reader %0d reads %0h", readers[i], polled.data[0][6:0]));
      end
      start_low[i] = launched.w_last_cycle;
      start_high[i] = polled.r_first_valid_cycle;
    end
    rw_launch(5, 0, lock, 1'b0);
    deadline = start_high[3] + late + 40;
    foreach (readers[i]) begin
      fork
        automatic int unsigned tile = readers[i];
        rw_watch_irq(tile, deadline);
      join_none
    end

    // the first reader leaves early and logs nothing
    wait_cycles(start_high[0] + 100 > cycle ? start_high[0] + 100 - cycle : 0);
    lock_release(readers[0], 0);
    wait fork;

    for (int i = 1; i < 4; i++) begin
      int unsigned t = readers[i];
      $display("reader %0d lease interrupt %0d cycles after its HOLDING read, window %0d to %0d", t,
               rw_irq_rise[t] - start_high[i], start_low[i] + limit, start_high[i] + late);
      if (rw_irq_rise[t] == 0) begin
        error($sformatf("reader %0d lease never expired", t));
      end else if (rw_irq_rise[t] < start_low[i] + limit ||
                   rw_irq_rise[t] > start_high[i] + late) begin
        error($sformatf("reader %0d lease expired at %0d, outside %0d to %0d", t, rw_irq_rise[t],
                        start_low[i] + limit, start_high[i] + late));
      end
    end
    if (rw_irq_rise[readers[0]] != 0) error("the reader that released early raised its interrupt");
    foreach (readers[i]) begin
      axi_read(readers[i], AxiAddrW'(PageIrqStatus), data, resp);
      if (data[IrqLease] != (i != 0)) begin
        error($sformatf("reader %0d IRQ_STATUS %0h", readers[i], data[IrqW-1:0]));
      end
    end
    rw_read_log(records, dropped);
    if (records.size() != 3 || dropped != 0) begin
      error($sformatf("%0d lease records and %0d dropped, expected 3", records.size(), dropped));
    end
    for (int i = 1; i < 4; i++) begin
      int found = 0;
      foreach (records[r]) begin
        if (records[r].code == ErrLeaseExpired && records[r].tile == readers[i] &&
            records[r].addr == lock && records[r].slice == 0) begin
          found++;
        end
      end
      if (found != 1) begin
        error($sformatf("%0d LeaseExpired records for reader %0d", found, readers[i]));
      end
    end

    // the writer waits until the readers release
    rw_expect_pending(5, 0, "writer behind expired readers");
    csr_write(CsrLeaseLimit, 0);
    for (int i = 1; i < 4; i++) begin
      lock_release(readers[i], 0);
      axi_write(readers[i], AxiAddrW'(PageIrqStatus), 64'(1 << IrqLease), resp);
    end
    rw_expect_grant(5, 0, 1'b0, 1'b0, "writer after the readers");
    lock_release(5, 0);
    wait_cycles(RwSettle);
    u_model.check_drained();
  endtask

  // top_rw_first_cycle

  task automatic test_rw_first_cycle();
    logic [LockAddrW-1:0] shared_lock = find_lock(0, 3, 0, 40'h59_0000);
    logic [LockAddrW-1:0] exclusive_lock = find_lock(1, 5, 0, 40'h59_0000);
    logic [LockAddrW-1:0] lock = find_lock(0, -1, 0, 40'h5A_0000);
    longint unsigned reset_end = cycle;
    int unsigned numbers[2];
    int unsigned tiles[2] = '{2, 12};
    bit modes[2] = '{1, 0};
    int unsigned number;
    axi_result_t result;

    // both launches at the first edge after rst_ni
    numbers[0] = post_write(tiles[0], reg_addr(0, WinLockAcq), rw_acq_data(shared_lock, 1'b1));
    numbers[1] = post_write(tiles[1], reg_addr(0, WinLockAcq), rw_acq_data(exclusive_lock, 1'b0));
    csr_write(CsrNackBackoff, 32'hffff);
    foreach (tiles[i]) begin
      logic [6:0] status;
      wait_result(numbers[i], result);
      if (result.resp != AxiRespOkay) begin
        error($sformatf("first-cycle launch answered %0d", result.resp));
      end
      rw_wait_grant(tiles[i], 0, status);
      $display("%s acquire from the first cycle granted %0d cycles after rst_ni", rw_mode(modes[i]),
               cycle - reset_end);
      if (status !== rw_holding(modes[i], 1'b0)) begin
        error($sformatf("%s acquire from the first cycle reads %0h", rw_mode(modes[i]), status));
      end
      if (cycle - reset_end < 128) error("granted before the lock-table sweep could end");
      if (rw_nacks[tiles[i]] != 0) error($sformatf("tile %0d NACKed during the sweep", tiles[i]));
    end
    foreach (tiles[i]) lock_release(tiles[i], 0);
    csr_write(CsrNackBackoff, 16);
    wait_init();

    // a reader reset while holding acquires again at the first edge after its reset
    csr_write(CsrRecovery, 1);
    rw_acquire(3, 0, lock, 1'b1, 1'b0, "reader to be reset");
    rw_acquire(4, 0, lock, 1'b1, 1'b0, "second reader");
    @(negedge clk);
    tile_rst_n[3] = 1'b0;
    repeat (8) @(posedge clk);
    number = post_write(3, reg_addr(1, WinLockAcq), rw_acq_data(lock, 1'b1));
    @(negedge clk);
    tile_rst_n[3] = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (!axi_req[3].aw_valid) begin
      error("LOCK_ACQ not presented at the first edge after the tile reset");
    end
    wait_result(number, result);
    if (result.aborted || result.resp != AxiRespOkay) begin
      error($sformatf("LOCK_ACQ after the tile reset answered %0d, aborted %0d", result.resp,
                      result.aborted));
    end
    rw_expect_grant(3, 1, 1'b1, 1'b0, "reader acquiring at the first edge after its reset");
    rw_expect_status(3, 0, 7'(StIdle), "window of the reset reader");
    lock_release(3, 1);
    lock_release(4, 0);
    wait_cycles(50);
    rw_acquire(6, 0, lock, 1'b0, 1'b0, "writer after a reader's reset");
    lock_release(6, 0);
    csr_write(CsrRecovery, 0);
    wait_cycles(RwSettle);
    u_model.check_drained();
  endtask

  // top_rw_tile_reset_writer and top_rw_tile_reset_reader

  // encodings of cmg_agent_next
  typedef enum logic [2:0] {
    RwNextFree,
    RwNextWaiting,
    RwNextBackoff,
    RwNextHeld,
    RwNextReleasing,
    RwNextAbandoned,
    RwNextActivating
  } rw_next_state_e;

  // The NEXT register states are read inside each tile agent in the cycle in which the
  // recovery sequence releases them, because WAITING and BACKOFF both read PENDING at the
  // ports, and RELEASING and ACTIVATING follow a LOCK_REL that has already ended.
  bit rw_reset_seen[NumTiles][8][2];
  int unsigned rw_reset_count[NumTiles] = '{default: 0};
  if (!Large && !Reduced) begin : g_rw_reset_states
    for (genvar t = 0; t < NumTiles; t++) begin : g_tile
      logic release_all;
      assign release_all = g_small.u_dut.u_top.gen_node[t].u_tile_agent.u_core.u_next
          .release_all_i;
      always @(posedge clk) begin
        if (rst_n && release_all) rw_reset_count[t] = rw_reset_count[t] + 1;
      end
      for (genvar i = 0; i < NumNext; i++) begin : g_next
        logic [2:0] state;
        logic       shared;
        assign state = g_small.u_dut.u_top.gen_node[t].u_tile_agent.u_core.u_next.regs_q[i].state;
        assign shared = g_small.u_dut.u_top.gen_node[t].u_tile_agent.u_core.u_next.regs_q[i]
            .shared;
        always @(posedge clk) begin
          if (rst_n && release_all) rw_reset_seen[t][state][shared] = 1'b1;
        end
      end
    end
  end

  function automatic void rw_clear_reset_states(int unsigned t);
    for (int s = 0; s < 8; s++) begin
      for (int m = 0; m < 2; m++) rw_reset_seen[t][s][m] = 1'b0;
    end
  endfunction

  // the tile reset, which must find a register of the tile in the given state and mode
  task automatic rw_reset_in_state(int unsigned t, rw_next_state_e state, bit reader, string what,
                                   int unsigned length = 6);
    int unsigned resets = rw_reset_count[t];
    string seen = "";
    rw_clear_reset_states(t);
    rw_tile_reset(t, length);
    if (Large || Reduced) begin
      error($sformatf("%s: register states at a tile reset are read only on the small build",
                      what));
      return;
    end
    if (rw_reset_count[t] != resets + 1) begin
      error($sformatf("%s: tile %0d reset released its registers %0d times", what, t,
                      rw_reset_count[t] - resets));
    end
    if (rw_reset_seen[t][state][reader]) begin
      $display("%s: tile %0d reset met a %s register %s", what, t, rw_mode(reader), state.name());
    end else begin
      for (int s = 1; s < 8; s++) begin
        for (int m = 0; m < 2; m++) begin
          rw_next_state_e found = rw_next_state_e'(s);
          if (rw_reset_seen[t][s][m]) begin
            seen = {seen, $sformatf(" %s %s", rw_mode(m[0]), found.name())};
          end
        end
      end
      error($sformatf("%s: tile %0d reset found no %s register %s, but%s", what, t, rw_mode(reader),
                      state.name(), seen == "" ? " only free ones" : seen));
    end
  endtask

  task automatic rw_reset_waiting(bit reader, bit policy, logic [LockAddrW-1:0] lock);
    string what = $sformatf("%s WAITING, policy %0d", rw_mode(reader), policy);
    bit poison = policy && !reader;
    rw_acquire(1, 0, lock, 1'b0, 1'b0, $sformatf("%s: holder", what));
    rw_launch(2, 0, lock, reader);
    wait_cycles(RwSettle);
    if (reader) begin
      rw_launch(4, 0, lock, 1'b1);
      wait_cycles(RwSettle);
    end
    rw_launch(3, 0, lock, reader ? 1'b0 : 1'b1);
    wait_cycles(RwSettle);
    rw_reset_in_state(2, RwNextWaiting, reader, what);
    lock_release(1, 0);
    if (reader) begin
      rw_expect_grant(4, 0, 1'b1, 1'b0, $sformatf("%s: reader behind the reset reader", what));
      wait_cycles(RwSettle);
      rw_expect_pending(3, 0, $sformatf("%s: writer behind the group", what));
      lock_release(4, 0);
      rw_expect_grant(3, 0, 1'b0, 1'b0, $sformatf("%s: writer behind the group", what));
      lock_release(3, 0);
    end else begin
      rw_expect_grant(3, 0, 1'b1, poison, $sformatf("%s: reader behind the reset writer", what));
      lock_release(3, 0);
    end
    wait_cycles(RwSettle);
    rw_acquire(4, 1, lock, 1'b0, poison, $sformatf("%s: next writer", what));
    lock_release(4, 1, 1'b1);
    wait_cycles(RwSettle);
    rw_eight_acquires(2, reader, what);
  endtask

  task automatic rw_reset_backoff(bit reader, bit policy, int unsigned set);
    string what = $sformatf("%s BACKOFF, policy %0d", rw_mode(reader), policy);
    int unsigned holders[4] = '{1, 3, 4, 6};
    logic [LockAddrW-1:0] locks[5];
    int unsigned nacks;
    for (int unsigned i = 0; i < 5; i++) locks[i] = find_lock(0, set, i, 40'h5B_0000);
    csr_write(CsrNackBackoff, 2000);
    foreach (holders[i]) begin
      rw_acquire(holders[i], 0, locks[i], 1'b0, 1'b0, $sformatf("%s: way", what));
    end
    nacks = rw_nacks[2];
    rw_launch(2, 0, locks[4], reader);
    wait_cycles(RwSettle);
    if (rw_nacks[2] == nacks) error($sformatf("%s: not NACKed before the reset", what));
    rw_reset_in_state(2, RwNextBackoff, reader, what);
    foreach (holders[i]) lock_release(holders[i], 0);
    wait_cycles(RwSettle);
    rw_acquire(7, 0, locks[4], 1'b0, 1'b0,
               $sformatf("%s: lock the reset tile had waited for", what));
    lock_release(7, 0);
    csr_write(CsrNackBackoff, 16);
    wait_cycles(RwSettle);
    rw_eight_acquires(2, reader, what);
  endtask

  task automatic rw_reset_held(bit reader, bit policy, logic [LockAddrW-1:0] lock);
    string what = $sformatf("%s HELD, policy %0d", rw_mode(reader), policy);
    bit poison = policy && !reader;
    rw_acquire(2, 0, lock, reader, 1'b0, $sformatf("%s: holder", what));
    if (reader) begin
      rw_acquire(4, 0, lock, 1'b1, 1'b0, $sformatf("%s: second reader", what));
      rw_launch(3, 0, lock, 1'b0);
    end else begin
      rw_launch(3, 0, lock, 1'b1);
    end
    wait_cycles(RwSettle);
    rw_reset_in_state(2, RwNextHeld, reader, what);
    if (reader) begin
      wait_cycles(RwSettle);
      rw_expect_pending(3, 0, $sformatf("%s: writer while a reader holds", what));
      lock_release(4, 0);
      rw_expect_grant(3, 0, 1'b0, 1'b0, $sformatf("%s: writer behind the group", what));
    end else begin
      rw_expect_grant(3, 0, 1'b1, poison, $sformatf("%s: reader behind the reset writer", what));
      wait_cycles(RwSettle);
      rw_launch(4, 0, lock, 1'b0);
      wait_cycles(RwSettle);
      lock_release(3, 0);
      rw_expect_grant(4, 0, 1'b0, poison, $sformatf("%s: writer behind the reader", what));
      lock_release(4, 0, 1'b1);
    end
    if (reader) lock_release(3, 0);
    wait_cycles(RwSettle);
    rw_eight_acquires(2, reader, what);
  endtask

  // the reset falls at a stepped offset after the LOCK_REL's B, with or without a successor
  // whose ACQ reaches the home ahead of the REL
  task automatic rw_reset_releasing(bit reader, bit policy, logic [LockAddrW-1:0] lock,
                                    int unsigned offset, bit successor);
    string what = $sformatf("%s RELEASING, policy %0d, offset %0d%s", rw_mode(reader), policy,
                            offset, successor ? ", successor" : "");
    rw_acquire(15, 0, lock, reader, 1'b0, $sformatf("%s: holder", what));
    fork
      lock_release(15, 0);
      if (successor) rw_launch(5, 0, lock, 1'b0);
    join
    wait_cycles(offset);
    rw_reset_in_state(15, RwNextReleasing, reader, what, 2);
    if (successor) begin
      rw_expect_grant(5, 0, 1'b0, 1'b0, $sformatf("%s: successor", what));
      lock_release(5, 0);
    end
    wait_cycles(RwSettle);
    rw_acquire(3, 0, lock, 1'b0, 1'b0, $sformatf("%s: next writer", what));
    lock_release(3, 0);
    wait_cycles(RwSettle);
    rw_eight_acquires(15, reader, what);
  endtask

  task automatic rw_reset_abandoned(bit reader, bit policy, logic [LockAddrW-1:0] lock);
    string what = $sformatf("%s ABANDONED, policy %0d", rw_mode(reader), policy);
    bit poison = policy && !reader;
    rw_acquire(1, 0, lock, 1'b0, 1'b0, $sformatf("%s: holder", what));
    rw_launch(2, 0, lock, reader);
    wait_cycles(RwSettle);
    rw_launch(3, 0, lock, !reader);
    wait_cycles(RwSettle);
    rw_reset_in_state(2, RwNextWaiting, reader, what);
    wait_cycles(20);
    rw_reset_in_state(2, RwNextAbandoned, reader, what);
    lock_release(1, 0);
    rw_expect_grant(3, 0, !reader, poison, $sformatf("%s: waiter behind the reset tile", what));
    lock_release(3, 0);
    wait_cycles(RwSettle);
    rw_acquire(4, 0, lock, 1'b0, poison, $sformatf("%s: next writer", what));
    lock_release(4, 0, 1'b1);
    wait_cycles(RwSettle);
    rw_eight_acquires(2, reader, what);
  endtask

  // a writer that has granted a reader is reset before the ACTIVE_ACK, and when a writer
  // behind reaches the home ahead of the ACTIVE, the group's size comes back by COUNT
  task automatic rw_reset_activating(bit policy, logic [LockAddrW-1:0] lock, int unsigned offset,
                                     bit count);
    string what = $sformatf("exclusive ACTIVATING, policy %0d, offset %0d%s", policy, offset,
                            count ? ", COUNT" : "");
    rw_acquire(12, 0, lock, 1'b0, 1'b0, $sformatf("%s: holder", what));
    rw_launch(13, 0, lock, 1'b1);
    wait_cycles(RwSettle);
    fork
      lock_release(12, 0);
      if (count) rw_launch(6, 0, lock, 1'b0);
    join
    wait_cycles(offset);
    rw_reset_in_state(12, RwNextActivating, 1'b0, what, 2);
    rw_expect_grant(13, 0, 1'b1, 1'b0, $sformatf("%s: reader", what));
    if (!count) begin
      wait_cycles(RwSettle);
      rw_launch(6, 0, lock, 1'b0);
    end
    wait_cycles(RwSettle);
    rw_expect_pending(6, 0, $sformatf("%s: writer behind the reader", what));
    lock_release(13, 0);
    rw_expect_grant(6, 0, 1'b0, 1'b0, $sformatf("%s: writer behind the reader", what));
    lock_release(6, 0);
    wait_cycles(RwSettle);
    rw_eight_acquires(12, 1'b0, what);
  endtask

  task automatic test_rw_tile_reset(bit reader);
    int unsigned offsets[2] = '{0, 6};
    int unsigned index = 0;
    wait_init();
    for (int unsigned policy = 0; policy < 2; policy++) begin
      csr_write(CsrRecovery, policy);
      rw_reset_waiting(reader, policy[0], find_lock(0, -1, index++, 40'h5C_0000));
      rw_reset_backoff(reader, policy[0], 40 + policy);
      rw_reset_held(reader, policy[0], find_lock(0, -1, index++, 40'h5C_0000));
      foreach (offsets[i]) begin
        for (int unsigned successor = 0; successor < 2; successor++) begin
          rw_reset_releasing(reader, policy[0], find_lock(0, -1, index++, 40'h5C_0000),
                             offsets[i], successor[0]);
        end
      end
      rw_reset_abandoned(reader, policy[0], find_lock(0, -1, index++, 40'h5C_0000));

      // a reader never enters ACTIVATING
      if (!reader) begin
        foreach (offsets[i]) begin
          for (int unsigned count = 0; count < 2; count++) begin
            rw_reset_activating(policy[0], find_lock(0, -1, index++, 40'h5C_0000), offsets[i],
                                count[0]);
          end
        end
      end
    end
    csr_write(CsrRecovery, 0);
    wait_cycles(RwSettle);
    u_model.check_drained();
  endtask

`endif
