=====================================
Malkoha-HN Protocol Models
=====================================

1. Design
=========

The coherence protocol of the slice is checked with two Murphi models,
which are run by the rumur model checker. ``model/mhn_msg.m`` models the
messages between the requesters and the home node, with the home-side
serialization, the directory formats, the victim directory,
back-invalidation, the CompAck table, retry and credit grant.
``model/mhn_pipe.m`` models the directory pipeline cycle by cycle from D0
to D4, with the single port, the same-set stall, the victim edits decided
in D3, the back-invalidation clear, the locks of the CompAck table and the
wake events of parked lookups.

``scripts/run_models.sh`` builds each configuration as a copy of a model
with its constants set, compiles the generated checker with
``gcc -O2 -mcx16``, and runs it with a limit of 300 s. ``make model`` calls
the script. The run fails on a violation, a deadlock, a time-out, a missing
tool, a constant that is not found, or a result line that cannot be parsed.
The models are not run in CI.

2. Message model
================

2.1 Contents
------------

The message model contains three caching cores (0 to 2), one I/O
requester, the home node and a network. A core holds each line in I, S, E
or M, and has one request slot and one eviction slot per line, so an
Evict or WriteBackFull can be pending beside a later request. The I/O
requester has one slot.

The home node holds the trackers, the CompAck table, the same-line chains,
one directory set of one way, one victim entry, one back-invalidation slot,
the owed-credit counts, the reserved-tracker count and the round-robin
grant pointer. Each request makes one atomic lookup and update of the
directory, and the flows follow the flow table of the architecture.

A miss that needs the way demotes its entry into the free victim entry,
and a victim hit with a valid new state is promoted into the way, swapping
the way's entry into the victim slot when the way is taken and not locked.
A lookup that leaves the way free refills it from an unlocked valid victim
entry. A lookup that needs a victim entry and finds none starts a
back-invalidation of the victim entry (SnpUnique to an owner,
SnpInvalidate to sharers) and parks, and the freed entry is reserved for
it. With the victim enable bit clear, the way is back-invalidated in place
and pinned instead. A core answers these snoops from its cache or from a
pending writeback. A lookup that hits a pinned way or a draining entry
waits for the back-invalidation and replays. In msg_victim software may
clear and set the victim enable bit at any time.

A lookup that parks without starting a back-invalidation replays after the
next wake event. The wake events are the completion of a tracker that
holds a lock, the release of a CompAck entry and the completion of the
back-invalidation. A replay that still finds no room parks again. The
round-robin order of replays is not modelled, so any parked tracker may
replay first.

A read (ReadShared, ReadUnique, CleanUnique or MakeUnique) that is about
to send the response that its requester acknowledges, with every snoop
response in and nothing else owed, claims a free CompAck entry. The
response carries the entry as its DBID. The line, the lock and the chain
position move to the entry, and the tracker frees and may be granted as a
credit. CompAck to the entry frees it, lets its chain successor look up
and drops its lock. A read that sent a forwarding snoop keeps the tracker
index. When no entry is free, the tracker waits for CompAck itself.

A line is released at the points of the release table, and the successor
in the chain then does its lookup. A message that the receiving state does
not expect stops the run with an error, and so does a response for a
tracker that is free or that holds another line, or a CompAck for a
CompAck entry that is free or that holds another line.

The table below gives the scaling of the directory formats.

=========== ====================== ===============================
Format      Slice                  Model
=========== ====================== ===============================
EX          one 6-bit pointer      one pointer
SH1 to SH3  one to three pointers  one pointer (SH1)
COARSE      16 groups of 4 cores   2 groups, cores {0, 1} and {2}
=========== ====================== ===============================

A second sharer therefore converts the entry to COARSE, as a fourth
sharer does in the slice.

Data is modelled as a freshness bit on every copy (cache lines, pending
writebacks, messages, memory and the base line held by a tracker). A
write of a line clears the bit on every other copy, so the bit is true
exactly where the copy equals the last write in the serialization order of
that line. This is a version counter folded to the two values that the
invariants need.

The network is one unordered pool of at most 8 messages for all channels,
kept sorted so that equal pools are one state. No ordering is assumed,
even within one channel between one pair of nodes, so the protocol must
not rely on any.

2.2 Invariants
--------------

The checks below run in every state of every configuration, except the
liveness check, which runs in the configurations marked in section 2.3.

================================== =============================================================
Check                              Meaning
================================== =============================================================
exclusive ownership                A line in E or M at one core is invalid at every other core
cached copies hold the last write  Every valid cache line is fresh
the last write is never lost       Memory is fresh, or a fresh dirty copy exists in a cache,
                                   pending writeback, message or tracker, or a full-line write
                                   of the line is in progress (a MakeUnique tracker or its
                                   Comp on the way)
directory superset                 Every valid copy is listed by the entry of its line, or an
                                   invalidating snoop to that core is in flight
one directory per line             No line is held in the way and the victim entry at once
lock locations hold their lines    The way or victim entry locked by a tracker or CompAck entry
                                   holds its line
one operation per line             At most one tracker past its lookup, CompAck entry or
                                   back-invalidation works on a line
parked trackers are woken          A parked tracker has a wake event pending, or a lock holder,
                                   a back-invalidation or a tracker about to look up exists
reserved trackers are free         The reserved count never exceeds the free trackers
requester waits for its eviction   No core has a request and an eviction pending on one line
no message to a reused tracker     Checked on receipt, as an error, for trackers and CompAck
                                   entries
deadlock                           Checked by the model checker (stuttering detection)
every request completes            From every state a state with no message, request, busy
                                   tracker, CompAck entry or back-invalidation is reachable
                                   (liveness)
================================== =============================================================

ReadOnce and atomics are checked where their data is produced: memory
read for a ReadOnce must be fresh, and the base line of an atomic must be
fresh. The owner's copy returned for SnpOnce is covered by the cache
invariant.

2.3 Configurations
------------------

A single configuration with every request type did not finish within
300 s, so the model is run in the configurations below. Each sets the
constants at the top of the model. In the configurations with two lines,
line 1 is used by core 0 alone, and it serves to force demotion,
promotion, refill and back-invalidation of line 0. Every configuration has
one way and one victim entry, and those with the CompAck table have one
entry in it.

============= ===== ======== ======== ======= ======== ==================================
Name          Lines Trackers Requests CompAck Liveness Request mix and victim enable
============= ===== ======== ======== ======= ======== ==================================
msg_upgrade   1     2        2        yes     no       ReadShared, ReadUnique,
                                                       CleanUnique, MakeUnique, Evict,
                                                       WriteBackFull, store
msg_io        1     2        2        no      no       core reads, Evict, WriteBackFull,
                                                       store, ReadOnce, WriteUniqueFull,
                                                       WriteUniquePtl
msg_atomic    1     2        2        no      no       core reads, Evict, WriteBackFull,
                                                       store, AtomicLoad
msg_retry     2     1        2        no      no       core reads, Evict, WriteBackFull,
                                                       store
msg_victim    2     1        1        no      no       core reads, Evict, WriteBackFull,
                                                       store, victim enable toggled
msg_ack       2     1        2        yes     yes      core reads, store, victim
                                                       disabled from reset
msg_chain     2     3        3        no      no       ReadShared, ReadUnique, store,
                                                       victim disabled from reset
msg_ack_chain 2     3        2        yes     yes      ReadShared, ReadUnique, store,
                                                       victim disabled from reset
============= ===== ======== ======== ======= ======== ==================================

"Requests" is the limit on requests outstanding across all requesters. A
tracker or CompAck entry can outlive the request that its requester sees
as complete (a writeback waiting for its data, a forwarded read waiting
for the owner's answer, a CompAck on its way), so RetryAck and CreditGrant
occur with one request as well. They occur in msg_retry, msg_victim,
msg_ack, msg_chain and msg_ack_chain. With the CompAck table, two requests
already form a chain of three holders of one line (an entry and two
trackers).
"Liveness" says whether the run checks that every request completes. The
other invariants and deadlock detection run in every configuration.

3. Pipeline model
=================

The pipeline model has two sets of one way, one victim entry, four lines
(two per set), two lookups in flight or parked, a clear operation of the
back-invalidation and one CompAck entry. A lookup leaves its line valid or
invalid. Each clock the port takes the pending D4 write, or else one read
of a set that is not stalled. Every stage works from the state at the
start of the cycle, and the row write and its victim edits take effect at
the end of it. The row is registered from the read. The victim compare and
the lock masks are registered in D1, and D3 decides on the registered row,
the registered masks together with the locks taken since, and the victim
state with the edits of operations in D4 applied. An entry matched by an
operation in D1 to D3 counts as locked.

A finished lookup that leaves its line valid keeps its way or victim entry
locked until it is released, or it hands its line and lock to the CompAck
entry, which keeps them until CompAck. A lookup that needs a free victim
entry and finds the entry valid and unlocked marks it draining and parks
as its owner. The clear frees the entry, keeps it for the owner and wakes
it. The owner gives the kept entry up when it decides again. Any other
lookup that cannot be placed, or that hits the draining entry, parks and
replays after the next wake event: the release of a finished lookup, the
release of the CompAck entry, the clear, or a decision that frees the way
or the victim entry. A wake event that comes while a lookup is between
its port request and its decision counts for that lookup, which then
replays at once if it parks.

The checks are listed below.

============================== ===========================================================
Check                          Meaning
============================== ===========================================================
decision on a stale row        The row used in D3 equals the stored row of its set
own write pending              No write of the same set is due when D3 decides
stale victim match             The D1 match agrees with the victim state seen in D3
two claims of one entry        A free victim entry is never claimed while an earlier claim
                               of it is still to be written
no line lost or duplicated     Every line is stored once exactly when the sequential result
                               of the committed operations says it is tracked
no line held twice             No line is in its way and the victim entry at once
lock locations hold their      The way or victim entry locked by a finished lookup or the
lines                          CompAck entry holds its line
owner parked again             An owner never parks on the replay after its clear
parked operations are woken    A parked lookup has a wake event pending, or a lock holder,
                               a draining entry, a clear or a lookup in flight exists
============================== ===========================================================

4. Results
==========

The table below was measured with ``scripts/run_models.sh``, the script
that ``make model`` runs, on an 8-thread host that other jobs shared at a
load average between 80 and 210. Times are wall-clock, include the
liveness pass where there is one and exclude the compile, which took 3 to
10 minutes per model on that host. A time-out is a failure.

============= ========= ========= ========
Run           Result    States    Time (s)
============= ========= ========= ========
msg_upgrade   time-out  410,000   300
msg_io        time-out  410,000   300
msg_atomic    time-out  410,000   300
msg_retry     time-out  none      300
msg_victim    pass      79,264    74
msg_ack       pass      52,667    196
msg_chain     time-out  830,000   300
msg_ack_chain pass      46,345    131
pipe          pass      497,953   42
============= ========= ========= ========

The five time-outs are listed as failures. Each ran beside other runs of
this table, and its state count is the last progress line printed before
the limit (msg_retry printed none). Before the
CompAck table and the wake events were added, and with the liveness
check, msg_upgrade, msg_io, msg_atomic and msg_retry passed on an idle
host within 94 s, and msg_chain in 170 s. They must be timed again
on an idle host, and cut down further if they still exceed the limit.

Every variant of section 6 reproduced its failure, all but one within
16 s. ``chain_behind_binv`` took 153 s and 300,069 states.
The multi-threaded search can reach a different failing check first, so
the state count of a variant differs between runs.

5. Rules for the specification
==============================

Each rule below was needed by the models, or is a decision that the
models had to make. Rules 5.1 to 5.5, 5.12 and 5.14 to 5.19 fail without
the rule, as section 6 shows.

5.1 A CleanUnique confirms the requester only by a pointer match (EX or
SH). A COARSE entry counts as not listing the requester, so the flow is
that of ReadUnique, with data.

5.2 SnpOnce to a pending writeback returns a copy and leaves the marking
unchanged. Only a snoop that passes the dirty data to memory or to a new
owner, or discards it for a full-line write, changes the marking.

5.3 WriteUniqueFull and WriteUniquePtl commit their write, send Comp and
release the line only after every snoop response.

5.4 A request for a line that a tracker holds joins the tail of that
tracker's chain. The back-invalidation slot takes a successor only when no
tracker holds the line.

5.5 A requester sends no other request for a line until its Evict or
WriteBackFull of that line has completed, retries included.

5.6 A ReadShared or ReadUnique that finds EX naming the requester itself
sends no snoop, is served from memory with E granted, and writes EX of
the requester.

5.7 A snooped core that holds no copy and has no pending writeback answers
every snoop with SnpResp in I, forwarding snoops included. The home then
reads memory, grants S for ReadShared and E for ReadUnique, and keeps the
state it wrote.

5.8 A pending writeback answers SnpSharedFwd by forwarding S and sending
dirty data to home (marking becomes clean), SnpUniqueFwd by forwarding M
or E (marking becomes invalid), SnpUnique by sending dirty data to home
(marking becomes invalid) and SnpInvalidate by discarding the data
(marking becomes invalid).

5.9 SnpInvalidate reaches a dirty owner only for MakeUnique and
WriteUniqueFull, which overwrite the whole line. Every other flow uses
SnpUnique or a forwarding snoop for an EX owner.

5.10 The S state is always clean. SnpSharedFwd to an owner in M writes
the dirty data to memory through the home.

5.11 A CreditGrant may arrive before the RetryAck it pays for. A
requester counts its credits and may spend one on any of its retried
requests.

5.12 D3 decides on the victim state with the edits of every earlier
operation that has not yet written applied. The registered D1 match
only names the entry.

5.13 A tracker that parks without starting a back-invalidation replays
after the next wake event. The wake events are the completion of a
tracker that holds a lock, the release of a CompAck entry and the
completion of a back-invalidation, and rules 5.18 and 5.19 add two more.
A replay that still finds no room parks again.

5.14 A CompAck entry holds its line in the same-line order. A request for
the line that arrives while the entry holds it joins the entry's chain,
and its successor looks up only after CompAck. The back-invalidation slot
takes a successor only when no tracker and no CompAck entry holds the
line. A core is therefore never snooped for the line before its CompAck
has arrived.

5.15 A CompAck entry keeps the way or victim-entry lock of its tracker
until CompAck. The locked location is neither demoted, nor chosen for
back-invalidation, nor drained.

5.16 The release of a CompAck entry is a wake event.

5.17 The clear that ends a back-invalidation keeps the freed location for
the tracker that started it, and that tracker gives it up at its next
decision whether it uses it or not.

5.18 A wake event that comes while a lookup is between its port request
and its PARK response counts for that lookup. A tracker that receives PARK
after such an event replays at once. Without this rule a lock that drops
after the D1 lock mask was registered, or after the decision, wakes
nothing, and the parked tracker may never replay.

5.19 A decision that frees a way or a victim entry (new state INV, with or
without a refill) is a wake event. A lookup that has matched a victim
entry in D1 locks it until its own decision, and when that decision frees
the entry no tracker lock drops.

5.20 A read that sent a forwarding snoop never hands over to the CompAck
table, even when the owner answers SnpResp and the home sends the data
from memory.

5.21 The phrase "a line that no tracker holds" in the rule for
back-invalidation against a new request (Malkoha-HN Interface
Specification, section 8.7) is read as "a line on which no tracker or
CompAck entry holds a lock". A tracker that heads its line's chain but
has not made its update yet holds no lock, so the back-invalidation may
start, and that tracker's lookup then waits for it and replays. A probe
that asserted the literal rule at every back-invalidation start failed
with three trackers, three requests, the CompAck table and the victim
directory disabled, so the literal rule does not hold for the design
that the models describe.

6. Counterexamples
==================

Each counterexample below was found by running the model with one rule
taken out. The script applies the change to a copy and requires the
named check to fail. Each becomes a directed test, as the table below
shows.

====================================== ==========================================
Counterexample                         Directed test
====================================== ==========================================
6.1 CleanUnique on a COARSE entry      ``top_cu_lost``
6.2 ReadOnce crossing a writeback      ``top_readonce_wb_race``
6.3 I/O write completing early         ``top_io_write_snoop_wait``
6.4 Two chain heads                    ``top_chain_behind_binv``
6.5 Eviction overtaken by a re-read    ``top_evict_retry_order`` and the
                                       testbench's requester checker
6.6 Same-set stall removed             ``dir_directed`` (same-set requests back
                                       to back)
6.7 Victim edits hidden from D3        ``top_victim_claims``
6.8 CompAck entry outside the chain    ``top_ack_chain``
6.9 CompAck entry without the lock     ``dir_vic_locks`` (CompAck-entry locks
                                       on ways and victim entries)
6.10 CompAck release wakes nothing     ``top_a1_prompt`` and ``top_a1_delayed``
6.11 Freed entry not kept for its      ``dir_vic_binv`` (CLEARED keeps the
     owner                             location and the owner's replay uses it)
6.12 Wake event lost during a lookup   ``trk_flows`` (wake event between the
                                       acceptance and a PARK)
6.13 Freed entry wakes nothing         ``dir_vic_wake_pnr``
====================================== ==========================================

6.1 CleanUnique on a COARSE entry (``no_coarse_cleanunique_rule``,
msg_upgrade). Core 1 holds line A in S and sends CleanUnique, which is
delayed. Core 0 sends ReadUnique, which invalidates core 1 and writes
EX(0). Core 2 sends ReadShared, and SnpSharedFwd to core 0 makes the
entry COARSE with group {0, 1} marked. Core 1's CleanUnique finds its
group marked and receives Comp without data while it holds I. Failed
check: a core received Comp for CleanUnique without a copy. With rule 5.1
it receives CompData.

6.2 ReadOnce crossing a writeback (``snponce_marks_clean``, msg_io). Core
2 holds A in E and writes it. The I/O ReadOnce for A reaches home, and
core 2 sends WriteBackFull. SnpOnce reaches core 2, which answers from its
pending writeback with dirty data and, without rule 5.2, marks it clean.
The home passes the copy to the I/O requester. The writeback then
completes with clean data, which is dropped. Failed check: the last write
is never lost. With rule 5.2 the writeback data is dirty and is written.

6.3 I/O write completing early (``early_io_write_completion``, msg_io).
Core 0 holds A in E. A WriteUniqueFull sends SnpInvalidate to core 0 and
DBIDResp. The write data arrives and, without rule 5.3, the write is
committed before core 0 answers. Failed check: cached copies hold the
last write (core 0 still holds A with the old data).

6.4 Two chain heads (``chain_behind_binv``, msg_chain, victim disabled).
Core 0 holds A, whose entry is in the way. A ReadShared for A from core 1
is allocated and waits for the port. A miss for line B demotes the way,
and A goes to back-invalidation in place. A ReadShared for A from core 2
joins the back-invalidation slot instead of the tracker. When the
back-invalidation completes, both trackers look up A. Failed check: one
operation per line. With rule 5.4 core 2 waits behind core 1.

6.5 Eviction overtaken by a re-read (``request_during_eviction``,
msg_retry). Without rule 5.5 the search reaches one of two failures
first. In the first, core 0 holds B in E while the one tracker is busy,
and its Evict gets RetryAck. Core 0 then sends ReadShared for B, which is
served first and leaves core 0 in E with EX(0). The retried Evict is
resent with the next credit and removes core 0 from the entry. Failed
check: directory superset. In the second, core 2 holds A in M and sends
WriteBackFull and then ReadShared for A. The ReadShared reaches home
first, finds EX(2), is served from memory under rule 5.6 and installs
the old data. Failed check: cached copies hold the last write.

6.6 Same-set stall removed (``no_same_set_stall``, pipe). Two operations
on set 0 read the row in successive free cycles. The first writes in D4
while the second decides in D3 on the row it read before that write.
Failed check: decision on a stale row or own write pending.

6.7 Victim edits hidden from D3 (``pending_victim_edits_hidden``, pipe).
An operation on set 1 decides in D3 to demote its way into the free
victim entry. In the next cycle, while that write is due, an operation
on set 0 decides from the stored victim state and claims the same entry.
Failed check: two claims of one entry.

6.8 CompAck entry outside the chain (``ack_entry_drops_chain``,
msg_upgrade). Core 1 sends ReadUnique for A and core 0 ReadShared for A,
which is chained behind it. The ReadUnique misses, writes EX(1), and its
tracker sends CompData from memory and hands over to the CompAck entry.
Without rule 5.14 the ReadShared looks up at once, while core 1's CompData
is still on its way, and sends SnpSharedFwd to core 1, which would answer
SnpResp I and then install the line in E beside the new sharer. Failed
check: one operation per line. With rule 5.14 the ReadShared waits for
core 1's CompAck.

6.9 CompAck entry without the lock (``ack_entry_drops_lock``, msg_ack,
victim disabled). Core 0 sends ReadUnique for B, which takes the way,
and its tracker hands over to the CompAck entry with CompData on its way.
Core 2 sends ReadShared for A, which misses. Without rule 5.15 the way is
not locked, so it is back-invalidated in place and SnpUnique for B goes
to core 0 before its CompData arrives. Failed check: one operation per
line. With rule 5.15 the way is locked and the ReadShared parks until
CompAck.

6.10 CompAck release wakes nothing (``ack_release_no_wake``, msg_ack,
victim disabled). A read of A takes the way and hands over to the CompAck
entry. A miss for B finds the way locked by the entry, cannot
back-invalidate it and parks. Without rule 5.16 the CompAck frees the
entry but wakes nothing, and B stays parked with nothing left to wake it.
Failed check: parked trackers are woken. This is review finding A1.

6.11 Freed entry not kept for its owner (``clear_keeps_no_entry``, pipe).
A1 is placed in the way of set 0 and B0 in the way of set 1. A miss for
A0 demotes A1 into the victim entry. A miss for B1 needs the victim entry,
finds A1 valid and unlocked, marks it draining and parks as its owner. The
clear frees the entry. Before B1 replays, a new lookup of A1 misses, finds
A0 unlocked in the way and demotes it into the free entry. Failed check:
owner parked again. With rule 5.17 the entry is kept for B1.

6.12 Wake event lost during a lookup (``wake_lost_in_pipeline``, pipe). A
finished lookup holds the victim entry locked. A miss in the other set
needs the victim entry, and its D3 decision sees the lock and parks it
without a back-invalidation. The lock is released while that lookup is in
D4, before its tracker is parked, and nothing else is left to wake it.
Failed check: parked operations are woken. With rule 5.18 the tracker
replays at once.

6.13 Freed entry wakes nothing (``freeing_not_a_wake_event``, pipe). A1
is in the victim entry, valid and unlocked. A lookup of A1 that leaves it
invalid is in D1 to D3, so its match locks the entry. A miss for B1, whose
way holds B0 unlocked, decides in D3, finds the only victim entry locked
and parks without a back-invalidation. The A1 lookup then frees the entry,
and its tracker completes without a lock. Failed check: parked operations
are woken. With rule 5.19 the freeing decision wakes B1, which demotes B0
into the freed entry.

The pipeline model also reproduces 6.9 (``ack_entry_drops_lock_pipe``:
a miss demotes the way that a CompAck entry locks, failed check: lock
locations hold their lines) and 6.10 (``ack_release_no_wake_pipe``: a
lookup parked on locks held by two CompAck entries is never woken, failed
check: parked operations are woken).

A probe that counted the D1 match as locked only from D2 onward found no
failure in the pipeline model, because D3 decides on the victim state
with pending edits applied (rule 5.12). The lock from D1 is kept as the
architecture states it.

7. Limits of the models
=======================

The message model leaves out the items below, because each would exceed
the time limit or is outside the protocol.

* One configuration with every request type, more than two requests in
  flight, more than one in msg_victim, and more than three trackers.
* The liveness check in msg_upgrade, msg_io, msg_atomic, msg_retry,
  msg_victim and msg_chain. Its backward pass dominated the run time on
  the shared host (section 4), and msg_victim with liveness stopped at the
  time limit in that pass after 70,000 states. These configurations still
  check every invariant, a stranded parked tracker included, and
  deadlock. Liveness is checked only with the victim directory disabled
  (msg_ack and msg_ack_chain).
* Evict and WriteBackFull in msg_ack, msg_chain and msg_ack_chain.
  Pending writebacks answering back-invalidation snoops are checked in
  msg_retry and msg_victim.
* Line 1 used by cores 1, 2 and the I/O requester.
* The CompAck table in msg_io, msg_atomic, msg_retry, msg_victim and
  msg_chain. The table is checked with the upgrades (msg_upgrade), with
  retry and in-place back-invalidation (msg_ack) and with chains of three
  holders (msg_ack_chain), always with one entry. The victim enable toggle is not
  checked together with the table, and neither is a full table beside a
  free one.
* More than one back-invalidation slot. A second back-invalidation can
  only be wanted in msg_victim, with a draining victim entry and the
  victim enable bit cleared, and its tracker then parks until the slot
  frees. The ordering of a replay against the other parked trackers and
  against new lookups is not modelled, so any parked tracker may replay
  first.
* The clear operation through the pipeline. In the message model the
  freed location becomes free, and is kept for its owner, when the last
  snoop response arrives.
* AtomicStore, AtomicSwap and AtomicCompare, which differ from AtomicLoad
  only in the final response. Operand values and the ALU are not
  modelled.
* Silent drops of S copies. An Evict that leaves a COARSE entry
  unchanged gives the same superset.
* More than one write per ownership. A second store in M changes nothing
  in the freshness abstraction.
* PLRU choice, retired ways, ECC, scrub, purge, offline cores, field-check
  errors, AXI error responses, data-buffer reservation and the write-ID
  order in the AXI unit. A memory write takes effect when it is entered
  in the outstanding-write table, and a CompAck entry is claimed in the
  same step as the response that names it.

The pipeline model leaves out the protocol flows, the ECC extra cycle in
D3, the ordering of replays against new lookups, more than one victim
entry (and with it the choice of another entry when the PLRU entry is
matched in D1), more than two lookups, more than one CompAck entry, the
victim enable bit with its in-place back-invalidation and pinned ways,
and the uncorrectable way under a CompAck lock.
