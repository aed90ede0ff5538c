const
  ENTRY_COUNT: 3;
  REQ_CREDIT_LIMIT: 2;
  RXDAT_CREDIT_LIMIT: 1;
  TXRSP_CREDIT_LIMIT: 1;
  TXDAT_CREDIT_LIMIT: 1;
  TXN_COUNT: 3;
  REQUEST_LIMIT: 2;
  TILE_OP_LIMIT: 1;
  AMO_DEPTH: 2;
  DEACTIVATE_LIMIT: 1;
  RESET_LIMIT: 1;
  CHI_RESET_LIMIT: 1;
  GENERATION_COUNT: 2;
  VALUE_COUNT: 4;
  ORDER_DEPTH: 5;

  -- planted faults, each set to true only in a build copy
  ISSUE_ANY_READY: false;
  COMP_WITH_DBID: false;
  CREDIT_BUSY_ENTRY: false;
  GEN_NOT_CHECKED: false;
  NO_TX_REACTIVATION: false;
  NO_DRAIN_WAIT: false;

type
  entry_t: 0 .. ENTRY_COUNT - 1;
  txn_t: 0 .. TXN_COUNT - 1;
  value_t: 0 .. VALUE_COUNT - 1;
  generation_t: 0 .. GENERATION_COUNT - 1;

  -- READ_ALIAS_3 stands for every request answered with a non-data error
  opcode_t: enum { READ_NO_SNP, WRITE_NO_SNP_PTL, ATOMIC_STORE_ADD, ATOMIC_LOAD_ADD, READ_ALIAS_3 };
  rsp_opcode_t: enum { DBID_RESP, COMP, COMP_DBID_RESP };
  phase_t: enum { WAITING, ISSUED, DONE };
  txn_state_t: enum { IDLE, SENT, GOT_DBID, DATA_SENT };
  source_t: enum { FROM_TILE, FROM_CHI };
  -- IN_RESET is rst_ni low or the first 3 cycles after it rises
  slice_state_t: enum { RUNNING, IN_RESET, ZEROING };

  req_flit_t: record
    link: boolean;
    txn: txn_t;
    opcode: opcode_t;
  end;

  wdat_flit_t: record
    link: boolean;
    dbid: entry_t;
    data: value_t;
  end;

  rsp_flit_t: record
    link: boolean;
    opcode: rsp_opcode_t;
    txn: txn_t;
    dbid: entry_t;
    resp_error: boolean;
  end;

  rdat_flit_t: record
    link: boolean;
    txn: txn_t;
    data: value_t;
    resp_error: boolean;
  end;

  -- granted is the port's count of credits it has sent and not yet had back, held
  -- is the partner's. Credits reach the transmitter in the cycle they are sent.
  rxreq_chan_t: record
    granted: 0 .. REQ_CREDIT_LIMIT;
    held: 0 .. REQ_CREDIT_LIMIT;
    count: 0 .. REQ_CREDIT_LIMIT;
    slot: array [0 .. REQ_CREDIT_LIMIT - 1] of req_flit_t;
  end;

  rxdat_chan_t: record
    granted: 0 .. RXDAT_CREDIT_LIMIT;
    held: 0 .. RXDAT_CREDIT_LIMIT;
    count: 0 .. RXDAT_CREDIT_LIMIT;
    slot: array [0 .. RXDAT_CREDIT_LIMIT - 1] of wdat_flit_t;
  end;

  entry_rec_t: record
    busy: boolean;
    opcode: opcode_t;
    txn: txn_t;
    phase: phase_t;
    dbid_owed: boolean;
    has_data: boolean;
    data: value_t;
    result: value_t;
    resp_error: boolean;
  end;

  issue_queue_t: record
    count: 0 .. ENTRY_COUNT;
    slot: array [0 .. ENTRY_COUNT - 1] of entry_t;
  end;

  -- txn and orphan are check fields that the hardware does not carry
  amo_op_t: record
    source: source_t;
    entry: entry_t;
    generation: generation_t;
    opcode: opcode_t;
    data: value_t;
    txn: txn_t;
    orphan: boolean;
  end;

  amo_queue_t: record
    count: 0 .. AMO_DEPTH;
    slot: array [0 .. AMO_DEPTH - 1] of amo_op_t;
  end;

  txn_rec_t: record
    state: txn_state_t;
    opcode: opcode_t;
    dbid: entry_t;
    executed: boolean;
    error_expected: boolean;
    expect: value_t;
  end;

  order_item_t: record
    txn: txn_t;
    opcode: opcode_t;
    orphan: boolean;
    issued: boolean;
  end;

  order_t: record
    count: 0 .. ORDER_DEPTH;
    slot: array [0 .. ORDER_DEPTH - 1] of order_item_t;
  end;

var
  -- link handshake, in = partner to port, out = port to partner
  in_req: boolean;
  in_ack: boolean;
  out_req: boolean;
  out_ack: boolean;

  rxreq: rxreq_chan_t;
  rxdat: rxdat_chan_t;
  -- credits the port holds on TXRSP and TXDAT, which the partner takes each flit
  -- off in the cycle it is sent
  txrsp_held: 0 .. TXRSP_CREDIT_LIMIT;
  txdat_held: 0 .. TXDAT_CREDIT_LIMIT;

  -- port, on chi_rst_ni
  entry: array [entry_t] of entry_rec_t;
  issue_queue: issue_queue_t;
  drain_wait: boolean;

  -- advanced by either reset
  generation: generation_t;

  -- slice, on rst_ni
  slice_state: slice_state_t;
  amo: amo_queue_t;
  memory: value_t;
  tile_ops_left: 0 .. TILE_OP_LIMIT;
  tile_pending: boolean;

  -- partner
  txn: array [txn_t] of txn_rec_t;
  requests_left: 0 .. REQUEST_LIMIT;
  deactivations_left: 0 .. DEACTIVATE_LIMIT;

  resets_left: 0 .. RESET_LIMIT;
  chi_resets_left: 0 .. CHI_RESET_LIMIT;

  -- check state only
  order: order_t;
  reference_memory: value_t;

-- operations

function operand(t: txn_t): value_t;
begin
  return t + 1;
end;

function needs_data(op: opcode_t): boolean;
begin
  return op != READ_NO_SNP & op != READ_ALIAS_3;
end;

function returns_data(op: opcode_t): boolean;
begin
  return op = READ_NO_SNP | op = ATOMIC_LOAD_ADD | op = READ_ALIAS_3;
end;

function amo_next(op: opcode_t; old: value_t; data: value_t): value_t;
begin
  switch op
  case WRITE_NO_SNP_PTL:
    return data;
  case ATOMIC_STORE_ADD, ATOMIC_LOAD_ADD:
    return (old + data) % VALUE_COUNT;
  else
    return old;
  end;
end;

-- the reference follows the opcode table, not the AMO unit's code
function reference_next(op: opcode_t; old: value_t; data: value_t): value_t;
var sum: 0 .. 2 * VALUE_COUNT;
begin
  if op = READ_NO_SNP then
    return old;
  elsif op = WRITE_NO_SNP_PTL then
    return data;
  end;
  sum := old + data;
  if sum >= VALUE_COUNT then
    return sum - VALUE_COUNT;
  end;
  return sum;
end;

-- link state

function in_running(): boolean;
begin
  return in_req & in_ack;
end;

function out_running(): boolean;
begin
  return out_req & out_ack;
end;

-- channels

procedure send_req(f: req_flit_t);
begin
  assert rxreq.held > 0 "flit sent without a credit";
  rxreq.held := rxreq.held - 1;
  rxreq.slot[rxreq.count] := f;
  rxreq.count := rxreq.count + 1;
end;

procedure pop_req();
begin
  for i: 0 .. REQ_CREDIT_LIMIT - 1 do
    if i + 1 < rxreq.count then
      rxreq.slot[i] := rxreq.slot[i + 1];
    end;
  end;
  rxreq.count := rxreq.count - 1;
  undefine rxreq.slot[rxreq.count];
  rxreq.granted := rxreq.granted - 1;
end;

procedure send_wdat(f: wdat_flit_t);
begin
  assert rxdat.held > 0 "flit sent without a credit";
  rxdat.held := rxdat.held - 1;
  rxdat.slot[rxdat.count] := f;
  rxdat.count := rxdat.count + 1;
end;

procedure pop_wdat();
begin
  for i: 0 .. RXDAT_CREDIT_LIMIT - 1 do
    if i + 1 < rxdat.count then
      rxdat.slot[i] := rxdat.slot[i + 1];
    end;
  end;
  rxdat.count := rxdat.count - 1;
  undefine rxdat.slot[rxdat.count];
  rxdat.granted := rxdat.granted - 1;
end;

procedure clear_channels();
begin
  undefine rxreq;
  rxreq.granted := 0;
  rxreq.held := 0;
  rxreq.count := 0;
  undefine rxdat;
  rxdat.granted := 0;
  rxdat.held := 0;
  rxdat.count := 0;
  txrsp_held := 0;
  txdat_held := 0;
end;

-- request order, kept from arrival at the port until execution

procedure order_append(t: txn_t; op: opcode_t);
begin
  assert order.count < ORDER_DEPTH "order record overflow";
  order.slot[order.count].txn := t;
  order.slot[order.count].opcode := op;
  order.slot[order.count].orphan := false;
  order.slot[order.count].issued := false;
  order.count := order.count + 1;
end;

procedure order_remove(k: 0 .. ORDER_DEPTH - 1);
begin
  for i: 0 .. ORDER_DEPTH - 2 do
    if k <= i & i + 1 < order.count then
      order.slot[i] := order.slot[i + 1];
    end;
  end;
  order.count := order.count - 1;
  undefine order.slot[order.count];
end;

procedure order_mark_issued(t: txn_t);
begin
  for i: 0 .. ORDER_DEPTH - 1 do
    if i < order.count & !order.slot[i].orphan & order.slot[i].txn = t then
      order.slot[i].issued := true;
    end;
  end;
end;

-- tracker

function free_entries(): 0 .. ENTRY_COUNT;
var n: 0 .. ENTRY_COUNT;
begin
  n := 0;
  for e: entry_t do
    if !entry[e].busy then
      n := n + 1;
    end;
  end;
  return n;
end;

-- the fault counts an entry as free once its answer is in
function credit_free_entries(): 0 .. ENTRY_COUNT;
var n: 0 .. ENTRY_COUNT;
begin
  n := 0;
  for e: entry_t do
    if !entry[e].busy | (CREDIT_BUSY_ENTRY & entry[e].phase = DONE) then
      n := n + 1;
    end;
  end;
  return n;
end;

function completion_ready(e: entry_t): boolean;
begin
  return entry[e].busy & entry[e].phase = DONE & !entry[e].dbid_owed &
         (entry[e].has_data | !needs_data(entry[e].opcode));
end;

function data_ready(e: entry_t): boolean;
begin
  return entry[e].has_data | !needs_data(entry[e].opcode);
end;

procedure free_entry(e: entry_t);
begin
  undefine entry[e];
  entry[e].busy := false;
end;

procedure issue_remove(k: 0 .. ENTRY_COUNT - 1);
begin
  for i: 0 .. ENTRY_COUNT - 2 do
    if k <= i & i + 1 < issue_queue.count then
      issue_queue.slot[i] := issue_queue.slot[i + 1];
    end;
  end;
  issue_queue.count := issue_queue.count - 1;
  undefine issue_queue.slot[issue_queue.count];
end;

procedure clear_issue_queue();
begin
  undefine issue_queue;
  issue_queue.count := 0;
end;

procedure port_take_request(f: req_flit_t);
var e: entry_t;
    found: boolean;
begin
  found := false;
  for k: entry_t do
    if !found & !entry[k].busy then
      e := k;
      found := true;
    end;
  end;
  assert found "request with no free entry";

  undefine entry[e];
  entry[e].busy := true;
  entry[e].opcode := f.opcode;
  entry[e].txn := f.txn;
  entry[e].dbid_owed := needs_data(f.opcode);
  entry[e].has_data := false;
  entry[e].resp_error := false;

  if slice_state = IN_RESET then
    cover "request taken while rst_ni is low" true;
    entry[e].phase := DONE;
    entry[e].resp_error := true;
    txn[f.txn].error_expected := true;
  else
    cover "request taken while the sync memory is zeroed" slice_state = ZEROING;
    entry[e].phase := WAITING;
    issue_queue.slot[issue_queue.count] := e;
    issue_queue.count := issue_queue.count + 1;
    if f.opcode = READ_ALIAS_3 then
      entry[e].resp_error := true;
      txn[f.txn].error_expected := true;
    else
      order_append(f.txn, f.opcode);
    end;
  end;
end;

function credit_held_back(): boolean;
begin
  return rxreq.granted = free_entries() & rxreq.granted < REQ_CREDIT_LIMIT;
end;

function waits_behind_older(e: entry_t): boolean;
begin
  return entry[e].phase = WAITING & issue_queue.count > 0 & issue_queue.slot[0] != e;
end;

procedure port_take_data(f: wdat_flit_t);
var e: entry_t;
begin
  e := f.dbid;
  assert entry[e].busy & needs_data(entry[e].opcode) & !entry[e].dbid_owed &
         !entry[e].has_data "data flit for an entry that owes none";
  cover "data flit for an entry completed with an error" entry[e].resp_error;
  cover "write data ahead of an older request's data" waits_behind_older(e);
  entry[e].has_data := true;
  entry[e].data := f.data;
end;

-- AMO unit

procedure chi_answer(op: amo_op_t; old: value_t);
var e: entry_t;
begin
  e := op.entry;
  if entry[e].busy & entry[e].phase = ISSUED & (op.generation = generation | GEN_NOT_CHECKED) then
    assert !op.orphan "AMO answer from before the reset taken";
    entry[e].phase := DONE;
    entry[e].result := old;
  else
    cover "AMO answer from before chi_rst_ni dropped" op.orphan;
  end;
end;

procedure check_execution(op: amo_op_t; old: value_t);
var expect: value_t;
    item: order_item_t;
begin
  assert order.count > 0 "execution with no request outstanding";
  item := order.slot[0];
  assert item.txn = op.txn & item.orphan = op.orphan "execution order differs from request order";
  order_remove(0);

  expect := reference_memory;
  reference_memory := reference_next(item.opcode, reference_memory, operand(item.txn));
  assert old = expect "AMO unit read a value other than the reference";
  if !item.orphan then
    txn[item.txn].executed := true;
    txn[item.txn].expect := expect;
  end;
end;

procedure amo_push(op: amo_op_t);
begin
  amo.slot[amo.count] := op;
  amo.count := amo.count + 1;
end;

procedure amo_pop();
begin
  for i: 0 .. AMO_DEPTH - 2 do
    if i + 1 < amo.count then
      amo.slot[i] := amo.slot[i + 1];
    end;
  end;
  amo.count := amo.count - 1;
  undefine amo.slot[amo.count];
end;

-- partner

function wants_to_send(): boolean;
begin
  return (requests_left > 0 & exists t: txn_t do txn[t].state = IDLE endexists) |
         (exists t: txn_t do txn[t].state = GOT_DBID endexists);
end;

procedure partner_idle(t: txn_t);
begin
  undefine txn[t];
  txn[t].state := IDLE;
end;

procedure partner_take_rsp(f: rsp_flit_t);
var t: txn_t;
begin
  t := f.txn;
  assert txn[t].state != IDLE "response for an idle transaction";
  switch f.opcode
  case DBID_RESP:
    assert needs_data(txn[t].opcode) "DBIDResp for a request without data";
    assert txn[t].state = SENT "second DBIDResp";
    assert !f.resp_error "DBIDResp with an error";
    txn[t].state := GOT_DBID;
    txn[t].dbid := f.dbid;
  case COMP_DBID_RESP:
    assert txn[t].state = SENT "CompDBIDResp after DBIDResp";
    assert txn[t].executed | txn[t].error_expected "completion before execution";
    txn[t].state := GOT_DBID;
    txn[t].dbid := f.dbid;
  case COMP:
    assert txn[t].opcode = WRITE_NO_SNP_PTL | txn[t].opcode = ATOMIC_STORE_ADD
      "Comp for a request that expects CompData";
    assert txn[t].state = DATA_SENT "Comp before the write data";
    assert txn[t].executed | txn[t].error_expected "completion before execution";
    assert f.resp_error = txn[t].error_expected "Comp error differs from the reference";
    cover "write completed with an error" f.resp_error;
    partner_idle(t);
  end;
end;

procedure partner_take_rdat(f: rdat_flit_t);
var t: txn_t;
begin
  t := f.txn;
  assert txn[t].state != IDLE "response for an idle transaction";
  assert returns_data(txn[t].opcode) "CompData for a request that expects Comp";
  if txn[t].opcode = ATOMIC_LOAD_ADD then
    assert txn[t].state = DATA_SENT "CompData before the write data";
  else
    assert txn[t].state = SENT "CompData state";
  end;
  assert txn[t].executed | txn[t].error_expected "completion before execution";
  assert f.resp_error = txn[t].error_expected "CompData error differs from the reference";
  if !f.resp_error then
    assert f.data = txn[t].expect "CompData value differs from the reference";
  end;
  cover "read completed with an error" f.resp_error;
  partner_idle(t);
end;

procedure send_rsp(f: rsp_flit_t);
begin
  assert txrsp_held > 0 "flit sent without a credit";
  assert out_ack "flit reaches a receiver in STOP";
  txrsp_held := txrsp_held - 1;
  if !f.link then
    partner_take_rsp(f);
  end;
end;

procedure send_rdat(f: rdat_flit_t);
begin
  assert txdat_held > 0 "flit sent without a credit";
  assert out_ack "flit reaches a receiver in STOP";
  txdat_held := txdat_held - 1;
  if !f.link then
    partner_take_rdat(f);
  end;
end;

function quiescent(): boolean;
begin
  return (forall t: txn_t do txn[t].state = IDLE end) &
         (forall e: entry_t do !entry[e].busy end) &
         amo.count = 0 & !tile_pending &
         rxreq.count = 0 & rxdat.count = 0;
end;

-- cover and guard helpers

function port_busy(): boolean;
begin
  return exists e: entry_t do entry[e].busy endexists;
end;

function partner_busy(): boolean;
begin
  return exists t: txn_t do txn[t].state != IDLE endexists;
end;

function partner_executed(): boolean;
begin
  return exists t: txn_t do txn[t].state != IDLE & txn[t].executed endexists;
end;

function write_data_owed(): boolean;
begin
  return exists e: entry_t do
           entry[e].busy & needs_data(entry[e].opcode) & !entry[e].has_data
         endexists;
end;

function chi_op_in_amo(): boolean;
begin
  return exists i: 0 .. AMO_DEPTH - 1 do
           i < amo.count & amo.slot[i].source = FROM_CHI
         endexists;
end;

function stale_generation_in_amo(): boolean;
begin
  return exists i: 0 .. AMO_DEPTH - 1 do
           i < amo.count & amo.slot[i].source = FROM_CHI & amo.slot[i].generation = generation
         endexists;
end;

function request_waits_to_issue(): boolean;
begin
  return exists e: entry_t do
           entry[e].busy & entry[e].phase = WAITING & !entry[e].resp_error
         endexists;
end;

-- start

startstate "reset"
begin
  in_req := false;
  in_ack := false;
  out_req := false;
  out_ack := false;
  clear_channels();
  for e: entry_t do
    free_entry(e);
  end;
  clear_issue_queue();
  drain_wait := false;
  generation := 0;
  slice_state := RUNNING;
  undefine amo;
  amo.count := 0;
  memory := 0;
  tile_ops_left := TILE_OP_LIMIT;
  tile_pending := false;
  for t: txn_t do
    partner_idle(t);
  end;
  requests_left := REQUEST_LIMIT;
  deactivations_left := DEACTIVATE_LIMIT;
  resets_left := RESET_LIMIT;
  chi_resets_left := CHI_RESET_LIMIT;
  undefine order;
  order.count := 0;
  reference_memory := 0;
end;

-- partner transmitter, RXREQ and RXDAT of the port

rule "partner raises TXLINKACTIVEREQ"
  !in_req & !in_ack & !out_ack & (wants_to_send() | out_req)
==>
begin
  cover "partner activates to follow the port" out_req & !wants_to_send();
  in_req := true;
end;

rule "partner lowers TXLINKACTIVEREQ"
  in_running() & out_ack & deactivations_left > 0
==>
begin
  cover "partner deactivates with requests outstanding" partner_busy();
  deactivations_left := deactivations_left - 1;
  in_req := false;
end;

ruleset op: opcode_t do
  rule "partner sends request"
    in_running() & rxreq.held > 0 & requests_left > 0 &
    exists t: txn_t do txn[t].state = IDLE endexists
  ==>
  var f: req_flit_t;
      found: boolean;
  begin
    found := false;
    for t: txn_t do
      if !found & txn[t].state = IDLE then
        found := true;
        undefine txn[t];
        txn[t].state := SENT;
        txn[t].opcode := op;
        txn[t].executed := false;
        txn[t].error_expected := false;
        undefine f;
        f.link := false;
        f.txn := t;
        f.opcode := op;
      end;
    end;
    requests_left := requests_left - 1;
    send_req(f);
  end;
end;

ruleset t: txn_t do
  rule "partner sends write data"
    in_running() & rxdat.held > 0 & txn[t].state = GOT_DBID
  ==>
  var f: wdat_flit_t;
  begin
    undefine f;
    f.link := false;
    f.dbid := txn[t].dbid;
    f.data := operand(t);
    send_wdat(f);
    txn[t].state := DATA_SENT;
  end;
end;

rule "partner returns REQ credit by link flit"
  !in_req & in_ack & rxreq.held > 0
==>
var f: req_flit_t;
begin
  undefine f;
  f.link := true;
  send_req(f);
end;

rule "partner returns RXDAT credit by link flit"
  !in_req & in_ack & rxdat.held > 0
==>
var f: wdat_flit_t;
begin
  undefine f;
  f.link := true;
  send_wdat(f);
end;

-- partner receiver, TXRSP and TXDAT of the port

rule "partner raises RXLINKACTIVEACK"
  out_req & !out_ack & in_req
==>
begin
  out_ack := true;
end;

rule "partner lowers RXLINKACTIVEACK"
  !out_req & out_ack & !in_req & txrsp_held = 0 & txdat_held = 0
==>
begin
  out_ack := false;
end;

-- a credit sent as DEACTIVATE begins is permitted and comes back by link flit
rule "partner sends TXRSP credit"
  out_ack & txrsp_held < TXRSP_CREDIT_LIMIT
==>
begin
  cover "TXRSP credit reaches the port in DEACTIVATE" !out_req;
  txrsp_held := txrsp_held + 1;
end;

rule "partner sends TXDAT credit"
  out_ack & txdat_held < TXDAT_CREDIT_LIMIT
==>
begin
  txdat_held := txdat_held + 1;
end;

-- port receiver

rule "port raises RXLINKACTIVEACK"
  in_req & !in_ack & out_req
==>
begin
  cover "link up while an operation from before chi_rst_ni is in the AMO unit" drain_wait;
  in_ack := true;
end;

rule "port lowers RXLINKACTIVEACK"
  !in_req & in_ack & !out_req & rxreq.granted = 0 & rxdat.granted = 0
==>
begin
  in_ack := false;
end;

rule "port sends REQ credit"
  in_running() & slice_state = RUNNING & (!drain_wait | NO_DRAIN_WAIT) &
  rxreq.granted < REQ_CREDIT_LIMIT & rxreq.granted < credit_free_entries()
==>
begin
  rxreq.granted := rxreq.granted + 1;
  rxreq.held := rxreq.held + 1;
end;

rule "port sends RXDAT credit"
  in_running() & rxdat.granted < RXDAT_CREDIT_LIMIT
==>
begin
  rxdat.granted := rxdat.granted + 1;
  rxdat.held := rxdat.held + 1;
end;

rule "port takes RXREQ flit"
  rxreq.count > 0
==>
var f: req_flit_t;
begin
  assert in_ack "flit reaches a receiver in STOP";
  f := rxreq.slot[0];
  pop_req();
  if f.link then
    cover "REQ credit returned by link flit" true;
  else
    cover "request taken in DEACTIVATE" !in_req;
    port_take_request(f);
    cover "tracker full" free_entries() = 0;
    cover "REQ credit held back for a busy entry" credit_held_back();
  end;
end;

rule "port takes RXDAT flit"
  rxdat.count > 0
==>
var f: wdat_flit_t;
begin
  assert in_ack "flit reaches a receiver in STOP";
  f := rxdat.slot[0];
  pop_wdat();
  if !f.link then
    port_take_data(f);
  end;
end;

-- port transmitter

rule "port raises TXLINKACTIVEREQ"
  !out_req & !out_ack & !in_ack &
  (in_req | (!NO_TX_REACTIVATION & port_busy()))
==>
begin
  cover "port reactivates to send responses it owes" !in_req;
  out_req := true;
end;

-- TX follows RX into DEACTIVATE, with or without responses owed
rule "port lowers TXLINKACTIVEREQ"
  out_running() & !in_req & in_ack
==>
begin
  cover "port deactivates with responses owed" port_busy();
  out_req := false;
end;

rule "port returns TXRSP credit by link flit"
  !out_req & out_ack & txrsp_held > 0
==>
var f: rsp_flit_t;
begin
  cover "TXRSP credit returned by link flit" true;
  undefine f;
  f.link := true;
  send_rsp(f);
end;

rule "port returns TXDAT credit by link flit"
  !out_req & out_ack & txdat_held > 0
==>
var f: rdat_flit_t;
begin
  undefine f;
  f.link := true;
  send_rdat(f);
end;

ruleset e: entry_t do
  rule "port sends DBIDResp"
    entry[e].busy & entry[e].dbid_owed & out_running() & txrsp_held > 0
  ==>
  var f: rsp_flit_t;
  begin
    undefine f;
    f.link := false;
    f.opcode := DBID_RESP;
    f.txn := entry[e].txn;
    f.dbid := e;
    f.resp_error := false;
    if COMP_WITH_DBID & !returns_data(entry[e].opcode) then
      f.opcode := COMP_DBID_RESP;
    end;
    send_rsp(f);
    entry[e].dbid_owed := false;
  end;

  rule "port sends Comp"
    completion_ready(e) & !returns_data(entry[e].opcode) & out_running() & txrsp_held > 0
  ==>
  var f: rsp_flit_t;
  begin
    undefine f;
    f.link := false;
    f.opcode := COMP;
    f.txn := entry[e].txn;
    f.dbid := e;
    f.resp_error := entry[e].resp_error;
    send_rsp(f);
    free_entry(e);
  end;

  rule "port sends CompData"
    completion_ready(e) & returns_data(entry[e].opcode) & out_running() & txdat_held > 0
  ==>
  var f: rdat_flit_t;
  begin
    undefine f;
    f.link := false;
    f.txn := entry[e].txn;
    f.resp_error := entry[e].resp_error;
    if !entry[e].resp_error then
      f.data := entry[e].result;
    end;
    send_rdat(f);
    free_entry(e);
  end;
end;

-- issue in request order, each when its data is present

ruleset k: 0 .. ENTRY_COUNT - 1 do
  rule "port completes a refused request at the issue point"
    k < issue_queue.count & (k = 0 | ISSUE_ANY_READY) & data_ready(issue_queue.slot[k]) &
    entry[issue_queue.slot[k]].resp_error
  ==>
  begin
    cover "refused request completed behind an operation in the AMO unit" chi_op_in_amo();
    entry[issue_queue.slot[k]].phase := DONE;
    issue_remove(k);
  end;

  rule "port issues to the AMO unit"
    k < issue_queue.count & (k = 0 | ISSUE_ANY_READY) & data_ready(issue_queue.slot[k]) &
    !entry[issue_queue.slot[k]].resp_error & amo.count < AMO_DEPTH & slice_state = RUNNING
  ==>
  var e: entry_t;
      op: amo_op_t;
  begin
    e := issue_queue.slot[k];
    cover "issue with a tile operation ahead" amo.count > 0 & amo.slot[0].source = FROM_TILE;
    undefine op;
    op.source := FROM_CHI;
    op.entry := e;
    op.generation := generation;
    op.opcode := entry[e].opcode;
    if needs_data(entry[e].opcode) then
      op.data := entry[e].data;
    end;
    op.txn := entry[e].txn;
    op.orphan := false;
    amo_push(op);
    order_mark_issued(entry[e].txn);
    entry[e].phase := ISSUED;
    issue_remove(k);
  end;
end;

-- tile traffic to the same word

rule "tile sends AtomicLoad ADD"
  tile_ops_left > 0 & !tile_pending & amo.count < AMO_DEPTH & slice_state = RUNNING
==>
var op: amo_op_t;
begin
  undefine op;
  op.source := FROM_TILE;
  op.opcode := ATOMIC_LOAD_ADD;
  op.data := 1;
  amo_push(op);
  tile_ops_left := tile_ops_left - 1;
  tile_pending := true;
end;

rule "AMO unit executes"
  amo.count > 0 & slice_state = RUNNING
==>
var op: amo_op_t;
    old: value_t;
begin
  op := amo.slot[0];
  amo_pop();
  old := memory;
  memory := amo_next(op.opcode, old, op.data);
  if op.source = FROM_TILE then
    cover "tile operation between CHI operations" order.count > 0 & partner_executed();
    assert old = reference_memory "tile result differs from the reference";
    reference_memory := reference_next(ATOMIC_LOAD_ADD, reference_memory, 1);
    tile_pending := false;
  else
    check_execution(op, old);
    chi_answer(op, old);
    if drain_wait & !chi_op_in_amo() then
      drain_wait := false;
    end;
  end;
end;

-- resets

-- rst_ni alone: the slice and its AMO unit reset, the link stays up and the port
-- completes every entry that has not executed with an error
rule "rst_ni pulse"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  cover "rst_ni with an operation in the AMO unit" amo.count > 0;
  cover "rst_ni with write data still owed" write_data_owed();

  slice_state := IN_RESET;
  undefine amo;
  amo.count := 0;
  tile_pending := false;
  memory := 0;
  drain_wait := false;
  generation := (generation + 1) % GENERATION_COUNT;

  for e: entry_t do
    if entry[e].busy & entry[e].phase != DONE then
      entry[e].phase := DONE;
      entry[e].resp_error := true;
    end;
  end;
  clear_issue_queue();

  for i: 0 .. ORDER_DEPTH - 1 do
    if i < order.count & !order.slot[i].orphan then
      txn[order.slot[i].txn].error_expected := true;
    end;
  end;
  undefine order;
  order.count := 0;
  reference_memory := 0;
end;

rule "rst_ni ends"
  slice_state = IN_RESET
==>
begin
  slice_state := ZEROING;
end;

rule "sync memory zeroing ends"
  slice_state = ZEROING
==>
begin
  cover "zeroing ends with a request waiting to issue" request_waits_to_issue();
  slice_state := RUNNING;
end;

-- chi_rst_ni alone: port and partner link layers and the tracker clear, and the
-- operations already in the AMO unit still execute. The port sees the slice's
-- count of CHI operations in the AMO unit and sends no REQ credit until it is zero.
rule "chi_rst_ni pulse"
  chi_resets_left > 0
==>
begin
  chi_resets_left := chi_resets_left - 1;
  cover "chi_rst_ni with a CHI operation in the AMO unit" chi_op_in_amo();
  generation := (generation + 1) % GENERATION_COUNT;
  cover "generation wraps onto an operation in the AMO unit" stale_generation_in_amo();
  drain_wait := chi_op_in_amo();

  in_req := false;
  in_ack := false;
  out_req := false;
  out_ack := false;
  clear_channels();
  for e: entry_t do
    free_entry(e);
  end;
  clear_issue_queue();

  for i: 0 .. AMO_DEPTH - 1 do
    if i < amo.count & amo.slot[i].source = FROM_CHI then
      amo.slot[i].orphan := true;
    end;
  end;
  for i: 0 .. ORDER_DEPTH - 1 do
    if i < order.count & order.slot[i].issued then
      order.slot[i].orphan := true;
    end;
  end;
  for i: 0 .. ORDER_DEPTH - 1 do
    if order.count > ORDER_DEPTH - 1 - i then
      if !order.slot[ORDER_DEPTH - 1 - i].orphan then
        order_remove(ORDER_DEPTH - 1 - i);
      end;
    end;
  end;

  for t: txn_t do
    partner_idle(t);
  end;
end;

rule "quiescent"
  quiescent()
==>
begin
end;

-- properties

invariant "credit count matches the credits held and flits in flight"
  rxreq.granted = rxreq.held + rxreq.count &
  rxdat.granted = rxdat.held + rxdat.count;

invariant "REQ credits only against free entries"
  rxreq.granted <= free_entries();

invariant "a stopped link holds no credit"
  ((!in_req & !in_ack) -> rxreq.granted = 0 & rxdat.granted = 0) &
  ((!out_req & !out_ack) -> txrsp_held = 0 & txdat_held = 0);

invariant "memory equals the reference"
  memory = reference_memory;

invariant "issue queue holds the waiting entries in request order"
  forall e: entry_t do
    (entry[e].busy & entry[e].phase = WAITING) ->
    exists k: 0 .. ENTRY_COUNT - 1 do k < issue_queue.count & issue_queue.slot[k] = e endexists
  end;

invariant "quiescent state is clean"
  quiescent() -> order.count = 0;

liveness "every transaction can complete"
  quiescent();
