module tb_range #(
    parameter bit Reduced = 1'b0
);

  import cmg_pkg::*;

  localparam cmg_cfg_t Cfg = Reduced ? CmgCfgReduced : CmgCfgSmall;
  localparam int unsigned SliceId = 1;
  localparam cmg_node_t SliceNode = 6'o22;
  localparam int FirstDomain = 4;
  localparam int HeldLimit = Cfg.range_held_limit;
  localparam int OpenLimit = Cfg.range_open_limit;
  localparam int Tiles = 16;
  localparam int Windows = 4;

  `include "cmg_unit_tb.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      fail("watchdog");
    end
  end

  // device under test
  logic             req_valid;
  logic             req_ready;
  cmg_req_flit_t    req_flit;
  logic             rsp_valid;
  logic             rsp_ready;
  cmg_rsp_flit_t    rsp_flit;
  logic             purge_done;
  cmg_slice_event_t slice_event;

  cmg_range_home #(
      .Cfg       (Cfg),
      .req_flit_t(cmg_req_flit_t),
      .rsp_flit_t(cmg_rsp_flit_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slice_id_i  (SliceIdW'(SliceId)),
      .node_i      (SliceNode),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_i       (req_flit),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_o       (rsp_flit),
      .purge_done_o(purge_done),
      .event_o     (slice_event)
  );

  // reference model of the range home, written from the interface specification

  typedef enum int {
    MCollect,
    MWait,
    MHeld
  } mstate_e;

  typedef struct {
    int      tile;
    int      tag;
    longint  base;
    longint  last;
    mstate_e state;
  } mentry_t;

  typedef struct {
    int     tile;
    int     tag;
    longint begin_cycle;
  } mgroup_t;

  typedef struct {
    int          tile;
    int          tag;
    cmg_status_e status;
    bit          any_status;
    longint      seq;
  } expect_t;

  typedef struct {
    int     tile;
    longint seq;
  } purge_t;

  // a build with fewer range domains than DomainsPerSlice keeps one state per
  // low-bit value of the domain within its slice
  function automatic int model_domain(int domain);
    int local_domain;
    local_domain = domain % DomainsPerSlice;
    return domain - local_domain + local_domain % Cfg.range_domains;
  endfunction

  mentry_t entries           [int] [$];
  mgroup_t waiting           [int] [$];
  bit      block             [int];
  expect_t expect_rsp        [$];
  purge_t  expect_purge      [$];
  longint  expect_wait       [$];
  longint  request_seq;
  longint  model_blocked;
  longint  model_wait_grants;
  longint  model_grants;
  longint  model_full;
  longint  model_discards;
  longint  model_begun;
  int      model_held_peak;

  function automatic int count_state(int domain, bit held);
    int total;
    total = 0;
    foreach (entries[domain][i]) begin
      if ((entries[domain][i].state == MHeld) == held) begin
        total++;
      end
    end
    return total;
  endfunction

  function automatic bit is_older(int domain, int tile, int tag, int limit);
    for (int i = 0; i < limit; i++) begin
      if (waiting[domain][i].tile == tile && waiting[domain][i].tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // older: number of waiting groups, from the front of the age queue, that are older
  function automatic bit item_conflicts(int domain, int tile, longint base, longint last,
                                        int older);
    foreach (entries[domain][i]) begin
      mentry_t entry;
      entry = entries[domain][i];
      if (entry.tile == tile && entry.state == MHeld && base >= entry.base && last <= entry.last) begin
        return 1'b0;
      end
    end
    foreach (entries[domain][i]) begin
      mentry_t entry;
      entry = entries[domain][i];
      if (entry.tile != tile && base <= entry.last && last >= entry.base) begin
        if (entry.state == MHeld) begin
          return 1'b1;
        end
        if (entry.state == MWait && is_older(domain, entry.tile, entry.tag, older)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void push_answer(int tile, int tag, cmg_status_e status, bit any_status);
    expect_t item;
    item.tile = tile;
    item.tag = tag;
    item.status = status;
    item.any_status = any_status;
    item.seq = request_seq;
    expect_rsp.push_back(item);
  endfunction

  function automatic void set_group_state(int domain, int tile, int tag, mstate_e from,
                                          mstate_e to);
    foreach (entries[domain][i]) begin
      if (entries[domain][i].tile == tile && entries[domain][i].tag == tag &&
          entries[domain][i].state == from) begin
        entries[domain][i].state = to;
      end
    end
  endfunction

  function automatic void drop_group(int domain, int tile, int tag, mstate_e from);
    for (int i = entries[domain].size() - 1; i >= 0; i--) begin
      if (entries[domain][i].tile == tile && entries[domain][i].tag == tag &&
          entries[domain][i].state == from) begin
        entries[domain].delete(i);
      end
    end
  endfunction

  typedef enum int {
    DGrant,
    DFull,
    DWait
  } decision_e;

  // one group decision; older counts the waiting groups ahead of it
  function automatic decision_e decide(int domain, int tile, int tag, mstate_e from, int older);
    bit compatible;
    bit fits;
    bit holds;
    int size;
    compatible = 1'b1;
    size = 0;
    holds = 1'b0;
    foreach (entries[domain][i]) begin
      mentry_t entry;
      entry = entries[domain][i];
      if (entry.tile == tile && entry.tag == tag && entry.state == from) begin
        size++;
        if (item_conflicts(domain, tile, entry.base, entry.last, older)) begin
          compatible = 1'b0;
        end
      end
      if (entry.tile == tile && entry.state == MHeld) begin
        holds = 1'b1;
      end
    end
    fits = count_state(domain, 1'b1) + size <= HeldLimit && !block[domain];
    if (compatible && fits) begin
      set_group_state(domain, tile, tag, from, MHeld);
      push_answer(tile, tag, StOk, 1'b0);
      model_grants++;
      return DGrant;
    end
    if (compatible) begin
      block[domain] = 1'b1;
      if (holds) begin
        drop_group(domain, tile, tag, from);
        push_answer(tile, tag, StFull, 1'b0);
        model_full++;
        return DFull;
      end
    end
    set_group_state(domain, tile, tag, from, MWait);
    return DWait;
  endfunction

  function automatic void wake_pass(int domain);
    int index;
    block[domain] = 1'b0;
    index = 0;
    while (index < waiting[domain].size()) begin
      mgroup_t   visit;
      decision_e outcome;
      visit   = waiting[domain][index];
      outcome = decide(domain, visit.tile, visit.tag, MWait, index);
      if (outcome == DWait) begin
        index++;
      end else begin
        if (outcome == DGrant) begin
          model_wait_grants++;
          expect_wait.push_back(visit.begin_cycle);
        end
        waiting[domain].delete(index);
      end
    end
  endfunction

  function automatic void model_request(cmg_req_flit_t flit);
    cmg_range_req_t range;
    int             tile;
    int             tag;
    int             domain;
    int             size;
    range  = cmg_range_req_t'(flit.payload);
    tile   = int'(flit.hdr.src);
    tag    = int'(flit.hdr.tag);
    domain = model_domain(int'(range.domain));
    request_seq++;
    if (!entries.exists(domain)) begin
      entries[domain] = {};
      waiting[domain] = {};
      block[domain]   = 1'b0;
    end
    case (flit.hdr.mtype)
      MsgRangeItem: begin
        if (count_state(domain, 1'b0) < OpenLimit) begin
          mentry_t entry;
          entry.tile  = tile;
          entry.tag   = tag;
          entry.base  = longint'(range.base);
          entry.last  = longint'(range.base) + longint'(range.size) - 1;
          entry.state = MCollect;
          entries[domain].push_back(entry);
        end else begin
          model_discards++;
        end
      end
      MsgRangeBegin: begin
        model_begun++;
        size = 0;
        foreach (entries[domain][i]) begin
          if (entries[domain][i].tile == tile && entries[domain][i].tag == tag &&
              entries[domain][i].state == MCollect) begin
            size++;
          end
        end
        if (range.count == 0 || int'(range.count) != size) begin
          drop_group(domain, tile, tag, MCollect);
          push_answer(tile, tag, StFull, range.count == 0);
        end else if (decide(domain, tile, tag, MCollect, waiting[domain].size()) == DWait) begin
          mgroup_t entry_group;
          entry_group.tile = tile;
          entry_group.tag = tag;
          entry_group.begin_cycle = cycle;
          waiting[domain].push_back(entry_group);
          model_blocked++;
        end
      end
      MsgRangeEnd: begin
        drop_group(domain, tile, tag, MHeld);
        wake_pass(domain);
      end
      MsgPurge: begin
        int released[$];
        purge_t item;
        foreach (entries[key]) begin
          bit removed_any;
          removed_any = 1'b0;
          for (int i = entries[key].size() - 1; i >= 0; i--) begin
            if (entries[key][i].tile == tile) begin
              removed_any |= entries[key][i].state inside {MHeld, MWait};
              entries[key].delete(i);
            end
          end
          for (int i = waiting[key].size() - 1; i >= 0; i--) begin
            if (waiting[key][i].tile == tile) begin
              waiting[key].delete(i);
            end
          end
          if (removed_any) begin
            released.push_back(key);
          end
        end
        item.tile = tile;
        item.seq  = request_seq;
        expect_purge.push_back(item);
        released.sort();
        foreach (released[i]) begin
          wake_pass(released[i]);
        end
      end
      default: fail("test sent a foreign request");
    endcase
    check_model();
  endfunction

  // the model keeps the invariants of the specification
  function automatic void check_model();
    foreach (entries[domain]) begin
      if (count_state(domain, 1'b1) > model_held_peak) begin
        model_held_peak = count_state(domain, 1'b1);
      end
      if (count_state(domain, 1'b1) > HeldLimit || count_state(domain, 1'b0) > OpenLimit) begin
        fail($sformatf("model past the entry limits in domain %0d", domain));
      end
      foreach (entries[domain][i]) begin
        for (int j = i + 1; j < entries[domain].size(); j++) begin
          if (entries[domain][i].state == MHeld && entries[domain][j].state == MHeld &&
              entries[domain][i].tile != entries[domain][j].tile &&
              entries[domain][i].base <= entries[domain][j].last &&
              entries[domain][i].last >= entries[domain][j].base) begin
            fail("model holds overlapping bytes for two tiles");
          end
        end
      end
    end
  endfunction

  // request driver

  typedef struct {
    cmg_req_flit_t flit;
    int            gap;
  } send_t;

  send_t  send_queue         [$];
  int     gap_percent;
  int     ready_percent;
  int     idle_left;
  longint first_accept_cycle;

  function automatic cmg_req_flit_t make_req(cmg_msg_e mtype, int tile, int tag, int domain,
                                             longint base, longint size, int count);
    cmg_range_req_t range;
    range = '0;
    range.domain = DomainW'(domain);
    range.base = RangeAddrW'(base);
    range.size = RangeSizeW'(size);
    range.count = ItemCountW'(count);
    return request_flit(mtype, tile, tag, range);
  endfunction

  function automatic void send(cmg_req_flit_t flit, int gap = 0);
    send_t item;
    item.flit = flit;
    item.gap  = gap;
    send_queue.push_back(item);
  endfunction

  bit     req_taken;
  int     reset_left;
  longint release_cycle;

  always @(negedge clk) begin
    if (reset_left > 0) begin
      if (rst_n) begin
        model_reset();
      end
      reset_left--;
      rst_n <= 1'b0;
      req_valid <= 1'b0;
      req_taken = 1'b0;
      idle_left = 0;
    end else begin
      if (!rst_n) begin
        release_cycle = cycle;
      end
      rst_n <= 1'b1;
    end
    if (reset_left == 0 && (!req_valid || req_taken)) begin
      send_t next;
      if (req_taken) begin
        req_taken = 1'b0;
        idle_left = send_queue.size() > 0 ? send_queue[0].gap : 0;
      end
      req_valid <= 1'b0;
      if (send_queue.size() > 0 && idle_left > 0) begin
        idle_left--;
      end else if (send_queue.size() > 0 && (send_queue[0].gap > 0 || $urandom_range(
              99
          ) >= gap_percent)) begin
        next = send_queue.pop_front();
        req_flit  <= next.flit;
        req_valid <= 1'b1;
      end
    end
    rsp_ready <= $urandom_range(99) < ready_percent;
  end

  // window bookkeeping of the test's tiles

  typedef enum int {
    WinIdle,
    WinCollect,
    WinPending,
    WinHolding,
    WinDead
  } win_state_e;

  win_state_e  win_state [Tiles] [Windows];
  cmg_status_e win_result[Tiles] [Windows];
  int          win_domain[Tiles] [Windows];
  int          win_items [Tiles] [Windows];
  longint      win_base  [Tiles] [Windows] [$];
  longint      win_last  [Tiles] [Windows] [$];
  int          generation[Tiles];
  bit          purging   [Tiles];
  int          answer_log[    $];

  function automatic int tag_of(int tile, int window);
    return (generation[tile] % 16) * 16 + window;
  endfunction

  function automatic void add_item(int tile, int window, int domain, longint base, longint size,
                                   int gap = 0);
    if (win_state[tile][window] != WinCollect) begin
      win_state[tile][window]  = WinCollect;
      win_items[tile][window]  = 0;
      win_domain[tile][window] = domain;
      win_base[tile][window].delete();
      win_last[tile][window].delete();
    end
    win_items[tile][window]++;
    win_base[tile][window].push_back(base);
    win_last[tile][window].push_back(base + size - 1);
    send(make_req(
         MsgRangeItem, tile, tag_of(tile, window), domain, base, size, win_items[tile][window] - 1),
         gap);
  endfunction

  function automatic void begin_group(int tile, int window, int count = -1, int gap = 0);
    int items;
    items = count < 0 ? win_items[tile][window] : count;
    win_state[tile][window] = WinPending;
    win_result[tile][window] = StPending;
    send(make_req(MsgRangeBegin, tile, tag_of(tile, window), win_domain[tile][window], 0, 0, items),
         gap);
  endfunction

  function automatic void end_group(int tile, int window, int gap = 0);
    if (win_state[tile][window] != WinHolding) begin
      fail($sformatf("test ends window %0d of tile %0d, which holds nothing", window, tile));
    end
    win_state[tile][window]  = WinIdle;
    win_result[tile][window] = StOk;
    send(make_req(MsgRangeEnd, tile, tag_of(tile, window), win_domain[tile][window], 0, 0, 0), gap);
  endfunction

  function automatic void purge_tile(int tile);
    purging[tile] = 1'b1;
    for (int window = 0; window < Windows; window++) begin
      win_state[tile][window] = WinDead;
    end
    send(make_req(MsgPurge, tile, 0, 0, 0, 0, 0));
  endfunction

  function automatic void single_group(int tile, int window, int domain, longint base,
                                       longint size);
    add_item(tile, window, domain, base, size);
    begin_group(tile, window);
  endfunction

  // monitors

  longint seen_blocked;
  longint seen_wait_grants;
  longint release_seen_cycle;
  longint grant_seen_cycle;
  bit     watch_valid;
  int     watch_tile;
  int     watch_tag;
  longint seen_purges;
  longint seen_answers;

  // first OK answer to the window that a latency measurement watches
  function automatic bit watched_grant(cmg_rsp_flit_t flit);
    cmg_rsp_t payload;
    bit       window_match;
    payload = cmg_rsp_t'(flit.payload);
    window_match = tile_of(flit.hdr.dst) == watch_tile && int'(flit.hdr.tag) == watch_tag;
    return watch_valid && grant_seen_cycle < 0 && window_match && payload.status == StOk;
  endfunction

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      if (first_accept_cycle < 0) begin
        first_accept_cycle = cycle;
      end
      if (req_flit.hdr.mtype inside {MsgRangeEnd, MsgPurge}) begin
        release_seen_cycle = cycle;
      end
      req_taken = 1'b1;
      model_request(req_flit);
    end
    if (rst_n && rsp_valid && watched_grant(rsp_flit)) begin
      grant_seen_cycle = cycle;
    end
    if (rst_n && rsp_valid && rsp_ready) begin
      check_rsp(rsp_flit);
    end
    if (rst_n && purge_done) begin
      check_purge();
    end
    if (rst_n) begin
      check_event(slice_event);
    end
  end

  task automatic check_rsp(cmg_rsp_flit_t flit);
    expect_t  item;
    cmg_rsp_t payload;
    int       tile;
    int       window;
    payload = cmg_rsp_t'(flit.payload);
    tile = tile_of(flit.hdr.dst);
    if (flit.hdr.mtype != MsgRangeRsp || flit.hdr.src != TileIdW'(tile_of(SliceNode))) begin
      fail($sformatf("bad answer header %s from %0d", flit.hdr.mtype.name(), flit.hdr.src));
    end
    if (expect_rsp.size() == 0) begin
      fail($sformatf("unexpected answer to tile %0d tag %0d", tile, flit.hdr.tag));
    end
    item = expect_rsp.pop_front();
    if (item.tile != tile || item.tag != int'(flit.hdr.tag) ||
        (!item.any_status && item.status != payload.status)) begin
      fail($sformatf(
           "answer mismatch: got tile %0d tag %0d %s, expected tile %0d tag %0d %s",
           tile,
           flit.hdr.tag,
           payload.status.name(),
           item.tile,
           item.tag,
           item.status.name()
           ));
    end
    seen_answers++;
    window = int'(flit.hdr.tag) % 16;
    if (int'(flit.hdr.tag) / 16 == generation[tile] % 16 && window < Windows &&
        win_state[tile][window] == WinPending) begin
      win_result[tile][window] = payload.status;
      win_state[tile][window]  = payload.status == StOk ? WinHolding : WinIdle;
      answer_log.push_back(tile * 16 + window);
    end
  endtask

  task automatic check_purge();
    purge_t item;
    if (expect_purge.size() == 0) begin
      fail("purge done without a purge");
    end
    item = expect_purge.pop_front();
    foreach (expect_rsp[i]) begin
      if (expect_rsp[i].seq < item.seq) begin
        fail($sformatf("purge done of tile %0d ahead of an earlier answer", item.tile));
      end
    end
    seen_purges++;
    purging[item.tile] = 1'b0;
    generation[item.tile]++;
    for (int window = 0; window < Windows; window++) begin
      win_state[item.tile][window] = WinIdle;
    end
  endtask

  task automatic check_event(cmg_slice_event_t event_value);
    if (event_value.acq || event_value.acq_contended || event_value.amo || event_value.wait_op ||
        event_value.barrier || event_value.wait_valid[WaitSrcQlock] ||
        event_value.wait_valid[WaitSrcAddr] || event_value.wait_cycles[WaitSrcQlock] != 0 ||
        event_value.wait_cycles[WaitSrcAddr] != 0) begin
      fail("range home drove a foreign event field");
    end
    if (!event_value.wait_valid[WaitSrcRange] && event_value.wait_cycles[WaitSrcRange] != 0) begin
      fail("wait cycles without a sample");
    end
    if (event_value.range_blocked) begin
      seen_blocked++;
    end
    if (event_value.wait_valid[WaitSrcRange]) begin
      longint begun;
      longint sample;
      if (expect_wait.size() == 0) begin
        fail("wait sample for no waiting group");
      end
      begun  = expect_wait.pop_front();
      sample = longint'(event_value.wait_cycles[WaitSrcRange]);
      if (sample < 1 || sample > cycle - begun) begin
        fail($sformatf("wait sample %0d outside 1 to %0d", sample, cycle - begun));
      end
      seen_wait_grants++;
    end
  endtask

  // helpers

  // the subsystem reset empties the home, so the model starts over
  function automatic void model_reset();
    entries.delete();
    waiting.delete();
    block.delete();
    expect_rsp.delete();
    expect_purge.delete();
    expect_wait.delete();
    send_queue.delete();
    first_accept_cycle = -1;
    seen_blocked = model_blocked;
    seen_wait_grants = model_wait_grants;
    foreach (win_state[tile, window]) begin
      win_state[tile][window] = WinIdle;
    end
    foreach (purging[tile]) begin
      purging[tile] = 1'b0;
    end
  endfunction

  task automatic reset_dut(int cycles = 3);
    reset_left = cycles;
    wait (reset_left == 0);
    @(posedge clk);
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (send_queue.size() == 0 && !req_valid && expect_rsp.size() == 0 &&
          expect_purge.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic expect_state(int tile, int window, win_state_e state, string what);
    if (win_state[tile][window] != state) begin
      fail($sformatf(
           "%s: tile %0d window %0d is %s, expected %s",
           what,
           tile,
           window,
           win_state[tile][window].name(),
           state.name()
           ));
    end
  endtask

  task automatic expect_result(int tile, int window, cmg_status_e status, string what);
    if (win_result[tile][window] != status) begin
      fail($sformatf(
           "%s: tile %0d window %0d ended %s, expected %s",
           what,
           tile,
           window,
           win_result[tile][window].name(),
           status.name()
           ));
    end
  endtask

  // a group of size items of len bytes each, spaced by stride, at base
  function automatic void wide_group(int tile, int window, int domain, longint base, int items,
                                     longint len = 4, longint stride = 16);
    for (int i = 0; i < items; i++) begin
      add_item(tile, window, domain, base + i * stride, len);
    end
    begin_group(tile, window);
  endfunction

  // directed tests

  // the C-Lock scenario, Section 3.5 of the paper
  task automatic test_clock();
    int dom;
    dom = FirstDomain;
    add_item(1, 0, dom, 'h100, 4);
    add_item(1, 0, dom, 'h104, 4);
    begin_group(1, 0);
    drain();
    expect_state(1, 0, WinHolding, "T0");
    single_group(3, 0, dom, 'h100, 4);
    drain();
    expect_state(3, 0, WinPending, "T1");
    single_group(1, 1, dom, 'h108, 4);
    drain();
    expect_state(1, 1, WinHolding, "T2");
    single_group(0, 0, dom, 'h10A, 1);
    drain();
    expect_state(0, 0, WinPending, "T3");
    single_group(2, 0, dom, 'h108, 4);
    drain();
    expect_state(2, 0, WinPending, "T4");
    if (seen_blocked != 3) begin
      fail("gates at T1, T3 and T4 expected");
    end
    answer_log.delete();
    end_group(1, 1);
    drain();
    expect_state(0, 0, WinHolding, "T5");
    expect_state(2, 0, WinPending, "T5");
    expect_state(3, 0, WinPending, "T5");
    end_group(0, 0);
    drain();
    expect_state(2, 0, WinHolding, "T6");
    expect_state(3, 0, WinPending, "T6");
    end_group(1, 0);
    drain();
    expect_state(3, 0, WinHolding, "T7");
    if (answer_log.size() != 3 || answer_log[0] != 0 || answer_log[1] != 2 * 16 ||
        answer_log[2] != 3 * 16) begin
      fail("grant order of the gated tiles is not 0, 2, 3");
    end
    end_group(2, 0);
    end_group(3, 0);
    drain();
  endtask

  // a nested group behind another tile's waiter, and a byte inside a held word
  task automatic test_r1();
    int dom;
    dom = FirstDomain + 1;
    single_group(1, 0, dom, 'h100, 'h100);
    drain();
    single_group(2, 0, dom, 'h180, 4);
    drain();
    expect_state(2, 0, WinPending, "waiter behind the outer group");
    single_group(1, 1, dom, 'h180, 1);
    drain();
    expect_state(1, 1, WinHolding, "nested group");
    end_group(1, 1);
    drain();
    expect_state(2, 0, WinPending, "outer group still held");
    end_group(1, 0);
    drain();
    expect_state(2, 0, WinHolding, "waiter after the outer end");
    end_group(2, 0);

    single_group(1, 2, dom, 'h300, 4);
    drain();
    single_group(1, 3, dom, 'h301, 1);
    drain();
    expect_state(1, 3, WinHolding, "byte inside the own word");
    single_group(3, 0, dom, 'h301, 1);
    drain();
    expect_state(3, 0, WinPending, "byte inside another tile's word");
    end_group(1, 2);
    drain();
    expect_state(3, 0, WinPending, "byte still held by the nested group");
    end_group(1, 3);
    drain();
    expect_state(3, 0, WinHolding, "byte after both ends");
    end_group(3, 0);
    drain();
  endtask

  // END at every distance behind an overlapping BEGIN
  task automatic test_r2();
    int dom;
    dom = FirstDomain + 2;
    for (int items = 1; items <= 8; items++) begin
      for (int distance = 1; distance <= items + 8; distance++) begin
        single_group(1, 0, dom, 'h1000, 'h40);
        drain();
        for (int i = 0; i < items; i++) begin
          add_item(2, 0, dom, 'h1000 + 'h40 - items * 4 + i * 4, 4 + i);
        end
        begin_group(2, 0);
        end_group(1, 0, distance - 1);
        drain();
        expect_state(2, 0, WinHolding, $sformatf("items %0d distance %0d", items, distance));
        end_group(2, 0);
        drain();
      end
    end
  endtask

  // the same bytes in every domain of the slice, which share state where the
  // build has fewer range domains
  task automatic test_alias();
    bit shared_up;
    bit shared_next;
    shared_up   = model_domain(FirstDomain + 2) == model_domain(FirstDomain);
    shared_next = model_domain(FirstDomain + 1) == model_domain(FirstDomain);
    single_group(1, 0, FirstDomain, 'h100, 8);
    drain();
    expect_state(1, 0, WinHolding, "group in the first domain");
    single_group(2, 0, FirstDomain + 2, 'h104, 4);
    drain();
    expect_state(2, 0, shared_up ? WinPending : WinHolding, "same bytes two domains up");
    single_group(3, 0, FirstDomain + 1, 'h100, 8);
    drain();
    expect_state(3, 0, shared_next ? WinPending : WinHolding, "same bytes one domain up");
    single_group(4, 0, FirstDomain + 3, 'h107, 1);
    drain();
    expect_state(4, 0, shared_up || shared_next ? WinPending : WinHolding,
                 "same byte three domains up");
    end_group(1, 0);
    drain();
    expect_state(2, 0, WinHolding, "two domains up after the end");
    end_group(2, 0);
    end_group(3, 0);
    drain();
    expect_state(4, 0, WinHolding, "three domains up after the ends");
    end_group(4, 0);
    drain();
  endtask

  // a full domain that frees entries between the items of one group
  task automatic test_r3();
    int dom;
    dom = FirstDomain;
    for (int tile = 2; tile <= 5; tile++) begin
      for (int i = 0; i < (tile == 5 ? 7 : 8); i++) begin
        add_item(tile, 0, dom, 'h10000 * tile + i * 16, 8);
      end
    end
    add_item(1, 0, dom, 'h100, 4);
    add_item(1, 0, dom, 'h104, 4);
    begin_group(2, 0);
    add_item(1, 0, dom, 'h108, 4);
    begin_group(1, 0);
    drain();
    expect_state(2, 0, WinHolding, "group that freed room");
    expect_result(1, 0, StFull, "group with a discarded item");
    if (model_discards != 1) begin
      fail("one discarded item expected");
    end
    wide_group(6, 0, dom, 'h104, 2);
    drain();
    expect_state(6, 0, WinHolding, "group on the bytes of the refused group");
    for (int tile = 3; tile <= 5; tile++) begin
      begin_group(tile, 0);
    end
    drain();
    expect_state(3, 0, WinHolding, "tile 3");
    expect_state(4, 0, WinHolding, "tile 4");
    expect_state(5, 0, WinPending, "tile 5 beyond the held limit");
    end_group(2, 0);
    drain();
    expect_state(5, 0, WinHolding, "tile 5 after room was made");
    end_group(3, 0);
    end_group(4, 0);
    end_group(5, 0);
    end_group(6, 0);
    // a count of zero frees the items
    add_item(7, 0, dom, 'h500, 4);
    add_item(7, 0, dom, 'h504, 4);
    begin_group(7, 0, 0);
    drain();
    expect_state(7, 0, WinIdle, "count zero");
  endtask

  // held limit: an older large group is never passed by younger small ones
  task automatic test_r4();
    int dom;
    dom = FirstDomain + 3;
    wide_group(2, 0, dom, 'h10000, 8);
    wide_group(3, 0, dom, 'h20000, 8);
    wide_group(4, 0, dom, 'h30000, 8);
    wide_group(5, 0, dom, 'h40000, 4);
    wide_group(8, 0, dom, 'h50000, 2);
    drain();
    wide_group(6, 0, dom, 'h60000, 4);
    drain();
    expect_state(6, 0, WinPending, "large group without room");
    wide_group(7, 0, dom, 'h70000, 2);
    drain();
    expect_state(7, 0, WinPending, "small group behind the large one");
    answer_log.delete();
    end_group(8, 0);
    drain();
    expect_state(6, 0, WinHolding, "large group granted first");
    expect_state(7, 0, WinPending, "small group still without room");
    end_group(5, 0);
    drain();
    expect_state(7, 0, WinHolding, "small group after more room");
    for (int round = 0; round < 6; round++) begin
      end_group(7, 0);
      wide_group(7, 0, dom, 'h70000, 2);
      drain();
      expect_state(7, 0, WinHolding, "small group again");
    end
    end_group(2, 0);
    end_group(3, 0);
    end_group(4, 0);
    end_group(6, 0);
    end_group(7, 0);
    drain();
  endtask

  // FULL for a compatible group short of room whose tile holds entries
  task automatic test_case5();
    int dom;
    dom = FirstDomain;
    wide_group(1, 0, dom, 'h10000, 8);
    wide_group(2, 0, dom, 'h20000, 8);
    wide_group(3, 0, dom, 'h30000, 8);
    wide_group(4, 0, dom, 'h40000, 8);
    drain();
    single_group(1, 1, dom, 'h10004, 1);
    drain();
    expect_result(1, 1, StFull, "nested group at the held limit");
    single_group(9, 0, dom, 'h90000, 1);
    drain();
    expect_state(9, 0, WinPending, "group of a tile that holds nothing");
    end_group(2, 0);
    drain();
    expect_state(9, 0, WinHolding, "waiting group after room was made");
    end_group(3, 0);
    end_group(4, 0);
    end_group(9, 0);
    drain();

    dom = FirstDomain + 1;
    wide_group(3, 1, dom, 'h5000, 1);
    wide_group(4, 1, dom, 'h40000, 8);
    wide_group(5, 1, dom, 'h50000, 8);
    wide_group(6, 1, dom, 'h60000, 7);
    wide_group(1, 2, dom, 'h10000, 8);
    drain();
    add_item(1, 3, dom, 'h5002, 1);
    add_item(1, 3, dom, 'h8000, 1);
    begin_group(1, 3);
    drain();
    expect_state(1, 3, WinPending, "group behind another tile's range");
    end_group(3, 1);
    drain();
    expect_result(1, 3, StFull, "group short of room in the wake pass");
    end_group(4, 1);
    end_group(5, 1);
    end_group(6, 1);
    end_group(1, 2);
    end_group(1, 0);
    drain();
  endtask

  // the capacity block stays between passes
  task automatic test_case6();
    int dom;
    dom = FirstDomain + 2;
    wide_group(2, 0, dom, 'h20000, 8);
    wide_group(3, 0, dom, 'h30000, 8);
    wide_group(4, 0, dom, 'h40000, 8);
    wide_group(5, 0, dom, 'h50000, 6);
    wide_group(8, 0, dom, 'h80000, 1);
    drain();
    wide_group(6, 0, dom, 'h60000, 4);
    drain();
    expect_state(6, 0, WinPending, "large group without room");
    end_group(8, 0);
    drain();
    expect_state(6, 0, WinPending, "large group still without room");
    wide_group(7, 0, dom, 'h70000, 1);
    drain();
    expect_state(7, 0, WinPending, "small group behind the block");
    wide_group(2, 1, dom, 'h21000, 1);
    drain();
    expect_result(2, 1, StFull, "group of a holding tile behind the block");
    answer_log.delete();
    end_group(5, 0);
    drain();
    expect_state(6, 0, WinHolding, "large group");
    expect_state(7, 0, WinHolding, "small group");
    if (answer_log.size() != 2 || answer_log[0] != 6 * 16 || answer_log[1] != 7 * 16) begin
      fail("large group not granted ahead of the small one");
    end
    end_group(2, 0);
    end_group(3, 0);
    end_group(4, 0);
    end_group(6, 0);
    end_group(7, 0);
    drain();
  endtask

  // purge of a holder, of a waiter and of a collecting tile
  task automatic test_purge();
    int dom;
    dom = FirstDomain;
    single_group(1, 0, dom, 'h100, 16);
    drain();
    single_group(2, 0, dom, 'h108, 4);
    add_item(3, 0, dom, 'h200, 4);
    drain();
    expect_state(2, 0, WinPending, "waiter on the holder");
    purge_tile(1);
    drain();
    expect_state(2, 0, WinHolding, "waiter after the holder's purge");
    if (seen_purges != 1) begin
      fail("no purge done for the holder");
    end

    single_group(4, 0, dom, 'h400, 16);
    drain();
    single_group(5, 0, dom, 'h404, 4);
    single_group(6, 0, dom, 'h406, 8);
    drain();
    purge_tile(5);
    drain();
    expect_state(6, 0, WinPending, "younger waiter after the older waiter's purge");
    end_group(4, 0);
    drain();
    expect_state(6, 0, WinHolding, "younger waiter after the holder's end");

    purge_tile(3);
    drain();
    single_group(3, 0, dom, 'h200, 4);
    drain();
    expect_state(3, 0, WinHolding, "new group after a purge of collected items");
    purge_tile(2);
    purge_tile(3);
    purge_tile(6);
    purge_tile(9);
    drain();
    if (seen_purges != 7) begin
      fail("purge done count");
    end
  endtask

  // wake latency

  // sends the END or PURGE of event_tile and checks that the waiting window is granted
  // within bound cycles of the home taking it, with the answer port always ready
  task automatic timed_wake(int event_tile, int event_window, bit purge, int tile, int window,
                            int bound, string what);
    longint latency;
    string  kind;
    kind = purge ? "PURGE" : "END";
    drain();
    expect_state(tile, window, WinPending, {what, ", before"});
    watch_valid = 1'b1;
    watch_tile = tile;
    watch_tag = tag_of(tile, window);
    grant_seen_cycle = -1;
    release_seen_cycle = -1;
    if (purge) begin
      purge_tile(event_tile);
    end else begin
      end_group(event_tile, event_window);
    end
    while (grant_seen_cycle < 0) begin
      @(posedge clk);
      if (release_seen_cycle >= 0 && cycle > release_seen_cycle + 200) begin
        fail({what, ": no grant"});
      end
    end
    watch_valid = 1'b0;
    latency = grant_seen_cycle - release_seen_cycle;
    $display("- %s: grant %0d cycles after the home took the %s, bound %0d", what, latency, kind,
             bound);
    if (latency > bound) begin
      fail($sformatf("%s: grant after %0d cycles, bound %0d", what, latency, bound));
    end
    drain();
    expect_state(tile, window, WinHolding, what);
  endtask

  // the bound of the interface specification, 11 + n + k after an END and 8 + n + k after
  // a PURGE, n items visited ahead and k items in the granted group
  task automatic test_wake_latency();
    int dom;
    ready_percent = 100;
    dom = FirstDomain + 1;
    for (int items = 1; items <= 8; items++) begin
      single_group(1, 0, dom, 'h100, 4);
      drain();
      add_item(2, 0, dom, 'h100, 4);
      for (int i = 1; i < items; i++) begin
        add_item(2, 0, dom, 'h1000 + i * 16, 4);
      end
      begin_group(2, 0);
      timed_wake(1, 0, 1'b0, 2, 0, 11 + items, $sformatf("END, %0d items", items));
      end_group(2, 0);
    end

    // older waiting groups that stay blocked are visited first
    single_group(5, 0, dom, 'h5000, 4);
    drain();
    for (int tile = 6; tile <= 7; tile++) begin
      add_item(tile, 0, dom, 'h5000, 4);
      add_item(tile, 0, dom, 'h6000 + tile * 16, 4);
      begin_group(tile, 0);
    end
    single_group(1, 0, dom, 'h100, 4);
    drain();
    wide_group(2, 0, dom, 'h100, 3);
    timed_wake(1, 0, 1'b0, 2, 0, 11 + 4 + 3, "END behind 4 waiting items");

    // the same bound after a PURGE of the holder
    single_group(1, 0, dom, 'h180, 4);
    drain();
    single_group(3, 0, dom, 'h180, 4);
    timed_wake(1, 0, 1'b1, 3, 0, 8 + 4 + 1, "PURGE behind 4 waiting items");
    drain();
    end_group(2, 0);
    end_group(3, 0);
    end_group(5, 0);
    drain();
    for (int tile = 6; tile <= 7; tile++) begin
      expect_state(tile, 0, WinHolding, "blocked groups in age order");
      end_group(tile, 0);
      drain();
    end
  endtask

  // a PURGE that removes only a waiting group wakes the group that waited behind it
  task automatic test_purge_wake(bit held_elsewhere);
    int    dom;
    int    other;
    string what;
    what = held_elsewhere ? "PURGE of a waiting and a held group" : "PURGE of a waiting group";
    ready_percent = 100;
    dom = FirstDomain + 1;
    other = FirstDomain;
    if (held_elsewhere) begin
      single_group(2, 1, other, 'h100, 16);
      drain();
      expect_state(2, 1, WinHolding, "group of the purged tile in the other domain");
      single_group(4, 0, other, 'h108, 4);
    end
    single_group(1, 0, dom, 'h100, 4);
    drain();
    single_group(2, 0, dom, 'h100, 8);
    drain();
    single_group(3, 0, dom, 'h104, 4);
    // the pass of the other domain runs first, lowest domain first
    timed_wake(2, 0, 1'b1, 3, 0, held_elsewhere ? 8 + 1 + 5 + 1 : 8 + 1, what);
    expect_state(1, 0, WinHolding, "holder untouched by the purge");
    if (held_elsewhere) begin
      expect_state(4, 0, WinHolding, "waiter on the purged tile's held group");
      end_group(4, 0);
    end
    end_group(1, 0);
    end_group(3, 0);
    drain();
  endtask

  // random overlap traffic on two or more domains with nesting

  function automatic longint random_size();
    int pick;
    pick = $urandom_range(99);
    if (pick < 40) return longint'($urandom_range(1, 8));
    if (pick < 75) return longint'($urandom_range(9, 64));
    if (pick < 95) return longint'($urandom_range(65, 512));
    if (pick < 98) return 64'h1_0000_0000;
    return longint'($urandom_range(4096, 65536));
  endfunction

  function automatic void random_step(int tiles, int windows, int domains, longint region,
                                      int end_percent);
    int tile;
    int window;
    tile   = $urandom_range(tiles - 1);
    window = $urandom_range(windows - 1);
    if (purging[tile]) begin
      return;
    end
    case (win_state[tile][window])
      WinIdle: begin
        int     domain;
        int     items;
        int     nest;
        longint base;
        longint size;
        domain = FirstDomain + $urandom_range(domains - 1);
        items  = $urandom_range(99) < 70 ? $urandom_range(1, 3) : $urandom_range(4, 8);
        nest   = -1;
        for (int other = 0; other < Windows; other++) begin
          if (win_state[tile][other] == WinHolding && win_domain[tile][other] == domain &&
              $urandom_range(
                  99
              ) < 40) begin
            nest = other;
          end
        end
        for (int i = 0; i < items; i++) begin
          if (nest >= 0) begin
            int     pick;
            longint low;
            longint high;
            pick = $urandom_range(win_base[tile][nest].size() - 1);
            low  = win_base[tile][nest][pick];
            high = win_last[tile][nest][pick];
            base = low + longint'($urandom_range(int'(high - low < 64 ? high - low : 64)));
            size = 1 + longint'($urandom_range(int'(high - base < 16 ? high - base : 16)));
          end else begin
            base = longint'($urandom_range(int'(region)));
            size = random_size();
            if (base + size > 64'h100_0000_0000) begin
              size = 1;
            end
          end
          add_item(tile, window, domain, base, size);
        end
        if ($urandom_range(99) < 4) begin
          begin_group(tile, window, $urandom_range(99) < 50 ? 0 : items + 1);
        end else begin
          begin_group(tile, window);
        end
      end
      WinHolding: begin
        if ($urandom_range(99) < end_percent) begin
          end_group(tile, window);
        end
      end
      default: begin
      end
    endcase
    if ($urandom_range(999) < 3) begin
      purge_tile(tile);
    end
  endfunction

  task automatic random_traffic(int steps, int tiles, int windows, longint region, int end_percent,
                                int domains = 2);
    for (int step = 0; step < steps; step++) begin
      random_step(tiles, windows, domains, region, end_percent);
      while (send_queue.size() > 12) begin
        @(posedge clk);
      end
      if ($urandom_range(99) < 30) begin
        repeat ($urandom_range(1, 8)) @(posedge clk);
      end
    end
  endtask

  task automatic test_random(int steps, int tiles, int windows, longint region = 'h800,
                             int end_percent = 50, int domains = 2);
    gap_percent = 30;
    random_traffic(steps, tiles, windows, region, end_percent, domains);
    random_wind_down(tiles);
    if (model_blocked * 10 < model_begun || model_wait_grants == 0) begin
      fail("random traffic met too little contention");
    end
  endtask

  // rst_ni in mid-traffic, then a group presented in the first cycle after it
  task automatic test_reset();
    gap_percent = 30;
    for (int round = 0; round < 8; round++) begin
      int tile;
      random_traffic($urandom_range(100, 400), 6, 2, 'h800, 50);
      reset_left = $urandom_range(1, 4);
      wait (!rst_n);
      #1;
      tile = $urandom_range(Tiles - 1);
      add_item(tile, 3, FirstDomain + round % 4, 'h100 * round, 8, 1);
      begin_group(tile, 3);
      wait (rst_n);
      repeat (2) @(posedge clk);
      if (first_accept_cycle != release_cycle) begin
        fail($sformatf(
             "first request after reset taken in cycle %0d, reset ended in cycle %0d",
             first_accept_cycle,
             release_cycle
             ));
      end
      drain();
      expect_state(tile, 3, WinHolding, "group begun right after reset");
      end_group(tile, 3);
    end
    random_wind_down(6);
    if (model_blocked == 0 || model_wait_grants == 0) begin
      fail("random traffic met too little contention");
    end
  endtask

  // end every held group until nothing waits
  task automatic random_wind_down(int tiles);
    for (int round = 0; round < 200; round++) begin
      bit busy;
      drain();
      busy = 1'b0;
      for (int tile = 0; tile < tiles; tile++) begin
        for (int window = 0; window < Windows; window++) begin
          if (win_state[tile][window] == WinHolding) begin
            end_group(tile, window);
            busy = 1'b1;
          end else if (win_state[tile][window] == WinPending ||
                       win_state[tile][window] == WinDead) begin
            busy = 1'b1;
          end
        end
      end
      if (!busy) begin
        break;
      end
    end
    drain();
    foreach (entries[domain]) begin
      if (entries[domain].size() != 0 || waiting[domain].size() != 0) begin
        fail($sformatf("domain %0d not empty at the end", domain));
      end
    end
    $display("- grants %0d, refused %0d, blocked %0d, woken %0d, discarded %0d, purges %0d",
             model_grants, model_full, model_blocked, model_wait_grants, model_discards,
             seen_purges);
    $display("- largest held count %0d", model_held_peak);
  endtask

  task automatic final_checks();
    drain();
    if (expect_rsp.size() != 0 || expect_purge.size() != 0) begin
      fail("answers still expected");
    end
    if (seen_blocked != model_blocked) begin
      fail($sformatf("range_blocked strobes %0d, expected %0d", seen_blocked, model_blocked));
    end
    if (seen_wait_grants != model_wait_grants || expect_wait.size() != 0) begin
      fail($sformatf("wait samples %0d, expected %0d", seen_wait_grants, model_wait_grants));
    end
  endtask

  // main

  initial begin
    read_test_args("range_clock");
    watchdog_limit = 400000;
    gap_percent = 0;
    ready_percent = 70;
    idle_left = 0;
    req_valid = 1'b0;
    req_flit = '0;
    rst_n = 1'b0;
    reset_left = 0;
    rsp_ready = 1'b0;
    watch_valid = 1'b0;
    cycle = 0;
    foreach (win_state[tile, window]) begin
      win_state[tile][window]  = WinIdle;
      win_result[tile][window] = StIdle;
    end
    foreach (generation[tile]) begin
      generation[tile] = 0;
      purging[tile] = 1'b0;
    end
    $display("- test %s seed %0d", test_name, seed);

    reset_dut();

    case (test_name)
      "range_clock": test_clock();
      "range_r1": test_r1();
      "range_r2": test_r2();
      "range_r3": test_r3();
      "range_r4": test_r4();
      "range_case5": test_case5();
      "range_case6": test_case6();
      "range_purge": test_purge();
      "range_purge_wake": test_purge_wake(1'b0);
      "range_purge_wake_2": test_purge_wake(1'b1);
      "range_wake_latency": test_wake_latency();
      "range_random": test_random(4000, 6, 2);
      "range_random_domains": test_random(3000, 6, 2, 'h800, 50, 4);
      "range_alias": test_alias();
      "range_random_full": test_random(3000, 12, 3, 'h40000, 10);
      "range_reset": test_reset();
      "range_random_stall": begin
        ready_percent = 15;
        test_random(2000, 6, 2);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    final_checks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
