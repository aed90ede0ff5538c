module cmg_chi_link_tx
  import cmg_chi_pkg::*;
#(
    parameter type flit_t = cmg_chi_dat_flit_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  clear_i,
    input  logic  run_i,
    input  logic  deactivate_i,
    input  logic  link_ack_i,
    output logic  idle_o,
    output logic  flitpend_o,
    output logic  flitv_o,
    output flit_t flit_o,
    input  logic  lcrdv_i,
    input  logic  valid_i,
    output logic  ready_o,
    input  flit_t flit_i
);

  localparam logic [ChiCreditW-1:0] MaxCredits = ChiCreditW'(ChiMaxCredits);

  logic                   lcrdv_q;
  logic  [ChiCreditW-1:0] credit_q;
  logic                   give_back;
  logic                   send;
  logic                   pend_q;
  logic                   flitv_q;
  flit_t                  flit_q;

  // pin register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lcrdv_q <= 1'b0;
    end else if (clear_i) begin
      lcrdv_q <= 1'b0;
    end else begin
      lcrdv_q <= lcrdv_i;
    end
  end

  // protocol flits in RUN, link flits in DEACTIVATE
  assign ready_o   = run_i && credit_q != '0;
  assign give_back = deactivate_i && credit_q != '0;
  assign send      = (valid_i && ready_o) || give_back;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (clear_i) begin
      credit_q <= '0;
    end else if (lcrdv_q && !send) begin
      credit_q <= credit_q + 1'b1;
    end else if (send && !lcrdv_q) begin
      credit_q <= credit_q - 1'b1;
    end
  end

  assign idle_o = credit_q == '0;

  // A flit can follow in every cycle in which the partner acknowledges the link, so FLITPEND
  // is a copy of that acknowledge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
    end else if (clear_i) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= link_ack_i;
    end
  end

  assign flitpend_o = pend_q;

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flitv_q <= 1'b0;
    end else if (clear_i) begin
      flitv_q <= 1'b0;
    end else begin
      flitv_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      flit_q <= give_back ? flit_t'('0) : flit_i;
    end
  end

  assign flitv_o = flitv_q;
  assign flit_o  = flit_q;

  // assertions
`ifndef SYNTHESIS
  // a 4-bit count stays within 0 to 15 exactly when it never wraps
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   lcrdv_q && !send |-> credit_q != MaxCredits)
  else $error("credit received beyond %0d", ChiMaxCredits);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) send |-> credit_q != '0)
  else $error("flit sent without a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) send |-> pend_q)
  else $error("flit sent without FLITPEND in the cycle before");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   deactivate_i && credit_q != '0 |-> send)
  else $error("credit kept in DEACTIVATE");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) !(run_i && deactivate_i))
  else $error("transmit link in RUN and DEACTIVATE at once");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   valid_i && !ready_o |=> valid_i)
  else $error("port withdrew a flit before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   valid_i && !ready_o |=> $stable(
      flit_i
  ))
  else $error("port changed a flit before it was taken");
`endif

endmodule
