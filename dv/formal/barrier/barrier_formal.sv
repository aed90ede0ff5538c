module barrier_formal
  import cmg_pkg::*;
#(
    localparam cmg_cfg_t Cfg = CmgCfgReduced
) (
    input logic       clk_i,
    input logic       req_valid_i,
    input logic       req_purge_i,
    input logic [1:0] req_src_i,
    input logic       req_index_i,
    input logic       req_remote_i,
    input logic [2:0] req_members_i,
    input logic       rsp_ready_i,
    input logic [1:0] chosen_tile_i,
    input logic       chosen_index_i
);

  localparam cmg_node_t Node = '{x: 3'd1, y: 3'd1};
  localparam int unsigned Depth = 4;

  cmg_req_flit_t    req;
  cmg_barrier_req_t req_payload;
  logic             req_ready;
  logic             rsp_valid;
  cmg_rsp_flit_t    rsp;
  logic             purge_done;
  cmg_slice_event_t slice_event;

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // barriers 0 and 1 of slice 0, or the same ids on slice 1, from tiles 0 to 3
  // with member counts 0 to 7; tags are left at zero
  always_comb begin
    req_payload         = '0;
    req_payload.barrier = BarrierW'({req_remote_i, 5'd0, req_index_i});
    req_payload.members = MemberW'(req_members_i);
    req                 = '0;
    req.hdr.mtype       = req_purge_i ? MsgPurge : MsgBarrier;
    req.hdr.src         = TileIdW'(req_src_i);
    req.payload         = ReqPayloadW'(req_payload);
  end

  cmg_barrier #(
      .Cfg(Cfg)
  ) u_barrier (
      .clk_i       (clk_i),
      .rst_ni      (!first_q),
      .slice_id_i  ('0),
      .node_i      (Node),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready),
      .req_i       (req),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready_i),
      .rsp_o       (rsp),
      .purge_done_o(purge_done),
      .event_o     (slice_event)
  );

  // one chosen tile and barrier, fixed for the whole trace
  logic [1:0] chosen_tile_q;
  logic       chosen_index_q;
  logic [3:0] tile;
  logic [3:0] index;

  always_ff @(posedge clk_i) begin
    chosen_tile_q  <= chosen_tile_i;
    chosen_index_q <= chosen_index_i;
  end

  always_comb begin
    if (!first_q) begin
      assume (chosen_tile_i == chosen_tile_q);
      assume (chosen_index_i == chosen_index_q);
    end
  end

  assign tile  = 4'(chosen_tile_i);
  assign index = 4'(chosen_index_i);

  // arrivals counted, arrivals withdrawn by PURGE and releases sent
  logic       counted;
  logic       withdrawn;
  logic       queued_release;
  logic       answered;
  logic       out_chosen_q;
  logic [3:0] owed_q;

  assign counted = u_barrier.counted && u_barrier.s1_q.tile == tile
                   && u_barrier.s1_q.index == index;
  assign withdrawn = u_barrier.purge && u_barrier.s1_q.tile == tile
                     && u_barrier.arrived_q[index][tile];
  assign queued_release = u_barrier.send && u_barrier.head.status == StOk
                          && u_barrier.head.index == index && u_barrier.pick == tile;
  assign answered = rsp_valid && rsp_ready_i && out_chosen_q;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      out_chosen_q <= 1'b0;
      owed_q       <= '0;
    end else begin
      if (u_barrier.send) begin
        out_chosen_q <= queued_release;
      end
      owed_q <= owed_q + 4'(counted) - 4'(withdrawn) - 4'(answered);
    end
  end

  // releases of the chosen pair waiting in the episode queue and the engine
  logic [3:0] pending;
  logic [1:0] slot;

  always_comb begin
    pending = 4'(rsp_valid && out_chosen_q);
    for (int unsigned offset = 0; offset < Depth; offset++) begin
      slot = 2'(u_barrier.u_episode_queue.read_ptr_q + 2'(offset));
      if (offset < 32'(u_barrier.u_episode_queue.count_q)
          && !u_barrier.u_episode_queue.slot_q[slot].marker
          && u_barrier.u_episode_queue.slot_q[slot].status == StOk
          && u_barrier.u_episode_queue.slot_q[slot].index == index
          && u_barrier.u_episode_queue.slot_q[slot].tiles[tile]
          && !(offset == 0 && u_barrier.sent_q[tile])) begin
        pending = pending + 4'd1;
      end
    end
  end

  // every queued episode but a PURGE marker names at least one tile
  logic [1:0] live_slot;
  logic       tiles_named;

  always_comb begin
    tiles_named = 1'b1;
    for (int unsigned offset = 0; offset < Depth; offset++) begin
      live_slot = 2'(u_barrier.u_episode_queue.read_ptr_q + 2'(offset));
      if (offset < 32'(u_barrier.u_episode_queue.count_q)
          && !u_barrier.u_episode_queue.slot_q[live_slot].marker
          && u_barrier.u_episode_queue.slot_q[live_slot].tiles == '0) begin
        tiles_named = 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      // every counted arrival is owed one release, held as its bitmap bit or
      // as one pending release, and no release leaves that is not owed
      assert (owed_q == 4'(u_barrier.arrived_q[index][tile]) + pending);
      assert (owed_q <= 4'(Depth + 2));
      assert (!answered || owed_q != '0);
      assert (!(rsp_valid && out_chosen_q) || rsp.hdr.dst == cmg_tile_node(Cfg, TileIdW'(tile)));
      assert (!(rsp_valid && out_chosen_q) || rsp.hdr.mtype == MsgBarrierRsp);

      // episode queue and release engine
      assert (u_barrier.u_episode_queue.count_q <= 3'(Depth));
      assert (u_barrier.u_episode_queue.write_ptr_q == 2'(u_barrier.u_episode_queue.read_ptr_q
                                                          + u_barrier.u_episode_queue.count_q));
      assert (32'(u_barrier.s1_valid_q) + 32'(u_barrier.u_episode_queue.count_q) <= Depth);
      assert (u_barrier.head_valid || u_barrier.sent_q == '0);
      assert (!u_barrier.head_valid || !u_barrier.head.marker || u_barrier.sent_q == '0);
      assert (!u_barrier.head_valid || u_barrier.head.marker || u_barrier.remaining != '0);
      assert (tiles_named);
    end
  end

endmodule
