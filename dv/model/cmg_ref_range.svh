  // range locks and barriers

  localparam int unsigned DomainEntries = 32;
  localparam int unsigned NumDomains = DomainsPerSlice * NumSlices;
  localparam int unsigned NumBarriers = BarriersPerSlice * NumSlices;
  localparam int unsigned NumWinIds = NumTiles * NumWindows;

  // how long a freed group may still occupy entries at its home, and the launch distance beyond
  // which two BEGINs are taken to reach the home in launch order; both are bench assumptions
  localparam longint unsigned RangeLag = 4000;
  localparam longint unsigned RangeSkew = 500;

  // A wake pass grant is bounded at the ports by 2(h1 + h2) + base + n + k cycles, base 20
  // after a RANGE_END and 15 after a PURGE. The bound ends at wake_o, which the model does not
  // see, so it checks the R of a WAIT read held on the window, allowing for the gate exit.
  localparam int unsigned RangeEndBase = 20;
  localparam int unsigned RangePurgeBase = 15;
  localparam int unsigned RangeReadSlack = 12;
  localparam longint unsigned RangeGiveUp = 2000;

  typedef struct {
    logic [RangeAddrW:0] base;
    logic [RangeAddrW:0] last;
  } span_t;

  typedef enum logic [1:0] {
    HomeNone,
    HomeCollect,
    HomeWait,
    HomeHeld
  } home_state_e;

  typedef struct {
    int unsigned     items;
    longint unsigned expiry;
  } lag_t;

  // loop bounds in variables, so that the loops are not unrolled with every call inlined
  int unsigned range_tiles = NumTiles;
  int unsigned range_windows = NumWindows;
  int unsigned range_domains = NumDomains;
  int unsigned range_barriers = NumBarriers;
  int unsigned range_ids = NumWinIds;

  // domain named by the window's RANGE_ADD, before a preset with fewer domain banks folds it
  logic [DomainW-1:0] range_named_domain[NumTiles][NumWindows];

  // +range_unbuilt keeps the release without range home and barrier unit
  bit range_built = 1'b1;
  bit range_trace = 1'b0;

  // domains and barriers whose outcomes are predicted in launch order
  bit range_exact[NumDomains];
  bit barrier_exact[NumBarriers];

  // items of each window as launched
  span_t range_items[NumTiles][NumWindows][$];
  longint unsigned range_first_add[NumTiles][NumWindows];
  longint unsigned range_begin_cycle[NumTiles][NumWindows];

  // home of the predicted domains, per window id t * NumWindows + w
  home_state_e home_state[NumWinIds];
  span_t home_items[NumWinIds][$];
  int unsigned home_discarded[NumWinIds];
  int unsigned home_count[NumWinIds];
  longint unsigned home_age[NumWinIds];
  int unsigned home_domain[NumWinIds];
  int unsigned home_members[NumDomains][$];
  int unsigned home_waiting[NumDomains][$];
  bit home_block[NumDomains];
  bit home_block_by_full[NumDomains];
  longint unsigned home_next_age = 0;
  int unsigned range_blocked_count[NumSlices];

  // occupancy bounds of every domain
  int unsigned dom_live[NumDomains];
  lag_t dom_lag[NumDomains][$];
  longint unsigned dom_over_last[NumDomains];
  longint unsigned tile_dom_left[NumTiles][NumDomains];

  // barriers
  int unsigned bar_members[NumBarriers];
  int unsigned bar_arrived[NumBarriers][$];
  int unsigned barrier_release_count[NumSlices];

  // grant bounds of wake passes, checked only when a test sets range_prompt at zero load
  bit range_prompt = 1'b0;
  longint unsigned range_due[NumWinIds];
  int unsigned range_limit[NumWinIds];
  int unsigned range_due_tile[NumWinIds];
  bit range_due_open[NumWinIds];
  bit range_port_closed[NumTiles];
  longint unsigned pass_ref;
  int unsigned pass_base;
  int unsigned pass_source;
  int unsigned pass_extra;

  // statistics for tests
  int unsigned range_grants_seen = 0;
  int unsigned range_full_seen = 0;
  int unsigned barrier_releases_seen = 0;

  function automatic bit spans_overlap(span_t a, span_t b);
    return a.base <= b.last && b.base <= a.last;
  endfunction

  function automatic bit span_inside(span_t inner, span_t outer);
    return outer.base <= inner.base && inner.last <= outer.last;
  endfunction

  function automatic bit range_window(int unsigned t, int unsigned w);
    return (win[t][w].state == WinHold || win[t][w].state == WinPending) && win[t][w].op == OpRange;
  endfunction

  // occupancy

  function automatic int unsigned dom_total(int unsigned d);
    lag_t keep[$];
    int unsigned total = dom_live[d];
    foreach (dom_lag[d][i]) begin
      if (dom_lag[d][i].expiry >= cycle) begin
        keep.push_back(dom_lag[d][i]);
        total += dom_lag[d][i].items;
      end
    end
    dom_lag[d] = keep;
    return total;
  endfunction

  // the window's items leave the domain, maybe still present at the home for a while
  function automatic void range_leave(int unsigned t, int unsigned w, bit lagging);
    int unsigned d = win[t][w].domain;
    int unsigned n = range_items[t][w].size();
    if (n == 0) return;
    dom_live[d] -= n;
    if (lagging) dom_lag[d].push_back('{items: n, expiry: cycle + RangeLag});
    range_items[t][w].delete();
    tile_dom_left[t][d] = cycle;
  endfunction

  function automatic bit tile_live_elsewhere(int unsigned t, int unsigned w, int unsigned d);
    for (int unsigned v = 0; v < range_windows; v++) begin
      if (v != w && range_window(t, v) && win[t][v].domain == d) return 1'b1;
    end
    return 1'b0;
  endfunction

  // FULL needs either a discarded item or a refusal for room, and both need more than 32
  // entries in the domain unless the tile holds entries there
  function automatic bit full_possible(int unsigned t, int unsigned w);
    int unsigned d = win[t][w].domain;
    longint unsigned start = range_first_add[t][w];
    // a group the tile ended before this BEGIN is released ahead of it at the home
    return dom_over_last[d] >= start || tile_live_elsewhere(t, w, d) ||
        tile_dom_left[t][d] >= range_begin_cycle[t][w];
  endfunction

  // X lies inside a range that tile t may hold in domain d
  function automatic bit nested_seen(int unsigned t, int unsigned w, int unsigned d, span_t x);
    for (int unsigned v = 0; v < range_windows; v++) begin
      if (v == w || !range_window(t, v) || win[t][v].domain != d) continue;
      foreach (range_items[t][v][i]) begin
        if (span_inside(x, range_items[t][v][i])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // home model of a predicted domain

  function automatic void home_drop(int unsigned id);
    int unsigned d = home_domain[id];
    int unsigned keep[$];
    foreach (home_members[d][i]) if (home_members[d][i] != id) keep.push_back(home_members[d][i]);
    home_members[d] = keep;
    keep.delete();
    foreach (home_waiting[d][i]) if (home_waiting[d][i] != id) keep.push_back(home_waiting[d][i]);
    home_waiting[d] = keep;
    home_state[id] = HomeNone;
    home_items[id].delete();
    home_discarded[id] = 0;
    home_count[id] = 0;
  endfunction

  function automatic int unsigned home_entries(int unsigned d, bit held);
    int unsigned n = 0;
    foreach (home_members[d][i]) begin
      int unsigned id = home_members[d][i];
      if ((home_state[id] == HomeHeld) == held) n += home_items[id].size();
    end
    return n;
  endfunction

  function automatic bit home_tile_holds(int unsigned d, int unsigned t);
    foreach (home_members[d][i]) begin
      int unsigned id = home_members[d][i];
      if (id / NumWindows == t && home_state[id] == HomeHeld && home_items[id].size() != 0)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit home_nested(int unsigned d, int unsigned t, span_t x);
    foreach (home_members[d][i]) begin
      int unsigned id = home_members[d][i];
      if (id / NumWindows != t || home_state[id] != HomeHeld) continue;
      foreach (home_items[id][k]) if (span_inside(x, home_items[id][k])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit home_compatible(int unsigned d, int unsigned id);
    int unsigned t = id / NumWindows;
    foreach (home_items[id][k]) begin
      if (home_nested(d, t, home_items[id][k])) continue;
      foreach (home_members[d][i]) begin
        int unsigned other = home_members[d][i];
        if (other / NumWindows == t) continue;
        if (!(home_state[other] == HomeHeld ||
              (home_state[other] == HomeWait && home_age[other] < home_age[id])))
          continue;
        foreach (home_items[other][j]) begin
          if (spans_overlap(home_items[id][k], home_items[other][j])) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic void predict(int unsigned id, logic [3:0] code);
    int unsigned t = id / NumWindows;
    int unsigned w = id % NumWindows;
    if (win[t][w].state == WinPending && win[t][w].op == OpRange) win[t][w].final_code = code;
  endfunction

  function automatic void home_add(int unsigned id, int unsigned d, span_t item);
    if (home_state[id] == HomeNone) begin
      home_state[id] = HomeCollect;
      home_domain[id] = d;
      home_members[d].push_back(id);
    end
    if (home_entries(d, 1'b0) < DomainEntries) home_items[id].push_back(item);
    else home_discarded[id]++;
  endfunction

  // one decision with the table of the interface; returns the window's predicted code
  function automatic logic [3:0] home_decide(int unsigned d, int unsigned id, int unsigned held);
    bit compatible = home_compatible(d, id);
    bit fits = held + home_items[id].size() <= DomainEntries && !home_block[d];
    if (compatible && home_block[d] && held + home_items[id].size() <= DomainEntries &&
        home_block_by_full[d]) begin
      $display("model [%0d]: domain %0d decision depends on a block set by a FULL answer", cycle,
               d);
    end
    if (compatible && fits) begin
      home_state[id] = HomeHeld;
      return StOk;
    end
    if (compatible && !home_block[d]) begin
      home_block[d] = 1'b1;
      home_block_by_full[d] = home_tile_holds(d, id / NumWindows);
    end
    if (compatible && home_tile_holds(d, id / NumWindows)) begin
      home_drop(id);
      return StFull;
    end
    home_state[id] = HomeWait;
    return StPending;
  endfunction

  function automatic logic [3:0] home_begin(int unsigned id, int unsigned count);
    int unsigned d = home_domain[id];
    logic [3:0] code;
    if (home_state[id] == HomeNone || home_discarded[id] != 0 || home_items[id].size() != count) begin
      home_drop(id);
      return StFull;
    end
    home_age[id] = home_next_age++;
    range_due[id] = Never;
    range_due_open[id] = 1'b0;
    code = home_decide(d, id, home_entries(d, 1'b1));
    if (code == StPending) begin
      home_waiting[d].push_back(id);
      range_blocked_count[d/DomainsPerSlice]++;
    end
    return code;
  endfunction

  function automatic int unsigned slice_hops(int unsigned tile, int unsigned slice);
    cmg_node_t node = Cfg.slice_node[slice];
    int tx = tile % Cfg.mesh_x;
    int ty = tile / Cfg.mesh_x;
    return (tx > node.x ? tx - node.x : node.x - tx) + (ty > node.y ? ty - node.y : node.y - ty);
  endfunction

  // the grant of a pass: reference cycle and bound, the reference of a PURGE being the
  // reopening of the reset tile's port, which follows the PURGE's injection
  function automatic void range_grant_due(int unsigned id, int unsigned d, int unsigned n);
    int unsigned t = id / NumWindows;
    int unsigned s = d / DomainsPerSlice;
    range_due[id] = pass_ref;
    range_due_tile[id] = pass_source;
    range_due_open[id] = pass_ref == Never;
    range_limit[id] = 2 * (slice_hops(pass_source, s) + slice_hops(t, s)) + pass_base + n +
        home_items[id].size() + pass_extra;
  endfunction

  // returns the items the pass visits
  function automatic int unsigned home_pass(int unsigned d);
    int unsigned order[$] = home_waiting[d];
    int unsigned held = home_entries(d, 1'b1);
    int unsigned visited = 0;
    home_block[d] = 1'b0;
    home_block_by_full[d] = 1'b0;
    foreach (order[i]) begin
      int unsigned id = order[i];
      logic [3:0] code;
      if (home_state[id] != HomeWait) continue;
      code = home_decide(d, id, held);
      if (code == StOk) begin
        int unsigned keep[$];
        held += home_items[id].size();
        foreach (home_waiting[d][k]) if (home_waiting[d][k] != id) keep.push_back(home_waiting[d][k]);
        home_waiting[d] = keep;
        range_grant_due(id, d, visited);
      end
      if (code != StPending) predict(id, code);
      visited += home_items[id].size();
    end
    return visited;
  endfunction

  function automatic void home_release(int unsigned id);
    int unsigned d = home_domain[id];
    home_drop(id);
    pass_ref = cycle;
    pass_base = RangeEndBase;
    pass_source = id / NumWindows;
    pass_extra = 0;
    void'(home_pass(d));
  endfunction

  // PURGE of a tile; a pass in every domain where it removed a held or waiting entry, lowest
  // domain of each slice first
  function automatic void home_purge(int unsigned t);
    pass_ref = Never;
    pass_base = RangePurgeBase;
    pass_source = t;
    for (int unsigned d = 0; d < range_domains; d++) begin
      bit removed = 1'b0;
      int unsigned ids[$] = home_members[d];
      if (d % DomainsPerSlice == 0) pass_extra = 0;
      foreach (ids[i]) begin
        if (ids[i] / NumWindows != t) continue;
        if (home_state[ids[i]] == HomeHeld || home_state[ids[i]] == HomeWait) removed = 1'b1;
        home_drop(ids[i]);
      end
      if (removed) begin
        int unsigned visited = home_pass(d);
        pass_extra += visited == 0 ? 4 : 5 + visited;
      end
    end
  endfunction

  // the port of a reset tile accepts again: the PURGE bounds start no later than this
  function automatic void range_port_open(int unsigned t);
    if (!range_port_closed[t]) return;
    range_port_closed[t] = 1'b0;
    for (int unsigned id = 0; id < range_ids; id++) begin
      if (range_due_open[id] && range_due_tile[id] == t) begin
        range_due[id] = cycle;
        range_due_open[id] = 1'b0;
      end
    end
  endfunction

  // a pending window with a predicted grant, read at ar_cycle and answered now
  function automatic void range_prompt_check(int unsigned t, int unsigned w, logic [3:0] code,
                                             bit wait_read, longint unsigned ar_cycle);
    int unsigned id = t * NumWindows + w;
    longint unsigned due;
    if (!range_prompt || win[t][w].op != OpRange || win[t][w].final_code != StOk ||
        range_due[id] == Never)
      return;
    due = range_due[id] + range_limit[id];
    if (code == StPending && ar_cycle > due + RangeReadSlack) begin
      fail($sformatf("tile %0d window %0d range grant due by cycle %0d (%0d after cycle %0d) still pending at a read of cycle %0d",
                     t, w, due, range_limit[id], range_due[id], ar_cycle));
    end else if (code == StOk && wait_read && cycle > (ar_cycle > due ? ar_cycle : due) + RangeReadSlack) begin
      fail($sformatf("tile %0d window %0d range grant due by cycle %0d (%0d after cycle %0d) answered at cycle %0d",
                     t, w, due, range_limit[id], range_due[id], cycle));
    end
  endfunction

  // a predicted grant that never came
  function automatic void range_tick();
    if (!range_prompt) return;
    for (int unsigned id = 0; id < range_ids; id++) begin
      int unsigned t = id / NumWindows;
      int unsigned w = id % NumWindows;
      if (range_due[id] == Never || win[t][w].state != WinPending || win[t][w].op != OpRange ||
          win[t][w].final_code != StOk)
        continue;
      if (cycle == range_due[id] + range_limit[id] + RangeGiveUp) begin
        fail($sformatf("tile %0d window %0d predicted range grant not seen %0d cycles after its bound",
                       t, w, RangeGiveUp));
      end
    end
  endfunction

  // barriers

  function automatic logic [3:0] barrier_arrive(int unsigned t, int unsigned w, int unsigned b,
                                                int unsigned m);
    int unsigned id = t * NumWindows + w;
    if (bar_members[b] == 0) bar_members[b] = m;
    else if (m != bar_members[b]) return StMisuse;
    foreach (bar_arrived[b][i]) begin
      if (bar_arrived[b][i] / NumWindows == t) return StMisuse;
    end
    bar_arrived[b].push_back(id);
    if (bar_arrived[b].size() < bar_members[b]) return StPending;
    foreach (bar_arrived[b][i]) begin
      int unsigned u = bar_arrived[b][i] / NumWindows;
      int unsigned v = bar_arrived[b][i] % NumWindows;
      if (win[u][v].state == WinPending && win[u][v].op == OpBarrier) win[u][v].final_code = StOk;
    end
    bar_arrived[b].delete();
    bar_members[b] = 0;
    barrier_release_count[b/BarriersPerSlice]++;
    return StOk;
  endfunction

  function automatic void barrier_purge(int unsigned t);
    for (int unsigned b = 0; b < range_barriers; b++) begin
      int unsigned keep[$];
      if (bar_arrived[b].size() == 0) continue;
      foreach (bar_arrived[b][i]) if (bar_arrived[b][i] / NumWindows != t) keep.push_back(bar_arrived[b][i]);
      bar_arrived[b] = keep;
      if (keep.size() == 0) bar_members[b] = 0;
    end
  endfunction

  // domain whose state the home keeps for a named domain; with fewer banks than domains per
  // slice, the named domains of a slice share banks by their low bits
  function automatic int unsigned range_bank(logic [DomainW-1:0] domain);
    int unsigned local_domain = domain % DomainsPerSlice;
    return domain - local_domain + local_domain % Cfg.range_domains;
  endfunction

  // launches

  // launch of RANGE_ADD, RANGE_BEGIN or BARRIER
  function automatic void range_launch(int unsigned t, int unsigned w, logic [6:0] offset,
                                       logic [DataW-1:0] data);
    window_t now = win[t][w];
    int unsigned id = t * NumWindows + w;
    logic [RangeSizeW:0] size;
    if (range_trace) begin
      $display("range [%0d] tile %0d window %0d launch %0h data %0h arg0 %0h", cycle, t, w, offset,
               data, arg[t][w][0]);
    end
    case (offset)
      WinRangeAdd: begin
        logic [RangeAddrW:0] last;
        logic [DomainW-1:0] domain = data[CmdDomainLsb+:DomainW];
        bit misuse;
        span_t item;
        size = arg[t][w][0] > 64'h1_0000_0000 ? '1 : arg[t][w][0][RangeSizeW:0];
        last = {1'b0, data[RangeAddrW-1:0]} + size - 1;
        misuse = arg[t][w][0] == 0 || arg[t][w][0] > 64'h1_0000_0000 || last[RangeAddrW] ||
            domain >= DomainsPerSlice * NumSlices;
        item = '{base: {1'b0, data[RangeAddrW-1:0]}, last: last};
        if (now.state == WinCollect) begin
          if (misuse || domain != range_named_domain[t][w] || now.items == MaxRangeItems) begin
            // BEGIN with count 0 frees the items sent so far
            win[t][w].state = WinPending;
            win[t][w].op = OpFinal;
            win[t][w].final_code = StMisuse;
            if (range_built) begin
              if (range_exact[now.domain]) home_drop(id);
              range_leave(t, w, 1'b1);
            end
          end else begin
            win[t][w].items++;
            if (range_built) range_item(t, w, now.domain, item);
          end
        end else if (misuse) begin
          win[t][w].state = WinDone;
          win[t][w].code = StMisuse;
        end else begin
          win[t][w].state = WinCollect;
          win[t][w].items = 1;
          win[t][w].domain = range_bank(domain);
          range_named_domain[t][w] = domain;
          if (range_built) begin
            range_items[t][w].delete();
            range_first_add[t][w] = cycle;
            if (home_state[id] != HomeNone) home_drop(id);
            range_item(t, w, range_bank(domain), item);
          end
        end
      end
      WinRangeBegin: begin
        if (now.state != WinCollect) begin
          win[t][w].state = WinDone;
          win[t][w].code = StMisuse;
        end else if (!range_built) begin
          win[t][w].state = WinPending;
          win[t][w].op = OpFinal;
          win[t][w].final_code = StUnsupported;
        end else begin
          win[t][w].state = WinPending;
          win[t][w].op = OpRange;
          win[t][w].final_code = StIdle;
          range_begin_cycle[t][w] = cycle;
          if (range_exact[now.domain]) begin
            win[t][w].final_code = home_begin(id, now.items);
          end
        end
      end
      WinBarrier: begin
        logic [BarrierW-1:0] barrier = data[CmdBarrierLsb+:BarrierW];
        logic [MemberW-1:0] members = data[CmdMembersLsb+:MemberW];
        win[t][w].state = WinDone;
        win[t][w].code = StMisuse;
        if (members != 0 && members <= NumTiles && (barrier >> 6) < NumSlices) begin
          win[t][w].state = WinPending;
          win[t][w].op = OpFinal;
          win[t][w].final_code = StUnsupported;
          if (range_built) begin
            win[t][w].op = OpBarrier;
            win[t][w].final_code = StIdle;
            if (barrier_exact[barrier]) begin
              win[t][w].final_code = barrier_arrive(t, w, barrier, members);
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void range_item(int unsigned t, int unsigned w, int unsigned d, span_t item);
    range_items[t][w].push_back(item);
    dom_live[d]++;
    if (dom_total(d) > DomainEntries) dom_over_last[d] = cycle;
    if (range_exact[d]) home_add(t * NumWindows + w, d, item);
  endfunction

  // RANGE_END on a window holding a range group; returns 1 for SLVERR
  function automatic bit range_end(int unsigned t, int unsigned w, logic [6:0] offset);
    if (offset != WinRangeEnd) return 1'b1;
    if (range_trace) $display("range [%0d] tile %0d window %0d end", cycle, t, w);
    if (range_exact[win[t][w].domain]) home_release(t * NumWindows + w);
    range_leave(t, w, 1'b1);
    win[t][w] = '{state: WinDone, code: StOk, poison: PoisonClear, op: OpNone, default: '0};
    return 1'b0;
  endfunction

  // STATUS values a pending range or barrier window may show besides PENDING
  function automatic void range_options(window_t state, ref logic [6:0] options[$]);
    case (state.final_code)
      StPending: ;
      StIdle: begin
        if (state.op == OpRange) begin
          options.push_back(status_value(StOk, 1'b0, 1'b1));
          options.push_back(status_value(StFull, 1'b0, 1'b0));
        end else begin
          options.push_back(status_value(StOk, 1'b0, 1'b0));
          options.push_back(status_value(StMisuse, 1'b0, 1'b0));
        end
      end
      StOk: options.push_back(status_value(StOk, 1'b0, state.op == OpRange));
      default: options.push_back(status_value(state.final_code, 1'b0, 1'b0));
    endcase
  endfunction

  // a pending range or barrier window seen complete
  function automatic void range_observe(int unsigned t, int unsigned w, logic [5:0] status);
    int unsigned d = win[t][w].domain;
    if (range_trace) $display("range [%0d] tile %0d window %0d seen %0h", cycle, t, w, status);
    if (win[t][w].op == OpBarrier) begin
      win[t][w].state = WinDone;
      win[t][w].code = status[3:0];
      win[t][w].op = OpNone;
      if (status[3:0] == StOk) barrier_releases_seen++;
      return;
    end
    if (status[3:0] == StFull) begin
      if (!range_exact[d] && !full_possible(t, w)) begin
        fail($sformatf("tile %0d window %0d range group in domain %0d answered FULL with room", t, w,
                       d));
      end
      range_full_seen++;
      range_leave(t, w, 1'b0);
      win[t][w].state = WinDone;
      win[t][w].code = StFull;
      win[t][w].op = OpNone;
      return;
    end
    range_grant_check(t, w, d);
    range_grants_seen++;
    win[t][w].state = WinHold;
    win[t][w].code = StOk;
    win[t][w].poison = PoisonClear;
  endfunction

  // no overlap with another tile's held range, and no overtaking of a certainly older group
  function automatic void range_grant_check(int unsigned t, int unsigned w, int unsigned d);
    for (int unsigned u = 0; u < range_tiles; u++) begin
      if (u == t) continue;
      for (int unsigned v = 0; v < range_windows; v++) begin
        bit older;
        if (!range_window(u, v) || win[u][v].domain != d) continue;
        older = win[u][v].state == WinPending && !range_exact[d] &&
            range_begin_cycle[u][v] + RangeSkew < range_begin_cycle[t][w] && !full_possible(u, v);
        if (win[u][v].state != WinHold && !older) continue;
        foreach (range_items[t][w][i]) begin
          if (win[u][v].state == WinPending && nested_seen(t, w, d, range_items[t][w][i])) continue;
          foreach (range_items[u][v][j]) begin
            if (spans_overlap(range_items[t][w][i], range_items[u][v][j])) begin
              fail($sformatf("tile %0d window %0d granted %s..%s in domain %0d while tile %0d window %0d %s %s..%s",
                             t, w, hex(range_items[t][w][i].base), hex(range_items[t][w][i].last),
                             d, u, v, win[u][v].state == WinHold ? "holds" : "waits since earlier on",
                             hex(range_items[u][v][j].base), hex(range_items[u][v][j].last)));
              return;
            end
          end
        end
      end
    end
  endfunction

  function automatic void range_tile_reset(int unsigned t);
    if (range_trace) $display("range [%0d] tile %0d reset", cycle, t);
    range_port_closed[t] = 1'b1;
    for (int unsigned w = 0; w < range_windows; w++) range_leave(t, w, 1'b1);
    if (!range_built) return;
    home_purge(t);
    barrier_purge(t);
  endfunction

  function automatic void range_reset_all();
    for (int unsigned t = 0; t < range_tiles; t++) begin
      for (int unsigned w = 0; w < range_windows; w++) begin
        range_items[t][w].delete();
        range_first_add[t][w] = 0;
        range_begin_cycle[t][w] = 0;
      end
      for (int unsigned d = 0; d < range_domains; d++) tile_dom_left[t][d] = 0;
    end
    for (int unsigned t = 0; t < range_tiles; t++) range_port_closed[t] = 1'b0;
    for (int unsigned id = 0; id < range_ids; id++) begin
      range_due[id] = Never;
      range_due_open[id] = 1'b0;
      range_limit[id] = 0;
      range_due_tile[id] = 0;
      home_state[id] = HomeNone;
      home_items[id].delete();
      home_discarded[id] = 0;
      home_count[id] = 0;
      home_age[id] = 0;
      home_domain[id] = 0;
    end
    for (int unsigned d = 0; d < range_domains; d++) begin
      home_members[d].delete();
      home_waiting[d].delete();
      home_block[d] = 1'b0;
      home_block_by_full[d] = 1'b0;
      dom_live[d] = 0;
      dom_lag[d].delete();
      dom_over_last[d] = 0;
    end
    for (int unsigned b = 0; b < range_barriers; b++) begin
      bar_members[b] = 0;
      bar_arrived[b].delete();
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      range_blocked_count[s] = 0;
      barrier_release_count[s] = 0;
    end
  endfunction

  // queries and settings for tests

  function automatic void set_range_exact(int unsigned d, bit exact);
    range_exact[d] = exact;
  endfunction

  function automatic void set_range_prompt(bit prompt);
    range_prompt = prompt;
  endfunction

  function automatic longint unsigned range_grant_bound(int unsigned t, int unsigned w,
                                                        output int unsigned limit);
    limit = range_limit[t * NumWindows + w];
    return range_due[t * NumWindows + w];
  endfunction

  function automatic void set_barrier_exact(int unsigned b, bit exact);
    barrier_exact[b] = exact;
  endfunction

  function automatic bit range_predicted_wait(int unsigned t, int unsigned w);
    return win[t][w].state == WinPending && win[t][w].op == OpRange &&
        win[t][w].final_code == StPending;
  endfunction

  function automatic logic [3:0] predicted_code(int unsigned t, int unsigned w);
    return win[t][w].final_code;
  endfunction

  function automatic int unsigned range_held_entries(int unsigned d);
    return home_entries(d, 1'b1);
  endfunction

  function automatic int unsigned expected_range_blocked(int unsigned slice);
    return range_blocked_count[slice];
  endfunction

  function automatic int unsigned expected_barrier_releases(int unsigned slice);
    return barrier_release_count[slice];
  endfunction

  initial begin
    if ($test$plusargs("range_unbuilt")) range_built = 1'b0;
    if ($test$plusargs("range_trace")) range_trace = 1'b1;
    for (int unsigned d = 0; d < range_domains; d++) range_exact[d] = 1'b0;
    for (int unsigned b = 0; b < range_barriers; b++) barrier_exact[b] = 1'b0;
  end
