-- grant timing of two half-banks under DMA, locks, the scrub unit and the
-- INIT sweep, one clock edge per rule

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
  SweepStartLimit: 1;
  SweepStartMax: 5;

  -- rule switches
  RepairWaitsForDma: true;
  SweepWaitsForLocks: true;
  PerHalfBankStart: true;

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

  Winner: enum { Nobody, WinCore, WinDma, WinScrub, WinSweep };

  ScrubEvent: enum { NoScrubEvent, PatrolRequest, RepairRequest, Expire };

var
  lock: array [HalfBank] of boolean;

  dma: DmaBeat;
  dmaWait: 0..DmaWaitMax;

  patrol: ScrubRequest;
  repair: ScrubRequest;

  -- set only within the cycle of the start pulse
  startPulse: boolean;

  pending: array [HalfBank] of boolean;
  running: array [HalfBank] of boolean;
  sweepRow: array [HalfBank] of RowCounter;
  sweepCycles: array [HalfBank] of 0..SweepMax;
  sweepWait: array [HalfBank] of 0..SweepStartMax;
  initOpen: boolean;

function SweepBusy(): boolean;
begin
  return startPulse | exists h: HalfBank do pending[h] | running[h] end;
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
  return DmaHere(h) & !dma.overlap;
end;

function PatrolHere(h: HalfBank): boolean;
begin
  return patrol.valid & patrol.bank = h & !SweepBusy();
end;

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
  return PatrolHere(h) & patrol.expired | RepairHere(h) & repair.expired;
end;

function Arbitrate(h: HalfBank; demand: Demand): Winner;
begin
  if lock[h] then
    return Nobody;
  elsif DmaDue(h) then
    return WinDma;
  elsif running[h] then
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
  go: array [HalfBank] of boolean;
  free: boolean;
  dmaMoved: boolean;
begin
  -- sweep start of each half-bank
  free := forall h: HalfBank do !lock[h] end;
  for h: HalfBank do
    if !SweepWaitsForLocks then
      go[h] := pending[h];
    elsif PerHalfBankStart then
      go[h] := pending[h] & !startPulse & !lock[h];
    else
      go[h] := pending[h] & !startPulse & free;
    end;
  end;
  for h: HalfBank do
    if go[h] then
      assert !lock[h] "a lock is in progress when the half-bank starts its sweep";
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
        assert !running[h] | DmaDue(h) "DMA lock outside its due slot during the sweep";
        lock[h] := true;
      end;
      dmaMoved := true;
    case WinScrub:
      if PatrolHere(h) then
        ClearScrub(patrol);
      else
        assert !startPulse & !initOpen "repair granted between the start pulse and the end of the last sweep";
        lock[h] := true;
        ClearScrub(repair);
      end;
    case WinSweep:
      sweepRow[h] := sweepRow[h] + 1;
      if sweepRow[h] = RowCount then
        running[h] := false;
        undefine sweepCycles[h];
      end;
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
      if !patrol.valid & !SweepBusy() then
        patrol.valid := true;
        patrol.bank := b;
        patrol.expired := false;
      end;
    case RepairRequest:
      -- a CE found once every half-bank has started
      if !repair.valid & !exists h: HalfBank do pending[h] end then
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

-- a start pulse, also while a sweep runs, with a DMA beat that has no overlap
ruleset d0: Demand; d1: Demand; beat: boolean; k: DmaKind; b: HalfBank do
  rule "cycle with INIT"
    beat | (k = WholeWords & b = 0)
  ==>
  var demand: Demands;
  begin
    demand[0] := d0;
    demand[1] := d1;
    startPulse := true;
    for h: HalfBank do
      pending[h] := true;
      sweepWait[h] := 0;
    end;
    Cycle(demand);
    startPulse := false;
    initOpen := true;
    ClearScrub(repair);
    if beat & !dma.valid then
      dma.valid := true;
      dma.kind := k;
      dma.bank := b;
      dma.overlap := false;
      dmaWait := 0;
    end;
  end;
end;

startstate
begin
  for h: HalfBank do
    lock[h] := false;
    pending[h] := false;
    running[h] := false;
  end;
  undefine dma;
  dma.valid := false;
  undefine dmaWait;
  ClearScrub(patrol);
  ClearScrub(repair);
  startPulse := false;
  initOpen := false;
  undefine sweepRow;
  undefine sweepCycles;
  undefine sweepWait;
end;

-- properties

invariant "DMA waits within its bound"
  !dma.valid | dmaWait <= DmaWaitLimit;

invariant "every half-bank starts its sweep within its bound"
  forall h: HalfBank do !pending[h] | sweepWait[h] <= SweepStartLimit end;

invariant "a half-bank sweep ends within its bound"
  forall h: HalfBank do !running[h] | pending[h] | sweepCycles[h] < SweepLimit end;
