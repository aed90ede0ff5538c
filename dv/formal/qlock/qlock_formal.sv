module qlock_formal
  import cmg_pkg::*;
#(
    localparam cmg_cfg_t Cfg = CmgCfgReduced
) (
    input logic             clk_i,
    input logic             req_valid_i,
    input logic [      1:0] req_op_i,
    input logic [      2:0] req_word_i,
    input logic [      3:0] req_src_i,
    input logic [NextW-1:0] req_next_i,
    input logic             req_poison_i,
    input logic             fwd_ready_i,
    input logic             rsp_ready_i
);

  localparam int unsigned Ways = Cfg.lock_ways;
  localparam int unsigned WordW = LockAddrW - 3;
  localparam int unsigned Words = 8;
  // codes of the home's op_e, which the harness cannot name
  localparam logic [2:0] OpAcqCode = 3'd0;
  localparam logic [2:0] OpRelCode = 3'd1;
  localparam int unsigned EntryW = 1 + WordW + 1 + TileIdW + NextW + 1;
  localparam cmg_node_t Node = '{x: 3'd1, y: 3'd1};

  cmg_req_flit_t    req_i;
  cmg_lock_req_t    req_payload;
  logic             req_ready;
  logic             fwd_valid;
  cmg_fwd_flit_t    fwd;
  logic             rsp_valid;
  cmg_rsp_flit_t    rsp;
  logic             purge_done;
  cmg_slice_event_t slice_event;
  logic             init_done;
  logic             err_valid;
  cmg_err_rec_t     err;

  cmg_qlock_home #(
      .Cfg(Cfg)
  ) u_home (
      .clk_i       (clk_i),
      .rst_ni      (1'b1),
      .slice_id_i  ('0),
      .node_i      (Node),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready),
      .req_i       (req_i),
      .fwd_valid_o (fwd_valid),
      .fwd_ready_i (fwd_ready_i),
      .fwd_o       (fwd),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready_i),
      .rsp_o       (rsp),
      .purge_done_o(purge_done),
      .event_o     (slice_event),
      .init_done_o (init_done),
      .err_valid_o (err_valid),
      .err_o       (err)
  );

  // start where the clearing sweep ends, because the sweep alone outlasts the bound
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!u_home.sweep_active_q);
      assume (!u_home.s1_valid_q);
      assume (!u_home.s2_valid_q);
      assume (!u_home.w1_valid_q);
      assume (!u_home.s2_from_w1_q);
      assume (!u_home.s2_from_w2_q);
      assume (u_home.u_fwd_queue.count_q == '0);
      assume (u_home.u_fwd_queue.read_ptr_q == u_home.u_fwd_queue.write_ptr_q);
      assume (u_home.u_rsp_queue.count_q == '0);
      assume (u_home.u_rsp_queue.read_ptr_q == u_home.u_rsp_queue.write_ptr_q);
      assume (u_home.fwd_marks_q == '0);
      assume (u_home.rsp_marks_q == '0);
    end
  end

  // eight lock words, all in set 0, from any tile with any NEXT register; the
  // flit is built from a few free fields, so that unused bits fold away
  always_comb begin
    req_payload = '0;
    req_payload.lock_addr = LockAddrW'({req_word_i, 3'b000});
    req_payload.poison = req_poison_i;
    req_i = '0;
    req_i.hdr.mtype       = req_op_i == 2'd0 ? MsgAcq
                            : req_op_i == 2'd1 ? MsgRel : req_op_i == 2'd2 ? MsgStat : MsgPurge;
    req_i.hdr.src = TileIdW'(req_src_i);
    req_i.hdr.tag = TagW'(req_next_i);
    req_i.payload = req_payload;
  end

  // last ACQ taken per lock word, seen at the decide stage
  logic               decide_acq;
  logic               taken;
  logic [        2:0] word;
  logic               last_valid_q [Words];
  logic [TileIdW-1:0] last_tile_q  [Words];
  logic [  NextW-1:0] last_next_q  [Words];

  logic               decide_table;

  assign decide_table = u_home.s2_valid_q
                        && (3'(u_home.s2_q.op) == OpAcqCode || 3'(u_home.s2_q.op) == OpRelCode);
  assign decide_acq = u_home.s2_valid_q && 3'(u_home.s2_q.op) == OpAcqCode;
  assign taken = decide_acq && (u_home.fwd_push
                                || (u_home.rsp_push && u_home.rsp_type == MsgGrant));
  assign word = u_home.s2_q.word[2:0];

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Words; w++) begin
      if (first_q) begin
        last_valid_q[w] <= 1'b0;
      end else if (taken && word == 3'(w)) begin
        last_valid_q[w] <= 1'b1;
        last_tile_q[w]  <= u_home.s2_q.src;
        last_next_q[w]  <= u_home.s2_q.tag[NextW-1:0];
      end
    end
  end

  logic [TileIdW-1:0] expect_tile;
  logic [  NextW-1:0] expect_next;
  logic               expect_valid;

  always_comb begin
    expect_valid = 1'b0;
    expect_tile  = '0;
    expect_next  = '0;
    for (int w = 0; w < Words; w++) begin
      if (word == 3'(w)) begin
        expect_valid = last_valid_q[w];
        expect_tile  = last_tile_q[w];
        expect_next  = last_next_q[w];
      end
    end
  end

  // properties
  logic [Ways-1:0][EntryW-1:0] row;
  logic                            tail_ok;

  assign row = u_home.u_table.row0_q;

  // every TAIL in the table is the last ACQ taken for its word
  always_comb begin
    tail_ok = 1'b1;
    for (int way = 0; way < Ways; way++) begin
      for (int w = 0; w < Words; w++) begin
        if (row[way][EntryW-1] && row[way][EntryW-2-:WordW] == WordW'(w) && row[way][TileIdW+NextW+1]) begin
          if (!last_valid_q[w] || row[way][NextW+1+:TileIdW] != last_tile_q[w]
              || row[way][1+:NextW] != last_next_q[w]) begin
            tail_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      // at most one entry, so one TAIL, per lock word
      for (int first = 0; first < Ways; first++) begin
        for (int second = first + 1; second < Ways; second++) begin
          assert (!(row[first][EntryW-1] && row[second][EntryW-1]
                    && row[first][EntryW-2-:WordW] == row[second][EntryW-2-:WordW]));
        end
      end

      // a REL never grants and never forwards
      assert (!(u_home.s2_valid_q && 3'(u_home.s2_q.op) == OpRelCode
                && (u_home.fwd_push || (u_home.rsp_push && u_home.rsp_type == MsgGrant))));

      // a FWD names the ACQ taken before it for that lock
      if (decide_acq && u_home.fwd_push) begin
        assert (expect_valid);
        assert (u_home.fwd_flit.hdr.dst == cmg_tile_node(Cfg, expect_tile));
        assert (u_home.fwd_flit.hdr.tag == TagW'(expect_next));
      end

      // supporting invariants for the induction step: the decide stage sees the
      // table as the operations ahead left it, and the table's words lie in set 0
      assert (tail_ok);
      assert (!decide_table || u_home.current == row);
      for (int way = 0; way < Ways; way++) begin
        assert (!row[way][EntryW-1] || row[way][EntryW-2-:WordW-3] == '0);
      end
      assert (!u_home.sweep_active_q);
    end
  end

endmodule
