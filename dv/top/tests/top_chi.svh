  // directed CHI tests

  localparam logic [47:0] ChiWindowBase = 48'h0000_4008_0000;

  int unsigned chi_pending[$];

  function automatic logic [47:0] chi_addr(int unsigned slice, int unsigned word,
                                           logic [1:0] wake = 2'd0, int unsigned offset = 0);
    return ChiWindowBase | (48'(slice) << 14) | (48'(wake) << 17) | 48'(word * 8 + offset);
  endfunction

  function automatic chi_request_t chi_atomic(logic [6:0] opcode, logic [47:0] addr,
                                              logic [2:0] size, logic endian,
                                              logic [63:0] operand, logic [63:0] swap = '0);
    return g_chi[0].u_partner.atomic_request(opcode, chi_txn(), addr, size, endian, operand, swap);
  endfunction

  function automatic chi_request_t chi_read(logic [47:0] addr, logic [2:0] size = Size8);
    return g_chi[0].u_partner.read_request(chi_txn(), addr, size);
  endfunction

  function automatic chi_request_t chi_write(logic [47:0] addr, logic [2:0] size,
                                             logic [63:0] word, logic [7:0] enable = 8'hff);
    return g_chi[0].u_partner.write_request(chi_txn(), addr, size, word, enable);
  endfunction

  function automatic chi_request_t chi_plain(logic [6:0] opcode, logic [47:0] addr,
                                             logic [2:0] size);
    return g_chi[0].u_partner.new_request(opcode, chi_txn(), addr, size);
  endfunction

  function automatic void chi_submit(int unsigned slice, chi_request_t request);
    chi_pending.push_back(chi_post(slice, request));
  endfunction

  function automatic logic [1:0] chi_error_of(chi_record_t record);
    logic [1:0] code = record.comp_resp_err;
    if (record.comp_cmo_resp_err > code) code = record.comp_cmo_resp_err;
    if (record.persist_resp_err > code) code = record.persist_resp_err;
    for (int unsigned i = 0; i < 2; i++) begin
      if (record.read_seen[i] && record.read_resp_err[i] > code) code = record.read_resp_err[i];
    end
    return code;
  endfunction

  // every submitted request must end without an abort
  task automatic chi_collect(string what);
    foreach (chi_pending[i]) begin
      chi_record_t record;
      chi_wait(chi_pending[i], record);
      if (record.aborted) begin
        error($sformatf("%s: %s at %0h aborted", what, opcode_name(record.request.opcode),
                        record.request.addr));
      end
    end
    chi_pending.delete();
  endtask

  task automatic chi_check_error(string what, chi_record_t record, logic [1:0] expected);
    if (record.aborted || chi_error_of(record) != expected) begin
      error($sformatf("%s: %s at %0h RespErr %0d aborted %0d, expected RespErr %0d", what,
                      opcode_name(record.request.opcode), record.request.addr,
                      chi_error_of(record), record.aborted, expected));
    end
  endtask

  task automatic chi_summary(string name);
    u_model.check_drained();
    u_model.chi_report();
    $display("%s: %0d CHI requests, %0d errors", name, next_chi - 1, total_errors());
  endtask

  // every atomic at both sizes and endians, with reads and writes of the same words between
  task automatic chi_opcode_sweep(int unsigned slice, bit both_endians, int unsigned batch);
    logic [6:0] opcodes[$];
    int unsigned count = 0;
    for (int unsigned op = 0; op < 8; op++) begin
      opcodes.push_back(ReqAtomicStore | 7'(op));
      opcodes.push_back(ReqAtomicLoad | 7'(op));
    end
    opcodes.push_back(ReqAtomicSwap);
    opcodes.push_back(ReqAtomicCompare);

    foreach (opcodes[i]) begin
      for (int unsigned wide = 0; wide < 2; wide++) begin
        for (int unsigned endian = 0; endian < 2; endian++) begin
          logic [2:0] size;
          int unsigned offset = wide ? 0 : 4 * $urandom_range(1, 0);
          logic [47:0] addr;
          if (!both_endians && endian != (i + wide) % 2) continue;
          if (opcodes[i] == ReqAtomicCompare) size = wide ? Size16 : Size8;
          else size = wide ? Size8 : Size4;
          addr = chi_addr(slice, 16 + $urandom_range(3, 0), 2'(count % 3), offset);
          chi_submit(slice, chi_atomic(opcodes[i], addr, size, endian, {$urandom, $urandom},
                                       {$urandom, $urandom}));
          count++;

          if (count % 3 == 0) begin
            int unsigned size_code = $urandom_range(3, 0);
            addr = chi_addr(slice, 16 + $urandom_range(3, 0), 2'(count % 3), $urandom_range(7, 0));
            if (count % 2 == 0) begin
              chi_submit(slice, chi_read(addr, 3'(size_code)));
            end else begin
              chi_submit(slice, chi_write(addr, 3'(size_code), {$urandom, $urandom},
                                          8'($urandom)));
            end
          end
          if (chi_pending.size() >= batch) chi_collect("opcode sweep");
        end
      end
    end
    chi_collect("opcode sweep");
  endtask

  // every alias of every slice, and requests sent to the wrong slice's port
  task automatic chi_alias_sweep();
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      int unsigned other = (slice + 1) % NumSlices;
      for (int unsigned wake = 0; wake < 4; wake++) begin
        chi_submit(slice, chi_atomic(ReqAtomicLoad, chi_addr(slice, 40, 2'(wake)), Size8, 1'b0,
                                     64'(wake + 1)));
        chi_submit(slice, chi_write(chi_addr(slice, 41, 2'(wake), 2), Size2,
                                    {$urandom, $urandom}, 8'h0c));
        chi_submit(slice, chi_atomic(ReqAtomicStore | AtomicEor, chi_addr(slice, 42, 2'(wake), 4),
                                     Size4, 1'b1, 64'($urandom)));
        chi_submit(slice, chi_read(chi_addr(slice, 41, 2'(wake))));
      end
      chi_submit(slice, chi_read(chi_addr(other, 41)));
      chi_submit(slice, chi_atomic(ReqAtomicLoad | AtomicUmax, chi_addr(other, 40), Size4, 1'b0,
                                   64'h55));
      chi_submit(slice, chi_write(chi_addr(other, 41), Size8, '1));
      chi_collect($sformatf("aliases of slice %0d", slice));
    end
  endtask

  task automatic test_chi_opcodes(bit short);
    wait_init();
    if (short) begin
      chi_opcode_sweep(0, 1'b0, 24);
      chi_opcode_sweep(NumSlices - 1, 1'b0, 24);
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        chi_opcode_sweep(slice, slice == 0, 12);
      end
    end
    chi_alias_sweep();

    // misrouted requests, one at a time, with the completion checked here as well
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      chi_record_t record;
      int unsigned other = (slice + 1) % NumSlices;
      chi_run(slice, chi_read(chi_addr(other, 3)), record);
      chi_check_error($sformatf("slice %0d read of another slice", slice), record,
                      RespErrNonData);
      chi_run(slice, chi_atomic(ReqAtomicSwap, chi_addr(other, 3), Size8, 1'b0, 64'h1), record);
      chi_check_error($sformatf("slice %0d swap at another slice", slice), record,
                      RespErrNonData);
    end
    chi_summary(short ? "top_chi_opcodes_large" : "top_chi_opcodes");
  endtask

  task automatic test_chi_big_endian();
    int unsigned slice = NumSlices - 1;
    logic [2:0] operations[5] = '{AtomicAdd, AtomicSmax, AtomicSmin, AtomicUmax, AtomicUmin};
    logic [63:0] values[4] = '{64'h0000_0000_0000_00ff, 64'h8000_0000_0000_0001,
                               64'h0100_0000_0000_0080, 64'hffff_ff7f_0000_0000};
    chi_record_t record;
    wait_init();

    foreach (operations[i]) begin
      for (int unsigned wide = 0; wide < 2; wide++) begin
        foreach (values[v]) begin
          logic [47:0] addr = chi_addr(slice, 60 + i, 2'd0, wide ? 0 : 4 * (v % 2));
          logic [2:0] size = wide ? Size8 : Size4;
          chi_run(slice, chi_write(chi_addr(slice, 60 + i), Size8, values[v]), record);
          chi_run(slice, chi_atomic(ReqAtomicLoad | operations[i], addr, size, 1'b1,
                                    values[(v+1)%4] ^ 64'h0000_0100_0000_0001), record);
          chi_check_error("big-endian load", record, RespErrOk);
          chi_run(slice, chi_atomic(ReqAtomicStore | operations[i], addr, size, 1'b1,
                                    values[(v+2)%4]), record);
          chi_run(slice, chi_read(chi_addr(slice, 60 + i)), record);
        end
      end
    end

    // bytes 00 00 00 ff plus operand bytes 00 00 00 01 give 00 00 01 00
    chi_run(slice, chi_write(chi_addr(slice, 70), Size8, 64'hff00_0000), record);
    chi_run(slice, chi_atomic(ReqAtomicLoad | AtomicAdd, chi_addr(slice, 70), Size4, 1'b1, 64'h1),
            record);
    if (chi_value(record) != 64'hff) begin
      error($sformatf("big-endian ADD returned %0h, expected ff", chi_value(record)));
    end
    chi_run(slice, chi_read(chi_addr(slice, 70)), record);
    if (chi_value(record) != 64'h0001_0000) begin
      error($sformatf("word after big-endian ADD reads %0h, expected 10000", chi_value(record)));
    end

    // a big-endian swap keeps its bytes in their address lanes
    chi_run(slice, chi_atomic(ReqAtomicSwap, chi_addr(slice, 71), Size8, 1'b1,
                              64'h0102_0304_0506_0708), record);
    chi_run(slice, chi_read(chi_addr(slice, 71)), record);
    if (chi_value(record) != 64'h0807_0605_0403_0201) begin
      error($sformatf("word after big-endian swap reads %0h", chi_value(record)));
    end
    chi_run(slice, chi_atomic(ReqAtomicSwap, chi_addr(slice, 71, 2'd0, 4), Size4, 1'b1,
                              64'h0a0b_0c0d), record);
    chi_run(slice, chi_read(chi_addr(slice, 71)), record);
    if (chi_value(record) != 64'h0d0c_0b0a_0403_0201) begin
      error($sformatf("word after 4-byte big-endian swap reads %0h", chi_value(record)));
    end
    chi_summary("top_chi_big_endian");
  endtask

  task automatic test_chi_full_writes();
    logic [1:0][255:0] data = {{8{$urandom}}, {8{$urandom}}};
    logic [1:0][31:0] enables = {32'hffff_ffff, 32'hffff_ffff};
    logic [47:0] line = chi_addr(0, 80);
    chi_request_t request;
    chi_record_t record;
    wait_init();
    chi_run(0, chi_write(line, Size8, 64'h1234_5678_9abc_def0), record);

    request = g_chi[0].u_partner.line_write_request(ReqWriteNoSnpFull, chi_txn(), line, data,
                                                    enables);
    chi_run(0, request, record);
    chi_check_error("WriteNoSnpFull", record, RespErrNonData);
    if (record.data_sent != 2) error($sformatf("WriteNoSnpFull sent %0d flits", record.data_sent));

    enables = {32'h0000_ff00, 32'h00ff_0000};
    request = g_chi[0].u_partner.line_write_request(ReqWriteNoSnpPtl, chi_txn(), line, data,
                                                    enables);
    chi_run(0, request, record);
    chi_check_error("two-flit WriteNoSnpPtl", record, RespErrNonData);
    if (record.data_sent != 2) error($sformatf("WriteNoSnpPtl sent %0d flits", record.data_sent));

    request = g_chi[0].u_partner.line_write_request(ReqWriteNoSnpFull, chi_txn(), line, data,
                                                    enables);
    request.reverse = 1'b1;
    chi_run(0, request, record);
    chi_check_error("WriteNoSnpFull, flits reversed", record, RespErrNonData);

    chi_run(0, chi_read(line), record);
    if (chi_value(record) != 64'h1234_5678_9abc_def0) begin
      error($sformatf("word after refused line writes reads %0h", chi_value(record)));
    end
    chi_summary("top_chi_full_writes");
  endtask

  // records of the CHI codes against the model's, in order within each slice
  task automatic chi_check_log(string what);
    errlog_rec_t records[$];
    int unsigned dropped;
    int unsigned count = 0;
    logic [52:0] expected[NumSlices][$];
    for (int unsigned s = 0; s < NumSlices; s++) expected[s] = u_model.chi_log[s];
    errlog_drain(records, dropped);
    if (dropped != 0) error($sformatf("%s: %0d error records dropped", what, dropped));
    foreach (records[i]) begin
      logic [52:0] seen = {records[i].code, records[i].tile, records[i].slice, records[i].addr};
      int unsigned s = records[i].slice;
      if (records[i].code < ErrChiRefused) continue;
      count++;
      if (s >= NumSlices || expected[s].size() == 0) begin
        error($sformatf("%s: error record %0h not expected", what, seen));
        continue;
      end
      if (expected[s][0] != seen) begin
        error($sformatf("%s: error record %0h, expected %0h", what, seen, expected[s][0]));
      end
      void'(expected[s].pop_front());
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      foreach (expected[s][i]) error($sformatf("%s: record %0h missing", what, expected[s][i]));
      u_model.chi_log[s].delete();
    end
    $display("%s: %0d records of the CHI codes", what, count);
  endtask

  // The log holds 16 records, fewer than the test makes, so it is read after each group.
  task automatic chi_drain_log(string what);
    wait_cycles(20);
    chi_check_log(what);
  endtask

  task automatic chi_check_counters();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      logic [31:0] value;
      read_counter(s, CntChiOp, value);
      u_model.chi_check_counter(s, 1'b0, value);
      read_counter(s, CntChiErr, value);
      u_model.chi_check_counter(s, 1'b1, value);
    end
  endtask

  task automatic test_chi_errors();
    int unsigned slice = 1 % NumSlices;
    logic [47:0] bad = chi_addr(slice, 90);
    logic [47:0] bypass = chi_addr(slice, 91);
    logic [6:0] maintenance[6] = '{ReqCleanShared, ReqCleanInvalid, ReqMakeInvalid,
                                   ReqCleanSharedPersist, ReqCleanInvalidPoPA,
                                   ReqCleanSharedPersistSep};
    chi_record_t record;
    chi_request_t request;
    logic [5:0] status;
    logic [63:0] old;
    wait_init();

    // a double-bit error stored by a CHI write, then every kind of access to the word
    chi_run(slice, chi_write(bad, Size8, 64'h1111_2222_3333_4444), record);
    ecc_arm(sync_addr(slice, 90), 32'h0000_0003, 32'h0, 8'h00);
    chi_run(slice, chi_write(bad, Size8, 64'h5555_6666_7777_8888), record);
    chi_check_error("armed write", record, RespErrOk);
    expect_disarmed("CHI write");
    chi_run(slice, chi_read(bad), record);
    chi_check_error("read of a bad word", record, RespErrData);
    if (record.read_poison[bad[5]] != 4'(1 << bad[4:3]) || record.read_data[bad[5]] != 0) begin
      error($sformatf("read of a bad word: data %0h poison %b", record.read_data[bad[5]],
                      record.read_poison[bad[5]]));
    end
    chi_run(slice, chi_atomic(ReqAtomicLoad | AtomicAdd, bad, Size8, 1'b0, 64'h1), record);
    chi_check_error("AtomicLoad of a bad word", record, RespErrNonData);
    chi_run(slice, chi_atomic(ReqAtomicStore | AtomicSet, bad, Size8, 1'b0, 64'h1), record);
    chi_check_error("AtomicStore of a bad word", record, RespErrNonData);
    chi_run(slice, chi_write(bad, Size8, 64'h0, 8'hff), record);
    chi_check_error("full write of a bad word", record, RespErrNonData);
    amo_run(0, 0, sync_addr(slice, 90), AmoAdd, 1'b1, WakeNone, 64'h1, 64'h0, status, old);
    if (status[3:0] != StEcc) error($sformatf("tile AMO of the bad word ended %0h", status));

    // the same through the bypass, with the armed write and three accesses back to back
    ecc_arm(sync_addr(slice, 91), 32'h0001_0000, 32'h0000_0100, 8'h00);
    chi_submit(slice, chi_write(bypass, Size8, 64'h0102_0304_0506_0708));
    chi_submit(slice, chi_atomic(ReqAtomicLoad | AtomicAdd, bypass, Size8, 1'b0, 64'h10));
    chi_submit(slice, chi_atomic(ReqAtomicSwap, bypass, Size8, 1'b0, 64'h20));
    chi_submit(slice, chi_read(bypass));
    chi_collect("bypass");
    expect_disarmed("CHI write before the bypass");
    chi_drain_log("records of the bad words");

    // poisoned write data
    request = chi_write(chi_addr(slice, 92), Size8, 64'h77);
    request.poison[0] = 4'(1 << request.addr[4:3]);
    chi_run(slice, request, record);
    chi_check_error("poisoned write", record, RespErrNonData);
    request = chi_write(chi_addr(slice, 92, 2'd0, 4), Size4, 64'h77 << 32, 8'hf0);
    request.poison[0] = 4'(1 << ((request.addr[4:3] + 1) % 4));
    chi_run(slice, request, record);
    chi_check_error("write poisoned in another chunk", record, RespErrOk);
    request = chi_atomic(ReqAtomicLoad | AtomicAdd, chi_addr(slice, 92), Size8, 1'b0, 64'h5);
    request.data_resp_err = RespErrData;
    chi_run(slice, request, record);
    chi_check_error("atomic with DERR data", record, RespErrNonData);
    request = chi_atomic(ReqAtomicStore | AtomicAdd, chi_addr(slice, 92), Size4, 1'b0, 64'h5);
    request.data_resp_err = RespErrNonData;
    chi_run(slice, request, record);
    chi_check_error("atomic with NDERR data", record, RespErrNonData);
    request = chi_atomic(ReqAtomicSwap, chi_addr(slice, 92), Size8, 1'b0, 64'h5);
    request.cancel = 1'b1;
    chi_run(slice, request, record);
    chi_check_error("cancelled atomic", record, RespErrNonData);
    request = chi_write(chi_addr(slice, 92), Size8, 64'h99);
    request.cancel = 1'b1;
    chi_run(slice, request, record);
    chi_check_error("cancelled write", record, RespErrOk);
    request = chi_atomic(ReqAtomicCompare, chi_addr(slice, 92), Size16, 1'b0, 64'h0, 64'h1);
    request.poison[0] = 4'(1 << (request.addr[4:3] ^ 1));
    chi_run(slice, request, record);
    chi_check_error("compare poisoned in its swap half", record, RespErrNonData);
    chi_drain_log("records of poisoned data");

    // sizes and alignments that the port refuses
    chi_run(slice, chi_atomic(ReqAtomicLoad, chi_addr(slice, 93), Size2, 1'b0, 64'h1), record);
    chi_check_error("2-byte atomic", record, RespErrNonData);
    chi_run(slice, chi_atomic(ReqAtomicLoad, chi_addr(slice, 93, 2'd0, 4), Size8, 1'b0, 64'h1),
            record);
    chi_check_error("misaligned atomic", record, RespErrNonData);
    chi_run(slice, chi_atomic(ReqAtomicCompare, chi_addr(slice, 93, 2'd0, 4), Size16, 1'b0,
                              64'h1), record);
    chi_check_error("misaligned compare", record, RespErrNonData);
    chi_run(slice, chi_atomic(ReqAtomicCompare, chi_addr(slice, 93), Size32, 1'b0, 64'h1),
            record);
    chi_check_error("32-byte compare", record, RespErrNonData);
    chi_run(slice, chi_read(chi_addr(slice, 93), Size16), record);
    chi_check_error("16-byte read", record, RespErrNonData);
    chi_run(slice, chi_read(chi_addr(slice, 94), Size64), record);
    chi_check_error("64-byte read", record, RespErrNonData);
    if (record.read_count != 2) error($sformatf("64-byte read got %0d flits", record.read_count));
    chi_run(slice, chi_write(chi_addr(slice, 93), Size32, 64'h1), record);
    chi_check_error("32-byte write", record, RespErrNonData);

    // the port counts two data flits for the reserved size
    request = chi_read(chi_addr(slice, 94), 3'd7);
    request.read_flits = 2;
    chi_run(slice, request, record);
    chi_check_error("reserved size", record, RespErrNonData);
    chi_drain_log("records of refused sizes");

    // opcodes that the port refuses
    request = chi_plain(ReqReadNoSnpSep, chi_addr(slice, 95), Size8);
    request.order = 2'b10;
    request.expect_receipt = 1'b1;
    chi_run(slice, request, record);
    chi_check_error("ReadNoSnpSep", record, RespErrNonData);
    chi_run(slice, chi_plain(ReqWriteNoSnpZero, chi_addr(slice, 95), Size64), record);
    chi_check_error("WriteNoSnpZero", record, RespErrNonData);
    chi_run(slice, chi_plain(ReqWriteNoSnpDef, chi_addr(slice, 95), Size64), record);
    chi_check_error("WriteNoSnpDef", record, RespErrNonData);
    chi_run(slice, chi_plain(ReqWriteNoSnpPtlCleanInv, chi_addr(slice, 95), Size8), record);
    chi_check_error("WriteNoSnpPtlCleanInv", record, RespErrNonData);
    chi_run(slice, chi_plain(ReqWriteNoSnpFullCleanShPerSep, chi_addr(slice, 95), Size64),
            record);
    chi_check_error("WriteNoSnpFullCleanShPerSep", record, RespErrNonData);
    chi_run(slice, chi_plain(7'h7f, chi_addr(slice, 95), Size8), record);
    chi_check_error("reserved opcode", record, RespErrNonData);
    chi_drain_log("records of refused opcodes");

    // cache maintenance has nothing to do, and is refused at alias 3
    foreach (maintenance[i]) begin
      chi_run(slice, chi_plain(maintenance[i], chi_addr(slice, 96), Size64), record);
      chi_check_error(opcode_name(maintenance[i]), record, RespErrOk);
      chi_run(slice, chi_plain(maintenance[i], chi_addr(slice, 96, 2'd3), Size64), record);
      chi_check_error($sformatf("%s at alias 3", opcode_name(maintenance[i])), record,
                      RespErrNonData);
    end
    chi_run(slice, chi_plain(ReqPrefetchTgt, chi_addr(slice, 96, 2'd3), Size64), record);

    // direct data and write transfers
    request = chi_read(chi_addr(slice, 97), Size4);
    request.return_nid = 11'h033;
    request.return_txn_id = 12'h7a5;
    chi_run(slice, request, record);
    chi_check_error("read with direct data", record, RespErrOk);
    request = chi_write(chi_addr(slice, 97), Size8, 64'habcd);
    request.return_nid = 11'h034;
    request.return_txn_id = 12'h5a7;
    request.do_dwt = 1'b1;
    chi_run(slice, request, record);
    chi_check_error("direct write", record, RespErrOk);
    request = chi_atomic(ReqAtomicLoad | AtomicAdd, chi_addr(slice, 97), Size8, 1'b0, 64'h1);
    request.return_nid = 11'h035;
    request.return_txn_id = 12'h0ff;
    chi_run(slice, request, record);
    chi_check_error("atomic with direct data", record, RespErrOk);

    // records and counters, before and after COUNTER_CLEAR
    wait_cycles(20);
    chi_check_log("CHI error records");
    chi_check_counters();
    csr_write(CsrCounterClear, 32'(1 << slice));
    chi_check_counters();
    chi_summary("top_chi_errors");
  endtask

  task automatic test_chi_wake();
    int unsigned slice = 0;
    logic [SyncAddrW-1:0] word = sync_addr(slice, 120);
    chi_record_t record;
    wait_init();

    // wake-one takes the oldest waiter, wake-all the others on the bytes written
    wait_launch(1, 0, word, 1'b1, 0);
    wait_cycles(60);
    wait_launch(2, 0, word, 1'b1, 0);
    wait_launch(3, 0, word, 1'b0, 0);
    wait_cycles(80);
    chi_run(slice, chi_atomic(ReqAtomicStore | AtomicAdd, chi_addr(slice, 120, WakeOne), Size8,
                              1'b0, 64'h1), record);
    expect_woken(1, 0, "CHI wake-one, oldest waiter");
    wait_cycles(60);
    expect_asleep(2, 0, "second waiter after a CHI wake-one");
    chi_run(slice, chi_write(chi_addr(slice, 120, WakeAll, 4), Size4, 64'h5 << 32, 8'hf0),
            record);
    expect_woken(2, 0, "CHI wake-all, 64-bit waiter");
    wait_cycles(60);
    expect_asleep(3, 0, "low-half waiter after a high-half write");

    // no wake from alias 0, from the refused alias 3 or from a write that changes nothing
    wait_launch(4, 0, word, 1'b1, 64'h0000_0005_0000_0001);
    wait_cycles(80);
    chi_run(slice, chi_atomic(ReqAtomicLoad | AtomicEor, chi_addr(slice, 120, WakeNone), Size4,
                              1'b0, 64'h2), record);
    chi_run(slice, chi_atomic(ReqAtomicLoad | AtomicEor, chi_addr(slice, 120, 2'd3), Size4, 1'b0,
                              64'h4), record);
    chi_check_error("atomic at alias 3", record, RespErrNonData);
    chi_run(slice, chi_write(chi_addr(slice, 120, WakeAll), Size4, 64'h3, 8'h0f), record);
    wait_cycles(60);
    expect_asleep(3, 0, "low-half waiter after three writes that wake nobody");
    expect_asleep(4, 0, "64-bit waiter after three writes that wake nobody");
    chi_run(slice, chi_atomic(ReqAtomicStore | AtomicSet, chi_addr(slice, 120, WakeAll), Size4,
                              1'b0, 64'h80), record);
    expect_woken(3, 0, "CHI wake-all, low-half waiter");
    expect_woken(4, 0, "CHI wake-all, second waiter");

    // a CHI wake-all meets the waiter's clock-gate entry at every offset
    for (int unsigned delay = 0; delay <= 24; delay++) begin
      int unsigned read;
      int unsigned number;
      axi_result_t result;
      set_gate(6, 1'b1, delay % 4, delay % 4, 1, 1 + delay % 3);
      chi_run(slice, chi_read(chi_addr(slice, 121)), record);
      wait_launch(6, 1, sync_addr(slice, 121), 1'b1, chi_value(record));
      wait_cycles(40);
      number = chi_post(slice, chi_atomic(ReqAtomicLoad | AtomicAdd,
                                          chi_addr(slice, 121, WakeAll), Size8, 1'b0, 64'h1));
      wait_cycles(delay);
      read = post_read(6, reg_addr(1, WinWait));
      wait_result(read, result);
      if (result.data[0][5:0] != {2'b00, StOk}) begin
        error($sformatf("delay %0d: WAIT returned %0h", delay, result.data[0]));
      end
      chi_wait(number, record);
      wait_cycles(4);
      if (frozen[6] || wake[6] || wait_ack[6] || wait_req[6]) begin
        error($sformatf("delay %0d: tile 6 left with frozen %0d wake %0d ack %0d req %0d", delay,
                        frozen[6], wake[6], wait_ack[6], wait_req[6]));
      end
    end
    chi_summary("top_chi_wake");
  endtask

  // the first request's data is held back, so the second's arrives first
  task automatic test_chi_reverse();
    int unsigned slice = NumSlices - 1;
    chi_request_t first;
    chi_request_t second;
    chi_record_t record;
    chi_record_t other;
    int unsigned numbers[2];
    wait_init();

    for (int unsigned round = 0; round < 4; round++) begin
      logic [47:0] addr = chi_addr(slice, 130 + round);
      logic [63:0] early = {$urandom, $urandom};
      logic [63:0] late = {$urandom, $urandom};
      if (round < 2) begin
        first  = chi_write(addr, Size8, early);
        second = chi_write(addr, Size8, late);
      end else begin
        first  = chi_atomic(ReqAtomicSwap, addr, Size8, 1'b0, early);
        second = chi_atomic(ReqAtomicLoad | AtomicEor, addr, Size8, 1'b0, late);
      end
      first.data_delay = 30 + 10 * round;
      numbers[0] = chi_post(slice, first);
      numbers[1] = chi_post(slice, second);
      chi_wait(numbers[0], record);
      chi_wait(numbers[1], other);
      if (other.data_last_cycle >= record.data_last_cycle) begin
        error($sformatf("round %0d: data flits not reversed", round));
      end
      if (round >= 2 && chi_value(other) != early) begin
        error($sformatf("round %0d: second atomic saw %0h, expected %0h", round,
                        chi_value(other), early));
      end
      chi_run(slice, chi_read(addr), record);
      if (chi_value(record) != (round < 2 ? late : early ^ late)) begin
        error($sformatf("round %0d: word reads %0h after both", round, chi_value(record)));
      end
    end
    chi_summary("top_chi_reverse");
  endtask

  function automatic int unsigned chi_number(string name);
    case (name)
      "top_chi_opcodes": return 1;
      "top_chi_opcodes_large": return 2;
      "top_chi_big_endian": return 3;
      "top_chi_full_writes": return 4;
      "top_chi_errors": return 5;
      "top_chi_wake": return 6;
      "top_chi_reverse": return 7;
      default: return 0;
    endcase
  endfunction

  function automatic bit chi_known(string name);
    return chi_number(name) != 0;
  endfunction

  // one process per test, as for the AMO group
  int unsigned chi_selected = 0;
  bit chi_finished = 1'b0;

  initial begin
    wait (chi_selected == 1 || chi_selected == 2);
    test_chi_opcodes(chi_selected == 2);
    chi_finished = 1'b1;
  end

  initial begin
    wait (chi_selected == 3);
    test_chi_big_endian();
    chi_finished = 1'b1;
  end

  initial begin
    wait (chi_selected == 4);
    test_chi_full_writes();
    chi_finished = 1'b1;
  end

  initial begin
    wait (chi_selected == 5);
    test_chi_errors();
    chi_finished = 1'b1;
  end

  initial begin
    wait (chi_selected == 6);
    test_chi_wake();
    chi_finished = 1'b1;
  end

  initial begin
    wait (chi_selected == 7);
    test_chi_reverse();
    chi_finished = 1'b1;
  end

  task automatic chi_test(string name);
    chi_selected = chi_number(name);
    wait (chi_finished);
  endtask
