const
  SET_COUNT: 2;
  WAY_COUNT: 2;
  TILE_COUNT: 2;
  NEXT_COUNT: 1;
  GROUP_LIMIT: 1;
  REQUEST_LIMIT: 4;
  IN_DEPTH: 2;
  OUT_DEPTH: 6;

  -- fault switches, each must make the run fail
  EARLY_SWEEP_DONE: false;
  NO_BYPASS_S1: false;
  NO_BYPASS_S2: false;
  NO_BYPASS_MODE: false;
  NO_BYPASS_COUNT: false;
  NO_BYPASS_ACTIVE: false;
  NO_BYPASS_DRAIN: false;
  NO_BYPASS_SIZE: false;
  NO_BYPASS_LEADER: false;
  NO_BYPASS_LEADER_VALID: false;
  NO_BYPASS_CLOSURES: false;
  EVICT_EMPTY_TAIL: false;
  SINGLE_PUSH: false;

  FULL_BYPASS: !NO_BYPASS_MODE & !NO_BYPASS_COUNT & !NO_BYPASS_ACTIVE & !NO_BYPASS_DRAIN &
               !NO_BYPASS_SIZE & !NO_BYPASS_LEADER & !NO_BYPASS_LEADER_VALID &
               !NO_BYPASS_CLOSURES;

type
  set_t: 0 .. SET_COUNT - 1;
  way_t: 0 .. WAY_COUNT - 1;
  tile_t: scalarset(TILE_COUNT);
  filler_t: scalarset(2);
  index_t: 0 .. NEXT_COUNT - 1;
  stage_t: 1 .. 2;
  slot_t: 0 .. 1;
  need_t: 0 .. 2;
  claim_t: 0 .. OUT_DEPTH + 6;
  count_t: -REQUEST_LIMIT .. REQUEST_LIMIT * GROUP_LIMIT;
  size_t: 0 .. REQUEST_LIMIT;
  group_t: 1 .. GROUP_LIMIT;

  lock_class_t: enum { MAIN, FILL, FAR };
  mode_t: enum { EXCLUSIVE, SHARED };
  req_kind_t: enum { ACQ, REL, ACTIVE };
  out_kind_t: enum { NONE, GRANT, FWD, COUNT, NACK, REL_DONE, ACTIVE_ACK };

  requester_t: record
    tile: tile_t;
    index: index_t;
  end;

  lock_t: record
    class: lock_class_t;
    filler: filler_t;
  end;

  request_t: record
    kind: req_kind_t;
    mode: mode_t;
    lock: lock_t;
    src: requester_t;
    poison: boolean;
    open: boolean;
    size: group_t;
    writer: requester_t;
  end;

  entry_t: record
    valid: boolean;
    lock: lock_t;
    tail_valid: boolean;
    tail: requester_t;
    tail_mode: mode_t;
    poisoned: boolean;
    c: count_t;
    known_active: boolean;
    drain_valid: boolean;
    drain: requester_t;
    leader_valid: boolean;
    group_size: size_t;
    leader: requester_t;
    closures: size_t;
  end;

  row_t: array [way_t] of entry_t;

  output_t: record
    kind: out_kind_t;
    dest: requester_t;
    succ: requester_t;
    succ_mode: mode_t;
    link_only: boolean;
    size: size_t;
    poison: boolean;
    evicted: boolean;
  end;

  answer_t: array [slot_t] of output_t;

  stage_reg_t: record
    valid: boolean;
    req: request_t;
    row: row_t;
  end;

  write_reg_t: record
    valid: boolean;
    set: set_t;
    row: row_t;
  end;

  -- release 1.0 entry and answer, for the exclusive-only check
  plain_entry_t: record
    valid: boolean;
    lock: lock_t;
    tail_valid: boolean;
    tail: requester_t;
    poisoned: boolean;
  end;

  plain_row_t: array [way_t] of plain_entry_t;

  plain_output_t: record
    kind: out_kind_t;
    dest: requester_t;
    succ: requester_t;
    poison: boolean;
    evicted: boolean;
  end;

var
  table: array [set_t] of row_t;
  sweep_row: 0 .. SET_COUNT;
  in_queue: array [0 .. IN_DEPTH - 1] of request_t;
  in_count: 0 .. IN_DEPTH;
  stage: array [stage_t] of stage_reg_t;
  last_write: write_reg_t;
  fwd_count: 0 .. OUT_DEPTH;
  rsp_count: 0 .. OUT_DEPTH;
  injected: 0 .. REQUEST_LIMIT;

  -- check state only
  serial_table: array [set_t] of row_t;
  main_shared_seen: boolean;
  main_token_home: boolean;
  main_last_accepted: record valid: boolean; src: requester_t; end;

-- The main lock and the two fill locks share set 0, so that set 0 can
-- overflow, and the far lock is in set 1. The fill locks take the same
-- requests, so they are a scalarset.
function set_of(l: lock_t): set_t;
begin
  if l.class = FAR then
    return 1;
  end;
  return 0;
end;

function exclusive(r: request_t): boolean;
begin
  return r.kind != ACTIVE & r.mode = EXCLUSIVE;
end;

procedure clear_row(var row: row_t);
begin
  for w: way_t do
    undefine row[w];
    row[w].valid := false;
  end;
end;

-- entry fields

function idle(e: entry_t): boolean;
begin
  return e.valid & !e.tail_valid & e.c = 0 & !e.known_active & !e.drain_valid & !e.leader_valid &
         e.closures = 0;
end;

procedure tidy(var e: entry_t);
begin
  if e.valid then
    if !e.tail_valid then
      undefine e.tail;
      undefine e.tail_mode;
    end;
    if !e.drain_valid then
      undefine e.drain;
    end;
    if !e.leader_valid then
      undefine e.leader;
    end;
  else
    undefine e;
    e.valid := false;
  end;
end;

-- answers

procedure send(var answer: answer_t; message: output_t);
var placed: boolean;
begin
  placed := false;
  for s: slot_t do
    if !placed & answer[s].kind = NONE then
      answer[s] := message;
      placed := true;
    end;
  end;
  assert placed "a request with more than two outputs";
end;

procedure send_grant(var answer: answer_t; dest: requester_t; poison: boolean; evicted: boolean);
var message: output_t;
begin
  undefine message;
  message.kind := GRANT;
  message.dest := dest;
  message.poison := poison;
  message.evicted := evicted;
  send(answer, message);
end;

procedure send_fwd(var answer: answer_t; dest: requester_t; succ: requester_t; mode: mode_t;
                   link_only: boolean);
var message: output_t;
begin
  undefine message;
  message.kind := FWD;
  message.dest := dest;
  message.succ := succ;
  message.succ_mode := mode;
  message.link_only := link_only;
  send(answer, message);
end;

procedure send_count(var answer: answer_t; dest: requester_t; writer: requester_t; size: size_t);
var message: output_t;
begin
  undefine message;
  message.kind := COUNT;
  message.dest := dest;
  message.succ := writer;
  message.size := size;
  send(answer, message);
end;

procedure send_plain(var answer: answer_t; kind: out_kind_t; dest: requester_t);
var message: output_t;
begin
  undefine message;
  message.kind := kind;
  message.dest := dest;
  send(answer, message);
end;

-- the rules, used by stage 2 and by the serial reference

-- rule 7
procedure settle(var e: entry_t; var answer: answer_t);
begin
  if e.known_active & e.c = 0 then
    e.known_active := false;
    if e.drain_valid then
      send_grant(answer, e.drain, e.poisoned, false);
      e.poisoned := false;
      e.drain_valid := false;
    elsif !e.tail_valid & !e.leader_valid & e.closures = 0 & !e.poisoned then
      e.valid := false;
    end;
  end;
end;

procedure allocate(var e: entry_t; r: request_t; evicted: boolean; var answer: answer_t);
begin
  undefine e;
  e.valid := true;
  e.lock := r.lock;
  e.tail_valid := true;
  e.tail := r.src;
  e.tail_mode := r.mode;
  e.poisoned := false;
  e.known_active := r.mode = SHARED;
  if r.mode = SHARED then
    e.c := 1;
  else
    e.c := 0;
  end;
  e.drain_valid := false;
  e.leader_valid := false;
  e.group_size := 0;
  e.closures := 0;
  tidy(e);
  send_grant(answer, r.src, false, evicted);
end;

-- rules 2 to 4 and the release 1.0 acquire
procedure acquire(var e: entry_t; r: request_t; var answer: answer_t);
begin
  if r.mode = EXCLUSIVE then
    if e.tail_valid & e.tail_mode = EXCLUSIVE then
      send_fwd(answer, e.tail, r.src, EXCLUSIVE, false);
    elsif e.leader_valid then
      if e.tail_valid then
        send_fwd(answer, e.tail, r.src, EXCLUSIVE, false);
      end;
      send_count(answer, e.leader, r.src, e.group_size);
      e.leader_valid := false;
      e.group_size := 0;
      e.closures := e.closures + 1;
    elsif e.known_active & !e.drain_valid then
      if e.tail_valid then
        send_fwd(answer, e.tail, r.src, EXCLUSIVE, true);
      end;
      e.drain_valid := true;
      e.drain := r.src;
    elsif e.tail_valid then
      send_fwd(answer, e.tail, r.src, EXCLUSIVE, false);
    else
      send_grant(answer, r.src, e.poisoned, false);
      e.poisoned := false;
    end;
  else
    if e.tail_valid & e.tail_mode = EXCLUSIVE then
      send_fwd(answer, e.tail, r.src, SHARED, false);
      e.leader_valid := true;
      e.group_size := 1;
      e.leader := e.tail;
    elsif e.leader_valid then
      if e.tail_valid then
        send_fwd(answer, e.tail, r.src, SHARED, false);
      else
        send_grant(answer, r.src, e.poisoned, false);
      end;
      e.group_size := e.group_size + 1;
    elsif e.known_active then
      send_grant(answer, r.src, e.poisoned, false);
      if e.tail_valid then
        send_fwd(answer, e.tail, r.src, SHARED, true);
      end;
      e.c := e.c + 1;
    elsif e.tail_valid then
      send_fwd(answer, e.tail, r.src, SHARED, false);
    else
      send_grant(answer, r.src, e.poisoned, false);
      e.c := e.c + 1;
      e.known_active := true;
    end;
  end;

  e.tail_valid := true;
  e.tail := r.src;
  e.tail_mode := r.mode;
  tidy(e);
end;

-- rule 5 and the release 1.0 release
procedure release(var e: entry_t; r: request_t; var answer: answer_t);
begin
  if r.mode = EXCLUSIVE then
    if e.tail_valid & e.tail = r.src then
      e.tail_valid := false;
      e.poisoned := r.poison;
      send_plain(answer, REL_DONE, r.src);
      if idle(e) & !e.poisoned then
        e.valid := false;
      end;
    end;
  else
    -- The protocol never sends a REL(R) to a waiting group of size 0. Such a
    -- REL lowers c, so the size cannot wrap.
    if !e.known_active & e.leader_valid & e.closures = 0 & e.group_size > 0 then
      e.group_size := e.group_size - 1;
    else
      e.c := e.c - 1;
    end;
    if !e.known_active then
      e.poisoned := r.poison;
    end;
    if e.tail_valid & e.tail = r.src then
      e.tail_valid := false;
      send_plain(answer, REL_DONE, r.src);
    end;
    settle(e, answer);
  end;
  tidy(e);
end;

-- rule 6
procedure activate(var e: entry_t; r: request_t; var answer: answer_t);
begin
  if r.open then
    if e.leader_valid & e.leader = r.src then
      e.c := e.c + e.group_size;
      e.leader_valid := false;
      e.group_size := 0;
      e.known_active := true;
      e.poisoned := r.poison;
      send_plain(answer, ACTIVE_ACK, r.src);
      settle(e, answer);
    end;
  else
    if e.closures > 0 then
      e.closures := e.closures - 1;
    end;
    e.c := e.c + r.size;
    e.known_active := true;
    e.drain_valid := true;
    e.drain := r.writer;
    e.poisoned := r.poison;
    settle(e, answer);
  end;
  tidy(e);
end;

-- The pipeline's call may carry a fault of the decide logic, the serial
-- reference's never does.
procedure decide(var row: row_t; r: request_t; var answer: answer_t; pipeline: boolean);
var hit: boolean;
    way: way_t;
    placed: boolean;
begin
  for s: slot_t do
    undefine answer[s];
    answer[s].kind := NONE;
  end;

  hit := false;
  for w: way_t do
    if row[w].valid & row[w].lock = r.lock then
      hit := true;
      way := w;
    end;
  end;

  if hit then
    switch r.kind
    case ACQ:
      acquire(row[way], r, answer);
    case REL:
      release(row[way], r, answer);
    case ACTIVE:
      activate(row[way], r, answer);
    end;
  elsif r.kind = ACQ then
    placed := false;
    for w: way_t do
      if !placed & !row[w].valid then
        allocate(row[w], r, false, answer);
        placed := true;
      end;
    end;

    -- idle-entry rule
    for w: way_t do
      if !placed & (idle(row[w]) | (pipeline & EVICT_EMPTY_TAIL & !row[w].tail_valid)) then
        allocate(row[w], r, true, answer);
        placed := true;
      end;
    end;

    if !placed then
      send_plain(answer, NACK, r.src);
    end;
  end;

  if pipeline & SINGLE_PUSH then
    undefine answer[1];
    answer[1].kind := NONE;
  end;
end;

-- release 1.0 decision, the reference for sets without reader state

procedure decide_release_1(var row: plain_row_t; r: request_t; var out: plain_output_t);
var placed: boolean;
begin
  undefine out;
  placed := false;

  if r.kind = ACQ then
    for w: way_t do
      if !placed & row[w].valid & row[w].lock = r.lock then
        if row[w].tail_valid then
          out.kind := FWD;
          out.dest := row[w].tail;
          out.succ := r.src;
        else
          out.kind := GRANT;
          out.dest := r.src;
          out.poison := true;
          row[w].poisoned := false;
        end;
        row[w].tail_valid := true;
        row[w].tail := r.src;
        placed := true;
      end;
    end;

    for w: way_t do
      if !placed & !row[w].valid then
        row[w].valid := true;
        row[w].lock := r.lock;
        row[w].tail_valid := true;
        row[w].tail := r.src;
        row[w].poisoned := false;
        out.kind := GRANT;
        out.dest := r.src;
        out.poison := false;
        out.evicted := false;
        placed := true;
      end;
    end;

    for w: way_t do
      if !placed & !row[w].tail_valid then
        undefine row[w];
        row[w].valid := true;
        row[w].lock := r.lock;
        row[w].tail_valid := true;
        row[w].tail := r.src;
        row[w].poisoned := false;
        out.kind := GRANT;
        out.dest := r.src;
        out.poison := false;
        out.evicted := true;
        placed := true;
      end;
    end;

    if !placed then
      out.kind := NACK;
      out.dest := r.src;
    end;
  else
    out.kind := NONE;
    for w: way_t do
      if row[w].valid & row[w].lock = r.lock & row[w].tail_valid then
        if row[w].tail = r.src then
          if r.poison then
            undefine row[w].tail;
            row[w].tail_valid := false;
            row[w].poisoned := true;
          else
            undefine row[w];
            row[w].valid := false;
          end;
          out.kind := REL_DONE;
          out.dest := r.src;
        end;
      end;
    end;
  end;
end;

function exclusive_only(row: row_t): boolean;
begin
  return forall w: way_t do
    row[w].valid ->
      (row[w].c = 0 & !row[w].known_active & !row[w].drain_valid & !row[w].leader_valid &
       row[w].closures = 0 &
       (row[w].tail_valid -> row[w].tail_mode = EXCLUSIVE) &
       (!row[w].tail_valid -> row[w].poisoned))
  end;
end;

-- An exclusive request on a row that holds no shared state must give what
-- release 1.0 gave.
procedure check_release_1(before: row_t; r: request_t; after: row_t; answer: answer_t);
var plain: plain_row_t;
    out: plain_output_t;
begin
  for w: way_t do
    undefine plain[w];
    plain[w].valid := before[w].valid;
    if before[w].valid then
      plain[w].lock := before[w].lock;
      plain[w].tail_valid := before[w].tail_valid;
      if before[w].tail_valid then
        plain[w].tail := before[w].tail;
      end;
      plain[w].poisoned := before[w].poisoned;
    end;
  end;

  decide_release_1(plain, r, out);

  assert exclusive_only(after) "exclusive request leaves shared state in the row";
  for w: way_t do
    assert after[w].valid = plain[w].valid &
           (plain[w].valid ->
             (after[w].lock = plain[w].lock &
              after[w].tail_valid = plain[w].tail_valid &
              after[w].poisoned = plain[w].poisoned &
              (plain[w].tail_valid -> after[w].tail = plain[w].tail)))
      "exclusive request changes the row unlike release 1.0";
  end;

  assert answer[1].kind = NONE "exclusive request with two outputs";
  assert answer[0].kind = out.kind &
         (out.kind != NONE -> answer[0].dest = out.dest) &
         (out.kind = GRANT -> answer[0].poison = out.poison) &
         (out.kind = FWD ->
           (answer[0].succ = out.succ & answer[0].succ_mode = EXCLUSIVE & !answer[0].link_only))
    "exclusive request answered unlike release 1.0";
end;

-- checks on what stage 2 emits for the main lock while it has seen exclusive
-- requests only, independent of the table

procedure check_output(r: request_t; out: output_t);
begin
  switch out.kind
  case GRANT:
    assert main_token_home "home GRANT while the lock is out";
    assert !main_last_accepted.valid "home GRANT behind an accepted acquire";
    main_token_home := false;
    main_last_accepted.valid := true;
    main_last_accepted.src := r.src;
  case FWD:
    assert !main_token_home "FWD while the lock is at home";
    assert main_last_accepted.valid & main_last_accepted.src = out.dest
      "FWD not sent to the last accepted requester";
    main_last_accepted.src := r.src;
  case REL_DONE:
    assert !main_token_home "REL_DONE while the lock is at home";
    assert main_last_accepted.valid & main_last_accepted.src = r.src
      "REL_DONE to a releaser that is not the tail";
    main_token_home := true;
    undefine main_last_accepted.src;
    main_last_accepted.valid := false;
  else
  end;
end;

-- pipeline

-- The bypass register carries the whole row. A NO_BYPASS_ field switch models
-- a register that leaves that field out of an entry updated in place, so the
-- field keeps its value from the stale read.
procedure keep_stale_fields(var entry: entry_t; stale: entry_t);
begin
  if NO_BYPASS_MODE then
    if isundefined(stale.tail_mode) then
      undefine entry.tail_mode;
    else
      entry.tail_mode := stale.tail_mode;
    end;
  end;
  if NO_BYPASS_COUNT then
    entry.c := stale.c;
  end;
  if NO_BYPASS_ACTIVE then
    entry.known_active := stale.known_active;
  end;
  if NO_BYPASS_DRAIN then
    entry.drain_valid := stale.drain_valid;
    entry.drain := stale.drain;
  end;
  if NO_BYPASS_SIZE then
    entry.group_size := stale.group_size;
  end;
  if NO_BYPASS_LEADER then
    entry.leader := stale.leader;
  end;
  if NO_BYPASS_LEADER_VALID then
    entry.leader_valid := stale.leader_valid;
  end;
  if NO_BYPASS_CLOSURES then
    entry.closures := stale.closures;
  end;
end;

procedure merge(var view: row_t; written: row_t);
var stale: entry_t;
begin
  for w: way_t do
    stale := view[w];
    view[w] := written[w];
    if !FULL_BYPASS then
      if stale.valid & written[w].valid & stale.lock = written[w].lock then
        keep_stale_fields(view[w], stale);
      end;
    end;
  end;
end;

function forward_need(r: request_t): need_t;
begin
  if r.kind = ACQ & r.mode = EXCLUSIVE then
    return 2;
  end;
  if r.kind = ACQ then
    return 1;
  end;
  return 0;
end;

function response_need(r: request_t): need_t;
begin
  if r.kind = ACQ | (r.kind = REL & r.mode = EXCLUSIVE) then
    return 1;
  end;
  return 2;
end;

function quiescent(): boolean;
begin
  return in_count = 0 & fwd_count = 0 & rsp_count = 0 &
         (forall s: stage_t do !stage[s].valid end);
end;

function can_take(): boolean;
begin
  return injected < REQUEST_LIMIT & in_count < IN_DEPTH;
end;

-- one clock cycle
procedure clock(inject: boolean; incoming: request_t; out_ready: boolean);
var sweep_done: boolean;
    accept: boolean;
    exclusive_flow: boolean;
    fwd_claim: claim_t;
    rsp_claim: claim_t;
    next_stage: array [stage_t] of stage_reg_t;
    next_write: write_reg_t;
    before: row_t;
    view: row_t;
    answer: answer_t;
    serial_answer: answer_t;
    request: request_t;
    set: set_t;
    hit: boolean;
begin
  -- stage 2: decide on the bypassed row, write at the edge
  undefine next_write;
  next_write.valid := false;
  if stage[2].valid then
    request := stage[2].req;
    set := set_of(request.lock);
    view := stage[2].row;
    if !NO_BYPASS_S2 & last_write.valid & last_write.set = set then
      cover "stage 2 takes the write of the request ahead" true;
      merge(view, last_write.row);
    end;

    assert view = serial_table[set] "stage 2 row differs from the serial table";

    -- serial reference
    before := serial_table[set];
    decide(serial_table[set], request, serial_answer, false);
    if exclusive(request) & exclusive_only(before) then
      cover "exclusive request compared with release 1.0" true;
      check_release_1(before, request, serial_table[set], serial_answer);
    end;

    decide(view, request, answer, true);
    assert answer = serial_answer "stage 2 output differs from the serial reference";
    assert view = serial_table[set] "stage 2 write differs from the serial table";

    if !exclusive(request) & !main_shared_seen then
      main_shared_seen := true;
      undefine main_token_home;
      undefine main_last_accepted;
    end;
    if request.lock.class = MAIN & !main_shared_seen then
      check_output(request, answer[0]);
    end;

    hit := exists w: way_t do before[w].valid & before[w].lock = request.lock end;

    -- release 1.0 cases
    cover "FWD" answer[0].kind = FWD & !answer[0].link_only;
    cover "NACK" answer[0].kind = NACK;
    cover "REL dropped" exclusive(request) & request.kind = REL & answer[0].kind = NONE;
    cover "kept poisoned entry granted"
      exclusive(request) & request.kind = ACQ & answer[0].kind = GRANT & answer[0].poison;
    cover "kept poisoned entry evicted" answer[0].kind = GRANT & answer[0].evicted;

    -- reader-writer cases
    cover "shared acquire of a free lock"
      request.kind = ACQ & request.mode = SHARED & !hit & answer[0].kind = GRANT;
    cover "reader joins the known-active group with a link-only FWD"
      answer[0].kind = GRANT & answer[1].kind = FWD & answer[1].link_only;
    cover "reader opens a waiting group"
      request.kind = ACQ & answer[0].kind = FWD & answer[0].succ_mode = SHARED &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock & !before[w].leader_valid end) &
      (exists w: way_t do view[w].valid & view[w].lock = request.lock & view[w].leader_valid end);
    cover "reader joins a waiting group by FWD"
      request.kind = ACQ & request.mode = SHARED & answer[0].kind = FWD &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock & before[w].leader_valid end);
    cover "reader granted by the home before its group is known active"
      request.kind = ACQ & request.mode = SHARED & answer[0].kind = GRANT &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock & before[w].leader_valid end);
    cover "writer becomes the drain writer behind the known-active group"
      request.kind = ACQ & request.mode = EXCLUSIVE &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock &
         before[w].known_active & !before[w].drain_valid & !before[w].leader_valid end);
    cover "writer closes a waiting group with FWD and COUNT"
      answer[0].kind = FWD & answer[1].kind = COUNT;
    cover "writer closes a waiting group with empty TAIL"
      answer[0].kind = COUNT;
    cover "reader count below zero"
      exists w: way_t do view[w].valid & view[w].c < 0 end;
    cover "reader release lowers the waiting group size"
      request.kind = REL & request.mode = SHARED &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock & !before[w].known_active &
         before[w].leader_valid & before[w].group_size > 0 end);
    cover "leader recorded with group size 0"
      exists w: way_t do view[w].valid & view[w].leader_valid & view[w].group_size = 0 end;
    cover "poison taken from a reader release"
      request.kind = REL & request.mode = SHARED & request.poison &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock & !before[w].known_active end);
    cover "reader release answered by REL_DONE"
      request.kind = REL & request.mode = SHARED & answer[0].kind = REL_DONE;
    cover "reader release without answer"
      request.kind = REL & request.mode = SHARED & hit & answer[0].kind = NONE;
    cover "ACTIVE(open) answered" answer[0].kind = ACTIVE_ACK;
    cover "ACTIVE(open) answered for a group of size 0"
      answer[0].kind = ACTIVE_ACK &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock & before[w].leader_valid &
         before[w].group_size = 0 end);
    cover "ACTIVE(open) from a writer that is not the leader ignored"
      request.kind = ACTIVE & request.open & hit & answer[0].kind = NONE;
    cover "ACTIVE(k, W) taken" request.kind = ACTIVE & !request.open & hit;
    cover "ACTIVE(k, W) takes a closure away"
      request.kind = ACTIVE & !request.open &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock & before[w].closures > 0 end);
    cover "drain writer granted on a reader release"
      request.kind = REL & request.mode = SHARED & answer[0].kind = GRANT;
    cover "drain writer granted on ACTIVE"
      request.kind = ACTIVE & answer[0].kind = GRANT;
    cover "reader group ends and frees the entry"
      !exclusive(request) & request.kind != ACQ & hit &
      !(exists w: way_t do view[w].valid & view[w].lock = request.lock end);
    cover "reader group ends and leaves an idle poisoned entry"
      !exclusive(request) & request.kind != ACQ &
      (exists w: way_t do before[w].valid & before[w].lock = request.lock & before[w].known_active end) &
      (exists w: way_t do idle(view[w]) & view[w].lock = request.lock & view[w].poisoned end);
    cover "busy poisoned entry with empty TAIL kept from eviction"
      answer[0].kind = NACK &
      (exists w: way_t do !before[w].tail_valid & before[w].poisoned & !idle(before[w]) end);

    next_write.valid := true;
    next_write.set := set;
    next_write.row := view;

    for s: slot_t do
      switch answer[s].kind
      case NONE:
      case FWD, COUNT:
        assert fwd_count < OUT_DEPTH "forward output overflow";
        fwd_count := fwd_count + 1;
      else
        assert rsp_count < OUT_DEPTH "response output overflow";
        rsp_count := rsp_count + 1;
      end;
    end;
  end;

  -- stage 1: read data arrives, merge the write made at the read edge
  undefine next_stage;
  for s: stage_t do
    next_stage[s].valid := false;
  end;
  if stage[1].valid then
    next_stage[2] := stage[1];
    set := set_of(stage[1].req.lock);
    if !NO_BYPASS_S1 & last_write.valid & last_write.set = set then
      cover "stage 1 takes the write made at its read edge" true;
      merge(next_stage[2].row, last_write.row);
    end;

    -- Read data that a complete merge will replace is dead. It is undefined
    -- to keep the state count down.
    if FULL_BYPASS & !NO_BYPASS_S2 & next_write.valid & next_write.set = set then
      undefine next_stage[2].row;
    end;
  end;

  -- stage 0: accept and read, data appears next cycle
  -- The read returns old data when it meets a write to the same row at the
  -- same edge, which the stage 1 merge repairs. An accepted request reserves
  -- in each output the most messages its kind can push there, so stage 2
  -- never stalls and the bypass distances stay fixed.
  sweep_done := sweep_row = SET_COUNT | (EARLY_SWEEP_DONE & sweep_row = SET_COUNT - 1);
  accept := false;
  exclusive_flow := false;
  if sweep_done & in_count > 0 then
    fwd_claim := fwd_count + forward_need(in_queue[0]);
    rsp_claim := rsp_count + response_need(in_queue[0]);
    exclusive_flow := exclusive(in_queue[0]);
    for s: stage_t do
      if stage[s].valid then
        fwd_claim := fwd_claim + forward_need(stage[s].req);
        rsp_claim := rsp_claim + response_need(stage[s].req);
        exclusive_flow := exclusive_flow & exclusive(stage[s].req);
      end;
    end;
    accept := fwd_claim <= OUT_DEPTH & rsp_claim <= OUT_DEPTH;
  end;

  -- exclusive traffic is never held while the network keeps the outputs empty
  if exclusive_flow & fwd_count = 0 & rsp_count = 0 then
    assert accept "exclusive request held with empty outputs";
  end;

  cover "request waits for the sweep" !sweep_done & in_count > 0;
  cover "input held by the outputs" sweep_done & in_count > 0 & !accept;
  cover "three exclusive requests in flight" exclusive_flow & accept & stage[1].valid & stage[2].valid;
  if accept then
    next_stage[1].valid := true;
    next_stage[1].req := in_queue[0];
    set := set_of(in_queue[0].lock);
    next_stage[1].row := table[set];
    if FULL_BYPASS & !NO_BYPASS_S1 & next_write.valid & next_write.set = set then
      undefine next_stage[1].row;
    end;
    for i: 0 .. IN_DEPTH - 2 do
      in_queue[i] := in_queue[i + 1];
    end;
    in_count := in_count - 1;
    undefine in_queue[in_count];
  end;

  -- table write, sweep first
  if sweep_row < SET_COUNT then
    clear_row(table[sweep_row]);
    sweep_row := sweep_row + 1;
  end;
  if next_write.valid then
    table[next_write.set] := next_write.row;
  end;

  -- outputs drain
  if out_ready & fwd_count > 0 then
    fwd_count := fwd_count - 1;
  end;
  if out_ready & rsp_count > 0 then
    rsp_count := rsp_count - 1;
  end;

  -- new request from the network
  if inject then
    in_queue[in_count] := incoming;
    in_count := in_count + 1;
    injected := injected + 1;
  end;

  stage := next_stage;
  last_write := next_write;
end;

-- start: the table powers up undefined, so a request that reads a row the
-- sweep has not cleared is a read of an undefined value and fails the run

startstate "subsystem reset"
begin
  undefine table;
  sweep_row := 0;
  undefine in_queue;
  in_count := 0;
  for s: stage_t do
    undefine stage[s];
    stage[s].valid := false;
  end;
  undefine last_write;
  last_write.valid := false;
  fwd_count := 0;
  rsp_count := 0;
  injected := 0;
  for s: set_t do
    clear_row(serial_table[s]);
  end;
  main_shared_seen := false;
  main_token_home := true;
  undefine main_last_accepted;
  main_last_accepted.valid := false;
end;

-- clock cycles, one ruleset per kind of new request
-- Every kind is sent on the main lock. The fill locks and the far lock take
-- exclusive acquires only, which is enough to fill set 0 and to reach set 1.

ruleset out_ready: boolean do
  rule "cycle"
    true
  ==>
  var none: request_t;
  begin
    undefine none;
    clock(false, none, out_ready);
  end;
end;

ruleset new_mode: mode_t; new_tile: tile_t; new_index: index_t; out_ready: boolean do
  rule "cycle"
    can_take()
  ==>
  var request: request_t;
  begin
    undefine request;
    request.kind := ACQ;
    request.mode := new_mode;
    request.lock.class := MAIN;
    request.src.tile := new_tile;
    request.src.index := new_index;
    clock(true, request, out_ready);
  end;
end;

ruleset new_filler: filler_t; new_tile: tile_t; new_index: index_t; out_ready: boolean do
  rule "cycle"
    can_take()
  ==>
  var request: request_t;
  begin
    undefine request;
    request.kind := ACQ;
    request.mode := EXCLUSIVE;
    request.lock.class := FILL;
    request.lock.filler := new_filler;
    request.src.tile := new_tile;
    request.src.index := new_index;
    clock(true, request, out_ready);
  end;
end;

ruleset new_tile: tile_t; new_index: index_t; out_ready: boolean do
  rule "cycle"
    can_take()
  ==>
  var request: request_t;
  begin
    undefine request;
    request.kind := ACQ;
    request.mode := EXCLUSIVE;
    request.lock.class := FAR;
    request.src.tile := new_tile;
    request.src.index := new_index;
    clock(true, request, out_ready);
  end;
end;

ruleset new_mode: mode_t; new_tile: tile_t; new_index: index_t; new_poison: boolean;
        out_ready: boolean do
  rule "cycle"
    can_take()
  ==>
  var request: request_t;
  begin
    undefine request;
    request.kind := REL;
    request.mode := new_mode;
    request.lock.class := MAIN;
    request.src.tile := new_tile;
    request.src.index := new_index;
    request.poison := new_poison;
    clock(true, request, out_ready);
  end;
end;

ruleset new_tile: tile_t; new_index: index_t; new_poison: boolean; new_open: boolean;
        new_size: group_t; writer_tile: tile_t; writer_index: index_t; out_ready: boolean do
  rule "cycle"
    can_take() &
    (new_open -> (new_size = 1 & writer_tile = new_tile & writer_index = new_index)) &
    (!new_open -> (writer_tile != new_tile | writer_index != new_index))
  ==>
  var request: request_t;
  begin
    undefine request;
    request.kind := ACTIVE;
    request.lock.class := MAIN;
    request.src.tile := new_tile;
    request.src.index := new_index;
    request.poison := new_poison;
    request.open := new_open;
    if !new_open then
      request.size := new_size;
      request.writer.tile := writer_tile;
      request.writer.index := writer_index;
    end;
    clock(true, request, out_ready);
  end;
end;

-- properties

invariant "table equals the serial reference"
  sweep_row = SET_COUNT ->
  forall s: set_t do
    table[s] = serial_table[s]
  end;

invariant "one entry per lock"
  sweep_row = SET_COUNT ->
  forall s: set_t do
    forall w: way_t do
      forall v: way_t do
        (w != v & table[s][w].valid & table[s][v].valid) -> table[s][w].lock != table[s][v].lock
      end
    end
  end;

invariant "token at home exactly when the main lock has no tail"
  sweep_row = SET_COUNT & quiescent() & !main_shared_seen ->
  main_token_home =
    !(exists w: way_t do
        table[0][w].valid & table[0][w].lock.class = MAIN & table[0][w].tail_valid
      end);

liveness "pipeline and outputs drain"
  quiescent();
