module cmg_range_entries
  import cmg_pkg::*;
  import cmg_range_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type request_t = range_request_t,
    parameter type op_t = range_op_t,
    parameter type issue_t = range_issue_t,
    parameter int unsigned Domains = Cfg.range_domains,
    parameter int unsigned DomW = Domains > 1 ? $clog2(Domains) : 1,
    parameter int unsigned Entries = Cfg.range_entries,
    parameter int unsigned CountW = $clog2(Entries + 1),
    parameter int unsigned StampW = StatW
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  request_t                                          in_i,
    input  logic                                              store_i,
    input  logic             [   Entries-1:0]                 store_onehot_i,
    input  logic             [RangeAddrW-1:0]                 store_last_i,
    input  logic                                              purge_i,
    output logic             [   Domains-1:0]                 purge_wake_o,
    output entry_state_e     [   Entries-1:0]                 in_state_o,
    output logic             [   Entries-1:0][   TileIdW-1:0] in_tile_o,
    output logic             [   Entries-1:0][      TagW-1:0] in_tag_o,
    output logic             [    CountW-1:0]                 in_open_count_o,
    input  logic             [      DomW-1:0]                 pass_domain_i,
    output entry_state_e     [   Entries-1:0]                 pass_state_o,
    output logic             [   Entries-1:0][   TileIdW-1:0] pass_tile_o,
    output logic             [   Entries-1:0][      TagW-1:0] pass_tag_o,
    input  logic             [      DomW-1:0]                 issue_domain_i,
    output logic             [   Entries-1:0][RangeAddrW-1:0] issue_base_o,
    output logic             [   Entries-1:0][RangeAddrW-1:0] issue_last_o,
    input  logic                                              cmp_valid_i,
    input  issue_t                                            cmp_i,
    output logic             [   Entries-1:0][RangeAddrW-1:0] cmp_base_o,
    output logic             [   Entries-1:0][RangeAddrW-1:0] cmp_last_o,
    output logic             [   Entries-1:0][   TileIdW-1:0] cmp_tile_o,
    input  logic             [   Entries-1:0]                 overlap_i,
    input  logic             [   Entries-1:0]                 contained_i,
    input  logic             [   Entries-1:0]                 other_tile_i,
    output logic                                              dec_valid_o,
    output op_t                                               dec_op_o,
    output logic                                              dec_answers_o,
    input  logic             [   Domains-1:0][    StampW-1:0] slot_stamp_i,
    input  logic             [    StampW-1:0]                 now_i,
    output logic                                              end_release_o,
    output logic                                              answer_valid_o,
    output cmg_status_e                                       answer_status_o,
    output logic             [   Domains-1:0]                 group_add_o,
    output logic             [   Domains-1:0]                 group_remove_o,
    output cmg_slice_event_t                                  event_o
);

  localparam int unsigned HeldLimit = Cfg.range_held_limit;
  localparam int unsigned OpenLimit = Cfg.range_open_limit;

  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [Entries-1:0][RangeAddrW-1:0] addr_vec_t;
  typedef logic [Entries-1:0][TileIdW-1:0] tile_vec_t;
  typedef logic [Entries-1:0][TagW-1:0] tag_vec_t;
  typedef entry_state_e [Entries-1:0] state_vec_t;

  // domain views, written with constant indices so that synthesis builds plain muxes
  function automatic addr_vec_t addr_view(addr_vec_t [Domains-1:0] bank, logic [DomW-1:0] domain);
    addr_vec_t view;
    view = bank[0];
    for (int unsigned index = 1; index < Domains; index++) begin
      if (domain == DomW'(index)) begin
        view = bank[index];
      end
    end
    return view;
  endfunction

  function automatic tile_vec_t tile_view(tile_vec_t [Domains-1:0] bank, logic [DomW-1:0] domain);
    tile_vec_t view;
    view = bank[0];
    for (int unsigned index = 1; index < Domains; index++) begin
      if (domain == DomW'(index)) begin
        view = bank[index];
      end
    end
    return view;
  endfunction

  function automatic tag_vec_t tag_view(tag_vec_t [Domains-1:0] bank, logic [DomW-1:0] domain);
    tag_vec_t view;
    view = bank[0];
    for (int unsigned index = 1; index < Domains; index++) begin
      if (domain == DomW'(index)) begin
        view = bank[index];
      end
    end
    return view;
  endfunction

  function automatic state_vec_t state_view(state_vec_t [Domains-1:0] bank,
                                            logic [DomW-1:0] domain);
    state_vec_t view;
    view = bank[0];
    for (int unsigned index = 1; index < Domains; index++) begin
      if (domain == DomW'(index)) begin
        view = bank[index];
      end
    end
    return view;
  endfunction

  // entry storage, one bank per domain
  state_vec_t [Domains-1:0]             state_q;
  entry_vec_t [Domains-1:0]             visited_q;
  tile_vec_t  [Domains-1:0]             tile_q;
  tag_vec_t   [Domains-1:0]             tag_q;
  addr_vec_t  [Domains-1:0]             base_q;
  addr_vec_t  [Domains-1:0]             last_q;
  logic       [Domains-1:0][CountW-1:0] held_count_q;
  logic       [Domains-1:0][CountW-1:0] open_count_q;
  logic       [Domains-1:0]             block_q;

  // views for the input register, the pass, the stream and compare stage 1
  always_comb begin
    in_state_o = state_view(state_q, in_i.domain);
    in_tile_o = tile_view(tile_q, in_i.domain);
    in_tag_o = tag_view(tag_q, in_i.domain);
    in_open_count_o = open_count_q[0];
    for (int unsigned domain = 1; domain < Domains; domain++) begin
      if (in_i.domain == DomW'(domain)) begin
        in_open_count_o = open_count_q[domain];
      end
    end
    pass_state_o = state_view(state_q, pass_domain_i);
    pass_tile_o  = tile_view(tile_q, pass_domain_i);
    pass_tag_o   = tag_view(tag_q, pass_domain_i);
    issue_base_o = addr_view(base_q, issue_domain_i);
    issue_last_o = addr_view(last_q, issue_domain_i);
    cmp_base_o   = addr_view(base_q, cmp_i.op.domain);
    cmp_last_o   = addr_view(last_q, cmp_i.op.domain);
    cmp_tile_o   = tile_view(tile_q, cmp_i.op.domain);
  end

  // purge counts per domain
  entry_vec_t [Domains-1:0]             purge_vec;
  entry_vec_t [Domains-1:0]             purge_held_vec;
  entry_vec_t [Domains-1:0]             purge_open_vec;
  logic       [Domains-1:0][CountW-1:0] purge_held;
  logic       [Domains-1:0][CountW-1:0] purge_open;
  logic       [Domains-1:0]             purge_wake;

  always_comb begin
    for (int domain = 0; domain < Domains; domain++) begin
      entry_vec_t held_vec;
      entry_vec_t wait_vec;
      for (int entry = 0; entry < Entries; entry++) begin
        purge_vec[domain][entry] = state_q[domain][entry] != EntryFree &&
            tile_q[domain][entry] == in_i.tile;
        held_vec[entry] = state_q[domain][entry] == EntryHeld;
        wait_vec[entry] = state_q[domain][entry] == EntryWait;
      end
      purge_held_vec[domain] = purge_vec[domain] & held_vec;
      purge_open_vec[domain] = purge_vec[domain] & ~held_vec;
      purge_wake[domain] = |(purge_vec[domain] & (held_vec | wait_vec));
    end
  end

  for (genvar domain = 0; domain < Domains; domain++) begin : gen_purge_count
    cmg_range_count #(
        .Width(Entries)
    ) u_held (
        .bits_i (purge_held_vec[domain]),
        .count_o(purge_held[domain])
    );

    cmg_range_count #(
        .Width(Entries)
    ) u_open (
        .bits_i (purge_open_vec[domain]),
        .count_o(purge_open[domain])
    );
  end

  assign purge_wake_o = purge_wake;

  // compare stage 2 and the decision
  logic       dec_valid_q;
  op_t        dec_op_q;
  logic       dec_answers_q;
  entry_vec_t dec_overlap_q;
  entry_vec_t dec_inside_q;
  entry_vec_t dec_other_q;
  logic       dec_first_q;
  logic       dec_last_q;
  logic       conflict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= cmp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_valid_i) begin
      dec_op_q      <= cmp_i.op;
      dec_answers_q <= cmp_i.answers;
      dec_first_q   <= cmp_i.first;
      dec_last_q    <= cmp_i.last;
      dec_overlap_q <= overlap_i;
      dec_inside_q  <= contained_i;
      dec_other_q   <= other_tile_i;
    end
  end

  assign dec_valid_o   = dec_valid_q;
  assign dec_op_o      = dec_op_q;
  assign dec_answers_o = dec_answers_q;

  entry_vec_t              held_vec;
  entry_vec_t              wait_vec;
  entry_vec_t              collect_vec;
  entry_vec_t              older_vec;
  logic                    own_inside;
  logic                    item_conflict;
  logic                    group_conflict;
  logic                    tile_holds;
  logic       [  CountW:0] held_after;
  logic                    fits;
  logic                    decide;
  logic                    grant;
  logic                    refuse_full;
  logic                    to_wait;
  logic                    refuse_room;
  logic                    free_group;
  logic                    end_release;
  logic                    pass_clear;

  state_vec_t              dec_state;
  entry_vec_t              dec_visited;
  logic       [CountW-1:0] dec_held_count;
  logic                    dec_block;
  logic       [StampW-1:0] dec_stamp;

  always_comb begin
    dec_state = state_view(state_q, dec_op_q.domain);
    dec_visited = visited_q[0];
    dec_held_count = held_count_q[0];
    dec_block = block_q[0];
    dec_stamp = slot_stamp_i[0];
    for (int unsigned domain = 1; domain < Domains; domain++) begin
      if (dec_op_q.domain == DomW'(domain)) begin
        dec_visited = visited_q[domain];
        dec_held_count = held_count_q[domain];
        dec_block = block_q[domain];
        dec_stamp = slot_stamp_i[domain];
      end
    end
    for (int entry = 0; entry < Entries; entry++) begin
      held_vec[entry] = dec_state[entry] == EntryHeld;
      wait_vec[entry] = dec_state[entry] == EntryWait;
      collect_vec[entry] = dec_state[entry] == EntryCollect;
    end
    older_vec = dec_op_q.in_pass ? wait_vec & dec_visited : wait_vec;
    own_inside = |(dec_inside_q & ~dec_other_q & held_vec);
    item_conflict = !own_inside && |(dec_overlap_q & dec_other_q & (held_vec | older_vec));
    group_conflict = item_conflict || (!dec_first_q && conflict_q);
    tile_holds = |(~dec_other_q & held_vec);
    held_after = (CountW + 1)'(dec_held_count) + (CountW + 1)'(dec_op_q.size);
    fits = held_after <= (CountW + 1)'(HeldLimit) && !dec_block;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_q <= 1'b0;
    end else if (dec_valid_q && dec_op_q.op == OpGroup) begin
      conflict_q <= group_conflict;
    end
  end

  assign decide = dec_valid_q && dec_op_q.op == OpGroup && dec_last_q;
  assign grant = decide && !group_conflict && fits;
  assign refuse_room = decide && !group_conflict && !fits;
  assign refuse_full = refuse_room && tile_holds;
  assign to_wait = decide && !grant && !refuse_full;
  assign end_release = dec_valid_q && dec_op_q.op == OpEnd;
  assign pass_clear = dec_valid_q && dec_op_q.op == OpPassStart;
  assign free_group = refuse_full || (dec_valid_q && dec_op_q.op == OpRefuse);
  assign answer_valid_o = grant || free_group;
  assign answer_status_o = grant ? StOk : StFull;
  assign end_release_o = end_release;

  always_comb begin
    group_add_o = '0;
    group_remove_o = '0;
    group_add_o[dec_op_q.domain] = to_wait && !dec_op_q.in_pass;
    group_remove_o[dec_op_q.domain] = (grant || refuse_full) && dec_op_q.in_pass;
  end

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      visited_q    <= '0;
      held_count_q <= '0;
      open_count_q <= '0;
      block_q      <= '0;
    end else begin
      for (int unsigned domain = 0; domain < Domains; domain++) begin
        logic              in_here;
        logic              dec_here;
        logic [CountW-1:0] held_next;
        logic [CountW-1:0] open_next;
        in_here  = in_i.domain == DomW'(domain);
        dec_here = dec_op_q.domain == DomW'(domain);

        for (int unsigned entry = 0; entry < Entries; entry++) begin
          if (store_i && in_here && store_onehot_i[entry]) begin
            state_q[domain][entry] <= EntryCollect;
          end
          if (dec_here && dec_op_q.group[entry]) begin
            if (grant) begin
              state_q[domain][entry] <= EntryHeld;
            end else if (free_group) begin
              state_q[domain][entry] <= EntryFree;
            end else if (to_wait) begin
              state_q[domain][entry]   <= EntryWait;
              visited_q[domain][entry] <= 1'b1;
            end else if (end_release && held_vec[entry]) begin
              state_q[domain][entry] <= EntryFree;
            end
          end
          if (purge_i && purge_vec[domain][entry]) begin
            state_q[domain][entry] <= EntryFree;
          end
        end

        if (dec_here && pass_clear) begin
          visited_q[domain] <= '0;
          block_q[domain]   <= 1'b0;
        end
        if (dec_here && refuse_room) begin
          block_q[domain] <= 1'b1;
        end

        held_next = held_count_q[domain];
        open_next = open_count_q[domain];
        if (store_i && in_here) begin
          open_next = open_next + 1'b1;
        end
        if (dec_here && grant) begin
          held_next = held_next + dec_op_q.size;
          open_next = open_next - dec_op_q.size;
        end
        if (dec_here && free_group) begin
          open_next = open_next - dec_op_q.size;
        end
        if (dec_here && end_release) begin
          held_next = held_next - dec_op_q.size;
        end
        if (purge_i) begin
          held_next = held_next - purge_held[domain];
          open_next = open_next - purge_open[domain];
        end
        held_count_q[domain] <= held_next;
        open_count_q[domain] <= open_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned domain = 0; domain < Domains; domain++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (store_i && in_i.domain == DomW'(domain) && store_onehot_i[entry]) begin
          tile_q[domain][entry] <= in_i.tile;
          tag_q[domain][entry]  <= in_i.tag;
          base_q[domain][entry] <= in_i.base;
          last_q[domain][entry] <= store_last_i;
        end
      end
    end
  end

  // events
  cmg_slice_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      event_q.range_blocked <= to_wait && !dec_op_q.in_pass;
      event_q.wait_valid[WaitSrcRange] <= grant && dec_op_q.in_pass;
      event_q.wait_cycles[WaitSrcRange] <= grant && dec_op_q.in_pass ? now_i - dec_stamp : '0;
    end
  end

  assign event_o = event_q;

  // assertions
`ifndef SYNTHESIS
  logic                           held_clash;
  logic [Domains-1:0][CountW-1:0] held_total;
  logic [Domains-1:0][CountW-1:0] open_total;

  always_comb begin
    held_clash = 1'b0;
    for (int domain = 0; domain < Domains; domain++) begin
      held_total[domain] = '0;
      open_total[domain] = '0;
      for (int first = 0; first < Entries; first++) begin
        held_total[domain] += CountW'(state_q[domain][first] == EntryHeld);
        open_total[domain] += CountW'(state_q[domain][first] == EntryCollect ||
                                      state_q[domain][first] == EntryWait);
        if (state_q[domain][first] == EntryHeld) begin
          for (int second = first + 1; second < Entries; second++) begin
            if (state_q[domain][second] == EntryHeld &&
                tile_q[domain][first] != tile_q[domain][second] &&
                base_q[domain][first] <= last_q[domain][second] &&
                last_q[domain][first] >= base_q[domain][second]) begin
              held_clash = 1'b1;
            end
          end
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_clash)
  else $error("two tiles hold overlapping bytes");

  for (genvar domain = 0; domain < Domains; domain++) begin : gen_count_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_count_q[domain] == held_total[domain] && held_count_q[domain] <= CountW'(HeldLimit))
    else $error("held count of domain %0d is wrong or past the limit", domain);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_count_q[domain] == open_total[domain] && open_count_q[domain] <= CountW'(OpenLimit))
    else $error("waiting count of domain %0d is wrong or past the limit", domain);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide |-> (dec_op_q.group & ~(dec_op_q.in_pass ? wait_vec : collect_vec)) == '0)
  else $error("group entries changed state before the decision");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      end_release |-> (dec_op_q.group & ~held_vec) == '0)
  else $error("released entries are not held");

  entry_vec_t store_free;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      store_free[entry] = in_state_o[entry] == EntryFree;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) store_i |-> $onehot(
      store_onehot_i
  ) && (store_onehot_i & ~store_free) == '0)
  else $error("item stored over an entry in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_i && purge_i))
  else $error("item stored in the cycle of a purge");
`endif

endmodule
