module cmg_slice #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type req_flit_t = cmg_pkg::cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_pkg::cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                      [  cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                  node_i,
    input  cmg_pkg::cmg_csr_cfg_t                               csr_cfg_i,
    input  logic                                                req_valid_i,
    output logic                                                req_ready_o,
    input  req_flit_t                                           req_i,
    output logic                                                fwd_valid_o,
    input  logic                                                fwd_ready_i,
    output fwd_flit_t                                           fwd_o,
    output logic                                                rsp_valid_o,
    input  logic                                                rsp_ready_i,
    output rsp_flit_t                                           rsp_o,
    output cmg_pkg::cmg_slice_event_t                           event_o,
    output logic                                                init_done_o,
    output logic                                                mem_init_done_o,
    output logic                                                ecc_used_o,
    output logic                                                err_valid_o,
    input  logic                                                err_ready_i,
    output cmg_pkg::cmg_err_rec_t                               err_o,
    output logic                      [cmg_pkg::SliceDropW-1:0] err_drop_o
);

  import cmg_pkg::*;

  // purge, response and error sources
  localparam int unsigned NumUnits = 5;
  localparam int unsigned NumRspSources = 6;
  localparam int unsigned NumErrSources = 3;
  localparam int unsigned ErrDepth = 4;

  // dispatch by message type
  logic      qlock_valid;
  logic      qlock_ready;
  req_flit_t qlock_req;
  logic      range_valid;
  logic      range_ready;
  req_flit_t range_req;
  logic      amo_valid;
  logic      amo_ready;
  req_flit_t amo_req;
  logic      barrier_valid;
  logic      barrier_ready;
  req_flit_t barrier_req;
  logic      local_valid;
  logic      local_ready;
  req_flit_t local_req;

  cmg_slice_dispatch #(
      .req_flit_t(req_flit_t)
  ) u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (req_i),
      .qlock_valid_o  (qlock_valid),
      .qlock_ready_i  (qlock_ready),
      .qlock_req_o    (qlock_req),
      .range_valid_o  (range_valid),
      .range_ready_i  (range_ready),
      .range_req_o    (range_req),
      .amo_valid_o    (amo_valid),
      .amo_ready_i    (amo_ready),
      .amo_req_o      (amo_req),
      .barrier_valid_o(barrier_valid),
      .barrier_ready_i(barrier_ready),
      .barrier_req_o  (barrier_req),
      .local_valid_o  (local_valid),
      .local_ready_i  (local_ready),
      .local_req_o    (local_req)
  );

  // answers, completions and events of the units
  logic             rsp_source_valid[NumRspSources];
  logic             rsp_source_ready[NumRspSources];
  rsp_flit_t        rsp_source      [NumRspSources];
  logic             purge_done      [     NumUnits];
  cmg_slice_event_t unit_event      [     NumUnits];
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
      .req_valid_i (qlock_valid),
      .req_ready_o (qlock_ready),
      .req_i       (qlock_req),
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
      .req_valid_i (range_valid),
      .req_ready_o (range_ready),
      .req_i       (range_req),
      .rsp_valid_o (rsp_source_valid[1]),
      .rsp_ready_i (rsp_source_ready[1]),
      .rsp_o       (rsp_source[1]),
      .purge_done_o(purge_done[1]),
      .event_o     (unit_event[1])
  );

  // AMO unit and waiter
  logic                     wait_op_valid;
  cmg_wait_op_t             wait_op;
  logic                     wait_room;
  cmg_amo_req_t             amo_payload;
  cmg_amo_pkg::cmg_amo_in_t amo_in;

  assign amo_payload = cmg_amo_req_t'(amo_req.payload);

  always_comb begin
    amo_in = '0;
    amo_in.source = cmg_amo_pkg::SourceMesh;
    amo_in.mtype = amo_req.hdr.mtype;
    amo_in.src = amo_req.hdr.src;
    amo_in.tag = amo_req.hdr.tag;
    amo_in.sync_addr = amo_payload.sync_addr;
    amo_in.op = amo_payload.op;
    amo_in.size64 = amo_payload.size64;
    amo_in.wake = amo_payload.wake;
    amo_in.operand = amo_payload.operand;
    amo_in.compare = amo_payload.compare;
  end

  cmg_amo_unit #(
      .Cfg       (Cfg),
      .rsp_flit_t(rsp_flit_t)
  ) u_amo_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slice_id_i     (slice_id_i),
      .node_i         (node_i),
      .req_valid_i    (amo_valid),
      .req_ready_o    (amo_ready),
      .req_i          (amo_in),
      .rsp_valid_o    (rsp_source_valid[2]),
      .rsp_ready_i    (rsp_source_ready[2]),
      .rsp_o          (rsp_source[2]),
      .chi_ans_valid_o(),
      .chi_ans_o      (),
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
      .req_valid_i (barrier_valid),
      .req_ready_o (barrier_ready),
      .req_i       (barrier_req),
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
      .req_valid_i (local_valid),
      .req_ready_o (local_ready),
      .req_i       (local_req),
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

  // events
  cmg_slice_events #(
      .NumUnits(NumUnits)
  ) u_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .unit_event_i(unit_event),
      .event_o     (event_o)
  );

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_o |-> !qlock_ready)
  else $error("queue-lock request taken before the sweep ended");
`endif

endmodule
