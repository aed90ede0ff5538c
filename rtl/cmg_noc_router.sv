module cmg_noc_router
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    localparam int unsigned NumPorts = 5
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  cmg_node_t   node_i,
    input  cmg_link_t   link_i  [NumPorts],
    output cmg_credit_t credit_o[NumPorts],
    output cmg_link_t   link_o  [NumPorts],
    input  cmg_credit_t credit_i[NumPorts]
);

  logic       [NumClasses-1:0] credit_ready[  NumPorts];
  logic       [  NumPorts-1:0] port_ready  [NumClasses];
  logic       [  NumPorts-1:0] pick_valid;
  logic       [  NumPorts-1:0] pick_port   [  NumPorts];
  cmg_class_e                  pick_vc     [  NumPorts];
  cmg_flit_t                   pick_flit   [  NumPorts];
  logic       [  NumPorts-1:0] granted;
  logic       [  NumPorts-1:0] out_req     [  NumPorts];
  logic       [  NumPorts-1:0] out_grant   [  NumPorts];

  // credit flags regrouped by class for the inputs
  always_comb begin
    for (int unsigned vc = 0; vc < NumClasses; vc++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        port_ready[vc][port] = credit_ready[port][vc];
      end
    end
  end

  // input buffers, route compute and virtual channel select
  for (genvar port = 0; port < NumPorts; port++) begin : gen_input
    cmg_noc_input #(
        .Cfg(Cfg)
    ) u_input (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .node_i        (node_i),
        .link_i        (link_i[port]),
        .credit_o      (credit_o[port]),
        .credit_ready_i(port_ready),
        .pick_valid_o  (pick_valid[port]),
        .pick_port_o   (pick_port[port]),
        .pick_vc_o     (pick_vc[port]),
        .pick_flit_o   (pick_flit[port]),
        .granted_i     (granted[port])
    );
  end

  // requests seen by each output
  always_comb begin
    for (int unsigned out = 0; out < NumPorts; out++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        out_req[out][port] = pick_valid[port] && pick_port[port][out];
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      granted[port] = 1'b0;
      for (int unsigned out = 0; out < NumPorts; out++) begin
        granted[port] = granted[port] | out_grant[out][port];
      end
    end
  end

  // switch arbitration, crossbar and output registers
  for (genvar out = 0; out < NumPorts; out++) begin : gen_output
    cmg_noc_output #(
        .Cfg(Cfg)
    ) u_output (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_i         (out_req[out]),
        .vc_i          (pick_vc),
        .flit_i        (pick_flit),
        .grant_o       (out_grant[out]),
        .credit_ready_o(credit_ready[out]),
        .link_o        (link_o[out]),
        .credit_i      (credit_i[out])
    );
  end

  // assertions
`ifndef SYNTHESIS
  localparam int unsigned PortLocal = 0;
  localparam int unsigned PortNorth = 1;
  localparam int unsigned PortEast = 2;
  localparam int unsigned PortSouth = 3;
  localparam int unsigned PortWest = 4;

  for (genvar port = PortLocal + 1; port < NumPorts; port++) begin : gen_turn_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pick_valid[port] |-> !pick_port[port][port])
    else $error("flit routed back out of its input port %0d", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pick_valid[port] && (port == PortNorth || port == PortSouth)
                     |-> !pick_port[port][PortEast] && !pick_port[port][PortWest])
    else $error("flit turned from y back to x at port %0d", port);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_edge_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pick_valid[port] |-> !(pick_port[port][PortNorth] && node_i.y == '0))
    else $error("flit routed off the north edge");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pick_valid[port] |-> !(pick_port[port][PortEast]
                                            && node_i.x == CoordW'(Cfg.mesh_x - 1)))
    else $error("flit routed off the east edge");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pick_valid[port] |-> !(pick_port[port][PortSouth]
                                            && node_i.y == CoordW'(Cfg.mesh_y - 1)))
    else $error("flit routed off the south edge");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pick_valid[port] |-> !(pick_port[port][PortWest] && node_i.x == '0))
    else $error("flit routed off the west edge");
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_grant_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {
          out_grant[0][port],
          out_grant[1][port],
          out_grant[2][port],
          out_grant[3][port],
          out_grant[4][port]
        }
    ))
    else $error("input %0d granted by two outputs", port);
  end
`endif

endmodule
