module cmg_range_groups #(
    parameter int unsigned Slots  = 32,
    parameter int unsigned StampW = 32
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        add_i,
    input  logic [cmg_pkg::TileIdW-1:0] add_tile_i,
    input  logic [   cmg_pkg::TagW-1:0] add_tag_i,
    input  logic [          StampW-1:0] add_stamp_i,
    input  logic                        remove_i,
    input  logic [   $clog2(Slots)-1:0] remove_slot_i,
    input  logic                        purge_i,
    input  logic [cmg_pkg::TileIdW-1:0] purge_tile_i,
    input  logic                        pass_clear_i,
    input  logic                        take_i,
    output logic                        oldest_valid_o,
    output logic [   $clog2(Slots)-1:0] oldest_slot_o,
    output logic [cmg_pkg::TileIdW-1:0] oldest_tile_o,
    output logic [   cmg_pkg::TagW-1:0] oldest_tag_o,
    input  logic [   $clog2(Slots)-1:0] stamp_slot_i,
    output logic [          StampW-1:0] stamp_o,
    output logic [ $clog2(Slots+1)-1:0] count_o
);

  import cmg_pkg::*;

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned CountW = $clog2(Slots + 1);

  logic [Slots-1:0]              valid_q;
  logic [Slots-1:0]              taken_q;
  logic [Slots-1:0][TileIdW-1:0] tile_q;
  logic [Slots-1:0][   TagW-1:0] tag_q;
  logic [Slots-1:0][ StampW-1:0] stamp_q;
  // older_q[a][b] is set when slot a was added before slot b
  logic [Slots-1:0][  Slots-1:0] older_q;

  // free slot for a new group
  logic [Slots-1:0]              free_onehot;

  assign free_onehot = ~valid_q & (valid_q + 1'b1);

  // oldest group not yet taken by the running pass
  logic [Slots-1:0] candidate;
  logic [Slots-1:0] oldest;

  assign candidate = valid_q & ~taken_q;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      logic blocked;
      blocked = 1'b0;
      for (int other = 0; other < Slots; other++) begin
        blocked |= candidate[other] && older_q[other][slot];
      end
      oldest[slot] = candidate[slot] && !blocked;
    end
  end

  always_comb begin
    oldest_slot_o = '0;
    oldest_tile_o = '0;
    oldest_tag_o  = '0;
    stamp_o       = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (oldest[slot]) begin
        oldest_slot_o |= SlotW'(slot);
        oldest_tile_o |= tile_q[slot];
        oldest_tag_o |= tag_q[slot];
      end
      if (stamp_slot_i == SlotW'(slot)) begin
        stamp_o |= stamp_q[slot];
      end
    end
  end

  assign oldest_valid_o = |candidate;

  always_comb begin
    count_o = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      count_o += CountW'(valid_q[slot]);
    end
  end

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      taken_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (remove_i && remove_slot_i == SlotW'(slot)) begin
          valid_q[slot] <= 1'b0;
        end
        if (purge_i && tile_q[slot] == purge_tile_i) begin
          valid_q[slot] <= 1'b0;
        end
        if (pass_clear_i) begin
          taken_q[slot] <= 1'b0;
        end
        if (take_i && oldest[slot]) begin
          taken_q[slot] <= 1'b1;
        end
        // a group added now waits for the next pass
        if (add_i && free_onehot[slot]) begin
          valid_q[slot] <= 1'b1;
          taken_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (add_i && free_onehot[slot]) begin
        tile_q[slot]  <= add_tile_i;
        tag_q[slot]   <= add_tag_i;
        stamp_q[slot] <= add_stamp_i;
      end
      for (int unsigned other = 0; other < Slots; other++) begin
        if (add_i && free_onehot[other]) begin
          older_q[slot][other] <= valid_q[slot];
        end else if (add_i && free_onehot[slot]) begin
          older_q[slot][other] <= 1'b0;
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) add_i |-> $onehot(free_onehot))
  else $error("no free group slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> oldest_valid_o)
  else $error("pass took a group that does not exist");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest))
  else $error("two oldest groups");

  assert property (@(posedge clk_i) disable iff (!rst_ni) |candidate |-> |oldest)
  else $error("age order has a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) remove_i |-> valid_q[remove_slot_i])
  else $error("removed group slot is not in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(add_i && take_i))
  else $error("group added during a pass");
`endif

endmodule
