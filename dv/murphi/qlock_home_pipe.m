const
  SET_COUNT: 2;
  WAY_COUNT: 2;
  LOCK_COUNT: 4;
  REQUEST_LIMIT: 4;
  IN_DEPTH: 2;
  OUT_DEPTH: 3;

  -- fault switches, each must make the run fail
  EARLY_SWEEP_DONE: false;
  NO_BYPASS_S1: false;
  NO_BYPASS_S2: false;

type
  set_t: 0 .. SET_COUNT - 1;
  way_t: 0 .. WAY_COUNT - 1;
  lock_t: 0 .. LOCK_COUNT - 1;
  requester_t: scalarset(2);
  stage_t: 1 .. 2;

  req_kind_t: enum { ACQ, REL };
  out_kind_t: enum { GRANT, FWD, NACK, REL_DONE, DROP };

  request_t: record
    kind: req_kind_t;
    lock: lock_t;
    src: requester_t;
    poison: boolean;
  end;

  entry_t: record
    valid: boolean;
    lock: lock_t;
    tail_valid: boolean;
    tail: requester_t;
    poisoned: boolean;
  end;

  row_t: array [way_t] of entry_t;

  output_t: record
    kind: out_kind_t;
    dest: requester_t;
    succ: requester_t;
    poison: boolean;
    evicted: boolean;
  end;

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
  token_home: array [lock_t] of boolean;
  last_accepted: array [lock_t] of record valid: boolean; src: requester_t; end;

-- locks 0 to 2 share set 0 so that set 0 can overflow, lock 3 is in set 1
function set_of(l: lock_t): set_t;
begin
  if l = LOCK_COUNT - 1 then
    return 1;
  end;
  return 0;
end;

procedure clear_row(var row: row_t);
begin
  for w: way_t do
    undefine row[w];
    row[w].valid := false;
  end;
end;

-- the one decision, used by stage 2 and by the serial reference

procedure decide(var row: row_t; r: request_t; var out: output_t);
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
    out.kind := DROP;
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

-- checks on what stage 2 emits, independent of the table

procedure check_output(r: request_t; out: output_t);
begin
  switch out.kind
  case GRANT:
    assert token_home[r.lock] "home GRANT while the lock is out";
    assert !last_accepted[r.lock].valid "home GRANT behind an accepted acquire";
    token_home[r.lock] := false;
    last_accepted[r.lock].valid := true;
    last_accepted[r.lock].src := r.src;
  case FWD:
    assert !token_home[r.lock] "FWD while the lock is at home";
    assert last_accepted[r.lock].valid & last_accepted[r.lock].src = out.dest
      "FWD not sent to the last accepted requester";
    last_accepted[r.lock].src := r.src;
  case REL_DONE:
    assert !token_home[r.lock] "REL_DONE while the lock is at home";
    assert last_accepted[r.lock].valid & last_accepted[r.lock].src = r.src
      "REL_DONE to a releaser that is not the tail";
    token_home[r.lock] := true;
    undefine last_accepted[r.lock].src;
    last_accepted[r.lock].valid := false;
  else
  end;
end;

function stage_count_valid(): 0 .. 2;
var count: 0 .. 2;
begin
  count := 0;
  for s: stage_t do
    if stage[s].valid then
      count := count + 1;
    end;
  end;
  return count;
end;

function quiescent(): boolean;
begin
  return in_count = 0 & fwd_count = 0 & rsp_count = 0 &
         (forall s: stage_t do !stage[s].valid end);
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
  for l: lock_t do
    token_home[l] := true;
    undefine last_accepted[l];
    last_accepted[l].valid := false;
  end;
end;

-- one clock cycle, inputs chosen by the ruleset

ruleset new_kind: req_kind_t; new_lock: lock_t; new_src: requester_t; new_poison: boolean;
        inject: boolean; out_ready: boolean do
  rule "cycle"
    (!inject | (injected < REQUEST_LIMIT & in_count < IN_DEPTH)) &
    (inject | (new_kind = ACQ & new_lock = 0 & !new_poison)) &
    (new_kind = REL | !new_poison)
  ==>
  var sweep_done: boolean;
      accept: boolean;
      next_stage: array [stage_t] of stage_reg_t;
      next_write: write_reg_t;
      view: row_t;
      out: output_t;
      serial_out: output_t;
      request: request_t;
      set: set_t;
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
        view := last_write.row;
      end;

      assert view = serial_table[set] "stage 2 row differs from the serial table";

      decide(view, request, out);
      decide(serial_table[set], request, serial_out);
      assert out = serial_out "output differs from the serial reference";
      check_output(request, out);
      cover "FWD" out.kind = FWD;
      cover "NACK" out.kind = NACK;
      cover "REL dropped" out.kind = DROP;
      cover "kept poisoned entry granted" out.kind = GRANT & out.poison;
      cover "kept poisoned entry evicted" out.kind = GRANT & !out.poison & out.evicted;

      next_write.valid := true;
      next_write.set := set;
      next_write.row := view;

      switch out.kind
      case FWD:
        assert fwd_count < OUT_DEPTH "forward output overflow";
        fwd_count := fwd_count + 1;
      case DROP:
      else
        assert rsp_count < OUT_DEPTH "response output overflow";
        rsp_count := rsp_count + 1;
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
        next_stage[2].row := last_write.row;
      end;
    end;

    -- stage 0: accept and read, data appears next cycle
    -- The read returns old data when it meets a write to the same row at the
    -- same edge, which the stage 1 merge repairs.
    -- An accepted request reserves a slot in both outputs, so stage 2 never
    -- stalls and the bypass distances stay fixed.
    sweep_done := sweep_row = SET_COUNT | (EARLY_SWEEP_DONE & sweep_row = SET_COUNT - 1);
    accept := sweep_done & in_count > 0 &
              fwd_count + stage_count_valid() < OUT_DEPTH &
              rsp_count + stage_count_valid() < OUT_DEPTH;
    cover "request waits for the sweep" !sweep_done & in_count > 0;
    cover "input held by the outputs" sweep_done & in_count > 0 & !accept;
    if accept then
      next_stage[1].valid := true;
      next_stage[1].req := in_queue[0];
      next_stage[1].row := table[set_of(in_queue[0].lock)];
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
      undefine request;
      request.kind := new_kind;
      request.lock := new_lock;
      request.src := new_src;
      if new_kind = REL then
        request.poison := new_poison;
      end;
      in_queue[in_count] := request;
      in_count := in_count + 1;
      injected := injected + 1;
    end;

    stage := next_stage;
    last_write := next_write;
  end;
end;

-- properties

invariant "table equals the serial reference"
  sweep_row = SET_COUNT ->
  forall s: set_t do
    forall w: way_t do
      table[s][w].valid = serial_table[s][w].valid &
      (table[s][w].valid ->
        (table[s][w].lock = serial_table[s][w].lock &
         table[s][w].tail_valid = serial_table[s][w].tail_valid &
         table[s][w].poisoned = serial_table[s][w].poisoned &
         (table[s][w].tail_valid -> table[s][w].tail = serial_table[s][w].tail)))
    end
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

invariant "token at home exactly when no entry has a tail"
  sweep_row = SET_COUNT & quiescent() ->
  forall l: lock_t do
    token_home[l] =
      !(exists w: way_t do
          table[set_of(l)][w].valid & table[set_of(l)][w].lock = l & table[set_of(l)][w].tail_valid
        end)
  end;

liveness "pipeline and outputs drain"
  quiescent();
