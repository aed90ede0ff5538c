module cmg_slice #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type req_flit_t = cmg_pkg::cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_pkg::cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t,
    parameter type chi_req_flit_t = cmg_chi_pkg::cmg_chi_req_flit_t,
    parameter type chi_rsp_flit_t = cmg_chi_pkg::cmg_chi_rsp_flit_t,
    parameter type chi_dat_flit_t = cmg_chi_pkg::cmg_chi_dat_flit_t
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    run_i,
    input  logic                      [      cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                      node_i,
    input  cmg_pkg::cmg_csr_cfg_t                                   csr_cfg_i,
    input  logic                                                    req_valid_i,
    output logic                                                    req_ready_o,
    input  req_flit_t                                               req_i,
    output logic                                                    fwd_valid_o,
    input  logic                                                    fwd_ready_i,
    output fwd_flit_t                                               fwd_o,
    output logic                                                    rsp_valid_o,
    input  logic                                                    rsp_ready_i,
    output rsp_flit_t                                               rsp_o,
    output cmg_pkg::cmg_slice_event_t                               event_o,
    output logic                                                    init_done_o,
    output logic                                                    mem_init_done_o,
    output logic                                                    ecc_used_o,
    output logic                                                    err_valid_o,
    input  logic                                                    err_ready_i,
    output cmg_pkg::cmg_err_rec_t                                   err_o,
    output logic                      [    cmg_pkg::SliceDropW-1:0] err_drop_o,
    // CHI completer port
    input  logic                                                    chi_rst_ni,
    input  logic                                                    chi_run_i,
    input  logic                      [cmg_chi_pkg::ChiNodeIdW-1:0] chi_node_id_i,
    input  logic                                                    chi_rxreq_flitpend_i,
    input  logic                                                    chi_rxreq_flitv_i,
    input  chi_req_flit_t                                           chi_rxreq_flit_i,
    output logic                                                    chi_rxreq_lcrdv_o,
    input  logic                                                    chi_rxdat_flitpend_i,
    input  logic                                                    chi_rxdat_flitv_i,
    input  chi_dat_flit_t                                           chi_rxdat_flit_i,
    output logic                                                    chi_rxdat_lcrdv_o,
    output logic                                                    chi_txrsp_flitpend_o,
    output logic                                                    chi_txrsp_flitv_o,
    output chi_rsp_flit_t                                           chi_txrsp_flit_o,
    input  logic                                                    chi_txrsp_lcrdv_i,
    output logic                                                    chi_txdat_flitpend_o,
    output logic                                                    chi_txdat_flitv_o,
    output chi_dat_flit_t                                           chi_txdat_flit_o,
    input  logic                                                    chi_txdat_lcrdv_i,
    input  logic                                                    chi_rxlinkactivereq_i,
    output logic                                                    chi_rxlinkactiveack_o,
    output logic                                                    chi_txlinkactivereq_o,
    input  logic                                                    chi_txlinkactiveack_i,
    input  logic                                                    chi_rxsactive_i,
    output logic                                                    chi_txsactive_o
);

  import cmg_pkg::*;

  // purge, response and error sources
  localparam int unsigned NumUnits = 5;
  localparam int unsigned NumEventSources = NumUnits + 1;
  localparam int unsigned NumRspSources = 6;
  localparam int unsigned NumErrSources = 4;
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
  logic             rsp_source_valid[  NumRspSources];
  logic             rsp_source_ready[  NumRspSources];
  rsp_flit_t        rsp_source      [  NumRspSources];
  logic             purge_done      [       NumUnits];
  cmg_slice_event_t unit_event      [NumEventSources];
  logic             err_source_valid[  NumErrSources];
  cmg_err_rec_t     err_source      [  NumErrSources];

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
  logic                          wait_op_valid;
  cmg_wait_op_t                  wait_op;
  logic                          wait_room;
  cmg_amo_req_t                  amo_payload;
  cmg_amo_pkg::cmg_amo_in_t      mesh_amo;
  logic                          chi_amo_valid;
  logic                          chi_amo_ready;
  cmg_chi_pkg::cmg_amo_in_t      chi_amo;
  logic                          unit_valid;
  logic                          unit_ready;
  cmg_amo_pkg::cmg_amo_in_t      unit_in;
  logic                          chi_ans_valid;
  cmg_amo_pkg::cmg_amo_chi_ans_t chi_ans;
  logic                          chi_amo_idle;
  logic                          chi_log_valid;
  cmg_chi_pkg::cmg_chi_log_t     chi_log;
  logic                          chi_err;

  // The AMO unit and its input arbiter face the CHI port, which keeps running through
  // rst_ni, so they are cleared synchronously by run_i and take the asynchronous reset
  // only while the port is in reset too.
  logic                          joint_rst_n;

  assign joint_rst_n = rst_ni || chi_rst_ni;

  assign amo_payload = cmg_amo_req_t'(amo_req.payload);

  always_comb begin
    mesh_amo = '0;
    mesh_amo.source = cmg_amo_pkg::SourceMesh;
    mesh_amo.mtype = amo_req.hdr.mtype;
    mesh_amo.src = amo_req.hdr.src;
    mesh_amo.tag = amo_req.hdr.tag;
    mesh_amo.sync_addr = amo_payload.sync_addr;
    mesh_amo.op = amo_payload.op;
    mesh_amo.size64 = amo_payload.size64;
    mesh_amo.wake = amo_payload.wake;
    mesh_amo.operand = amo_payload.operand;
    mesh_amo.compare = amo_payload.compare;
  end

  // mesh and CHI port into the AMO unit
  cmg_slice_amo_arb u_amo_arb (
      .clk_i          (clk_i),
      .rst_ni         (joint_rst_n),
      .run_i          (run_i),
      .mesh_valid_i   (amo_valid),
      .mesh_ready_o   (amo_ready),
      .mesh_i         (mesh_amo),
      .chi_valid_i    (chi_amo_valid),
      .chi_ready_o    (chi_amo_ready),
      .chi_i          (chi_amo),
      .unit_valid_o   (unit_valid),
      .unit_ready_i   (unit_ready),
      .unit_o         (unit_in),
      .chi_ans_valid_i(chi_ans_valid),
      .chi_idle_o     (chi_amo_idle)
  );

  cmg_amo_unit #(
      .Cfg       (Cfg),
      .rsp_flit_t(rsp_flit_t)
  ) u_amo_unit (
      .clk_i          (clk_i),
      .rst_ni         (joint_rst_n),
      .run_i          (run_i),
      .slice_id_i     (slice_id_i),
      .node_i         (node_i),
      .req_valid_i    (unit_valid),
      .req_ready_o    (unit_ready),
      .req_i          (unit_in),
      .rsp_valid_o    (rsp_source_valid[2]),
      .rsp_ready_i    (rsp_source_ready[2]),
      .rsp_o          (rsp_source[2]),
      .chi_ans_valid_o(chi_ans_valid),
      .chi_ans_o      (chi_ans),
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

  cmg_chi_port_top #(
      .Cfg       (Cfg),
      .req_flit_t(chi_req_flit_t),
      .rsp_flit_t(chi_rsp_flit_t),
      .dat_flit_t(chi_dat_flit_t),
      .amo_in_t  (cmg_chi_pkg::cmg_amo_in_t),
      .ans_t     (cmg_chi_pkg::cmg_chi_ans_t)
  ) u_chi_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .chi_rst_ni           (chi_rst_ni),
      .chi_run_i            (chi_run_i),
      .chi_node_id_i        (chi_node_id_i),
      .slice_i              (cmg_chi_pkg::ChiSliceW'(slice_id_i)),
      .chi_rxreq_flitpend_i (chi_rxreq_flitpend_i),
      .chi_rxreq_flitv_i    (chi_rxreq_flitv_i),
      .chi_rxreq_flit_i     (chi_rxreq_flit_i),
      .chi_rxreq_lcrdv_o    (chi_rxreq_lcrdv_o),
      .chi_rxdat_flitpend_i (chi_rxdat_flitpend_i),
      .chi_rxdat_flitv_i    (chi_rxdat_flitv_i),
      .chi_rxdat_flit_i     (chi_rxdat_flit_i),
      .chi_rxdat_lcrdv_o    (chi_rxdat_lcrdv_o),
      .chi_txrsp_flitpend_o (chi_txrsp_flitpend_o),
      .chi_txrsp_flitv_o    (chi_txrsp_flitv_o),
      .chi_txrsp_flit_o     (chi_txrsp_flit_o),
      .chi_txrsp_lcrdv_i    (chi_txrsp_lcrdv_i),
      .chi_txdat_flitpend_o (chi_txdat_flitpend_o),
      .chi_txdat_flitv_o    (chi_txdat_flitv_o),
      .chi_txdat_flit_o     (chi_txdat_flit_o),
      .chi_txdat_lcrdv_i    (chi_txdat_lcrdv_i),
      .chi_rxlinkactivereq_i(chi_rxlinkactivereq_i),
      .chi_rxlinkactiveack_o(chi_rxlinkactiveack_o),
      .chi_txlinkactivereq_o(chi_txlinkactivereq_o),
      .chi_txlinkactiveack_i(chi_txlinkactiveack_i),
      .chi_rxsactive_i      (chi_rxsactive_i),
      .chi_txsactive_o      (chi_txsactive_o),
      .amo_valid_o          (chi_amo_valid),
      .amo_ready_i          (chi_amo_ready),
      .amo_o                (chi_amo),
      .chi_ans_valid_i      (chi_ans_valid),
      .chi_ans_i            (cmg_chi_pkg::cmg_chi_ans_t'(chi_ans)),
      .chi_amo_idle_i       (chi_amo_idle),
      .init_done_i          (mem_init_done_o),
      .log_valid_o          (chi_log_valid),
      .log_o                (chi_log),
      .chi_err_o            (chi_err)
  );

  // refusal records and error strobes of the port
  always_comb begin
    err_source_valid[3] = chi_log_valid;
    err_source[3] = '0;
    err_source[3].code = ErrChiRefused;
    err_source[3].slice = slice_id_i;
    err_source[3].addr = LockAddrW'(chi_log);
  end

  always_comb begin
    unit_event[NumUnits] = '0;
    unit_event[NumUnits].chi_err = chi_err;
  end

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
      .NumUnits(NumEventSources)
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

  // the port's records and strobes move only at a clock edge
  realtime edge_time;

  initial begin
    forever begin
      @(posedge clk_i);
      edge_time = $realtime;
    end
  end

  always @(chi_log_valid or chi_log or chi_err) begin
    if (joint_rst_n && $realtime != edge_time) begin
      $error("CHI port record or strobe changed between clock edges");
    end
  end
`endif

endmodule
