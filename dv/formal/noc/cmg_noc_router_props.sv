module cmg_noc_router_props
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    localparam int unsigned NumPorts = 5
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input cmg_node_t                   node_i,
    input cmg_link_t                   link_i      [NumPorts],
    input cmg_link_t                   link_o      [NumPorts],
    input logic       [  NumPorts-1:0] granted,
    input cmg_class_e                  pick_vc     [NumPorts],
    input cmg_flit_t                   pick_flit   [NumPorts],
    input logic       [  NumPorts-1:0] out_grant   [NumPorts],
    input logic       [NumClasses-1:0] credit_ready[NumPorts]
);

  localparam int unsigned PortLocal = 0;
  localparam int unsigned PortNorth = 1;
  localparam int unsigned PortEast = 2;
  localparam int unsigned PortSouth = 3;
  localparam int unsigned PortWest = 4;
  localparam int unsigned Depth = Cfg.vc_depth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned WaitW = 8;
  localparam int WaitBound[NumPorts] = '{14, 13, 11, 13, 11};

  function automatic int unsigned route(cmg_node_t node, cmg_node_t dst);
    if (dst.x > node.x) return PortEast;
    if (dst.x < node.x) return PortWest;
    if (dst.y > node.y) return PortSouth;
    if (dst.y < node.y) return PortNorth;
    return PortLocal;
  endfunction

  // a flit as its class buffer keeps it
  function automatic cmg_flit_t narrow(cmg_class_e vc, cmg_flit_t flit);
    if (vc == ClassFwd) return cmg_fwd_to_flit(cmg_flit_to_fwd(flit));
    if (vc == ClassRsp) return cmg_rsp_to_flit(cmg_flit_to_rsp(flit));
    return flit;
  endfunction

  // shadow of every class buffer, in arrival order
  cmg_flit_t               shadow_q      [NumPorts] [NumClasses] [Depth];
  logic        [ PtrW-1:0] shadow_head_q [NumPorts] [NumClasses];
  logic        [ PtrW-1:0] shadow_tail_q [NumPorts] [NumClasses];
  logic        [   PtrW:0] shadow_count_q[NumPorts] [NumClasses];
  logic                    pop           [NumPorts] [NumClasses];
  logic                    push          [NumPorts] [NumClasses];
  cmg_flit_t               head          [NumPorts] [NumClasses];
  logic                    head_request  [NumPorts] [NumClasses];
  logic        [WaitW-1:0] wait_q        [NumPorts] [NumClasses];
  int unsigned             wait_bound    [NumPorts] [NumClasses];
  logic                    output_busy   [NumPorts];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      output_busy[p] = out_grant[p] != '0;
      for (int c = 0; c < NumClasses; c++) begin
        push[p][c] = link_i[p].valid && link_i[p].vc == cmg_class_e'(c);
        pop[p][c] = granted[p] && pick_vc[p] == cmg_class_e'(c);
        head[p][c] = shadow_q[p][c][shadow_head_q[p][c]];
        wait_bound[p][c] = WaitBound[route(node_i, head[p][c].hdr.dst)];
        head_request[p][c] = shadow_count_q[p][c] != '0 &&
            credit_ready[route(node_i, head[p][c].hdr.dst)][c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < NumClasses; c++) begin
          shadow_head_q[p][c]  <= '0;
          shadow_tail_q[p][c]  <= '0;
          shadow_count_q[p][c] <= '0;
          wait_q[p][c]         <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (push[p][c]) begin
            shadow_q[p][c][shadow_tail_q[p][c]] <= narrow(cmg_class_e'(c), link_i[p].flit);
            shadow_tail_q[p][c] <= shadow_tail_q[p][c] + 1'b1;
          end
          if (pop[p][c]) begin
            shadow_head_q[p][c] <= shadow_head_q[p][c] + 1'b1;
          end
          shadow_count_q[p][c] <= shadow_count_q[p][c] + (PtrW + 1)'(push[p][c])
              - (PtrW + 1)'(pop[p][c]);

          // grants of the head's output while the head waits with a credit
          if (!head_request[p][c] || pop[p][c]) begin
            wait_q[p][c] <= '0;
          end else if (output_busy[route(node_i, head[p][c].hdr.dst)]) begin
            wait_q[p][c] <= wait_q[p][c] + 1'b1;
          end
        end
      end
    end
  end

  // flit granted at each output, expected on its link one cycle later
  cmg_flit_t expect_flit[NumPorts];
  cmg_flit_t expect_q   [NumPorts];
  logic      busy_q     [NumPorts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int o = 0; o < NumPorts; o++) begin
        busy_q[o] <= 1'b0;
      end
    end else begin
      for (int o = 0; o < NumPorts; o++) begin
        busy_q[o] <= output_busy[o];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < NumPorts; o++) begin
      expect_q[o] <= expect_flit[o];
    end
  end

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      expect_flit[o] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (out_grant[o][p]) begin
          expect_flit[o] = pick_flit[p];
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    for (genvar c = 0; c < NumClasses; c++) begin : gen_class
      assert property (@(posedge clk_i) disable iff (!rst_ni) pop[p][c] |-> shadow_count_q[p][c] != '0)
      else $error("input %0d class %0d sent a flit it never received", p, c);

      assert property (@(posedge clk_i) disable iff (!rst_ni) pop[p][c] |-> pick_flit[p] == head[p][c])
      else $error("input %0d class %0d sent a flit out of order", p, c);

      assert property (@(posedge clk_i) disable iff (!rst_ni) pop[p][c] |-> out_grant[route(
          node_i, head[p][c].hdr.dst
      )][p])
      else $error("input %0d class %0d sent a flit to the wrong output", p, c);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       head_request[p][c] |-> 32'(wait_q[p][c]) <= wait_bound[p][c])
      else $error("input %0d class %0d waited past the arbitration bound", p, c);
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : gen_output
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     busy_q[o] |-> link_o[o].valid && link_o[o].flit == expect_q[o])
    else $error("output %0d lost or changed a granted flit", o);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q[o] |-> !link_o[o].valid)
    else $error("output %0d sent a flit it was not granted", o);
  end

endmodule

bind cmg_noc_router cmg_noc_router_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .node_i      (node_i),
    .link_i      (link_i),
    .link_o      (link_o),
    .granted     (granted),
    .pick_vc     (pick_vc),
    .pick_flit   (pick_flit),
    .out_grant   (out_grant),
    .credit_ready(credit_ready)
);
