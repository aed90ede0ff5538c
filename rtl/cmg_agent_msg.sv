module cmg_agent_msg
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type req_flit_t = cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_rsp_flit_t,
    parameter int unsigned ReqDepth = 4,
    parameter int unsigned RspDepth = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [TileIdW-1:0] tile_id_i,

    // launches, written in the cycle of the register write
    input  logic      launch_i,
    input  logic      window_req_valid_i,
    input  req_flit_t window_req_i,
    input  logic      lock_req_valid_i,
    input  req_flit_t lock_req_i,
    input  logic      lock_rsp_valid_i,
    input  rsp_flit_t lock_rsp_i,
    output logic      req_space_o,
    output logic      rsp_space_o,

    // deferred senders, in falling priority
    input  logic      defer_req_valid_i,
    input  req_flit_t defer_req_i,
    output logic      defer_req_taken_o,
    input  logic      purge_valid_i,
    input  req_flit_t purge_i,
    output logic      purge_taken_o,
    input  logic      stat_valid_i,
    input  req_flit_t stat_i,
    output logic      stat_taken_o,
    input  logic      defer_rsp_valid_i,
    input  rsp_flit_t defer_rsp_i,
    output logic      defer_rsp_taken_o,

    // injection of an ACQ
    output logic             acq_sent_o,
    output logic [NextW-1:0] acq_sent_index_o,

    // network side
    output logic      req_valid_o,
    input  logic      req_ready_i,
    output req_flit_t req_o,
    output logic      rsp_out_valid_o,
    input  logic      rsp_out_ready_i,
    output rsp_flit_t rsp_out_o,
    input  logic      fwd_valid_i,
    output logic      fwd_ready_o,
    input  fwd_flit_t fwd_i,
    input  logic      rsp_in_valid_i,
    output logic      rsp_in_ready_o,
    input  rsp_flit_t rsp_in_i,

    // receive dispatch
    output logic      next_fwd_valid_o,
    output fwd_flit_t next_fwd_o,
    output logic      next_rsp_valid_o,
    output logic      window_rsp_valid_o,
    output rsp_flit_t rsp_o,
    output logic      purge_done_o,

    // wake-one answers to windows that are gone, returned to their home
    input  logic stale_wake_i,
    output logic wake_busy_o
);

  // One entry per window is enough, because a window has at most one WAIT from
  // before a tile reset and the recovery sequence waits for this queue to drain.
  localparam int unsigned WakeDepth = NumWindows;

  typedef struct packed {
    logic [TagW-1:0] tag;
    cmg_wake_info_t  info;
  } wake_t;

  typedef struct packed {
    logic      send;
    req_flit_t flit;
  } req_entry_t;

  logic       wake_valid;
  logic       wake_taken;
  logic       wake_room;
  wake_t      wake_in;
  wake_t      wake_head;
  req_flit_t  wake_req;

  logic       req_push;
  req_entry_t req_push_data;
  logic       req_head_valid;
  logic       req_pop;
  req_entry_t req_head;
  logic       rsp_push;
  rsp_flit_t  rsp_push_data;

  // request class, launches first and STAT last
  // Whether a launch sends is known late in the cycle, so every launch beat writes an entry,
  // and one that sends nothing is dropped at the head.
  always_comb begin
    defer_req_taken_o = 1'b0;
    wake_taken = 1'b0;
    purge_taken_o = 1'b0;
    stat_taken_o = 1'b0;
    req_push = 1'b1;
    req_push_data.send = 1'b1;
    if (launch_i) begin
      req_push_data.send = window_req_valid_i || lock_req_valid_i;
      req_push_data.flit = window_req_valid_i ? window_req_i : lock_req_i;
    end else if (defer_req_valid_i) begin
      req_push_data.flit = defer_req_i;
      defer_req_taken_o  = req_space_o;
    end else if (wake_valid) begin
      req_push_data.flit = wake_req;
      wake_taken = req_space_o;
    end else if (purge_valid_i) begin
      req_push_data.flit = purge_i;
      purge_taken_o = req_space_o;
    end else begin
      req_push_data.flit = stat_i;
      stat_taken_o = req_space_o && stat_valid_i;
      req_push = stat_valid_i;
    end
    req_push = req_push && req_space_o;
  end

  // response class
  always_comb begin
    defer_rsp_taken_o = 1'b0;
    if (lock_rsp_valid_i) begin
      rsp_push = rsp_space_o;
      rsp_push_data = lock_rsp_i;
    end else begin
      rsp_push = defer_rsp_valid_i && rsp_space_o;
      rsp_push_data = defer_rsp_i;
      defer_rsp_taken_o = rsp_push;
    end
  end

  cmg_fifo #(
      .Depth (ReqDepth),
      .data_t(req_entry_t)
  ) u_req_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_push),
      .in_ready_o (req_space_o),
      .in_data_i  (req_push_data),
      .out_valid_o(req_head_valid),
      .out_ready_i(req_pop),
      .out_data_o (req_head),
      .count_o    ()
  );

  assign req_valid_o = req_head_valid && req_head.send;
  assign req_o = req_head.flit;
  assign req_pop = req_head_valid && (!req_head.send || req_ready_i);

  cmg_fifo #(
      .Depth (RspDepth),
      .data_t(rsp_flit_t)
  ) u_rsp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_push),
      .in_ready_o (rsp_space_o),
      .in_data_i  (rsp_push_data),
      .out_valid_o(rsp_out_valid_o),
      .out_ready_i(rsp_out_ready_i),
      .out_data_o (rsp_out_o),
      .count_o    ()
  );

  // wake returns
  assign wake_in.tag  = rsp_in_i.hdr.tag;
  // the wake info sits at the bottom of the response data, the last payload field
  assign wake_in.info = cmg_wake_info_t'(rsp_in_i.payload[$bits(cmg_wake_info_t)-1:0]);

  cmg_fifo #(
      .Depth (WakeDepth),
      .data_t(wake_t)
  ) u_wake_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (stale_wake_i),
      .in_ready_o (wake_room),
      .in_data_i  (wake_in),
      .out_valid_o(wake_valid),
      .out_ready_i(wake_taken),
      .out_data_o (wake_head),
      .count_o    ()
  );

  always_comb begin
    cmg_amo_req_t body;
    body = '0;
    body.sync_addr = wake_head.info.sync_addr;
    body.op = AmoLoad;
    body.size64 = wake_head.info.size64;
    body.wake = WakeOne;
    wake_req = '0;
    wake_req.hdr.mtype = MsgWakeReturn;
    wake_req.hdr.dst = Cfg.slice_node[cmg_sync_slice(wake_head.info.sync_addr)];
    wake_req.hdr.src = tile_id_i;
    wake_req.hdr.tag = wake_head.tag;
    wake_req.payload = body;
  end

  assign wake_busy_o = wake_valid;

  assign acq_sent_o = req_valid_o && req_ready_i && req_o.hdr.mtype == MsgAcq;
  assign acq_sent_index_o = req_o.hdr.tag[NextW-1:0];

  // receive dispatch, both inputs are always sunk
  assign fwd_ready_o = 1'b1;
  assign rsp_in_ready_o = 1'b1;
  assign next_fwd_valid_o = fwd_valid_i;
  assign next_fwd_o = fwd_i;
  assign rsp_o = rsp_in_i;
  assign next_rsp_valid_o = rsp_in_valid_i &&
      rsp_in_i.hdr.mtype inside {MsgGrant, MsgRelDone, MsgNack, MsgActiveAck};
  assign purge_done_o = rsp_in_valid_i && rsp_in_i.hdr.mtype == MsgPurgeDone;
  assign window_rsp_valid_o = rsp_in_valid_i &&
      rsp_in_i.hdr.mtype inside {MsgAmoRsp, MsgWaitRsp, MsgRangeRsp, MsgBarrierRsp, MsgErrRsp};

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_wake_i |-> wake_room)
  else $error("more stale wake-ones than windows");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(window_req_valid_i && lock_req_valid_i))
  else $error("two launches in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_req_valid_i || lock_req_valid_i |-> launch_i && req_space_o)
  else $error("request launch without a launch beat or queue space");

  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_i |-> req_space_o)
  else $error("launch beat without request queue space");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_rsp_valid_i |-> rsp_space_o)
  else $error("handoff GRANT launch without queue space");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_valid_i |-> fwd_i.hdr.mtype inside {MsgFwd, MsgCount})
  else $error("forward class carries %s", fwd_i.hdr.mtype.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_in_valid_i |-> next_rsp_valid_o || purge_done_o || window_rsp_valid_o)
  else $error("response type %s has no receiver", rsp_in_i.hdr.mtype.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> cmg_msg_class(
      req_o.hdr.mtype
  ) == ClassReq)
  else $error("request queue carries %s", req_o.hdr.mtype.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_out_valid_o |-> rsp_out_o.hdr.mtype == MsgGrant)
  else $error("response output carries %s", rsp_out_o.hdr.mtype.name());
`endif

endmodule
