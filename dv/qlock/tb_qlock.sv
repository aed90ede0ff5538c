module tb_qlock #(
    parameter bit Reduced = 1'b0,
    parameter bit Large   = 1'b0
);

  import cmg_pkg::*;

  localparam cmg_cfg_t Cfg = Reduced ? CmgCfgReduced : Large ? CmgCfgLarge : CmgCfgSmall;
  localparam int unsigned Sets = Cfg.lock_sets;
  localparam int unsigned Ways = Cfg.lock_ways;
  localparam int unsigned Tiles = Cfg.num_tiles;
  localparam cmg_node_t SliceNode = 6'o11;
  localparam int unsigned LatencyBudget = 4;
  localparam int unsigned SweepCycles = Sets < 128 ? Sets : 128;
  localparam int unsigned ErrQueueDepth = 4;

  `include "cmg_unit_tb.svh"

  // +model_only=1 holds the design idle and plays the model's own answers back to the tiles,
  // which checks the tests and the tile model while the design lags the specification
  bit model_only;
  bit trace;
  initial begin
    if (!$value$plusargs("model_only=%d", model_only)) model_only = 1'b0;
    if (!$value$plusargs("trace=%d", trace)) trace = 1'b0;
  end

  // device under test
  logic             req_valid;
  logic             req_ready;
  cmg_req_flit_t    req_flit;
  logic             fwd_valid;
  logic             fwd_ready;
  cmg_fwd_flit_t    fwd_flit;
  logic             rsp_valid;
  logic             rsp_ready;
  cmg_rsp_flit_t    rsp_flit;
  cmg_slice_event_t slice_event;
  logic             init_done;
  logic             err_valid;
  logic             err_ready;
  cmg_err_rec_t     err_rec;

  // both of the slice's resets follow rst_n, synchronized on both edges as in cmg_top
  logic run;

  cmg_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_run_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (1'b1),
      .q_o   (run)
  );

  cmg_slice #(
      .Cfg       (Cfg),
      .req_flit_t(cmg_req_flit_t),
      .fwd_flit_t(cmg_fwd_flit_t),
      .rsp_flit_t(cmg_rsp_flit_t)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .run_i                (run),
      .slice_id_i           (SliceIdW'(0)),
      .node_i               (SliceNode),
      .csr_cfg_i            ('0),
      .req_valid_i          (req_valid && !model_only),
      .req_ready_o          (req_ready),
      .req_i                (req_flit),
      .fwd_valid_o          (fwd_valid),
      .fwd_ready_i          (fwd_ready),
      .fwd_o                (fwd_flit),
      .rsp_valid_o          (rsp_valid),
      .rsp_ready_i          (rsp_ready),
      .rsp_o                (rsp_flit),
      .event_o              (slice_event),
      .init_done_o          (init_done),
      .err_valid_o          (err_valid),
      .err_ready_i          (err_ready),
      .err_o                (err_rec),
      // the CHI port stays with its links stopped
      .chi_rst_ni           (rst_n && run),
      .chi_run_i            (run),
      .chi_node_id_i        ('0),
      .chi_rxreq_flitpend_i (1'b0),
      .chi_rxreq_flitv_i    (1'b0),
      .chi_rxreq_flit_i     ('0),
      .chi_rxreq_lcrdv_o    (),
      .chi_rxdat_flitpend_i (1'b0),
      .chi_rxdat_flitv_i    (1'b0),
      .chi_rxdat_flit_i     ('0),
      .chi_rxdat_lcrdv_o    (),
      .chi_txrsp_flitpend_o (),
      .chi_txrsp_flitv_o    (),
      .chi_txrsp_flit_o     (),
      .chi_txrsp_lcrdv_i    (1'b0),
      .chi_txdat_flitpend_o (),
      .chi_txdat_flitv_o    (),
      .chi_txdat_flit_o     (),
      .chi_txdat_lcrdv_i    (1'b0),
      .chi_rxlinkactivereq_i(1'b0),
      .chi_rxlinkactiveack_o(),
      .chi_txlinkactivereq_o(),
      .chi_txlinkactiveack_i(1'b0),
      .chi_rxsactive_i      (1'b0),
      .chi_txsactive_o      ()
  );

  // lock_addr[39:6] folded into log2(Sets) bits, bit i onto bit i mod log2(Sets)
  function automatic int set_of(logic [LockAddrW-1:0] addr);
    int width;
    int set;
    width = $clog2(Sets);
    set   = 0;
    for (int bit_index = 6; bit_index < LockAddrW; bit_index++) begin
      set ^= int'(addr[bit_index]) << ((bit_index - 6) % width);
    end
    return set;
  endfunction

  // reference model of the home

  typedef struct {
    logic [LockAddrW-1:0] addr;
    int                   set;
    int                   way;
    bit                   tail_valid;
    int                   tail_tile;
    int                   tail_next;
    bit                   tail_shared;
    bit                   poisoned;
    int                   count;
    bit                   known_active;
    bit                   drain_valid;
    int                   drain_tile;
    int                   drain_next;
    int                   group_size;
    bit                   leader_valid;
    int                   leader_tile;
    int                   leader_next;
    int                   closures;
  } lock_t;

  typedef struct {
    cmg_msg_e        mtype;
    int              dst_tile;
    logic [TagW-1:0] tag;
    bit              poison;
    bit              handoff;
    cmg_status_e     status;
    int              succ_tile;
    int              succ_next;
    bit              succ_shared;
    bit              link_only;
    int              group_size;
    int              origin;
    longint          seq;
    longint          cycle;
    int              queued_behind;
  } expect_t;

  typedef struct {
    int                   tile;
    logic [LockAddrW-1:0] addr;
  } expect_err_t;

  typedef struct {
    bit     acq;
    bit     acq_shared;
    bit     acq_contended;
    bit     drain_grant;
    longint cycle;
  } expect_event_t;

  lock_t                         locks            [logic  [LockAddrW-1:0]];
  bit                            used_addr        [logic  [LockAddrW-1:0]];
  bit                            way_valid        [Sets]                   [Ways];
  logic          [LockAddrW-1:0] way_addr         [Sets]                   [Ways];
  expect_t                       expect_fwd       [   $];
  expect_t                       expect_home      [   $];
  expect_t                       expect_local     [   $];
  expect_err_t                   expect_err       [   $];
  expect_event_t                 expect_event     [   $];
  longint                        request_seq;
  longint                        model_acq;
  longint                        model_shared;
  longint                        model_contended;
  longint                        model_drain;
  longint                        model_waits;
  longint                        model_wait_sum;
  longint                        model_nacks;
  longint                        model_evictions;
  longint                        model_ignored;
  int                            err_expect_limit;

  function automatic logic [LockAddrW-1:0] key_of(logic [LockAddrW-1:0] addr);
    return {addr[LockAddrW-1:3], 3'b000};
  endfunction

  // The message table gives GRANT only poison and handoff, and REL_DONE, NACK, ACTIVE_ACK and
  // PURGE_DONE no payload at all, so their status field is an unused payload field and zero.
  function automatic cmg_status_e answer_status(cmg_msg_e mtype);
    return mtype == MsgErrRsp ? StUnsupported : StOk;
  endfunction

  function automatic expect_t new_expect(cmg_msg_e mtype, int dst_tile, logic [TagW-1:0] tag,
                                         int origin);
    expect_t item;
    item.mtype = mtype;
    item.dst_tile = dst_tile;
    item.tag = tag;
    item.poison = 1'b0;
    item.handoff = 1'b0;
    item.status = answer_status(mtype);
    item.succ_tile = 0;
    item.succ_next = 0;
    item.succ_shared = 1'b0;
    item.link_only = 1'b0;
    item.group_size = 0;
    item.origin = origin;
    item.seq = request_seq;
    item.cycle = cycle;
    item.queued_behind = 0;
    return item;
  endfunction

  function automatic void expect_grant(int tile, int next, bit poison, bit handoff, int origin);
    expect_t item;
    item = new_expect(MsgGrant, tile, TagW'(next), origin);
    item.poison = poison;
    item.handoff = handoff;
    expect_home.push_back(item);
  endfunction

  function automatic void expect_answer(cmg_msg_e mtype, int tile, int next, int origin);
    expect_home.push_back(new_expect(mtype, tile, TagW'(next), origin));
  endfunction

  function automatic void expect_forward(int tile, int next, int succ_tile, int succ_next,
                                         bit succ_shared, bit link_only, int origin);
    expect_t item;
    item = new_expect(MsgFwd, tile, TagW'(next), origin);
    item.succ_tile = succ_tile;
    item.succ_next = succ_next;
    item.succ_shared = succ_shared;
    item.link_only = link_only;
    expect_fwd.push_back(item);
  endfunction

  function automatic void expect_count(int tile, int next, int size, int drain_tile, int drain_next,
                                       int origin);
    expect_t item;
    item = new_expect(MsgCount, tile, TagW'(next), origin);
    item.succ_tile = drain_tile;
    item.succ_next = drain_next;
    item.group_size = size;

    // The COUNT leaves ahead of the FWD of the same request, which then leaves the single
    // forward port a cycle later.
    if (expect_fwd.size() > 0 && expect_fwd[$].seq == request_seq) begin
      expect_fwd[$].queued_behind = 1;
      expect_fwd.insert(expect_fwd.size() - 1, item);
    end else begin
      expect_fwd.push_back(item);
    end
  endfunction

  function automatic void expect_strobes(bit acq, bit acq_shared, bit acq_contended,
                                         bit drain_grant);
    expect_event_t item;
    if (acq) model_acq++;
    if (acq_shared) model_shared++;
    if (acq_contended) model_contended++;
    if (drain_grant) model_drain++;
    if (!(acq || acq_shared || acq_contended || drain_grant)) return;
    item.acq = acq;
    item.acq_shared = acq_shared;
    item.acq_contended = acq_contended;
    item.drain_grant = drain_grant;
    item.cycle = cycle;
    expect_event.push_back(item);
  endfunction

  function automatic bit entry_idle(logic [LockAddrW-1:0] key);
    return !locks[key].tail_valid && locks[key].count == 0 && !locks[key].known_active &&
        !locks[key].drain_valid && !locks[key].leader_valid && locks[key].closures == 0;
  endfunction

  function automatic void free_entry(logic [LockAddrW-1:0] key);
    way_valid[locks[key].set][locks[key].way] = 1'b0;
    locks.delete(key);
  endfunction

  function automatic int ways_used(int set);
    int used;
    used = 0;
    for (int way = 0; way < Ways; way++) begin
      used += int'(way_valid[set][way]);
    end
    return used;
  endfunction

  // rule 7 and the idle rule, after a REL(R) or a taken ACTIVE
  function automatic void settle_entry(logic [LockAddrW-1:0] key, int origin);
    bit drained;
    drained = 1'b0;
    if (locks[key].known_active && locks[key].count == 0) begin
      locks[key].known_active = 1'b0;
      if (locks[key].drain_valid) begin
        expect_grant(locks[key].drain_tile, locks[key].drain_next, locks[key].poisoned, 1'b1,
                     origin);
        locks[key].poisoned = 1'b0;
        locks[key].drain_valid = 1'b0;
        drained = 1'b1;
      end
    end
    expect_strobes(1'b0, 1'b0, 1'b0, drained);
    if (entry_idle(key) && !locks[key].poisoned) begin
      free_entry(key);
    end
  endfunction

  function automatic void model_acq_request(int tile, logic [TagW-1:0] tag,
                                            logic [LockAddrW-1:0] addr, bit shared);
    logic        [LockAddrW-1:0] key;
    int                          set;
    int                          next;
    int                          way;
    bit                          contended;
    expect_err_t                 record;
    lock_t                       entry;
    key  = key_of(addr);
    set  = set_of(addr);
    next = int'(tag) % NumNext;

    // absent lock: lowest free way, else the lowest idle way, else NACK
    if (!locks.exists(key)) begin
      way = -1;
      for (int w = Ways - 1; w >= 0; w--) begin
        if (!way_valid[set][w]) way = w;
      end
      if (way < 0) begin
        for (int w = Ways - 1; w >= 0; w--) begin
          if (entry_idle(way_addr[set][w])) way = w;
        end
        if (way < 0) begin
          model_nacks++;
          expect_answer(MsgNack, tile, next, tile);
          return;
        end
        model_evictions++;
        record.tile = tile;
        record.addr = way_addr[set][way];
        free_entry(way_addr[set][way]);
        if (err_expect_limit < 0 || expect_err.size() < err_expect_limit) begin
          expect_err.push_back(record);
        end
      end
      entry = '{
          addr: key,
          set: set,
          way: way,
          tail_valid: 1'b1,
          tail_tile: tile,
          tail_next: next,
          tail_shared: shared,
          poisoned: 1'b0,
          count: shared ? 1 : 0,
          known_active: shared,
          drain_valid: 1'b0,
          drain_tile: 0,
          drain_next: 0,
          group_size: 0,
          leader_valid: 1'b0,
          leader_tile: 0,
          leader_next: 0,
          closures: 0
      };
      locks[key] = entry;
      way_valid[set][way] = 1'b1;
      way_addr[set][way] = key;
      expect_grant(tile, next, 1'b0, 1'b0, tile);
      expect_strobes(1'b1, shared, 1'b0, 1'b0);
      return;
    end

    entry = locks[key];
    contended = 1'b0;
    if (!shared) begin
      contended = !entry_idle(key);
      if (entry.tail_valid && !entry.tail_shared) begin
        expect_forward(entry.tail_tile, entry.tail_next, tile, next, 1'b0, 1'b0, tile);
      end else if (entry.leader_valid) begin
        // rule 4, a writer closes the waiting group
        if (entry.tail_valid) begin
          expect_forward(entry.tail_tile, entry.tail_next, tile, next, 1'b0, 1'b0, tile);
        end
        expect_count(entry.leader_tile, entry.leader_next, entry.group_size, tile, next, tile);
        entry.leader_valid = 1'b0;
        entry.group_size   = 0;
        entry.closures++;
      end else if (entry.known_active && !entry.drain_valid) begin
        // rule 4, the drain writer of the active group
        if (entry.tail_valid) begin
          expect_forward(entry.tail_tile, entry.tail_next, tile, next, 1'b0, 1'b1, tile);
        end
        entry.drain_valid = 1'b1;
        entry.drain_tile  = tile;
        entry.drain_next  = next;
      end else if (entry.tail_valid) begin
        expect_forward(entry.tail_tile, entry.tail_next, tile, next, 1'b0, 1'b0, tile);
      end else begin
        expect_grant(tile, next, entry.poisoned, 1'b0, tile);
        entry.poisoned = 1'b0;
      end
    end else begin
      if (entry.tail_valid && !entry.tail_shared) begin
        // rule 3, open a waiting group behind the writer
        expect_forward(entry.tail_tile, entry.tail_next, tile, next, 1'b1, 1'b0, tile);
        entry.leader_valid = 1'b1;
        entry.leader_tile = entry.tail_tile;
        entry.leader_next = entry.tail_next;
        entry.group_size = 1;
        contended = 1'b1;
      end else if (entry.leader_valid) begin
        // rule 3, join the waiting group, or a home grant once a member has released
        if (entry.tail_valid) begin
          expect_forward(entry.tail_tile, entry.tail_next, tile, next, 1'b1, 1'b0, tile);
          contended = 1'b1;
        end else begin
          expect_grant(tile, next, entry.poisoned, 1'b0, tile);
        end
        entry.group_size++;
      end else if (entry.known_active) begin
        // rule 2
        entry.count++;
        expect_grant(tile, next, entry.poisoned, 1'b0, tile);
        if (entry.tail_valid) begin
          // the GRANT leaves the NI first, so the link-only FWD leaves a cycle later
          expect_forward(entry.tail_tile, entry.tail_next, tile, next, 1'b1, 1'b1, tile);
          expect_fwd[$].queued_behind = 1;
        end
      end else if (entry.tail_valid) begin
        expect_forward(entry.tail_tile, entry.tail_next, tile, next, 1'b1, 1'b0, tile);
        contended = 1'b1;
      end else begin
        // rule 1 on a kept entry
        expect_grant(tile, next, entry.poisoned, 1'b0, tile);
        entry.count = 1;
        entry.known_active = 1'b1;
      end
    end
    entry.tail_valid = 1'b1;
    entry.tail_tile = tile;
    entry.tail_next = next;
    entry.tail_shared = shared;
    locks[key] = entry;
    expect_strobes(1'b1, shared, contended, 1'b0);
  endfunction

  function automatic void model_rel_request(int tile, logic [TagW-1:0] tag,
                                            logic [LockAddrW-1:0] addr, bit poison, bit shared);
    logic [LockAddrW-1:0] key;
    int                   next;
    bit                   from_tail;
    key  = key_of(addr);
    next = int'(tag) % NumNext;
    if (!locks.exists(key)) begin
      return;
    end
    from_tail = locks[key].tail_valid && locks[key].tail_tile == tile &&
        locks[key].tail_next == next;

    // writer: only TAIL is answered
    if (!shared) begin
      if (!from_tail) begin
        return;
      end
      expect_answer(MsgRelDone, tile, next, tile);
      locks[key].tail_valid = 1'b0;
      if (entry_idle(key) && !poison) begin
        free_entry(key);
      end else begin
        locks[key].poisoned = poison;
      end
      return;
    end

    // reader, rule 5
    if (!locks[key].known_active && locks[key].closures == 0 && locks[key].leader_valid) begin
      locks[key].group_size--;
    end else begin
      locks[key].count--;
    end
    if (!locks[key].known_active) begin
      locks[key].poisoned = poison;
    end
    if (from_tail) begin
      locks[key].tail_valid = 1'b0;
      expect_answer(MsgRelDone, tile, next, tile);
    end
    settle_entry(key, tile);
  endfunction

  function automatic void model_active_request(int tile, logic [TagW-1:0] tag, cmg_lock_req_t lock);
    logic [LockAddrW-1:0] key;
    int                   next;
    key  = key_of(lock.lock_addr);
    next = int'(tag) % NumNext;
    if (!locks.exists(key)) begin
      return;
    end

    // rule 6
    if (!lock.open) begin
      locks[key].count += int'(lock.group_size);
      locks[key].known_active = 1'b1;
      locks[key].drain_valid  = 1'b1;
      locks[key].drain_tile   = int'(lock.drain_tile);
      locks[key].drain_next   = int'(lock.drain_next);
      locks[key].closures--;
      locks[key].poisoned = lock.poison;
    end else if (locks[key].leader_valid && locks[key].leader_tile == tile &&
                 locks[key].leader_next == next) begin
      locks[key].count += locks[key].group_size;
      locks[key].known_active = 1'b1;
      locks[key].leader_valid = 1'b0;
      locks[key].group_size = 0;
      locks[key].poisoned = lock.poison;
      expect_answer(MsgActiveAck, tile, next, tile);
    end else begin
      model_ignored++;
      return;
    end
    settle_entry(key, tile);
  endfunction

  function automatic void model_request(cmg_req_flit_t flit);
    cmg_lock_req_t lock;
    expect_t       item;
    int            tile;
    lock = cmg_lock_req_t'(flit.payload);
    tile = int'(flit.hdr.src);
    request_seq++;
    if (trace) begin
      $display("- %0d (%0t): %s tile %0d next %0d lock %h shared %0d poison %0d open %0d size %0d",
               cycle, $time, flit.hdr.mtype.name(), tile, flit.hdr.tag, lock.lock_addr,
               lock.shared, lock.poison, lock.open, lock.group_size);
    end
    case (flit.hdr.mtype)
      MsgAcq: model_acq_request(tile, flit.hdr.tag, lock.lock_addr, lock.shared);
      MsgRel: model_rel_request(tile, flit.hdr.tag, lock.lock_addr, lock.poison, lock.shared);
      MsgActive: model_active_request(tile, flit.hdr.tag, lock);
      MsgStat: begin
        model_waits++;
        model_wait_sum += longint'(lock.wait_cycles);
      end
      MsgAmo, MsgWait, MsgRangeBegin, MsgBarrier: begin
        item = new_expect(MsgErrRsp, tile, flit.hdr.tag, tile);
        expect_local.push_back(item);
      end
      MsgPurge: expect_local.push_back(new_expect(MsgPurgeDone, tile, flit.hdr.tag, tile));
      default: begin
      end
    endcase
  endfunction

  // request driver

  typedef struct {
    cmg_req_flit_t flit;
    int            gap;
  } send_item_t;

  send_item_t    send_queue        [    $];
  cmg_req_flit_t outbox            [Tiles] [$];
  longint        outbox_due        [Tiles] [$];
  int            outbox_total;
  int            next_gap;
  int            gap_percent;
  int            poison_percent;
  int            ready_percent;
  int            fwd_ready_percent;
  int            err_ready_percent;
  bit            req_taken;
  longint        req_stalls;
  longint        first_req_cycle;
  longint        last_req_cycle;
  longint        req_count;

  function automatic cmg_req_flit_t make_req(
      cmg_msg_e mtype, int tile, int tag, logic [LockAddrW-1:0] addr, bit poison, int wait_cycles,
      bit shared = 1'b0, bit has_succ = 1'b0, bit open = 1'b0, int group_size = 0,
      int drain_tile = 0, int drain_next = 0);
    cmg_lock_req_t lock;
    lock = '0;
    lock.lock_addr = addr;
    lock.poison = poison;
    lock.wait_cycles = StatW'(wait_cycles);
    lock.shared = shared;
    lock.has_succ = has_succ;
    lock.open = open;
    lock.group_size = GroupSizeW'(group_size);
    lock.drain_tile = TileIdW'(drain_tile);
    lock.drain_next = NextW'(drain_next);
    return request_flit(mtype, tile, tag, lock);
  endfunction

  function automatic void push_request(cmg_req_flit_t flit);
    send_queue.push_back('{flit: flit, gap: next_gap});
    next_gap = 0;
  endfunction

  task automatic send(cmg_msg_e mtype, int tile, int tag, logic [LockAddrW-1:0] addr = '0,
                      bit poison = 1'b0, int wait_cycles = 0);
    push_request(make_req(mtype, tile, tag, addr, poison, wait_cycles));
  endtask

  task automatic acq(int tile, int next, logic [LockAddrW-1:0] addr, bit shared);
    push_request(make_req(MsgAcq, tile, next, addr, 1'b0, 0, shared));
  endtask

  task automatic rel(int tile, int next, logic [LockAddrW-1:0] addr, bit shared, bit poison = 1'b0,
                     bit has_succ = 1'b0);
    push_request(make_req(MsgRel, tile, next, addr, poison, 0, shared, has_succ));
  endtask

  task automatic active_open(int tile, int next, logic [LockAddrW-1:0] addr, bit poison = 1'b0);
    push_request(make_req(MsgActive, tile, next, addr, poison, 0, 1'b0, 1'b0, 1'b1));
  endtask

  task automatic active_count(int tile, int next, logic [LockAddrW-1:0] addr, int size,
                              int drain_tile, int drain_next, bit poison = 1'b0);
    push_request(
        make_req(
        MsgActive, tile, next, addr, poison, 0, 1'b0, 1'b0, 1'b0, size, drain_tile, drain_next));
  endtask

  task automatic stat(int tile, int next, logic [LockAddrW-1:0] addr, int wait_cycles = 20);
    push_request(make_req(MsgStat, tile, next, addr, 1'b0, wait_cycles));
  endtask

  // tiles with queued messages take turns at random, each tile's messages in order
  function automatic bit pick_outbox(output cmg_req_flit_t flit);
    int ready_tiles[$];
    int pick;
    for (int tile = 0; tile < Tiles; tile++) begin
      if (outbox[tile].size() > 0 && outbox_due[tile][0] <= cycle) ready_tiles.push_back(tile);
    end
    if (ready_tiles.size() == 0) return 1'b0;
    pick = ready_tiles[$urandom_range(ready_tiles.size()-1)];
    flit = outbox[pick].pop_front();
    void'(outbox_due[pick].pop_front());
    outbox_total--;
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    bit            idle;
    cmg_req_flit_t flit;
    idle = !req_valid || req_taken;
    req_taken = 1'b0;
    if (idle) begin
      req_valid <= 1'b0;
      if (send_queue.size() > 0 && send_queue[0].gap > 0) begin
        send_queue[0].gap--;
      end else if ($urandom_range(99) >= gap_percent) begin
        if (send_queue.size() > 0) begin
          req_flit  <= send_queue.pop_front().flit;
          req_valid <= 1'b1;
        end else if (outbox_total > 0 && pick_outbox(flit)) begin
          req_flit  <= flit;
          req_valid <= 1'b1;
        end
      end
    end
    fwd_ready <= $urandom_range(99) < ready_percent && $urandom_range(99) < fwd_ready_percent;
    rsp_ready <= $urandom_range(99) < ready_percent;
    err_ready <= $urandom_range(99) < err_ready_percent;
  end

  // legal tiles for the random tests, after the NEXT register of the manual

  typedef enum int {
    RegFree,
    RegWaiting,
    RegBackoff,
    RegHeld,
    RegReleasing,
    RegActivating
  } reg_state_e;

  typedef struct {
    reg_state_e           state;
    logic [LockAddrW-1:0] addr;
    bit                   shared;
    bit                   poison;
    bit                   succ_valid;
    int                   succ_tile;
    int                   succ_next;
    bit                   succ_shared;
    bit                   succ_link_only;
    bit                   passed;
    bit                   count_valid;
    int                   count_size;
    int                   count_tile;
    int                   count_next;
    longint               sent;
  } next_reg_t;

  typedef struct {
    int     tile;
    int     next;
    longint due;
  } retry_t;

  next_reg_t regs           [Tiles]                   [NumNext];
  retry_t    retries        [    $];
  bit        tiles_on;
  int        readers_holding[logic   [LockAddrW-1:0]];
  bit        writer_holding [logic   [LockAddrW-1:0]];
  longint    tile_grants;
  longint    tile_nacks;

  // some messages are slowed down on their way, an ACTIVE more often than the others, so that
  // releases and acquires overtake it
  function automatic void tile_send(int tile, cmg_req_flit_t flit);
    int delay;
    delay = 0;
    if (flit.hdr.mtype == MsgActive && $urandom_range(99) < 50) delay = $urandom_range(80);
    else if ($urandom_range(99) < 10) delay = $urandom_range(30);
    outbox[tile].push_back(flit);
    outbox_due[tile].push_back(cycle + delay);
    outbox_total++;
  endfunction

  function automatic void note_hold(int tile, int next);
    logic [LockAddrW-1:0] key;
    key = key_of(regs[tile][next].addr);
    if (!readers_holding.exists(key)) begin
      readers_holding[key] = 0;
      writer_holding[key]  = 1'b0;
    end
    if (writer_holding[key] || (!regs[tile][next].shared && readers_holding[key] > 0)) begin
      fail($sformatf(
           "tile %0d granted %s lock %h beside another holder",
           tile,
           regs[tile][next].shared ? "shared" : "exclusive",
           key
           ));
    end
    if (regs[tile][next].shared) readers_holding[key]++;
    else writer_holding[key] = 1'b1;
  endfunction

  function automatic void note_release(int tile, int next);
    logic [LockAddrW-1:0] key;
    key = key_of(regs[tile][next].addr);
    if (regs[tile][next].shared) readers_holding[key]--;
    else writer_holding[key] = 1'b0;
  endfunction

  function automatic void tile_grant(int tile, int next, bit poison, bit handoff);
    if (regs[tile][next].state != RegWaiting) begin
      fail($sformatf(
           "GRANT to tile %0d register %0d in state %s", tile, next, regs[tile][next].state.name()
           ));
    end
    tile_grants++;
    regs[tile][next].state  = RegHeld;
    regs[tile][next].poison = poison;
    note_hold(tile, next);
    if (handoff) begin
      tile_send(
          tile, make_req(
          MsgStat, tile, next, regs[tile][next].addr, 1'b0, int'(cycle - regs[tile][next].sent)));
    end
    reader_pass(tile, next);
  endfunction

  // a reader hands its grant on once it has both the grant and a reader successor
  function automatic void reader_pass(int tile, int next);
    next_reg_t register;
    register = regs[tile][next];
    if (!register.shared || register.passed || !register.succ_valid || !register.succ_shared ||
        register.succ_link_only) begin
      return;
    end
    if (register.state != RegHeld && register.state != RegReleasing) return;
    regs[tile][next].passed = 1'b1;
    tile_grant(register.succ_tile, register.succ_next, register.poison, 1'b1);
  endfunction

  // a writer gives the lock to its successor, with ACTIVE behind a reader
  function automatic void writer_pass(int tile, int next, bit poison);
    next_reg_t register;
    register = regs[tile][next];
    tile_grant(register.succ_tile, register.succ_next, poison, 1'b1);
    if (!register.succ_shared) begin
      regs[tile][next].state = RegFree;
    end else if (register.count_valid) begin
      tile_send(tile, make_req(
                MsgActive,
                tile,
                next,
                register.addr,
                poison,
                0,
                1'b0,
                1'b0,
                1'b0,
                register.count_size,
                register.count_tile,
                register.count_next
                ));
      regs[tile][next].state = RegFree;
    end else begin
      tile_send(tile, make_req(MsgActive, tile, next, register.addr, poison, 0, 1'b0, 1'b0, 1'b1));
      regs[tile][next].state  = RegActivating;
      regs[tile][next].poison = poison;
    end
  endfunction

  function automatic void tile_forward(int tile, int next, cmg_fwd_t payload);
    reg_state_e state;
    state = regs[tile][next].state;
    if (state != RegWaiting && state != RegHeld && state != RegReleasing) begin
      fail($sformatf("FWD to tile %0d register %0d in state %s", tile, next, state.name()));
    end
    if (!regs[tile][next].shared && payload.link_only) begin
      fail($sformatf("link-only FWD to writer tile %0d register %0d", tile, next));
    end
    regs[tile][next].succ_valid = 1'b1;
    regs[tile][next].succ_tile = int'(payload.succ_tile);
    regs[tile][next].succ_next = int'(payload.succ_next);
    regs[tile][next].succ_shared = payload.succ_shared;
    regs[tile][next].succ_link_only = payload.link_only;
    if (!regs[tile][next].shared) begin
      if (state == RegReleasing) writer_pass(tile, next, regs[tile][next].poison);
      return;
    end
    reader_pass(tile, next);
    if (state == RegReleasing) regs[tile][next].state = RegFree;
  endfunction

  function automatic void tile_count(int tile, int next, cmg_fwd_t payload);
    next_reg_t register;
    register = regs[tile][next];
    if (register.shared || register.count_valid ||
        !(register.state inside {RegWaiting, RegHeld, RegActivating})) begin
      fail($sformatf("COUNT to tile %0d register %0d in state %s", tile, next, register.state.name()
           ));
    end
    if (register.state == RegActivating) begin
      tile_send(tile, make_req(
                MsgActive,
                tile,
                next,
                register.addr,
                register.poison,
                0,
                1'b0,
                1'b0,
                1'b0,
                int'(payload.group_size),
                int'(payload.succ_tile),
                int'(payload.succ_next)
                ));
      regs[tile][next].state = RegFree;
      return;
    end
    regs[tile][next].count_valid = 1'b1;
    regs[tile][next].count_size  = int'(payload.group_size);
    regs[tile][next].count_tile  = int'(payload.succ_tile);
    regs[tile][next].count_next  = int'(payload.succ_next);
  endfunction

  function automatic void tile_response(int tile, int next, cmg_msg_e mtype, cmg_rsp_t payload);
    reg_state_e state;
    state = regs[tile][next].state;
    case (mtype)
      MsgGrant: tile_grant(tile, next, payload.poison, payload.handoff);
      MsgRelDone: begin
        if (state != RegReleasing)
          fail($sformatf("REL_DONE to tile %0d in %s", tile, state.name()));
        regs[tile][next].state = RegFree;
      end
      MsgActiveAck: begin
        if (state != RegActivating) begin
          fail($sformatf("ACTIVE_ACK to tile %0d in %s", tile, state.name()));
        end
        regs[tile][next].state = RegFree;
      end
      MsgNack: begin
        if (state != RegWaiting) fail($sformatf("NACK to tile %0d in %s", tile, state.name()));
        tile_nacks++;
        regs[tile][next].state = RegBackoff;
        retries.push_back('{tile: tile, next: next, due: cycle + $urandom_range(80, 20)});
      end
      default: begin
      end
    endcase
  endfunction

  function automatic bit tile_acquire(int tile, logic [LockAddrW-1:0] addr, bit shared);
    int free_next;
    free_next = -1;
    for (int next = 0; next < NumNext; next++) begin
      if (regs[tile][next].state inside {RegWaiting, RegBackoff, RegHeld} &&
          regs[tile][next].addr == addr) begin
        return 1'b0;
      end
      if (regs[tile][next].state == RegFree && free_next < 0) free_next = next;
    end
    if (free_next < 0) return 1'b0;
    regs[tile][free_next] = '{
        state: RegWaiting,
        addr: addr,
        shared: shared,
        poison: 1'b0,
        succ_valid: 1'b0,
        succ_tile: 0,
        succ_next: 0,
        succ_shared: 1'b0,
        succ_link_only: 1'b0,
        passed: 1'b0,
        count_valid: 1'b0,
        count_size: 0,
        count_tile: 0,
        count_next: 0,
        sent: cycle
    };
    tile_send(tile, make_req(MsgAcq, tile, free_next, addr, 1'b0, 0, shared));
    return 1'b1;
  endfunction

  // LOCK_REL, with any poison a writer may pass on (clear, kept or a reset)
  function automatic void tile_release(int tile, int next);
    next_reg_t register;
    bit        poison;
    register = regs[tile][next];
    note_release(tile, next);
    if (!register.shared) begin
      poison = $urandom_range(99) < poison_percent;
      if (register.succ_valid) begin
        writer_pass(tile, next, poison);
      end else begin
        tile_send(tile, make_req(MsgRel, tile, next, register.addr, poison, 0));
        regs[tile][next].state  = RegReleasing;
        regs[tile][next].poison = poison;
      end
      return;
    end
    tile_send(tile, make_req(
              MsgRel, tile, next, register.addr, register.poison, 0, 1'b1, register.succ_valid));
    regs[tile][next].state = register.succ_valid ? RegFree : RegReleasing;
  endfunction

  function automatic void tile_retries();
    for (int i = retries.size() - 1; i >= 0; i--) begin
      if (retries[i].due <= cycle) begin
        regs[retries[i].tile][retries[i].next].state = RegWaiting;
        tile_send(retries[i].tile, make_req(
                  MsgAcq,
                  retries[i].tile,
                  retries[i].next,
                  regs[retries[i].tile][retries[i].next].addr,
                  1'b0,
                  0,
                  regs[retries[i].tile][retries[i].next].shared
                  ));
        retries.delete(i);
      end
    end
  endfunction

  function automatic int busy_registers();
    int busy;
    busy = 0;
    for (int tile = 0; tile < Tiles; tile++) begin
      for (int next = 0; next < NumNext; next++) begin
        busy += int'(regs[tile][next].state != RegFree);
      end
    end
    return busy;
  endfunction

  // monitors

  bit            fwd_waiting;
  bit            rsp_waiting;
  bit            err_waiting;
  cmg_fwd_flit_t fwd_held;
  cmg_rsp_flit_t rsp_held;
  cmg_err_rec_t  err_held;
  longint        seen_acq;
  longint        seen_shared;
  longint        seen_contended;
  longint        seen_drain;
  longint        seen_waits;
  longint        seen_wait_sum;
  longint        seen_errs;
  longint        worst_latency         [cmg_msg_e];
  bit            measure_latency;
  longint        status_mismatches;
  string         first_status_mismatch;

  task automatic note_latency(expect_t item);
    longint latency;
    latency = cycle - item.cycle - item.queued_behind;
    if (!measure_latency) begin
      return;
    end
    if (!worst_latency.exists(item.mtype) || worst_latency[item.mtype] < latency) begin
      worst_latency[item.mtype] = latency;
    end
  endtask

  // nothing from an earlier request of the purging tile may still be queued
  task automatic check_purge_order(expect_t done);
    foreach (expect_fwd[i]) begin
      if (expect_fwd[i].origin == done.origin && expect_fwd[i].seq < done.seq) begin
        fail(
            $sformatf(
            "PURGE_DONE to tile %0d overtook an earlier %s", done.origin, expect_fwd[i].mtype.name()
            ));
      end
    end
    foreach (expect_home[i]) begin
      if (expect_home[i].origin == done.origin && expect_home[i].seq < done.seq) begin
        fail($sformatf(
             "PURGE_DONE to tile %0d overtook an earlier %s",
             done.origin,
             expect_home[i].mtype.name()
             ));
      end
    end
    foreach (expect_local[i]) begin
      if (expect_local[i].origin == done.origin && expect_local[i].seq < done.seq) begin
        fail($sformatf("PURGE_DONE to tile %0d overtook an earlier ERR_RSP", done.origin));
      end
    end
  endtask

  task automatic check_fwd(cmg_fwd_flit_t flit);
    expect_t  item;
    cmg_fwd_t payload;
    payload = cmg_fwd_t'(flit.payload);
    if (expect_fwd.size() == 0) begin
      fail($sformatf(
           "unexpected %s to node %o tag %0d", flit.hdr.mtype.name(), flit.hdr.dst, flit.hdr.tag));
    end
    item = expect_fwd.pop_front();
    if (trace) begin
      $display("- %0d: %s to tile %0d next %0d succ %0d/%0d shared %0d link-only %0d size %0d",
               cycle, item.mtype.name(), item.dst_tile, item.tag, item.succ_tile, item.succ_next,
               item.succ_shared, item.link_only, item.group_size);
    end
    if (flit.hdr.mtype != item.mtype || flit.hdr.dst != node_of(
            item.dst_tile
        ) || flit.hdr.tag != item.tag || int'(payload.succ_tile) != item.succ_tile ||
            int'(payload.succ_next) != item.succ_next || payload.succ_shared != item.succ_shared ||
            payload.link_only != item.link_only || int'(payload.group_size) != item.group_size ||
            payload.unused != '0) begin
      fail($sformatf(
           {
             "forward mismatch: got %s dst %o tag %0d succ %0d/%0d shared %0d link-only %0d ",
             "size %0d, expected %s tile %0d tag %0d succ %0d/%0d shared %0d link-only %0d ",
             "size %0d"
           },
           flit.hdr.mtype.name(),
           flit.hdr.dst,
           flit.hdr.tag,
           payload.succ_tile,
           payload.succ_next,
           payload.succ_shared,
           payload.link_only,
           payload.group_size,
           item.mtype.name(),
           item.dst_tile,
           item.tag,
           item.succ_tile,
           item.succ_next,
           item.succ_shared,
           item.link_only,
           item.group_size
           ));
    end
    // a forward that goes out behind another message of its request never leaves with it
    if (item.queued_behind != 0 && cycle - item.cycle < LatencyBudget + item.queued_behind) begin
      fail($sformatf(
           "%s to tile %0d left %0d cycles after its request, with the message ahead of it",
           item.mtype.name(),
           item.dst_tile,
           cycle - item.cycle
           ));
    end
    note_latency(item);
    if (tiles_on) begin
      if (item.mtype == MsgCount) tile_count(item.dst_tile, int'(item.tag), payload);
      else tile_forward(item.dst_tile, int'(item.tag), payload);
    end
  endtask

  task automatic check_rsp(cmg_rsp_flit_t flit);
    expect_t  item;
    cmg_rsp_t payload;
    bit       local_answer;
    payload = cmg_rsp_t'(flit.payload);
    local_answer = flit.hdr.mtype == MsgErrRsp || flit.hdr.mtype == MsgPurgeDone;
    if (local_answer ? expect_local.size() == 0 : expect_home.size() == 0) begin
      fail($sformatf(
           "unexpected %s to node %o tag %0d", flit.hdr.mtype.name(), flit.hdr.dst, flit.hdr.tag));
    end
    item = local_answer ? expect_local.pop_front() : expect_home.pop_front();
    if (trace) begin
      $display("- %0d: %s to tile %0d next %0d poison %0d handoff %0d", cycle, item.mtype.name(),
               item.dst_tile, item.tag, item.poison, item.handoff);
    end
    if (flit.hdr.mtype != item.mtype || flit.hdr.dst != node_of(
            item.dst_tile
        ) || flit.hdr.tag != item.tag || payload.poison != item.poison ||
            payload.handoff != item.handoff) begin
      fail($sformatf(
           {
             "response mismatch: got %s dst %o tag %0d poison %0d handoff %0d status %s, ",
             "expected %s tile %0d tag %0d poison %0d handoff %0d"
           },
           flit.hdr.mtype.name(),
           flit.hdr.dst,
           flit.hdr.tag,
           payload.poison,
           payload.handoff,
           payload.status.name(),
           item.mtype.name(),
           item.dst_tile,
           item.tag,
           item.poison,
           item.handoff
           ));
    end
    // A wrong status is counted and fails the test at its end, so that the run still reaches
    // every other check.
    if (payload.status != item.status) begin
      if (status_mismatches == 0) begin
        first_status_mismatch = $sformatf(
            "%s to tile %0d at cycle %0d carried status %0d, expected %0d",
            item.mtype.name(),
            item.dst_tile,
            cycle,
            payload.status,
            item.status
        );
      end
      status_mismatches++;
    end
    if (!local_answer && (payload.wake_one || payload.unused || payload.data != '0)) begin
      fail($sformatf(
           "%s to tile %0d carries nonzero unused payload bits", item.mtype.name(), item.dst_tile));
    end
    if (item.mtype == MsgPurgeDone) begin
      check_purge_order(item);
    end
    note_latency(item);
    if (tiles_on && !local_answer) begin
      tile_response(item.dst_tile, int'(item.tag), item.mtype, payload);
    end
  endtask

  task automatic check_err(cmg_err_rec_t record);
    expect_err_t item;
    if (expect_err.size() == 0) begin
      fail($sformatf("unexpected error record %s addr %h", record.code.name(), record.addr));
    end
    item = expect_err.pop_front();
    if (record.code != ErrPoisonEvicted || record.addr != item.addr ||
        int'(record.tile) != item.tile || record.slice != '0) begin
      fail($sformatf(
           "error record mismatch: %s tile %0d addr %h, expected tile %0d addr %h",
           record.code.name(),
           record.tile,
           record.addr,
           item.tile,
           item.addr
           ));
    end
  endtask

  // strobes come in request order, at most one request's strobes per cycle
  task automatic check_strobes();
    expect_event_t item;
    if (!(slice_event.acq || slice_event.acq_shared || slice_event.acq_contended ||
          slice_event.drain_grant)) begin
      return;
    end
    seen_acq += longint'(slice_event.acq);
    seen_shared += longint'(slice_event.acq_shared);
    seen_contended += longint'(slice_event.acq_contended);
    seen_drain += longint'(slice_event.drain_grant);
    if (expect_event.size() == 0) begin
      fail($sformatf(
           "unexpected strobes acq %0d shared %0d contended %0d drain %0d",
           slice_event.acq,
           slice_event.acq_shared,
           slice_event.acq_contended,
           slice_event.drain_grant
           ));
    end
    item = expect_event.pop_front();
    if (slice_event.acq != item.acq || slice_event.acq_shared != item.acq_shared ||
        slice_event.acq_contended != item.acq_contended ||
        slice_event.drain_grant != item.drain_grant || item.cycle >= cycle) begin
      fail($sformatf(
           "strobes acq %0d shared %0d contended %0d drain %0d, expected %0d %0d %0d %0d",
           slice_event.acq,
           slice_event.acq_shared,
           slice_event.acq_contended,
           slice_event.drain_grant,
           item.acq,
           item.acq_shared,
           item.acq_contended,
           item.drain_grant
           ));
    end
  endtask

  task automatic model_loopback();
    expect_t  item;
    cmg_fwd_t forward;
    cmg_rsp_t response;
    if (req_valid) begin
      req_count++;
      model_request(req_flit);
      req_taken = 1'b1;
    end
    if (expect_fwd.size() > 0 && $urandom_range(3) == 0) begin
      item = expect_fwd.pop_front();
      forward = '0;
      forward.succ_tile = TileIdW'(item.succ_tile);
      forward.succ_next = NextW'(item.succ_next);
      forward.succ_shared = item.succ_shared;
      forward.link_only = item.link_only;
      forward.group_size = GroupSizeW'(item.group_size);
      if (tiles_on && item.mtype == MsgCount) tile_count(item.dst_tile, int'(item.tag), forward);
      else if (tiles_on) tile_forward(item.dst_tile, int'(item.tag), forward);
    end
    if (expect_home.size() > 0 && $urandom_range(3) == 0) begin
      item = expect_home.pop_front();
      response = '0;
      response.poison = item.poison;
      response.handoff = item.handoff;
      if (tiles_on) tile_response(item.dst_tile, int'(item.tag), item.mtype, response);
    end
    if (expect_local.size() > 0) void'(expect_local.pop_front());
    if (expect_err.size() > 0) void'(expect_err.pop_front());
    if (expect_event.size() > 0) void'(expect_event.pop_front());
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else if (model_only) begin
      cycle <= cycle + 1;
      if (cycle > watchdog_limit) begin
        fail("watchdog expired");
      end
      model_loopback();
    end else begin
      cycle <= cycle + 1;
      if (cycle > watchdog_limit) begin
        fail("watchdog expired");
      end
      check_strobes();
      if (req_valid && req_ready) begin
        if (req_count == 0) begin
          first_req_cycle = cycle;
        end
        last_req_cycle = cycle;
        req_count++;
        model_request(req_flit);
        req_taken = 1'b1;
      end else if (req_valid) begin
        req_stalls++;
      end
      if (!init_done && (fwd_valid || rsp_valid || err_valid)) begin
        fail("output before the clearing sweep ended");
      end
      if (fwd_waiting && (!fwd_valid || fwd_flit != fwd_held)) begin
        fail("forward withdrawn or changed while not taken");
      end
      if (rsp_waiting && (!rsp_valid || rsp_flit != rsp_held)) begin
        fail("response withdrawn or changed while not taken");
      end
      if (err_waiting && (!err_valid || err_rec != err_held)) begin
        fail("error record withdrawn or changed while not taken");
      end
      fwd_waiting = fwd_valid && !fwd_ready;
      fwd_held = fwd_flit;
      rsp_waiting = rsp_valid && !rsp_ready;
      rsp_held = rsp_flit;
      err_waiting = err_valid && !err_ready;
      err_held = err_rec;
      if (fwd_valid && fwd_ready) begin
        check_fwd(fwd_flit);
      end
      if (rsp_valid && rsp_ready) begin
        check_rsp(rsp_flit);
      end
      if (err_valid && err_ready) begin
        seen_errs++;
        check_err(err_rec);
      end
      if (slice_event.wait_valid[WaitSrcQlock]) begin
        seen_waits++;
        seen_wait_sum += longint'(slice_event.wait_cycles[WaitSrcQlock]);
      end
    end
  end

  // test helpers

  task automatic wait_init();
    longint start;
    start = cycle;
    while (!init_done) begin
      @(posedge clk);
    end
    $display("- clearing sweep finished %0d cycles after reset", cycle - start);
    if (cycle - start > SweepCycles + 2) begin
      fail("clearing sweep took too long");
    end
  endtask

  // every request sent and every expected output seen, then a quiet margin
  task automatic drain(int margin = 30);
    while (send_queue.size() > 0 || outbox_total > 0 || req_valid || expect_fwd.size() > 0 ||
           expect_home.size() > 0 || expect_local.size() > 0 || expect_err.size() > 0 ||
           expect_event.size() > 0) begin
      @(posedge clk);
    end
    repeat (margin) @(posedge clk);
  endtask

  // like drain, but an answer still missing after the limit fails the test at once
  task automatic drain_within(int limit, string what);
    longint start;
    start = cycle;
    while (send_queue.size() > 0 || req_valid || expect_fwd.size() > 0 ||
           expect_home.size() > 0 || expect_local.size() > 0 || expect_err.size() > 0) begin
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: %0d answers and %0d forwards missing after %0d cycles",
             what,
             expect_home.size(),
             expect_fwd.size(),
             limit
             ));
      end
      @(posedge clk);
    end
    drain(8);
  endtask

  // set numbers of the tests wrap at a smaller table, and no address is handed out twice
  function automatic logic [LockAddrW-1:0] lock_in_set(int set);
    logic [LockAddrW-1:0] addr;
    do begin
      addr = {$urandom, $urandom};
      addr[2:0] = 3'b000;
    end while (set_of(
        addr
    ) != set % Sets || locks.exists(
        addr
    ) || used_addr.exists(
        addr
    ));
    used_addr[addr] = 1'b1;
    return addr;
  endfunction

  function automatic void expect_model(logic [LockAddrW-1:0] addr, int count, int group_size,
                                       int closures);
    logic [LockAddrW-1:0] key;
    key = key_of(addr);
    if (!locks.exists(
            key
        ) || locks[key].count != count || locks[key].group_size != group_size ||
            locks[key].closures != closures) begin
      fail($sformatf(
           "test did not bring the model to c %0d, group size %0d, closures %0d",
           count,
           group_size,
           closures
           ));
    end
  endfunction

  // fill the set with writers' locks and ask for one more, so that the answers show which
  // ways the home still counts as used, then release the probes
  task automatic probe_set(int set, int tile);
    logic [LockAddrW-1:0] probes[$];
    while (ways_used(
        set % Sets
    ) < Ways) begin
      probes.push_back(lock_in_set(set));
      acq(tile, probes.size() - 1, probes[$], 1'b0);
      drain(5);
    end
    probes.push_back(lock_in_set(set));
    acq(tile, probes.size() - 1, probes[$], 1'b0);
    drain(5);
    foreach (probes[i]) begin
      if (locks.exists(
              probes[i]
          ) && locks[probes[i]].tail_valid && locks[probes[i]].tail_tile == tile &&
              locks[probes[i]].tail_next == i) begin
        rel(tile, i, probes[i], 1'b0);
      end
    end
    drain(5);
  endtask

  task automatic final_checks();
    drain();
    if (!model_only && (seen_acq != model_acq || seen_contended != model_contended ||
        seen_shared != model_shared || seen_drain != model_drain)) begin
      fail($sformatf(
           "acquire strobes %0d/%0d shared/%0d contended/%0d drain, model %0d/%0d/%0d/%0d",
           seen_acq,
           seen_shared,
           seen_contended,
           seen_drain,
           model_acq,
           model_shared,
           model_contended,
           model_drain
           ));
    end
    if (!model_only && (seen_waits != model_waits || seen_wait_sum != model_wait_sum)) begin
      fail($sformatf(
           "wait events %0d sum %0d, model %0d sum %0d",
           seen_waits,
           seen_wait_sum,
           model_waits,
           model_wait_sum
           ));
    end
    if (busy_registers() != 0 || retries.size() != 0) begin
      fail($sformatf("%0d NEXT registers still busy at the end", busy_registers()));
    end
    if (status_mismatches != 0) begin
      fail(
          $sformatf(
          "%0d answers with a wrong status, the first: %s", status_mismatches, first_status_mismatch
          ));
    end
    $display("- %0d requests, %0d acquires (%0d shared, %0d contended), %0d drain grants",
             req_count, model_acq, model_shared, model_contended, model_drain);
    $display("- %0d NACKs, %0d evictions, %0d ACTIVE ignored", model_nacks, model_evictions,
             model_ignored);
  endtask

  // tests

  task automatic test_grant();
    logic [LockAddrW-1:0] addr;
    for (int i = 0; i < 8; i++) begin
      addr = lock_in_set($urandom_range(Sets - 1));
      send(MsgAcq, i, i % NumNext, addr);
      drain();
    end
  endtask

  task automatic test_fwd();
    logic [LockAddrW-1:0] addr;
    addr = lock_in_set(17);
    send(MsgAcq, 1, 2, addr);
    send(MsgAcq, 2, 5, addr);
    send(MsgAcq, 3, 7, addr);
    send(MsgAcq, 15, 0, addr);
    drain();
  endtask

  task automatic test_rel_done();
    logic [LockAddrW-1:0] addr;
    addr = lock_in_set(200);
    send(MsgAcq, 4, 1, addr);
    send(MsgRel, 4, 1, addr);
    send(MsgAcq, 9, 3, addr);
    send(MsgAcq, 10, 6, addr);
    send(MsgRel, 10, 6, addr);
    drain();
  endtask

  task automatic test_rel_drop();
    logic [LockAddrW-1:0] addr;
    addr = lock_in_set(3);
    send(MsgAcq, 1, 1, addr);
    send(MsgAcq, 2, 2, addr);
    send(MsgRel, 1, 1, addr);
    send(MsgRel, 5, 1, addr);
    send(MsgRel, 2, 3, lock_in_set(3));
    drain();
    send(MsgRel, 2, 2, addr);
    send(MsgRel, 2, 2, addr);
    drain();
  endtask

  task automatic test_poison();
    logic [LockAddrW-1:0] addr[Ways+2];
    for (int i = 0; i < Ways + 2; i++) begin
      addr[i] = lock_in_set(99);
    end
    for (int i = 0; i < Ways; i++) begin
      send(MsgAcq, i, i, addr[i]);
      send(MsgRel, i, i, addr[i], 1'b1);
    end
    drain();
    send(MsgAcq, 6, 1, addr[0]);
    send(MsgAcq, 7, 2, addr[0]);
    drain();
    send(MsgRel, 7, 2, addr[0], 1'b1);
    drain();
    send(MsgAcq, 8, 4, addr[Ways]);
    drain();
    send(MsgAcq, 9, 5, addr[Ways+1]);
    drain();
    for (int i = 0; i < Ways + 2; i++) begin
      send(MsgAcq, 11, i, addr[i]);
      drain();
    end
    if (model_evictions < 2) begin
      fail("the poison sequence evicted fewer than two entries");
    end
  endtask

  task automatic test_nack();
    logic [LockAddrW-1:0] addr[Ways+1];
    for (int i = 0; i < Ways + 1; i++) begin
      addr[i] = lock_in_set(42);
    end
    for (int i = 0; i < Ways; i++) begin
      send(MsgAcq, i, 0, addr[i]);
    end
    send(MsgAcq, Ways, 1, addr[Ways]);
    drain();
    send(MsgAcq, Ways, 1, addr[Ways]);
    send(MsgRel, Ways - 1, 0, addr[Ways-1]);
    send(MsgAcq, Ways, 1, addr[Ways]);
    drain();
    if (model_nacks != 2) begin
      fail($sformatf("expected two NACKs in the model, got %0d", model_nacks));
    end
  endtask

  // random operations on a few sets
  task automatic random_ops(int count, int sets, int locks_per_set, int tiles, bit with_others);
    logic [LockAddrW-1:0] pool [$];
    int                   pick;
    int                   kind;
    for (int s = 0; s < sets; s++) begin
      int set;
      set = $urandom_range(Sets - 1);
      for (int i = 0; i < locks_per_set; i++) begin
        pool.push_back(lock_in_set(set));
      end
    end
    // generated a few requests ahead, so most releases can come from the model's TAIL
    for (int i = 0; i < count; i++) begin
      while (send_queue.size() >= 2) begin
        @(posedge clk);
      end
      pick = $urandom_range(pool.size() - 1);
      kind = $urandom_range(99);
      if (kind < 50) begin
        send(MsgAcq, $urandom_range(tiles - 1), $urandom_range(NumNext - 1), pool[pick]);
      end else if (kind < 85 && locks.exists(
              pool[pick]
          ) && locks[pool[pick]].tail_valid && $urandom_range(
              99
          ) < 70) begin
        send(MsgRel, locks[pool[pick]].tail_tile, locks[pool[pick]].tail_next, pool[pick],
             $urandom_range(99) < poison_percent);
      end else if (kind < 85) begin
        send(MsgRel, $urandom_range(tiles - 1), $urandom_range(NumNext - 1), pool[pick],
             $urandom_range(99) < poison_percent);
      end else if (kind < 93 || !with_others) begin
        send(MsgStat, $urandom_range(tiles - 1), 0, pool[pick], 1'b0, $urandom_range(5000));
      end else begin
        send(MsgPurge, $urandom_range(tiles - 1), $urandom_range(255));
      end
    end
  endtask

  task automatic test_same_set();
    longint stalls_before;
    random_ops(400, 1, 6, 16, 1'b0);
    random_ops(400, 2, 6, 16, 1'b0);
    stalls_before = req_stalls;
    drain();
    $display("- %0d requests taken in %0d cycles, %0d stalled cycles", req_count,
             last_req_cycle - first_req_cycle + 1, req_stalls - stalls_before);
    if (last_req_cycle - first_req_cycle + 1 > req_count + 2) begin
      fail("same-set operations did not run at one per cycle");
    end
  endtask

  // the last request of tile 7 before its PURGE waits behind stalled forwards
  task automatic test_purge();
    logic [LockAddrW-1:0] addr[4];
    for (int i = 0; i < 4; i++) begin
      addr[i] = lock_in_set(i + 60);
      send(MsgAcq, i, 0, addr[i]);
    end
    drain();
    fwd_ready_percent = 0;
    for (int i = 0; i < 4; i++) begin
      send(MsgAcq, 7, i, addr[i]);
    end
    send(MsgAcq, 7, 4, lock_in_set(61));
    send(MsgPurge, 7, 8'h1f);
    repeat (40) @(posedge clk);
    if (expect_local.size() != 1 || expect_home.size() != 0) begin
      fail("PURGE_DONE left while forwards were stalled, or other answers did not");
    end
    fwd_ready_percent = 100;
    drain();
    ready_percent = 50;
    random_ops(600, 3, 6, 16, 1'b1);
    for (int i = 0; i < 16; i++) begin
      send(MsgPurge, i, i);
    end
    drain();
  endtask

  task automatic test_unsupported();
    logic [LockAddrW-1:0] addr;
    addr = lock_in_set(5);
    send(MsgAmo, 2, 8'h13);
    send(MsgAcq, 2, 1, addr);
    send(MsgWait, 3, 8'h21);
    send(MsgRangeItem, 3, 8'h22);
    send(MsgRangeBegin, 4, 8'h44);
    send(MsgRangeEnd, 4, 8'h45);
    send(MsgBarrier, 5, 8'h5f);
    send(MsgWakeReturn, 6, 8'h60);
    send(MsgAcq, 6, 2, addr);
    drain();
  endtask

  task automatic test_random();
    poison_percent = 30;
    ready_percent = 60;
    err_ready_percent = 60;
    gap_percent = 20;
    random_ops(4000, 4, 6, 16, 1'b1);
    drain();
    ready_percent = 20;
    gap_percent   = 0;
    random_ops(2000, 4, 6, 16, 1'b1);
    drain();
    ready_percent = 100;
    gap_percent   = 0;
    random_ops(1000, 2, 6, 16, 1'b1);
    drain();
  endtask

  // requests sent during the sweep wait, then four locks per set are all granted
  task automatic test_sweep();
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        send(MsgAcq, (set + way) % Cfg.num_tiles, way, lock_in_set(set));
      end
    end
    send(MsgPurge, 3, 8'h77);
    wait_init();
    drain();
    if (model_nacks != 0) begin
      fail("the model NACKed an acquire on an empty table");
    end
  endtask

  task automatic measure(cmg_msg_e mtype, int tile, int tag, logic [LockAddrW-1:0] addr,
                         bit poison = 1'b0);
    send(mtype, tile, tag, addr, poison);
    drain(10);
  endtask

  task automatic test_latency();
    logic [LockAddrW-1:0] addr[Ways+1];
    for (int i = 0; i < Ways + 1; i++) begin
      addr[i] = lock_in_set(77);
    end
    measure_latency = 1'b1;
    measure(MsgAcq, 1, 1, addr[0]);
    measure(MsgAcq, 2, 2, addr[0]);
    measure(MsgRel, 1, 1, addr[0]);
    measure(MsgRel, 2, 2, addr[0]);
    for (int i = 1; i < Ways + 1; i++) begin
      measure(MsgAcq, 3, i, addr[i]);
    end
    measure(MsgAcq, 4, 0, addr[0]);
    measure(MsgPurge, 4, 8'h32, '0);
    foreach (worst_latency[mtype]) begin
      $display("- latency %s: request valid in cycle f, output handshake in cycle f+%0d",
               mtype.name(), worst_latency[mtype]);
      if ((mtype == MsgGrant || mtype == MsgFwd || mtype == MsgNack || mtype == MsgRelDone) &&
          worst_latency[mtype] > LatencyBudget) begin
        fail($sformatf("%s latency over the budget of %0d cycles", mtype.name(), LatencyBudget));
      end
    end
    if (worst_latency.size() < 5) begin
      fail("latency test did not see every response type");
    end
  endtask

  // only the first records fit while err_ready is low, later ones are dropped
  task automatic test_err_drop();
    logic [LockAddrW-1:0] held [Ways-1];
    logic [LockAddrW-1:0] addr;
    for (int i = 0; i < Ways - 1; i++) begin
      held[i] = lock_in_set(150);
      send(MsgAcq, i, 0, held[i]);
    end
    addr = lock_in_set(150);
    send(MsgAcq, 5, 0, addr);
    send(MsgRel, 5, 0, addr, 1'b1);
    drain();
    err_ready_percent = 0;
    err_expect_limit  = ErrQueueDepth;
    for (int i = 0; i < ErrQueueDepth + 4; i++) begin
      addr = lock_in_set(150);
      send(MsgAcq, 6, i % NumNext, addr);
      send(MsgRel, 6, i % NumNext, addr, 1'b1);
    end
    while (send_queue.size() > 0 || req_valid || expect_home.size() > 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (seen_errs != 0) begin
      fail("error record taken while err_ready was low");
    end
    err_ready_percent = 100;
    drain();
    if (seen_errs != ErrQueueDepth) begin
      fail($sformatf("%0d error records delivered, expected %0d", seen_errs, ErrQueueDepth));
    end
  endtask

  // shared and exclusive tests

  task automatic check_latencies(cmg_msg_e kinds[]);
    foreach (kinds[i]) begin
      if (!worst_latency.exists(kinds[i])) begin
        fail($sformatf("no %s was measured", kinds[i].name()));
      end
    end
    $display("- latencies from request valid, less a COUNT's cycle behind its request's FWD");
    foreach (worst_latency[mtype]) begin
      $display("- latency %s: f+%0d", mtype.name(), worst_latency[mtype]);
      if (worst_latency[mtype] > LatencyBudget) begin
        fail($sformatf("%s latency over the budget of %0d cycles", mtype.name(), LatencyBudget));
      end
    end
  endtask

  // each request alone, so that every answer is measured at zero load
  task automatic test_rw_rules();
    logic [LockAddrW-1:0] a;
    logic [LockAddrW-1:0] b;
    logic [LockAddrW-1:0] c;
    logic [LockAddrW-1:0] d;
    logic [LockAddrW-1:0] absent;
    a = lock_in_set(10);
    b = lock_in_set(11);
    c = lock_in_set(12);
    d = lock_in_set(13);
    absent = lock_in_set(14);
    measure_latency = 1'b1;

    // rules 1 and 2 on an absent entry, drain writer behind a reader TAIL
    acq(1, 0, a, 1'b1);
    drain(8);
    rel(1, 0, a, 1'b1);
    drain(8);
    acq(1, 1, a, 1'b1);
    drain(8);
    acq(2, 1, a, 1'b1);
    drain(8);
    acq(3, 2, a, 1'b0);
    drain(8);
    rel(1, 1, a, 1'b1, 1'b0, 1'b1);
    drain(8);
    rel(2, 1, a, 1'b1, 1'b0, 1'b1);
    drain(8);
    stat(3, 2, a);
    rel(3, 2, a, 1'b0);
    drain(8);

    // kept poisoned entry: rule 1 keeps the flag, drain writer with TAIL empty
    acq(4, 0, b, 1'b0);
    drain(8);
    rel(4, 0, b, 1'b0, 1'b1);
    drain(8);
    acq(5, 0, b, 1'b1);
    drain(8);
    acq(6, 0, b, 1'b1);
    drain(8);
    rel(6, 0, b, 1'b1, 1'b1);
    drain(8);
    acq(7, 0, b, 1'b1);
    drain(8);
    rel(7, 0, b, 1'b1, 1'b1);
    drain(8);
    acq(8, 0, b, 1'b0);
    drain(8);
    rel(5, 0, b, 1'b1, 1'b1, 1'b1);
    drain(8);
    stat(8, 0, b);
    acq(9, 0, b, 1'b0);
    drain(8);

    // tile 8 grants tile 9 directly
    rel(9, 0, b, 1'b0);
    drain(8);

    // waiting group: open, join, a member's release, the home grant, then close it
    acq(1, 3, c, 1'b0);
    drain(8);
    acq(2, 3, c, 1'b1);
    drain(8);
    acq(3, 3, c, 1'b1);
    drain(8);

    // tile 1 grants tile 2 with poison 1, tile 2 grants tile 3, ACTIVE(open) held back
    rel(3, 3, c, 1'b1, 1'b1);
    drain(8);
    expect_model(c, 0, 1, 0);
    acq(3, 4, c, 1'b1);
    drain(8);
    active_open(1, 3, c, 1'b1);
    drain(8);
    expect_model(c, 2, 0, 0);
    acq(4, 3, c, 1'b0);
    drain(8);
    acq(5, 3, c, 1'b1);
    drain(8);
    acq(6, 3, c, 1'b0);
    drain(8);
    rel(2, 3, c, 1'b1, 1'b1, 1'b1);
    drain(8);
    rel(3, 4, c, 1'b1, 1'b1, 1'b1);
    drain(8);
    stat(4, 3, c);

    // tile 4 grants tile 5, which releases before the ACTIVE(k, W) arrives
    rel(5, 3, c, 1'b1, 1'b0, 1'b1);
    drain(8);
    expect_model(c, -1, 0, 1);
    active_count(4, 3, c, 1, 6, 3);
    drain(8);
    stat(6, 3, c);
    rel(6, 3, c, 1'b0);
    drain(8);

    // close with TAIL empty, ACTIVE(open) ignored, then ACTIVE(open) with a group size of 0
    acq(1, 5, d, 1'b0);
    drain(8);
    acq(2, 5, d, 1'b1);
    drain(8);
    rel(2, 5, d, 1'b1, 1'b1);
    drain(8);
    acq(3, 5, d, 1'b0);
    drain(8);
    active_open(1, 5, d, 1'b1);
    drain(8);
    active_count(1, 5, d, 0, 3, 5, 1'b1);
    drain(8);
    stat(3, 5, d);
    rel(3, 5, d, 1'b0, 1'b1);
    drain(8);
    acq(4, 5, d, 1'b0);
    drain(8);
    acq(5, 5, d, 1'b1);
    drain(8);
    rel(5, 5, d, 1'b1, 1'b1);
    drain(8);
    active_open(4, 5, d, 1'b1);
    drain(8);
    acq(6, 5, d, 1'b1);
    drain(8);
    rel(6, 5, d, 1'b1, 1'b1);
    drain(8);
    acq(7, 5, d, 1'b0);
    drain(8);
    rel(7, 5, d, 1'b0);
    drain(8);

    // a reader's REL and both ACTIVE forms on a lock without an entry are dropped
    rel(9, 1, absent, 1'b1, 1'b1);
    active_open(9, 2, absent);
    active_count(9, 3, absent, 2, 10, 1);
    drain(8);
    if (model_ignored != 1 || model_drain != 5) begin
      fail("the rules sequence did not reach the planned states in the model");
    end
    check_latencies('{MsgGrant, MsgFwd, MsgCount, MsgRelDone, MsgActiveAck});
  endtask

  // the forward queue fills behind both two-message cases, then every answer must leave in order
  task automatic test_rw_two_outputs();
    logic   [LockAddrW-1:0] a;
    logic   [LockAddrW-1:0] b;
    logic   [LockAddrW-1:0] chain         [4];
    longint                 stalls_before;
    int                     held_cycles;
    a = lock_in_set(20);
    b = lock_in_set(21);
    for (int i = 0; i < 4; i++) begin
      chain[i] = lock_in_set(22 + i);
    end
    acq(1, 0, a, 1'b1);
    acq(2, 0, b, 1'b0);
    acq(3, 0, b, 1'b1);
    for (int i = 0; i < 4; i++) begin
      acq(4, i, chain[i], 1'b0);
    end
    drain();

    fwd_ready_percent = 0;
    for (int i = 0; i < 4; i++) begin
      acq(7 + i, 0, chain[i], 1'b0);
      acq(0, 4 + i, chain[i], 1'b0);
    end
    acq(5, 0, a, 1'b1);
    acq(6, 0, b, 1'b0);
    for (int i = 0; i < 4; i++) begin
      acq(15, 4 + i, chain[i], 1'b0);
    end
    acq(11, 0, a, 1'b1);
    acq(12, 0, b, 1'b1);
    acq(13, 0, b, 1'b1);
    acq(14, 0, b, 1'b0);
    acq(15, 0, a, 1'b1);
    for (int i = 0; i < 4; i++) begin
      acq(12, 4 + i, chain[i], 1'b0);
      acq(13, 4 + i, chain[i], 1'b0);
    end
    held_cycles = 0;
    for (int wait_cycle = 0; wait_cycle < 200 && held_cycles < 20; wait_cycle++) begin
      @(posedge clk);
      held_cycles = req_valid && !req_ready ? held_cycles + 1 : 0;
    end
    if (held_cycles < 20) begin
      fail("the input was not held with the forward queue full");
    end
    fwd_ready_percent = 100;
    drain();
    expect_model(a, 4, 0, 0);
    expect_model(b, 0, 0, 2);

    // an exclusive stream at full rate
    stalls_before = req_stalls;
    first_req_cycle = 0;
    req_count = 0;
    random_ops(400, 2, 6, Tiles, 1'b0);
    drain();
    $display("- %0d requests taken in %0d cycles, %0d stalled cycles", req_count,
             last_req_cycle - first_req_cycle + 1, req_stalls - stalls_before);
    if (last_req_cycle - first_req_cycle + 1 > req_count + 2) begin
      fail("exclusive requests did not run at one per cycle");
    end
  endtask

  // one pass of requests on a lock in which each decision reads the field the previous wrote
  function automatic void bypass_steps(logic [LockAddrW-1:0] addr, int base,
                                       ref cmg_req_flit_t steps[$]);
    steps.push_back(make_req(MsgAcq, base, 1, addr, 1'b0, 0, 1'b0));
    steps.push_back(make_req(MsgAcq, base + 1, 1, addr, 1'b0, 0, 1'b1));
    steps.push_back(make_req(MsgAcq, base + 2, 1, addr, 1'b0, 0, 1'b1));
    steps.push_back(make_req(MsgAcq, base + 3, 1, addr, 1'b0, 0, 1'b0));
    steps.push_back(make_req(MsgAcq, base + 4, 1, addr, 1'b0, 0, 1'b1));
    steps.push_back(make_req(MsgRel, base + 1, 1, addr, 1'b0, 0, 1'b1, 1'b1));
    steps.push_back(make_req(MsgRel, base + 2, 1, addr, 1'b0, 0, 1'b1, 1'b1));
    steps.push_back(make_req(MsgActive, base, 1, addr, 1'b0, 0, 1'b0, 1'b0, 1'b0, 2, base + 3, 1));
    steps.push_back(make_req(MsgAcq, base + 5, 1, addr, 1'b0, 0, 1'b1));
    steps.push_back(make_req(MsgRel, base + 4, 1, addr, 1'b0, 0, 1'b1, 1'b1));
    steps.push_back(make_req(MsgActive, base + 3, 1, addr, 1'b0, 0, 1'b0, 1'b0, 1'b1));
    steps.push_back(make_req(MsgAcq, base, 2, addr, 1'b0, 0, 1'b1));
    steps.push_back(make_req(MsgAcq, base + 6, 1, addr, 1'b0, 0, 1'b0));
    steps.push_back(make_req(MsgRel, base + 5, 1, addr, 1'b0, 0, 1'b1, 1'b1));
    steps.push_back(make_req(MsgRel, base, 2, addr, 1'b0, 0, 1'b1, 1'b1));
    steps.push_back(make_req(MsgRel, base + 6, 1, addr, 1'b0, 0, 1'b0));
  endfunction

  task automatic test_rw_same_set();
    cmg_req_flit_t first         [$];
    cmg_req_flit_t second        [$];
    longint        drains_before;

    // one cycle apart, then two
    for (int spacing = 0; spacing < 2; spacing++) begin
      first.delete();
      bypass_steps(lock_in_set(33), 0, first);
      foreach (first[i]) begin
        next_gap = spacing;
        push_request(first[i]);
      end
      drain();
    end

    // two locks of one set interleaved, so each lock's requests are two apart with the other
    // lock's write between them
    first.delete();
    second.delete();
    bypass_steps(lock_in_set(34), 0, first);
    bypass_steps(lock_in_set(34), 8, second);
    foreach (first[i]) begin
      push_request(first[i]);
      push_request(second[i]);
    end
    drain();
    if (model_drain != 8) begin
      fail("the bypass sequences did not reach the planned states in the model");
    end

    // legal random traffic on one set at full rate
    drains_before = model_drain;
    rw_random(1500, 1, 5, Tiles, 60);
    $display("- random part: %0d drain grants", model_drain - drains_before);
  endtask

  // a poisoned way kept from being idle by one cause, in a full set
  task automatic keep_case(int cause, int set);
    logic   [LockAddrW-1:0] kept;
    logic   [LockAddrW-1:0] other;
    logic   [LockAddrW-1:0] fill             [$];
    longint                 nacks_before;
    longint                 evictions_before;
    kept = lock_in_set(set);
    acq(0, 0, kept, 1'b0);
    rel(0, 0, kept, 1'b0, 1'b1);
    drain();

    case (cause)
      // c at 1 with TAIL empty
      0: begin
        acq(1, 0, kept, 1'b1);
        acq(2, 0, kept, 1'b1);
        rel(2, 0, kept, 1'b1, 1'b1);
      end
      // known active, reader at TAIL
      1: acq(1, 0, kept, 1'b1);
      // drain writer
      2: begin
        acq(1, 0, kept, 1'b1);
        acq(2, 0, kept, 1'b0);
      end
      // only the leader, whose ACTIVE(open) is held back after its group released
      default: begin
        acq(1, 0, kept, 1'b0);
        acq(2, 0, kept, 1'b1);
        rel(2, 0, kept, 1'b1, 1'b1);
      end
    endcase
    drain();

    for (int way = 1; way < Ways; way++) begin
      fill.push_back(lock_in_set(set));
      acq(8, way, fill[$], 1'b0);
    end
    other = lock_in_set(set);
    nacks_before = model_nacks;
    acq(9, 0, other, 1'b0);
    drain();
    if (model_nacks != nacks_before + 1) begin
      fail($sformatf("keep cause %0d: the model did not NACK", cause));
    end

    case (cause)
      0: rel(1, 0, kept, 1'b1, 1'b1, 1'b1);
      1: rel(1, 0, kept, 1'b1, 1'b1);
      2: begin
        rel(1, 0, kept, 1'b1, 1'b1, 1'b1);
        stat(2, 0, kept);
        rel(2, 0, kept, 1'b0, 1'b1);
      end
      default: active_open(1, 0, kept, 1'b1);
    endcase
    drain();

    // now idle and poisoned, so the next ACQ of the set evicts it
    evictions_before = model_evictions;
    acq(9, 1, other, 1'b0);
    drain();
    if (model_evictions != evictions_before + 1 || locks.exists(kept)) begin
      fail($sformatf("keep cause %0d: the model did not evict the kept entry", cause));
    end
    foreach (fill[i]) begin
      rel(8, i + 1, fill[i], 1'b0);
    end
    rel(9, 1, other, 1'b0);
    drain();
  endtask

  task automatic test_rw_evict_idle();
    logic [LockAddrW-1:0] held  [Ways];
    logic [LockAddrW-1:0] fresh;
    for (int cause = 0; cause < 4; cause++) begin
      keep_case(cause, 30 + cause);
    end

    // ways 1 to Ways-2 idle and poisoned, the lowest of them goes first
    for (int way = 0; way < Ways; way++) begin
      held[way] = lock_in_set(40);
      acq(10, way, held[way], 1'b0);
      drain(5);
    end
    for (int way = 1; way < Ways - 1; way++) begin
      rel(10, way, held[way], 1'b0, 1'b1);
    end
    drain();
    for (int way = 1; way < Ways - 1; way++) begin
      fresh = lock_in_set(40);
      acq(11, way, fresh, 1'b0);
      drain();
      if (locks.exists(held[way]) || locks[fresh].way != way) begin
        fail($sformatf("the model did not evict way %0d", way));
      end
    end
    if (model_evictions != 4 + Ways - 2) begin
      fail("the eviction sequence did not evict as planned");
    end
  endtask

  // rule 3's third case over and over while the leader's ACTIVE(open) is held back
  task automatic churn(logic [LockAddrW-1:0] addr, int leader, int reader, int rounds);
    acq(leader, 0, addr, 1'b0);
    acq(reader, 0, addr, 1'b1);
    drain();
    for (int round = 0; round < rounds; round++) begin
      rel(reader, round % 2, addr, 1'b1);
      acq(reader, (round + 1) % 2, addr, 1'b1);
      if (round % 50 == 49 || round == rounds - 1) begin
        drain(5);
        expect_model(addr, 0, 1, 0);
      end
    end
  endtask

  task automatic test_rw_rejoin_churn();
    localparam int Rounds = 1100;
    logic [LockAddrW-1:0] a;
    logic [LockAddrW-1:0] b;
    logic [LockAddrW-1:0] c;
    logic [LockAddrW-1:0] fill  [$];
    logic [LockAddrW-1:0] fresh;
    int                   last;
    last = Rounds % 2;

    // ACTIVE(open) with the reader holding, c then seen through a drain writer
    a = lock_in_set(50);
    churn(a, 0, 1, Rounds);
    active_open(0, 0, a);
    drain();
    expect_model(a, 1, 0, 0);
    acq(2, 0, a, 1'b0);
    rel(1, last, a, 1'b1, 1'b0, 1'b1);
    stat(2, 0, a);
    rel(2, 0, a, 1'b0);
    drain();

    // ACTIVE(open) after the reader released, in a full set, then a new lock at once
    b = lock_in_set(51);
    for (int way = 1; way < Ways; way++) begin
      fill.push_back(lock_in_set(51));
      acq(8, way, fill[$], 1'b0);
    end
    churn(b, 3, 4, Rounds);
    rel(4, last, b, 1'b1);
    drain();
    expect_model(b, 0, 0, 0);
    fresh = lock_in_set(51);
    active_open(3, 0, b);
    acq(9, 0, fresh, 1'b0);
    drain();
    if (locks.exists(b) || !locks.exists(fresh)) begin
      fail("the model did not free the lock at its ACTIVE(open)");
    end
    foreach (fill[i]) begin
      rel(8, i + 1, fill[i], 1'b0);
    end
    rel(9, 0, fresh, 1'b0);
    drain();

    // W1 closes the group, a new group opens behind W1, and the first reader rejoins it
    c = lock_in_set(52);
    acq(0, 2, c, 1'b0);
    acq(1, 2, c, 1'b1);
    drain();
    acq(3, 2, c, 1'b0);
    acq(4, 2, c, 1'b1);
    rel(1, 2, c, 1'b1, 1'b0, 1'b1);
    acq(1, 3, c, 1'b1);
    drain();
    expect_model(c, -1, 2, 1);
    active_open(0, 2, c);
    active_count(0, 2, c, 1, 3, 2);
    drain();
    expect_model(c, 0, 2, 0);
    stat(3, 2, c);
    active_open(3, 2, c);
    acq(5, 2, c, 1'b0);
    rel(4, 2, c, 1'b1, 1'b0, 1'b1);
    rel(1, 3, c, 1'b1, 1'b0, 1'b1);
    stat(5, 2, c);
    rel(5, 2, c, 1'b0);
    drain();
    if (model_ignored != 1 || model_drain != 3) begin
      fail("the churn sequence did not reach the planned states in the model");
    end
  endtask

  // An ACTIVE(open) from a register that is not the leader must leave the entry as it was. Legal
  // traffic sends one only behind a closing writer, whose ACTIVE(k, W) then sets known_active
  // anyway, so here it meets a kept poisoned entry and a lone writer, where a known_active set
  // by mistake would make the next writer a drain writer instead of granting it.
  task automatic test_rw_active_ignored();
    logic [LockAddrW-1:0] kept;
    logic [LockAddrW-1:0] held;
    kept = lock_in_set(20);
    held = lock_in_set(21);

    // kept poisoned entry, then a writer that must be granted poisoned at once
    acq(1, 0, kept, 1'b0);
    rel(1, 0, kept, 1'b0, 1'b1);
    drain(8);
    active_open(2, 0, kept, 1'b0);
    drain(8);
    expect_model(kept, 0, 0, 0);
    acq(3, 0, kept, 1'b0);
    drain_within(40, "writer on a kept entry after an ignored ACTIVE(open)");
    rel(3, 0, kept, 1'b0);
    drain(8);

    // lone writer, whose release must free the entry for the next writer's grant
    acq(6, 1, held, 1'b0);
    drain(8);
    active_open(7, 1, held, 1'b1);
    drain(8);
    rel(6, 1, held, 1'b0);
    drain(8);
    if (locks.exists(held)) fail("the model kept the lone writer's entry");
    acq(8, 1, held, 1'b0);
    drain_within(40, "writer after a release that followed an ignored ACTIVE(open)");
    rel(8, 1, held, 1'b0);
    drain(8);

    if (model_ignored != 2 || locks.exists(kept) || locks.exists(held)) begin
      fail("the ignored ACTIVE sequence did not reach the planned states in the model");
    end
  endtask

  // groups of 62 and 63 readers, c from -62 to 64, and 31 closures at once
  task automatic test_rw_count_limits();
    logic [LockAddrW-1:0] a;
    logic [LockAddrW-1:0] b;
    logic [LockAddrW-1:0] c;
    logic [LockAddrW-1:0] d;
    if (Tiles != 64) begin
      fail("qlock_large_rw_count_limits needs the large build");
    end

    // 62 readers closed by COUNT, all released before the ACTIVE(k, W)
    a = lock_in_set(60);
    acq(0, 0, a, 1'b0);
    for (int tile = 1; tile <= 62; tile++) begin
      acq(tile, tile % NumNext, a, 1'b1);
    end
    drain();
    expect_model(a, 0, 62, 0);
    acq(63, 7, a, 1'b0);
    drain();
    for (int tile = 1; tile <= 62; tile++) begin
      rel(tile, tile % NumNext, a, 1'b1, 1'b0, 1'b1);
    end
    drain();
    expect_model(a, -62, 0, 1);
    active_open(0, 0, a);
    active_count(0, 0, a, 62, 63, 7);
    drain();
    expect_model(a, 0, 0, 0);
    stat(63, 7, a);
    rel(63, 7, a, 1'b0);
    drain();
    probe_set(60, 9);

    // 63 readers taken by ACTIVE(open), then tile 0 joins by rule 2
    b = lock_in_set(61);
    acq(0, 0, b, 1'b0);
    for (int tile = 1; tile <= 63; tile++) begin
      acq(tile, tile % NumNext, b, 1'b1);
    end
    drain();
    expect_model(b, 0, 63, 0);
    active_open(0, 0, b);
    acq(0, 1, b, 1'b1);
    drain();
    expect_model(b, 64, 0, 0);
    for (int tile = 1; tile <= 63; tile++) begin
      rel(tile, tile % NumNext, b, 1'b1, 1'b0, 1'b1);
    end
    drain();
    probe_set(61, 9);
    rel(0, 1, b, 1'b1);
    drain();
    probe_set(61, 9);

    // 63 readers released before the ACTIVE(open), which then frees the entry
    c = lock_in_set(62);
    acq(0, 0, c, 1'b0);
    for (int tile = 1; tile <= 63; tile++) begin
      acq(tile, tile % NumNext, c, 1'b1);
    end
    drain();
    for (int tile = 1; tile <= 63; tile++) begin
      rel(tile, tile % NumNext, c, 1'b1, 1'b0, tile < 63);
    end
    drain();
    expect_model(c, 0, 0, 0);
    active_open(0, 0, c);
    drain();
    if (locks.exists(c)) begin
      fail("the model kept the entry after the ACTIVE(open)");
    end
    probe_set(62, 9);

    // reader, writer, reader and so on behind tile 0, 31 closures at once
    d = lock_in_set(63);
    acq(0, 0, d, 1'b0);
    for (int tile = 1; tile <= 63; tile++) begin
      acq(tile, tile % NumNext, d, tile % 2 == 1);
    end
    drain();
    expect_model(d, 0, 1, 31);
    for (int writer = 0; writer < 62; writer += 2) begin
      if (writer % 4 == 0) begin
        rel(writer + 1, (writer + 1) % NumNext, d, 1'b1, 1'b0, 1'b1);
        active_count(writer, writer % NumNext, d, 1, writer + 2, (writer + 2) % NumNext);
      end else begin
        active_count(writer, writer % NumNext, d, 1, writer + 2, (writer + 2) % NumNext);
        rel(writer + 1, (writer + 1) % NumNext, d, 1'b1, 1'b0, 1'b1);
      end
      drain(5);
      expect_model(d, 0, 1, 30 - writer / 2);
      stat(writer + 2, (writer + 2) % NumNext, d);
    end
    active_open(62, 62 % NumNext, d);
    rel(63, 63 % NumNext, d, 1'b1);
    drain();
    probe_set(63, 9);
    if (model_drain != 32 || model_ignored != 1) begin
      fail("the count sequence did not reach the planned states in the model");
    end
  endtask

  // legal traffic from the tile model, on a few sets
  task automatic rw_random(int steps, int sets, int locks_per_set, int tiles, int shared_percent);
    logic [LockAddrW-1:0] pool [$];
    int                   held [$];
    int                   pick;
    tiles_on = 1'b1;
    for (int s = 0; s < sets; s++) begin
      int set;
      set = $urandom_range(Sets - 1);
      for (int i = 0; i < locks_per_set; i++) begin
        pool.push_back(lock_in_set(set));
      end
    end
    for (int step = 0; step < steps; step++) begin
      @(negedge clk);
      tile_retries();
      if (outbox_total < 6 && $urandom_range(99) < 45) begin
        void'(tile_acquire(
            $urandom_range(
                tiles - 1
            ),
            pool[$urandom_range(
                pool.size()-1
            )],
            $urandom_range(
                99) < shared_percent
        ));
      end
      if ($urandom_range(99) < 2) begin
        send(MsgPurge, $urandom_range(tiles - 1), $urandom_range(255));
      end
      if ($urandom_range(99) < 35) begin
        held.delete();
        for (int i = 0; i < tiles * NumNext; i++) begin
          if (regs[i/NumNext][i%NumNext].state == RegHeld) held.push_back(i);
        end
        if (held.size() > 0) begin
          pick = held[$urandom_range(held.size()-1)];
          tile_release(pick / NumNext, pick % NumNext);
        end
      end
    end

    // no new acquires, every holder lets go
    while (busy_registers() > 0 || retries.size() > 0 || outbox_total > 0) begin
      @(negedge clk);
      tile_retries();
      for (int i = 0; i < tiles * NumNext; i++) begin
        if (regs[i/NumNext][i%NumNext].state == RegHeld && $urandom_range(99) < 10) begin
          tile_release(i / NumNext, i % NumNext);
        end
      end
    end
    drain();
    tiles_on = 1'b0;
  endtask

  task automatic test_rw_random();
    poison_percent = 30;
    ready_percent = 60;
    err_ready_percent = 60;
    gap_percent = 10;
    rw_random(3000, 3, Ways + 1, Tiles, 50);
    ready_percent = 25;
    gap_percent   = 0;
    rw_random(1500, 2, Ways + 2, Tiles, 50);
    ready_percent = 100;
    rw_random(1500, 1, Ways + 1, Tiles, 70);
    $display("- %0d grants seen by the tiles, %0d NACKs", tile_grants, tile_nacks);
    if (model_drain == 0 || model_ignored == 0 || model_nacks == 0) begin
      fail("random traffic reached no drain grant, ignored ACTIVE or NACK");
    end
  endtask

  // main

  initial begin
    read_test_args("qlock_grant");
    watchdog_limit = 200000;
    gap_percent = 0;
    poison_percent = 0;
    ready_percent = 100;
    fwd_ready_percent = 100;
    err_ready_percent = 100;
    err_expect_limit = -1;
    measure_latency = 1'b0;
    status_mismatches = 0;
    tiles_on = 1'b0;
    next_gap = 0;
    outbox_total = 0;
    req_valid = 1'b0;
    req_flit = '0;
    req_taken = 1'b0;
    fwd_ready = 1'b1;
    rsp_ready = 1'b1;
    err_ready = 1'b1;
    cycle = 0;
    for (int tile = 0; tile < Tiles; tile++) begin
      for (int next = 0; next < NumNext; next++) begin
        regs[tile][next].state = RegFree;
      end
    end
    $display("- test %s seed %0d", test_name, seed);

    pulse_reset(5);
    if (test_name == "qlock_sweep") begin
      test_sweep();
    end else begin
      wait_init();
    end

    case (test_name)
      "qlock_grant": test_grant();
      "qlock_fwd": test_fwd();
      "qlock_rel_done": test_rel_done();
      "qlock_rel_drop": test_rel_drop();
      "qlock_poison": test_poison();
      "qlock_nack": test_nack();
      "qlock_same_set": test_same_set();
      "qlock_random": test_random();
      "qlock_sweep": begin
      end
      "qlock_unsupported": test_unsupported();
      "qlock_purge": test_purge();
      "qlock_latency": test_latency();
      "qlock_err_drop": test_err_drop();
      "qlock_rw_rules": test_rw_rules();
      "qlock_rw_two_outputs": test_rw_two_outputs();
      "qlock_rw_same_set": test_rw_same_set();
      "qlock_rw_evict_idle": test_rw_evict_idle();
      "qlock_rw_rejoin_churn": test_rw_rejoin_churn();
      "qlock_rw_active_ignored": test_rw_active_ignored();
      "qlock_rw_count_limits": test_rw_count_limits();
      "qlock_rw_random": test_rw_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    final_checks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
