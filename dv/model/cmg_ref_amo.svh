  // a window whose AMO or WAIT_ADDR outcome is decided by the sync word model
  localparam logic [3:0] AmoCodeOpen = 4'hf;
  localparam int unsigned WaiterEntries = Cfg.waiter_entries;
  localparam int unsigned SliceSyncWords = SliceSyncBytes / 8;
  localparam longint unsigned AmoSearchLimit = 2000000;
  localparam int unsigned AmoMaxCandidates = 256;
  // the CHI port of slice s orders its operations as one more source, NumTiles + s
  localparam int unsigned NumSources = NumTiles + NumSlices;

  // the interface gives no bound on the zeroing sweep; the model allows this many cycles
  // after rst_ni before INIT_STATUS bit 1 must read 1
  localparam longint unsigned SyncClearAllowance = 6000;

  typedef struct {
    int unsigned     tile;
    int unsigned     window;
    int unsigned     word;
    bit              is_wait;
    logic [3:0]      opcode;
    logic [1:0]      wake;
    bit              size64;
    bit              high;
    logic [63:0]     operand;
    logic [63:0]     compare;
    bit              operand_known;
    bit              compare_known;
    longint unsigned launch_cycle;
    longint unsigned final_cycle;
    bit              final_seen;
    logic [3:0]      code;
    bit              old_seen;
    bit              old_lost;
    logic [63:0]     old;
    bit              dropped;
    longint unsigned reset_cycle;
    bit              settled;
    bit              chi;
    bit              chi_skip;
    logic [1:0]      chi_kind;
    logic [1:0]      chi_halves;
    logic [7:0]      chi_mask;
    bit              chi_reverse;
  } amo_op_t;

  // one possible state of a sync word: value, which halves are known, stored error
  // (0 none, 1 single, 2 double) and whether the ECC injection is armed on it
  typedef struct packed {
    logic [63:0] value;
    logic [1:0]  known;
    logic [1:0]  err;
    logic        armed;
  } amo_word_t;

  bit amo_unsupported = 1'b0;
  bit amo_trace = 1'b0;
  int unsigned amo_next_id = 1;
  amo_op_t amo_ops[int unsigned];
  int unsigned amo_round[int unsigned][$];
  int unsigned amo_unsettled[int unsigned];
  amo_word_t amo_cands[int unsigned][$];
  bit amo_ecc_possible[int unsigned];
  logic [7:0] amo_arg_known[NumTiles][NumWindows][2];
  int unsigned amo_win_op[NumTiles][NumWindows];
  bit amo_win_has_result[NumTiles][NumWindows];
  logic [63:0] amo_win_result[NumTiles][NumWindows];
  int unsigned amo_dropped[NumTiles][$];
  int unsigned amo_ready[$];
  bit amo_drain_pending = 1'b0;
  bit amo_arm_uncertain = 1'b0;
  logic [1:0] amo_arm_kind = 2'd0;
  logic [1:0] init_seen = 2'b00;

  // per slice counts of launches that reach the home, and of those cut by a tile reset
  int unsigned amo_sent[NumSlices];
  int unsigned amo_cut[NumSlices];
  int unsigned wait_sent[NumSlices];
  int unsigned wait_cut[NumSlices];

  // statistics
  int unsigned amo_rounds_checked = 0;
  int unsigned amo_ops_checked = 0;
  longint unsigned amo_search_nodes = 0;

  // a slice with fewer words than its 16 KiB stride ignores the index bits above them
  function automatic int unsigned amo_word_of(logic [SyncAddrW-1:0] sync_addr);
    int unsigned index = int'(sync_addr[SyncAddrW-1:3]);
    return index - index % SliceSyncWords + index % Cfg.sync_words;
  endfunction

  function automatic amo_word_t amo_zero_word();
    return '{value: '0, known: 2'b11, err: 2'd0, armed: 1'b0};
  endfunction

  function automatic string amo_op_text(amo_op_t op);
    if (op.chi) return chi_op_text(op);
    return $sformatf(
        "%s tile %0d window %0d %s%0d %s op %0d wake %0d arg %s cmp %s launched %0d final %0d code %0d old %s%s",
        op.is_wait ? "WAIT" : "AMO", op.tile, op.window, op.high ? "high " : "",
        op.size64 ? 64 : 32, op.dropped ? "dropped" : "", op.opcode, op.wake,
        op.operand_known ? hex(op.operand) : "?", op.compare_known ? hex(op.compare) : "?",
        op.launch_cycle, op.final_seen ? op.final_cycle : -1, op.final_seen ? op.code : -1,
        op.old_seen ? hex(op.old) : "?", op.old_lost ? " (lost)" : "");
  endfunction

  // launch of AMO or WAIT_ADDR
  function automatic void amo_launch(int unsigned t, int unsigned w, logic [6:0] offset,
                                     logic [DataW-1:0] data);
    logic [3:0] opcode = data[CmdAmoOpLsb+:4];
    logic [1:0] wake = data[CmdWakeLsb+:2];
    logic [SyncAddrW-1:0] sync_addr = data[SyncAddrW-1:0];
    logic size64 = data[CmdSizeBit];
    amo_op_t op;
    int unsigned word;
    int unsigned id;
    if (amo_trace) begin
      $display("amo [%0d] tile %0d window %0d launch %0h data %0h arg0 %0h", cycle, t, w, offset,
               data, arg[t][w][0]);
    end
    win[t][w].state = WinDone;
    win[t][w].code = StMisuse;
    if ((size64 && sync_addr[2:0] != 0) || (!size64 && sync_addr[1:0] != 0) ||
        sync_addr >= SyncLimit || (offset == WinAmo && (opcode > AmoCas || wake == 2'd3))) begin
      return;
    end
    win[t][w].state = WinPending;
    win[t][w].op = OpFinal;
    if (amo_unsupported) begin
      win[t][w].final_code = StUnsupported;
      return;
    end

    word = amo_word_of(sync_addr);
    op = '{tile: t, window: w, word: word, is_wait: offset == WinWaitAddr, opcode: opcode, wake: wake,
           size64: size64, high: sync_addr[2] && !size64, launch_cycle: cycle, default: '0};
    op.operand = arg[t][w][0];
    op.compare = arg[t][w][1];
    op.operand_known = size64 ? amo_arg_known[t][w][0] == 8'hff : amo_arg_known[t][w][0][3:0] == 4'hf;
    op.compare_known = size64 ? amo_arg_known[t][w][1] == 8'hff : amo_arg_known[t][w][1][3:0] == 4'hf;
    if (!size64) begin
      op.operand[63:32] = '0;
      op.compare[63:32] = '0;
    end
    if (op.is_wait) begin
      op.opcode = '0;
      op.wake = '0;
      wait_sent[word / SliceSyncWords]++;
    end else begin
      amo_sent[word / SliceSyncWords]++;
    end
    id = amo_next_id++;
    amo_ops[id] = op;
    amo_round[word].push_back(id);
    if (!amo_unsettled.exists(word)) amo_unsettled[word] = 0;
    amo_unsettled[word]++;
    win[t][w].final_code = AmoCodeOpen;
    win[t][w].items = id;
    if (!op.is_wait) amo_win_op[t][w] = id;
  endfunction

  // every accepted launch makes RESULT unspecified
  function automatic void amo_window_launch(int unsigned t, int unsigned w);
    int unsigned id = amo_win_op[t][w];
    int unsigned cut[$] = amo_dropped[t];

    // a later launch of the tile follows its purge, so whatever the reset cut has been executed
    amo_dropped[t].delete();
    foreach (cut[i]) amo_settle(cut[i]);
    if (id != 0 && amo_ops.exists(id) && !amo_ops[id].old_seen && amo_ops[id].final_seen) begin
      amo_ops[id].old_lost = 1'b1;
      amo_settle(id);
    end
    amo_win_op[t][w] = 0;
    amo_win_has_result[t][w] = 1'b0;
  endfunction

  function automatic void amo_arg_write(int unsigned t, int unsigned w, int unsigned index,
                                        logic [AxiStrbW-1:0] strb);
    amo_arg_known[t][w][index] |= strb;
  endfunction

  // codes a pending AMO or WAIT_ADDR may end with; the serial order check decides the rest
  function automatic void amo_status_options(int unsigned id, ref logic [6:0] options[$]);
    amo_op_t op;
    int unsigned word;
    if (!amo_ops.exists(id)) return;
    op = amo_ops[id];
    word = amo_op_word(id);
    options.push_back(status_value(StOk, 1'b0, 1'b0));
    if (amo_ecc_possible.exists(word)) options.push_back(status_value(StEcc, 1'b0, 1'b0));
    if (op.is_wait) begin
      options.push_back(status_value(StMismatch, 1'b0, 1'b0));
      if (amo_full_possible(word / SliceSyncWords)) options.push_back(status_value(StFull, 1'b0, 1'b0));
    end
  endfunction

  function automatic int unsigned amo_op_word(int unsigned id);
    return amo_ops[id].word;
  endfunction

  // FULL needs all 256 entries of the home possibly taken by other waits
  function automatic bit amo_full_possible(int unsigned slice);
    int unsigned open = 0;
    foreach (amo_round[word]) begin
      if (word / SliceSyncWords != slice) continue;
      foreach (amo_round[word][i]) begin
        amo_op_t op = amo_ops[amo_round[word][i]];
        if (op.is_wait && (!op.final_seen || (op.dropped && !op.settled))) open++;
      end
    end
    return open > WaiterEntries;
  endfunction

  // final STATUS of an AMO or WAIT_ADDR seen by a STATUS or WAIT read
  function automatic void amo_observe(int unsigned t, int unsigned w, logic [3:0] code);
    int unsigned id = win[t][w].items;
    if (amo_trace) $display("amo [%0d] tile %0d window %0d seen %0h", cycle, t, w, code);
    win[t][w].state = WinDone;
    win[t][w].code = code;
    win[t][w].op = OpNone;
    if (!amo_ops.exists(id)) return;
    amo_ops[id].final_seen = 1'b1;
    amo_ops[id].final_cycle = cycle;
    amo_ops[id].code = code;
    if (amo_ops[id].is_wait || code != StOk) amo_settle(id);
  endfunction

  // RESULT read, checked only after an AMO that ended OK
  function automatic void amo_result_read(int unsigned t, int unsigned w, logic [DataW-1:0] data,
                                          longint unsigned ar_cycle);
    int unsigned id = amo_win_op[t][w];
    if (win[t][w].state != WinDone || win[t][w].code != StOk || id == 0) return;
    if (ar_cycle <= settle_cycle[t][w]) return;
    if (amo_win_has_result[t][w]) begin
      if (data != amo_win_result[t][w]) begin
        fail($sformatf("tile %0d window %0d RESULT %s, read before as %s", t, w, hex(data),
                       hex(amo_win_result[t][w])));
      end
      return;
    end
    amo_win_has_result[t][w] = 1'b1;
    amo_win_result[t][w] = data;
    if (!amo_ops.exists(id) || amo_ops[id].old_seen) return;
    if (!amo_ops[id].size64 && data[63:32] != 0) begin
      fail($sformatf("tile %0d window %0d RESULT %s of a 32-bit AMO is not zero-extended", t, w,
                     hex(data)));
    end
    amo_ops[id].old = data;
    amo_ops[id].old_seen = 1'b1;
    amo_settle(id);
  endfunction

  function automatic void amo_settle(int unsigned id);
    int unsigned word;
    if (!amo_ops.exists(id) || amo_ops[id].settled) return;
    amo_ops[id].settled = 1'b1;
    word = amo_op_word(id);
    amo_unsettled[word]--;
    if (amo_unsettled[word] == 0) amo_ready.push_back(word);
  endfunction

  // rounds are closed once per cycle from one place, which keeps the search out of the many
  // call sites that Verilator inlines
  function automatic void amo_tick();
    while (amo_ready.size() != 0) begin
      int unsigned word = amo_ready.pop_front();
      if (amo_unsettled.exists(word) && amo_unsettled[word] == 0) amo_close(word);
    end
    if (amo_drain_pending) begin
      amo_drain_pending = 1'b0;
      foreach (amo_round[word]) begin
        fail($sformatf("word %s: %0d operations without a final outcome", hex(word * 8),
                       amo_unsettled[word]));
      end
    end
  endfunction

  // tile reset: outcomes of the tile's open operations are no longer seen
  function automatic void amo_tile_reset(int unsigned t);
    int unsigned ids[$];
    foreach (amo_ops[id]) begin
      if (amo_ops[id].tile != t || amo_ops[id].settled) continue;
      if (!amo_ops[id].final_seen) begin
        amo_ops[id].dropped = 1'b1;
        amo_ops[id].reset_cycle = cycle;
        amo_ops[id].final_cycle = Never;
        amo_dropped[t].push_back(id);
        if (amo_ops[id].is_wait) begin
          wait_cut[amo_op_word(id) / SliceSyncWords]++;
          errlog_possible = 1;
        end else begin
          amo_cut[amo_op_word(id) / SliceSyncWords]++;
        end
      end else begin
        amo_ops[id].old_lost = 1'b1;
      end
    end
    foreach (amo_ops[id]) begin
      if (amo_ops[id].tile == t && !amo_ops[id].settled && !amo_ops[id].dropped) ids.push_back(id);
    end
    foreach (ids[i]) amo_settle(ids[i]);
    for (int unsigned w = 0; w < NumWindows; w++) begin
      amo_win_op[t][w] = 0;
      amo_win_has_result[t][w] = 1'b0;
      amo_arg_known[t][w] = '{default: '1};
    end
  endfunction

  function automatic void amo_reset_all();
    amo_ops.delete();
    amo_round.delete();
    amo_unsettled.delete();
    amo_cands.delete();
    amo_ecc_possible.delete();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      amo_dropped[t].delete();
      for (int unsigned w = 0; w < NumWindows; w++) begin
        amo_win_op[t][w] = 0;
        amo_win_has_result[t][w] = 1'b0;
        amo_arg_known[t][w] = '{default: '1};
      end
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      amo_sent[s] = 0;
      amo_cut[s] = 0;
      wait_sent[s] = 0;
      wait_cut[s] = 0;
    end
    amo_ready.delete();
    amo_drain_pending = 1'b0;
    amo_arm_uncertain = 1'b0;
    init_seen = 2'b00;
  endfunction

  // ECC injection armed or disarmed by an ECC_CTRL write
  function automatic void amo_arm_change();
    int unsigned word = amo_word_of(csr_ecc_addr[SyncAddrW-1:0]);
    int unsigned flips = $countones(csr_ecc_lo) + $countones(csr_ecc_hi) +
        $countones(csr_ecc_ctrl[7:0]);
    amo_arm_uncertain = 1'b0;
    amo_arm_kind = flips == 0 ? 2'd0 : flips == 1 ? 2'd1 : 2'd2;
    if (!amo_cands.exists(word)) amo_cands[word].push_back(amo_zero_word());
    foreach (amo_cands[word][i]) amo_cands[word][i].armed = csr_ecc_ctrl[31];
    if (csr_ecc_ctrl[31] && flips != 0) begin
      amo_ecc_possible[word] = 1'b1;
      errlog_possible = 1;
    end
  endfunction

  // ECC_CTRL read: the arm bit clears at a write the model places only once the round closes
  function automatic logic [31:0] amo_ecc_ctrl_expected(logic [31:0] data);
    int unsigned word = amo_word_of(csr_ecc_addr[SyncAddrW-1:0]);
    logic [31:0] expected = csr_ecc_ctrl;
    if (amo_unsupported) return expected;
    if (csr_ecc_ctrl[31] && (amo_arm_uncertain || (amo_round.exists(word) &&
                                                   amo_round[word].size() != 0))) begin
      expected[31] = data[31];
    end
    return expected;
  endfunction

  function automatic logic [31:0] amo_init_expected(logic [31:0] data);
    logic [31:0] expected = 32'h3;
    if (cycle < reset_end_cycle + 400 && !init_seen[0]) expected[0] = data[0];
    if (cycle < reset_end_cycle + SyncClearAllowance && !init_seen[1]) expected[1] = data[1];
    init_seen |= data[1:0];
    return expected;
  endfunction

  // serial order search over one closed round of a word

  amo_op_t sr_op[$];
  bit sr_placed[$];
  bit sr_ghost[$];
  longint unsigned sr_zob[$];
  int unsigned sr_need[$];
  int unsigned sr_final_order[$];
  int unsigned sr_tile_list[NumSources][$];
  int unsigned sr_tile_next[NumSources];
  int unsigned sr_wl[$];
  longint unsigned sr_hash_placed;
  bit sr_visited[longint unsigned];
  amo_word_t sr_results[$];
  bit sr_result_seen[logic [$bits(amo_word_t)-1:0]];
  longint unsigned sr_nodes;
  int unsigned sr_ghost_ops;
  bit sr_order_free;
  bit sr_ecc_free;

  function automatic longint unsigned amo_mix(longint unsigned x);
    x ^= x >> 30;
    x *= 64'hbf58_476d_1ce4_e5b9;
    x ^= x >> 27;
    x *= 64'h94d0_49bb_1331_11eb;
    x ^= x >> 31;
    return x;
  endfunction

  function automatic longint unsigned amo_state_key(amo_word_t s);
    longint unsigned h = amo_mix(s.value ^ 64'h9e37_79b9_7f4a_7c15);
    longint unsigned set_hash = 0;
    h = amo_mix(h ^ longint'({s.known, s.err, s.armed}));
    if (sr_order_free) begin
      foreach (sr_wl[k]) set_hash += amo_mix(longint'(sr_wl[k] + 1));
      h = amo_mix(h ^ set_hash);
    end else begin
      foreach (sr_wl[k]) h = amo_mix(h ^ longint'(sr_wl[k] + 1));
    end
    return h ^ sr_hash_placed;
  endfunction

  function automatic logic [63:0] amo_compute(logic [3:0] opcode, bit size64, logic [63:0] old,
                                              logic [63:0] operand, logic [63:0] compare);
    logic [63:0] mask = size64 ? '1 : 64'hffff_ffff;
    logic [63:0] a = old & mask;
    logic [63:0] b = operand & mask;
    logic [63:0] c = compare & mask;
    logic signed [63:0] sa = size64 ? $signed(a) : $signed({{32{a[31]}}, a[31:0]});
    logic signed [63:0] sb = size64 ? $signed(b) : $signed({{32{b[31]}}, b[31:0]});
    case (opcode)
      AmoLoad: return a;
      AmoSwap: return b;
      AmoAdd: return (a + b) & mask;
      AmoAnd: return a & b;
      AmoOr: return a | b;
      AmoXor: return a ^ b;
      AmoSmin: return sa < sb ? a : b;
      AmoSmax: return sa > sb ? a : b;
      AmoUmin: return a < b ? a : b;
      AmoUmax: return a > b ? a : b;
      default: return a == c ? b : a;
    endcase
  endfunction

  function automatic logic [1:0] amo_halves(bit size64, bit high);
    return size64 ? 2'b11 : high ? 2'b10 : 2'b01;
  endfunction

  function automatic logic [63:0] amo_view(amo_word_t s, bit size64, bit high);
    return size64 ? s.value : {32'h0, high ? s.value[63:32] : s.value[31:0]};
  endfunction

  // checks a seen value against the known halves and adopts it into the unknown ones
  function automatic bit amo_match(ref amo_word_t s, input bit size64, input bit high,
                                   input logic [63:0] seen);
    logic [1:0] halves = amo_halves(size64, high);
    logic [63:0] placed = size64 ? seen : high ? {seen[31:0], 32'h0} : {32'h0, seen[31:0]};
    for (int h = 0; h < 2; h++) begin
      if (!halves[h]) continue;
      if (s.known[h] && s.value[32*h+:32] != placed[32*h+:32]) return 1'b0;
      s.value[32*h+:32] = placed[32*h+:32];
      s.known[h] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic bit amo_overlap(amo_op_t writer, amo_op_t waiter);
    logic [1:0] written = writer.chi ? writer.chi_halves : amo_halves(writer.size64, writer.high);
    return (written & amo_halves(waiter.size64, waiter.high)) != 0;
  endfunction

  // wake by a value-changing AMO; choice picks which dropped waiter, if any, took a wake-one
  // before its tile reset
  function automatic bit amo_wake(int unsigned i, int unsigned choice);
    amo_op_t op = sr_op[i];
    int unsigned ghosts = 0;
    int unsigned k = 0;
    while (k < sr_wl.size()) begin
      int unsigned j = sr_wl[k];
      if (!amo_overlap(op, sr_op[j])) begin
        k++;
        continue;
      end
      if (sr_ghost[j]) begin
        sr_wl.delete(k);
        if (op.wake == WakeOne) begin
          if (ghosts == choice) return op.launch_cycle < sr_op[j].reset_cycle;
          ghosts++;
        end
        continue;
      end
      if (sr_op[j].final_cycle <= op.launch_cycle) return 1'b0;
      sr_wl.delete(k);
      if (op.wake == WakeOne) return choice == ghosts;
    end
    return op.wake == WakeAll ? choice == 0 : choice == ghosts;
  endfunction

  function automatic int unsigned amo_variants(int unsigned i);
    if (sr_op[i].is_wait) return 2;
    if (sr_op[i].chi_skip) return 1;
    return (sr_op[i].dropped ? 1 : 0) + 2 * (sr_ghost_ops + 1);
  endfunction

  // one operation placed next in the order, variant v; returns 0 when inconsistent
  function automatic bit amo_step(int unsigned i, int unsigned v, ref amo_word_t s);
    amo_op_t op = sr_op[i];
    logic [1:0] halves = amo_halves(op.size64, op.high);
    logic [63:0] old;
    logic [63:0] result;
    bit old_known;
    bit new_known;
    bit changed;
    bit changed_known;
    bit wrote = 1'b0;

    if (op.is_wait) begin
      logic [63:0] expected = op.operand;
      if (op.dropped) begin
        if (v == 0) return 1'b1;
        if (s.err == 2) return 1'b0;
        if (op.operand_known && !amo_match(s, op.size64, op.high, expected)) return 1'b0;
        sr_ghost[i] = 1'b1;
        sr_wl.push_back(i);
        return 1'b1;
      end
      if (op.code == StEcc) return v == 0 && s.err == 2;
      if (op.code == StFull) return v == 0;
      if (s.err == 2) return 1'b0;
      if (s.err == 1 && v == 1) begin
        s.err = 0;
        if (s.armed) begin
          s.err = amo_arm_kind;
          s.armed = 1'b0;
        end
      end else if (v != 0) begin
        return 1'b0;
      end
      if (op.code == StMismatch) begin
        if (op.operand_known && (s.known & halves) == halves &&
            amo_view(s, op.size64, op.high) == expected) return 1'b0;
        return 1'b1;
      end
      if (op.code != StOk) return 1'b0;
      if (op.operand_known) begin
        if (!amo_match(s, op.size64, op.high, expected)) return 1'b0;
      end
      sr_wl.push_back(i);
      return 1'b1;
    end

    if (op.chi) return chi_step(i, v, s);

    // far atomic
    if (op.dropped) begin
      if (v == 0) return 1'b1;
      v--;
      if (s.err == 2) return v == 0;
    end else if (op.code == StEcc) begin
      return v == 0 && s.err == 2;
    end else if (op.code != StOk || s.err == 2) begin
      return 1'b0;
    end
    if (s.err == 1) begin
      s.err = 0;
      wrote = 1'b1;
    end
    if (op.old_seen && !amo_match(s, op.size64, op.high, op.old)) return 1'b0;
    old_known = (s.known & halves) == halves;
    old = amo_view(s, op.size64, op.high);
    case (op.opcode)
      AmoLoad: new_known = old_known;
      AmoSwap: new_known = op.operand_known;
      AmoCas: new_known = old_known && op.compare_known && (op.operand_known || old != op.compare);
      default: new_known = old_known && op.operand_known;
    endcase
    result = amo_compute(op.opcode, op.size64, old, op.operand, op.compare);
    changed_known = old_known && new_known;
    changed = changed_known ? result != old : v[0];
    if (changed_known && v[0]) return 1'b0;
    if (op.opcode != AmoLoad) begin
      wrote = 1'b1;
      for (int h = 0; h < 2; h++) begin
        if (!halves[h]) continue;
        if (new_known) begin
          s.value[32*h+:32] = op.size64 ? result[32*h+:32] : result[31:0];
        end else if (changed) begin
          s.known[h] = 1'b0;
        end
      end
    end
    if (wrote && s.armed) begin
      s.err = amo_arm_kind;
      s.armed = 1'b0;
    end
    if (changed && op.wake != WakeNone) return amo_wake(i, v >> 1);
    return (v >> 1) == 0;
  endfunction

  // A wait that has no effect on the rest of the order can be placed as soon as it is enabled.
  // Moving it earlier keeps every order valid: ops it must follow are already placed, and a
  // wake-all between its old and new place was launched before its answer (else it would have
  // had to follow the wait). An OK wait qualifies only when no wake-one can see the waiter
  // list order, and neither it nor a MISMATCH may meet a stored ECC error it would correct.
  function automatic bit amo_eager(int unsigned i, amo_word_t s);
    amo_op_t op = sr_op[i];
    logic [1:0] halves = amo_halves(op.size64, op.high);
    if (!op.is_wait || op.dropped) return 1'b0;
    if (op.code == StFull) return 1'b1;
    if (!sr_ecc_free || s.err != 0 || s.armed) return 1'b0;
    if (op.code == StMismatch) begin
      return !(op.operand_known && (s.known & halves) == halves &&
               amo_view(s, op.size64, op.high) == op.operand);
    end
    return op.code == StOk && sr_order_free && op.operand_known && (s.known & halves) == halves &&
        amo_view(s, op.size64, op.high) == op.operand;
  endfunction

  function automatic void amo_search(amo_word_t s, int unsigned placed);
    longint unsigned key;
    int unsigned prefix = 0;
    int eager = -1;
    if (sr_nodes > AmoSearchLimit) return;
    sr_nodes++;
    key = amo_state_key(s);
    if (sr_visited.exists(key)) return;
    sr_visited[key] = 1'b1;
    if (placed == sr_op.size()) begin
      foreach (sr_wl[k]) begin
        if (!sr_ghost[sr_wl[k]]) return;
      end
      if (!sr_result_seen.exists(s)) begin
        sr_result_seen[s] = 1'b1;
        sr_results.push_back(s);
      end
      return;
    end
    while (prefix < sr_final_order.size() && sr_placed[sr_final_order[prefix]]) prefix++;
    for (int unsigned t = 0; t < NumSources && eager < 0; t++) begin
      int unsigned i;
      if (sr_tile_next[t] >= sr_tile_list[t].size()) continue;
      i = sr_tile_list[t][sr_tile_next[t]];
      if (sr_need[i] <= prefix && amo_eager(i, s)) eager = int'(t);
    end
    for (int unsigned t = 0; t < NumSources; t++) begin
      int unsigned i;
      if (eager >= 0 && t != eager) continue;
      if (sr_tile_next[t] >= sr_tile_list[t].size()) continue;
      i = sr_tile_list[t][sr_tile_next[t]];
      if (sr_need[i] > prefix) continue;
      for (int unsigned v = 0; v < (eager >= 0 ? 1 : amo_variants(i)); v++) begin
        amo_word_t next = s;
        int unsigned saved[$] = sr_wl;
        if (amo_step(i, v, next)) begin
          sr_placed[i] = 1'b1;
          sr_tile_next[t]++;
          sr_hash_placed ^= sr_zob[i];
          amo_search(next, placed + 1);
          sr_hash_placed ^= sr_zob[i];
          sr_tile_next[t]--;
          sr_placed[i] = 1'b0;
        end
        sr_wl = saved;
        sr_ghost[i] = 1'b0;
      end
    end
  endfunction

  // all operations of a round have known outcomes: find a serial order that explains them
  function automatic void amo_close(int unsigned word);
    amo_word_t starts[$];
    int unsigned ids[$] = amo_round[word];
    if (ids.size() == 0) return;
    starts = amo_cands.exists(word) ? amo_cands[word] : '{amo_zero_word()};

    sr_op.delete();
    sr_placed.delete();
    sr_ghost.delete();
    sr_zob.delete();
    sr_need.delete();
    sr_final_order.delete();
    sr_wl.delete();
    sr_visited.delete();
    sr_results.delete();
    sr_result_seen.delete();
    sr_nodes = 0;
    sr_hash_placed = 0;
    sr_ghost_ops = 0;
    sr_order_free = 1'b1;
    sr_ecc_free = !amo_ecc_possible.exists(word);
    foreach (starts[k]) if (starts[k].err != 0 || starts[k].armed) sr_ecc_free = 1'b0;
    for (int unsigned t = 0; t < NumSources; t++) begin
      sr_tile_list[t].delete();
      sr_tile_next[t] = 0;
    end

    // ids are in launch order, which is the tile order as well
    foreach (ids[k]) begin
      amo_op_t op = amo_ops[ids[k]];
      sr_op.push_back(op);
      sr_placed.push_back(1'b0);
      sr_ghost.push_back(1'b0);
      sr_zob.push_back(amo_mix(longint'(k) * 64'h9e37_79b9_7f4a_7c15 + 1));
      sr_tile_list[op.tile].push_back(k);
      if (op.final_seen) sr_final_order.push_back(k);
      if (op.dropped && op.is_wait) sr_ghost_ops++;
      if (!op.is_wait && op.wake == WakeOne) sr_order_free = 1'b0;
    end
    sr_final_order.sort() with (sr_op[item].final_cycle);
    // an answer seen in the cycle of a launch was made before that launch reached its home
    foreach (sr_op[k]) begin
      int unsigned need = 0;
      while (need < sr_final_order.size() &&
             sr_op[sr_final_order[need]].final_cycle <= sr_op[k].launch_cycle) need++;
      sr_need.push_back(need);
    end

    foreach (starts[k]) amo_search(starts[k], 0);
    amo_search_nodes += sr_nodes;

    if (sr_nodes > AmoSearchLimit) begin
      fail($sformatf("word %s: serial order search stopped after %0d states, %0d operations",
                     hex(word * 8), sr_nodes, ids.size()));
      amo_dump_round(word, starts);
      sr_results.delete();
      sr_results.push_back('{value: '0, known: 2'b00, err: starts[0].err, armed: starts[0].armed});
    end else if (sr_results.size() == 0) begin
      fail($sformatf("word %s: no serial order explains the %0d operations of this round",
                     hex(word * 8), ids.size()));
      amo_dump_round(word, starts);
      sr_results.push_back('{value: '0, known: 2'b00, err: starts[0].err, armed: starts[0].armed});
    end else if (sr_results.size() > AmoMaxCandidates) begin
      fail($sformatf("word %s: %0d possible values after the round, beyond the model's limit",
                     hex(word * 8), sr_results.size()));
      sr_results = '{'{value: '0, known: 2'b00, err: sr_results[0].err, armed: sr_results[0].armed}};
    end
    amo_cands[word] = sr_results;
    amo_rounds_checked++;
    amo_ops_checked += ids.size();

    // the arm bit reads 0 once every explanation has written the armed word
    if (word == amo_word_of(csr_ecc_addr[SyncAddrW-1:0]) && csr_ecc_ctrl[31]) begin
      int unsigned armed = 0;
      foreach (sr_results[k]) armed += sr_results[k].armed;
      if (armed == 0) begin
        csr_ecc_ctrl[31] = 1'b0;
        amo_arm_uncertain = 1'b0;
      end else begin
        amo_arm_uncertain = armed != sr_results.size();
      end
    end

    foreach (ids[k]) amo_ops.delete(ids[k]);
    amo_round.delete(word);
    amo_unsettled.delete(word);
  endfunction

  function automatic void amo_dump_round(int unsigned word, amo_word_t starts[$]);
    foreach (starts[k]) begin
      $display("model: word %s start value %s known %0b err %0d armed %0d", hex(word * 8),
               hex(starts[k].value), starts[k].known, starts[k].err, starts[k].armed);
    end
    foreach (amo_round[word][k]) begin
      $display("model:   %s", amo_op_text(amo_ops[amo_round[word][k]]));
    end
  endfunction

  // end of test: results never read are given up, then every round must close
  function automatic void amo_drain();
    int unsigned ids[$];
    for (int unsigned t = 0; t < NumTiles; t++) begin
      foreach (amo_dropped[t][i]) ids.push_back(amo_dropped[t][i]);
      amo_dropped[t].delete();
    end
    foreach (amo_ops[id]) begin
      if (amo_ops[id].final_seen && !amo_ops[id].settled) begin
        amo_ops[id].old_lost = 1'b1;
        ids.push_back(id);
      end
    end
    foreach (ids[i]) amo_settle(ids[i]);
    amo_drain_pending = 1'b1;
  endfunction

  // queries for tests

  // the value of a sync word when the model knows it for certain
  function automatic bit amo_value(logic [SyncAddrW-1:0] sync_addr, output logic [63:0] value);
    int unsigned word = amo_word_of(sync_addr);
    value = '0;
    if (amo_round.exists(word)) return 1'b0;
    if (!amo_cands.exists(word)) return 1'b1;
    if (amo_cands[word].size() != 1 || amo_cands[word][0].known != 2'b11) return 1'b0;
    value = amo_cands[word][0].value;
    return 1'b1;
  endfunction

  function automatic void amo_counts(int unsigned slice, output int unsigned amo_low,
                                     output int unsigned amo_high, output int unsigned wait_low,
                                     output int unsigned wait_high);
    amo_low = amo_sent[slice] - amo_cut[slice];
    amo_high = amo_sent[slice];
    wait_low = wait_sent[slice] - wait_cut[slice];
    wait_high = wait_sent[slice];
  endfunction

  function automatic void amo_report();
    $display("model: %0d AMO and WAIT operations checked in %0d rounds, %0d search states",
             amo_ops_checked, amo_rounds_checked, amo_search_nodes);
  endfunction

  initial begin
    if ($test$plusargs("amo_unsupported")) amo_unsupported = 1'b1;
    if ($test$plusargs("amo_trace")) amo_trace = 1'b1;
  end
