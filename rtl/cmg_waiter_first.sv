module cmg_waiter_first #(
    parameter int unsigned Width  = 256,
    parameter int unsigned IndexW = Width > 1 ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] req_i,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  localparam int unsigned Levels = $clog2(Width);

  // balanced tree of two-input picks, lowest index wins
  logic [Levels:0][Width-1:0]             node_valid;
  logic [Levels:0][Width-1:0][IndexW-1:0] node_index;

  for (genvar leaf = 0; leaf < Width; leaf++) begin : gen_leaf
    assign node_valid[0][leaf] = req_i[leaf];
    assign node_index[0][leaf] = IndexW'(leaf);
  end

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    localparam int unsigned Nodes = Width >> (level + 1);

    for (genvar node = 0; node < Width; node++) begin : gen_node
      if (node < Nodes) begin : gen_pick
        assign node_valid[level+1][node] = node_valid[level][2*node] || node_valid[level][2*node+1];
        assign node_index[level+1][node] = node_valid[level][2*node] ?
            node_index[level][2*node] : node_index[level][2*node+1];
      end else begin : gen_unused
        assign node_valid[level+1][node] = 1'b0;
        assign node_index[level+1][node] = '0;
      end
    end
  end

  assign found_o = node_valid[Levels][0];
  assign index_o = node_index[Levels][0];

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (Width >= 2 && (Width & (Width - 1)) == 0)
    else $fatal(1, "cmg_waiter_first: Width must be a power of two");
  end

  always_comb begin
    if (found_o) begin
      assert (req_i[index_o] && (index_o == '0 || (req_i & ((Width'(1) << index_o) - 1'b1)) == '0))
      else $error("pick is not the lowest request");
    end
  end
`endif

endmodule
