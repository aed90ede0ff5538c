module cmg_noc_ni
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter bit HasSlice = 1'b0,
    parameter type req_flit_t = cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_rsp_flit_t
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        agent_req_valid_i,
    output logic        agent_req_ready_o,
    input  req_flit_t   agent_req_i,
    input  logic        agent_rsp_valid_i,
    output logic        agent_rsp_ready_o,
    input  rsp_flit_t   agent_rsp_i,
    output logic        agent_fwd_valid_o,
    input  logic        agent_fwd_ready_i,
    output fwd_flit_t   agent_fwd_o,
    output logic        agent_rsp_valid_o,
    input  logic        agent_rsp_ready_i,
    output rsp_flit_t   agent_rsp_o,
    output logic        slice_req_valid_o,
    input  logic        slice_req_ready_i,
    output req_flit_t   slice_req_o,
    input  logic        slice_fwd_valid_i,
    output logic        slice_fwd_ready_o,
    input  fwd_flit_t   slice_fwd_i,
    input  logic        slice_rsp_valid_i,
    output logic        slice_rsp_ready_o,
    input  rsp_flit_t   slice_rsp_i,
    output cmg_link_t   link_o,
    input  cmg_credit_t credit_i,
    input  cmg_link_t   link_i,
    output cmg_credit_t credit_o
);

  localparam int unsigned CreditW = $clog2(Cfg.vc_depth + 1);
  localparam logic [CreditW-1:0] FullCredit = CreditW'(Cfg.vc_depth);
  localparam int unsigned NumRspSources = 2;
  localparam int unsigned RspFromAgent = 0;
  localparam int unsigned RspFromSlice = 1;

  logic        [      CreditW-1:0] credit_q        [NumClasses];
  logic        [   NumClasses-1:0] credit_ready;
  logic                            slice_fwd_valid;
  logic                            slice_rsp_valid;
  logic        [NumRspSources-1:0] rsp_request;
  logic        [NumRspSources-1:0] rsp_pick;
  rsp_flit_t                       rsp_flit;
  logic        [   NumClasses-1:0] class_request;
  logic        [   NumClasses-1:0] class_grant;
  cmg_class_e                      send_vc;
  cmg_flit_t                       send_flit;
  logic        [   NumClasses-1:0] arrive;
  logic                            req_leave;
  cmg_credit_t                     credit_return_q;

  // slice streams exist only at home nodes
  assign slice_fwd_valid = HasSlice && slice_fwd_valid_i;
  assign slice_rsp_valid = HasSlice && slice_rsp_valid_i;

  // agent and slice responses take turns
  assign rsp_request[RspFromAgent] = agent_rsp_valid_i;
  assign rsp_request[RspFromSlice] = slice_rsp_valid;

  cmg_noc_rr_arb #(
      .NumReq(NumRspSources)
  ) u_rsp_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rsp_request),
      .accept_i(class_grant[ClassRsp]),
      .grant_o (rsp_pick)
  );

  assign rsp_flit = rsp_pick[RspFromSlice] ? slice_rsp_i : agent_rsp_i;

  // one class per cycle onto the link, only with a credit
  always_comb begin
    for (int unsigned vc = 0; vc < NumClasses; vc++) begin
      credit_ready[vc] = credit_q[vc] != '0;
    end
  end

  assign class_request[ClassReq] = agent_req_valid_i && credit_ready[ClassReq];
  assign class_request[ClassFwd] = slice_fwd_valid && credit_ready[ClassFwd];
  assign class_request[ClassRsp] = (rsp_request != '0) && credit_ready[ClassRsp];

  cmg_noc_rr_arb #(
      .NumReq(NumClasses)
  ) u_class_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (class_request),
      .accept_i(1'b1),
      .grant_o (class_grant)
  );

  assign agent_req_ready_o = class_grant[ClassReq];
  assign slice_fwd_ready_o = class_grant[ClassFwd];
  assign agent_rsp_ready_o = class_grant[ClassRsp] && rsp_pick[RspFromAgent];
  assign slice_rsp_ready_o = class_grant[ClassRsp] && rsp_pick[RspFromSlice];

  always_comb begin
    send_vc   = ClassReq;
    send_flit = '0;
    if (class_grant[ClassReq]) begin
      send_flit = send_flit | agent_req_i;
    end
    if (class_grant[ClassFwd]) begin
      send_vc   = ClassFwd;
      send_flit = send_flit | cmg_fwd_to_flit(slice_fwd_i);
    end
    if (class_grant[ClassRsp]) begin
      send_vc   = ClassRsp;
      send_flit = send_flit | cmg_rsp_to_flit(rsp_flit);
    end
  end

  // injection goes straight into the router input buffer. ready is formed from valid in the same
  // cycle, so an endpoint must raise valid without waiting for ready.
  assign link_o.valid = class_grant != '0;
  assign link_o.vc    = send_vc;
  assign link_o.flit  = send_flit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned vc = 0; vc < NumClasses; vc++) begin
        credit_q[vc] <= FullCredit;
      end
    end else begin
      for (int unsigned vc = 0; vc < NumClasses; vc++) begin
        if (class_grant[vc] && !credit_i[vc]) begin
          credit_q[vc] <= credit_q[vc] - 1'b1;
        end else if (credit_i[vc] && !class_grant[vc]) begin
          credit_q[vc] <= credit_q[vc] + 1'b1;
        end
      end
    end
  end

  // ejection
  always_comb begin
    for (int unsigned vc = 0; vc < NumClasses; vc++) begin
      arrive[vc] = link_i.valid && (link_i.vc == cmg_class_e'(vc));
    end
  end

  // forwards and responses are sunk by the agent on arrival
  assign agent_fwd_valid_o = arrive[ClassFwd];
  assign agent_fwd_o       = cmg_flit_to_fwd(link_i.flit);
  assign agent_rsp_valid_o = arrive[ClassRsp];
  assign agent_rsp_o       = cmg_flit_to_rsp(link_i.flit);

  if (HasSlice) begin : gen_slice_queue
    logic      queue_in_valid;
    logic      queue_in_ready;
    logic      queue_out_valid;
    req_flit_t queue_out;

    // an arrival bypasses the empty queue when the slice takes it at once
    assign queue_in_valid    = arrive[ClassReq] && (queue_out_valid || !slice_req_ready_i);
    assign slice_req_valid_o = queue_out_valid || arrive[ClassReq];
    assign slice_req_o       = queue_out_valid ? queue_out : link_i.flit;
    assign req_leave         = slice_req_valid_o && slice_req_ready_i;

    cmg_fifo #(
        .Depth (Cfg.vc_depth),
        .data_t(req_flit_t)
    ) u_req_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (queue_in_valid),
        .in_ready_o (queue_in_ready),
        .in_data_i  (link_i.flit),
        .out_valid_o(queue_out_valid),
        .out_ready_i(slice_req_ready_i),
        .out_data_o (queue_out),
        .count_o    ()
    );
  end else begin : gen_no_slice
    // a stray request is dropped and its credit returned so the router keeps going
    assign slice_req_valid_o = 1'b0;
    assign slice_req_o       = '0;
    assign req_leave         = arrive[ClassReq];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_return_q <= '0;
    end else begin
      credit_return_q[ClassReq] <= req_leave;
      credit_return_q[ClassFwd] <= arrive[ClassFwd];
      credit_return_q[ClassRsp] <= arrive[ClassRsp];
    end
  end

  assign credit_o = credit_return_q;

  // assertions
`ifndef SYNTHESIS
  localparam int unsigned StreamAgentReq = 0;
  localparam int unsigned StreamAgentRsp = 1;
  localparam int unsigned StreamSliceFwd = 2;
  localparam int unsigned StreamSliceRsp = 3;
  localparam int unsigned StreamSliceReq = 4;
  localparam int unsigned NumStreams = 5;

  logic       [NumStreams-1:0] stall_q;
  req_flit_t                   agent_req_q;
  rsp_flit_t                   agent_rsp_q;
  fwd_flit_t                   slice_fwd_q;
  rsp_flit_t                   slice_rsp_q;
  req_flit_t                   slice_req_q;
  cmg_class_e                  agent_req_class;
  cmg_class_e                  agent_rsp_class;
  cmg_class_e                  slice_fwd_class;
  cmg_class_e                  slice_rsp_class;
  cmg_class_e                  send_class;
  cmg_class_e                  eject_class;

  assign agent_req_class = cmg_msg_class(agent_req_i.hdr.mtype);
  assign agent_rsp_class = cmg_msg_class(agent_rsp_i.hdr.mtype);
  assign slice_fwd_class = cmg_msg_class(slice_fwd_i.hdr.mtype);
  assign slice_rsp_class = cmg_msg_class(slice_rsp_i.hdr.mtype);
  assign send_class      = cmg_msg_class(link_o.flit.hdr.mtype);
  assign eject_class     = cmg_msg_class(link_i.flit.hdr.mtype);

  // streams stalled in the previous cycle, with the payload they showed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else begin
      stall_q[StreamAgentReq] <= agent_req_valid_i && !agent_req_ready_o;
      stall_q[StreamAgentRsp] <= agent_rsp_valid_i && !agent_rsp_ready_o;
      stall_q[StreamSliceFwd] <= slice_fwd_valid && !slice_fwd_ready_o;
      stall_q[StreamSliceRsp] <= slice_rsp_valid && !slice_rsp_ready_o;
      stall_q[StreamSliceReq] <= slice_req_valid_o && !slice_req_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    agent_req_q <= agent_req_i;
    agent_rsp_q <= agent_rsp_i;
    slice_fwd_q <= slice_fwd_i;
    slice_rsp_q <= slice_rsp_i;
    slice_req_q <= slice_req_o;
  end

  for (genvar vc = 0; vc < NumClasses; vc++) begin : gen_credit_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) class_grant[vc] |-> credit_q[vc] != '0)
    else $error("injection credit underflow on class %0d", vc);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     credit_i[vc] && !class_grant[vc] |-> credit_q[vc] != FullCredit)
    else $error("injection credit overflow on class %0d", vc);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) agent_fwd_valid_o |-> agent_fwd_ready_i)
  else $error("agent refused a forward");

  assert property (@(posedge clk_i) disable iff (!rst_ni) agent_rsp_valid_o |-> agent_rsp_ready_i)
  else $error("agent refused a response");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !arrive[ClassReq] || HasSlice)
  else $error("request ejected at a node without a slice");

  if (HasSlice) begin : gen_slice_queue_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gen_slice_queue.queue_in_valid |-> gen_slice_queue.queue_in_ready)
    else $error("request arrived without a credit, queue full");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stall_q[StreamSliceReq] |-> slice_req_valid_o && slice_req_o == slice_req_q)
  else $error("request to the slice changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stall_q[StreamAgentReq] |-> agent_req_valid_i && agent_req_i == agent_req_q)
  else $error("agent request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stall_q[StreamAgentRsp] |-> agent_rsp_valid_i && agent_rsp_i == agent_rsp_q)
  else $error("agent response changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stall_q[StreamSliceFwd] |-> slice_fwd_valid_i && slice_fwd_i == slice_fwd_q)
  else $error("slice forward changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stall_q[StreamSliceRsp] |-> slice_rsp_valid_i && slice_rsp_i == slice_rsp_q)
  else $error("slice response changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   agent_req_valid_i |-> agent_req_class == ClassReq)
  else $error("agent injected a non-request on the request stream");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   agent_rsp_valid_i |-> agent_rsp_class == ClassRsp)
  else $error("agent injected a non-response on the response stream");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slice_fwd_valid |-> slice_fwd_class == ClassFwd)
  else $error("slice injected a non-forward on the forward stream");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slice_rsp_valid |-> slice_rsp_class == ClassRsp)
  else $error("slice injected a non-response on the response stream");

  assert property (@(posedge clk_i) disable iff (!rst_ni) link_o.valid |-> send_class == link_o.vc)
  else $error("injected flit on the virtual channel of another class");

  assert property (@(posedge clk_i) disable iff (!rst_ni) link_i.valid |-> eject_class == link_i.vc)
  else $error("ejected flit on the virtual channel of another class");
`endif

endmodule
