`ifdef TOP_QLOCK

  function automatic bit murphi_rw_known(string name);
    case (name)
      "top_murphi_rw_evict_busy_entry", "top_murphi_rw_reader_rel_no_poison",
          "top_murphi_rw_reader_grants_writer", "top_murphi_rw_early_drain_grant":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic murphi_rw_test(string name);
    wait_init();
    case (name)
      "top_murphi_rw_evict_busy_entry": test_murphi_rw_evict_busy_entry();
      "top_murphi_rw_reader_rel_no_poison": test_murphi_rw_reader_rel_no_poison();
      "top_murphi_rw_reader_grants_writer": test_murphi_rw_reader_grants_writer();
      "top_murphi_rw_early_drain_grant": test_murphi_rw_early_drain_grant();
      default: abort("unknown test");
    endcase
    wait_cycles(100);
    u_model.check_drained();
  endtask

  // Home decisions of slice 0 are named by the home's cover module, so on a build without
  // coverage these tests fail at their first wait for a rule. GRANT arrivals per tile are
  // seen where the NACK count of the directed tests takes them.
  longint unsigned murphi_rw_cycles[$];
  string murphi_rw_rules[$];
  int unsigned murphi_rw_sources[$];
  int unsigned murphi_rw_grants[NumTiles] = '{default: 0};
  if (!Large && !Reduced) begin : g_murphi_rw
`ifdef CMG_COVER
    always @(posedge clk) begin
      if (rst_n && g_small.u_dut.u_top.gen_node[RwHomeNode].gen_slice.u_slice.u_qlock_home
              .u_cov_qlock_home.decide) begin
        murphi_rw_cycles.push_back(cycle);
        murphi_rw_rules.push_back(g_small.u_dut.u_top.gen_node[RwHomeNode].gen_slice.u_slice
                                      .u_qlock_home.u_cov_qlock_home.rule.name());
        murphi_rw_sources.push_back(int'(g_small.u_dut.u_top.gen_node[RwHomeNode].gen_slice
                                             .u_slice.u_qlock_home.u_cov_qlock_home.op.src));
      end
    end
`endif
    for (genvar t = 0; t < NumTiles; t++) begin : g_tile
      always @(posedge clk) begin
        if (rst_n && g_small.u_dut.u_top.gen_node[t].agent_rsp_in_valid &&
            g_small.u_dut.u_top.gen_node[t].agent_rsp_in.hdr.mtype == MsgGrant) begin
          murphi_rw_grants[t]++;
        end
      end
    end
  end

  // a name ending in * matches every rule that starts with the rest
  function automatic bit murphi_rw_rule_is(string rule, string want);
    int unsigned n = want.len();
    if (n > 0 && want.substr(n - 1, n - 1) == "*") begin
      return rule.len() >= n - 1 && rule.substr(0, n - 2) == want.substr(0, n - 2);
    end
    return rule == want;
  endfunction

  function automatic int murphi_rw_find(string want, int unsigned source, int from);
    for (int i = from; i < murphi_rw_rules.size(); i++) begin
      if (murphi_rw_sources[i] == source && murphi_rw_rule_is(murphi_rw_rules[i], want)) return i;
    end
    return -1;
  endfunction

  task automatic murphi_rw_wait_rule(string want, int unsigned source, int from, string what,
                                     output int index);
`ifndef CMG_COVER
    error($sformatf("%s: the home's rule names come from its cover module, which this build lacks",
                    what));
`endif
    index = murphi_rw_find(want, source, from);
    for (int unsigned i = 0; i < 4000 && index < 0; i++) begin
      @(posedge clk);
      index = murphi_rw_find(want, source, from);
    end
    if (index < 0) error($sformatf("%s: the home never took %s from tile %0d", what, want, source));
  endtask

  function automatic void murphi_rw_show(int from, string what);
    for (int i = from; i < murphi_rw_rules.size(); i++) begin
      $display("%s: cycle %0d home %s from tile %0d", what, murphi_rw_cycles[i], murphi_rw_rules[i],
               murphi_rw_sources[i]);
    end
  endfunction

  // one grant per acquire on each tile of the replay
  task automatic murphi_rw_expect_grants(int unsigned tiles[3], int unsigned granted_before[3],
                                         int unsigned acquires[3], string what);
    foreach (tiles[i]) begin
      int unsigned got = murphi_rw_grants[tiles[i]] - granted_before[i];
      if (got != acquires[i]) begin
        error($sformatf("%s: tile %0d took %0d GRANTs for %0d acquires", what, tiles[i], got,
                        acquires[i]));
      end
    end
  endtask

  // The writer that hands the group on is reset with its tile's port left closed behind the
  // flood, so nothing here waits for that port.
  task automatic murphi_rw_reset_now(int unsigned t);
    @(negedge clk);
    tile_rst_n[t] = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    tile_rst_n[t] = 1'b1;
  endtask

  // flooding tiles, one more from the fourth pass on
  int unsigned murphi_rw_flooders[$];

  function automatic void murphi_rw_more_flood(int unsigned pass);
    murphi_rw_flooders.delete();
    murphi_rw_flooders.push_back(1);
    murphi_rw_flooders.push_back(2);
    if (pass >= 3) murphi_rw_flooders.push_back(0);
  endfunction

  // top_murphi_rw_evict_busy_entry

  // Trace tiles 0, 1 and 2 are tiles 6, 3 and 5, and trace lock 0 is a fifth lock of the set
  // of L, whose other three ways tile 6 holds, in place of the model's one-entry table. Tile 3
  // holds L when it is reset, where the trace resets it while waiting, because its grant
  // cannot be held back behind the FWD at the ports. Both pass L on as a release with poison.
  task automatic murphi_rw_evict_pass(int unsigned pass, output bit reached);
    string what = $sformatf("evict pass %0d", pass);
    int unsigned tiles[3] = '{6, 3, 5};
    int unsigned acquires[3] = '{4, 1, 1};
    int unsigned granted_before[3];
    logic [LockAddrW-1:0] locks[5];
    logic [LockAddrW-1:0] lock;
    int start = murphi_rw_rules.size();
    int rel;
    int nack;
    int active;
    int evict;
    int unsigned nacks = rw_nacks[6];
    rw_record_t records[$];
    int unsigned dropped;
    for (int unsigned i = 0; i < 5; i++) locks[i] = find_lock(0, 70 + pass, i, 40'h61_0000);
    lock = locks[0];
    foreach (tiles[i]) granted_before[i] = murphi_rw_grants[tiles[i]];

    // the rest of the set
    for (int unsigned i = 1; i < 4; i++) rw_acquire(6, i, locks[i], 1'b0, 1'b0, what);

    // a writer holds L and an abandoned reader waits behind it
    rw_acquire(3, 0, lock, 1'b0, 1'b0, $sformatf("%s: writer", what));
    rw_launch(5, 0, lock, 1'b1);
    wait_cycles(RwSettle);
    rw_tile_reset(5);

    // poisoned handoff with the ACTIVE held back
    rw_flood_start(murphi_rw_flooders);
    wait_cycles(60);
    murphi_rw_reset_now(3);
    murphi_rw_wait_rule("RuleReaderRel*", 5, start, what, rel);

    // fifth lock, NACKed until the entry is idle
    rw_launch(6, 0, locks[4], 1'b0);
    for (int unsigned i = 0; i < 4000; i++) begin
      if (murphi_rw_find("RuleWriterNack", 6, start) >= 0 ||
          murphi_rw_find("RuleActive*", 3, start) >= 0) begin
        break;
      end
      @(posedge clk);
    end
    rw_flood_stop();
    rw_expect_grant(6, 0, 1'b0, 1'b0, $sformatf("%s: fifth lock", what));
    murphi_rw_wait_rule("RuleActive*", 3, start, what, active);
    nack = murphi_rw_find("RuleWriterNack", 6, start);
    evict = murphi_rw_find("RuleWriterEvict", 6, start);
    murphi_rw_show(start, what);
    reached = rel >= 0 && nack > rel && active > nack;
    if (evict < 0) error($sformatf("%s: the fifth lock took no evicted way", what));
    if (evict >= 0 && active >= 0 && evict < active) begin
      error($sformatf("%s: L evicted before its group's ACTIVE reached the home", what));
    end
    $display("%s: fifth lock NACKed %0d times", what, rw_nacks[6] - nacks);

    // one eviction of L, logged
    wait_cycles(20);
    rw_read_log(records, dropped);
    if (records.size() != 1 || dropped != 0) begin
      error($sformatf("%s: %0d records and %0d dropped, expected one", what, records.size(),
                      dropped));
    end
    foreach (records[i]) begin
      if (records[i].code != ErrPoisonEvicted || records[i].addr != lock ||
          records[i].slice != 0) begin
        error($sformatf("%s: record code %0d addr %0h slice %0d, expected PoisonEvicted of %0h",
                        what, records[i].code, records[i].addr, records[i].slice, lock));
      end
    end
    lock_release(6, 0);
    for (int unsigned i = 1; i < 4; i++) lock_release(6, i);
    wait_cycles(RwSettle);
    murphi_rw_expect_grants(tiles, granted_before, acquires, what);

    // the writer's ACTIVE was answered, and the mark went with the entry
    rw_eight_acquires(3, 1'b0, what);
    rw_eight_acquires(5, 1'b1, what);
    rw_acquire(3, 0, lock, 1'b0, 1'b0, $sformatf("%s: L after its eviction", what));
    lock_release(3, 0);
    wait_cycles(RwSettle);
  endtask

  task automatic test_murphi_rw_evict_busy_entry();
    bit reached = 1'b0;
    csr_write(CsrRecovery, 1);
    for (int unsigned pass = 0; pass < 6 && !reached; pass++) begin
      murphi_rw_more_flood(pass);
      murphi_rw_evict_pass(pass, reached);
    end
    if (!reached) error("no pass NACKed the fifth lock between the reader's REL and the ACTIVE");
    csr_write(CsrRecovery, 0);
  endtask

  // top_murphi_rw_reader_rel_no_poison

  // Trace tiles 0, 1 and 2 are tiles 5, 3 and 6. Tile 3 holds L when it is reset, where the
  // trace resets it while waiting, and tile 6 launches only once the home has taken the
  // abandoned reader's REL, where the trace launches it first and lets its ACQ arrive last.
  task automatic murphi_rw_poison_pass(int unsigned pass, output bit reached);
    string what = $sformatf("poison pass %0d", pass);
    int unsigned tiles[3] = '{5, 3, 6};
    int unsigned acquires[3] = '{1, 1, 2};
    int unsigned granted_before[3];
    logic [LockAddrW-1:0] lock = find_lock(0, -1, pass, 40'h62_0000);
    int start = murphi_rw_rules.size();
    int rel;
    int grant;
    int active;
    foreach (tiles[i]) granted_before[i] = murphi_rw_grants[tiles[i]];

    // a writer holds L and an abandoned reader waits behind it
    rw_acquire(3, 0, lock, 1'b0, 1'b0, $sformatf("%s: writer", what));
    rw_launch(5, 0, lock, 1'b1);
    wait_cycles(RwSettle);
    rw_tile_reset(5);

    // poisoned handoff with the ACTIVE held back
    rw_flood_start(murphi_rw_flooders);
    wait_cycles(60);
    murphi_rw_reset_now(3);
    murphi_rw_wait_rule("RuleReaderRel*", 5, start, what, rel);

    // a reader granted by the home must carry the mark of the writer's grant
    rw_launch(6, 0, lock, 1'b1);
    rw_expect_grant(6, 0, 1'b1, 1'b1, $sformatf("%s: reader behind the released group", what));
    rw_flood_stop();
    murphi_rw_wait_rule("RuleActive*", 3, start, what, active);
    grant = murphi_rw_find("RuleReaderOpenGrant", 6, start);
    murphi_rw_show(start, what);
    reached = rel >= 0 && grant > rel && active > grant;

    // the entry keeps the mark for the writer after the group
    lock_release(6, 0);
    wait_cycles(RwSettle);
    rw_acquire(6, 0, lock, 1'b0, 1'b1, $sformatf("%s: writer after the group", what));
    lock_release(6, 0, 1'b1);
    wait_cycles(RwSettle);
    murphi_rw_expect_grants(tiles, granted_before, acquires, what);
    rw_eight_acquires(3, 1'b0, what);
    rw_eight_acquires(5, 1'b1, what);
  endtask

  task automatic test_murphi_rw_reader_rel_no_poison();
    bit reached = 1'b0;
    csr_write(CsrRecovery, 1);
    for (int unsigned pass = 0; pass < 6 && !reached; pass++) begin
      murphi_rw_more_flood(pass);
      murphi_rw_poison_pass(pass, reached);
    end
    if (!reached) error("no pass granted the reader from the home before the ACTIVE arrived");
    csr_write(CsrRecovery, 0);
  endtask

  // top_murphi_rw_reader_grants_writer

  // Trace tiles 0, 1 and 2 are tiles 5, 3 and 6, under the release policy. Tile 3 holds L
  // when it is reset, where the trace resets it while waiting. The reset is stepped across
  // the writer's ACQ so that the group's ACTIVE(open) crosses the COUNT in some steps, as in
  // the trace, where the writer's tile takes its grant before the COUNT.
  task automatic test_murphi_rw_reader_grants_writer();
    int unsigned tiles[3] = '{5, 3, 6};
    int unsigned acquires[3] = '{1, 1, 1};
    bit crossed = 1'b0;
    csr_write(CsrRecovery, 0);
    for (int unsigned offset = 0; offset <= 24; offset += 3) begin
      string what = $sformatf("reset %0d cycles after the writer's launch", offset);
      logic [LockAddrW-1:0] lock = find_lock(0, -1, offset, 40'h63_0000);
      int unsigned granted_before[3];
      int start = murphi_rw_rules.size();
      foreach (tiles[i]) granted_before[i] = murphi_rw_grants[tiles[i]];

      // writer, reader opening a group, writer closing it
      rw_acquire(3, 0, lock, 1'b0, 1'b0, $sformatf("%s: first writer", what));
      rw_launch(5, 0, lock, 1'b1);
      wait_cycles(RwSettle);
      fork
        rw_launch(6, 0, lock, 1'b0);
        begin
          wait_cycles(offset);
          rw_tile_reset(3, 2);
        end
      join

      // the reader holds alone with a writer successor
      rw_expect_grant(5, 0, 1'b1, 1'b0, $sformatf("%s: reader", what));
      for (int unsigned poll = 0; poll < 4; poll++) begin
        wait_cycles(30);
        rw_expect_pending(6, 0, $sformatf("%s: writer while the reader holds", what));
        rw_expect_status(5, 0, rw_holding(1'b1, 1'b0), $sformatf("%s: reader", what));
      end
      lock_release(5, 0);
      rw_expect_grant(6, 0, 1'b0, 1'b0, $sformatf("%s: writer after the reader", what));
      lock_release(6, 0);
      wait_cycles(RwSettle);
      murphi_rw_show(start, what);
      if (murphi_rw_find("RuleActiveIgnored", 3, start) >= 0) crossed = 1'b1;
      murphi_rw_expect_grants(tiles, granted_before, acquires, what);
    end
    if (!crossed) error("no step had the group's ACTIVE(open) cross the COUNT");
    rw_eight_acquires(3, 1'b0, "after the stepped resets");
  endtask

  // top_murphi_rw_early_drain_grant

  // Trace tiles 0, 1 and 2 are tiles 4, 3 and 6. Tiles 4 and 6 are one hop from the home, so
  // launched one to four cycles apart their ACQs reach it in the trace's order, the closing
  // writer's close enough behind for the home's same-set bypass.
  task automatic test_murphi_rw_early_drain_grant();
    int unsigned tiles[3] = '{4, 3, 6};
    int unsigned acquires[3] = '{1, 1, 1};
    csr_write(CsrRecovery, 0);
    for (int unsigned gap = 1; gap <= 4; gap++) begin
      string what = $sformatf("writer %0d cycles behind the reader", gap);
      logic [LockAddrW-1:0] lock = find_lock(0, -1, gap, 40'h64_0000);
      int unsigned granted_before[3];
      int start = murphi_rw_rules.size();
      int unsigned reader_number;
      int unsigned writer_number;
      axi_result_t reader_launch;
      axi_result_t writer_launch;
      int open;
      int close;
      u_model.set_lock_certain(lock);
      foreach (tiles[i]) granted_before[i] = murphi_rw_grants[tiles[i]];
      rw_acquire(3, 0, lock, 1'b0, 1'b0, $sformatf("%s: first writer", what));

      // reader opens a group, writer closes it
      reader_number = post_write(4, reg_addr(0, WinLockAcq), rw_acq_data(lock, 1'b1));
      wait_cycles(gap);
      writer_number = post_write(6, reg_addr(0, WinLockAcq), rw_acq_data(lock, 1'b0));
      wait_result(reader_number, reader_launch);
      wait_result(writer_number, writer_launch);
      if (reader_launch.resp != AxiRespOkay || writer_launch.resp != AxiRespOkay) begin
        error($sformatf("%s: launches answered %0d and %0d", what, reader_launch.resp,
                        writer_launch.resp));
      end
      if (writer_launch.w_last_cycle <= reader_launch.w_last_cycle) begin
        error($sformatf("%s: W beats at %0d and %0d, order not certain", what,
                        reader_launch.w_last_cycle, writer_launch.w_last_cycle));
      end

      // nobody joins the first writer
      for (int unsigned poll = 0; poll < 4; poll++) begin
        wait_cycles(30);
        rw_expect_status(3, 0, rw_holding(1'b0, 1'b0), $sformatf("%s: first writer", what));
        rw_expect_pending(4, 0, $sformatf("%s: reader while the first writer holds", what));
        rw_expect_pending(6, 0, $sformatf("%s: writer while the first writer holds", what));
      end

      // then the reader alone, then the writer
      lock_release(3, 0);
      rw_expect_grant(4, 0, 1'b1, 1'b0, $sformatf("%s: reader", what));
      for (int unsigned poll = 0; poll < 4; poll++) begin
        wait_cycles(30);
        rw_expect_pending(6, 0, $sformatf("%s: writer while the reader holds", what));
      end
      lock_release(4, 0);
      rw_expect_grant(6, 0, 1'b0, 1'b0, $sformatf("%s: writer after the reader", what));
      lock_release(6, 0);
      wait_cycles(RwSettle);
      murphi_rw_show(start, what);
      open = murphi_rw_find("RuleReaderOpen", 4, start);
      close = murphi_rw_find("RuleWriterClose", 6, start);
      if (open < 0 || close < open) begin
        error($sformatf("%s: the home did not open the group and then close it", what));
      end
      murphi_rw_expect_grants(tiles, granted_before, acquires, what);
      u_model.set_lock_certain(lock, 1'b0);
    end
  endtask

`endif
