module cmg_waiter_answer #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t,
    parameter int unsigned Entries = Cfg.waiter_entries,
    parameter int unsigned IndexW = $clog2(Entries),
    parameter int unsigned WordW = $clog2(Cfg.sync_words),
    parameter int unsigned FullDepth = 16,
    parameter int unsigned FullCountW = $clog2(FullDepth + 1)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                      [cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                node_i,
    input  logic                      [          Entries-1:0] pending_i,
    input  logic                      [ cmg_pkg::TileIdW-1:0] tile_i       [Entries],
    input  logic                      [    cmg_pkg::TagW-1:0] tag_i        [Entries],
    input  logic                      [            WordW-1:0] word_i       [Entries],
    input  logic                      [          Entries-1:0] wake_one_i,
    input  logic                      [          Entries-1:0] wake_half_i,
    input  logic                      [          Entries-1:0] wake_size64_i,
    input  logic                                              pick_block_i,
    output logic                                              pick_valid_o,
    output logic                      [           IndexW-1:0] pick_index_o,
    input  logic                                              full_push_i,
    input  logic                      [ cmg_pkg::TileIdW-1:0] full_tile_i,
    input  logic                      [    cmg_pkg::TagW-1:0] full_tag_i,
    output logic                      [       FullCountW-1:0] full_count_o,
    input  logic                                              stamp_we_i,
    input  logic                      [           IndexW-1:0] stamp_index_i,
    input  logic                                              purge_start_i,
    input  logic                      [          Entries-1:0] purge_owed_i,
    output logic                                              purge_done_o,
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output rsp_flit_t                                         rsp_o,
    output cmg_pkg::cmg_slice_event_t                         event_o
);

  import cmg_pkg::*;

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned MarkerW = TileIdW + 1;
  localparam int unsigned SliceWordW = SliceSyncAddrW - 3;

  typedef struct packed {
    logic [TileIdW-1:0] tile;
    logic [TagW-1:0]    tag;
  } full_t;

  typedef struct packed {
    logic      marker;
    rsp_flit_t flit;
  } out_t;

  logic [TileIdW-1:0] home_tile;

  assign home_tile = cmg_node_tile(Cfg, node_i);

  // cycle count for the wait samples
  logic [StatW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // FULL answers in arrival order
  logic  full_valid;
  logic  full_ready;
  logic  full_pop;
  full_t full_in;
  full_t full_head;

  assign full_in.tile = full_tile_i;
  assign full_in.tag  = full_tag_i;

  cmg_fifo #(
      .Depth (FullDepth),
      .data_t(full_t)
  ) u_full_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (full_push_i),
      .in_ready_o (full_ready),
      .in_data_i  (full_in),
      .out_valid_o(full_valid),
      .out_ready_i(full_pop),
      .out_data_o (full_head),
      .count_o    (full_count_o)
  );

  // round-robin pick over the pending vector
  logic [Entries-1:0] above_q;
  logic [Entries-1:0] pending_above;
  logic               found_above;
  logic               found_any;
  logic [ IndexW-1:0] index_above;
  logic [ IndexW-1:0] index_any;
  logic [ IndexW-1:0] pending_index;

  assign pending_above = pending_i & above_q;

  cmg_waiter_first #(
      .Width(Entries)
  ) u_first_above (
      .req_i  (pending_above),
      .found_o(found_above),
      .index_o(index_above)
  );

  cmg_waiter_first #(
      .Width(Entries)
  ) u_first_any (
      .req_i  (pending_i),
      .found_o(found_any),
      .index_o(index_any)
  );

  assign pending_index = found_above ? index_above : index_any;

  logic [Entries-1:0] above_next;

  assign above_next[0] = 1'b0;

  for (genvar entry = 1; entry < Entries; entry++) begin : gen_above
    assign above_next[entry] = IndexW'(entry) > pending_index;
  end

  // answers owed before the PURGE_DONE marker
  logic  [   Entries-1:0] purge_wait_q;
  logic  [FullCountW-1:0] full_wait_q;
  logic  [   MarkerW-1:0] markers_owed_q;
  logic                   turn_full_q;

  // answer selection, one per cycle while the output has room
  logic                   o1_valid_q;
  logic                   o1_full_q;
  logic                   o1_marker_q;
  logic  [    IndexW-1:0] o1_index_q;
  full_t                  o1_full_data_q;
  logic  [ OutCountW-1:0] out_count;
  logic                   slot_free;
  logic                   take_marker;
  logic                   take_full;
  logic                   take_pending;

  assign slot_free = !pick_block_i &&
      (OutCountW + 1)'(out_count) + (OutCountW + 1)'(o1_valid_q) < (OutCountW + 1)'(OutDepth);
  assign take_marker = slot_free && markers_owed_q != '0 && purge_wait_q == '0 && full_wait_q == '0;

  always_comb begin
    take_full = 1'b0;
    take_pending = 1'b0;
    if (slot_free && !take_marker) begin
      if (full_valid && (turn_full_q || !found_any)) begin
        take_full = 1'b1;
      end else if (found_any) begin
        take_pending = 1'b1;
      end
    end
  end

  assign full_pop = take_full;
  assign pick_valid_o = take_pending;
  assign pick_index_o = pending_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
      turn_full_q <= 1'b0;
      o1_valid_q <= 1'b0;
      o1_full_q <= 1'b0;
      o1_marker_q <= 1'b0;
    end else begin
      if (take_pending) begin
        above_q <= above_next;
      end
      if (take_full || take_pending) begin
        turn_full_q <= take_pending;
      end
      o1_valid_q  <= take_marker || take_full || take_pending;
      o1_full_q   <= take_full;
      o1_marker_q <= take_marker;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_pending) begin
      o1_index_q <= pending_index;
    end
    if (take_full) begin
      o1_full_data_q <= full_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_wait_q <= '0;
      full_wait_q <= '0;
      markers_owed_q <= '0;
    end else begin
      // A later purge widens the wait of an earlier one still owed its
      // marker, which then leaves with it. Picks are blocked in its first cycle.
      if (purge_start_i) begin
        purge_wait_q <= purge_owed_i;
        full_wait_q <= full_count_o;
        markers_owed_q <= markers_owed_q + 1'b1;
      end else begin
        if (take_pending) begin
          purge_wait_q[pending_index] <= 1'b0;
        end
        if (take_full && full_wait_q != '0) begin
          full_wait_q <= full_wait_q - 1'b1;
        end
        if (take_marker) begin
          markers_owed_q <= markers_owed_q - 1'b1;
        end
      end
    end
  end


  // record stamps, read as the answer is picked
  logic [StatW-1:0] stamp;

  cmg_ram_1r1w #(
      .Depth(Entries),
      .Width(StatW)
  ) u_stamps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .re_i          (take_pending),
      .raddr_i       (pending_index),
      .rdata_o       (stamp),
      .we_i          (stamp_we_i),
      .we_all_banks_i(1'b0),
      .waddr_i       (stamp_index_i),
      .wdata_i       (now_q),
      .wmask_i       ('1)
  );

  // answer flit
  out_t                         out_entry;
  cmg_rsp_t                     payload;
  cmg_wake_info_t               wake_info;
  logic                         o1_wake_one;
  logic           [TileIdW-1:0] o1_tile;
  logic           [   TagW-1:0] o1_tag;

  assign o1_wake_one = wake_one_i[o1_index_q];
  assign o1_tile = o1_full_q ? o1_full_data_q.tile : tile_i[o1_index_q];
  assign o1_tag = o1_full_q ? o1_full_data_q.tag : tag_i[o1_index_q];

  always_comb begin
    wake_info = '0;
    wake_info.size64 = wake_size64_i[o1_index_q];
    wake_info.sync_addr = {
      slice_id_i, SliceWordW'(word_i[o1_index_q]), wake_half_i[o1_index_q], 2'b00
    };

    payload = '0;
    payload.status = o1_full_q ? StFull : StOk;
    payload.wake_one = !o1_full_q && o1_wake_one;
    if (!o1_full_q && o1_wake_one) begin
      payload.data = DataW'(wake_info);
    end

    out_entry = '0;
    out_entry.marker = o1_marker_q;
    out_entry.flit.hdr.mtype = MsgWaitRsp;
    out_entry.flit.hdr.dst = cmg_tile_node(Cfg, o1_tile);
    out_entry.flit.hdr.src = home_tile;
    out_entry.flit.hdr.tag = o1_tag;
    out_entry.flit.payload = payload;
  end

  // output queue
  logic out_ready;
  logic out_valid;
  logic out_pop;
  out_t out_head;

  cmg_fifo #(
      .Depth (OutDepth),
      .data_t(out_t)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (o1_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_entry),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  // markers are popped without being sent
  assign rsp_valid_o = out_valid && !out_head.marker;
  assign rsp_o = out_head.flit;
  assign out_pop = out_head.marker || rsp_ready_i;
  assign purge_done_o = out_valid && out_head.marker;

  // wait sample of every woken waiter
  cmg_slice_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      if (o1_valid_q && !o1_full_q && !o1_marker_q) begin
        event_q.wait_valid[WaitSrcAddr]  <= 1'b1;
        event_q.wait_cycles[WaitSrcAddr] <= now_q - stamp;
      end
    end
  end

  assign event_o = event_q;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) o1_valid_q |-> out_ready)
  else $error("answer queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) full_push_i |-> full_ready)
  else $error("FULL answer queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_pending |-> pending_i[pending_index])
  else $error("picked an entry without a pending answer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_marker, take_full, take_pending}
  ))
  else $error("two answers picked in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_start_i |-> !slot_free)
  else $error("answer picked in the first cycle of a purge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_start_i |-> markers_owed_q != '1)
  else $error("too many purges owed their marker");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (purge_wait_q & ~pending_i) == '0)
  else $error("answer owed before a purge left the pending vector unsent");

  assert property (@(posedge clk_i) disable iff (!rst_ni) full_wait_q <= full_count_o)
  else $error("FULL answers owed before a purge exceed the queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("answer changed while waiting");
`endif

endmodule
