module cmg_qlock_decide #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter int unsigned Ways = 4,
    parameter type fwd_flit_t = cmg_pkg::cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                            [        cmg_pkg::TileIdW-1:0] home_tile_i,
    input  logic                                                           valid_i,
    input  cmg_qlock_pkg::cmg_qlock_op_t                                   op_i,
    input  cmg_qlock_pkg::cmg_qlock_entry_t [                    Ways-1:0] current_i,
    output cmg_qlock_pkg::cmg_qlock_entry_t [                    Ways-1:0] next_set_o,
    output logic                                                           table_write_o,
    output logic                            [                         1:0] fwd_push_o,
    output fwd_flit_t                       [                         1:0] fwd_o,
    output logic                            [                         1:0] rsp_push_o,
    output rsp_flit_t                       [                         1:0] rsp_o,
    output logic                                                           marker_o,
    output logic                                                           evict_o,
    output logic                            [cmg_qlock_pkg::LockWordW-1:0] evict_word_o,
    output logic                                                           count_acq_o,
    output logic                                                           count_shared_o,
    output logic                                                           count_contended_o,
    output logic                                                           count_drain_o,
    output logic                                                           count_wait_o
);

  import cmg_pkg::*;
  import cmg_qlock_pkg::*;

  localparam int unsigned WayW = Ways > 1 ? $clog2(Ways) : 1;

  typedef cmg_qlock_entry_t [Ways-1:0] set_t;

  // way match
  logic             [Ways-1:0] hit;
  logic             [Ways-1:0] free;
  logic             [Ways-1:0] idle;
  logic             [Ways-1:0] evictable;
  logic             [WayW-1:0] hit_way;
  logic             [WayW-1:0] free_way;
  logic             [WayW-1:0] evict_way;
  logic             [WayW-1:0] alloc_way;
  cmg_qlock_entry_t            entry;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      hit[way] = current_i[way].valid && current_i[way].word == op_i.word;
      free[way] = !current_i[way].valid;
      idle[way] = current_i[way].valid && !current_i[way].tail_valid &&
          current_i[way].count == '0 && !current_i[way].known_active &&
          !current_i[way].drain_valid && !current_i[way].leader_valid &&
          current_i[way].closures == '0;
      evictable[way] = idle[way] && current_i[way].poisoned;
    end
  end

  // lowest set bit of each way vector
  always_comb begin
    hit_way   = '0;
    free_way  = '0;
    evict_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (hit[way]) begin
        hit_way = WayW'(way);
      end
      if (free[way]) begin
        free_way = WayW'(way);
      end
      if (evictable[way]) begin
        evict_way = WayW'(way);
      end
    end
  end

  assign alloc_way = |free ? free_way : evict_way;
  assign entry = current_i[hit_way];
  assign evict_word_o = current_i[evict_way].word;

  // who the request meets
  logic tail_is_src;
  logic tail_writer;
  logic tail_reader;
  logic from_leader;
  logic lower_size;

  assign tail_is_src = entry.tail_valid && entry.tail_tile == op_i.src &&
      entry.tail_next == op_i.tag[NextW-1:0];
  assign tail_writer = entry.tail_valid && !entry.tail_shared;
  assign tail_reader = entry.tail_valid && entry.tail_shared;
  assign from_leader = entry.leader_valid && entry.leader_tile == op_i.src &&
      entry.leader_next == op_i.tag[NextW-1:0];
  assign lower_size = !entry.known_active && entry.closures == '0 && entry.leader_valid;

  // reader count
  logic [ReaderCountW-1:0] increment;
  logic [ReaderCountW-1:0] count_after;
  logic                    zero_after;

  always_comb begin
    increment = '0;
    unique case (op_i.op)
      OpAcq: begin
        increment = ReaderCountW'(1);
      end
      OpRel: begin
        if (op_i.shared && !lower_size) begin
          increment = '1;
        end
      end
      OpActive: begin
        increment = ReaderCountW'(op_i.open ? entry.group_size : op_i.group_size);
      end
      default: begin
      end
    endcase
  end

  // Rule 7 tests c against the negated increment so that the zero test runs beside the adder.
  assign count_after = entry.count + increment;
  assign zero_after  = entry.count == ReaderCountW'(-increment);

  // decision
  set_t                           next_set;
  cmg_qlock_entry_t               updated;
  cmg_qlock_entry_t               created;
  logic                           table_write;
  logic                           settle;
  logic                           test_rule7;
  logic                           rule7;
  logic                           idle_after;
  logic                           fwd_tail;
  logic                           link_only;
  logic                           count_push;
  logic                           rsp_own;
  cmg_msg_e                       rsp_type;
  logic                           rsp_poison;
  logic                           drain_push;
  logic                           drain_poison;
  logic             [TileIdW-1:0] drain_tile;
  logic             [  NextW-1:0] drain_next;
  logic                           marker;
  logic                           evict;
  logic                           count_acq;
  logic                           count_contended;
  logic                           count_drain;
  logic                           count_wait;

  always_comb begin
    created = '0;
    created.valid = 1'b1;
    created.word = op_i.word;
    created.tail_valid = 1'b1;
    created.tail_tile = op_i.src;
    created.tail_next = op_i.tag[NextW-1:0];
    created.tail_shared = op_i.shared;
    created.count = ReaderCountW'(op_i.shared);
    created.known_active = op_i.shared;
  end

  always_comb begin
    next_set = current_i;
    updated = entry;
    table_write = 1'b0;
    settle = 1'b0;
    test_rule7 = 1'b0;
    rule7 = 1'b0;
    idle_after = 1'b0;
    fwd_tail = 1'b0;
    link_only = 1'b0;
    count_push = 1'b0;
    rsp_own = 1'b0;
    rsp_type = MsgGrant;
    rsp_poison = 1'b0;
    drain_push = 1'b0;
    drain_poison = 1'b0;
    drain_tile = entry.drain_tile;
    drain_next = entry.drain_next;
    marker = 1'b0;
    evict = 1'b0;
    count_acq = 1'b0;
    count_contended = 1'b0;
    count_drain = 1'b0;
    count_wait = 1'b0;

    if (valid_i) begin
      unique case (op_i.op)
        OpAcq: begin
          if (|hit) begin
            count_acq = 1'b1;
            table_write = 1'b1;
            rsp_poison = entry.poisoned;
            updated.tail_valid = 1'b1;
            updated.tail_tile = op_i.src;
            updated.tail_next = op_i.tag[NextW-1:0];
            updated.tail_shared = op_i.shared;

            if (tail_writer) begin
              // queue behind a writer, and a reader opens a waiting group
              fwd_tail = 1'b1;
              if (op_i.shared) begin
                updated.leader_valid = 1'b1;
                updated.leader_tile  = entry.tail_tile;
                updated.leader_next  = entry.tail_next;
                updated.group_size   = EntryGroupW'(1);
              end
            end else if (entry.leader_valid) begin
              if (op_i.shared) begin
                // join the waiting group, or take the lock that a released member shows it holds
                fwd_tail = tail_reader;
                rsp_own = !tail_reader;
                updated.group_size = entry.group_size + 1'b1;
              end else begin
                // close the waiting group
                fwd_tail = tail_reader;
                count_push = 1'b1;
                updated.leader_valid = 1'b0;
                updated.leader_tile = '0;
                updated.leader_next = '0;
                updated.group_size = '0;
                updated.closures = entry.closures + 1'b1;
              end
            end else if (entry.known_active && (op_i.shared || !entry.drain_valid)) begin
              // join the active group, or drain it
              fwd_tail  = tail_reader;
              link_only = 1'b1;
              if (op_i.shared) begin
                rsp_own = 1'b1;
                updated.count = count_after;
              end else begin
                updated.drain_valid = 1'b1;
                updated.drain_tile  = op_i.src;
                updated.drain_next  = op_i.tag[NextW-1:0];
              end
            end else if (tail_reader) begin
              fwd_tail = 1'b1;
            end else begin
              // idle entry
              rsp_own = 1'b1;
              if (op_i.shared) begin
                updated.count = ReaderCountW'(1);
                updated.known_active = 1'b1;
              end else begin
                updated.poisoned = 1'b0;
              end
            end
            count_contended = !rsp_own;
          end else if (|free || |evictable) begin
            count_acq = 1'b1;
            table_write = 1'b1;
            rsp_own = 1'b1;
            evict = !(|free);
            next_set[alloc_way] = created;
          end else begin
            rsp_own  = 1'b1;
            rsp_type = MsgNack;
          end
        end
        OpRel: begin
          if (|hit && op_i.shared) begin
            table_write = 1'b1;
            settle = 1'b1;
            test_rule7 = 1'b1;
            if (lower_size) begin
              updated.group_size = entry.group_size - 1'b1;
            end else begin
              updated.count = count_after;
            end
            if (!entry.known_active) begin
              updated.poisoned = op_i.poison;
            end
          end
          // a writer's release from anyone but TAIL crosses a FWD to it and is dropped
          if (|hit && (op_i.shared || tail_is_src)) begin
            table_write = 1'b1;
            settle = 1'b1;
            if (!op_i.shared) begin
              updated.poisoned = op_i.poison;
            end
            if (tail_is_src) begin
              rsp_own = 1'b1;
              rsp_type = MsgRelDone;
              updated.tail_valid = 1'b0;
              updated.tail_tile = '0;
              updated.tail_next = '0;
              updated.tail_shared = 1'b0;
            end
          end
        end
        OpActive: begin
          if (|hit && (!op_i.open || from_leader)) begin
            table_write = 1'b1;
            settle = 1'b1;
            test_rule7 = 1'b1;
            updated.count = count_after;
            updated.known_active = 1'b1;
            updated.poisoned = op_i.poison;
            if (op_i.open) begin
              rsp_own = 1'b1;
              rsp_type = MsgActiveAck;
              updated.leader_valid = 1'b0;
              updated.leader_tile = '0;
              updated.leader_next = '0;
              updated.group_size = '0;
            end else begin
              updated.drain_valid = 1'b1;
              updated.drain_tile = op_i.drain_tile;
              updated.drain_next = op_i.drain_next;
              updated.closures = entry.closures - 1'b1;
            end
          end
        end
        OpStat: begin
          count_wait = 1'b1;
        end
        OpPurge: begin
          marker = 1'b1;
        end
        default: begin
        end
      endcase
    end

    // rule 7, the drain grant
    if (test_rule7 && updated.known_active && zero_after) begin
      rule7 = 1'b1;
      updated.known_active = 1'b0;
      if (updated.drain_valid) begin
        drain_push = 1'b1;
        drain_poison = updated.poisoned;
        drain_tile = updated.drain_tile;
        drain_next = updated.drain_next;
        count_drain = 1'b1;
        updated.drain_valid = 1'b0;
        updated.drain_tile = '0;
        updated.drain_next = '0;
        updated.poisoned = 1'b0;
      end
    end

    // an idle entry is freed, or kept while poisoned
    idle_after = !updated.tail_valid && zero_after && !updated.known_active &&
        !updated.drain_valid && !updated.leader_valid && updated.closures == '0;
    if (settle && idle_after && !updated.poisoned) begin
      updated = '0;
    end

    if (table_write && |hit) begin
      next_set[hit_way] = updated;
    end
  end

  assign next_set_o = next_set;
  assign table_write_o = table_write;
  assign marker_o = marker;
  assign evict_o = evict;
  assign count_acq_o = count_acq;
  assign count_shared_o = count_acq && op_i.shared;
  assign count_contended_o = count_contended;
  assign count_drain_o = count_drain;
  assign count_wait_o = count_wait;

  // Answers in lane 0 of a queue go ahead of lane 1. The COUNT goes ahead of the FWD to a TAIL
  // reader, because the drain writer's wake waits on the COUNT and nothing waits on that FWD.
  cmg_fwd_t fwd_payload;
  cmg_fwd_t count_payload;
  cmg_rsp_t rsp_payload;
  cmg_rsp_t drain_payload;

  always_comb begin
    fwd_payload = '0;
    fwd_payload.succ_tile = op_i.src;
    fwd_payload.succ_next = op_i.tag[NextW-1:0];
    fwd_payload.succ_shared = op_i.shared;
    fwd_payload.link_only = link_only;
    fwd_o[1] = '0;
    fwd_o[1].hdr.mtype = MsgFwd;
    fwd_o[1].hdr.dst = cmg_tile_node(Cfg, entry.tail_tile);
    fwd_o[1].hdr.src = home_tile_i;
    fwd_o[1].hdr.tag = TagW'(entry.tail_next);
    fwd_o[1].payload = fwd_payload;

    count_payload = '0;
    count_payload.succ_tile = op_i.src;
    count_payload.succ_next = op_i.tag[NextW-1:0];
    count_payload.group_size = GroupSizeW'(entry.group_size);
    fwd_o[0] = '0;
    fwd_o[0].hdr.mtype = MsgCount;
    fwd_o[0].hdr.dst = cmg_tile_node(Cfg, entry.leader_tile);
    fwd_o[0].hdr.src = home_tile_i;
    fwd_o[0].hdr.tag = TagW'(entry.leader_next);
    fwd_o[0].payload = count_payload;

    rsp_payload = '0;
    rsp_payload.status = StOk;
    rsp_payload.poison = rsp_type == MsgGrant && rsp_poison;
    rsp_o[0] = '0;
    rsp_o[0].hdr.mtype = rsp_type;
    rsp_o[0].hdr.dst = cmg_tile_node(Cfg, op_i.src);
    rsp_o[0].hdr.src = home_tile_i;
    rsp_o[0].hdr.tag = op_i.tag;
    rsp_o[0].payload = rsp_payload;

    drain_payload = '0;
    drain_payload.status = StOk;
    drain_payload.poison = drain_poison;
    drain_payload.handoff = 1'b1;
    rsp_o[1] = '0;
    rsp_o[1].hdr.mtype = MsgGrant;
    rsp_o[1].hdr.dst = cmg_tile_node(Cfg, drain_tile);
    rsp_o[1].hdr.src = home_tile_i;
    rsp_o[1].hdr.tag = TagW'(drain_next);
    rsp_o[1].payload = drain_payload;
  end

  assign fwd_push_o = {fwd_tail, count_push};
  assign rsp_push_o = {drain_push, rsp_own};

  // assertions
`ifndef SYNTHESIS
  logic                    decide_checks;
  logic                    home_grant;
  logic [ReaderCountW-1:0] granted_count;
  logic                    granted_active;

  assign decide_checks = valid_i && cmg_qlock_table_op(op_i.op);
  assign home_grant = rsp_own && rsp_type == MsgGrant;
  assign granted_count = |hit ? next_set[hit_way].count : next_set[alloc_way].count;
  assign granted_active = |hit ? next_set[hit_way].known_active : next_set[alloc_way].known_active;

  for (genvar first = 0; first < Ways; first++) begin : gen_way_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decide_checks |-> !next_set[first].valid || next_set[first].poisoned ||
        next_set[first].tail_valid || next_set[first].count != '0 ||
        next_set[first].known_active || next_set[first].drain_valid ||
        next_set[first].leader_valid || next_set[first].closures != '0)
    else $error("idle lock entry kept without poison");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decide_checks |-> !(next_set[first].valid && next_set[first].known_active &&
        !next_set[first].drain_valid && next_set[first].leader_valid))
    else $error("waiting group beside a known-active group with no drain writer");

    for (genvar second = first + 1; second < Ways; second++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          decide_checks |-> !(next_set[first].valid && next_set[second].valid &&
          next_set[first].word == next_set[second].word))
      else $error("two ways hold one lock address");
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit) || !decide_checks)
  else $error("lock address found in two ways");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_grant && !op_i.shared |-> granted_count == '0 && !granted_active)
  else $error("home granted a writer beside readers");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_grant && op_i.shared && |hit |-> !entry.drain_valid && !tail_writer)
  else $error("home granted a reader behind a writer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_push |-> updated.count == '0 && !updated.known_active)
  else $error("drain writer granted beside readers");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rule7 |-> op_i.op == OpActive || (op_i.op == OpRel && op_i.shared && entry.known_active))
  else $error("reader count used before its group was known active");

  assert property (@(posedge clk_i) disable iff (!rst_ni) evict |-> idle[evict_way])
  else $error("eviction of a lock entry that is not idle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_push_o == 2'b11 |-> op_i.op == OpAcq && !op_i.shared)
  else $error("two forwards from a request other than a writer's ACQ");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      2'(fwd_push_o[0]) + 2'(fwd_push_o[1]) + 2'(marker) <= cmg_qlock_fwd_slots(
      op_i.op, op_i.shared
  ) && 2'(rsp_push_o[0]) + 2'(rsp_push_o[1]) + 2'(marker) <= cmg_qlock_rsp_slots(
      op_i.op, op_i.shared
  ))
  else $error("more answers than the request reserved");
`endif

endmodule
