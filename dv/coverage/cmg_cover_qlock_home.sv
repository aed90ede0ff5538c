module cmg_cover_qlock_home
  import cmg_pkg::*;
  import cmg_qlock_pkg::*;
#(
    parameter int unsigned Ways = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        decide,
    input logic                        bypass_first,
    input logic                        bypass_second,
    input logic                        acq_hit_free_tail,
    input logic                        acq_hit_tail,
    input logic                        acq_alloc_free,
    input logic                        acq_alloc_evict,
    input logic                        acq_nack,
    input logic                        rel_from_tail,
    input logic                        rel_dropped,
    input logic                        rel_poison,
    input logic                        poisoned_grant,
    input cmg_qlock_op_t               op,
    input cmg_qlock_entry_t [Ways-1:0] current,
    input logic             [Ways-1:0] hit,
    input cmg_qlock_entry_t            stored,
    input cmg_qlock_entry_t            entry,
    input cmg_qlock_entry_t            updated,
    input logic                        lower_size,
    input logic                        from_leader,
    input logic                        rule7,
    input logic                        idle_after,
    input logic             [     1:0] fwd_push,
    input logic             [     1:0] rsp_push,
    input logic                        link_only,
    input logic                        input_held_two
);

  // rows of the home action table
  cov_home_acq_hit_no_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_hit_free_tail);
  cov_home_acq_hit_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_hit_tail);
  cov_home_acq_alloc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_alloc_free);
  cov_home_acq_evict_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_alloc_evict);
  cov_home_acq_nack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && acq_nack);
  cov_home_rel_from_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rel_from_tail && !rel_poison);
  cov_home_rel_poison :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rel_from_tail && rel_poison);
  cov_home_rel_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rel_dropped);
  cov_home_poisoned_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && poisoned_grant);

  // same-set bypass from each write in flight
  cov_home_bypass_first_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && bypass_first);
  cov_home_bypass_second_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && bypass_second && !bypass_first);

  // home rules by mode
  typedef enum logic [4:0] {
    RuleNone,
    RuleWriterAlloc,
    RuleWriterEvict,
    RuleWriterNack,
    RuleWriterBehindWriter,
    RuleWriterClose,
    RuleWriterDrain,
    RuleWriterIdle,
    RuleReaderAlloc,
    RuleReaderEvict,
    RuleReaderNack,
    RuleReaderOpen,
    RuleReaderJoin,
    RuleReaderOpenGrant,
    RuleReaderActive,
    RuleReaderIdle,
    RuleWriterRelTail,
    RuleWriterRelDropped,
    RuleReaderRelSize,
    RuleReaderRelCount,
    RuleActiveCount,
    RuleActiveOpen,
    RuleActiveIgnored,
    RuleOther
  } rule_e;

  logic  tail_writer;
  logic  tail_reader;
  logic  any_hit;
  rule_e rule;

  assign tail_writer = entry.tail_valid && !entry.tail_shared;
  assign tail_reader = entry.tail_valid && entry.tail_shared;
  assign any_hit = |hit;

  always_comb begin
    rule = RuleOther;
    unique case (op.op)
      OpAcq: begin
        if (!any_hit) begin
          if (acq_alloc_free) begin
            rule = op.shared ? RuleReaderAlloc : RuleWriterAlloc;
          end else if (acq_alloc_evict) begin
            rule = op.shared ? RuleReaderEvict : RuleWriterEvict;
          end else begin
            rule = op.shared ? RuleReaderNack : RuleWriterNack;
          end
        end else if (tail_writer) begin
          rule = op.shared ? RuleReaderOpen : RuleWriterBehindWriter;
        end else if (entry.leader_valid) begin
          if (!op.shared) begin
            rule = RuleWriterClose;
          end else begin
            rule = tail_reader ? RuleReaderJoin : RuleReaderOpenGrant;
          end
        end else if (entry.known_active && (op.shared || !entry.drain_valid)) begin
          rule = op.shared ? RuleReaderActive : RuleWriterDrain;
        end else if (!tail_reader) begin
          rule = op.shared ? RuleReaderIdle : RuleWriterIdle;
        end
      end
      OpRel: begin
        if (!op.shared) begin
          rule = rel_from_tail ? RuleWriterRelTail : RuleWriterRelDropped;
        end else if (any_hit) begin
          rule = lower_size ? RuleReaderRelSize : RuleReaderRelCount;
        end
      end
      OpActive: begin
        if (any_hit && !op.open) begin
          rule = RuleActiveCount;
        end else begin
          rule = any_hit && from_leader ? RuleActiveOpen : RuleActiveIgnored;
        end
      end
      default: begin
        rule = RuleNone;
      end
    endcase
  end

  covergroup cg_home_rw_rule with function sample (rule_e decision);
    cp_rule: coverpoint decision {
      bins writer_alloc = {RuleWriterAlloc};
      bins writer_evict = {RuleWriterEvict};
      bins writer_nack = {RuleWriterNack};
      bins writer_behind_writer = {RuleWriterBehindWriter};
      bins writer_close = {RuleWriterClose};
      bins writer_drain = {RuleWriterDrain};
      bins writer_idle = {RuleWriterIdle};
      bins reader_alloc = {RuleReaderAlloc};
      bins reader_evict = {RuleReaderEvict};
      bins reader_nack = {RuleReaderNack};
      bins reader_open = {RuleReaderOpen};
      bins reader_join = {RuleReaderJoin};
      bins reader_open_grant = {RuleReaderOpenGrant};
      bins reader_active = {RuleReaderActive};
      bins reader_idle = {RuleReaderIdle};
      bins writer_rel_tail = {RuleWriterRelTail};
      bins writer_rel_dropped = {RuleWriterRelDropped};
      bins reader_rel_size = {RuleReaderRelSize};
      bins reader_rel_count = {RuleReaderRelCount};
      bins active_count = {RuleActiveCount};
      bins active_open = {RuleActiveOpen};
      bins active_ignored = {RuleActiveIgnored};
    }
  endgroup

  cg_home_rw_rule u_rule = new;

  always @(posedge clk_i) begin
    if (rst_ni && decide && rule != RuleNone) u_rule.sample(rule);
  end

  // two messages from one request
  cov_home_rw_grant_and_link :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && rule == RuleReaderActive && rsp_push[0] && fwd_push[1] && link_only);
  cov_home_rw_fwd_and_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && rule == RuleWriterClose && fwd_push == 2'b11);

  // waiting groups, closures and the count
  cov_home_rw_open_ignored :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rule == RuleActiveIgnored && any_hit);
  cov_home_rw_open_empty_group :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && rule == RuleActiveOpen && entry.group_size == '0);
  cov_home_rw_rel_lowers_size :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rule == RuleReaderRelSize);
  cov_home_rw_rel_closed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && rule == RuleReaderRelCount && entry.closures != '0);
  cov_home_rw_rel_closed_under_leader :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && rule == RuleReaderRelCount && entry.closures != '0 &&
                  entry.leader_valid);
  cov_home_rw_two_closures :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && updated.valid && updated.closures >= ClosureW'(2));
  cov_home_rw_count_negative :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && updated.valid && updated.count[ReaderCountW-1]);
  cov_home_rw_grant_open_group :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rule == RuleReaderOpenGrant);
  cov_home_rw_drain_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && rule7 && rsp_push[1]);
  cov_home_rw_kept_after_readers :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && rule7 && !rsp_push[1] && idle_after && updated.valid &&
                  updated.poisoned);
  cov_home_rw_rel_sets_poison :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && op.op == OpRel && op.shared && any_hit && !entry.known_active &&
                  op.poison && !entry.poisoned);

  // a poisoned way with an empty TAIL that is not idle, in a full set
  logic [Ways-1:0] kept_count;
  logic [Ways-1:0] kept_active;
  logic [Ways-1:0] kept_drain;
  logic [Ways-1:0] kept_leader;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      kept_count[way] = current[way].valid && current[way].poisoned && !current[way].tail_valid &&
          current[way].count != '0;
      kept_active[way] = current[way].valid && current[way].poisoned &&
          !current[way].tail_valid && current[way].known_active;
      // A drain writer is TAIL or queued ahead of it, so TAIL is never empty beside one.
      kept_drain[way] = current[way].valid && current[way].poisoned && current[way].drain_valid;
      kept_leader[way] = current[way].valid && current[way].poisoned &&
          !current[way].tail_valid && current[way].leader_valid;
    end
  end

  cov_home_rw_keep_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && op.op == OpAcq && acq_nack && |kept_count);
  cov_home_rw_keep_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && op.op == OpAcq && acq_nack && |kept_active);
  cov_home_rw_keep_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && op.op == OpAcq && acq_nack && |kept_drain);
  cov_home_rw_keep_leader :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && op.op == OpAcq && acq_nack && |kept_leader);

  // new fields that reach s2 through a bypass write
  logic [6:0] field_moved;

  assign field_moved = {
    entry.tail_shared != stored.tail_shared,
    entry.count != stored.count,
    entry.known_active != stored.known_active,
    {entry.drain_valid, entry.drain_tile, entry.drain_next} !=
        {stored.drain_valid, stored.drain_tile, stored.drain_next},
    entry.group_size != stored.group_size,
    {entry.leader_valid, entry.leader_tile, entry.leader_next} !=
        {stored.leader_valid, stored.leader_tile, stored.leader_next},
    entry.closures != stored.closures
  };

  cov_home_rw_bypass_first_mode :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_first && field_moved[6]);
  cov_home_rw_bypass_first_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_first && field_moved[5]);
  cov_home_rw_bypass_first_known_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_first && field_moved[4]);
  cov_home_rw_bypass_first_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_first && field_moved[3]);
  cov_home_rw_bypass_first_group_size :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_first && field_moved[2]);
  cov_home_rw_bypass_first_leader :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_first && field_moved[1]);
  cov_home_rw_bypass_first_closures :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_first && field_moved[0]);
  cov_home_rw_bypass_second_mode :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_second && !bypass_first && field_moved[6]);
  cov_home_rw_bypass_second_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_second && !bypass_first && field_moved[5]);
  cov_home_rw_bypass_second_known_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_second && !bypass_first && field_moved[4]);
  cov_home_rw_bypass_second_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_second && !bypass_first && field_moved[3]);
  cov_home_rw_bypass_second_group_size :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_second && !bypass_first && field_moved[2]);
  cov_home_rw_bypass_second_leader :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_second && !bypass_first && field_moved[1]);
  cov_home_rw_bypass_second_closures :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decide && any_hit && bypass_second && !bypass_first && field_moved[0]);

  // input held although one slot is free
  cov_home_rw_input_held_two_slots :
  cover property (@(posedge clk_i) disable iff (!rst_ni) input_held_two);

endmodule
