module cmg_range_home #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type req_flit_t = cmg_pkg::cmg_req_flit_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                      [cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                node_i,
    input  logic                                              req_valid_i,
    output logic                                              req_ready_o,
    input  req_flit_t                                         req_i,
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output rsp_flit_t                                         rsp_o,
    output logic                                              purge_done_o,
    output cmg_pkg::cmg_slice_event_t                         event_o
);

  import cmg_pkg::*;

  // Fewer domains than DomainsPerSlice are selected by the low bits of the domain
  // id, so the domains of a slice alias (at two, domain 2 shares domain 0's state).
  localparam int unsigned Domains = Cfg.range_domains;
  localparam int unsigned DomW = Domains > 1 ? $clog2(Domains) : 1;
  localparam int unsigned Entries = Cfg.range_entries;
  localparam int unsigned HeldLimit = Cfg.range_held_limit;
  localparam int unsigned OpenLimit = Cfg.range_open_limit;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned TreeSize = 2 ** $clog2(Entries);
  localparam int unsigned Slots = Cfg.range_slots;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned StampW = StatW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef enum logic [1:0] {
    EntryFree,
    EntryCollect,
    EntryWait,
    EntryHeld
  } entry_state_e;

  typedef enum logic [1:0] {
    OpGroup,
    OpRefuse,
    OpEnd,
    OpPassStart
  } op_e;

  typedef logic [Entries-1:0] entry_vec_t;

  // accepted request
  typedef struct packed {
    cmg_msg_e              mtype;
    logic [DomW-1:0]       domain;
    logic [TileIdW-1:0]    tile;
    logic [TagW-1:0]       tag;
    logic [RangeAddrW-1:0] base;
    logic [RangeAddrW-1:0] span;
    logic [ItemCountW-1:0] count;
  } request_t;

  // operation in the stream and compare stages
  typedef struct packed {
    op_e                op;
    logic [DomW-1:0]    domain;
    logic [TileIdW-1:0] tile;
    logic [TagW-1:0]    tag;
    entry_vec_t         group;
    logic [CountW-1:0]  size;
    logic               in_pass;
    logic [SlotW-1:0]   slot;
  } op_t;

  function automatic logic [CountW-1:0] count_bits(entry_vec_t bits);
    logic [TreeSize-1:0][CountW-1:0] sums;
    sums = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      sums[entry] = CountW'(bits[entry]);
    end
    for (int unsigned width = TreeSize / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        sums[index] = sums[2*index] + sums[2*index+1];
      end
    end
    return sums[0];
  endfunction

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
  logic       [ StampW-1:0]             now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // input register
  logic     in_valid_q;
  request_t in_q;
  logic     in_take;
  logic     accept;

  // cmg_range_req_t fields sliced one by one, so lint sees no unread payload tail
  localparam int unsigned DomainAt = ReqPayloadW - DomainW;
  localparam int unsigned BaseAt = DomainAt - RangeAddrW;
  localparam int unsigned SizeAt = BaseAt - RangeSizeW;
  localparam int unsigned CountAt = SizeAt - ItemCountW;

  logic [   DomainW-1:0] req_domain;
  logic [RangeAddrW-1:0] req_base;
  logic [RangeSizeW-1:0] req_size;
  logic [ItemCountW-1:0] req_count;

  assign req_domain = req_i.payload[DomainAt+:DomainW];
  assign req_base   = req_i.payload[BaseAt+:RangeAddrW];
  assign req_size   = req_i.payload[SizeAt+:RangeSizeW];
  assign req_count  = req_i.payload[CountAt+:ItemCountW];
  // A two-entry queue takes the request, so that req_ready_o comes from a
  // register rather than from the decision logic of the input stage.
  request_t arrival;
  request_t queue_head;
  logic     queue_valid;
  logic     in_load;

  always_comb begin
    arrival.mtype  = req_i.hdr.mtype;
    arrival.domain = Domains > 1 ? req_domain[DomW-1:0] : '0;
    arrival.tile   = req_i.hdr.src;
    arrival.tag    = req_i.hdr.tag;
    arrival.base   = req_base;
    arrival.span   = RangeAddrW'(req_size - 1'b1);
    arrival.count  = req_count;
  end

  cmg_fifo #(
      .Depth (2),
      .data_t(request_t)
  ) u_in_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (arrival),
      .out_valid_o(queue_valid),
      .out_ready_i(in_load),
      .out_data_o (queue_head),
      .count_o    ()
  );

  assign accept  = req_valid_i && req_ready_o;
  assign in_load = !in_valid_q || in_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (in_load) begin
      in_valid_q <= queue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_load && queue_valid) begin
      in_q <= queue_head;
    end
  end

  // pipeline occupancy
  logic stream_valid_q;
  op_t  stream_q;
  logic cmp_valid_q;
  logic dec_valid_q;
  op_t  cmp_op_q;
  op_t  dec_op_q;
  logic cmp_answers_q;
  logic dec_answers_q;
  logic stream_issue;
  logic stream_last;
  logic stream_free;
  logic pipe_empty;
  logic end_in_flight;

  assign pipe_empty = !stream_valid_q && !cmp_valid_q && !dec_valid_q;
  assign end_in_flight = (stream_valid_q && stream_q.op == OpEnd) ||
      (cmp_valid_q && cmp_op_q.op == OpEnd) || (dec_valid_q && dec_op_q.op == OpEnd);
  assign stream_free = !stream_valid_q || (stream_issue && stream_last);

  // pass sequencer
  logic [Domains-1:0]                      pass_pending_q;
  logic                                    pass_active_q;
  logic [   DomW-1:0]                      pass_domain_q;
  logic                                    pick_valid_q;
  logic [  SlotW-1:0]                      pick_slot_q;
  logic [TileIdW-1:0]                      pick_tile_q;
  logic [   TagW-1:0]                      pick_tag_q;
  logic                                    pass_busy;
  logic                                    pass_start;
  logic [   DomW-1:0]                      pass_start_domain;
  logic                                    pick_take;
  logic                                    pick_load;
  logic                                    pass_done;

  logic [Domains-1:0]                      oldest_valid;
  logic [Domains-1:0][          SlotW-1:0] oldest_slot;
  logic [Domains-1:0][        TileIdW-1:0] oldest_tile;
  logic [Domains-1:0][           TagW-1:0] oldest_tag;
  logic [Domains-1:0][         StampW-1:0] slot_stamp;
  logic [Domains-1:0][$clog2(Slots+1)-1:0] slot_count;

  assign pass_busy = |pass_pending_q || pass_active_q;

  always_comb begin
    pass_start_domain = '0;
    for (int domain = Domains - 1; domain >= 0; domain--) begin
      if (pass_pending_q[domain]) begin
        pass_start_domain = DomW'(domain);
      end
    end
  end

  assign pass_start = !pass_active_q && |pass_pending_q && pipe_empty;
  assign pick_load  = pick_valid_q && stream_free;
  logic               pass_oldest_valid;
  logic [  SlotW-1:0] pass_oldest_slot;
  logic [TileIdW-1:0] pass_oldest_tile;
  logic [   TagW-1:0] pass_oldest_tag;

  always_comb begin
    pass_oldest_valid = oldest_valid[0];
    pass_oldest_slot  = oldest_slot[0];
    pass_oldest_tile  = oldest_tile[0];
    pass_oldest_tag   = oldest_tag[0];
    for (int unsigned domain = 1; domain < Domains; domain++) begin
      if (pass_domain_q == DomW'(domain)) begin
        pass_oldest_valid = oldest_valid[domain];
        pass_oldest_slot  = oldest_slot[domain];
        pass_oldest_tile  = oldest_tile[domain];
        pass_oldest_tag   = oldest_tag[domain];
      end
    end
  end

  assign pick_take = pass_active_q && pass_oldest_valid && (!pick_valid_q || pick_load);
  assign pass_done = pass_active_q && !pass_oldest_valid && !pick_valid_q;

  // request stage work
  entry_vec_t                  in_state_collect;
  entry_vec_t                  in_state_held;
  entry_vec_t                  in_key;
  entry_vec_t                  in_group;
  logic       [    CountW-1:0] in_size;
  logic                        item_take;
  logic                        item_store;
  logic                        group_take;
  logic                        purge_take;
  logic                        marker_push;
  logic       [RangeAddrW-1:0] in_last;

  state_vec_t                  in_state;
  tile_vec_t                   in_tile;
  tag_vec_t                    in_tag;
  entry_vec_t                  in_free;
  entry_vec_t                  free_onehot;

  always_comb begin
    in_state = state_view(state_q, in_q.domain);
    in_tile  = tile_view(tile_q, in_q.domain);
    in_tag   = tag_view(tag_q, in_q.domain);
    for (int entry = 0; entry < Entries; entry++) begin
      in_state_collect[entry] = in_state[entry] == EntryCollect;
      in_state_held[entry] = in_state[entry] == EntryHeld;
      in_free[entry] = in_state[entry] == EntryFree;
      in_key[entry] = in_tile[entry] == in_q.tile && in_tag[entry] == in_q.tag;
    end
    in_group = in_key & (in_q.mtype == MsgRangeEnd ? in_state_held : in_state_collect);
    in_size = count_bits(in_group);
    free_onehot = in_free & (~in_free + 1'b1);
  end

  assign in_last = in_q.base + in_q.span;

  logic [OutCountW-1:0] out_count;
  logic                 out_room_one;

  assign out_room_one = out_count < OutCountW'(OutDepth);

  always_comb begin
    item_take  = 1'b0;
    group_take = 1'b0;
    purge_take = 1'b0;
    if (in_valid_q && !pass_busy && !pick_valid_q) begin
      unique case (in_q.mtype)
        MsgRangeItem: item_take = pipe_empty;
        MsgRangeBegin, MsgRangeEnd: group_take = stream_free && !end_in_flight;
        MsgPurge: purge_take = pipe_empty && out_room_one;
        default: item_take = 1'b1;
      endcase
    end
  end

  assign in_take = item_take || group_take || purge_take;
  logic [CountW-1:0] in_open_count;

  always_comb begin
    in_open_count = open_count_q[0];
    for (int unsigned domain = 1; domain < Domains; domain++) begin
      if (in_q.domain == DomW'(domain)) begin
        in_open_count = open_count_q[domain];
      end
    end
  end

  assign item_store = item_take && in_q.mtype == MsgRangeItem && in_open_count < CountW'(OpenLimit);
  assign marker_push = purge_take;

  // purge counts per domain
  entry_vec_t [Domains-1:0]             purge_vec;
  logic       [Domains-1:0][CountW-1:0] purge_held;
  logic       [Domains-1:0][CountW-1:0] purge_open;
  logic       [Domains-1:0]             purge_wake;

  always_comb begin
    for (int domain = 0; domain < Domains; domain++) begin
      entry_vec_t held_vec;
      entry_vec_t wait_vec;
      for (int entry = 0; entry < Entries; entry++) begin
        purge_vec[domain][entry] = state_q[domain][entry] != EntryFree &&
            tile_q[domain][entry] == in_q.tile;
        held_vec[entry] = state_q[domain][entry] == EntryHeld;
        wait_vec[entry] = state_q[domain][entry] == EntryWait;
      end
      purge_held[domain] = count_bits(purge_vec[domain] & held_vec);
      purge_open[domain] = count_bits(purge_vec[domain] & ~held_vec);
      purge_wake[domain] = |(purge_vec[domain] & (held_vec | wait_vec));
    end
  end

  // group of the picked waiting slot
  entry_vec_t              pick_group;
  logic       [CountW-1:0] pick_size;

  state_vec_t              pass_state;
  tile_vec_t               pass_tile;
  tag_vec_t                pass_tag;

  always_comb begin
    pass_state = state_view(state_q, pass_domain_q);
    pass_tile  = tile_view(tile_q, pass_domain_q);
    pass_tag   = tag_view(tag_q, pass_domain_q);
    for (int entry = 0; entry < Entries; entry++) begin
      pick_group[entry] = pass_state[entry] == EntryWait && pass_tile[entry] == pick_tile_q &&
          pass_tag[entry] == pick_tag_q;
    end
    pick_size = count_bits(pick_group);
  end

  // stream stage, one item per cycle into the compare
  entry_vec_t                 stream_rest;
  logic                       stream_answers;
  logic       [OutCountW+1:0] answers_claimed;

  entry_vec_t                 pick_onehot;

  assign pick_onehot = stream_q.group & (~stream_q.group + 1'b1);
  assign stream_rest = stream_q.group & ~pick_onehot;

  // Only the stream stage can stall. An operation that answers enters the
  // compare only while the answer queue has room for it and every answer ahead.
  assign stream_last = stream_q.op != OpGroup || stream_rest == '0;
  assign stream_answers = stream_last && (stream_q.op == OpGroup || stream_q.op == OpRefuse);
  assign answers_claimed = (OutCountW + 2)'(out_count) + (OutCountW + 2)'(cmp_valid_q && cmp_answers_q) +
      (OutCountW + 2)'(dec_valid_q && dec_answers_q);
  assign stream_issue = stream_valid_q &&
      (!stream_answers || answers_claimed < (OutCountW + 2)'(OutDepth));

  entry_vec_t group_full_q;
  logic       stream_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_valid_q <= 1'b0;
      stream_first_q <= 1'b0;
    end else begin
      if (stream_issue) begin
        stream_first_q <= 1'b0;
      end
      if (stream_issue && stream_last) begin
        stream_valid_q <= 1'b0;
      end
      if (pass_start || pick_load || group_take) begin
        stream_valid_q <= 1'b1;
        stream_first_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_issue) begin
      stream_q.group <= stream_rest;
    end
    if (pass_start) begin
      stream_q <= '0;
      stream_q.op <= OpPassStart;
      stream_q.domain <= pass_start_domain;
      stream_q.in_pass <= 1'b1;
      group_full_q <= '0;
    end else if (pick_load) begin
      stream_q.op <= OpGroup;
      stream_q.domain <= pass_domain_q;
      stream_q.tile <= pick_tile_q;
      stream_q.tag <= pick_tag_q;
      stream_q.group <= pick_group;
      stream_q.size <= pick_size;
      stream_q.in_pass <= 1'b1;
      stream_q.slot <= pick_slot_q;
      group_full_q <= pick_group;
    end else if (group_take) begin
      if (in_q.mtype == MsgRangeEnd) begin
        stream_q.op <= OpEnd;
      end else if (in_q.count != '0 && CountW'(in_q.count) == in_size) begin
        stream_q.op <= OpGroup;
      end else begin
        stream_q.op <= OpRefuse;
      end
      stream_q.domain <= in_q.domain;
      stream_q.tile <= in_q.tile;
      stream_q.tag <= in_q.tag;
      stream_q.group <= in_group;
      stream_q.size <= in_size;
      stream_q.in_pass <= 1'b0;
      stream_q.slot <= '0;
      group_full_q <= in_group;
    end
  end

  // pass sequencer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q <= 1'b0;
      pass_domain_q <= '0;
      pick_valid_q  <= 1'b0;
    end else begin
      if (pass_start) begin
        pass_active_q <= 1'b1;
        pass_domain_q <= pass_start_domain;
      end else if (pass_done) begin
        pass_active_q <= 1'b0;
      end
      if (pick_take) begin
        pick_valid_q <= 1'b1;
      end else if (pick_load) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_take) begin
      pick_slot_q <= pass_oldest_slot;
      pick_tile_q <= pass_oldest_tile;
      pick_tag_q  <= pass_oldest_tag;
    end
  end

  // compare stage 1: the item against every entry of its domain
  logic [RangeAddrW-1:0] item_base_q;
  logic [RangeAddrW-1:0] item_last_q;
  logic                  cmp_first_q;
  logic                  cmp_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= stream_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_issue) begin
      cmp_op_q       <= stream_q;
      cmp_op_q.group <= group_full_q;
      cmp_answers_q  <= stream_answers;
      cmp_first_q    <= stream_first_q;
      cmp_last_q     <= stream_last;
      item_base_q    <= addr_select(addr_view(base_q, stream_q.domain), pick_onehot);
      item_last_q    <= addr_select(addr_view(last_q, stream_q.domain), pick_onehot);
    end
  end

  entry_vec_t overlap;
  entry_vec_t contained;
  entry_vec_t other_tile;

  addr_vec_t  cmp_base;
  addr_vec_t  cmp_last;
  tile_vec_t  cmp_tile;

  always_comb begin
    cmp_base = addr_view(base_q, cmp_op_q.domain);
    cmp_last = addr_view(last_q, cmp_op_q.domain);
    cmp_tile = tile_view(tile_q, cmp_op_q.domain);
    for (int entry = 0; entry < Entries; entry++) begin
      overlap[entry] = item_base_q <= cmp_last[entry] && item_last_q >= cmp_base[entry];
      contained[entry] = item_base_q >= cmp_base[entry] && item_last_q <= cmp_last[entry];
      other_tile[entry] = cmp_tile[entry] != cmp_op_q.tile;
    end
  end

  // compare stage 2: reduce and decide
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
      dec_valid_q <= cmp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_valid_q) begin
      dec_op_q      <= cmp_op_q;
      dec_answers_q <= cmp_answers_q;
      dec_first_q   <= cmp_first_q;
      dec_last_q    <= cmp_last_q;
      dec_overlap_q <= overlap;
      dec_inside_q  <= contained;
      dec_other_q   <= other_tile;
    end
  end

  entry_vec_t                held_vec;
  entry_vec_t                wait_vec;
  entry_vec_t                collect_vec;
  entry_vec_t                older_vec;
  logic                      own_inside;
  logic                      item_conflict;
  logic                      group_conflict;
  logic                      tile_holds;
  logic        [   CountW:0] held_after;
  logic                      fits;
  logic                      decide;
  logic                      grant;
  logic                      refuse_full;
  logic                      to_wait;
  logic                      refuse_room;
  logic                      free_group;
  logic                      end_release;
  logic                      pass_clear;
  logic                      answer_push;
  cmg_status_e               answer_status;
  logic        [Domains-1:0] group_add;
  logic        [Domains-1:0] group_remove;
  logic        [Domains-1:0] groups_pass_clear;

  state_vec_t                dec_state;
  entry_vec_t                dec_visited;
  logic        [ CountW-1:0] dec_held_count;
  logic                      dec_block;
  logic        [ StampW-1:0] dec_stamp;

  always_comb begin
    dec_state = state_view(state_q, dec_op_q.domain);
    dec_visited = visited_q[0];
    dec_held_count = held_count_q[0];
    dec_block = block_q[0];
    dec_stamp = slot_stamp[0];
    for (int unsigned domain = 1; domain < Domains; domain++) begin
      if (dec_op_q.domain == DomW'(domain)) begin
        dec_visited = visited_q[domain];
        dec_held_count = held_count_q[domain];
        dec_block = block_q[domain];
        dec_stamp = slot_stamp[domain];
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
  assign answer_push = grant || free_group;
  assign answer_status = grant ? StOk : StFull;

  always_comb begin
    group_add = '0;
    group_remove = '0;
    groups_pass_clear = '0;
    group_add[dec_op_q.domain] = to_wait && !dec_op_q.in_pass;
    group_remove[dec_op_q.domain] = (grant || refuse_full) && dec_op_q.in_pass;
    groups_pass_clear[pass_start_domain] = pass_start;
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
        in_here  = in_q.domain == DomW'(domain);
        dec_here = dec_op_q.domain == DomW'(domain);

        for (int unsigned entry = 0; entry < Entries; entry++) begin
          if (item_store && in_here && free_onehot[entry]) begin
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
          if (purge_take && purge_vec[domain][entry]) begin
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
        if (item_store && in_here) begin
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
        if (purge_take) begin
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
        if (item_store && in_q.domain == DomW'(domain) && free_onehot[entry]) begin
          tile_q[domain][entry] <= in_q.tile;
          tag_q[domain][entry]  <= in_q.tag;
          base_q[domain][entry] <= in_q.base;
          last_q[domain][entry] <= in_last;
        end
      end
    end
  end

  // pass requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_pending_q <= '0;
    end else begin
      if (pass_start) begin
        pass_pending_q[pass_start_domain] <= 1'b0;
      end
      if (end_release) begin
        pass_pending_q[dec_op_q.domain] <= 1'b1;
      end
      // a removed waiting group may have been all that blocked a younger one
      if (purge_take) begin
        for (int domain = 0; domain < Domains; domain++) begin
          if (purge_wake[domain]) begin
            pass_pending_q[domain] <= 1'b1;
          end
        end
      end
    end
  end

  // waiting groups in age order, one table per domain
  for (genvar domain = 0; domain < Domains; domain++) begin : gen_groups
    cmg_range_groups #(
        .Slots (Slots),
        .StampW(StampW)
    ) u_groups (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .add_i         (group_add[domain]),
        .add_tile_i    (dec_op_q.tile),
        .add_tag_i     (dec_op_q.tag),
        .add_stamp_i   (now_q),
        .remove_i      (group_remove[domain]),
        .remove_slot_i (dec_op_q.slot),
        .purge_i       (purge_take),
        .purge_tile_i  (in_q.tile),
        .pass_clear_i  (groups_pass_clear[domain]),
        .take_i        (pick_take && pass_domain_q == DomW'(domain)),
        .oldest_valid_o(oldest_valid[domain]),
        .oldest_slot_o (oldest_slot[domain]),
        .oldest_tile_o (oldest_tile[domain]),
        .oldest_tag_o  (oldest_tag[domain]),
        .stamp_slot_i  (dec_op_q.slot),
        .stamp_o       (slot_stamp[domain]),
        .count_o       (slot_count[domain])
    );
  end

  // answers
  cmg_range_answers #(
      .Cfg       (Cfg),
      .rsp_flit_t(rsp_flit_t),
      .Depth     (OutDepth)
  ) u_answers (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_i         (node_i),
      .answer_valid_i (answer_push),
      .answer_status_i(answer_status),
      .answer_tile_i  (dec_op_q.tile),
      .answer_tag_i   (dec_op_q.tag),
      .marker_valid_i (marker_push),
      .count_o        (out_count),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_o          (rsp_o),
      .purge_done_o   (purge_done_o)
  );

  // events
  cmg_slice_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      event_q.range_blocked <= to_wait && !dec_op_q.in_pass;
      event_q.wait_valid[WaitSrcRange] <= grant && dec_op_q.in_pass;
      event_q.wait_cycles[WaitSrcRange] <= grant && dec_op_q.in_pass ? now_q - dec_stamp : '0;
    end
  end

  assign event_o = event_q;

  // assertions
  if (Domains < 1 || Domains > DomainsPerSlice ||
      (Domains & (Domains - 1)) != 0) begin : gen_domain_check
    $fatal(1, "range_domains must be a power of two from 1 to %0d", DomainsPerSlice);
  end

`ifndef SYNTHESIS
  // every stored item finds a free entry, every waiting group a slot, and a
  // group of the largest size can be held
  initial begin
    assert (Entries >= HeldLimit + OpenLimit && HeldLimit >= MaxRangeItems && Slots >= OpenLimit &&
            Slots >= 2)
    else $fatal(1, "range sizes out of proportion");
  end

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

    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_count[domain] <= $bits(
        slot_count[domain]
    )'(OpenLimit))
    else $error("more waiting groups than waiting entries");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("request withdrawn or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && !in_take |=> in_valid_q && $stable(
      in_q
  ))
  else $error("held request changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_push |-> pipe_empty)
  else $error("purge marker queued ahead of an answer still in the pipeline");

  assert property (@(posedge clk_i) disable iff (!rst_ni) item_store |-> $onehot(free_onehot))
  else $error("no free entry below the waiting limit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide |-> (dec_op_q.group & ~(dec_op_q.in_pass ? wait_vec : collect_vec)) == '0)
  else $error("group entries changed state before the decision");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      end_release |-> (dec_op_q.group & ~held_vec) == '0)
  else $error("released entries are not held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_valid_q && stream_q.op == OpGroup |-> stream_q.group != '0)
  else $error("group without items in the stream stage");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && in_q.mtype != MsgPurge |-> in_q.mtype inside {MsgRangeItem, MsgRangeBegin,
      MsgRangeEnd})
  else $error("range home received a foreign request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.hdr.mtype != MsgPurge |->
      cmg_domain_slice(
      req_domain
  ) == slice_id_i)
  else $error("range request for a domain of another slice");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_active_q |-> !in_take)
  else $error("request taken during a wake pass");
`endif

endmodule
