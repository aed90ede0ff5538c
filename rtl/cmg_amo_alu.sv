module cmg_amo_alu (
    input  cmg_pkg::cmg_amo_op_e                              op_i,
    input  logic                                              size64_i,
    input  logic                                              half_i,
    input  logic                                              endian_i,
    input  logic                 [cmg_amo_pkg::ByteMaskW-1:0] byte_mask_i,
    input  logic                 [        cmg_pkg::DataW-1:0] word_i,
    input  logic                 [        cmg_pkg::DataW-1:0] operand_i,
    input  logic                 [        cmg_pkg::DataW-1:0] compare_i,
    output logic                 [        cmg_pkg::DataW-1:0] word_o,
    output logic                 [        cmg_pkg::DataW-1:0] old_o,
    output logic                                              changed_o,
    output logic                                              equal_o
);

  import cmg_pkg::*;
  import cmg_amo_pkg::*;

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

  // A masked store acts on the whole word in its lanes, whatever its size.
  // The operand of a reversed operation comes already reversed from s1.
  logic             whole;
  logic             reverse;
  logic [HalfW-1:0] view_half;
  logic [DataW-1:0] view_word;
  logic [DataW-1:0] lane_mask;

  assign whole = size64_i || op_i == AmoStoreMasked;
  assign reverse = endian_i && amo_is_arithmetic(op_i);
  assign view_half = reverse ? HalfW'(amo_reverse_bytes(DataW'(old_half), 1'b0)) : old_half;
  assign view_word = reverse ? amo_reverse_bytes(word_i, 1'b1) : word_i;

  always_comb begin
    for (int unsigned lane = 0; lane < ByteMaskW; lane++) begin
      lane_mask[8*lane+:8] = {8{byte_mask_i[lane]}};
    end
  end

  // 32-bit operands are extended so that one 64-bit datapath serves both sizes
  always_comb begin
    if (whole) begin
      left = view_word;
      right = operand_i;
      expected = compare_i;
    end else if (signed_op) begin
      left = {{HalfW{view_half[HalfW-1]}}, view_half};
      right = {{HalfW{operand_i[HalfW-1]}}, operand_i[HalfW-1:0]};
      expected = DataW'(compare_i[HalfW-1:0]);
    end else begin
      left = DataW'(view_half);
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
      AmoStoreMasked: begin
        result = (right & lane_mask) | (left & ~lane_mask);
        changed_o = |((left ^ right) & lane_mask);
      end
      default: begin
        result = left;
        changed_o = 1'b0;
      end
    endcase
  end

  // back to memory byte order
  always_comb begin
    if (whole) begin
      word_o = reverse ? amo_reverse_bytes(result, 1'b1) : result;
    end else if (half_i) begin
      word_o = {
        reverse ? HalfW'(amo_reverse_bytes(result, 1'b0)) : result[HalfW-1:0], word_i[HalfW-1:0]
      };
    end else begin
      word_o = {
        word_i[DataW-1:HalfW], reverse ? HalfW'(amo_reverse_bytes(result, 1'b0)) : result[HalfW-1:0]
      };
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
