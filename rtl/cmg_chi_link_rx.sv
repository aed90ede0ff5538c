module cmg_chi_link_rx
  import cmg_chi_pkg::*;
#(
    parameter type flit_t = cmg_chi_dat_flit_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  clear_i,
    input  logic  run_i,
    input  logic  grant_i,
    output logic  issue_o,
    output logic  return_o,
    output logic  idle_o,
    input  logic  flitpend_i,
    input  logic  flitv_i,
    input  flit_t flit_i,
    output logic  lcrdv_o,
    output logic  valid_o,
    input  logic  ready_i,
    output flit_t flit_o
);

  localparam logic [ChiCreditW-1:0] MaxCredits = ChiCreditW'(ChiMaxCredits);

  logic                   flitv_q;
  flit_t                  flit_q;
  logic                   lcrdv_q;
  logic  [ChiCreditW-1:0] credit_q;
  logic                   link_flit;

  // pin registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flitv_q <= 1'b0;
    end else if (clear_i) begin
      flitv_q <= 1'b0;
    end else begin
      flitv_q <= flitv_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flitv_i) begin
      flit_q <= flit_i;
    end
  end

  // credit issue
  assign issue_o = run_i && grant_i && credit_q != MaxCredits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lcrdv_q <= 1'b0;
    end else if (clear_i) begin
      lcrdv_q <= 1'b0;
    end else begin
      lcrdv_q <= issue_o;
    end
  end

  assign lcrdv_o = lcrdv_q;

  // credits held by the transmitter, counted from the issue decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (clear_i) begin
      credit_q <= '0;
    end else if (issue_o && !flitv_q) begin
      credit_q <= credit_q + 1'b1;
    end else if (flitv_q && !issue_o) begin
      credit_q <= credit_q - 1'b1;
    end
  end

  assign idle_o = credit_q == '0;

  // link flits return a credit and stop here
  assign link_flit = flit_q.opcode == '0;
  assign return_o  = flitv_q && link_flit;
  assign valid_o   = flitv_q && !link_flit;
  assign flit_o    = flit_q;

  // assertions
`ifndef SYNTHESIS
  // a 4-bit count stays within 0 to 15 exactly when it never wraps
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   issue_o && !flitv_q |-> credit_q != MaxCredits)
  else $error("receive credit count above %0d", ChiMaxCredits);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) flitv_q |-> credit_q != '0)
  else $error("flit received without a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) issue_o |-> run_i)
  else $error("credit issued outside RUN");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) valid_o |-> ready_i)
  else $error("credited flit refused by the port");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) flitv_i |-> $past(flitpend_i))
  else $error("flit without FLITPEND in the cycle before");
`endif

endmodule
