module cmg_range_home_props
  import cmg_pkg::*;
#(
    parameter int unsigned Domains = DomainsPerSlice,
    parameter int unsigned Entries = 64
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic [Domains-1:0][Entries-1:0][           1:0] state_q,
    input logic [Domains-1:0][Entries-1:0][   TileIdW-1:0] tile_q,
    input logic [Domains-1:0][Entries-1:0][      TagW-1:0] tag_q,
    input logic [Domains-1:0][Entries-1:0][RangeAddrW-1:0] base_q,
    input logic [Domains-1:0][Entries-1:0][RangeAddrW-1:0] last_q
);

  // codes of entry_state_e
  localparam logic [1:0] Free = 2'd0;
  localparam logic [1:0] Collect = 2'd1;
  localparam logic [1:0] Wait = 2'd2;
  localparam logic [1:0] Held = 2'd3;

  function automatic logic overlaps(logic [RangeAddrW-1:0] base_a, logic [RangeAddrW-1:0] last_a,
                                    logic [RangeAddrW-1:0] base_b, logic [RangeAddrW-1:0] last_b);
    return base_a <= last_b && last_a >= base_b;
  endfunction

  // entry states one cycle back, and the cycle in which each waiting entry's
  // group was decided to wait, which orders the waiting groups by age
  logic   [Domains-1:0][Entries-1:0][1:0] past_state_q;
  longint                                 now_q;
  longint                                 stamp_q      [Domains][Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_state_q <= '0;
      now_q        <= 0;
    end else begin
      past_state_q <= state_q;
      now_q        <= now_q + 1;
      for (int domain = 0; domain < Domains; domain++) begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (past_state_q[domain][entry] == Collect && state_q[domain][entry] == Wait) begin
            stamp_q[domain][entry] <= now_q;
          end
        end
      end
    end
  end

  // held entries of different tiles that overlap, and a window whose entries
  // are not all in one state
  logic held_overlap;
  logic split_group;

  always_comb begin
    held_overlap = 1'b0;
    split_group  = 1'b0;
    for (int domain = 0; domain < Domains; domain++) begin
      for (int first = 0; first < Entries; first++) begin
        if (state_q[domain][first] != Free) begin
          for (int second = first + 1; second < Entries; second++) begin
            if (state_q[domain][first] == Held && state_q[domain][second] == Held &&
                tile_q[domain][first] != tile_q[domain][second] &&
                overlaps(
                    base_q[domain][first],
                    last_q[domain][first],
                    base_q[domain][second],
                    last_q[domain][second]
                )) begin
              held_overlap = 1'b1;
            end
            if (state_q[domain][second] != Free &&
                tile_q[domain][first] == tile_q[domain][second] &&
                tag_q[domain][first] == tag_q[domain][second] &&
                state_q[domain][first] != state_q[domain][second]) begin
              split_group = 1'b1;
            end
          end
        end
      end
    end
  end

  // A group granted now while a group that waited before it, still waits and
  // was compatible in the cycle before the grant. Entries keep their contents
  // until they are stored again, which takes a free entry, so the contents
  // read now are those of the cycle before for every entry that was in use.
  logic [Domains-1:0] granted;
  logic [Domains-1:0] passed_over;

  always_comb begin
    passed_over = '0;
    for (int domain = 0; domain < Domains; domain++) begin
      logic   [Entries-1:0] grant_vec;
      logic   [Entries-1:0] conflict;
      logic                 grant_new;
      longint               grant_stamp;
      grant_new   = 1'b0;
      grant_stamp = 0;
      for (int entry = 0; entry < Entries; entry++) begin
        grant_vec[entry] = state_q[domain][entry] == Held &&
            (past_state_q[domain][entry] == Collect || past_state_q[domain][entry] == Wait);
        if (grant_vec[entry]) begin
          grant_new   = past_state_q[domain][entry] == Collect;
          grant_stamp = stamp_q[domain][entry];
        end
      end
      granted[domain] = |grant_vec;

      if (granted[domain]) begin
        // an item conflicts with an entry of another tile that overlaps it and
        // is held or waits in an older group, unless it lies inside a range its
        // own tile holds
        for (int item = 0; item < Entries; item++) begin
          logic nested;
          logic clash;
          nested = 1'b0;
          clash  = 1'b0;
          if (past_state_q[domain][item] == Wait) begin
            for (int other = 0; other < Entries; other++) begin
              if (past_state_q[domain][other] == Held &&
                  tile_q[domain][other] == tile_q[domain][item] &&
                  base_q[domain][other] <= base_q[domain][item] &&
                  last_q[domain][item] <= last_q[domain][other]) begin
                nested = 1'b1;
              end
              if ((past_state_q[domain][other] == Held ||
                   (past_state_q[domain][other] == Wait &&
                    stamp_q[domain][other] < stamp_q[domain][item])) &&
                  tile_q[domain][other] != tile_q[domain][item] &&
                  overlaps(
                      base_q[domain][item],
                      last_q[domain][item],
                      base_q[domain][other],
                      last_q[domain][other]
                  )) begin
                clash = 1'b1;
              end
            end
          end
          conflict[item] = clash && !nested;
        end

        // older groups that still wait and have no conflicting item
        for (int member = 0; member < Entries; member++) begin
          if (past_state_q[domain][member] == Wait && state_q[domain][member] == Wait &&
              (grant_new || stamp_q[domain][member] < grant_stamp)) begin
            logic compatible;
            compatible = 1'b1;
            for (int item = 0; item < Entries; item++) begin
              if (past_state_q[domain][item] == Wait &&
                  tile_q[domain][item] == tile_q[domain][member] &&
                  tag_q[domain][item] == tag_q[domain][member] &&
                  stamp_q[domain][item] == stamp_q[domain][member] && conflict[item]) begin
                compatible = 1'b0;
              end
            end
            if (compatible) begin
              passed_over[domain] = 1'b1;
            end
          end
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_overlap)
  else $error("held entries of two tiles overlap");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !split_group)
  else $error("entries of one window in different states");

  for (genvar domain = 0; domain < Domains; domain++) begin : gen_order_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) granted[domain] |-> !passed_over[domain])
    else $error("domain %0d granted a group while an older compatible group waits", domain);
  end

endmodule

bind cmg_range_entries cmg_range_home_props #(
    .Domains(Domains),
    .Entries(Entries)
) u_range_props (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .state_q(state_q),
    .tile_q (tile_q),
    .tag_q  (tag_q),
    .base_q (base_q),
    .last_q (last_q)
);
