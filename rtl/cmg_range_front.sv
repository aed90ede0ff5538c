module cmg_range_front
  import cmg_pkg::*;
  import cmg_range_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type req_flit_t = cmg_req_flit_t,
    parameter type request_t = range_request_t,
    parameter type op_t = range_op_t,
    parameter type issue_t = range_issue_t,
    parameter int unsigned OutDepth = 4,
    parameter int unsigned Domains = Cfg.range_domains,
    parameter int unsigned DomW = Domains > 1 ? $clog2(Domains) : 1,
    parameter int unsigned Entries = Cfg.range_entries,
    parameter int unsigned CountW = $clog2(Entries + 1),
    parameter int unsigned SlotW = $clog2(Cfg.range_slots),
    parameter int unsigned OutCountW = $clog2(OutDepth + 1)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic         [  SliceIdW-1:0]              slice_id_i,
    input  logic                                       req_valid_i,
    output logic                                       req_ready_o,
    input  req_flit_t                                  req_i,
    output request_t                                   in_o,
    input  entry_state_e [   Entries-1:0]              in_state_i,
    input  logic         [   Entries-1:0][TileIdW-1:0] in_tile_i,
    input  logic         [   Entries-1:0][   TagW-1:0] in_tag_i,
    input  logic         [    CountW-1:0]              in_open_count_i,
    output logic                                       store_o,
    output logic         [   Entries-1:0]              store_onehot_o,
    output logic         [RangeAddrW-1:0]              store_last_o,
    output logic                                       purge_o,
    input  logic         [   Domains-1:0]              purge_wake_i,
    output logic                                       pass_start_o,
    output logic         [      DomW-1:0]              pass_start_domain_o,
    output logic         [      DomW-1:0]              pass_domain_o,
    input  entry_state_e [   Entries-1:0]              pass_state_i,
    input  logic         [   Entries-1:0][TileIdW-1:0] pass_tile_i,
    input  logic         [   Entries-1:0][   TagW-1:0] pass_tag_i,
    input  logic         [   Domains-1:0]              oldest_valid_i,
    input  logic         [   Domains-1:0][  SlotW-1:0] oldest_slot_i,
    input  logic         [   Domains-1:0][TileIdW-1:0] oldest_tile_i,
    input  logic         [   Domains-1:0][   TagW-1:0] oldest_tag_i,
    output logic                                       pick_take_o,
    output logic                                       issue_valid_o,
    output issue_t                                     issue_o,
    output logic         [   Entries-1:0]              issue_onehot_o,
    input  logic                                       cmp_valid_i,
    input  issue_t                                     cmp_i,
    input  logic                                       dec_valid_i,
    input  op_t                                        dec_op_i,
    input  logic                                       dec_answers_i,
    input  logic                                       end_release_i,
    input  logic         [ OutCountW-1:0]              out_count_i
);

  localparam int unsigned OpenLimit = Cfg.range_open_limit;

  typedef logic [Entries-1:0] entry_vec_t;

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

  assign in_o = in_q;

  // pipeline occupancy
  logic stream_valid_q;
  op_t  stream_q;
  logic stream_issue;
  logic stream_last;
  logic stream_free;
  logic pipe_empty;
  logic end_in_flight;

  assign pipe_empty = !stream_valid_q && !cmp_valid_i && !dec_valid_i;
  assign end_in_flight = (stream_valid_q && stream_q.op == OpEnd) ||
      (cmp_valid_i && cmp_i.op.op == OpEnd) || (dec_valid_i && dec_op_i.op == OpEnd);
  assign stream_free = !stream_valid_q || (stream_issue && stream_last);

  // pass sequencer
  logic [Domains-1:0] pass_pending_q;
  logic               pass_active_q;
  logic [   DomW-1:0] pass_domain_q;
  logic               pick_valid_q;
  logic [  SlotW-1:0] pick_slot_q;
  logic [TileIdW-1:0] pick_tile_q;
  logic [   TagW-1:0] pick_tag_q;
  logic               pass_busy;
  logic               pass_start;
  logic [   DomW-1:0] pass_start_domain;
  logic               pick_take;
  logic               pick_load;
  logic               pass_done;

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
    pass_oldest_valid = oldest_valid_i[0];
    pass_oldest_slot  = oldest_slot_i[0];
    pass_oldest_tile  = oldest_tile_i[0];
    pass_oldest_tag   = oldest_tag_i[0];
    for (int unsigned domain = 1; domain < Domains; domain++) begin
      if (pass_domain_q == DomW'(domain)) begin
        pass_oldest_valid = oldest_valid_i[domain];
        pass_oldest_slot  = oldest_slot_i[domain];
        pass_oldest_tile  = oldest_tile_i[domain];
        pass_oldest_tag   = oldest_tag_i[domain];
      end
    end
  end

  assign pick_take = pass_active_q && pass_oldest_valid && (!pick_valid_q || pick_load);
  assign pass_done = pass_active_q && !pass_oldest_valid && !pick_valid_q;

  assign pass_start_o = pass_start;
  assign pass_start_domain_o = pass_start_domain;
  assign pass_domain_o = pass_domain_q;
  assign pick_take_o = pick_take;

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
  logic       [RangeAddrW-1:0] in_last;
  entry_vec_t                  in_free;
  entry_vec_t                  free_onehot;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      in_state_collect[entry] = in_state_i[entry] == EntryCollect;
      in_state_held[entry] = in_state_i[entry] == EntryHeld;
      in_free[entry] = in_state_i[entry] == EntryFree;
      in_key[entry] = in_tile_i[entry] == in_q.tile && in_tag_i[entry] == in_q.tag;
    end
    in_group = in_key & (in_q.mtype == MsgRangeEnd ? in_state_held : in_state_collect);
    free_onehot = in_free & (~in_free + 1'b1);
  end

  cmg_range_count #(
      .Width(Entries)
  ) u_in_size (
      .bits_i (in_group),
      .count_o(in_size)
  );

  assign in_last = in_q.base + in_q.span;

  logic out_room_one;

  assign out_room_one = out_count_i < OutCountW'(OutDepth);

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
  assign item_store = item_take && in_q.mtype == MsgRangeItem &&
      in_open_count_i < CountW'(OpenLimit);

  assign store_o = item_store;
  assign store_onehot_o = free_onehot;
  assign store_last_o = in_last;
  assign purge_o = purge_take;

  // group of the picked waiting slot
  entry_vec_t              pick_group;
  logic       [CountW-1:0] pick_size;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      pick_group[entry] = pass_state_i[entry] == EntryWait && pass_tile_i[entry] == pick_tile_q &&
          pass_tag_i[entry] == pick_tag_q;
    end
  end

  cmg_range_count #(
      .Width(Entries)
  ) u_pick_size (
      .bits_i (pick_group),
      .count_o(pick_size)
  );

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
  assign answers_claimed = (OutCountW + 2)'(out_count_i) +
      (OutCountW + 2)'(cmp_valid_i && cmp_i.answers) +
      (OutCountW + 2)'(dec_valid_i && dec_answers_i);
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

  // the compare takes the whole group with each item
  always_comb begin
    issue_o          = '0;
    issue_o.op       = stream_q;
    issue_o.op.group = group_full_q;
    issue_o.answers  = stream_answers;
    issue_o.first    = stream_first_q;
    issue_o.last     = stream_last;
  end

  assign issue_valid_o  = stream_issue;
  assign issue_onehot_o = pick_onehot;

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

  // pass requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_pending_q <= '0;
    end else begin
      if (pass_start) begin
        pass_pending_q[pass_start_domain] <= 1'b0;
      end
      if (end_release_i) begin
        pass_pending_q[dec_op_i.domain] <= 1'b1;
      end
      // a removed waiting group may have been all that blocked a younger one
      if (purge_take) begin
        for (int domain = 0; domain < Domains; domain++) begin
          if (purge_wake_i[domain]) begin
            pass_pending_q[domain] <= 1'b1;
          end
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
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

  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_take |-> pipe_empty)
  else $error("purge marker queued ahead of an answer still in the pipeline");

  assert property (@(posedge clk_i) disable iff (!rst_ni) item_store |-> $onehot(free_onehot))
  else $error("no free entry below the waiting limit");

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

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_take |-> pass_active_q)
  else $error("group picked outside a wake pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start |-> !pick_valid_q && !stream_valid_q)
  else $error("wake pass started over a picked or streaming group");
`endif

endmodule
