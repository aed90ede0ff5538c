module cmg_chi_port_tracker
  import cmg_pkg::*;
  import cmg_chi_pkg::*;
#(
    parameter int unsigned Entries    = ChiTrackerEntries,
    parameter type         dat_flit_t = cmg_chi_dat_flit_t,
    parameter type         amo_in_t   = cmg_amo_in_t,
    parameter type         ans_t      = cmg_chi_ans_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    // port state
    input  logic                                kill_i,
    input  logic                                init_done_i,
    input  logic           [ChiGenerationW-1:0] generation_i,
    // new requests
    input  logic                                alloc_i,
    input  cmg_chi_entry_t                      alloc_entry_i,
    output logic           [     ChiEntryW-1:0] alloc_index_o,
    output logic                                credit_o,
    // write data
    input  logic                                dat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_flit_t                           dat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // AMO unit
    output logic                                amo_valid_o,
    input  logic                                amo_ready_i,
    output amo_in_t                             amo_o,
    input  logic                                ans_valid_i,
    input  ans_t                                ans_i,
    // completions to the response side
    output logic                                done_valid_o,
    output cmg_chi_done_t                       done_o,
    output logic                                log_valid_o,
    output cmg_chi_log_t                        log_o,
    // response side
    input  logic                                early_sent_i,
    input  logic           [     ChiEntryW-1:0] early_index_i,
    input  logic                                rsp_release_i,
    input  logic           [     ChiEntryW-1:0] rsp_release_index_i,
    input  logic                                dat_release_i,
    input  logic           [     ChiEntryW-1:0] dat_release_index_i,
    output cmg_chi_entry_t [       Entries-1:0] entries_o,
    output logic           [       Entries-1:0] early_owed_o,
    output logic                                busy_o,
    output logic           [ChiEntryCountW-1:0] free_count_o
);

  localparam logic [ChiSizeW-1:0] Size16 = 3'd4;

  typedef logic [ChiEntryW-1:0] index_t;

  cmg_chi_entry_t [Entries-1:0] entry_q;
  logic [Entries-1:0][ChiSlotW-1:0] slot_q;
  logic [Entries-1:0][7:0] be_q;
  logic [Entries-1:0][1:0] flits_seen_q;
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] offered_q;
  logic [Entries-1:0] offered_d;
  logic [Entries-1:0] killed_q;
  logic [Entries-1:0] awaiting_q;
  logic [Entries-1:0] poisoned_q;
  logic [Entries-1:0] cancelled_q;
  logic [Entries-1:0] early_owed_q;
  index_t alloc_index_q;
  logic credit_q;
  logic offer;
  index_t offer_index;
  logic alloc_found;
  index_t alloc_next;

  // write data intake
  index_t dat_index;
  // entry views, each reading the fields of its own step
  /* verilator lint_off UNUSEDSIGNAL */
  cmg_chi_entry_t dat_entry;
  cmg_chi_entry_t head_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dat_take;
  logic dat_cancel;
  logic dat_poison;
  logic [7:0] dat_be;
  logic [ChiPoisonW-1:0] poison_bits;
  logic [7:0] window;

  // issue point
  logic order_valid;
  logic order_room;
  index_t head;
  logic head_ready;
  logic head_pop;
  logic head_execute;
  logic head_complete;
  logic head_silent;
  logic head_killed;
  logic head_failed;
  logic amo_valid_q;
  amo_in_t amo_q;
  amo_in_t amo_d;
  logic amo_taken;
  logic issue_free;

  // answers and drained entries
  index_t ans_index;
  logic ans_take;
  logic drain_found;
  index_t drain_index;
  logic drain_take;
  logic issue_done;
  logic issue_release;

  function automatic logic [7:0] window_mask(logic [2:0] offset, logic [ChiSizeW-1:0] size);
    logic [7:0] mask;
    logic [2:0] block;
    block = size >= 3'd3 ? 3'b000 : ~((3'b001 << size) - 3'b001);
    for (int unsigned lane = 0; lane < 8; lane++) begin
      mask[lane] = (3'(lane) & block) == (offset & block) && 3'(lane) >= offset;
    end
    return mask;
  endfunction

  // credit offers, one free entry each
  always_comb begin
    offer = 1'b0;
    offer_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry] && !offered_q[entry]) begin
        offer = 1'b1;
        offer_index = index_t'(entry);
      end
    end
  end

  // next allocation, picked a cycle ahead among the offered free entries
  always_comb begin
    alloc_found = 1'b0;
    alloc_next  = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!valid_d[entry] && offered_d[entry]) begin
        alloc_found = 1'b1;
        alloc_next  = index_t'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_index_q <= '0;
      credit_q <= 1'b0;
    end else if (clear_i) begin
      alloc_index_q <= '0;
      credit_q <= 1'b0;
    end else begin
      alloc_index_q <= alloc_next;
      credit_q <= offer;
    end
  end

  assign alloc_index_o = alloc_index_q;
  assign credit_o = credit_q;

  // data flit, matched by TxnID[4:0]
  assign dat_index = dat_i.txn_id[ChiEntryW-1:0];
  assign dat_entry = entry_q[dat_index];
  assign dat_take = dat_valid_i && valid_q[dat_index] &&
      flits_seen_q[dat_index] != dat_entry.flits_due;
  assign dat_cancel = dat_i.opcode == DatWriteDataCancel;
  assign poison_bits = dat_i.poison;
  assign dat_be = dat_i.be[8*dat_entry.addr[4:3]+:8];
  assign window = window_mask(dat_entry.addr[2:0], dat_entry.size);

  always_comb begin
    dat_poison = dat_i.resp_err == RespErrData || dat_i.resp_err == RespErrNonData;
    case (dat_entry.kind)
      ChiKindAtomic: dat_poison = dat_poison || poison_bits[dat_entry.addr[4:3]] || dat_cancel;
      ChiKindCompare: begin
        if (dat_entry.size == Size16) begin
          dat_poison = dat_poison || poison_bits[{dat_entry.addr[4], 1'b0}] ||
              poison_bits[{dat_entry.addr[4], 1'b1}] || dat_cancel;
        end else begin
          dat_poison = dat_poison || poison_bits[dat_entry.addr[4:3]] || dat_cancel;
        end
      end
      ChiKindWrite:
      dat_poison = !dat_cancel && (dat_poison ||
          poison_bits[dat_entry.addr[4:3]] && (dat_be & window) != '0);
      default: dat_poison = 1'b0;
    endcase
  end

  // order queue
  cmg_fifo #(
      .Depth (Entries),
      .data_t(index_t)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (alloc_i),
      .in_ready_o (order_room),
      .in_data_i  (alloc_index_q),
      .out_valid_o(order_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    ()
  );

  // issue point
  assign head_entry = entry_q[head];
  assign head_ready = order_valid && flits_seen_q[head] == head_entry.flits_due;
  assign head_killed = killed_q[head] || kill_i;
  assign head_failed = poisoned_q[head] || cancelled_q[head];
  assign head_execute = head_entry.execute && !head_killed && !head_failed;
  assign head_silent = head_entry.late == '0 && head_entry.data_out == '0;
  assign amo_taken = amo_valid_o && amo_ready_i;
  assign issue_free = !amo_valid_q || amo_taken;

  always_comb begin
    head_pop = 1'b0;
    head_complete = 1'b0;
    if (head_ready) begin
      if (head_execute) begin
        head_pop = issue_free;
      end else begin
        head_complete = !ans_take && !drain_take;
        head_pop = head_complete;
      end
    end
  end

  assign issue_release = head_complete && head_silent;
  assign issue_done = head_complete && !head_silent;

  // operand build from the slot
  always_comb begin
    logic [ChiWordW-1:0] word;
    logic [ChiWordW-1:0] other;
    logic [7:0] mask;
    word = slot_q[head][ChiWordW*head_entry.addr[3]+:ChiWordW];
    other = slot_q[head][ChiWordW*!head_entry.addr[3]+:ChiWordW];
    mask = be_q[head] & window_mask(head_entry.addr[2:0], head_entry.size);
    amo_d = '0;
    amo_d.source = 1'b1;
    amo_d.mtype = MsgAmo;
    amo_d.tag = {generation_i, head};
    amo_d.sync_addr = {head_entry.addr[16:3], !head_entry.size64 && head_entry.addr[2], 2'b00};
    amo_d.op = head_entry.op;
    amo_d.size64 = head_entry.size64;
    amo_d.wake = head_entry.wake;
    amo_d.endian = head_entry.endian;
    case (head_entry.kind)
      ChiKindAtomic: begin
        amo_d.operand = head_entry.size64 ? word : {32'b0, word[32*head_entry.addr[2]+:32]};
        if (head_entry.op == AmoAnd) begin
          amo_d.operand = head_entry.size64 ? ~word : {32'b0, ~word[32*head_entry.addr[2]+:32]};
        end
      end
      ChiKindCompare: begin
        if (head_entry.size64) begin
          amo_d.compare = word;
          amo_d.operand = other;
        end else begin
          amo_d.compare = {32'b0, word[32*head_entry.addr[2]+:32]};
          amo_d.operand = {32'b0, word[32*!head_entry.addr[2]+:32]};
        end
      end
      ChiKindWrite: begin
        // a store with no enabled byte keeps size64 and writes nothing
        amo_d.operand = word;
        amo_d.byte_mask = mask;
        amo_d.size64 = mask[3:0] != '0 && mask[7:4] != '0 || mask == '0;
        amo_d.sync_addr[2] = mask[3:0] == '0 && mask[7:4] != '0;
      end
      default: ;
    endcase
  end

  // issue register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_valid_q <= 1'b0;
      amo_q <= '0;
    end else if (clear_i) begin
      amo_valid_q <= 1'b0;
      amo_q <= '0;
    end else if (kill_i) begin
      amo_valid_q <= 1'b0;
    end else if (head_pop && head_execute) begin
      amo_valid_q <= 1'b1;
      amo_q <= amo_d;
    end else if (amo_taken) begin
      amo_valid_q <= 1'b0;
    end
  end

  assign amo_valid_o = amo_valid_q && init_done_i && !kill_i;
  assign amo_o = amo_q;

  // answers by entry and generation
  assign ans_index = ans_i.tag[ChiEntryW-1:0];
  assign ans_take = ans_valid_i && ans_i.tag[AmoTagW-1-:ChiGenerationW] == generation_i &&
      awaiting_q[ans_index] && !killed_q[ans_index] && !kill_i;

  // killed entries that were issued complete without their answer
  always_comb begin
    drain_found = 1'b0;
    drain_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (awaiting_q[entry] && killed_q[entry]) begin
        drain_found = 1'b1;
        drain_index = index_t'(entry);
      end
    end
  end

  assign drain_take = drain_found && !ans_take;

  // completion, one per cycle
  always_comb begin
    done_valid_o = 1'b1;
    done_o = '0;
    if (ans_take) begin
      done_o.entry  = ans_index;
      done_o.report = ans_i.uncorrectable;
      done_o.poison = ans_i.uncorrectable;
      done_o.value  = ans_i.uncorrectable ? '0 : ans_i.value;
      if (ans_i.uncorrectable) begin
        done_o.resp_err = entry_q[ans_index].kind == ChiKindRead ? RespErrData : RespErrNonData;
      end
    end else if (drain_take) begin
      done_o.entry = drain_index;
      done_o.resp_err = RespErrNonData;
    end else if (issue_done) begin
      done_o.entry = head;
      // a cancelled WriteNoSnpPtl completes with OK
      if (head_killed || head_entry.reason != ChiReasonNone || poisoned_q[head]) begin
        done_o.resp_err = RespErrNonData;
      end
      done_o.report = !head_killed && (head_entry.reason != ChiReasonNone || poisoned_q[head]);
    end else begin
      done_valid_o = 1'b0;
    end
  end

  // refusal and poison records, never for killed entries
  always_comb begin
    log_o = '0;
    log_o.addr = head_entry.addr;
    log_o.opcode = head_entry.opcode;
    log_o.reason = 4'(head_entry.reason);
    if (head_entry.reason == ChiReasonNone) begin
      log_o.reason = 4'(ChiReasonPoisoned);
    end
  end

  assign log_valid_o = head_complete && !head_killed &&
      (head_entry.reason != ChiReasonNone || poisoned_q[head]);

  // entry state
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      valid_d[entry]   = valid_q[entry];
      offered_d[entry] = offered_q[entry];
      if (rsp_release_i && rsp_release_index_i == index_t'(entry) ||
          dat_release_i && dat_release_index_i == index_t'(entry) ||
          issue_release && head == index_t'(entry)) begin
        valid_d[entry]   = 1'b0;
        offered_d[entry] = 1'b0;
      end
      if (alloc_i && alloc_index_q == index_t'(entry)) begin
        valid_d[entry] = 1'b1;
      end
      if (offer && offer_index == index_t'(entry)) begin
        offered_d[entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      offered_q <= '0;
      killed_q <= '0;
      awaiting_q <= '0;
      poisoned_q <= '0;
      cancelled_q <= '0;
      early_owed_q <= '0;
      flits_seen_q <= '0;
      entry_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      offered_q <= '0;
      killed_q <= '0;
      awaiting_q <= '0;
      poisoned_q <= '0;
      cancelled_q <= '0;
      early_owed_q <= '0;
      flits_seen_q <= '0;
      entry_q <= '0;
    end else begin
      valid_q   <= valid_d;
      offered_q <= offered_d;
      if (kill_i) begin
        killed_q <= killed_q | valid_q;
      end
      if (alloc_i) begin
        entry_q[alloc_index_q] <= alloc_entry_i;
        killed_q[alloc_index_q] <= kill_i;
        awaiting_q[alloc_index_q] <= 1'b0;
        poisoned_q[alloc_index_q] <= 1'b0;
        cancelled_q[alloc_index_q] <= 1'b0;
        early_owed_q[alloc_index_q] <= alloc_entry_i.early;
        flits_seen_q[alloc_index_q] <= '0;
      end
      if (dat_take) begin
        flits_seen_q[dat_index] <= flits_seen_q[dat_index] + 2'd1;
        if (dat_poison) begin
          poisoned_q[dat_index] <= 1'b1;
        end
        if (dat_cancel && dat_entry.kind == ChiKindWrite) begin
          cancelled_q[dat_index] <= 1'b1;
        end
      end
      if (early_sent_i) begin
        early_owed_q[early_index_i] <= 1'b0;
      end
      if (head_pop && head_execute) begin
        awaiting_q[head] <= 1'b1;
      end
      if (ans_take) begin
        awaiting_q[ans_index] <= 1'b0;
      end
      if (drain_take) begin
        awaiting_q[drain_index] <= 1'b0;
      end
    end
  end

  // slots and byte enables, written by the data flit only
  always_ff @(posedge clk_i) begin
    if (dat_take && !dat_cancel) begin
      slot_q[dat_index] <= dat_i.data[ChiSlotW*dat_entry.addr[4]+:ChiSlotW];
      be_q[dat_index]   <= dat_be;
    end else if (alloc_i) begin
      be_q[alloc_index_q] <= '0;
    end
  end

  assign entries_o = entry_q;
  assign early_owed_o = early_owed_q;
  assign busy_o = valid_q != '0;

  always_comb begin
    free_count_o = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      free_count_o = free_count_o + ChiEntryCountW'(!valid_q[entry]);
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic [7:0] arrival_q  [Entries];
  logic [7:0] arrivals_q;
  logic [7:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrivals_q <= '0;
      issued_q   <= '0;
    end else if (clear_i) begin
      arrivals_q <= '0;
      issued_q   <= '0;
    end else begin
      if (alloc_i) begin
        arrival_q[alloc_index_q] <= arrivals_q;
        arrivals_q <= arrivals_q + 8'd1;
      end
      if (head_pop) begin
        issued_q <= issued_q + 8'd1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) alloc_i |-> order_room)
  else $error("order queue full");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   head_pop |-> arrival_q[head] == issued_q)
  else $error("entry %0d passed the issue point out of request order", head);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   alloc_i |-> !valid_q[alloc_index_q] && offered_q[alloc_index_q])
  else $error("request allocated to entry %0d, which is not free and offered", alloc_index_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   ans_take |-> awaiting_q[ans_index] && valid_q[ans_index])
  else $error("answer taken for entry %0d, which waits for none", ans_index);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   dat_valid_i |-> valid_q[dat_index] &&
                   flits_seen_q[dat_index] != dat_entry.flits_due)
  else $error("data flit for entry %0d, which expects none", dat_index);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   alloc_i |-> alloc_found || $past(
      alloc_found
  ))
  else $error("request arrived with no offered free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   amo_valid_q && !amo_taken && !kill_i |=> amo_valid_q && $stable(
      amo_q
  ))
  else $error("issue register changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) $countones(
      offered_q & ~valid_q
  ) <= $countones(
      ~valid_q
  ))
  else $error("more entries offered than free");

  // inputs from the AMO unit's reset domain
  realtime edge_time;

  initial begin
    forever begin
      @(posedge clk_i);
      edge_time = $realtime;
    end
  end

  always @(amo_ready_i or ans_valid_i or ans_i) begin
    if (rst_ni && $realtime != edge_time) begin
      $error("AMO ready or answer changed between clock edges");
    end
  end
`endif

endmodule
