-- -----------------------------------------------------------------------------
-- lhn_pipe.m
-- Cycle model of one slice pipeline
-- -----------------------------------------------------------------------------

-- -----------------------------------------------------------------------------
-- Configuration
-- -----------------------------------------------------------------------------

-- The Makefile sets SF_WAYS and SLC_WAYS for each run.  Entries 0 and 1
-- are general, entry 2 is the back-invalidation entry.
const
  NUM_LINES   : 3;
  SF_WAYS     : 2;
  SLC_WAYS    : 2;
  NUM_GEN     : 2;
  NUM_ENTRIES : 3;
  BI_ENTRY    : 2;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  Line    : scalarset(NUM_LINES);
  SfWay   : 0..SF_WAYS-1;
  SlcWay  : 0..SLC_WAYS-1;
  EntryId : 0..NUM_ENTRIES-1;
  GenId   : 0..NUM_GEN-1;
  Stage   : enum { ST_R, ST_C, ST_D, ST_W };

  Kind    : enum { RD, WB, BI };
  EState  : enum { FREE, QUEUED, READY, IN_PASS, BLOCKED, WORK, READY_COMP };
  PKind   : enum { LOOKUP, COMPLETION };

  SfTag : record
    valid : boolean;
    line  : Line;
  end;

  SlcTag : record
    valid : boolean;
    line  : Line;
    dirty : boolean;
  end;

  Entry : record
    st      : EState;
    kind    : Kind;
    line    : Line;
    sf_way  : SfWay;
    slc_way : SlcWay;
    bypass  : boolean;
    claim   : SfWay;
    dirty   : boolean;
    buf     : boolean;
  end;

  Pass : record
    valid    : boolean;
    e        : EntryId;
    kind     : PKind;
    rd_sf    : boolean;
    rd_slc   : boolean;
    wr_sf    : boolean;
    wr_slc   : boolean;
    sf_snap  : array [SfWay] of SfTag;
    slc_snap : array [SlcWay] of SlcTag;
    sf_way   : SfWay;
    sf_val   : SfTag;
    slc_way  : SlcWay;
    slc_val  : SlcTag;
    victim   : Line;
    free     : boolean;
    work     : boolean;
  end;

  Wbb : record
    valid : boolean;
    line  : Line;
    fresh : boolean;
  end;

  OrderIdx : 0..NUM_ENTRIES-1;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  -- tag arrays (one SF set and one SLC set, each its own bank)
  sf        : array [SfWay] of SfTag;
  slc       : array [SlcWay] of SlcTag;
  slc_fresh : array [SlcWay] of boolean;

  -- tracker
  ent     : array [EntryId] of Entry;
  chain   : array [Line] of array [OrderIdx] of EntryId;
  clen    : array [Line] of 0..NUM_ENTRIES;
  order   : array [OrderIdx] of EntryId;
  olen    : 0..NUM_ENTRIES;

  -- pipeline stages after issue
  pipe    : array [Stage] of Pass;

  -- write-back buffer, memory and the requesters (data checking)
  wbb       : Wbb;
  mem       : array [Line] of boolean;
  held      : array [Line] of boolean;
  req_fresh : array [Line] of boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function Live(e : EntryId) : boolean;
begin
  return ent[e].st != FREE;
end;

function LiveOn(x : Line) : boolean;
begin
  return clen[x] > 0;
end;

-- A way is locked by the live entry that recorded it or claimed it
function SfLocked(w : SfWay; me : EntryId) : boolean;
begin
  return exists e : EntryId do
           e != me & Live(e)
           & ((!isundefined(ent[e].sf_way) & ent[e].sf_way = w)
              | (!isundefined(ent[e].claim) & ent[e].claim = w))
         endexists;
end;

function SlcLocked(w : SlcWay; me : EntryId) : boolean;
begin
  return exists e : EntryId do
           e != me & Live(e) & !isundefined(ent[e].slc_way) & ent[e].slc_way = w
         endexists;
end;

function ClaimHeld(me : EntryId) : boolean;
begin
  return exists e : EntryId do e != me & Live(e) & !isundefined(ent[e].claim) endexists;
end;

function Active(e : EntryId) : boolean;
begin
  return ent[e].st = WORK | ent[e].st = READY_COMP
         | (ent[e].st = IN_PASS & (exists s : Stage do
                                      pipe[s].valid & pipe[s].e = e & pipe[s].kind = COMPLETION
                                    endexists));
end;

-- -----------------------------------------------------------------------------
-- Scenarios that need one way per set
-- -----------------------------------------------------------------------------

-- With two general entries, the starvation rule is reached only with one SF
-- way, and an SLC bypass only with one SLC way.  A run that cannot reach
-- them marks them in its start state.

procedure ReachedBehindActive();
begin
  cover "back-invalidation behind an active entry" true;
end;

procedure ReachedClaim();
begin
  cover "way claimed from a line with a live entry" true;
end;

procedure ReachedBypass();
begin
  cover "SLC write bypasses to the write-back buffer" true;
end;

-- -----------------------------------------------------------------------------
-- Chains and entry release
-- -----------------------------------------------------------------------------

procedure OrderRemove(e : EntryId);
var k : 0..NUM_ENTRIES;
begin
  k := 0;
  for i : OrderIdx do
    if i < olen then
      if order[i] != e then
        order[k] := order[i];
        k := k + 1;
      endif;
    endif;
  endfor;
  for i : OrderIdx do
    if i >= k then undefine order[i]; endif;
  endfor;
  olen := k;
end;

procedure ChainAppend(x : Line; e : EntryId);
begin
  chain[x][clen[x]] := e;
  clen[x] := clen[x] + 1;
  if clen[x] = 1 then ent[e].st := READY; else ent[e].st := QUEUED; endif;
  order[olen] := e;
  olen := olen + 1;
end;

-- Every blocked lookup replays after any release
procedure WakeBlocked();
begin
  for e : EntryId do
    if ent[e].st = BLOCKED then ent[e].st := READY; endif;
  endfor;
end;

procedure Release(e : EntryId);
var x : Line;
begin
  x := ent[e].line;
  assert clen[x] > 0 & chain[x][0] = e "entry released out of chain order";
  for i := 0 to NUM_ENTRIES-2 do
    if i + 1 < clen[x] then
      chain[x][i] := chain[x][i+1];
    else
      undefine chain[x][i];
    endif;
  endfor;
  undefine chain[x][NUM_ENTRIES-1];
  clen[x] := clen[x] - 1;
  if clen[x] > 0 then ent[chain[x][0]].st := READY; endif;
  OrderRemove(e);
  undefine ent[e];
  ent[e].st := FREE;
  WakeBlocked();
end;

-- A back-invalidation heads its victim's chain, or goes directly behind an
-- entry that is active on the victim line.
procedure StartBi(v : Line);
var pos : 0..1;
begin
  assert !Live(BI_ENTRY) "back-invalidation entry busy";
  undefine ent[BI_ENTRY];
  ent[BI_ENTRY].kind := BI;
  ent[BI_ENTRY].line := v;
  ent[BI_ENTRY].bypass := false;
  pos := 0;
  if clen[v] > 0 then
    if Active(chain[v][0]) then pos := 1; endif;
  endif;
  if pos = 1 then ReachedBehindActive(); endif;
  for i := NUM_ENTRIES-1 to 1 by -1 do
    if i > pos & i <= clen[v] then chain[v][i] := chain[v][i-1]; endif;
  endfor;
  chain[v][pos] := BI_ENTRY;
  clen[v] := clen[v] + 1;
  if pos = 0 then
    ent[BI_ENTRY].st := READY;
    if clen[v] > 1 then ent[chain[v][1]].st := QUEUED; endif;
  else
    ent[BI_ENTRY].st := QUEUED;
  endif;
  order[olen] := BI_ENTRY;
  olen := olen + 1;
end;

-- -----------------------------------------------------------------------------
-- Issue: completion passes first, then lookups, oldest first
-- -----------------------------------------------------------------------------

-- A pass waits while an older pass on its set is in R, C or D.  Waiting
-- only for passes that have not recorded their way is not enough, because a
-- completion pass writes the set after a younger pass has read it.
function SetHazard() : boolean;
begin
  return exists s : Stage do s != ST_W & pipe[s].valid endexists;
end;

-- The pass in D writes next cycle, when a pass issued now reads its bank
function SlotTaken(rd_sf : boolean; rd_slc : boolean) : boolean;
begin
  return pipe[ST_D].valid
         & ((rd_sf & pipe[ST_D].wr_sf) | (rd_slc & pipe[ST_D].wr_slc));
end;

-- Banks a pass reads and writes, fixed when it issues
procedure Plan(var p : Pass; e : EntryId; k : PKind);
begin
  undefine p;
  p.valid := true;
  p.e := e;
  p.kind := k;
  p.free := false;
  p.work := false;
  if k = LOOKUP then
    p.rd_sf := true;
    p.rd_slc := true;
    p.wr_sf := true;
    p.wr_slc := true;
  else
    -- a completion pass reads the SLC set only to choose a way for data
    -- that has none recorded
    p.rd_sf := false;
    p.rd_slc := ent[e].kind = BI & ent[e].dirty & isundefined(ent[e].slc_way);
    p.wr_sf := ent[e].kind = BI;
    p.wr_slc := ent[e].kind = WB | ent[e].dirty;
  endif;
end;

function CanIssue(e : EntryId; k : PKind) : boolean;
var p : Pass;
begin
  Plan(p, e, k);
  return !SetHazard() & !SlotTaken(p.rd_sf, p.rd_slc);
end;

-- -----------------------------------------------------------------------------
-- Decision (stage D)
-- -----------------------------------------------------------------------------

-- Choose an SLC way for a fill: the hit way, else an unlocked way (invalid
-- first, else the pseudo-random pick) whose victim leaves in this pass.
-- Returns false when the pass must replay (write-back buffer full).
function SlcChoose(var p : Pass; e : EntryId; x : Line; pick : SlcWay) : boolean;
var w     : SlcWay;
    found : boolean;
begin
  found := false;
  for v : SlcWay do
    if !found & p.slc_snap[v].valid & p.slc_snap[v].line = x then
      w := v;
      found := true;
    endif;
  endfor;
  if found then
    ent[e].slc_way := w;
    return true;
  endif;
  for v : SlcWay do
    if !found & !p.slc_snap[v].valid & !SlcLocked(v, e) then
      w := v;
      found := true;
    endif;
  endfor;
  if !found & !SlcLocked(pick, e) then
    w := pick;
    found := true;
  endif;
  if !found then
    for v : SlcWay do
      if !found & !SlcLocked(v, e) then
        w := v;
        found := true;
      endif;
    endfor;
  endif;
  if !found then
    ReachedBypass();
    ent[e].bypass := true;
    return true;
  endif;
  if p.slc_snap[w].valid & p.slc_snap[w].dirty then
    if wbb.valid then
      cover "dirty victim replays on a full write-back buffer" true;
      return false;
    endif;
    -- the dirty victim takes its write-back buffer entry now (DR-4)
    cover "dirty SLC victim evicted at decision" true;
    assert slc[w].valid & slc[w].line = p.slc_snap[w].line "victim changed since the read";
    wbb.valid := true;
    wbb.line := slc[w].line;
    wbb.fresh := slc_fresh[w];
  endif;
  if p.slc_snap[w].valid then
    p.wr_slc := true;
    p.slc_way := w;
    p.slc_val.valid := false;
    p.victim := p.slc_snap[w].line;
  endif;
  ent[e].slc_way := w;
  return true;
end;

procedure DecideLookup(var p : Pass; sfpick : SfWay; slcpick : SlcWay);
var e     : EntryId;
    x     : Line;
    w     : SfWay;
    hit   : boolean;
    found : boolean;
    ok    : boolean;
begin
  e := p.e;
  x := ent[e].line;
  hit := false;
  for v : SfWay do
    if !hit & p.sf_snap[v].valid & p.sf_snap[v].line = x then
      w := v;
      hit := true;
    endif;
  endfor;

  -- SF hit
  if hit then
    ent[e].sf_way := w;
    undefine ent[e].claim;
    switch ent[e].kind
    case RD:
      for v : SlcWay do
        if p.slc_snap[v].valid & p.slc_snap[v].line = x then ent[e].slc_way := v; endif;
      endfor;
      p.work := true;
    case WB:
      ok := SlcChoose(p, e, x, slcpick);
      if !ok then
        undefine ent[e].sf_way;
        undefine ent[e].slc_way;
        ent[e].bypass := false;
        ent[e].st := READY;
        p.free := true;
        return;
      endif;
      -- the last holder leaves, so the way becomes invalid
      p.sf_way := w;
      p.sf_val.valid := false;
      p.work := true;
    case BI:
      for v : SlcWay do
        if p.slc_snap[v].valid & p.slc_snap[v].line = x then ent[e].slc_way := v; endif;
      endfor;
      p.work := true;
    endswitch;
    return;
  endif;

  -- SF miss
  -- a writeback or back-invalidation finds its line already gone (stale
  -- eviction, or a line invalidated while it waited) and ends here
  if ent[e].kind != RD then
    cover "stale writeback or back-invalidation ends at lookup" true;
    p.free := true;
    return;
  endif;

  -- a read needs a way: the first invalid unlocked way
  found := false;
  for v : SfWay do
    if !found & !p.sf_snap[v].valid & !SfLocked(v, e) then
      w := v;
      found := true;
    endif;
  endfor;
  if found then
    cover "claimed way taken after its back-invalidation"
      !isundefined(ent[e].claim) & ent[e].claim = w;
    undefine ent[e].claim;
    ent[e].sf_way := w;
    p.sf_way := w;
    p.sf_val.valid := true;
    p.sf_val.line := x;
    for v : SlcWay do
      if p.slc_snap[v].valid & p.slc_snap[v].line = x then ent[e].slc_way := v; endif;
    endfor;
    p.work := true;
    return;
  endif;

  -- no free way: wait, and back-invalidate a victim if one can be taken
  p.wr_sf := false;
  ent[e].st := BLOCKED;
  p.free := false;
  if !isundefined(ent[e].claim) | ClaimHeld(e) | Live(BI_ENTRY) then
    return;
  endif;

  -- an unlocked way whose line has no live entry (pick first)
  found := false;
  if p.sf_snap[sfpick].valid & !SfLocked(sfpick, e) then
    if !LiveOn(p.sf_snap[sfpick].line) then w := sfpick; found := true; endif;
  endif;
  for v : SfWay do
    if !found & p.sf_snap[v].valid & !SfLocked(v, e) then
      if !LiveOn(p.sf_snap[v].line) then w := v; found := true; endif;
    endif;
  endfor;
  if found then
    cover "SF victim back-invalidated" true;
    ent[e].claim := w;
    StartBi(p.sf_snap[w].line);
    return;
  endif;

  -- none eligible: claim the picked way (starvation rule)
  ent[e].claim := sfpick;
  if p.sf_snap[sfpick].valid then
    ReachedClaim();
    StartBi(p.sf_snap[sfpick].line);
  endif;
end;

procedure DecideCompletion(var p : Pass; pick : SlcWay);
var e  : EntryId;
    x  : Line;
    ok : boolean;
begin
  e := p.e;
  x := ent[e].line;
  switch ent[e].kind
  case WB:
    if ent[e].bypass then
      if wbb.valid then
        ent[e].st := READY_COMP;
        p.free := true;
        return;
      endif;
      wbb.valid := true;
      wbb.line := x;
      wbb.fresh := ent[e].buf;
      p.wr_slc := false;
    else
      p.wr_slc := true;
      p.slc_way := ent[e].slc_way;
      p.slc_val.valid := true;
      p.slc_val.line := x;
      p.slc_val.dirty := true;
    endif;
  case BI:
    p.sf_way := ent[e].sf_way;
    p.sf_val.valid := false;
    if ent[e].dirty then
      if isundefined(ent[e].slc_way) then
        ok := SlcChoose(p, e, x, pick);
        if !ok then
          ent[e].st := READY_COMP;
          p.free := true;
          return;
        endif;
      endif;
      if ent[e].bypass then
        if wbb.valid then
          ent[e].bypass := false;
          ent[e].st := READY_COMP;
          p.free := true;
          return;
        endif;
        wbb.valid := true;
        wbb.line := x;
        wbb.fresh := ent[e].buf;
        p.wr_slc := false;
      else
        p.wr_slc := true;
        p.slc_way := ent[e].slc_way;
        p.slc_val.valid := true;
        p.slc_val.line := x;
        p.slc_val.dirty := true;
      endif;
    endif;
  else
    error "completion pass of a read";
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Array writes (stage W)
-- -----------------------------------------------------------------------------

procedure WriteArrays(p : Pass);
var e : EntryId;
begin
  e := p.e;
  if p.wr_sf & !isundefined(p.sf_way) then
    -- no other live entry may hold the way for another line
    for f : EntryId do
      if f != e & Live(f) & !isundefined(ent[f].sf_way) then
        if ent[f].sf_way = p.sf_way & ent[f].line != ent[e].line then
          error "two lines claim one SF way";
        endif;
      endif;
    endfor;
    if p.sf_val.valid & sf[p.sf_way].valid then
      if sf[p.sf_way].line != p.sf_val.line then
        error "SF way overwritten while holding another line";
      endif;
    endif;
    sf[p.sf_way] := p.sf_val;
  endif;
  if p.wr_slc & !isundefined(p.slc_way) then
    for f : EntryId do
      if f != e & Live(f) & !isundefined(ent[f].slc_way) then
        if ent[f].slc_way = p.slc_way then
          error "SLC way taken from under a live transaction";
        endif;
      endif;
    endfor;
    if p.slc_val.valid then
      -- a fill may replace only its own line or the victim it evicted
      if slc[p.slc_way].valid then
        if slc[p.slc_way].line != p.slc_val.line
           & !(!isundefined(p.victim) & slc[p.slc_way].line = p.victim) then
          error "SLC fill overwrites another line";
        endif;
      endif;
      slc[p.slc_way] := p.slc_val;
      slc_fresh[p.slc_way] := ent[e].buf;
    else
      undefine slc[p.slc_way];
      slc[p.slc_way].valid := false;
      undefine slc_fresh[p.slc_way];
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin
  for w : SfWay do
    undefine sf[w];
    sf[w].valid := false;
  endfor;
  for w : SlcWay do
    undefine slc[w];
    slc[w].valid := false;
    undefine slc_fresh[w];
  endfor;
  for e : EntryId do
    undefine ent[e];
    ent[e].st := FREE;
  endfor;
  for x : Line do
    undefine chain[x];
    clen[x] := 0;
    mem[x] := true;
    held[x] := false;
    undefine req_fresh[x];
  endfor;
  undefine order;
  olen := 0;
  for s : Stage do
    undefine pipe[s];
    pipe[s].valid := false;
  endfor;
  undefine wbb;
  wbb.valid := false;

  if SF_WAYS > 1 then
    ReachedBehindActive();
    ReachedClaim();
  endif;
  if SLC_WAYS > 1 then
    ReachedBypass();
  endif;
end;

-- -----------------------------------------------------------------------------
-- Clock
-- -----------------------------------------------------------------------------

ruleset sfpick : SfWay; slcpick : SlcWay do
  rule "cycle"
    true
  ==>
  var next  : Pass;
      cand  : EntryId;
      have  : boolean;
      kind  : PKind;
      ok    : boolean;
  begin
    -- issue choice from the state at the start of the cycle
    have := false;
    for i : OrderIdx do
      if !have & i < olen then
        if ent[order[i]].st = READY_COMP then
          if CanIssue(order[i], COMPLETION) then
            cand := order[i];
            kind := COMPLETION;
            have := true;
          endif;
        endif;
      endif;
    endfor;
    for i : OrderIdx do
      if !have & i < olen then
        if ent[order[i]].st = READY then
          if CanIssue(order[i], LOOKUP) then
            cand := order[i];
            kind := LOOKUP;
            have := true;
          endif;
        endif;
      endif;
    endfor;

    -- R: read the banks
    if pipe[ST_R].valid then
      if pipe[ST_W].valid then
        if (pipe[ST_R].rd_sf & pipe[ST_W].wr_sf) | (pipe[ST_R].rd_slc & pipe[ST_W].wr_slc) then
          error "bank read and written in one cycle";
        endif;
      endif;
      if pipe[ST_R].rd_sf then
        for w : SfWay do pipe[ST_R].sf_snap[w] := sf[w]; endfor;
      endif;
      if pipe[ST_R].rd_slc then
        for w : SlcWay do pipe[ST_R].slc_snap[w] := slc[w]; endfor;
      endif;
    endif;

    -- D: decide and record ways
    if pipe[ST_D].valid then
      if pipe[ST_D].kind = LOOKUP then
        DecideLookup(pipe[ST_D], sfpick, slcpick);
      else
        DecideCompletion(pipe[ST_D], slcpick);
      endif;
      undefine pipe[ST_D].sf_snap;
      undefine pipe[ST_D].slc_snap;
    endif;

    -- W: write the banks, release finished entries; the entry starts its
    -- snoops and data transfers once its pass has written
    if pipe[ST_W].valid then
      if !pipe[ST_W].free then
        WriteArrays(pipe[ST_W]);
      endif;
      if pipe[ST_W].work then
        ent[pipe[ST_W].e].st := WORK;
      endif;
      if pipe[ST_W].kind = COMPLETION & !pipe[ST_W].free then
        Release(pipe[ST_W].e);
      elsif pipe[ST_W].kind = LOOKUP & pipe[ST_W].free
            & ent[pipe[ST_W].e].st = IN_PASS then
        Release(pipe[ST_W].e);
      elsif pipe[ST_W].wr_sf & !isundefined(pipe[ST_W].sf_val.valid) then
        if !pipe[ST_W].sf_val.valid then WakeBlocked(); endif;
      endif;
    endif;

    -- advance
    pipe[ST_W] := pipe[ST_D];
    pipe[ST_D] := pipe[ST_C];
    pipe[ST_C] := pipe[ST_R];
    if have then
      assert ent[cand].st = READY | ent[cand].st = READY_COMP "issued entry changed state";
      Plan(next, cand, kind);
      pipe[ST_R] := next;
      ent[cand].st := IN_PASS;
    else
      undefine pipe[ST_R];
      pipe[ST_R].valid := false;
    endif;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Environment: requests, snoop and data completion, memory, requesters
-- -----------------------------------------------------------------------------

ruleset g : GenId; x : Line do
  rule "read arrives"
    !Live(g)
  ==>
  begin
    undefine ent[g];
    ent[g].kind := RD;
    ent[g].line := x;
    ent[g].bypass := false;
    ChainAppend(x, g);
  end;

  rule "writeback arrives"
    !Live(g) & held[x]
    & !exists f : EntryId do Live(f) & ent[f].line = x & ent[f].kind = WB endexists
  ==>
  begin
    undefine ent[g];
    ent[g].kind := WB;
    ent[g].line := x;
    ent[g].bypass := false;
    ChainAppend(x, g);
  end;
endruleset;

ruleset e : EntryId do
  rule "read completes"
    ent[e].st = WORK & ent[e].kind = RD
  ==>
  var x : Line;
  begin
    x := ent[e].line;
    -- data from the recorded SLC way, else the write-back buffer, else
    -- memory; a requester that holds the line forwards it instead
    if !held[x] then
      if !isundefined(ent[e].slc_way) then
        if !(slc[ent[e].slc_way].valid & slc[ent[e].slc_way].line = x) then
          error "recorded SLC way lost its line before the data read";
        endif;
        if !slc_fresh[ent[e].slc_way] then error "read returned stale SLC data"; endif;
      elsif wbb.valid & wbb.line = x then
        if !wbb.fresh then error "read returned stale write-back data"; endif;
      elsif !mem[x] then
        error "read returned stale memory data";
      endif;
      req_fresh[x] := true;
    endif;
    held[x] := true;
    Release(e);
  end;

  rule "writeback data arrives"
    ent[e].st = WORK & ent[e].kind = WB
  ==>
  begin
    ent[e].buf := req_fresh[ent[e].line];
    held[ent[e].line] := false;
    undefine req_fresh[ent[e].line];
    ent[e].st := READY_COMP;
  end;

  rule "back-invalidation snoops answered"
    ent[e].st = WORK & ent[e].kind = BI
  ==>
  begin
    if held[ent[e].line] then
      ent[e].dirty := true;
      ent[e].buf := req_fresh[ent[e].line];
      held[ent[e].line] := false;
      undefine req_fresh[ent[e].line];
    else
      ent[e].dirty := false;
    endif;
    ent[e].st := READY_COMP;
  end;
endruleset;

rule "write-back buffer drains"
  wbb.valid
==>
begin
  mem[wbb.line] := wbb.fresh;
  undefine wbb;
  wbb.valid := false;
  WakeBlocked();
end;

-- A holder writes its line while no entry is on it
ruleset x : Line do
  rule "requester writes"
    held[x] & !LiveOn(x)
    & (mem[x] | (wbb.valid & wbb.line = x & wbb.fresh)
       | exists w : SlcWay do slc[w].valid & slc[w].line = x & slc_fresh[w] endexists)
  ==>
  begin
    req_fresh[x] := true;
    mem[x] := false;
    for w : SlcWay do
      if slc[w].valid & slc[w].line = x then slc_fresh[w] := false; endif;
    endfor;
    if wbb.valid & wbb.line = x then wbb.fresh := false; endif;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------

invariant "a line in at most one SF way"
  forall a : SfWay do forall b : SfWay do
    (a != b & sf[a].valid & sf[b].valid) -> sf[a].line != sf[b].line
  endforall endforall;

invariant "a line in at most one SLC way"
  forall a : SlcWay do forall b : SlcWay do
    (a != b & slc[a].valid & slc[b].valid) -> slc[a].line != slc[b].line
  endforall endforall;

invariant "recorded ways of live entries are distinct per line"
  forall e : EntryId do forall f : EntryId do
    (e != f & Live(e) & Live(f) & !isundefined(ent[e].slc_way) & !isundefined(ent[f].slc_way))
    -> (ent[e].slc_way != ent[f].slc_way | ent[e].line = ent[f].line)
  endforall endforall;

-- The latest value of every line is somewhere: at a holder, in an entry,
-- in the SLC, in the write-back buffer or in memory.
invariant "no dirty data lost"
  forall x : Line do
    (held[x] & req_fresh[x])
    | mem[x]
    | (wbb.valid & wbb.line = x & wbb.fresh)
    | (exists w : SlcWay do slc[w].valid & slc[w].line = x & slc_fresh[w] endexists)
    | (exists e : EntryId do Live(e) & ent[e].line = x & !isundefined(ent[e].buf) & ent[e].buf endexists)
  endforall;

invariant "a line held by a requester is in the SF"
  forall x : Line do
    held[x] -> ((exists w : SfWay do sf[w].valid & sf[w].line = x endexists)
                | exists e : EntryId do Live(e) & ent[e].line = x & ent[e].kind != RD endexists)
  endforall;

-- -----------------------------------------------------------------------------
-- Progress
-- -----------------------------------------------------------------------------

liveness "every entry completes"
  forall e : EntryId do !Live(e) endforall;
