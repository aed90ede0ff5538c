module cmg_range_count #(
    parameter int unsigned Width  = 64,
    parameter int unsigned CountW = $clog2(Width + 1)
) (
    input  logic [ Width-1:0] bits_i,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned TreeSize = 2 ** $clog2(Width);

  // adder tree
  function automatic logic [CountW-1:0] count_bits(logic [Width-1:0] bits);
    logic [TreeSize-1:0][CountW-1:0] sums;
    sums = '0;
    for (int unsigned entry = 0; entry < Width; entry++) begin
      sums[entry] = CountW'(bits[entry]);
    end
    for (int unsigned width = TreeSize / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        sums[index] = sums[2*index] + sums[2*index+1];
      end
    end
    return sums[0];
  endfunction

  assign count_o = count_bits(bits_i);

  // assertions
`ifndef SYNTHESIS
  always_comb begin
    assert (count_o == CountW'($countones(bits_i)))
    else $error("adder tree count differs from the number of set bits");
  end
`endif

endmodule
