  task automatic ecc_arm(logic [SyncAddrW-1:0] addr, logic [31:0] low, logic [31:0] high,
                         logic [7:0] check);
    logic [31:0] data;
    csr_write(CsrEccAddr, 32'(addr));
    csr_write(CsrEccMaskLo, low);
    csr_write(CsrEccMaskHi, high);
    csr_write(CsrEccCtrl, {1'b1, 23'h0, check});
    csr_read(CsrEccCtrl, data);
    if (data != {1'b1, 23'h0, check}) error($sformatf("ECC_CTRL reads %0h after arming", data));
  endtask

  task automatic expect_disarmed(string what);
    logic [31:0] data;
    csr_read(CsrEccCtrl, data);
    if (data[31]) error($sformatf("%s: ECC_CTRL[31] still set after the armed write", what));
  endtask

  // several launches of one tile presented back to back, so that they meet in the home pipeline
  task automatic amo_burst(int unsigned t, int unsigned first_window, logic [SyncAddrW-1:0] addr[$],
                           logic [3:0] opcode[$], bit size64[$], logic [63:0] operand[$],
                           output logic [5:0] status[$], output logic [63:0] old[$]);
    int unsigned numbers[$];
    logic [1:0] resp;
    foreach (addr[i]) axi_write(t, reg_addr(first_window + i, WinArg0), operand[i], resp);
    foreach (addr[i]) begin
      numbers.push_back(post_write(t, reg_addr(first_window + i, WinAmo),
                                   amo_command(addr[i], opcode[i], size64[i], WakeAll)));
    end
    foreach (numbers[i]) begin
      axi_result_t result;
      wait_result(numbers[i], result);
      if (result.resp != AxiRespOkay) error($sformatf("back-to-back launch %0d answered %0d", i, result.resp));
    end
    status.delete();
    old.delete();
    foreach (addr[i]) begin
      logic [5:0] code;
      logic [63:0] value = '0;
      finish_window(t, first_window + i, code);
      if (code[3:0] == StOk) axi_read(t, reg_addr(first_window + i, WinResult), value, resp);
      status.push_back(code);
      old.push_back(value);
    end
  endtask

  task automatic check_records(string what, logic [SyncAddrW-1:0] addr, int unsigned tile,
                               logic [3:0] code, int unsigned low, int unsigned high);
    errlog_rec_t records[$];
    int unsigned dropped;
    int unsigned slice = addr / SliceSyncBytes;
    errlog_drain(records, dropped);
    if (records.size() < low || records.size() > high || dropped != 0) begin
      error($sformatf("%s: %0d error records and %0d dropped, expected %0d to %0d", what,
                      records.size(), dropped, low, high));
    end
    foreach (records[i]) begin
      // the record may name the operation's byte address or its word
      if ((records[i].addr != 40'(addr) && records[i].addr != 40'(addr & ~SyncAddrW'(7))) ||
          records[i].slice != slice || records[i].tile != tile || records[i].code != code) begin
        error($sformatf("%s: record addr %0h slice %0d tile %0d code %0d, expected %0h %0d %0d %0d",
                        what, records[i].addr, records[i].slice, records[i].tile, records[i].code,
                        addr, slice, tile, code));
      end
    end
    $display("%s: %0d record(s) of code %0d", what, records.size(), code);
  endtask

  task automatic test_amo_ecc_bypass();
    int unsigned t = 1;
    logic [SyncAddrW-1:0] word = sync_addr(0, 33);
    logic [SyncAddrW-1:0] other = sync_addr(NumSlices - 1, 77);
    logic [63:0] value = 64'h0123_4567_89ab_cdef;
    logic [63:0] old;
    logic [5:0] status[$];
    logic [63:0] olds[$];
    logic [5:0] code;
    logic [63:0] a = 64'h0000_0001_0000_0003;
    logic [63:0] b = 64'h0000_0000_7000_0001;
    logic [63:0] c = 64'h00ff_0000_0000_00f0;
    logic [31:0] data;
    wait_init();
    for (int unsigned i = 0; i < NumTiles; i++) set_gate(i, 1'b1, 0, 2, 1, 2);

    // an armed injection waits for a write: LOAD writes nothing
    ecc_arm(word, 32'h0000_0020, 32'h0, 8'h00);
    amo_ok(t, 0, word, AmoLoad, 1'b1, WakeNone, '0, old);
    csr_read(CsrEccCtrl, data);
    if (!data[31]) error("ECC_CTRL[31] cleared by a LOAD");

    // single data bit: the swap stores it, the next operations read it corrected
    amo_ok(t, 0, word, AmoSwap, 1'b1, WakeNone, value, old);
    expect_disarmed("single data bit");
    amo_burst(t, 0, '{word, word, word + 4, word}, '{AmoAdd, AmoAdd, AmoXor, AmoLoad},
              '{1'b1, 1'b0, 1'b0, 1'b1}, '{a, b, c, 0}, status, olds);
    foreach (status[i]) begin
      if (status[i] != {2'b00, StOk}) error($sformatf("corrected burst operation %0d ended %0h", i, status[i]));
    end
    begin
      logic [63:0] v1 = value + a;
      logic [63:0] v2 = {v1[63:32], v1[31:0] + b[31:0]};
      logic [63:0] v3 = {v2[63:32] ^ c[31:0], v2[31:0]};
      if (olds[0] != value || olds[1] != {32'h0, v1[31:0]} || olds[2] != {32'h0, v2[63:32]} ||
          olds[3] != v3) begin
        error($sformatf("corrected burst results %0h %0h %0h %0h, expected %0h %0h %0h %0h", olds[0],
                        olds[1], olds[2], olds[3], value, v1[31:0], v2[63:32], v3));
      end
      value = v3;
    end
    check_records("single data bit", word, t, ErrEccCorrected, 1, 1);

    // single check bit, then two tiles on the word in the same cycle
    ecc_arm(word, 32'h0, 32'h0, 8'h04);
    amo_ok(t, 0, word, AmoSwap, 1'b1, WakeNone, value + 1, old);
    expect_disarmed("single check bit");
    fork
      amo_ok(2, 0, word, AmoAdd, 1'b1, WakeAll, 64'h10, old);
      amo_ok(3, 0, word, AmoAdd, 1'b1, WakeAll, 64'h100, old);
    join
    begin
      errlog_rec_t records[$];
      int unsigned dropped;
      errlog_drain(records, dropped);
      if (records.size() != 1 || records[0].code != ErrEccCorrected || !(records[0].tile inside {2, 3})) begin
        error($sformatf("single check bit: %0d records, first code %0d tile %0d", records.size(),
                        records.size() ? records[0].code : 0, records.size() ? records[0].tile : 0));
      end
    end
    amo_ok(t, 0, word, AmoLoad, 1'b1, WakeNone, '0, old);
    if (old != value + 1 + 64'h110) error($sformatf("word reads %0h after the corrected pair", old));

    // single high data bit on another slice, read by a 32-bit operation
    ecc_arm(other, 32'h0, 32'h0100_0000, 8'h00);
    amo_ok(t, 1, other, AmoSwap, 1'b1, WakeNone, 64'hfeed_0000_0000_beef, old);
    amo_ok(t, 1, other + 4, AmoLoad, 1'b0, WakeNone, '0, old);
    if (old != 64'hfeed_0000) error($sformatf("corrected high half reads %0h", old));
    check_records("single high bit", other + 4, t, ErrEccCorrected, 1, 1);

    // double bit: the older operation and the younger one behind it answer ECC
    ecc_arm(word, 32'h0000_0003, 32'h0, 8'h00);
    amo_ok(t, 0, word, AmoSwap, 1'b1, WakeNone, 64'h5555_aaaa_5555_aaaa, old);
    expect_disarmed("double bit");
    amo_burst(t, 0, '{word, word, word + 4}, '{AmoAdd, AmoSwap, AmoOr}, '{1'b1, 1'b1, 1'b0},
              '{a, b, c}, status, olds);
    foreach (status[i]) begin
      if (status[i] != {2'b00, StEcc}) error($sformatf("uncorrectable burst operation %0d ended %0h", i, status[i]));
    end
    check_records("double bit, burst", word, t, ErrEccFatal, 1, 3);

    // the word keeps answering ECC, for every size and for waits
    amo_run(t, 0, word, AmoLoad, 1'b1, WakeNone, '0, '0, code, old);
    if (code != {2'b00, StEcc}) error($sformatf("LOAD of the failed word ended %0h", code));
    amo_run(t, 0, word + 4, AmoSwap, 1'b0, WakeNone, 64'h1, '0, code, old);
    if (code != {2'b00, StEcc}) error($sformatf("32-bit SWAP of the failed word ended %0h", code));
    wait_launch(t, 2, word, 1'b1, 64'h5555_aaaa_5555_aaaa);
    finish_window(t, 2, code);
    if (code != {2'b00, StEcc}) error($sformatf("WAIT on the failed word ended %0h", code));
    check_records("double bit, later operations", word, t, ErrEccFatal, 1, 3);

    // other words are not affected
    amo_ok(t, 3, word + 8, AmoAdd, 1'b1, WakeNone, 64'h7, old);
    amo_ok(t, 3, word + 8, AmoLoad, 1'b1, WakeNone, 64'h0, old);
    if (old != 64'h7) error($sformatf("neighbour word reads %0h", old));

    // rst_ni zeroes the word again
    system_reset();
    wait_init();
    amo_ok(t, 0, word, AmoLoad, 1'b1, WakeNone, '0, old);
    if (old != 0) error($sformatf("failed word reads %0h after rst_ni", old));
    csr_read(CsrErrLogStatus, data);
    if (data != 0) error($sformatf("ERRLOG_STATUS %0h after rst_ni", data));
    u_model.check_drained();
  endtask
