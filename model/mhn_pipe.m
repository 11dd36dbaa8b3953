-- =============================================================================
-- mhn_pipe.m : directory pipeline model, cycle by cycle
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SET_COUNT  : 2;     -- one way per set
  BANK_COUNT : 2;     -- set s is in bank s mod BANK_COUNT
  LINES_PER_SET : 2;  -- lines 0 and 1 in set 0, lines 2 and 3 in set 1
  LINE_COUNT : SET_COUNT * LINES_PER_SET;
  LOOKUP_COUNT : 2;   -- lookups in flight or parked
  OP_COUNT   : LOOKUP_COUNT + 1;   -- the last one is the back-invalidation clear
  ACK_COUNT  : 1;     -- CompAck table entries
  ACK_TABLE  : true;  -- finished lookups may hand over to the CompAck table
  CORRECTED  : true;  -- a row may need the second D2 pass of a corrected row
  NO_LINE    : LINE_COUNT;

type
  SetIndex : 0 .. SET_COUNT - 1;
  BankIndex : 0 .. BANK_COUNT - 1;
  Line     : 0 .. LINE_COUNT - 1;
  LineOr   : 0 .. LINE_COUNT;
  OpIndex  : 0 .. OP_COUNT - 1;
  OpOr     : 0 .. OP_COUNT;
  AckIndex : 0 .. ACK_COUNT - 1;

  -- Wait is a request for the port, Cancelled an operation cancelled in D1
  -- that the directory sends again, Hold a finished lookup that still locks
  Stage : enum { Idle, Wait, Cancelled, D0, D1, D2, D3, D4, Hold, Parked };

  Kind : enum { Lookup, BinvClear };

  Location : enum { LocNone, LocWay, LocVictim };

  VictimState : enum { VicFree, VicValid, VicDraining };

  Victim : record
    state : VictimState;
    line  : LineOr;
    kept  : OpOr;           -- a freed entry kept for this parked operation
  end;

  Operation : record
    stage    : Stage;
    kind     : Kind;
    line     : Line;
    install  : boolean;     -- new state valid, else INV
    row      : LineOr;      -- row registered in D1
    match    : VictimState; -- victim compare registered for D2
    seen     : Victim;      -- victim state of the last D2 cycle, for the D2 choices
    second   : boolean;     -- on the second D2 pass of a corrected row, or deciding after it
    frees    : boolean;     -- the decision frees the way or the victim entry
    newRow   : LineOr;      -- decided in D3, written in D4
    newVic   : Victim;
    vicEdit  : boolean;
    parks    : boolean;
    location : Location;
    lockWay  : boolean;     -- lock mask registered in D1
    lockVic  : boolean;
    owner    : boolean;     -- started a back-invalidation, until it decides again
    woken    : boolean;     -- a wake event came since the lookup was requested
    keptFor  : OpOr;        -- owner of a clear
  end;

  AckEntry : record
    busy     : boolean;
    line     : Line;
    location : Location;
  end;

var
  ram        : array [SetIndex] of LineOr;
  bankOutput : array [BankIndex] of LineOr;   -- macro output, replaced by the next read of the bank
  victim     : Victim;
  op         : array [OpIndex] of Operation;
  ack        : array [AckIndex] of AckEntry;
  tracked    : array [Line] of boolean;   -- sequential result of every committed operation
  edited     : boolean;   -- the D3 decision of the last cycle changed the victim entry

-- =============================================================================
-- Lines and stages
-- =============================================================================

function SetOf(l: Line): SetIndex;
begin
  return l / LINES_PER_SET;
end;

function BankOf(s: SetIndex): BankIndex;
begin
  return s % BANK_COUNT;
end;

function InFlight(s: Stage): boolean;
begin
  return s = D0 | s = D1 | s = D2 | s = D3 | s = D4;
end;

-- =============================================================================
-- Architecture rules
-- =============================================================================

-- A set is not read while an earlier operation on it is in D0 to D3.
function SameSetStall(): boolean;
begin
  return true;
end;

-- No operation is accepted while an operation of its bank is in D3.
function BankRule(): boolean;
begin
  return true;
end;

-- D3 checks the D2 choices against the victim edit of the operation just
-- ahead and replays the operation when that edit changed the entry.
function SecondChoiceCheck(): boolean;
begin
  return true;
end;

-- The second D2 pass of a corrected row cancels the operation in D1.
-- Without the cancel, D1 and the D0 operation behind it hold for that
-- cycle and the port takes nothing, so the row of the D1 operation must
-- survive the read of the D0 operation.
function SecondPassCancels(): boolean;
begin
  return true;
end;

-- The second D2 pass makes the D2 choices again, with the commit made
-- during the first pass.
function SecondPassChoosesAgain(): boolean;
begin
  return true;
end;

-- The cancelled operation is sent again from D0 two cycles after the
-- cancel, and nothing is accepted in the cycle between.
function CancelWaitsACycle(): boolean;
begin
  return true;
end;

-- The clear keeps the freed entry for the operation that started the back-invalidation.
function ClearKeepsEntry(): boolean;
begin
  return true;
end;

-- A CompAck entry locks the way or victim entry that its tracker held.
function EntryKeepsLock(): boolean;
begin
  return true;
end;

-- The lock drop of a freed CompAck entry wakes parked operations.
function AckDropWakes(): boolean;
begin
  return true;
end;

-- A wake event that comes while a lookup is in the pipeline counts for it.
function WakeReachesLookups(): boolean;
begin
  return true;
end;

-- An operation that frees a way or victim entry wakes parked operations.
function FreeingWakes(): boolean;
begin
  return true;
end;

-- =============================================================================
-- Helpers
-- =============================================================================

-- The D4 write of a set comes before the D0 read of an operation accepted
-- beside it.
function SetStalled(i: OpIndex): boolean;
begin
  return SameSetStall() & exists j: OpIndex do
    j != i & InFlight(op[j].stage) & op[j].stage != D4 & SetOf(op[j].line) = SetOf(op[i].line)
  end;
end;

-- Row of a set with the write due in D4 applied
function RowView(s: SetIndex): LineOr;
var
  row : LineOr;
begin
  row := ram[s];
  for j: OpIndex do
    if op[j].stage = D4 & op[j].kind = Lookup & SetOf(op[j].line) = s then
      row := op[j].newRow;
    end;
  end;
  return row;
end;

-- Locks of finished lookups, of decisions due to write and of CompAck entries
function WayLocked(s: SetIndex; self: OpIndex): boolean;
begin
  return exists j: OpIndex do
           j != self & (op[j].stage = D4 | op[j].stage = Hold)
           & op[j].location = LocWay & SetOf(op[j].line) = s
         end
         | EntryKeepsLock() & exists a: AckIndex do
             ack[a].busy & ack[a].location = LocWay & SetOf(ack[a].line) = s
           end;
end;

function VictimHeld(self: OpIndex): boolean;
begin
  return exists j: OpIndex do
           j != self & (op[j].stage = D4 | op[j].stage = Hold) & op[j].location = LocVictim
         end
         | EntryKeepsLock() & exists a: AckIndex do ack[a].busy & ack[a].location = LocVictim end;
end;

-- An entry matched by an operation in D1 to D3 counts as locked.
function MatchLocks(s: Stage): boolean;
begin
  return s = D1 | s = D2 | s = D3;
end;

function VictimMatched(self: OpIndex): boolean;
begin
  return exists j: OpIndex do
    j != self & MatchLocks(op[j].stage) & op[j].match != VicFree
  end;
end;

function FreeVictim(): Victim;
var
  v : Victim;
begin
  v.state := VicFree;
  v.line := NO_LINE;
  v.kept := OP_COUNT;
  return v;
end;

function ValidVictim(l: LineOr; s: VictimState): Victim;
var
  v : Victim;
begin
  v.state := s;
  v.line := l;
  v.kept := OP_COUNT;
  return v;
end;

function VictimFreeFor(v: Victim; i: OpIndex): boolean;
begin
  return v.state = VicFree & (v.kept = OP_COUNT | v.kept = i);
end;

function Looking(s: Stage): boolean;
begin
  return s = Wait | s = Cancelled | InFlight(s);
end;

procedure WakeParked();
begin
  for j: OpIndex do
    if op[j].stage = Parked & !op[j].owner
       | WakeReachesLookups() & Looking(op[j].stage) & op[j].kind = Lookup then
      op[j].woken := true;
    end;
  end;
end;

-- =============================================================================
-- D3 decision
-- =============================================================================

procedure Choose(i: OpIndex; v: Victim; row: LineOr; hitV: boolean);
var
  l         : Line;
  s         : SetIndex;
  wayLocked : boolean;
  vicLocked : boolean;
begin
  l := op[i].line;
  s := SetOf(l);
  wayLocked := op[i].lockWay | WayLocked(s, i);
  vicLocked := op[i].lockVic | VictimHeld(i) | VictimMatched(i);

  if hitV & v.state = VicDraining then
    op[i].parks := true;
    return;
  end;

  if !op[i].install then
    if row = l then
      op[i].newRow := NO_LINE;
      -- refill from the victim directory
      if v.state = VicValid & SetOf(v.line) = s & !vicLocked then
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
    elsif !wayLocked then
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
  elsif !wayLocked & VictimFreeFor(v, i) then
    op[i].newRow := l;
    op[i].newVic := ValidVictim(row, VicValid);
    op[i].vicEdit := true;
    op[i].location := LocWay;
  elsif wayLocked & VictimFreeFor(v, i) then
    op[i].newVic := ValidVictim(l, VicValid);
    op[i].vicEdit := true;
    op[i].location := LocVictim;
  elsif v.state = VicValid & !vicLocked then
    op[i].newVic := ValidVictim(v.line, VicDraining);
    op[i].vicEdit := true;
    op[i].parks := true;
    op[i].owner := true;
  else
    op[i].parks := true;
  end;
end;

-- The decision of a lookup reads or writes the victim entry.
function UsesVictim(i: OpIndex): boolean;
begin
  return op[i].vicEdit | op[i].location = LocVictim;
end;

procedure Decide(i: OpIndex);
var
  l    : Line;
  s    : SetIndex;
  v    : Victim;
  row  : LineOr;
  hitV : boolean;
  kept : boolean;
begin
  l := op[i].line;
  s := SetOf(l);
  kept := op[i].owner;
  row := op[i].row;

  assert row = ram[s] "decision on a stale row";
  assert !exists j: OpIndex do j != i & op[j].stage = D4 & SetOf(op[j].line) = s end
    "decision with a write of its own set still pending";

  op[i].newRow := row;
  op[i].vicEdit := false;
  op[i].parks := false;
  op[i].owner := false;
  op[i].location := LocNone;

  if op[i].kind = BinvClear then
    -- the clear names its entry, so it decides on the stored state
    v := victim;
    assert v.state = VicDraining & v.line = l "clear of an entry that is not draining";
    op[i].newVic := FreeVictim();
    if ClearKeepsEntry() then
      op[i].newVic.kept := op[i].keptFor;
    end;
    op[i].vicEdit := true;
    return;
  end;

  -- a lookup decides on the choices of its last D2 cycle
  v := op[i].seen;
  op[i].newVic := v;
  hitV := v.state != VicFree & v.line = l;
  assert hitV = (op[i].match != VicFree) "stale victim match";

  Choose(i, v, row, hitV);
  assert !(kept & op[i].parks) "owner parked again after its back-invalidation";

  -- an owner gives up the kept entry once it has decided
  if op[i].newVic.state = VicFree & op[i].newVic.kept = i then
    op[i].newVic.kept := OP_COUNT;
    op[i].vicEdit := true;
  end;
end;

-- Keep only what a parked or holding tracker still owns.
procedure Retire(i: OpIndex);
var
  parks    : boolean;
  location : Location;
  owner    : boolean;
  woken    : boolean;
begin
  parks := op[i].parks;
  location := op[i].location;
  owner := op[i].owner;
  woken := op[i].woken;
  undefine op[i].row;
  undefine op[i].match;
  undefine op[i].seen;
  undefine op[i].second;
  undefine op[i].frees;
  undefine op[i].newRow;
  undefine op[i].newVic;
  undefine op[i].vicEdit;
  undefine op[i].parks;
  undefine op[i].lockWay;
  undefine op[i].lockVic;
  undefine op[i].owner;
  undefine op[i].woken;
  if parks then
    op[i].stage := Parked;
    op[i].location := LocNone;
    op[i].owner := owner;
    -- an owner waits for its own clear
    op[i].woken := woken & !owner;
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

-- Send an operation back to the port, as a replay ahead of new lookups.
procedure Resend(i: OpIndex; s: Stage);
var
  owner : boolean;
  woken : boolean;
begin
  owner := op[i].owner;
  woken := op[i].woken;
  undefine op[i].row;
  undefine op[i].match;
  undefine op[i].seen;
  undefine op[i].second;
  undefine op[i].frees;
  undefine op[i].newRow;
  undefine op[i].newVic;
  undefine op[i].vicEdit;
  undefine op[i].parks;
  undefine op[i].lockWay;
  undefine op[i].lockVic;
  op[i].stage := s;
  op[i].location := LocNone;
  op[i].owner := owner;
  op[i].woken := woken;
end;

-- =============================================================================
-- D3 commit of the victim entry
-- =============================================================================

procedure CommitVictim(i: OpIndex);
var
  l : Line;
begin
  l := op[i].line;
  op[i].frees := op[i].vicEdit & victim.state = VicValid & op[i].newVic.state = VicFree
                 | op[i].kind = Lookup & op[i].row != NO_LINE & op[i].newRow = NO_LINE;
  if op[i].vicEdit then
    victim := op[i].newVic;
  end;
  if op[i].kind = BinvClear then
    tracked[l] := false;
  elsif !op[i].parks then
    tracked[l] := op[i].install;
  end;
end;

-- =============================================================================
-- D4 write
-- =============================================================================

procedure Commit(i: OpIndex);
var
  frees : boolean;
  owner : OpOr;
begin
  frees := op[i].frees;
  ram[SetOf(op[i].line)] := op[i].newRow;
  if op[i].kind = BinvClear then
    owner := op[i].keptFor;
    undefine op[i];
    op[i].stage := Idle;
    if owner != OP_COUNT then
      op[owner].woken := true;
    end;
    WakeParked();
  else
    Retire(i);
    if FreeingWakes() & frees then
      WakeParked();
    end;
  end;
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- The port is closed while a cancelled operation waits to be sent again,
-- and from the second D2 pass of a corrected row until its decision.
function PortOpen(): boolean;
begin
  return !exists j: OpIndex do
    op[j].stage = Cancelled | (op[j].stage = D2 | op[j].stage = D3) & op[j].second
  end;
end;

-- An operation of the bank in D3 writes in the D0 cycle of one accepted now.
function Accepted(r: OpIndex): boolean;
begin
  return op[r].stage = Wait & !SetStalled(r) & PortOpen()
         & !(BankRule() & exists j: OpIndex do
               op[j].stage = D3 & BankOf(SetOf(op[j].line)) = BankOf(SetOf(op[r].line))
             end);
end;

-- Every stage works from the state at the start of the cycle. The victim
-- edit of D3, the row write of D4 and the macro output of a D0 read take
-- effect at the end of it, and D1 takes its row from the macro output.
-- A rule instance names the lookup that is accepted (OP_COUNT for none) and
-- whether the operation on its first D2 pass needs a second one.
ruleset r: OpOr; c: boolean do
  rule "clock"
    (r = OP_COUNT | Accepted(r) & !(c & !SecondPassCancels()))
    & (!c | CORRECTED & exists j: OpIndex do op[j].stage = D2 & !op[j].second end)
  ==>
  var
    writer  : OpOr;
    edit    : boolean;
    replay  : boolean;
    owner   : boolean;
    held    : boolean;   -- D1 kept without the cancel, and D0 behind it
    before  : array [OpIndex] of Stage;
  begin
    writer := OP_COUNT;
    edit := false;
    for j: OpIndex do
      before[j] := op[j].stage;
      if op[j].stage = D4 then
        assert writer = OP_COUNT "two writes due in one cycle";
        writer := j;
      end;
    end;

    -- D1 row from the macro output, victim compare and lock masks
    for j: OpIndex do
      if before[j] = D1 then
        op[j].row := bankOutput[BankOf(SetOf(op[j].line))];
        if victim.line = op[j].line then
          op[j].match := victim.state;
        else
          op[j].match := VicFree;
        end;
        op[j].lockWay := WayLocked(SetOf(op[j].line), j);
        op[j].lockVic := VictimHeld(j);
      end;
    end;

    -- D0 read, seen at the macro output from the next cycle. A held D0
    -- operation reads again.
    for j: OpIndex do
      if before[j] = D0 then
        assert writer = OP_COUNT | BankOf(SetOf(op[writer].line)) != BankOf(SetOf(op[j].line))
          "read and write in one bank in one cycle";
        bankOutput[BankOf(SetOf(op[j].line))] := ram[SetOf(op[j].line)];
      end;
    end;

    -- D2 choices, from the victim state before this cycle's D3 edit. The
    -- edit of the last cycle drops the match when the entry now holds
    -- another line. A second pass drops it again and chooses again.
    for j: OpIndex do
      if before[j] = D2 then
        if op[j].match != VicFree & !(victim.state != VicFree & victim.line = op[j].line) then
          op[j].match := VicFree;
        end;
        if !op[j].second | SecondPassChoosesAgain() then
          op[j].seen := victim;
        end;
      end;
    end;

    -- D3 decision and victim edit
    for j: OpIndex do
      if before[j] = D3 then
        owner := op[j].owner;
        Decide(j);
        replay := SecondChoiceCheck() & edited & op[j].kind = Lookup & UsesVictim(j);
        if replay then
          op[j].owner := owner;
          Resend(j, Wait);
        else
          CommitVictim(j);
          edit := op[j].vicEdit;
        end;
      end;
    end;

    -- D4 write
    if writer != OP_COUNT then
      Commit(writer);
    end;

    -- advance, or keep a corrected row in D2 and cancel the operation in D1
    held := c & !SecondPassCancels() & exists j: OpIndex do before[j] = D1 end;
    for j: OpIndex do
      switch before[j]
        case D3:
          if op[j].stage = D3 then
            op[j].stage := D4;
            op[j].second := false;
          end;
        case D2:
          if c & !op[j].second then
            op[j].second := true;
          else
            op[j].stage := D3;
          end;
        case D1:
          if !c then
            op[j].stage := D2;
            op[j].second := false;
          elsif SecondPassCancels() then
            if CancelWaitsACycle() then
              Resend(j, Cancelled);
            else
              Resend(j, D0);
            end;
          end;
        case D0:
          if !held then
            op[j].stage := D1;
          end;
        case Cancelled:
          op[j].stage := D0;
      end;
    end;
    if r != OP_COUNT then
      op[r].stage := D0;
      op[r].second := false;
    end;
    edited := edit;

    -- only a D1 operation reads a macro output
    for b: BankIndex do
      if !exists j: OpIndex do op[j].stage = D1 & BankOf(SetOf(op[j].line)) = b end then
        undefine bankOutput[b];
      end;
    end;
  end;
end;

-- =============================================================================
-- Environment
-- =============================================================================

function LineBusy(l: Line): boolean;
begin
  return exists j: OpIndex do op[j].stage != Idle & op[j].line = l end
         | exists a: AckIndex do ack[a].busy & ack[a].line = l end
         | victim.state = VicDraining & victim.line = l;
end;

procedure NewOperation(i: OpIndex; k: Kind; l: Line; b: boolean);
begin
  undefine op[i];
  op[i].stage := Wait;
  op[i].kind := k;
  op[i].line := l;
  op[i].install := b;
  op[i].location := LocNone;
  op[i].owner := false;
  op[i].woken := false;
end;

ruleset i: OpIndex; l: Line; b: boolean do
  rule "issue lookup"
    i < LOOKUP_COUNT & op[i].stage = Idle & !LineBusy(l)
  ==>
  begin
    NewOperation(i, Lookup, l, b);
  end;
end;

ruleset i: OpIndex do
  rule "back-invalidation done"
    i = LOOKUP_COUNT & op[i].stage = Idle & victim.state = VicDraining
  ==>
  var
    owner : OpOr;
  begin
    owner := OP_COUNT;
    -- the owner is known from the start, and may still be in D4
    for j: OpIndex do
      if (op[j].stage = Parked | op[j].stage = D4 & op[j].parks) & op[j].owner then owner := j; end;
    end;
    NewOperation(i, BinvClear, victim.line, false);
    op[i].keptFor := owner;
  end;

  rule "tracker releases its line"
    op[i].stage = Hold
  ==>
  begin
    undefine op[i];
    op[i].stage := Idle;
    WakeParked();
  end;

  rule "parked lookup replays"
    op[i].stage = Parked & op[i].woken
  ==>
  begin
    op[i].stage := Wait;
    op[i].location := LocNone;
    op[i].woken := false;
  end;
end;

ruleset i: OpIndex; a: AckIndex do
  rule "tracker hands over to a CompAck entry"
    ACK_TABLE & op[i].stage = Hold & !ack[a].busy
  ==>
  begin
    ack[a].busy := true;
    ack[a].line := op[i].line;
    ack[a].location := op[i].location;
    undefine op[i];
    op[i].stage := Idle;
  end;
end;

ruleset a: AckIndex do
  rule "CompAck received"
    ack[a].busy
  ==>
  begin
    undefine ack[a];
    ack[a].busy := false;
    if AckDropWakes() then
      WakeParked();
    end;
  end;
end;

startstate
begin
  for s: SetIndex do ram[s] := NO_LINE; end;
  undefine bankOutput;
  victim := FreeVictim();
  for i: OpIndex do
    undefine op[i];
    op[i].stage := Idle;
  end;
  for a: AckIndex do
    undefine ack[a];
    ack[a].busy := false;
  end;
  for l: Line do tracked[l] := false; end;
  edited := false;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "no line held twice"
  forall s: SetIndex do
    !(RowView(s) != NO_LINE & victim.state != VicFree & victim.line = RowView(s))
  end;

invariant "victim entries hold lines"
  (victim.state = VicFree) = (victim.line = NO_LINE);

invariant "no line lost or duplicated"
  forall l: Line do
    tracked[l] = (RowView(SetOf(l)) = l | victim.state != VicFree & victim.line = l)
  end;

invariant "lock locations hold their lines"
  forall i: OpIndex do
    op[i].stage = Hold
    -> (op[i].location = LocWay -> ram[SetOf(op[i].line)] = op[i].line)
       & (op[i].location = LocVictim -> victim.state = VicValid & victim.line = op[i].line)
  end
  & forall a: AckIndex do
      ack[a].busy
      -> (ack[a].location = LocWay -> RowView(SetOf(ack[a].line)) = ack[a].line)
         & (ack[a].location = LocVictim -> victim.state = VicValid & victim.line = ack[a].line)
    end;

-- Something that will raise a wake event exists for every parked operation.
invariant "parked operations are woken"
  forall i: OpIndex do
    op[i].stage = Parked & !op[i].woken
    -> victim.state = VicDraining
       | exists j: OpIndex do op[j].stage != Idle & op[j].kind = BinvClear end
       | !op[i].owner
         & (exists j: OpIndex do
              j != i
              & (op[j].stage = Hold | Looking(op[j].stage)
                 | op[j].stage = Parked & op[j].woken)
            end
            | exists a: AckIndex do ack[a].busy end)
  end;

invariant "one operation per stage"
  forall i: OpIndex do
    forall j: OpIndex do
      i = j | !InFlight(op[i].stage) | op[i].stage != op[j].stage
    end
  end;
