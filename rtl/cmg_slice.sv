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
    output logic                                              mem_init_done_o,
    output logic                                              ecc_used_o,
    output logic                                              err_valid_o,
    input  logic                                              err_ready_i,
    output cmg_pkg::cmg_err_rec_t                             err_o,
    output logic                      [                  1:0] err_drop_o
);

  import cmg_pkg::*;

  // unit input queues
  localparam int unsigned QueueQlock = 0;
  localparam int unsigned QueueRange = 1;
  localparam int unsigned QueueAmo = 2;
  localparam int unsigned QueueBarrier = 3;
  localparam int unsigned QueueLocal = 4;
  localparam int unsigned NumQueues = 5;
  localparam int unsigned QlockDepth = 4;
  localparam int unsigned UnitDepth = 2;

  // purge, response and error sources
  localparam int unsigned NumUnits = 5;
  localparam int unsigned NumRspSources = 6;
  localparam int unsigned NumErrSources = 3;
  localparam int unsigned ErrDepth = 4;

  // dispatch by message type
  logic      [NumQueues-1:0] target;
  logic      [NumQueues-1:0] queue_ready;
  logic      [NumQueues-1:0] queue_push;
  logic      [NumQueues-1:0] unit_valid;
  logic      [NumQueues-1:0] unit_ready;
  req_flit_t                 unit_req     [NumQueues];

  always_comb begin
    target = '0;
    unique case (req_i.hdr.mtype)
      MsgAcq, MsgRel, MsgStat: begin
        target[QueueQlock] = 1'b1;
      end
      MsgRangeItem, MsgRangeBegin, MsgRangeEnd: begin
        target[QueueRange] = 1'b1;
      end
      MsgAmo, MsgWait, MsgWakeReturn: begin
        target[QueueAmo] = 1'b1;
      end
      MsgBarrier: begin
        target[QueueBarrier] = 1'b1;
      end
      MsgPurge: begin
        target = '1;
      end
      default: begin
        target[QueueLocal] = 1'b1;
      end
    endcase
  end

  // a PURGE enters every queue in the same cycle
  assign req_ready_o = &(~target | queue_ready);
  assign queue_push  = req_valid_i && req_ready_o ? target : '0;

  for (genvar queue = 0; queue < NumQueues; queue++) begin : gen_queue
    cmg_fifo #(
        .Depth (queue == QueueQlock ? QlockDepth : UnitDepth),
        .data_t(req_flit_t)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (queue_push[queue]),
        .in_ready_o (queue_ready[queue]),
        .in_data_i  (req_i),
        .out_valid_o(unit_valid[queue]),
        .out_ready_i(unit_ready[queue]),
        .out_data_o (unit_req[queue]),
        .count_o    ()
    );
  end

  // answers, completions and events of the units
  logic             rsp_source_valid[NumRspSources];
  logic             rsp_source_ready[NumRspSources];
  rsp_flit_t        rsp_source      [NumRspSources];
  logic             purge_done      [NumUnits];
  cmg_slice_event_t unit_event      [NumUnits];
  logic             err_source_valid[NumErrSources];
  cmg_err_rec_t     err_source      [NumErrSources];

  // queue-lock home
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
      .req_valid_i (unit_valid[QueueQlock]),
      .req_ready_o (unit_ready[QueueQlock]),
      .req_i       (unit_req[QueueQlock]),
      .fwd_valid_o (fwd_valid_o),
      .fwd_ready_i (fwd_ready_i),
      .fwd_o       (fwd_o),
      .rsp_valid_o (rsp_source_valid[0]),
      .rsp_ready_i (rsp_source_ready[0]),
      .rsp_o       (rsp_source[0]),
      .purge_done_o(purge_done[0]),
      .event_o     (unit_event[0]),
      .init_done_o (init_done_o),
      .err_valid_o (err_source_valid[0]),
      .err_o       (err_source[0])
  );

  // range home
  cmg_range_home #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_range_home (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slice_id_i  (slice_id_i),
      .node_i      (node_i),
      .req_valid_i (unit_valid[QueueRange]),
      .req_ready_o (unit_ready[QueueRange]),
      .req_i       (unit_req[QueueRange]),
      .rsp_valid_o (rsp_source_valid[1]),
      .rsp_ready_i (rsp_source_ready[1]),
      .rsp_o       (rsp_source[1]),
      .purge_done_o(purge_done[1]),
      .event_o     (unit_event[1])
  );

  // AMO unit and waiter
  logic         wait_op_valid;
  cmg_wait_op_t wait_op;
  logic         wait_room;

  cmg_amo_unit #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_amo_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slice_id_i     (slice_id_i),
      .node_i         (node_i),
      .req_valid_i    (unit_valid[QueueAmo]),
      .req_ready_o    (unit_ready[QueueAmo]),
      .req_i          (unit_req[QueueAmo]),
      .rsp_valid_o    (rsp_source_valid[2]),
      .rsp_ready_i    (rsp_source_ready[2]),
      .rsp_o          (rsp_source[2]),
      .purge_done_o   (purge_done[2]),
      .event_o        (unit_event[2]),
      .csr_cfg_i      (csr_cfg_i),
      .ecc_used_o     (ecc_used_o),
      .init_done_o    (mem_init_done_o),
      .wait_op_valid_o(wait_op_valid),
      .wait_op_o      (wait_op),
      .wait_room_i    (wait_room),
      .err_valid_o    (err_source_valid[1]),
      .err_o          (err_source[1])
  );

  cmg_waiter #(
      .Cfg       (Cfg),
      .rsp_flit_t(rsp_flit_t)
  ) u_waiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slice_id_i     (slice_id_i),
      .node_i         (node_i),
      .wait_op_valid_i(wait_op_valid),
      .wait_op_i      (wait_op),
      .wait_room_o    (wait_room),
      .rsp_valid_o    (rsp_source_valid[3]),
      .rsp_ready_i    (rsp_source_ready[3]),
      .rsp_o          (rsp_source[3]),
      .purge_done_o   (purge_done[3]),
      .event_o        (unit_event[3]),
      .err_valid_o    (err_source_valid[2]),
      .err_o          (err_source[2])
  );

  // barrier unit
  cmg_barrier #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_barrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slice_id_i  (slice_id_i),
      .node_i      (node_i),
      .req_valid_i (unit_valid[QueueBarrier]),
      .req_ready_o (unit_ready[QueueBarrier]),
      .req_i       (unit_req[QueueBarrier]),
      .rsp_valid_o (rsp_source_valid[4]),
      .rsp_ready_i (rsp_source_ready[4]),
      .rsp_o       (rsp_source[4]),
      .purge_done_o(purge_done[4]),
      .event_o     (unit_event[4])
  );

  // PURGE completion and stray requests
  cmg_slice_local #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t),
      .NumUnits  (NumUnits)
  ) u_local (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .node_i      (node_i),
      .req_valid_i (unit_valid[QueueLocal]),
      .req_ready_o (unit_ready[QueueLocal]),
      .req_i       (unit_req[QueueLocal]),
      .purge_done_i(purge_done),
      .rsp_valid_o (rsp_source_valid[5]),
      .rsp_ready_i (rsp_source_ready[5]),
      .rsp_o       (rsp_source[5])
  );

  // response merge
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

  // events, each unit driving only its own fields
  cmg_slice_event_t event_any;
  cmg_slice_event_t event_q;

  always_comb begin
    event_any = '0;
    for (int unsigned unit = 0; unit < NumUnits; unit++) begin
      event_any = event_any | unit_event[unit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_any;
    end
  end

  assign event_o = event_q;

  // error records
  cmg_slice_errors #(
      .NumSources(NumErrSources),
      .Depth     (ErrDepth)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .err_valid_i(err_source_valid),
      .err_i      (err_source),
      .err_valid_o(err_valid_o),
      .err_ready_i(err_ready_i),
      .err_o      (err_o),
      .drop_o     (err_drop_o)
  );

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("request withdrawn or changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> target != '0)
  else $error("request has no unit queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_o |-> !unit_ready[QueueQlock])
  else $error("queue-lock request taken before the sweep ended");

  for (genvar unit = 0; unit < NumUnits; unit++) begin : gen_event_checks
    for (genvar other = unit + 1; other < NumUnits; other++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (unit_event[unit] & unit_event[other]) == '0)
      else $error("units %0d and %0d drove one event field", unit, other);
    end
  end
`endif

endmodule
