module cmg_slice_merge #(
    parameter int unsigned NumInputs = 2,
    parameter type flit_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i[NumInputs],
    output logic  ready_o[NumInputs],
    input  flit_t flit_i [NumInputs],
    output logic  valid_o,
    input  logic  ready_i,
    output flit_t flit_o
);

  localparam int unsigned IndexW = NumInputs > 1 ? $clog2(NumInputs) : 1;

  logic              hold_q;
  logic [IndexW-1:0] held_q;
  logic [IndexW-1:0] next_q;
  logic [IndexW-1:0] pick;
  logic [IndexW-1:0] choice;
  logic              found;

  // round robin from the pointer
  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int unsigned i = 0; i < NumInputs; i++) begin
      if (!found && valid_i[i] && IndexW'(i) >= next_q) begin
        found = 1'b1;
        pick  = IndexW'(i);
      end
    end
    for (int unsigned i = 0; i < NumInputs; i++) begin
      if (!found && valid_i[i]) begin
        found = 1'b1;
        pick  = IndexW'(i);
      end
    end
  end

  // a flit offered and refused stays offered
  assign choice  = hold_q ? held_q : pick;
  assign valid_o = hold_q || found;
  assign flit_o  = flit_i[choice];

  always_comb begin
    for (int unsigned i = 0; i < NumInputs; i++) begin
      ready_o[i] = valid_o && ready_i && choice == IndexW'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      held_q <= '0;
      next_q <= '0;
    end else begin
      hold_q <= valid_o && !ready_i;
      held_q <= choice;
      if (valid_o && ready_i) begin
        next_q <= choice == IndexW'(NumInputs - 1) ? '0 : choice + 1'b1;
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> valid_i[held_q])
  else $error("merge input withdrew a refused flit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i |=> valid_o && $stable(
      flit_o
  ))
  else $error("merge output changed while waiting");
`endif

endmodule
