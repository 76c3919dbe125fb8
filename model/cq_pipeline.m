-- CQ post and park pipeline of Trefoil-NVMe, cycle by cycle

const
  TAG_COUNT : 3;
  CQ_SIZE : 2;

type
  tag_t : 0..TAG_COUNT-1;
  tag_count_t : 0..TAG_COUNT;
  cq_slot_t : 0..CQ_SIZE-1;
  choice_t : 0..TAG_COUNT;

  tag_e : enum { TAG_EXEC, TAG_CPL, TAG_S1, TAG_S2, TAG_WAIT, TAG_PARKED, TAG_OUT };
  attempt_e : enum { TRY_FRESH, TRY_DRAIN, TRY_PARK };
  qop_e : enum { OP_POST, OP_HEAD };

  cq_entry_t : record
    tail : cq_slot_t;
    head : cq_slot_t;
    waiting : boolean;
  end;

  qop_t : record
    valid : boolean;
    kind : qop_e;
    value : cq_slot_t;
    entry : cq_entry_t;
    ok : boolean;
    slot : cq_slot_t;
    drain : boolean;
  end;

  stage_t : record
    valid : boolean;
    tag : tag_t;
    kind : attempt_e;
    posted : boolean;
  end;

  attempt_t : record
    tag : tag_t;
    kind : attempt_e;
  end;

  response_t : record
    ok : boolean;
    slot : cq_slot_t;
  end;

var
  -- tags, as the command unit and host see them
  tag : array [tag_t] of tag_e;
  cpl_valid : boolean;
  cpl_tag : tag_t;
  written : array [cq_slot_t] of boolean;
  host_head : cq_slot_t;
  host_tail : cq_slot_t;
  doorbell_valid : boolean;
  doorbell_value : cq_slot_t;

  -- queue table CQ pipeline
  table : cq_entry_t;
  q1 : qop_t;
  q2 : qop_t;
  q3 : qop_t;
  last_write_valid : boolean;
  last_write : cq_entry_t;

  -- completion unit
  prefer_drain : boolean;
  s1 : stage_t;
  s2 : stage_t;
  attempt : array [tag_t] of attempt_t;
  attempt_count : tag_count_t;
  response : array [tag_t] of response_t;
  response_count : tag_count_t;
  out_valid : boolean;
  out_tag : tag_t;
  out_slot : cq_slot_t;

  -- park list
  nonempty : boolean;
  head : tag_t;
  tail : tag_t;
  link : array [tag_t] of tag_t;
  link_rdata : tag_t;
  head_update : boolean;
  drain_ready : boolean;
  drain_busy : boolean;
  drain_seen : boolean;
  pick_valid : boolean;
  pick_tag : tag_t;

function cq_next(i : cq_slot_t) : cq_slot_t;
begin
  if i = CQ_SIZE - 1 then return 0; else return i + 1; endif;
end;

procedure attempt_pop();
begin
  for i := 0 to TAG_COUNT - 2 do
    if i + 1 < attempt_count then
      attempt[i] := attempt[i + 1];
    endif;
  end;
  undefine attempt[attempt_count - 1];
  attempt_count := attempt_count - 1;
end;

procedure response_pop();
begin
  for i := 0 to TAG_COUNT - 2 do
    if i + 1 < response_count then
      response[i] := response[i + 1];
    endif;
  end;
  undefine response[response_count - 1];
  response_count := response_count - 1;
end;

procedure clear_qop(var op : qop_t);
begin
  undefine op;
  op.valid := false;
end;

procedure clear_stage(var st : stage_t);
begin
  undefine st;
  st.valid := false;
end;

startstate "reset"
  for t : tag_t do
    tag[t] := TAG_EXEC;
  end;
  cpl_valid := false;
  undefine cpl_tag;
  for i : cq_slot_t do
    written[i] := false;
  end;
  host_head := 0;
  host_tail := 0;
  doorbell_valid := false;
  undefine doorbell_value;
  table.tail := 0;
  table.head := 0;
  table.waiting := false;
  clear_qop(q1);
  clear_qop(q2);
  clear_qop(q3);
  last_write_valid := false;
  undefine last_write;
  prefer_drain := false;
  clear_stage(s1);
  clear_stage(s2);
  undefine attempt;
  attempt_count := 0;
  undefine response;
  response_count := 0;
  out_valid := false;
  undefine out_tag;
  undefine out_slot;
  nonempty := false;
  undefine head;
  undefine tail;
  undefine link;
  undefine link_rdata;
  head_update := false;
  drain_ready := false;
  drain_busy := false;
  drain_seen := false;
  pick_valid := false;
  undefine pick_tag;
endstartstate;

-- One clock cycle, with the neighbours' choices as parameters. Every stage
-- below reads the flops as they were at the start of the cycle, and a new
-- completion can follow a handshake at once.
ruleset new_cpl : choice_t; reap : boolean; db_first : boolean; hwr_ready : boolean do
  rule "clock"
    (new_cpl = TAG_COUNT | tag[new_cpl] = TAG_EXEC)
    & (!reap | (written[host_head] & !doorbell_valid))
  ==>
  var entry : cq_entry_t;
  var rsp_valid : boolean;
  var rsp : response_t;
  var res : response_t;
  var drain_event : boolean;
  var take_post : boolean;
  var take_head : boolean;
  var r_take : boolean;
  var r_tag : tag_t;
  var r_kind : attempt_e;
  var r_ok : boolean;
  var do_append : boolean;
  var link_read : boolean;
  var link_addr : tag_t;
  var link_write : boolean;
  var link_waddr : tag_t;
  var out_free : boolean;
  var out_load : boolean;
  var s2_retire : boolean;
  var s1_move : boolean;
  var s1_free : boolean;
  var take_fresh : boolean;
  var take_drain : boolean;
  var old_nonempty : boolean;
  var old_head : tag_t;
  var old_tail : tag_t;
  var old_s1 : stage_t;
  var old_s2 : stage_t;
  var old_q1 : qop_t;
  var old_q2 : qop_t;
  var old_q3 : qop_t;
  var old_head_update : boolean;
  var old_link_rdata : tag_t;
  var busy_clear : boolean;
  var ready_clear : boolean;
  var pick : boolean;
  var direct : boolean;
  begin
    old_nonempty := nonempty;
    if nonempty then
      old_head := head;
      old_tail := tail;
    else
      undefine old_head;
      undefine old_tail;
    endif;
    old_s1 := s1;
    old_s2 := s2;
    old_q1 := q1;
    old_q2 := q2;
    old_q3 := q3;
    old_head_update := head_update;
    if head_update then
      old_link_rdata := link_rdata;
    else
      undefine old_link_rdata;
    endif;

    ------------------------------------------------------------------
    -- Queue table outputs of this cycle (Q3)
    ------------------------------------------------------------------
    rsp_valid := old_q3.valid & old_q3.kind = OP_POST;
    undefine rsp;
    if rsp_valid then
      rsp.ok := old_q3.ok;
      if old_q3.ok then rsp.slot := old_q3.slot; endif;
    endif;
    drain_event := old_q3.valid & old_q3.kind = OP_HEAD & old_q3.drain;

    -- Input arbitration of the CQ pipeline, one operation a cycle
    take_post := old_s2.valid & old_s2.kind != TRY_PARK & !old_s2.posted;
    take_head := doorbell_valid;
    if take_post & take_head then
      if db_first then take_post := false; else take_head := false; endif;
    endif;

    ------------------------------------------------------------------
    -- Resolve stage, taking the response FIFO head or this cycle's
    -- response when the FIFO is empty
    ------------------------------------------------------------------
    out_free := !out_valid | hwr_ready;
    r_take := false;
    r_ok := false;
    undefine r_tag;
    undefine r_kind;
    undefine res;
    if attempt_count > 0 then
      r_tag := attempt[0].tag;
      r_kind := attempt[0].kind;
      if r_kind = TRY_PARK then
        r_take := true;
      elsif response_count > 0 then
        res := response[0];
      elsif rsp_valid then
        res := rsp;
      endif;
      if r_kind != TRY_PARK & !isundefined(res.ok) then
        r_ok := res.ok;
        r_take := !r_ok | out_free;
      endif;
    endif;

    do_append := r_take & (r_kind = TRY_PARK | (r_kind = TRY_FRESH & !r_ok));
    out_load := r_take & r_ok;
    busy_clear := false;
    ready_clear := false;
    link_read := false;
    undefine link_addr;
    link_write := false;
    undefine link_waddr;

    -- A drain that posted unlinks the head, a drain that found the CQ full
    -- leaves it in place
    if r_take & r_kind = TRY_DRAIN then
      assert old_nonempty & old_head = r_tag "drained tag is not the list head";
      if r_ok then
        if old_head = old_tail then
          nonempty := false;
          undefine head;
          undefine tail;
          busy_clear := true;
        else
          link_read := true;
          link_addr := old_head;
        endif;
      else
        busy_clear := true;
        ready_clear := !drain_seen;
      endif;
    endif;

    -- Head update from the link read of the previous cycle
    if old_head_update then
      head := old_link_rdata;
      busy_clear := true;
    endif;

    -- Append at the tail
    if do_append then
      tag[r_tag] := TAG_PARKED;
      if old_nonempty then
        link_write := true;
        link_waddr := old_tail;
      else
        head := r_tag;
      endif;
      tail := r_tag;
      nonempty := true;
    endif;

    -- Link RAM, whose read returns the old word on a same-address write
    head_update := link_read;
    if link_read then
      assert !(link_write & link_waddr = link_addr) "link read meets a write to the same word";
      link_rdata := link[link_addr];
    else
      undefine link_rdata;
    endif;
    if link_write then
      link[link_waddr] := r_tag;
    endif;

    -- Response FIFO and attempt FIFO
    direct := r_take & r_kind != TRY_PARK & response_count = 0;
    if r_take & r_kind != TRY_PARK & response_count > 0 then
      response_pop();
    endif;
    if rsp_valid & !direct then
      assert response_count < TAG_COUNT "response FIFO overflow";
      response[response_count] := rsp;
      response_count := response_count + 1;
    endif;
    if r_take then
      attempt_pop();
    endif;

    ------------------------------------------------------------------
    -- Output stage, the CQE write request
    ------------------------------------------------------------------
    if out_valid & hwr_ready then
      assert out_slot = host_tail "CQE written out of order";
      assert cq_next(host_tail) != host_head "CQ written past the host head";
      written[out_slot] := true;
      host_tail := cq_next(host_tail);
      tag[out_tag] := TAG_EXEC;
      out_valid := false;
      undefine out_tag;
      undefine out_slot;
    endif;
    if out_load then
      out_valid := true;
      out_tag := r_tag;
      out_slot := res.slot;
      tag[r_tag] := TAG_OUT;
    endif;

    ------------------------------------------------------------------
    -- S2 request, S1 decide, S0 select
    ------------------------------------------------------------------
    s2_retire := old_s2.valid & (old_s2.kind = TRY_PARK | old_s2.posted | take_post);
    if s2_retire then
      assert attempt_count < TAG_COUNT "attempt FIFO overflow";
      attempt[attempt_count].tag := old_s2.tag;
      attempt[attempt_count].kind := old_s2.kind;
      attempt_count := attempt_count + 1;
      if old_s2.kind != TRY_DRAIN then
        tag[old_s2.tag] := TAG_WAIT;
      endif;
      clear_stage(s2);
    elsif old_s2.valid & take_post then
      s2.posted := true;
    endif;

    s1_move := old_s1.valid & (!old_s2.valid | s2_retire);
    if s1_move then
      s2.valid := true;
      s2.tag := old_s1.tag;
      s2.posted := false;
      if old_s1.kind = TRY_DRAIN then
        s2.kind := TRY_DRAIN;
      elsif old_nonempty then
        s2.kind := TRY_PARK;
      else
        s2.kind := TRY_FRESH;
      endif;
      if old_s1.kind != TRY_DRAIN then
        tag[old_s1.tag] := TAG_S2;
      endif;
      clear_stage(s1);
    endif;
    s1_free := !old_s1.valid | s1_move;

    take_fresh := false;
    take_drain := false;
    if s1_free then
      if cpl_valid & pick_valid then
        take_drain := prefer_drain;
        take_fresh := !prefer_drain;
        prefer_drain := !prefer_drain;
      else
        take_fresh := cpl_valid;
        take_drain := pick_valid;
      endif;
    endif;
    if take_fresh then
      s1.valid := true;
      s1.tag := cpl_tag;
      s1.kind := TRY_FRESH;
      s1.posted := false;
      tag[cpl_tag] := TAG_S1;
      cpl_valid := false;
      undefine cpl_tag;
    elsif take_drain then
      s1.valid := true;
      s1.tag := pick_tag;
      s1.kind := TRY_DRAIN;
      s1.posted := false;
      pick_valid := false;
      undefine pick_tag;
    endif;

    ------------------------------------------------------------------
    -- Drain picker and its bits
    ------------------------------------------------------------------
    pick := !pick_valid & old_nonempty & drain_ready & !drain_busy & !old_head_update;
    if pick then
      pick_valid := true;
      pick_tag := old_head;
      drain_busy := true;
      drain_seen := false;
    endif;
    if busy_clear then
      drain_busy := false;
    endif;
    if ready_clear then
      drain_ready := false;
    endif;
    if drain_event then
      drain_ready := true;
      drain_seen := true;
    endif;

    ------------------------------------------------------------------
    -- Queue table pipeline
    ------------------------------------------------------------------
    -- Q2 modifies. The table read of the previous cycle missed the write
    -- then in Q3 and the write now in Q3, so both are forwarded.
    clear_qop(q3);
    if old_q2.valid then
      q3 := old_q2;
      if old_q3.valid then
        entry := old_q3.entry;
      elsif last_write_valid then
        entry := last_write;
      else
        entry := old_q2.entry;
      endif;
      if q3.kind = OP_POST then
        if cq_next(entry.tail) = entry.head then
          entry.waiting := true;
          q3.ok := false;
        else
          q3.ok := true;
          q3.slot := entry.tail;
          entry.tail := cq_next(entry.tail);
        endif;
      else
        entry.head := q3.value;
        q3.drain := entry.waiting;
        entry.waiting := false;
      endif;
      q3.entry := entry;
    endif;

    -- Q1 read data, taken before this cycle's write
    clear_qop(q2);
    if old_q1.valid then
      q2 := old_q1;
      q2.entry := table;
    endif;

    -- Q3 writes the table
    if old_q3.valid then
      last_write_valid := true;
      last_write := old_q3.entry;
      table := old_q3.entry;
    else
      last_write_valid := false;
      undefine last_write;
    endif;

    clear_qop(q1);
    if take_post then
      q1.valid := true;
      q1.kind := OP_POST;
    elsif take_head then
      q1.valid := true;
      q1.kind := OP_HEAD;
      q1.value := doorbell_value;
      doorbell_valid := false;
      undefine doorbell_value;
    endif;

    ------------------------------------------------------------------
    -- Neighbours
    ------------------------------------------------------------------
    if reap then
      written[host_head] := false;
      host_head := cq_next(host_head);
      doorbell_valid := true;
      doorbell_value := host_head;
    endif;
    if new_cpl != TAG_COUNT & !cpl_valid then
      cpl_valid := true;
      cpl_tag := new_cpl;
      tag[new_cpl] := TAG_CPL;
    endif;
  end;
end;

------------------------------------------------------------------------
-- Properties
------------------------------------------------------------------------

function in_list(t : tag_t) : boolean;
var p : tag_t;
var n : tag_count_t;
begin
  if !nonempty then return false; endif;
  p := head;
  n := 0;
  while n < TAG_COUNT do
    if p = t then return true; endif;
    if p = tail then return false; endif;
    p := link[p];
    n := n + 1;
  end;
  return false;
end;

function list_length() : tag_count_t;
var p : tag_t;
var n : tag_count_t;
begin
  if !nonempty then return 0; endif;
  p := head;
  n := 1;
  while p != tail & n < TAG_COUNT do
    p := link[p];
    n := n + 1;
  end;
  return n;
end;

function parked_tags() : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for t : tag_t do
    if tag[t] = TAG_PARKED then n := n + 1; endif;
  end;
  return n;
end;

-- The list from head through the links reaches tail and holds exactly the
-- parked tags. While the head update is pending the head is one behind.
invariant "park list is well formed"
  !head_update ->
    (list_length() = parked_tags()
     & forall t : tag_t do (tag[t] = TAG_PARKED) = in_list(t) end);

invariant "stage contents match tag states"
  (s1.valid & s1.kind != TRY_DRAIN -> tag[s1.tag] = TAG_S1)
  & (s2.valid & s2.kind != TRY_DRAIN -> tag[s2.tag] = TAG_S2)
  & (out_valid -> tag[out_tag] = TAG_OUT)
  & (cpl_valid -> tag[cpl_tag] = TAG_CPL);

invariant "a drain in flight borrows the list head"
  (pick_valid -> (nonempty & pick_tag = head & drain_busy))
  & (s1.valid & s1.kind = TRY_DRAIN -> (nonempty & s1.tag = head & drain_busy))
  & (s2.valid & s2.kind = TRY_DRAIN -> (nonempty & s2.tag = head & drain_busy));

function drains_waiting() : tag_count_t;
var n : tag_count_t;
begin
  n := 0;
  for i : tag_t do
    if i < attempt_count & attempt[i].kind = TRY_DRAIN then n := n + 1; endif;
  end;
  return n;
end;

invariant "one drain in flight"
  (pick_valid ? 1 : 0) + (s1.valid & s1.kind = TRY_DRAIN ? 1 : 0)
  + (s2.valid & s2.kind = TRY_DRAIN ? 1 : 0) + drains_waiting() = (drain_busy & !head_update ? 1 : 0);

invariant "controller and host agree on the CQ"
  forall i : cq_slot_t do
    written[i] -> (table.tail != table.head | q1.valid | q2.valid | q3.valid)
  end;

-- From every state all completions can still be written
liveness "every completion is posted"
  forall t : tag_t do tag[t] = TAG_EXEC end;
