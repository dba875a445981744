-- ============================================================================
-- cache_bank.m : tg_cache bank pipeline, one clock per rule
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  LANES     : 2;
  TAGS      : 1;
  TAGS_LAST : 1;
  LINES     : 2;
  WAYS      : 2;
  MSHRS     : 2;
  WAITERS   : 1;
  RSP_DEPTH : 2;

  -- Planted fault, false in make model: a fill takes its set's tag word when
  -- it arrives and writes it back in one S0 slot, so the next fill can read
  -- the word before the write lands.
  EARLY_READ : false;

  ISSUES    : TAGS * LINES;
  FILLS     : 2 * MSHRS;

type
  lane_t   : 0..LANES-1;
  tag_t    : 0..TAGS-1;
  line_t   : 0..LINES-1;
  way_t    : 0..WAYS-1;
  mshr_t   : 0..MSHRS-1;
  count_t  : 0..WAITERS;
  widx_t   : 0..WAITERS-1;
  qcount_t : 0..RSP_DEPTH;
  qidx_t   : 0..RSP_DEPTH-1;
  issue_t  : 0..ISSUES;
  fillsel_t: 0..FILLS;

  op_e     : enum { OP_FILL, OP_LOOKUP, OP_REPLAY };
  status_e : enum { RSP_OK, RSP_RETRY, RSP_MEMERR };
  mstate_e : enum { M_FREE, M_PENDING, M_FILLED, M_REPLAY };

  waiter_t : record
    lane : lane_t;
    tag  : tag_t;
  end;

  -- One pipeline register. Fields that a stage does not use stay undefined.
  stage_t : record
    valid   : boolean;
    op      : op_e;
    lane    : lane_t;
    tag     : tag_t;
    line    : line_t;
    err     : boolean;
    mshr    : mshr_t;
    way     : way_t;
    fdata   : line_t;
    vsnap   : array [way_t] of boolean;
    hit     : boolean;
    match   : array [mshr_t] of boolean;
    same    : boolean;
    respond : boolean;
    status  : status_e;
    rdata   : line_t;
  end;

  mshr_entry_t : record
    state   : mstate_e;
    line    : line_t;
    unsent  : boolean;
    err     : boolean;
    count   : count_t;
    waiters : array [widx_t] of waiter_t;
  end;

  mshr_table_t : array [mshr_t] of mshr_entry_t;

  response_t : record
    lane   : lane_t;
    tag    : tag_t;
    status : status_e;
    data   : line_t;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  -- lane input registers and bank arbitration
  ir       : array [lane_t] of record valid : boolean; tag : tag_t; line : line_t; end;
  rr       : lane_t;

  -- fill register, in its tag read (write false) or tag write cycle
  fr       : record
               valid : boolean;
               write : boolean;
               mshr  : mshr_t;
               err   : boolean;
               line  : line_t;
               data  : line_t;
               word  : array [way_t] of line_t;
               way   : way_t;
             end;

  -- pipeline S1 to S3 (S0 is the issue cycle itself)
  s1       : stage_t;
  s2       : stage_t;
  s3       : stage_t;

  -- tag and data RAMs, valid bits, replacement. The tag RAM holds one word
  -- of every way. tagout is its read data, valid in the cycle after a read.
  tagram   : array [way_t] of line_t;
  tagout   : array [way_t] of line_t;
  vbit     : array [way_t] of boolean;
  dataram  : array [way_t] of line_t;
  plru     : way_t;

  -- tag of each valid way as its own fill installed it, never read back
  owner    : array [way_t] of line_t;

  -- invalidate pulse seen, clear waits for a drained bank
  inv      : boolean;

  -- MSHRs, last allocation, replay engine, miss register
  mshr     : mshr_table_t;
  alloc    : record valid : boolean; mshr : mshr_t; end;
  rp       : record busy : boolean; mshr : mshr_t; index : widx_t; end;
  rp_next  : mshr_t;
  mr       : record valid : boolean; mshr : mshr_t; line : line_t; end;

  -- response queue
  q        : array [qidx_t] of response_t;
  qn       : qcount_t;

  -- environment: memory and lane requesters
  mem      : array [mshr_t] of record busy : boolean; line : line_t; end;
  req      : array [lane_t] of array [tag_t] of record busy : boolean; line : line_t; errseen : boolean; end;

-- ============================================================================
-- Functions
-- ============================================================================
procedure ClearStage(var s : stage_t);
begin
  undefine s;
  s.valid := false;
end;

function Credit() : boolean;
var n : 0..4;
begin
  n := 0;
  if s1.valid & s1.op != OP_FILL then n := n + 1; endif;
  if s2.valid & s2.op != OP_FILL then n := n + 1; endif;
  if s3.valid & s3.op != OP_FILL then n := n + 1; endif;
  return n + qn < RSP_DEPTH;
end;

-- Lane whose request enters S0 this cycle, or LANES for none.
function Granted() : 0..LANES;
begin
  if inv | fr.valid | !Credit() | rp.busy then
    return LANES;
  endif;
  for k : lane_t do
    if ir[(rr + k) % LANES].valid then
      return (rr + k) % LANES;
    endif;
  endfor;
  return LANES;
end;

function IssueOk(l : lane_t; i : issue_t) : boolean;
var t : tag_t;
begin
  if i = 0 then return true; endif;
  t := (i - 1) % TAGS;
  if l = LANES - 1 & t >= TAGS_LAST then return false; endif;
  return !req[l][t].busy & (!ir[l].valid | Granted() = l);
end;

-- A fill is taken while the fill register is empty or in its write cycle.
function FillOk(f : fillsel_t) : boolean;
begin
  if f = 0 then return true; endif;
  return mem[(f - 1) / 2].busy & (!fr.valid | fr.write);
end;

function Drained() : boolean;
begin
  if fr.valid | s1.valid | s2.valid | s3.valid | qn != 0 | mr.valid | rp.busy then
    return false;
  endif;
  for k : mshr_t do
    if mshr[k].state != M_FREE then return false; endif;
  endfor;
  return true;
end;

-- ============================================================================
-- One clock
-- ============================================================================
procedure Cycle(i0 : issue_t; i1 : issue_t; f : fillsel_t; accept : boolean; pop : boolean);
var
  om       : mshr_table_t;
  o1       : stage_t;
  o2       : stage_t;
  o3       : stage_t;
  oa_valid : boolean;
  oa_mshr  : mshr_t;
  oqn      : qcount_t;
  oplru    : way_t;
  otag     : array [way_t] of line_t;
  otagram  : array [way_t] of line_t;
  word     : array [way_t] of line_t;
  g        : 0..LANES;
  issue_op : 0..4;
  n1       : stage_t;
  n2       : stage_t;
  n3       : stage_t;
  victim   : way_t;
  found    : boolean;
  hits     : 0..WAYS;
  matches  : 0..MSHRS;
  m        : mshr_t;
  w        : waiter_t;
  fill_touch : boolean;
  fill_way : way_t;
  hit_touch  : boolean;
  hit_way  : way_t;
  l        : lane_t;
  t        : tag_t;
  fm       : mshr_t;
  ferr     : boolean;
begin
  -- Invalidate: clear valid bits and replacement once the bank has drained.
  -- The drain covers the fill register, so no tag read-modify-write is open.
  if inv & Drained() then
    for k : way_t do
      vbit[k] := false;
    endfor;
    undefine owner;
    plru := 0;
    inv := false;
  endif;

  om := mshr;
  o1 := s1;
  o2 := s2;
  o3 := s3;
  oa_valid := alloc.valid;
  if oa_valid then oa_mshr := alloc.mshr; else undefine oa_mshr; endif;
  oqn := qn;
  oplru := plru;
  otag := tagout;
  otagram := tagram;
  undefine tagout;
  g := Granted();
  fill_touch := false;
  hit_touch := false;
  undefine fill_way;
  undefine hit_way;

  -- S0 choice: fill read or write, then replay, then lane lookup, the last two
  -- needing a response credit
  if fr.valid & !fr.write then
    issue_op := 4;
  elsif fr.valid then
    issue_op := 1;
  elsif rp.busy & Credit() then
    issue_op := 2;
  elsif g != LANES then
    issue_op := 3;
  else
    issue_op := 0;
  endif;

  -- --------------------------------------------------------------------------
  -- Response queue head to its lane (the crossbar may hold it)
  -- --------------------------------------------------------------------------
  if pop then
    l := q[0].lane;
    t := q[0].tag;
    if !req[l][t].busy then
      error "response for a tag with no request";
    endif;
    if q[0].status = RSP_OK then
      if q[0].data != req[l][t].line then
        error "response carries another line's data";
      endif;
    elsif q[0].status = RSP_MEMERR then
      if !req[l][t].errseen then
        error "memory error response without an error fill";
      endif;
    endif;
    req[l][t].busy := false;
    undefine req[l][t].line;
    req[l][t].errseen := false;
    for k : qidx_t do
      if k < RSP_DEPTH - 1 then
        q[k] := q[k + 1];
      endif;
    endfor;
    undefine q[RSP_DEPTH - 1];
    qn := qn - 1;
  endif;

  -- --------------------------------------------------------------------------
  -- S3: push the response
  -- --------------------------------------------------------------------------
  if o3.valid & o3.respond then
    if oqn = RSP_DEPTH then
      error "response queue overflow";
    endif;
    q[qn].lane := o3.lane;
    q[qn].tag := o3.tag;
    q[qn].status := o3.status;
    if o3.status = RSP_OK then
      q[qn].data := o3.rdata;
    else
      undefine q[qn].data;
    endif;
    qn := qn + 1;
  endif;

  -- --------------------------------------------------------------------------
  -- S2: data RAM access and MSHR update, in slot order
  -- --------------------------------------------------------------------------
  ClearStage(n3);
  alloc.valid := false;
  undefine alloc.mshr;
  if o2.valid then
    n3.valid := true;
    n3.op := o2.op;
    n3.respond := false;
    if o2.op = OP_FILL then
      if om[o2.mshr].state != M_PENDING | om[o2.mshr].unsent then
        error "fill for an MSHR that is not waiting";
      endif;
      if !o2.err then
        dataram[o2.way] := o2.fdata;
      endif;
      mshr[o2.mshr].state := M_FILLED;
      mshr[o2.mshr].err := o2.err;
    else
      n3.lane := o2.lane;
      n3.tag := o2.tag;
      if o2.err then
        n3.respond := true;
        n3.status := RSP_MEMERR;
      elsif o2.hit then
        n3.respond := true;
        n3.status := RSP_OK;
        n3.rdata := dataram[o2.way];
        hit_touch := true;
        hit_way := o2.way;
      else
        -- Match from S1, masked by the state now. The entry allocated in the
        -- last cycle was compared against its old line, so it uses the
        -- same-line bypass instead.
        matches := 0;
        for k : mshr_t do
          if oa_valid & oa_mshr = k then
            if o2.same then
              matches := matches + 1;
              m := k;
            endif;
          elsif o2.match[k] & om[k].state = M_PENDING then
            matches := matches + 1;
            m := k;
          endif;
        endfor;
        if matches > 1 then
          error "two MSHRs pending for one line";
        endif;
        if matches = 1 then
          if om[m].count < WAITERS then
            mshr[m].waiters[om[m].count].lane := o2.lane;
            mshr[m].waiters[om[m].count].tag := o2.tag;
            mshr[m].count := om[m].count + 1;
          else
            n3.respond := true;
            n3.status := RSP_RETRY;
          endif;
        else
          found := false;
          for k : mshr_t do
            if !found & om[k].state = M_FREE then
              found := true;
              m := k;
            endif;
          endfor;
          if found then
            mshr[m].state := M_PENDING;
            mshr[m].line := o2.line;
            mshr[m].unsent := true;
            mshr[m].err := false;
            mshr[m].count := 1;
            undefine mshr[m].waiters;
            mshr[m].waiters[0].lane := o2.lane;
            mshr[m].waiters[0].tag := o2.tag;
            alloc.valid := true;
            alloc.mshr := m;
          else
            n3.respond := true;
            n3.status := RSP_RETRY;
          endif;
        endif;
      endif;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- S1: tag compare and MSHR line compare
  -- --------------------------------------------------------------------------
  ClearStage(n2);
  if o1.valid then
    n2.valid := true;
    n2.op := o1.op;
    n2.line := o1.line;
    n2.err := o1.err;
    if o1.op = OP_FILL then
      n2.mshr := o1.mshr;
      if !o1.err then
        n2.way := o1.way;
        n2.fdata := o1.fdata;
      endif;
    else
      n2.lane := o1.lane;
      n2.tag := o1.tag;
      if !o1.err then
        hits := 0;
        for k : way_t do
          if o1.vsnap[k] then
            if otag[k] = o1.line then
              hits := hits + 1;
              n2.way := k;
            endif;
          endif;
        endfor;
        if hits > 1 then
          error "two valid ways hold one line";
        endif;
        n2.hit := hits = 1;
        for k : mshr_t do
          n2.match[k] := !isundefined(om[k].line) & om[k].line = o1.line;
        endfor;
        n2.same := o2.valid & o2.op != OP_FILL & o2.line = o1.line;
      endif;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- S0: issue one operation
  -- --------------------------------------------------------------------------
  ClearStage(n1);
  if issue_op = 4 then
    -- tag read of the fill, which keeps S0 for its write in the next cycle,
    -- and its victim, held for the write
    tagout := tagram;
    fr.write := true;
    found := false;
    for k : way_t do
      if !found & !vbit[k] then
        found := true;
        fr.way := k;
      endif;
    endfor;
    if !found then
      fr.way := oplru;
    endif;
  elsif issue_op = 1 then
    n1.valid := true;
    n1.op := OP_FILL;
    n1.mshr := fr.mshr;
    n1.line := fr.line;
    n1.err := fr.err;
    if !fr.err then
      for k : way_t do
        if vbit[k] & tagram[k] = fr.line then
          error "line installed twice";
        endif;
      endfor;
      if EARLY_READ then
        found := false;
        for k : way_t do
          if !found & !vbit[k] then
            found := true;
            victim := k;
          endif;
        endfor;
        if !found then
          victim := oplru;
        endif;
      else
        victim := fr.way;
      endif;
      if EARLY_READ then
        word := fr.word;
      else
        word := otag;
      endif;
      word[victim] := fr.line;
      tagram := word;
      vbit[victim] := true;
      owner[victim] := fr.line;
      n1.way := victim;
      n1.fdata := fr.data;
      fill_touch := true;
      fill_way := victim;
    endif;
    fr.valid := false;
    undefine fr.write;
    undefine fr.word;
    undefine fr.way;
    undefine fr.mshr;
    undefine fr.err;
    undefine fr.line;
    undefine fr.data;
  elsif issue_op != 0 then
    n1.valid := true;
    if issue_op = 2 then
      n1.op := OP_REPLAY;
      w := om[rp.mshr].waiters[rp.index];
      n1.lane := w.lane;
      n1.tag := w.tag;
      n1.line := om[rp.mshr].line;
      n1.err := om[rp.mshr].err;
      if rp.index + 1 = om[rp.mshr].count then
        mshr[rp.mshr].state := M_FREE;
        mshr[rp.mshr].count := 0;
        undefine mshr[rp.mshr].waiters;
        undefine mshr[rp.mshr].err;
        undefine mshr[rp.mshr].unsent;
        rp.busy := false;
        undefine rp.mshr;
        undefine rp.index;
      else
        rp.index := rp.index + 1;
      endif;
    else
      n1.op := OP_LOOKUP;
      n1.lane := g;
      n1.tag := ir[g].tag;
      n1.line := ir[g].line;
      n1.err := false;
      ir[g].valid := false;
      undefine ir[g].tag;
      undefine ir[g].line;
      rr := (g + 1) % LANES;
    endif;
    if !n1.err then
      tagout := tagram;
      for k : way_t do
        n1.vsnap[k] := vbit[k];
      endfor;
    endif;
  endif;

  s1 := n1;
  s2 := n2;
  s3 := n3;

  -- replacement state: a hit at S2 and a fill at S0 in one cycle both apply,
  -- the fill last
  if hit_touch then
    plru := (hit_way + 1) % WAYS;
  endif;
  if fill_touch then
    plru := (fill_way + 1) % WAYS;
  endif;

  -- --------------------------------------------------------------------------
  -- Replay engine: take the next filled MSHR, round robin
  -- --------------------------------------------------------------------------
  if !rp.busy & issue_op != 2 then
    found := false;
    for k : mshr_t do
      if !found & om[(rp_next + k) % MSHRS].state = M_FILLED then
        found := true;
        m := (rp_next + k) % MSHRS;
      endif;
    endfor;
    if found then
      mshr[m].state := M_REPLAY;
      rp.busy := true;
      rp.mshr := m;
      rp.index := 0;
      rp_next := (m + 1) % MSHRS;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- Miss register to memory
  -- --------------------------------------------------------------------------
  if accept then
    mem[mr.mshr].busy := true;
    mem[mr.mshr].line := mr.line;
    mr.valid := false;
    undefine mr.mshr;
    undefine mr.line;
  endif;
  if !mr.valid then
    found := false;
    for k : mshr_t do
      if !found & om[k].state = M_PENDING & om[k].unsent then
        found := true;
        m := k;
      endif;
    endfor;
    if found then
      mr.valid := true;
      mr.mshr := m;
      mr.line := om[m].line;
      mshr[m].unsent := false;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- Fill from memory into the fill register
  -- --------------------------------------------------------------------------
  if f != 0 then
    fm := (f - 1) / 2;
    ferr := (f - 1) % 2 = 1;
    if om[fm].state != M_PENDING then
      error "fill arrives for an MSHR that is not pending";
    endif;
    fr.valid := true;
    fr.write := ferr | EARLY_READ;
    if EARLY_READ then
      fr.word := otagram;
    endif;
    fr.mshr := fm;
    fr.err := ferr;
    fr.line := om[fm].line;
    fr.data := mem[fm].line;
    if ferr then
      for a : lane_t do
        for b : tag_t do
          if req[a][b].busy then
            if req[a][b].line = mem[fm].line then
              req[a][b].errseen := true;
            endif;
          endif;
        endfor;
      endfor;
    endif;
    mem[fm].busy := false;
    undefine mem[fm].line;
  endif;

  -- --------------------------------------------------------------------------
  -- Lane requests into the input registers
  -- --------------------------------------------------------------------------
  if i0 != 0 then
    t := (i0 - 1) % TAGS;
    req[0][t].busy := true;
    req[0][t].line := (i0 - 1) / TAGS;
    req[0][t].errseen := false;
    ir[0].valid := true;
    ir[0].tag := t;
    ir[0].line := (i0 - 1) / TAGS;
  endif;
  if i1 != 0 then
    t := (i1 - 1) % TAGS;
    req[1][t].busy := true;
    req[1][t].line := (i1 - 1) / TAGS;
    req[1][t].errseen := false;
    ir[1].valid := true;
    ir[1].tag := t;
    ir[1].line := (i1 - 1) / TAGS;
  endif;
end;

-- ============================================================================
-- Transitions
-- ============================================================================
ruleset i0 : issue_t; i1 : issue_t; f : fillsel_t; accept : boolean; pop : boolean do
  rule "clock"
    IssueOk(0, i0) & IssueOk(1, i1) & FillOk(f) & (!accept | mr.valid) & (!pop | qn > 0)
  ==>
  begin
    Cycle(i0, i1, f, accept, pop);
  end;
end;

-- A pulse on invalidate, between two clocks, while none is pending
rule "invalidate"
  !inv
==>
begin
  inv := true;
end;

-- ============================================================================
-- Reset
-- ============================================================================
startstate "reset"
begin
  undefine ir;
  undefine fr;
  undefine tagram;
  undefine tagout;
  undefine owner;
  undefine dataram;
  undefine mshr;
  undefine alloc;
  undefine rp;
  undefine mr;
  undefine q;
  undefine mem;
  undefine req;
  for l : lane_t do
    ir[l].valid := false;
    for t : tag_t do
      req[l][t].busy := false;
      req[l][t].errseen := false;
    endfor;
  endfor;
  rr := 0;
  fr.valid := false;
  ClearStage(s1);
  ClearStage(s2);
  ClearStage(s3);
  for w : way_t do
    vbit[w] := false;
  endfor;
  plru := 0;
  inv := false;
  for m : mshr_t do
    mshr[m].state := M_FREE;
    mshr[m].count := 0;
    mem[m].busy := false;
  endfor;
  alloc.valid := false;
  rp.busy := false;
  rp_next := 0;
  mr.valid := false;
  qn := 0;
end;

-- ============================================================================
-- Properties
-- ============================================================================
invariant "no two valid ways hold one line"
  forall a : way_t do
    forall b : way_t do
      (a != b & vbit[a] & vbit[b]) -> tagram[a] != tagram[b]
    end
  end;

invariant "every valid way holds the tag of its own fill"
  forall a : way_t do
    vbit[a] -> (!isundefined(tagram[a]) & tagram[a] = owner[a])
  end;

invariant "at most one pending MSHR per line"
  forall a : mshr_t do
    forall b : mshr_t do
      (a != b & mshr[a].state = M_PENDING & mshr[b].state = M_PENDING)
        -> mshr[a].line != mshr[b].line
    end
  end;

invariant "every busy MSHR has a waiter"
  forall a : mshr_t do
    mshr[a].state != M_FREE -> mshr[a].count >= 1
  end;

invariant "memory holds only sent misses"
  forall a : mshr_t do
    mem[a].busy -> (mshr[a].state = M_PENDING & !mshr[a].unsent)
  end;

liveness "every request is answered"
  forall l : lane_t do
    forall t : tag_t do
      !req[l][t].busy
    end
  end;
