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

  localparam int unsigned Sets = Cfg.lock_sets;
  localparam int unsigned Ways = Cfg.lock_ways;
  localparam int unsigned SetW = Sets > 1 ? $clog2(Sets) : 1;
  localparam int unsigned WayW = Ways > 1 ? $clog2(Ways) : 1;
  localparam int unsigned WordW = LockAddrW - 3;
  // a sweep write clears one row of every 128-row bank of the table
  localparam int unsigned RamBankRows = 128;
  localparam int unsigned SweepRows = Sets < RamBankRows ? Sets : RamBankRows;
  localparam int unsigned SweepW = SweepRows > 1 ? $clog2(SweepRows) : 1;
  localparam int unsigned OutDepth = 6;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned InFlightW = OutCountW + 1;

  typedef struct packed {
    logic               valid;
    logic [WordW-1:0]   word;
    logic               tail_valid;
    logic [TileIdW-1:0] tail_tile;
    logic [NextW-1:0]   tail_next;
    logic               poisoned;
  } entry_t;

  typedef entry_t [Ways-1:0] set_t;

  localparam int unsigned RowW = $bits(set_t);

  typedef enum logic [2:0] {
    OpAcq,
    OpRel,
    OpStat,
    OpPurge,
    OpOther
  } op_e;

  typedef struct packed {
    op_e                op;
    logic [TileIdW-1:0] src;
    logic [TagW-1:0]    tag;
    logic [WordW-1:0]   word;
    logic               poison;
    logic [StatW-1:0]   wait_cycles;
    logic [SetW-1:0]    set;
  } op_t;

  typedef struct packed {
    logic      marker;
    fwd_flit_t flit;
  } fwd_entry_t;

  typedef struct packed {
    logic      marker;
    rsp_flit_t flit;
  } rsp_entry_t;

  function automatic logic is_table_op(op_e op);
    return op == OpAcq || op == OpRel;
  endfunction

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
  logic          accept;
  logic          room_q;
  op_t           s0_op;
  cmg_lock_req_t s0_payload;

  assign req_ready_o = !sweep_active_q && room_q;
  assign accept = req_valid_i && req_ready_o;
  assign s0_payload = cmg_lock_req_t'(req_i.payload);

  always_comb begin
    unique case (req_i.hdr.mtype)
      MsgAcq:   s0_op.op = OpAcq;
      MsgRel:   s0_op.op = OpRel;
      MsgStat:  s0_op.op = OpStat;
      MsgPurge: s0_op.op = OpPurge;
      default:  s0_op.op = OpOther;
    endcase
    s0_op.src = req_i.hdr.src;
    s0_op.tag = req_i.hdr.tag;
    s0_op.word = s0_payload.lock_addr[LockAddrW-1:3];
    s0_op.poison = s0_payload.poison;
    s0_op.wait_cycles = s0_payload.wait_cycles;
    s0_op.set = SetW'(cmg_lock_set(Cfg, s0_payload.lock_addr));
  end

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
      .re_i          (accept && is_table_op(s0_op.op)),
      .raddr_i       (s0_op.set),
      .rdata_o       (ram_rdata),
      .we_i          (ram_we),
      .we_all_banks_i(sweep_active_q),
      .waddr_i       (ram_waddr),
      .wdata_i       (ram_wdata),
      .wmask_i       ('1)
  );

  // read stage
  logic s1_valid_q;
  op_t  s1_q;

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
    end
  end

  // decide stage and bypass registers
  logic            s2_valid_q;
  op_t             s2_q;
  set_t            s2_stored_q;
  logic            s2_from_w1_q;
  logic            s2_from_w2_q;
  logic            w1_valid_q;
  logic [SetW-1:0] w1_set_q;
  set_t            w1_data_q;
  set_t            w2_data_q;
  set_t            next_set;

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
      s2_from_w1_q <= s2_valid_q && is_table_op(s2_q.op) && s2_q.set == s1_q.set;
      s2_from_w2_q <= w1_valid_q && w1_set_q == s1_q.set;
      w1_valid_q   <= s2_valid_q && is_table_op(s2_q.op);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s1_q;
      s2_stored_q <= set_t'(ram_rdata);
    end
    w1_set_q  <= s2_q.set;
    w1_data_q <= next_set;
    w2_data_q <= w1_data_q;
  end

  // decide stage
  set_t                current;
  logic     [Ways-1:0] hit;
  logic     [Ways-1:0] free;
  logic     [Ways-1:0] evictable;
  logic     [WayW-1:0] hit_way;
  logic     [WayW-1:0] free_way;
  logic     [WayW-1:0] evict_way;
  logic     [WayW-1:0] alloc_way;
  logic                tail_is_src;
  logic                table_write;
  logic                fwd_push;
  logic                rsp_push;
  logic                marker_push;
  logic                evict;
  logic                count_acq;
  logic                count_contended;
  logic                count_wait;
  cmg_msg_e            rsp_type;
  logic                rsp_poison;

  always_comb begin
    if (s2_from_w1_q) begin
      current = w1_data_q;
    end else if (s2_from_w2_q) begin
      current = w2_data_q;
    end else begin
      current = s2_stored_q;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      hit[way] = current[way].valid && current[way].word == s2_q.word;
      free[way] = !current[way].valid;
      evictable[way] = current[way].valid && current[way].poisoned && !current[way].tail_valid;
    end
  end

  // first set bit of each way vector
  always_comb begin
    hit_way   = '0;
    free_way  = '0;
    evict_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (hit[way]) begin
        hit_way = WayW'(way);
      end
      if (free[way]) begin
        free_way = WayW'(way);
      end
      if (evictable[way]) begin
        evict_way = WayW'(way);
      end
    end
  end

  assign alloc_way = |free ? free_way : evict_way;
  assign tail_is_src = current[hit_way].tail_valid &&
      current[hit_way].tail_tile == s2_q.src &&
      current[hit_way].tail_next == s2_q.tag[NextW-1:0];

  always_comb begin
    next_set = current;
    table_write = 1'b0;
    fwd_push = 1'b0;
    rsp_push = 1'b0;
    marker_push = 1'b0;
    evict = 1'b0;
    count_acq = 1'b0;
    count_contended = 1'b0;
    count_wait = 1'b0;
    rsp_type = MsgGrant;
    rsp_poison = 1'b0;

    if (s2_valid_q) begin
      unique case (s2_q.op)
        OpAcq: begin
          if (|hit) begin
            count_acq   = 1'b1;
            table_write = 1'b1;
            if (current[hit_way].tail_valid) begin
              fwd_push = 1'b1;
              count_contended = 1'b1;
            end else begin
              rsp_push   = 1'b1;
              rsp_poison = current[hit_way].poisoned;
            end
            next_set[hit_way].tail_valid = 1'b1;
            next_set[hit_way].tail_tile  = s2_q.src;
            next_set[hit_way].tail_next  = s2_q.tag[NextW-1:0];
            next_set[hit_way].poisoned   = 1'b0;
          end else if (|free || |evictable) begin
            count_acq = 1'b1;
            table_write = 1'b1;
            rsp_push = 1'b1;
            evict = !(|free);
            next_set[alloc_way].valid = 1'b1;
            next_set[alloc_way].word = s2_q.word;
            next_set[alloc_way].tail_valid = 1'b1;
            next_set[alloc_way].tail_tile = s2_q.src;
            next_set[alloc_way].tail_next = s2_q.tag[NextW-1:0];
            next_set[alloc_way].poisoned = 1'b0;
          end else begin
            rsp_push = 1'b1;
            rsp_type = MsgNack;
          end
        end
        OpRel: begin
          // a release from anyone but TAIL crosses a FWD to it and is dropped
          if (|hit && tail_is_src) begin
            table_write = 1'b1;
            rsp_push = 1'b1;
            rsp_type = MsgRelDone;
            if (s2_q.poison) begin
              next_set[hit_way].tail_valid = 1'b0;
              next_set[hit_way].poisoned   = 1'b1;
            end else begin
              next_set[hit_way] = '0;
            end
          end
        end
        OpStat: begin
          count_wait = 1'b1;
        end
        OpPurge: begin
          marker_push = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // table write port, shared with the sweep
  always_comb begin
    if (sweep_active_q) begin
      ram_we = 1'b1;
      ram_waddr = SetW'(sweep_row_q);
      ram_wdata = '0;
    end else begin
      ram_we = table_write;
      ram_waddr = s2_q.set;
      ram_wdata = next_set;
    end
  end

  // output flits
  fwd_flit_t  fwd_flit;
  rsp_flit_t  rsp_flit;
  cmg_fwd_t   fwd_payload;
  cmg_rsp_t   rsp_payload;
  fwd_entry_t fwd_entry;
  rsp_entry_t rsp_entry;

  always_comb begin
    fwd_payload = '0;
    fwd_payload.succ_tile = s2_q.src;
    fwd_payload.succ_next = s2_q.tag[NextW-1:0];
    fwd_flit = '0;
    fwd_flit.hdr.mtype = MsgFwd;
    fwd_flit.hdr.dst = cmg_tile_node(Cfg, current[hit_way].tail_tile);
    fwd_flit.hdr.src = home_tile;
    fwd_flit.hdr.tag = TagW'(current[hit_way].tail_next);
    fwd_flit.payload = fwd_payload;

    rsp_payload = '0;
    rsp_payload.status = StOk;
    rsp_payload.poison = rsp_poison;
    rsp_flit = '0;
    rsp_flit.hdr.mtype = rsp_type;
    rsp_flit.hdr.dst = cmg_tile_node(Cfg, s2_q.src);
    rsp_flit.hdr.src = home_tile;
    rsp_flit.hdr.tag = s2_q.tag;
    rsp_flit.payload = rsp_payload;

    fwd_entry.marker = marker_push;
    fwd_entry.flit = fwd_flit;
    rsp_entry.marker = marker_push;
    rsp_entry.flit = rsp_flit;
  end

  // output queues
  logic                       fwd_queue_ready;
  logic                       fwd_head_valid;
  logic                       fwd_pop;
  fwd_entry_t                 fwd_head;
  logic       [OutCountW-1:0] fwd_count;
  logic                       rsp_queue_ready;
  logic                       rsp_head_valid;
  logic                       rsp_pop;
  rsp_entry_t                 rsp_head;
  logic       [OutCountW-1:0] rsp_count;

  cmg_fifo #(
      .Depth (OutDepth),
      .data_t(fwd_entry_t)
  ) u_fwd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fwd_push || marker_push),
      .in_ready_o (fwd_queue_ready),
      .in_data_i  (fwd_entry),
      .out_valid_o(fwd_head_valid),
      .out_ready_i(fwd_pop),
      .out_data_o (fwd_head),
      .count_o    (fwd_count)
  );

  cmg_fifo #(
      .Depth (OutDepth),
      .data_t(rsp_entry_t)
  ) u_rsp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_push || marker_push),
      .in_ready_o (rsp_queue_ready),
      .in_data_i  (rsp_entry),
      .out_valid_o(rsp_head_valid),
      .out_ready_i(rsp_pop),
      .out_data_o (rsp_head),
      .count_o    (rsp_count)
  );

  // purge markers are popped without being sent
  assign fwd_valid_o = fwd_head_valid && !fwd_head.marker;
  assign fwd_o = fwd_head.flit;
  assign fwd_pop = fwd_head.marker || fwd_ready_i;
  assign rsp_valid_o = rsp_head_valid && !rsp_head.marker;
  assign rsp_o = rsp_head.flit;
  assign rsp_pop = rsp_head.marker || rsp_ready_i;

  // Every accepted operation holds a slot in both queues until it leaves the
  // decide stage. The room flag is taken from registers one cycle early so the
  // NI ready does not reach the table read address.
  logic [InFlightW-1:0] in_flight;
  logic [InFlightW-1:0] fwd_claimed;
  logic [InFlightW-1:0] rsp_claimed;

  assign in_flight   = InFlightW'(s1_valid_q) + InFlightW'(s2_valid_q);
  assign fwd_claimed = in_flight + InFlightW'(fwd_count);
  assign rsp_claimed = in_flight + InFlightW'(rsp_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= fwd_claimed <= InFlightW'(OutDepth - 2) && rsp_claimed <= InFlightW'(OutDepth - 2);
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
      event_q.acq_contended <= count_contended;
      event_q.wait_valid[WaitSrcQlock] <= count_wait;
      event_q.wait_cycles[WaitSrcQlock] <= count_wait ? s2_q.wait_cycles : '0;
      err_valid_q <= evict;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict) begin
      err_q.code  <= ErrPoisonEvicted;
      err_q.tile  <= s2_q.src;
      err_q.slice <= slice_id_i;
      err_q.addr  <= {current[evict_way].word, 3'b000};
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

  logic decide_checks;

  assign decide_checks = s2_valid_q && is_table_op(s2_q.op);

  for (genvar first = 0; first < Ways; first++) begin : gen_way_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decide_checks |-> !next_set[first].valid || next_set[first].poisoned ||
        next_set[first].tail_valid)
    else $error("valid unpoisoned lock entry without TAIL");

    for (genvar second = first + 1; second < Ways; second++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          decide_checks |-> !(next_set[first].valid && next_set[second].valid &&
          next_set[first].word == next_set[second].word))
      else $error("two ways hold one lock address");
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit) || !decide_checks)
  else $error("lock address found in two ways");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !room_q |-> !accept)
  else $error("request accepted while the input is stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_push || marker_push |-> fwd_queue_ready)
  else $error("forward queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push || marker_push |-> rsp_queue_ready)
  else $error("response queue overflow");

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
