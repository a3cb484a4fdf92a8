-- execute stages E1 to E4 with the data cache and the AXI master, and
-- optionally another master writing memory, one clock edge per rule

-- Set 0 holds lines A, B and C. Line D of set 1 is always present and set 1
-- is not kept, since its only part is to put two accesses of a line in
-- different sets. Data is kept for one word of line A, which is also the
-- only word that loads write back.

const
  LineA: 0;
  LineB: 1;
  LineC: 2;
  LineD: 3;

  LineLimit: 3;
  WaitLimit: 4;
  IdleLimit: 7;

  -- rule switches
  StaleLookups: true;
  OwnFillStale: true;
  OwnFillExact: true;
  HoldForStale: true;
  OverlapWait: true;
  RereadAfterGrant: true;
  RereadBesideRefill: true;
  RereadJoined: true;
  ReformHeldOperand: true;
  InvalidateOnEnable: true;
  OtherMaster: false;
  BusErrors: true;

type
  Bit: 0..1;
  Port: 0..1;
  Way: 0..1;
  SetIndex: 0..1;
  Address: 0..3;

  WayEntry: record
    valid: boolean;
    tag: Address;
    data: Bit;
  end;

  CacheSet: record
    way: array [Way] of WayEntry;
    lru: Way;
  end;

  Op: enum { NoOp, Load, Store };
  Lookup: enum { NotRead, Granted, Read };
  Outcome: enum { NoTransfer, Pending, Okay, Failed };

  Slot: record
    op: Op;
    address: Address;
    cached: boolean;
    value: Bit;
    lookup: Lookup;
    hit: boolean;
    way: Way;
    stale: boolean;
    served: boolean;
    filled: boolean;
    transfer: Outcome;
  end;

  Kind: enum { Empty, Access, Consumer, MtsEnOn, MtsEnOff, MtsInv };
  Line: record
    kind: Kind;
    slot: array [Port] of Slot;
    operand: Bit;
    known: boolean;
    formed: boolean;
  end;

  -- registered grant, driving the cache RAMs in the next cycle
  Grant: record
    valid: boolean;
    port: array [Port] of boolean;
  end;

  BusKind: enum { Idle, Reading, Writing };
  Bus: record
    kind: BusKind;
    port: Port;
  end;

  Response: enum { NoResponse, ReadOkay, ReadError, WriteOkay, WriteError };

  Port0Op: enum { P0None, P0LoadA, P0LoadB, P0LoadC, P0StoreA };
  Port1Op: enum { P1None, P1LoadA, P1LoadD };

var
  cache: CacheSet;
  reference: CacheSet;
  memory: Bit;
  foreign: boolean;
  enable: boolean;
  invalidate: boolean;
  destination: Bit;

  e1: Line;
  e2: Line;
  e3: Line;
  e4: Line;
  e2Wait: boolean;
  grant: Grant;
  bus: Bus;
  waited: 0..WaitLimit+1;
  idle: 0..IdleLimit+1;

  -- what IS may offer in the next cycle, a function of the state above
  lineOpen: boolean;
  consumerOpen: boolean;
  mtsOpen: boolean;

-- helpers

function SetOf(a: Address): SetIndex;
begin
  return a = LineD ? 1 : 0;
end;

function Other(w: Way): Way;
begin
  return 1 - w;
end;

function Victim(s: CacheSet): Way;
begin
  if !s.way[0].valid then return 0; end;
  if !s.way[1].valid then return 1; end;
  return s.lru;
end;

function Holds(s: CacheSet; a: Address; w: Way): boolean;
begin
  return s.way[w].valid & s.way[w].tag = a;
end;

function Present(s: CacheSet; a: Address): boolean;
begin
  return exists w: Way do Holds(s, a, w) end;
end;

function WayOf(s: CacheSet; a: Address): Way;
begin
  return Holds(s, a, 0) ? 0 : 1;
end;

function Cached(s: Slot): boolean;
begin
  return s.op != NoOp & s.cached;
end;

function SideEffect(s: Slot): boolean;
begin
  return s.op = Store | (s.op = Load & !s.cached);
end;

-- port 1 loading the same line as port 0 takes its lookup and its beat
function Shared(l: Line): boolean;
begin
  return l.slot[0].op = Load & l.slot[0].cached
       & l.slot[1].op = Load & l.slot[1].cached
       & l.slot[0].address = l.slot[1].address;
end;

function LoadsA(l: Line): boolean;
begin
  return l.kind = Access
       & exists p: Port do l.slot[p].op = Load & l.slot[p].address = LineA end;
end;

function PortOfA(l: Line): Port;
begin
  return l.slot[0].op = Load & l.slot[0].address = LineA ? 0 : 1;
end;

function StoresLine(l: Line; a: Address): boolean;
begin
  return l.kind = Access
       & exists p: Port do l.slot[p].op = Store & l.slot[p].address = a end;
end;

function IsMts(l: Line): boolean;
begin
  return l.kind = MtsEnOn | l.kind = MtsEnOff | l.kind = MtsInv;
end;

-- E4 can commit: every load served or holding a trusted hit, and the side effect made
function Ready(l: Line): boolean;
begin
  for p: Port do
    alias s: l.slot[p] do
      if s.op = Load & s.cached & !s.served then
        if (StaleLookups & s.stale) | !s.hit then return false; end;
      end;
      if SideEffect(s) & !s.served then return false; end;
    end;
  end;
  return true;
end;

procedure ClearLine(var l: Line);
begin
  undefine l;
  l.kind := Empty;
end;

procedure ClearGrant();
begin
  undefine grant;
  grant.valid := false;
end;

procedure ClearBus();
begin
  undefine bus;
  bus.kind := Idle;
end;

procedure ClearWay(var w: WayEntry);
begin
  undefine w;
  w.valid := false;
end;

-- lookup of one slot at a read of its set

procedure ReadSet(var s: Slot);
begin
  s.lookup := Read;
  s.stale := false;
  if s.address = LineD then
    s.hit := true;
    undefine s.way;
    return;
  end;
  alias c: cache do
    s.hit := Present(c, s.address);
    if s.hit then
      s.way := WayOf(c, s.address);
      if s.op = Load & s.address = LineA then s.value := c.way[s.way].data; end;
    else
      undefine s.way;
      if s.op = Load then undefine s.value; end;
    end;
  end;
end;

-- a fill marks every lookup of its set that is not yet served

procedure MarkLine(var l: Line; set: SetIndex);
begin
  if l.kind = Access then
    for p: Port do
      if Cached(l.slot[p]) & l.slot[p].lookup = Read & !l.slot[p].served
         & SetOf(l.slot[p].address) = set then
        l.slot[p].stale := true;
      end;
    end;
  end;
end;

-- E4's own fill leaves its lookup of another line standing when it missed or hit the other way
procedure MarkOwn(set: SetIndex; a: Address; v: Way);
begin
  for q: Port do
    alias s: e4.slot[q] do
      if Cached(s) & s.lookup = Read & !s.served & SetOf(s.address) = set
         & (!OwnFillExact | s.address = a | (s.hit & s.way = v)) then
        s.stale := true;
      end;
    end;
  end;
end;

procedure ServeLoad(var s: Slot);
begin
  s.served := true;
  if s.address = LineA then
    assert foreign | s.value = memory "a load does not return the latest accepted write";
  end;
end;

-- reference cache, serving a whole line at its end in port order

procedure ReferenceFill(a: Address);
var
  v: Way;
begin
  alias r: reference do
    v := Victim(r);
    r.way[v].valid := true;
    r.way[v].tag := a;
    r.lru := Other(v);
  end;
end;

procedure ReferenceLine(l: Line; committed: boolean);
var
  hit: array [Port] of boolean;
  stop: boolean;
begin
  stop := false;
  for p: Port do
    hit[p] := false;
    alias s: l.slot[p] do
      if !stop & s.op = Load & s.cached then
        if s.address = LineD | Present(reference, s.address) then
          hit[p] := true;
          assert s.transfer = NoTransfer "a refill that the reference does not make";
        else
          assert s.transfer = Okay | s.transfer = Failed "no refill where the reference misses";
          if s.transfer = Okay then
            ReferenceFill(s.address);
          else
            stop := true;
          end;
        end;
      end;
    end;
  end;

  for p: Port do
    alias s: l.slot[p] do
      if !stop & s.op = Store & s.cached then
        assert s.transfer = Okay | s.transfer = Failed "a cached store was not made";
        alias r: reference do
          if Present(r, s.address) then
            if s.transfer = Okay then
              r.lru := Other(WayOf(r, s.address));
            else
              ClearWay(r.way[WayOf(r, s.address)]);
            end;
          end;
        end;
        if s.transfer = Failed then stop := true; end;
      end;
      if s.op != NoOp & !s.cached & s.transfer = Failed then stop := true; end;
    end;
  end;

  assert committed = !stop "a line ended without committing or faulting";
  if committed then
    for p: Port do
      alias s: l.slot[p] do
        if hit[p] & s.address != LineD & Present(reference, s.address) then
          reference.lru := Other(WayOf(reference, s.address));
        end;
      end;
    end;
  end;

  for w: Way do
    assert cache.way[w].valid = reference.way[w].valid
         & (!cache.way[w].valid | cache.way[w].tag = reference.way[w].tag)
           "the cache differs from the reference";
  end;
  assert cache.lru = reference.lru "the cache differs from the reference";
end;

-- the consumer in E1 forms its operand from the bypass or the register file

procedure FormOperand(heldByWait: boolean);
var
  producer: boolean;
  known: boolean;
  value: Bit;
begin
  assert !LoadsA(e2) & !LoadsA(e3) "a consumer in E1 while its producer has no result";
  producer := LoadsA(e4);
  if producer then
    alias s: e4.slot[PortOfA(e4)] do
      known := s.served | (s.cached & s.hit & !(StaleLookups & s.stale));
      if known then value := s.value; end;
    end;
  else
    known := true;
    value := destination;
  end;

  if !e1.formed | (ReformHeldOperand & producer) then
    e1.known := known;
    if known then e1.operand := value; else undefine e1.operand; end;
  end;

  -- without the re-forming, a line held by an E2 wait keeps what it took in the first such cycle
  if ReformHeldOperand | heldByWait then e1.formed := true; end;
end;

-- E4: one action a cycle, refills in port order, side effect last

-- port 1's stale lookup of another line of port 0's set takes its answer from port 0's read
function Joined(l: Line): boolean;
begin
  return RereadJoined & !Shared(l)
       & l.slot[1].op = Load & l.slot[1].cached & !l.slot[1].served & l.slot[1].stale
       & SetOf(l.slot[1].address) = SetOf(l.slot[0].address);
end;

procedure Reread(p: Port; var ramUsed: boolean);
begin
  assert !ramUsed "two accesses to the cache RAMs in one cycle";
  ramUsed := true;
  ReadSet(e4.slot[p]);
  if p = 0 & (Shared(e4) | Joined(e4)) then ReadSet(e4.slot[1]); end;
end;

procedure Fill(p: Port; var ramUsed: boolean);
var
  v: Way;
  set: SetIndex;
begin
  assert !ramUsed "two accesses to the cache RAMs in one cycle";
  ramUsed := true;
  set := SetOf(e4.slot[p].address);
  alias c: cache do
    v := Victim(c);
    c.way[v].valid := true;
    c.way[v].tag := e4.slot[p].address;
    undefine c.way[v].data;
    if e4.slot[p].address = LineA then c.way[v].data := memory; end;
    c.lru := Other(v);
  end;

  for q: Port do
    alias s: e4.slot[q] do
      if q = p | (p = 0 & q = 1 & Shared(e4)) then
        s.hit := true;
        s.way := v;
        s.stale := false;
        s.filled := true;
        if s.address = LineA then s.value := memory; end;
        ServeLoad(s);
      end;
    end;
  end;

  if OwnFillStale then MarkOwn(set, e4.slot[p].address, v); end;
  MarkLine(e3, set);
  MarkLine(e2, set);
end;

procedure Fault();
begin
  ReferenceLine(e4, false);
  ClearLine(e4);
  ClearLine(e3);
  ClearLine(e2);
  ClearLine(e1);
  e2Wait := false;
  ClearGrant();
end;

procedure Respond(r: Response; var ramUsed: boolean);
var
  p: Port;
begin
  p := bus.port;
  alias s: e4.slot[p] do
    assert e4.kind = Access & s.transfer = Pending "a response that E4 does not expect";
    switch r
    case ReadOkay:
      assert s.op = Load "read data for a store";
      s.transfer := Okay;
      if s.cached then
        Fill(p, ramUsed);
      else
        if s.address = LineA then s.value := memory; end;
        ServeLoad(s);
      end;
      ClearBus();
    case ReadError:
      assert s.op = Load "read data for a store";
      s.transfer := Failed;
      ClearBus();
      Fault();
    case WriteOkay, WriteError:
      assert s.op = Store "a write response for a load";
      if s.cached & s.hit then
        assert !ramUsed "two accesses to the cache RAMs in one cycle";
        ramUsed := true;
        alias c: cache do
          assert Holds(c, s.address, s.way) "a store update lands in a way that holds another line";
          if r = WriteOkay then
            if s.address = LineA then c.way[s.way].data := s.value; end;
            c.lru := Other(s.way);
          else
            ClearWay(c.way[s.way]);
          end;
        end;
      end;
      ClearBus();
      if r = WriteOkay then
        if s.address = LineA then memory := s.value; end;
        s.transfer := Okay;
        s.served := true;
      else
        s.transfer := Failed;
        Fault();
      end;
    end;
  end;
end;

procedure Start(p: Port);
begin
  assert bus.kind = Idle "a second transfer while one is outstanding";
  bus.port := p;
  bus.kind := e4.slot[p].op = Load ? Reading : Writing;
  e4.slot[p].transfer := Pending;
end;

procedure E4Step(var ramUsed: boolean);
begin
  -- loads in port order, a stale lookup read again first
  for p: Port do
    alias s: e4.slot[p] do
      if s.op = Load & s.cached & !s.served then
        if StaleLookups & s.stale then
          if RereadAfterGrant & ramUsed then return; end;
          Reread(p, ramUsed);
          return;
        end;
        if !s.hit then
          Start(p);
          -- port 1's stale lookup of another line is read again as port 0's refill starts
          alias t: e4.slot[1] do
            if RereadBesideRefill & p = 0 & !Shared(e4) & t.op = Load & t.cached & !t.served
               & StaleLookups & t.stale & !ramUsed then
              Reread(1, ramUsed);
            end;
          end;
          return;
        end;
        ServeLoad(s);
        if p = 0 & Shared(e4) then ServeLoad(e4.slot[1]); end;
      end;
    end;
  end;

  -- the access with side effects
  for p: Port do
    alias s: e4.slot[p] do
      if SideEffect(s) & !s.served then
        if s.cached & StaleLookups & s.stale then
          if RereadAfterGrant & ramUsed then return; end;
          Reread(p, ramUsed);
          return;
        end;
        Start(p);
        return;
      end;
    end;
  end;
end;

procedure Commit();
begin
  if e4.kind = Consumer then
    assert e4.known & e4.operand = destination "a consumer does not take the value of its producer";
  end;

  if e4.kind = Access then
    for p: Port do
      if e4.slot[p].op = Load & !e4.slot[p].served then ServeLoad(e4.slot[p]); end;
    end;
    for p: Port do
      alias s: e4.slot[p] do
        if s.op = Load & s.cached & s.hit & !s.filled & s.address != LineD then
          cache.lru := Other(s.way);
        end;
      end;
    end;
    if LoadsA(e4) then destination := e4.slot[PortOfA(e4)].value; end;
    ReferenceLine(e4, true);
  end;

  if IsMts(e4) then
    invalidate := e4.kind = MtsInv | (InvalidateOnEnable & e4.kind = MtsEnOn & !enable);
    enable := e4.kind != MtsEnOff;
    ClearLine(e3);
    ClearLine(e2);
    ClearLine(e1);
    e2Wait := false;
    ClearGrant();
  end;

  ClearLine(e4);
end;

-- an older store of the line in a later stage holds a cached load
function Overlap(a: Address; fromE2: boolean): boolean;
begin
  return OverlapWait & ((!fromE2 & StoresLine(e2, a)) | StoresLine(e3, a) | StoresLine(e4, a));
end;

function Frozen(): boolean;
begin
  return e4.kind != Empty & !Ready(e4);
end;

function InFlight(): 0..4;
var
  n: 0..4;
begin
  n := 0;
  if e1.kind != Empty then n := n + 1; end;
  if e2.kind != Empty then n := n + 1; end;
  if e3.kind != Empty then n := n + 1; end;
  if e4.kind != Empty & !Ready(e4) then n := n + 1; end;
  return n;
end;

-- IS offers a line only when E1 moves on and no MTS is ahead of it. A
-- consumer of A follows its producer by three lines, an MTS changes nothing
-- before it commits and is issued behind no other line.
procedure Offer();
begin
  lineOpen := !Frozen() & !(e2.kind != Empty & e2Wait) & InFlight() < LineLimit
            & !IsMts(e1) & !IsMts(e2) & !IsMts(e3);
  consumerOpen := lineOpen & !LoadsA(e1) & !LoadsA(e2)
                & LoadsA(e3) & e3.slot[PortOfA(e3)].cached;
  mtsOpen := lineOpen & e1.kind = Empty & e2.kind = Empty & e3.kind = Empty;
end;

-- a line that holds a stale lookup of a cached access
function HoldsStale(l: Line): boolean;
begin
  return StaleLookups & l.kind = Access
       & exists p: Port do Cached(l.slot[p]) & l.slot[p].lookup = Read & l.slot[p].stale end;
end;

-- cache request of one line, one set a cycle, port 0 first, none while E3 holds a stale lookup
procedure Request(var l: Line; fromE2: boolean; var waitNext: boolean);
var
  requested: boolean;
  held: boolean;
  set: SetIndex;
begin
  if l.kind != Access then return; end;
  requested := false;
  held := HoldForStale & HoldsStale(e3);
  for p: Port do
    alias s: l.slot[p] do
      if Cached(s) & s.lookup = NotRead & !held then
        if !requested then
          requested := true;
          set := SetOf(s.address);
          grant.valid := true;
          for q: Port do grant.port[q] := false; end;
        end;
        -- an overlapping load still drives the RAMs, and its read is discarded
        if SetOf(s.address) = set & !(s.op = Load & Overlap(s.address, fromE2)) then
          grant.port[p] := true;
          s.lookup := Granted;
        end;
      end;
    end;
  end;
  waitNext := exists p: Port do Cached(l.slot[p]) & l.slot[p].lookup = NotRead end;
end;

-- one clock edge

procedure Cycle(issue: boolean; next: Line; r: Response; otherWrite: boolean);
var
  frozen: boolean;
  commit: boolean;
  ramUsed: boolean;
  waitNext: boolean;
  clearNow: boolean;
begin
  commit := e4.kind != Empty & Ready(e4);
  frozen := e4.kind != Empty & !commit;
  clearNow := invalidate;
  invalidate := false;

  -- progress counts, the bus latency and frozen cycles left out
  if e2.kind != Empty & e2Wait & !frozen & waited <= WaitLimit then waited := waited + 1; end;
  if frozen & bus.kind = Idle & r = NoResponse & idle <= IdleLimit then idle := idle + 1; end;

  -- operand of a consumer in E1
  if e1.kind = Consumer then FormOperand(e2.kind != Empty & e2Wait); end;

  -- granted read of last cycle, its owner now in E2
  ramUsed := false;
  if grant.valid then
    ramUsed := true;
    for p: Port do
      if grant.port[p] then
        assert e2.kind = Access & e2.slot[p].lookup = Granted "read data for a line that is not waiting for it";
        ReadSet(e2.slot[p]);
      end;
    end;
  end;
  ClearGrant();

  -- request of the waiting E2 line, else of the E1 line
  waitNext := false;
  if !frozen then
    if e2.kind != Empty & e2Wait then
      Request(e2, true, waitNext);
    else
      Request(e1, false, waitNext);
    end;
  end;

  -- E4 and the bus
  if r != NoResponse then
    assert bus.kind != Idle "a response with no transfer outstanding";
    Respond(r, ramUsed);
  elsif frozen & bus.kind = Idle then
    E4Step(ramUsed);
  end;
  if commit then Commit(); end;

  -- stage advance
  if !frozen then
    e4 := e3;
    if e4.kind != Empty then idle := 0; else undefine idle; end;
    if e2.kind != Empty & e2Wait then
      ClearLine(e3);
      e2Wait := waitNext;
    else
      e3 := e2;
      e2 := e1;
      e2Wait := e2.kind != Empty & waitNext;
      if e2Wait then waited := 0; end;
      if issue then
        e1 := next;
      else
        ClearLine(e1);
      end;
    end;
  end;

  -- invalidation in the cycle after the MTS commits
  if clearNow then
    for w: Way do
      ClearWay(cache.way[w]);
      ClearWay(reference.way[w]);
    end;
    foreign := false;
  end;

  if otherWrite then
    memory := 1 - memory;
    foreign := true;
  end;

  if !(e2.kind != Empty & e2Wait) then undefine waited; end;
  if e4.kind = Empty then undefine idle; end;
  Offer();

  -- the register is read only by a consumer in flight
  if e1.kind != Consumer & e2.kind != Consumer & e3.kind != Consumer & e4.kind != Consumer then
    undefine destination;
  end;
end;

-- environment

-- EN as E1 reads it in the next cycle, after an MTS that commits now
function SeenEnable(): boolean;
begin
  if IsMts(e4) then return e4.kind != MtsEnOff; end;
  return enable;
end;

function EmptySlot(): Slot;
var
  s: Slot;
begin
  undefine s;
  s.op := NoOp;
  return s;
end;

function MakeSlot(op: Op; a: Address; v: Bit): Slot;
var
  s: Slot;
begin
  undefine s;
  s.op := op;
  s.address := a;
  s.cached := SeenEnable();
  if op = Store & a = LineA then s.value := v; end;
  s.served := false;
  s.transfer := NoTransfer;
  if s.cached then
    s.lookup := NotRead;
    s.stale := false;
    s.filled := false;
  end;
  return s;
end;

function MakeLine(op0: Port0Op; v: Bit; op1: Port1Op): Line;
var
  l: Line;
begin
  undefine l;
  l.kind := Access;
  switch op0
  case P0None: l.slot[0] := EmptySlot();
  case P0LoadA: l.slot[0] := MakeSlot(Load, LineA, 0);
  case P0LoadB: l.slot[0] := MakeSlot(Load, LineB, 0);
  case P0LoadC: l.slot[0] := MakeSlot(Load, LineC, 0);
  case P0StoreA: l.slot[0] := MakeSlot(Store, LineA, v);
  end;
  switch op1
  case P1None: l.slot[1] := EmptySlot();
  case P1LoadA: l.slot[1] := MakeSlot(Load, LineA, 0);
  case P1LoadD: l.slot[1] := MakeSlot(Load, LineD, 0);
  end;
  return l;
end;

function MakeOther(k: Kind): Line;
var
  l: Line;
begin
  undefine l;
  l.kind := k;
  l.slot[0] := EmptySlot();
  l.slot[1] := EmptySlot();
  if k = Consumer then l.formed := false; end;
  return l;
end;

-- with EN clear every access has side effects, so a line makes one
function LineChoice(op0: Port0Op; v: Bit; op1: Port1Op): boolean;
begin
  return (op0 = P0StoreA | v = 0)
       & op0 != P0None
       & (SeenEnable() | (op1 = P1None & op0 != P0LoadB & op0 != P0LoadC));
end;

function IssueOpen(r: Response): boolean;
begin
  return lineOpen & r != ReadError & r != WriteError;
end;

-- errors are given to cached accesses only, the uncached path being that of the release
function ResponseChoice(r: Response): boolean;
begin
  switch r
  case NoResponse: return true;
  case ReadOkay: return bus.kind = Reading;
  case ReadError: return BusErrors & bus.kind = Reading & e4.slot[bus.port].cached;
  case WriteOkay: return bus.kind = Writing;
  case WriteError: return BusErrors & bus.kind = Writing & e4.slot[bus.port].cached;
  end;
end;



ruleset r: Response; o: boolean do
  rule "bubble"
    ResponseChoice(r) & (OtherMaster | !o)
  ==>
  begin
    Cycle(false, e1, r, o);
  end;
end;

ruleset op0: Port0Op; v: Bit; op1: Port1Op; r: Response do
  rule "line"
    lineOpen & ResponseChoice(r) & LineChoice(op0, v, op1) & IssueOpen(r)
  ==>
  begin
    Cycle(true, MakeLine(op0, v, op1), r, false);
  end;
end;

ruleset r: Response do
  rule "consumer"
    consumerOpen & ResponseChoice(r) & IssueOpen(r)
  ==>
  begin
    Cycle(true, MakeOther(Consumer), r, false);
  end;
end;

ruleset k: Kind; r: Response do
  rule "MTS of DCCTL"
    mtsOpen & IsMts(MakeOther(k)) & ResponseChoice(r) & IssueOpen(r)
  ==>
  begin
    Cycle(true, MakeOther(k), r, false);
  end;
end;

startstate
begin
  for w: Way do
    ClearWay(cache.way[w]);
    ClearWay(reference.way[w]);
  end;
  cache.lru := 0;
  reference.lru := 0;
  memory := 0;
  foreign := false;
  enable := true;
  invalidate := false;
  undefine destination;
  ClearLine(e1);
  ClearLine(e2);
  ClearLine(e3);
  ClearLine(e4);
  e2Wait := false;
  ClearGrant();
  ClearBus();
  undefine waited;
  undefine idle;
  Offer();
end;

-- properties

invariant "no set holds one line in two valid ways"
  !(cache.way[0].valid & cache.way[1].valid & cache.way[0].tag = cache.way[1].tag);

invariant "a valid copy of A equals memory while EN is set"
  !enable | foreign | invalidate
  | forall w: Way do !Holds(cache, LineA, w) | cache.way[w].data = memory end;

invariant "a line waits in E2 within its bound"
  !(e2.kind != Empty & e2Wait) | waited <= WaitLimit;

invariant "E4 holds a line within its bound"
  e4.kind = Empty | idle <= IdleLimit;
