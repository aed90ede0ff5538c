module cmg_ref_model #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter int unsigned NumTiles = Cfg.num_tiles
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  tile_rst_ni [NumTiles],
    input cmg_pkg::cmg_axi_req_t axi_req_i   [NumTiles],
    input cmg_pkg::cmg_axi_rsp_t axi_rsp_i   [NumTiles],
    input cmg_pkg::cmg_apb_req_t apb_req_i,
    input cmg_pkg::cmg_apb_rsp_t apb_rsp_i
);
  import cmg_pkg::*;

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned SyncLimit = NumSlices * SliceSyncBytes;
  localparam longint unsigned Never = 64'hffff_ffff_ffff_ffff;

  // a releasing NEXT register normally frees within a round trip; this bound only limits
  // how long the model allows NO_NEXT because of it
  localparam longint unsigned ReleaseAllowance = 2000;

  typedef enum logic [2:0] {
    WinIdle,
    WinCollect,
    WinPending,
    WinDone,
    WinHold,
    WinLoose
  } win_state_e;

  typedef enum logic [2:0] {
    OpNone,
    OpAcq,
    OpFinal,
    OpRange,
    OpBarrier
  } win_op_e;

  typedef struct {
    win_state_e           state;
    logic [3:0]           code;
    logic [1:0]           poison;
    win_op_e              op;
    logic [3:0]           final_code;
    logic [LockAddrW-1:0] lock;
    logic                 shared;
    int unsigned          items;
    logic [DomainW-1:0]   domain;
    longint unsigned      launch_cycle;
  } window_t;

  typedef struct {
    logic [LockAddrW-1:0] lock;
    bit                   abandoned;
    longint unsigned      cycle;
  } maybe_next_t;

  typedef struct {
    logic [LockAddrW-1:0] lock;
    int unsigned          tile;
    int unsigned          window;
    longint unsigned      launch_cycle;
    longint unsigned      grant_cycle;
    longint unsigned      release_cycle;
    logic                 poison;
    logic                 shared;
  } grant_t;

  typedef struct {
    cmg_axi_ax_t     ax;
    int unsigned     beat;
    bit              error;
    longint unsigned cycle;
  } burst_t;

  typedef struct {
    logic [1:0]  resp;
    int unsigned windows[$];
    int unsigned launches[$];
  } b_expect_t;

  // lock poison values
  localparam logic [1:0] PoisonClear = 2'd0;
  localparam logic [1:0] PoisonSet = 2'd1;
  localparam logic [1:0] PoisonUnknown = 2'd2;

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned reset_end_cycle = 0;

  // per tile and window
  window_t win[NumTiles][NumWindows];
  window_t win_prev[NumTiles][NumWindows];
  logic [DataW-1:0] arg[NumTiles][NumWindows][2];
  logic [DataW-1:0] arg_prev[NumTiles][NumWindows][2];
  longint unsigned settle_cycle[NumTiles][NumWindows];
  window_t launch_before[NumTiles][NumWindows];
  longint unsigned launch_b_cycle[NumTiles][NumWindows];
  logic [IrqW-1:0] irq_enable[NumTiles];
  logic [IrqW-1:0] irq_doorbell[NumTiles];
  longint unsigned irq_change_cycle[NumTiles];
  maybe_next_t maybe_next[NumTiles][$];

  // per lock
  logic [1:0] lock_poison[logic [LockAddrW-1:0]];
  bit lock_abandoned[logic [LockAddrW-1:0]];
  grant_t grant_log[$];
  int unsigned grants_of_window[NumTiles][NumWindows];
  int unsigned grant_index[NumTiles][NumWindows];
  // the last cycle at which a released lock may still hold its way, and the first at which
  // every REL and the last group's ACTIVE can have reached the home
  longint unsigned lock_busy_until[logic [LockAddrW-1:0]];
  longint unsigned lock_idle_from[logic [LockAddrW-1:0]];

  // per slice
  int unsigned acq_sent[NumSlices];
  bit poison_policy = 1'b0;

  // AXI monitor state
  burst_t aw_open[NumTiles][$];
  cmg_axi_w_t w_early[NumTiles][$];
  burst_t ar_open[NumTiles][$];
  b_expect_t b_queue[NumTiles][$];
  int unsigned b_windows[NumTiles][$];
  int unsigned b_launches[NumTiles][$];
  int tile_reset_countdown[NumTiles];
  bit tile_in_reset[NumTiles];

  // APB registers
  logic [31:0] csr_lease;
  logic [31:0] csr_recovery;
  logic [31:0] csr_backoff;
  logic [31:0] csr_err_target;
  logic [31:0] csr_ecc_addr;
  logic [31:0] csr_ecc_lo;
  logic [31:0] csr_ecc_hi;
  logic [31:0] csr_ecc_ctrl;
  int unsigned errlog_possible = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR [model %0d] %s", cycle, message);
  endfunction

  // range locks and barriers, far atomics and wait-on-address
  `include "cmg_ref_range.svh"
  `include "cmg_ref_amo.svh"
  `include "cmg_ref_chi.svh"
  `include "cmg_ref_counters.svh"
  `include "cmg_ref_locks.svh"
  `include "cmg_ref_queue.svh"

  // hashes, written from the interface document
  function automatic logic [2:0] slice_hash(logic [LockAddrW-1:0] a);
    logic [2:0] h = '0;
    for (int i = 3; i <= 36; i += 3) begin
      h ^= a[i+:3];
    end
    h ^= {2'b00, a[39]};
    return h;
  endfunction

  function automatic int unsigned lock_slice(logic [LockAddrW-1:0] a);
    return slice_hash(a) & (NumSlices - 1);
  endfunction

  // the 34 bits A[39:6] folded into log2(lock_sets) bits, as the interface's 8-bit fold
  function automatic int unsigned lock_set(logic [LockAddrW-1:0] a);
    int unsigned width = $clog2(Cfg.lock_sets);
    int unsigned set = 0;
    for (int unsigned i = 0; i < LockAddrW - 6; i++) set ^= int'(a[6+i]) << (i % width);
    return set;
  endfunction

  function automatic logic [AxiAddrW-1:0] beat_addr(cmg_axi_ax_t ax, int unsigned beat);
    logic [AxiAddrW-1:0] bytes = 1 << ax.size;
    logic [AxiAddrW-1:0] aligned = ax.addr & ~(bytes - 1);
    logic [AxiAddrW-1:0] span = bytes * (ax.len + 1);
    if (ax.burst == AxiBurstFixed) return ax.addr;
    if (ax.burst == AxiBurstWrap) return (ax.addr & ~(span - 1)) | ((aligned + beat * bytes) & (span - 1));
    return beat == 0 ? ax.addr : aligned + beat * bytes;
  endfunction

  function automatic logic [6:0] status_value(logic [3:0] code, logic poison, logic hold,
                                             logic shared = 1'b0);
    return {shared, hold, poison, code};
  endfunction

  function automatic string hex(logic [63:0] value);
    return $sformatf("%0h", value);
  endfunction

  // NEXT register accounting
  function automatic int unsigned next_certain(int unsigned t);
    int unsigned busy = 0;
    for (int unsigned w = 0; w < NumWindows; w++) begin
      if ((win[t][w].state == WinPending && win[t][w].op == OpAcq) ||
          (win[t][w].state == WinHold && win[t][w].op != OpRange))
        busy++;
    end
    return busy;
  endfunction

  function automatic void prune_maybe(int unsigned t);
    maybe_next_t keep[$];
    foreach (maybe_next[t][i]) begin
      if (maybe_next[t][i].abandoned || cycle < maybe_next[t][i].cycle + ReleaseAllowance) begin
        keep.push_back(maybe_next[t][i]);
      end
    end
    maybe_next[t] = keep;
  endfunction

  function automatic bit holds_or_waits(int unsigned t, logic [LockAddrW-1:0] lock);
    for (int unsigned w = 0; w < NumWindows; w++) begin
      if (((win[t][w].state == WinPending && win[t][w].op == OpAcq) ||
           (win[t][w].state == WinHold && win[t][w].op != OpRange)) &&
          win[t][w].lock == lock)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit maybe_abandoned(int unsigned t, logic [LockAddrW-1:0] lock);
    foreach (maybe_next[t][i]) begin
      if (maybe_next[t][i].abandoned && maybe_next[t][i].lock == lock) return 1'b1;
    end
    return 1'b0;
  endfunction

  // one launch beat, returns 1 for SLVERR
  function automatic bit launch(int unsigned t, int unsigned w, logic [6:0] offset,
                                logic [DataW-1:0] data);
    window_t now = win[t][w];
    bit idle_or_done = now.state == WinIdle || now.state == WinDone;
    logic [LockAddrW-1:0] lock;
    logic [SyncAddrW-1:0] sync_addr;
    logic size64;
    logic [RangeSizeW:0] size;

    if (now.state == WinLoose) begin
      fail($sformatf("tile %0d window %0d launched before its outcome was read", t, w));
      return 1'b0;
    end
    if (now.state == WinPending) return 1'b1;
    if (now.state == WinHold && now.op == OpRange) return range_end(t, w, offset);
    if (now.state == WinHold) begin
      if (offset != WinLockRel) return 1'b1;
      release_lock(t, w, now.shared ? now.poison : now.poison == PoisonUnknown ? PoisonUnknown :
                   {1'b0, now.poison[0] & ~data[CmdClearPoisonBit]}, 1'b0);
      win[t][w] = '{state: WinDone, code: StOk, poison: PoisonClear, op: OpNone, default: '0};
      return 1'b0;
    end
    if (now.state == WinCollect && offset != WinRangeAdd && offset != WinRangeBegin) return 1'b1;

    win[t][w].launch_cycle = cycle;
    launch_before[t][w] = now;
    launch_b_cycle[t][w] = Never;
    b_launches[t].push_back(w);
    amo_window_launch(t, w);
    case (offset)
      WinLockAcq: begin
        lock = data[LockAddrW-1:0];
        prune_maybe(t);
        win[t][w].lock = lock;
        win[t][w].shared = data[CmdSharedBit];
        if (lock[2:0] == 0) lock_note(lock);
        if (lock[2:0] != 0) begin
          win[t][w].state = WinDone;
          win[t][w].code = StMisuse;
        end else if (holds_or_waits(t, lock)) begin
          win[t][w].state = WinDone;
          win[t][w].code = StDupLock;
        end else if (next_certain(t) >= NumNext) begin
          win[t][w].state = WinDone;
          win[t][w].code = StNoNext;
        end else if (maybe_abandoned(t, lock) || next_certain(t) + maybe_next[t].size() >= NumNext) begin
          win[t][w].state = WinLoose;
          win[t][w].op = OpAcq;
          queue_other_launch(lock);
        end else begin
          win[t][w].state = WinPending;
          win[t][w].op = OpAcq;
          queue_join(t, w, cycle);
        end
        if (win[t][w].op == OpAcq) lock_evict_scan(lock);
      end
      WinLockRel, WinRangeEnd: begin
        win[t][w].state = WinDone;
        win[t][w].code = StNotHeld;
      end
      WinAmo, WinWaitAddr: amo_launch(t, w, offset, data);
      WinRangeAdd, WinRangeBegin, WinBarrier: range_launch(t, w, offset, data);
      default: ;
    endcase
    return 1'b0;
  endfunction

  // register write beat, returns 1 for SLVERR
  function automatic bit write_beat(int unsigned t, logic [AxiAddrW-1:0] addr,
                                    logic [DataW-1:0] data, logic [AxiStrbW-1:0] strb,
                                    ref int unsigned touched[$]);
    logic [PageAddrW-1:0] page = addr[PageAddrW-1:0];
    logic [DataW-1:0] masked;
    for (int unsigned lane = 0; lane < AxiStrbW; lane++) begin
      masked[8*lane+:8] = strb[lane] ? data[8*lane+:8] : 8'h00;
    end
    if (page < 12'h800) begin
      int unsigned w = page[10:7];
      logic [6:0] offset = {page[6:3], 3'b000};
      touched.push_back(w);
      if (offset == WinArg0 || offset == WinArg1) begin
        int unsigned index = offset == WinArg1;
        for (int unsigned lane = 0; lane < AxiStrbW; lane++) begin
          if (strb[lane]) arg[t][w][index][8*lane+:8] = data[8*lane+:8];
        end
        amo_arg_write(t, w, index, strb);
        return 1'b0;
      end
      if (offset >= WinLockAcq && offset <= WinBarrier) begin
        if (strb == 0) return 1'b0;
        return launch(t, w, offset, masked);
      end
      return 1'b1;
    end
    case ({page[PageAddrW-1:3], 3'b000})
      PageIrqStatus: begin
        irq_doorbell[t] &= ~(masked[IrqW-1:0] & 3'b101);
        irq_change_cycle[t] = cycle;
        return 1'b0;
      end
      PageIrqEnable: begin
        if (strb[0]) irq_enable[t] = data[IrqW-1:0];
        irq_change_cycle[t] = cycle;
        return 1'b0;
      end
      default: return 1'b1;
    endcase
  endfunction

  // acceptable STATUS values of a window
  function automatic void status_options(window_t state, ref logic [6:0] options[$],
                                         input bit wait_read, input bit irq_possible);
    case (state.state)
      WinIdle, WinCollect: options.push_back(status_value(StIdle, 1'b0, 1'b0));
      WinDone: options.push_back(status_value(state.code, 1'b0, 1'b0));
      WinHold: begin
        logic shared = state.op != OpRange && state.shared;
        if (state.poison != PoisonSet) options.push_back(status_value(StOk, 1'b0, 1'b1, shared));
        if (state.poison != PoisonClear) options.push_back(status_value(StOk, 1'b1, 1'b1, shared));
      end
      WinPending: begin
        if (!wait_read || irq_possible) options.push_back(status_value(StPending, 1'b0, 1'b0));
        if (state.op == OpAcq) begin
          options.push_back(status_value(StOk, 1'b0, 1'b1, state.shared));
          options.push_back(status_value(StOk, 1'b1, 1'b1, state.shared));
        end else if (state.op == OpRange || state.op == OpBarrier) begin
          range_options(state, options);
        end else if (state.final_code == AmoCodeOpen) begin
          amo_status_options(state.items, options);
        end else begin
          options.push_back(status_value(state.final_code, 1'b0, 1'b0));
        end
      end
      default: ;
    endcase
  endfunction

  // There is no order between a read and a launch whose B it did not wait for, so such a read
  // can show the window as it was before the launch.
  function automatic bit shows_before_launch(int unsigned t, int unsigned w, logic [6:0] value,
                                             bit wait_read, bit irq, longint unsigned ar_cycle);
    logic [6:0] options[$];
    if (ar_cycle > launch_b_cycle[t][w]) return 1'b0;
    status_options(launch_before[t][w], options, wait_read, irq);
    foreach (options[i]) begin
      if (options[i] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit irq_possible(int unsigned t, longint unsigned since);
    return (irq_enable[t] & (irq_doorbell[t] | lease_irq(t) |
                             (errlog_possible != 0 ? 3'b010 : 3'b000))) != 0 ||
        irq_change_cycle[t] + 16 >= since;
  endfunction

  // resolve a STATUS or WAIT read against the window model
  function automatic void read_status(int unsigned t, int unsigned w, logic [DataW-1:0] data,
                                      bit wait_read, longint unsigned ar_cycle);
    logic [6:0] options[$];
    bit ok = 1'b0;
    bit current = 1'b0;
    bit irq = irq_possible(t, ar_cycle);
    bit earlier = shows_before_launch(t, w, data[6:0], wait_read, irq, ar_cycle);
    window_t state = win[t][w];
    if (data[63:7] != 0) fail($sformatf("tile %0d window %0d STATUS upper bits %s", t, w, hex(data)));
    if (state.state == WinLoose) begin
      if (earlier) return;
      if (data[3:0] == StOk && data[5]) begin
        if (data[6] != state.shared) begin
          fail($sformatf("tile %0d window %0d granted with shared %0d, acquired %s", t, w, data[6],
                         state.shared ? "shared" : "exclusive"));
        end
        win[t][w].state = WinPending;
        queue_join(t, w, state.launch_cycle);
        observe_grant(t, w, data[4]);
      end else if (data[3:0] != StPending) begin
        win[t][w].state = WinDone;
        win[t][w].code = data[3:0];
      end
      return;
    end
    status_options(state, options, wait_read, irq);
    foreach (options[i]) begin
      if (options[i] == data[6:0]) current = 1'b1;
    end
    if (ar_cycle <= settle_cycle[t][w]) status_options(win_prev[t][w], options, wait_read, irq);
    foreach (options[i]) begin
      if (options[i] == data[6:0]) ok = 1'b1;
    end
    if (!ok && !earlier) begin
      fail($sformatf("tile %0d window %0d %s read %s, model state %0d code %0d", t, w,
                     wait_read ? "WAIT" : "STATUS", hex(data[6:0]), state.state, state.code));
      return;
    end
    // A value that the window also showed before a racing launch is no outcome of that launch,
    // and a later read decides it. Taken as the outcome, an IDLE would end a pending AMO with
    // code 0, and an OK left by the previous AMO would give the new one a final cycle that can
    // be too early for the serial order check of its word.
    if (!current || earlier) return;
    if (state.state == WinPending && state.op == OpRange) begin
      range_prompt_check(t, w, data[3:0], wait_read, ar_cycle);
    end
    if (state.state == WinPending && state.op == OpAcq && data[3:0] == StPending) begin
      queue_pending_seen(t, w, ar_cycle);
    end
    if (state.state == WinPending && data[3:0] != StPending) begin
      if (state.op == OpAcq) begin
        if (data[3:0] == StOk && data[5]) observe_grant(t, w, data[4]);
      end else if (state.op == OpRange || state.op == OpBarrier) begin
        range_observe(t, w, data[5:0]);
      end else if (state.final_code == AmoCodeOpen) begin
        amo_observe(t, w, data[3:0]);
      end else if (data[3:0] == state.final_code) begin
        win[t][w].state = WinDone;
        win[t][w].code = state.final_code;
        win[t][w].op = OpNone;
      end
    end
  endfunction

  function automatic void read_beat(int unsigned t, logic [AxiAddrW-1:0] addr,
                                    logic [DataW-1:0] data, logic [1:0] resp,
                                    longint unsigned ar_cycle);
    logic [PageAddrW-1:0] page = addr[PageAddrW-1:0];
    bit error = 1'b0;
    logic [DataW-1:0] expected = '0;
    bit checked = 1'b1;
    if (page < 12'h800) begin
      int unsigned w = page[10:7];
      logic [6:0] offset = {page[6:3], 3'b000};
      case (offset)
        WinArg0, WinArg1: begin
          int unsigned index = offset == WinArg1;
          expected = arg[t][w][index];
          if (data != expected && ar_cycle <= settle_cycle[t][w]) expected = arg_prev[t][w][index];
        end
        WinStatus, WinWait: begin
          if (resp == AxiRespOkay) read_status(t, w, data, offset == WinWait, ar_cycle);
          checked = 1'b0;
        end
        WinResult: begin
          if (resp == AxiRespOkay) amo_result_read(t, w, data, ar_cycle);
          checked = 1'b0;
        end
        default: error = 1'b1;
      endcase
    end else begin
      case ({page[PageAddrW-1:3], 3'b000})
        PageIrqStatus: begin
          expected = DataW'(irq_doorbell[t]);
          if (data[IrqW-1:0] != expected[IrqW-1:0] &&
              (irq_change_cycle[t] + 16 >= ar_cycle || errlog_possible != 0 || lease_irq(t) != 0))
            expected = data;
        end
        PageIrqEnable: expected = DataW'(irq_enable[t]);
        PageTileInfo:
        expected = DataW'({4'(NumNext - 1), 4'(NumWindows - 1), 8'(NumTiles), 2'b00, 6'(t)});
        default: error = 1'b1;
      endcase
    end
    if (error) begin
      expected = '0;
    end
    if (resp != (error ? AxiRespSlvErr : AxiRespOkay)) begin
      fail($sformatf("tile %0d read %s answered %0d, expected %0d", t, hex(page), resp,
                     error ? AxiRespSlvErr : AxiRespOkay));
    end else if (checked && data != expected) begin
      fail($sformatf("tile %0d read %s returned %s, expected %s", t, hex(page), hex(data),
                     hex(expected)));
    end
  endfunction

  // tile reset takes effect two cycles after the input falls
  function automatic void apply_tile_reset(int unsigned t);
    range_tile_reset(t);
    queue_tile_reset(t);
    for (int unsigned w = 0; w < NumWindows; w++) begin
      window_t now = win[t][w];
      if (now.state == WinHold && now.op != OpRange) begin
        release_lock(t, w, poison_policy && !now.shared ? PoisonSet : now.poison, 1'b1);
      end else if ((now.state == WinPending || now.state == WinLoose) && now.op == OpAcq) begin
        queue_abandon(t, w);
        maybe_next[t].push_back('{lock: now.lock, abandoned: 1'b1, cycle: cycle});
        // where the abandoned register sits in the queue is not visible, so under the poison
        // policy every later grant of this lock may carry poison
        if (poison_policy && !now.shared) begin
          lock_poison[now.lock] = PoisonUnknown;
          lock_abandoned[now.lock] = 1'b1;
        end
      end
      win[t][w] = '{state: WinIdle, op: OpNone, default: '0};
      win_prev[t][w] = win[t][w];
      arg[t][w] = '{default: '0};
      arg_prev[t][w] = '{default: '0};
      settle_cycle[t][w] = 0;
      launch_before[t][w] = win[t][w];
      launch_b_cycle[t][w] = 0;
    end
    irq_enable[t] = '0;
    irq_doorbell[t] = '0;
    amo_tile_reset(t);
    counters_tile_reset(t);
    aw_open[t].delete();
    w_early[t].delete();
    ar_open[t].delete();
    b_queue[t].delete();
    b_windows[t].delete();
    b_launches[t].delete();
  endfunction

  function automatic void reset_all();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        win[t][w] = '{state: WinIdle, op: OpNone, default: '0};
        win_prev[t][w] = win[t][w];
        arg[t][w] = '{default: '0};
        arg_prev[t][w] = '{default: '0};
        settle_cycle[t][w] = 0;
        launch_before[t][w] = win[t][w];
        launch_b_cycle[t][w] = 0;
        grants_of_window[t][w] = 0;
      end
      irq_enable[t] = '0;
      irq_doorbell[t] = '0;
      irq_change_cycle[t] = 0;
      maybe_next[t].delete();
      aw_open[t].delete();
      w_early[t].delete();
      ar_open[t].delete();
      b_queue[t].delete();
      b_windows[t].delete();
      b_launches[t].delete();
      tile_reset_countdown[t] = -1;
      tile_in_reset[t] = 1'b0;
    end
    lock_poison.delete();
    lock_abandoned.delete();
    queue_reset_all();
    locks_reset_all();
    range_reset_all();
    for (int unsigned s = 0; s < NumSlices; s++) acq_sent[s] = 0;
    csr_lease = '0;
    csr_recovery = '0;
    csr_backoff = 32'(NackBackoffReset);
    csr_err_target = '0;
    csr_ecc_addr = '0;
    csr_ecc_lo = '0;
    csr_ecc_hi = '0;
    csr_ecc_ctrl = '0;
    poison_policy = 1'b0;
    errlog_possible = 0;
    amo_reset_all();
    counters_reset_all();
  endfunction

  // one W beat against the oldest open write burst
  function automatic void take_w_beat(int unsigned t, cmg_axi_w_t w);
    burst_t burst = aw_open[t][0];
    logic [AxiAddrW-1:0] addr = beat_addr(burst.ax, burst.beat);
    int unsigned touched[$];
    if (addr[PageAddrW-1:0] < 12'h800) begin
      int unsigned index = addr[10:7];
      win_prev[t][index] = win[t][index];
      arg_prev[t][index] = arg[t][index];
    end
    if (write_beat(t, addr, w.data, w.strb, touched)) aw_open[t][0].error = 1'b1;
    foreach (touched[i]) begin
      settle_cycle[t][touched[i]] = Never;
      b_windows[t].push_back(touched[i]);
    end
    if (w.last != (burst.beat == burst.ax.len)) begin
      fail($sformatf("tile %0d WLAST %0d on beat %0d of %0d", t, w.last, burst.beat, burst.ax.len));
    end
    aw_open[t][0].beat++;
    if (w.last) begin
      b_queue[t].push_back('{resp: aw_open[t][0].error ? AxiRespSlvErr : AxiRespOkay,
                             windows: b_windows[t], launches: b_launches[t]});
      b_windows[t].delete();
      b_launches[t].delete();
      void'(aw_open[t].pop_front());
    end
  endfunction

  // port monitor
  // nothing is checked before the first reset
  bit armed = 1'b0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      chi_subsystem_reset();
      reset_all();
      reset_end_cycle <= cycle + 3;
      armed = 1'b1;
    end else if (armed) begin
      for (int unsigned t = 0; t < NumTiles; t++) begin
        cmg_axi_req_t req;
        cmg_axi_rsp_t rsp;
        req = axi_req_i[t];
        rsp = axi_rsp_i[t];

        // tile reset, effective after the synchronizer
        if (!tile_rst_ni[t] && !tile_in_reset[t] && tile_reset_countdown[t] < 0) begin
          tile_reset_countdown[t] = 2;
        end
        if (tile_reset_countdown[t] == 0) begin
          apply_tile_reset(t);
          tile_in_reset[t] = 1'b1;
        end
        if (tile_reset_countdown[t] >= 0) tile_reset_countdown[t]--;
        if (tile_in_reset[t] && tile_rst_ni[t]) tile_in_reset[t] = 1'b0;
        if (tile_in_reset[t]) begin
          if (req.aw_valid && rsp.aw_ready || req.w_valid && rsp.w_ready ||
              req.ar_valid && rsp.ar_ready || rsp.b_valid || rsp.r_valid) begin
            fail($sformatf("tile %0d AXI handshake or response while in tile reset", t));
          end
          continue;
        end
        if (rsp.aw_ready || rsp.w_ready || rsp.ar_ready) range_port_open(t);

        if (cycle < reset_end_cycle) begin
          if (rsp.aw_ready || rsp.w_ready || rsp.ar_ready || rsp.b_valid || rsp.r_valid) begin
            fail($sformatf("tile %0d AXI READY or VALID high right after rst_ni", t));
          end
        end

        // write address and data
        if (req.aw_valid && rsp.aw_ready) begin
          aw_open[t].push_back('{ax: req.aw, beat: 0, error: 1'b0, cycle: cycle});
        end
        if (req.w_valid && rsp.w_ready) begin
          w_early[t].push_back(req.w);
        end
        while (w_early[t].size() != 0 && aw_open[t].size() != 0) begin
          take_w_beat(t, w_early[t].pop_front());
        end

        // write response
        if (rsp.b_valid && req.b_ready) begin
          if (b_queue[t].size() == 0) begin
            fail($sformatf("tile %0d B without a completed write", t));
          end else begin
            b_expect_t expect_b;
            expect_b = b_queue[t].pop_front();
            if (rsp.b.resp != expect_b.resp) begin
              fail($sformatf("tile %0d B resp %0d, expected %0d", t, rsp.b.resp, expect_b.resp));
            end
            foreach (expect_b.windows[i]) settle_cycle[t][expect_b.windows[i]] = cycle;
            foreach (expect_b.launches[i]) launch_b_cycle[t][expect_b.launches[i]] = cycle;
          end
        end

        // read address and data
        if (req.ar_valid && rsp.ar_ready) begin
          ar_open[t].push_back('{ax: req.ar, beat: 0, error: 1'b0, cycle: cycle});
        end
        if (rsp.r_valid && req.r_ready) begin
          if (ar_open[t].size() == 0) begin
            fail($sformatf("tile %0d R without an open read", t));
          end else begin
            burst_t burst;
            burst = ar_open[t][0];
            if (rsp.r.id != burst.ax.id) begin
              fail($sformatf("tile %0d R id %0h, expected %0h", t, rsp.r.id, burst.ax.id));
            end
            read_beat(t, beat_addr(burst.ax, burst.beat), rsp.r.data, rsp.r.resp, burst.cycle);
            if (rsp.r.last != (burst.beat == burst.ax.len)) begin
              fail($sformatf("tile %0d RLAST %0d on beat %0d of %0d", t, rsp.r.last, burst.beat,
                             burst.ax.len));
            end
            ar_open[t][0].beat++;
            if (burst.beat == burst.ax.len) void'(ar_open[t].pop_front());
          end
        end
      end
      apb_monitor();
      amo_tick();
      range_tick();
      counters_tick();
      locks_tick();
    end
  end

  // APB
  function automatic bit csr_write(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    for (int unsigned lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    case (addr)
      CsrLeaseLimit: begin
        csr_lease = (csr_lease & ~mask) | (data & mask);
        lease_write();
      end
      CsrRecovery: begin
        csr_recovery = ((csr_recovery & ~mask) | (data & mask)) & 32'h1;
        poison_policy = csr_recovery[0];
        // an abandoned register passes its lock on under the policy in force when its grant
        // arrives, which may be the new one
        if (poison_policy) begin
          for (int unsigned t = 0; t < NumTiles; t++) begin
            foreach (maybe_next[t][i]) begin
              if (!maybe_next[t][i].abandoned) continue;
              lock_poison[maybe_next[t][i].lock] = PoisonUnknown;
              lock_abandoned[maybe_next[t][i].lock] = 1'b1;
            end
          end
        end
      end
      CsrNackBackoff: csr_backoff = ((csr_backoff & ~mask) | (data & mask)) & 32'hffff;
      CsrErrTarget: csr_err_target = ((csr_err_target & ~mask) | (data & mask)) & 32'h3f;
      CsrEccAddr: csr_ecc_addr = ((csr_ecc_addr & ~mask) | (data & mask)) & 32'h1ffff;
      CsrEccMaskLo: csr_ecc_lo = (csr_ecc_lo & ~mask) | (data & mask);
      CsrEccMaskHi: csr_ecc_hi = (csr_ecc_hi & ~mask) | (data & mask);
      CsrEccCtrl: begin
        csr_ecc_ctrl = ((csr_ecc_ctrl & ~mask) | (data & mask)) & 32'h8000_00ff;
        amo_arm_change();
      end
      CsrDoorbell: begin
        if (strb[0] && data[5:0] < NumTiles) begin
          irq_doorbell[data[5:0]][IrqDoorbell] = 1'b1;
          irq_change_cycle[data[5:0]] = cycle;
        end
      end
      CsrErrLogPop: errlog_head_seen = 1'b0;
      CsrCounterClear: begin
        queue_counter_clear(data & mask);
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          if (data[slice] && strb[slice/8]) chi_counter_clear(slice);
        end
      end
      default: return 1'b1;
    endcase
    return 1'b0;
  endfunction

  function automatic void csr_read(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic slverr);
    logic [31:0] expected = '0;
    bit error = 1'b0;
    bit checked = 1'b1;
    case (addr)
      CsrId: expected = CmgIdValue;
      CsrVersion: expected = CmgVersionValue;
      CsrBuild: expected = {12'h0, 4'(NumSlices), 4'(Cfg.mesh_y), 4'(Cfg.mesh_x), 8'(NumTiles)};
      CsrInitStatus: expected = amo_init_expected(data);
      CsrLeaseLimit: expected = csr_lease;
      CsrRecovery: expected = csr_recovery;
      CsrNackBackoff: expected = csr_backoff;
      CsrErrTarget: expected = csr_err_target;
      CsrEccAddr: expected = csr_ecc_addr;
      CsrEccMaskLo: expected = csr_ecc_lo;
      CsrEccMaskHi: expected = csr_ecc_hi;
      CsrEccCtrl: expected = amo_ecc_ctrl_expected(data);
      CsrDoorbell, CsrErrLogPop, CsrCounterClear: expected = '0;
      CsrErrLogStatus, CsrErrLogData0, CsrErrLogData1: begin
        if (errlog_possible != 0) checked = 1'b0;
        if (addr == CsrErrLogData0) errlog_low = data;
        if (addr == CsrErrLogData1 && !errlog_head_seen && data[52-32:49-32] == ErrPoisonEvicted) begin
          errlog_head_seen = 1'b1;
          lock_evicted({data[LockAddrW-33:0], errlog_low});
        end
      end
      default: begin
        if (addr >= CsrSliceBase && (addr - CsrSliceBase) / CsrSliceStride < NumSlices &&
            (addr - CsrSliceBase) % CsrSliceStride <= CntChiErr && addr[1:0] == 0) begin
          checked = 1'b0;
        end else begin
          error = 1'b1;
        end
      end
    endcase
    if (slverr != error) begin
      fail($sformatf("APB read %s PSLVERR %0d, expected %0d", hex(addr), slverr, error));
    end else if (checked && !error && data != expected) begin
      fail($sformatf("APB read %s returned %s, expected %s", hex(addr), hex(data), hex(expected)));
    end
  endfunction

  function automatic void apb_monitor();
    if (cycle < reset_end_cycle && apb_rsp_i.pready) begin
      fail("PREADY high right after rst_ni");
    end
    if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready) begin
      if (apb_req_i.pwrite) begin
        bit expected_error;
        case (apb_req_i.paddr)
          CsrId, CsrVersion, CsrBuild, CsrInitStatus, CsrErrLogStatus, CsrErrLogData0,
              CsrErrLogData1:
          expected_error = 1'b1;
          default: expected_error = csr_write(apb_req_i.paddr, apb_req_i.pwdata, apb_req_i.pstrb);
        endcase
        if (apb_rsp_i.pslverr != expected_error) begin
          fail($sformatf("APB write %s PSLVERR %0d, expected %0d", hex(apb_req_i.paddr),
                         apb_rsp_i.pslverr, expected_error));
        end
      end else begin
        csr_read(apb_req_i.paddr, apb_rsp_i.prdata, apb_rsp_i.pslverr);
      end
    end
  endfunction

  // queries for tests

  function automatic int unsigned expected_acq(int unsigned slice);
    return acq_sent[slice];
  endfunction

  function automatic bit window_pending(int unsigned t, int unsigned w);
    return win[t][w].state == WinPending || win[t][w].state == WinLoose;
  endfunction

  function automatic bit window_holds(int unsigned t, int unsigned w);
    return win[t][w].state == WinHold;
  endfunction

  function automatic void set_lock_poison(logic [LockAddrW-1:0] lock, logic [1:0] poison);
    lock_poison[lock] = poison;
  endfunction

  function automatic void dump();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        if (win[t][w].state == WinPending || win[t][w].state == WinLoose || win[t][w].state == WinHold) begin
          $display("model: tile %0d window %0d state %0d lock %0h launched %0d", t, w,
                   win[t][w].state, win[t][w].lock, win[t][w].launch_cycle);
        end
      end
    end
  endfunction

  // every acquire must have been granted exactly once by the end of a test
  function automatic void check_drained();
    amo_drain();
    chi_drain();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        if (win[t][w].state == WinPending || win[t][w].state == WinLoose) begin
          fail($sformatf("tile %0d window %0d still pending at the end", t, w));
        end
      end
    end
  endfunction

  initial begin
    for (int unsigned i = 0; i < 2000; i++) begin
      logic [LockAddrW-1:0] a;
      a = {$urandom, $urandom} & 40'hff_ffff_fff8;
      if (slice_hash(a) != cmg_lock_slice_hash(a) || lock_set(a) != cmg_lock_set(Cfg, a)) begin
        fail($sformatf("package hash differs from the documented one at %s", hex(a)));
        break;
      end
    end
    for (int unsigned t = 0; t < NumTiles; t++) tile_reset_countdown[t] = -1;
  end

endmodule
