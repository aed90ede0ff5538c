module switch_formal
  import cmg_pkg::*;
#(
    localparam cmg_cfg_t Cfg = CmgCfgReduced,
    localparam int unsigned NumPorts = 5
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic        [NumPorts-1:0] in_valid_i,
    input cmg_class_e                 in_vc_i   [NumPorts],
    input cmg_node_t                  in_dst_i  [NumPorts],
    input logic        [         2:0] in_id_i   [NumPorts],
    input cmg_credit_t                credit_i  [NumPorts],
    input logic        [         2:0] in_src_i  [NumPorts]
);

  localparam int unsigned PortLocal = 0;
  localparam int unsigned PortNorth = 1;
  localparam int unsigned PortEast = 2;
  localparam int unsigned PortSouth = 3;
  localparam int unsigned PortWest = 4;
  localparam cmg_node_t Node = '{x: 3'd1, y: 3'd1};
  localparam int unsigned CountW = 4;

  cmg_credit_t credit_o[NumPorts];
  cmg_link_t   link_o  [NumPorts];
  cmg_link_t   link_i  [NumPorts];

  // Flits are built from a few free fields and constants, so that the unused
  // bits of every buffer slot fold away.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      link_i[p] = '0;
      link_i[p].valid = in_valid_i[p];
      link_i[p].vc = in_vc_i[p];
      link_i[p].flit.hdr.mtype = in_vc_i[p] == ClassReq ? MsgAcq
                                 : in_vc_i[p] == ClassFwd ? MsgFwd : MsgGrant;
      link_i[p].flit.hdr.dst = in_dst_i[p];
      link_i[p].flit.hdr.src = TileIdW'(in_src_i[p]);
      link_i[p].flit.hdr.tag = TagW'(in_id_i[p]);
    end
  end

  cmg_noc_router #(
      .Cfg(Cfg)
  ) u_router (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .node_i  (Node),
      .link_i  (link_i),
      .credit_o(credit_o),
      .link_o  (link_o),
      .credit_i(credit_i)
  );

  // reference route, x first
  function automatic logic [2:0] route(cmg_node_t dst);
    if (dst.x > Node.x) return 3'(PortEast);
    if (dst.x < Node.x) return 3'(PortWest);
    if (dst.y > Node.y) return 3'(PortSouth);
    if (dst.y < Node.y) return 3'(PortNorth);
    return 3'(PortLocal);
  endfunction

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // start in reset, then stay out of it
  always_comb begin
    assume (first_q == !rst_ni);
  end

  // upstream credits per input and downstream occupancy per output
  logic [CountW-1:0] up_credit_q[NumPorts][NumClasses];
  logic [CountW-1:0] down_fill_q[NumPorts][NumClasses];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (!rst_ni) begin
          up_credit_q[p][c] <= CountW'(Cfg.vc_depth);
          down_fill_q[p][c] <= '0;
        end else begin
          up_credit_q[p][c] <= up_credit_q[p][c]
              - CountW'(link_i[p].valid && link_i[p].vc == cmg_class_e'(c))
              + CountW'(credit_o[p][c]);
          down_fill_q[p][c] <= down_fill_q[p][c]
              + CountW'(link_o[p].valid && link_o[p].vc == cmg_class_e'(c))
              - CountW'(credit_i[p][c]);
        end
      end
    end
  end

  // legal traffic: a credit held and an XY route
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!rst_ni) begin
        assume (!link_i[p].valid);
        assume (credit_i[p] == '0);
      end
      for (int c = 0; c < NumClasses; c++) begin
        assume (!credit_i[p][c] || down_fill_q[p][c] != '0);
      end
      if (link_i[p].valid) begin
        assume (link_i[p].vc inside {ClassReq, ClassFwd, ClassRsp});
        assume (up_credit_q[p][link_i[p].vc] != '0);
        assume (link_i[p].flit.hdr.dst.x < 3'(Cfg.mesh_x));
        assume (link_i[p].flit.hdr.dst.y < 3'(Cfg.mesh_y));
        if (p == PortNorth) begin
          assume (link_i[p].flit.hdr.dst.x == Node.x && link_i[p].flit.hdr.dst.y >= Node.y);
        end
        if (p == PortSouth) begin
          assume (link_i[p].flit.hdr.dst.x == Node.x && link_i[p].flit.hdr.dst.y <= Node.y);
        end
        if (p == PortEast) begin
          assume (link_i[p].flit.hdr.dst.x <= Node.x);
        end
        if (p == PortWest) begin
          assume (link_i[p].flit.hdr.dst.x >= Node.x);
        end
      end
    end
  end

  // switch: each input buffer is a consistent FIFO whose entries carry their XY
  // route, a pop happens only for a grant of the routed output, and the granted
  // flit is on that output's link one cycle later
  localparam int unsigned Depth = Cfg.vc_depth;

  cmg_flit_t expect_q [NumPorts];
  logic      busy_q   [NumPorts];
  logic      buffer_ok[NumPorts] [NumClasses];
  logic      pop_ok   [NumPorts];
  logic      grant_ok [NumPorts];
  logic      arb_ok   [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : gen_switch
    logic [1:0] req_read;
    logic [1:0] fwd_read;
    logic [1:0] rsp_read;
    logic [2:0] req_count;
    logic [2:0] fwd_count;
    logic [2:0] rsp_count;

    assign req_read  = u_router.gen_input[p].u_input.u_req_buffer.read_ptr_q;
    assign fwd_read  = u_router.gen_input[p].u_input.u_fwd_buffer.read_ptr_q;
    assign rsp_read  = u_router.gen_input[p].u_input.u_rsp_buffer.read_ptr_q;
    assign req_count = u_router.gen_input[p].u_input.u_req_buffer.count_q;
    assign fwd_count = u_router.gen_input[p].u_input.u_fwd_buffer.count_q;
    assign rsp_count = u_router.gen_input[p].u_input.u_rsp_buffer.count_q;

    always_comb begin
      buffer_ok[p][ClassReq] = req_count <= 3'(Depth)
          && 2'(u_router.gen_input[p].u_input.u_req_buffer.write_ptr_q - req_read) == 2'(req_count)
          && 32'(up_credit_q[p][ClassReq]) + 32'(credit_o[p][ClassReq]) + 32'(req_count) == Depth;
      buffer_ok[p][ClassFwd] = fwd_count <= 3'(Depth)
          && 2'(u_router.gen_input[p].u_input.u_fwd_buffer.write_ptr_q - fwd_read) == 2'(fwd_count)
          && 32'(up_credit_q[p][ClassFwd]) + 32'(credit_o[p][ClassFwd]) + 32'(fwd_count) == Depth;
      buffer_ok[p][ClassRsp] = rsp_count <= 3'(Depth)
          && 2'(u_router.gen_input[p].u_input.u_rsp_buffer.write_ptr_q - rsp_read) == 2'(rsp_count)
          && 32'(up_credit_q[p][ClassRsp]) + 32'(credit_o[p][ClassRsp]) + 32'(rsp_count) == Depth;
      for (int slot = 0; slot < Depth; slot++) begin
        if (3'(2'(slot - 32'(req_read))) < req_count) begin
          if (u_router.gen_input[p].u_input.u_req_buffer.slot_q[slot].port != NumPorts'(1) << route(
                  u_router.gen_input[p].u_input.u_req_buffer.slot_q[slot].flit.hdr.dst
              ) || cmg_msg_class(
                  u_router.gen_input[p].u_input.u_req_buffer.slot_q[slot].flit.hdr.mtype
              ) != ClassReq) begin
            buffer_ok[p][ClassReq] = 1'b0;
          end
        end
        if (3'(2'(slot - 32'(fwd_read))) < fwd_count) begin
          if (u_router.gen_input[p].u_input.u_fwd_buffer.slot_q[slot].port != NumPorts'(1) << route(
                  u_router.gen_input[p].u_input.u_fwd_buffer.slot_q[slot].flit.hdr.dst
              ) || cmg_msg_class(
                  u_router.gen_input[p].u_input.u_fwd_buffer.slot_q[slot].flit.hdr.mtype
              ) != ClassFwd) begin
            buffer_ok[p][ClassFwd] = 1'b0;
          end
        end
        if (3'(2'(slot - 32'(rsp_read))) < rsp_count) begin
          if (u_router.gen_input[p].u_input.u_rsp_buffer.slot_q[slot].port != NumPorts'(1) << route(
                  u_router.gen_input[p].u_input.u_rsp_buffer.slot_q[slot].flit.hdr.dst
              ) || cmg_msg_class(
                  u_router.gen_input[p].u_input.u_rsp_buffer.slot_q[slot].flit.hdr.mtype
              ) != ClassRsp) begin
            buffer_ok[p][ClassRsp] = 1'b0;
          end
        end
      end
    end

    logic [NumClasses-1:0] vc_last;
    logic [  NumPorts-1:0] port_last;

    assign vc_last   = u_router.gen_input[p].u_input.u_vc_arb.last_q;
    assign port_last = u_router.gen_output[p].u_output.u_port_arb.last_q;

    always_comb begin
      arb_ok[p] = (vc_last & (vc_last - 1'b1)) == '0 && (port_last & (port_last - 1'b1)) == '0
                  && !u_router.gen_output[p].u_output.u_port_arb.held_q;
    end

    // a pop takes the head of the picked class, toward the output that grants it
    always_comb begin
      pop_ok[p] = 1'b1;
      if (u_router.granted[p]) begin
        pop_ok[p] = u_router.gen_input[p].u_input.pop == (NumClasses'(1) << u_router.pick_vc[p])
            && u_router.pick_port[p] == (NumPorts'(1) << route(u_router.pick_flit[p].hdr.dst)) &&
            cmg_msg_class(u_router.pick_flit[p].hdr.mtype) == u_router.pick_vc[p];
        if (u_router.pick_vc[p] == ClassReq) begin
          pop_ok[p] = pop_ok[p] && req_count != '0 && u_router.pick_flit[p]
              == u_router.gen_input[p].u_input.u_req_buffer.slot_q[req_read].flit;
        end else if (u_router.pick_vc[p] == ClassFwd) begin
          pop_ok[p] = pop_ok[p] && fwd_count != '0 && u_router.pick_flit[p] ==
              cmg_fwd_to_flit(u_router.gen_input[p].u_input.u_fwd_buffer.slot_q[fwd_read].flit);
        end else begin
          pop_ok[p] = pop_ok[p] && rsp_count != '0 && u_router.pick_flit[p] ==
              cmg_rsp_to_flit(u_router.gen_input[p].u_input.u_rsp_buffer.slot_q[rsp_read].flit);
        end
      end else begin
        pop_ok[p] = u_router.gen_input[p].u_input.pop == '0;
      end
    end
  end

  // every grant goes to an input routed to that output, and the link carries it next
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      grant_ok[o] = (u_router.out_grant[o] & (u_router.out_grant[o] - 1'b1)) == '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (u_router.out_grant[o][p] && !(u_router.granted[p] && u_router.pick_port[p][o])) begin
          grant_ok[o] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < NumPorts; o++) begin
      busy_q[o]   <= rst_ni && u_router.out_grant[o] != '0;
      expect_q[o] <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (u_router.out_grant[o][p]) begin
          expect_q[o] <= u_router.pick_flit[p];
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        assert (buffer_ok[p][ClassReq]);
        assert (buffer_ok[p][ClassFwd]);
        assert (buffer_ok[p][ClassRsp]);
        assert (arb_ok[p]);
        assert (pop_ok[p]);
        assert (grant_ok[p]);
        if (!first_q) begin
          assert (link_o[p].valid == busy_q[p]);
          assert (!busy_q[p] || (link_o[p].flit == expect_q[p] && link_o[p].vc == cmg_msg_class(
              expect_q[p].hdr.mtype
          )));
        end
      end
    end
  end

endmodule
