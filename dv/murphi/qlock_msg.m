const
  TILE_COUNT: 3;
  NEXT_COUNT: 2;
  LOCK_COUNT: 2;
  WAY_COUNT: 1;
  ACQ_LIMIT: 3;
  RESET_LIMIT: 2;
  REQ_DEPTH: 4;
  FWD_DEPTH: 3;
  RSP_DEPTH: 2;
  ORDER_DEPTH: 6;
  GROUP_LIMIT: 6;

  -- false leaves only exclusive acquires, the protocol of release 1.0
  SHARED_MODE: true;

  -- home grants TAIL on a REL from another register, as in the reference design
  REFERENCE_RULE: false;

  -- planted faults, each set to true only in a build copy
  EVICT_BUSY_ENTRY: false;
  READER_REL_NO_POISON: false;
  READER_GRANTS_WRITER: false;
  EARLY_DRAIN_GRANT: false;

type
  tile_t: scalarset(TILE_COUNT);
  next_t: scalarset(NEXT_COUNT);
  lock_t: scalarset(LOCK_COUNT);
  way_t: 0 .. WAY_COUNT - 1;
  group_count_t: -GROUP_LIMIT .. GROUP_LIMIT;
  group_size_t: 0 .. GROUP_LIMIT;

  mode_t: enum { WRITER, READER };
  reg_state_t: enum { FREE, WAITING, BACKOFF, HELD, RELEASING, ABANDONED, ACTIVATING };
  msg_kind_t: enum { ACQ, REL, ACTIVE, FWD, COUNT, GRANT, REL_DONE, NACK, ACTIVE_ACK };

  -- lock is a check field on the forward and response classes
  msg_t: record
    kind: msg_kind_t;
    src: tile_t;
    tag: next_t;
    lock: lock_t;
    mode: mode_t;
    has_succ: boolean;
    succ_tile: tile_t;
    succ_tag: next_t;
    succ_mode: mode_t;
    link_only: boolean;
    open: boolean;
    size: group_size_t;
    drain_tile: tile_t;
    drain_tag: next_t;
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

  -- succ_tile, succ_tag and succ_mode are kept only while a GRANT is owed to the successor
  next_reg_t: record
    state: reg_state_t;
    lock: lock_t;
    mode: mode_t;
    succ_valid: boolean;
    grant_owed: boolean;
    succ_tile: tile_t;
    succ_tag: next_t;
    succ_mode: mode_t;
    poison: boolean;
    count_valid: boolean;
    count_size: group_size_t;
    count_tile: tile_t;
    count_tag: next_t;
  end;

  way_entry_t: record
    valid: boolean;
    lock: lock_t;
    tail_valid: boolean;
    tail_tile: tile_t;
    tail_tag: next_t;
    tail_mode: mode_t;
    poisoned: boolean;
    readers: group_count_t;
    known_active: boolean;
    drain_valid: boolean;
    drain_tile: tile_t;
    drain_tag: next_t;
    leader_valid: boolean;
    group_size: group_size_t;
    closures: 0 .. TILE_COUNT * NEXT_COUNT;
    leader_tile: tile_t;
    leader_tag: next_t;
  end;

  queue_node_t: record
    tile: tile_t;
    tag: next_t;
  end;

  order_t: record
    count: 0 .. ORDER_DEPTH;
    slot: array [0 .. ORDER_DEPTH - 1] of queue_node_t;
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
  order: array [lock_t] of order_t;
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

-- acceptance order, kept until each register releases

procedure accept(l: lock_t; t: tile_t; n: next_t);
begin
  assert order[l].count < ORDER_DEPTH "order record overflow";
  order[l].slot[order[l].count].tile := t;
  order[l].slot[order[l].count].tag := n;
  order[l].count := order[l].count + 1;
end;

function order_index(l: lock_t; t: tile_t; n: next_t): 0 .. ORDER_DEPTH;
begin
  for i: 0 .. ORDER_DEPTH - 1 do
    if i < order[l].count & order[l].slot[i].tile = t & order[l].slot[i].tag = n then
      return i;
    end;
  end;
  return ORDER_DEPTH;
end;

procedure forget(l: lock_t; t: tile_t; n: next_t);
var k: 0 .. ORDER_DEPTH;
begin
  k := order_index(l, t, n);
  assert k < ORDER_DEPTH "release with no accepted acquire";
  for i: 0 .. ORDER_DEPTH - 2 do
    if k <= i & i + 1 < order[l].count then
      order[l].slot[i] := order[l].slot[i + 1];
    end;
  end;
  order[l].count := order[l].count - 1;
  undefine order[l].slot[order[l].count];
end;

function record_mode(l: lock_t; i: 0 .. ORDER_DEPTH - 1): mode_t;
begin
  return next_reg[order[l].slot[i].tile][order[l].slot[i].tag].mode;
end;

-- a writer must be first, a reader may pass only readers of its own group
procedure check_grant(t: tile_t; n: next_t; m: msg_t);
var l: lock_t;
    k: 0 .. ORDER_DEPTH;
begin
  l := next_reg[t][n].lock;
  assert m.lock = l "grant for another lock";
  k := order_index(l, t, n);
  assert k < ORDER_DEPTH "grant with no accepted acquire";
  if next_reg[t][n].mode = WRITER then
    assert k = 0 "grant order differs from acceptance order";
  else
    for i: 0 .. ORDER_DEPTH - 1 do
      if i < k then
        assert record_mode(l, i) = READER "grant order differs from acceptance order";
      end;
    end;
  end;
  assert m.poison = poison_mark[l] "grant poison differs from the lock's mark";
end;

-- tile side

procedure free_reg(t: tile_t; n: next_t);
begin
  undefine next_reg[t][n];
  next_reg[t][n].state := FREE;
end;

procedure clear_succ(t: tile_t; n: next_t);
begin
  undefine next_reg[t][n].succ_tile;
  undefine next_reg[t][n].succ_tag;
  undefine next_reg[t][n].succ_mode;
  next_reg[t][n].grant_owed := false;
end;

procedure send_grant(s: tile_t; t: tile_t; n: next_t; l: lock_t; poison: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := GRANT;
  m.src := s;
  m.tag := n;
  m.lock := l;
  m.poison := poison;
  push_rsp(tile_rsp_chan[s][t], m);
end;

procedure send_acq(t: tile_t; n: next_t);
var m: msg_t;
begin
  undefine m;
  m.kind := ACQ;
  m.src := t;
  m.tag := n;
  m.lock := next_reg[t][n].lock;
  m.mode := next_reg[t][n].mode;
  send_req(t, m);
end;

procedure send_rel(t: tile_t; n: next_t; has_succ: boolean; poison: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := REL;
  m.src := t;
  m.tag := n;
  m.lock := next_reg[t][n].lock;
  m.mode := next_reg[t][n].mode;
  if m.mode = READER then
    m.has_succ := has_succ;
  end;
  m.poison := poison;
  send_req(t, m);
end;

procedure send_active(t: tile_t; n: next_t; open: boolean; poison: boolean);
var m: msg_t;
begin
  undefine m;
  m.kind := ACTIVE;
  m.src := t;
  m.tag := n;
  m.lock := next_reg[t][n].lock;
  m.open := open;
  if !open then
    m.size := next_reg[t][n].count_size;
    m.drain_tile := next_reg[t][n].count_tile;
    m.drain_tag := next_reg[t][n].count_tag;
  end;
  m.poison := poison;
  send_req(t, m);
end;

procedure enter_activating(t: tile_t; n: next_t; poison: boolean);
var l: lock_t;
begin
  l := next_reg[t][n].lock;
  undefine next_reg[t][n];
  next_reg[t][n].state := ACTIVATING;
  next_reg[t][n].lock := l;
  next_reg[t][n].mode := WRITER;
  next_reg[t][n].poison := poison;
  next_reg[t][n].count_valid := false;
end;

-- writer: GRANT to a known successor, then ACTIVE for a reader, else REL to the home
procedure release_writer(t: tile_t; n: next_t; poison: boolean);
var l: lock_t;
begin
  l := next_reg[t][n].lock;
  forget(l, t, n);
  if next_reg[t][n].succ_valid then
    send_grant(t, next_reg[t][n].succ_tile, next_reg[t][n].succ_tag, l, poison);
    if next_reg[t][n].succ_mode = READER then
      if next_reg[t][n].count_valid then
        cover "parked COUNT sent on as ACTIVE(k, W)" true;
        send_active(t, n, false, poison);
        free_reg(t, n);
      else
        send_active(t, n, true, poison);
        enter_activating(t, n, poison);
      end;
    else
      free_reg(t, n);
    end;
  else
    send_rel(t, n, false, poison);
    next_reg[t][n].state := RELEASING;
    next_reg[t][n].poison := poison;
    next_reg[t][n].succ_valid := false;
    clear_succ(t, n);
  end;
end;

procedure pass_reader_grant(t: tile_t; n: next_t);
begin
  if next_reg[t][n].grant_owed then
    send_grant(t, next_reg[t][n].succ_tile, next_reg[t][n].succ_tag,
               next_reg[t][n].lock, next_reg[t][n].poison);
    clear_succ(t, n);
  end;
end;

-- every reader release goes to the home, with the poison of the reader's grant
procedure release_reader(t: tile_t; n: next_t);
var poison: boolean;
begin
  forget(next_reg[t][n].lock, t, n);
  assert !next_reg[t][n].grant_owed "reader releases with a GRANT still owed";
  poison := next_reg[t][n].poison & !READER_REL_NO_POISON;
  send_rel(t, n, next_reg[t][n].succ_valid, poison);
  if next_reg[t][n].succ_valid then
    free_reg(t, n);
  else
    next_reg[t][n].state := RELEASING;
  end;
end;

-- a reader owes a GRANT only to a reader named by a FWD that is not link-only
procedure record_succ(t: tile_t; n: next_t; m: msg_t);
begin
  next_reg[t][n].succ_valid := true;
  if next_reg[t][n].mode = WRITER |
     (!m.link_only & (m.succ_mode = READER | READER_GRANTS_WRITER)) then
    next_reg[t][n].grant_owed := true;
    next_reg[t][n].succ_tile := m.succ_tile;
    next_reg[t][n].succ_tag := m.succ_tag;
    next_reg[t][n].succ_mode := m.succ_mode;
  else
    clear_succ(t, n);
  end;
end;

procedure tile_receive_grant(t: tile_t; m: msg_t);
var n: next_t;
    poison: boolean;
begin
  n := m.tag;
  switch next_reg[t][n].state
  case WAITING:
    check_grant(t, n, m);
    next_reg[t][n].state := HELD;
    next_reg[t][n].poison := m.poison;
    if next_reg[t][n].mode = READER then
      cover "reader passes GRANT on its own GRANT" next_reg[t][n].grant_owed;
      pass_reader_grant(t, n);
    end;
  case ABANDONED:
    check_grant(t, n, m);
    if next_reg[t][n].mode = WRITER then
      cover "GRANT passed on by an ABANDONED register, release policy" !poison_policy;
      cover "GRANT passed on by an ABANDONED register, poison policy" poison_policy;
      poison := m.poison | poison_policy;
      if poison_policy then
        poison_mark[next_reg[t][n].lock] := true;
      end;
      release_writer(t, n, poison);
    else
      cover "GRANT passed on by an ABANDONED reader" true;
      next_reg[t][n].poison := m.poison;
      pass_reader_grant(t, n);
      release_reader(t, n);
    end;
  else
    error "GRANT in unexpected state";
  end;
end;

procedure tile_receive_fwd(t: tile_t; m: msg_t);
var n: next_t;
    l: lock_t;
begin
  n := m.tag;
  l := next_reg[t][n].lock;
  assert next_reg[t][n].state != FREE & next_reg[t][n].state != BACKOFF &
         next_reg[t][n].state != ACTIVATING "FWD in unexpected state";
  assert m.lock = l "FWD for another lock";
  assert m.succ_tile != t "FWD names a register of the receiving tile";
  assert next_reg[t][n].mode = READER | !m.link_only "link-only FWD to a writer";
  switch next_reg[t][n].state
  case WAITING, HELD, ABANDONED:
    cover "FWD ahead of GRANT" next_reg[t][n].state = WAITING;
    cover "FWD to an ABANDONED register" next_reg[t][n].state = ABANDONED;
    cover "link-only FWD to a reader" m.link_only;
    cover "FWD to a reader names a writer" !m.link_only & m.succ_mode = WRITER;
    assert !next_reg[t][n].succ_valid "second FWD to one register";
    record_succ(t, n, m);
    if next_reg[t][n].state = HELD & next_reg[t][n].mode = READER then
      cover "reader passes GRANT on a FWD while HELD" next_reg[t][n].grant_owed;
      pass_reader_grant(t, n);
    end;
  case RELEASING:
    if next_reg[t][n].mode = WRITER then
      cover "FWD overtakes REL, releaser grants" true;
      send_grant(t, m.succ_tile, m.succ_tag, l, next_reg[t][n].poison);
      if m.succ_mode = READER then
        cover "releasing writer grants a reader" true;
        send_active(t, n, true, next_reg[t][n].poison);
        enter_activating(t, n, next_reg[t][n].poison);
      else
        free_reg(t, n);
      end;
    else
      record_succ(t, n, m);
      cover "releasing reader grants a reader on a FWD" next_reg[t][n].grant_owed;
      pass_reader_grant(t, n);
      free_reg(t, n);
    end;
  else
    error "FWD in unexpected state";
  end;
end;

procedure tile_receive_count(t: tile_t; m: msg_t);
var n: next_t;
begin
  n := m.tag;
  assert next_reg[t][n].state != FREE & next_reg[t][n].state != BACKOFF "COUNT in unexpected state";
  assert m.lock = next_reg[t][n].lock "COUNT for another lock";
  assert next_reg[t][n].mode = WRITER "COUNT to a reader";
  switch next_reg[t][n].state
  case WAITING, HELD, ABANDONED:
    cover "COUNT parked in WAITING" next_reg[t][n].state = WAITING;
    cover "COUNT parked in HELD" next_reg[t][n].state = HELD;
    cover "COUNT parked in ABANDONED" next_reg[t][n].state = ABANDONED;
    assert next_reg[t][n].succ_valid & next_reg[t][n].succ_mode = READER
      "COUNT ahead of the FWD of its group";
    assert !next_reg[t][n].count_valid "second COUNT to one register";
    next_reg[t][n].count_valid := true;
    next_reg[t][n].count_size := m.size;
    next_reg[t][n].count_tile := m.drain_tile;
    next_reg[t][n].count_tag := m.drain_tag;
  case ACTIVATING:
    cover "COUNT answers ACTIVE(open)" true;
    next_reg[t][n].count_size := m.size;
    next_reg[t][n].count_tile := m.drain_tile;
    next_reg[t][n].count_tag := m.drain_tag;
    send_active(t, n, false, next_reg[t][n].poison);
    free_reg(t, n);
  else
    error "COUNT in unexpected state";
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
  case ACTIVE_ACK:
    assert next_reg[t][n].state = ACTIVATING "ACTIVE_ACK in unexpected state";
    assert m.lock = next_reg[t][n].lock "ACTIVE_ACK for another lock";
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

function idle(w: way_t): boolean;
begin
  return !table[w].tail_valid & table[w].readers = 0 & !table[w].known_active &
         !table[w].drain_valid & !table[w].leader_valid & table[w].closures = 0;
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

procedure home_fwd(w: way_t; t: tile_t; n: next_t; mode: mode_t; link_only: boolean);
var f: msg_t;
begin
  undefine f;
  f.kind := FWD;
  f.tag := table[w].tail_tag;
  f.lock := table[w].lock;
  f.succ_tile := t;
  f.succ_tag := n;
  f.succ_mode := mode;
  f.link_only := link_only;
  send_fwd(table[w].tail_tile, f);
end;

procedure home_count(w: way_t; t: tile_t; n: next_t);
var f: msg_t;
begin
  undefine f;
  f.kind := COUNT;
  f.tag := table[w].leader_tag;
  f.lock := table[w].lock;
  f.size := table[w].group_size;
  f.drain_tile := t;
  f.drain_tag := n;
  send_fwd(table[w].leader_tile, f);
end;

procedure set_tail(w: way_t; t: tile_t; n: next_t; mode: mode_t);
begin
  table[w].tail_valid := true;
  table[w].tail_tile := t;
  table[w].tail_tag := n;
  table[w].tail_mode := mode;
end;

procedure clear_tail(w: way_t);
begin
  table[w].tail_valid := false;
  undefine table[w].tail_tile;
  undefine table[w].tail_tag;
  undefine table[w].tail_mode;
end;

procedure clear_leader(w: way_t);
begin
  table[w].leader_valid := false;
  table[w].group_size := 0;
  undefine table[w].leader_tile;
  undefine table[w].leader_tag;
end;

procedure clear_drain(w: way_t);
begin
  table[w].drain_valid := false;
  undefine table[w].drain_tile;
  undefine table[w].drain_tag;
end;

procedure free_entry(w: way_t);
begin
  undefine table[w];
  table[w].valid := false;
end;

procedure allocate(w: way_t; l: lock_t; t: tile_t; n: next_t; mode: mode_t);
begin
  undefine table[w];
  table[w].valid := true;
  table[w].lock := l;
  set_tail(w, t, n, mode);
  table[w].poisoned := false;
  table[w].known_active := mode = READER;
  if mode = READER then
    table[w].readers := 1;
  else
    table[w].readers := 0;
  end;
  clear_drain(w);
  clear_leader(w);
  table[w].closures := 0;
  accept(l, t, n);
  home_rsp(GRANT, t, n, l, false);
end;

-- rule 7, run after every change of the reader count
procedure settle(w: way_t);
begin
  if (table[w].known_active | EARLY_DRAIN_GRANT) & table[w].readers = 0 then
    if table[w].drain_valid then
      cover "drain writer granted by the home" true;
      home_rsp(GRANT, table[w].drain_tile, table[w].drain_tag, table[w].lock, table[w].poisoned);
      table[w].poisoned := false;
      table[w].known_active := false;
      clear_drain(w);
    elsif table[w].known_active then
      assert !table[w].tail_valid & !table[w].leader_valid & table[w].closures = 0
        "group drained with a queue behind it";
      table[w].known_active := false;
      if table[w].poisoned then
        cover "poisoned entry kept after its last reader" true;
      else
        free_entry(w);
      end;
    end;
  end;
end;

procedure home_acq_writer(w: way_t; m: msg_t);
begin
  if table[w].tail_valid & table[w].tail_mode = WRITER then
    assert !table[w].leader_valid "waiting group behind a writer TAIL";
    home_fwd(w, m.src, m.tag, WRITER, false);
  elsif table[w].leader_valid then
    cover "writer closes a waiting group" true;
    cover "writer closes a waiting group with TAIL empty" !table[w].tail_valid;
    cover "writer closes a waiting group of size 0" table[w].group_size = 0;
    if table[w].tail_valid then
      home_fwd(w, m.src, m.tag, WRITER, false);
    end;
    home_count(w, m.src, m.tag);
    clear_leader(w);
    table[w].closures := table[w].closures + 1;
    if EARLY_DRAIN_GRANT & !table[w].known_active & !table[w].drain_valid then
      table[w].drain_valid := true;
      table[w].drain_tile := m.src;
      table[w].drain_tag := m.tag;
    end;
  elsif table[w].known_active & !table[w].drain_valid then
    cover "writer queues behind the known-active group" true;
    if table[w].tail_valid then
      home_fwd(w, m.src, m.tag, WRITER, true);
    end;
    table[w].drain_valid := true;
    table[w].drain_tile := m.src;
    table[w].drain_tag := m.tag;
  else
    assert idle(w) & table[w].poisoned "writer ACQ finds a busy entry with no TAIL";
    cover "kept poisoned entry granted" true;
    home_rsp(GRANT, m.src, m.tag, m.lock, true);
    table[w].poisoned := false;
  end;
  set_tail(w, m.src, m.tag, WRITER);
  accept(m.lock, m.src, m.tag);
  if EARLY_DRAIN_GRANT then
    settle(w);
  end;
end;

procedure home_acq_reader(w: way_t; m: msg_t);
begin
  if table[w].tail_valid & table[w].tail_mode = WRITER then
    assert !table[w].leader_valid "waiting group behind a writer TAIL";
    cover "reader opens a waiting group" true;
    home_fwd(w, m.src, m.tag, READER, false);
    table[w].leader_valid := true;
    table[w].group_size := 1;
    table[w].leader_tile := table[w].tail_tile;
    table[w].leader_tag := table[w].tail_tag;
  elsif table[w].leader_valid then
    cover "reader joins a waiting group of size 0" table[w].group_size = 0;
    if table[w].tail_valid then
      cover "reader joins a waiting group" true;
      home_fwd(w, m.src, m.tag, READER, false);
    else
      cover "reader granted by the home into a group not yet known active" true;
      home_rsp(GRANT, m.src, m.tag, m.lock, table[w].poisoned);
    end;
    table[w].group_size := table[w].group_size + 1;
  elsif table[w].known_active & !table[w].drain_valid then
    cover "reader joins the known-active group" true;
    if table[w].tail_valid then
      home_fwd(w, m.src, m.tag, READER, true);
    end;
    table[w].readers := table[w].readers + 1;
    home_rsp(GRANT, m.src, m.tag, m.lock, table[w].poisoned);
  else
    assert idle(w) & table[w].poisoned "reader ACQ finds a busy entry with no TAIL";
    cover "kept poisoned entry granted to a reader" true;
    table[w].readers := 1;
    table[w].known_active := true;
    home_rsp(GRANT, m.src, m.tag, m.lock, true);
  end;
  set_tail(w, m.src, m.tag, READER);
  accept(m.lock, m.src, m.tag);
end;

function evictable(w: way_t): boolean;
begin
  if EVICT_BUSY_ENTRY then
    return !table[w].tail_valid & table[w].poisoned;
  end;
  return idle(w);
end;

procedure home_acq(m: msg_t);
var placed: boolean;
    busy: boolean;
begin
  if hit(m.lock) then
    if m.mode = WRITER then
      home_acq_writer(way_of(m.lock), m);
    else
      home_acq_reader(way_of(m.lock), m);
    end;
  else
    placed := false;
    for v: way_t do
      if !placed & !table[v].valid then
        allocate(v, m.lock, m.src, m.tag, m.mode);
        placed := true;
      end;
    end;

    -- evict an idle poisoned entry only when the set is full, the mark is lost
    for v: way_t do
      if !placed & evictable(v) then
        assert table[v].poisoned "kept entry without poison";
        cover "kept poisoned entry evicted" true;
        poison_mark[table[v].lock] := false;
        allocate(v, m.lock, m.src, m.tag, m.mode);
        placed := true;
      end;
    end;

    if !placed then
      busy := exists v: way_t do table[v].poisoned & !table[v].tail_valid & !idle(v) end;
      cover "ACQ NACKed" true;
      cover "poisoned entry of a reader group kept from eviction" busy;
      home_rsp(NACK, m.src, m.tag, m.lock, false);
    end;
  end;
end;

procedure home_rel_writer(m: msg_t);
var w: way_t;
begin
  if hit(m.lock) then
    w := way_of(m.lock);
    if table[w].tail_valid & table[w].tail_tile = m.src & table[w].tail_tag = m.tag then
      assert table[w].tail_mode = WRITER "REL mode differs from TAIL";
      assert table[w].readers = 0 & !table[w].known_active & !table[w].drain_valid &
             !table[w].leader_valid "writer TAIL releases with a reader group recorded";
      if m.poison then
        clear_tail(w);
        table[w].poisoned := true;
      else
        free_entry(w);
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

procedure home_rel_reader(m: msg_t);
var w: way_t;
    waiting: boolean;
begin
  assert hit(m.lock) "reader REL for an absent lock";
  w := way_of(m.lock);

  -- A closed group still waiting for its ACTIVE(k, W) can release while a newer
  -- group waits behind its drain writer. Its RELs must lower c, so the size is
  -- lowered only with no closure counted.
  waiting := !table[w].known_active & table[w].leader_valid;
  cover "closed group releases with a newer group waiting" waiting & table[w].closures > 0;
  if waiting & table[w].closures = 0 then
    assert table[w].group_size > 0 "waiting group size below zero";
    cover "reader REL lowers the waiting group size" true;
    table[w].group_size := table[w].group_size - 1;
    cover "waiting group recorded with size 0" table[w].group_size = 0;
  else
    table[w].readers := table[w].readers - 1;
    cover "reader count below zero" table[w].readers < 0;
  end;

  if !table[w].known_active then
    table[w].poisoned := m.poison;
  end;
  if table[w].tail_valid & table[w].tail_tile = m.src & table[w].tail_tag = m.tag then
    assert table[w].tail_mode = READER "REL mode differs from TAIL";
    assert !m.has_succ "TAIL reader reports a successor";
    clear_tail(w);
    home_rsp(REL_DONE, m.src, m.tag, m.lock, false);
  else
    cover "reader REL with a FWD in flight" !m.has_succ;
  end;
  settle(w);
end;

-- rules 6 and 7
procedure home_active(m: msg_t);
var w: way_t;
begin
  assert hit(m.lock) "ACTIVE for an absent lock";
  w := way_of(m.lock);
  if !m.open then
    cover "ACTIVE(k, W) taken" true;
    assert !table[w].known_active & !table[w].drain_valid "ACTIVE(k, W) while a group is known active";
    assert table[w].closures > 0 "ACTIVE(k, W) with no group closed";
    table[w].closures := table[w].closures - 1;
    table[w].readers := table[w].readers + m.size;
    table[w].known_active := true;
    table[w].drain_valid := true;
    table[w].drain_tile := m.drain_tile;
    table[w].drain_tag := m.drain_tag;
    table[w].poisoned := m.poison;
    settle(w);
  elsif table[w].leader_valid & table[w].leader_tile = m.src & table[w].leader_tag = m.tag then
    cover "ACTIVE(open) taken" true;
    cover "ACTIVE(open) taken for a group of size 0" table[w].group_size = 0;
    assert !table[w].known_active "ACTIVE(open) while a group is known active";
    table[w].readers := table[w].readers + table[w].group_size;
    table[w].known_active := true;
    table[w].poisoned := m.poison;
    clear_leader(w);
    home_rsp(ACTIVE_ACK, m.src, m.tag, m.lock, false);
    settle(w);
  else
    cover "ACTIVE(open) from a former leader ignored" true;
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

function count_to(t: tile_t; n: next_t): boolean;
begin
  return exists i: 0 .. FWD_DEPTH - 1 do
    i < fwd_chan[t].count & fwd_chan[t].slot[i].kind = COUNT & fwd_chan[t].slot[i].tag = n
  end;
end;

-- an ACTIVE(open) is answered unless its group was closed, shown by a COUNT in flight
-- to the sender or by the sender's ACTIVE(k, W) queued behind it
function open_answered(t: tile_t; i: 0 .. REQ_DEPTH - 1): boolean;
var n: next_t;
begin
  n := req_chan[t].slot[i].tag;
  if count_to(t, n) then
    return false;
  end;
  for j: 0 .. REQ_DEPTH - 1 do
    if i < j & j < req_chan[t].count & req_chan[t].slot[j].kind = ACTIVE &
       req_chan[t].slot[j].tag = n then
      return req_chan[t].slot[j].open;
    end;
  end;
  return true;
end;

function writer_grants_in_flight(l: lock_t): 0 .. 32;
var count: 0 .. 32;
begin
  count := 0;
  for t: tile_t do
    for i: 0 .. RSP_DEPTH - 1 do
      if i < home_rsp_chan[t].count & home_rsp_chan[t].slot[i].kind = GRANT &
         home_rsp_chan[t].slot[i].lock = l &
         next_reg[t][home_rsp_chan[t].slot[i].tag].mode = WRITER then
        count := count + 1;
      end;
      for s: tile_t do
        if i < tile_rsp_chan[s][t].count & tile_rsp_chan[s][t].slot[i].lock = l &
           next_reg[t][tile_rsp_chan[s][t].slot[i].tag].mode = WRITER then
          count := count + 1;
        end;
      end;
    end;
  end;
  return count;
end;

-- the exclusive token is with a writer, with a reader group (known at the home or
-- announced by an ACTIVE or COUNT in flight), or with a free or idle entry
function tokens(l: lock_t): 0 .. 32;
var count: 0 .. 32;
    m: msg_t;
begin
  count := writer_grants_in_flight(l);
  for t: tile_t do
    for n: next_t do
      if next_reg[t][n].state = HELD & next_reg[t][n].mode = WRITER & next_reg[t][n].lock = l then
        count := count + 1;
      end;
      if next_reg[t][n].state = RELEASING & next_reg[t][n].mode = WRITER &
         next_reg[t][n].lock = l & !rel_done_to(t, n) then
        count := count + 1;
      end;
      if next_reg[t][n].state = ACTIVATING & next_reg[t][n].lock = l & count_to(t, n) then
        count := count + 1;
      end;
    end;
    for i: 0 .. REQ_DEPTH - 1 do
      if i < req_chan[t].count then
        m := req_chan[t].slot[i];
        if m.kind = ACTIVE & m.lock = l then
          if !m.open | open_answered(t, i) then
            count := count + 1;
          end;
        end;
      end;
    end;
  end;
  if !hit(l) then
    count := count + 1;
  elsif idle(way_of(l)) | table[way_of(l)].known_active then
    count := count + 1;
  end;
  return count;
end;

function reader_rels_in_flight(l: lock_t): 0 .. 32;
var count: 0 .. 32;
begin
  count := 0;
  for t: tile_t do
    for i: 0 .. REQ_DEPTH - 1 do
      if i < req_chan[t].count & req_chan[t].slot[i].kind = REL &
         req_chan[t].slot[i].mode = READER & req_chan[t].slot[i].lock = l then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- unreleased readers ahead of the first unreleased writer, plus reader RELs in flight
function live_readers(l: lock_t): 0 .. 32;
var count: 0 .. 32;
    ahead: boolean;
begin
  count := reader_rels_in_flight(l);
  ahead := true;
  for i: 0 .. ORDER_DEPTH - 1 do
    if ahead & i < order[l].count then
      if record_mode(l, i) = READER then
        count := count + 1;
      else
        ahead := false;
      end;
    end;
  end;
  return count;
end;

-- unreleased readers behind the last unreleased writer
function waiting_members(l: lock_t): 0 .. ORDER_DEPTH;
var count: 0 .. ORDER_DEPTH;
begin
  count := 0;
  for i: 0 .. ORDER_DEPTH - 1 do
    if i < order[l].count then
      if record_mode(l, i) = READER then
        count := count + 1;
      else
        count := 0;
      end;
    end;
  end;
  return count;
end;

function reader_rel_from(t: tile_t; n: next_t; l: lock_t): boolean;
begin
  return exists i: 0 .. REQ_DEPTH - 1 do
    i < req_chan[t].count & req_chan[t].slot[i].kind = REL & req_chan[t].slot[i].tag = n &
    req_chan[t].slot[i].mode = READER & req_chan[t].slot[i].lock = l
  end;
end;

-- a register reused for the lock queues its ACQ behind its own REL, so it is
-- never counted twice by the home
function busy_registers(l: lock_t): 0 .. TILE_COUNT * NEXT_COUNT;
var count: 0 .. TILE_COUNT * NEXT_COUNT;
begin
  count := 0;
  for t: tile_t do
    for n: next_t do
      if (next_reg[t][n].state != FREE & next_reg[t][n].state != BACKOFF &
          next_reg[t][n].lock = l) | reader_rel_from(t, n, l) then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- COUNTs in flight or parked, and ACTIVE(k, W) in flight
function closed_groups(l: lock_t): 0 .. 32;
var count: 0 .. 32;
begin
  count := 0;
  for t: tile_t do
    for i: 0 .. FWD_DEPTH - 1 do
      if i < fwd_chan[t].count & fwd_chan[t].slot[i].kind = COUNT & fwd_chan[t].slot[i].lock = l then
        count := count + 1;
      end;
    end;
    for i: 0 .. REQ_DEPTH - 1 do
      if i < req_chan[t].count & req_chan[t].slot[i].kind = ACTIVE &
         !req_chan[t].slot[i].open & req_chan[t].slot[i].lock = l then
        count := count + 1;
      end;
    end;
    for n: next_t do
      if next_reg[t][n].state != FREE & next_reg[t][n].state != BACKOFF &
         next_reg[t][n].lock = l & next_reg[t][n].mode = WRITER & next_reg[t][n].count_valid then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function held(t: tile_t; n: next_t; l: lock_t): boolean;
begin
  return next_reg[t][n].state = HELD & next_reg[t][n].lock = l;
end;

-- no unreleased writer lies between two holding readers in acceptance order
function one_reader_group(l: lock_t): boolean;
var seen_reader: boolean;
    writer_after: boolean;
    t: tile_t;
    n: next_t;
begin
  seen_reader := false;
  writer_after := false;
  for i: 0 .. ORDER_DEPTH - 1 do
    if i < order[l].count then
      t := order[l].slot[i].tile;
      n := order[l].slot[i].tag;
      if next_reg[t][n].mode = WRITER then
        writer_after := seen_reader;
      elsif held(t, n, l) then
        if writer_after then
          return false;
        end;
        seen_reader := true;
      end;
    end;
  end;
  return true;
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
      free_entry(w);
    end;
    for l: lock_t do
      undefine order[l];
      order[l].count := 0;
      poison_mark[l] := false;
    end;
  end;
end;

-- software

-- DUP_LOCK refusal in any mode, with BACKOFF counted as waiting
ruleset t: tile_t; n: next_t; l: lock_t; mode: mode_t do
  rule "LOCK_ACQ"
    next_reg[t][n].state = FREE & acq_left > 0 & (mode = WRITER | SHARED_MODE) &
    !(exists k: next_t do
        next_reg[t][k].state != FREE & next_reg[t][k].state != RELEASING &
        next_reg[t][k].state != ACTIVATING & next_reg[t][k].lock = l
      end)
  ==>
  begin
    cover "register reused while its REL is in flight"
      exists i: 0 .. REQ_DEPTH - 1 do
        i < req_chan[t].count & req_chan[t].slot[i].kind = REL & req_chan[t].slot[i].tag = n
      end;
    next_reg[t][n].state := WAITING;
    next_reg[t][n].lock := l;
    next_reg[t][n].mode := mode;
    next_reg[t][n].succ_valid := false;
    next_reg[t][n].grant_owed := false;
    if mode = WRITER then
      next_reg[t][n].count_valid := false;
    end;
    acq_left := acq_left - 1;
    send_acq(t, n);
  end;
end;

-- a reader's window ignores clear-poison, so only writers offer it
ruleset t: tile_t; n: next_t; clear_poison: boolean do
  rule "LOCK_REL"
    next_reg[t][n].state = HELD &
    (!clear_poison | (next_reg[t][n].mode = WRITER & next_reg[t][n].poison))
  ==>
  begin
    if next_reg[t][n].mode = READER then
      release_reader(t, n);
    else
      if clear_poison then
        cover "poisoned lock released with clear-poison" true;
        poison_mark[next_reg[t][n].lock] := false;
      end;
      release_writer(t, n, next_reg[t][n].poison & !clear_poison);
    end;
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
        if next_reg[t][n].mode = WRITER then
          cover "reset while HELD, release policy" !poison_policy;
          cover "reset while HELD, poison policy" poison_policy;
          poison := next_reg[t][n].poison | poison_policy;
          if poison_policy then
            poison_mark[next_reg[t][n].lock] := true;
          end;
          release_writer(t, n, poison);
        else
          cover "reset while HELD as a reader" true;
          release_reader(t, n);
        end;
      case WAITING:
        next_reg[t][n].state := ABANDONED;
      case BACKOFF:
        cover "reset while BACKOFF" true;
        free_reg(t, n);
      case RELEASING:
        cover "reset while RELEASING" true;
      case ABANDONED:
        cover "reset while ABANDONED" true;
      case ACTIVATING:
        cover "reset while ACTIVATING" true;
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
      if m.mode = WRITER then
        home_rel_writer(m);
      else
        home_rel_reader(m);
      end;
    case ACTIVE:
      home_active(m);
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
    switch m.kind
    case FWD:
      tile_receive_fwd(t, m);
    case COUNT:
      tile_receive_count(t, m);
    else
      error "unexpected message kind on the forward class";
    end;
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
        (held(t, n, l) & next_reg[t][n].mode = WRITER & held(u, k, l)) -> (t = u & n = k)
      end end
    end end
  end;

invariant "readers of one group hold together"
  forall l: lock_t do one_reader_group(l) end;

invariant "exactly one token per lock"
  forall l: lock_t do tokens(l) = 1 end;

invariant "reader count matches the active group"
  forall l: lock_t do
    (hit(l) & table[way_of(l)].known_active)
      -> table[way_of(l)].readers = live_readers(l)
  end &
  forall l: lock_t do
    (!hit(l) | idle(way_of(l))) -> live_readers(l) = 0
  end &
  forall l: lock_t do
    (hit(l) & !table[way_of(l)].known_active) -> table[way_of(l)].readers <= 0
  end;

-- while the group waits, every reader REL in flight is one of its members
invariant "group size counts the waiting members"
  forall l: lock_t do
    (hit(l) & table[way_of(l)].leader_valid & !table[way_of(l)].known_active &
     table[way_of(l)].closures = 0)
      -> table[way_of(l)].group_size = waiting_members(l) + reader_rels_in_flight(l)
  end &
  forall l: lock_t do
    (hit(l) & table[way_of(l)].leader_valid &
     (table[way_of(l)].known_active | table[way_of(l)].closures > 0))
      -> table[way_of(l)].group_size = waiting_members(l)
  end &
  forall l: lock_t do
    (hit(l) & table[way_of(l)].leader_valid & !table[way_of(l)].known_active &
     table[way_of(l)].closures = 0)
      -> table[way_of(l)].readers = 0
  end;

invariant "closure count matches the closed groups in flight"
  forall l: lock_t do
    hit(l) -> table[way_of(l)].closures = closed_groups(l)
  end;

invariant "group size within the busy registers"
  forall l: lock_t do
    (hit(l) & table[way_of(l)].leader_valid)
      -> table[way_of(l)].group_size < busy_registers(l)
  end;

invariant "TAIL names a live register"
  forall w: way_t do
    (table[w].valid & table[w].tail_valid) ->
    (next_reg[table[w].tail_tile][table[w].tail_tag].state != FREE &
     next_reg[table[w].tail_tile][table[w].tail_tag].state != BACKOFF &
     next_reg[table[w].tail_tile][table[w].tail_tag].lock = table[w].lock &
     next_reg[table[w].tail_tile][table[w].tail_tag].mode = table[w].tail_mode)
  end;

invariant "leader and drain writer are live writers"
  forall w: way_t do
    (table[w].valid & table[w].leader_valid) ->
    (next_reg[table[w].leader_tile][table[w].leader_tag].state != FREE &
     next_reg[table[w].leader_tile][table[w].leader_tag].state != BACKOFF &
     next_reg[table[w].leader_tile][table[w].leader_tag].lock = table[w].lock &
     next_reg[table[w].leader_tile][table[w].leader_tag].mode = WRITER)
  end &
  forall w: way_t do
    (table[w].valid & table[w].drain_valid) ->
    ((next_reg[table[w].drain_tile][table[w].drain_tag].state = WAITING |
      next_reg[table[w].drain_tile][table[w].drain_tag].state = ABANDONED) &
     next_reg[table[w].drain_tile][table[w].drain_tag].lock = table[w].lock &
     next_reg[table[w].drain_tile][table[w].drain_tag].mode = WRITER)
  end;

invariant "kept entry carries the mark"
  forall w: way_t do
    (table[w].valid & idle(w)) -> (table[w].poisoned & poison_mark[table[w].lock])
  end;

invariant "quiescent state is clean"
  quiescent() ->
  forall l: lock_t do order[l].count = 0 end &
  forall w: way_t do table[w].valid -> idle(w) end;

liveness "every lock can become free"
  quiescent();
