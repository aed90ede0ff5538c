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
  import cmg_range_pkg::*;

  // Fewer domains than DomainsPerSlice are selected by the low bits of the domain
  // id, so the domains of a slice alias (at two, domain 2 shares domain 0's state).
  localparam int unsigned Domains = Cfg.range_domains;
  localparam int unsigned DomW = Domains > 1 ? $clog2(Domains) : 1;
  localparam int unsigned Entries = Cfg.range_entries;
  localparam int unsigned HeldLimit = Cfg.range_held_limit;
  localparam int unsigned OpenLimit = Cfg.range_open_limit;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned Slots = Cfg.range_slots;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned StampW = StatW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [Entries-1:0][RangeAddrW-1:0] addr_vec_t;
  typedef logic [Entries-1:0][TileIdW-1:0] tile_vec_t;
  typedef logic [Entries-1:0][TagW-1:0] tag_vec_t;
  typedef entry_state_e [Entries-1:0] state_vec_t;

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

  // operation in the stream, compare and decide stages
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

  // one item of an operation from the stream stage, with the whole group
  // The last item of a group is decided, and an item that answers holds a place
  // in the answer queue.
  typedef struct packed {
    op_t  op;
    logic answers;
    logic first;
    logic last;
  } issue_t;

  logic [StampW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // connections between the stages
  request_t                                          in_request;
  state_vec_t                                        in_state;
  tile_vec_t                                         in_tile;
  tag_vec_t                                          in_tag;
  logic        [    CountW-1:0]                      in_open_count;
  logic                                              item_store;
  entry_vec_t                                        store_onehot;
  logic        [RangeAddrW-1:0]                      store_last;
  logic                                              purge_take;
  logic        [   Domains-1:0]                      purge_wake;
  logic                                              pass_start;
  logic        [      DomW-1:0]                      pass_start_domain;
  logic        [      DomW-1:0]                      pass_domain;
  state_vec_t                                        pass_state;
  tile_vec_t                                         pass_tile;
  tag_vec_t                                          pass_tag;
  logic        [   Domains-1:0]                      oldest_valid;
  logic        [   Domains-1:0][          SlotW-1:0] oldest_slot;
  logic        [   Domains-1:0][        TileIdW-1:0] oldest_tile;
  logic        [   Domains-1:0][           TagW-1:0] oldest_tag;
  logic                                              pick_take;
  logic                                              issue_valid;
  issue_t                                            issue;
  entry_vec_t                                        issue_onehot;
  addr_vec_t                                         issue_base;
  addr_vec_t                                         issue_last;
  logic                                              cmp_valid;
  issue_t                                            cmp;
  addr_vec_t                                         cmp_base;
  addr_vec_t                                         cmp_last;
  tile_vec_t                                         cmp_tile;
  entry_vec_t                                        overlap;
  entry_vec_t                                        contained;
  entry_vec_t                                        other_tile;
  logic                                              dec_valid;
  op_t                                               dec_op;
  logic                                              dec_answers;
  logic                                              end_release;
  logic                                              answer_push;
  cmg_status_e                                       answer_status;
  logic        [   Domains-1:0]                      group_add;
  logic        [   Domains-1:0]                      group_remove;
  logic        [   Domains-1:0]                      groups_pass_clear;
  logic        [   Domains-1:0][         StampW-1:0] slot_stamp;
  logic        [   Domains-1:0][$clog2(Slots+1)-1:0] slot_count;
  logic        [ OutCountW-1:0]                      out_count;

  cmg_range_front #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .request_t (request_t),
      .op_t      (op_t),
      .issue_t   (issue_t),
      .OutDepth  (OutDepth)
  ) u_front (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slice_id_i         (slice_id_i),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (req_ready_o),
      .req_i              (req_i),
      .in_o               (in_request),
      .in_state_i         (in_state),
      .in_tile_i          (in_tile),
      .in_tag_i           (in_tag),
      .in_open_count_i    (in_open_count),
      .store_o            (item_store),
      .store_onehot_o     (store_onehot),
      .store_last_o       (store_last),
      .purge_o            (purge_take),
      .purge_wake_i       (purge_wake),
      .pass_start_o       (pass_start),
      .pass_start_domain_o(pass_start_domain),
      .pass_domain_o      (pass_domain),
      .pass_state_i       (pass_state),
      .pass_tile_i        (pass_tile),
      .pass_tag_i         (pass_tag),
      .oldest_valid_i     (oldest_valid),
      .oldest_slot_i      (oldest_slot),
      .oldest_tile_i      (oldest_tile),
      .oldest_tag_i       (oldest_tag),
      .pick_take_o        (pick_take),
      .issue_valid_o      (issue_valid),
      .issue_o            (issue),
      .issue_onehot_o     (issue_onehot),
      .cmp_valid_i        (cmp_valid),
      .cmp_i              (cmp),
      .dec_valid_i        (dec_valid),
      .dec_op_i           (dec_op),
      .dec_answers_i      (dec_answers),
      .end_release_i      (end_release),
      .out_count_i        (out_count)
  );

  // compare stage 1
  cmg_range_compare #(
      .Cfg    (Cfg),
      .issue_t(issue_t)
  ) u_compare (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_valid_i (issue_valid),
      .issue_i       (issue),
      .issue_onehot_i(issue_onehot),
      .issue_base_i  (issue_base),
      .issue_last_i  (issue_last),
      .cmp_valid_o   (cmp_valid),
      .cmp_o         (cmp),
      .cmp_base_i    (cmp_base),
      .cmp_last_i    (cmp_last),
      .cmp_tile_i    (cmp_tile),
      .overlap_o     (overlap),
      .contained_o   (contained),
      .other_tile_o  (other_tile)
  );

  // entry table, compare stage 2 and the decision
  cmg_range_entries #(
      .Cfg      (Cfg),
      .request_t(request_t),
      .op_t     (op_t),
      .issue_t  (issue_t)
  ) u_entries (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_i           (in_request),
      .store_i        (item_store),
      .store_onehot_i (store_onehot),
      .store_last_i   (store_last),
      .purge_i        (purge_take),
      .purge_wake_o   (purge_wake),
      .in_state_o     (in_state),
      .in_tile_o      (in_tile),
      .in_tag_o       (in_tag),
      .in_open_count_o(in_open_count),
      .pass_domain_i  (pass_domain),
      .pass_state_o   (pass_state),
      .pass_tile_o    (pass_tile),
      .pass_tag_o     (pass_tag),
      .issue_domain_i (issue.op.domain),
      .issue_base_o   (issue_base),
      .issue_last_o   (issue_last),
      .cmp_valid_i    (cmp_valid),
      .cmp_i          (cmp),
      .cmp_base_o     (cmp_base),
      .cmp_last_o     (cmp_last),
      .cmp_tile_o     (cmp_tile),
      .overlap_i      (overlap),
      .contained_i    (contained),
      .other_tile_i   (other_tile),
      .dec_valid_o    (dec_valid),
      .dec_op_o       (dec_op),
      .dec_answers_o  (dec_answers),
      .slot_stamp_i   (slot_stamp),
      .now_i          (now_q),
      .end_release_o  (end_release),
      .answer_valid_o (answer_push),
      .answer_status_o(answer_status),
      .group_add_o    (group_add),
      .group_remove_o (group_remove),
      .event_o        (event_o)
  );

  // waiting groups in age order, one table per domain
  always_comb begin
    groups_pass_clear = '0;
    groups_pass_clear[pass_start_domain] = pass_start;
  end

  for (genvar domain = 0; domain < Domains; domain++) begin : gen_groups
    cmg_range_groups #(
        .Slots (Slots),
        .StampW(StampW)
    ) u_groups (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .add_i         (group_add[domain]),
        .add_tile_i    (dec_op.tile),
        .add_tag_i     (dec_op.tag),
        .add_stamp_i   (now_q),
        .remove_i      (group_remove[domain]),
        .remove_slot_i (dec_op.slot),
        .purge_i       (purge_take),
        .purge_tile_i  (in_request.tile),
        .pass_clear_i  (groups_pass_clear[domain]),
        .take_i        (pick_take && pass_domain == DomW'(domain)),
        .oldest_valid_o(oldest_valid[domain]),
        .oldest_slot_o (oldest_slot[domain]),
        .oldest_tile_o (oldest_tile[domain]),
        .oldest_tag_o  (oldest_tag[domain]),
        .stamp_slot_i  (dec_op.slot),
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
      .answer_tile_i  (dec_op.tile),
      .answer_tag_i   (dec_op.tag),
      .marker_valid_i (purge_take),
      .count_o        (out_count),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_o          (rsp_o),
      .purge_done_o   (purge_done_o)
  );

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

  for (genvar domain = 0; domain < Domains; domain++) begin : gen_slot_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_count[domain] <= $bits(
        slot_count[domain]
    )'(OpenLimit))
    else $error("more waiting groups than waiting entries");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_add != '0 |-> group_remove == '0 && !end_release)
  else $error("group table added to and removed from in one decision");
`endif

endmodule
