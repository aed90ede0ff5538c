module waiter_formal
  import cmg_pkg::*;
#(
    parameter int unsigned TableEntries = 4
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

  // the reduced preset with a smaller waiter table
  function automatic cmg_cfg_t harness_cfg();
    cmg_cfg_t cfg;
    cfg = CmgCfgReduced;
    cfg.waiter_entries = TableEntries;
    return cfg;
  endfunction

  localparam cmg_cfg_t Cfg = harness_cfg();
  localparam int unsigned IndexW = $clog2(TableEntries);
  localparam int unsigned WordW = $clog2(Cfg.sync_words);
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
  logic             first_q = 1'b1;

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
  assign answered = rsp_valid && rsp_ready_i && rsp.hdr.dst == cmg_tile_node(
      Cfg, TileIdW'(chosen_tile_i)
  ) && rsp.hdr.tag == TagW'(chosen_tag_i);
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
  // record order: older_q[a][b] is set when entry a was recorded before b
  logic [TableEntries-1:0] older_q[TableEntries];

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < TableEntries; entry++) begin
      if (first_q) begin
        older_q[entry] <= '0;
      end else if (u_waiter.alloc_vec[entry]) begin
        older_q[entry] <= '0;
      end else if (u_waiter.alloc_vec != '0) begin
        older_q[entry] <= older_q[entry] | u_waiter.alloc_vec;
      end
    end
  end

  function automatic logic [1:0] fence_lanes(logic [1:0] own, int unsigned slot);
    if (own == 2'b11) begin
      return slot == 1 ? 2'b10 : 2'b01;
    end
    return slot == 1 ? 2'b11 : ~own;
  endfunction

  // For every listed entry and list of its word: the youngest older entry
  // of that list, which a valid fence must point at.
  logic [TableEntries-1:0] same_list    [TableEntries];
  logic [TableEntries-1:0] fence_older  [TableEntries] [2];
  logic [TableEntries-1:0] fence_nearest[TableEntries] [2];
  logic                    order_broken;

  always_comb begin
    order_broken = 1'b0;
    for (int unsigned entry = 0; entry < TableEntries; entry++) begin
      for (int unsigned other = 0; other < TableEntries; other++) begin
        same_list[entry][other] = u_waiter.listed_q[other]
            && u_waiter.word_q[other] == u_waiter.word_q[entry]
            && u_waiter.lanes_q[other] == u_waiter.lanes_q[entry];
        for (int unsigned slot = 0; slot < 2; slot++) begin
          fence_older[entry][slot][other] = u_waiter.listed_q[other]
              && u_waiter.word_q[other] == u_waiter.word_q[entry]
              && u_waiter.lanes_q[other] == fence_lanes(u_waiter.lanes_q[entry], slot) &&
              older_q[other][entry];
        end
      end
    end
    for (int unsigned entry = 0; entry < TableEntries; entry++) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        for (int unsigned other = 0; other < TableEntries; other++) begin
          fence_nearest[entry][slot][other] = fence_older[entry][slot][other]
              && (fence_older[entry][slot] & older_q[other]) == '0;
        end
      end
    end
    for (int unsigned first = 0; first < TableEntries; first++) begin
      if (u_waiter.listed_q[first]) begin
        if (older_q[first][first]) begin
          order_broken = 1'b1;
        end
        for (int unsigned second = 0; second < TableEntries; second++) begin
          if (u_waiter.listed_q[second] && second != first) begin
            if (older_q[first][second] == older_q[second][first]) begin
              order_broken = 1'b1;
            end
            for (int unsigned third = 0; third < TableEntries; third++) begin
              if (u_waiter.listed_q[third] && older_q[first][second] && older_q[second][third]
                  && !older_q[first][third]) begin
                order_broken = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // any listed entry older than the one a wake-one takes that also overlaps
  // the bytes written
  logic [1:0] wake_lanes;
  logic       older_skipped;
  logic       woken_overlaps;

  always_comb begin
    wake_lanes = u_waiter.s_op_q.size64 ? 2'b11 : u_waiter.s_op_q.sync_addr[2] ? 2'b10 : 2'b01;
    older_skipped = 1'b0;
    for (int unsigned entry = 0; entry < TableEntries; entry++) begin
      if (u_waiter.listed_q[entry]
          && u_waiter.word_q[entry] == u_waiter.s_op_q.sync_addr[3+:WordW]
          && (u_waiter.lanes_q[entry] & wake_lanes) != '0
          && older_q[entry][u_waiter.wake_index]) begin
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

  // Induction invariants. The WAIT owed to the chosen window sits in exactly
  // one place: the input queue, the match stage, a listed or pending entry,
  // the FULL queue, the answer register or the output queue.
  localparam int unsigned InDepth = 16;
  localparam int unsigned FullDepth = 16;
  localparam int unsigned OutDepth = 4;

  localparam int unsigned Places = InDepth + FullDepth + OutDepth + TableEntries + 3;

  cmg_node_t                    chosen_node;
  logic      [     InDepth-1:0] in_owed;
  logic      [   FullDepth-1:0] full_owed;
  logic      [    OutDepth-1:0] out_owed;
  logic      [TableEntries-1:0] table_owed;
  logic                         match_owed;
  logic                         pick_owed;
  logic      [      Places-1:0] owed_places;
  logic                         recorded_owed;
  logic                         unrecorded_owed;
  logic      [             5:0] full_backlog;

  assign chosen_node = cmg_tile_node(Cfg, TileIdW'(chosen_tile_q));

  always_comb begin
    for (int unsigned slot = 0; slot < InDepth; slot++) begin
      in_owed[slot] = 4'(slot - u_waiter.u_in_queue.read_ptr_q) < u_waiter.u_in_queue.count_q
          && u_waiter.u_in_queue.slot_q[slot].kind == WaitOpRecord
          && u_waiter.u_in_queue.slot_q[slot].tile == TileIdW'(chosen_tile_q)
          && u_waiter.u_in_queue.slot_q[slot].tag == TagW'(chosen_tag_q);
    end
    for (int unsigned slot = 0; slot < FullDepth; slot++) begin
      full_owed[slot] = 4'(slot - u_waiter.u_answer.u_full_queue.read_ptr_q)
          < u_waiter.u_answer.u_full_queue.count_q
          && u_waiter.u_answer.u_full_queue.slot_q[slot].tile == TileIdW'(chosen_tile_q)
          && u_waiter.u_answer.u_full_queue.slot_q[slot].tag == TagW'(chosen_tag_q);
    end
    for (int unsigned slot = 0; slot < OutDepth; slot++) begin
      out_owed[slot] = 2'(slot - u_waiter.u_answer.u_out_queue.read_ptr_q)
          < u_waiter.u_answer.u_out_queue.count_q
          && !u_waiter.u_answer.u_out_queue.slot_q[slot].marker
          && u_waiter.u_answer.u_out_queue.slot_q[slot].flit.hdr.dst == chosen_node
          && u_waiter.u_answer.u_out_queue.slot_q[slot].flit.hdr.tag == TagW'(chosen_tag_q);
    end
    for (int unsigned entry = 0; entry < TableEntries; entry++) begin
      table_owed[entry] = (u_waiter.listed_q[entry] || u_waiter.pending_q[entry])
          && u_waiter.tile_q[entry] == TileIdW'(chosen_tile_q)
          && u_waiter.tag_q[entry] == TagW'(chosen_tag_q);
    end
    match_owed = u_waiter.m_valid_q && u_waiter.m_op_q.kind == WaitOpRecord
        && u_waiter.m_op_q.tile == TileIdW'(chosen_tile_q)
        && u_waiter.m_op_q.tag == TagW'(chosen_tag_q);
    pick_owed = u_waiter.u_answer.o1_valid_q && !u_waiter.u_answer.o1_marker_q
        && u_waiter.u_answer.o1_tile == TileIdW'(chosen_tile_q)
        && u_waiter.u_answer.o1_tag == TagW'(chosen_tag_q);
    recorded_owed = table_owed != '0 || (pick_owed && !u_waiter.u_answer.o1_full_q);
    unrecorded_owed = in_owed != '0 || match_owed || full_owed != '0
        || (pick_owed && u_waiter.u_answer.o1_full_q);
    owed_places = {
      in_owed,
      full_owed,
      out_owed,
      table_owed,
      match_owed,
      pick_owed && u_waiter.u_answer.o1_full_q,
      pick_owed && !u_waiter.u_answer.o1_full_q
    };
    full_backlog = 6'(u_waiter.u_answer.u_full_queue.count_q) + 6'(u_waiter.u_in_queue.count_q)
        + 6'(u_waiter.m_valid_q);
  end

  logic [TableEntries-1:0] has_pred;
  logic [TableEntries-1:0] has_head;
  logic [TableEntries-1:0] has_tail;
  logic                    list_clash;

  always_comb begin
    has_pred   = '0;
    has_head   = '0;
    has_tail   = '0;
    list_clash = 1'b0;
    for (int unsigned entry = 0; entry < TableEntries; entry++) begin
      for (int unsigned other = 0; other < TableEntries; other++) begin
        if (u_waiter.listed_q[other] && !u_waiter.tail_q[other]
            && u_waiter.next_q[other] == IndexW'(entry)) begin
          has_pred[entry] = 1'b1;
        end
        if (u_waiter.listed_q[other] && u_waiter.word_q[other] == u_waiter.word_q[entry]
            && u_waiter.lanes_q[other] == u_waiter.lanes_q[entry]) begin
          if (u_waiter.head_q[other]) begin
            has_head[entry] = 1'b1;
          end
          if (u_waiter.tail_q[other]) begin
            has_tail[entry] = 1'b1;
          end
        end
        if (other > entry && u_waiter.listed_q[entry] && u_waiter.listed_q[other]) begin
          if (!u_waiter.tail_q[entry] && !u_waiter.tail_q[other]
              && u_waiter.next_q[entry] == u_waiter.next_q[other]) begin
            list_clash = 1'b1;
          end
          if (u_waiter.word_q[other] == u_waiter.word_q[entry]
              && u_waiter.lanes_q[other] == u_waiter.lanes_q[entry]
              && ((u_waiter.head_q[entry] && u_waiter.head_q[other])
                  || (u_waiter.tail_q[entry] && u_waiter.tail_q[other]))) begin
            list_clash = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      if (owed_q == '0) begin
        assert (owed_places == '0);
      end else begin
        assert (owed_places != '0 && (owed_places & (owed_places - 1'b1)) == '0);
      end
      assert (!recorded_owed || recorded_q);
      assert (!unrecorded_owed || !recorded_q);

      // queue fill levels and room
      assert (u_waiter.u_in_queue.count_q <= 5'(InDepth));
      assert (4'(u_waiter.u_in_queue.write_ptr_q - u_waiter.u_in_queue.read_ptr_q)
              == 4'(u_waiter.u_in_queue.count_q));
      assert (u_waiter.u_answer.u_full_queue.count_q <= 5'(FullDepth));
      assert (4'(u_waiter.u_answer.u_full_queue.write_ptr_q
                 - u_waiter.u_answer.u_full_queue.read_ptr_q)
              == 4'(u_waiter.u_answer.u_full_queue.count_q));
      assert (u_waiter.u_answer.u_out_queue.count_q <= 3'(OutDepth));
      assert (2'(u_waiter.u_answer.u_out_queue.write_ptr_q
                 - u_waiter.u_answer.u_out_queue.read_ptr_q)
              == 2'(u_waiter.u_answer.u_out_queue.count_q));
      assert (!u_waiter.u_answer.o1_valid_q || u_waiter.u_answer.u_out_queue.count_q < 3'(OutDepth));
      assert (full_backlog <= 6'd9);
      assert (!wait_room || full_backlog <= 6'd8);

      // only tiles 0 to 3 anywhere, so that a tile's node names it alone
      for (int unsigned entry = 0; entry < TableEntries; entry++) begin
        if (u_waiter.listed_q[entry] || u_waiter.pending_q[entry]) begin
          assert (u_waiter.tile_q[entry] < TileIdW'(4));
        end
      end
      if (u_waiter.u_answer.o1_valid_q && !u_waiter.u_answer.o1_marker_q) begin
        assert (u_waiter.u_answer.o1_tile < TileIdW'(4));
      end
      if (u_waiter.m_valid_q) begin
        assert (u_waiter.m_op_q.tile < TileIdW'(4));
      end
      for (int unsigned slot = 0; slot < InDepth; slot++) begin
        if (4'(slot - u_waiter.u_in_queue.read_ptr_q) < u_waiter.u_in_queue.count_q) begin
          assert (u_waiter.u_in_queue.slot_q[slot].tile < TileIdW'(4));
        end
      end
      for (int unsigned slot = 0; slot < FullDepth; slot++) begin
        if (4'(slot - u_waiter.u_answer.u_full_queue.read_ptr_q)
            < u_waiter.u_answer.u_full_queue.count_q) begin
          assert (u_waiter.u_answer.u_full_queue.slot_q[slot].tile < TileIdW'(4));
        end
      end

      // entry flags, the free candidate and the entry being answered
      assert ((u_waiter.listed_q & u_waiter.pending_q) == '0);
      assert (!u_waiter.cand_valid_q
              || !(u_waiter.listed_q[u_waiter.cand_q] || u_waiter.pending_q[u_waiter.cand_q]));
      if (u_waiter.u_answer.o1_valid_q && !u_waiter.u_answer.o1_full_q
          && !u_waiter.u_answer.o1_marker_q) begin
        assert (!u_waiter.listed_q[u_waiter.u_answer.o1_index_q]);
        assert (!u_waiter.pending_q[u_waiter.u_answer.o1_index_q]);
        assert (!u_waiter.cand_valid_q || u_waiter.cand_q != u_waiter.u_answer.o1_index_q);
      end

      // the select stage holds the current heads of its own word, apart
      // from the match stage's word and from a purge
      assert (u_waiter.s_valid_q || u_waiter.s_head_valid_q == '0);
      assert (!u_waiter.s_valid_q || !u_waiter.purge_active_q);
      assert (!(u_waiter.m_valid_q && u_waiter.s_valid_q) || u_waiter.m_purge
              || u_waiter.m_word != u_waiter.s_op_q.sync_addr[3+:WordW]);
      for (int unsigned key = 0; key < 3; key++) begin
        if (u_waiter.s_head_valid_q[key]) begin
          assert (u_waiter.listed_q[u_waiter.s_head_index_q[key]]);
          assert (u_waiter.head_q[u_waiter.s_head_index_q[key]]);
          assert (u_waiter.word_q[u_waiter.s_head_index_q[key]]
                  == u_waiter.s_op_q.sync_addr[3+:WordW]);
          assert (u_waiter.lanes_q[u_waiter.s_head_index_q[key]] == 2'(key + 1));
          assert (u_waiter.s_head_next_q[key] == u_waiter.next_q[u_waiter.s_head_index_q[key]]);
          assert (u_waiter.s_head_tail_q[key] == u_waiter.tail_q[u_waiter.s_head_index_q[key]]);
`ifdef WAKE_ORDER
          for (int unsigned slot = 0; slot < 2; slot++) begin
            assert (u_waiter.s_head_fence_q[key][slot]
                    == u_waiter.fence_valid_q[slot][u_waiter.s_head_index_q[key]]);
          end
`endif
        end
      end

      // lists: a head and a tail only on listed entries, a successor in the
      // same list and never a head, one predecessor for every other entry,
      // and one head and one tail per list
      for (int unsigned entry = 0; entry < TableEntries; entry++) begin
        if (u_waiter.head_q[entry] || u_waiter.tail_q[entry]) begin
          assert (u_waiter.listed_q[entry]);
        end
        if (u_waiter.listed_q[entry]) begin
          assert (u_waiter.lanes_q[entry] != 2'b00);
          assert (u_waiter.head_q[entry] != has_pred[entry]);
          assert (has_head[entry] == has_tail[entry]);
        end
`ifdef WAKE_ORDER
        if (u_waiter.listed_q[entry]) begin
          // heads oldest, tails youngest, successors next in age, and
          // fences at the youngest older entry of the other list
          if (u_waiter.head_q[entry]) begin
            assert ((same_list[entry] & older_q[entry]) == (same_list[entry] & ~(TableEntries'(1) << entry)));
          end
          if (u_waiter.tail_q[entry]) begin
            assert ((same_list[entry] & older_q[entry]) == '0);
          end else begin
            assert (older_q[entry][u_waiter.next_q[entry]]);
            assert ((same_list[entry] & older_q[entry] & ~older_q[u_waiter.next_q[entry]]
                     & ~(TableEntries'(1) << u_waiter.next_q[entry])) == '0);
          end
          for (int unsigned slot = 0; slot < 2; slot++) begin
            assert (u_waiter.fence_valid_q[slot][entry] == (fence_older[entry][slot] != '0));
            if (u_waiter.fence_valid_q[slot][entry]) begin
              assert (fence_nearest[entry][slot][u_waiter.fence_ptr_q[entry][slot]]);
            end
          end
          assert (has_head[entry] && has_tail[entry]);
        end
`endif
        if (u_waiter.listed_q[entry] && !u_waiter.tail_q[entry]) begin
          assert (u_waiter.listed_q[u_waiter.next_q[entry]]);
          assert (u_waiter.word_q[u_waiter.next_q[entry]] == u_waiter.word_q[entry]);
          assert (u_waiter.lanes_q[u_waiter.next_q[entry]] == u_waiter.lanes_q[entry]);
        end
      end
      assert (!list_clash);
`ifdef WAKE_ORDER
      assert (!order_broken);
`endif

      // a purge unlinks only listed entries, and nothing else changes the
      // table while it runs
      assert (!u_waiter.purge_active_q || u_waiter.m_purge);
      assert (!u_waiter.purge_active_q || (u_waiter.unlink_mask_q & ~u_waiter.listed_q) == '0);
    end
  end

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

  // reach: each way a WAIT of the chosen window ends, and a wake-one that
  // leaves another overlapping waiter of its word listed
  cmg_rsp_t       answer_payload;
  logic     [1:0] select_lanes;
  logic           other_overlap;

  assign answer_payload = cmg_rsp_t'(rsp.payload);
  assign select_lanes = u_waiter.s_op_q.size64 ? 2'b11 : u_waiter.s_op_q.sync_addr[2] ? 2'b10 : 2'b01;

  always_comb begin
    other_overlap = 1'b0;
    for (int unsigned entry = 0; entry < TableEntries; entry++) begin
      if (u_waiter.listed_q[entry] && IndexW'(entry) != u_waiter.wake_index
          && u_waiter.word_q[entry] == u_waiter.s_op_q.sync_addr[3+:WordW]
          && (u_waiter.lanes_q[entry] & select_lanes) != '0) begin
        other_overlap = 1'b1;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      cover (answered && answer_payload.status == StOk && recorded_q);
      cover (answered && answer_payload.status == StFull);
      cover (withdrawn);
      cover (u_waiter.wake_go && other_overlap);
    end
  end

endmodule
