module tb_qlock #(
    parameter bit Reduced = 1'b0
);

  import cmg_pkg::*;

  localparam cmg_cfg_t Cfg = Reduced ? CmgCfgReduced : CmgCfgSmall;
  localparam int unsigned Sets = Cfg.lock_sets;
  localparam int unsigned Ways = Cfg.lock_ways;
  localparam cmg_node_t SliceNode = 6'o11;
  localparam int unsigned LatencyBudget = 4;
  localparam int unsigned SweepCycles = Sets < 128 ? Sets : 128;
  localparam int unsigned ErrQueueDepth = 4;

  `include "cmg_unit_tb.svh"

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

  cmg_slice #(
      .Cfg       (Cfg),
      .req_flit_t(cmg_req_flit_t),
      .fwd_flit_t(cmg_fwd_flit_t),
      .rsp_flit_t(cmg_rsp_flit_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .slice_id_i (SliceIdW'(0)),
      .node_i     (SliceNode),
      .csr_cfg_i  ('0),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req_flit),
      .fwd_valid_o(fwd_valid),
      .fwd_ready_i(fwd_ready),
      .fwd_o      (fwd_flit),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o      (rsp_flit),
      .event_o    (slice_event),
      .init_done_o(init_done),
      .err_valid_o(err_valid),
      .err_ready_i(err_ready),
      .err_o      (err_rec)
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
    bit                   tail_valid;
    int                   tail_tile;
    int                   tail_next;
    bit                   poisoned;
  } lock_t;

  typedef struct {
    cmg_msg_e        mtype;
    int              dst_tile;
    logic [TagW-1:0] tag;
    bit              poison;
    cmg_status_e     status;
    int              succ_tile;
    int              succ_next;
    int              origin;
    longint          seq;
    longint          cycle;
  } expect_t;

  typedef struct {
    int                   tile;
    int                   set;
    int                   count;
    logic [LockAddrW-1:0] candidate[Ways];
  } expect_err_t;

  lock_t       locks            [logic      [LockAddrW-1:0]];
  int          set_used         [Sets];
  bit          set_unsettled    [Sets];
  expect_t     expect_fwd       [       $];
  expect_t     expect_home      [       $];
  expect_t     expect_local     [       $];
  expect_err_t expect_err       [       $];
  longint      request_seq;
  longint      model_acq;
  longint      model_contended;
  longint      model_waits;
  longint      model_wait_sum;
  longint      model_nacks;
  longint      model_evictions;
  int          err_expect_limit;

  function automatic expect_t new_expect(cmg_msg_e mtype, int dst_tile, logic [TagW-1:0] tag,
                                         int origin);
    expect_t item;
    item.mtype = mtype;
    item.dst_tile = dst_tile;
    item.tag = tag;
    item.poison = 1'b0;
    item.status = StOk;
    item.succ_tile = 0;
    item.succ_next = 0;
    item.origin = origin;
    item.seq = request_seq;
    item.cycle = cycle;
    return item;
  endfunction

  task automatic model_acq_request(int tile, logic [TagW-1:0] tag, logic [LockAddrW-1:0] addr);
    logic        [LockAddrW-1:0] key;
    int                          set;
    int                          next;
    expect_t                     item;
    expect_err_t                 record;
    key  = {addr[LockAddrW-1:3], 3'b000};
    set  = set_of(addr);
    next = int'(tag) % NumNext;
    if (set_unsettled[set]) begin
      fail($sformatf("test touches set %0d before its eviction record arrived", set));
    end
    if (locks.exists(key)) begin
      model_acq++;
      if (locks[key].tail_valid) begin
        model_contended++;
        item = new_expect(MsgFwd, locks[key].tail_tile, TagW'(locks[key].tail_next), tile);
        item.succ_tile = tile;
        item.succ_next = next;
        expect_fwd.push_back(item);
      end else begin
        item = new_expect(MsgGrant, tile, tag, tile);
        item.poison = locks[key].poisoned;
        expect_home.push_back(item);
      end
      locks[key].tail_valid = 1'b1;
      locks[key].tail_tile  = tile;
      locks[key].tail_next  = next;
      locks[key].poisoned   = 1'b0;
      return;
    end
    if (set_used[set] == Ways) begin
      record.tile  = tile;
      record.set   = set;
      record.count = 0;
      foreach (locks[other]) begin
        if (locks[other].set == set && locks[other].poisoned && !locks[other].tail_valid) begin
          record.candidate[record.count] = other;
          record.count++;
        end
      end
      if (record.count == 0) begin
        model_nacks++;
        expect_home.push_back(new_expect(MsgNack, tile, tag, tile));
        return;
      end
      model_evictions++;
      if (record.count == 1) begin
        locks.delete(record.candidate[0]);
      end else begin
        set_unsettled[set] = 1'b1;
      end
      set_used[set]--;
      if (err_expect_limit < 0 || expect_err.size() < err_expect_limit) begin
        expect_err.push_back(record);
      end else if (record.count > 1) begin
        fail("dropped eviction record with several candidates");
      end
    end
    model_acq++;
    locks[key] = '{
        addr: key,
        set: set,
        tail_valid: 1'b1,
        tail_tile: tile,
        tail_next: next,
        poisoned: 1'b0
    };
    set_used[set]++;
    expect_home.push_back(new_expect(MsgGrant, tile, tag, tile));
  endtask

  task automatic model_rel_request(int tile, logic [TagW-1:0] tag, logic [LockAddrW-1:0] addr,
                                   bit poison);
    logic [LockAddrW-1:0] key;
    int                   set;
    key = {addr[LockAddrW-1:3], 3'b000};
    set = set_of(addr);
    if (set_unsettled[set]) begin
      fail($sformatf("test touches set %0d before its eviction record arrived", set));
    end
    if (!locks.exists(
            key
        ) || !locks[key].tail_valid || locks[key].tail_tile != tile ||
            locks[key].tail_next != int'(tag) % NumNext) begin
      return;
    end
    expect_home.push_back(new_expect(MsgRelDone, tile, tag, tile));
    if (poison) begin
      locks[key].tail_valid = 1'b0;
      locks[key].poisoned   = 1'b1;
    end else begin
      locks.delete(key);
      set_used[set]--;
    end
  endtask

  task automatic model_request(cmg_req_flit_t flit);
    cmg_lock_req_t lock;
    expect_t       item;
    int            tile;
    lock = cmg_lock_req_t'(flit.payload);
    tile = int'(flit.hdr.src);
    request_seq++;
    case (flit.hdr.mtype)
      MsgAcq:   model_acq_request(tile, flit.hdr.tag, lock.lock_addr);
      MsgRel:   model_rel_request(tile, flit.hdr.tag, lock.lock_addr, lock.poison);
      MsgStat: begin
        model_waits++;
        model_wait_sum += longint'(lock.wait_cycles);
      end
      MsgAmo, MsgWait, MsgRangeBegin, MsgBarrier: begin
        item = new_expect(MsgErrRsp, tile, flit.hdr.tag, tile);
        item.status = StUnsupported;
        expect_local.push_back(item);
      end
      MsgPurge: expect_local.push_back(new_expect(MsgPurgeDone, tile, flit.hdr.tag, tile));
      default: begin
      end
    endcase
  endtask

  // request driver

  cmg_req_flit_t send_queue        [$];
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
      cmg_msg_e mtype, int tile, int tag, logic [LockAddrW-1:0] addr, bit poison, int wait_cycles);
    cmg_lock_req_t lock;
    lock = '0;
    lock.lock_addr = addr;
    lock.poison = poison;
    lock.wait_cycles = StatW'(wait_cycles);
    return request_flit(mtype, tile, tag, lock);
  endfunction

  // a set with an unresolved eviction is left alone until its record arrives
  function automatic bit waits_for_eviction(cmg_req_flit_t flit);
    cmg_lock_req_t lock;
    lock = cmg_lock_req_t'(flit.payload);
    return (flit.hdr.mtype == MsgAcq || flit.hdr.mtype == MsgRel) &&
        set_unsettled[set_of(lock.lock_addr)];
  endfunction

  task automatic send(cmg_msg_e mtype, int tile, int tag, logic [LockAddrW-1:0] addr = '0,
                      bit poison = 1'b0, int wait_cycles = 0);
    send_queue.push_back(make_req(mtype, tile, tag, addr, poison, wait_cycles));
  endtask

  always @(negedge clk) begin
    bit idle;
    idle = !req_valid || req_taken;
    req_taken = 1'b0;
    if (idle) begin
      req_valid <= 1'b0;
      if (send_queue.size() > 0 && !waits_for_eviction(
              send_queue[0]
          ) && $urandom_range(
              99
          ) >= gap_percent) begin
        req_flit  <= send_queue.pop_front();
        req_valid <= 1'b1;
      end
    end
    fwd_ready <= $urandom_range(99) < ready_percent && $urandom_range(99) < fwd_ready_percent;
    rsp_ready <= $urandom_range(99) < ready_percent;
    err_ready <= $urandom_range(99) < err_ready_percent;
  end

  // monitors

  bit            fwd_waiting;
  bit            rsp_waiting;
  bit            err_waiting;
  cmg_fwd_flit_t fwd_held;
  cmg_rsp_flit_t rsp_held;
  cmg_err_rec_t  err_held;
  longint        seen_acq;
  longint        seen_contended;
  longint        seen_waits;
  longint        seen_wait_sum;
  longint        seen_errs;
  longint        worst_latency   [cmg_msg_e];
  bit            measure_latency;

  task automatic note_latency(expect_t item);
    longint latency;
    latency = cycle - item.cycle;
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
        fail($sformatf("PURGE_DONE to tile %0d overtook an earlier FWD", done.origin));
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
      fail($sformatf("unexpected FWD to node %o tag %0d", flit.hdr.dst, flit.hdr.tag));
    end
    item = expect_fwd.pop_front();
    if (flit.hdr.mtype != MsgFwd || flit.hdr.dst != node_of(
            item.dst_tile
        ) || flit.hdr.tag != item.tag || int'(payload.succ_tile) != item.succ_tile ||
            int'(payload.succ_next) != item.succ_next) begin
      fail($sformatf(
           "FWD mismatch: got %s dst %o tag %0d succ %0d/%0d, expected dst tile %0d tag %0d succ %0d/%0d",
           flit.hdr.mtype.name(),
           flit.hdr.dst,
           flit.hdr.tag,
           payload.succ_tile,
           payload.succ_next,
           item.dst_tile,
           item.tag,
           item.succ_tile,
           item.succ_next
           ));
    end
    note_latency(item);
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
    if (flit.hdr.mtype != item.mtype || flit.hdr.dst != node_of(
            item.dst_tile
        ) || flit.hdr.tag != item.tag || payload.poison != item.poison || payload.handoff ||
            (item.mtype == MsgErrRsp && payload.status != item.status)) begin
      fail($sformatf(
           "response mismatch: got %s dst %o tag %0d poison %0d status %s, expected %s tile %0d tag %0d poison %0d",
           flit.hdr.mtype.name(),
           flit.hdr.dst,
           flit.hdr.tag,
           payload.poison,
           payload.status.name(),
           item.mtype.name(),
           item.dst_tile,
           item.tag,
           item.poison
           ));
    end
    if (item.mtype == MsgPurgeDone) begin
      check_purge_order(item);
    end
    note_latency(item);
  endtask

  task automatic check_err(cmg_err_rec_t record);
    expect_err_t item;
    int          match;
    if (expect_err.size() == 0) begin
      fail($sformatf("unexpected error record %s addr %h", record.code.name(), record.addr));
    end
    item  = expect_err.pop_front();
    match = -1;
    for (int i = 0; i < item.count; i++) begin
      if (record.addr == item.candidate[i]) begin
        match = i;
      end
    end
    if (record.code != ErrPoisonEvicted || match < 0 || int'(record.tile) != item.tile ||
        record.slice != '0) begin
      fail(
          $sformatf(
          "error record mismatch: %s tile %0d addr %h", record.code.name(), record.tile, record.addr
          ));
    end
    if (item.count > 1) begin
      locks.delete(record.addr);
      set_unsettled[item.set] = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > watchdog_limit) begin
        fail("watchdog expired");
      end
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
      if (slice_event.acq) begin
        seen_acq++;
      end
      if (slice_event.acq_contended) begin
        seen_contended++;
      end
      if (slice_event.wait_valid) begin
        seen_waits++;
        seen_wait_sum += longint'(slice_event.wait_cycles);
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
    while (send_queue.size() > 0 || req_valid || expect_fwd.size() > 0 ||
           expect_home.size() > 0 || expect_local.size() > 0 || expect_err.size() > 0) begin
      @(posedge clk);
    end
    repeat (margin) @(posedge clk);
  endtask

  // set numbers of the tests wrap at a smaller table
  function automatic logic [LockAddrW-1:0] lock_in_set(int set);
    logic [LockAddrW-1:0] addr;
    do begin
      addr = {$urandom, $urandom};
      addr[2:0] = 3'b000;
    end while (set_of(addr) != set % Sets || locks.exists(addr));
    return addr;
  endfunction

  task automatic final_checks();
    drain();
    if (seen_acq != model_acq || seen_contended != model_contended) begin
      fail($sformatf(
           "acquire events %0d/%0d contended, model %0d/%0d",
           seen_acq,
           seen_contended,
           model_acq,
           model_contended
           ));
    end
    if (seen_waits != model_waits || seen_wait_sum != model_wait_sum) begin
      fail($sformatf(
           "wait events %0d sum %0d, model %0d sum %0d",
           seen_waits,
           seen_wait_sum,
           model_waits,
           model_wait_sum
           ));
    end
    $display("- %0d requests, %0d acquires (%0d contended), %0d NACKs, %0d evictions", req_count,
             model_acq, model_contended, model_nacks, model_evictions);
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
    req_valid = 1'b0;
    req_flit = '0;
    req_taken = 1'b0;
    fwd_ready = 1'b1;
    rsp_ready = 1'b1;
    err_ready = 1'b1;
    cycle = 0;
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
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    final_checks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
