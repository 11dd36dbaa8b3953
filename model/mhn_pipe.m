-- =============================================================================
-- mhn_pipe.m : directory pipeline model, cycle by cycle
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SET_COUNT  : 2;     -- one way per set
  LINE_COUNT : 4;     -- lines 0 and 1 in set 0, lines 2 and 3 in set 1
  OP_COUNT   : 3;     -- operations in flight, a back-invalidation clear included
  NO_LINE    : LINE_COUNT;

type
  SetIndex : 0 .. SET_COUNT - 1;
  Line     : 0 .. LINE_COUNT - 1;
  LineOr   : 0 .. LINE_COUNT;
  OpIndex  : 0 .. OP_COUNT - 1;
  OpOr     : 0 .. OP_COUNT;

  -- Wait is a request for the port, Hold a finished lookup that still locks
  Stage : enum { Idle, Wait, D0, D1, D2, D3, D4, Hold, Parked };

  Kind : enum { Lookup, BinvClear };

  Location : enum { LocNone, LocWay, LocVictim };

  VictimState : enum { VicFree, VicValid, VicDraining };

  Victim : record
    state : VictimState;
    line  : LineOr;
  end;

  Operation : record
    stage    : Stage;
    kind     : Kind;
    line     : Line;
    install  : boolean;     -- new state valid, else INV
    row      : LineOr;      -- row registered in D1
    match    : VictimState; -- victim compare registered for D2
    newRow   : LineOr;      -- decided in D3, written in D4
    newVic   : Victim;
    vicEdit  : boolean;
    parks    : boolean;
    location : Location;
  end;

var
  ram     : array [SetIndex] of LineOr;
  victim  : Victim;
  op      : array [OpIndex] of Operation;
  tracked : array [Line] of boolean;   -- sequential result of every committed operation

-- =============================================================================
-- Helpers
-- =============================================================================

function SetOf(l: Line): SetIndex;
begin
  if l < 2 then return 0; end;
  return 1;
end;

function InFlight(s: Stage): boolean;
begin
  return s = D0 | s = D1 | s = D2 | s = D3 | s = D4;
end;

-- =============================================================================
-- Architecture rules
-- =============================================================================

-- A read of set S waits while an earlier operation on S is between read and write.
function SameSetStall(): boolean;
begin
  return true;
end;

-- D3 sees the victim edits of earlier operations that have not yet written.
function PendingEditsVisible(): boolean;
begin
  return true;
end;

function SetStalled(i: OpIndex): boolean;
begin
  return SameSetStall() & exists j: OpIndex do
    j != i & InFlight(op[j].stage) & SetOf(op[j].line) = SetOf(op[i].line)
  end;
end;

-- Victim state as D3 sees it, with the edits of earlier operations not yet written.
function VictimView(): Victim;
var
  v : Victim;
begin
  v := victim;
  for j: OpIndex do
    if PendingEditsVisible() & op[j].stage = D4 & op[j].vicEdit then
      v := op[j].newVic;
    end;
  end;
  return v;
end;

function WayLocked(s: SetIndex; self: OpIndex): boolean;
begin
  return exists j: OpIndex do
    j != self & (op[j].stage = D4 | op[j].stage = Hold)
    & op[j].location = LocWay & SetOf(op[j].line) = s
  end;
end;

-- An entry matched by an operation in D1 to D3 counts as locked.
function MatchLocks(s: Stage): boolean;
begin
  return s = D1 | s = D2 | s = D3;
end;

function VictimLocked(self: OpIndex): boolean;
begin
  return exists j: OpIndex do
    j != self
    & ((op[j].stage = D4 | op[j].stage = Hold) & op[j].location = LocVictim
       | MatchLocks(op[j].stage) & op[j].match != VicFree)
  end;
end;

function FreeVictim(): Victim;
var
  v : Victim;
begin
  v.state := VicFree;
  v.line := NO_LINE;
  return v;
end;

function ValidVictim(l: LineOr; s: VictimState): Victim;
var
  v : Victim;
begin
  v.state := s;
  v.line := l;
  return v;
end;

procedure AssertNoPendingClaim(i: OpIndex);
begin
  assert !exists j: OpIndex do
    j != i & op[j].stage = D4 & op[j].vicEdit & op[j].newVic.state != VicFree
  end "two operations claim one victim entry";
end;

-- =============================================================================
-- D3 decision
-- =============================================================================

procedure Decide(i: OpIndex);
var
  l    : Line;
  s    : SetIndex;
  v    : Victim;
  row  : LineOr;
  hitV : boolean;
begin
  l := op[i].line;
  s := SetOf(l);
  v := VictimView();
  row := op[i].row;

  assert row = ram[s] "decision on a stale row";
  assert !exists j: OpIndex do j != i & op[j].stage = D4 & SetOf(op[j].line) = s end
    "decision with a write of its own set still pending";

  hitV := v.state != VicFree & v.line = l;
  assert hitV = (op[i].match != VicFree) | op[i].kind = BinvClear "decision on a stale victim match";

  op[i].newRow := row;
  op[i].newVic := v;
  op[i].vicEdit := false;
  op[i].parks := false;
  op[i].location := LocNone;

  if op[i].kind = BinvClear then
    assert v.state = VicDraining & v.line = l "clear of an entry that is not draining";
    op[i].newVic := FreeVictim();
    op[i].vicEdit := true;
    return;
  end;

  if hitV & v.state = VicDraining then
    op[i].parks := true;
    return;
  end;

  if !op[i].install then
    if row = l then
      op[i].newRow := NO_LINE;
      -- refill from the victim directory
      if v.state = VicValid & SetOf(v.line) = s & !VictimLocked(i) then
        op[i].newRow := v.line;
        op[i].newVic := FreeVictim();
        op[i].vicEdit := true;
      end;
    elsif hitV then
      op[i].newVic := FreeVictim();
      op[i].vicEdit := true;
    end;
    return;
  end;

  if row = l then
    op[i].location := LocWay;
  elsif hitV then
    if row = NO_LINE then
      op[i].newRow := l;
      op[i].newVic := FreeVictim();
      op[i].vicEdit := true;
      op[i].location := LocWay;
    elsif !WayLocked(s, i) then
      op[i].newRow := l;
      op[i].newVic := ValidVictim(row, VicValid);
      op[i].vicEdit := true;
      op[i].location := LocWay;
    else
      op[i].location := LocVictim;
    end;
  elsif row = NO_LINE then
    op[i].newRow := l;
    op[i].location := LocWay;
  elsif !WayLocked(s, i) & v.state = VicFree then
    AssertNoPendingClaim(i);
    op[i].newRow := l;
    op[i].newVic := ValidVictim(row, VicValid);
    op[i].vicEdit := true;
    op[i].location := LocWay;
  elsif WayLocked(s, i) & v.state = VicFree then
    AssertNoPendingClaim(i);
    op[i].newVic := ValidVictim(l, VicValid);
    op[i].vicEdit := true;
    op[i].location := LocVictim;
  elsif v.state = VicValid & !VictimLocked(i) then
    op[i].newVic := ValidVictim(v.line, VicDraining);
    op[i].vicEdit := true;
    op[i].parks := true;
  else
    op[i].parks := true;
  end;
end;

-- Keep only what a parked or holding tracker still owns.
procedure Retire(i: OpIndex);
var
  parks    : boolean;
  location : Location;
begin
  parks := op[i].parks;
  location := op[i].location;
  undefine op[i].row;
  undefine op[i].match;
  undefine op[i].newRow;
  undefine op[i].newVic;
  undefine op[i].vicEdit;
  undefine op[i].parks;
  if parks then
    op[i].stage := Parked;
    op[i].location := LocNone;
  else
    op[i].stage := Hold;
    op[i].location := location;
  end;
  -- a tracker that freed its line holds no location, so it locks nothing
  if !parks & !op[i].install then
    undefine op[i];
    op[i].stage := Idle;
  end;
end;

-- =============================================================================
-- D4 write
-- =============================================================================

procedure Commit(i: OpIndex);
var
  l : Line;
begin
  l := op[i].line;
  ram[SetOf(l)] := op[i].newRow;
  if op[i].vicEdit then
    victim := op[i].newVic;
  end;
  if op[i].kind = BinvClear then
    tracked[l] := false;
    undefine op[i];
    op[i].stage := Idle;
  else
    if !op[i].parks then
      tracked[l] := op[i].install;
    end;
    Retire(i);
  end;
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- Every stage works from the state at the start of the cycle, and the row
-- write and its victim edits take effect at the end of it.
ruleset r: OpOr do
  rule "clock"
    r = OP_COUNT
    | op[r].stage = Wait & !SetStalled(r) & !exists j: OpIndex do op[j].stage = D4 end
  ==>
  var
    writer : OpOr;
    before : array [OpIndex] of Stage;
  begin
    writer := OP_COUNT;
    for j: OpIndex do
      before[j] := op[j].stage;
      if op[j].stage = D4 then
        assert writer = OP_COUNT "two writes due in one cycle";
        writer := j;
      end;
    end;

    -- D1 victim compare and D3 decision
    for j: OpIndex do
      if before[j] = D0 then
        if victim.line = op[j].line then
          op[j].match := victim.state;
        else
          op[j].match := VicFree;
        end;
        op[j].stage := D1;
      end;
    end;
    for j: OpIndex do
      if before[j] = D3 then
        Decide(j);
      end;
    end;

    -- D4 write
    if writer != OP_COUNT then
      Commit(writer);
    end;

    -- advance
    for j: OpIndex do
      switch before[j]
        case D3:
          op[j].stage := D4;
        case D2:
          op[j].stage := D3;
        case D1:
          op[j].stage := D2;
      end;
    end;
    if r != OP_COUNT then
      op[r].stage := D0;
      op[r].row := ram[SetOf(op[r].line)];
    end;
  end;
end;

-- =============================================================================
-- Environment
-- =============================================================================

ruleset i: OpIndex; l: Line; b: boolean do
  rule "issue lookup"
    op[i].stage = Idle
    & !exists j: OpIndex do op[j].stage != Idle & op[j].line = l end
    & !(victim.state = VicDraining & victim.line = l)
  ==>
  begin
    undefine op[i];
    op[i].stage := Wait;
    op[i].kind := Lookup;
    op[i].line := l;
    op[i].install := b;
    op[i].location := LocNone;
  end;
end;

ruleset i: OpIndex do
  rule "back-invalidation done"
    op[i].stage = Idle & victim.state = VicDraining
    & !exists j: OpIndex do op[j].stage != Idle & op[j].kind = BinvClear end
  ==>
  begin
    undefine op[i];
    op[i].stage := Wait;
    op[i].kind := BinvClear;
    op[i].line := victim.line;
    op[i].install := false;
    op[i].location := LocNone;
  end;

  rule "tracker releases its line"
    op[i].stage = Hold
  ==>
  begin
    undefine op[i];
    op[i].stage := Idle;
  end;

  rule "parked lookup replays"
    op[i].stage = Parked
  ==>
  begin
    op[i].stage := Wait;
    op[i].location := LocNone;
  end;
end;

startstate
begin
  for s: SetIndex do ram[s] := NO_LINE; end;
  victim := FreeVictim();
  for i: OpIndex do
    undefine op[i];
    op[i].stage := Idle;
  end;
  for l: Line do tracked[l] := false; end;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "no line held twice"
  forall s: SetIndex do
    !(ram[s] != NO_LINE & victim.state != VicFree & victim.line = ram[s])
  end;

invariant "victim entries hold lines"
  (victim.state = VicFree) = (victim.line = NO_LINE);

invariant "no line lost or duplicated"
  forall l: Line do
    tracked[l] = (ram[SetOf(l)] = l | victim.state != VicFree & victim.line = l)
  end;
