module cmg_slice_amo_arb (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     mesh_valid_i,
    output logic                     mesh_ready_o,
    input  cmg_amo_pkg::cmg_amo_in_t mesh_i,
    input  logic                     chi_valid_i,
    output logic                     chi_ready_o,
    input  cmg_chi_pkg::cmg_amo_in_t chi_i,
    output logic                     unit_valid_o,
    input  logic                     unit_ready_i,
    output cmg_amo_pkg::cmg_amo_in_t unit_o,
    input  logic                     chi_ans_valid_i,
    output logic                     chi_idle_o
);

  localparam int unsigned CountW = cmg_chi_pkg::ChiEntryCountW;

  logic              pick_chi;
  logic              prefer_chi_q;
  logic              chi_taken;
  logic [CountW-1:0] chi_count_q;

  // round robin between the mesh and the CHI port, the loser first next time
  assign pick_chi = chi_valid_i && (!mesh_valid_i || prefer_chi_q);
  assign unit_valid_o = mesh_valid_i || chi_valid_i;
  assign unit_o = pick_chi ? cmg_amo_pkg::cmg_amo_in_t'(chi_i) : mesh_i;
  assign mesh_ready_o = unit_ready_i && !pick_chi;
  assign chi_ready_o = unit_ready_i && pick_chi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_chi_q <= 1'b0;
    end else if (mesh_valid_i && chi_valid_i && unit_ready_i) begin
      prefer_chi_q <= !pick_chi;
    end
  end

  // CHI operations inside the AMO unit, so the port knows when none from before chi_rst_ni is left
  assign chi_taken = chi_valid_i && chi_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chi_count_q <= '0;
    end else begin
      chi_count_q <= chi_count_q + CountW'(chi_taken) - CountW'(chi_ans_valid_i);
    end
  end

  assign chi_idle_o = chi_count_q == '0;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) chi_ans_valid_i |-> chi_count_q != '0 ||
                   chi_taken)
  else $error("CHI answer with no CHI operation in the AMO unit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) chi_count_q != '1)
  else $error("CHI operation count overflowed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mesh_valid_i && chi_valid_i && unit_ready_i |=> !(mesh_valid_i && chi_valid_i &&
                   $past(
      pick_chi
  ) == pick_chi))
  else $error("AMO input granted the same source twice while both waited");
`endif

endmodule
