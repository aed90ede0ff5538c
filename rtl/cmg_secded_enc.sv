module cmg_secded_enc (
    input  logic [ cmg_amo_pkg::SecdedDataW-1:0] data_i,
    output logic [cmg_amo_pkg::SecdedCheckW-1:0] check_o
);

  import cmg_amo_pkg::*;

  always_comb begin
    for (int unsigned row = 0; row < SecdedCheckW; row++) begin
      check_o[row] = ^(data_i & SecdedRows[row]);
    end
  end

endmodule
