module cmg_noc_output
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    localparam int unsigned NumPorts = 5
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [  NumPorts-1:0] req_i,
    input  cmg_class_e                   vc_i          [NumPorts],
    input  cmg_flit_t                    flit_i        [NumPorts],
    output logic        [  NumPorts-1:0] grant_o,
    output logic        [NumClasses-1:0] credit_ready_o,
    output cmg_link_t                    link_o,
    input  cmg_credit_t                  credit_i
);

  localparam int unsigned CreditW = $clog2(Cfg.vc_depth + 1);
  localparam logic [CreditW-1:0] FullCredit = CreditW'(Cfg.vc_depth);

  logic       [   CreditW-1:0] credit_q  [NumClasses];
  logic       [NumClasses-1:0] take;
  logic                        send;
  cmg_class_e                  send_vc;
  cmg_flit_t                   send_flit;
  logic                        valid_q;
  cmg_class_e                  vc_q;
  cmg_flit_t                   flit_q;

  // switch arbitration, every grant is taken
  cmg_noc_rr_arb #(
      .NumReq(NumPorts)
  ) u_port_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .accept_i(1'b1),
      .grant_o (grant_o)
  );

  assign send = grant_o != '0;

  // crossbar column
  always_comb begin
    send_vc   = ClassReq;
    send_flit = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (grant_o[port]) begin
        send_vc   = cmg_class_e'(send_vc | vc_i[port]);
        send_flit = send_flit | flit_i[port];
      end
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      vc_q    <= ClassReq;
    end else begin
      valid_q <= send;
      if (send) begin
        vc_q <= send_vc;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      flit_q <= send_flit;
    end
  end

  assign link_o.valid = valid_q;
  assign link_o.vc    = vc_q;
  assign link_o.flit  = flit_q;

  // credits per class toward the next input buffer
  always_comb begin
    for (int unsigned vc = 0; vc < NumClasses; vc++) begin
      take[vc]           = send && (send_vc == cmg_class_e'(vc));
      credit_ready_o[vc] = credit_q[vc] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned vc = 0; vc < NumClasses; vc++) begin
        credit_q[vc] <= FullCredit;
      end
    end else begin
      for (int unsigned vc = 0; vc < NumClasses; vc++) begin
        if (take[vc] && !credit_i[vc]) begin
          credit_q[vc] <= credit_q[vc] - 1'b1;
        end else if (credit_i[vc] && !take[vc]) begin
          credit_q[vc] <= credit_q[vc] + 1'b1;
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  cmg_class_e link_class;
  cmg_class_e send_class;

  assign link_class = cmg_msg_class(link_o.flit.hdr.mtype);
  assign send_class = cmg_msg_class(send_flit.hdr.mtype);

  for (genvar vc = 0; vc < NumClasses; vc++) begin : gen_credit_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[vc] |-> credit_q[vc] != '0)
    else $error("credit underflow on class %0d", vc);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     credit_i[vc] && !take[vc] |-> credit_q[vc] != FullCredit)
    else $error("credit overflow on class %0d", vc);

    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q[vc] <= FullCredit)
    else $error("credit count beyond buffer depth on class %0d", vc);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) link_o.valid |-> link_class == link_o.vc)
  else $error("flit left on the virtual channel of another class");

  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> send_class == send_vc)
  else $error("granted flit changed class in the crossbar");
`endif

endmodule
