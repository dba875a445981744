-- ============================================================================
-- split.m : range splitting, registration and ordered commit
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  LANES       : 2;
  CTXS        : 4;
  LANE0_CTXS  : 3;
  KEYS        : 2;
  SUBS        : 2;
  DEPTHS      : 1;
  CHUNK_KEYS  : 2;
  CHUNKS      : 3;
  GROUPS      : 2;
  CREDITS     : 1;
  WINDOW_HALF : 1;
  QUEUE_DEPTH : CREDITS + WINDOW_HALF + 1;

  -- Planted faults, false in make model. EARLY_HANDOVER hands over without
  -- waiting for reg_ack. TAKE_PICKED lets the recipient pick and a work
  -- item's pick ignore each other's pending pick.
  -- NO_ITEM_COUNT targets the donor's lane without counting a root item
  -- waiting in its item register. RELEASE_AT_ACK replies at reg_ack, before
  -- the recipient is picked. EARLY_RELEASE releases the donor at the last
  -- COPY instead of the CUT. LOCAL_AHEAD_OF_CUT lets a filling recipient's
  -- local operations pass the CUT.
  EARLY_HANDOVER     : false;
  TAKE_PICKED        : false;
  NO_ITEM_COUNT      : false;
  RELEASE_AT_ACK     : false;
  EARLY_RELEASE      : false;
  LOCAL_AHEAD_OF_CUT : false;

type
  lane_t    : 0..LANES-1;
  ctx_t     : 0..CTXS-1;
  key_t     : 0..KEYS;
  sub_t     : 0..SUBS;
  kidx_t    : 0..KEYS-1;
  sidx_t    : 0..SUBS-1;
  chunk_t   : scalarset(CHUNKS);
  pos_t     : 0..CHUNKS-1;
  list_t    : 0..CHUNKS;
  group_t   : scalarset(GROUPS);
  epoch_t   : scalarset(2);
  count_t   : 0..SUBS;
  sharers_t : 0..CTXS+1;
  qidx_t    : 0..QUEUE_DEPTH-1;
  qcount_t  : 0..QUEUE_DEPTH;
  hcount_t  : 0..CREDITS;
  widx_t    : 0..WINDOW_HALF-1;
  wcount_t  : 0..WINDOW_HALF;
  cut_t     : 1..SUBS-1;
  copy_t    : 0..DEPTHS;

  kind_e    : enum { RES_BLOCK, RES_GROUP, RES_FINISH, RES_SPLIT };
  context_e : enum { C_IDLE, C_OTHER, C_FILL, C_RUN, C_SEND };
  split_e   : enum { S_IDLE, S_WAIT_ACK, S_HANDOVER, S_TAKE, S_COPY, S_CUT };

  -- Remaining work: positions (key, sub .. sub_end-1), then every position of
  -- keys key+1 .. key_end-1. A root chunk starts at sub 0 with sub_end SUBS.
  work_t : record
    key     : key_t;
    sub     : sub_t;
    sub_end : sub_t;
    key_end : key_t;
  end;

  entry_t : record
    kind        : kind_e;
    epoch       : epoch_t;
    chunk       : chunk_t;
    window      : boolean;
    key         : key_t;
    sub         : sub_t;
    count       : count_t;
    group_valid : boolean;
    group       : group_t;
    group_first : boolean;
    new_chunk   : chunk_t;
  end;

  context_t : record
    state       : context_e;
    epoch       : epoch_t;
    chunk       : chunk_t;
    work        : work_t;
    group_valid : boolean;
    group       : group_t;
    group_first : boolean;
    count       : count_t;
    pending     : entry_t;
    held        : boolean;
    filling     : boolean;
  end;

  item_t : record
    valid       : boolean;
    split       : boolean;
    other       : boolean;
    epoch       : epoch_t;
    chunk       : chunk_t;
    work        : work_t;
    group_valid : boolean;
    group       : group_t;
  end;

  request_t : record
    valid       : boolean;
    taken       : boolean;
    epoch       : epoch_t;
    chunk       : chunk_t;
    group_valid : boolean;
    group       : group_t;
    target      : lane_t;
  end;

  splitter_t : record
    state       : split_e;
    epoch       : epoch_t;
    chunk       : chunk_t;
    target      : lane_t;
    work        : work_t;
    group_valid : boolean;
    group       : group_t;
    group_used  : boolean;
    donor       : ctx_t;
    picked      : boolean;
    recipient   : ctx_t;
    copies      : copy_t;
    reserving   : boolean;
  end;

  intake_t : record
    valid  : boolean;
    ctx    : ctx_t;
    item   : item_t;
  end;

  group_slot_t : record
    active  : boolean;
    key     : key_t;
    sum     : 0..SUBS;
    sharers : sharers_t;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  -- query slot, kill and epoch as every unit sees them
  active     : boolean;
  killed     : boolean;
  epoch      : epoch_t;
  grouped    : boolean;
  kill_spent : boolean;

  -- one root item of another query slot in the whole run
  other_spent : boolean;

  -- dispatcher
  cursor     : key_t;
  live       : list_t;
  chunk_busy : array [chunk_t] of boolean;
  group_busy : array [group_t] of boolean;
  reserved   : array [lane_t] of 0..CTXS;
  item       : array [lane_t] of item_t;
  request    : array [lane_t] of request_t;

  -- lanes
  context    : array [ctx_t] of context_t;
  splitter   : array [lane_t] of splitter_t;
  credit     : array [lane_t] of hcount_t;
  window     : array [lane_t] of wcount_t;
  queue      : array [lane_t] of record n : qcount_t; e : array [qidx_t] of entry_t; end;
  intake     : array [lane_t] of intake_t;

  -- output unit
  order      : array [pos_t] of chunk_t;
  order_n    : list_t;
  stored     : record n : wcount_t; e : array [widx_t] of entry_t; end;
  win_held   : wcount_t;
  slot       : array [group_t] of group_slot_t;

  -- scoreboard
  done       : array [kidx_t] of array [sidx_t] of boolean;
  written    : array [kidx_t] of array [sidx_t] of boolean;
  emitted    : array [kidx_t] of boolean;
  last_key   : key_t;
  last_sub   : sub_t;
  any_out    : boolean;

-- ============================================================================
-- Graph and work
-- ============================================================================
-- The last position of key 1 holds no tuple, so a sharer of key 1 can report
-- zero and a recipient handed only that position finishes with no result.
function Yields(k : kidx_t; s : sidx_t) : boolean;
begin
  return !(k = 1 & s = SUBS - 1);
end;

function Expected(k : kidx_t) : count_t;
var n : count_t;
begin
  n := 0;
  for s : sidx_t do
    if Yields(k, s) then n := n + 1; endif;
  endfor;
  return n;
end;

function Holds(w : work_t; k : kidx_t; s : sidx_t) : boolean;
begin
  return k < w.key_end & ((k = w.key & s >= w.sub & s < w.sub_end) | k > w.key);
end;

function LaneOf(c : ctx_t) : lane_t;
begin
  if c < LANE0_CTXS then return 0; else return 1; endif;
end;

-- A pick of the allocator that is not yet taken
function Picked(l : lane_t; c : ctx_t) : boolean;
begin
  return (intake[l].valid & intake[l].ctx = c)
       | (splitter[l].state = S_TAKE & splitter[l].picked & splitter[l].recipient = c);
end;

-- Idle count as the lane reports it, where a pending pick counts as busy
function Idle(l : lane_t) : 0..CTXS;
var n : 0..CTXS;
begin
  n := 0;
  for c : ctx_t do
    if LaneOf(c) = l & context[c].state = C_IDLE & !Picked(l, c) then n := n + 1; endif;
  endfor;
  return n;
end;

function RootItem(l : lane_t) : 0..1;
begin
  return (item[l].valid & !item[l].split) ? 1 : 0;
end;

-- A taken or picked recipient whose reservation the dispatcher still holds
function Claimed(l : lane_t) : 0..1;
begin
  return ((splitter[l].state = S_TAKE & splitter[l].picked)
          | splitter[l].state = S_COPY | splitter[l].state = S_CUT)
         & splitter[l].reserving ? 1 : 0;
end;

-- Lowest idle context of lane l that no pending pick holds. With
-- TAKE_PICKED the pending picks are not excluded.
function Lowest(l : lane_t) : 0..CTXS;
var n : 0..CTXS;
begin
  n := CTXS;
  for c : ctx_t do
    if n = CTXS & LaneOf(c) = l & context[c].state = C_IDLE
       & (TAKE_PICKED | !Picked(l, c)) then
      n := c;
    endif;
  endfor;
  return n;
end;

function Working(c : ctx_t) : boolean;
begin
  return (context[c].state = C_RUN | context[c].state = C_SEND) & context[c].epoch = epoch;
end;

function Filling(c : ctx_t) : boolean;
begin
  return context[c].state = C_FILL
       | ((context[c].state = C_RUN | context[c].state = C_SEND) & context[c].filling);
end;

function Held(c : ctx_t) : boolean;
begin
  return (context[c].state = C_RUN | context[c].state = C_SEND) & context[c].held;
end;

function SplitterHolds(l : lane_t) : boolean;
begin
  return splitter[l].state = S_WAIT_ACK | splitter[l].state = S_HANDOVER
       | splitter[l].state = S_TAKE | splitter[l].state = S_COPY;
end;

-- A lane advertises splittable while a context of the query runs there. The
-- flag is registered, so the donor may have nothing left when the request
-- arrives.
function Advertises(l : lane_t) : boolean;
begin
  return exists c : ctx_t do LaneOf(c) = l & Working(c) end;
end;

function RootSplit(w : work_t) : boolean;
begin
  return w.key + 1 < w.key_end;
end;

function DeepSplit(w : work_t) : boolean;
begin
  return w.key < w.key_end & w.sub + 1 < w.sub_end;
end;

function Head() : chunk_t;
begin
  return order[0];
end;

function IsHead(c : chunk_t) : boolean;
begin
  return order_n > 0 & order[0] = c;
end;

function InOrder(c : chunk_t) : boolean;
begin
  return exists i : pos_t do i < order_n & order[i] = c end;
end;

function Quiet() : boolean;
begin
  return (forall c : ctx_t do context[c].state = C_IDLE | context[c].state = C_OTHER end)
       & (forall l : lane_t do
            (!item[l].valid | item[l].other) & !request[l].valid & splitter[l].state = S_IDLE
            & queue[l].n = 0 & (!intake[l].valid | intake[l].item.other)
          end)
       & stored.n = 0;
end;

-- Owners of a position, plus one once it has been searched
function Owners(k : kidx_t; s : sidx_t) : 0..2*CTXS+2*LANES+2;
var n : 0..2*CTXS+2*LANES+2;
begin
  n := 0;
  if done[k][s] then n := n + 1; endif;
  if k >= cursor then n := n + 1; endif;
  for c : ctx_t do
    if Working(c) & Holds(context[c].work, k, s)
       & !(Held(c) & Holds(splitter[LaneOf(c)].work, k, s)) then
      n := n + 1;
    endif;
  endfor;
  for l : lane_t do
    if item[l].valid & !item[l].other & Holds(item[l].work, k, s) then n := n + 1; endif;
    if intake[l].valid & !intake[l].item.other & Holds(intake[l].item.work, k, s) then
      n := n + 1;
    endif;
    if SplitterHolds(l) & Holds(splitter[l].work, k, s) then n := n + 1; endif;
  endfor;
  return n;
end;

-- Live chunks accounted by what holds them. A filling recipient's chunk is
-- still held by its reservation.
function Holding() : 0..2*CHUNKS+3*CTXS;
var n : 0..2*CHUNKS+3*CTXS;
begin
  n := 0;
  for c : ctx_t do
    if Working(c) & !Filling(c) then n := n + 1; endif;
  endfor;
  for l : lane_t do
    n := n + reserved[l];
    if item[l].valid & !item[l].split & !item[l].other then n := n + 1; endif;
    if intake[l].valid & !intake[l].item.other then n := n + 1; endif;
    if (splitter[l].state = S_TAKE | splitter[l].state = S_COPY | splitter[l].state = S_CUT)
       & !splitter[l].reserving then
      n := n + 1;
    endif;
    for i : qidx_t do
      if i < queue[l].n & queue[l].e[i].kind = RES_FINISH then n := n + 1; endif;
    endfor;
  endfor;
  for i : widx_t do
    if i < stored.n & stored.e[i].kind = RES_FINISH then n := n + 1; endif;
  endfor;
  return n;
end;

function Allocated() : list_t;
var n : list_t;
begin
  n := 0;
  for c : chunk_t do
    if chunk_busy[c] then n := n + 1; endif;
  endfor;
  return n;
end;

-- ============================================================================
-- Dispatcher
-- ============================================================================
procedure ClearItem(l : lane_t);
begin
  undefine item[l];
  item[l].valid := false;
end;

procedure ClearRequest(l : lane_t);
begin
  undefine request[l];
  request[l].valid := false;
end;

procedure ReleaseChunk(c : chunk_t);
begin
  if !chunk_busy[c] then error "chunk released twice"; endif;
  chunk_busy[c] := false;
  live := live - 1;
end;

-- A reply to the request of donor lane l
procedure Reply(l : lane_t; accepted : boolean; group_used : boolean);
var r : request_t;
begin
  r := request[l];
  if !r.valid | !r.taken then error "reply without a request"; endif;
  if !accepted then
    ReleaseChunk(r.chunk);
  endif;
  if !accepted | r.target = l then
    if reserved[r.target] = 0 then error "reservation lost"; endif;
    reserved[r.target] := reserved[r.target] - 1;
  endif;
  if r.group_valid & !(accepted & group_used) then
    group_busy[r.group] := false;
  endif;
  ClearRequest(l);
end;

-- ============================================================================
-- Lanes
-- ============================================================================
procedure Push(l : lane_t; e : entry_t);
begin
  if queue[l].n = QUEUE_DEPTH then error "lane result queue overflow"; endif;
  queue[l].e[queue[l].n] := e;
  queue[l].n := queue[l].n + 1;
end;

procedure ClearContext(c : ctx_t);
begin
  if Filling(c) then error "filling recipient turned idle"; endif;
  if Held(c) then error "held donor turned idle"; endif;
  undefine context[c];
  context[c].state := C_IDLE;
end;

procedure ClearSplitter(l : lane_t);
begin
  undefine splitter[l];
  splitter[l].state := S_IDLE;
end;

procedure Start(c : ctx_t; i : item_t);
begin
  context[c].state := C_RUN;
  context[c].epoch := i.epoch;
  context[c].chunk := i.chunk;
  context[c].work := i.work;
  context[c].group_valid := i.group_valid;
  if i.group_valid then
    context[c].group := i.group;
    context[c].group_first := false;
  endif;
  context[c].count := 0;
  context[c].held := false;
  context[c].filling := false;
end;

procedure Entry(c : ctx_t; k : kind_e);
var e : entry_t;
begin
  undefine e;
  e.kind := k;
  e.epoch := context[c].epoch;
  e.chunk := context[c].chunk;
  context[c].pending := e;
  context[c].state := C_SEND;
end;

-- Release of the donor, with its cut written into its frame
procedure Release(l : lane_t; cut : boolean);
var d : ctx_t;
begin
  d := splitter[l].donor;
  if cut & context[d].state != C_IDLE then
    if splitter[l].work.sub = 0 then
      context[d].work.key_end := splitter[l].work.key;
    else
      context[d].work.sub_end := splitter[l].work.sub;
    endif;
  endif;
  if Held(d) then
    context[d].held := false;
  elsif !EARLY_RELEASE then
    error "release of a donor that is not held";
  endif;
end;

-- The allocator picks the recipient, ahead of any work item
procedure PickRecipient(l : lane_t);
var r : 0..CTXS;
begin
  if !TAKE_PICKED & Idle(l) = 0 then error "no idle context at reg_ack"; endif;
  r := Lowest(l);
  if r = CTXS then error "no idle context at reg_ack"; endif;
  splitter[l].recipient := r;
  splitter[l].picked := true;
end;

-- reg_ack as the donor's lane sees it
procedure Acknowledge(l : lane_t);
begin
  if splitter[l].target != l then
    splitter[l].state := S_HANDOVER;
  elsif killed | splitter[l].epoch != epoch then
    Release(l, false);
    Reply(l, false, false);
    ClearSplitter(l);
  else
    splitter[l].state := S_TAKE;
    splitter[l].reserving := true;
    splitter[l].picked := false;
    if RELEASE_AT_ACK then
      Reply(l, true, splitter[l].group_used);
      splitter[l].reserving := false;
    else
      PickRecipient(l);
    endif;
  endif;
end;

-- ============================================================================
-- Output unit
-- ============================================================================
procedure Insert(after : chunk_t; c : chunk_t);
var at : list_t;
begin
  if InOrder(c) then error "chunk registered twice"; endif;
  if order_n = CHUNKS then error "order list overflow"; endif;
  at := CHUNKS;
  for i : pos_t do
    if i < order_n & order[i] = after then at := i + 1; endif;
  endfor;
  if !InOrder(after) then error "split of a chunk that is not in the order list"; endif;
  for i : pos_t do
    if CHUNKS - 1 - i >= at & CHUNKS - 1 - i < order_n then
      order[CHUNKS - i] := order[CHUNKS - 1 - i];
    endif;
  endfor;
  order[at] := c;
  order_n := order_n + 1;
end;

procedure Remove(c : chunk_t);
var at : list_t;
begin
  at := CHUNKS;
  for i : pos_t do
    if i < order_n & order[i] = c then at := i; endif;
  endfor;
  if at = CHUNKS then error "finish of a chunk that is not in the order list"; endif;
  if at != 0 then error "finish committed ahead of the head chunk"; endif;
  for i : pos_t do
    if i >= at & i + 1 < order_n then order[i] := order[i + 1]; endif;
  endfor;
  order_n := order_n - 1;
  undefine order[order_n];
end;

procedure WriteRecord(k : kidx_t; n : count_t);
begin
  if n = 0 then return; endif;
  if emitted[k] then error "group record written twice"; endif;
  if n != Expected(k) then error "group record with a wrong count"; endif;
  if any_out & k <= last_key then error "group records out of key order"; endif;
  emitted[k] := true;
  last_key := k;
  any_out := true;
end;

procedure Commit(e : entry_t);
var g : group_t;
begin
  switch e.kind
  case RES_BLOCK:
    if written[e.key][e.sub] then error "tuple written twice"; endif;
    if any_out & (e.key < last_key | (e.key = last_key & e.sub <= last_sub)) then
      error "tuples out of order";
    endif;
    written[e.key][e.sub] := true;
    last_key := e.key;
    last_sub := e.sub;
    any_out := true;
  case RES_GROUP:
    if e.group_valid then
      g := e.group;
      if !slot[g].active | slot[g].key != e.key then error "report for a group slot not registered"; endif;
      slot[g].sum := slot[g].sum + e.count;
      slot[g].sharers := slot[g].sharers - 1;
      if slot[g].sharers = 0 then
        WriteRecord(e.key, slot[g].sum);
        undefine slot[g];
        slot[g].active := false;
        if !group_busy[g] then error "group slot freed twice"; endif;
        group_busy[g] := false;
      endif;
    else
      WriteRecord(e.key, e.count);
    endif;
  case RES_FINISH:
    Remove(e.chunk);
    ReleaseChunk(e.chunk);
  else
    error "unexpected entry at commit";
  endswitch;
end;

-- Registration of a split, with reg_ack back to its lane
procedure Register(l : lane_t; e : entry_t);
var g : group_t;
begin
  if !EARLY_HANDOVER & splitter[l].state != S_WAIT_ACK then
    error "registration with no split waiting";
  endif;
  if !killed & e.epoch = epoch then
    Insert(e.chunk, e.new_chunk);
    if e.group_valid then
      g := e.group;
      if slot[g].active then
        if slot[g].key != e.key then error "split joins a group slot of another key"; endif;
        slot[g].sharers := slot[g].sharers + 1;
      else
        slot[g].active := true;
        slot[g].key := e.key;
        slot[g].sum := 0;
        slot[g].sharers := 2;
      endif;
    endif;
  endif;
  if !EARLY_HANDOVER then
    Acknowledge(l);
  endif;
end;

function WindowHasHead() : boolean;
begin
  return order_n > 0 & exists i : widx_t do i < stored.n & stored.e[i].chunk = order[0] end;
end;

-- ============================================================================
-- Query start and end
-- ============================================================================
procedure NewQuery(g : boolean; next : epoch_t);
begin
  for l : lane_t do
    if reserved[l] != 0 then error "reservation left by the last query"; endif;
    if credit[l] != CREDITS then error "result credit lost"; endif;
    window[l] := 0;
    if item[l].valid & !item[l].other then error "item left by the last query"; endif;
    ClearRequest(l);
  endfor;
  active := true;
  killed := false;
  epoch := next;
  grouped := g;
  cursor := 0;
  live := 0;
  for c : chunk_t do chunk_busy[c] := false; endfor;
  for k : group_t do
    group_busy[k] := false;
    undefine slot[k];
    slot[k].active := false;
  endfor;
  undefine order;
  order_n := 0;
  win_held := 0;
  for k : kidx_t do
    emitted[k] := false;
    for s : sidx_t do
      done[k][s] := false;
      written[k][s] := false;
    endfor;
  endfor;
  last_key := 0;
  last_sub := 0;
  any_out := false;
end;

-- ============================================================================
-- Rules: query slot
-- ============================================================================
ruleset g : boolean; next : epoch_t do
  rule "query starts"
    !active & (isundefined(epoch) | next != epoch)
  ==>
  begin
    NewQuery(g, next);
  end;
end;

-- Abort or any query error (LIST_ORDER at a split boundary, LIMIT). One kill
-- in the whole run keeps the liveness check meaningful, and every query
-- after it is explored without one.
rule "kill"
  active & !killed & !kill_spent
==>
begin
  killed := true;
  kill_spent := true;
end;

rule "query drained"
  active & !killed & cursor = KEYS & live = 0
==>
begin
  if !Quiet() then error "drained with work in flight"; endif;
  if order_n != 0 then error "drained with chunks in the order list"; endif;
  for g : group_t do
    if slot[g].active then error "drained with a group slot open"; endif;
  endfor;
  for k : kidx_t do
    if grouped & !emitted[k] & Expected(k) != 0 then error "group record lost"; endif;
    for s : sidx_t do
      if !done[k][s] then error "position never searched"; endif;
      if !grouped & Yields(k, s) & !written[k][s] then error "tuple lost"; endif;
    endfor;
  endfor;
  active := false;
end;

rule "killed query quiet"
  active & killed & Quiet()
==>
begin
  active := false;
end;

-- ============================================================================
-- Rules: dispatcher
-- ============================================================================
ruleset l : lane_t; c : chunk_t do
  rule "root chunk"
    active & !killed & cursor < KEYS & !item[l].valid & Idle(l) > reserved[l]
    & !chunk_busy[c]
  ==>
  begin
    chunk_busy[c] := true;
    live := live + 1;
    item[l].valid := true;
    item[l].split := false;
    item[l].other := false;
    item[l].epoch := epoch;
    item[l].chunk := c;
    item[l].work.key := cursor;
    item[l].work.sub := 0;
    item[l].work.sub_end := SUBS;
    item[l].work.key_end := (cursor + CHUNK_KEYS > KEYS) ? KEYS : cursor + CHUNK_KEYS;
    item[l].group_valid := false;
    cursor := item[l].work.key_end;

    -- append, in the hand-out cycle
    if InOrder(c) then error "chunk appended twice"; endif;
    order[order_n] := c;
    order_n := order_n + 1;
  end;
end;

-- A root item of another query slot takes a context of lane l for a while.
-- It comes only once the root range is used up, when splits can meet it.
ruleset l : lane_t do
  rule "root item of another query"
    active & !killed & cursor = KEYS & !other_spent & !item[l].valid & Idle(l) > reserved[l]
  ==>
  begin
    other_spent := true;
    undefine item[l];
    item[l].valid := true;
    item[l].split := false;
    item[l].other := true;
  end;
end;

ruleset c : ctx_t do
  rule "another query's chunk ends"
    context[c].state = C_OTHER
  ==>
  begin
    undefine context[c];
    context[c].state := C_IDLE;
  end;
end;

ruleset l : lane_t do
  rule "item withdrawn at kill"
    killed & item[l].valid & !item[l].other
  ==>
  begin
    if item[l].split then reserved[l] := reserved[l] - 1; endif;
    ClearItem(l);
  end;
end;

-- The donor's lane is the target whenever it has a free context beyond the
-- one that a root item in its item register will take. In tuple form every
-- choice of g gives the same state.
function LocalFree(d : lane_t) : boolean;
begin
  return Idle(d) > reserved[d] + (NO_ITEM_COUNT ? 0 : RootItem(d));
end;

ruleset d : lane_t; t : lane_t; c : chunk_t; g : group_t do
  rule "split request"
    active & !killed & cursor = KEYS & !request[d].valid & Advertises(d)
    & (t = d ? LocalFree(d) : (!LocalFree(d) & Idle(t) > reserved[t] + RootItem(t)))
    & !chunk_busy[c] & (!grouped | !group_busy[g])
  ==>
  begin
    chunk_busy[c] := true;
    live := live + 1;
    reserved[t] := reserved[t] + 1;
    request[d].valid := true;
    request[d].taken := false;
    request[d].epoch := epoch;
    request[d].chunk := c;
    request[d].target := t;
    request[d].group_valid := grouped;
    if grouped then
      request[d].group := g;
      group_busy[g] := true;
    endif;
  end;
end;

-- ============================================================================
-- Rules: lanes
-- ============================================================================
ruleset l : lane_t do
  -- W0 and W1 in one step. An item of a killed query is dropped and takes
  -- no context.
  rule "item taken and picked"
    item[l].valid & !intake[l].valid & Idle(l) > 0
  ==>
  var r : 0..CTXS;
  begin
    if item[l].split then reserved[l] := reserved[l] - 1; endif;
    if item[l].other | (!killed & item[l].epoch = epoch) then
      r := Lowest(l);
      if r = CTXS then error "no idle context for a work item"; endif;
      intake[l].valid := true;
      intake[l].ctx := r;
      intake[l].item := item[l];
    endif;
    ClearItem(l);
  end;

  rule "item starts"
    intake[l].valid
  ==>
  begin
    if context[intake[l].ctx].state != C_IDLE then
      error "work item takes a context that is not idle";
    endif;
    if intake[l].item.other then
      undefine context[intake[l].ctx];
      context[intake[l].ctx].state := C_OTHER;
    else
      Start(intake[l].ctx, intake[l].item);
    endif;
    undefine intake[l];
    intake[l].valid := false;
  end;

  rule "split request refused"
    request[l].valid & !request[l].taken & splitter[l].state = S_IDLE
    & (killed | request[l].epoch != epoch
       | !exists c : ctx_t do
            LaneOf(c) = l & Working(c) & (RootSplit(context[c].work) | DeepSplit(context[c].work))
          end)
  ==>
  begin
    request[l].taken := true;
    Reply(l, false, false);
  end;

  rule "hand-over"
    splitter[l].state = S_HANDOVER
    & (killed | splitter[l].epoch != epoch | !item[splitter[l].target].valid)
  ==>
  var t : lane_t;
  begin
    t := splitter[l].target;
    if killed | splitter[l].epoch != epoch then
      -- the donor waited for reg_ack, then refuses without beats
      Release(l, false);
      Reply(l, false, false);
    else
      item[t].valid := true;
      item[t].split := true;
      item[t].other := false;
      item[t].epoch := splitter[l].epoch;
      item[t].chunk := splitter[l].chunk;
      item[t].work := splitter[l].work;
      item[t].group_valid := splitter[l].group_valid;
      if splitter[l].group_valid then
        item[t].group := splitter[l].group;
      endif;
      Release(l, true);
      Reply(l, true, splitter[l].group_used);
    endif;
    ClearSplitter(l);
  end;

  -- Hand-over within the lane
  rule "recipient picked"
    splitter[l].state = S_TAKE & !splitter[l].picked
  ==>
  begin
    PickRecipient(l);
  end;

  -- A kill from here on lets the copies and the cut finish.
  rule "recipient taken"
    splitter[l].state = S_TAKE & splitter[l].picked
  ==>
  var r : ctx_t;
  begin
    r := splitter[l].recipient;
    if context[r].state != C_IDLE then error "recipient taken from a context that is not idle"; endif;
    undefine context[r];
    context[r].state := C_FILL;
    context[r].epoch := splitter[l].epoch;
    context[r].chunk := splitter[l].chunk;
    splitter[l].copies := DEPTHS;
    splitter[l].state := S_COPY;
  end;

  -- The COPY of the split depth is the last one and hands the range over.
  rule "copy"
    splitter[l].state = S_COPY
  ==>
  var r : ctx_t; i : item_t;
  begin
    splitter[l].copies := splitter[l].copies - 1;
    if splitter[l].copies = 0 then
      r := splitter[l].recipient;
      undefine i;
      i.valid := true;
      i.split := true;
      i.other := false;
      i.epoch := splitter[l].epoch;
      i.chunk := splitter[l].chunk;
      i.work := splitter[l].work;
      i.group_valid := splitter[l].group_valid;
      if splitter[l].group_valid then
        i.group := splitter[l].group;
      endif;
      Start(r, i);
      context[r].filling := true;
      if EARLY_RELEASE then context[splitter[l].donor].held := false; endif;
      splitter[l].state := S_CUT;
    endif;
  end;

  rule "cut"
    splitter[l].state = S_CUT
  ==>
  begin
    Release(l, true);
    context[splitter[l].recipient].filling := false;
    if !RELEASE_AT_ACK then
      Reply(l, true, splitter[l].group_used);
    endif;
    ClearSplitter(l);
  end;
end;

-- The donor lane takes the request, decides the split of context c and holds
-- it until the release writes the cut. Cut is the first key (root split) or
-- sub (deeper split) given away.
ruleset c : ctx_t; cut : cut_t do
  rule "split accepted"
    request[LaneOf(c)].valid & !request[LaneOf(c)].taken
    & splitter[LaneOf(c)].state = S_IDLE & !killed
    & request[LaneOf(c)].epoch = epoch & Working(c)
    & (RootSplit(context[c].work)
         -> (cut > context[c].work.key & cut < context[c].work.key_end))
    & (!RootSplit(context[c].work)
         -> (DeepSplit(context[c].work) & cut > context[c].work.sub
             & cut < context[c].work.sub_end))
  ==>
  var l : lane_t; w : work_t; r : request_t; e : entry_t;
  begin
    l := LaneOf(c);
    r := request[l];
    w := context[c].work;
    undefine e;
    e.kind := RES_SPLIT;
    e.epoch := epoch;
    e.chunk := context[c].chunk;
    e.new_chunk := r.chunk;
    e.window := false;
    e.group_valid := false;

    ClearSplitter(l);
    splitter[l].state := S_WAIT_ACK;
    splitter[l].donor := c;
    context[c].held := true;
    splitter[l].epoch := epoch;
    splitter[l].chunk := r.chunk;
    splitter[l].target := r.target;
    splitter[l].group_valid := false;
    splitter[l].group_used := false;

    if RootSplit(w) then
      splitter[l].work.key := cut;
      splitter[l].work.sub := 0;
      splitter[l].work.sub_end := SUBS;
      splitter[l].work.key_end := w.key_end;
    else
      splitter[l].work.key := w.key;
      splitter[l].work.sub := cut;
      splitter[l].work.sub_end := w.sub_end;
      splitter[l].work.key_end := w.key + 1;

      -- shared root key in grouped form
      if grouped then
        if !context[c].group_valid then
          context[c].group_valid := true;
          context[c].group := r.group;
          context[c].group_first := true;
          splitter[l].group_used := true;
        endif;
        splitter[l].group_valid := true;
        splitter[l].group := context[c].group;
        e.group_valid := true;
        e.group := context[c].group;
        e.key := w.key;
      endif;
    endif;

    Push(l, e);
    request[l].taken := true;
    if EARLY_HANDOVER then Acknowledge(l); endif;
  end;
end;

ruleset c : ctx_t do
  -- A filling recipient runs memory operations only, because its local
  -- operations queue behind the CUT in the local slot.
  rule "search step"
    context[c].state = C_RUN & context[c].epoch = epoch & !killed & !context[c].held
  ==>
  var w : work_t;
  begin
    w := context[c].work;
    if w.key = w.key_end then
      Entry(c, RES_FINISH);
    elsif w.sub = w.sub_end then
      -- leave the root key
      if grouped & (context[c].count > 0 | context[c].group_valid) then
        Entry(c, RES_GROUP);
        context[c].pending.key := w.key;
        context[c].pending.count := context[c].count;
        context[c].pending.group_valid := context[c].group_valid;
        if context[c].group_valid then
          context[c].pending.group := context[c].group;
          context[c].pending.group_first := context[c].group_first;
        endif;
      endif;
      context[c].work.key := w.key + 1;
      context[c].work.sub := 0;
      context[c].work.sub_end := SUBS;
      context[c].group_valid := false;
      undefine context[c].group;
      undefine context[c].group_first;
      context[c].count := 0;
    else
      if done[w.key][w.sub] then error "position searched twice"; endif;
      done[w.key][w.sub] := true;
      if Yields(w.key, w.sub) then
        if grouped then
          context[c].count := context[c].count + 1;
        else
          Entry(c, RES_BLOCK);
          context[c].pending.key := w.key;
          context[c].pending.sub := w.sub;
        endif;
      endif;
      context[c].work.sub := w.sub + 1;
    endif;
  end;

  rule "result sent"
    context[c].state = C_SEND & context[c].epoch = epoch & !killed
    & !context[c].held & (LOCAL_AHEAD_OF_CUT | !context[c].filling)
    & (IsHead(context[c].chunk) -> credit[LaneOf(c)] > 0)
    & (!IsHead(context[c].chunk) -> window[LaneOf(c)] > 0)
  ==>
  var l : lane_t; e : entry_t;
  begin
    l := LaneOf(c);
    e := context[c].pending;
    if IsHead(context[c].chunk) then
      credit[l] := credit[l] - 1;
      e.window := false;
    else
      window[l] := window[l] - 1;
      e.window := true;
    endif;
    Push(l, e);
    if e.kind = RES_FINISH then
      ClearContext(c);
    else
      context[c].state := C_RUN;
      undefine context[c].pending;
    endif;
  end;

  rule "context stops at kill"
    context[c].state != C_IDLE & context[c].state != C_OTHER & !Filling(c) & !Held(c)
    & (killed | context[c].epoch != epoch)
  ==>
  begin
    ClearContext(c);
  end;
end;

-- ============================================================================
-- Rules: output unit
-- ============================================================================
ruleset l : lane_t do
  -- A head entry waits at the lane's intake while the head still has
  -- entries in the window, so the window drains first.
  rule "result arrives"
    queue[l].n > 0
    & !(!killed & queue[l].e[0].epoch = epoch & !queue[l].e[0].window
        & queue[l].e[0].kind != RES_SPLIT & WindowHasHead())
  ==>
  var e : entry_t;
  begin
    e := queue[l].e[0];
    for i : qidx_t do
      if i + 1 < queue[l].n then queue[l].e[i] := queue[l].e[i + 1]; endif;
    endfor;
    queue[l].n := queue[l].n - 1;
    undefine queue[l].e[queue[l].n];

    if e.kind = RES_SPLIT then
      Register(l, e);
    elsif killed | e.epoch != epoch then
      if e.window then
        win_held := win_held - 1;
      else
        credit[l] := credit[l] + 1;
      endif;
    elsif !InOrder(e.chunk) then
      error "result of a chunk that is not in the order list";
    elsif e.window then
      if stored.n = WINDOW_HALF then error "reorder window overflow"; endif;
      stored.e[stored.n] := e;
      stored.n := stored.n + 1;
    else
      if !IsHead(e.chunk) then error "head credit used by a chunk that is not head"; endif;
      credit[l] := credit[l] + 1;
      Commit(e);
    endif;
  end;

  rule "window credit granted"
    active & !killed & win_held < WINDOW_HALF & window[l] < WINDOW_HALF
    & exists c : ctx_t do
        LaneOf(c) = l & context[c].state = C_SEND & context[c].epoch = epoch
        & !IsHead(context[c].chunk)
      end
  ==>
  begin
    window[l] := window[l] + 1;
    win_held := win_held + 1;
  end;
end;

-- The head's buffered entries drain, oldest first, before its live ones.
rule "window drained"
  !killed & WindowHasHead()
==>
var e : entry_t; at : wcount_t;
begin
  at := WINDOW_HALF;
  for i : widx_t do
    if at = WINDOW_HALF & i < stored.n & stored.e[i].chunk = Head() then at := i; endif;
  endfor;
  e := stored.e[at];
  for i : widx_t do
    if i >= at & i + 1 < stored.n then stored.e[i] := stored.e[i + 1]; endif;
  endfor;
  stored.n := stored.n - 1;
  undefine stored.e[stored.n];
  win_held := win_held - 1;
  Commit(e);
end;

rule "window dropped at kill"
  killed & stored.n > 0
==>
begin
  win_held := win_held - stored.n;
  undefine stored;
  stored.n := 0;
end;

-- ============================================================================
-- Reset
-- ============================================================================
startstate "reset"
begin
  undefine context;
  undefine item;
  undefine request;
  undefine splitter;
  undefine queue;
  undefine intake;
  undefine stored;
  undefine order;
  undefine slot;
  undefine done;
  undefine written;
  undefine emitted;
  undefine last_key;
  undefine last_sub;
  undefine cursor;
  undefine live;
  undefine chunk_busy;
  undefine group_busy;
  grouped := false;
  active := false;
  killed := false;
  kill_spent := false;
  other_spent := false;
  undefine epoch;
  any_out := false;
  order_n := 0;
  win_held := 0;
  stored.n := 0;
  for l : lane_t do
    reserved[l] := 0;
    credit[l] := CREDITS;
    window[l] := 0;
    item[l].valid := false;
    request[l].valid := false;
    splitter[l].state := S_IDLE;
    queue[l].n := 0;
    intake[l].valid := false;
  endfor;
  for c : ctx_t do
    context[c].state := C_IDLE;
  endfor;
  for g : group_t do
    slot[g].active := false;
  endfor;
end;

-- ============================================================================
-- Properties
-- ============================================================================
invariant "every position has exactly one owner or is searched"
  (active & !killed) ->
  forall k : kidx_t do
    forall s : sidx_t do
      Owners(k, s) = 1
    end
  end;

invariant "the dispatcher counts no taken context as free"
  forall l : lane_t do
    Idle(l) + Claimed(l) >= reserved[l] + RootItem(l)
  end;

invariant "a recipient is filling from its take to its cut"
  forall l : lane_t do
    (splitter[l].state = S_COPY | splitter[l].state = S_CUT)
    -> (LaneOf(splitter[l].recipient) = l & Filling(splitter[l].recipient))
  end;

invariant "live count matches the allocated chunks"
  active -> live = Allocated();

invariant "every live chunk holds a context or a reservation, or its finish is on the way"
  (active & !killed) -> live = Holding();

invariant "a chunk is held by one context"
  forall a : ctx_t do
    forall b : ctx_t do
      (a != b & Working(a) & Working(b)) -> context[a].chunk != context[b].chunk
    end
  end;

invariant "every running chunk is live"
  (active & !killed) ->
  forall c : ctx_t do
    Working(c) -> (chunk_busy[context[c].chunk] & InOrder(context[c].chunk))
  end;

invariant "every order list entry is live"
  (active & !killed) ->
  forall i : pos_t do
    i < order_n -> chunk_busy[order[i]]
  end;

liveness "every query ends, and one that is not killed completes"
  !active;

cover "root split" exists l : lane_t do
  splitter[l].state != S_IDLE & splitter[l].work.sub = 0
end;
cover "deep split" exists l : lane_t do
  splitter[l].state != S_IDLE & splitter[l].work.sub > 0
end;
cover "hand-over between lanes" exists l : lane_t do splitter[l].state = S_HANDOVER end;
cover "hand-over inside the donor's lane" exists l : lane_t do splitter[l].state = S_CUT end;
cover "within-lane split killed before reg_ack" killed & exists l : lane_t do
  splitter[l].state = S_WAIT_ACK & splitter[l].target = l
end;
cover "within-lane split killed while it copies" killed & exists l : lane_t do
  splitter[l].state = S_COPY
end;
cover "recipient runs before its cut" exists l : lane_t do
  splitter[l].state = S_CUT & done[splitter[l].work.key][splitter[l].work.sub]
end;
cover "root item waits while a within-lane split takes" exists l : lane_t do
  splitter[l].state = S_TAKE & splitter[l].picked & intake[l].valid
end;
cover "split waits for reg_ack at a kill" killed & exists l : lane_t do splitter[l].state = S_WAIT_ACK end;
cover "non-head result in the window" stored.n > 0;
cover "head result waits behind the window"
  WindowHasHead() & exists l : lane_t do
    queue[l].n > 0 & !queue[l].e[0].window & queue[l].e[0].kind != RES_SPLIT
  end;
