-- -----------------------------------------------------------------------------
-- lhn_msg.m
-- Message-level model of the coherence protocol
-- -----------------------------------------------------------------------------

-- -----------------------------------------------------------------------------
-- Configuration
-- -----------------------------------------------------------------------------

-- The Makefile sets NUM_CORES, IO_PORT, ATOMICS, MAINTENANCE, TWO_CLASSES
-- and GEN_ENTRIES for each run.  TWO_CLASSES lets a requester have a general
-- and an eviction request outstanding on different lines.  ATOMICS makes the
-- I/O port issue READ_ONCE and ATOMIC only, since all four requests at once
-- take more than the time limit.
const
  NUM_CORES   : 3;
  NUM_LINES   : 2;
  IO_PORT     : true;
  ATOMICS     : false;
  MAINTENANCE : true;
  TWO_CLASSES : false;

  GEN_ENTRIES : 2;
  EVC_ENTRIES : 1;
  BI_ENTRIES  : 1;
  MNT_ENTRIES : 1;
  CHAIN_MAX   : 5;
  RESV_MAX    : 3;
  FIFO_MAX    : 4;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  Core  : scalarset(NUM_CORES);
  Line  : scalarset(NUM_LINES);

  -- Requesters use I S E M O, the snoop filter uses I S O U.
  State : enum { I, S, E, M, O, U };

  Op    : enum { RD_SHARED, RD_UNIQUE, UPGRADE, WB_DIRTY, WB_CLEAN, EVICT,
                 WR_UNIQUE_PTL, WR_UNIQUE_FULL, ATOMIC, READ_ONCE,
                 CLEAN, CLEAN_INV, BACK_INV,
                 FWD_SHARED, FWD_UNIQUE, INV, INV_DATA, ONCE,
                 COMP, WR_GO };

  Class : enum { GEN, EVC };
  Pool  : enum { POOL_GEN, POOL_EVC, POOL_BI, POOL_MNT };
  Phase : enum { LINKED, BLOCKED, ACTIVE };
  Hold  : enum { HOLD_NONE, HOLD_DAT, HOLD_COMP, HOLD_WR_GO };
  SlcUse: enum { SLC_NONE, SLC_WAY, SLC_BYPASS };

  Agent : record
    io   : boolean;
    core : Core;
  end;

  -- Requester copy and its outstanding request
  Cache : record
    st      : State;
    fresh   : boolean;
    pend    : Op;
    retried : boolean;
  end;

  ReqMsg : record
    op     : Op;
    credit : boolean;
  end;

  SnpMsg : record
    op  : Op;
    fwd : Core;
  end;

  SnpRsp : record
    data    : boolean;
    fresh   : boolean;
    owner_o : boolean;
    fwd     : boolean;
  end;

  RspMsg : record
    op : Op;
  end;

  DatMsg : record
    st    : State;
    fresh : boolean;
  end;

  SfWay : record
    st    : State;
    line  : Line;
    pres  : array [Core] of boolean;
    owner : Core;
  end;

  SlcWay : record
    valid : boolean;
    line  : Line;
    dirty : boolean;
    fresh : boolean;
  end;

  -- Tracker entry linked in its line's chain
  Entry : record
    op   : Op;
    io   : boolean;
    req  : Core;
    pool : Pool;
  end;

  -- Working state of the oldest entry of a line
  Head : record
    phase : Phase;
    claim : boolean;
    row   : State;
    fwd   : boolean;
    snp   : array [Core] of Op;
    hold  : Hold;
    grant : State;
    ack   : boolean;
    wdata : boolean;
    base  : boolean;
    dirty : boolean;
    own_o : boolean;
    slc   : SlcUse;
  end;

  Resv : record
    agent  : Agent;
    pool   : Pool;
    filled : boolean;
    line   : Line;
    op     : Op;
  end;

  CoreOpIdx : 0..5;
  IoOpIdx   : 0..3;
  MntOpIdx  : 0..1;
  ChainIdx  : 0..CHAIN_MAX-1;
  ResvIdx   : 0..RESV_MAX-1;
  FifoIdx   : 0..FIFO_MAX-1;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  -- requesters and their links
  cache  : array [Core] of array [Line] of Cache;
  req    : array [Core] of array [Line] of ReqMsg;
  snp    : array [Core] of array [Line] of SnpMsg;
  rsp    : array [Core] of array [Line] of RspMsg;
  dat    : array [Core] of array [Line] of DatMsg;

  -- I/O port
  io_pend    : Op;
  io_line    : Line;
  io_retried : boolean;
  io_req     : ReqMsg;
  io_rsp     : Op;

  -- home arrays
  sf     : SfWay;
  slc    : SlcWay;
  mem    : array [Line] of boolean;

  -- tracker
  chain  : array [Line] of array [ChainIdx] of Entry;
  clen   : array [Line] of 0..CHAIN_MAX;
  head   : array [Line] of Head;
  used   : array [Pool] of 0..GEN_ENTRIES;
  fifo   : array [Class] of array [FifoIdx] of Agent;
  flen   : array [Class] of 0..FIFO_MAX;
  resv   : array [Class] of array [ResvIdx] of Resv;
  rlen   : array [Class] of 0..RESV_MAX;

  -- first-arrival order of requests not yet linked (checking only)
  alog   : array [Class] of array [FifoIdx] of Agent;
  alen   : array [Class] of 0..FIFO_MAX;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function CoreOp(k : CoreOpIdx) : Op;
begin
  switch k
  case 0: return RD_SHARED;
  case 1: return RD_UNIQUE;
  case 2: return UPGRADE;
  case 3: return WB_DIRTY;
  case 4: return WB_CLEAN;
  else    return EVICT;
  endswitch;
end;

function IoOp(k : IoOpIdx) : Op;
begin
  switch k
  case 0: return READ_ONCE;
  case 1: return WR_UNIQUE_PTL;
  case 2: return WR_UNIQUE_FULL;
  else    return ATOMIC;
  endswitch;
end;

-- Requester state from which each request may be issued.  WB_CLEAN from S
-- is answered exactly as EVICT from S, so only E issues it here.
function CanIssue(op : Op; st : State) : boolean;
begin
  switch op
  case RD_SHARED:          return st = I;
  case RD_UNIQUE:          return st = I | st = S;
  case UPGRADE:            return st = S | st = O;
  case WB_DIRTY:           return st = M | st = O;
  case WB_CLEAN:           return st = E;
  case EVICT:              return st = E | st = S;
  else                     return false;
  endswitch;
end;

function IsEviction(op : Op) : boolean;
begin
  return op = WB_DIRTY | op = WB_CLEAN | op = EVICT;
end;

function ClassOf(op : Op) : Class;
begin
  if IsEviction(op) then
    return EVC;
  endif;
  return GEN;
end;

function SameAgent(a : Agent; b : Agent) : boolean;
begin
  if a.io | b.io then
    return a.io & b.io;
  endif;
  return a.core = b.core;
end;

function SfHas(l : Line) : boolean;
begin
  return sf.st != I & sf.line = l;
end;

function SlcHas(l : Line) : boolean;
begin
  return slc.valid & slc.line = l;
end;

function HomeData(l : Line) : boolean;
begin
  if SlcHas(l) then
    return slc.fresh;
  endif;
  return mem[l];
end;

function HomeDirty(l : Line) : boolean;
begin
  return SlcHas(l) & slc.dirty;
end;

function Active(l : Line) : boolean;
begin
  return clen[l] > 0 & head[l].phase = ACTIVE;
end;

function SlcLocked() : boolean;
begin
  return exists l : Line do Active(l) & head[l].slc = SLC_WAY endexists;
end;

function ClaimedByOther(l : Line) : boolean;
begin
  return exists k : Line do k != l & clen[k] > 0 & head[k].claim endexists;
end;

function BiOn(l : Line) : boolean;
begin
  return exists i : ChainIdx do i < clen[l] & chain[l][i].op = BACK_INV endexists;
end;

function SnoopsDone(l : Line) : boolean;
begin
  return forall c : Core do isundefined(head[l].snp[c]) endforall;
end;

function Unfilled(cl : Class) : boolean;
begin
  return exists i : ResvIdx do i < rlen[cl] & !resv[cl][i].filled endexists;
end;

function FreeFor(cl : Class) : boolean;
begin
  if cl = GEN then
    return used[POOL_GEN] < GEN_ENTRIES;
  endif;
  return used[POOL_EVC] < EVC_ENTRIES | used[POOL_GEN] < GEN_ENTRIES;
end;

function NeedsWay(op : Op) : boolean;
begin
  return op = RD_SHARED | op = RD_UNIQUE;
end;

function Idle(c : Core) : boolean;
begin
  return forall l : Line do isundefined(cache[c][l].pend) endforall;
end;

-- A requester has one request outstanding, or with TWO_CLASSES one of each
-- class on different lines.
function CanAdd(c : Core; cl : Class) : boolean;
begin
  if !TWO_CLASSES then return Idle(c); endif;
  return forall l : Line do
           isundefined(cache[c][l].pend) | ClassOf(cache[c][l].pend) != cl
         endforall;
end;

-- An eviction already answered with COMP: the copy only waits for that
-- answer and is no longer a coherent copy.
function Dead(c : Core; l : Line) : boolean;
begin
  return !isundefined(rsp[c][l].op) & rsp[c][l].op = COMP
         & IsEviction(cache[c][l].pend);
end;

function Holds(c : Core; l : Line) : boolean;
begin
  return cache[c][l].st != I & !Dead(c, l);
end;

function LineMsgs(l : Line) : boolean;
begin
  return exists c : Core do
           !isundefined(snp[c][l].op) | !isundefined(rsp[c][l].op)
           | !isundefined(dat[c][l].st)
         endexists;
end;

-- No live entry and nothing in flight on the line
function LineQuiet(l : Line) : boolean;
begin
  return clen[l] = 0 & !LineMsgs(l);
end;

function Quiet() : boolean;
begin
  return (forall l : Line do clen[l] = 0 & !LineMsgs(l) endforall)
         & (forall c : Core do Idle(c) endforall)
         & isundefined(io_pend)
         & flen[GEN] = 0 & flen[EVC] = 0 & rlen[GEN] = 0 & rlen[EVC] = 0;
end;

-- Every copy of line l, every message and buffer with its data, the SLC
-- and memory now hold an older value than the one being written.
procedure NewValue(l : Line);
begin
  for c : Core do
    if cache[c][l].st != I then cache[c][l].fresh := false; endif;
    if !isundefined(dat[c][l].fresh) then dat[c][l].fresh := false; endif;
  endfor;
  if clen[l] > 0 then
    if !isundefined(head[l].base) then head[l].base := false; endif;
  endif;
  if SlcHas(l) then slc.fresh := false; endif;
  mem[l] := false;
end;

-- -----------------------------------------------------------------------------
-- Home outputs
-- -----------------------------------------------------------------------------

procedure SendSnp(c : Core; l : Line; op : Op);
begin
  assert isundefined(snp[c][l].op) "snoop slot occupied";
  snp[c][l].op := op;
  head[l].snp[c] := op;
end;

procedure SendFwd(c : Core; l : Line; op : Op; r : Core);
begin
  SendSnp(c, l, op);
  snp[c][l].fwd := r;
  head[l].fwd := true;
end;

procedure RspOut(c : Core; l : Line; op : Op);
begin
  assert isundefined(rsp[c][l].op) "response slot occupied";
  rsp[c][l].op := op;
end;

procedure DatOut(c : Core; l : Line; st : State; fresh : boolean);
begin
  assert isundefined(dat[c][l].st) "data slot occupied";
  dat[c][l].st := st;
  dat[c][l].fresh := fresh;
end;

-- COMP and COMP_FAIL of an UPGRADE, taken by the requester together with
-- its COMP_ACK
procedure UpgradeComp(c : Core; l : Line; st : State);
begin
  if cache[c][l].pend != UPGRADE then error "COMP for a request other than UPGRADE"; endif;
  if !(cache[c][l].st = S | cache[c][l].st = O) then
    error "UPGRADE completed on a copy that was lost";
  endif;
  cover "UPGRADE from O" cache[c][l].st = O;
  cache[c][l].st := st;
  undefine cache[c][l].pend;
  undefine cache[c][l].retried;
end;

procedure UpgradeFail(c : Core; l : Line);
begin
  if cache[c][l].pend != UPGRADE then error "COMP_FAIL for a request other than UPGRADE"; endif;
  if cache[c][l].st != I then error "COMP_FAIL while the copy is still held"; endif;
  -- the loser re-examines its state and reads for ownership
  cover "COMP_FAIL to an upgrade that lost its copy" true;
  cache[c][l].pend := RD_UNIQUE;
  cache[c][l].retried := false;
  assert isundefined(req[c][l].op) "request slot occupied";
  req[c][l].op := RD_UNIQUE;
  req[c][l].credit := false;
end;

procedure IoRsp(op : Op);
begin
  assert isundefined(io_rsp) "I/O response slot occupied";
  io_rsp := op;
end;

procedure IoDat(fresh : boolean);
begin
  if isundefined(io_pend) then error "I/O data without a read"; endif;
  if !fresh then error "READ_ONCE returned a value older than the latest write"; endif;
  if io_pend != READ_ONCE then error "I/O data for a write"; endif;
  undefine io_pend;
  undefine io_line;
  undefine io_retried;
end;

-- -----------------------------------------------------------------------------
-- Snoop filter and SLC updates
-- -----------------------------------------------------------------------------

procedure SfFree();
begin
  undefine sf;
  sf.st := I;
end;

procedure SfUnique(l : Line; r : Core);
begin
  sf.st := U;
  sf.line := l;
  for c : Core do sf.pres[c] := false; endfor;
  sf.pres[r] := true;
  sf.owner := r;
end;

procedure SfAdd(r : Core);
begin
  sf.pres[r] := true;
end;

-- The way of line l is freed once every holder has answered
procedure SfFreeLine(l : Line);
begin
  assert SfHas(l) "SF way freed for a line it does not hold";
  SfFree();
end;

procedure SfDemoteOwner();
begin
  undefine sf.owner;
  sf.st := S;
end;

-- R joins after the forward, and the owner stays O only if it reports O
procedure SfFwdSharedDone(l : Line; r : Core; owner_o : boolean);
begin
  assert SfHas(l) "forward completed on a line the SF does not hold";
  sf.pres[r] := true;
  if owner_o then
    sf.st := O;
  else
    sf.st := S;
    undefine sf.owner;
  endif;
end;

-- Remove one holder; an entry with no holder left frees its way
procedure SfRemove(c : Core);
begin
  sf.pres[c] := false;
  if !isundefined(sf.owner) then
    if sf.owner = c then undefine sf.owner; endif;
  endif;
  if forall k : Core do !sf.pres[k] endforall then
    SfFree();
  elsif isundefined(sf.owner) then
    sf.st := S;
  endif;
end;

procedure SlcInvalidate(l : Line);
begin
  if SlcHas(l) then
    undefine slc;
    slc.valid := false;
  endif;
end;

-- The victim leaves in the pass that chooses its way; dirty data goes to
-- memory through the write-back buffer.
procedure SlcEvictVictim();
begin
  if slc.valid then
    cover "dirty SLC victim written back" slc.dirty;
    if slc.dirty then mem[slc.line] := slc.fresh; endif;
  endif;
  undefine slc;
  slc.valid := false;
end;

procedure SlcFill(l : Line; dirty : boolean; fresh : boolean);
begin
  slc.valid := true;
  slc.line := l;
  slc.dirty := dirty;
  slc.fresh := fresh;
end;

-- Record an SLC way for a later write: the hit way, else an unlocked way
-- whose victim leaves now, else the write goes to memory.
procedure SlcReserve(l : Line; dirty : boolean);
begin
  head[l].dirty := dirty;
  if SlcHas(l) then
    head[l].slc := SLC_WAY;
  elsif !SlcLocked() then
    SlcEvictVictim();
    head[l].slc := SLC_WAY;
  else
    cover "write bypasses a locked SLC way" true;
    head[l].slc := SLC_BYPASS;
  endif;
end;

-- A dirty SLC copy written to memory, kept clean or invalidated
procedure SlcWriteBack(l : Line);
begin
  if HomeDirty(l) then
    mem[l] := slc.fresh;
    slc.dirty := false;
  endif;
end;

procedure SlcWriteBackInv(l : Line);
begin
  if HomeDirty(l) then
    mem[l] := slc.fresh;
  endif;
  SlcInvalidate(l);
end;

-- Dirty data placed in a completion pass, in the hit way, else an unlocked
-- way whose victim leaves now, else memory
procedure SlcWriteNow(l : Line; fresh : boolean);
begin
  if SlcHas(l) then
    SlcFill(l, true, fresh);
  elsif !SlcLocked() then
    SlcEvictVictim();
    SlcFill(l, true, fresh);
  else
    mem[l] := fresh;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Tracker chains, pools and retry
-- -----------------------------------------------------------------------------

function SameEntry(e : Entry; a : Agent; op : Op) : boolean;
begin
  if e.op != op | e.io != a.io then return false; endif;
  if a.io then return true; endif;
  return !isundefined(e.req) & e.req = a.core;
end;

procedure NewHead(l : Line);
begin
  undefine head[l];
  head[l].phase := LINKED;
  head[l].claim := false;
end;

procedure Append(l : Line; op : Op; a : Agent; p : Pool);
begin
  assert clen[l] < CHAIN_MAX "chain overflow";
  undefine chain[l][clen[l]];
  chain[l][clen[l]].op := op;
  chain[l][clen[l]].io := a.io;
  if !a.io then chain[l][clen[l]].req := a.core; endif;
  chain[l][clen[l]].pool := p;
  if clen[l] = 0 then NewHead(l); endif;
  clen[l] := clen[l] + 1;
end;

procedure AppendInternal(l : Line; op : Op; p : Pool);
begin
  assert clen[l] < CHAIN_MAX "chain overflow";
  undefine chain[l][clen[l]];
  chain[l][clen[l]].op := op;
  chain[l][clen[l]].io := false;
  chain[l][clen[l]].pool := p;
  if clen[l] = 0 then NewHead(l); endif;
  clen[l] := clen[l] + 1;
end;

-- A back-invalidation goes directly behind the entry active on the line,
-- ahead of entries that have not looked up yet.
procedure InsertBi(v : Line);
var pos : 0..1;
begin
  assert clen[v] < CHAIN_MAX "chain overflow";
  pos := 0;
  if Active(v) then pos := 1; endif;
  cover "back-invalidation behind the active entry of its line" pos = 1;
  for i := CHAIN_MAX-1 to 1 by -1 do
    if i > pos & i <= clen[v] then
      chain[v][i] := chain[v][i-1];
    endif;
  endfor;
  undefine chain[v][pos];
  chain[v][pos].op := BACK_INV;
  chain[v][pos].io := false;
  chain[v][pos].pool := POOL_BI;
  if pos = 0 then NewHead(v); endif;
  clen[v] := clen[v] + 1;
end;

procedure RemoveHead(l : Line);
begin
  for i := 0 to CHAIN_MAX-2 do
    chain[l][i] := chain[l][i+1];
  endfor;
  undefine chain[l][CHAIN_MAX-1];
  clen[l] := clen[l] - 1;
  if clen[l] > 0 then
    NewHead(l);
  else
    undefine head[l];
  endif;
end;

procedure LinkRequest(cl : Class; a : Agent; l : Line; op : Op; p : Pool);
begin
  -- the same request linked twice
  for i : ChainIdx do
    if i < clen[l] then
      if SameEntry(chain[l][i], a, op) then error "request duplicated in the tracker"; endif;
    endif;
  endfor;
  if alen[cl] = 0 then
    error "request linked that never arrived";
  endif;
  if !SameAgent(alog[cl][0], a) then
    error "request linked out of first-arrival order";
  endif;
  for i := 0 to FIFO_MAX-2 do
    alog[cl][i] := alog[cl][i+1];
  endfor;
  undefine alog[cl][FIFO_MAX-1];
  alen[cl] := alen[cl] - 1;
  Append(l, op, a, p);
end;

-- Resends are linked in grant order once every older reservation is filled
procedure LinkFilled(cl : Class);
begin
  while rlen[cl] > 0 & resv[cl][0].filled do
    LinkRequest(cl, resv[cl][0].agent, resv[cl][0].line, resv[cl][0].op, resv[cl][0].pool);
    for i := 0 to RESV_MAX-2 do
      resv[cl][i] := resv[cl][i+1];
    endfor;
    undefine resv[cl][RESV_MAX-1];
    rlen[cl] := rlen[cl] - 1;
  endwhile;
end;

-- CRD_GRANT: the requester resends its retried request of the class with
-- the credited-resend flag.
procedure Grant(a : Agent; cl : Class);
var found : boolean;
begin
  if a.io then
    if isundefined(io_pend) then error "CRD_GRANT without a retried I/O request"; endif;
    if !io_retried then error "CRD_GRANT without a retried I/O request"; endif;
    assert isundefined(io_req.op) "I/O request slot occupied";
    io_req.op := io_pend;
    io_req.credit := true;
    io_retried := false;
  else
    found := false;
    for l : Line do
      if !found & !isundefined(cache[a.core][l].pend) then
        if ClassOf(cache[a.core][l].pend) = cl & cache[a.core][l].retried then
          assert isundefined(req[a.core][l].op) "request slot occupied";
          req[a.core][l].op := cache[a.core][l].pend;
          req[a.core][l].credit := true;
          cache[a.core][l].retried := false;
          found := true;
        endif;
      endif;
    endfor;
    if !found then error "CRD_GRANT without a retried request"; endif;
  endif;
end;

procedure Reserve(cl : Class; p : Pool);
var a : Agent;
begin
  used[p] := used[p] + 1;
  a := fifo[cl][0];
  for i := 0 to FIFO_MAX-2 do
    fifo[cl][i] := fifo[cl][i+1];
  endfor;
  undefine fifo[cl][FIFO_MAX-1];
  flen[cl] := flen[cl] - 1;
  assert rlen[cl] < RESV_MAX "reservation overflow";
  undefine resv[cl][rlen[cl]];
  resv[cl][rlen[cl]].agent := a;
  resv[cl][rlen[cl]].pool := p;
  resv[cl][rlen[cl]].filled := false;
  rlen[cl] := rlen[cl] + 1;
  Grant(a, cl);
end;

-- A freed entry goes to the head of its class's retry FIFO; a freed general
-- entry goes to the eviction FIFO when the general FIFO is empty.
procedure Release(p : Pool);
begin
  used[p] := used[p] - 1;
  if p = POOL_GEN then
    if flen[GEN] > 0 then
      Reserve(GEN, POOL_GEN);
    elsif flen[EVC] > 0 then
      Reserve(EVC, POOL_GEN);
    endif;
  elsif p = POOL_EVC then
    if flen[EVC] > 0 then
      Reserve(EVC, POOL_EVC);
    endif;
  endif;
end;

procedure Arrive(a : Agent; l : Line; op : Op; credit : boolean);
var cl : Class;
    p  : Pool;
    k  : 0..RESV_MAX;
begin
  cl := ClassOf(op);
  if credit then
    k := RESV_MAX;
    for i : ResvIdx do
      if k = RESV_MAX & i < rlen[cl] then
        if !resv[cl][i].filled & SameAgent(resv[cl][i].agent, a) then
          k := i;
        endif;
      endif;
    endfor;
    if k = RESV_MAX then
      error "resend without a reservation";
    endif;
    cover "credited resend" true;
    cover "credited resend waits for an older reservation" k > 0 | GEN_ENTRIES = 1;
    resv[cl][k].filled := true;
    resv[cl][k].line := l;
    resv[cl][k].op := op;
    LinkFilled(cl);
  else
    assert alen[cl] < FIFO_MAX "arrival log overflow";
    alog[cl][alen[cl]] := a;
    alen[cl] := alen[cl] + 1;
    if FreeFor(cl) & flen[cl] = 0 & !Unfilled(cl) then
      if cl = EVC & used[POOL_EVC] < EVC_ENTRIES then
        p := POOL_EVC;
      else
        p := POOL_GEN;
      endif;
      used[p] := used[p] + 1;
      LinkRequest(cl, a, l, op, p);
    else
      assert flen[cl] < FIFO_MAX "retry FIFO overflow";
      fifo[cl][flen[cl]] := a;
      flen[cl] := flen[cl] + 1;
      -- RETRY: the requester holds the request until its grant
      cover "request retried" true;
      cover "eviction retried" !TWO_CLASSES | cl = EVC;
      if a.io then
        if io_retried then error "RETRY of a held I/O request"; endif;
        io_retried := true;
      else
        if cache[a.core][l].retried then error "RETRY of a held request"; endif;
        cache[a.core][l].retried := true;
      endif;
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Completion pass and entry release
-- -----------------------------------------------------------------------------

procedure Complete(l : Line);
var p : Pool;
    r : Core;
begin
  if !chain[l][0].io & !isundefined(chain[l][0].req) then
    r := chain[l][0].req;
  endif;

  alias h : head[l] do

  -- data write into the SLC way recorded at decision, or to memory
  if h.slc = SLC_WAY then
    assert !slc.valid | slc.line = l "recorded SLC way taken by another line";
    SlcFill(l, h.dirty, h.base);
  elsif h.slc = SLC_BYPASS then
    if h.dirty then
      mem[l] := h.base;
    endif;
  endif;

  -- completion table, after every answer
  switch chain[l][0].op

  case RD_SHARED:
    if h.fwd then
      -- R3, R4
      SfFwdSharedDone(l, r, h.own_o);
    endif;

  case RD_UNIQUE:
    if h.fwd then
      -- R7, R9
      SfUnique(l, r);
    endif;

  case WR_UNIQUE_PTL:
    switch h.row
    case S, O:
      -- W2, W3
      SfFreeLine(l);
    case U:
      -- W4
      SlcWriteNow(l, h.base);
      SfFreeLine(l);
    else
    endswitch;

  case ATOMIC:
    switch h.row
    case S, O, U:
      -- A2, A3, A4
      SlcWriteNow(l, h.base);
      SfFreeLine(l);
    else
    endswitch;

  case WR_UNIQUE_FULL:
    switch h.row
    case S, O, U:
      -- W6
      SfFreeLine(l);
    else
    endswitch;

  case CLEAN:
    -- C1, C2, C3
    if !isundefined(h.base) then
      mem[l] := h.base;
      SlcInvalidate(l);
    else
      SlcWriteBack(l);
    endif;

  case CLEAN_INV:
    switch h.row
    case I:
      -- I1 (I)
      SlcWriteBackInv(l);
    else
      -- I1 (S), I2, I3
      SfFreeLine(l);
      if !isundefined(h.base) then
        mem[l] := h.base;
        SlcInvalidate(l);
      else
        SlcWriteBackInv(l);
      endif;
    endswitch;

  case BACK_INV:
    switch h.row
    case I:
      -- B0
    else
      -- B1, B2, B3
      cover "back-invalidation captured dirty data" !isundefined(h.base);
      SfFreeLine(l);
      if !isundefined(h.base) then
        SlcWriteNow(l, h.base);
      endif;
    endswitch;

  else
  endswitch;

  endalias;

  p := chain[l][0].pool;
  RemoveHead(l);
  Release(p);
end;

-- Release a held response once every snoop has answered, and finish the
-- entry once nothing else is awaited.
procedure Progress(l : Line);
begin
  alias h : head[l] do
  if SnoopsDone(l) & h.hold != HOLD_NONE then
    switch h.hold
    case HOLD_DAT:
      if chain[l][0].op = READ_ONCE then
        IoDat(h.base);
      else
        DatOut(chain[l][0].req, l, h.grant, h.base);
      endif;
      undefine h.base;
      undefine h.dirty;
      undefine h.grant;
    case HOLD_COMP:
      UpgradeComp(chain[l][0].req, l, h.grant);
      undefine h.grant;
    case HOLD_WR_GO:
      -- the base of a partial write comes from the home only when no
      -- owner supplied it
      if (chain[l][0].op = WR_UNIQUE_PTL | chain[l][0].op = ATOMIC) & isundefined(h.base) then
        h.base := HomeData(l);
      endif;
      IoRsp(WR_GO);
      h.wdata := true;
    else
    endswitch;
    h.hold := HOLD_NONE;
  endif;

  if SnoopsDone(l) & h.hold = HOLD_NONE & !h.ack & !h.wdata then
    Complete(l);
  endif;
  endalias;
end;

-- -----------------------------------------------------------------------------
-- Decision table
-- -----------------------------------------------------------------------------

-- INV to every recorded holder except r
procedure InvOthers(l : Line; r : Core);
begin
  for c : Core do
    if sf.pres[c] & c != r then SendSnp(c, l, INV); endif;
  endfor;
end;

-- INV to every recorded holder
procedure InvAll(l : Line);
begin
  for c : Core do
    if sf.pres[c] then SendSnp(c, l, INV); endif;
  endfor;
end;

-- INV_DATA to the owner, INV to every other holder except r
procedure InvDataOthers(l : Line; r : Core);
begin
  for c : Core do
    if sf.pres[c] & c != r then
      if c = sf.owner then
        SendSnp(c, l, INV_DATA);
      else
        SendSnp(c, l, INV);
      endif;
    endif;
  endfor;
end;

-- INV_DATA to the owner, INV to every other holder
procedure InvDataAll(l : Line);
begin
  for c : Core do
    if sf.pres[c] then
      if c = sf.owner then
        SendSnp(c, l, INV_DATA);
      else
        SendSnp(c, l, INV);
      endif;
    endif;
  endfor;
end;

-- Every other holder than the owner is r
function OwnerSoleOther(r : Core) : boolean;
begin
  return !exists c : Core do sf.pres[c] & c != r & c != sf.owner endexists;
end;

procedure Decide(l : Line; row : State);
var r  : Core;
    op : Op;
begin
  op := chain[l][0].op;
  if !chain[l][0].io & !isundefined(chain[l][0].req) then
    r := chain[l][0].req;
  endif;

  alias h : head[l] do

  h.phase := ACTIVE;
  h.claim := false;
  h.row := row;
  h.fwd := false;
  h.hold := HOLD_NONE;
  h.ack := false;
  h.wdata := false;
  h.slc := SLC_NONE;
  for c : Core do undefine h.snp[c]; endfor;

  -- decision table, one row label per case
  switch op

  case RD_SHARED:
    h.ack := true;
    if row != I then
      if sf.pres[r] then
        -- R10
        error "RD_SHARED from a recorded holder";
      endif;
    endif;
    switch row
    case I:
      -- R1
      SfUnique(l, r);
      DatOut(r, l, E, HomeData(l));
    case S:
      -- R2
      SfAdd(r);
      DatOut(r, l, S, HomeData(l));
    case O, U:
      -- R3, R4
      SendFwd(sf.owner, l, FWD_SHARED, r);
    endswitch;

  case RD_UNIQUE:
    h.ack := true;
    if row = O | row = U then
      if sf.owner = r then
        -- R10
        error "RD_UNIQUE from the recorded owner";
      endif;
    endif;
    switch row
    case I:
      -- R5
      DatOut(r, l, HomeDirty(l) ? M : E, HomeData(l));
      SlcInvalidate(l);
      SfUnique(l, r);
    case S:
      -- R6
      h.base := HomeData(l);
      h.grant := HomeDirty(l) ? M : E;
      SlcInvalidate(l);
      InvOthers(l, r);
      h.hold := HOLD_DAT;
      SfUnique(l, r);
    case O:
      if OwnerSoleOther(r) then
        -- R7
        SendFwd(sf.owner, l, FWD_UNIQUE, r);
      else
        -- R8
        InvDataOthers(l, r);
        h.grant := M;
        h.hold := HOLD_DAT;
        SfUnique(l, r);
      endif;
    case U:
      -- R9
      SendFwd(sf.owner, l, FWD_UNIQUE, r);
    endswitch;

  case UPGRADE:
    if row = I then
      -- U5
      UpgradeFail(r, l);
    elsif !sf.pres[r] then
      -- U5
      UpgradeFail(r, l);
    else
      switch row
      case S:
        -- U1
        InvOthers(l, r);
        h.grant := E;
        h.hold := HOLD_COMP;
        SfUnique(l, r);
      case O:
        -- U2, U3
        InvOthers(l, r);
        h.grant := M;
        h.hold := HOLD_COMP;
        SfUnique(l, r);
      case U:
        -- U4
        error "UPGRADE from the U holder";
      endswitch;
    endif;

  case WB_DIRTY, WB_CLEAN, EVICT:
    if row = I then
      -- E5
      cover "stale eviction answered COMP" true;
      RspOut(r, l, COMP);
    elsif !sf.pres[r] then
      -- E5
      cover "stale eviction answered COMP" true;
      RspOut(r, l, COMP);
    else
      switch row
      case S:
        -- E6
        SfRemove(r);
        RspOut(r, l, COMP);
      case O:
        if sf.owner != r then
          -- E6
          SfRemove(r);
          RspOut(r, l, COMP);
        elsif op = WB_DIRTY then
          -- E1
          SfRemove(r);
          RspOut(r, l, WR_GO);
          h.wdata := true;
          SlcReserve(l, true);
        else
          -- E7
          error "clean eviction from the O owner";
        endif;
      case U:
        if op = WB_DIRTY then
          -- E1
          SfRemove(r);
          RspOut(r, l, WR_GO);
          h.wdata := true;
          SlcReserve(l, true);
        elsif op = WB_CLEAN then
          -- E2, E3 on an SLC hit
          SfRemove(r);
          if !SlcHas(l) then
            RspOut(r, l, WR_GO);
            h.wdata := true;
            SlcReserve(l, false);
          else
            RspOut(r, l, COMP);
          endif;
        else
          -- E4
          SfRemove(r);
          RspOut(r, l, COMP);
        endif;
      endswitch;
    endif;

  case WR_UNIQUE_PTL:
    switch row
    case I:
      -- W1
      SlcReserve(l, true);
      h.base := HomeData(l);
      IoRsp(WR_GO);
      h.wdata := true;
    case S:
      -- W2
      SlcReserve(l, true);
      h.base := HomeData(l);
      InvAll(l);
      h.hold := HOLD_WR_GO;
    case O:
      -- W3
      SlcReserve(l, true);
      InvDataAll(l);
      h.hold := HOLD_WR_GO;
    case U:
      -- W4
      InvDataAll(l);
      h.hold := HOLD_WR_GO;
    endswitch;

  case WR_UNIQUE_FULL:
    switch row
    case I:
      -- W5
      SlcReserve(l, true);
      IoRsp(WR_GO);
      h.wdata := true;
    else
      -- W6
      SlcReserve(l, true);
      InvAll(l);
      h.hold := HOLD_WR_GO;
    endswitch;

  case ATOMIC:
    switch row
    case I:
      -- A1
      SlcReserve(l, true);
      h.base := HomeData(l);
      IoRsp(WR_GO);
      h.wdata := true;
    case S:
      -- A2
      h.base := HomeData(l);
      InvAll(l);
      h.hold := HOLD_WR_GO;
    case O, U:
      -- A3, A4
      InvDataAll(l);
      h.hold := HOLD_WR_GO;
    endswitch;

  case READ_ONCE:
    switch row
    case I, S:
      -- O1
      assert HomeData(l) "READ_ONCE read a stale home copy";
      IoDat(HomeData(l));
    case O, U:
      -- O2, O3
      SendSnp(sf.owner, l, ONCE);
      h.hold := HOLD_DAT;
    endswitch;

  case CLEAN:
    switch row
    case I, S:
      -- C1
    case O:
      -- C2
      SendSnp(sf.owner, l, CLEAN);
      SfDemoteOwner();
    case U:
      -- C3
      SendSnp(sf.owner, l, CLEAN);
    endswitch;

  case CLEAN_INV:
    switch row
    case I:
      -- I1 (I)
    case S:
      -- I1 (S)
      InvAll(l);
    case O, U:
      -- I2, I3
      InvDataAll(l);
    endswitch;

  case BACK_INV:
    switch row
    case I:
      -- B0
    case S:
      -- B1
      InvAll(l);
    case O, U:
      -- B2, B3
      InvDataAll(l);
    endswitch;

  else
    error "unknown entry opcode";
  endswitch;

  endalias;

  Progress(l);
end;

-- -----------------------------------------------------------------------------
-- Lookup with SF way allocation, back-invalidation and claim
-- -----------------------------------------------------------------------------

function CanLookUp(l : Line) : boolean;
begin
  if head[l].phase = LINKED then return true; endif;
  if SfHas(l) | !NeedsWay(chain[l][0].op) then return true; endif;
  if ClaimedByOther(l) then return false; endif;
  if sf.st = I then return true; endif;
  if !head[l].claim then return true; endif;
  return !BiOn(sf.line) & used[POOL_BI] < BI_ENTRIES;
end;

procedure Lookup(l : Line);
var v : Line;
begin
  if SfHas(l) then
    Decide(l, sf.st);
  elsif !NeedsWay(chain[l][0].op) then
    Decide(l, I);
  elsif ClaimedByOther(l) then
    head[l].phase := BLOCKED;
  elsif sf.st = I then
    cover "blocked lookup takes the freed way" head[l].phase = BLOCKED;
    Decide(l, I);
  else
    -- no free way: claim the only way and back-invalidate its line
    v := sf.line;
    cover "claim of a way whose line has a live entry" clen[v] > 0;
    head[l].claim := true;
    head[l].phase := BLOCKED;
    if !BiOn(v) & used[POOL_BI] < BI_ENTRIES then
      used[POOL_BI] := used[POOL_BI] + 1;
      InsertBi(v);
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Home: snoop responses, acknowledgments and data
-- -----------------------------------------------------------------------------

-- RSP in and DAT in never wait at the home, which takes them in any order,
-- so the model delivers them in the step that sends them.

procedure HomeSnpResp(c : Core; l : Line; r : SnpRsp);
begin
  if !Active(l) then error "SNP_RESP with no active entry"; endif;
  alias h : head[l] do
  if isundefined(h.snp[c]) then error "SNP_RESP without a snoop"; endif;
  switch h.snp[c]
  case FWD_SHARED:
    if !r.fwd then error "forward answered without data"; endif;
    h.own_o := r.owner_o;
  case FWD_UNIQUE:
    if !r.fwd then error "forward answered without data"; endif;
  case INV:
    if r.data then error "INV answered with data"; endif;
  case INV_DATA:
    if r.data then
      h.base := r.fresh;
      h.dirty := true;
    endif;
  case ONCE:
    if !r.data then error "ONCE answered without data"; endif;
    h.base := r.fresh;
  case CLEAN:
    if r.data then
      h.base := r.fresh;
      h.dirty := true;
    endif;
  else
    error "unknown snoop";
  endswitch;
  undefine h.snp[c];
  endalias;
  Progress(l);
end;

procedure HomeAck(c : Core; l : Line);
begin
  if !Active(l) then error "COMP_ACK with no active entry"; endif;
  if chain[l][0].io | isundefined(chain[l][0].req) then error "unexpected COMP_ACK"; endif;
  if chain[l][0].req != c | !head[l].ack then error "unexpected COMP_ACK"; endif;
  head[l].ack := false;
  Progress(l);
end;

procedure HomeWbData(c : Core; l : Line; fresh : boolean);
begin
  if !Active(l) then error "writeback data with no active entry"; endif;
  if chain[l][0].io | !head[l].wdata then error "unexpected writeback data"; endif;
  if chain[l][0].req != c then error "writeback data from another requester"; endif;
  head[l].base := fresh;
  head[l].wdata := false;
  Progress(l);
end;

procedure HomeIoData(l : Line);
begin
  if !Active(l) then error "I/O write data with no active entry"; endif;
  if !chain[l][0].io | !head[l].wdata then error "unexpected I/O write data"; endif;
  if chain[l][0].op = WR_UNIQUE_PTL | chain[l][0].op = ATOMIC then
    if !head[l].base then error "partial write merged over a value older than the latest write"; endif;
  endif;
  NewValue(l);
  head[l].base := true;
  head[l].dirty := true;
  head[l].wdata := false;
  Progress(l);
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate
begin

  for c : Core do
    for l : Line do
      undefine cache[c][l];
      cache[c][l].st := I;
      undefine req[c][l];
      undefine snp[c][l];
      undefine rsp[c][l];
      undefine dat[c][l];
    endfor;
  endfor;

  undefine io_pend;
  undefine io_line;
  undefine io_retried;
  undefine io_req;
  undefine io_rsp;

  undefine sf;
  sf.st := I;
  undefine slc;
  slc.valid := false;
  for l : Line do
    mem[l] := true;
    undefine chain[l];
    undefine head[l];
    clen[l] := 0;
  endfor;
  for p : Pool do used[p] := 0; endfor;
  for cl : Class do
    undefine fifo[cl];
    flen[cl] := 0;
    undefine resv[cl];
    rlen[cl] := 0;
    undefine alog[cl];
    alen[cl] := 0;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Requesters
-- -----------------------------------------------------------------------------

ruleset c : Core; l : Line do

  rule "core store"
    (cache[c][l].st = E | cache[c][l].st = M) & isundefined(cache[c][l].pend)
  ==>
  begin
    cache[c][l].st := M;
    NewValue(l);
    cache[c][l].fresh := true;
  end;

  ruleset k : CoreOpIdx do
    rule "core issue"
      isundefined(cache[c][l].pend) & isundefined(req[c][l].op)
      & CanIssue(CoreOp(k), cache[c][l].st) & CanAdd(c, ClassOf(CoreOp(k)))
    ==>
    begin
      cache[c][l].pend := CoreOp(k);
      cache[c][l].retried := false;
      req[c][l].op := CoreOp(k);
      req[c][l].credit := false;
    end;
  endruleset;

  rule "core takes snoop"
    !isundefined(snp[c][l].op)
  ==>
  var st   : State;
      op   : Op;
      resp : SnpRsp;
  begin
    st := cache[c][l].st;
    op := snp[c][l].op;
    if Dead(c, l) then error "snoop to a copy whose eviction was answered"; endif;
    cover "dirty writeback crossed by a forward"
      (op = FWD_SHARED | op = FWD_UNIQUE) & !isundefined(cache[c][l].pend)
      & cache[c][l].pend = WB_DIRTY;
    -- the first term marks a scenario of a feature left out of this run
    cover "partial write over a dirty owner"
      !IO_PORT | (op = INV_DATA & st = M
                  & (chain[l][0].op = WR_UNIQUE_PTL | chain[l][0].op = ATOMIC));
    cover "CLEAN of a dirty owner" !MAINTENANCE | (op = CLEAN & st = M);
    cover "CLEAN_INV of a dirty owner"
      !MAINTENANCE | (op = INV_DATA & st = M & chain[l][0].op = CLEAN_INV);
    cover "own read back-invalidates a line with its writeback outstanding"
      !TWO_CLASSES | (op = INV_DATA & chain[l][0].op = BACK_INV
                      & !isundefined(cache[c][l].pend) & cache[c][l].pend = WB_DIRTY
                      & exists k : Line do k != l & !isundefined(cache[c][k].pend)
                                           & NeedsWay(cache[c][k].pend) endexists);
    undefine resp;
    resp.fwd := false;
    resp.data := false;
    switch op
    case FWD_SHARED:
      if !(st = M | st = O | st = E) then error "FWD_SHARED to a requester that is not the owner"; endif;
      DatOut(snp[c][l].fwd, l, S, cache[c][l].fresh);
      resp.fwd := true;
      resp.owner_o := (st != E);
      cache[c][l].st := (st = E) ? S : O;
    case FWD_UNIQUE:
      if !(st = M | st = O | st = E) then error "FWD_UNIQUE to a requester that is not the owner"; endif;
      DatOut(snp[c][l].fwd, l, (st = E) ? E : M, cache[c][l].fresh);
      resp.fwd := true;
      cache[c][l].st := I;
      undefine cache[c][l].fresh;
    case INV:
      if st = I then error "INV to a requester without a copy"; endif;
      cache[c][l].st := I;
      undefine cache[c][l].fresh;
    case INV_DATA:
      if st = I then error "INV_DATA to a requester without a copy"; endif;
      if st = M | st = O then
        resp.data := true;
        resp.fresh := cache[c][l].fresh;
      endif;
      cache[c][l].st := I;
      undefine cache[c][l].fresh;
    case ONCE:
      if !(st = M | st = O | st = E) then error "ONCE to a requester that is not the owner"; endif;
      resp.data := true;
      resp.fresh := cache[c][l].fresh;
    case CLEAN:
      if !(st = M | st = O | st = E) then error "CLEAN to a requester that is not the owner"; endif;
      if st != E then
        resp.data := true;
        resp.fresh := cache[c][l].fresh;
        cache[c][l].st := (st = M) ? E : S;
      endif;
    else
      error "unknown snoop";
    endswitch;
    undefine snp[c][l];
    HomeSnpResp(c, l, resp);
  end;

  rule "core takes data"
    !isundefined(dat[c][l].st)
  ==>
  begin
    if isundefined(cache[c][l].pend) then error "data without a read outstanding"; endif;
    if !dat[c][l].fresh then error "read returned a value older than the latest write"; endif;
    switch cache[c][l].pend
    case RD_SHARED:
      if cache[c][l].st != I then error "RD_SHARED data to a requester holding the line"; endif;
      if !(dat[c][l].st = S | dat[c][l].st = E) then error "RD_SHARED granted a wrong state"; endif;
    case RD_UNIQUE:
      if !(cache[c][l].st = I | cache[c][l].st = S) then error "RD_UNIQUE data to an owner"; endif;
      if !(dat[c][l].st = E | dat[c][l].st = M) then error "RD_UNIQUE granted a wrong state"; endif;
    else
      error "data without a read outstanding";
    endswitch;
    cache[c][l].st := dat[c][l].st;
    cache[c][l].fresh := true;
    undefine cache[c][l].pend;
    undefine cache[c][l].retried;
    undefine dat[c][l];
    HomeAck(c, l);
  end;

  rule "core takes response"
    !isundefined(rsp[c][l].op)
  ==>
  var m : RspMsg;
  begin
    if isundefined(cache[c][l].pend) then error "response without a request outstanding"; endif;
    m := rsp[c][l];
    undefine rsp[c][l];
    switch m.op
    case COMP:
      if IsEviction(cache[c][l].pend) then
        cache[c][l].st := I;
        undefine cache[c][l].fresh;
        undefine cache[c][l].pend;
        undefine cache[c][l].retried;
      else
        error "COMP for a read";
      endif;
    case WR_GO:
      if !(cache[c][l].pend = WB_DIRTY | cache[c][l].pend = WB_CLEAN) then
        error "WR_GO for a request other than a writeback";
      endif;
      if cache[c][l].st = I then error "WR_GO for a line no longer held"; endif;
      cache[c][l].st := I;
      undefine cache[c][l].pend;
      undefine cache[c][l].retried;
      HomeWbData(c, l, cache[c][l].fresh);
      undefine cache[c][l].fresh;
    else
      error "unknown response";
    endswitch;
  end;

endruleset;

-- -----------------------------------------------------------------------------
-- I/O port
-- -----------------------------------------------------------------------------

ruleset l : Line; k : IoOpIdx do
  rule "io issue"
    IO_PORT & (ATOMICS ? (k = 0 | k = 3) : k < 3)
    & isundefined(io_pend) & isundefined(io_req.op)
  ==>
  begin
    io_pend := IoOp(k);
    io_line := l;
    io_retried := false;
    io_req.op := IoOp(k);
    io_req.credit := false;
  end;
endruleset;

rule "io takes response"
  !isundefined(io_rsp)
==>
begin
  if isundefined(io_pend) then error "I/O response without a request"; endif;
  switch io_rsp
  case WR_GO:
    if !(io_pend = WR_UNIQUE_PTL | io_pend = WR_UNIQUE_FULL | io_pend = ATOMIC) then
      error "WR_GO for an I/O read";
    endif;
    undefine io_rsp;
    HomeIoData(io_line);
    undefine io_pend;
    undefine io_line;
    undefine io_retried;
  else
    error "unknown I/O response";
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Home: arrivals, lookups, snoop responses, acknowledgments, data
-- -----------------------------------------------------------------------------

ruleset c : Core; l : Line do
  rule "home takes request"
    !isundefined(req[c][l].op)
  ==>
  var a : Agent;
  begin
    undefine a;
    a.io := false;
    a.core := c;
    Arrive(a, l, req[c][l].op, req[c][l].credit);
    undefine req[c][l];
  end;
endruleset;

rule "home takes I/O request"
  !isundefined(io_req.op)
==>
var a : Agent;
begin
  undefine a;
  a.io := true;
  Arrive(a, io_line, io_req.op, io_req.credit);
  undefine io_req;
end;

ruleset l : Line do
  rule "home lookup"
    clen[l] > 0 & head[l].phase != ACTIVE & CanLookUp(l)
  ==>
  begin
    Lookup(l);
  end;
endruleset;

ruleset l : Line; k : MntOpIdx do
  rule "home maintenance"
    MAINTENANCE & used[POOL_MNT] < MNT_ENTRIES
  ==>
  begin
    used[POOL_MNT] := used[POOL_MNT] + 1;
    AppendInternal(l, (k = 0) ? CLEAN : CLEAN_INV, POOL_MNT);
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------

invariant "requester states are I S E M O"
  forall c : Core do forall l : Line do cache[c][l].st != U endforall endforall;

invariant "SF states are I S O U"
  sf.st != E & sf.st != M;

-- One pass over the copies of a line: at most one writer, and then no
-- other holder; at most one O; every copy holds the latest value.
function CopiesOk(l : Line) : boolean;
var holders : 0..NUM_CORES;
    writers : 0..NUM_CORES;
    owners  : 0..NUM_CORES;
begin
  holders := 0;
  writers := 0;
  owners := 0;
  for c : Core do
    if Holds(c, l) then
      if !cache[c][l].fresh then return false; endif;
      holders := holders + 1;
      switch cache[c][l].st
      case E, M: writers := writers + 1;
      case O:    owners := owners + 1;
      else
      endswitch;
    endif;
  endfor;
  return (writers = 0 | holders = 1) & owners <= 1;
end;

invariant "one writer or many readers, one O, every copy the latest value"
  forall l : Line do CopiesOk(l) endforall;

-- A holder lacks its presence bit only while the active entry on the line
-- is invalidating it, is its own eviction, or is its own forwarded read,
-- whose completion pass records it.
invariant "inclusion"
  forall l : Line do forall c : Core do
    Holds(c, l) ->
      ((SfHas(l) & sf.pres[c])
       | (Active(l)
          & ((!isundefined(head[l].snp[c])
              & (head[l].snp[c] = INV | head[l].snp[c] = INV_DATA
                 | head[l].snp[c] = FWD_UNIQUE))
             | (!chain[l][0].io & !isundefined(chain[l][0].req)
                & chain[l][0].req = c
                & (IsEviction(chain[l][0].op) | head[l].fwd)))))
  endforall endforall;

invariant "SF agrees with the requesters on a quiet line"
  forall l : Line do
    LineQuiet(l) ->
      ((SfHas(l)
        -> ((exists c : Core do sf.pres[c] endexists)
            & (forall c : Core do sf.pres[c] = Holds(c, l) endforall)
            & (sf.st = U -> ((cache[sf.owner][l].st = E | cache[sf.owner][l].st = M)
                             & forall c : Core do c = sf.owner | !sf.pres[c] endforall))
            & (sf.st = O -> cache[sf.owner][l].st = O)
            & (sf.st = S -> forall c : Core do !Holds(c, l) | cache[c][l].st = S endforall)))
       & (!SfHas(l) -> forall c : Core do !Holds(c, l) endforall))
  endforall;

invariant "home copy is the latest when no requester holds the line dirty"
  forall l : Line do
    (LineQuiet(l)
     & forall c : Core do !(Holds(c, l) & (cache[c][l].st = M | cache[c][l].st = O)) endforall)
    -> (HomeData(l) & (!HomeDirty(l) -> mem[l]))
  endforall;

invariant "a clean SLC copy equals memory"
  slc.valid -> (slc.dirty | slc.fresh = mem[slc.line]);

-- -----------------------------------------------------------------------------
-- Progress
-- -----------------------------------------------------------------------------

-- A request that is lost, or that waits forever, keeps its requester from
-- going idle, so this also checks that every request completes.
liveness "every request completes and the home drains" Quiet();
