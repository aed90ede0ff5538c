module cmg_qlock_home_props
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter int unsigned Ways = 4,
    parameter int unsigned EntryW = 49,
    parameter int unsigned WordW = LockAddrW - 3,
    parameter type set_t = logic [Ways*EntryW-1:0],
    parameter type fwd_flit_t = cmg_fwd_flit_t
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    s2_valid_q,
    input logic      [        2:0] s2_op,
    input logic      [  WordW-1:0] s2_word,
    input logic      [TileIdW-1:0] s2_src,
    input logic      [   TagW-1:0] s2_tag,
    input set_t                    current,
    input logic                    fwd_push,
    input logic                    rsp_push,
    input cmg_msg_e                rsp_type,
    input fwd_flit_t               fwd_flit
);

  // codes of the home's op_e
  localparam logic [2:0] OpAcq = 3'd0;
  localparam logic [2:0] OpRel = 3'd1;

  typedef struct packed {
    logic [TileIdW-1:0] tile;
    logic [NextW-1:0]   next;
  } taker_t;

  logic decide_acq;
  logic decide_table;
  logic taken;
  logic duplicate;

  assign decide_acq = s2_valid_q && s2_op == OpAcq;
  assign decide_table = s2_valid_q && (s2_op == OpAcq || s2_op == OpRel);
  assign taken = decide_acq && (fwd_push || (rsp_push && rsp_type == MsgGrant));

  // two valid ways of the decided set holding one lock word
  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < Ways; first++) begin
      for (int second = first + 1; second < Ways; second++) begin
        if (current[first*EntryW+EntryW-1] && current[second*EntryW+EntryW-1]
            && current[first*EntryW+EntryW-2-:WordW] == current[second*EntryW+EntryW-2-:WordW]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // last ACQ taken per lock word
  taker_t last_taken[logic [WordW-1:0]];
  logic expect_known;
  taker_t expect_taker;

  always_comb begin
    expect_known = last_taken.exists(s2_word) != 0;
    expect_taker = expect_known ? last_taken[s2_word] : '0;
  end

  // an associative array cannot take a nonblocking write; the assertions
  // sample their inputs before this block runs
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken.delete();
    end else if (taken) begin
      last_taken[s2_word] = '{tile: s2_src, next: s2_tag[NextW-1:0]};
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_table |-> !duplicate)
  else $error("two entries, so two TAILs, for one lock word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_q && s2_op == OpRel |-> !fwd_push && !(rsp_push && rsp_type == MsgGrant))
  else $error("a REL produced a GRANT or a FWD");

  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_acq && fwd_push |-> expect_known)
  else $error("FWD for a lock with no ACQ taken before it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_acq && fwd_push && expect_known
                   |-> fwd_flit.hdr.dst == cmg_tile_node(
      Cfg, expect_taker.tile
  ) && fwd_flit.hdr.tag == TagW'(expect_taker.next))
  else $error("FWD does not name the ACQ taken before it");

endmodule

bind cmg_qlock_home cmg_qlock_home_props #(
    .Cfg       (Cfg),
    .Ways      ($bits(set_t) / $bits(entry_t)),
    .EntryW    ($bits(entry_t)),
    .WordW     (WordW),
    .set_t     (set_t),
    .fwd_flit_t(fwd_flit_t)
) u_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .s2_valid_q(s2_valid_q),
    .s2_op     (3'(s2_q.op)),
    .s2_word   (s2_q.word),
    .s2_src    (s2_q.src),
    .s2_tag    (s2_q.tag),
    .current   (current),
    .fwd_push  (fwd_push),
    .rsp_push  (rsp_push),
    .rsp_type  (rsp_type),
    .fwd_flit  (fwd_flit)
);
