module cmg_slice #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type req_flit_t = cmg_pkg::cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_pkg::cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                      [cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                node_i,
    input  cmg_pkg::cmg_csr_cfg_t                             csr_cfg_i,
    input  logic                                              req_valid_i,
    output logic                                              req_ready_o,
    input  req_flit_t                                         req_i,
    output logic                                              fwd_valid_o,
    input  logic                                              fwd_ready_i,
    output fwd_flit_t                                         fwd_o,
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output rsp_flit_t                                         rsp_o,
    output cmg_pkg::cmg_slice_event_t                         event_o,
    output logic                                              init_done_o,
    output logic                                              err_valid_o,
    input  logic                                              err_ready_i,
    output cmg_pkg::cmg_err_rec_t                             err_o
);

  import cmg_pkg::*;

  // unit input queues
  localparam int unsigned QueueQlock = 0;
  localparam int unsigned QueueLocal = 1;
  localparam int unsigned NumQueues = 2;
  localparam int unsigned QlockDepth = 4;
  localparam int unsigned LocalDepth = 2;

  // purge, response and error sources
  localparam int unsigned NumPurgeUnits = 1;
  localparam int unsigned NumRspSources = 2;
  localparam int unsigned ErrDepth = 4;
  localparam int unsigned ErrDropW = 8;

  // dispatch by message type
  logic [NumQueues-1:0] target;
  logic [NumQueues-1:0] queue_ready;
  logic [NumQueues-1:0] queue_push;

  always_comb begin
    target = '0;
    unique case (req_i.hdr.mtype)
      MsgAcq, MsgRel, MsgStat: begin
        target[QueueQlock] = 1'b1;
      end
      MsgPurge: begin
        target[QueueQlock] = 1'b1;
        target[QueueLocal] = 1'b1;
      end
      default: begin
        target[QueueLocal] = 1'b1;
      end
    endcase
  end

  // a PURGE enters every queue in the same cycle
  assign req_ready_o = &(~target | queue_ready);
  assign queue_push  = req_valid_i && req_ready_o ? target : '0;

  // queue-lock home
  logic         qlock_valid;
  logic         qlock_ready;
  req_flit_t    qlock_req;
  logic         qlock_rsp_valid;
  logic         qlock_rsp_ready;
  rsp_flit_t    qlock_rsp;
  logic         qlock_purge_done;
  logic         qlock_err_valid;
  cmg_err_rec_t qlock_err;

  cmg_fifo #(
      .Depth (QlockDepth),
      .data_t(req_flit_t)
  ) u_qlock_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push[QueueQlock]),
      .in_ready_o (queue_ready[QueueQlock]),
      .in_data_i  (req_i),
      .out_valid_o(qlock_valid),
      .out_ready_i(qlock_ready),
      .out_data_o (qlock_req),
      .count_o    ()
  );

  cmg_qlock_home #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .fwd_flit_t(fwd_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_qlock_home (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slice_id_i  (slice_id_i),
      .node_i      (node_i),
      .req_valid_i (qlock_valid),
      .req_ready_o (qlock_ready),
      .req_i       (qlock_req),
      .fwd_valid_o (fwd_valid_o),
      .fwd_ready_i (fwd_ready_i),
      .fwd_o       (fwd_o),
      .rsp_valid_o (qlock_rsp_valid),
      .rsp_ready_i (qlock_rsp_ready),
      .rsp_o       (qlock_rsp),
      .purge_done_o(qlock_purge_done),
      .event_o     (event_o),
      .init_done_o (init_done_o),
      .err_valid_o (qlock_err_valid),
      .err_o       (qlock_err)
  );

  // requests for absent units and PURGE completion
  logic      local_valid;
  logic      local_ready;
  req_flit_t local_req;
  logic      local_rsp_valid;
  logic      local_rsp_ready;
  rsp_flit_t local_rsp;
  logic      purge_done      [NumPurgeUnits];

  assign purge_done[0] = qlock_purge_done;

  cmg_fifo #(
      .Depth (LocalDepth),
      .data_t(req_flit_t)
  ) u_local_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push[QueueLocal]),
      .in_ready_o (queue_ready[QueueLocal]),
      .in_data_i  (req_i),
      .out_valid_o(local_valid),
      .out_ready_i(local_ready),
      .out_data_o (local_req),
      .count_o    ()
  );

  cmg_slice_local #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t),
      .NumUnits  (NumPurgeUnits)
  ) u_local (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .node_i      (node_i),
      .req_valid_i (local_valid),
      .req_ready_o (local_ready),
      .req_i       (local_req),
      .purge_done_i(purge_done),
      .rsp_valid_o (local_rsp_valid),
      .rsp_ready_i (local_rsp_ready),
      .rsp_o       (local_rsp)
  );

  // response merge
  logic      rsp_source_valid[NumRspSources];
  logic      rsp_source_ready[NumRspSources];
  rsp_flit_t rsp_source      [NumRspSources];

  assign rsp_source_valid[0] = qlock_rsp_valid;
  assign rsp_source[0] = qlock_rsp;
  assign qlock_rsp_ready = rsp_source_ready[0];
  assign rsp_source_valid[1] = local_rsp_valid;
  assign rsp_source[1] = local_rsp;
  assign local_rsp_ready = rsp_source_ready[1];

  cmg_slice_merge #(
      .NumInputs(NumRspSources),
      .flit_t   (rsp_flit_t)
  ) u_rsp_merge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rsp_source_valid),
      .ready_o(rsp_source_ready),
      .flit_i (rsp_source),
      .valid_o(rsp_valid_o),
      .ready_i(rsp_ready_i),
      .flit_o (rsp_o)
  );

  // error records, dropped and counted when the queue is full
  logic                err_room;
  logic [ErrDropW-1:0] err_dropped_q;

  // a record that meets a full queue is dropped and counted, never held
  cmg_fifo #(
      .Depth (ErrDepth),
      .data_t(cmg_err_rec_t)
  ) u_err_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (qlock_err_valid && err_room),
      .in_ready_o (err_room),
      .in_data_i  (qlock_err),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_ready_i),
      .out_data_o (err_o),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_dropped_q <= '0;
    end else if (qlock_err_valid && !err_room && err_dropped_q != '1) begin
      err_dropped_q <= err_dropped_q + 1'b1;
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("request withdrawn or changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> target != '0)
  else $error("request has no unit queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_o |-> !qlock_ready)
  else $error("queue-lock request taken before the sweep ended");
`endif

endmodule
