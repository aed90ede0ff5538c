module cmg_range_compare
  import cmg_pkg::*;
  import cmg_range_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type issue_t = range_issue_t,
    parameter int unsigned Entries = Cfg.range_entries
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 issue_valid_i,
    input  issue_t                               issue_i,
    input  logic   [Entries-1:0]                 issue_onehot_i,
    input  logic   [Entries-1:0][RangeAddrW-1:0] issue_base_i,
    input  logic   [Entries-1:0][RangeAddrW-1:0] issue_last_i,
    output logic                                 cmp_valid_o,
    output issue_t                               cmp_o,
    input  logic   [Entries-1:0][RangeAddrW-1:0] cmp_base_i,
    input  logic   [Entries-1:0][RangeAddrW-1:0] cmp_last_i,
    input  logic   [Entries-1:0][   TileIdW-1:0] cmp_tile_i,
    output logic   [Entries-1:0]                 overlap_o,
    output logic   [Entries-1:0]                 contained_o,
    output logic   [Entries-1:0]                 other_tile_o
);

  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [Entries-1:0][RangeAddrW-1:0] addr_vec_t;

  // one entry's address out of a one-hot select
  function automatic logic [RangeAddrW-1:0] addr_select(addr_vec_t entries, entry_vec_t onehot);
    logic [RangeAddrW-1:0] value;
    for (int unsigned bit_index = 0; bit_index < RangeAddrW; bit_index++) begin
      entry_vec_t column;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        column[entry] = entries[entry][bit_index];
      end
      value[bit_index] = |(column & onehot);
    end
    return value;
  endfunction

  // compare stage 1, the item against every entry of its domain
  logic                    cmp_valid_q;
  issue_t                  cmp_q;
  logic   [RangeAddrW-1:0] item_base_q;
  logic   [RangeAddrW-1:0] item_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= issue_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      cmp_q       <= issue_i;
      item_base_q <= addr_select(issue_base_i, issue_onehot_i);
      item_last_q <= addr_select(issue_last_i, issue_onehot_i);
    end
  end

  assign cmp_valid_o = cmp_valid_q;
  assign cmp_o = cmp_q;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      overlap_o[entry] = item_base_q <= cmp_last_i[entry] && item_last_q >= cmp_base_i[entry];
      contained_o[entry] = item_base_q >= cmp_base_i[entry] && item_last_q <= cmp_last_i[entry];
      other_tile_o[entry] = cmp_tile_i[entry] != cmp_q.op.tile;
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i && issue_i.op.op == OpGroup |-> $onehot(
      issue_onehot_i
  ) && (issue_onehot_i & ~issue_i.op.group) == '0)
  else $error("group item does not select exactly one entry of its group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i && issue_i.op.op != OpGroup |-> issue_i.last)
  else $error("operation other than a group issued in more than one step");
`endif

endmodule
