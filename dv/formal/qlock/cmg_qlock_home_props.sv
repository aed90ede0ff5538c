module cmg_qlock_home_props
  import cmg_pkg::*;
  import cmg_qlock_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter int unsigned Ways = 4,
    parameter type fwd_flit_t = cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_rsp_flit_t
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        s2_valid_q,
    input cmg_qlock_op_t               s2_op,
    input cmg_qlock_entry_t [Ways-1:0] current,
    input logic             [Ways-1:0] hit,
    input cmg_qlock_entry_t            entry_before,
    input cmg_qlock_entry_t            entry_after,
    input logic                        taken,
    input logic                        evict,
    input cmg_qlock_entry_t            victim,
    input logic             [     1:0] fwd_push,
    input fwd_flit_t        [     1:0] fwd_flit,
    input logic             [     1:0] rsp_push,
    input rsp_flit_t        [     1:0] rsp_flit
);

  typedef struct packed {
    logic [TileIdW-1:0] tile;
    logic [NextW-1:0]   next;
  } taker_t;

  logic decide_acq;
  logic decide_table;
  logic rel_writer;
  logic rel_reader;
  logic duplicate;
  logic home_grant;
  logic grant_shared;
  cmg_rsp_t grant_payload;

  assign decide_acq = s2_valid_q && s2_op.op == OpAcq;
  assign decide_table = s2_valid_q && cmg_qlock_table_op(s2_op.op);
  assign rel_writer = s2_valid_q && s2_op.op == OpRel && !s2_op.shared;
  assign rel_reader = s2_valid_q && s2_op.op == OpRel && s2_op.shared;
  assign home_grant = decide_acq && rsp_push[0] && rsp_flit[0].hdr.mtype == MsgGrant;
  assign grant_shared = s2_op.shared;
  assign grant_payload = cmg_rsp_t'(rsp_flit[0].payload);

  // two valid ways of the decided set holding one lock word
  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < Ways; first++) begin
      for (int second = first + 1; second < Ways; second++) begin
        if (current[first].valid && current[second].valid &&
            current[first].word == current[second].word) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // last ACQ taken per lock word
  taker_t last_taken[logic [LockWordW-1:0]];
  logic expect_known;
  taker_t expect_taker;

  always_comb begin
    expect_known = last_taken.exists(s2_op.word) != 0;
    expect_taker = expect_known ? last_taken[s2_op.word] : '0;
  end

  // an associative array cannot take a nonblocking write; the assertions
  // sample their inputs before this block runs
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken.delete();
    end else if (taken) begin
      last_taken[s2_op.word] = '{tile: s2_op.src, next: s2_op.tag[NextW-1:0]};
    end
  end

  // shadow of each lock's queue, kept in the home's order of decisions
  localparam int GroupWaiting = 0;
  localparam int GroupClosed = 1;
  localparam int GroupActive = 2;

  typedef struct {
    bit     tail_valid;
    taker_t tail;
    bit     tail_shared;
    bit     open_valid;
    int     open_group;
    int     next_group;
    int     closed_count;
    int     closed_first;
    bit     active_valid;
    int     active_group;
  } lock_shadow_t;

  typedef struct {
    bit     live;
    int     kind;
    int     left;
    int     size;
    taker_t leader;
  } group_t;

  lock_shadow_t     locks           [logic [              LockWordW-1:0]];
  group_t           groups          [logic [             LockWordW+31:0]];
  int               member          [logic [LockWordW+TileIdW+NextW-1:0]];
  logic             lock_decided_q;
  cmg_qlock_entry_t decided_entry_q;
  int               shadow_count;
  int               shadow_waiting;
  int               shadow_closures;
  int               shadow_oldest_k;

  function automatic logic [LockWordW+31:0] group_key(logic [LockWordW-1:0] word, int id);
    return {word, 32'(id)};
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    lock_shadow_t                               lock;
    taker_t                                     requester;
    int                                         id;
    logic                                       lock_written;
    logic         [LockWordW+TileIdW+NextW-1:0] who;

    if (!rst_ni) begin
      locks.delete();
      groups.delete();
      member.delete();
      lock_decided_q = 1'b0;
    end else begin
      lock_written = decide_table && (|hit || taken);
      lock_decided_q = lock_written;
      decided_entry_q = entry_after;
      if (lock_written) begin
        if (locks.exists(s2_op.word)) begin
          lock = locks[s2_op.word];
        end else begin
          lock = '{default: 0};
        end
        requester = '{tile: s2_op.src, next: s2_op.tag[NextW-1:0]};
        who = {s2_op.word, requester};
        unique case (s2_op.op)
          OpAcq: begin
            if (s2_op.shared) begin
              if (lock.open_valid) begin
                member[who] = lock.open_group;
                groups[group_key(s2_op.word, lock.open_group)].left++;
              end else begin
                id = lock.next_group;
                member[who] = id;
                groups[group_key(
                  s2_op.word, id
                )] =
                '{
                    live: 1'b1,
                    kind: lock.tail_valid && !lock.tail_shared ? GroupWaiting : GroupActive,
                    left: 1,
                    size: 0,
                    leader: lock.tail
                };
                if (!(lock.tail_valid && !lock.tail_shared)) begin
                  lock.active_valid = 1'b1;
                  lock.active_group = id;
                end
                lock.open_valid = 1'b1;
                lock.open_group = id;
                lock.next_group = id + 1;
              end
            end else if (lock.open_valid) begin
              lock.open_valid = 1'b0;
              if (groups[group_key(s2_op.word, lock.open_group)].kind == GroupWaiting) begin
                groups[group_key(s2_op.word, lock.open_group)].kind = GroupClosed;
                groups[group_key(s2_op.word, lock.open_group)].size =
                    groups[group_key(s2_op.word, lock.open_group)].left;
                if (lock.closed_count == 0) begin
                  lock.closed_first = lock.open_group;
                end
                lock.closed_count++;
              end
            end
            lock.tail_valid = 1'b1;
            lock.tail = requester;
            lock.tail_shared = s2_op.shared;
          end
          OpRel: begin
            if (lock.tail_valid && lock.tail == requester) begin
              lock.tail_valid = 1'b0;
            end
            if (s2_op.shared && member.exists(who)) begin
              id = member[who];
              groups[group_key(s2_op.word, id)].left--;
              if (groups[group_key(
                      s2_op.word, id
                  )].kind == GroupActive && groups[group_key(
                      s2_op.word, id
                  )].left <= 0) begin
                groups[group_key(s2_op.word, id)].live = 1'b0;
                if (lock.open_valid && lock.open_group == id) begin
                  lock.open_valid = 1'b0;
                end
              end
            end
          end
          OpActive: begin
            if (!s2_op.open && lock.closed_count > 0) begin
              id = lock.closed_first;
              groups[group_key(s2_op.word, id)].kind = GroupActive;
              lock.active_valid = 1'b1;
              lock.active_group = id;
              if (groups[group_key(s2_op.word, id)].left <= 0) begin
                groups[group_key(s2_op.word, id)].live = 1'b0;
              end
              lock.closed_count--;
              lock.closed_first = id + 1;
            end else if (s2_op.open && lock.open_valid && groups[group_key(
                    s2_op.word, lock.open_group
                )].kind == GroupWaiting && groups[group_key(
                    s2_op.word, lock.open_group
                )].leader == requester) begin
              id = lock.open_group;
              groups[group_key(s2_op.word, id)].kind = GroupActive;
              lock.active_valid = 1'b1;
              lock.active_group = id;
              if (groups[group_key(s2_op.word, id)].left <= 0) begin
                groups[group_key(s2_op.word, id)].live = 1'b0;
                lock.open_valid = 1'b0;
              end
            end
          end
          default: begin
          end
        endcase
        locks[s2_op.word] = lock;

        // the counts that the decided entry must hold
        shadow_count = 0;
        shadow_waiting = 0;
        if (lock.active_valid && groups[group_key(s2_op.word, lock.active_group)].live) begin
          shadow_count = groups[group_key(s2_op.word, lock.active_group)].left;
        end
        if (lock.open_valid &&
            groups[group_key(s2_op.word, lock.open_group)].kind == GroupWaiting) begin
          shadow_waiting = groups[group_key(s2_op.word, lock.open_group)].left;
        end
        shadow_closures = lock.closed_count;
        shadow_oldest_k = lock.closed_count == 0 ? 0 :
            groups[group_key(s2_op.word, lock.closed_first)].size;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_table |-> !duplicate)
  else $error("two entries, so two TAILs, for one lock word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_writer |-> fwd_push == '0 && !(rsp_push[0] && rsp_flit[0].hdr.mtype == MsgGrant) &&
      !rsp_push[1])
  else $error("a writer's REL produced a GRANT or a FWD");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_reader || (s2_valid_q && s2_op.op == OpActive) |-> fwd_push == '0 &&
      !(rsp_push[0] && rsp_flit[0].hdr.mtype == MsgGrant) &&
      (!rsp_push[1] || (entry_before.drain_valid || s2_op.op == OpActive)))
  else $error("a reader's REL or an ACTIVE produced more than the drain grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_acq && fwd_push[1] |-> expect_known)
  else $error("FWD for a lock with no ACQ taken before it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_acq && fwd_push[1] && expect_known |-> fwd_flit[1].hdr.dst == cmg_tile_node(
      Cfg, expect_taker.tile
  ) && fwd_flit[1].hdr.tag == TagW'(expect_taker.next))
  else $error("FWD does not name the ACQ taken before it");

  // a writer alone, and readers of one group only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_grant && !grant_shared |-> entry_after.count == '0 && !entry_after.known_active)
  else $error("home granted a writer while readers may hold");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_grant && grant_shared |-> !entry_before.drain_valid &&
      !(entry_before.tail_valid && !entry_before.tail_shared))
  else $error("home granted a reader behind a writer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_grant && grant_shared && |hit |-> grant_payload.poison ==
      entry_before.poisoned)
  else $error("home grant to a reader does not carry the entry's poison");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> !(entry_after.valid && entry_after.known_active &&
      !entry_after.drain_valid && entry_after.leader_valid))
  else $error("waiting group beside a known-active group with no drain writer");

  // count and eviction, against the shadow of the queue one cycle later
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_decided_q && decided_entry_q.known_active |->
      32'($signed(
      decided_entry_q.count
  )) == shadow_count)
  else $error("reader count differs from the readers the home has counted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict |-> !victim.tail_valid && victim.count == '0 && !victim.known_active &&
      !victim.drain_valid && !victim.leader_valid && victim.closures == '0)
  else $error("a way that is not idle was evicted");

  // waiting group and closures
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_decided_q |-> 32'(decided_entry_q.closures) == shadow_closures)
  else $error("closure count differs from the closed groups");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_decided_q && decided_entry_q.leader_valid |->
      32'(decided_entry_q.group_size) == shadow_waiting)
  else $error("group size differs from the waiting group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_decided_q && decided_entry_q.leader_valid && !decided_entry_q.known_active &&
      decided_entry_q.closures == '0 |-> decided_entry_q.count == '0)
  else $error("reader count not zero beside a waiting group alone");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_decided_q |-> 32'($signed(
      decided_entry_q.count
  )) >= -shadow_oldest_k)
  else $error("reader count below the oldest closed group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_reader && !entry_before.known_active && entry_before.closures == '0 &&
      entry_before.leader_valid |-> entry_after.group_size == entry_before.group_size - 1'b1 &&
      entry_after.count == entry_before.count)
  else $error("a waiting group's REL did not lower the group size alone");

endmodule

bind cmg_qlock_home cmg_qlock_home_props #(
    .Cfg       (Cfg),
    .Ways      (Ways),
    .fwd_flit_t(fwd_flit_t),
    .rsp_flit_t(rsp_flit_t)
) u_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .s2_valid_q  (s2_valid_q),
    .s2_op       (s2_q),
    .current     (current),
    .hit         (u_decide.hit),
    .entry_before(|u_decide.hit ? u_decide.entry : '0),
    .entry_after (|u_decide.hit ? next_set[u_decide.hit_way] : next_set[u_decide.alloc_way]),
    .taken       (count_acq),
    .evict       (evict),
    .victim      (current[u_decide.evict_way]),
    .fwd_push    (fwd_push),
    .fwd_flit    (fwd_flit),
    .rsp_push    (rsp_push),
    .rsp_flit    (rsp_flit)
);
