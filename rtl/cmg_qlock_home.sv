module cmg_qlock_home #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type req_flit_t = cmg_pkg::cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_pkg::cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                      [cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                node_i,
    input  logic                                              req_valid_i,
    output logic                                              req_ready_o,
    input  req_flit_t                                         req_i,
    output logic                                              fwd_valid_o,
    input  logic                                              fwd_ready_i,
    output fwd_flit_t                                         fwd_o,
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output rsp_flit_t                                         rsp_o,
    output logic                                              purge_done_o,
    output cmg_pkg::cmg_slice_event_t                         event_o,
    output logic                                              init_done_o,
    output logic                                              err_valid_o,
    output cmg_pkg::cmg_err_rec_t                             err_o
);

  import cmg_pkg::*;
  import cmg_qlock_pkg::*;

  localparam int unsigned Sets = Cfg.lock_sets;
  localparam int unsigned Ways = Cfg.lock_ways;
  localparam int unsigned SetW = Sets > 1 ? $clog2(Sets) : 1;
  localparam int unsigned WordW = LockWordW;
  // a sweep write clears one row of every 128-row bank of the table
  localparam int unsigned RamBankRows = 128;
  localparam int unsigned SweepRows = Sets < RamBankRows ? Sets : RamBankRows;
  localparam int unsigned SweepW = SweepRows > 1 ? $clog2(SweepRows) : 1;
  localparam int unsigned FwdDepth = 10;
  localparam int unsigned RspDepth = 6;
  localparam int unsigned FwdCountW = $clog2(FwdDepth + 1);
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned ClaimW = 5;

  typedef cmg_qlock_entry_t entry_t;
  typedef entry_t [Ways-1:0] set_t;
  typedef cmg_qlock_op_t op_t;

  localparam int unsigned RowW = $bits(set_t);

  typedef struct packed {
    logic      marker;
    fwd_flit_t flit;
  } fwd_entry_t;

  typedef struct packed {
    logic      marker;
    rsp_flit_t flit;
  } rsp_entry_t;

  logic [TileIdW-1:0] home_tile;

  assign home_tile = cmg_node_tile(Cfg, node_i);

  // clearing sweep
  logic              sweep_active_q;
  logic [SweepW-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_active_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == SweepW'(SweepRows - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweep_active_q;

  // input stage
  logic                     accept;
  logic                     fits;
  logic          [     1:0] s0_fwd_slots;
  logic          [     1:0] s0_rsp_slots;
  op_t                      s0_op;
  logic          [SetW-1:0] s0_set;
  cmg_lock_req_t            s0_payload;

  assign s0_payload = cmg_lock_req_t'(req_i.payload);

  always_comb begin
    unique case (req_i.hdr.mtype)
      MsgAcq:    s0_op.op = OpAcq;
      MsgRel:    s0_op.op = OpRel;
      MsgStat:   s0_op.op = OpStat;
      MsgPurge:  s0_op.op = OpPurge;
      MsgActive: s0_op.op = OpActive;
      default:   s0_op.op = OpOther;
    endcase
    s0_op.src = req_i.hdr.src;
    s0_op.tag = req_i.hdr.tag;
    s0_op.word = s0_payload.lock_addr[LockAddrW-1:3];
    s0_op.shared = s0_payload.shared;
    s0_op.poison = s0_payload.poison;
    s0_op.open = s0_payload.open;
    s0_op.group_size = EntryGroupW'(s0_payload.group_size);
    s0_op.drain_tile = s0_payload.drain_tile;
    s0_op.drain_next = s0_payload.drain_next;
    s0_set = SetW'(cmg_lock_set(Cfg, s0_payload.lock_addr));
  end

  // The room flags come from registers, so the request's kind only picks one of them.
  logic fwd_room_one_q;
  logic fwd_room_two_q;
  logic rsp_room_one_q;
  logic rsp_room_two_q;

  assign s0_fwd_slots = cmg_qlock_fwd_slots(s0_op.op, s0_op.shared);
  assign s0_rsp_slots = cmg_qlock_rsp_slots(s0_op.op, s0_op.shared);
  assign fits = (s0_fwd_slots == 2'd0 || (s0_fwd_slots == 2'd1 ? fwd_room_one_q : fwd_room_two_q))
      && (s0_rsp_slots == 2'd0 || (s0_rsp_slots == 2'd1 ? rsp_room_one_q : rsp_room_two_q));
  assign req_ready_o = !sweep_active_q && fits;
  assign accept = req_valid_i && req_ready_o;

  // lock table
  logic            ram_we;
  logic [SetW-1:0] ram_waddr;
  set_t            ram_wdata;
  logic [RowW-1:0] ram_rdata;

  cmg_ram_1r1w #(
      .Depth(Sets),
      .Width(RowW)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .re_i          (accept && cmg_qlock_table_op(s0_op.op)),
      .raddr_i       (s0_set),
      .rdata_o       (ram_rdata),
      .we_i          (ram_we),
      .we_all_banks_i(sweep_active_q),
      .waddr_i       (ram_waddr),
      .wdata_i       (ram_wdata),
      .wmask_i       ('1)
  );

  // read stage
  logic             s1_valid_q;
  op_t              s1_q;
  logic [ SetW-1:0] s1_set_q;
  logic [StatW-1:0] s1_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_q <= s0_op;
      s1_set_q <= s0_set;
      s1_wait_q <= s0_payload.wait_cycles;
    end
  end

  // decide stage and bypass registers
  logic             s2_valid_q;
  op_t              s2_q;
  logic [ SetW-1:0] s2_set_q;
  logic [StatW-1:0] s2_wait_q;
  set_t             s2_stored_q;
  logic             s2_from_w1_q;
  logic             s2_from_w2_q;
  logic             w1_valid_q;
  logic [ SetW-1:0] w1_set_q;
  set_t             w1_data_q;
  set_t             w2_data_q;
  set_t             next_set;

  // The table returns the old row when it is written at the read edge, so the
  // results of the two operations ahead are bypassed from registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_from_w1_q <= 1'b0;
      s2_from_w2_q <= 1'b0;
      w1_valid_q   <= 1'b0;
    end else begin
      s2_valid_q   <= s1_valid_q;
      s2_from_w1_q <= s2_valid_q && cmg_qlock_table_op(s2_q.op) && s2_set_q == s1_set_q;
      s2_from_w2_q <= w1_valid_q && w1_set_q == s1_set_q;
      w1_valid_q   <= s2_valid_q && cmg_qlock_table_op(s2_q.op);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s1_q;
      s2_set_q <= s1_set_q;
      s2_wait_q <= s1_wait_q;
      s2_stored_q <= set_t'(ram_rdata);
    end
    w1_set_q  <= s2_set_q;
    w1_data_q <= next_set;
    w2_data_q <= w1_data_q;
  end

  set_t current;

  always_comb begin
    if (s2_from_w1_q) begin
      current = w1_data_q;
    end else if (s2_from_w2_q) begin
      current = w2_data_q;
    end else begin
      current = s2_stored_q;
    end
  end

  // decide
  logic                  table_write;
  logic      [      1:0] fwd_push;
  logic      [      1:0] rsp_push;
  fwd_flit_t [      1:0] fwd_flit;
  rsp_flit_t [      1:0] rsp_flit;
  logic                  marker_push;
  logic                  evict;
  logic      [WordW-1:0] evict_word;
  logic                  count_acq;
  logic                  count_shared;
  logic                  count_contended;
  logic                  count_drain;
  logic                  count_wait;

  cmg_qlock_decide #(
      .Cfg       (Cfg),
      .Ways      (Ways),
      .fwd_flit_t(fwd_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .home_tile_i      (home_tile),
      .valid_i          (s2_valid_q),
      .op_i             (s2_q),
      .current_i        (current),
      .next_set_o       (next_set),
      .table_write_o    (table_write),
      .fwd_push_o       (fwd_push),
      .fwd_o            (fwd_flit),
      .rsp_push_o       (rsp_push),
      .rsp_o            (rsp_flit),
      .marker_o         (marker_push),
      .evict_o          (evict),
      .evict_word_o     (evict_word),
      .count_acq_o      (count_acq),
      .count_shared_o   (count_shared),
      .count_contended_o(count_contended),
      .count_drain_o    (count_drain),
      .count_wait_o     (count_wait)
  );

  // table write port, shared with the sweep
  always_comb begin
    if (sweep_active_q) begin
      ram_we = 1'b1;
      ram_waddr = SetW'(sweep_row_q);
      ram_wdata = '0;
    end else begin
      ram_we = table_write;
      ram_waddr = s2_set_q;
      ram_wdata = next_set;
    end
  end

  // output queues, with a PURGE marker in lane 0 of both
  fwd_entry_t [          1:0] fwd_entry;
  rsp_entry_t [          1:0] rsp_entry;
  logic       [          1:0] fwd_lanes;
  logic       [          1:0] rsp_lanes;
  logic                       fwd_head_valid;
  logic                       fwd_pop;
  fwd_entry_t                 fwd_head;
  logic       [FwdCountW-1:0] fwd_count;
  logic                       rsp_head_valid;
  logic                       rsp_pop;
  rsp_entry_t                 rsp_head;
  logic       [RspCountW-1:0] rsp_count;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      fwd_entry[lane].marker = lane == 0 && marker_push;
      fwd_entry[lane].flit   = fwd_flit[lane];
      rsp_entry[lane].marker = lane == 0 && marker_push;
      rsp_entry[lane].flit   = rsp_flit[lane];
    end
  end

  assign fwd_lanes = fwd_push | {1'b0, marker_push};
  assign rsp_lanes = rsp_push | {1'b0, marker_push};

  cmg_qlock_queue #(
      .Depth (FwdDepth),
      .data_t(fwd_entry_t)
  ) u_fwd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fwd_lanes),
      .data_i     (fwd_entry),
      .out_valid_o(fwd_head_valid),
      .out_ready_i(fwd_pop),
      .out_data_o (fwd_head),
      .count_o    (fwd_count)
  );

  cmg_qlock_queue #(
      .Depth (RspDepth),
      .data_t(rsp_entry_t)
  ) u_rsp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rsp_lanes),
      .data_i     (rsp_entry),
      .out_valid_o(rsp_head_valid),
      .out_ready_i(rsp_pop),
      .out_data_o (rsp_head),
      .count_o    (rsp_count)
  );

  // A GRANT and a link-only FWD decided together would meet at the NI, which sends one class per
  // cycle. The forward output is held back a cycle so that the GRANT keeps its 4-cycle answer.
  logic fwd_defer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_defer_q <= 1'b0;
    end else begin
      fwd_defer_q <= rsp_push[0] && rsp_flit[0].hdr.mtype == MsgGrant && fwd_push[1] &&
          !(fwd_valid_o && !fwd_ready_i);
    end
  end

  // purge markers are popped without being sent
  assign fwd_valid_o = fwd_head_valid && !fwd_head.marker && !fwd_defer_q;
  assign fwd_o = fwd_head.flit;
  assign fwd_pop = fwd_head.marker || (fwd_ready_i && fwd_valid_o);
  assign rsp_valid_o = rsp_head_valid && !rsp_head.marker;
  assign rsp_o = rsp_head.flit;
  assign rsp_pop = rsp_head.marker || rsp_ready_i;

  // Every accepted request holds the slots of its kind in both queues until it
  // leaves the decide stage. The flags are registered one cycle early so the NI
  // ready does not reach the table read address, which is why the request
  // accepted in that cycle is counted as well.
  logic [ClaimW-1:0] fwd_claimed;
  logic [ClaimW-1:0] rsp_claimed;

  assign fwd_claimed = ClaimW'(fwd_count) + (s1_valid_q ? ClaimW'(cmg_qlock_fwd_slots(
      s1_q.op, s1_q.shared
  )) : '0) + (s2_valid_q ? ClaimW'(cmg_qlock_fwd_slots(
      s2_q.op, s2_q.shared
  )) : '0) + (accept ? ClaimW'(s0_fwd_slots) : '0);
  assign rsp_claimed = ClaimW'(rsp_count) + (s1_valid_q ? ClaimW'(cmg_qlock_rsp_slots(
      s1_q.op, s1_q.shared
  )) : '0) + (s2_valid_q ? ClaimW'(cmg_qlock_rsp_slots(
      s2_q.op, s2_q.shared
  )) : '0) + (accept ? ClaimW'(s0_rsp_slots) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_room_one_q <= 1'b0;
      fwd_room_two_q <= 1'b0;
      rsp_room_one_q <= 1'b0;
      rsp_room_two_q <= 1'b0;
    end else begin
      fwd_room_one_q <= fwd_claimed <= ClaimW'(FwdDepth - 1);
      fwd_room_two_q <= fwd_claimed <= ClaimW'(FwdDepth - 2);
      rsp_room_one_q <= rsp_claimed <= ClaimW'(RspDepth - 1);
      rsp_room_two_q <= rsp_claimed <= ClaimW'(RspDepth - 2);
    end
  end

  // purge completion once both markers have left
  logic [PurgeCountW-1:0] fwd_marks_q;
  logic [PurgeCountW-1:0] rsp_marks_q;
  logic                   fwd_mark_out;
  logic                   rsp_mark_out;

  assign fwd_mark_out = fwd_head_valid && fwd_head.marker;
  assign rsp_mark_out = rsp_head_valid && rsp_head.marker;
  assign purge_done_o = fwd_marks_q != '0 && rsp_marks_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_marks_q <= '0;
      rsp_marks_q <= '0;
    end else begin
      fwd_marks_q <= fwd_marks_q + PurgeCountW'(fwd_mark_out) - PurgeCountW'(purge_done_o);
      rsp_marks_q <= rsp_marks_q + PurgeCountW'(rsp_mark_out) - PurgeCountW'(purge_done_o);
    end
  end

  // events and error records
  cmg_slice_event_t event_q;
  logic             err_valid_q;
  cmg_err_rec_t     err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      err_valid_q <= 1'b0;
    end else begin
      event_q <= '0;
      event_q.acq <= count_acq;
      event_q.acq_shared <= count_shared;
      event_q.acq_contended <= count_contended;
      event_q.drain_grant <= count_drain;
      event_q.wait_valid[WaitSrcQlock] <= count_wait;
      event_q.wait_cycles[WaitSrcQlock] <= count_wait ? s2_wait_q : '0;
      err_valid_q <= evict;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict) begin
      err_q.code  <= ErrPoisonEvicted;
      err_q.tile  <= s2_q.src;
      err_q.slice <= slice_id_i;
      err_q.addr  <= {evict_word, 3'b000};
    end
  end

  assign event_o = event_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (Sets >= 2 && Sets <= 2 ** LockSetW && (Sets & (Sets - 1)) == 0 && Ways >= 1)
    else $fatal(1, "lock_sets must be a power of two from 2 to 256, and lock_ways at least 1");
  end

  logic [ClaimW-1:0] fwd_held;
  logic [ClaimW-1:0] rsp_held;

  assign fwd_held = fwd_claimed - (accept ? ClaimW'(s0_fwd_slots) : '0);
  assign rsp_held = rsp_claimed - (accept ? ClaimW'(s0_rsp_slots) : '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_held <= ClaimW'(FwdDepth) && rsp_held <= ClaimW'(RspDepth))
  else $error("output slots held beyond the queue depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fwd_room_one_q || fwd_held <= ClaimW'(FwdDepth - 1)) &&
      (!fwd_room_two_q || fwd_held <= ClaimW'(FwdDepth - 2)) &&
      (!rsp_room_one_q || rsp_held <= ClaimW'(RspDepth - 1)) &&
      (!rsp_room_two_q || rsp_held <= ClaimW'(RspDepth - 2)))
  else $error("room flag set without the room it claims");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> fits)
  else $error("request accepted without room for its answers");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_active_q |-> !s1_valid_q &&
      !s2_valid_q)
  else $error("operation in the pipeline during the clearing sweep");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> s2_q.op != OpOther)
  else $error("queue-lock home received a foreign request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_valid_o && !fwd_ready_i |=> fwd_valid_o && $stable(
      fwd_o
  ))
  else $error("forward changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("response changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_marks_q != '1 && rsp_marks_q != '1)
  else $error("purge marker count overflow");
`endif

endmodule
