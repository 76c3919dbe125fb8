-- Queue protocol of Trefoil-NVMe, message by message

const
  SQ_COUNT : 2;
  SQ_SIZE : 2;
  CQ_SIZE : 2;
  TAG_COUNT : 2;
  CID_COUNT : 2;
  DOORBELL_DEPTH : 2;
  WRITE_DEPTH : 4;
  RESPONSE_DEPTH : 3;

type
  sq_t : 0..SQ_COUNT-1;
  sq_slot_t : 0..SQ_SIZE-1;
  cq_slot_t : 0..CQ_SIZE-1;
  tag_t : 0..TAG_COUNT-1;
  cid_t : scalarset(CID_COUNT);
  tag_count_t : 0..TAG_COUNT;

  -- host view of one command, by SQ and CID
  command_e : enum { CMD_FREE, CMD_SUBMITTED, CMD_FETCHED, CMD_DATA, CMD_CQE, CMD_REAPED };

  command_t : record
    state : command_e;
    msix : boolean;
  end;

  cqe_t : record
    phase : boolean;
    sqid : sq_t;
    cid : cid_t;
    sqhd : sq_slot_t;
    fresh : boolean;
  end;

  doorbell_t : record
    is_cq : boolean;
    sqid : sq_t;
    value : 0..SQ_SIZE-1;
  end;

  write_e : enum { WR_DATA, WR_CQE, WR_MSIX };

  host_write_t : record
    kind : write_e;
    sqid : sq_t;
    cid : cid_t;
    slot : cq_slot_t;
    phase : boolean;
    sqhd : sq_slot_t;
  end;

  -- where a tag lives
  tag_e : enum { TAG_FREE, TAG_FETCH, TAG_EXEC, TAG_CPL, TAG_CQ };

  tag_state_t : record
    state : tag_e;
    sqid : sq_t;
    slot : sq_slot_t;
    cid : cid_t;
  end;

  response_e : enum { RSP_OK, RSP_FULL };

  response_t : record
    kind : response_e;
    slot : cq_slot_t;
    phase : boolean;
    sqhd : sq_slot_t;
  end;

  attempt_e : enum { TRY_FRESH, TRY_DRAIN, TRY_PARK };

  attempt_t : record
    kind : attempt_e;
    tag : tag_t;
  end;

var
  -- host driver
  command : array [sq_t] of array [cid_t] of command_t;
  sq_memory : array [sq_t] of array [sq_slot_t] of cid_t;
  sq_live : array [sq_t] of array [sq_slot_t] of boolean;
  host_sq_tail : array [sq_t] of sq_slot_t;
  host_sq_head : array [sq_t] of sq_slot_t;
  cq_memory : array [cq_slot_t] of cqe_t;
  host_cq_head : cq_slot_t;
  host_cq_phase : boolean;

  -- doorbell FIFO from the register block
  doorbell : array [0..DOORBELL_DEPTH-1] of doorbell_t;
  doorbell_count : 0..DOORBELL_DEPTH;

  -- queue table, with its drain event wire to the completion unit
  sq_tail : array [sq_t] of sq_slot_t;
  sq_issue : array [sq_t] of sq_slot_t;
  sq_consumed : array [sq_t] of sq_slot_t;
  sq_arrived : array [sq_t] of array [sq_slot_t] of boolean;
  sq_outstanding : array [sq_t] of tag_count_t;
  cq_tail : cq_slot_t;
  cq_phase : boolean;
  cq_head : cq_slot_t;
  cq_waiting : boolean;
  drain_pending : boolean;

  -- tags, fetch, execution
  tag : array [tag_t] of tag_state_t;

  -- completion unit
  post : array [tag_t] of tag_t;
  post_count : tag_count_t;
  attempt : array [tag_t] of attempt_t;
  attempt_count : tag_count_t;
  response : array [0..RESPONSE_DEPTH-1] of response_t;
  response_count : 0..RESPONSE_DEPTH;
  park : array [tag_t] of tag_t;
  park_count : tag_count_t;
  drain_ready : boolean;
  drain_busy : boolean;
  drain_seen : boolean;
  irq : array [tag_t] of host_write_t;
  irq_count : tag_count_t;

  -- posted host writes, one AXI ID
  write : array [0..WRITE_DEPTH-1] of host_write_t;
  write_count : 0..WRITE_DEPTH;

-- Ring helpers

function sq_next(i : sq_slot_t) : sq_slot_t;
begin
  if i = SQ_SIZE - 1 then return 0; else return i + 1; endif;
end;

function cq_next(i : cq_slot_t) : cq_slot_t;
begin
  if i = CQ_SIZE - 1 then return 0; else return i + 1; endif;
end;

-- FIFO helpers

procedure doorbell_push(is_cq : boolean; sqid : sq_t; value : sq_slot_t);
begin
  doorbell[doorbell_count].is_cq := is_cq;
  doorbell[doorbell_count].sqid := sqid;
  doorbell[doorbell_count].value := value;
  doorbell_count := doorbell_count + 1;
end;

procedure doorbell_pop();
var i : 0..DOORBELL_DEPTH;
begin
  i := 0;
  while i + 1 < doorbell_count do
    doorbell[i] := doorbell[i + 1];
    i := i + 1;
  end;
  undefine doorbell[doorbell_count - 1];
  doorbell_count := doorbell_count - 1;
end;

procedure write_push(w : host_write_t);
begin
  write[write_count] := w;
  write_count := write_count + 1;
end;

procedure write_pop();
var i : 0..WRITE_DEPTH;
begin
  i := 0;
  while i + 1 < write_count do
    write[i] := write[i + 1];
    i := i + 1;
  end;
  undefine write[write_count - 1];
  write_count := write_count - 1;
end;

procedure response_push(kind : response_e; slot : cq_slot_t; phase : boolean; sqhd : sq_slot_t);
begin
  assert response_count < RESPONSE_DEPTH "response channel overflow";
  undefine response[response_count];
  response[response_count].kind := kind;
  if kind = RSP_OK then
    response[response_count].slot := slot;
    response[response_count].phase := phase;
    response[response_count].sqhd := sqhd;
  endif;
  response_count := response_count + 1;
end;

procedure response_pop();
var i : 0..RESPONSE_DEPTH;
begin
  i := 0;
  while i + 1 < response_count do
    response[i] := response[i + 1];
    i := i + 1;
  end;
  undefine response[response_count - 1];
  response_count := response_count - 1;
end;

procedure post_push(t : tag_t);
begin
  post[post_count] := t;
  post_count := post_count + 1;
end;

procedure post_pop();
var i : 0..TAG_COUNT;
begin
  i := 0;
  while i + 1 < post_count do
    post[i] := post[i + 1];
    i := i + 1;
  end;
  undefine post[post_count - 1];
  post_count := post_count - 1;
end;

procedure attempt_push(kind : attempt_e; t : tag_t);
begin
  assert attempt_count < TAG_COUNT "attempt queue overflow";
  attempt[attempt_count].kind := kind;
  attempt[attempt_count].tag := t;
  attempt_count := attempt_count + 1;
end;

procedure attempt_pop();
var i : 0..TAG_COUNT;
begin
  i := 0;
  while i + 1 < attempt_count do
    attempt[i] := attempt[i + 1];
    i := i + 1;
  end;
  undefine attempt[attempt_count - 1];
  attempt_count := attempt_count - 1;
end;

procedure park_push(t : tag_t);
begin
  assert park_count < TAG_COUNT "park list overflow";
  park[park_count] := t;
  park_count := park_count + 1;
end;

procedure park_pop();
var i : 0..TAG_COUNT;
begin
  i := 0;
  while i + 1 < park_count do
    park[i] := park[i + 1];
    i := i + 1;
  end;
  undefine park[park_count - 1];
  park_count := park_count - 1;
end;

procedure irq_pop();
var i : 0..TAG_COUNT;
begin
  i := 0;
  while i + 1 < irq_count do
    irq[i] := irq[i + 1];
    i := i + 1;
  end;
  undefine irq[irq_count - 1];
  irq_count := irq_count - 1;
end;

-- The CQE write is accepted by the host interface. From here on the tag,
-- the outstanding count and the interrupt are released.
procedure issue_cqe(t : tag_t; r : response_t);
var w : host_write_t;
begin
  undefine w;
  w.kind := WR_CQE;
  w.sqid := tag[t].sqid;
  w.cid := tag[t].cid;
  w.slot := r.slot;
  w.phase := r.phase;
  w.sqhd := r.sqhd;
  write_push(w);

  w.kind := WR_MSIX;
  undefine w.slot;
  undefine w.phase;
  undefine w.sqhd;
  irq[irq_count] := w;
  irq_count := irq_count + 1;

  assert sq_outstanding[tag[t].sqid] > 0 "outstanding count underflow";
  sq_outstanding[tag[t].sqid] := sq_outstanding[tag[t].sqid] - 1;
  undefine tag[t];
  tag[t].state := TAG_FREE;
end;

function cq_blocked() : boolean;
begin
  return cq_waiting | park_count > 0;
end;

function cq_full() : boolean;
begin
  return cq_next(cq_tail) = cq_head;
end;

startstate "reset"
  undefine command;
  for s : sq_t do
    for c : cid_t do
      command[s][c].state := CMD_FREE;
      command[s][c].msix := false;
    end;
  end;
  undefine sq_memory;
  for s : sq_t do
    for i : sq_slot_t do
      sq_live[s][i] := false;
      sq_arrived[s][i] := false;
    end;
    host_sq_tail[s] := 0;
    host_sq_head[s] := 0;
    sq_tail[s] := 0;
    sq_issue[s] := 0;
    sq_consumed[s] := 0;
    sq_outstanding[s] := 0;
  end;
  undefine cq_memory;
  for i : cq_slot_t do
    cq_memory[i].phase := false;
    cq_memory[i].fresh := false;
  end;
  host_cq_head := 0;
  host_cq_phase := true;
  undefine doorbell;
  doorbell_count := 0;
  cq_tail := 0;
  cq_phase := true;
  cq_head := 0;
  cq_waiting := false;
  drain_pending := false;
  undefine tag;
  for t : tag_t do
    tag[t].state := TAG_FREE;
  end;
  undefine post;
  post_count := 0;
  undefine attempt;
  attempt_count := 0;
  undefine response;
  response_count := 0;
  undefine park;
  park_count := 0;
  drain_ready := false;
  drain_busy := false;
  drain_seen := false;
  undefine irq;
  irq_count := 0;
  undefine write;
  write_count := 0;
endstartstate;

------------------------------------------------------------------------
-- Host driver
------------------------------------------------------------------------

-- Submit a command and ring the SQ tail doorbell. The host reuses an SQ
-- slot only once the SQHD of a CQE has passed it.
ruleset s : sq_t; c : cid_t do
  rule "host submits"
    command[s][c].state = CMD_FREE & sq_next(host_sq_tail[s]) != host_sq_head[s]
    & doorbell_count < DOORBELL_DEPTH
  ==>
  begin
    assert !sq_live[s][host_sq_tail[s]] "SQHD passed an entry that was not fetched";
    sq_memory[s][host_sq_tail[s]] := c;
    sq_live[s][host_sq_tail[s]] := true;
    command[s][c].state := CMD_SUBMITTED;
    host_sq_tail[s] := sq_next(host_sq_tail[s]);
    doorbell_push(false, s, host_sq_tail[s]);
  end;
end;

-- Reap one CQE and ring the CQ head doorbell
rule "host reaps a CQE"
  cq_memory[host_cq_head].phase = host_cq_phase & doorbell_count < DOORBELL_DEPTH
==>
var e : cqe_t;
var i : sq_slot_t;
begin
  e := cq_memory[host_cq_head];
  assert e.fresh "host read a CQE slot not written in this phase";
  assert command[e.sqid][e.cid].state = CMD_CQE "CQE for a command that is not complete";
  i := host_sq_head[e.sqid];
  while i != e.sqhd do
    assert !sq_live[e.sqid][i] "SQHD passed an entry that was not fetched";
    i := sq_next(i);
  end;
  cq_memory[host_cq_head].fresh := false;
  if command[e.sqid][e.cid].msix then
    command[e.sqid][e.cid].state := CMD_FREE;
    command[e.sqid][e.cid].msix := false;
  else
    command[e.sqid][e.cid].state := CMD_REAPED;
  endif;
  host_sq_head[e.sqid] := e.sqhd;
  host_cq_head := cq_next(host_cq_head);
  if host_cq_head = 0 then
    host_cq_phase := !host_cq_phase;
  endif;
  doorbell_push(true, 0, host_cq_head);
end;

-- Posted writes reach host memory in AW order
rule "host memory takes a write"
  write_count > 0
==>
var w : host_write_t;
begin
  w := write[0];
  write_pop();
  switch w.kind
  case WR_DATA:
    assert command[w.sqid][w.cid].state = CMD_FETCHED "data for a command not fetched";
    command[w.sqid][w.cid].state := CMD_DATA;
  case WR_CQE:
    assert !cq_memory[w.slot].fresh "CQ written past the host head";
    assert command[w.sqid][w.cid].state = CMD_DATA "CQE before its data, or twice";
    assert w.phase != cq_memory[w.slot].phase "CQE written with a stale phase";
    cq_memory[w.slot].phase := w.phase;
    cq_memory[w.slot].sqid := w.sqid;
    cq_memory[w.slot].cid := w.cid;
    cq_memory[w.slot].sqhd := w.sqhd;
    cq_memory[w.slot].fresh := true;
    command[w.sqid][w.cid].state := CMD_CQE;
  case WR_MSIX:
    assert command[w.sqid][w.cid].state = CMD_CQE | command[w.sqid][w.cid].state = CMD_REAPED
      "MSI-X before its CQE";
    assert !command[w.sqid][w.cid].msix "second MSI-X for one CQE";
    if command[w.sqid][w.cid].state = CMD_REAPED then
      command[w.sqid][w.cid].state := CMD_FREE;
    else
      command[w.sqid][w.cid].msix := true;
    endif;
  endswitch;
end;

------------------------------------------------------------------------
-- Queue table
------------------------------------------------------------------------

rule "qtab takes a doorbell"
  doorbell_count > 0
==>
var d : doorbell_t;
begin
  d := doorbell[0];
  doorbell_pop();
  if d.is_cq then
    cq_head := d.value;
    if cq_waiting then
      cq_waiting := false;
      drain_pending := true;
    endif;
  else
    sq_tail[d.sqid] := d.value;
  endif;
end;

-- Reserve one entry and a tag, unless the SQ's CQ is blocked
ruleset s : sq_t do
  rule "qtab reserves and sqf fetches"
    sq_tail[s] != sq_issue[s] & !cq_blocked() & exists t : tag_t do tag[t].state = TAG_FREE endexists
  ==>
  var t : tag_t;
  begin
    t := 0;
    while tag[t].state != TAG_FREE do
      t := t + 1;
    end;
    tag[t].state := TAG_FETCH;
    tag[t].sqid := s;
    tag[t].slot := sq_issue[s];
    sq_issue[s] := sq_next(sq_issue[s]);
    sq_outstanding[s] := sq_outstanding[s] + 1;
  end;
end;

-- Reads return out of order
ruleset t : tag_t do
  rule "SQE read returns"
    tag[t].state = TAG_FETCH
  ==>
  var s : sq_t;
  var i : sq_slot_t;
  var c : cid_t;
  begin
    s := tag[t].sqid;
    i := tag[t].slot;
    assert sq_live[s][i] "fetched an SQ slot that holds no command";
    c := sq_memory[s][i];
    assert command[s][c].state = CMD_SUBMITTED "fetched a command twice";
    sq_live[s][i] := false;
    command[s][c].state := CMD_FETCHED;
    tag[t].state := TAG_EXEC;
    tag[t].cid := c;
    undefine tag[t].slot;
    sq_arrived[s][i] := true;

    -- The consumed head passes an entry once it and every older one have
    -- arrived. This fetch-done is in the SQ pipeline ahead of any SQHD read
    -- for the commands it carries.
    while sq_arrived[s][sq_consumed[s]] do
      sq_arrived[s][sq_consumed[s]] := false;
      sq_consumed[s] := sq_next(sq_consumed[s]);
    end;
  end;
end;

-- Full check and tail advance in one operation, with the SQHD read
rule "qtab takes a post"
  post_count > 0 & response_count < RESPONSE_DEPTH
==>
var t : tag_t;
begin
  t := post[0];
  post_pop();
  if cq_full() then
    cq_waiting := true;
    response_push(RSP_FULL, 0, false, 0);
  else
    response_push(RSP_OK, cq_tail, cq_phase, sq_consumed[tag[t].sqid]);
    cq_tail := cq_next(cq_tail);
    if cq_tail = 0 then
      cq_phase := !cq_phase;
    endif;
  endif;
end;

------------------------------------------------------------------------
-- Command execution
------------------------------------------------------------------------

-- The completion request follows the data write into the write channel
ruleset t : tag_t do
  rule "cmd writes the data and requests completion"
    tag[t].state = TAG_EXEC & write_count < WRITE_DEPTH
  ==>
  var w : host_write_t;
  begin
    undefine w;
    w.kind := WR_DATA;
    w.sqid := tag[t].sqid;
    w.cid := tag[t].cid;
    write_push(w);
    tag[t].state := TAG_CPL;
  end;
end;

------------------------------------------------------------------------
-- Completion unit
------------------------------------------------------------------------

-- A completion for a CQ with parked entries parks behind them
ruleset t : tag_t do
  rule "cq takes a completion"
    tag[t].state = TAG_CPL
  ==>
  begin
    tag[t].state := TAG_CQ;
    if park_count > 0 then
      attempt_push(TRY_PARK, t);
    else
      attempt_push(TRY_FRESH, t);
      post_push(t);
    endif;
  end;
end;

-- One drain in flight per CQ, taken from the head without unlinking it
rule "cq drains the list head"
  drain_ready & !drain_busy & park_count > 0
==>
begin
  drain_busy := true;
  drain_seen := false;
  attempt_push(TRY_DRAIN, park[0]);
  post_push(park[0]);
end;

rule "cq takes a drain event"
  drain_pending
==>
begin
  drain_pending := false;
  drain_ready := true;
  drain_seen := true;
end;

rule "cq parks without posting"
  attempt_count > 0 & attempt[0].kind = TRY_PARK
==>
begin
  park_push(attempt[0].tag);
  attempt_pop();
end;

rule "cq resolves a post"
  attempt_count > 0 & attempt[0].kind != TRY_PARK & response_count > 0
  & write_count < WRITE_DEPTH & irq_count < TAG_COUNT
==>
var a : attempt_t;
var r : response_t;
begin
  a := attempt[0];
  r := response[0];
  attempt_pop();
  response_pop();
  if a.kind = TRY_DRAIN then
    assert park_count > 0 & park[0] = a.tag "drained tag is not the list head";
    drain_busy := false;
    if r.kind = RSP_OK then
      park_pop();
      issue_cqe(a.tag, r);
    elsif !drain_seen then
      drain_ready := false;
    endif;
  else
    if r.kind = RSP_OK then
      issue_cqe(a.tag, r);
    else
      park_push(a.tag);
    endif;
  endif;
end;

rule "irq sends the MSI-X"
  irq_count > 0 & write_count < WRITE_DEPTH
==>
begin
  write_push(irq[0]);
  irq_pop();
end;

------------------------------------------------------------------------
-- Properties
------------------------------------------------------------------------

-- Every tag has exactly one owner. A drain attempt borrows the list head.
invariant "tag ownership"
  forall t : tag_t do
    (tag[t].state = TAG_CQ) =
      ((exists i : 0..TAG_COUNT-1 do i < park_count & park[i] = t endexists)
       | (exists i : 0..TAG_COUNT-1 do i < attempt_count & attempt[i].kind != TRY_DRAIN & attempt[i].tag = t endexists))
  end;

invariant "tag parked or in flight, never both"
  forall t : tag_t do
    !((exists i : 0..TAG_COUNT-1 do i < park_count & park[i] = t endexists)
      & (exists i : 0..TAG_COUNT-1 do i < attempt_count & attempt[i].kind != TRY_DRAIN & attempt[i].tag = t endexists))
  end;

invariant "park list holds each tag once"
  forall i : 0..TAG_COUNT-1 do
    forall j : 0..TAG_COUNT-1 do
      (i < park_count & j < park_count & i != j) -> park[i] != park[j]
    end
  end;

invariant "drain attempt only while busy"
  drain_busy = (exists i : 0..TAG_COUNT-1 do i < attempt_count & attempt[i].kind = TRY_DRAIN endexists);

function tags_of(s : sq_t) : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for t : tag_t do
    if tag[t].state != TAG_FREE & tag[t].sqid = s then
      n := n + 1;
    endif;
  end;
  return n;
end;

invariant "outstanding count matches tags"
  forall s : sq_t do
    sq_outstanding[s] = tags_of(s)
  end;

-- From any state the host can get every command back
liveness "every command can complete"
  forall s : sq_t do
    forall c : cid_t do
      command[s][c].state = CMD_FREE
    end
  end;
