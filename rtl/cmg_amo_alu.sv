module cmg_amo_alu (
    input  cmg_pkg::cmg_amo_op_e                      op_i,
    input  logic                                      size64_i,
    input  logic                                      half_i,
    input  logic                 [cmg_pkg::DataW-1:0] word_i,
    input  logic                 [cmg_pkg::DataW-1:0] operand_i,
    input  logic                 [cmg_pkg::DataW-1:0] compare_i,
    output logic                 [cmg_pkg::DataW-1:0] word_o,
    output logic                 [cmg_pkg::DataW-1:0] old_o,
    output logic                                      changed_o,
    output logic                                      equal_o
);

  import cmg_pkg::*;

  localparam int unsigned HalfW = DataW / 2;

  logic [HalfW-1:0] old_half;
  logic             signed_op;
  logic [DataW-1:0] left;
  logic [DataW-1:0] right;
  logic [DataW-1:0] expected;
  logic [DataW-1:0] sum;
  logic             less_signed;
  logic             less_unsigned;
  logic             cas_match;
  logic [DataW-1:0] result;

  assign old_half = half_i ? word_i[DataW-1:HalfW] : word_i[HalfW-1:0];
  assign signed_op = op_i == AmoSmin || op_i == AmoSmax;
  assign old_o = size64_i ? word_i : DataW'(old_half);

  // 32-bit operands are extended so that one 64-bit datapath serves both sizes
  always_comb begin
    if (size64_i) begin
      left = word_i;
      right = operand_i;
      expected = compare_i;
    end else if (signed_op) begin
      left = {{HalfW{old_half[HalfW-1]}}, old_half};
      right = {{HalfW{operand_i[HalfW-1]}}, operand_i[HalfW-1:0]};
      expected = DataW'(compare_i[HalfW-1:0]);
    end else begin
      left = DataW'(old_half);
      right = DataW'(operand_i[HalfW-1:0]);
      expected = DataW'(compare_i[HalfW-1:0]);
    end
  end

  assign sum = left + right;
  assign less_signed = $signed(left) < $signed(right);
  assign less_unsigned = left < right;
  assign equal_o = left == right;
  assign cas_match = left == expected;

  // changed_o is taken from the compares, not from the result, to keep it off the adder
  always_comb begin
    unique case (op_i)
      AmoSwap: begin
        result = right;
        changed_o = !equal_o;
      end
      AmoAdd: begin
        result = sum;
        changed_o = right != '0;
      end
      AmoAnd: begin
        result = left & right;
        changed_o = |(left & ~right);
      end
      AmoOr: begin
        result = left | right;
        changed_o = |(~left & right);
      end
      AmoXor: begin
        result = left ^ right;
        changed_o = right != '0;
      end
      AmoSmin: begin
        result = less_signed ? left : right;
        changed_o = !less_signed && !equal_o;
      end
      AmoSmax: begin
        result = less_signed ? right : left;
        changed_o = less_signed;
      end
      AmoUmin: begin
        result = less_unsigned ? left : right;
        changed_o = !less_unsigned && !equal_o;
      end
      AmoUmax: begin
        result = less_unsigned ? right : left;
        changed_o = less_unsigned;
      end
      AmoCas: begin
        result = cas_match ? right : left;
        changed_o = cas_match && !equal_o;
      end
      default: begin
        result = left;
        changed_o = 1'b0;
      end
    endcase
  end

  always_comb begin
    if (size64_i) begin
      word_o = result;
    end else if (half_i) begin
      word_o = {result[HalfW-1:0], word_i[HalfW-1:0]};
    end else begin
      word_o = {word_i[DataW-1:HalfW], result[HalfW-1:0]};
    end
  end

  // assertions
`ifndef SYNTHESIS
  always_comb begin
    assert (changed_o == (word_o != word_i))
    else $error("value-changed flag disagrees with the new word");
  end
`endif

endmodule
