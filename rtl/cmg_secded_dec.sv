module cmg_secded_dec (
    input  logic [ cmg_amo_pkg::SecdedDataW-1:0] data_i,
    input  logic [cmg_amo_pkg::SecdedCheckW-1:0] check_i,
    output logic [ cmg_amo_pkg::SecdedDataW-1:0] data_o,
    output logic                                 corrected_o,
    output logic                                 fatal_o
);

  import cmg_amo_pkg::*;

  logic [SecdedCheckW-1:0] recomputed;
  logic [SecdedCheckW-1:0] syndrome;
  logic [ SecdedDataW-1:0] flip;
  logic                    check_bit_error;

  cmg_secded_enc u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  assign syndrome = recomputed ^ check_i;

  // one data column or one check bit matches a single error
  always_comb begin
    for (int unsigned column = 0; column < SecdedDataW; column++) begin
      flip[column] = syndrome == SecdedColumns[column];
    end
  end

  always_comb begin
    check_bit_error = 1'b0;
    for (int unsigned row = 0; row < SecdedCheckW; row++) begin
      if (syndrome == SecdedCheckW'(1 << row)) begin
        check_bit_error = 1'b1;
      end
    end
  end

  assign data_o = data_i ^ flip;
  assign corrected_o = |flip || check_bit_error;
  assign fatal_o = syndrome != '0 && !corrected_o;

  // assertions
`ifndef SYNTHESIS
  initial begin
    for (int unsigned first = 0; first < SecdedDataW; first++) begin
      assert ($countones(SecdedColumns[first]) % 2 == 1 && $countones(SecdedColumns[first]) >= 3)
      else $fatal(1, "secded column %0d is not of odd weight above one", first);
      for (int unsigned second = first + 1; second < SecdedDataW; second++) begin
        assert (SecdedColumns[first] != SecdedColumns[second])
        else $fatal(1, "secded columns %0d and %0d are equal", first, second);
      end
    end
  end

  always_comb begin
    assert ($onehot0(flip))
    else $error("secded correction flips more than one bit");
  end
`endif

endmodule
