module range_formal
  import cmg_pkg::*;
#(
    localparam cmg_cfg_t Cfg = CmgCfgReduced
) (
    input logic       clk_i,
    input logic       req_valid_i,
    input logic [1:0] req_op_i,
    input logic       req_tile_i,
    input logic       req_tag_i,
    input logic       req_domain_i,
    input logic [1:0] req_base_i,
    input logic [1:0] req_size_i,
    input logic       req_count_zero_i,
    input logic       rsp_ready_i
);

  localparam cmg_node_t Node = '{x: 3'd1, y: 3'd1};
  localparam int unsigned Tiles = 2;
  localparam int unsigned Tags = 2;
  localparam int unsigned Windows = Tiles * Tags;
  localparam int unsigned Domains = 2;
  localparam int unsigned Entries = Cfg.range_entries;
  localparam int unsigned HeldLimit = Cfg.range_held_limit;
  localparam int unsigned StampW = 6;
  localparam int unsigned AddrW = 4;

  // codes of the home's entry_state_e, which the harness cannot name
  localparam logic [1:0] Free = 2'd0;
  localparam logic [1:0] Collect = 2'd1;
  localparam logic [1:0] Wait = 2'd2;
  localparam logic [1:0] Held = 2'd3;

  // window states as the tile agent sees them
  localparam logic [1:0] WinIdle = 2'd0;
  localparam logic [1:0] WinCollect = 2'd1;
  localparam logic [1:0] WinPending = 2'd2;
  localparam logic [1:0] WinHolding = 2'd3;

  // request kinds of req_op_i
  localparam logic [1:0] OpItem = 2'd0;
  localparam logic [1:0] OpBegin = 2'd1;
  localparam logic [1:0] OpEnd = 2'd2;
  localparam logic [1:0] OpPurge = 2'd3;

  cmg_req_flit_t    req;
  cmg_range_req_t   req_payload;
  logic             req_ready;
  logic             rsp_valid;
  cmg_rsp_flit_t    rsp;
  cmg_rsp_t         rsp_payload;
  logic             purge_done;
  cmg_slice_event_t slice_event;

  // reset in the first cycle
  logic             first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  cmg_range_home #(
      .Cfg(Cfg)
  ) u_home (
      .clk_i       (clk_i),
      .rst_ni      (!first_q),
      .slice_id_i  ('0),
      .node_i      (Node),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready),
      .req_i       (req),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready_i),
      .rsp_o       (rsp),
      .purge_done_o(purge_done),
      .event_o     (slice_event)
  );

  assign rsp_payload = cmg_rsp_t'(rsp.payload);

  // windows of the tiles, kept as their agents keep them
  logic [        Windows-1:0][           1:0] win_state_q;
  logic [        Windows-1:0]                 win_domain_q;
  logic [        Windows-1:0][ItemCountW-1:0] win_items_q;
  logic [          Tiles-1:0]                 purging_q;
  logic                                       accept;
  logic [$clog2(Windows)-1:0]                 window;
  logic [                1:0]                 state;

  assign accept = req_valid_i && req_ready;
  assign window = ($clog2(Windows))'(req_tile_i * Tags + req_tag_i);
  assign state  = win_state_q[window];

  // local domains 0 and 1 of slice 0, bases 0 to 3, sizes 1 to 4, tiles 0 and 1, tags 0
  // and 1; a BEGIN carries the window's item count, or 0 as after a MISUSE
  always_comb begin
    req_payload = '0;
    req_payload.domain = DomainW'(req_domain_i);
    req_payload.base = RangeAddrW'(req_base_i);
    req_payload.size = RangeSizeW'(req_size_i) + 1'b1;
    req_payload.count = req_count_zero_i ? '0 : win_items_q[window];
    req = '0;
    req.hdr.mtype      = req_op_i == OpItem ? MsgRangeItem
                         : req_op_i == OpBegin ? MsgRangeBegin
                         : req_op_i == OpEnd ? MsgRangeEnd : MsgPurge;
    req.hdr.src = TileIdW'(req_tile_i);
    req.hdr.tag = TagW'(req_tag_i);
    req.payload = ReqPayloadW'(req_payload);
  end

  // a tile sends only what its window allows, waits for ready, and sends
  // nothing between its PURGE and purge_done_o
  always_comb begin
    if (req_valid_i) begin
      assume (!first_q);
      assume (req_ready);
      assume (!purging_q[req_tile_i]);
      if (req_op_i == OpItem) begin
        assume (state == WinIdle || (state == WinCollect && win_items_q[window] < ItemCountW'(MaxRangeItems)));
        assume (state == WinIdle || req_domain_i == win_domain_q[window]);
      end
      if (req_op_i == OpBegin) begin
        assume (state == WinCollect && req_domain_i == win_domain_q[window]);
      end
      if (req_op_i == OpEnd) begin
        assume (state == WinHolding && req_domain_i == win_domain_q[window]);
      end
      if (req_op_i == OpPurge) begin
        assume (purging_q == '0);
      end
    end
  end

  // answers: OK makes a pending window holding, FULL makes it idle
  logic rsp_take;

  assign rsp_take = rsp_valid && rsp_ready_i;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      win_state_q <= '0;
      purging_q   <= '0;
    end else begin
      for (int tile = 0; tile < Tiles; tile++) begin
        for (int tag = 0; tag < Tags; tag++) begin
          if (rsp_take && rsp.hdr.dst == cmg_tile_node(
                  Cfg, TileIdW'(tile)
              ) && rsp.hdr.tag == TagW'(tag) && win_state_q[tile*Tags+tag] == WinPending) begin
            win_state_q[tile*Tags+tag] <= rsp_payload.status == StOk ? WinHolding : WinIdle;
          end
        end
      end
      if (purge_done) begin
        purging_q <= '0;
      end
      if (accept) begin
        unique case (req_op_i)
          OpItem: begin
            win_state_q[window]  <= WinCollect;
            win_domain_q[window] <= req_domain_i;
            win_items_q[window]  <= state == WinIdle ? ItemCountW'(1) : win_items_q[window] + 1'b1;
          end
          OpBegin: win_state_q[window] <= WinPending;
          OpEnd:   win_state_q[window] <= WinIdle;
          default: begin
            purging_q[req_tile_i] <= 1'b1;
            for (int tag = 0; tag < Tags; tag++) begin
              win_state_q[int'(req_tile_i)*Tags+tag] <= WinIdle;
            end
          end
        endcase
      end
    end
  end

  // Entry table of domains 0 and 1, and its state one cycle back. The
  // properties compare the low address bits only, because every entry in use
  // has its bases below 4 and its last bytes below 8, which is asserted.
  logic [Domains-1:0][Entries-1:0][        1:0] entry_state;
  logic [Domains-1:0][Entries-1:0][TileIdW-1:0] entry_tile;
  logic [Domains-1:0][Entries-1:0][   TagW-1:0] entry_tag;
  logic [Domains-1:0][Entries-1:0][  AddrW-1:0] entry_base;
  logic [Domains-1:0][Entries-1:0][  AddrW-1:0] entry_last;
  logic [Domains-1:0][Entries-1:0][        1:0] past_state_q;
  logic [Domains-1:0]                           wide_entry;

  always_comb begin
    for (int domain = 0; domain < Domains; domain++) begin
      wide_entry[domain] = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        entry_state[domain][entry] = 2'(u_home.u_entries.state_q[domain][entry]);
        entry_tile[domain][entry]  = u_home.u_entries.tile_q[domain][entry];
        entry_tag[domain][entry]   = u_home.u_entries.tag_q[domain][entry];
        entry_base[domain][entry]  = AddrW'(u_home.u_entries.base_q[domain][entry]);
        entry_last[domain][entry]  = AddrW'(u_home.u_entries.last_q[domain][entry]);
        if (entry_state[domain][entry] != Free
            && (u_home.u_entries.base_q[domain][entry] >= RangeAddrW'(4)
                || u_home.u_entries.last_q[domain][entry] >= RangeAddrW'(8))) begin
          wide_entry[domain] = 1'b1;
        end
      end
    end
  end

  // Age of a waiting group: the cycle in which its entries left the collecting
  // state for waiting, which is the cycle of its BEGIN decision. A group
  // decided now is younger than every group already waiting.
  logic [StampW-1:0] now_q;
  logic [Domains-1:0][Entries-1:0][StampW-1:0] stamp_q;

  always_ff @(posedge clk_i) begin
    past_state_q <= entry_state;
    if (first_q) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
    for (int domain = 0; domain < Domains; domain++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (!first_q && past_state_q[domain][entry] == Collect
            && entry_state[domain][entry] == Wait) begin
          stamp_q[domain][entry] <= now_q;
        end
      end
    end
  end

  // grants seen this cycle, and older waiting groups that were compatible in
  // the cycle before it and still wait
  logic [Domains-1:0][Entries-1:0] granted;
  logic [Domains-1:0][Entries-1:0] conflict;
  logic [Domains-1:0][Entries-1:0] compatible;
  logic [Domains-1:0][Entries-1:0] passed_over;
  logic [Domains-1:0][Entries-1:0] passed_waiting;

  always_comb begin
    for (int domain = 0; domain < Domains; domain++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        granted[domain][entry] = entry_state[domain][entry] == Held
            && (past_state_q[domain][entry] == Collect || past_state_q[domain][entry] == Wait);
      end

      // an item conflicts with an entry of another tile that overlaps it and is
      // held or waits in an older group, unless the item lies inside a range
      // its own tile holds
      for (int item = 0; item < Entries; item++) begin
        logic nested;
        logic clash;
        nested = 1'b0;
        clash  = 1'b0;
        for (int other = 0; other < Entries; other++) begin
          if (past_state_q[domain][other] == Held
              && entry_tile[domain][other] == entry_tile[domain][item]
              && entry_base[domain][other] <= entry_base[domain][item]
              && entry_last[domain][item] <= entry_last[domain][other]) begin
            nested = 1'b1;
          end
          if ((past_state_q[domain][other] == Held
               || (past_state_q[domain][other] == Wait
                   && stamp_q[domain][other] < stamp_q[domain][item]))
              && entry_tile[domain][other] != entry_tile[domain][item]
              && entry_base[domain][item] <= entry_last[domain][other]
              && entry_last[domain][item] >= entry_base[domain][other]) begin
            clash = 1'b1;
          end
        end
        conflict[domain][item] = clash && !nested;
      end

      // a waiting group is compatible when none of its items conflicts
      for (int member = 0; member < Entries; member++) begin
        compatible[domain][member] = past_state_q[domain][member] == Wait;
        for (int item = 0; item < Entries; item++) begin
          if (past_state_q[domain][item] == Wait
              && entry_tile[domain][item] == entry_tile[domain][member]
              && entry_tag[domain][item] == entry_tag[domain][member]
              && stamp_q[domain][item] == stamp_q[domain][member] && conflict[domain][item]) begin
            compatible[domain][member] = 1'b0;
          end
        end
      end

      // a group granted now while an older compatible group still waits
      for (int member = 0; member < Entries; member++) begin
        passed_waiting[domain][member] = 1'b0;
        for (int entry = 0; entry < Entries; entry++) begin
          if (granted[domain][entry] && past_state_q[domain][member] == Wait
              && entry_state[domain][member] == Wait
              && (past_state_q[domain][entry] == Collect
                  || stamp_q[domain][member] < stamp_q[domain][entry])) begin
            passed_waiting[domain][member] = 1'b1;
          end
        end
        passed_over[domain][member] = passed_waiting[domain][member] && compatible[domain][member];
      end
    end
  end

  // two held entries of different tiles that overlap, and a window whose
  // entries are not all in one state
  logic [Domains-1:0] held_overlap;
  logic [Domains-1:0] split_group;

  always_comb begin
    for (int domain = 0; domain < Domains; domain++) begin
      held_overlap[domain] = 1'b0;
      split_group[domain]  = 1'b0;
      for (int first = 0; first < Entries; first++) begin
        for (int second = first + 1; second < Entries; second++) begin
          if (entry_state[domain][first] == Held && entry_state[domain][second] == Held
              && entry_tile[domain][first] != entry_tile[domain][second]
              && entry_base[domain][first] <= entry_last[domain][second]
              && entry_last[domain][first] >= entry_base[domain][second]) begin
            held_overlap[domain] = 1'b1;
          end
          if (entry_state[domain][first] != Free && entry_state[domain][second] != Free
              && entry_tile[domain][first] == entry_tile[domain][second]
              && entry_tag[domain][first] == entry_tag[domain][second]
              && entry_state[domain][first] != entry_state[domain][second]) begin
            split_group[domain] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      assert (wide_entry == '0);
`ifdef HELD_OVERLAP
      assert (held_overlap == '0);
`endif
`ifdef GROUP_WHOLE
      assert (split_group == '0);
`endif
`ifdef OLDEST_FIRST
      assert (passed_over == '0);
`endif
    end
  end

  // cover points
  logic [Domains-1:0] multi_grant;
  logic [Domains-1:0] wait_behind;
  logic [Domains-1:0] overlap_refused;

  always_comb begin
    for (int domain = 0; domain < Domains; domain++) begin
      multi_grant[domain]     = 1'b0;
      wait_behind[domain]     = 1'b0;
      overlap_refused[domain] = 1'b0;
      for (int first = 0; first < Entries; first++) begin
        for (int second = 0; second < Entries; second++) begin
          // two items of one group granted in one cycle
          if (first != second && granted[domain][first] && granted[domain][second]
              && entry_tile[domain][first] == entry_tile[domain][second]
              && entry_tag[domain][first] == entry_tag[domain][second]) begin
            multi_grant[domain] = 1'b1;
          end
          // a younger group waits behind an older compatible one
          if (compatible[domain][first] && entry_state[domain][first] == Wait
              && past_state_q[domain][second] == Wait && entry_state[domain][second] == Wait
              && stamp_q[domain][first] < stamp_q[domain][second]) begin
            wait_behind[domain] = 1'b1;
          end
          // a new item that overlaps a held entry of another tile is made to wait
          if (past_state_q[domain][first] == Collect && entry_state[domain][first] == Wait
              && past_state_q[domain][second] == Held
              && entry_tile[domain][first] != entry_tile[domain][second]
              && entry_base[domain][first] <= entry_last[domain][second]
              && entry_last[domain][first] >= entry_base[domain][second]) begin
            overlap_refused[domain] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      cover (|multi_grant);
      cover (|overlap_refused);
      cover (|passed_waiting);
`ifdef BLOCK_COVER
      cover (|wait_behind);
`endif
    end
  end

endmodule
