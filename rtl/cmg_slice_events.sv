module cmg_slice_events #(
    parameter int unsigned NumUnits = 5
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  cmg_pkg::cmg_slice_event_t unit_event_i[NumUnits],
    output cmg_pkg::cmg_slice_event_t event_o
);

  import cmg_pkg::*;

  cmg_slice_event_t event_any;
  cmg_slice_event_t event_q;

  // each unit drives only its own fields
  always_comb begin
    event_any = '0;
    for (int unsigned unit = 0; unit < NumUnits; unit++) begin
      event_any = event_any | unit_event_i[unit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_any;
    end
  end

  assign event_o = event_q;

  // assertions
`ifndef SYNTHESIS
  for (genvar unit = 0; unit < NumUnits; unit++) begin : gen_event_checks
    for (genvar other = unit + 1; other < NumUnits; other++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (unit_event_i[unit] & unit_event_i[other]) == '0)
      else $error("units %0d and %0d drove one event field", unit, other);
    end
  end

  // both strobes in one cycle, so that ACQ_SHARED never reads above ACQ
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_any.acq_shared |-> event_any.acq)
  else $error("shared ACQ strobed without ACQ");
`endif

endmodule
