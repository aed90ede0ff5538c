  // flit widths and the tracker of one port
  localparam int unsigned ChiReqW = 148;
  localparam int unsigned ChiRspW = 73;
  localparam int unsigned ChiDatW = 388;
  localparam int unsigned ChiEntries = 32;

  // request opcodes
  localparam logic [6:0] ChiReqLinkFlit = 7'h00;
  localparam logic [6:0] ChiReadNoSnp = 7'h04;
  localparam logic [6:0] ChiPCrdReturn = 7'h05;
  localparam logic [6:0] ChiCleanShared = 7'h08;
  localparam logic [6:0] ChiCleanInvalid = 7'h09;
  localparam logic [6:0] ChiMakeInvalid = 7'h0A;
  localparam logic [6:0] ChiReadNoSnpSep = 7'h11;
  localparam logic [6:0] ChiCleanSharedPersistSep = 7'h13;
  localparam logic [6:0] ChiWriteNoSnpPtl = 7'h1C;
  localparam logic [6:0] ChiWriteNoSnpFull = 7'h1D;
  localparam logic [6:0] ChiCleanSharedPersist = 7'h27;
  localparam logic [6:0] ChiAtomicSwap = 7'h38;
  localparam logic [6:0] ChiAtomicCompare = 7'h39;
  localparam logic [6:0] ChiPrefetchTgt = 7'h3A;
  localparam logic [6:0] ChiWriteNoSnpZero = 7'h44;
  localparam logic [6:0] ChiCleanInvalidPoPA = 7'h4D;
  localparam logic [6:0] ChiWriteNoSnpDef = 7'h4E;

  // response and data opcodes
  localparam logic [4:0] ChiComp = 5'h04;
  localparam logic [4:0] ChiDbidResp = 5'h06;
  localparam logic [4:0] ChiReadReceipt = 5'h08;
  localparam logic [4:0] ChiPersist = 5'h0C;
  localparam logic [4:0] ChiCompCmo = 5'h14;
  localparam logic [3:0] ChiCompData = 4'h4;
  localparam logic [3:0] ChiWriteDataCancel = 4'h7;
  localparam logic [3:0] ChiDataSepResp = 4'hB;

  localparam logic [1:0] ChiOk = 2'd0;
  localparam logic [1:0] ChiDerr = 2'd2;
  localparam logic [1:0] ChiNderr = 2'd3;

  // kinds of executed operation
  localparam logic [1:0] ChiKindRead = 2'd0;
  localparam logic [1:0] ChiKindWrite = 2'd1;
  localparam logic [1:0] ChiKindAtomic = 2'd2;

  typedef enum logic [2:0] {
    ChiEndExecuted,
    ChiEndNothing,
    ChiEndRefused,
    ChiEndPoisoned,
    ChiEndCancelled,
    ChiEndResetError,
    ChiEndResetEither
  } chi_end_e;

  typedef struct {
    logic [ChiReqW-1:0]    flit;
    logic [6:0]            opcode;
    logic [2:0]            size;
    logic [47:0]           addr;
    longint unsigned       req_cycle;
    chi_end_e              ending;
    int unsigned           reason;
    logic [ChiEntries-1:0] entries;
    int unsigned           data_in;
    int unsigned           data_seen;
    int unsigned           dat_out;
    int unsigned           dat_seen;
    logic [3:0]            dat_opcode;
    logic [2:0]            dat_resp;
    logic [1:0]            dataid_seen;
    bit                    first_wanted;
    logic [4:0]            first_opcode;
    bit                    first_seen;
    bit                    direct_write;
    logic [2:0][4:0]       rsp_after;
    int unsigned           rsp_count;
    int unsigned           op_id;
    bit                    done_seen;
    logic [1:0]            done_err;
    bit                    silent;
  } chi_entry_t;

  logic [10:0] chi_node[NumSlices];
  chi_entry_t chi_open[NumSlices][$];
  longint unsigned chi_freed_cycle[NumSlices][ChiEntries];
  int unsigned chi_requests_checked = 0;
  int unsigned chi_flits_checked = 0;

  // CHI_OP and CHI_ERR of each slice, with the counts that a reset leaves undecided
  int unsigned chi_op_count[NumSlices];
  int unsigned chi_op_maybe[NumSlices];
  int unsigned chi_err_count[NumSlices];
  int unsigned chi_err_maybe[NumSlices];

  // error records of the ports and of their operations' ECC events, in logging order per slice
  logic [52:0] chi_log[NumSlices][$];

  // fields at the positions of the port's flit tables
  function automatic logic [3:0] chi_qos(logic [ChiReqW-1:0] f);
    return f[3:0];
  endfunction

  function automatic logic [10:0] chi_src(logic [ChiReqW-1:0] f);
    return f[25:15];
  endfunction

  function automatic logic [11:0] chi_txn(logic [ChiReqW-1:0] f);
    return f[37:26];
  endfunction

  function automatic logic [10:0] chi_return_nid(logic [ChiReqW-1:0] f);
    return f[48:38];
  endfunction

  function automatic logic [11:0] chi_return_txn(logic [ChiReqW-1:0] f);
    return f[61:50];
  endfunction

  function automatic logic chi_trace(logic [ChiReqW-1:0] f);
    return f[147];
  endfunction

  function automatic bit chi_is_atomic(logic [6:0] opcode);
    return opcode >= 7'h28 && opcode <= ChiAtomicCompare;
  endfunction

  function automatic bit chi_is_combined(logic [6:0] opcode);
    return opcode inside {7'h50, 7'h51, 7'h52, 7'h60, 7'h61, 7'h62, 7'h70, 7'h71};
  endfunction

  function automatic bit chi_is_cmo(logic [6:0] opcode);
    return opcode inside {ChiCleanShared, ChiCleanInvalid, ChiMakeInvalid, ChiCleanSharedPersist,
                          ChiCleanInvalidPoPA};
  endfunction

  function automatic bit chi_is_write(logic [6:0] opcode);
    return opcode inside {ChiWriteNoSnpPtl, ChiWriteNoSnpFull, ChiWriteNoSnpDef, ChiWriteNoSnpZero} ||
        chi_is_combined(opcode);
  endfunction

  function automatic bit chi_supported(logic [6:0] opcode);
    return opcode inside {ChiReadNoSnp, ChiWriteNoSnpPtl, ChiCleanSharedPersistSep} ||
        chi_is_atomic(opcode) || chi_is_cmo(opcode);
  endfunction

  // Size allowed for the opcode, and the atomics' alignment
  function automatic bit chi_size_ok(logic [6:0] opcode, logic [2:0] size, logic [47:0] addr);
    if (opcode == ChiAtomicCompare)
      return (size == 3 || size == 4) && (addr & ((1 << (size - 1)) - 1)) == 0;
    if (chi_is_atomic(opcode)) return (size == 2 || size == 3) && (addr & ((1 << size) - 1)) == 0;
    if (opcode == ChiReadNoSnp || opcode == ChiWriteNoSnpPtl) return size <= 3;
    return 1'b1;
  endfunction

  function automatic int unsigned chi_flits(logic [2:0] size);
    return size >= 6 ? 2 : 1;
  endfunction

  // the bytes of the word that an access from addr to the next size boundary reaches
  function automatic logic [7:0] chi_window(logic [47:0] addr, logic [2:0] size);
    logic [7:0] mask = '0;
    int unsigned last = addr[2:0] | ((1 << size) - 1);
    for (int unsigned b = addr[2:0]; b <= last && b < 8; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  function automatic logic [63:0] chi_reverse(logic [63:0] value, int unsigned bytes);
    logic [63:0] reversed = '0;
    for (int unsigned b = 0; b < bytes; b++) reversed[8*b+:8] = value[8*(bytes-1-b)+:8];
    return reversed;
  endfunction

  function automatic string chi_op_text(amo_op_t op);
    return $sformatf(
        "CHI port %0d kind %0d op %0d mask %b reverse %0d wake %0d arg %s cmp %s req %0d %s code %0d old %s",
        op.tile - NumTiles,
        op.chi_kind,
        op.opcode,
        op.chi_mask,
        op.chi_reverse,
        op.wake,
        op.operand_known ? hex(
            op.operand
        ) : "?",
        op.compare_known ? hex(
            op.compare
        ) : "?",
        op.launch_cycle + 1,
        op.dropped ? "dropped" : op.chi_skip ? "not executed" : "",
        op.code,
        op.old_seen ? hex(
            op.old
        ) : "?"
    );
  endfunction

  // one CHI operation placed next in a word's serial order, variant v as for a tile AMO
  function automatic bit chi_step(int unsigned i, int unsigned v, ref amo_word_t s);
    amo_op_t op = sr_op[i];
    logic [1:0] halves = op.chi_halves;
    logic [63:0] old;
    logic [63:0] result;
    logic [63:0] operand;
    bit old_known;
    bit new_known;
    bit changed;
    bit changed_known;
    bit wrote = 1'b0;

    if (op.chi_skip) return v == 0;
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

    case (op.chi_kind)
      ChiKindRead: begin
        if (op.old_seen && !amo_match(s, 1'b1, 1'b0, op.old)) return 1'b0;
        changed_known = 1'b1;
        changed = 1'b0;
      end
      ChiKindWrite: begin
        logic [63:0] merged = s.value;
        for (int unsigned b = 0; b < 8; b++) begin
          if (op.chi_mask[b]) merged[8*b+:8] = op.operand[8*b+:8];
        end
        changed_known = (s.known & halves) == halves;
        changed = changed_known ? merged != s.value : v[0];
        for (int h = 0; h < 2; h++) begin
          if (!halves[h]) continue;
          if (s.known[h] || op.chi_mask[4*h+:4] == 4'hf) begin
            s.value[32*h+:32] = merged[32*h+:32];
            s.known[h] = 1'b1;
          end
        end
        if (op.chi_mask != 0) wrote = 1'b1;
      end
      default: begin
        int unsigned bytes = op.size64 ? 8 : 4;
        if (op.old_seen && !amo_match(s, op.size64, op.high, op.old)) return 1'b0;
        old_known = (s.known & halves) == halves;
        old = amo_view(s, op.size64, op.high);
        operand = op.operand;
        if (op.chi_reverse) begin
          result = chi_reverse(
              amo_compute(
                  op.opcode,
                  op.size64,
                  chi_reverse(
                      old, bytes
                  ),
                  chi_reverse(
                      operand, bytes
                  ),
                  op.compare
              ),
              bytes
          );
        end else begin
          result = amo_compute(op.opcode, op.size64, old, operand, op.compare);
        end
        case (op.opcode)
          AmoSwap: new_known = op.operand_known;
          AmoCas:
          new_known = old_known && op.compare_known && (op.operand_known || old != op.compare);
          default: new_known = old_known && op.operand_known;
        endcase
        changed_known = old_known && new_known;
        changed = changed_known ? result != old : v[0];
        for (int h = 0; h < 2; h++) begin
          if (!halves[h]) continue;
          if (new_known) begin
            s.value[32*h+:32] = op.size64 ? result[32*h+:32] : result[31:0];
          end else if (changed) begin
            s.known[h] = 1'b0;
          end
        end
        wrote = 1'b1;
      end
    endcase
    if (changed_known && v[0]) return 1'b0;
    if (wrote && s.armed) begin
      s.err   = amo_arm_kind;
      s.armed = 1'b0;
    end
    if (changed && op.wake != WakeNone) return amo_wake(i, v >> 1);
    return (v >> 1) == 0;
  endfunction

  // Entries that the lowest-free rule allows. An entry freed in this cycle may or may not be
  // taken again in it, and an entry not yet pinned by its DBID keeps all its candidates busy.
  // A PrefetchTgt or PCrdReturn holds its entry until it passes the issue point, which no flit
  // shows, so its candidates stay possibly busy until a younger request completes.
  function automatic logic [ChiEntries-1:0] chi_allocate(int unsigned slice);
    logic [ChiEntries-1:0] busy = '0;
    logic [ChiEntries-1:0] maybe = '0;
    logic [ChiEntries-1:0] options = '0;
    foreach (chi_open[slice][k]) begin
      if (!chi_open[slice][k].silent && $countones(chi_open[slice][k].entries) == 1)
        busy |= chi_open[slice][k].entries;
      else maybe |= chi_open[slice][k].entries;
    end
    for (int unsigned e = 0; e < ChiEntries; e++) begin
      if (busy[e]) continue;
      options[e] = 1'b1;
      if (!maybe[e] && chi_freed_cycle[slice][e] != cycle) break;
    end
    if (options == 0)
      fail($sformatf("CHI port %0d: a request with all %0d entries taken", slice, ChiEntries));
    return options;
  endfunction

  // settles the entry's place in the serial order as never executed
  function automatic void chi_skip_op(int unsigned id);
    if (id == 0 || !amo_ops.exists(id)) return;
    amo_ops[id].chi_skip = 1'b1;
    amo_ops[id].final_cycle = Never;
    amo_settle(id);
  endfunction

  function automatic void chi_expect(ref chi_entry_t entry, input logic [4:0] opcode);
    entry.rsp_after[entry.rsp_count] = opcode;
    entry.rsp_count++;
  endfunction

  // request flit at RXREQ; in one cycle the TXRSP and TXDAT flits are given before the RXREQ
  // flit, because an entry freed by the last response can be taken by it
  function automatic void chi_rxreq(int unsigned slice, logic [ChiReqW-1:0] flit);
    chi_entry_t entry;
    logic [6:0] opcode = flit[68:62];
    logic [2:0] size = flit[71:69];
    logic [47:0] addr = flit[119:72];
    logic [1:0] alias_bits = addr[18:17];
    bit direct_write = flit[134];
    if (opcode == ChiReqLinkFlit) return;
    chi_requests_checked++;
    entry = '{
        flit: flit,
        opcode: opcode,
        size: size,
        addr: addr,
        req_cycle: cycle,
        ending: ChiEndExecuted,
        dat_opcode: ChiCompData,
        default: '0
    };
    entry.entries = chi_allocate(slice);

    // refusal, first reason that applies
    if (!chi_supported(opcode)) entry.reason = 1;
    else if (!chi_size_ok(opcode, size, addr)) entry.reason = 2;
    else if (alias_bits == 2'd3) entry.reason = 3;
    else if (addr[16:14] != slice) entry.reason = 4;
    if (opcode == ChiPrefetchTgt || opcode == ChiPCrdReturn) entry.reason = 0;

    // responses by opcode
    if (opcode == ChiReadNoSnp || opcode == ChiReadNoSnpSep) begin
      entry.first_wanted = flit[125:124] != 0;
      entry.first_opcode = ChiReadReceipt;
      entry.dat_out = entry.reason != 0 ? chi_flits(size) : 1;
      entry.dat_opcode = opcode == ChiReadNoSnpSep ? ChiDataSepResp : ChiCompData;
      entry.dat_resp = 3'b010;
    end else if (chi_is_atomic(opcode)) begin
      entry.first_wanted = 1'b1;
      entry.first_opcode = ChiDbidResp;
      entry.data_in = chi_flits(size);
      if (opcode < 7'h30) chi_expect(entry, ChiComp);
      else entry.dat_out = 1;
      entry.dat_resp = 3'b000;
    end else if (chi_is_write(opcode)) begin
      entry.first_wanted = 1'b1;
      entry.first_opcode = ChiDbidResp;
      entry.direct_write = direct_write;
      entry.data_in = opcode == ChiWriteNoSnpZero ? 0 : chi_flits(size);
      chi_expect(entry, ChiComp);
      if (chi_is_combined(opcode)) chi_expect(entry, ChiCompCmo);
      if (opcode inside {7'h52, 7'h62}) chi_expect(entry, ChiPersist);
    end else if (opcode == ChiPrefetchTgt || opcode == ChiPCrdReturn) begin
      entry.ending = ChiEndNothing;
      entry.silent = 1'b1;
    end else begin
      chi_expect(entry, ChiComp);
      if (opcode == ChiCleanSharedPersistSep) chi_expect(entry, ChiPersist);
    end

    if (!rst_ni || cycle <= reset_end_cycle) begin
      entry.ending = ChiEndResetError;
    end else if (entry.reason != 0) begin
      entry.ending = ChiEndRefused;
      errlog_possible = 1;
      chi_log_refusal(slice, entry, entry.reason);
    end else if (chi_is_cmo(opcode) || opcode == ChiCleanSharedPersistSep) begin
      entry.ending = ChiEndNothing;
    end else if (entry.ending == ChiEndExecuted) begin
      entry.op_id = chi_new_op(slice, entry);
    end
    chi_open[slice].push_back(entry);
  endfunction

  function automatic int unsigned chi_new_op(int unsigned slice, chi_entry_t entry);
    logic [SyncAddrW-1:0] sync_addr = entry.addr[SyncAddrW-1:0];
    int unsigned word = amo_word_of(sync_addr);
    int unsigned id = amo_next_id++;
    amo_op_t op;
    // A tile launch in the cycle of a CHI completion, and a CHI request in the cycle of a
    // tile's final read, are not ordered, so the CHI cycles are moved by one to fit the
    // inclusive comparisons of the serial order search.
    op = '{
        tile: NumTiles + slice,
        word: word,
        wake: entry.addr[18:17],
        launch_cycle: entry.req_cycle - 1,
        final_cycle: Never,
        chi: 1'b1,
        default: '0
    };
    if (entry.opcode == ChiReadNoSnp) begin
      op.chi_kind = ChiKindRead;
      op.wake = WakeNone;
      op.size64 = 1'b1;
    end else if (entry.opcode == ChiWriteNoSnpPtl) begin
      op.chi_kind = ChiKindWrite;
      op.chi_mask = chi_window(entry.addr, entry.size);
    end else begin
      logic [2:0] operation = entry.opcode[2:0];
      op.chi_kind = ChiKindAtomic;
      op.size64 = entry.opcode == ChiAtomicCompare ? entry.size == 4 : entry.size == 3;
      op.high = !op.size64 && entry.addr[2];
      op.chi_halves = amo_halves(op.size64, op.high);
      if (entry.opcode == ChiAtomicSwap) op.opcode = AmoSwap;
      else if (entry.opcode == ChiAtomicCompare) op.opcode = AmoCas;
      else begin
        case (operation)
          3'd0: op.opcode = AmoAdd;
          3'd1: op.opcode = AmoAnd;
          3'd2: op.opcode = AmoXor;
          3'd3: op.opcode = AmoOr;
          3'd4: op.opcode = AmoSmax;
          3'd5: op.opcode = AmoSmin;
          3'd6: op.opcode = AmoUmax;
          default: op.opcode = AmoUmin;
        endcase
        op.chi_reverse = entry.flit[49] && operation inside {3'd0, 3'd4, 3'd5, 3'd6, 3'd7};
      end
    end
    amo_ops[id] = op;
    amo_round[word].push_back(id);
    if (!amo_unsettled.exists(word)) amo_unsettled[word] = 0;
    amo_unsettled[word]++;
    return id;
  endfunction

  // write data flit at RXDAT, matched to its entry by TxnID[4:0]
  function automatic void chi_rxdat(int unsigned slice, logic [ChiDatW-1:0] flit);
    logic [3:0] opcode = flit[52:49];
    int unsigned e = flit[30:26];
    int match = -1;
    if (opcode == 4'h0) return;
    foreach (chi_open[slice][k]) begin
      if (chi_open[slice][k].entries[e] && chi_open[slice][k].data_seen < chi_open[slice][k].data_in) begin
        if (match < 0 || $countones(chi_open[slice][k].entries) == 1) match = k;
      end
    end
    // the port drops a data flit that no entry expects
    if (match < 0) return;
    chi_pin(slice, match, e);
    chi_open[slice][match].data_seen++;
    if (chi_open[slice][match].data_seen == 1) chi_take_data(slice, match, flit);
    chi_free_check(slice);
  endfunction

  function automatic void chi_take_data(int unsigned slice, int unsigned k,
                                        logic [ChiDatW-1:0] flit);
    chi_entry_t entry = chi_open[slice][k];
    logic [47:0] addr = entry.addr;
    logic [255:0] data = flit[383:128];
    logic [31:0] be = flit[127:96];
    logic [3:0] poison = flit[387:384];
    int unsigned chunk = addr[4:3];
    logic [63:0] word = data[64*chunk+:64];
    logic [7:0] enables = be[8*chunk+:8] & chi_window(addr, entry.size);
    bit poisoned = flit[54:53] == ChiDerr || flit[54:53] == ChiNderr;
    int unsigned id = entry.op_id;
    if (entry.ending != ChiEndExecuted || id == 0 || !amo_ops.exists(id)) return;

    if (entry.opcode == ChiWriteNoSnpPtl) begin
      if (flit[52:49] == ChiWriteDataCancel) begin
        chi_open[slice][k].ending = ChiEndCancelled;
        chi_skip_op(id);
        return;
      end
      poisoned |= poison[chunk] && enables != 0;
      amo_ops[id].chi_mask = enables;
      amo_ops[id].chi_halves = {enables[7:4] != 0, enables[3:0] != 0};
      amo_ops[id].operand = word;
      amo_ops[id].operand_known = 1'b1;
    end else begin
      int unsigned offset = amo_ops[id].high ? 4 : 0;
      logic [63:0] value = word >> (8 * offset);
      if (!amo_ops[id].size64) value[63:32] = '0;
      poisoned |= flit[52:49] == ChiWriteDataCancel || poison[chunk];
      if (entry.opcode == ChiAtomicCompare) begin
        // the swap value sits in the other half of the Size-aligned window
        logic [63:0] swap = entry.size == 4 ? data[64*(chunk^1)+:64] : word >> (8 * (offset ^ 4));
        if (entry.size == 4) poisoned |= poison[chunk^1];
        if (!amo_ops[id].size64) swap[63:32] = '0;
        amo_ops[id].compare = value;
        amo_ops[id].operand = swap;
        amo_ops[id].compare_known = 1'b1;
      end else begin
        amo_ops[id].operand = amo_ops[id].opcode == AmoAnd ? ~value : value;
        if (!amo_ops[id].size64) amo_ops[id].operand[63:32] = '0;
      end
      amo_ops[id].operand_known = 1'b1;
    end
    if (poisoned) begin
      chi_open[slice][k].ending = ChiEndPoisoned;
      errlog_possible = 1;
      chi_log_refusal(slice, entry, 5);
      chi_skip_op(id);
    end
  endfunction

  function automatic void chi_check(bit ok, string what);
    if (!ok) fail($sformatf("CHI %s", what));
  endfunction

  // completion RespErr allowed by how the entry ends; a DERR or NDERR from the word is left
  // to the serial order search
  function automatic void chi_done(int unsigned slice, int unsigned k, logic [1:0] err,
                                   bit has_data, logic [63:0] seen);
    chi_entry_t entry = chi_open[slice][k];
    int unsigned id = entry.op_id;
    logic [1:0] word_error = entry.opcode == ChiReadNoSnp ? ChiDerr : ChiNderr;
    string name = $sformatf(
        "port %0d TxnID %0h opcode %0h", slice, chi_txn(entry.flit), entry.opcode
    );
    chi_open[slice][k].done_seen = 1'b1;
    chi_open[slice][k].done_err  = err;
    case (entry.ending)
      ChiEndNothing, ChiEndCancelled:
      chi_check(err == ChiOk, $sformatf("%s completion RespErr %0d, expected OK", name, err));
      ChiEndRefused, ChiEndPoisoned: begin
        chi_check(err == ChiNderr, $sformatf("%s completion RespErr %0d, expected NDERR", name, err
                  ));
        chi_err_count[slice]++;
      end
      ChiEndResetError:
      chi_check(err == ChiNderr, $sformatf("%s completion RespErr %0d, expected NDERR", name, err));
      // a normal completion from before the reset can carry the word's own error
      ChiEndResetEither: begin
        chi_check(err == ChiOk || err == ChiNderr || err == word_error, $sformatf(
                  "%s completion RespErr %0d after rst_ni", name, err));
        chi_op_maybe[slice]++;
        if (err != ChiOk) chi_err_maybe[slice]++;
      end
      default: begin
        if (!amo_ops.exists(id)) return;
        amo_ops[id].final_seen  = 1'b1;
        amo_ops[id].final_cycle = cycle + 1;
        chi_op_count[slice]++;
        if (err == ChiOk) begin
          amo_ops[id].code = StOk;
          if (has_data) begin
            amo_ops[id].old = seen;
            amo_ops[id].old_seen = 1'b1;
          end
        end else if (err == word_error && amo_ecc_possible.exists(amo_ops[id].word)) begin
          amo_ops[id].code = StEcc;
          chi_err_count[slice]++;
          chi_log[slice].push_back({ErrChiEccFatal, 6'd0, 3'(slice), 23'd0,
                                    entry.addr[SyncAddrW-1:0]});
        end else begin
          fail($sformatf("CHI %s completion RespErr %0d, expected OK", name, err));
          amo_ops[id].chi_skip = 1'b1;
        end
        amo_settle(id);
      end
    endcase
  endfunction

  // response flit at TXRSP
  function automatic void chi_txrsp(int unsigned slice, logic [ChiRspW-1:0] flit);
    logic [4:0] opcode = flit[42:38];
    logic [10:0] tgt = flit[14:4];
    logic [11:0] txn = flit[37:26];
    logic [11:0] dbid = flit[65:54];
    logic [1:0] err = flit[44:43];
    int match = -1;
    chi_entry_t entry;
    string name;
    if (opcode == 5'h0) return;
    chi_flits_checked++;
    foreach (chi_open[slice][k]) begin
      chi_entry_t candidate = chi_open[slice][k];
      bit direct = candidate.direct_write && candidate.first_opcode == ChiDbidResp;
      if (opcode == candidate.first_opcode && candidate.first_wanted && !candidate.first_seen) begin
        if (tgt == (direct ? chi_return_nid(
                candidate.flit
            ) : chi_src(
                candidate.flit
            )) && txn == (direct ? chi_return_txn(
                candidate.flit
            ) : chi_txn(
                candidate.flit
            ))) begin
          match = k;
          break;
        end
      end else if (candidate.rsp_count != 0 && opcode == candidate.rsp_after[0]) begin
        if (opcode == ChiPersist ? tgt == chi_return_nid(
                candidate.flit
            ) && txn == 0 && dbid == {4'b0, candidate.flit[142:135]} : tgt == chi_src(
                candidate.flit
            ) && txn == chi_txn(
                candidate.flit
            )) begin
          match = k;
          break;
        end
      end
    end
    if (match < 0) begin
      fail($sformatf(
           "CHI port %0d: response opcode %0h TgtID %0h TxnID %0h matches no open request in order",
           slice,
           opcode,
           tgt,
           txn
           ));
      return;
    end
    entry = chi_open[slice][match];
    name  = $sformatf("port %0d TxnID %0h response %0h", slice, chi_txn(entry.flit), opcode);
    chi_check(flit[3:0] == chi_qos(entry.flit), $sformatf("%s QoS", name));
    chi_check(flit[25:15] == chi_node[slice], $sformatf("%s SrcID %0h", name, flit[25:15]));
    chi_check(flit[53:45] == 0 && flit[71:66] == 0, $sformatf(
              "%s Resp, FwdState, CBusy, PCrdType or TagOp not zero", name));
    chi_check(flit[72] == chi_trace(entry.flit), $sformatf("%s TraceTag", name));
    if (opcode == ChiReadReceipt) chi_check(dbid == 0, $sformatf("%s DBID %0h", name, dbid));
    if (opcode inside {ChiDbidResp, ChiComp, ChiCompCmo}) begin
      chi_check(dbid < ChiEntries && entry.entries[dbid[4:0]], $sformatf(
                "%s DBID %0h, expected one of %b", name, dbid, entry.entries));
      if (dbid < ChiEntries) chi_pin(slice, match, dbid);
    end

    if (opcode == entry.first_opcode && entry.first_wanted && !entry.first_seen) begin
      chi_check(err == ChiOk, $sformatf("%s RespErr %0d", name, err));
      chi_open[slice][match].first_seen = 1'b1;
    end else begin
      chi_check(!entry.first_wanted || entry.first_seen, $sformatf(
                "%s before DBIDResp or ReadReceipt", name));
      chi_check(entry.data_seen == entry.data_in, $sformatf("%s before all write data", name));
      chi_open[slice][match].rsp_after = entry.rsp_after >> 5;
      chi_open[slice][match].rsp_count--;
      if (opcode == ChiComp) chi_done(slice, match, err, 1'b0, '0);
      else chi_check(chi_later_ok(chi_open[slice][match], err), $sformatf(
                     "%s RespErr %0d after Comp RespErr %0d", name, err, entry.done_err));
    end
    chi_free_check(slice);
  endfunction

  // data flit at TXDAT, CompData or DataSepResp
  function automatic void chi_txdat(int unsigned slice, logic [ChiDatW-1:0] flit);
    logic [3:0] opcode = flit[52:49];
    logic [1:0] err = flit[54:53];
    logic [255:0] data = flit[383:128];
    logic [3:0] poison = flit[387:384];
    int match = -1;
    chi_entry_t entry;
    string name;
    int unsigned chunk;
    logic [255:0] expected_zero;
    logic [63:0] seen;
    if (opcode == 4'h0) return;
    chi_flits_checked++;
    foreach (chi_open[slice][k]) begin
      chi_entry_t candidate = chi_open[slice][k];
      if (candidate.dat_seen < candidate.dat_out && opcode == candidate.dat_opcode &&
          flit[14:4] == chi_return_nid(
              candidate.flit
          ) && flit[37:26] == chi_return_txn(
              candidate.flit
          ) && flit[77:66] == chi_txn(
              candidate.flit
          )) begin
        match = k;
        break;
      end
    end
    if (match < 0) begin
      fail($sformatf(
           "CHI port %0d: data opcode %0h TgtID %0h TxnID %0h DBID %0h matches no open request",
           slice,
           opcode,
           flit[14:4],
           flit[37:26],
           flit[77:66]
           ));
      return;
    end
    entry = chi_open[slice][match];
    name  = $sformatf("port %0d TxnID %0h data", slice, chi_txn(entry.flit));
    chunk = entry.addr[4:3];
    chi_check(flit[3:0] == chi_qos(entry.flit), $sformatf("%s QoS", name));
    chi_check(flit[25:15] == chi_node[slice], $sformatf("%s SrcID %0h", name, flit[25:15]));
    chi_check(flit[48:38] == chi_src(entry.flit), $sformatf("%s HomeNID %0h", name, flit[48:38]));
    chi_check(flit[57:55] == entry.dat_resp, $sformatf(
              "%s Resp %b, expected %b", name, flit[57:55], entry.dat_resp));
    chi_check(flit[65:58] == 0 && flit[93:82] == 0 && flit[95] == 0, $sformatf(
              "%s DataSource, CBusy, TagOp, Tag, TU or CAH not zero", name));
    chi_check(flit[79:78] == entry.addr[5:4], $sformatf("%s CCID %0d", name, flit[79:78]));
    chi_check(flit[94] == chi_trace(entry.flit), $sformatf("%s TraceTag", name));
    chi_check(flit[127:96] == '1, $sformatf("%s BE %0h", name, flit[127:96]));
    chi_check(!entry.first_wanted || entry.first_seen, $sformatf(
              "%s before DBIDResp or ReadReceipt", name));
    chi_check(entry.data_seen == entry.data_in, $sformatf("%s before all write data", name));
    if (entry.dat_out == 1) begin
      chi_check(flit[81:80] == {entry.addr[5], 1'b0}, $sformatf(
                "%s DataID %b at Addr %0h Size %0d", name, flit[81:80], entry.addr, entry.size));
    end else begin
      chi_check(flit[81:80] inside {2'b00, 2'b10} && (entry.dat_seen == 0 ||
                                                     flit[81:80] != entry.dataid_seen), $sformatf(
                "%s DataID %b, flit %0d of %0d", name, flit[81:80], entry.dat_seen + 1,
                entry.dat_out));
      chi_open[slice][match].dataid_seen = flit[81:80];
    end
    chi_open[slice][match].dat_seen++;
    if (entry.dat_seen != 0) begin
      chi_check(err == entry.done_err, $sformatf("%s RespErr differs between flits", name));
      chi_free_check(slice);
      return;
    end

    // the old bytes in their lanes, every other byte zero
    if (entry.ending == ChiEndExecuted) begin
      int unsigned bytes = entry.opcode == ChiReadNoSnp ? 8 :
          entry.opcode == ChiAtomicCompare ? 1 << (entry.size - 1) : 1 << entry.size;
      int unsigned first = entry.opcode == ChiReadNoSnp ? 8 * chunk : entry.addr[4:0];
      expected_zero = data;
      for (int unsigned b = first; b < first + bytes; b++) expected_zero[8*b+:8] = 8'h00;
      seen = '0;
      for (int unsigned b = 0; b < bytes; b++) seen[8*b+:8] = data[8*(first+b)+:8];
      if (err == ChiOk) begin
        chi_check(expected_zero == 0, $sformatf("%s has bytes outside the accessed ones", name));
        chi_check(poison == 0, $sformatf("%s Poison %b on OK data", name, poison));
      end else begin
        chi_check(data == 0 && poison == 4'(1 << chunk), $sformatf(
                  "%s with RespErr %0d: data or Poison %b", name, err, poison));
      end
    end
    chi_done(slice, match, err, 1'b1, seen);
    chi_free_check(slice);
  endfunction

  // Entries whose last response has left and whose last data has arrived are freed. A
  // PrefetchTgt or PCrdReturn has passed the issue point once a younger request has completed.
  function automatic void chi_free_check(int unsigned slice);
    chi_entry_t keep[$];
    bit younger_done = 1'b0;
    bit freed[$];
    for (int k = chi_open[slice].size() - 1; k >= 0; k--) begin
      chi_entry_t entry = chi_open[slice][k];
      if (entry.silent) begin
        freed.push_front(younger_done || entry.entries == 0);
      end else begin
        freed.push_front((!entry.first_wanted || entry.first_seen) && entry.rsp_count == 0 &&
                         entry.dat_seen == entry.dat_out && entry.data_seen == entry.data_in);
      end
      if (entry.done_seen) younger_done = 1'b1;
    end
    foreach (chi_open[slice][k]) begin
      chi_entry_t entry = chi_open[slice][k];
      if (!freed[k]) begin
        keep.push_back(entry);
        continue;
      end
      for (int unsigned e = 0; e < ChiEntries; e++) begin
        if (entry.entries[e] && (entry.silent || $countones(entry.entries) == 1))
          chi_freed_cycle[slice][e] = cycle;
      end
    end
    chi_open[slice] = keep;
  endfunction

  // A DBID or the TxnID of a write data flit pins entry e to request k. No other open request
  // can hold it, so it leaves their candidates.
  function automatic void chi_pin(int unsigned slice, int unsigned k, int unsigned e);
    foreach (chi_open[slice][j]) begin
      chi_entry_t other = chi_open[slice][j];
      if (j == k || !other.entries[e]) continue;
      if (!other.silent && other.entries == ChiEntries'(1) << e) begin
        fail($sformatf("CHI port %0d: entry %0d given to TxnID %0h while TxnID %0h holds it",
                       slice, e, chi_txn(chi_open[slice][k].flit), chi_txn(other.flit)));
      end
      chi_open[slice][j].entries[e] = 1'b0;
    end
    chi_open[slice][k].entries = ChiEntries'(1) << e;
  endfunction

  // CompCMO and Persist carry the error of the request's Comp
  function automatic bit chi_later_ok(chi_entry_t entry, logic [1:0] err);
    case (entry.ending)
      ChiEndRefused, ChiEndPoisoned, ChiEndResetError: return err == ChiNderr;
      ChiEndResetEither:
      return entry.done_seen ? err == entry.done_err : err inside {ChiOk, ChiNderr};
      default: return err == ChiOk;
    endcase
  endfunction

  // Entries pass the issue point in request order, so no entry behind one that still waits
  // for data can have been issued. Returns, per open entry, whether it could be.
  function automatic void chi_issuable(int unsigned slice, output bit issuable[$]);
    bit blocked = 1'b0;
    issuable.delete();
    foreach (chi_open[slice][k]) begin
      chi_entry_t entry = chi_open[slice][k];
      bit ready = entry.data_seen == entry.data_in;
      issuable.push_back(!blocked && ready);
      if (!entry.silent && !entry.done_seen && !ready) blocked = 1'b1;
    end
  endfunction

  // chi_rst_ni of one port. The port runs on behind its gated outputs until the second or
  // third edge, so an entry that could reach the issue point by then may or may not have
  // executed, and the model allows both (counted in CHI_OP if it did, answer dropped either
  // way). A refused or failed completion made in those edges is counted in CHI_ERR although
  // no flit leaves, so it may or may not be counted.
  function automatic void chi_port_reset(int unsigned slice);
    bit issuable[$];
    chi_issuable(slice, issuable);
    foreach (chi_open[slice][k]) begin
      chi_entry_t  entry = chi_open[slice][k];
      int unsigned id = entry.op_id;
      if (issuable[k] && !entry.done_seen && entry.ending inside {ChiEndRefused, ChiEndPoisoned})
        chi_err_maybe[slice]++;
      if (id == 0 || !amo_ops.exists(id) || amo_ops[id].settled) continue;
      if (entry.ending == ChiEndExecuted && issuable[k]) begin
        chi_op_maybe[slice]++;
        if (amo_ecc_possible.exists(amo_ops[id].word)) chi_err_maybe[slice]++;
        amo_ops[id].dropped = 1'b1;
        amo_ops[id].reset_cycle = cycle;
        amo_ops[id].final_cycle = Never;
        amo_settle(id);
      end else begin
        chi_skip_op(id);
      end
    end
    chi_open[slice].delete();
    for (int unsigned e = 0; e < ChiEntries; e++) chi_freed_cycle[slice][e] = cycle;
  endfunction

  // rst_ni: an open request completes normally if its operation executed and its answer was
  // taken before the port's own synchronized copy of rst_ni rose, and with NDERR otherwise.
  // The AMO unit runs on for two or three edges, but an answer takes longer than that, so
  // only a request that could have been issued before the reset may complete normally.
  function automatic void chi_subsystem_reset();
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      bit issuable[$];
      chi_counter_clear(slice);
      chi_log[slice].delete();
      chi_issuable(slice, issuable);
      foreach (chi_open[slice][k]) begin
        chi_entry_t entry = chi_open[slice][k];
        chi_open[slice][k].op_id = 0;
        if (entry.silent || entry.done_seen || entry.ending inside {ChiEndRefused, ChiEndPoisoned,
                                                                    ChiEndResetError,
                                                                    ChiEndResetEither})
          continue;
        chi_open[slice][k].ending = issuable[k] ? ChiEndResetEither : ChiEndResetError;
      end
    end
  endfunction

  function automatic void chi_log_refusal(int unsigned slice, chi_entry_t entry,
                                          int unsigned reason);
    logic [39:0] fields = {10'd0, 4'(reason), entry.opcode, entry.addr[18:0]};
    chi_log[slice].push_back({ErrChiRefused, 6'd0, 3'(slice), fields});
  endfunction

  function automatic void chi_counter_clear(int unsigned slice);
    chi_op_count[slice]  = 0;
    chi_op_maybe[slice]  = 0;
    chi_err_count[slice] = 0;
    chi_err_maybe[slice] = 0;
  endfunction

  // queries for tests

  function automatic void chi_set_node(int unsigned slice, logic [10:0] node);
    chi_node[slice] = node;
  endfunction

  function automatic int unsigned chi_outstanding(int unsigned slice);
    int unsigned count = 0;
    foreach (chi_open[slice][k]) if (!chi_open[slice][k].silent) count++;
    return count;
  endfunction

  function automatic void chi_drain();
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      foreach (chi_open[slice][k]) begin
        if (chi_open[slice][k].silent) continue;
        fail($sformatf(
             "CHI port %0d TxnID %0h opcode %0h still open at the end",
             slice,
             chi_txn(
                 chi_open[slice][k].flit
             ),
             chi_open[slice][k].opcode
             ));
      end
    end
  endfunction

  function automatic void chi_report();
    $display("model: %0d CHI requests and %0d CHI response flits checked", chi_requests_checked,
             chi_flits_checked);
  endfunction

  // a counter read is checked only when no reset has left it undecided
  function automatic void chi_check_counter(int unsigned slice, bit errors, logic [31:0] value);
    int unsigned low = errors ? chi_err_count[slice] : chi_op_count[slice];
    int unsigned high = low + (errors ? chi_err_maybe[slice] : chi_op_maybe[slice]);
    if (value < low || value > high) begin
      fail($sformatf("slice %0d %s reads %0d, expected %0d to %0d", slice,
                     errors ? "CHI_ERR" : "CHI_OP", value, low, high));
    end
  endfunction

  initial begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      chi_counter_clear(slice);
      chi_node[slice] = '0;
      for (int unsigned e = 0; e < ChiEntries; e++) chi_freed_cycle[slice][e] = Never;
    end
  end
