-- grant timing of two half-banks under DMA, locks, the scrub unit and the
-- INIT sweep, without data, one clock edge per rule

-- Core ports and the store queue are folded into one input per half-bank,
-- chosen afresh each cycle: idle, a request above DMA, or an urgent store.

const
  HalfBankCount: 2;
  RowCount: 6;
  DmaPriorityWait: 3;
  DmaWaitLimit: 3;
  DmaWaitMax: 4;
  RepairDmaWait: 1;
  SweepLimit: 12;
  SweepMax: 12;
  SweepStartLimit: 2;
  SweepStartMax: 3;

  -- rule switches
  RepairWaitsForDma: true;
  SweepWaitsForLocks: true;
  PendingLocksDue: true;

type
  HalfBank: 0..HalfBankCount-1;
  RowCounter: 0..RowCount;

  Demand: enum { NoDemand, CoreDemand, UrgentDemand };
  Demands: array [HalfBank] of Demand;
  DmaKind: enum { WholeWords, PartialWords };

  DmaBeat: record
    valid: boolean;
    kind: DmaKind;
    bank: HalfBank;
    overlap: boolean;
  end;

  ScrubRequest: record
    valid: boolean;
    bank: HalfBank;
    expired: boolean;
  end;

  SweepState: enum { SweepIdle, SweepPending, SweepRunning };

  Winner: enum { Nobody, WinCore, WinDma, WinScrub, WinSweep };

  ScrubEvent: enum { NoScrubEvent, PatrolRequest, RepairRequest, Expire };

var
  lock: array [HalfBank] of boolean;

  dma: DmaBeat;
  dmaWait: 0..DmaWaitMax;

  patrol: ScrubRequest;
  repair: ScrubRequest;

  sweep: SweepState;
  sweepRow: array [HalfBank] of RowCounter;
  sweepCycles: array [HalfBank] of 0..SweepMax;
  sweepWait: 0..SweepStartMax;

function Sweeping(h: HalfBank): boolean;
begin
  return sweep = SweepRunning & sweepRow[h] < RowCount;
end;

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
  return DmaHere(h) & !dma.overlap
       & !(PendingLocksDue & sweep = SweepPending & dma.kind = PartialWords);
end;

function PatrolHere(h: HalfBank): boolean;
begin
  return patrol.valid & patrol.bank = h & sweep = SweepIdle;
end;

function RepairHere(h: HalfBank): boolean;
begin
  return repair.valid & repair.bank = h & sweep = SweepIdle & !PatrolHere(h);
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
  return PatrolHere(h) & patrol.expired | RepairHere(h) & repair.expired;
end;

function Arbitrate(h: HalfBank; demand: Demand): Winner;
begin
  if lock[h] then
    return Nobody;
  elsif DmaDue(h) then
    return WinDma;
  elsif Sweeping(h) then
    return WinSweep;
  elsif demand = UrgentDemand then
    return WinCore;
  elsif ScrubExpired(h) & ScrubGrantable(h) then
    return WinScrub;
  elsif demand = CoreDemand then
    return WinCore;
  elsif DmaReady(h) then
    return WinDma;
  elsif ScrubGrantable(h) then
    return WinScrub;
  else
    return Nobody;
  end;
end;

procedure ClearScrub(var s: ScrubRequest);
begin
  undefine s;
  s.valid := false;
end;

procedure Cycle(demand: Demands);
var
  winner: array [HalfBank] of Winner;
  anyLock: boolean;
  dmaMoved: boolean;
begin
  -- sweep start, in the first cycle in which no half-bank holds a lock
  if sweep = SweepPending then
    anyLock := exists h: HalfBank do lock[h] end;
    if !anyLock | !SweepWaitsForLocks then
      assert !anyLock "a lock is in progress when the sweep starts";
      sweep := SweepRunning;
      undefine sweepWait;
      for h: HalfBank do
        sweepRow[h] := 0;
        sweepCycles[h] := 0;
      end;
    elsif sweepWait < SweepStartMax then
      sweepWait := sweepWait + 1;
    end;
  end;

  for h: HalfBank do
    winner[h] := Arbitrate(h, demand[h]);
  end;

  dmaMoved := false;
  for h: HalfBank do
    lock[h] := false;
    switch winner[h]
    case Nobody, WinCore:
    case WinDma:
      assert DmaHere(h) "DMA grant with no beat";
      if dma.kind = PartialWords then
        assert !Sweeping(h) | DmaDue(h) "DMA lock outside its due slot during the sweep";
        lock[h] := true;
      end;
      dmaMoved := true;
    case WinScrub:
      if PatrolHere(h) then
        ClearScrub(patrol);
      else
        assert sweep = SweepIdle "repair granted while a sweep is pending or running";
        lock[h] := true;
        ClearScrub(repair);
      end;
    case WinSweep:
      sweepRow[h] := sweepRow[h] + 1;
    end;
  end;

  -- DMA wait counter, which runs on through a locked cycle
  if dmaMoved then
    undefine dma;
    dma.valid := false;
    undefine dmaWait;
  elsif dma.valid & dmaWait < DmaWaitMax then
    dmaWait := dmaWait + 1;
  end;

  -- sweep progress, ended once every half-bank has written its last row
  if sweep = SweepRunning then
    for h: HalfBank do
      if sweepRow[h] < RowCount & sweepCycles[h] < SweepMax then
        sweepCycles[h] := sweepCycles[h] + 1;
      end;
    end;
    if forall h: HalfBank do sweepRow[h] = RowCount end then
      sweep := SweepIdle;
      undefine sweepRow;
      undefine sweepCycles;
    end;
  end;
end;

-- new requests land at the clock edge, the port taking a new beat in the
-- cycle after a grant; one scrub event or INIT a cycle

ruleset d0: Demand; d1: Demand; beat: boolean; k: DmaKind; b: HalfBank; overlap: boolean do
  rule "cycle with a DMA beat"
    beat | (k = WholeWords & b = 0 & !overlap)
  ==>
  var demand: Demands;
  begin
    demand[0] := d0;
    demand[1] := d1;
    Cycle(demand);
    if beat & !dma.valid then
      dma.valid := true;
      dma.kind := k;
      dma.bank := b;
      dma.overlap := overlap;
      dmaWait := 0;
    end;
  end;
end;

ruleset d0: Demand; d1: Demand; e: ScrubEvent; b: HalfBank do
  rule "cycle with a scrub event"
    e != NoScrubEvent & (e != Expire | b = 0)
  ==>
  var demand: Demands;
  begin
    demand[0] := d0;
    demand[1] := d1;
    Cycle(demand);
    switch e
    case NoScrubEvent:
    case PatrolRequest:
      if !patrol.valid & sweep = SweepIdle then
        patrol.valid := true;
        patrol.bank := b;
        patrol.expired := false;
      end;
    case RepairRequest:
      if !repair.valid then
        repair.valid := true;
        repair.bank := b;
        repair.expired := false;
      end;
    case Expire:
      if patrol.valid then patrol.expired := true; end;
      if repair.valid then repair.expired := true; end;
    end;
  end;
end;

ruleset d0: Demand; d1: Demand do
  rule "cycle with INIT"
    sweep = SweepIdle
  ==>
  var demand: Demands;
  begin
    demand[0] := d0;
    demand[1] := d1;
    Cycle(demand);
    sweep := SweepPending;
    sweepWait := 0;
    ClearScrub(repair);
  end;
end;

startstate
begin
  for h: HalfBank do
    lock[h] := false;
  end;
  undefine dma;
  dma.valid := false;
  undefine dmaWait;
  ClearScrub(patrol);
  ClearScrub(repair);
  sweep := SweepIdle;
  undefine sweepRow;
  undefine sweepCycles;
  undefine sweepWait;
end;

-- properties

invariant "DMA waits within its bound"
  !dma.valid | dmaWait <= DmaWaitLimit;

invariant "the sweep starts within its bound"
  sweep != SweepPending | sweepWait <= SweepStartLimit;

invariant "a half-bank's sweep ends within its bound"
  sweep != SweepRunning | forall h: HalfBank do sweepCycles[h] < SweepLimit end;
