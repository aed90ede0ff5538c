module cmg_barrier #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type req_flit_t = cmg_pkg::cmg_req_flit_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                      [cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                node_i,
    input  logic                                              req_valid_i,
    output logic                                              req_ready_o,
    input  req_flit_t                                         req_i,
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output rsp_flit_t                                         rsp_o,
    output logic                                              purge_done_o,
    output cmg_pkg::cmg_slice_event_t                         event_o
);

  import cmg_pkg::*;

  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned TileW = $clog2(NumTiles);
  localparam int unsigned Barriers = Cfg.barriers;
  localparam int unsigned IndexW = $clog2(Barriers);
  localparam int unsigned EpisodeDepth = 4;
  localparam int unsigned EpisodeCountW = $clog2(EpisodeDepth + 1);
  localparam int unsigned TagRows = 2 * Barriers;

  typedef logic [NumTiles-1:0] bitmap_t;
  typedef logic [NumTiles-1:0][TagW-1:0] tags_t;

  // a tag RAM row holds one barrier and sense
  typedef struct packed {
    logic [IndexW-1:0] index;
    logic              sense;
  } tag_row_t;

  typedef enum logic [1:0] {
    OpArrive,
    OpPurge,
    OpOther
  } op_e;

  typedef struct packed {
    op_e                op;
    logic               local_barrier;
    logic [IndexW-1:0]  index;
    logic [MemberW-1:0] members;
    logic [TileW-1:0]   tile;
    logic [TagW-1:0]    tag;
  } op_t;

  // an answered episode, or a PURGE marker that is never sent
  typedef struct packed {
    logic              marker;
    cmg_status_e       status;
    logic              sense;
    logic              stored;
    logic [IndexW-1:0] index;
    bitmap_t           tiles;
    logic [TileW-1:0]  last_tile;
    logic [TagW-1:0]   last_tag;
  } episode_t;

  logic [TileIdW-1:0] home_tile;

  assign home_tile = cmg_node_tile(Cfg, node_i);

  // input stage
  logic                                 accept;
  logic                                 s1_valid_q;
  op_t                                  s1_q;
  op_t                                  s0_op;
  cmg_barrier_req_t                     s0_payload;
  logic             [EpisodeCountW-1:0] episode_count;

  logic                                 hold;

  // Every accepted request may add one episode, so the input stalls while the
  // queue and the decide stage could fill it. The pop is left out of the sum so
  // that req_ready_o does not depend on rsp_ready_i.
  assign req_ready_o = !hold &&
      EpisodeCountW'(s1_valid_q) + episode_count < EpisodeCountW'(EpisodeDepth);
  assign accept = req_valid_i && req_ready_o;
  assign s0_payload = cmg_barrier_req_t'(req_i.payload);

  always_comb begin
    unique case (req_i.hdr.mtype)
      MsgBarrier: s0_op.op = OpArrive;
      MsgPurge: s0_op.op = OpPurge;
      default: s0_op.op = OpOther;
    endcase
    s0_op.local_barrier = cmg_barrier_slice(s0_payload.barrier) == slice_id_i;
    s0_op.index = IndexW'(s0_payload.barrier);
    s0_op.members = s0_payload.members;
    s0_op.tile = TileW'(req_i.hdr.src);
    s0_op.tag = req_i.hdr.tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept || hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_q <= s0_op;
    end
  end

  // barrier state
  bitmap_t  [Barriers-1:0]              arrived_q;
  logic     [Barriers-1:0][MemberW-1:0] count_q;
  logic     [Barriers-1:0][MemberW-1:0] members_q;
  logic     [Barriers-1:0]              sense_q;
  logic     [ TagRows-1:0]              row_busy_q;

  // decide stage
  bitmap_t                              current_arrived;
  logic     [ MemberW-1:0]              current_count;
  logic     [ MemberW-1:0]              current_members;
  tag_row_t                             write_row;
  bitmap_t                              tile_bit;
  logic                                 decide;
  logic                                 arrive;
  logic                                 purge;
  logic                                 active;
  logic                                 bad_members;
  logic                                 misuse;
  logic                                 counted;
  logic                                 complete;
  logic                                 stored_push;

  assign current_arrived = arrived_q[s1_q.index];
  assign current_count = count_q[s1_q.index];
  assign current_members = members_q[s1_q.index];
  assign tile_bit = bitmap_t'(1) << s1_q.tile;
  assign write_row = '{index: s1_q.index, sense: sense_q[s1_q.index]};

  // An arrival waits in the decide stage while the tag row of its episode still
  // owes releases of the episode two before.
  assign hold = s1_valid_q && s1_q.op == OpArrive && row_busy_q[write_row];
  assign decide = s1_valid_q && !hold;
  assign arrive = decide && s1_q.op == OpArrive;
  assign purge = decide && s1_q.op == OpPurge;
  assign active = current_count != '0;
  assign bad_members = s1_q.members == '0 || 32'(s1_q.members) > NumTiles || !s1_q.local_barrier;
  assign misuse = bad_members || (active && s1_q.members != current_members) ||
      (current_arrived & tile_bit) != '0;
  assign counted = arrive && !misuse;
  assign complete = counted && current_count == s1_q.members - 1'b1;
  assign stored_push = complete && active;

  // The last arrival clears the barrier in the same cycle, so an arrival of the
  // next episode always lands in a fresh bitmap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      count_q   <= '0;
      members_q <= '0;
      sense_q   <= '0;
    end else begin
      for (int unsigned index = 0; index < Barriers; index++) begin
        if (purge && arrived_q[index][s1_q.tile]) begin
          arrived_q[index][s1_q.tile] <= 1'b0;
          count_q[index] <= count_q[index] - 1'b1;
        end else if (counted && s1_q.index == IndexW'(index)) begin
          if (complete) begin
            arrived_q[index] <= '0;
            count_q[index]   <= '0;
            sense_q[index]   <= !sense_q[index];
          end else begin
            arrived_q[index][s1_q.tile] <= 1'b1;
            count_q[index] <= count_q[index] + 1'b1;
            members_q[index] <= s1_q.members;
          end
        end
      end
    end
  end

  // episode queue
  logic     episode_push;
  logic     episode_room;
  episode_t episode_in;
  logic     head_valid;
  logic     head_pop;
  episode_t head;

  assign episode_push = purge || (arrive && (misuse || complete));

  always_comb begin
    episode_in.marker    = purge;
    episode_in.status    = misuse ? StMisuse : StOk;
    episode_in.sense     = sense_q[s1_q.index];
    episode_in.stored    = stored_push;
    episode_in.index     = s1_q.index;
    episode_in.tiles     = complete ? current_arrived | tile_bit : tile_bit;
    episode_in.last_tile = s1_q.tile;
    episode_in.last_tag  = s1_q.tag;
  end

  cmg_fifo #(
      .Depth (EpisodeDepth),
      .data_t(episode_t)
  ) u_episode_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (episode_push),
      .in_ready_o (episode_room),
      .in_data_i  (episode_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (episode_count)
  );

  // release engine, lowest tile first
  bitmap_t               sent_q;
  bitmap_t               remaining;
  bitmap_t               pick_bit;
  logic      [TileW-1:0] pick;
  logic                  pick_stored;
  tag_row_t              head_row;
  logic                  tag_read;
  tags_t                 tag_rdata;
  logic                  out_valid_q;
  logic                  out_stored_q;
  logic      [TileW-1:0] out_tile_q;
  rsp_flit_t             out_q;
  logic                  out_free;
  logic                  send;
  logic                  last;
  logic                  marker_done;
  logic                  purge_done_q;
  rsp_flit_t             release_flit;
  cmg_rsp_t              release_payload;

  assign remaining = head.tiles & ~sent_q;
  assign pick_bit = remaining & (~remaining + 1'b1);
  assign last = remaining == pick_bit;

  always_comb begin
    pick = '0;
    for (int unsigned tile = 0; tile < NumTiles; tile++) begin
      pick = pick | (pick_bit[tile] ? TileW'(tile) : '0);
    end
  end

  // every tag but the last arrival's comes from the tag RAM
  assign pick_stored = pick != head.last_tile;
  assign head_row = '{index: head.index, sense: head.sense};
  assign tag_read = send && pick_stored;

  assign out_free = !out_valid_q || rsp_ready_i;
  assign send = head_valid && !head.marker && out_free;
  assign marker_done = head_valid && head.marker && !out_valid_q;
  assign head_pop = (send && last) || marker_done;

  always_comb begin
    release_payload = '0;
    release_payload.status = head.status;
    release_payload.data = DataW'(head.sense);
    release_flit = '0;
    release_flit.hdr.mtype = MsgBarrierRsp;
    release_flit.hdr.dst = cmg_tile_node(Cfg, TileIdW'(pick));
    release_flit.hdr.src = home_tile;
    release_flit.hdr.tag = head.last_tag;
    release_flit.payload = release_payload;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      out_valid_q <= 1'b0;
      out_stored_q <= 1'b0;
      purge_done_q <= 1'b0;
    end else begin
      if (head_pop) begin
        sent_q <= '0;
      end else if (send) begin
        sent_q <= sent_q | pick_bit;
      end
      if (send) begin
        out_valid_q  <= 1'b1;
        out_stored_q <= pick_stored;
      end else if (rsp_ready_i) begin
        out_valid_q <= 1'b0;
      end
      purge_done_q <= marker_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_q <= release_flit;
      out_tile_q <= pick;
    end
  end

  // The tag of a stored answer is taken from the RAM read data, which holds
  // until the next read, and no read is issued while an answer waits.
  always_comb begin
    rsp_o = out_q;
    if (out_stored_q) begin
      rsp_o.hdr.tag = tag_rdata[out_tile_q];
    end
  end

  assign rsp_valid_o  = out_valid_q;
  assign purge_done_o = purge_done_q;

  // tag RAM, written by every counted arrival but the last of its episode
  logic  tag_write;
  tags_t tag_mask;

  assign tag_write = counted && !complete;

  always_comb begin
    tag_mask = '0;
    tag_mask[s1_q.tile] = '1;
  end

  cmg_ram_1r1w #(
      .Depth(TagRows),
      .Width(NumTiles * TagW)
  ) u_tag_ram (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .re_i          (tag_read),
      .raddr_i       (head_row),
      .rdata_o       (tag_rdata),
      .we_i          (tag_write),
      .we_all_banks_i(1'b0),
      .waddr_i       (write_row),
      .wdata_i       ({NumTiles{s1_q.tag}}),
      .wmask_i       (tag_mask)
  );

  // a row is busy from the push of its episode to the pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_busy_q <= '0;
    end else begin
      if (head_pop && head.stored) begin
        row_busy_q[head_row] <= 1'b0;
      end
      if (stored_push) begin
        row_busy_q[write_row] <= 1'b1;
      end
    end
  end

  // events
  cmg_slice_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      event_q.barrier <= complete;
    end
  end

  assign event_o = event_q;

  // assertions
`ifndef SYNTHESIS
  // releases owed per barrier and tile, counted from the decisions, and the
  // share of them already handed to the engine
  int   owed_q         [Barriers][NumTiles];
  int   queued_q       [Barriers][NumTiles];
  int   queued_total_q;
  logic release_ok;
  logic row_exact;
  logic column_exact;
  logic release_owed;

  assign release_ok = send && head.status == StOk;

  function automatic int owed_delta(logic [IndexW-1:0] index, logic [TileW-1:0] tile);
    int delta;
    delta = 0;
    if (counted && s1_q.index == index && s1_q.tile == tile) begin
      delta++;
    end
    if (purge && s1_q.tile == tile && arrived_q[index][tile]) begin
      delta--;
    end
    if (release_ok && head.index == index && pick == tile) begin
      delta--;
    end
    return delta;
  endfunction

  function automatic int queued_delta(logic [IndexW-1:0] index, logic [TileW-1:0] tile);
    int delta;
    delta = 0;
    if (complete && s1_q.index == index && episode_in.tiles[tile]) begin
      delta++;
    end
    if (release_ok && head.index == index && pick == tile) begin
      delta--;
    end
    return delta;
  endfunction

  // PURGEs taken and not yet answered
  int purges_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purges_open_q <= 0;
    end else begin
      purges_open_q <= purges_open_q + int'(accept && s0_op.op == OpPurge) - int'(purge_done_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Barriers; index++) begin
        for (int unsigned tile = 0; tile < NumTiles; tile++) begin
          owed_q[index][tile]   <= 0;
          queued_q[index][tile] <= 0;
        end
      end
      queued_total_q <= 0;
    end else begin
      for (int unsigned tile = 0; tile < NumTiles; tile++) begin
        owed_q[s1_q.index][tile] <= owed_q[s1_q.index][tile] + owed_delta(s1_q.index, TileW'(tile));
        queued_q[s1_q.index][tile] <= queued_q[s1_q.index][tile] + queued_delta(
            s1_q.index, TileW'(tile)
        );
      end
      for (int unsigned index = 0; index < Barriers; index++) begin
        owed_q[index][s1_q.tile] <= owed_q[index][s1_q.tile] + owed_delta(
            IndexW'(index), s1_q.tile
        );
        queued_q[index][s1_q.tile] <= queued_q[index][s1_q.tile] + queued_delta(
            IndexW'(index), s1_q.tile
        );
      end
      owed_q[head.index][pick] <= owed_q[head.index][pick] + owed_delta(head.index, pick);
      queued_q[head.index][pick] <= queued_q[head.index][pick] + queued_delta(head.index, pick);
      queued_total_q <= queued_total_q + (complete ? $countones(
          episode_in.tiles
      ) : 0) - (release_ok ? 1 : 0);
    end
  end

  // every owed release not yet queued is an arrival in the bitmap
  always_comb begin
    row_exact = 1'b1;
    column_exact = 1'b1;
    for (int unsigned tile = 0; tile < NumTiles; tile++) begin
      if (owed_q[s1_q.index][tile] - queued_q[s1_q.index][tile] !=
          int'(arrived_q[s1_q.index][tile])) begin
        row_exact = 1'b0;
      end
    end
    for (int unsigned index = 0; index < Barriers; index++) begin
      if (owed_q[index][s1_q.tile] - queued_q[index][s1_q.tile] !=
          int'(arrived_q[index][s1_q.tile])) begin
        column_exact = 1'b0;
      end
    end
    release_owed = queued_q[head.index][pick] > 0 && owed_q[head.index][pick] > 0;
  end

  // releases queued and not yet sent from each tag row
  bitmap_t [TagRows-1:0] row_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_owed_q <= '0;
    end else begin
      if (tag_read) begin
        row_owed_q[head_row][pick] <= 1'b0;
      end
      if (stored_push) begin
        row_owed_q[write_row] <= current_arrived;
      end
    end
  end

  initial begin
    assert (NumTiles >= 2 && NumTiles <= MaxTiles && (1 << TileW) == NumTiles)
    else $fatal(1, "barrier bitmaps need a power-of-two tile count");
    assert (Barriers >= 2 && Barriers <= BarriersPerSlice && (1 << IndexW) == Barriers)
    else $fatal(1, "barrier count must be a power of two up to the id stride");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_write |-> !row_busy_q[write_row] && row_owed_q[write_row] == '0)
  else $error("barrier tag overwritten while its release is owed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_push |-> !row_busy_q[write_row])
  else $error("second episode queued on one tag row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_read |-> head.stored && row_busy_q[head_row] && row_owed_q[head_row][pick])
  else $error("barrier tag read that no queued release owes");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_pop && head.stored |-> (row_owed_q[head_row] & ~(tag_read ? pick_bit : '0)) == '0)
  else $error("episode popped with stored tags unread");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q && !rsp_ready_i |-> !tag_read)
  else $error("tag RAM read while a stored answer waits");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && !head.marker |-> head.tiles[head.last_tile])
  else $error("episode without its last arrival");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> row_exact && column_exact)
  else $error("barrier release lost or duplicated");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_ok |-> release_owed)
  else $error("barrier release sent that no arrival is owed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_valid |-> queued_total_q == 0)
  else $error("released episode left the engine with tiles unanswered");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q[s1_q.index] == MemberW'($countones(
      arrived_q[s1_q.index]
  )))
  else $error("arrival count disagrees with the bitmap");

  assert property (@(posedge clk_i) disable iff (!rst_ni) episode_push |-> episode_room)
  else $error("episode queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> s1_q.op != OpOther)
  else $error("barrier unit received a foreign request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> 32'(req_i.hdr.src) < NumTiles)
  else $error("request from a tile beyond the build");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && req_i.hdr.mtype == MsgBarrier |-> s0_payload.unused == '0)
  else $error("unused barrier payload bits set");

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid && !head.marker |->
      head.tiles != '0)
  else $error("released episode without tiles");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("barrier answer changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("barrier request withdrawn before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_done_o |-> purges_open_q > 0)
  else $error("purge_done without a PURGE");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sent_q & ~head.tiles) == '0 || !head_valid)
  else $error("engine answered a tile outside its episode");
`endif

endmodule
