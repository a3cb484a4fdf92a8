-- execute stages E1 to E4 of the load-store path against one half-bank,
-- with the store queue, the DMA port and the port 0 DAB, one clock edge
-- per rule

-- Row 0 holds the watched word A and row 1 the word B. Data is kept for A
-- only. Rows are symmetric, so a fault on B would show on A.

const
  QueueDepth: 2;
  UrgentAge: 8;
  DmaPriorityWait: 3;
  DmaWaitLimit: 3;
  StoreWaitLimit: 11;
  AgeMax: 12;
  DmaWaitMax: 4;
  LineWaitLimit: 12;
  LineWaitMax: 13;
  RowA: 0;

  -- rule switches
  DmaOverlapGrant: true;

type
  Row: 0..1;
  Bit: 0..1;
  Port: 0..1;

  -- port 0 carries DAB loads and stores to A, port 1 loads of A
  Op0: enum { Op0None, Op0DabLoad, Op0StoreA };
  Op1: enum { Op1None, Op1Load };

  AccessState: enum { NoLoad, Pending, Granted, Done };
  LoadSlot: record
    state: AccessState;
    row: Row;
    older: 0..7;
  end;

  Line: record
    valid: boolean;
    op0: Op0;
    op1: Op1;
    value: Bit;
    load: array [Port] of LoadSlot;
  end;

  -- store of a line after E2
  StoreSet: record
    valid: boolean;
    value: Bit;
  end;

  QueueIndex: 0..QueueDepth-1;
  StoreEntry: record
    row: Row;
    value: Bit;
  end;

  DmaKind: enum { DmaRead, DmaWrite };
  DmaBeat: record
    valid: boolean;
    kind: DmaKind;
    row: Row;
    value: Bit;
  end;

  AccessKind: enum { NoAccess, LoadRead, FillRead, DmaReadAccess, StoreWrite, DmaWriteAccess };
  Access: record
    kind: AccessKind;
    port: Port;
    row: Row;
    value: Bit;
    expect: Bit;
    install: boolean;
  end;

  DabState: enum { DabEmpty, DabFilling, DabValid };
  Dab: record
    state: DabState;
    row: Row;
    value: Bit;
  end;

  Winner: enum { Nobody, WinPort0, WinPort1, WinQueue, WinDma };

var
  ram: Bit;
  ghost: Bit;

  e1: Line;
  e2: Line;
  e2Wait: boolean;
  e2Waited: 0..LineWaitMax;
  e3: StoreSet;
  e4: StoreSet;

  queue: array [QueueIndex] of StoreEntry;
  queueCount: 0..QueueDepth;
  queueAge: 0..AgeMax;
  urgent: boolean;

  dma: DmaBeat;
  dmaWait: 0..DmaWaitMax;

  access: Access;
  fill: Access;
  dab: Dab;

-- helpers

function SetStores(s: StoreSet; r: Row): boolean;
begin
  return s.valid & r = RowA;
end;

function LineStores(l: Line; r: Row): boolean;
begin
  return l.valid & r = RowA & l.op0 = Op0StoreA;
end;

function QueueHolds(r: Row): boolean;
begin
  return exists i: QueueIndex do i < queueCount & queue[i].row = r end;
end;

function OldestIs(r: Row): boolean;
begin
  return queueCount > 0 & queue[0].row = r;
end;

-- stores older than a line in E1, counted as drains still to come
function OlderStores(r: Row): 0..7;
var
  n: 0..7;
begin
  n := 0;
  for i: QueueIndex do
    if i < queueCount & queue[i].row = r then n := n + 1; end;
  end;
  if SetStores(e4, r) then n := n + 1; end;
  if SetStores(e3, r) then n := n + 1; end;
  if LineStores(e2, r) then n := n + 1; end;
  return n;
end;

-- overlap check of the requesting line against older stores
function OverlapE1(r: Row): boolean;
begin
  return LineStores(e2, r) | SetStores(e3, r) | SetStores(e4, r) | QueueHolds(r);
end;

function OverlapE2(r: Row): boolean;
begin
  return SetStores(e3, r) | SetStores(e4, r) | QueueHolds(r);
end;

function DabHolds(r: Row): boolean;
begin
  return dab.state != DabEmpty & dab.row = r;
end;

procedure ClearAccess(var a: Access);
begin
  undefine a;
  a.kind := NoAccess;
end;

procedure ClearLine(var l: Line);
begin
  undefine l;
  l.valid := false;
end;

procedure ClearSet(var s: StoreSet);
begin
  undefine s;
  s.valid := false;
end;

procedure WriteSeenByDab(r: Row);
begin
  if DabHolds(r) then
    undefine dab;
    dab.state := DabEmpty;
  end;
  if access.kind = FillRead & access.row = r then access.install := false; end;
  if fill.kind = FillRead & fill.row = r then fill.install := false; end;
end;

-- a load that uses its data: every older store drained, data as granted
procedure CheckLoad(var s: LoadSlot; value: Bit; expect: Bit);
begin
  assert s.older = 0 "load used before an older store to its word drained";
  if s.row = RowA then
    assert value = expect "load data is not the latest older store or granted write";
  end;
end;

function Frozen(): boolean;
begin
  return e4.valid & queueCount = QueueDepth;
end;

-- one clock edge

procedure Cycle(issue: boolean; next: Line; dmaNew: DmaBeat);
var
  freeze: boolean;
  fromE2: boolean;
  requester: Line;
  wants: array [Port] of boolean;
  hit: boolean;
  winner: Winner;
  granted: Access;
  dmaReady: boolean;
  urgentNext: boolean;
  headMoved: boolean;
  dmaMoved: boolean;
  waitNext: boolean;
  e2Moves: boolean;
  drained: boolean;
  drainedRow: Row;
begin
  -- E4 waits for room for all its stores, counted at the start of the cycle
  freeze := Frozen();

  -- fill data returns and installs
  if fill.kind = FillRead & fill.install then
    assert dab.state = DabFilling & dab.row = fill.row "fill data for a DAB row that is not filling";
    dab.state := DabValid;
    if fill.row = RowA then dab.value := fill.value; end;
  end;
  ClearAccess(fill);

  -- RAM cycle of last cycle's grant, whose owner is now in E2
  switch access.kind
  case NoAccess:
  case LoadRead, FillRead:
    assert e2.valid & e2.load[access.port].state = Granted "read data for a line that is not waiting for it";
    if access.row = RowA then access.value := ram; end;
    CheckLoad(e2.load[access.port], access.value, access.expect);
    e2.load[access.port].state := Done;
    undefine e2.load[access.port].older;
    if access.kind = FillRead then
      fill := access;
    end;
  case DmaReadAccess:
    if access.row = RowA then
      assert ram = access.expect "DMA read data is not the latest granted write";
    end;
  case StoreWrite, DmaWriteAccess:
    if access.row = RowA then ram := access.value; end;
  end;
  ClearAccess(access);

  -- the requesting line is the waiting E2 line, else the E1 line
  fromE2 := e2.valid & e2Wait;
  if fromE2 then
    requester := e2;
  else
    requester := e1;
  end;

  -- DAB hit in the request cycle, ordered before this cycle's grant
  if !freeze & requester.valid & requester.load[0].state = Pending & DabHolds(requester.load[0].row) then
    hit := fromE2 & !OverlapE2(requester.load[0].row) | !fromE2 & !OverlapE1(requester.load[0].row);
    if hit then
      if dab.state = DabValid then
        CheckLoad(requester.load[0], dab.value, ghost);
      else
        -- the hit takes the fill data, read before any later write
        assert fill.kind = FillRead & fill.install & fill.row = dab.row "DAB hit on a fill that is gone";
        CheckLoad(requester.load[0], fill.expect, ghost);
      end;
      requester.load[0].state := Done;
      undefine requester.load[0].older;
    end;
  end;

  for p: Port do
    wants[p] := !freeze & requester.valid & requester.load[p].state = Pending;
  end;

  -- urgency from this cycle's view
  urgentNext := queueCount = QueueDepth
              | (queueCount > 0 & queueAge >= UrgentAge)
              | (wants[0] & OldestIs(requester.load[0].row))
              | (wants[1] & OldestIs(requester.load[1].row))
              | (dma.valid & OldestIs(dma.row));

  -- arbitration, registered
  dmaReady := dma.valid & (!QueueHolds(dma.row) | DmaOverlapGrant & dmaWait >= DmaPriorityWait);
  if dmaReady & dmaWait >= DmaPriorityWait then
    winner := WinDma;
  elsif urgent & queueCount > 0 then
    winner := WinQueue;
  elsif wants[0] & !DabHolds(requester.load[0].row) then
    winner := WinPort0;
  elsif wants[1] then
    winner := WinPort1;
  elsif queueCount > 0 then
    winner := WinQueue;
  elsif dmaReady then
    winner := WinDma;
  else
    winner := Nobody;
  end;

  -- grant
  ClearAccess(granted);
  headMoved := false;
  dmaMoved := false;
  drained := false;
  switch winner
  case Nobody:
  case WinPort0, WinPort1:
    alias p: (winner = WinPort0 ? 0 : 1) do
    alias slot: requester.load[p] do
      if (fromE2 & !OverlapE2(slot.row)) | (!fromE2 & !OverlapE1(slot.row)) then
        assert slot.older = 0 "load granted before an older store to its word drained";
        granted.port := p;
        granted.row := slot.row;
        if slot.row = RowA then granted.expect := ghost; end;
        slot.state := Granted;
        if p = 0 then
          granted.kind := FillRead;
          granted.install := true;
          if fill.kind = FillRead then fill.install := false; end;
          undefine dab;
          dab.state := DabFilling;
          dab.row := slot.row;
        else
          granted.kind := LoadRead;
        end;
      end;
      -- an overlapping grant is discarded and the access stays pending
    end;
    end;
  case WinQueue:
    drained := true;
    drainedRow := queue[0].row;
    granted.kind := StoreWrite;
    granted.row := queue[0].row;
    if queue[0].row = RowA then
      granted.value := queue[0].value;
      ghost := queue[0].value;
    end;
    WriteSeenByDab(queue[0].row);
    for i: QueueIndex do
      if i + 1 < queueCount then queue[i] := queue[i + 1]; end;
    end;
    undefine queue[queueCount - 1];
    queueCount := queueCount - 1;
    headMoved := true;
  case WinDma:
    granted.row := dma.row;
    if dma.kind = DmaRead then
      granted.kind := DmaReadAccess;
      if dma.row = RowA then granted.expect := ghost; end;
    else
      granted.kind := DmaWriteAccess;
      if dma.row = RowA then
        granted.value := dma.value;
        ghost := dma.value;
      end;
      WriteSeenByDab(dma.row);
    end;
    undefine dma;
    dma.valid := false;
    dmaMoved := true;
  end;
  access := granted;
  if fromE2 then
    e2 := requester;
  else
    e1 := requester;
  end;

  -- drain bookkeeping of loads still waiting for older stores
  if drained then
    for p: Port do
      if e2.valid & (e2.load[p].state = Pending | e2.load[p].state = Granted) & e2.load[p].row = drainedRow then
        assert e2.load[p].older > 0 "a younger store drained before a load";
        e2.load[p].older := e2.load[p].older - 1;
      end;
      if e1.valid & (e1.load[p].state = Pending | e1.load[p].state = Granted) & e1.load[p].row = drainedRow then
        assert e1.load[p].older > 0 "a younger store drained before a load";
        e1.load[p].older := e1.load[p].older - 1;
      end;
    end;
  end;

  -- registered wait of the requesting line
  waitNext := requester.valid & !freeze
            & (requester.load[0].state = Pending | requester.load[1].state = Pending);

  -- stage advance
  if !freeze then
    if e4.valid then
      if queueCount = 0 then queueAge := 0; end;
      queue[queueCount].row := RowA;
      queue[queueCount].value := e4.value;
      queueCount := queueCount + 1;
    end;
    e4 := e3;

    e2Moves := !(e2.valid & e2Wait);
    if e2.valid & e2Wait then
      -- the waiting line stays, a bubble enters E3
      ClearSet(e3);
      e2Wait := waitNext;
      if !e2Wait then
        undefine e2Waited;
      elsif e2Waited < LineWaitMax then
        e2Waited := e2Waited + 1;
      end;
    else
      if e2.valid & e2.op0 = Op0StoreA then
        e3.valid := true;
        e3.value := e2.value;
      else
        ClearSet(e3);
      end;
      e2 := e1;
      e2Wait := e1.valid & waitNext;
      undefine e2Waited;
      if e2Wait then e2Waited := 0; end;
      if issue then
        e1 := next;
        for p: Port do
          if e1.load[p].state = Pending then
            e1.load[p].older := OlderStores(e1.load[p].row);
          end;
        end;
      else
        ClearLine(e1);
      end;
    end;
  else
    if e2.valid & e2Wait & e2Waited < LineWaitMax then e2Waited := e2Waited + 1; end;
  end;

  -- store queue age and urgency
  if queueCount = 0 then
    undefine queueAge;
  elsif headMoved then
    queueAge := 0;
  elsif queueAge < AgeMax then
    queueAge := queueAge + 1;
  end;
  urgent := urgentNext;

  -- DMA wait and arrival
  if dma.valid then
    if dmaWait < DmaWaitMax then dmaWait := dmaWait + 1; end;
  elsif dmaNew.valid then
    dma := dmaNew;
    dmaWait := 0;
  else
    undefine dmaWait;
  end;
end;

-- environment: the next line from IS, or a DMA beat in a cycle without one

function MakeLine(op0: Op0; row0: Row; op1: Op1; row1: Row; v: Bit): Line;
var
  l: Line;
begin
  undefine l;
  l.valid := true;
  l.op0 := op0;
  l.op1 := op1;
  if op0 = Op0StoreA then l.value := v; end;
  for p: Port do
    l.load[p].state := NoLoad;
  end;
  if op0 = Op0DabLoad then
    l.load[0].state := Pending;
    l.load[0].row := row0;
  end;
  if op1 = Op1Load then
    l.load[1].state := Pending;
    l.load[1].row := row1;
  end;
  return l;
end;

function NoDma(): DmaBeat;
var
  b: DmaBeat;
begin
  undefine b;
  b.valid := false;
  return b;
end;

function MakeDma(k: DmaKind; r: Row; v: Bit): DmaBeat;
var
  b: DmaBeat;
begin
  undefine b;
  b.valid := true;
  b.kind := k;
  b.row := r;
  if k = DmaWrite & r = RowA then b.value := v; end;
  return b;
end;

function LineChoice(op0: Op0; row0: Row; op1: Op1; row1: Row; v: Bit): boolean;
begin
  return !(op0 = Op0None & op1 = Op1None)
       & (op0 = Op0DabLoad | row0 = 0)
       & row1 = RowA
       & (op0 = Op0StoreA | v = 0);
end;

-- IS offers a line only when E1 can move on
function IssueOpen(): boolean;
begin
  return !Frozen() & !(e2.valid & e2Wait);
end;

function DmaChoice(k: DmaKind; r: Row; v: Bit): boolean;
begin
  return !dma.valid & (k = DmaWrite & r = RowA | v = 0) & (k = DmaWrite | r = RowA);
end;

rule "bubble"
  true
==>
begin
  Cycle(false, e1, NoDma());
end;

ruleset op0: Op0; row0: Row; op1: Op1; row1: Row; v: Bit do
  rule "line"
    LineChoice(op0, row0, op1, row1, v) & IssueOpen()
  ==>
  begin
    Cycle(true, MakeLine(op0, row0, op1, row1, v), NoDma());
  end;
end;

ruleset k: DmaKind; r: Row; v: Bit do
  rule "DMA beat"
    DmaChoice(k, r, v)
  ==>
  begin
    Cycle(false, e1, MakeDma(k, r, v));
  end;
end;

startstate
begin
  ram := 0;
  ghost := 0;
  ClearLine(e1);
  ClearLine(e2);
  e2Wait := false;
  undefine e2Waited;
  ClearSet(e3);
  ClearSet(e4);
  undefine queue;
  queueCount := 0;
  undefine queueAge;
  urgent := false;
  undefine dma;
  dma.valid := false;
  undefine dmaWait;
  ClearAccess(access);
  ClearAccess(fill);
  undefine dab;
  dab.state := DabEmpty;
end;

-- properties

invariant "memory matches the ghost when no write is in flight"
  access.kind = StoreWrite | access.kind = DmaWriteAccess | ram = ghost;

invariant "a store drains within its bound"
  queueCount = 0 | queueAge <= StoreWaitLimit;

invariant "DMA waits within its bound"
  !dma.valid | dmaWait <= DmaWaitLimit;

invariant "a line waits in E2 within its bound"
  !(e2.valid & e2Wait) | e2Waited <= LineWaitLimit;
