module cmg_waiter_props
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter int unsigned Entries = Cfg.waiter_entries,
    parameter int unsigned IndexW = $clog2(Entries),
    parameter int unsigned WordW = $clog2(Cfg.sync_words)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic          [  Entries-1:0] alloc_vec,
    input logic          [  Entries-1:0] wake_one_vec,
    input logic          [  Entries-1:0] wake_all_vec,
    input logic          [  Entries-1:0] unlink_vec,
    input logic          [  Entries-1:0] pending_clear,
    input logic          [  Entries-1:0] listed_q,
    input logic          [  Entries-1:0] pending_q,
    input logic          [    WordW-1:0] word_q       [Entries],
    input logic          [          1:0] lanes_q      [Entries],
    input logic          [  TileIdW-1:0] tile_q       [Entries],
    input logic          [     TagW-1:0] tag_q        [Entries],
    input logic                          m_wake_all,
    input logic          [    WordW-1:0] m_word,
    input logic          [          1:0] m_lanes,
    input logic                          s_valid_q,
    input logic          [SyncAddrW-1:0] s_sync_addr,
    input logic                          s_size64,
    input logic                          wake_go,
    input logic          [   IndexW-1:0] wake_index,
    input logic                          rsp_valid_o,
    input logic                          rsp_ready_i,
    input cmg_rsp_flit_t                 rsp_o
);

  typedef enum logic [1:0] {
    EntryFree,
    EntryListed,
    EntryWoken
  } entry_state_e;

  typedef logic [$bits(cmg_node_t)+TagW-1:0] window_t;

  // life of every entry, from the table's events alone
  entry_state_e                  state_q       [ Entries];
  longint unsigned               age_q         [ Entries];
  longint unsigned               records_q;
  int unsigned                   answers_owed  [window_t];

  logic                          s_word_eq;
  logic            [  WordW-1:0] s_word;
  logic            [        1:0] s_lanes;
  logic            [Entries-1:0] s_overlap;
  logic                          older_skipped;
  logic            [Entries-1:0] m_overlap;
  logic            [Entries-1:0] state_listed;
  logic            [Entries-1:0] state_woken;
  logic            [Entries-1:0] state_free;
  cmg_rsp_t                      rsp_payload;
  logic                          answer_fire;
  window_t                       answer_window;
  logic                          answer_owed;

  always_comb begin
    s_word  = s_sync_addr[3+:WordW];
    s_lanes = s_size64 ? 2'b11 : s_sync_addr[2] ? 2'b10 : 2'b01;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      state_listed[entry] = state_q[entry] == EntryListed;
      state_woken[entry] = state_q[entry] == EntryWoken;
      state_free[entry] = state_q[entry] == EntryFree;
      s_overlap[entry] = state_listed[entry] && word_q[entry] == s_word &&
          (lanes_q[entry] & s_lanes) != '0;
      m_overlap[entry] = state_listed[entry] && word_q[entry] == m_word &&
          (lanes_q[entry] & m_lanes) != '0;
    end
    older_skipped = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (s_overlap[entry] && age_q[entry] < age_q[wake_index]) begin
        older_skipped = 1'b1;
      end
    end
  end

  assign rsp_payload = cmg_rsp_t'(rsp_o.payload);
  assign answer_fire = rsp_valid_o && rsp_ready_i && rsp_o.hdr.mtype == MsgWaitRsp &&
      rsp_payload.status == StOk;
  assign answer_window = {rsp_o.hdr.dst, rsp_o.hdr.tag};

  // an associative array cannot take a nonblocking write; the assertions
  // sample their inputs before this block runs
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        state_q[entry] = EntryFree;
        age_q[entry]   = '0;
      end
      records_q = '0;
      answers_owed.delete();
    end else begin
      if (answer_fire && answers_owed.exists(
              answer_window
          ) && answers_owed[answer_window] != 0) begin
        answers_owed[answer_window]--;
      end
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (pending_clear[entry]) begin
          answers_owed[{cmg_tile_node(Cfg, tile_q[entry]), tag_q[entry]}]++;
          state_q[entry] = EntryFree;
        end
        if (wake_one_vec[entry] || wake_all_vec[entry]) begin
          state_q[entry] = EntryWoken;
        end
        if (unlink_vec[entry]) begin
          state_q[entry] = EntryFree;
        end
        if (alloc_vec[entry]) begin
          state_q[entry] = EntryListed;
          age_q[entry]   = records_q;
        end
      end
      if (alloc_vec != '0) begin
        records_q++;
      end
    end
  end

  always_comb begin
    answer_owed = answers_owed.exists(answer_window) && answers_owed[answer_window] != 0;
  end

  // the table agrees with the life of its entries
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      listed_q == state_listed && pending_q == state_woken)
  else $error("waiter table disagrees with the recorded, woken and freed entries");

  // a WAIT is recorded only into a free entry, one at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_vec & ~state_free) == '0 && $onehot0(
      alloc_vec
  ))
  else $error("WAIT recorded into an entry in use");

  // only a listed entry is woken or withdrawn, never both at once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((wake_one_vec | wake_all_vec | unlink_vec) & ~state_listed) == '0)
  else $error("entry woken or withdrawn while not listed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((wake_one_vec | wake_all_vec) & unlink_vec) == '0 && (wake_one_vec & wake_all_vec) == '0)
  else $error("entry woken and withdrawn in one cycle");

  // one answer per woken entry, and a withdrawn entry gets none
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_clear & ~state_woken) == '0)
  else $error("answer picked for an entry that is not woken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_fire |-> answer_owed)
  else $error("OK answer sent to a window that is owed none");

  // a wake-one takes the oldest listed waiter of the word whose lanes overlap
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_go |-> s_overlap[wake_index])
  else $error("wake-one took an entry that does not overlap the bytes written");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_go |-> !older_skipped)
  else $error("wake-one passed over an older overlapping waiter");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s_valid_q && !wake_go |-> s_overlap == '0)
  else $error("wake-one found no waiter while an overlapping one is listed");

  // a wake-all takes every listed waiter of the word whose lanes overlap
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_all_vec == (m_wake_all ? m_overlap : '0))
  else $error("wake-all did not take exactly the overlapping waiters");

endmodule

bind cmg_waiter cmg_waiter_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_vec    (alloc_vec),
    .wake_one_vec (wake_one_vec),
    .wake_all_vec (wake_all_vec),
    .unlink_vec   (unlink_vec),
    .pending_clear(pending_clear),
    .listed_q     (listed_q),
    .pending_q    (pending_q),
    .word_q       (word_q),
    .lanes_q      (lanes_q),
    .tile_q       (tile_q),
    .tag_q        (tag_q),
    .m_wake_all   (m_wake_all),
    .m_word       (m_word),
    .m_lanes      (m_lanes),
    .s_valid_q    (s_valid_q),
    .s_sync_addr  (s_op_q.sync_addr),
    .s_size64     (s_op_q.size64),
    .wake_go      (wake_go),
    .wake_index   (wake_index),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_o        (rsp_o)
);
