module cmg_noc_input
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    localparam int unsigned NumPorts = 5
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cmg_node_t                  node_i,
    input  cmg_link_t                  link_i,
    output cmg_credit_t                credit_o,
    input  logic        [NumPorts-1:0] credit_ready_i[NumClasses],
    output logic                       pick_valid_o,
    output logic        [NumPorts-1:0] pick_port_o,
    output cmg_class_e                 pick_vc_o,
    output cmg_flit_t                  pick_flit_o,
    input  logic                       granted_i
);

  localparam int unsigned PortLocal = 0;
  localparam int unsigned PortNorth = 1;
  localparam int unsigned PortEast = 2;
  localparam int unsigned PortSouth = 3;
  localparam int unsigned PortWest = 4;

  typedef struct packed {
    logic [NumPorts-1:0] port;
    cmg_req_flit_t       flit;
  } req_entry_t;

  typedef struct packed {
    logic [NumPorts-1:0] port;
    cmg_fwd_flit_t       flit;
  } fwd_entry_t;

  typedef struct packed {
    logic [NumPorts-1:0] port;
    cmg_rsp_flit_t       flit;
  } rsp_entry_t;

  // x first, then y
  function automatic logic [NumPorts-1:0] route(cmg_node_t node, cmg_node_t dst);
    logic [NumPorts-1:0] port;
    port = '0;
    if (dst.x > node.x) begin
      port[PortEast] = 1'b1;
    end else if (dst.x < node.x) begin
      port[PortWest] = 1'b1;
    end else if (dst.y > node.y) begin
      port[PortSouth] = 1'b1;
    end else if (dst.y < node.y) begin
      port[PortNorth] = 1'b1;
    end else begin
      port[PortLocal] = 1'b1;
    end
    return port;
  endfunction

  logic        [  NumPorts-1:0] write_port;
  logic        [NumClasses-1:0] write_valid;
  logic        [NumClasses-1:0] write_ready;
  logic        [NumClasses-1:0] head_valid;
  logic        [  NumPorts-1:0] head_port   [NumClasses];
  logic        [NumClasses-1:0] request;
  logic        [NumClasses-1:0] pick;
  logic        [NumClasses-1:0] pop;
  cmg_credit_t                  credit_q;
  req_entry_t                   req_write;
  req_entry_t                   req_head;
  fwd_entry_t                   fwd_write;
  fwd_entry_t                   fwd_head;
  rsp_entry_t                   rsp_write;
  rsp_entry_t                   rsp_head;

  // route compute ahead of the buffer write
  assign write_port = route(node_i, link_i.flit.hdr.dst);

  always_comb begin
    for (int unsigned vc = 0; vc < NumClasses; vc++) begin
      write_valid[vc] = link_i.valid && (link_i.vc == cmg_class_e'(vc));
    end
  end

  assign req_write.port = write_port;
  assign req_write.flit = link_i.flit;
  assign fwd_write.port = write_port;
  assign fwd_write.flit = cmg_flit_to_fwd(link_i.flit);
  assign rsp_write.port = write_port;
  assign rsp_write.flit = cmg_flit_to_rsp(link_i.flit);

  // one buffer per class, each holding only its own fields
  cmg_fifo #(
      .Depth (Cfg.vc_depth),
      .data_t(req_entry_t)
  ) u_req_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_valid[ClassReq]),
      .in_ready_o (write_ready[ClassReq]),
      .in_data_i  (req_write),
      .out_valid_o(head_valid[ClassReq]),
      .out_ready_i(pop[ClassReq]),
      .out_data_o (req_head),
      .count_o    ()
  );

  cmg_fifo #(
      .Depth (Cfg.vc_depth),
      .data_t(fwd_entry_t)
  ) u_fwd_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_valid[ClassFwd]),
      .in_ready_o (write_ready[ClassFwd]),
      .in_data_i  (fwd_write),
      .out_valid_o(head_valid[ClassFwd]),
      .out_ready_i(pop[ClassFwd]),
      .out_data_o (fwd_head),
      .count_o    ()
  );

  cmg_fifo #(
      .Depth (Cfg.vc_depth),
      .data_t(rsp_entry_t)
  ) u_rsp_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_valid[ClassRsp]),
      .in_ready_o (write_ready[ClassRsp]),
      .in_data_i  (rsp_write),
      .out_valid_o(head_valid[ClassRsp]),
      .out_ready_i(pop[ClassRsp]),
      .out_data_o (rsp_head),
      .count_o    ()
  );

  assign head_port[ClassReq] = req_head.port;
  assign head_port[ClassFwd] = fwd_head.port;
  assign head_port[ClassRsp] = rsp_head.port;

  // a head requests its output only while that output holds a credit for its class
  always_comb begin
    for (int unsigned vc = 0; vc < NumClasses; vc++) begin
      request[vc] = head_valid[vc] && ((head_port[vc] & credit_ready_i[vc]) != '0);
    end
  end

  // virtual channel select
  cmg_noc_rr_arb #(
      .NumReq(NumClasses)
  ) u_vc_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (request),
      .accept_i(granted_i),
      .grant_o (pick)
  );

  assign pick_valid_o = request != '0;
  assign pop = granted_i ? pick : '0;

  always_comb begin
    pick_port_o = '0;
    pick_vc_o   = ClassReq;
    for (int unsigned vc = 0; vc < NumClasses; vc++) begin
      if (pick[vc]) begin
        pick_port_o = pick_port_o | head_port[vc];
        pick_vc_o   = cmg_class_e'(vc);
      end
    end
  end

  always_comb begin
    pick_flit_o = '0;
    if (pick[ClassReq]) begin
      pick_flit_o = pick_flit_o | req_head.flit;
    end
    if (pick[ClassFwd]) begin
      pick_flit_o = pick_flit_o | cmg_fwd_to_flit(fwd_head.flit);
    end
    if (pick[ClassRsp]) begin
      pick_flit_o = pick_flit_o | cmg_rsp_to_flit(rsp_head.flit);
    end
  end

  // credit return, one cycle after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= pop;
    end
  end

  assign credit_o = credit_q;

  // assertions
`ifndef SYNTHESIS
  cmg_class_e link_class;
  cmg_class_e pick_class;
  logic       stalled_q;
  cmg_class_e stalled_vc_q;
  cmg_flit_t  stalled_flit_q;

  assign link_class = cmg_msg_class(link_i.flit.hdr.mtype);
  assign pick_class = cmg_msg_class(pick_flit_o.hdr.mtype);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q    <= 1'b0;
      stalled_vc_q <= ClassReq;
    end else begin
      stalled_q    <= pick_valid_o && !granted_i;
      stalled_vc_q <= pick_vc_o;
    end
  end

  always_ff @(posedge clk_i) begin
    stalled_flit_q <= pick_flit_o;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_i.valid |-> link_i.vc inside {ClassReq, ClassFwd, ClassRsp})
  else $error("flit on an undefined virtual channel");

  assert property (@(posedge clk_i) disable iff (!rst_ni) link_i.valid |-> link_class == link_i.vc)
  else $error("flit arrived on the virtual channel of another class");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_valid & ~write_ready) == '0)
  else $error("flit arrived without a credit, buffer full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_i |-> pick_valid_o)
  else $error("grant without a pick");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_o |-> $onehot(pick_port_o))
  else $error("picked head has no single output");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_o |-> pick_class == pick_vc_o)
  else $error("picked flit changed class");

  // a stalled pick that still requests keeps its class and payload
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stalled_q && request[stalled_vc_q]
                   |-> pick_vc_o == stalled_vc_q && pick_flit_o == stalled_flit_q)
  else $error("held pick changed while stalled");

  initial begin
    assert (Cfg.vc_depth >= 4)
    else $fatal(1, "cmg_noc_input: vc_depth below the credit round trip of 4 cycles");
  end
`endif

endmodule
