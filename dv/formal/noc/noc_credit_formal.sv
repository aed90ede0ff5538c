module noc_credit_formal
  import cmg_pkg::*;
#(
    localparam cmg_cfg_t Cfg = CmgCfgSmall,
    localparam int unsigned NumPorts = 5
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic       [NumPorts-1:0] req_i,
    input cmg_class_e                vc_i          [  NumPorts],
    input cmg_flit_t                 flit_i        [  NumPorts],
    input cmg_node_t                 node_i,
    input logic       [NumPorts-1:0] credit_ready_i[NumClasses],
    input logic                      granted_i
);

  logic        [  NumPorts-1:0] grant;
  logic        [NumClasses-1:0] credit_ready;
  cmg_link_t                    link;
  cmg_credit_t                  credit;
  logic                         pick_valid;
  logic        [  NumPorts-1:0] pick_port;
  cmg_class_e                   pick_vc;
  cmg_flit_t                    pick_flit;
  logic                         first_q = 1'b1;

  // upstream output port: arbiter, output register and credit counters
  cmg_noc_output #(
      .Cfg(Cfg)
  ) u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req_i),
      .vc_i          (vc_i),
      .flit_i        (flit_i),
      .grant_o       (grant),
      .credit_ready_o(credit_ready),
      .link_o        (link),
      .credit_i      (credit)
  );

  // downstream input port with its three class buffers
  cmg_noc_input #(
      .Cfg(Cfg)
  ) u_input (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_i        (node_i),
      .link_i        (link),
      .credit_o      (credit),
      .credit_ready_i(credit_ready_i),
      .pick_valid_o  (pick_valid),
      .pick_port_o   (pick_port),
      .pick_vc_o     (pick_vc),
      .pick_flit_o   (pick_flit),
      .granted_i     (granted_i)
  );

  // environment: inputs request only with a credit, grants only for a pick
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      assume (!req_i[port] || vc_i[port] inside {ClassReq, ClassFwd, ClassRsp});
      assume (!req_i[port] || credit_ready[vc_i[port]]);
    end
    assume (!granted_i || pick_valid);
  end

  // start in reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // credits held upstream + flit on the link + credit on its way back + buffered flits = depth
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (32'(u_output.credit_q[ClassReq]) + 32'(link.valid && link.vc == ClassReq)
              + 32'(credit[ClassReq]) + 32'(u_input.u_req_buffer.count_q) == Cfg.vc_depth);
      assert (32'(u_output.credit_q[ClassFwd]) + 32'(link.valid && link.vc == ClassFwd)
              + 32'(credit[ClassFwd]) + 32'(u_input.u_fwd_buffer.count_q) == Cfg.vc_depth);
      assert (32'(u_output.credit_q[ClassRsp]) + 32'(link.valid && link.vc == ClassRsp)
              + 32'(credit[ClassRsp]) + 32'(u_input.u_rsp_buffer.count_q) == Cfg.vc_depth);
      assert (!(link.valid && link.vc == ClassReq) || u_input.u_req_buffer.in_ready_o);
      assert (!(link.valid && link.vc == ClassFwd) || u_input.u_fwd_buffer.in_ready_o);
      assert (!(link.valid && link.vc == ClassRsp) || u_input.u_rsp_buffer.in_ready_o);

      // supporting invariants for the induction step
      assert (!link.valid || link.vc != 2'd3);
      assert ((credit & (credit - 1'b1)) == '0);
      assert ((u_input.u_vc_arb.last_q & (u_input.u_vc_arb.last_q - 1'b1)) == '0);
      assert ((u_output.u_port_arb.last_q & (u_output.u_port_arb.last_q - 1'b1)) == '0);
      assert (!u_output.u_port_arb.held_q);
    end
  end

endmodule
