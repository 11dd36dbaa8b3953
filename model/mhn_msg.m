-- =============================================================================
-- mhn_msg.m : message-level coherence model of the home node
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  CORE_COUNT    : 3;   -- caching cores 0 to 2
  IO_NODE       : 3;   -- one I/O requester
  HOME_NODE     : 4;
  LINE_COUNT    : 2;  -- both lines map to the single set
  TRACKER_COUNT : 2;
  NET_SIZE      : 8;   -- messages in flight, all channels together
  REQUEST_LIMIT : 3;   -- requests outstanding across all requesters
  ACK_COUNT     : 1;   -- CompAck table entries

  -- request mix of this configuration
  CORE_UPGRADES : true;   -- CleanUnique and MakeUnique
  MAKE_UNIQUE   : true;   -- MakeUnique among the upgrades
  CORE_EVICTIONS : true;  -- Evict and WriteBackFull
  CORE_ATOMICS  : true;
  IO_REQUESTS   : true;
  VICTIM_TOGGLE : true;   -- software may clear and set the victim enable bit
  VICTIM_RESET  : true;   -- victim enable value after reset
  ACK_TABLE     : true;   -- reads hand over to the CompAck table
  COMPLETION    : true;   -- check that every request completes
  SHARER_POINTERS : 1;    -- 2 adds SH2 before COARSE
  PURGE         : false;  -- the offline core drops lines, goes offline and is purged
  OFFLINE_CORE  : 2;
  LINE_USERS    : 3;      -- cores 0 to LINE_USERS - 1 use line 0
  SILENT_DROPS  : true;   -- the offline core may drop clean lines before it goes offline
  ANY_CORE_DROPS : false; -- every core may drop clean lines without an Evict
  UPGRADE_AFTER_DROP : false; -- a core that dropped its copy may send CleanUnique from I
  OTHER_LINES_CLEAN : false; -- lines above 0 are read with ReadUnique only, never written or dropped

  -- stashing, off unless a configuration sets it
  STASH_WRITES  : false;  -- WriteUniqueFullStash and WriteUniquePtlStash from the I/O requester
  STASH_ONCE_IO : false;  -- StashOnceUnique and StashOnceShared from the I/O requester
  STASH_ONCE_CORE : false; -- StashOnceUnique and StashOnceShared from cores other than the target
  STASH_TARGET  : 0;      -- target core of every stash request
  STASH_SELF    : false;  -- the target may send StashOnce naming itself
  STASH_TOGGLE  : false;  -- software may clear and set the stash enable bit
  STASH_RESET   : true;   -- stash enable value after reset

type
  Core      : 0 .. CORE_COUNT - 1;
  Requester : 0 .. IO_NODE;
  Node      : 0 .. HOME_NODE;
  Line      : 0 .. LINE_COUNT - 1;
  Tracker   : 0 .. TRACKER_COUNT - 1;
  TrackerOr : 0 .. TRACKER_COUNT;        -- TRACKER_COUNT means none
  AckIndex  : 0 .. ACK_COUNT - 1;
  AckOr     : 0 .. ACK_COUNT;            -- ACK_COUNT means none
  Group     : 0 .. 1;                    -- coarse groups {0, 1} and {2}
  NetIndex  : 0 .. NET_SIZE - 1;
  NetCount  : 0 .. NET_SIZE;
  Count     : 0 .. 7;

-- =============================================================================
-- Messages
-- =============================================================================

  Opcode : enum {
    ReadShared, ReadUnique, CleanUnique, MakeUnique, Evict, WriteBackFull,
    ReadOnce, WriteUniqueFull, WriteUniquePtl, AtomicLoad,
    WriteUniqueFullStash, WriteUniquePtlStash, StashOnceUnique, StashOnceShared
  };

  MsgType : enum {
    -- REQ
    Request,
    -- SNP
    SnpOnce, SnpUnique, SnpInvalidate, SnpSharedFwd, SnpUniqueFwd, SnpStash,
    -- RSP from home
    Comp, CompDBIDResp, DBIDResp, RetryAck, CreditGrant,
    -- RSP to home
    CompAck, SnpResp, SnpRespFwded, StashAccept, StashDecline,
    -- DAT
    CompData, SnpRespData, SnpRespDataFwded, CopyBackWrData, NonCopyBackWrData
  };

  -- requester transaction slot, stands for the TxnID (SlotStash for the
  -- TxnID that a stash target chose in its accept)
  Slot      : enum { SlotRequest, SlotEviction, SlotStash };
  CacheState: enum { CacheI, CacheS, CacheE, CacheM };
  WbMark    : enum { WbInvalid, WbClean, WbDirty };

  Message : record
    kind     : MsgType;
    source   : Node;
    target   : Node;
    line     : Line;
    opcode   : Opcode;
    slot     : Slot;
    tracker  : Tracker;     -- DBID, or snoop transaction of a tracker
    toAck    : boolean;     -- DBID names CompAck entry ackEntry instead
    ackEntry : AckIndex;
    fromBinv : boolean;     -- snoop transaction of the back-invalidation slot
    credit   : boolean;
    forward  : Core;        -- requester of a forwarding snoop, stash target of a request
    state    : CacheState;  -- granted state of CompData, final state of SnpResp
    mark     : WbMark;      -- CopyBackWrData marking, SnpRespData dirty flag
    fresh    : boolean;     -- payload holds the last write of the line
  end;

-- =============================================================================
-- Requesters
-- =============================================================================

  Phase : enum { Idle, Sent, Retried, WriteSent };

  RequestSlot : record
    phase     : Phase;
    opcode    : Opcode;
    afterDrop : boolean;    -- CleanUnique sent from I after a silent drop
  end;

  EvictionSlot : record
    phase  : Phase;
    opcode : Opcode;
    mark   : WbMark;
    fresh  : boolean;
  end;

  CacheLine : record
    state    : CacheState;
    fresh    : boolean;
    dropped  : boolean;     -- I after a silent drop, until the next request
    stash    : boolean;     -- stash accepted, CompData not yet received
    request  : RequestSlot;
    eviction : EvictionSlot;
  end;

  IoSlot : record
    phase  : Phase;
    opcode : Opcode;
    line   : Line;
  end;

-- =============================================================================
-- Home
-- =============================================================================

  Format : enum { FmtInv, FmtEx, FmtSh1, FmtSh2, FmtCoarse };

  Entry : record
    format  : Format;
    pointer : Core;
    second  : Core;         -- SH2 only, kept above pointer
    groups  : array [Group] of boolean;
  end;

  WaySlot : record
    entry    : Entry;
    line     : Line;
    pinned   : boolean;     -- back-invalidation in place
    reserved : TrackerOr;
  end;

  VictimState : enum { VicFree, VicValid, VicDraining };

  VictimSlot : record
    state    : VictimState;
    entry    : Entry;
    line     : Line;
    reserved : TrackerOr;
  end;

  Location : enum { LocNone, LocWay, LocVictim };

  Outcome : enum { Placed, StartsBinv, Parks };

  TrackerPhase : enum {
    TrkFree, TrkChained, TrkLookup, TrkWaitBinv, TrkParked, TrkParkedBinv, TrkActive,
    TrkOffer                    -- StashOnce at the head of its chain, before any update
  };

  Predecessor : enum { PredNone, PredTracker, PredAck, PredBinv };

  TrackerState : record
    phase        : TrackerPhase;
    opcode       : Opcode;
    requester    : Requester;
    slot         : Slot;
    line         : Line;
    predKind     : Predecessor;
    predTracker  : Tracker;
    predAck      : AckIndex;
    woken        : boolean;     -- a wake event came while parked
    location     : Location;
    snoopKind    : MsgType;
    forwarded    : boolean;     -- a forwarding snoop carried the tracker index
    snoopWait    : array [Core] of boolean;
    memoryData   : boolean;     -- CompData from memory due after the snoops
    grant        : CacheState;
    completion   : boolean;     -- Comp or write completion due after the snoops
    ackWait      : boolean;
    dataWait     : boolean;
    baseKnown    : boolean;     -- partial or atomic base line came from the owner
    baseFresh    : boolean;
    target       : Core;        -- stash target, until the Comp to the requester
    stashAhead   : boolean;     -- write stash wrote EX of its target
    offerWait    : boolean;
    bufferData   : boolean;     -- CompData of the write data due to the target
    clearDue     : boolean;     -- second directory operation of a declined write stash
  end;

  AckEntry : record
    busy      : boolean;
    line      : Line;
    requester : Core;
    location  : Location;
  end;

  PurgeState : enum { PurgeIdle, PurgeBusy, PurgeDone };

  BinvState : record
    active    : boolean;
    line      : Line;
    location  : Location;
    snoopWait : array [Core] of boolean;
    parked    : TrackerOr;
  end;

var
  net          : array [NetIndex] of Message;
  netCount     : NetCount;

  cache        : array [Core] of array [Line] of CacheLine;
  io           : IoSlot;
  credits      : array [Requester] of Count;

  tracker      : array [Tracker] of TrackerState;
  ack          : array [AckIndex] of AckEntry;
  owed         : array [Requester] of Count;
  reservedTrk  : 0 .. TRACKER_COUNT;
  grantPointer : Requester;
  way          : WaySlot;
  victim       : VictimSlot;
  binv         : BinvState;
  memoryFresh  : array [Line] of boolean;
  victimEnable : boolean;
  offline      : boolean;      -- OFFLINE_CORE is marked offline
  closing      : boolean;      -- OFFLINE_CORE declines every offer
  stashEnable  : boolean;
  purge        : PurgeState;

-- =============================================================================
-- Network
-- =============================================================================

function KindOrder(x: MsgType): 0 .. 31;
var
  n : 0 .. 31;
begin
  n := 0;
  for k: MsgType do
    if k = x then return n; end;
    n := n + 1;
  end;
  return n;
end;

function OpcodeOrder(x: Opcode): 0 .. 15;
var
  n : 0 .. 15;
begin
  n := 0;
  for k: Opcode do
    if k = x then return n; end;
    n := n + 1;
  end;
  return n;
end;

function StateOrder(x: CacheState): 0 .. 3;
begin
  switch x
    case CacheI: return 0;
    case CacheS: return 1;
    case CacheE: return 2;
  end;
  return 3;
end;

function MarkOrder(x: WbMark): 0 .. 2;
begin
  switch x
    case WbInvalid: return 0;
    case WbClean:   return 1;
  end;
  return 2;
end;

function MessageLess(a: Message; b: Message): boolean;
begin
  if a.kind != b.kind then return KindOrder(a.kind) < KindOrder(b.kind); end;
  if a.target != b.target then return a.target < b.target; end;
  if a.source != b.source then return a.source < b.source; end;
  if a.line != b.line then return a.line < b.line; end;
  if a.tracker != b.tracker then return a.tracker < b.tracker; end;
  if a.toAck != b.toAck then return b.toAck; end;
  if a.ackEntry != b.ackEntry then return a.ackEntry < b.ackEntry; end;
  if a.slot != b.slot then return b.slot = SlotEviction; end;
  if a.opcode != b.opcode then return OpcodeOrder(a.opcode) < OpcodeOrder(b.opcode); end;
  if a.fromBinv != b.fromBinv then return b.fromBinv; end;
  if a.credit != b.credit then return b.credit; end;
  if a.forward != b.forward then return a.forward < b.forward; end;
  if a.state != b.state then return StateOrder(a.state) < StateOrder(b.state); end;
  if a.mark != b.mark then return MarkOrder(a.mark) < MarkOrder(b.mark); end;
  if a.fresh != b.fresh then return b.fresh; end;
  return false;
end;

-- Keep the array sorted so that one multiset of messages is one state.
procedure Send(m: Message);
var
  i : NetCount;
begin
  assert netCount < NET_SIZE "network capacity of the model exceeded";
  i := netCount;
  while i > 0 & MessageLess(m, net[i - 1]) do
    net[i] := net[i - 1];
    i := i - 1;
  end;
  net[i] := m;
  netCount := netCount + 1;
end;

procedure Take(j: NetIndex);
begin
  for i: NetIndex do
    if i >= j & i + 1 < netCount then
      net[i] := net[i + 1];
    end;
  end;
  netCount := netCount - 1;
  undefine net[netCount];
end;

function NewMessage(kind: MsgType; source: Node; target: Node; line: Line): Message;
var
  m : Message;
begin
  clear m;
  m.kind := kind;
  m.source := source;
  m.target := target;
  m.line := line;
  return m;
end;

-- =============================================================================
-- Directory formats
-- =============================================================================

function GroupOf(c: Core): Group;
begin
  if c = 2 then return 1; end;
  return 0;
end;

function InvalidEntry(): Entry;
var
  e : Entry;
begin
  undefine e;
  e.format := FmtInv;
  return e;
end;

function PointerEntry(f: Format; c: Core): Entry;
var
  e : Entry;
begin
  undefine e;
  e.format := f;
  e.pointer := c;
  return e;
end;

function Lists(e: Entry; c: Core): boolean;
begin
  switch e.format
    case FmtEx, FmtSh1: return e.pointer = c;
    case FmtSh2:        return e.pointer = c | e.second = c;
    case FmtCoarse:     return e.groups[GroupOf(c)];
  end;
  return false;
end;

function Precise(e: Entry): boolean;
begin
  return e.format = FmtEx | e.format = FmtSh1 | e.format = FmtSh2;
end;

function Shared(e: Entry): boolean;
begin
  return e.format = FmtSh1 | e.format = FmtSh2 | e.format = FmtCoarse;
end;

function CoarseOf(e: Entry; c: Core): Entry;
var
  n : Entry;
begin
  undefine n;
  n.format := FmtCoarse;
  for g: Group do
    n.groups[g] := g = GroupOf(c) | Lists(e, 0) & g = GroupOf(0)
                   | Lists(e, 1) & g = GroupOf(1) | Lists(e, 2) & g = GroupOf(2);
  end;
  return n;
end;

-- SHARER_POINTERS pointers stand for SH1 to SH3, so one more sharer
-- converts to COARSE.
function AddSharer(e: Entry; c: Core): Entry;
var
  n : Entry;
begin
  switch e.format
    case FmtInv:
      return PointerEntry(FmtSh1, c);
    case FmtEx, FmtSh1:
      if e.pointer = c then
        return PointerEntry(FmtSh1, c);
      end;
      if SHARER_POINTERS = 1 then
        return CoarseOf(e, c);
      end;
      n := PointerEntry(FmtSh2, c);
      if e.pointer < c then
        n.pointer := e.pointer;
        n.second := c;
      else
        n.second := e.pointer;
      end;
      return n;
    case FmtSh2:
      if Lists(e, c) then
        return e;
      end;
      return CoarseOf(e, c);
    case FmtCoarse:
      n := e;
      n.groups[GroupOf(c)] := true;
      return n;
  end;
  return e;
end;

-- SH2 keeps the other pointer in the lower slot.
function RemovePointer(e: Entry; c: Core): Entry;
begin
  if (e.format = FmtEx | e.format = FmtSh1) & e.pointer = c then
    return InvalidEntry();
  end;
  if e.format = FmtSh2 & e.pointer = c then
    return PointerEntry(FmtSh1, e.second);
  end;
  if e.format = FmtSh2 & e.second = c then
    return PointerEntry(FmtSh1, e.pointer);
  end;
  return e;
end;

function IsStashOnce(op: Opcode): boolean;
begin
  return op = StashOnceUnique | op = StashOnceShared;
end;

function IsWriteStash(op: Opcode): boolean;
begin
  return op = WriteUniqueFullStash | op = WriteUniquePtlStash;
end;

function IsStash(op: Opcode): boolean;
begin
  return IsStashOnce(op) | IsWriteStash(op);
end;

function IsCore(r: Requester): boolean;
begin
  return r != IO_NODE;
end;

function Offline(c: Core): boolean;
begin
  return offline & c = OFFLINE_CORE;
end;

-- =============================================================================
-- Specification rules
-- =============================================================================

-- Only a pointer match confirms that a CleanUnique requester still holds data.
function CleanUniqueListed(e: Entry; r: Core): boolean;
begin
  return Precise(e) & Lists(e, r);
end;

-- SnpOnce passes a copy and leaves the pending writeback marking unchanged.
function MarkAfterSnpOnce(m: WbMark): WbMark;
begin
  return m;
end;

-- I/O writes complete only after every snoop response.
function EarlyWriteCompletion(op: Opcode): boolean;
begin
  return false;
end;

-- A line held by a tracker or CompAck entry is never chained behind the
-- back-invalidation slot.
function LineHeld(l: Line): boolean;
begin
  return exists t: Tracker do tracker[t].phase != TrkFree & tracker[t].line = l end
         | exists a: AckIndex do ack[a].busy & ack[a].line = l end;
end;

function JoinBinvChain(l: Line): boolean;
begin
  return !LineHeld(l);
end;

-- A CompAck entry keeps the line's chain position until CompAck.
function EntryKeepsChain(): boolean;
begin
  return true;
end;

-- A CompAck entry keeps the way or victim-entry lock of its tracker.
function EntryKeepsLock(): boolean;
begin
  return true;
end;

-- The lock drop of a freed CompAck entry wakes parked trackers.
function AckDropWakes(): boolean;
begin
  return true;
end;

-- The purge leaves a draining victim entry to its back-invalidation.
function PurgeSkipsDraining(): boolean;
begin
  return true;
end;

-- A way that the purge empties is refilled only when no lock names it.
function PurgeRefillChecksLock(): boolean;
begin
  return true;
end;

-- A core whose CleanUnique sent after a silent drop gets Comp keeps the line in I.
function DropUpgradeKeepsI(): boolean;
begin
  return true;
end;

-- No other request for a line until its Evict or WriteBackFull has completed.
function EvictionDone(c: Core; l: Line): boolean;
begin
  return cache[c][l].eviction.phase = Idle;
end;

-- A declined or unsent write stash clears its EX entry before it releases the line.
function DeclineClearsEntry(): boolean;
begin
  return true;
end;

-- The snoops of a write stash reach its target like any other holder.
function WriteStashSnoopsTarget(): boolean;
begin
  return true;
end;

-- An accept is served whatever the enable bit and the offline mask say by then.
function AcceptHonoured(): boolean;
begin
  return true;
end;

-- A core declines an offer while it has a request or eviction of the line outstanding.
function DeclinesWhileRequesting(): boolean;
begin
  return true;
end;

-- A core to be taken offline first declines every offer.
function OfflineFencesOffers(): boolean;
begin
  return true;
end;

-- =============================================================================
-- Data versions
-- =============================================================================

-- A write of line l makes every other copy stale, in caches, buffers and flight.
procedure StaleOthers(l: Line);
begin
  memoryFresh[l] := false;
  for c: Core do
    if cache[c][l].state != CacheI then
      cache[c][l].fresh := false;
    end;
    if cache[c][l].eviction.phase != Idle & cache[c][l].eviction.opcode = WriteBackFull then
      cache[c][l].eviction.fresh := false;
    end;
  end;
  for i: NetIndex do
    if i < netCount & net[i].line = l then
      net[i].fresh := false;
    end;
  end;
end;

-- =============================================================================
-- Tracker helpers
-- =============================================================================

function Locked(loc: Location; self: TrackerOr): boolean;
begin
  return exists t: Tracker do
           t != self & tracker[t].phase = TrkActive & tracker[t].location = loc
         end
         | exists a: AckIndex do ack[a].busy & ack[a].location = loc end;
end;

-- A way or victim entry that the purge emptied stays locked until its lock drops.
function WayFreeFor(t: Tracker): boolean;
begin
  return way.entry.format = FmtInv & !way.pinned & (way.reserved = TRACKER_COUNT | way.reserved = t)
         & !Locked(LocWay, t);
end;

function WayEligible(t: Tracker): boolean;
begin
  return way.entry.format != FmtInv & !way.pinned & !Locked(LocWay, t);
end;

function VictimFreeFor(t: Tracker): boolean;
begin
  return victim.state = VicFree & (victim.reserved = TRACKER_COUNT | victim.reserved = t)
         & !Locked(LocVictim, t);
end;

function VictimEligible(t: Tracker): boolean;
begin
  return victim.state = VicValid & !Locked(LocVictim, t);
end;

-- Forget the line of an emptied location once no lock names it.
procedure DropLock(loc: Location);
begin
  if loc = LocWay & way.entry.format = FmtInv & !Locked(LocWay, TRACKER_COUNT) then
    undefine way.line;
  end;
  if loc = LocVictim & victim.state = VicFree & !Locked(LocVictim, TRACKER_COUNT) then
    undefine victim.line;
  end;
end;

procedure ClearTracker(t: Tracker);
begin
  undefine tracker[t];
  tracker[t].phase := TrkFree;
end;

procedure WakeParked();
begin
  for t: Tracker do
    if tracker[t].phase = TrkParked then
      tracker[t].woken := true;
    end;
  end;
end;

function FreeAckEntry(): AckOr;
begin
  for a: AckIndex do
    if !ack[a].busy then return a; end;
  end;
  return ACK_COUNT;
end;

-- Set the DBID of a response, a CompAck entry when a is one.
procedure SetDbid(var m: Message; t: Tracker; a: AckOr);
begin
  m.tracker := t;
  if a != ACK_COUNT then
    m.toAck := true;
    m.ackEntry := a;
  end;
end;

procedure SendToRequester(t: Tracker; kind: MsgType; a: AckOr);
var
  m : Message;
begin
  m := NewMessage(kind, HOME_NODE, tracker[t].requester, tracker[t].line);
  m.slot := tracker[t].slot;
  SetDbid(m, t, a);
  Send(m);
end;

procedure SendMemoryData(t: Tracker; a: AckOr);
var
  m : Message;
begin
  m := NewMessage(CompData, HOME_NODE, tracker[t].requester, tracker[t].line);
  m.slot := tracker[t].slot;
  SetDbid(m, t, a);
  m.state := tracker[t].grant;
  m.fresh := memoryFresh[tracker[t].line];
  if tracker[t].opcode = ReadOnce then
    assert memoryFresh[tracker[t].line] "ReadOnce read stale memory";
  end;
  Send(m);
end;

-- Grant a credit for a freed tracker, round-robin over the requesters owed one.
procedure GrantCredit();
var
  m     : Message;
  r     : Requester;
  found : boolean;
begin
  found := false;
  r := grantPointer;
  for k: Requester do
    if !found & owed[r] > 0 then
      found := true;
      owed[r] := owed[r] - 1;
      reservedTrk := reservedTrk + 1;
      m := NewMessage(CreditGrant, HOME_NODE, r, 0);
      Send(m);
      if r = IO_NODE then grantPointer := 0; else grantPointer := r + 1; end;
    end;
    if !found then
      if r = IO_NODE then r := 0; else r := r + 1; end;
    end;
  end;
end;

function SnoopsIn(t: Tracker): boolean;
begin
  return !exists c: Core do tracker[t].snoopWait[c] end;
end;

procedure CompleteTracker(t: Tracker);
var
  loc : Location;
begin
  for s: Tracker do
    if tracker[s].phase = TrkChained & tracker[s].predKind = PredTracker & tracker[s].predTracker = t then
      tracker[s].phase := TrkLookup;
      tracker[s].predKind := PredNone;
      undefine tracker[s].predTracker;
    end;
  end;
  loc := tracker[t].location;
  if loc != LocNone then
    WakeParked();
  end;
  ClearTracker(t);
  DropLock(loc);
  GrantCredit();
end;

-- =============================================================================
-- CompAck table
-- =============================================================================

function IsRead(op: Opcode): boolean;
begin
  return op = ReadShared | op = ReadUnique | op = CleanUnique | op = MakeUnique;
end;

-- Entry for the response about to be sent, if it is the last thing the
-- tracker owes apart from CompAck. Forwarded reads keep the tracker index.
function AckCandidate(t: Tracker): AckOr;
begin
  if ACK_TABLE & (IsRead(tracker[t].opcode) | tracker[t].slot = SlotStash) & !tracker[t].forwarded
     & SnoopsIn(t) & !tracker[t].dataWait & tracker[t].ackWait
     & (tracker[t].memoryData | tracker[t].bufferData) != tracker[t].completion then
    return FreeAckEntry();
  end;
  return ACK_COUNT;
end;

-- The line, lock and chain position move to the entry, and the tracker frees.
procedure HandOver(t: Tracker; a: AckIndex);
begin
  ack[a].busy := true;
  ack[a].line := tracker[t].line;
  ack[a].requester := tracker[t].requester;
  if EntryKeepsLock() then
    ack[a].location := tracker[t].location;
  else
    ack[a].location := LocNone;
  end;
  for s: Tracker do
    if tracker[s].phase = TrkChained & tracker[s].predKind = PredTracker & tracker[s].predTracker = t then
      undefine tracker[s].predTracker;
      if EntryKeepsChain() then
        tracker[s].predKind := PredAck;
        tracker[s].predAck := a;
      else
        tracker[s].phase := TrkLookup;
        tracker[s].predKind := PredNone;
      end;
    end;
  end;
  ClearTracker(t);
  GrantCredit();
end;

procedure ReleaseAckEntry(a: AckIndex);
var
  loc : Location;
begin
  for s: Tracker do
    if tracker[s].phase = TrkChained & tracker[s].predKind = PredAck & tracker[s].predAck = a then
      tracker[s].phase := TrkLookup;
      tracker[s].predKind := PredNone;
      undefine tracker[s].predAck;
    end;
  end;
  loc := ack[a].location;
  if AckDropWakes() & loc != LocNone then
    WakeParked();
  end;
  undefine ack[a];
  ack[a].busy := false;
  DropLock(loc);
end;

-- =============================================================================
-- Stash offer
-- =============================================================================

-- After the Comp to the requester the tracker acts for the target.
procedure ActForTarget(t: Tracker);
begin
  tracker[t].requester := tracker[t].target;
  tracker[t].slot := SlotStash;
  undefine tracker[t].target;
end;

-- A declined or unsent write stash writes memory as the plain write, then
-- clears its entry in a second directory operation.
procedure StashNotTaken(t: Tracker);
begin
  if tracker[t].opcode = WriteUniqueFullStash then
    memoryFresh[tracker[t].line] := tracker[t].baseFresh;
    tracker[t].baseKnown := false;
    undefine tracker[t].baseFresh;
  end;
  tracker[t].clearDue := DeclineClearsEntry();
end;

-- Second sample of the enable bit and the offline mask.
procedure StashOffer(t: Tracker);
var
  m : Message;
begin
  if stashEnable & !Offline(tracker[t].requester) then
    m := NewMessage(SnpStash, HOME_NODE, tracker[t].requester, tracker[t].line);
    m.tracker := t;
    Send(m);
    tracker[t].offerWait := true;
  elsif IsWriteStash(tracker[t].opcode) then
    StashNotTaken(t);
  else
    CompleteTracker(t);
  end;
end;

procedure SendBufferData(t: Tracker; a: AckOr);
var
  m : Message;
begin
  m := NewMessage(CompData, HOME_NODE, tracker[t].requester, tracker[t].line);
  m.slot := tracker[t].slot;
  SetDbid(m, t, a);
  m.state := tracker[t].grant;
  m.fresh := tracker[t].baseFresh;
  tracker[t].baseKnown := false;
  undefine tracker[t].baseFresh;
  Send(m);
end;

-- Write completion of an I/O write or an atomic, once operand and snoops are in.
procedure CommitWrite(t: Tracker; a: AckOr);
var
  l    : Line;
  base : boolean;
  m    : Message;
begin
  l := tracker[t].line;
  if tracker[t].baseKnown then
    base := tracker[t].baseFresh;
  else
    base := memoryFresh[l];
  end;
  switch tracker[t].opcode
    case WriteUniqueFull:
      StaleOthers(l);
      memoryFresh[l] := true;
      SendToRequester(t, Comp, ACK_COUNT);
    case WriteUniquePtl:
      StaleOthers(l);
      memoryFresh[l] := base;
      SendToRequester(t, Comp, ACK_COUNT);
    case WriteUniqueFullStash, WriteUniquePtlStash:
      StaleOthers(l);
      if tracker[t].opcode = WriteUniquePtlStash then
        memoryFresh[l] := base;
        tracker[t].baseKnown := false;
        undefine tracker[t].baseFresh;
      elsif tracker[t].stashAhead then
        -- the write data waits in the buffer for the offer
        tracker[t].baseKnown := true;
        tracker[t].baseFresh := true;
      else
        memoryFresh[l] := true;
      end;
      SendToRequester(t, Comp, ACK_COUNT);
      if tracker[t].stashAhead then
        ActForTarget(t);
        StashOffer(t);
      end;
    case AtomicLoad:
      assert base "atomic operated on a stale line";
      m := NewMessage(CompData, HOME_NODE, tracker[t].requester, l);
      m.slot := tracker[t].slot;
      m.tracker := t;
      m.state := CacheI;
      m.fresh := true;
      StaleOthers(l);
      memoryFresh[l] := true;
      Send(m);
  else
    SendToRequester(t, Comp, a);
  end;
end;

procedure Progress(t: Tracker);
var
  done : boolean;
  a    : AckOr;
begin
  a := AckCandidate(t);
  if tracker[t].memoryData & SnoopsIn(t) then
    SendMemoryData(t, a);
    tracker[t].memoryData := false;
  end;
  if tracker[t].bufferData then
    SendBufferData(t, a);
    tracker[t].bufferData := false;
  end;
  if tracker[t].completion & !tracker[t].dataWait
     & (SnoopsIn(t) | EarlyWriteCompletion(tracker[t].opcode)) then
    CommitWrite(t, a);
    tracker[t].completion := false;
  end;
  if a != ACK_COUNT then
    HandOver(t, a);
    return;
  end;
  done := !tracker[t].memoryData & !tracker[t].completion & !tracker[t].ackWait
          & !tracker[t].dataWait & !tracker[t].bufferData & !tracker[t].offerWait
          & !tracker[t].clearDue
          & (SnoopsIn(t) | EarlyWriteCompletion(tracker[t].opcode));
  if done then
    CompleteTracker(t);
  end;
end;

-- =============================================================================
-- Flows
-- =============================================================================

function NewEntry(op: Opcode; e: Entry; r: Requester): Entry;
begin
  switch op
    case ReadShared:
      if e.format = FmtInv | (e.format = FmtEx & e.pointer = r) then
        return PointerEntry(FmtEx, r);
      end;
      return AddSharer(e, r);
    case ReadUnique, CleanUnique, MakeUnique:
      return PointerEntry(FmtEx, r);
    case Evict, WriteBackFull:
      return RemovePointer(e, r);
    case ReadOnce:
      return e;
  else
    return InvalidEntry();
  end;
end;

procedure Snoop(t: Tracker; kind: MsgType; targets: array [Core] of boolean);
var
  m : Message;
begin
  tracker[t].snoopKind := kind;
  if kind = SnpSharedFwd | kind = SnpUniqueFwd then
    tracker[t].forwarded := true;
  end;
  for c: Core do
    tracker[t].snoopWait[c] := targets[c] & !Offline(c);
    -- an offline core counts as having answered SnpResp I
    if targets[c] & Offline(c) & tracker[t].forwarded then
      tracker[t].memoryData := true;
    end;
    if targets[c] & !Offline(c) then
      m := NewMessage(kind, HOME_NODE, c, tracker[t].line);
      m.tracker := t;
      if kind = SnpSharedFwd | kind = SnpUniqueFwd then
        m.forward := tracker[t].requester;
        m.slot := tracker[t].slot;
      end;
      Send(m);
    end;
  end;
end;

procedure StartFlow(t: Tracker; e: Entry);
var
  r       : Requester;
  op      : Opcode;
  targets : array [Core] of boolean;
  owner   : boolean;
  any     : boolean;
begin
  r := tracker[t].requester;
  op := tracker[t].opcode;
  owner := e.format = FmtEx & e.pointer != r;
  any := false;
  for c: Core do targets[c] := false; end;
  for c: Core do tracker[t].snoopWait[c] := false; end;
  tracker[t].memoryData := false;
  tracker[t].completion := false;
  tracker[t].ackWait := false;
  tracker[t].dataWait := false;
  tracker[t].baseKnown := false;
  tracker[t].forwarded := false;
  tracker[t].bufferData := false;
  tracker[t].offerWait := false;
  tracker[t].clearDue := false;

  switch op
    case ReadShared:
      tracker[t].ackWait := true;
      if owner then
        targets[e.pointer] := true;
        Snoop(t, SnpSharedFwd, targets);
        tracker[t].grant := CacheS;
      else
        if e.format = FmtInv | e.format = FmtEx then
          tracker[t].grant := CacheE;
        else
          tracker[t].grant := CacheS;
        end;
        tracker[t].memoryData := true;
      end;

    case ReadUnique, CleanUnique:
      tracker[t].ackWait := true;
      tracker[t].grant := CacheE;
      if op = CleanUnique & CleanUniqueListed(e, r) then
        tracker[t].completion := true;
      elsif owner then
        targets[e.pointer] := true;
        Snoop(t, SnpUniqueFwd, targets);
      else
        tracker[t].memoryData := true;
      end;
      if !owner & Shared(e) then
        for c: Core do targets[c] := Lists(e, c) & c != r; end;
        Snoop(t, SnpInvalidate, targets);
      end;

    case MakeUnique:
      tracker[t].ackWait := true;
      tracker[t].completion := true;
      for c: Core do targets[c] := Lists(e, c) & c != r; end;
      Snoop(t, SnpInvalidate, targets);

    case Evict:
      SendToRequester(t, Comp, ACK_COUNT);

    case WriteBackFull:
      tracker[t].dataWait := true;
      SendToRequester(t, CompDBIDResp, ACK_COUNT);

    case ReadOnce:
      tracker[t].grant := CacheI;
      tracker[t].memoryData := true;
      if e.format = FmtEx then
        targets[e.pointer] := true;
        Snoop(t, SnpOnce, targets);
      end;

    case WriteUniqueFull, WriteUniquePtl, AtomicLoad, WriteUniqueFullStash, WriteUniquePtlStash:
      tracker[t].dataWait := true;
      tracker[t].completion := true;
      SendToRequester(t, DBIDResp, ACK_COUNT);
      for c: Core do targets[c] := Lists(e, c); end;
      -- the stash target is snooped too, so that it holds nothing at the offer
      if IsWriteStash(op) & tracker[t].stashAhead & !WriteStashSnoopsTarget() then
        targets[tracker[t].target] := false;
      end;
      if e.format = FmtEx & op != WriteUniqueFull & op != WriteUniqueFullStash then
        Snoop(t, SnpUnique, targets);
      else
        Snoop(t, SnpInvalidate, targets);
      end;
  end;
  Progress(t);
end;

-- =============================================================================
-- Directory lookup and placement
-- =============================================================================

procedure StartBinv(l: Line; loc: Location; e: Entry; t: Tracker);
var
  m : Message;
begin
  binv.active := true;
  binv.line := l;
  binv.location := loc;
  binv.parked := t;
  for c: Core do
    binv.snoopWait[c] := Lists(e, c) & !Offline(c);
    if Lists(e, c) & !Offline(c) then
      if e.format = FmtEx then
        m := NewMessage(SnpUnique, HOME_NODE, c, l);
      else
        m := NewMessage(SnpInvalidate, HOME_NODE, c, l);
      end;
      m.fromBinv := true;
      Send(m);
    end;
  end;
  tracker[t].phase := TrkParkedBinv;
end;

-- Refill a freed way from an unlocked victim entry of its set.
procedure Refill(t: Tracker);
begin
  if WayFreeFor(t) & way.reserved = TRACKER_COUNT & VictimEligible(t) then
    way.entry := victim.entry;
    way.line := victim.line;
    undefine victim;
    victim.state := VicFree;
    victim.reserved := TRACKER_COUNT;
  end;
end;

procedure FreeVictim();
begin
  undefine victim;
  victim.state := VicFree;
  victim.reserved := TRACKER_COUNT;
end;

procedure FreeWay();
begin
  undefine way;
  way.entry := InvalidEntry();
  way.pinned := false;
  way.reserved := TRACKER_COUNT;
end;

procedure Placement(t: Tracker; hitWay: boolean; hitVictim: boolean; n: Entry;
                    var outcome: Outcome);
var
  l : Line;
begin
  l := tracker[t].line;
  outcome := Placed;

  if n.format = FmtInv then
    if hitWay then
      FreeWay();
      Refill(t);
    elsif hitVictim then
      FreeVictim();
    end;
    tracker[t].location := LocNone;
    return;
  end;

  if hitWay then
    way.entry := n;
    tracker[t].location := LocWay;
    return;
  end;

  if hitVictim then
    if WayFreeFor(t) then
      way.entry := n;
      way.line := l;
      way.reserved := TRACKER_COUNT;
      FreeVictim();
      tracker[t].location := LocWay;
    elsif WayEligible(t) then
      -- promotion swaps the way's entry into this victim slot
      victim.entry := way.entry;
      victim.line := way.line;
      way.entry := n;
      way.line := l;
      tracker[t].location := LocWay;
    else
      victim.entry := n;
      tracker[t].location := LocVictim;
    end;
    return;
  end;

  -- miss with a valid new state
  if WayFreeFor(t) then
    way.entry := n;
    way.line := l;
    way.reserved := TRACKER_COUNT;
    tracker[t].location := LocWay;
    return;
  end;

  if WayEligible(t) then
    if victimEnable & VictimFreeFor(t) then
      victim.state := VicValid;
      victim.entry := way.entry;
      victim.line := way.line;
      victim.reserved := TRACKER_COUNT;
      way.entry := n;
      way.line := l;
      tracker[t].location := LocWay;
      return;
    end;
    if !binv.active & victimEnable & VictimEligible(t) then
      outcome := StartsBinv;
      victim.state := VicDraining;
      StartBinv(victim.line, LocVictim, victim.entry, t);
      return;
    end;
    if !binv.active & !victimEnable then
      outcome := StartsBinv;
      way.pinned := true;
      StartBinv(way.line, LocWay, way.entry, t);
      return;
    end;
    outcome := Parks;
    tracker[t].phase := TrkParked;
    tracker[t].woken := false;
    return;
  end;

  -- no eligible way
  if victimEnable & VictimFreeFor(t) then
    victim.state := VicValid;
    victim.entry := n;
    victim.line := l;
    victim.reserved := TRACKER_COUNT;
    tracker[t].location := LocVictim;
    return;
  end;
  if !binv.active & victimEnable & VictimEligible(t) then
    outcome := StartsBinv;
    victim.state := VicDraining;
    StartBinv(victim.line, LocVictim, victim.entry, t);
    return;
  end;
  outcome := Parks;
  tracker[t].phase := TrkParked;
  tracker[t].woken := false;
end;

function HitWay(l: Line): boolean;
begin
  return way.entry.format != FmtInv & way.line = l;
end;

function HitVictim(l: Line): boolean;
begin
  return victim.state != VicFree & victim.line = l;
end;

function HitPinned(l: Line): boolean;
begin
  return (HitWay(l) & way.pinned) | (HitVictim(l) & victim.state = VicDraining);
end;

function OldEntry(l: Line): Entry;
begin
  if HitWay(l) then return way.entry; end;
  if HitVictim(l) then return victim.entry; end;
  return InvalidEntry();
end;

procedure Lookup(t: Tracker);
var
  l       : Line;
  e       : Entry;
  n       : Entry;
  hw      : boolean;
  hv      : boolean;
  outcome : Outcome;
begin
  l := tracker[t].line;
  hw := HitWay(l);
  hv := HitVictim(l);
  assert !(hw & hv) "line held in both directories";
  if HitPinned(l) then
    tracker[t].phase := TrkWaitBinv;
    undefine tracker[t].woken;
    return;
  end;
  e := OldEntry(l);
  if IsWriteStash(tracker[t].opcode) then
    tracker[t].stashAhead := stashEnable & !Offline(tracker[t].target);
    if tracker[t].stashAhead then
      n := PointerEntry(FmtEx, tracker[t].target);
    else
      n := InvalidEntry();
    end;
  else
    n := NewEntry(tracker[t].opcode, e, tracker[t].requester);
  end;
  Placement(t, hw, hv, n, outcome);
  if outcome != Parks then
    undefine tracker[t].woken;
  end;
  if outcome = Placed then
    if victim.reserved = t then victim.reserved := TRACKER_COUNT; end;
    if way.reserved = t then way.reserved := TRACKER_COUNT; end;
    tracker[t].phase := TrkActive;
    StartFlow(t, e);
  end;
end;

-- StashOnce makes no update before the accept, so it goes from the head of
-- its chain straight to the Comp and the offer.
procedure StashOnceHead(t: Tracker);
begin
  SendToRequester(t, Comp, ACK_COUNT);
  ActForTarget(t);
  tracker[t].phase := TrkOffer;
  StashOffer(t);
end;

-- Second directory operation of a declined or unsent write stash, under its lock.
procedure ClearStashEntry(t: Tracker);
var
  l : Line;
begin
  l := tracker[t].line;
  if HitWay(l) then
    FreeWay();
    Refill(t);
  elsif HitVictim(l) then
    FreeVictim();
  end;
  tracker[t].clearDue := false;
  Progress(t);
end;

procedure CompleteBinv();
var
  p : TrackerOr;
begin
  p := binv.parked;
  if binv.location = LocVictim then
    FreeVictim();
    victim.reserved := p;
  else
    FreeWay();
    way.reserved := p;
  end;
  for t: Tracker do
    if tracker[t].phase = TrkParkedBinv & t = p then
      tracker[t].phase := TrkLookup;
    end;
    if tracker[t].phase = TrkWaitBinv & tracker[t].line = binv.line then
      tracker[t].phase := TrkLookup;
    end;
    if tracker[t].phase = TrkChained & tracker[t].predKind = PredBinv & tracker[t].line = binv.line then
      tracker[t].phase := TrkLookup;
      tracker[t].predKind := PredNone;
    end;
  end;
  undefine binv;
  binv.active := false;
  WakeParked();
end;

-- =============================================================================
-- Purge
-- =============================================================================

-- One purge operation covers the single set of the model. A pinned way and a
-- draining entry are left to their back-invalidation. A location emptied
-- under a lock keeps its line until the lock drops, and the purge raises no
-- wake event.
procedure PurgeSet();
var
  c         : Core;
  wayFreed  : boolean;
begin
  c := OFFLINE_CORE;
  wayFreed := false;

  if way.entry.format != FmtInv & !way.pinned then
    way.entry := RemovePointer(way.entry, c);
    if way.entry.format = FmtInv then
      if Locked(LocWay, TRACKER_COUNT) then
        wayFreed := !PurgeRefillChecksLock();
      else
        wayFreed := true;
        FreeWay();
      end;
    end;
  end;

  -- the row copy is written back whole, valid
  if victim.state = VicValid | victim.state = VicDraining & !PurgeSkipsDraining() then
    victim.state := VicValid;
    victim.entry := RemovePointer(victim.entry, c);
    if victim.entry.format = FmtInv then
      victim.state := VicFree;
      victim.reserved := TRACKER_COUNT;
      undefine victim.entry;
      victim.entry.format := FmtInv;
      if !Locked(LocVictim, TRACKER_COUNT) then
        undefine victim.line;
      end;
    end;
  end;

  if wayFreed & victim.state = VicValid & !Locked(LocVictim, TRACKER_COUNT) then
    way.entry := victim.entry;
    way.line := victim.line;
    way.pinned := false;
    way.reserved := TRACKER_COUNT;
    FreeVictim();
  end;
end;

-- =============================================================================
-- Home receive
-- =============================================================================

procedure HomeRequest(m: Message);
var
  free     : 0 .. TRACKER_COUNT;
  chosen   : TrackerOr;
  tail     : TrackerOr;
  tailAck  : AckOr;
  behind   : boolean;
  r        : Requester;
  reply    : Message;
begin
  r := m.source;
  free := 0;
  chosen := TRACKER_COUNT;
  for t: Tracker do
    if tracker[t].phase = TrkFree then
      free := free + 1;
      if chosen = TRACKER_COUNT then chosen := t; end;
    end;
  end;

  if m.credit then
    assert reservedTrk > 0 & chosen != TRACKER_COUNT "credited request without a reservation";
    reservedTrk := reservedTrk - 1;
  elsif free <= reservedTrk then
    reply := NewMessage(RetryAck, HOME_NODE, r, m.line);
    reply.slot := m.slot;
    Send(reply);
    owed[r] := owed[r] + 1;
    return;
  end;

  -- tail of the line chain in arrival order
  tail := TRACKER_COUNT;
  tailAck := ACK_COUNT;
  for t: Tracker do
    if tracker[t].phase != TrkFree & tracker[t].line = m.line then
      if !exists s: Tracker do
           tracker[s].phase = TrkChained & tracker[s].predKind = PredTracker & tracker[s].predTracker = t
         end then
        tail := t;
      end;
    end;
  end;
  for a: AckIndex do
    if EntryKeepsChain() & ack[a].busy & ack[a].line = m.line then
      if !exists s: Tracker do
           tracker[s].phase = TrkChained & tracker[s].predKind = PredAck & tracker[s].predAck = a
         end then
        tailAck := a;
      end;
    end;
  end;
  behind := binv.active & binv.line = m.line
            & !exists s: Tracker do tracker[s].phase = TrkChained & tracker[s].predKind = PredBinv end
            & JoinBinvChain(m.line);

  undefine tracker[chosen];
  tracker[chosen].opcode := m.opcode;
  tracker[chosen].requester := r;
  tracker[chosen].slot := m.slot;
  tracker[chosen].line := m.line;
  tracker[chosen].location := LocNone;
  if IsStash(m.opcode) then
    tracker[chosen].target := m.forward;
  end;
  if behind then
    tracker[chosen].phase := TrkChained;
    tracker[chosen].predKind := PredBinv;
  elsif tail != TRACKER_COUNT then
    tracker[chosen].phase := TrkChained;
    tracker[chosen].predKind := PredTracker;
    tracker[chosen].predTracker := tail;
  elsif tailAck != ACK_COUNT then
    tracker[chosen].phase := TrkChained;
    tracker[chosen].predKind := PredAck;
    tracker[chosen].predAck := tailAck;
  else
    tracker[chosen].phase := TrkLookup;
    tracker[chosen].predKind := PredNone;
  end;
end;

procedure HomeSnoopResponse(m: Message);
var
  t    : Tracker;
  c    : Core;
  copy : Message;
begin
  c := m.source;
  if m.fromBinv then
    if !binv.active | binv.line != m.line | !binv.snoopWait[c] then
      error "snoop response to an idle back-invalidation slot";
    end;
    binv.snoopWait[c] := false;
    switch m.kind
      case SnpResp:
      case SnpRespData:
        if m.mark = WbDirty then memoryFresh[m.line] := m.fresh; end;
    else
      error "unexpected response to a back-invalidation snoop";
    end;
    if !exists k: Core do binv.snoopWait[k] end then
      CompleteBinv();
    end;
    return;
  end;

  t := m.tracker;
  if tracker[t].phase != TrkActive | tracker[t].line != m.line | !tracker[t].snoopWait[c] then
    error "snoop response to a reused tracker";
  end;
  tracker[t].snoopWait[c] := false;
  switch tracker[t].snoopKind
    case SnpSharedFwd, SnpUniqueFwd:
      switch m.kind
        case SnpRespFwded:
        case SnpRespDataFwded:
          if tracker[t].snoopKind != SnpSharedFwd then error "dirty data to home on SnpUniqueFwd"; end;
          memoryFresh[m.line] := m.fresh;
        case SnpResp:
          -- the owner no longer holds the line, so memory supplies it
          tracker[t].memoryData := true;
      else
        error "unexpected response to a forwarding snoop";
      end;
    case SnpOnce:
      switch m.kind
        case SnpRespData:
          -- pass the copy on and leave memory alone
          tracker[t].memoryData := false;
          copy := NewMessage(CompData, HOME_NODE, tracker[t].requester, m.line);
          copy.slot := tracker[t].slot;
          copy.tracker := t;
          copy.state := CacheI;
          copy.fresh := m.fresh;
          Send(copy);
        case SnpResp:
      else
        error "unexpected response to SnpOnce";
      end;
    case SnpUnique:
      switch m.kind
        case SnpRespData:
          tracker[t].baseKnown := true;
          tracker[t].baseFresh := m.fresh;
        case SnpResp:
      else
        error "unexpected response to SnpUnique";
      end;
    case SnpInvalidate:
      if m.kind != SnpResp then error "data returned for SnpInvalidate"; end;
  end;
  Progress(t);
end;

procedure HomeStashAnswer(m: Message);
var
  t : Tracker;
begin
  t := m.tracker;
  if tracker[t].phase != TrkActive & tracker[t].phase != TrkOffer | tracker[t].line != m.line
     | tracker[t].requester != m.source | !tracker[t].offerWait then
    error "stash answer to a tracker with no offer outstanding";
  end;
  tracker[t].offerWait := false;

  if m.kind = StashDecline
     | !AcceptHonoured() & (!stashEnable | Offline(tracker[t].requester)) then
    if IsStashOnce(tracker[t].opcode) then
      CompleteTracker(t);
    else
      StashNotTaken(t);
      Progress(t);
    end;
    return;
  end;

  -- accept, served as a read by the target
  switch tracker[t].opcode
    case StashOnceUnique, StashOnceShared:
      if tracker[t].opcode = StashOnceUnique then
        tracker[t].opcode := ReadUnique;
      else
        tracker[t].opcode := ReadShared;
      end;
      undefine tracker[t].offerWait;
      tracker[t].phase := TrkLookup;
    case WriteUniqueFullStash:
      tracker[t].ackWait := true;
      tracker[t].grant := CacheM;
      tracker[t].bufferData := true;
      Progress(t);
    case WriteUniquePtlStash:
      tracker[t].ackWait := true;
      tracker[t].grant := CacheE;
      tracker[t].memoryData := true;
      Progress(t);
  end;
end;

procedure HomeData(m: Message);
var
  t : Tracker;
  a : AckIndex;
begin
  if m.toAck then
    a := m.ackEntry;
    if m.kind != CompAck | !ack[a].busy | ack[a].line != m.line | ack[a].requester != m.source then
      error "message to a free CompAck entry";
    end;
    ReleaseAckEntry(a);
    return;
  end;
  t := m.tracker;
  if tracker[t].phase != TrkActive | tracker[t].line != m.line | tracker[t].requester != m.source then
    error "message to a reused tracker";
  end;
  switch m.kind
    case CompAck:
      if !tracker[t].ackWait then error "unexpected CompAck"; end;
      tracker[t].ackWait := false;
    case CopyBackWrData:
      if !tracker[t].dataWait | tracker[t].opcode != WriteBackFull then error "unexpected CopyBackWrData"; end;
      tracker[t].dataWait := false;
      -- clean and invalid writeback data is dropped
      if m.mark = WbDirty then memoryFresh[m.line] := m.fresh; end;
    case NonCopyBackWrData:
      if !tracker[t].dataWait | tracker[t].opcode = WriteBackFull then error "unexpected NonCopyBackWrData"; end;
      tracker[t].dataWait := false;
  end;
  Progress(t);
end;

-- =============================================================================
-- Core receive
-- =============================================================================

procedure ReplyHome(kind: MsgType; snoop: Message);
var
  m : Message;
begin
  m := NewMessage(kind, snoop.target, HOME_NODE, snoop.line);
  m.tracker := snoop.tracker;
  m.fromBinv := snoop.fromBinv;
  m.state := CacheI;
  Send(m);
end;

procedure ReplyHomeData(kind: MsgType; snoop: Message; dirty: boolean; fresh: boolean);
var
  m : Message;
begin
  m := NewMessage(kind, snoop.target, HOME_NODE, snoop.line);
  m.tracker := snoop.tracker;
  m.fromBinv := snoop.fromBinv;
  if dirty then m.mark := WbDirty; else m.mark := WbClean; end;
  m.fresh := fresh;
  Send(m);
end;

procedure Forward(snoop: Message; state: CacheState; fresh: boolean);
var
  m : Message;
begin
  m := NewMessage(CompData, snoop.target, snoop.forward, snoop.line);
  m.slot := snoop.slot;
  m.tracker := snoop.tracker;
  m.state := state;
  m.fresh := fresh;
  Send(m);
end;

procedure DropLine(c: Core; l: Line);
begin
  cache[c][l].state := CacheI;
  undefine cache[c][l].fresh;
end;

-- A pending writeback answers as if the line were still held.
procedure CoreSnoop(m: Message);
var
  c       : Core;
  l       : Line;
  holds   : boolean;
  pending : boolean;
  dirty   : boolean;
  fresh   : boolean;
begin
  c := m.target;
  l := m.line;
  pending := cache[c][l].eviction.phase != Idle & cache[c][l].eviction.opcode = WriteBackFull
             & cache[c][l].eviction.mark != WbInvalid;
  holds := cache[c][l].state != CacheI;
  if holds then
    dirty := cache[c][l].state = CacheM;
    fresh := cache[c][l].fresh;
  elsif pending then
    dirty := cache[c][l].eviction.mark = WbDirty;
    fresh := cache[c][l].eviction.fresh;
  else
    dirty := false;
    fresh := false;
  end;

  switch m.kind
    case SnpOnce:
      if holds | pending then
        ReplyHomeData(SnpRespData, m, dirty, fresh);
        if pending then
          cache[c][l].eviction.mark := MarkAfterSnpOnce(cache[c][l].eviction.mark);
        end;
      else
        ReplyHome(SnpResp, m);
      end;

    case SnpSharedFwd:
      if holds | pending then
        Forward(m, CacheS, fresh);
        if dirty then
          ReplyHomeData(SnpRespDataFwded, m, true, fresh);
        else
          ReplyHome(SnpRespFwded, m);
        end;
        if holds then
          cache[c][l].state := CacheS;
        else
          cache[c][l].eviction.mark := WbClean;
        end;
      else
        ReplyHome(SnpResp, m);
      end;

    case SnpUniqueFwd:
      if holds | pending then
        if dirty then Forward(m, CacheM, fresh); else Forward(m, CacheE, fresh); end;
        ReplyHome(SnpRespFwded, m);
      else
        ReplyHome(SnpResp, m);
      end;
      if holds then DropLine(c, l); end;
      if pending then cache[c][l].eviction.mark := WbInvalid; end;

    case SnpUnique:
      if dirty then
        ReplyHomeData(SnpRespData, m, true, fresh);
      else
        ReplyHome(SnpResp, m);
      end;
      if holds then DropLine(c, l); end;
      if pending then cache[c][l].eviction.mark := WbInvalid; end;

    case SnpInvalidate:
      ReplyHome(SnpResp, m);
      if holds then DropLine(c, l); end;
      if pending then cache[c][l].eviction.mark := WbInvalid; end;
  end;
end;

procedure SendAck(c: Core; m: Message);
var
  a : Message;
begin
  a := NewMessage(CompAck, c, HOME_NODE, m.line);
  a.tracker := m.tracker;
  a.toAck := m.toAck;
  a.ackEntry := m.ackEntry;
  Send(a);
end;

procedure CoreResponse(m: Message);
var
  c  : Core;
  l  : Line;
  d  : Message;
begin
  c := m.target;
  l := m.line;
  switch m.kind
    case CreditGrant:
      credits[c] := credits[c] + 1;

    case RetryAck:
      if m.slot = SlotRequest then
        if cache[c][l].request.phase != Sent then error "unexpected RetryAck"; end;
        cache[c][l].request.phase := Retried;
      else
        if cache[c][l].eviction.phase != Sent then error "unexpected RetryAck"; end;
        cache[c][l].eviction.phase := Retried;
      end;

    case CompData:
      if m.slot = SlotStash then
        if !cache[c][l].stash then error "CompData for a stash that was not accepted"; end;
        if m.state = CacheI then error "stash granted no state"; end;
        cache[c][l].state := m.state;
        cache[c][l].fresh := m.fresh;
        cache[c][l].stash := false;
        SendAck(c, m);
        return;
      end;
      if m.slot != SlotRequest then error "CompData for an eviction"; end;
      switch cache[c][l].request.opcode
        case ReadShared, ReadUnique, CleanUnique:
          if cache[c][l].request.phase != Sent then error "unexpected CompData"; end;
          if cache[c][l].request.opcode = ReadShared then
            if m.state != CacheS & m.state != CacheE then error "ReadShared granted a dirty state"; end;
          else
            if m.state != CacheE & m.state != CacheM then error "unique read granted a shared state"; end;
          end;
          cache[c][l].state := m.state;
          cache[c][l].fresh := m.fresh;
          undefine cache[c][l].request;
          cache[c][l].request.phase := Idle;
          SendAck(c, m);
        case AtomicLoad:
          if cache[c][l].request.phase != WriteSent then error "unexpected CompData"; end;
          undefine cache[c][l].request;
          cache[c][l].request.phase := Idle;
      else
        error "unexpected CompData";
      end;

    case Comp:
      if m.slot = SlotEviction then
        if cache[c][l].eviction.phase != Sent | cache[c][l].eviction.opcode != Evict then
          error "unexpected Comp for an eviction";
        end;
        undefine cache[c][l].eviction;
        cache[c][l].eviction.phase := Idle;
      else
        if cache[c][l].request.phase != Sent then error "unexpected Comp"; end;
        -- a StashOnce completes at its Comp, with no CompAck
        if IsStashOnce(cache[c][l].request.opcode) then
          undefine cache[c][l].request;
          cache[c][l].request.phase := Idle;
          return;
        end;
        switch cache[c][l].request.opcode
          case CleanUnique:
            if cache[c][l].request.afterDrop then
              if !DropUpgradeKeepsI() then
                cache[c][l].state := CacheE;
                cache[c][l].fresh := false;
              end;
            else
              if cache[c][l].state != CacheS then
                error "CleanUnique completed without data after its copy was invalidated";
              end;
              cache[c][l].state := CacheE;
            end;
          case MakeUnique:
            StaleOthers(l);
            cache[c][l].state := CacheM;
            cache[c][l].fresh := true;
        else
          error "unexpected Comp";
        end;
        undefine cache[c][l].request;
        cache[c][l].request.phase := Idle;
        SendAck(c, m);
      end;

    case CompDBIDResp:
      if m.slot != SlotEviction | cache[c][l].eviction.phase != Sent
         | cache[c][l].eviction.opcode != WriteBackFull then
        error "unexpected CompDBIDResp";
      end;
      d := NewMessage(CopyBackWrData, c, HOME_NODE, l);
      d.tracker := m.tracker;
      d.mark := cache[c][l].eviction.mark;
      if d.mark = WbDirty then d.fresh := cache[c][l].eviction.fresh; end;
      Send(d);
      undefine cache[c][l].eviction;
      cache[c][l].eviction.phase := Idle;

    case DBIDResp:
      if m.slot != SlotRequest | cache[c][l].request.phase != Sent
         | cache[c][l].request.opcode != AtomicLoad then
        error "unexpected DBIDResp";
      end;
      d := NewMessage(NonCopyBackWrData, c, HOME_NODE, l);
      d.tracker := m.tracker;
      Send(d);
      cache[c][l].request.phase := WriteSent;
  else
    error "unexpected message at a core";
  end;
end;

procedure IoResponse(m: Message);
var
  d : Message;
begin
  switch m.kind
    case CreditGrant:
      credits[IO_NODE] := credits[IO_NODE] + 1;
    case RetryAck:
      if io.phase != Sent | io.line != m.line then error "unexpected RetryAck"; end;
      io.phase := Retried;
    case CompData:
      if io.phase != Sent | io.opcode != ReadOnce | io.line != m.line then error "unexpected CompData"; end;
      undefine io;
      io.phase := Idle;
    case DBIDResp:
      if io.phase != Sent | io.opcode = ReadOnce | IsStashOnce(io.opcode) | io.line != m.line then
        error "unexpected DBIDResp";
      end;
      d := NewMessage(NonCopyBackWrData, IO_NODE, HOME_NODE, m.line);
      d.tracker := m.tracker;
      Send(d);
      io.phase := WriteSent;
    case Comp:
      if io.line != m.line
         | !(io.phase = WriteSent | io.phase = Sent & IsStashOnce(io.opcode)) then
        error "unexpected Comp";
      end;
      undefine io;
      io.phase := Idle;
  else
    error "unexpected message at the I/O requester";
  end;
end;

-- =============================================================================
-- Requester rules
-- =============================================================================

function Outstanding(): Count;
var
  n : Count;
begin
  n := 0;
  for c: Core do
    for l: Line do
      if cache[c][l].request.phase != Idle then n := n + 1; end;
      if cache[c][l].eviction.phase != Idle then n := n + 1; end;
    end;
  end;
  if io.phase != Idle then n := n + 1; end;
  return n;
end;

procedure SendRequest(r: Requester; l: Line; op: Opcode; s: Slot; credit: boolean);
var
  m : Message;
begin
  m := NewMessage(Request, r, HOME_NODE, l);
  m.opcode := op;
  m.slot := s;
  m.credit := credit;
  if IsStash(op) then
    m.forward := STASH_TARGET;
  end;
  Send(m);
end;

-- A core declines when it holds the line, has a request or eviction of it
-- outstanding, or is being taken offline. Room is not modelled, so a core
-- may always decline.
function MayAcceptStash(c: Core; l: Line): boolean;
begin
  return cache[c][l].state = CacheI & !cache[c][l].stash
         & (cache[c][l].request.phase = Idle & cache[c][l].eviction.phase = Idle
            | !DeclinesWhileRequesting())
         & !(OfflineFencesOffers() & closing & c = OFFLINE_CORE);
end;

function MayIssue(): boolean;
begin
  return Outstanding() < REQUEST_LIMIT & netCount + 3 <= NET_SIZE;
end;

-- The lines above 0 serve to force demotion, promotion and back-invalidation
-- of line 0.
function Uses(r: Requester; l: Line): boolean;
begin
  return l = 0 & (r < LINE_USERS | r = IO_NODE) | r = 0;
end;

ruleset c: Core; l: Line do

  ruleset op: Opcode do
    rule "core request"
      (!IsStashOnce(op) | STASH_ONCE_CORE) & Uses(c, l) & !Offline(c) & cache[c][l].request.phase = Idle & EvictionDone(c, l)
      & !cache[c][l].stash
      & !(OTHER_LINES_CLEAN & l > 0 & op = ReadShared)
      & (IsStashOnce(op) & STASH_ONCE_CORE & (c != STASH_TARGET | STASH_SELF) & l = 0
         | (op = ReadShared | op = ReadUnique) & cache[c][l].state = CacheI
         | op = CleanUnique & CORE_UPGRADES & cache[c][l].state = CacheS
         | (op = MakeUnique & CORE_UPGRADES & MAKE_UNIQUE | op = AtomicLoad & CORE_ATOMICS)
           & (cache[c][l].state = CacheI | cache[c][l].state = CacheS))
      & MayIssue()
    ==>
    begin
      cache[c][l].request.phase := Sent;
      cache[c][l].request.opcode := op;
      cache[c][l].request.afterDrop := false;
      undefine cache[c][l].dropped;
      SendRequest(c, l, op, SlotRequest, false);
    end;
  end;

  -- The requester rules forbid this request, and the specification gives
  -- what the slice and the core then do.
  rule "core upgrade after a silent drop"
    UPGRADE_AFTER_DROP & CORE_UPGRADES & Uses(c, l) & !Offline(c)
    & cache[c][l].request.phase = Idle & EvictionDone(c, l) & !cache[c][l].stash
    & cache[c][l].state = CacheI & !isundefined(cache[c][l].dropped) & MayIssue()
  ==>
  begin
    cache[c][l].request.phase := Sent;
    cache[c][l].request.opcode := CleanUnique;
    cache[c][l].request.afterDrop := true;
    undefine cache[c][l].dropped;
    SendRequest(c, l, CleanUnique, SlotRequest, false);
  end;

  rule "core evict"
    CORE_EVICTIONS & cache[c][l].request.phase = Idle & cache[c][l].eviction.phase = Idle
    & (cache[c][l].state = CacheS | cache[c][l].state = CacheE) & MayIssue()
  ==>
  begin
    DropLine(c, l);
    cache[c][l].eviction.phase := Sent;
    cache[c][l].eviction.opcode := Evict;
    SendRequest(c, l, Evict, SlotEviction, false);
  end;

  rule "core writeback"
    CORE_EVICTIONS & cache[c][l].request.phase = Idle & cache[c][l].eviction.phase = Idle
    & cache[c][l].state = CacheM & MayIssue()
  ==>
  begin
    cache[c][l].eviction.phase := Sent;
    cache[c][l].eviction.opcode := WriteBackFull;
    cache[c][l].eviction.mark := WbDirty;
    cache[c][l].eviction.fresh := cache[c][l].fresh;
    DropLine(c, l);
    SendRequest(c, l, WriteBackFull, SlotEviction, false);
  end;

  rule "core drops a clean line"
    SILENT_DROPS & (ANY_CORE_DROPS | PURGE & c = OFFLINE_CORE) & cache[c][l].request.phase = Idle
    & !(OTHER_LINES_CLEAN & l > 0)
    & (cache[c][l].state = CacheS | cache[c][l].state = CacheE)
  ==>
  begin
    DropLine(c, l);
    if UPGRADE_AFTER_DROP then
      cache[c][l].dropped := true;
    end;
  end;

  rule "core store"
    cache[c][l].state = CacheE & !(OTHER_LINES_CLEAN & l > 0)
  ==>
  begin
    StaleOthers(l);
    cache[c][l].state := CacheM;
    cache[c][l].fresh := true;
  end;

  rule "core resend request"
    credits[c] > 0 & cache[c][l].request.phase = Retried & netCount < NET_SIZE
  ==>
  begin
    credits[c] := credits[c] - 1;
    cache[c][l].request.phase := Sent;
    SendRequest(c, l, cache[c][l].request.opcode, SlotRequest, true);
  end;

  rule "core resend eviction"
    credits[c] > 0 & cache[c][l].eviction.phase = Retried & netCount < NET_SIZE
  ==>
  begin
    credits[c] := credits[c] - 1;
    cache[c][l].eviction.phase := Sent;
    SendRequest(c, l, cache[c][l].eviction.opcode, SlotEviction, true);
  end;

end;

ruleset l: Line; op: Opcode do
  rule "io request"
    (IO_REQUESTS | STASH_WRITES | STASH_ONCE_IO) & Uses(IO_NODE, l) & io.phase = Idle
    & (IO_REQUESTS & (op = ReadOnce | op = WriteUniqueFull | op = WriteUniquePtl)
       | STASH_WRITES & IsWriteStash(op) | STASH_ONCE_IO & IsStashOnce(op))
    & MayIssue()
  ==>
  begin
    io.phase := Sent;
    io.opcode := op;
    io.line := l;
    SendRequest(IO_NODE, l, op, SlotRequest, false);
  end;
end;

rule "io resend"
  credits[IO_NODE] > 0 & io.phase = Retried & netCount < NET_SIZE
==>
begin
  credits[IO_NODE] := credits[IO_NODE] - 1;
  io.phase := Sent;
  SendRequest(IO_NODE, io.line, io.opcode, SlotRequest, true);
end;

-- =============================================================================
-- Network and home rules
-- =============================================================================

ruleset j: NetIndex do
  rule "deliver"
    j < netCount & net[j].kind != SnpStash
  ==>
  var
    m : Message;
  begin
    m := net[j];
    Take(j);
    if m.target = HOME_NODE then
      switch m.kind
        case Request:
          HomeRequest(m);
        case SnpResp, SnpRespFwded, SnpRespData, SnpRespDataFwded:
          HomeSnoopResponse(m);
        case CompAck, CopyBackWrData, NonCopyBackWrData:
          HomeData(m);
        case StashAccept, StashDecline:
          HomeStashAnswer(m);
      else
        error "unexpected message at home";
      end;
    elsif m.target = IO_NODE then
      IoResponse(m);
    else
      switch m.kind
        case SnpOnce, SnpUnique, SnpInvalidate, SnpSharedFwd, SnpUniqueFwd:
          CoreSnoop(m);
      else
        CoreResponse(m);
      end;
    end;
  end;
end;

-- The core chooses freely where the rules let it accept.
ruleset j: NetIndex; take: boolean do
  rule "core answers a stash offer"
    (STASH_WRITES | STASH_ONCE_IO | STASH_ONCE_CORE) & j < netCount & net[j].kind = SnpStash
    & (!take | MayAcceptStash(net[j].target, net[j].line))
  ==>
  var
    m : Message;
    a : Message;
    c : Core;
    l : Line;
  begin
    m := net[j];
    Take(j);
    c := m.target;
    l := m.line;
    if take then
      a := NewMessage(StashAccept, c, HOME_NODE, l);
      cache[c][l].stash := true;
      undefine cache[c][l].dropped;
    else
      a := NewMessage(StashDecline, c, HOME_NODE, l);
    end;
    a.tracker := m.tracker;
    Send(a);
  end;
end;

ruleset t: Tracker do
  rule "lookup"
    tracker[t].phase = TrkLookup
  ==>
  begin
    if IsStashOnce(tracker[t].opcode) then
      StashOnceHead(t);
    else
      Lookup(t);
    end;
  end;

  rule "clear declined stash"
    STASH_WRITES & tracker[t].phase = TrkActive & tracker[t].clearDue
  ==>
  begin
    ClearStashEntry(t);
  end;

  rule "replay parked lookup"
    tracker[t].phase = TrkParked & tracker[t].woken
  ==>
  begin
    Lookup(t);
  end;
end;

rule "toggle victim enable"
  VICTIM_TOGGLE
==>
begin
  victimEnable := !victimEnable;
end;

rule "toggle stash enable"
  STASH_TOGGLE
==>
begin
  stashEnable := !stashEnable;
end;

rule "back-invalidation without snoops"
  binv.active & !exists c: Core do binv.snoopWait[c] end
==>
begin
  CompleteBinv();
end;

-- =============================================================================
-- Offline core and purge
-- =============================================================================

-- From here on the core declines every offer, before it completes its
-- accepted stashes and flushes.
rule "core stops taking stashes"
  PURGE & (STASH_WRITES | STASH_ONCE_IO | STASH_ONCE_CORE) & !closing
==>
begin
  closing := true;
end;

-- Software takes the core offline once it has flushed and stopped.
rule "mark core offline"
  PURGE & !offline
  & forall l: Line do
      cache[OFFLINE_CORE][l].state = CacheI & cache[OFFLINE_CORE][l].request.phase = Idle
      & cache[OFFLINE_CORE][l].eviction.phase = Idle & !cache[OFFLINE_CORE][l].stash
    end
  & credits[OFFLINE_CORE] = 0 & owed[OFFLINE_CORE] = 0
  & (closing | !OfflineFencesOffers() | !(STASH_WRITES | STASH_ONCE_IO | STASH_ONCE_CORE))
==>
begin
  offline := true;
end;

rule "start purge"
  offline & purge = PurgeIdle
==>
begin
  purge := PurgeBusy;
end;

rule "purge operation"
  purge = PurgeBusy
==>
begin
  PurgeSet();
  purge := PurgeDone;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  undefine net;
  netCount := 0;
  for c: Core do
    for l: Line do
      undefine cache[c][l];
      cache[c][l].state := CacheI;
      cache[c][l].stash := false;
      cache[c][l].request.phase := Idle;
      cache[c][l].eviction.phase := Idle;
    end;
  end;
  undefine io;
  io.phase := Idle;
  for r: Requester do
    credits[r] := 0;
    owed[r] := 0;
  end;
  for t: Tracker do
    ClearTracker(t);
  end;
  for a: AckIndex do
    undefine ack[a];
    ack[a].busy := false;
  end;
  reservedTrk := 0;
  grantPointer := 0;
  FreeWay();
  FreeVictim();
  undefine binv;
  binv.active := false;
  for l: Line do
    memoryFresh[l] := true;
  end;
  victimEnable := VICTIM_RESET;
  offline := false;
  closing := false;
  stashEnable := STASH_RESET;
  purge := PurgeIdle;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

function OperationsOn(l: Line): 0 .. TRACKER_COUNT + ACK_COUNT + 1;
var
  n : 0 .. TRACKER_COUNT + ACK_COUNT + 1;
begin
  n := 0;
  for t: Tracker do
    if tracker[t].phase = TrkActive & tracker[t].line = l then n := n + 1; end;
  end;
  for a: AckIndex do
    if ack[a].busy & ack[a].line = l then n := n + 1; end;
  end;
  if binv.active & binv.line = l then n := n + 1; end;
  return n;
end;

invariant "exclusive ownership"
  forall l: Line do
    forall a: Core do
      (cache[a][l].state = CacheE | cache[a][l].state = CacheM)
      -> forall b: Core do b = a | cache[b][l].state = CacheI end
    end
  end;

invariant "cached copies hold the last write"
  forall c: Core do
    forall l: Line do
      cache[c][l].state != CacheI -> cache[c][l].fresh
    end
  end;

invariant "the last write is never lost"
  forall l: Line do
    memoryFresh[l]
    | (exists c: Core do cache[c][l].state = CacheM & cache[c][l].fresh end)
    | (exists c: Core do
         cache[c][l].eviction.phase != Idle & cache[c][l].eviction.opcode = WriteBackFull
         & cache[c][l].eviction.mark = WbDirty & cache[c][l].eviction.fresh
       end)
    | (exists i: NetIndex do
         i < netCount & net[i].line = l & net[i].fresh
         & ((net[i].kind = SnpRespData | net[i].kind = SnpRespDataFwded | net[i].kind = CopyBackWrData)
            & net[i].mark = WbDirty
            | net[i].kind = CompData & net[i].state = CacheM)
       end)
    | (exists i: NetIndex do
         i < netCount & net[i].line = l & net[i].kind = Comp & net[i].target < CORE_COUNT
         & net[i].slot = SlotRequest & cache[net[i].target][l].request.opcode = MakeUnique
       end)
    | (exists t: Tracker do
         tracker[t].phase = TrkActive & tracker[t].line = l
         & (tracker[t].opcode = MakeUnique | tracker[t].opcode = WriteUniqueFull
            | tracker[t].opcode = WriteUniqueFullStash & tracker[t].completion
            | tracker[t].baseKnown & tracker[t].baseFresh)
       end)
  end;

invariant "directory superset"
  forall c: Core do
    forall l: Line do
      cache[c][l].state != CacheI
      -> (HitWay(l) & Lists(way.entry, c))
         | (HitVictim(l) & Lists(victim.entry, c))
         | exists i: NetIndex do
             i < netCount & net[i].target = c & net[i].line = l
             & (net[i].kind = SnpUnique | net[i].kind = SnpInvalidate | net[i].kind = SnpUniqueFwd)
           end
    end
  end;

invariant "one directory per line"
  forall l: Line do !(HitWay(l) & HitVictim(l)) end;

-- The purge may empty a locked location, which then keeps the line.
function HoldsLock(loc: Location; l: Line): boolean;
begin
  switch loc
    case LocWay:
      return HitWay(l)
             | way.entry.format = FmtInv & !isundefined(way.line) & way.line = l;
    case LocVictim:
      return HitVictim(l)
             | victim.state = VicFree & !isundefined(victim.line) & victim.line = l;
  end;
  return true;
end;

invariant "lock locations hold their lines"
  forall t: Tracker do
    tracker[t].phase = TrkActive -> HoldsLock(tracker[t].location, tracker[t].line)
  end
  & forall a: AckIndex do
      ack[a].busy -> HoldsLock(ack[a].location, ack[a].line)
    end;

invariant "one operation per line"
  forall l: Line do
    OperationsOn(l) <= 1
  end;

-- Something that will raise a wake event exists for every parked tracker.
invariant "parked trackers are woken"
  forall t: Tracker do
    tracker[t].phase = TrkParked & !tracker[t].woken
    -> binv.active
       | exists u: Tracker do
           u != t
           & (tracker[u].phase = TrkActive & tracker[u].location != LocNone
              | tracker[u].phase = TrkLookup
              | tracker[u].phase = TrkParked & tracker[u].woken)
         end
       | exists a: AckIndex do ack[a].busy & ack[a].location != LocNone end
  end;

invariant "reserved trackers are free"
  reservedTrk <= TRACKER_COUNT
  & (exists t: Tracker do tracker[t].phase = TrkFree end | reservedTrk = 0);

invariant "requester waits for its own eviction"
  forall c: Core do
    forall l: Line do
      !(cache[c][l].request.phase != Idle & cache[c][l].eviction.phase != Idle)
    end
  end;

invariant "offline core holds no line"
  offline -> forall l: Line do cache[OFFLINE_CORE][l].state = CacheI end;

invariant "an accepted stash is the one transaction of its core for the line"
  !(STASH_WRITES | STASH_ONCE_IO | STASH_ONCE_CORE)
  | forall c: Core do
    forall l: Line do
      cache[c][l].stash
      -> cache[c][l].request.phase = Idle & cache[c][l].eviction.phase = Idle
         & cache[c][l].state = CacheI
    end
  end;

-- The accept in flight, a tracker serving it, or its CompData in flight.
invariant "an accepted stash is served"
  !(STASH_WRITES | STASH_ONCE_IO | STASH_ONCE_CORE)
  | forall c: Core do
    forall l: Line do
      cache[c][l].stash
      -> (exists i: NetIndex do
            i < netCount & net[i].line = l
            & (net[i].kind = StashAccept & net[i].source = c
               | net[i].kind = CompData & net[i].target = c & net[i].slot = SlotStash)
          end)
         | exists t: Tracker do
             tracker[t].phase != TrkFree & tracker[t].line = l & tracker[t].requester = c
             & tracker[t].slot = SlotStash & (tracker[t].phase != TrkActive | tracker[t].ackWait)
           end
    end
  end;

-- A pinned way and a draining entry may still list the core, until their
-- back-invalidation frees them.
invariant "purged core left in no precise entry"
  purge = PurgeDone
  -> !(way.entry.format != FmtInv & !way.pinned & Precise(way.entry) & Lists(way.entry, OFFLINE_CORE))
     & !(victim.state = VicValid & Precise(victim.entry) & Lists(victim.entry, OFFLINE_CORE));

liveness "every request completes and the purge ends"
  !COMPLETION
  | netCount = 0 & Outstanding() = 0 & !binv.active & purge != PurgeBusy
  & forall t: Tracker do tracker[t].phase = TrkFree end
  & forall c: Core do forall l: Line do !cache[c][l].stash end end
  & forall a: AckIndex do !ack[a].busy end;
