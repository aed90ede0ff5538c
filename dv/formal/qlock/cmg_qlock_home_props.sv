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

  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_acq && fwd_push[0] |-> expect_known)
  else $error("FWD for a lock with no ACQ taken before it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_acq && fwd_push[0] && expect_known |-> fwd_flit[0].hdr.dst == cmg_tile_node(
      Cfg, expect_taker.tile
  ) && fwd_flit[0].hdr.tag == TagW'(expect_taker.next))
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
    .fwd_push    (fwd_push),
    .fwd_flit    (fwd_flit),
    .rsp_push    (rsp_push),
    .rsp_flit    (rsp_flit)
);
