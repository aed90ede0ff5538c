const
  TILE_COUNT: 3;
  NEXT_COUNT: 2;
  LOCK_COUNT: 2;
  WAY_COUNT: 1;
  ACQ_LIMIT: 4;
  RESET_LIMIT: 2;
  REQ_DEPTH: 4;
  FWD_DEPTH: 2;
  RSP_DEPTH: 2;
  HISTORY_DEPTH: 6;

  -- home grants TAIL on a REL from another register, as in the reference design
  REFERENCE_RULE: false;

type
  tile_t: scalarset(TILE_COUNT);
  next_t: scalarset(NEXT_COUNT);
  lock_t: scalarset(LOCK_COUNT);
  way_t: 0 .. WAY_COUNT - 1;

  reg_state_t: enum { FREE, WAITING, BACKOFF, HELD, RELEASING, ABANDONED };
  msg_kind_t: enum { ACQ, REL, FWD, GRANT, REL_DONE, NACK };

  -- lock is carried by ACQ and REL only, elsewhere it is a check field
  msg_t: record
    kind: msg_kind_t;
    src: tile_t;
    tag: next_t;
    lock: lock_t;
    succ_tile: tile_t;
    succ_tag: next_t;
    poison: boolean;
  end;

  req_chan_t: record
    count: 0 .. REQ_DEPTH;
    slot: array [0 .. REQ_DEPTH - 1] of msg_t;
  end;

  fwd_chan_t: record
    count: 0 .. FWD_DEPTH;
    slot: array [0 .. FWD_DEPTH - 1] of msg_t;
  end;

  rsp_chan_t: record
    count: 0 .. RSP_DEPTH;
    slot: array [0 .. RSP_DEPTH - 1] of msg_t;
  end;

  next_reg_t: record
    state: reg_state_t;
    lock: lock_t;
    succ_valid: boolean;
    succ_tile: tile_t;
    succ_tag: next_t;
    poison: boolean;
  end;

  way_entry_t: record
    valid: boolean;
    lock: lock_t;
    tail_valid: boolean;
    tail_tile: tile_t;
    tail_tag: next_t;
    poisoned: boolean;
  end;

  queue_node_t: record
    tile: tile_t;
    tag: next_t;
  end;

  history_t: record
    count: 0 .. HISTORY_DEPTH;
    slot: array [0 .. HISTORY_DEPTH - 1] of queue_node_t;
  end;

var
  poison_policy: boolean;
  next_reg: array [tile_t] of array [next_t] of next_reg_t;
  acq_left: 0 .. ACQ_LIMIT;
  reset_left: 0 .. RESET_LIMIT;
  table: array [way_t] of way_entry_t;

  -- one FIFO per (class, source, destination)
  req_chan: array [tile_t] of req_chan_t;
  fwd_chan: array [tile_t] of fwd_chan_t;
  home_rsp_chan: array [tile_t] of rsp_chan_t;
  tile_rsp_chan: array [tile_t] of array [tile_t] of rsp_chan_t;

  -- check state only
  accepted: array [lock_t] of history_t;
  poison_mark: array [lock_t] of boolean;

-- channels

procedure send_req(t: tile_t; m: msg_t);
begin
  assert req_chan[t].count < REQ_DEPTH "request channel overflow";
  req_chan[t].slot[req_chan[t].count] := m;
  req_chan[t].count := req_chan[t].count + 1;
end;

procedure send_fwd(t: tile_t; m: msg_t);
begin
  assert fwd_chan[t].count < FWD_DEPTH "forward channel overflow";
  fwd_chan[t].slot[fwd_chan[t].count] := m;
  fwd_chan[t].count := fwd_chan[t].count + 1;
end;

procedure push_rsp(var c: rsp_chan_t; m: msg_t);
begin
  assert c.count < RSP_DEPTH "response channel overflow";
  c.slot[c.count] := m;
  c.count := c.count + 1;
end;

procedure pop_req(t: tile_t);
begin
  for i: 0 .. REQ_DEPTH - 2 do
    if i + 1 < req_chan[t].count then
      req_chan[t].slot[i] := req_chan[t].slot[i + 1];
    end;
  end;
  req_chan[t].count := req_chan[t].count - 1;
  undefine req_chan[t].slot[req_chan[t].count];
end;

procedure pop_fwd(t: tile_t);
begin
  for i: 0 .. FWD_DEPTH - 2 do
    if i + 1 < fwd_chan[t].count then
      fwd_chan[t].slot[i] := fwd_chan[t].slot[i + 1];
    end;
  end;
  fwd_chan[t].count := fwd_chan[t].count - 1;
  undefine fwd_chan[t].slot[fwd_chan[t].count];
end;

procedure pop_rsp(var c: rsp_chan_t);
begin
  for i: 0 .. RSP_DEPTH - 2 do
    if i + 1 < c.count then
      c.slot[i] := c.slot[i + 1];
    end;
  end;
  c.count := c.count - 1;
  undefine c.slot[c.count];
end;

-- tile side

procedure free_reg(t: tile_t; n: next_t);
begin
  undefine next_reg[t][n];
  next_reg[t][n].state := FREE;
end;

procedure send_acq(t: tile_t; n: next_t);
var m: msg_t;
begin
  undefine m;
  m.kind := ACQ;
  m.src := t;
  m.tag := n;
  m.lock := next_reg[t][n].lock;
  send_req(t, m);
end;

-- successor known: GRANT goes tile to tile, else REL to the home
procedure release_reg(t: tile_t; n: next_t; poison: boolean);
var m: msg_t;
begin
  undefine m;
  m.lock := next_reg[t][n].lock;
  m.poison := poison;
  if next_reg[t][n].succ_valid then
    m.kind := GRANT;
    m.src := t;
    m.tag := next_reg[t][n].succ_tag;
    push_rsp(tile_rsp_chan[t][next_reg[t][n].succ_tile], m);
    free_reg(t, n);
  else
    m.kind := REL;
    m.src := t;
    m.tag := n;
    send_req(t, m);
    next_reg[t][n].state := RELEASING;
    next_reg[t][n].poison := poison;
  end;
end;

procedure check_grant_order(t: tile_t; n: next_t; m: msg_t);
var l: lock_t;
begin
  l := next_reg[t][n].lock;
  assert m.lock = l "grant for another lock";
  assert accepted[l].count > 0 "grant with no accepted acquire";
  assert accepted[l].slot[0].tile = t & accepted[l].slot[0].tag = n
    "grant order differs from acceptance order";
  for i: 0 .. HISTORY_DEPTH - 2 do
    if i + 1 < accepted[l].count then
      accepted[l].slot[i] := accepted[l].slot[i + 1];
    end;
  end;
  accepted[l].count := accepted[l].count - 1;
  undefine accepted[l].slot[accepted[l].count];
  assert m.poison = poison_mark[l] "grant poison differs from the lock's mark";
end;

procedure tile_receive_grant(t: tile_t; m: msg_t);
var n: next_t;
    poison: boolean;
begin
  n := m.tag;
  switch next_reg[t][n].state
  case WAITING:
    check_grant_order(t, n, m);
    next_reg[t][n].state := HELD;
    next_reg[t][n].poison := m.poison;
  case ABANDONED:
    cover "GRANT passed on by an ABANDONED register, release policy" !poison_policy;
    cover "GRANT passed on by an ABANDONED register, poison policy" poison_policy;
    check_grant_order(t, n, m);
    poison := m.poison | poison_policy;
    if poison_policy then
      poison_mark[next_reg[t][n].lock] := true;
    end;
    release_reg(t, n, poison);
  else
    error "GRANT in unexpected state";
  end;
end;

procedure tile_receive_fwd(t: tile_t; m: msg_t);
var n: next_t;
    g: msg_t;
begin
  n := m.tag;
  assert next_reg[t][n].state != FREE & next_reg[t][n].state != BACKOFF
    "FWD in unexpected state";
  assert m.lock = next_reg[t][n].lock "FWD for another lock";
  assert m.succ_tile != t "FWD names a register of the receiving tile";
  switch next_reg[t][n].state
  case WAITING, HELD, ABANDONED:
    cover "FWD ahead of GRANT" next_reg[t][n].state = WAITING;
    cover "FWD to an ABANDONED register" next_reg[t][n].state = ABANDONED;
    assert !next_reg[t][n].succ_valid "second FWD to one register";
    next_reg[t][n].succ_valid := true;
    next_reg[t][n].succ_tile := m.succ_tile;
    next_reg[t][n].succ_tag := m.succ_tag;
  case RELEASING:
    cover "FWD overtakes REL, releaser grants" true;
    undefine g;
    g.kind := GRANT;
    g.src := t;
    g.tag := m.succ_tag;
    g.lock := m.lock;
    g.poison := next_reg[t][n].poison;
    push_rsp(tile_rsp_chan[t][m.succ_tile], g);
    free_reg(t, n);
  else
    error "FWD in unexpected state";
  end;
end;

procedure tile_receive_home(t: tile_t; m: msg_t);
var n: next_t;
begin
  n := m.tag;
  switch m.kind
  case GRANT:
    tile_receive_grant(t, m);
  case REL_DONE:
    assert next_reg[t][n].state = RELEASING "REL_DONE in unexpected state";
    assert m.lock = next_reg[t][n].lock "REL_DONE for another lock";
    free_reg(t, n);
  case NACK:
    switch next_reg[t][n].state
    case WAITING:
      assert m.lock = next_reg[t][n].lock "NACK for another lock";
      next_reg[t][n].state := BACKOFF;
    case ABANDONED:
      assert m.lock = next_reg[t][n].lock "NACK for another lock";
      cover "NACK frees an ABANDONED register" true;
      free_reg(t, n);
    else
      error "NACK in unexpected state";
    end;
  else
    error "unexpected message kind at tile";
  end;
end;

-- home side

function way_of(l: lock_t): way_t;
begin
  for w: way_t do
    if table[w].valid & table[w].lock = l then
      return w;
    end;
  end;
  return 0;
end;

function hit(l: lock_t): boolean;
begin
  return exists w: way_t do table[w].valid & table[w].lock = l end;
end;

procedure accept(l: lock_t; t: tile_t; n: next_t);
begin
  assert accepted[l].count < HISTORY_DEPTH "history overflow";
  accepted[l].slot[accepted[l].count].tile := t;
  accepted[l].slot[accepted[l].count].tag := n;
  accepted[l].count := accepted[l].count + 1;
end;

procedure home_rsp(kind: msg_kind_t; t: tile_t; n: next_t; l: lock_t; poison: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := kind;
  m.tag := n;
  m.lock := l;
  if kind = GRANT then
    m.poison := poison;
  end;
  push_rsp(home_rsp_chan[t], m);
end;

procedure allocate(w: way_t; l: lock_t; t: tile_t; n: next_t);
begin
  undefine table[w];
  table[w].valid := true;
  table[w].lock := l;
  table[w].tail_valid := true;
  table[w].tail_tile := t;
  table[w].tail_tag := n;
  table[w].poisoned := false;
  accept(l, t, n);
  home_rsp(GRANT, t, n, l, false);
end;

procedure home_acq(m: msg_t);
var w: way_t;
    f: msg_t;
    placed: boolean;
begin
  if hit(m.lock) then
    w := way_of(m.lock);
    if table[w].tail_valid then
      undefine f;
      f.kind := FWD;
      f.tag := table[w].tail_tag;
      f.lock := m.lock;
      f.succ_tile := m.src;
      f.succ_tag := m.tag;
      send_fwd(table[w].tail_tile, f);
    else
      assert table[w].poisoned "kept entry without poison";
      cover "kept poisoned entry granted" true;
      home_rsp(GRANT, m.src, m.tag, m.lock, true);
      table[w].poisoned := false;
    end;
    table[w].tail_valid := true;
    table[w].tail_tile := m.src;
    table[w].tail_tag := m.tag;
    accept(m.lock, m.src, m.tag);
  else
    placed := false;
    for v: way_t do
      if !placed & !table[v].valid then
        allocate(v, m.lock, m.src, m.tag);
        placed := true;
      end;
    end;

    -- evict a kept poisoned entry only when the set is full, the mark is lost
    for v: way_t do
      if !placed & !table[v].tail_valid then
        assert table[v].poisoned "kept entry without poison";
        cover "kept poisoned entry evicted" true;
        poison_mark[table[v].lock] := false;
        allocate(v, m.lock, m.src, m.tag);
        placed := true;
      end;
    end;

    if !placed then
      cover "ACQ NACKed" true;
      home_rsp(NACK, m.src, m.tag, m.lock, false);
    end;
  end;
end;

procedure home_rel(m: msg_t);
var w: way_t;
begin
  if hit(m.lock) then
    w := way_of(m.lock);
    if table[w].tail_valid & table[w].tail_tile = m.src & table[w].tail_tag = m.tag then
      if m.poison then
        undefine table[w].tail_tile;
        undefine table[w].tail_tag;
        table[w].tail_valid := false;
        table[w].poisoned := true;
      else
        undefine table[w];
        table[w].valid := false;
      end;
      home_rsp(REL_DONE, m.src, m.tag, m.lock, false);
    else
      cover "REL from a register that is not TAIL dropped" true;
      if REFERENCE_RULE & table[w].tail_valid then
        home_rsp(GRANT, table[w].tail_tile, table[w].tail_tag, m.lock, m.poison);
      end;
    end;
  else
    cover "REL for an absent lock dropped" true;
  end;
end;

-- check functions

function rel_done_to(t: tile_t; n: next_t): boolean;
begin
  return exists i: 0 .. RSP_DEPTH - 1 do
    i < home_rsp_chan[t].count & home_rsp_chan[t].slot[i].kind = REL_DONE &
    home_rsp_chan[t].slot[i].tag = n
  end;
end;

function grants_in_flight(l: lock_t): 0 .. 32;
var count: 0 .. 32;
begin
  count := 0;
  for t: tile_t do
    for i: 0 .. RSP_DEPTH - 1 do
      if i < home_rsp_chan[t].count & home_rsp_chan[t].slot[i].kind = GRANT &
         home_rsp_chan[t].slot[i].lock = l then
        count := count + 1;
      end;
      for s: tile_t do
        if i < tile_rsp_chan[s][t].count & tile_rsp_chan[s][t].slot[i].lock = l then
          count := count + 1;
        end;
      end;
    end;
  end;
  return count;
end;

-- a RELEASING register owns the token until its REL is accepted
function tokens(l: lock_t): 0 .. 32;
var count: 0 .. 32;
begin
  count := grants_in_flight(l);
  for t: tile_t do
    for n: next_t do
      if next_reg[t][n].state = HELD & next_reg[t][n].lock = l then
        count := count + 1;
      end;
      if next_reg[t][n].state = RELEASING & next_reg[t][n].lock = l & !rel_done_to(t, n) then
        count := count + 1;
      end;
    end;
  end;
  if !hit(l) then
    count := count + 1;
  elsif !table[way_of(l)].tail_valid then
    count := count + 1;
  end;
  return count;
end;

function quiescent(): boolean;
begin
  return (forall t: tile_t do
            req_chan[t].count = 0 & fwd_chan[t].count = 0 & home_rsp_chan[t].count = 0 &
            (forall s: tile_t do tile_rsp_chan[s][t].count = 0 end) &
            (forall n: next_t do next_reg[t][n].state = FREE end)
          end);
end;

-- start

ruleset policy: boolean do
  startstate "reset"
  begin
    poison_policy := policy;
    acq_left := ACQ_LIMIT;
    reset_left := RESET_LIMIT;
    for t: tile_t do
      for n: next_t do
        free_reg(t, n);
      end;
      undefine req_chan[t];
      req_chan[t].count := 0;
      undefine fwd_chan[t];
      fwd_chan[t].count := 0;
      undefine home_rsp_chan[t];
      home_rsp_chan[t].count := 0;
      for s: tile_t do
        undefine tile_rsp_chan[s][t];
        tile_rsp_chan[s][t].count := 0;
      end;
    end;
    for w: way_t do
      undefine table[w];
      table[w].valid := false;
    end;
    for l: lock_t do
      undefine accepted[l];
      accepted[l].count := 0;
      poison_mark[l] := false;
    end;
  end;
end;

-- software

-- DUP_LOCK refusal, with BACKOFF counted as waiting
ruleset t: tile_t; n: next_t; l: lock_t do
  rule "LOCK_ACQ"
    next_reg[t][n].state = FREE & acq_left > 0 &
    !(exists k: next_t do
        next_reg[t][k].state != FREE & next_reg[t][k].state != RELEASING &
        next_reg[t][k].lock = l
      end)
  ==>
  begin
    cover "register reused while its REL is in flight"
      exists i: 0 .. REQ_DEPTH - 1 do
        i < req_chan[t].count & req_chan[t].slot[i].kind = REL & req_chan[t].slot[i].tag = n
      end;
    next_reg[t][n].state := WAITING;
    next_reg[t][n].lock := l;
    next_reg[t][n].succ_valid := false;
    acq_left := acq_left - 1;
    send_acq(t, n);
  end;
end;

ruleset t: tile_t; n: next_t; clear_poison: boolean do
  rule "LOCK_REL"
    next_reg[t][n].state = HELD & (!clear_poison | next_reg[t][n].poison)
  ==>
  begin
    if clear_poison then
      cover "poisoned lock released with clear-poison" true;
      poison_mark[next_reg[t][n].lock] := false;
    end;
    release_reg(t, n, next_reg[t][n].poison & !clear_poison);
  end;
end;

ruleset t: tile_t; n: next_t do
  rule "backoff ends"
    next_reg[t][n].state = BACKOFF
  ==>
  begin
    cover "ACQ resent after backoff" true;
    next_reg[t][n].state := WAITING;
    send_acq(t, n);
  end;
end;

-- tile reset, recovery sequence of the NEXT registers

ruleset t: tile_t do
  rule "tile reset"
    reset_left > 0
  ==>
  var poison: boolean;
  begin
    reset_left := reset_left - 1;
    for n: next_t do
      switch next_reg[t][n].state
      case HELD:
        cover "reset while HELD, release policy" !poison_policy;
        cover "reset while HELD, poison policy" poison_policy;
        poison := next_reg[t][n].poison | poison_policy;
        if poison_policy then
          poison_mark[next_reg[t][n].lock] := true;
        end;
        release_reg(t, n, poison);
      case WAITING:
        next_reg[t][n].state := ABANDONED;
      case BACKOFF:
        cover "reset while BACKOFF" true;
        free_reg(t, n);
      case RELEASING:
        cover "reset while RELEASING" true;
      case ABANDONED:
        cover "reset while ABANDONED" true;
      else
      end;
    end;
  end;
end;

-- delivery, head of each FIFO

ruleset t: tile_t do
  rule "home takes request"
    req_chan[t].count > 0
  ==>
  var m: msg_t;
  begin
    m := req_chan[t].slot[0];
    pop_req(t);
    switch m.kind
    case ACQ:
      home_acq(m);
    case REL:
      home_rel(m);
    else
      error "unexpected message kind at home";
    end;
  end;

  rule "tile takes forward"
    fwd_chan[t].count > 0
  ==>
  var m: msg_t;
  begin
    m := fwd_chan[t].slot[0];
    pop_fwd(t);
    tile_receive_fwd(t, m);
  end;

  rule "tile takes home response"
    home_rsp_chan[t].count > 0
  ==>
  var m: msg_t;
  begin
    m := home_rsp_chan[t].slot[0];
    pop_rsp(home_rsp_chan[t]);
    tile_receive_home(t, m);
  end;
end;

ruleset s: tile_t; t: tile_t do
  rule "tile takes handoff grant"
    tile_rsp_chan[s][t].count > 0
  ==>
  var m: msg_t;
  begin
    m := tile_rsp_chan[s][t].slot[0];
    pop_rsp(tile_rsp_chan[s][t]);
    assert m.kind = GRANT "tile to tile message other than GRANT";
    tile_receive_grant(t, m);
  end;
end;

rule "quiescent"
  quiescent()
==>
begin
end;

-- properties

invariant "mutual exclusion"
  forall l: lock_t do
    forall t: tile_t do forall n: next_t do
      forall u: tile_t do forall k: next_t do
        (next_reg[t][n].state = HELD & next_reg[u][k].state = HELD &
         next_reg[t][n].lock = l & next_reg[u][k].lock = l)
        -> (t = u & n = k)
      end end
    end end
  end;

invariant "exactly one token per lock"
  forall l: lock_t do tokens(l) = 1 end;

invariant "TAIL names a live register"
  forall w: way_t do
    (table[w].valid & table[w].tail_valid) ->
    (next_reg[table[w].tail_tile][table[w].tail_tag].state != FREE &
     next_reg[table[w].tail_tile][table[w].tail_tag].state != BACKOFF &
     next_reg[table[w].tail_tile][table[w].tail_tag].lock = table[w].lock)
  end;

invariant "kept entry carries the mark"
  forall w: way_t do
    (table[w].valid & !table[w].tail_valid) -> (table[w].poisoned & poison_mark[table[w].lock])
  end;

invariant "quiescent state is clean"
  quiescent() ->
  forall l: lock_t do accepted[l].count = 0 end;

liveness "every lock can become free"
  quiescent();
