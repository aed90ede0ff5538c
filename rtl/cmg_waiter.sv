module cmg_waiter #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                      [cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                node_i,
    input  logic                                              wait_op_valid_i,
    input  cmg_pkg::cmg_wait_op_t                             wait_op_i,
    output logic                                              wait_room_o,
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output rsp_flit_t                                         rsp_o,
    output logic                                              purge_done_o,
    output cmg_pkg::cmg_slice_event_t                         event_o,
    output logic                                              err_valid_o,
    output cmg_pkg::cmg_err_rec_t                             err_o
);

  import cmg_pkg::*;

  localparam int unsigned Entries = Cfg.waiter_entries;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned WordW = $clog2(Cfg.sync_words);
  localparam int unsigned NumKeys = 3;
  localparam int unsigned NumFences = 2;
  localparam int unsigned InDepth = 16;
  localparam int unsigned InCountW = $clog2(InDepth + 1);
  localparam int unsigned FullDepth = 16;
  localparam int unsigned FullCountW = $clog2(FullDepth + 1);
  localparam int unsigned KeyW = $clog2(NumKeys);

  // room sum at its largest, with an arrival and an operation in the match stage
  localparam int unsigned RoomMax = FullDepth + InDepth + 2 + WaiterSlack;
  localparam int unsigned RoomW = $clog2(RoomMax + 1);

  typedef struct packed {
    logic [SyncAddrW-1:0] sync_addr;
    logic                 size64;
    logic                 returned;
    logic [TileIdW-1:0]   tile;
  } sel_op_t;

  // lane bit 0 covers bytes 3:0 of the word, bit 1 bytes 7:4
  typedef logic [1:0] lanes_t;

  function automatic lanes_t op_lanes(logic size64, logic high);
    if (size64) begin
      return 2'b11;
    end
    return high ? 2'b10 : 2'b01;
  endfunction

  // list key k of a word holds the waiters with lanes k + 1
  function automatic lanes_t key_lanes(int unsigned key);
    return lanes_t'(key + 1);
  endfunction

  // the two other lists of the word, one per fence slot
  function automatic lanes_t fence_lanes(lanes_t own, int unsigned slot);
    if (own == 2'b11) begin
      return slot == 1 ? 2'b10 : 2'b01;
    end
    return slot == 1 ? 2'b11 : ~own;
  endfunction

  function automatic int unsigned fence_slot(lanes_t own, lanes_t other);
    if (own == 2'b11) begin
      return other == 2'b10 ? 1 : 0;
    end
    return other == 2'b11 ? 1 : 0;
  endfunction

  // entries whose index has a given bit set, for one-hot to index encoding
  logic [IndexW-1:0][Entries-1:0] index_members;

  for (genvar position = 0; position < IndexW; position++) begin : gen_members
    for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
      assign index_members[position][entry] = 1'((entry >> position) & 1);
    end
  end

  function automatic logic [IndexW-1:0] onehot_index(logic [Entries-1:0] onehot);
    logic [IndexW-1:0] index;
    for (int unsigned position = 0; position < IndexW; position++) begin
      index[position] = |(onehot & index_members[position]);
    end
    return index;
  endfunction

  function automatic logic [Entries-1:0] index_onehot(logic [IndexW-1:0] index);
    return Entries'(1) << index;
  endfunction

  // entry table
  logic         [ Entries-1:0] listed_q;
  logic         [ Entries-1:0] pending_q;
  logic         [ Entries-1:0] head_q;
  logic         [ Entries-1:0] tail_q;
  logic         [ Entries-1:0] wake_one_q;
  logic         [ Entries-1:0] wake_half_q;
  logic         [ Entries-1:0] wake_size64_q;
  logic         [ Entries-1:0] fence_valid_q [NumFences];
  logic         [  IndexW-1:0] fence_ptr_q   [  Entries] [NumFences];
  logic         [   WordW-1:0] word_q        [  Entries];
  lanes_t                      lanes_q       [  Entries];
  logic         [ TileIdW-1:0] tile_q        [  Entries];
  logic         [    TagW-1:0] tag_q         [  Entries];
  logic         [  IndexW-1:0] next_q        [  Entries];

  // input queue, drained into the match stage
  logic                        in_valid;
  logic                        in_ready;
  logic                        in_pop;
  cmg_wait_op_t                in_op;
  logic         [InCountW-1:0] in_count;

  cmg_fifo #(
      .Depth (InDepth),
      .data_t(cmg_wait_op_t)
  ) u_in_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wait_op_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (wait_op_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_pop),
      .out_data_o (in_op),
      .count_o    (in_count)
  );

  // match stage
  logic                     m_valid_q;
  cmg_wait_op_t             m_op_q;
  logic                     m_record;
  logic                     m_wake_one;
  logic                     m_wake_all;
  logic                     m_purge;
  logic                     m_done;
  logic         [WordW-1:0] m_word;
  lanes_t                   m_lanes;
  logic                     purge_finish;

  assign m_record = m_valid_q && m_op_q.kind == WaitOpRecord;
  assign m_wake_one = m_valid_q && m_op_q.kind == WaitOpWake && m_op_q.wake == WakeOne;
  assign m_wake_all = m_valid_q && m_op_q.kind == WaitOpWake && m_op_q.wake == WakeAll;
  assign m_purge = m_valid_q && m_op_q.kind == WaitOpPurge;
  assign m_word = m_op_q.sync_addr[3+:WordW];
  assign m_lanes = op_lanes(m_op_q.size64, m_op_q.sync_addr[2]);
  assign m_done = !m_purge || purge_finish;

  // A wake-one changes its word's lists one cycle late, in the select stage,
  // so the next operation on that word is held back one cycle.
  assign in_pop = in_valid && (!m_valid_q || m_done) &&
      !(m_wake_one && in_op.sync_addr[3+:WordW] == m_word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else if (!m_valid_q || m_done) begin
      m_valid_q <= in_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_pop) begin
      m_op_q <= in_op;
    end
  end

  // one-hot match of the word and of its three lists
  logic [  Entries-1:0] word_eq;
  logic [  Entries-1:0] overlap;
  logic [  Entries-1:0] key_head     [NumKeys];
  logic [  Entries-1:0] key_tail     [NumKeys];
  logic [  NumKeys-1:0] head_any;
  logic [  NumKeys-1:0] tail_any;
  logic [   IndexW-1:0] head_index   [NumKeys];
  logic [   IndexW-1:0] tail_index   [NumKeys];
  logic [   IndexW-1:0] head_next    [NumKeys];
  logic [  NumKeys-1:0] head_is_tail;
  logic [NumFences-1:0] head_fence   [NumKeys];
  logic [  Entries-1:0] next_column  [ IndexW];

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_match
    assign word_eq[entry] = listed_q[entry] && word_q[entry] == m_word;
    assign overlap[entry] = word_eq[entry] && (lanes_q[entry] & m_lanes) != '0;
    for (genvar position = 0; position < IndexW; position++) begin : gen_next
      assign next_column[position][entry] = next_q[entry][position];
    end
    for (genvar key = 0; key < NumKeys; key++) begin : gen_key
      assign key_head[key][entry] = word_eq[entry] && lanes_q[entry] == key_lanes(
          key
      ) && head_q[entry];
      assign key_tail[key][entry] = word_eq[entry] && lanes_q[entry] == key_lanes(
          key
      ) && tail_q[entry];
    end
  end

  always_comb begin
    for (int unsigned key = 0; key < NumKeys; key++) begin
      head_any[key]   = |key_head[key];
      tail_any[key]   = |key_tail[key];
      head_index[key] = onehot_index(key_head[key]);
      tail_index[key] = onehot_index(key_tail[key]);
      for (int unsigned position = 0; position < IndexW; position++) begin
        head_next[key][position] = |(key_head[key] & next_column[position]);
      end
      head_is_tail[key] = |(key_head[key] & tail_q);
      for (int unsigned slot = 0; slot < NumFences; slot++) begin
        head_fence[key][slot] = |(key_head[key] & fence_valid_q[slot]);
      end
    end
  end

  // free entry for the next record, taken from the previous cycle's table
  logic               cand_valid_q;
  logic [ IndexW-1:0] cand_q;
  logic               record_go;
  logic               full_push;
  logic [Entries-1:0] alloc_vec;
  logic [Entries-1:0] free_vec;
  logic               cand_found;
  logic [ IndexW-1:0] cand_index;
  logic [   KeyW-1:0] own_key;
  logic               own_has_tail;

  assign record_go = m_record && cand_valid_q;
  assign full_push = m_record && !cand_valid_q;
  assign alloc_vec = record_go ? index_onehot(cand_q) : '0;
  assign free_vec = ~(listed_q | pending_q | alloc_vec);
  assign own_key = m_lanes - 2'd1;
  assign own_has_tail = tail_any[own_key];

  cmg_waiter_first #(
      .Width(Entries)
  ) u_first_free (
      .req_i  (free_vec),
      .found_o(cand_found),
      .index_o(cand_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_q <= '0;
    end else begin
      cand_valid_q <= cand_found;
      cand_q <= cand_index;
    end
  end

  // select stage for wake-one
  logic                    s_valid_q;
  sel_op_t                 s_op_q;
  logic    [  NumKeys-1:0] s_head_valid_q;
  logic    [   IndexW-1:0] s_head_index_q [NumKeys];
  logic    [   IndexW-1:0] s_head_next_q  [NumKeys];
  logic    [  NumKeys-1:0] s_head_tail_q;
  logic    [NumFences-1:0] s_head_fence_q [NumKeys];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_head_valid_q <= '0;
    end else begin
      s_valid_q <= m_wake_one;
      for (int unsigned key = 0; key < NumKeys; key++) begin
        s_head_valid_q[key] <= m_wake_one && head_any[key] && (key_lanes(key) & m_lanes) != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_wake_one) begin
      s_op_q.sync_addr <= m_op_q.sync_addr;
      s_op_q.size64 <= m_op_q.size64;
      s_op_q.returned <= m_op_q.returned;
      s_op_q.tile <= m_op_q.tile;
      s_head_tail_q <= head_is_tail;
      for (int unsigned key = 0; key < NumKeys; key++) begin
        s_head_index_q[key] <= head_index[key];
        s_head_next_q[key]  <= head_next[key];
        s_head_fence_q[key] <= head_fence[key];
      end
    end
  end

  // A head with no valid fence toward another candidate list is older than
  // that list's head, so exactly one candidate survives.
  logic [NumKeys-1:0] oldest;
  logic               wake_found;
  logic               wake_go;
  logic               wake_dropped;
  logic [ IndexW-1:0] wake_index;
  logic [ IndexW-1:0] wake_next;
  logic               wake_is_tail;

  always_comb begin
    for (int unsigned key = 0; key < NumKeys; key++) begin
      oldest[key] = s_head_valid_q[key];
      for (int unsigned other = 0; other < NumKeys; other++) begin
        if (other != key && s_head_valid_q[other] && s_head_fence_q[key][fence_slot(
                key_lanes(key), key_lanes(other)
            )]) begin
          oldest[key] = 1'b0;
        end
      end
    end
    wake_index = s_head_index_q[0];
    wake_next = s_head_next_q[0];
    wake_is_tail = s_head_tail_q[0];
    if (!oldest[0] && oldest[1]) begin
      wake_index = s_head_index_q[1];
      wake_next = s_head_next_q[1];
      wake_is_tail = s_head_tail_q[1];
    end else if (!oldest[0] && !oldest[1]) begin
      wake_index = s_head_index_q[2];
      wake_next = s_head_next_q[2];
      wake_is_tail = s_head_tail_q[2];
    end
  end

  assign wake_found = |oldest;
  assign wake_go = s_valid_q && wake_found;
  assign wake_dropped = s_valid_q && !wake_found && s_op_q.returned;

  // A purge unlinks the tile's entries one per cycle. Its answers already
  // woken are still sent, because the tile returns a wake-one that finds its
  // window gone and the next waiter must then be woken.
  logic               purge_active_q;
  logic [Entries-1:0] unlink_mask_q;
  logic               purge_start;
  logic [Entries-1:0] tile_eq;
  logic               unlink_found;
  logic               unlink_go;
  logic [ IndexW-1:0] unlink_index;
  logic [Entries-1:0] pred;
  logic               pred_found;
  logic [ IndexW-1:0] pred_index;
  logic               unlink_is_tail;
  logic [ IndexW-1:0] unlink_next;

  assign purge_start = m_purge && !purge_active_q && !s_valid_q;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_tile
    assign tile_eq[entry] = tile_q[entry] == m_op_q.tile;
  end

  cmg_waiter_first #(
      .Width(Entries)
  ) u_first_unlink (
      .req_i  (unlink_mask_q),
      .found_o(unlink_found),
      .index_o(unlink_index)
  );

  assign unlink_go = purge_active_q && unlink_found;
  assign purge_finish = purge_active_q && !unlink_found;
  assign unlink_is_tail = tail_q[unlink_index];
  assign unlink_next = next_q[unlink_index];

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_pred
    assign pred[entry] = listed_q[entry] && !tail_q[entry] && next_q[entry] == unlink_index;
  end

  assign pred_found = |pred;
  assign pred_index = onehot_index(pred);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_active_q <= 1'b0;
      unlink_mask_q  <= '0;
    end else if (purge_start) begin
      purge_active_q <= 1'b1;
      unlink_mask_q  <= listed_q & tile_eq;
    end else if (purge_active_q) begin
      if (unlink_found) begin
        unlink_mask_q <= unlink_mask_q & ~index_onehot(unlink_index);
      end else begin
        purge_active_q <= 1'b0;
      end
    end
  end

  // fences pointing at the entry that leaves its list
  logic [ IndexW-1:0] leave_index;
  logic [Entries-1:0] fence_hit   [NumFences];

  assign leave_index = purge_active_q ? unlink_index : wake_index;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_fence_hit
    for (genvar slot = 0; slot < NumFences; slot++) begin : gen_slot
      assign fence_hit[slot][entry] = fence_valid_q[slot][entry] &&
          fence_ptr_q[entry][slot] == leave_index;
    end
  end

  // answer path
  logic                  pick_valid;
  logic [    IndexW-1:0] pick_index;
  logic [FullCountW-1:0] full_count;

  // table updates
  logic [   Entries-1:0] wake_one_vec;
  logic [   Entries-1:0] wake_all_vec;
  logic [   Entries-1:0] unlink_vec;
  logic [   Entries-1:0] pending_clear;
  logic [   Entries-1:0] head_set;
  logic [   Entries-1:0] fence_clear   [NumFences];
  logic [   Entries-1:0] fence_move    [NumFences];
  logic                  succ_go;
  logic [    IndexW-1:0] succ_index;
  logic [   Entries-1:0] own_tail;

  assign wake_one_vec = wake_go ? index_onehot(wake_index) : '0;
  assign wake_all_vec = m_wake_all ? overlap : '0;
  assign unlink_vec = unlink_go ? index_onehot(unlink_index) : '0;
  assign pending_clear = pick_valid ? index_onehot(pick_index) : '0;
  assign own_tail = record_go ? key_tail[own_key] : '0;

  always_comb begin
    succ_go = 1'b0;
    succ_index = wake_next;
    if (wake_go && !wake_is_tail) begin
      succ_go = 1'b1;
    end
    if (unlink_go && !pred_found && !unlink_is_tail) begin
      succ_go = 1'b1;
      succ_index = unlink_next;
    end
  end

  assign head_set = succ_go ? index_onehot(succ_index) : '0;

  // A wake-all empties whole lists, so the fences of the word's other lists
  // that watch those lanes are cleared without a compare.
  logic [Entries-1:0] fence_empty[NumFences];

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_fence_empty
    for (genvar slot = 0; slot < NumFences; slot++) begin : gen_slot
      assign fence_empty[slot][entry] = m_wake_all && word_eq[entry] && !overlap[entry] &&
          (fence_lanes(
          lanes_q[entry], slot
      ) & m_lanes) != '0;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NumFences; slot++) begin
      fence_move[slot]  = '0;
      fence_clear[slot] = fence_empty[slot];
      if (wake_go || (unlink_go && !pred_found)) begin
        fence_clear[slot] = fence_clear[slot] | fence_hit[slot];
      end
      if (unlink_go && pred_found) begin
        fence_move[slot] = fence_hit[slot];
      end
    end
  end

  // control flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q  <= '0;
      pending_q <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      for (int unsigned slot = 0; slot < NumFences; slot++) begin
        fence_valid_q[slot] <= '0;
      end
    end else begin
      listed_q <= (listed_q | alloc_vec) & ~(wake_one_vec | wake_all_vec | unlink_vec);
      pending_q <= (pending_q | wake_one_vec | wake_all_vec) & ~pending_clear;
      head_q <= (head_q | head_set | (own_has_tail ? '0 : alloc_vec)) &
          ~(wake_one_vec | wake_all_vec | unlink_vec);
      tail_q <= (tail_q | alloc_vec) & ~(own_tail | wake_one_vec | wake_all_vec | unlink_vec);
      if (unlink_go && pred_found && unlink_is_tail) begin
        tail_q[pred_index] <= 1'b1;
      end
      for (int unsigned slot = 0; slot < NumFences; slot++) begin
        fence_valid_q[slot] <= fence_valid_q[slot] & ~fence_clear[slot];
        if (record_go) begin
          fence_valid_q[slot][cand_q] <= tail_any[fence_lanes(m_lanes, slot)-1];
        end
      end
    end
  end

  // entry data
  logic [IndexW-1:0] new_fence_ptr[NumFences];

  always_comb begin
    for (int unsigned slot = 0; slot < NumFences; slot++) begin
      new_fence_ptr[slot] = tail_index[fence_lanes(m_lanes, slot)-1];
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    always_ff @(posedge clk_i) begin
      if (alloc_vec[entry]) begin
        word_q[entry]  <= m_word;
        lanes_q[entry] <= m_lanes;
        tile_q[entry]  <= m_op_q.tile;
        tag_q[entry]   <= m_op_q.tag;
      end
      if (own_tail[entry]) begin
        next_q[entry] <= cand_q;
      end else if (unlink_go && pred[entry]) begin
        next_q[entry] <= unlink_next;
      end
      for (int unsigned slot = 0; slot < NumFences; slot++) begin
        if (alloc_vec[entry]) begin
          fence_ptr_q[entry][slot] <= new_fence_ptr[slot];
        end else if (fence_move[slot][entry]) begin
          fence_ptr_q[entry][slot] <= pred_index;
        end
      end
      if (wake_one_vec[entry]) begin
        wake_one_q[entry]    <= 1'b1;
        wake_half_q[entry]   <= s_op_q.sync_addr[2];
        wake_size64_q[entry] <= s_op_q.size64;
      end else if (wake_all_vec[entry]) begin
        wake_one_q[entry]    <= 1'b0;
        wake_half_q[entry]   <= m_op_q.sync_addr[2];
        wake_size64_q[entry] <= m_op_q.size64;
      end
    end
  end

  // Every queued operation and the one in the match stage may still answer
  // FULL, and WaiterSlack more may arrive after room is shown.
  logic [RoomW-1:0] queued;
  logic             room_q;

  assign queued = RoomW'(in_count) + RoomW'(wait_op_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= queued + RoomW'(WaiterSlack) <= RoomW'(InDepth) &&
          RoomW'(full_count) + queued + RoomW'(m_valid_q) + RoomW'(WaiterSlack) <=
          RoomW'(FullDepth);
    end
  end

  assign wait_room_o = room_q;

  cmg_waiter_answer #(
      .Cfg       (Cfg),
      .rsp_flit_t(rsp_flit_t),
      .Entries   (Entries),
      .WordW     (WordW),
      .FullDepth (FullDepth)
  ) u_answer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_id_i   (slice_id_i),
      .node_i       (node_i),
      .pending_i    (pending_q),
      .tile_i       (tile_q),
      .tag_i        (tag_q),
      .word_i       (word_q),
      .wake_one_i   (wake_one_q),
      .wake_half_i  (wake_half_q),
      .wake_size64_i(wake_size64_q),
      .pick_block_i (purge_start),
      .pick_valid_o (pick_valid),
      .pick_index_o (pick_index),
      .full_push_i  (full_push),
      .full_tile_i  (m_op_q.tile),
      .full_tag_i   (m_op_q.tag),
      .full_count_o (full_count),
      .stamp_we_i   (record_go),
      .stamp_index_i(cand_q),
      .purge_start_i(purge_start),
      .purge_owed_i (pending_q),
      .purge_done_o (purge_done_o),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_ready_i  (rsp_ready_i),
      .rsp_o        (rsp_o),
      .event_o      (event_o)
  );

  // dropped wake returns
  logic         err_valid_q;
  cmg_err_rec_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= wake_dropped;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wake_dropped) begin
      err_q.code  <= ErrWakeDropped;
      err_q.tile  <= s_op_q.tile;
      err_q.slice <= slice_id_i;
      err_q.addr  <= LockAddrW'(s_op_q.sync_addr);
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (Entries >= 2 && (Entries & (Entries - 1)) == 0)
    else $fatal(1, "waiter_entries must be a power of two");
    assert (Cfg.sync_words >= 2 && Cfg.sync_words <= SliceSyncBytes / 8 &&
        (Cfg.sync_words & (Cfg.sync_words - 1)) == 0)
    else $fatal(1, "sync_words must be a power of two up to 2048");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_op_valid_i |-> in_ready)
  else $error("waiter input queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_op_valid_i |-> wait_op_i.kind != WaitOpWake || wait_op_i.wake != WakeNone)
  else $error("wake operation without a wake mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_op_valid_i |-> wait_op_i.kind != WaitOpReserved)
  else $error("unknown waiter operation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_op_valid_i && wait_op_i.returned |-> wait_op_i.kind == WaitOpWake &&
      wait_op_i.wake == WakeOne)
  else $error("returned wake that is not a wake-one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (listed_q & pending_q) == '0)
  else $error("entry both listed and pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_q |-> !listed_q[cand_q] && !pending_q[cand_q])
  else $error("free candidate is in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s_valid_q |-> $onehot0(oldest))
  else $error("no single oldest head among the candidate lists");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ((head_q | tail_q) & ~listed_q) == '0)
  else $error("head or tail flag on an entry that is not listed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pred))
  else $error("entry with two predecessors");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_clear & ~pending_q) == '0)
  else $error("pending answer cleared twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_valid_q && s_valid_q |->
      m_word != s_op_q.sync_addr[3+:WordW] || m_purge)
  else $error("match and select stages hold one word");

  // answers leave only through the pick or a purge of their tile
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(
      pending_q
  ) & ~pending_q & ~$past(
      pending_clear
  )) == '0)
  else $error("pending answer lost");

  // Every listed entry sits on the list of its word and lanes, each list has one
  // head and one tail, every other entry has one predecessor, and the walk from
  // the head reaches the tail through all of it. The check runs on the table of
  // the previous cycle.
  logic lists_ok_q;
  logic fences_ok_q;

  always @(posedge clk_i) begin : list_check
    int unsigned preds[Entries];
    int unsigned heads[logic [WordW+1:0]];
    int unsigned tails[logic [WordW+1:0]];
    int unsigned walked;
    int unsigned listed;
    logic [IndexW-1:0] position;
    logic lists_ok;
    logic fences_ok;
    lists_ok  = 1'b1;
    fences_ok = 1'b1;
    heads.delete();
    tails.delete();
    walked = 0;
    listed = 0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      preds[entry] = 0;
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (listed_q[entry]) begin
        listed++;
        if (head_q[entry]) begin
          heads[{word_q[entry], lanes_q[entry]}]++;
        end
        if (tail_q[entry]) begin
          tails[{word_q[entry], lanes_q[entry]}]++;
        end
        if (lanes_q[entry] == 2'b00) begin
          lists_ok = 1'b0;
        end
      end
      if (listed_q[entry] && !tail_q[entry]) begin
        preds[next_q[entry]]++;
        if (!listed_q[next_q[entry]] || word_q[next_q[entry]] != word_q[entry] ||
            lanes_q[next_q[entry]] != lanes_q[entry]) begin
          lists_ok = 1'b0;
        end
      end
      for (int unsigned slot = 0; slot < NumFences; slot++) begin
        if (listed_q[entry] && fence_valid_q[slot][entry]) begin
          position = fence_ptr_q[entry][slot];
          if (!listed_q[position] || word_q[position] != word_q[entry] ||
              lanes_q[position] != fence_lanes(
                  lanes_q[entry], slot
              )) begin
            fences_ok = 1'b0;
          end
        end
      end
    end
    foreach (heads[key]) begin
      if (heads[key] != 1 || !tails.exists(key) || tails[key] != 1) begin
        lists_ok = 1'b0;
      end
    end
    if (heads.size() != tails.size()) begin
      lists_ok = 1'b0;
    end
    // walks from the heads cover every listed entry only if there is no cycle
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (listed_q[entry] && preds[entry] != (head_q[entry] ? 0 : 1)) begin
        lists_ok = 1'b0;
      end
      if (listed_q[entry] && head_q[entry]) begin
        position = IndexW'(entry);
        walked++;
        while (!tail_q[position] && walked <= Entries) begin
          position = next_q[position];
          walked++;
        end
      end
    end
    if (walked != listed) begin
      lists_ok = 1'b0;
    end
    lists_ok_q  <= lists_ok;
    fences_ok_q <= fences_ok;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) lists_ok_q)
  else $error("waiter lists broken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fences_ok_q)
  else $error("fence points outside the word's other lists");
`endif

endmodule
