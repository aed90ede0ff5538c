module waiter_formal
  import cmg_pkg::*;
#(
    localparam cmg_cfg_t Cfg = CmgCfgReduced
) (
    input logic       clk_i,
    input logic       op_valid_i,
    input logic [1:0] op_kind_i,
    input logic       op_returned_i,
    input logic       op_wake_all_i,
    input logic       op_word_i,
    input logic       op_half_i,
    input logic       op_size64_i,
    input logic [1:0] op_tile_i,
    input logic [1:0] op_tag_i,
    input logic       rsp_ready_i,
    input logic [1:0] chosen_tile_i,
    input logic [1:0] chosen_tag_i
);

  localparam cmg_node_t Node = '{x: 3'd1, y: 3'd1};

  cmg_wait_op_t     op;
  logic             wait_room;
  logic             rsp_valid;
  cmg_rsp_flit_t    rsp;
  logic             purge_done;
  cmg_slice_event_t slice_event;
  logic             err_valid;
  cmg_err_rec_t     err;

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // sync words 0 and 1 of slice 0, either half or both, from tiles 0 to 3
  // with tags 0 to 3
  always_comb begin
    op           = '0;
    op.kind      = cmg_wait_kind_e'(op_kind_i);
    op.returned  = op_returned_i;
    op.wake      = op_wake_all_i ? WakeAll : WakeOne;
    op.sync_addr = SyncAddrW'({op_word_i, op_half_i, 2'b00});
    op.size64    = op_size64_i;
    op.tile      = TileIdW'(op_tile_i);
    op.tag       = TagW'(op_tag_i);
  end

  cmg_waiter #(
      .Cfg(Cfg)
  ) u_waiter (
      .clk_i          (clk_i),
      .rst_ni         (!first_q),
      .slice_id_i     ('0),
      .node_i         (Node),
      .wait_op_valid_i(op_valid_i),
      .wait_op_i      (op),
      .wait_room_o    (wait_room),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_o          (rsp),
      .purge_done_o   (purge_done),
      .event_o        (slice_event),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  // one chosen tile and tag, fixed for the whole trace
  logic [1:0] chosen_tile_q;
  logic [1:0] chosen_tag_q;

  always_ff @(posedge clk_i) begin
    chosen_tile_q <= chosen_tile_i;
    chosen_tag_q  <= chosen_tag_i;
  end

  // WAITs of the chosen window, answered, withdrawn by PURGE and recorded
  logic       issued;
  logic       answered;
  logic       withdrawn;
  logic       recorded;
  logic [1:0] owed_q;
  logic       recorded_q;

  assign issued = op_valid_i && op_kind_i == 2'(WaitOpRecord) && op_tile_i == chosen_tile_i
                  && op_tag_i == chosen_tag_i;
  assign answered = rsp_valid && rsp_ready_i
                    && rsp.hdr.dst == cmg_tile_node(Cfg, TileIdW'(chosen_tile_i))
                    && rsp.hdr.tag == TagW'(chosen_tag_i);
  assign withdrawn = u_waiter.unlink_go
                     && u_waiter.tile_q[u_waiter.unlink_index] == TileIdW'(chosen_tile_i)
                     && u_waiter.tag_q[u_waiter.unlink_index] == TagW'(chosen_tag_i);
  assign recorded = u_waiter.record_go && u_waiter.m_op_q.tile == TileIdW'(chosen_tile_i)
                    && u_waiter.m_op_q.tag == TagW'(chosen_tag_i);

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      owed_q     <= '0;
      recorded_q <= 1'b0;
    end else begin
      owed_q <= owed_q + 2'(issued) - 2'(answered) - 2'(withdrawn);
      if (issued) begin
        recorded_q <= 1'b0;
      end else if (recorded) begin
        recorded_q <= 1'b1;
      end
    end
  end

  // a window has one operation at a time, and the sender keeps to the room
  // the waiter shows, without using its slack
  always_comb begin
    if (!first_q) begin
      assume (chosen_tile_i == chosen_tile_q);
      assume (chosen_tag_i == chosen_tag_q);
      assume (!issued || owed_q == '0);
      assume (!op_valid_i || wait_room);
      assume (op_kind_i != 2'd3);
    end
  end

`ifdef WAKE_ORDER
  // record order of the entries, and any listed entry older than the one a
  // wake-one takes that also overlaps the bytes written
  localparam int unsigned Entries = Cfg.waiter_entries;
  localparam int unsigned WordW = $clog2(Cfg.sync_words);

  logic [4:0] now_q;
  logic [4:0] age_q  [Entries];
  logic [1:0] wake_lanes;
  logic       older_skipped;
  logic       woken_overlaps;

  always_ff @(posedge clk_i) begin
    now_q <= first_q ? '0 : now_q + 5'd1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (u_waiter.alloc_vec[entry]) begin
        age_q[entry] <= now_q;
      end
    end
  end

  always_comb begin
    wake_lanes = u_waiter.s_op_q.size64 ? 2'b11 : u_waiter.s_op_q.sync_addr[2] ? 2'b10 : 2'b01;
    older_skipped = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (u_waiter.listed_q[entry]
          && u_waiter.word_q[entry] == u_waiter.s_op_q.sync_addr[3+:WordW]
          && (u_waiter.lanes_q[entry] & wake_lanes) != '0
          && age_q[entry] < age_q[u_waiter.wake_index]) begin
        older_skipped = 1'b1;
      end
    end
    woken_overlaps = u_waiter.listed_q[u_waiter.wake_index]
        && u_waiter.word_q[u_waiter.wake_index] == u_waiter.s_op_q.sync_addr[3+:WordW]
        && (u_waiter.lanes_q[u_waiter.wake_index] & wake_lanes) != '0;
  end

  // a wake-one takes the oldest overlapping waiter
  always_comb begin
    if (!first_q) begin
      assert (!u_waiter.wake_go || woken_overlaps);
      assert (!u_waiter.wake_go || !older_skipped);
    end
  end
`endif

  // an answer or a withdrawal only while the WAIT is owed, a withdrawal only
  // of a recorded WAIT, and one record per WAIT
  always_comb begin
    if (!first_q) begin
      assert (owed_q <= 2'd1);
      assert (!answered || owed_q == 2'd1);
      assert (!withdrawn || (owed_q == 2'd1 && recorded_q));
      assert (!(answered && withdrawn));
      assert (!recorded || (owed_q == 2'd1 && !recorded_q));
    end
  end

endmodule
