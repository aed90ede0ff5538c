`ifdef TOP_QLOCK

  // last rising edge of each wake_o
  longint unsigned latency_wake_rise[NumTiles] = '{default: 0};
  logic latency_wake_before[NumTiles] = '{default: 1'b0};

  always @(posedge clk) begin
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (wake[t] && !latency_wake_before[t]) latency_wake_rise[t] = cycle;
      latency_wake_before[t] = wake[t];
    end
  end

  // helpers

  function automatic logic [AxiDataW-1:0] latency_acquire_data(logic [LockAddrW-1:0] lock,
                                                               bit shared);
    logic [AxiDataW-1:0] data = AxiDataW'(lock);
    data[CmdSharedBit] = shared;
    return data;
  endfunction

  function automatic void latency_report(string row, string tiles, string hop_counts,
                                         longint cycles, longint limit, string extra = "");
    $display("rw latency %s tiles %s hops %s cycles %0d limit %0d%s", row, tiles, hop_counts,
             cycles, limit, extra);
    if (cycles > limit) begin
      error($sformatf("rw latency %s tiles %s%s: %0d cycles, limit %0d", row, tiles, extra, cycles,
                      limit));
    end
  endfunction

  function automatic void latency_check_grant(int unsigned t, string row,
                                              logic [AxiDataW-1:0] data, bit shared);
    logic [6:0] expected = {shared, 1'b1, 1'b0, StOk};
    if (data[6:0] !== expected) begin
      error($sformatf("rw latency %s: tile %0d WAIT returned %0h, expected %0h", row, t, data,
                      expected));
    end
  endfunction

  function automatic void latency_check_write(int unsigned t, axi_result_t result);
    if (result.resp !== AxiRespOkay) begin
      error($sformatf("tile %0d launch answered %0d", t, result.resp));
    end
  endfunction

  function automatic void latency_setup_missed(string row, string what);
    error($sformatf("rw latency %s: setup missed, %s", row, what));
  endfunction

  task automatic latency_wait_until(longint unsigned at);
    while (cycle < at) @(posedge clk);
  endtask

  // a release's REL and REL_DONE, h from the releasing tile to the home
  task automatic latency_settle(int unsigned h = Large ? 12 : 4);
    wait_cycles(4 * h + 16);
  endtask

  task automatic latency_launch(int unsigned t, int unsigned w, logic [AxiDataW-1:0] data,
                                logic [6:0] offset, output axi_result_t result);
    wait_result(post_write(t, reg_addr(w, offset), data), result);
    latency_check_write(t, result);
  endtask

  task automatic latency_hold(int unsigned t, int unsigned w, logic [LockAddrW-1:0] lock,
                              bit shared);
    axi_result_t result;
    latency_launch(t, w, latency_acquire_data(lock, shared), WinLockAcq, result);
    wait_result(post_read(t, reg_addr(w, WinWait)), result);
    latency_check_grant(t, "setup", result.data[0], shared);
  endtask

  // A measurement ends at wake_o, or at RVALID of the WAIT read when the grant comes before the
  // gate has closed. Both are two cycles after the GRANT ejection.
  task automatic latency_wait_end(int unsigned t, int unsigned wait_number, longint unsigned since,
                                  output longint unsigned at, output axi_result_t result);
    wait_result(wait_number, result);
    at = result.r_first_valid_cycle;
    if (latency_wake_rise[t] > since && latency_wake_rise[t] < at) at = latency_wake_rise[t];
  endtask

  // uncontended acquire, ended by RVALID of the WAIT read issued after the B
  task automatic latency_acquire_one(string row, int unsigned t, int unsigned w,
                                     logic [LockAddrW-1:0] lock, bit shared);
    axi_result_t write_result;
    axi_result_t read_result;
    int unsigned h = hops(t, slice_of(lock));
    latency_launch(t, w, latency_acquire_data(lock, shared), WinLockAcq, write_result);
    wait_result(post_read(t, reg_addr(w, WinWait)), read_result);
    latency_report(row, $sformatf("%0d", t), $sformatf("%0d", h),
                   read_result.r_first_valid_cycle - write_result.w_last_cycle, 4 * h + 12);
    latency_check_grant(t, row, read_result.data[0], shared);
  endtask

  // acquire

  // Readers join a group that T0 holds and keep holding, so that every join after the first also
  // sends a link-only FWD to the previous joiner.
  task automatic latency_joins(logic [LockAddrW-1:0] lock, int writer, int unsigned joiners[$]);
    string row = writer < 0 ? "join_home" : "join_writer";
    int unsigned home = slice_of(lock);
    axi_result_t result;
    longint unsigned group_grant;

    if (writer < 0) begin
      latency_launch(0, 1, latency_acquire_data(lock, 1'b1), WinLockAcq, result);
      wait_result(post_read(0, reg_addr(1, WinWait)), result);
    end else begin
      int unsigned wait_number;
      latency_hold(writer, 2, lock, 1'b0);
      latency_launch(0, 1, latency_acquire_data(lock, 1'b1), WinLockAcq, result);
      wait_number = post_read(0, reg_addr(1, WinWait));
      latency_wait_until(result.w_last_cycle + 2 * (hops(0, home) + hops(writer, home)) + 16);
      lock_release(writer, 2);
      wait_result(wait_number, result);
    end
    latency_check_grant(0, row, result.data[0], 1'b1);
    group_grant = result.r_first_valid_cycle;

    // the group's ACTIVE has been taken long before
    latency_wait_until(group_grant + 200);
    foreach (joiners[i]) begin
      latency_acquire_one(row, joiners[i], 2, lock, 1'b1);
      wait_cycles(2 * (Large ? 12 : 4) + 8);
    end

    foreach (joiners[i]) lock_release(joiners[i], 2);
    lock_release(0, 1);
    latency_settle();
  endtask

  // The large build takes one pair of tile and slice for each hop count from 0 to 12, rotating
  // over the slices, because every tile to every slice would be 1,024 acquires there.
  function automatic void latency_acquire_pairs(output int unsigned tiles[$],
                                                output int unsigned slices[$]);
    tiles.delete();
    slices.delete();
    if (!Large) begin
      for (int unsigned t = 0; t < NumTiles; t++) begin
        for (int unsigned s = 0; s < NumSlices; s++) begin
          tiles.push_back(t);
          slices.push_back(s);
        end
      end
      return;
    end
    for (int unsigned h = 0; h <= 12; h++) begin
      bit found = 1'b0;
      for (int unsigned k = 0; k < NumSlices && !found; k++) begin
        int unsigned s = (h + k) % NumSlices;
        for (int unsigned i = 0; i < NumTiles && !found; i++) begin
          int unsigned t = (i + 7 * h) % NumTiles;
          if (hops(t, s) == h) begin
            tiles.push_back(t);
            slices.push_back(s);
            found = 1'b1;
          end
        end
      end
    end
  endfunction

  // every other tile on the small build, and one tile per hop count to slice 0 on the large
  function automatic void latency_joiners(output int unsigned joiners[$]);
    joiners.delete();
    for (int unsigned h = 0; h <= 12; h++) begin
      for (int unsigned t = 1; t < NumTiles; t++) begin
        if (hops(t, 0) == h) begin
          joiners.push_back(t);
          if (Large) break;
        end
      end
    end
  endfunction

  // Locks stay held until the end of each pass, so that no release is in flight during a
  // measurement. A tile holds at most 8 of them.
  task automatic latency_acquire_test();
    int unsigned tiles[$];
    int unsigned slices[$];
    int unsigned joiners[$];
    int unsigned lock_index = 0;
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) set_gate(t, 1'b0, 0, 0, 1, 1);
    latency_acquire_pairs(tiles, slices);
    latency_joiners(joiners);

    for (int unsigned mode = 0; mode < 2; mode++) begin
      int unsigned used[int unsigned];
      int unsigned windows[$];
      foreach (tiles[i]) begin
        int unsigned w = used.exists(tiles[i]) ? used[tiles[i]] : 0;
        used[tiles[i]] = w + 1;
        windows.push_back(w);
        latency_acquire_one(mode != 0 ? "acquire_shared" : "acquire_exclusive", tiles[i], w,
                            find_lock(slices[i], -1, lock_index++), mode != 0);
      end
      foreach (tiles[i]) lock_release(tiles[i], windows[i]);
      latency_settle();
    end

    latency_joins(find_lock(0, -1, lock_index++), -1, joiners);
    latency_joins(find_lock(0, -1, lock_index++), NumTiles - 1, joiners);
  endtask

  // handoff

  task automatic latency_writer_handoff(int unsigned holder, int unsigned waiter,
                                        logic [LockAddrW-1:0] lock, bit shared);
    string row = shared ? "writer_reader" : "writer_writer";
    int unsigned home = slice_of(lock);
    int unsigned h = tile_hops(holder, waiter);
    axi_result_t acquire_result;
    axi_result_t release_result;
    axi_result_t wait_data;
    int unsigned wait_number;
    longint unsigned end_cycle;

    set_gate(waiter, 1'b1, 0, 1, 1, 1);
    latency_hold(holder, 0, lock, 1'b0);
    latency_launch(waiter, 1, latency_acquire_data(lock, shared), WinLockAcq, acquire_result);
    wait_number = post_read(waiter, reg_addr(1, WinWait));

    // gated, and the FWD has long reached the holder
    wait_frozen(waiter);
    latency_wait_until(acquire_result.w_last_cycle + 2 * (hops(waiter, home) + hops(holder, home)) +
                       16);
    latency_launch(holder, 0, 0, WinLockRel, release_result);
    latency_wait_end(waiter, wait_number, release_result.w_last_cycle, end_cycle, wait_data);
    latency_report(row, $sformatf("%0d %0d", holder, waiter), $sformatf("%0d", h),
                   end_cycle - release_result.w_last_cycle, 2 * h + 10);
    latency_check_grant(waiter, row, wait_data.data[0], shared);

    lock_release(waiter, 1);
    set_gate(waiter, 1'b0, 0, 0, 1, 1);
    latency_settle(hops(waiter, home));
  endtask

  // both readers gated behind a writer on a third tile
  task automatic latency_reader_handoff(int unsigned first, int unsigned second,
                                        int unsigned writer, logic [LockAddrW-1:0] lock);
    int unsigned home = slice_of(lock);
    int unsigned h = tile_hops(first, second);
    int unsigned setup = 2 * (hops(first, home) + hops(second, home)) + 14;
    axi_result_t first_acquire;
    axi_result_t second_acquire;
    axi_result_t release_result;
    axi_result_t first_data;
    axi_result_t second_data;
    int unsigned first_wait;
    int unsigned second_wait;
    longint unsigned first_end;
    longint unsigned second_end;

    set_gate(first, 1'b1, 0, 1, 1, 1);
    set_gate(second, 1'b1, 0, 1, 1, 1);
    latency_hold(writer, 0, lock, 1'b0);
    latency_launch(first, 1, latency_acquire_data(lock, 1'b1), WinLockAcq, first_acquire);
    first_wait = post_read(first, reg_addr(1, WinWait));

    // the first ACQ must reach the home before the second is launched
    latency_wait_until(first_acquire.w_last_cycle + 2 * hops(first, home) + 8);
    latency_launch(second, 1, latency_acquire_data(lock, 1'b1), WinLockAcq, second_acquire);
    second_wait = post_read(second, reg_addr(1, WinWait));
    wait_frozen(first);
    wait_frozen(second);

    latency_wait_until(second_acquire.w_last_cycle + 100);
    latency_launch(writer, 0, 0, WinLockRel, release_result);
    latency_wait_end(first, first_wait, release_result.w_last_cycle, first_end, first_data);
    latency_wait_end(second, second_wait, release_result.w_last_cycle, second_end, second_data);
    latency_report("reader_reader", $sformatf("%0d %0d", first, second), $sformatf("%0d", h),
                   longint'(second_end) - longint'(first_end), 2 * h + 10);
    latency_check_grant(first, "reader_reader", first_data.data[0], 1'b1);
    latency_check_grant(second, "reader_reader", second_data.data[0], 1'b1);
    if (first_end < second_acquire.w_last_cycle + setup) begin
      latency_setup_missed("reader_reader", $sformatf(
                           "second LOCK_ACQ %0d cycles before the first wake, %0d needed",
                           first_end - second_acquire.w_last_cycle, setup));
    end

    lock_release(first, 1);
    lock_release(second, 1);
    set_gate(first, 1'b0, 0, 0, 1, 1);
    set_gate(second, 1'b0, 0, 0, 1, 1);
    latency_settle(hops(first, home) > hops(second, home) ? hops(first, home) : hops(second, home));
  endtask

  task automatic latency_handoff_test();
    int unsigned pairs[$] = '{0, 1, 1, 0, 0, 2, 3, 1, 0, 3, 12, 15, 0, 7, 15, 8, 0, 11, 14, 3, 0,
                              15, 15, 0, 5, 10, 10, 5};
    int unsigned reader_pairs[$] = '{1, 2, 5, 10, 0, 15, 3, 12};
    int unsigned lock_index = 0;
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) set_gate(t, 1'b0, 0, 0, 1, 1);
    if (Large) begin
      pairs.push_back(0);
      pairs.push_back(63);
      pairs.push_back(63);
      pairs.push_back(0);
      reader_pairs = {reader_pairs, 27, 28, 0, 63, 7, 56};
    end

    for (int unsigned mode = 0; mode < 2; mode++) begin
      for (int unsigned p = 0; p + 1 < pairs.size(); p += 2) begin
        logic [LockAddrW-1:0] lock = find_lock(lock_index % NumSlices, -1, lock_index);
        lock_index++;
        latency_writer_handoff(pairs[p], pairs[p+1], lock, mode != 0);
      end
    end

    // tile 6 is in no reader pair
    for (int unsigned p = 0; p + 1 < reader_pairs.size(); p += 2) begin
      latency_reader_handoff(reader_pairs[p], reader_pairs[p+1], 6, find_lock(0, -1, lock_index++));
    end
  endtask

  // drain

  // the leader grants the group, and the last reader's REL drains it to the writer
  task automatic latency_drain(int unsigned reader, int unsigned writer, int unsigned leader,
                               int unsigned others[$], logic [LockAddrW-1:0] lock);
    string row = others.size() == 0 ? "drain_one" : "drain_three";
    int unsigned home = slice_of(lock);
    int unsigned h1 = hops(reader, home);
    int unsigned h2 = hops(writer, home);
    int unsigned members[$] = {reader, others};
    int unsigned wait_numbers[$];
    axi_result_t result;
    axi_result_t leader_release;
    axi_result_t writer_acquire;
    axi_result_t last_release;
    int unsigned writer_wait;
    longint unsigned group_grant = 0;
    longint unsigned release_at;
    longint unsigned end_cycle;

    set_gate(writer, 1'b1, 0, 1, 1, 1);
    latency_hold(leader, 0, lock, 1'b0);
    foreach (members[i]) begin
      latency_launch(members[i], 1, latency_acquire_data(lock, 1'b1), WinLockAcq, result);
      wait_numbers.push_back(post_read(members[i], reg_addr(1, WinWait)));
      latency_wait_until(result.w_last_cycle + 2 * (hops(members[i], home) + hops(leader, home)) +
                         16);
    end
    latency_launch(leader, 0, 0, WinLockRel, leader_release);
    foreach (members[i]) begin
      wait_result(wait_numbers[i], result);
      latency_check_grant(members[i], row, result.data[0], 1'b1);
      if (group_grant == 0 || result.r_first_valid_cycle < group_grant) begin
        group_grant = result.r_first_valid_cycle;
      end
    end

    // the writer queues behind the group once its ACTIVE is in
    latency_wait_until(group_grant + 100);
    latency_launch(writer, 1, latency_acquire_data(lock, 1'b0), WinLockAcq, writer_acquire);
    writer_wait = post_read(writer, reg_addr(1, WinWait));
    wait_frozen(writer);
    release_at = writer_acquire.w_last_cycle + 2 * h2 + 24;
    foreach (others[i]) begin
      latency_launch(others[i], 1, 0, WinLockRel, result);
      if (result.w_last_cycle + 2 * hops(others[i], home) + 24 > release_at) begin
        release_at = result.w_last_cycle + 2 * hops(others[i], home) + 24;
      end
    end

    // the ACTIVE(open) leaves the leader 3 cycles after its LOCK_REL W beat
    if (leader_release.w_last_cycle + 2 * hops(leader, home) + 205 > release_at) begin
      release_at = leader_release.w_last_cycle + 2 * hops(leader, home) + 205;
    end
    latency_wait_until(release_at);
    latency_launch(reader, 1, 0, WinLockRel, last_release);
    latency_wait_end(writer, writer_wait, last_release.w_last_cycle, end_cycle, result);
    latency_report(row, $sformatf("%0d %0d", reader, writer), $sformatf("%0d %0d", h1, h2),
                   end_cycle - last_release.w_last_cycle, 2 * (h1 + h2) + 12);
    latency_check_grant(writer, row, result.data[0], 1'b0);

    lock_release(writer, 1);
    set_gate(writer, 1'b0, 0, 0, 1, 1);
    latency_settle(hops(writer, home));
  endtask

  task automatic latency_drain_test();
    int unsigned pairs[$] = Large ? '{63, 56, 9, 63, 0, 7} : '{15, 0, 5, 15, 0, 5};
    int unsigned others[$] = Large ? '{20, 33} : '{6, 9};
    int unsigned lock_index = 0;
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) set_gate(t, 1'b0, 0, 0, 1, 1);

    // tile 3 leads, and it and the other readers are in no pair
    for (int unsigned p = 0; p + 1 < pairs.size(); p += 2) begin
      int unsigned none[$];
      latency_drain(pairs[p], pairs[p+1], 3, none, find_lock(0, -1, lock_index++));
      latency_drain(pairs[p], pairs[p+1], 3, others, find_lock(0, -1, lock_index++));
    end
  endtask

  // crossing

  typedef struct {
    longint unsigned leader_release;
    longint unsigned reader_release;
    longint unsigned writer_acquire;
    longint unsigned writer_end;
  } latency_crossing_t;

  // The reader queues behind the leader, and the writer's LOCK_ACQ W beat is placed offset cycles
  // after the leader's LOCK_REL W beat. The reader releases as soon as it is granted.
  task automatic latency_crossing_run(int unsigned leader, int unsigned reader,
                                      int unsigned writer, int offset,
                                      logic [LockAddrW-1:0] lock,
                                      output latency_crossing_t times);
    int unsigned home = slice_of(lock);
    axi_result_t reader_acquire;
    axi_result_t result;
    int unsigned reader_wait;
    int unsigned writer_wait;

    set_gate(writer, 1'b1, 0, 1, 1, 1);
    latency_hold(leader, 0, lock, 1'b0);
    latency_launch(reader, 1, latency_acquire_data(lock, 1'b1), WinLockAcq, reader_acquire);
    reader_wait = post_read(reader, reg_addr(1, WinWait));
    latency_wait_until(reader_acquire.w_last_cycle + 2 * (hops(reader, home) + hops(leader, home)) +
                       16);

    fork
      begin
        axi_result_t leader_result;
        if (offset < 0) wait_cycles(-offset);
        latency_launch(leader, 0, 0, WinLockRel, leader_result);
        times.leader_release = leader_result.w_last_cycle;
      end
      begin
        axi_result_t writer_result;
        if (offset > 0) wait_cycles(offset);
        latency_launch(writer, 1, latency_acquire_data(lock, 1'b0), WinLockAcq, writer_result);
        writer_wait = post_read(writer, reg_addr(1, WinWait));
        times.writer_acquire = writer_result.w_last_cycle;
      end
      begin
        axi_result_t reader_result;
        wait_result(reader_wait, reader_result);
        latency_check_grant(reader, "crossing", reader_result.data[0], 1'b1);
        latency_launch(reader, 1, 0, WinLockRel, reader_result);
        times.reader_release = reader_result.w_last_cycle;
      end
    join

    latency_wait_end(writer, writer_wait, times.writer_acquire, times.writer_end, result);
    latency_check_grant(writer, "crossing", result.data[0], 1'b0);
    lock_release(writer, 1);
    set_gate(writer, 1'b0, 0, 0, 1, 1);
    latency_settle(hops(writer, home));
  endtask

  // the reader must release in time for the row to apply
  function automatic void latency_crossing_setup(int unsigned reader, int unsigned hl,
                                                 int unsigned home, latency_crossing_t times,
                                                 string row);
    longint unsigned latest = times.leader_release + 6 * hl - 2 * hops(reader, home) + 9;
    if (times.reader_release > latest) begin
      latency_setup_missed(row, $sformatf("reader LOCK_REL at %0d, latest %0d",
                                          times.reader_release, latest));
    end
  endfunction

  // The writer's ACQ is ejected at the home one cycle ahead of the ACTIVE(open), which the
  // budget places at 2(hL - h2) cycles. The W beat offset can differ from the posting offset by
  // the tiles' AXI timing, so a run that misses it is repeated with the offset corrected.
  task automatic latency_crossing_test();
    int unsigned roles[$] = Large ? '{63, 10, 1, 63, 10, 56} : '{15, 6, 1, 15, 6, 12};
    int unsigned lock_index = 0;
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) set_gate(t, 1'b0, 0, 0, 1, 1);

    for (int unsigned r = 0; r + 2 < roles.size(); r += 3) begin
      int unsigned leader = roles[r];
      int unsigned reader = roles[r+1];
      int unsigned writer = roles[r+2];
      int unsigned hl = hops(leader, 0);
      int unsigned h2 = hops(writer, 0);
      int target = 2 * (int'(hl) - int'(h2));
      int offset = target;
      bit placed = 1'b0;
      for (int unsigned attempt = 0; attempt < 3 && !placed; attempt++) begin
        latency_crossing_t times;
        int actual;
        latency_crossing_run(leader, reader, writer, offset, find_lock(0, -1, lock_index++),
                             times);
        actual = int'(longint'(times.writer_acquire) - longint'(times.leader_release));
        if (actual == target) begin
          placed = 1'b1;
          latency_crossing_setup(reader, hl, 0, times, "crossing");
          latency_report("crossing", $sformatf("%0d %0d %0d", leader, reader, writer),
                         $sformatf("%0d %0d", hl, h2), times.writer_end - times.leader_release,
                         6 * hl + 2 * h2 + 22, $sformatf(" offset %0d", actual));
        end else begin
          offset += target - actual;
        end
      end
      if (!placed) begin
        latency_setup_missed("crossing", $sformatf("no LOCK_ACQ placed %0d cycles after LOCK_REL",
                                                   target));
      end
    end
  endtask

  // The writer T1 launches at every offset from 30 cycles before to 30 after the leader's
  // LOCK_REL. An ACQ ejected at the home in the same cycle as the ACTIVE(open) can be taken
  // before or after it, so that offset is held to the crossing limit, which covers both.
  task automatic latency_active_crossing_test();
    int unsigned leader = 63;
    int unsigned reader = 10;
    int unsigned writer = 1;
    int unsigned hl = hops(leader, 0);
    int unsigned h1 = hops(reader, 0);
    int unsigned h2 = hops(writer, 0);
    int ahead = 2 * (int'(hl) - int'(h2));
    int unsigned lock_index = 0;
    wait_init();
    for (int unsigned t = 0; t < NumTiles; t++) set_gate(t, 1'b0, 0, 0, 1, 1);

    for (int offset = -30; offset <= 30; offset++) begin
      latency_crossing_t times;
      int actual;
      string tiles = $sformatf("%0d %0d %0d", leader, reader, writer);
      latency_crossing_run(leader, reader, writer, offset, find_lock(0, -1, lock_index++), times);
      actual = int'(longint'(times.writer_acquire) - longint'(times.leader_release));
      if (actual <= ahead + 1) begin
        latency_crossing_setup(reader, hl, 0, times, "crossing");
        latency_report("crossing", tiles, $sformatf("%0d %0d", hl, h2),
                       times.writer_end - times.leader_release, 6 * hl + 2 * h2 + 22,
                       $sformatf(" offset %0d", actual));
      end else begin
        longint unsigned drain_end = times.reader_release + 2 * (h1 + h2) + 12;
        longint unsigned acquire_end = times.writer_acquire + 4 * h2 + 12;
        latency_report("after_active", tiles, $sformatf("%0d %0d", h1, h2),
                       times.writer_end - times.leader_release,
                       (drain_end > acquire_end ? drain_end : acquire_end) - times.leader_release,
                       $sformatf(" offset %0d", actual));
      end
    end
  endtask

  function automatic bit rw_latency_known(string name);
    case (name)
      "top_rw_acquire_latency", "top_rw_acquire_latency_large", "top_rw_handoff_latency",
      "top_rw_handoff_latency_large", "top_rw_drain_latency", "top_rw_drain_latency_large",
      "top_rw_crossing_latency", "top_rw_crossing_latency_large", "top_rw_active_crossing":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic rw_latency_test(string name);
    bit large_name = name == "top_rw_active_crossing" ||
        (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_large");
    if (large_name != Large) abort("test run on the wrong build");
    case (name)
      "top_rw_acquire_latency", "top_rw_acquire_latency_large": latency_acquire_test();
      "top_rw_handoff_latency", "top_rw_handoff_latency_large": latency_handoff_test();
      "top_rw_drain_latency", "top_rw_drain_latency_large": latency_drain_test();
      "top_rw_crossing_latency", "top_rw_crossing_latency_large": latency_crossing_test();
      "top_rw_active_crossing": latency_active_crossing_test();
      default: abort("unknown test");
    endcase
  endtask

`endif
