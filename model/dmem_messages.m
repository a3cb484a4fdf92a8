-- one half-bank of the data memory with its arbiter, the store queue, the
-- DMA port and the port 0 DAB, one clock edge per rule

-- Data is kept for one watched word only. Every word takes part in overlap
-- checks, arbitration and DAB clears, and rows and word order are symmetric,
-- so a fault on any word shows on the watched one.

const
  RowCount: 2;
  WordCount: 2;
  QueueDepth: 2;
  DmaDepth: 1;
  UrgentAge: 8;
  DmaPriorityWait: 3;
  DmaWaitLimit: 3;
  StoreWaitLimit: 11;
  AgeMax: 12;
  DmaWaitMax: 4;
  WatchRow: 0;
  WatchWord: 0;

  -- rule switches
  DmaOverlapGrant: true;
  ClearAtGrant: true;

type
  Row: 0..RowCount-1;
  Word: 0..WordCount-1;
  Half: 0..1;
  Bit: 0..1;
  Port: 0..1;
  WordData: array [Half] of Bit;

  Span: record
    row: Row;
    first: Word;
    last: Word;
  end;

  -- core load request
  LoadRequest: record
    valid: boolean;
    span: Span;
    dab: boolean;
  end;

  QueueIndex: 0..QueueDepth-1;
  QueueCount: 0..QueueDepth;
  StoreEntry: record
    row: Row;
    word: Word;
    data: WordData;
  end;

  DmaKind: enum { DmaRead, DmaWrite, DmaPartial };
  DmaIndex: 0..DmaDepth-1;
  DmaCount: 0..DmaDepth;
  DmaBeat: record
    kind: DmaKind;
    span: Span;
    data: WordData;
    half: Half;
  end;

  -- access granted last cycle, driving the RAM this cycle
  AccessKind: enum { NoAccess, LoadRead, FillRead, DiscardRead,
                     DmaReadAccess, StoreWrite, DmaWriteAccess, DmaMerge };
  Access: record
    kind: AccessKind;
    port: Port;
    span: Span;
    data: WordData;
    half: Half;
    expect: WordData;
    install: boolean;
  end;

  -- read data returning in the cycle after the RAM access
  Reply: record
    kind: AccessKind;
    port: Port;
    span: Span;
    data: WordData;
    expect: WordData;
    install: boolean;
  end;

  -- write half of a read-modify-write
  MergeWrite: record
    valid: boolean;
    row: Row;
    word: Word;
    data: WordData;
  end;

  DabState: enum { DabEmpty, DabFilling, DabValid };
  Dab: record
    state: DabState;
    row: Row;
    data: WordData;
  end;

  Winner: enum { Nobody, WinPort0, WinPort1, WinQueue, WinDma };

var
  ram: WordData;
  ghost: WordData;

  load: array [Port] of LoadRequest;
  inflight: array [Port] of 0..2;

  queue: array [QueueIndex] of StoreEntry;
  queueCount: QueueCount;
  queueAge: 0..AgeMax;
  urgent: boolean;

  dma: array [DmaIndex] of DmaBeat;
  dmaCount: DmaCount;
  dmaWait: 0..DmaWaitMax;
  dmaInflight: 0..2;

  e2: Access;
  e3: Reply;
  merge: MergeWrite;
  dab: Dab;

-- address helpers

function Covers(s: Span; r: Row; w: Word): boolean;
begin
  return s.row = r & s.first <= w & w <= s.last;
end;

function QueueOverlaps(s: Span): boolean;
begin
  return exists i: QueueIndex do
    i < queueCount & Covers(s, queue[i].row, queue[i].word)
  end;
end;

function OldestOverlaps(s: Span): boolean;
begin
  return queueCount > 0 & Covers(s, queue[0].row, queue[0].word);
end;

function Watched(r: Row; w: Word): boolean;
begin
  return r = WatchRow & w = WatchWord;
end;

function SpanWatched(s: Span): boolean;
begin
  return Covers(s, WatchRow, WatchWord);
end;

function SpanMatches(s: Span; a: WordData; b: WordData): boolean;
begin
  return !SpanWatched(s) | a = b;
end;

function DabHolds(r: Row): boolean;
begin
  return dab.state != DabEmpty & dab.row = r;
end;

function IsWrite(k: AccessKind): boolean;
begin
  return k = StoreWrite | k = DmaWriteAccess | k = DmaMerge;
end;

-- idle records

procedure ClearAccess(var a: Access);
begin
  undefine a;
  a.kind := NoAccess;
end;

procedure ClearReply(var r: Reply);
begin
  undefine r;
  r.kind := NoAccess;
end;

-- DAB clear and fill cancel

procedure WriteSeenByDab(r: Row);
begin
  if DabHolds(r) then
    undefine dab;
    dab.state := DabEmpty;
  end;
  if e2.kind = FillRead & e2.span.row = r then
    e2.install := false;
  end;
  if e3.kind = FillRead & e3.span.row = r then
    e3.install := false;
  end;
end;

-- replies

procedure DeliverReply();
begin
  switch e3.kind
  case NoAccess:
  case LoadRead:
    assert inflight[e3.port] > 0 "read data for a port with no read";
    assert SpanMatches(e3.span, e3.data, e3.expect) "load data is not the latest granted write";
    inflight[e3.port] := inflight[e3.port] - 1;
  case FillRead:
    assert e3.port = 0 & inflight[0] > 0 "fill data for a port with no read";
    assert SpanMatches(e3.span, e3.data, e3.expect) "DAB load data is not the latest granted write";
    inflight[0] := inflight[0] - 1;
    if e3.install then
      assert dab.state = DabFilling & dab.row = e3.span.row "fill data for a DAB row that is not filling";
      dab.state := DabValid;
      if e3.span.row = WatchRow then
        dab.data := e3.data;
      end;
    end;
  case DmaReadAccess:
    assert dmaInflight > 0 "read data for DMA with no read";
    assert SpanMatches(e3.span, e3.data, e3.expect) "DMA read data is not the latest granted write";
    dmaInflight := dmaInflight - 1;
  else
    error "unexpected reply";
  end;
  ClearReply(e3);
end;

-- RAM cycle of the access granted last cycle

procedure RamCycle();
var
  r: Row;
  w: Word;
begin
  if merge.valid then
    assert e2.kind = NoAccess "RAM access while a read-modify-write holds it";
    if Watched(merge.row, merge.word) then
      ram := merge.data;
    end;
    if !ClearAtGrant then
      WriteSeenByDab(merge.row);
    end;
    undefine merge;
    merge.valid := false;
  end;

  switch e2.kind
  case NoAccess:
  case DiscardRead:
  case LoadRead, FillRead, DmaReadAccess:
    e3.kind := e2.kind;
    if e2.kind != DmaReadAccess then
      e3.port := e2.port;
    end;
    e3.span := e2.span;
    if SpanWatched(e2.span) | (e2.kind = FillRead & e2.span.row = WatchRow) then
      e3.expect := e2.expect;
      e3.data := ram;
    end;
    if e2.kind = FillRead then
      e3.install := e2.install;
    end;
  case StoreWrite, DmaWriteAccess:
    r := e2.span.row;
    w := e2.span.first;
    if Watched(r, w) then
      ram := e2.data;
    end;
    if !ClearAtGrant then
      WriteSeenByDab(r);
    end;
  case DmaMerge:
    r := e2.span.row;
    w := e2.span.first;
    merge.valid := true;
    merge.row := r;
    merge.word := w;
    if Watched(r, w) then
      merge.data := ram;
      merge.data[e2.half] := e2.data[e2.half];
    end;
  end;
  ClearAccess(e2);
end;

-- arbitration

function DmaBlocked(): boolean;
begin
  return QueueOverlaps(dma[0].span) & !(DmaOverlapGrant & dmaWait >= DmaPriorityWait);
end;

function PortRequests(p: Port): boolean;
begin
  return load[p].valid & !(load[p].dab & DabHolds(load[p].span.row));
end;

function Arbitrate(): Winner;
var
  dmaReady: boolean;
begin
  dmaReady := dmaCount > 0 & !DmaBlocked();
  if e2.kind = DmaMerge then
    return Nobody;
  elsif dmaReady & dmaWait >= DmaPriorityWait then
    return WinDma;
  elsif urgent & queueCount > 0 then
    return WinQueue;
  elsif PortRequests(0) then
    return WinPort0;
  elsif PortRequests(1) then
    return WinPort1;
  elsif queueCount > 0 then
    return WinQueue;
  elsif dmaReady then
    return WinDma;
  else
    return Nobody;
  end;
end;

procedure GrantPort(p: Port; var next: Access);
begin
  assert load[p].valid "grant to an idle port";
  next.port := p;
  next.span := load[p].span;
  if QueueOverlaps(load[p].span) then
    -- the read overlaps an older queued store, so its data is dropped
    next.kind := DiscardRead;
  else
    if SpanWatched(load[p].span) | (load[p].dab & load[p].span.row = WatchRow) then
      next.expect := ghost;
    end;
    inflight[p] := inflight[p] + 1;
    if load[p].dab then
      next.kind := FillRead;
      next.install := true;
      if e2.kind = FillRead then e2.install := false; end;
      if e3.kind = FillRead then e3.install := false; end;
      undefine dab;
      dab.state := DabFilling;
      dab.row := load[p].span.row;
    else
      next.kind := LoadRead;
    end;
    undefine load[p];
    load[p].valid := false;
  end;
end;

procedure GrantQueue(var next: Access);
var
  s: StoreEntry;
begin
  assert queueCount > 0 "drain grant to an empty queue";
  s := queue[0];
  for i: QueueIndex do
    if i + 1 < queueCount then
      queue[i] := queue[i + 1];
    end;
  end;
  undefine queue[queueCount - 1];
  queueCount := queueCount - 1;

  next.kind := StoreWrite;
  next.span.row := s.row;
  next.span.first := s.word;
  next.span.last := s.word;
  if Watched(s.row, s.word) then
    next.data := s.data;
    ghost := s.data;
  end;
  if ClearAtGrant then
    WriteSeenByDab(s.row);
  end;
end;

procedure GrantDma(var next: Access);
var
  b: DmaBeat;
begin
  assert dmaCount > 0 "DMA grant with no beat";
  b := dma[0];
  for i: DmaIndex do
    if i + 1 < dmaCount then
      dma[i] := dma[i + 1];
    end;
  end;
  undefine dma[dmaCount - 1];
  dmaCount := dmaCount - 1;

  next.span := b.span;
  switch b.kind
  case DmaRead:
    next.kind := DmaReadAccess;
    if SpanWatched(b.span) then
      next.expect := ghost;
    end;
    dmaInflight := dmaInflight + 1;
  case DmaWrite:
    next.kind := DmaWriteAccess;
    if SpanWatched(b.span) then
      next.data := b.data;
      ghost := b.data;
    end;
  case DmaPartial:
    next.kind := DmaMerge;
    next.half := b.half;
    if SpanWatched(b.span) then
      next.data := b.data;
      ghost[b.half] := b.data[b.half];
    end;
  end;
  if ClearAtGrant & b.kind != DmaRead then
    WriteSeenByDab(b.span.row);
  end;
end;

-- one clock edge

procedure Cycle();
var
  winner: Winner;
  next: Access;
  urgentNext: boolean;
  headMoved: boolean;
  dmaMoved: boolean;
begin
  -- registered urgency from this cycle's queue, requests and age
  urgentNext := queueCount = QueueDepth
              | (queueCount > 0 & queueAge >= UrgentAge)
              | (load[0].valid & OldestOverlaps(load[0].span))
              | (load[1].valid & OldestOverlaps(load[1].span))
              | (dmaCount > 0 & OldestOverlaps(dma[0].span));

  -- DAB hit, served before any write granted in the same cycle
  if load[0].valid & load[0].dab & DabHolds(load[0].span.row)
     & !QueueOverlaps(load[0].span) then
    if dab.state = DabValid then
      assert SpanMatches(load[0].span, dab.data, ghost) "DAB hit returns a stale row";
    else
      -- the hit takes the fill data, read before any later write
      assert (e2.kind = FillRead & e2.install & e2.span.row = dab.row
              & SpanMatches(load[0].span, e2.expect, ghost))
           | (e3.kind = FillRead & e3.install & e3.span.row = dab.row
              & SpanMatches(load[0].span, e3.expect, ghost))
           "DAB hit on a fill that is stale or gone";
    end;
    undefine load[0];
    load[0].valid := false;
  end;

  winner := Arbitrate();
  DeliverReply();
  RamCycle();

  ClearAccess(next);
  headMoved := false;
  dmaMoved := false;
  switch winner
  case Nobody:
  case WinPort0:
    GrantPort(0, next);
  case WinPort1:
    GrantPort(1, next);
  case WinQueue:
    GrantQueue(next);
    headMoved := true;
  case WinDma:
    GrantDma(next);
    dmaMoved := true;
  end;
  e2 := next;

  -- store queue age and urgency
  if queueCount = 0 then
    undefine queueAge;
  elsif headMoved then
    queueAge := 0;
  elsif queueAge < AgeMax then
    queueAge := queueAge + 1;
  end;
  urgent := urgentNext;

  -- DMA wait counter
  if dmaCount = 0 then
    undefine dmaWait;
  elsif dmaMoved then
    dmaWait := 0;
  elsif dmaWait < DmaWaitMax then
    dmaWait := dmaWait + 1;
  end;
end;

-- new requests land at the clock edge and are seen from the next cycle

procedure Commit(r: Row; w: Word; v: Bit);
begin
  if queueCount = 0 then
    queueAge := 0;
  end;
  queue[queueCount].row := r;
  queue[queueCount].word := w;
  if Watched(r, w) then
    queue[queueCount].data[0] := v;
    queue[queueCount].data[1] := v;
  end;
  queueCount := queueCount + 1;
end;

procedure AcceptDma(b: DmaBeat);
begin
  if dmaCount = 0 then
    dmaWait := 0;
  end;
  dma[dmaCount] := b;
  dmaCount := dmaCount + 1;
end;

rule "idle cycle"
  true
==>
begin
  Cycle();
end;

function Target(r: Row; first: Word; last: Word): boolean;
begin
  return first <= last & (r = WatchRow | first = last);
end;

ruleset r: Row; first: Word; last: Word; dabLoad: boolean do
  rule "port 0 load"
    Target(r, first, last) & (r = WatchRow | first = WatchWord) & !load[0].valid & inflight[0] < 2
  ==>
  begin
    Cycle();
    if !load[0].valid then
      load[0].valid := true;
      load[0].span.row := r;
      load[0].span.first := first;
      load[0].span.last := last;
      load[0].dab := dabLoad;
    end;
  end;
end;

ruleset r: Row; first: Word; last: Word do
  rule "port 1 load"
    first = last & (r = WatchRow | first = WatchWord) & !load[1].valid & inflight[1] < 2
  ==>
  begin
    Cycle();
    if !load[1].valid then
      load[1].valid := true;
      load[1].span.row := r;
      load[1].span.first := first;
      load[1].span.last := last;
      load[1].dab := false;
    end;
  end;
end;

-- E4 commits only into a free entry counted at the start of the cycle
ruleset r: Row; w: Word; v: Bit do
  rule "store commit"
    queueCount < QueueDepth & (Watched(r, w) | v = 0) & (r = WatchRow | w = WatchWord)
  ==>
  begin
    Cycle();
    Commit(r, w, v);
  end;
end;

-- a DMA beat reads its whole row
ruleset r: Row do
  rule "DMA read"
    dmaCount < DmaDepth & dmaInflight < 2
  ==>
  var b: DmaBeat;
  begin
    Cycle();
    undefine b;
    b.kind := DmaRead;
    b.span.row := r;
    b.span.first := 0;
    b.span.last := WordCount - 1;
    if dmaCount < DmaDepth then AcceptDma(b); end;
  end;
end;

ruleset r: Row; w: Word; v: Bit do
  rule "DMA write"
    dmaCount < DmaDepth & (Watched(r, w) | v = 0) & w = WatchWord
  ==>
  var b: DmaBeat;
  begin
    Cycle();
    undefine b;
    b.kind := DmaWrite;
    b.span.row := r;
    b.span.first := w;
    b.span.last := w;
    if Watched(r, w) then
      b.data[0] := v;
      b.data[1] := v;
    end;
    if dmaCount < DmaDepth then AcceptDma(b); end;
  end;
end;

-- partial writes are aimed at the upper half of the watched word
ruleset v: Bit do
  rule "DMA partial write"
    dmaCount < DmaDepth
  ==>
  var b: DmaBeat;
  begin
    Cycle();
    undefine b;
    b.kind := DmaPartial;
    b.span.row := WatchRow;
    b.span.first := WatchWord;
    b.span.last := WatchWord;
    b.half := 1;
    b.data[1] := v;
    if dmaCount < DmaDepth then AcceptDma(b); end;
  end;
end;

startstate
begin
  ram[0] := 0;
  ram[1] := 0;
  ghost := ram;

  for p: Port do
    undefine load[p];
    load[p].valid := false;
    inflight[p] := 0;
  end;

  undefine queue;
  queueCount := 0;
  undefine queueAge;
  urgent := false;

  undefine dma;
  dmaCount := 0;
  undefine dmaWait;
  dmaInflight := 0;

  ClearAccess(e2);
  ClearReply(e3);
  undefine merge;
  merge.valid := false;
  undefine dab;
  dab.state := DabEmpty;
end;

-- properties

invariant "memory matches the ghost when no write is in flight"
  (IsWrite(e2.kind) | merge.valid) | ram = ghost;

invariant "a store drains within its bound"
  queueCount = 0 | queueAge <= StoreWaitLimit;

invariant "DMA waits within its bound"
  dmaCount = 0 | dmaWait <= DmaWaitLimit;

invariant "one RAM access per cycle"
  !(merge.valid & e2.kind != NoAccess);
