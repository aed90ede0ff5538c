module tb_header;
  import cmg_pkg::*;

  import "DPI-C" function longint cmg_header_value(
    input string name,
    output int found
  );
  import "DPI-C" function int cmg_header_unqueried();
  import "DPI-C" function int cmg_header_untabled(input string path);
  import "DPI-C" function int cmg_ref_lock_slice_hash(input longint address);
  import "DPI-C" function int cmg_ref_lock_set(input longint address);

  localparam int unsigned HashSamples = 4000;
  localparam int unsigned WatchdogTime = 1_000_000;

  int failures;
  int package_checks;
  int spec_checks;
  int unsigned seed;
  string header_path;

  cmg_amo_req_t amo_request;
  cmg_csr_cfg_t csr_cfg;

  function automatic longint unsigned field_mask(int unsigned width);
    if (width >= 64) begin
      return '1;
    end
    return (64'd1 << width) - 64'd1;
  endfunction

  function automatic int unsigned lowest_bit(logic [63:0] value);
    for (int unsigned i = 0; i < 64; i++) begin
      if (value[i]) begin
        return i;
      end
    end
    return 64;
  endfunction

  // StNoNext -> NO_NEXT, AmoSmin -> SMIN
  function automatic string macro_suffix(string enum_name, int unsigned prefix_length);
    string suffix;
    byte   character;
    suffix = "";
    for (int i = prefix_length; i < enum_name.len(); i++) begin
      character = enum_name.getc(i);
      if (i > prefix_length && character >= "A" && character <= "Z") begin
        suffix = {suffix, "_"};
      end
      suffix = {suffix, string'(character)};
    end
    return suffix.toupper();
  endfunction

  task automatic fail(string reason);
    $display("mismatch: %s", reason);
    failures++;
  endtask

  task automatic lookup(string name, longint unsigned expected);
    longint unsigned actual;
    int found;
    actual = cmg_header_value(name, found);
    if (found == 0) begin
      fail($sformatf("%s has no header table entry", name));
    end else if (actual != expected) begin
      fail($sformatf("%s is 0x%0h in the header, expected 0x%0h", name, actual, expected));
    end
  endtask

  task automatic check(string name, longint unsigned expected);
    lookup(name, expected);
    package_checks++;
  endtask

  // fields that cmg_pkg does not define, compared with the interface tables
  task automatic check_spec(string name, longint unsigned expected);
    lookup(name, expected);
    spec_checks++;
  endtask

  task automatic check_page();
    check("CMG_PAGE_SIZE", 64'd1 << PageAddrW);
    check("CMG_NUM_WINDOWS", NumWindows);
    check("CMG_NUM_NEXT", NumNext);
    check("CMG_WINDOW_STRIDE", WindowStride);
    check("CMG_WINDOW(5)", 5 * WindowStride);

    check("CMG_WIN_ARG0", WinArg0);
    check("CMG_WIN_ARG1", WinArg1);
    check("CMG_WIN_LOCK_ACQ", WinLockAcq);
    check("CMG_WIN_LOCK_REL", WinLockRel);
    check("CMG_WIN_AMO", WinAmo);
    check("CMG_WIN_WAIT_ADDR", WinWaitAddr);
    check("CMG_WIN_RANGE_ADD", WinRangeAdd);
    check("CMG_WIN_RANGE_BEGIN", WinRangeBegin);
    check("CMG_WIN_RANGE_END", WinRangeEnd);
    check("CMG_WIN_BARRIER", WinBarrier);
    check("CMG_WIN_STATUS", WinStatus);
    check("CMG_WIN_RESULT", WinResult);
    check("CMG_WIN_WAIT", WinWait);

    check("CMG_PAGE_IRQ_STATUS", PageIrqStatus);
    check("CMG_PAGE_IRQ_ENABLE", PageIrqEnable);
    check("CMG_PAGE_TILE_INFO", PageTileInfo);
  endtask

  task automatic check_launch_fields();
    check("CMG_LOCK_ADDR_SHIFT", CmdLockAddrLsb);
    check("CMG_LOCK_ADDR_MASK", field_mask(LockAddrW));
    check("CMG_LOCK_SHARED", 64'd1 << CmdSharedBit);
    check("CMG_REL_CLEAR_POISON", 64'd1 << CmdClearPoisonBit);

    check("CMG_SYNC_ADDR_SHIFT", CmdSyncAddrLsb);
    check("CMG_SYNC_ADDR_MASK", field_mask(SyncAddrW));
    check("CMG_AMO_OP_SHIFT", CmdAmoOpLsb);
    check("CMG_AMO_OP_MASK", field_mask($bits(cmg_amo_op_e)));
    check("CMG_SIZE_SHIFT", CmdSizeBit);
    check("CMG_SIZE_MASK", field_mask($bits(amo_request.size64)));
    check_spec("CMG_SIZE_32", 0);
    check_spec("CMG_SIZE_64", 1);
    check("CMG_WAKE_SHIFT", CmdWakeLsb);
    check("CMG_WAKE_MASK", field_mask($bits(cmg_wake_e)));
    check("CMG_SLICE_SYNC_BYTES", SliceSyncBytes);
    if (SliceSyncBytes != (1 << SliceSyncAddrW)) begin
      fail("SliceSyncBytes and SliceSyncAddrW disagree");
    end

    check("CMG_RANGE_BASE_SHIFT", CmdRangeBaseLsb);
    check("CMG_RANGE_BASE_MASK", field_mask(RangeAddrW));
    check("CMG_RANGE_DOMAIN_SHIFT", CmdDomainLsb);
    check("CMG_RANGE_DOMAIN_MASK", field_mask(DomainW));
    check("CMG_RANGE_SIZE_MAX", 64'd1 << (RangeSizeW - 1));
    check("CMG_RANGE_MAX_ITEMS", MaxRangeItems);
    check("CMG_DOMAINS_PER_SLICE", DomainsPerSlice);

    check("CMG_BARRIER_ID_SHIFT", CmdBarrierLsb);
    check("CMG_BARRIER_ID_MASK", field_mask(BarrierW));
    check("CMG_BARRIER_MEMBERS_SHIFT", CmdMembersLsb);
    check("CMG_BARRIER_MEMBERS_MASK", field_mask(MemberW));
    check("CMG_BARRIERS_PER_SLICE", BarriersPerSlice);

    check("CMG_CMD_AMO(0x1ABCD, 10, 1, 2)",
          (64'h1ABCD << CmdSyncAddrLsb) | (64'(AmoCas) << CmdAmoOpLsb) | (64'd1 << CmdSizeBit)
          | (64'(WakeAll) << CmdWakeLsb));
    check("CMG_CMD_WAIT(0x0F0F4, 0)", 64'h0F0F4 << CmdSyncAddrLsb);
    check("CMG_CMD_RANGE(0xA987654321ull, 27)",
          (64'hA9_8765_4321 << CmdRangeBaseLsb) | (64'd27 << CmdDomainLsb));
    check("CMG_CMD_BARRIER(0x1C5, 64)", (64'h1C5 << CmdBarrierLsb) | (64'd64 << CmdMembersLsb));
  endtask

  task automatic check_status_and_irq();
    check("CMG_STATUS_CODE_SHIFT", StatusCodeLsb);
    check("CMG_STATUS_CODE_MASK", field_mask($bits(cmg_status_e)));
    check("CMG_STATUS_POISON", 64'd1 << StatusPoisonBit);
    check("CMG_STATUS_HOLD", 64'd1 << StatusHoldBit);
    check("CMG_STATUS_SHARED", 64'd1 << StatusSharedBit);
    check("CMG_STATUS_CODE(0x3Aull)", 64'(StUnsupported));

    check("CMG_IRQ_LEASE", 64'd1 << IrqLease);
    check("CMG_IRQ_ERROR", 64'd1 << IrqError);
    check("CMG_IRQ_DOORBELL", 64'd1 << IrqDoorbell);

    check_spec("CMG_TILE_INFO_ID_SHIFT", 0);
    check("CMG_TILE_INFO_ID_MASK", field_mask(TileIdW));
    check_spec("CMG_TILE_INFO_TILES_SHIFT", 8);
    check_spec("CMG_TILE_INFO_TILES_MASK", 'hFF);
    check_spec("CMG_TILE_INFO_WINDOWS_SHIFT", 16);
    check("CMG_TILE_INFO_WINDOWS_MASK", field_mask(WindowW));
    check_spec("CMG_TILE_INFO_NEXT_SHIFT", 20);
    check_spec("CMG_TILE_INFO_NEXT_MASK", 'hF);
  endtask

  // every member of each enum must be in the header under its own name
  task automatic check_enums();
    cmg_status_e status;
    cmg_amo_op_e op;
    cmg_wake_e wake;
    cmg_err_code_e error;

    status = status.first();
    for (int i = 0; i < status.num(); i++) begin
      check({"CMG_ST_", macro_suffix(status.name(), 2)}, 64'(status));
      status = status.next();
    end

    op = op.first();
    for (int i = 0; i < op.num(); i++) begin
      check({"CMG_AMO_", macro_suffix(op.name(), 3)}, 64'(op));
      op = op.next();
    end

    wake = wake.first();
    for (int i = 0; i < wake.num(); i++) begin
      check({"CMG_WAKE_", macro_suffix(wake.name(), 4)}, 64'(wake));
      wake = wake.next();
    end

    error = error.first();
    for (int i = 0; i < error.num(); i++) begin
      check({"CMG_ERR_", macro_suffix(error.name(), 3)}, 64'(error));
      error = error.next();
    end
  endtask

  task automatic check_csr();
    cmg_err_rec_t record;

    check("CMG_CSR_ID", CsrId);
    check("CMG_CSR_VERSION", CsrVersion);
    check("CMG_CSR_BUILD", CsrBuild);
    check("CMG_CSR_INIT_STATUS", CsrInitStatus);
    check("CMG_CSR_LEASE_LIMIT", CsrLeaseLimit);
    check("CMG_CSR_RECOVERY", CsrRecovery);
    check("CMG_CSR_NACK_BACKOFF", CsrNackBackoff);
    check("CMG_CSR_ERR_TARGET", CsrErrTarget);
    check("CMG_CSR_DOORBELL", CsrDoorbell);
    check("CMG_CSR_ECC_ADDR", CsrEccAddr);
    check("CMG_CSR_ECC_MASK_LO", CsrEccMaskLo);
    check("CMG_CSR_ECC_MASK_HI", CsrEccMaskHi);
    check("CMG_CSR_ECC_CTRL", CsrEccCtrl);
    check("CMG_CSR_ERRLOG_STATUS", CsrErrLogStatus);
    check("CMG_CSR_ERRLOG_DATA0", CsrErrLogData0);
    check("CMG_CSR_ERRLOG_DATA1", CsrErrLogData1);
    check("CMG_CSR_ERRLOG_POP", CsrErrLogPop);
    check("CMG_CSR_COUNTER_CLEAR", CsrCounterClear);
    check("CMG_CSR_SLICE_BASE", CsrSliceBase);
    check("CMG_CSR_SLICE_STRIDE", CsrSliceStride);
    check("CMG_CSR_SLICE(7)", CsrSliceBase + 7 * CsrSliceStride);

    check("CMG_CNT_ACQ", CntAcq);
    check("CMG_CNT_ACQ_CONTENDED", CntAcqContended);
    check("CMG_CNT_RANGE_BLOCKED", CntRangeBlocked);
    check("CMG_CNT_AMO", CntAmo);
    check("CMG_CNT_WAIT", CntWait);
    check("CMG_CNT_BARRIER", CntBarrier);
    check("CMG_CNT_WAIT_SUM_LO", CntWaitSumLo);
    check("CMG_CNT_WAIT_SUM_HI", CntWaitSumHi);
    check("CMG_CNT_WAIT_MAX", CntWaitMax);
    check("CMG_CNT_ACQ_SHARED", CntAcqShared);
    check("CMG_CNT_DRAIN_GRANT", CntDrainGrant);
    check("CMG_CNT_CHI_OP", CntChiOp);
    check("CMG_CNT_CHI_ERR", CntChiErr);

    check("CMG_ID_VALUE", CmgIdValue);
    check("CMG_VERSION_VALUE", CmgVersionValue);
    check("CMG_NACK_BACKOFF_MASK", field_mask($bits(csr_cfg.nack_backoff)));
    check("CMG_NACK_BACKOFF_RESET", NackBackoffReset);
    check("CMG_TILE_MASK", field_mask(TileIdW));
    check("CMG_ECC_CTRL_CHECK_MASK", field_mask($bits(csr_cfg.ecc_mask) - DataW));

    check_spec("CMG_BUILD_TILES_SHIFT", 0);
    check_spec("CMG_BUILD_TILES_MASK", 'hFF);
    check_spec("CMG_BUILD_MESH_X_SHIFT", 8);
    check_spec("CMG_BUILD_MESH_X_MASK", 'hF);
    check_spec("CMG_BUILD_MESH_Y_SHIFT", 12);
    check_spec("CMG_BUILD_MESH_Y_MASK", 'hF);
    check_spec("CMG_BUILD_SLICES_SHIFT", 16);
    check_spec("CMG_BUILD_SLICES_MASK", 'hF);
    check_spec("CMG_INIT_LOCK_TABLES", 'h1);
    check_spec("CMG_INIT_SYNC_MEMORY", 'h2);
    check_spec("CMG_RECOVERY_POISON", 'h1);
    check_spec("CMG_ECC_CTRL_ARM", 64'd1 << 31);
    check_spec("CMG_ERRLOG_HELD_SHIFT", 0);
    check_spec("CMG_ERRLOG_HELD_MASK", 'hFF);
    check_spec("CMG_ERRLOG_DROPPED_SHIFT", 8);
    check_spec("CMG_ERRLOG_DROPPED_MASK", 'hFF);

    record = '0;
    record.addr = '1;
    check("CMG_ERR_ADDR_SHIFT", lowest_bit(64'(record)));
    check("CMG_ERR_ADDR_MASK", field_mask(LockAddrW));
    record = '0;
    record.slice = '1;
    check("CMG_ERR_SLICE_SHIFT", lowest_bit(64'(record)));
    check("CMG_ERR_SLICE_MASK", field_mask(SliceIdW));
    record = '0;
    record.tile = '1;
    check("CMG_ERR_TILE_SHIFT", lowest_bit(64'(record)));
    check("CMG_ERR_TILE_MASK", field_mask(TileIdW));
    record = '0;
    record.code = cmg_err_code_e'('1);
    check("CMG_ERR_CODE_SHIFT", lowest_bit(64'(record)));
    check("CMG_ERR_CODE_MASK", field_mask($bits(cmg_err_code_e)));
    check_spec("CMG_LEASE_RANGE_DOMAIN_SHIFT", 0);
    check("CMG_LEASE_RANGE_DOMAIN_MASK", field_mask(DomainW));
    check_spec("CMG_LEASE_RANGE_WINDOW_SHIFT", 8);
    check("CMG_LEASE_RANGE_WINDOW_MASK", field_mask(WindowW));
    check_spec("CMG_LEASE_STEP_SHIFT", 4);
  endtask

  task automatic check_build_value(cmg_cfg_t cfg, logic [31:0] documented, string build);
    logic [31:0] value;
    value = 32'(cfg.num_tiles) | (32'(cfg.mesh_x) << 8) | (32'(cfg.mesh_y) << 12)
        | (32'(cfg.num_slices) << 16);
    if (value != documented) begin
      fail($sformatf("BUILD of the %s build is 0x%08h, documented 0x%08h", build, value, documented
           ));
    end
  endtask

  task automatic check_placement(cmg_cfg_t cfg, int unsigned slice_tiles[], string build);
    cmg_node_t node;

    for (int unsigned tile = 0; tile < cfg.num_tiles; tile++) begin
      node = cmg_tile_node(cfg, TileIdW'(tile));
      if (node.x != CoordW'(tile % cfg.mesh_x) || node.y != CoordW'(tile / cfg.mesh_x)) begin
        fail($sformatf("%s build: tile %0d placed at (%0d,%0d)", build, tile, node.x, node.y));
      end
      if (cmg_node_tile(cfg, node) != TileIdW'(tile)) begin
        fail($sformatf("%s build: node of tile %0d maps back wrongly", build, tile));
      end
    end

    if (slice_tiles.size() != cfg.num_slices) begin
      fail($sformatf("%s build: %0d slices documented", build, slice_tiles.size()));
    end
    for (int unsigned slice = 0; slice < slice_tiles.size(); slice++) begin
      if (cmg_node_tile(cfg, cfg.slice_node[slice]) != TileIdW'(slice_tiles[slice])) begin
        fail($sformatf(
             "%s build: slice %0d not at the node of tile %0d", build, slice, slice_tiles[slice]));
      end
    end
  endtask

  task automatic check_hash(logic [LockAddrW-1:0] address);
    int reference_hash;
    int reference_set;
    reference_hash = cmg_ref_lock_slice_hash(64'(address));
    reference_set  = cmg_ref_lock_set(64'(address));
    if (32'(cmg_lock_slice_hash(address)) != reference_hash) begin
      fail($sformatf("slice hash of 0x%010h", address));
    end
    if (32'(cmg_lock_slice(CmgCfgSmall, address)) != (reference_hash & 1)) begin
      fail($sformatf("small-build slice of 0x%010h", address));
    end
    if (32'(cmg_lock_slice(CmgCfgLarge, address)) != (reference_hash & 7)) begin
      fail($sformatf("large-build slice of 0x%010h", address));
    end
    if (32'(cmg_lock_set(CmgCfgSmall, address)) != reference_set) begin
      fail($sformatf("set of 0x%010h", address));
    end
  endtask

  task automatic check_hashes();
    logic [LockAddrW-1:0] address;

    // worked examples of the interface text
    if (cmg_lock_slice_hash(
            40'h1040
        ) != 0 || cmg_lock_set(CmgCfgSmall,
            40'h1040
        ) != 65 || cmg_lock_slice_hash(
            40'h4040
        ) != 5 || cmg_lock_set(CmgCfgSmall,
            40'h4040
        ) != 0) begin
      fail("documented hash examples");
    end

    check_hash('0);
    check_hash({{(LockAddrW - 3) {1'b1}}, 3'b000});
    for (int unsigned bit_index = 3; bit_index < LockAddrW; bit_index++) begin
      check_hash(LockAddrW'(1) << bit_index);
    end
    for (int unsigned i = 0; i < HashSamples; i++) begin
      address = {$urandom(), $urandom()};
      address[2:0] = '0;
      check_hash(address);
    end
  endtask

  initial begin
    #(WatchdogTime);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

  initial begin
    int leftover;

    failures = 0;
    package_checks = 0;
    spec_checks = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("header=%s", header_path)) begin
      header_path = "include/cmg_sync.h";
    end

    check_page();
    check_launch_fields();
    check_status_and_irq();
    check_enums();
    check_csr();
    check_build_value(CmgCfgSmall, 32'h0002_4410, "small");
    check_build_value(CmgCfgLarge, 32'h0008_8840, "large");
    check_placement(CmgCfgSmall, '{5, 10}, "small");
    check_placement(CmgCfgLarge, '{9, 13, 19, 23, 40, 44, 50, 54}, "large");
    check_hashes();

    leftover = cmg_header_unqueried();
    if (leftover != 0) begin
      fail($sformatf("%0d header table entries not compared", leftover));
    end
    leftover = cmg_header_untabled(header_path);
    if (leftover != 0) begin
      fail($sformatf("%s: %0d macros unchecked or file unreadable", header_path, leftover));
    end

    $display("%0d header constants compared with cmg_pkg, %0d with the interface tables",
             package_checks, spec_checks);
    if (failures != 0) begin
      $display("TEST FAILED: %0d mismatches", failures);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
