module tb_noc_mesh
  import cmg_pkg::*;
  import cmg_noc_tb_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    localparam int unsigned NumNodes = Cfg.mesh_x * Cfg.mesh_y
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        src_valid_i       [NumSources][NumNodes],
    output logic        src_ready_o       [NumSources][NumNodes],
    input  cmg_flit_t   src_flit_i        [NumSources][NumNodes],
    output logic        sink_valid_o      [  NumSinks][NumNodes],
    input  logic        sink_ready_i      [  NumSinks][NumNodes],
    output cmg_flit_t   sink_flit_o       [  NumSinks][NumNodes],
    output cmg_link_t   router_in_o       [  NumNodes][NumPorts],
    output cmg_link_t   router_out_o      [  NumNodes][NumPorts],
    output cmg_credit_t router_credit_in_o[  NumNodes][NumPorts],
    output logic        idle_o
);

  function automatic bit is_slice_node(int unsigned node);
    for (int unsigned slice = 0; slice < Cfg.num_slices; slice++) begin
      if (Cfg.slice_node[slice].x == CoordW'(node % Cfg.mesh_x)
          && Cfg.slice_node[slice].y == CoordW'(node / Cfg.mesh_x)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  cmg_link_t   router_out[NumNodes][NumPorts];
  cmg_link_t   router_in [NumNodes][NumPorts];
  cmg_credit_t credit_out[NumNodes][NumPorts];
  cmg_credit_t credit_in [NumNodes][NumPorts];

  assign router_in_o        = router_in;
  assign router_out_o       = router_out;
  assign router_credit_in_o = credit_in;

  // every node idle, for the zero-load latency rounds
  logic [NumNodes-1:0] node_idle;

  assign idle_o = &node_idle;

  for (genvar node = 0; node < NumNodes; node++) begin : gen_node
    localparam int unsigned X = node % Cfg.mesh_x;
    localparam int unsigned Y = node / Cfg.mesh_x;
    localparam bit HasSlice = is_slice_node(node);

    cmg_node_t     node_strap;
    cmg_fwd_flit_t agent_fwd;
    cmg_rsp_flit_t agent_rsp;
    cmg_req_flit_t slice_req;

    assign node_strap.x = CoordW'(X);
    assign node_strap.y = CoordW'(Y);

    // neighbour links, tied off at the mesh edge
    if (Y > 0) begin : gen_north
      assign router_in[node][PortNorth] = router_out[node-Cfg.mesh_x][PortSouth];
      assign credit_in[node][PortNorth] = credit_out[node-Cfg.mesh_x][PortSouth];
    end else begin : gen_north_edge
      assign router_in[node][PortNorth] = '0;
      assign credit_in[node][PortNorth] = '0;
    end

    if (X < Cfg.mesh_x - 1) begin : gen_east
      assign router_in[node][PortEast] = router_out[node+1][PortWest];
      assign credit_in[node][PortEast] = credit_out[node+1][PortWest];
    end else begin : gen_east_edge
      assign router_in[node][PortEast] = '0;
      assign credit_in[node][PortEast] = '0;
    end

    if (Y < Cfg.mesh_y - 1) begin : gen_south
      assign router_in[node][PortSouth] = router_out[node+Cfg.mesh_x][PortNorth];
      assign credit_in[node][PortSouth] = credit_out[node+Cfg.mesh_x][PortNorth];
    end else begin : gen_south_edge
      assign router_in[node][PortSouth] = '0;
      assign credit_in[node][PortSouth] = '0;
    end

    if (X > 0) begin : gen_west
      assign router_in[node][PortWest] = router_out[node-1][PortEast];
      assign credit_in[node][PortWest] = credit_out[node-1][PortEast];
    end else begin : gen_west_edge
      assign router_in[node][PortWest] = '0;
      assign credit_in[node][PortWest] = '0;
    end

    cmg_noc_router #(
        .Cfg(Cfg)
    ) u_router (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .node_i  (node_strap),
        .link_i  (router_in[node]),
        .credit_o(credit_out[node]),
        .link_o  (router_out[node]),
        .credit_i(credit_in[node])
    );

    cmg_noc_ni #(
        .Cfg     (Cfg),
        .HasSlice(HasSlice)
    ) u_ni (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .agent_req_valid_i(src_valid_i[SrcAgentReq][node]),
        .agent_req_ready_o(src_ready_o[SrcAgentReq][node]),
        .agent_req_i      (src_flit_i[SrcAgentReq][node]),
        .agent_rsp_valid_i(src_valid_i[SrcAgentRsp][node]),
        .agent_rsp_ready_o(src_ready_o[SrcAgentRsp][node]),
        .agent_rsp_i      (cmg_flit_to_rsp(src_flit_i[SrcAgentRsp][node])),
        .agent_fwd_valid_o(sink_valid_o[SinkAgentFwd][node]),
        .agent_fwd_ready_i(sink_ready_i[SinkAgentFwd][node]),
        .agent_fwd_o      (agent_fwd),
        .agent_rsp_valid_o(sink_valid_o[SinkAgentRsp][node]),
        .agent_rsp_ready_i(sink_ready_i[SinkAgentRsp][node]),
        .agent_rsp_o      (agent_rsp),
        .slice_req_valid_o(sink_valid_o[SinkSliceReq][node]),
        .slice_req_ready_i(sink_ready_i[SinkSliceReq][node]),
        .slice_req_o      (slice_req),
        .slice_fwd_valid_i(src_valid_i[SrcSliceFwd][node]),
        .slice_fwd_ready_o(src_ready_o[SrcSliceFwd][node]),
        .slice_fwd_i      (cmg_flit_to_fwd(src_flit_i[SrcSliceFwd][node])),
        .slice_rsp_valid_i(src_valid_i[SrcSliceRsp][node]),
        .slice_rsp_ready_o(src_ready_o[SrcSliceRsp][node]),
        .slice_rsp_i      (cmg_flit_to_rsp(src_flit_i[SrcSliceRsp][node])),
        .link_o           (router_in[node][PortLocal]),
        .credit_i         (credit_out[node][PortLocal]),
        .link_i           (router_out[node][PortLocal]),
        .credit_o         (credit_in[node][PortLocal])
    );

    assign sink_flit_o[SinkAgentFwd][node] = cmg_fwd_to_flit(agent_fwd);
    assign sink_flit_o[SinkAgentRsp][node] = cmg_rsp_to_flit(agent_rsp);
    assign sink_flit_o[SinkSliceReq][node] = slice_req;

    // credit conservation per class on every link into a router and out to the NI:
    // upstream credits + flit on the wire + credit on its way back + buffered flits = depth
    for (genvar port = PortNorth; port < NumPorts; port++) begin : gen_link_check
      localparam bit Present = (port == PortNorth) ? (Y > 0)
                             : (port == PortEast) ? (X < Cfg.mesh_x - 1)
                             : (port == PortSouth) ? (Y < Cfg.mesh_y - 1) : (X > 0);
      localparam int Up = (port == PortNorth) ? int'(node) - int'(Cfg.mesh_x)
                        : (port == PortEast) ? int'(node) + 1
                        : (port == PortSouth) ? int'(node) + int'(Cfg.mesh_x) : int'(node) - 1;
      localparam int unsigned UpPort = (port + 1) % 4 + 1;

      if (Present) begin : gen_present
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            int'(gen_node[Up].u_router.gen_output[UpPort].u_output.credit_q[ClassReq])
            + int'(router_in[node][port].valid && router_in[node][port].vc == ClassReq)
            + int'(credit_out[node][port][ClassReq])
            + int'(u_router.gen_input[port].u_input.u_req_buffer.count_q) == int'(Cfg.vc_depth))
        else $error("request credits not conserved into node %0d port %0d", node, port);

        assert property (@(posedge clk_i) disable iff (!rst_ni)
            int'(gen_node[Up].u_router.gen_output[UpPort].u_output.credit_q[ClassFwd])
            + int'(router_in[node][port].valid && router_in[node][port].vc == ClassFwd)
            + int'(credit_out[node][port][ClassFwd])
            + int'(u_router.gen_input[port].u_input.u_fwd_buffer.count_q) == int'(Cfg.vc_depth))
        else $error("forward credits not conserved into node %0d port %0d", node, port);

        assert property (@(posedge clk_i) disable iff (!rst_ni)
            int'(gen_node[Up].u_router.gen_output[UpPort].u_output.credit_q[ClassRsp])
            + int'(router_in[node][port].valid && router_in[node][port].vc == ClassRsp)
            + int'(credit_out[node][port][ClassRsp])
            + int'(u_router.gen_input[port].u_input.u_rsp_buffer.count_q) == int'(Cfg.vc_depth))
        else $error("response credits not conserved into node %0d port %0d", node, port);
      end
    end

    // the NI drives its link combinationally, so no flit is on the wire at a clock edge
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(u_ni.credit_q[ClassReq])
        + int'(credit_out[node][PortLocal][ClassReq])
        + int'(u_router.gen_input[PortLocal].u_input.u_req_buffer.count_q) == int'(Cfg.vc_depth))
    else $error("request credits not conserved from the NI at node %0d", node);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(u_ni.credit_q[ClassFwd])
        + int'(credit_out[node][PortLocal][ClassFwd])
        + int'(u_router.gen_input[PortLocal].u_input.u_fwd_buffer.count_q) == int'(Cfg.vc_depth))
    else $error("forward credits not conserved from the NI at node %0d", node);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(u_ni.credit_q[ClassRsp])
        + int'(credit_out[node][PortLocal][ClassRsp])
        + int'(u_router.gen_input[PortLocal].u_input.u_rsp_buffer.count_q) == int'(Cfg.vc_depth))
    else $error("response credits not conserved from the NI at node %0d", node);

    // idle: no flit buffered or on a link, and every credit back at its counter
    logic [NumPorts-1:0] port_idle;
    logic                queue_idle;

    for (genvar port = 0; port < NumPorts; port++) begin : gen_port_idle
      assign port_idle[port] = !router_out[node][port].valid
          && credit_out[node][port] == '0
          && u_router.gen_input[port].u_input.u_req_buffer.count_q == '0
          && u_router.gen_input[port].u_input.u_fwd_buffer.count_q == '0
          && u_router.gen_input[port].u_input.u_rsp_buffer.count_q == '0
          && int'(u_router.gen_output[port].u_output.credit_q[ClassReq]) == int'(Cfg.vc_depth)
          && int'(u_router.gen_output[port].u_output.credit_q[ClassFwd]) == int'(Cfg.vc_depth)
          && int'(u_router.gen_output[port].u_output.credit_q[ClassRsp]) == int'(Cfg.vc_depth);
    end

    if (HasSlice) begin : gen_queue_idle
      assign queue_idle = u_ni.gen_slice_queue.u_req_queue.count_q == '0;
    end else begin : gen_no_queue
      assign queue_idle = 1'b1;
    end

    assign node_idle[node] = &port_idle && queue_idle
        && !router_in[node][PortLocal].valid
        && credit_in[node][PortLocal] == '0
        && int'(u_ni.credit_q[ClassReq]) == int'(Cfg.vc_depth)
        && int'(u_ni.credit_q[ClassFwd]) == int'(Cfg.vc_depth)
        && int'(u_ni.credit_q[ClassRsp]) == int'(Cfg.vc_depth);

    if (HasSlice) begin : gen_queue_check
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          int'(u_router.gen_output[PortLocal].u_output.credit_q[ClassReq])
          + int'(router_out[node][PortLocal].valid && router_out[node][PortLocal].vc == ClassReq)
          + int'(credit_in[node][PortLocal][ClassReq])
          + int'(u_ni.gen_slice_queue.u_req_queue.count_q) == int'(Cfg.vc_depth))
      else $error("request credits not conserved into the NI at node %0d", node);
    end
  end

endmodule
