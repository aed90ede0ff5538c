module cmg_agent_window
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type req_flit_t = cmg_req_flit_t,
    parameter type rsp_flit_t = cmg_rsp_flit_t
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               enable_i,
    input logic [TileIdW-1:0] tile_id_i,
    input logic               doorbell_i,
    input logic               err_irq_i,
    input logic               lease_irq_i,

    // register bus
    input  logic           reg_wr_valid_i,
    output logic           reg_wr_ready_o,
    input  cmg_reg_wr_t    reg_wr_i,
    output logic           reg_wr_done_o,
    output logic           reg_wr_err_o,
    input  logic           reg_rd_valid_i,
    output logic           reg_rd_ready_o,
    input  cmg_reg_rd_t    reg_rd_i,
    output logic           reg_rd_rsp_valid_o,
    input  logic           reg_rd_rsp_ready_i,
    output cmg_reg_rdata_t reg_rd_rsp_o,
    output logic           wait_held_o,
    output logic           irq_o,

    // lock launches, checked against the NEXT registers
    output logic [LockAddrW-1:0]                acq_addr_o,
    output logic                                acq_shared_o,
    output logic [  WindowW-1:0]                acq_window_o,
    output logic                                acq_beat_o,
    output logic                                acq_fire_o,
    input  logic                                acq_has_free_i,
    input  logic                                acq_can_alloc_i,
    input  logic [    NextW-1:0]                acq_index_i,
    output logic [    NextW-1:0]                rel_index_o,
    output logic                                rel_clear_o,
    output logic                                rel_fire_o,
    input  logic [  NumNext-1:0]                next_live_i,
    input  logic [  NumNext-1:0]                next_succ_i,
    input  logic [  NumNext-1:0][LockAddrW-4:0] next_word_i,

    // other launches
    input  logic      req_space_i,
    input  logic      rsp_space_i,
    output logic      launch_o,
    output logic      launch_req_valid_o,
    output req_flit_t launch_req_o,

    // completions
    input logic                    grant_valid_i,
    input logic      [WindowW-1:0] grant_window_i,
    input logic                    grant_poison_i,
    input logic                    grant_shared_i,
    input logic                    rsp_valid_i,
    input rsp_flit_t               rsp_i,

    // wake-one for a window that is gone, and range holds under lease
    output logic                               stale_wake_o,
    output logic [NumWindows-1:0]              range_held_o,
    output logic [NumWindows-1:0][DomainW-1:0] range_domain_o
);

  localparam int unsigned RangeLimitW = RangeAddrW + 1;
  localparam logic [RangeSizeW-1:0] RangeSizeMax = RangeSizeW'(1) << (RangeSizeW - 1);

  typedef enum logic [2:0] {
    WinIdle,
    WinPending,
    WinDone,
    WinHoldLock,
    WinHoldRange,
    WinCollecting
  } win_state_e;

  typedef enum logic [2:0] {
    OpLock,
    OpAmo,
    OpWait,
    OpRangeBegin,
    OpRangeAbort,
    OpBarrier
  } win_op_e;

  typedef struct packed {
    win_state_e            state;
    win_op_e               op;
    cmg_status_e           code;
    logic                  poison;
    logic                  shared;
    logic [NextW-1:0]      next;
    logic [ItemCountW-1:0] items;
    logic [DomainW-1:0]    domain;
  } win_ctl_t;

  win_ctl_t                                     wins_q           [NumWindows];
  win_ctl_t                                     wins_d           [NumWindows];
  logic     [      GenW-1:0]                    gen_q;
  logic                                         clear_q;

  logic                                         wr_open;
  logic                                         wr_fire;
  logic     [   WindowW-1:0]                    wr_window;
  logic     [WinOffsetW-1:0]                    wr_offset;
  logic                                         wr_page;
  logic     [     DataW-1:0]                    wr_mask;
  logic     [     DataW-1:0]                    wr_data;
  logic                                         wr_any_strobe;
  logic                                         wr_err;
  logic                                         wr_stall;
  logic                                         wr_arg0;
  logic                                         wr_arg1;
  logic                                         wr_launch;
  logic     [     DataW-1:0]                    wr_arg0_value;
  logic     [     DataW-1:0]                    wr_arg1_value;
  logic                                         launch_ok;
  logic                                         launch_beat;
  logic                                         launch_to_rsp;
  logic                                         acq_dup;
  logic                                         launch_sends_req;
  logic                                         acq_launch;
  logic                                         rel_launch;
  win_ctl_t                                     launch_ctl;
  win_ctl_t                                     current;

  logic     [NumWindows-1:0][StatusSharedBit:0] status;
  logic     [NumWindows-1:0]                    pending;

  logic     [   WindowW-1:0]                    rsp_window;
  logic                                         rsp_current;
  cmg_rsp_t                                     rsp_payload;
  logic                                         rsp_unexpected;

  function automatic logic [StatusSharedBit:0] status_word(win_ctl_t ctl);
    logic [StatusSharedBit:0] word;
    word = '0;
    word[StatusCodeLsb+:4] = ctl.code;
    word[StatusPoisonBit] = ctl.poison;
    word[StatusHoldBit] = ctl.state inside {WinHoldLock, WinHoldRange};
    word[StatusSharedBit] = ctl.shared && ctl.state == WinHoldLock;
    return word;
  endfunction

  function automatic req_flit_t window_req(cmg_msg_e mtype, cmg_node_t dst,
                                           logic [ReqPayloadW-1:0] payload,
                                           logic [WindowW-1:0] window, logic [GenW-1:0] gen);
    req_flit_t flit;
    flit.hdr.mtype = mtype;
    flit.hdr.dst   = dst;
    flit.hdr.src   = tile_id_i;
    flit.hdr.tag   = {gen, window};
    flit.payload   = payload;
    return flit;
  endfunction

  // write decode, the window selected one-hot by the front end
  always_comb begin
    logic [$bits(win_ctl_t)-1:0] pick;
    wr_window = reg_wr_i.word[WinWordW+:WindowW];
    wr_offset = {reg_wr_i.word[WinWordW-1:0], RegByteW'(0)};
    wr_page   = reg_wr_i.word[RegWordW-1];
    for (int unsigned b = 0; b < DataW / 8; b++) begin
      wr_mask[b*8+:8] = {8{reg_wr_i.strb[b]}};
    end
    wr_data = reg_wr_i.data & wr_mask;
    wr_any_strobe = |reg_wr_i.strb;
    pick = '0;
    for (int unsigned w = 0; w < NumWindows; w++) begin
      pick = pick | ({$bits(win_ctl_t) {reg_wr_i.window[w]}} & wins_q[w]);
    end
    current = win_ctl_t'(pick);

    wr_arg0 = !wr_page && wr_offset == WinArg0;
    wr_arg1 = !wr_page && wr_offset == WinArg1;
    wr_launch = !wr_page && wr_offset inside {WinLockAcq, WinLockRel, WinAmo, WinWaitAddr,
                                              WinRangeAdd, WinRangeBegin, WinRangeEnd, WinBarrier};

    unique case (current.state)
      WinPending: launch_ok = 1'b0;
      WinHoldLock: launch_ok = wr_offset == WinLockRel;
      WinHoldRange: launch_ok = wr_offset == WinRangeEnd;
      WinCollecting: launch_ok = wr_offset inside {WinRangeAdd, WinRangeBegin};
      default: launch_ok = 1'b1;
    endcase

    if (wr_page) begin
      wr_err = !(reg_wr_i.word inside {PageIrqStatus[PageAddrW-1:RegByteW],
                                       PageIrqEnable[PageAddrW-1:RegByteW]});
    end else if (wr_launch) begin
      wr_err = wr_any_strobe && !launch_ok;
    end else begin
      wr_err = !(wr_arg0 || wr_arg1);
    end
  end

  assign acq_addr_o   = wr_data[CmdLockAddrLsb+:LockAddrW];
  assign acq_shared_o = wr_data[CmdSharedBit];
  assign acq_window_o = wr_window;
  assign rel_index_o  = current.next;
  assign rel_clear_o  = wr_data[CmdClearPoisonBit];

  always_comb begin
    acq_dup = 1'b0;
    for (int unsigned i = 0; i < NumNext; i++) begin
      acq_dup = acq_dup || (next_live_i[i] && next_word_i[i] == acq_addr_o[LockAddrW-1:3]);
    end
  end

  // A launch waits for room in the queue it may use, whatever its checks decide, so that
  // reg_wr_ready_o does not depend on the write data. A LOCK_ACQ also waits while every free
  // NEXT register still owes its STAT or lease record.
  assign launch_beat = wr_launch && wr_any_strobe && launch_ok;
  assign launch_to_rsp = wr_offset == WinLockRel && next_succ_i[current.next];
  assign wr_stall = launch_beat && ((launch_to_rsp ? !rsp_space_i : !req_space_i) ||
      (wr_offset == WinLockAcq && acq_has_free_i && !acq_can_alloc_i));

  // launch outcome
  always_comb begin
    logic             [  SyncAddrW-1:0] sync_addr;
    logic                               size64;
    logic                               misaligned;
    logic                               sync_beyond;
    cmg_amo_req_t                       amo;
    cmg_range_req_t                     range;
    cmg_barrier_req_t                   barrier;
    logic             [RangeLimitW-1:0] range_limit;
    logic             [ RangeSizeW-1:0] range_size;
    logic                               range_misuse;

    launch_ctl = current;
    launch_sends_req = 1'b0;
    launch_req_o = '0;
    acq_launch = 1'b0;
    rel_launch = 1'b0;

    sync_addr = wr_data[CmdSyncAddrLsb+:SyncAddrW];
    size64 = wr_data[CmdSizeBit];
    misaligned = size64 ? sync_addr[2:0] != '0 : sync_addr[1:0] != '0;
    sync_beyond = 32'(cmg_sync_slice(sync_addr)) >= Cfg.num_slices;

    amo = '0;
    amo.sync_addr = sync_addr;
    amo.op = cmg_amo_op_e'(wr_data[CmdAmoOpLsb+:4]);
    amo.size64 = size64;
    amo.wake = cmg_wake_e'(wr_data[CmdWakeLsb+:2]);
    amo.operand = wr_arg0_value;
    amo.compare = wr_arg1_value;

    range = '0;
    range.domain = wr_data[CmdDomainLsb+:DomainW];
    range.base = wr_data[CmdRangeBaseLsb+:RangeAddrW];
    range_size = RangeSizeW'(wr_arg0_value);
    range.size = range_size;
    range_limit = RangeLimitW'(range.base) + RangeLimitW'(range_size);
    range_misuse = wr_arg0_value == '0 || wr_arg0_value > DataW'(RangeSizeMax) ||
        range_limit > (RangeLimitW'(1) << RangeAddrW) ||
        32'(cmg_domain_slice(range.domain)) >= Cfg.num_slices ||
        (current.state == WinCollecting &&
         (range.domain != current.domain || current.items == ItemCountW'(MaxRangeItems)));

    barrier = '0;
    barrier.barrier = wr_data[CmdBarrierLsb+:BarrierW];
    barrier.members = wr_data[CmdMembersLsb+:MemberW];

    if (wr_launch && wr_any_strobe && launch_ok) begin
      launch_ctl.poison = 1'b0;
      launch_ctl.shared = 1'b0;
      unique case (wr_offset)
        WinLockAcq: begin
          if (acq_addr_o[2:0] != '0) begin
            launch_ctl.state = WinDone;
            launch_ctl.code  = StMisuse;
          end else if (acq_dup) begin
            launch_ctl.state = WinDone;
            launch_ctl.code  = StDupLock;
          end else if (!acq_has_free_i) begin
            launch_ctl.state = WinDone;
            launch_ctl.code  = StNoNext;
          end else begin
            launch_sends_req = 1'b1;
            acq_launch = 1'b1;
            launch_ctl.state = WinPending;
            launch_ctl.op = OpLock;
            launch_ctl.code = StPending;
            launch_ctl.next = acq_index_i;
          end
        end

        WinLockRel: begin
          launch_ctl.state = WinDone;
          if (current.state == WinHoldLock) begin
            rel_launch = 1'b1;
            launch_sends_req = !launch_to_rsp;
            launch_ctl.code = StOk;
          end else begin
            launch_ctl.code = StNotHeld;
          end
        end

        WinAmo: begin
          if (misaligned || sync_beyond || amo.op > AmoCas || amo.wake == WakeReserved) begin
            launch_ctl.state = WinDone;
            launch_ctl.code  = StMisuse;
          end else begin
            launch_sends_req = 1'b1;
            launch_req_o = window_req(MsgAmo, Cfg.slice_node[cmg_sync_slice(sync_addr)], amo,
                                      wr_window, gen_q);
            launch_ctl.state = WinPending;
            launch_ctl.op = OpAmo;
            launch_ctl.code = StPending;
          end
        end

        WinWaitAddr: begin
          if (misaligned || sync_beyond) begin
            launch_ctl.state = WinDone;
            launch_ctl.code  = StMisuse;
          end else begin
            amo.op = AmoLoad;
            amo.wake = WakeNone;
            amo.compare = '0;
            launch_sends_req = 1'b1;
            launch_req_o = window_req(MsgWait, Cfg.slice_node[cmg_sync_slice(sync_addr)], amo,
                                      wr_window, gen_q);
            launch_ctl.state = WinPending;
            launch_ctl.op = OpWait;
            launch_ctl.code = StPending;
          end
        end

        WinRangeAdd: begin
          if (!range_misuse) begin
            range.count = current.items + 1'b1;
            launch_sends_req = 1'b1;
            launch_req_o = window_req(MsgRangeItem, Cfg.slice_node[cmg_domain_slice(range.domain)],
                                      range, wr_window, gen_q);
            launch_ctl.state = WinCollecting;
            launch_ctl.code = StIdle;
            launch_ctl.items = current.items + 1'b1;
            launch_ctl.domain = range.domain;
          end else if (current.state == WinCollecting) begin
            // items already sit at the home, a BEGIN with count 0 frees them
            range = '0;
            range.domain = current.domain;
            launch_sends_req = 1'b1;
            launch_req_o = window_req(
              MsgRangeBegin,
              Cfg.slice_node[cmg_domain_slice(
                current.domain
              )],
              range,
              wr_window,
              gen_q
            );
            launch_ctl.state = WinPending;
            launch_ctl.op = OpRangeAbort;
            launch_ctl.code = StPending;
            launch_ctl.items = '0;
          end else begin
            launch_ctl.state = WinDone;
            launch_ctl.code  = StMisuse;
          end
        end

        WinRangeBegin: begin
          if (current.state == WinCollecting) begin
            range = '0;
            range.domain = current.domain;
            range.count = current.items;
            launch_sends_req = 1'b1;
            launch_req_o = window_req(
              MsgRangeBegin,
              Cfg.slice_node[cmg_domain_slice(
                current.domain
              )],
              range,
              wr_window,
              gen_q
            );
            launch_ctl.state = WinPending;
            launch_ctl.op = OpRangeBegin;
            launch_ctl.code = StPending;
            launch_ctl.items = '0;
          end else begin
            launch_ctl.state = WinDone;
            launch_ctl.code  = StMisuse;
          end
        end

        WinRangeEnd: begin
          launch_ctl.state = WinDone;
          if (current.state == WinHoldRange) begin
            range = '0;
            range.domain = current.domain;
            launch_sends_req = 1'b1;
            launch_req_o = window_req(MsgRangeEnd, Cfg.slice_node[cmg_domain_slice(current.domain)],
                                      range, wr_window, gen_q);
            launch_ctl.code = StOk;
          end else begin
            launch_ctl.code = StNotHeld;
          end
        end

        default: begin
          if (barrier.members == '0 || 32'(barrier.members) > Cfg.num_tiles ||
              32'(cmg_barrier_slice(
                  barrier.barrier
              )) >= Cfg.num_slices) begin
            launch_ctl.state = WinDone;
            launch_ctl.code  = StMisuse;
          end else begin
            launch_sends_req = 1'b1;
            launch_req_o = window_req(
              MsgBarrier,
              Cfg.slice_node[cmg_barrier_slice(
                barrier.barrier
              )],
              barrier,
              wr_window,
              gen_q
            );
            launch_ctl.state = WinPending;
            launch_ctl.op = OpBarrier;
            launch_ctl.code = StPending;
          end
        end
      endcase
    end
  end

  // operand and page register writes never stall
  assign wr_open = reg_wr_valid_i && enable_i && !clear_i;
  assign reg_wr_ready_o = enable_i && !clear_i && !wr_stall;
  assign wr_fire = wr_open && !wr_stall;
  assign acq_beat_o = wr_fire && launch_beat && wr_offset == WinLockAcq;
  assign acq_fire_o = wr_fire && acq_launch;
  assign rel_fire_o = wr_fire && rel_launch;
  // the request queue takes an entry for every launch beat, and launch_req_valid_o or the NEXT
  // registers' own launch later in the cycle say whether it is sent
  assign launch_o = wr_fire && launch_beat && !launch_to_rsp;
  assign launch_req_valid_o = wr_fire && launch_sends_req && !acq_launch && !rel_launch;

  // write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_wr_done_o <= 1'b0;
      reg_wr_err_o  <= 1'b0;
    end else begin
      reg_wr_done_o <= wr_fire;
      reg_wr_err_o  <= wr_fire && wr_err;
    end
  end

  // operand, result and page registers and the read port
  cmg_agent_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .enable_i          (enable_i),
      .tile_id_i         (tile_id_i),
      .doorbell_i        (doorbell_i),
      .err_irq_i         (err_irq_i),
      .lease_irq_i       (lease_irq_i),
      .wr_open_i         (wr_open),
      .reg_wr_i          (reg_wr_i),
      .wr_irq_i          (wr_data[IrqW-1:0]),
      .wr_arg0_i         (wr_arg0),
      .wr_arg1_i         (wr_arg1),
      .arg0_o            (wr_arg0_value),
      .arg1_o            (wr_arg1_value),
      .reg_rd_valid_i    (reg_rd_valid_i),
      .reg_rd_ready_o    (reg_rd_ready_o),
      .reg_rd_i          (reg_rd_i),
      .reg_rd_rsp_valid_o(reg_rd_rsp_valid_o),
      .reg_rd_rsp_ready_i(reg_rd_rsp_ready_i),
      .reg_rd_rsp_o      (reg_rd_rsp_o),
      .wait_held_o       (wait_held_o),
      .irq_o             (irq_o),
      .status_i          (status),
      .pending_i         (pending),
      .result_valid_i    (rsp_valid_i && rsp_current),
      .result_window_i   (rsp_window),
      .result_i          (rsp_payload.data)
  );

  // window completions
  assign rsp_window = rsp_i.hdr.tag[WindowW-1:0];
  // while the recovery sequence runs every window is IDLE, and every answer that
  // arrives belongs to an older generation, however many resets it has missed
  assign rsp_current = rsp_i.hdr.tag[TagW-1-:GenW] == gen_q && enable_i;
  assign stale_wake_o = rsp_valid_i && !rsp_current && rsp_i.hdr.mtype == MsgWaitRsp &&
      rsp_payload.wake_one;

  always_comb begin
    for (int unsigned w = 0; w < NumWindows; w++) begin
      range_held_o[w] = wins_q[w].state == WinHoldRange;
      range_domain_o[w] = wins_q[w].domain;
      status[w] = status_word(wins_q[w]);
      pending[w] = wins_q[w].state == WinPending;
    end
  end
  assign rsp_payload = cmg_rsp_t'(rsp_i.payload);

  always_comb begin
    rsp_unexpected = 1'b0;
    for (int unsigned w = 0; w < NumWindows; w++) begin
      wins_d[w] = wins_q[w];
      if (wr_fire && wr_launch && reg_wr_i.window[w]) begin
        wins_d[w] = launch_ctl;
      end
      if (grant_valid_i && grant_window_i == WindowW'(w)) begin
        wins_d[w].state  = WinHoldLock;
        wins_d[w].code   = StOk;
        wins_d[w].poison = grant_poison_i;
        wins_d[w].shared = grant_shared_i;
      end
      if (rsp_valid_i && rsp_current && rsp_window == WindowW'(w)) begin
        unique case (wins_q[w].op)
          OpAmo: rsp_unexpected = !(rsp_i.hdr.mtype inside {MsgAmoRsp, MsgErrRsp});
          OpWait: rsp_unexpected = !(rsp_i.hdr.mtype inside {MsgWaitRsp, MsgErrRsp});
          OpRangeBegin, OpRangeAbort:
          rsp_unexpected = !(rsp_i.hdr.mtype inside {MsgRangeRsp, MsgErrRsp});
          OpBarrier: rsp_unexpected = !(rsp_i.hdr.mtype inside {MsgBarrierRsp, MsgErrRsp});
          default: rsp_unexpected = 1'b1;
        endcase
        rsp_unexpected   = rsp_unexpected || wins_q[w].state != WinPending;
        wins_d[w].state  = WinDone;
        wins_d[w].code   = rsp_payload.status;
        wins_d[w].poison = rsp_payload.poison;
        if (wins_q[w].op == OpRangeAbort) begin
          wins_d[w].code = StMisuse;
        end else if (wins_q[w].op == OpRangeBegin && rsp_i.hdr.mtype == MsgRangeRsp &&
                     rsp_payload.status == StOk) begin
          wins_d[w].state = WinHoldRange;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        wins_q[w] <= '0;
        wins_q[w].state <= WinIdle;
        wins_q[w].code <= StIdle;
      end
      gen_q   <= '0;
      clear_q <= 1'b1;
    end else begin
      clear_q <= clear_i;
      if (clear_i && !clear_q) begin
        gen_q <= gen_q + 1'b1;
      end
      for (int unsigned w = 0; w < NumWindows; w++) begin
        if (clear_i) begin
          wins_q[w] <= '0;
          wins_q[w].state <= WinIdle;
          wins_q[w].code <= StIdle;
        end else begin
          wins_q[w] <= wins_d[w];
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && rsp_current |-> !rsp_unexpected)
  else $error("%s for window %0d that does not wait for it", rsp_i.hdr.mtype.name(), rsp_window);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_i && !clear_i |-> wins_q[grant_window_i].state == WinPending &&
                                    wins_q[grant_window_i].op == OpLock)
  else $error("GRANT for window %0d that does not wait for a lock", grant_window_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_wr_valid_i && !reg_wr_ready_o && !clear_i |=> clear_i || (reg_wr_valid_i && $stable(
      reg_wr_i
  )))
  else $error("register write withdrawn before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_req_valid_o |-> req_space_i)
  else $error("window launch without request queue space");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_req_valid_o || acq_fire_o || (rel_fire_o && !launch_to_rsp) |-> launch_o)
  else $error("request launch without its queue entry");
`endif

endmodule
