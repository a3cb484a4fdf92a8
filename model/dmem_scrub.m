-- data-memory half-banks with their arbiters, core port 0, the store queue,
-- the DMA port, the scrub unit's patrol reads and repairs, and the INIT
-- sweep, one clock edge per rule

-- Every row holds one word. Only the watched word takes values other than
-- zero, bit flips and partial DMA writes, and patrol reads and repairs go
-- to the watched row of each half-bank. Rows and half-banks are symmetric
-- apart from the sweep order, which the watched row leads.

const
  HalfBankCount: 1;
  RowCount: 2;
  QueueDepth: 2;
  DmaPriorityWait: 3;
  DmaWaitLimit: 3;
  DmaWaitMax: 4;
  RepairDmaWait: 1;
  ScrubExpire: 1;
  SweepLimit: 4;
  SweepMax: 4;
  SweepStartLimit: 1;
  SweepStartMax: 2;
  WatchBank: 0;
  WatchRow: 0;

  -- rule switches
  RepairWaitsForDma: true;
  SweepWaitsForLocks: true;

type
  HalfBank: 0..HalfBankCount-1;
  Row: 0..RowCount-1;
  RowCounter: 0..RowCount;
  Half: 0..1;
  Bit: 0..1;
  WordData: array [Half] of Bit;

  -- 0 clean, 1 one flipped bit (CE), 2 two flipped bits (UE)
  Flip: 0..2;

  LoadRequest: record
    valid: boolean;
    bank: HalfBank;
    row: Row;
  end;

  StoreEntry: record
    bank: HalfBank;
    row: Row;
    data: WordData;
  end;

  DmaKind: enum { DmaRead, DmaWrite, DmaPartial };
  DmaBeat: record
    valid: boolean;
    kind: DmaKind;
    bank: HalfBank;
    row: Row;
    data: WordData;
  end;

  -- scrub unit requests: the patrol read and the repair slot
  ScrubRequest: record
    valid: boolean;
    bank: HalfBank;
    row: Row;
    wait: 0..ScrubExpire;
  end;

  -- access granted last cycle, driving the RAM this cycle
  AccessKind: enum { NoAccess, LoadRead, DiscardRead, DmaReadAccess,
                     PatrolRead, StoreWrite, DmaWriteAccess, DmaMerge,
                     RepairRead, SweepWrite };
  Access: record
    kind: AccessKind;
    row: Row;
    data: WordData;
    expect: WordData;
  end;

  -- error report of a DMA or patrol read, in the cycle after the RAM access
  ErrorReport: record
    valid: boolean;
    row: Row;
  end;

  -- write cycle of a locked read-modify-write
  LockedWrite: record
    valid: boolean;
    repair: boolean;
    write: boolean;
    row: Row;
    data: WordData;
  end;

  Winner: enum { Nobody, WinPort, WinQueue, WinDma, WinScrub, WinSweep };

var
  ram: array [HalfBank] of array [Row] of WordData;
  flip: Flip;
  ghost: array [HalfBank] of array [Row] of WordData;

  load: LoadRequest;

  queue: array [0..QueueDepth-1] of StoreEntry;
  queueCount: 0..QueueDepth;
  urgent: boolean;

  dma: DmaBeat;
  dmaWait: 0..DmaWaitMax;

  patrol: ScrubRequest;
  repair: ScrubRequest;

  access: array [HalfBank] of Access;
  report: array [HalfBank] of ErrorReport;
  locked: array [HalfBank] of LockedWrite;

  -- set only within the cycle of the start pulse
  startPulse: boolean;

  pending: array [HalfBank] of boolean;
  running: array [HalfBank] of boolean;
  sweepRow: array [HalfBank] of RowCounter;
  sweepCycles: array [HalfBank] of 0..SweepMax;
  sweepWait: array [HalfBank] of 0..SweepStartMax;
  initOpen: boolean;
  dmaAfterSweep: array [HalfBank] of array [Row] of boolean;

-- helpers

function Watched(h: HalfBank; r: Row): boolean;
begin
  return h = WatchBank & r = WatchRow;
end;

function QueueOverlaps(h: HalfBank; r: Row): boolean;
begin
  return exists i: 0..QueueDepth-1 do
    i < queueCount & queue[i].bank = h & queue[i].row = r
  end;
end;

function OldestIs(h: HalfBank; r: Row): boolean;
begin
  return queueCount > 0 & queue[0].bank = h & queue[0].row = r;
end;

function Locked(h: HalfBank): boolean;
begin
  return access[h].kind = DmaMerge | access[h].kind = RepairRead;
end;

function Sweeping(h: HalfBank): boolean;
begin
  return running[h];
end;

function AnyPending(): boolean;
begin
  return exists h: HalfBank do pending[h] end;
end;

function SweepBusy(): boolean;
begin
  return startPulse | exists h: HalfBank do pending[h] | running[h] end;
end;

function IsWrite(k: AccessKind): boolean;
begin
  return k = StoreWrite | k = DmaWriteAccess | k = SweepWrite;
end;

function WriteInFlight(h: HalfBank; r: Row): boolean;
begin
  return (IsWrite(access[h].kind) | access[h].kind = DmaMerge) & access[h].row = r
       | locked[h].valid & locked[h].row = r;
end;

function Zero(): WordData;
var
  d: WordData;
begin
  d[0] := 0;
  d[1] := 0;
  return d;
end;

-- idle records

procedure ClearAccess(var a: Access);
begin
  undefine a;
  a.kind := NoAccess;
end;

procedure ClearReport(var r: ErrorReport);
begin
  undefine r;
  r.valid := false;
end;

procedure ClearLocked(var l: LockedWrite);
begin
  undefine l;
  l.valid := false;
end;

procedure ClearScrub(var s: ScrubRequest);
begin
  undefine s;
  s.valid := false;
end;

-- repair slot, filled only when empty

procedure FillSlot(h: HalfBank; r: Row);
begin
  if !repair.valid then
    repair.valid := true;
    repair.bank := h;
    repair.row := r;
    repair.wait := 0;
  end;
end;

-- the slot is kept empty from the start pulse until every half-bank has started
procedure DeliverReport(h: HalfBank; hold: boolean);
begin
  if report[h].valid & !hold then
    FillSlot(h, report[h].row);
  end;
  ClearReport(report[h]);
end;

-- RAM cycle of the access granted last cycle

procedure RamCycle(h: HalfBank);
var
  r: Row;
  last: boolean;
begin
  if locked[h].valid then
    assert access[h].kind = NoAccess "RAM access while a lock holds the half-bank";
    r := locked[h].row;
    if locked[h].write then
      if locked[h].repair then
        -- corrected word written back over exactly the value it was read with
        assert locked[h].data = ghost[h][r] "repair undoes a write granted before it";
      end;
      ram[h][r] := locked[h].data;
      if Watched(h, r) then
        flip := 0;
      end;
    end;
    ClearLocked(locked[h]);
  end;

  if access[h].kind != NoAccess then
    r := access[h].row;
  end;
  switch access[h].kind
  case NoAccess, DiscardRead:
  case LoadRead:
    assert ram[h][r] = access[h].expect "load data is not the latest granted write";
  case DmaReadAccess, PatrolRead:
    assert ram[h][r] = access[h].expect "DMA or patrol read data is not the latest granted write";
    if Watched(h, r) & flip = 1 then
      report[h].valid := true;
      report[h].row := r;
    end;
  case StoreWrite, DmaWriteAccess, SweepWrite:
    ram[h][r] := access[h].data;
    if Watched(h, r) then
      flip := 0;
    end;
    if access[h].kind = SweepWrite & r = RowCount - 1 then
      -- the half-bank's sweep has written its last row
      for q: Row do
        assert dmaAfterSweep[h][q] | ram[h][q] = Zero()
          "a row is not zero after the sweep and was not written by DMA after its sweep write";
      end;
      undefine dmaAfterSweep[h];
    end;
  case DmaMerge:
    locked[h].valid := true;
    locked[h].repair := false;
    locked[h].row := r;
    if Watched(h, r) & flip = 2 then
      -- an uncorrectable word is left as it was, so the merge never happened
      locked[h].write := false;
      ghost[h][r] := ram[h][r];
    else
      locked[h].write := true;
      locked[h].data := ram[h][r];
      locked[h].data[1] := access[h].data[1];
      assert locked[h].data = access[h].expect "merge is not based on the latest granted write";
    end;
  case RepairRead:
    assert ram[h][r] = access[h].expect "repair read data is not the latest granted write";
    locked[h].valid := true;
    locked[h].repair := true;
    locked[h].row := r;
    locked[h].write := Watched(h, r) & flip = 1;
    if locked[h].write then
      locked[h].data := ram[h][r];
    end;
  end;
  ClearAccess(access[h]);
end;

-- arbitration of one half-bank

function DmaHere(h: HalfBank): boolean;
begin
  return dma.valid & dma.bank = h;
end;

function DmaDue(h: HalfBank): boolean;
begin
  return DmaHere(h) & dmaWait >= DmaPriorityWait;
end;

function DmaReady(h: HalfBank): boolean;
begin
  return DmaHere(h) & !QueueOverlaps(h, dma.row);
end;

function PatrolHere(h: HalfBank): boolean;
begin
  return patrol.valid & patrol.bank = h & !SweepBusy();
end;

-- a patrol read of the same half-bank goes ahead of the repair
function RepairHere(h: HalfBank): boolean;
begin
  return repair.valid & repair.bank = h & !SweepBusy() & !PatrolHere(h);
end;

function ScrubGrantable(h: HalfBank): boolean;
begin
  if PatrolHere(h) then
    return true;
  elsif RepairHere(h) then
    return !RepairWaitsForDma | !DmaHere(h) | dmaWait <= RepairDmaWait;
  else
    return false;
  end;
end;

function ScrubExpired(h: HalfBank): boolean;
begin
  return PatrolHere(h) & patrol.wait >= ScrubExpire
       | RepairHere(h) & repair.wait >= ScrubExpire;
end;

function PortRequests(h: HalfBank): boolean;
begin
  return load.valid & load.bank = h;
end;

function Arbitrate(h: HalfBank): Winner;
begin
  if Locked(h) then
    return Nobody;
  elsif DmaDue(h) then
    return WinDma;
  elsif Sweeping(h) then
    return WinSweep;
  elsif urgent & queueCount > 0 & queue[0].bank = h then
    return WinQueue;
  elsif ScrubExpired(h) & ScrubGrantable(h) then
    return WinScrub;
  elsif PortRequests(h) then
    return WinPort;
  elsif queueCount > 0 & queue[0].bank = h then
    return WinQueue;
  elsif DmaReady(h) then
    return WinDma;
  elsif ScrubGrantable(h) then
    return WinScrub;
  else
    return Nobody;
  end;
end;

-- grants

procedure GrantPort(h: HalfBank);
var
  r: Row;
begin
  assert load.valid "grant to an idle port";
  r := load.row;
  access[h].row := r;
  if QueueOverlaps(h, r) then
    -- the read overlaps an older queued store, so its data is dropped
    access[h].kind := DiscardRead;
  else
    access[h].kind := LoadRead;
    access[h].expect := ghost[h][r];
    undefine load;
    load.valid := false;
  end;
end;

procedure GrantQueue(h: HalfBank);
var
  s: StoreEntry;
begin
  assert queueCount > 0 & queue[0].bank = h "drain grant to the wrong half-bank";
  s := queue[0];
  for i: 0..QueueDepth-1 do
    if i + 1 < queueCount then
      queue[i] := queue[i + 1];
    end;
  end;
  undefine queue[queueCount - 1];
  queueCount := queueCount - 1;

  assert !Sweeping(h) "store drained into a half-bank that is sweeping";
  access[h].kind := StoreWrite;
  access[h].row := s.row;
  access[h].data := s.data;
  ghost[h][s.row] := s.data;
end;

procedure GrantDma(h: HalfBank);
var
  b: DmaBeat;
  due: boolean;
begin
  assert DmaHere(h) "DMA grant with no beat";
  due := DmaDue(h);
  b := dma;
  undefine dma;
  dma.valid := false;

  access[h].row := b.row;
  switch b.kind
  case DmaRead:
    access[h].kind := DmaReadAccess;
    access[h].expect := ghost[h][b.row];
  case DmaWrite:
    access[h].kind := DmaWriteAccess;
    access[h].data := b.data;
    ghost[h][b.row] := b.data;
  case DmaPartial:
    assert !Sweeping(h) | due "DMA lock outside its due slot during the sweep";
    access[h].kind := DmaMerge;
    access[h].data := b.data;
    ghost[h][b.row][1] := b.data[1];
    access[h].expect := ghost[h][b.row];
  end;
  if b.kind != DmaRead then
    if running[h] & b.row < sweepRow[h] then
      dmaAfterSweep[h][b.row] := true;
    end;
  end;
end;

procedure GrantScrub(h: HalfBank);
begin
  if PatrolHere(h) then
    access[h].kind := PatrolRead;
    access[h].row := patrol.row;
    access[h].expect := ghost[h][patrol.row];
    ClearScrub(patrol);
  else
    assert !startPulse & !initOpen "repair granted between the start pulse and the end of the last sweep";
    access[h].kind := RepairRead;
    access[h].row := repair.row;
    access[h].expect := ghost[h][repair.row];
    ClearScrub(repair);
  end;
end;

procedure GrantSweep(h: HalfBank);
var
  r: Row;
begin
  r := sweepRow[h];
  access[h].kind := SweepWrite;
  access[h].row := r;
  access[h].data := Zero();
  ghost[h][r] := Zero();
  sweepRow[h] := sweepRow[h] + 1;
  if sweepRow[h] = RowCount then
    running[h] := false;
    undefine sweepCycles[h];
  end;
end;

-- one clock edge

procedure Cycle();
var
  winner: array [HalfBank] of Winner;
  go: array [HalfBank] of boolean;
  hold: boolean;
  urgentNext: boolean;
  dmaMoved: boolean;
begin
  -- registered urgency from this cycle's queue and requests
  urgentNext := queueCount = QueueDepth
              | (load.valid & OldestIs(load.bank, load.row))
              | (dma.valid & OldestIs(dma.bank, dma.row));

  -- sweep start of each half-bank, in the first cycle after the pulse in
  -- which it holds no lock
  hold := startPulse | AnyPending();
  for h: HalfBank do
    if SweepWaitsForLocks then
      go[h] := pending[h] & !startPulse & !Locked(h);
    else
      go[h] := pending[h];
    end;
  end;
  for h: HalfBank do
    if go[h] then
      assert !Locked(h) "a lock is in progress when the half-bank starts its sweep";
      pending[h] := false;
      running[h] := true;
      sweepRow[h] := 0;
      sweepCycles[h] := 0;
      undefine sweepWait[h];
    elsif pending[h] & !startPulse & sweepWait[h] < SweepStartMax then
      sweepWait[h] := sweepWait[h] + 1;
    end;
  end;

  for h: HalfBank do
    winner[h] := Arbitrate(h);
  end;
  for h: HalfBank do
    DeliverReport(h, hold);
  end;
  for h: HalfBank do
    RamCycle(h);
  end;

  -- the check of a sweep's last row in RamCycle comes before a restart
  for h: HalfBank do
    if go[h] then
      for r: Row do
        dmaAfterSweep[h][r] := false;
      end;
    end;
  end;

  dmaMoved := false;
  for h: HalfBank do
    switch winner[h]
    case Nobody:
    case WinPort:
      GrantPort(h);
    case WinQueue:
      GrantQueue(h);
    case WinDma:
      GrantDma(h);
      dmaMoved := true;
    case WinScrub:
      GrantScrub(h);
    case WinSweep:
      GrantSweep(h);
    end;
  end;

  urgent := urgentNext;

  -- DMA wait counter, which runs on through a locked cycle
  if !dma.valid then
    undefine dmaWait;
  elsif dmaWait < DmaWaitMax then
    dmaWait := dmaWait + 1;
  end;

  -- scrub expiry
  if patrol.valid & !SweepBusy() & patrol.wait < ScrubExpire then
    patrol.wait := patrol.wait + 1;
  end;
  if repair.valid & !SweepBusy() & repair.wait < ScrubExpire then
    repair.wait := repair.wait + 1;
  end;

  -- sweep length, counted from the half-bank's own start
  for h: HalfBank do
    if running[h] & !pending[h] & sweepCycles[h] < SweepMax then
      sweepCycles[h] := sweepCycles[h] + 1;
    end;
  end;

  -- last sweep ended
  if initOpen & forall h: HalfBank do !pending[h] & sweepRow[h] = RowCount end then
    initOpen := false;
    undefine sweepRow;
  end;
end;

-- new requests land at the clock edge and are seen from the next cycle

procedure AcceptDma(k: DmaKind; h: HalfBank; r: Row; v: Bit);
begin
  if !dma.valid then
    dma.valid := true;
    dma.kind := k;
    dma.bank := h;
    dma.row := r;
    if k != DmaRead then
      dma.data[0] := v;
      dma.data[1] := v;
    end;
    dmaWait := 0;
  end;
end;

rule "idle cycle"
  true
==>
begin
  Cycle();
end;

ruleset h: HalfBank; r: Row do
  rule "load"
    !load.valid
  ==>
  begin
    Cycle();
    if !load.valid then
      load.valid := true;
      load.bank := h;
      load.row := r;
    end;
  end;
end;

-- a store commit or a debug write, which enters the queue on port 0
ruleset h: HalfBank; r: Row; v: Bit do
  rule "store commit"
    queueCount < QueueDepth & (Watched(h, r) | v = 0)
  ==>
  begin
    Cycle();
    queue[queueCount].bank := h;
    queue[queueCount].row := r;
    queue[queueCount].data[0] := v;
    queue[queueCount].data[1] := v;
    queueCount := queueCount + 1;
  end;
end;

-- the port takes a new beat in the cycle after a grant
ruleset h: HalfBank; r: Row do
  rule "DMA read"
    true
  ==>
  begin
    Cycle();
    AcceptDma(DmaRead, h, r, 0);
  end;
end;

ruleset h: HalfBank; r: Row; v: Bit do
  rule "DMA write"
    Watched(h, r) | v = 0
  ==>
  begin
    Cycle();
    AcceptDma(DmaWrite, h, r, v);
  end;
end;

-- partial writes replace the upper half of the word, merged into the rest
ruleset h: HalfBank; v: Bit do
  rule "DMA partial write"
    h = WatchBank | v = 0
  ==>
  begin
    Cycle();
    AcceptDma(DmaPartial, h, WatchRow, v);
  end;
end;

rule "bit flip in the watched word"
  flip < 2
==>
begin
  Cycle();
  flip := flip + 1;
end;

ruleset h: HalfBank do
  rule "patrol read"
    !patrol.valid & !SweepBusy()
  ==>
  begin
    Cycle();
    if !patrol.valid & !SweepBusy() then
      patrol.valid := true;
      patrol.bank := h;
      patrol.row := WatchRow;
      patrol.wait := 0;
    end;
  end;
end;

-- a load or debug read reports its CE when it leaves E4, some cycles after
-- its read, so the slot can take any row at any time
ruleset h: HalfBank do
  rule "load error report"
    !repair.valid
  ==>
  var
    hold: boolean;
  begin
    hold := AnyPending();
    Cycle();
    if !hold then
      FillSlot(h, WatchRow);
    end;
  end;
end;

-- init_start: the INIT write has committed with the store queue empty,
-- also while a sweep runs
rule "INIT"
  queueCount = 0
==>
begin
  startPulse := true;
  for h: HalfBank do
    pending[h] := true;
    sweepWait[h] := 0;
  end;
  Cycle();
  startPulse := false;
  initOpen := true;
  ClearScrub(repair);
end;

startstate
begin
  for h: HalfBank do
    for r: Row do
      ram[h][r] := Zero();
    end;
  end;
  ghost := ram;
  flip := 0;

  undefine load;
  load.valid := false;

  undefine queue;
  queueCount := 0;
  urgent := false;

  undefine dma;
  dma.valid := false;
  undefine dmaWait;

  ClearScrub(patrol);
  ClearScrub(repair);

  for h: HalfBank do
    ClearAccess(access[h]);
    ClearReport(report[h]);
    ClearLocked(locked[h]);
  end;

  startPulse := false;
  for h: HalfBank do
    pending[h] := false;
    running[h] := false;
  end;
  undefine sweepRow;
  undefine sweepCycles;
  undefine sweepWait;
  initOpen := false;
  undefine dmaAfterSweep;
end;

-- properties

invariant "memory matches the ghost when no write is in flight"
  forall h: HalfBank do forall r: Row do
    WriteInFlight(h, r) | ram[h][r] = ghost[h][r]
  end end;

invariant "DMA waits within its bound"
  !dma.valid | dmaWait <= DmaWaitLimit;

invariant "a half-bank sweep ends within its bound"
  forall h: HalfBank do !running[h] | pending[h] | sweepCycles[h] < SweepLimit end;

invariant "every half-bank starts its sweep within its bound"
  forall h: HalfBank do !pending[h] | sweepWait[h] <= SweepStartLimit end;

invariant "one RAM access per cycle"
  forall h: HalfBank do !(locked[h].valid & access[h].kind != NoAccess) end;
