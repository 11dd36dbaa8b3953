=====================================
Malkoha-HN Protocol Models
=====================================

1. Design
=========

The coherence protocol of the slice is checked with two Murphi models,
which are run by the rumur model checker. ``model/mhn_msg.m`` models the
messages between the requesters and the home node, with the home-side
serialization, the directory formats, the victim directory,
back-invalidation, the CompAck table, retry and credit grant, an
offline core with its purge, and home-side stashing. ``model/mhn_pipe.m`` models the banked
directory pipeline cycle by cycle from D0 to D4, with one lookup per cycle,
the macro output of each bank, the bank rule, the same-set stall, the victim edits committed at the end of
D3, the check of the D2 choices in D3, the second D2 pass of a corrected
row with the cancel of the operation behind it, the back-invalidation
clear, the locks of the CompAck table and the wake events of parked
lookups.

``scripts/run_models.sh`` builds each configuration as a copy of a model
with its constants set, generates a checker with one thread, compiles it
with ``gcc -O2 -mcx16``, and runs it with a limit of 300 s of processor
time on one core. A limit of 1800 s of wall-clock time stops a checker
that makes no progress on a loaded host. All checkers are compiled
first and then run, two side by side by default (``MODEL_BUILD_JOBS`` and
``MODEL_JOBS`` set the numbers). A checker is compiled again only when
its copy has changed.
``make model`` calls the script. The run fails on a violation, a deadlock,
a time-out, a missing tool, a constant that is not found, a build that
fails, or a result line that cannot be parsed. The models are not run in
CI.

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

=========== ====================== =====================================
Format      Slice                  Model
=========== ====================== =====================================
EX          one 6-bit pointer      one pointer
SH1 to SH3  one to three pointers  one pointer (SH1), or two (SH1 and
                                   SH2) where ``SHARER_POINTERS`` is 2
COARSE      16 groups of 4 cores   2 groups, cores {0, 1} and {2}
=========== ====================== =====================================

With one pointer a second sharer converts the entry to COARSE, as a
fourth sharer does in the slice. With two pointers the third sharer does,
and removing a core from SH2 leaves SH1 of the other core.

Data is modelled as a freshness bit on every copy (cache lines, pending
writebacks, messages, memory and the base line held by a tracker). A
write of a line clears the bit on every other copy, so the bit is true
exactly where the copy equals the last write in the serialization order of
that line. This is a version counter folded to the two values that the
invariants need.

A core may drop a line in S or E without an Evict while it has no request
for that line pending, as the requester rules of the specification allow.
The entry then lists a core that holds I. In msg_drop, msg_drop_evict and
msg_drop_lines every core may do this, and in msg_drop and msg_drop_lines
a core that has dropped its copy may also send CleanUnique from I, which
the requester rules forbid. The model then checks the outcome
that the specification gives for that case (Malkoha-HN Interface
Specification, section 8.3). An entry that lists the core by a pointer
gives Comp UC without data, the core keeps the line in I and sends
CompAck, and the entry becomes EX of the core. Any other entry gives
CompData as for ReadUnique. The next request of the core for the line
clears its mark of a dropped copy, so a second CleanUnique from I needs
another drop.

The network is one unordered pool of at most 8 messages for all channels,
kept sorted so that equal pools are one state. No ordering is assumed,
even within one channel between one pair of nodes, so the protocol must
not rely on any.

2.2 Offline core and purge
--------------------------

In the purge configurations (section 2.4) one core is the offline core.
It may drop a line in S or E without an Evict while it has no request
for that line pending, as the requester rules of the specification allow,
so that entries listing it outlive its copies. Software may mark it
offline once it holds no line, has no request or eviction pending, and is
neither owed nor holding a credit. A tracker or CompAck entry of its last
request may still be busy at that point, with the CompAck or the write
data on its way. From then on the core sends no request, and a snoop that
a flow or a back-invalidation would send to it is not sent and counts as
SnpResp in I. A forwarding snoop counted in this way makes the home read
memory (rule 5.24), and a back-invalidation with no snoop left completes
at once (rule 5.25).

Software then starts the purge. The model has one set, so the purge is
one purge operation, made as one atomic step at any point among the
steps of the other requesters. It therefore falls before, between and
after their lookups, promotions, demotions, refills, back-invalidation
starts and clears, which is the order that the directory pipeline gives
a purge and the operations of its set. The operation removes the offline
core from the way and from a valid victim entry as an Evict from that core
would, and frees a victim entry left INV. A pinned way and a draining
victim entry are left as they are. A way left INV that no tracker or
CompAck entry holds locked is refilled from the victim entry when that
entry is valid, unlocked and still valid after the purge. A way or victim
entry that the purge leaves INV under a lock keeps the line of the lock
until the lock drops (rule 5.22). The purge raises no wake event (rule
5.23).

Sets are independent in the directory (a victim entry holds a line of its
own set), so the walk over the other sets is not modelled.

2.3 Invariants
--------------

The checks below run in every state of every configuration, except the
liveness check, which runs in the configurations marked in section 2.4.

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
                                   holds its line, or the purge has left it INV with that line
one operation per line             At most one tracker past its lookup, CompAck entry or
                                   back-invalidation works on a line
parked trackers are woken          A parked tracker has a wake event pending, or a lock holder,
                                   a back-invalidation or a tracker about to look up exists
reserved trackers are free         The reserved count never exceeds the free trackers
requester waits for its eviction   No core has a request and an eviction pending on one line
no message to a reused tracker     Checked on receipt, as an error, for trackers and CompAck
                                   entries
offline core holds no line         The offline core holds every line in I
an accepted stash is the one       A core that has accepted a stash holds the line in I and has
transaction of its core for the    no request or eviction of it pending until the CompData
line                               arrives
an accepted stash is served        An accepted stash has its accept or its CompData in flight,
                                   or a tracker that serves it
purged core left in no precise     Once the purge operation is made, no way that is not pinned
entry                              and no valid victim entry holds EX, SH1 or SH2 listing the
                                   offline core
deadlock                           Checked by the model checker (stuttering detection)
every request completes and the    From every state a state with no message, request, busy
purge ends                         tracker, CompAck entry, back-invalidation or purge operation
                                   still to be made is reachable (liveness)
================================== =============================================================

A line lost by the purge (a holder left out of the entry, or an entry
freed or overwritten while a core holds the line) fails the directory
superset check.

ReadOnce and atomics are checked where their data is produced: memory
read for a ReadOnce must be fresh, and the base line of an atomic must be
fresh. The owner's copy returned for SnpOnce is covered by the cache
invariant.

2.4 Configurations
------------------

A single configuration with every request type did not finish within
300 s, so the model is run in the configurations below. Each sets the
constants at the top of the model. In the configurations with two lines,
line 1 is used by core 0 alone, and it serves to force demotion,
promotion, refill and back-invalidation of line 0. In msg_chain and
msg_drop_lines line 1 is read with ReadUnique only and is never written
or dropped (section 2.5). Every configuration has one way and one victim
entry, and those with the CompAck table have one entry in it.

=============== ===== ======== ======== ======= ======== ==================================
Name            Lines Trackers Requests CompAck Liveness Request mix and victim enable
=============== ===== ======== ======== ======= ======== ==================================
msg_upgrade     1     2        2        yes     no       ReadShared, ReadUnique,
                                                         CleanUnique, MakeUnique, Evict,
                                                         WriteBackFull, store
msg_drop        1     2        2        yes     no       ReadShared, ReadUnique,
                                                         CleanUnique, MakeUnique, store,
                                                         silent drops by every core,
                                                         CleanUnique from I after a drop
msg_drop_evict  1     2        2        yes     no       core reads, Evict, WriteBackFull,
                                                         store, silent drops by every core
msg_drop_lines  2     1        2        no      no       core reads, CleanUnique, store,
                                                         silent drops of line 0 by every
                                                         core, CleanUnique from I after a
                                                         drop
msg_io          1     2        2        no      no       core reads, Evict, WriteBackFull,
                                                         store, ReadOnce, WriteUniqueFull,
                                                         WriteUniquePtl
msg_atomic      1     2        2        no      no       core reads, Evict, WriteBackFull,
                                                         store, AtomicLoad
msg_retry       2     1        2        no      no       core reads, Evict, WriteBackFull,
                                                         store
msg_victim      2     1        1        no      no       core reads, Evict, WriteBackFull,
                                                         store, victim enable toggled
msg_ack         2     1        2        yes     yes      core reads, store, victim
                                                         disabled from reset
msg_chain       2     3        3        no      no       ReadShared, ReadUnique, store,
                                                         victim disabled from reset
msg_ack_chain   2     3        2        yes     yes      ReadShared, ReadUnique, store,
                                                         victim disabled from reset
msg_purge       2     1        1        no      no       core reads, Evict, WriteBackFull,
                                                         store, SH2, core 2 offline
msg_purge_ack   2     1        1        yes     yes      core reads, Evict, WriteBackFull,
                                                         store, SH2, core 2 offline, victim
                                                         disabled from reset
msg_purge_drain 3     2        2        no      no       core reads, store, core 1 offline
                                                         without silent drops, core 2 idle
=============== ===== ======== ======== ======= ======== ==================================

In the purge configurations the offline core drops clean lines without an
Evict (section 2.2), except in msg_purge_drain, where it loses its lines
only to snoops. msg_purge checks the purge against promotion, demotion and
refill, msg_purge_ack against in-place back-invalidation (pinned ways)
and CompAck entries, and msg_purge_drain against a draining victim entry.
Lines 1 and 2 of msg_purge_drain are used by core 0 alone, so that a third
line can drain the victim entry while the way is taken.

"Requests" is the limit on requests outstanding across all requesters. A
tracker or CompAck entry can outlive the request that its requester sees
as complete (a writeback waiting for its data, a forwarded read waiting
for the owner's answer, a CompAck on its way), so RetryAck and CreditGrant
occur with one request as well. They occur in msg_drop_lines, msg_retry,
msg_victim, msg_ack, msg_chain, msg_ack_chain and the three purge
configurations.
With the CompAck table, two requests already form a chain of three
holders of one line (an entry and two trackers).

"Liveness" says whether the run checks that every request completes and
that the purge ends. The other invariants and deadlock detection run in
every configuration.

2.5 Cuts for the time limit
---------------------------

msg_chain and msg_drop used up to about 250 s of processor time on a
shared host, close to the limit of 300 s, so both were cut as below.

msg_chain reads line 1 with ReadUnique only and never writes it
(``OTHER_LINES_CLEAN``). Line 1 is used by core 0 alone and msg_chain has
no eviction or silent drop, so its entry is INV whenever core 0 requests
it, and ReadShared then takes the flow of ReadUnique (E from memory, EX of
the requester). A store to line 1 changes only the data of line 1, and
the back-invalidation in place of a dirty line is still checked on line
0. The cut took msg_chain from 2,236,221 to 1,127,608 states.

msg_drop was split in two configurations. msg_drop keeps the upgrades and
CleanUnique from I and leaves out Evict and WriteBackFull, and
msg_drop_evict has Evict and WriteBackFull without upgrades. Silent drops
in one run with both an eviction and an upgrade are left out. Each such
pair without silent drops is checked in msg_upgrade. A split that kept
CleanUnique beside the evictions, without MakeUnique, was stopped after
960,000 states with its queue still growing.

msg_drop_lines adds silent drops and CleanUnique from I with two lines
and one tracker, so that they meet demotion, promotion, refill and
back-invalidation of line 0 and retry. Line 1 is cut as in msg_chain, and
it is never dropped. Two earlier forms that let core 0 drop line 1 were
stopped with their queues growing, with the CompAck table after 530,000
states (119,000 queued) and without it after 740,000 states (110,000
queued). Silent drops with two lines are therefore not checked with the
CompAck table.

A scalarset of trackers, so that the checker merges states that differ
only by tracker numbers, was tried on msg_drop and msg_chain and is not
used. With the heuristic symmetry reduction of the checker both were
still queueing states after about 230 s of run time, and so was msg_drop
with the exhaustive one, because the canonical form cost more time per
state than the merged states saved.

2.6 Home-side stashing
----------------------

In the stash configurations every stash request names core 0 as its
target. The I/O requester sends the write stashes, and the I/O requester
or core 1 sends StashOnceUnique and StashOnceShared. In msg_stash_once
core 0 may also send StashOnce naming itself. A request carries its
target in the field that a forwarding snoop uses for its requester. The
trackers follow the flows of the specification (Malkoha-HN Interface
Specification, section 14). A StashOnce at the head of its chain sends its
Comp, reads the enable bit and the offline mask and sends its offer in one
step. On accept it becomes a ReadUnique or ReadShared of the target and
looks up. A write stash reads the enable bit and the offline mask at its
lookup and writes EX of the target or INV. The commit of its write, its
Comp and the second read of the enable bit and the offline mask are one
step. The requester may receive the Comp at any later point, so only the
order of that read against other events matters, and every order is
reached with the read before or after them. A declined or unsent write
stash writes memory in the step of the answer and clears its entry in a
later step of its own, so other steps fall between the two.

A core answers an offer in a step of its own. It may accept only where the
requester rules of the specification allow it, and it may always decline,
which stands for the room at the core that the model does not track. A
core that accepts marks its line as waiting for the stash. The CompData to
it carries a transaction slot of its own that stands for the TxnID of the
accept, and a forwarding snoop on its behalf carries that slot to the
owner. A CompData for that slot at a core that accepted nothing stops the
run, as any unexpected message does. Software may clear and set the stash
enable bit at any step in the configurations that toggle it. In
msg_stash_offline core 0 is also the offline core. It stops taking
stashes in a step of its own, at any point, and can be marked offline only
after that, once it holds no line and no accepted stash.

The configurations below meet the stash flows with the other features of
the model. Core 2 is idle in all of them, and in msg_stash_offline,
msg_stash_victim and msg_stash_binv core 1 is idle too. Line 1 is used by
core 0 alone.

================= ===== ======== ======== ======= ======== ==============================
Name              Lines Trackers Requests CompAck Liveness Requests and victim enable
================= ===== ======== ======== ======= ======== ==============================
msg_stash_write   1     2        2        yes     no       write stashes from I/O, and
                                                           reads, CleanUnique,
                                                           MakeUnique, Evict,
                                                           WriteBackFull and stores of
                                                           cores 0 and 1
msg_stash_once    1     2        2        yes     no       StashOnce from core 1 and
                                                           from core 0, and reads,
                                                           upgrades, evictions, stores
                                                           and silent drops of cores 0
                                                           and 1
msg_stash_offline 1     2        2        yes     yes      all four stash requests from
                                                           I/O, and reads, evictions,
                                                           stores and silent drops of
                                                           core 0, which goes offline
                                                           and is purged
msg_stash_victim  2     1        2        no      no       all four stash requests from
                                                           I/O on line 0, and reads,
                                                           evictions and stores of core
                                                           0, victim enable toggled
msg_stash_binv    2     2        2        yes     yes      as msg_stash_victim, victim
                                                           disabled from reset
================= ===== ======== ======== ======= ======== ==============================

The stash enable bit is toggled in msg_stash_write, msg_stash_once and
msg_stash_offline, and it stays set in msg_stash_victim and
msg_stash_binv. msg_stash_write holds the case of review finding S1 (a
CleanUnique of the target behind a declined write stash), and
msg_stash_offline those of S2 and S3 (an offer crossing the offline mark,
and the enable bit cleared between the offer and the accept).
msg_stash_binv meets a StashOnce waiting for its answer with a
back-invalidation of its line in place, and a write stash whose EX entry
needs the way with a back-invalidation (review finding S4).

Each case in the list below was shown to be reached by a probe, a copy
of the configuration with one added invariant that fails when the case
occurs, run on this text. The probes are not part of ``make model``.

* In msg_stash_once, a forwarding snoop on behalf of the target, and an
  offer that reaches core 0 while its own StashOnce, which names core 0,
  is outstanding.
* In msg_stash_write, CompData to the target that claims the CompAck entry,
  and a CleanUnique of the target waiting while a declined write stash
  clears its entry.
* In msg_stash_offline, a purge that empties the way of a write stash under
  its lock, and an accept that arrives while the enable bit is clear or
  the core is offline.
* In msg_stash_victim, a clear whose freed way can be refilled from a valid
  victim entry.
* In msg_stash_binv, a back-invalidation of the line of a StashOnce that
  waits for its answer, and a write stash that parks or starts a
  back-invalidation for its EX entry.

On an earlier text of the stash rules, a probe found no back-invalidation
during the offer of a StashOnce with the victim directory enabled and two
trackers, because two lines always fit in the way and the victim entry.
msg_stash_binv therefore runs with the victim directory disabled.

Three wider configurations stopped at the limit of 300 s of processor
time and are not run: msg_stash_write and msg_stash_once with all three
cores and two sharer pointers (3,020,000 and 3,470,000 states when they
stopped), and msg_stash_victim with two trackers (2,020,000 states).

3. Pipeline model
=================

The pipeline model has two sets of one way, one victim entry, four lines
(two per set), two lookups in flight or parked, a clear operation of the
back-invalidation and one CompAck entry. In the configuration pipe each
set is a bank of its own, and in pipe_one_bank both sets share one bank.
pipe_three_sets has three sets of one line each in two banks (sets 0
and 2 in bank 0), three lookups and no CompAck table, so that three
operations on distinct sets, two of them in one bank, can meet the cancel
of rule 5.27. A lookup leaves its line valid or
invalid.

Each cycle one lookup or clear may be accepted at the port, and it is in
D0 in the next cycle. Every stage holds at most one operation. An
operation is not accepted while an operation on its set is in D0 to D3,
or while an operation of its bank is in D3, because that operation writes
its row in the D0 cycle of the new one. Every stage works from the state
at the start of the cycle.

Each bank has one macro output. The D0 read of an operation replaces the
output of its bank at the end of the cycle, and a write leaves it
unchanged, as the macro model of the RTL does. The operation in D1
registers the output of its bank as its row, together with the victim
compare and the lock masks. A row is therefore correct only if no other
read of its bank comes between its own read and the end of its D1 cycle.
The output is left undefined while no D1 operation of its bank is
present, because nothing else reads it, and a D1 operation that read an
undefined output would stop the run. In D2 the operation
drops a match on an entry that the commit of the last cycle gave another
line, and registers the victim state as its D2 choices see it, which lacks
the commit of the operation deciding in D3 in the same cycle. D3 decides
on the registered row, the registered masks together with the locks taken
since, and the D2 choices. If the operation just ahead changed the victim
entry at the end of its D3, and the decision reads or writes that entry,
the operation is replayed: it goes back to the port with no edit, because
the model has no second entry to choose. Otherwise the victim edit takes
effect at the end of D3 and the row write at the end of D4.

The row of an operation may need a second D2 pass, chosen freely on its
first D2 cycle. The operation then stays in D2 for one more cycle and
makes the D2 choices again, with the commit of the operation that decided
during its first pass. The operation in D1 in the first cycle is
cancelled and waits in the cancel register. It is sent again from D0 two
cycles after the cancel, ahead of any new operation, and nothing is
accepted in the cycle between. The operation in D0 goes on to D1 as
usual. Nothing is accepted from the second D2 cycle until the corrected
row has decided. D3 is empty in the cycle of the second pass, so the
decision after it has no commit ahead to check against. With the cancel
taken out (section 6.19), the operation in D1 and the one in D0 behind it
hold for the second D2 cycle instead, the held D0 operation reads again,
and the port takes nothing in the first D2 cycle. An entry matched
by an operation in D1 to D3 counts as locked.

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
stale victim match             The D1 match, after the drop in D2, agrees with the victim
                               state of the D2 choices
read and write in one bank     No D0 read meets a D4 write of its bank in one cycle
one operation per stage        No two operations are in one of the stages D0 to D4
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

The table below gives the run of every configuration by ``make model``
on the text of the models in this revision, with two checkers side by
side (``MODEL_JOBS=2``, and ``MODEL_BUILD_JOBS=3`` for the compiles),
each on one thread of an 8-thread host that other jobs shared. Processor
time is the user and system time of the checker, to which the limit of
300 s applies. Wall-clock time and the load (the 1-minute load average
when the run started) show how far the host was shared. The compiles,
about 17 minutes for all 51 checkers, are not included. Every
configuration passed.

=============== ====== ========= ============== ============== =====
Run             Result States    Processor (s)  Wall-clock (s) Load
=============== ====== ========= ============== ============== =====
msg_upgrade     pass   874,249   72             72             2.34
msg_drop        pass   1,585,836 139            139            2.34
msg_drop_evict  pass   700,559   59             59             2.09
msg_drop_lines  pass   1,029,462 135            136            2.03
msg_io          pass   1,324,670 128            129            2.03
msg_atomic      pass   967,598   84             84             2.02
msg_retry       pass   862,524   113            114            2.02
msg_victim      pass   79,264    11             11             2.00
msg_ack         pass   52,667    15             15             2.00
msg_chain       pass   1,127,608 150            152            2.00
msg_ack_chain   pass   46,345    12             12             2.00
msg_purge       pass   130,425   17             17             2.00
msg_purge_ack   pass   35,586    11             11             2.00
msg_purge_drain pass   668,853   117            118            2.00
pipe            pass   754,105   31             31             2.08
pipe_one_bank   pass   730,009   31             31             2.04
pipe_three_sets pass   859,478   48             48             2.03
=============== ====== ========= ============== ============== =====

The stash configurations of section 2.6 ran in the same ``make model``
run, with the results below.

================= ====== ========= ============== ============== =====
Run               Result States    Processor (s)  Wall-clock (s) Load
================= ====== ========= ============== ============== =====
msg_stash_write   pass   592,478   57             57             2.03
msg_stash_once    pass   1,149,638 98             98             2.02
msg_stash_offline pass   157,204   33             33             2.01
msg_stash_victim  pass   183,344   25             24             2.00
msg_stash_binv    pass   413,021   101            101            2.08
================= ====== ========= ============== ============== =====

msg_chain (150 s) and msg_drop (139 s) are the closest to the limit of
processor time. Before the cuts of section 2.5, the same host gave 220 s
for msg_chain (2,236,221 states) and 232 s for msg_drop (3,311,532
states), at loads of 6 to 18. The whole ``make model`` run took 30
minutes, of which 17 were compiles. The state counts of the pipeline
configurations did not change when the macro output was added, because
the output of a bank is defined only while it holds the row of the D1
operation.

The stash additions left the state counts of the other configurations
unchanged, and made their checkers slower, because the state and the set
of rules are larger. Run alone by hand on the same host at a load of 2
to 6 (rumur, gcc and the checker as the script runs them, timed with the
shell's ``time``), the msg_chain checker took 118 s of processor time on
the text before stashing and 132 s on this text, before a last change to
one condition of the write stash snoops that msg_chain does not reach. An earlier form of the
stash rules, without the configuration constants at the head of their
guards, took 167 s in a ``make model`` run.

Every variant reproduced its failure in the same run, as the table below
shows. The directed tests of section 6 were not run for this revision.
Those of 6.22 to 6.26 were written with the RTL of the stash flows and
pass in ``make test``.

============================ ========== ======= ============= ==============
Variant                      Result     States  Processor (s) Wall-clock (s)
============================ ========== ======= ============= ==============
no_coarse_cleanunique_rule   reproduced 521,236 42            43
drop_upgrade_installs        reproduced 3,782   0             0
snponce_marks_clean          reproduced 12,710  1             1
early_io_write_completion    reproduced 5,471   0             0
chain_behind_binv            reproduced 189,337 20            21
request_during_eviction      reproduced 8,582   1             1
no_same_set_stall            reproduced 2,457   0             0
no_second_choice_check       reproduced 91,398  3             3
second_pass_keeps_choices    reproduced 116,327 4             4
no_cancel_behind_second_pass reproduced 148,286 7             6
no_cancel_loses_lines        reproduced 159,904 6             6
cancel_sent_again_at_once    reproduced 4,037   0             1
no_bank_rule                 reproduced 1,945   0             0
ack_entry_drops_chain        reproduced 380     0             0
ack_entry_drops_lock         reproduced 377     0             0
ack_release_no_wake          reproduced 1,203   0             0
ack_entry_drops_lock_pipe    reproduced 14,466  0             0
ack_release_no_wake_pipe     reproduced 243,307 9             10
clear_keeps_no_entry         reproduced 672,681 28            29
wake_lost_in_pipeline        reproduced 97,205  3             3
freeing_not_a_wake_event     reproduced 422,731 18            19
purge_edits_draining         reproduced 271,574 41            42
purge_refills_locked_way     reproduced 5,558   0             0
purge_keeps_way_pointer      reproduced 1,084   0             0
stash_decline_keeps_entry    reproduced 221,163 22            23
stash_target_not_snooped     reproduced 3,596   0             0
stash_accept_during_request  reproduced 14,542  1             1
stash_offline_unfenced       reproduced 2,545   0             0
stash_accept_dropped         reproduced 716     0             0
============================ ========== ======= ============= ==============

5. Rules for the specification
==============================

Each rule below was needed by the models, or is a decision that the
models had to make. Rules 5.1 to 5.5, 5.12, 5.14 to 5.19, 5.22, 5.26
to 5.32 fail without the rule, as section 6 shows.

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

5.12 Victim-directory and back-invalidation changes take effect at the
end of D3. The D2 choices lack the commit of the operation deciding in D3
in the same cycle, so D3 checks them against that commit and replays the
operation when the commit changed an entry that the decision reads or
writes. The second D2 pass of a corrected row makes the D2 choices again,
because the commit made during its first pass is not checked in D3.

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

5.22 A way or victim entry that a purge operation leaves INV while a
tracker or CompAck entry holds it locked stays locked. It is not filled,
refilled or claimed by a lookup until the lock drops, and that lock drop
is the wake event that makes it usable. Without the lock check on the
refill, the purge moves the victim entry into the locked way, and the
lock then names another line (section 6).

5.23 A purge operation is not a wake event, even where it frees a way or
a victim entry. A lookup that parks needs a location that a lock, a
draining entry or a busy back-invalidation slot keeps from it, and each of
these ends with a wake event of its own.

5.24 A forwarding snoop that is not sent because its target is offline
counts as SnpResp in I. The home reads memory and grants the state of
rule 5.7, and the read keeps its tracker until CompAck, as rule 5.20
gives for a forwarded read.

5.25 A back-invalidation whose every target is offline sends no snoop and
ends at once with its clear, which keeps the freed location for its
owner (rule 5.17). It has no data, so it writes nothing to memory. The
models keep no counters, and the specification counts it like any other
back-invalidation.

5.26 A core sends CleanUnique only while it holds the line in S. A core
that dropped its copy without an Evict holds I and sends ReadUnique
instead. When a core sends CleanUnique from I anyway, and the entry still
lists it by a pointer, the slice answers Comp UC and writes EX of the
core, and the core must keep the line in I and answer later snoops as a
core in I. msg_drop sends such CleanUniques and checks this outcome.

5.27 The operation in D1 behind the second D2 pass of a corrected row is
cancelled, and the directory sends it again from D0 two cycles later,
with nothing accepted in the cycle between. Without the cancel, it would
have to wait in D1 for the D2 register, and the read of the operation in
D0 would replace its row at the macro output when both are in one bank.
Sent again one cycle later, it would be in D0 beside the operation
accepted in the cancel cycle.

5.28 A write stash snoops its target together with every other core that
the entry covers, and sends its offer only after every snoop response is
in. Without the snoop the target declines while it still holds a copy
that the write has made stale.

5.29 A write stash that has written EX of its target and is declined, or
whose offer is not sent, clears the entry with a second directory
operation under its way lock before it releases the line. This is review
finding S1.

5.30 A core declines an offer while it holds the line or has a request or
eviction of it outstanding, and from its accept until its CompAck is sent
the stash is its one transaction for the line.

5.31 An accept is served whatever the enable bit and the offline mask say
when it arrives. This is review finding S3.

5.32 A core that is to be taken offline declines every offer from then on,
completes its accepted stashes and only then flushes. This is review
finding S2.

5.33 A StashOnce makes no directory operation before the answer and holds
no lock while it waits for it, so a back-invalidation of its line may
start during the offer (rule 5.21). The models did not check the other
choice, a lookup before the offer.

The Malkoha-HN Interface Specification gives rules 5.28 to 5.33 in
sections 14.3 to 14.6 and 14.9.

6. Counterexamples
==================

Each counterexample below was found by running the model with one rule
taken out. The script applies the change to a copy and requires the
named check to fail. The table below gives the directed test of each.
Counterexample 6.16 takes out the purge edit itself and shows that the
purge check is not vacuous.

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
6.7 Second choice not checked          ``top_victim_claims`` and
                                       ``dir_vic_claim_pair``
6.8 CompAck entry outside the chain    ``top_ack_chain``
6.9 CompAck entry without the lock     ``dir_vic_locks`` (CompAck-entry locks
                                       on ways and victim entries)
6.10 CompAck release wakes nothing     ``top_a1_prompt`` and ``top_a1_delayed``
6.11 Freed entry not kept for its      ``dir_vic_binv`` (CLEARED keeps the
     owner                             location and the owner's replay uses it)
6.12 Wake event lost during a lookup   ``trk_flows`` (wake event between the
                                       acceptance and a PARK)
6.13 Freed entry wakes nothing         ``dir_vic_wake_pnr``
6.14 Purge edits a draining entry      ``top_vic_purge_draining`` and
                                       ``top_vic_purge_draining_race``
6.15 Purge refills a locked way        ``top_purge_locked_way``,
                                       ``top_purge_locked_way_s2`` and
                                       ``top_purge_locked_way_pnr``
6.16 Purge leaves the way unchanged    ``top_purge_offline``
6.17 Corrected row behind a claim      ``dir_vic_claim_pair`` and
                                       ``dir_vic_claim_pair_pnr``
6.18 Bank rule removed                 ``dir_vic_claim_pair`` and
                                       ``dir_vic_claim_pair_pnr``
6.19 No cancel behind a second pass    ``dir_vic_stall`` (the cancel behind a
                                       corrected row) and
                                       ``dir_bank_b2_corrected``
6.20 Cancelled operation sent again at ``dir_vic_stall`` (nothing accepted
     once                              while a cancelled operation waits)
6.21 Core takes UC after a CleanUnique ``top_cu_after_drop``
     sent from I
6.22 Declined write stash keeps EX(t)  ``top_stash_decline_cleanunique``
6.23 Write stash does not snoop its    ``top_stash_target_holder``
     target
6.24 Target accepts with a request     ``top_stash_busy_target``
     outstanding
6.25 Target accepts after it was       ``top_stash_offline_fence``
     marked offline
6.26 Accept dropped after the enable   ``top_stash_accept_after_disable``
     bit is cleared
====================================== ==========================================

The tests of 6.22 to 6.26 were written with the RTL of the stash flows
and pass in ``make test``.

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

6.7 Second choice not checked (``no_second_choice_check``, pipe). Both
sets hold a line and the victim entry is free. A miss on set 1 decides in
D3 and demotes its line into the entry. A miss on set 0, in D2 in the same
cycle, sees the entry free and in the next cycle demotes its own line into
it without the check of rule 5.12, so the first demoted line is lost.
Failed check: no line lost or duplicated. This is case B1 of the design
review.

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

6.14 Purge edits a draining entry (``purge_edits_draining``,
msg_purge_drain). Core 0 holds line 1 in M, and core 1 reads line 0,
whose entry EX(1) is demoted into the victim entry when line 1 takes the
way. A read of line 2 from core 0 needs the victim entry, marks it
draining, sends SnpUnique to core 1 and parks as its owner. Core 1 drops
the line and answers, and while its SnpResp is on its way core 1 is
marked offline and purged. Without the draining rule of the purge
(Malkoha-HN Interface Specification, section 11.2), the purge writes its
copy of the entry back as valid, and EX(1) becomes INV and frees the
entry. A ReadShared of line 0 from core 0 then misses, demotes line 1
into the freed entry and takes the way while the back-invalidation of
line 0 is still open. Failed check: one operation per line. This is the
third case of review finding R2.

6.15 Purge refills a locked way (``purge_refills_locked_way``,
msg_purge). Core 0 reads line 1, which takes the way. Core 2 reads line
0, which demotes line 1 into the victim entry and writes EX(2) in the
way. Core 2 receives CompData, sends CompAck, drops the line without an
Evict and is marked offline while its CompAck is on its way, so its
tracker still locks the way. The purge leaves the way INV. Without rule
5.22 it refills the way from the victim entry, and the lock then names a
way that holds line 1. Failed check: lock locations hold their lines.
``top_purge_locked_way`` drives this trace on both slices with the
victim directory enabled, in both configurations. Core 11 reads a new line into a full set,
which demotes one line into a victim entry, and its CompAck is held on
the mesh for 10,000 cycles while the core drops the line, is marked
offline and is purged. The test samples the way every cycle until the
CompAck is due and requires it to stay INV, with the other ways, the
PLRU bits and the victim entry unchanged by the purge. A miss from
another core during the lock must take the PLRU eligible way and demote
its line, and a miss after the CompAck must take the freed way. Only a
locked way is covered. A victim entry that the purge leaves INV under a
lock is not driven by any directed test.

6.16 Purge leaves the way unchanged (``purge_keeps_way_pointer``,
msg_purge). Core 2 reads line 0 with ReadUnique, which writes EX(2) in
the way. Core 2 drops the line without an Evict, is marked offline and
is purged, and the purge operation leaves the way as it is. Failed check:
purged core left in no precise entry.

The purge configurations as a whole correspond to three directed tests.
``top_purge_offline`` flushes a core with silent drops, marks it offline
while the traffic pauses and purges it while the other cores run, and ``top_purge_promotion``
purges a set while a write frees a way and a victim entry is promoted
into it. ``top_purge_live`` and ``top_purge_live_vic`` keep the traffic
of the other cores running while the core is marked offline and purged,
as the models do.
Rule 5.23 has no test of its own. ``top_offline_owner_read`` covers rule
5.24, ``top_binv_all_offline`` rule 5.25, and ``top_cu_after_drop`` sends
the CleanUnique that rule 5.26 forbids and checks what the specification
says then happens.

The pipeline model also reproduces 6.9 (``ack_entry_drops_lock_pipe``:
a miss demotes the way that a CompAck entry locks, failed check: lock
locations hold their lines) and 6.10 (``ack_release_no_wake_pipe``: a
lookup parked on locks held by two CompAck entries is never woken, failed
check: parked operations are woken).

A probe that counted the D1 match as locked only from D2 onward found no
failure in the single-port text of the pipeline model, where D3 decided on
the victim state with the pending edits applied. It was not repeated on
the banked text. The lock from D1 is kept as the architecture states it.

6.17 Corrected row behind a claim (``second_pass_keeps_choices``, pipe).
Set 0 holds line 0, set 1 holds line 2 and the victim entry is free. A
miss for line 1 (set 0) and a miss for line 3 (set 1) are accepted in
consecutive cycles. The first decides in D3 and demotes line 0 into the
entry while the second is on its first D2 pass, which sees the entry free
and finds that the row needs a second pass. Without the last sentence of
rule 5.12 the second pass keeps the choices of the first. Its decision
follows an empty D3 cycle, so the check of rule 5.12 has no commit to
compare with, and the second miss demotes line 2 into the entry over
line 0. Failed check: no line lost or duplicated. The directed test
``dir_vic_claim_pair`` (and its layout-build run) leaves exactly one free
victim entry, fills sets 0x020 and 0x021, offers a miss to each back to
back, and then does the same on sets 0x022 and 0x023 with a single-bit
error in one way of set 0x023. After each pair it compares the rows and
the victim entries with the testbench's model, so a demoted line that is
overwritten fails it. The plain pair reaches the second free entry choice
of the D3 check, and the corrected pair the choices of the second pass.

6.18 Bank rule removed (``no_bank_rule``, pipe_one_bank). With both sets
in one bank, an operation on set 0 is in D3 when a lookup on set 1 is
accepted. The lookup's D0 read falls in the cycle of the operation's D4
write. Failed check: read and write in one bank. The last
part of ``dir_vic_claim_pair`` offers misses to sets 0x024 and 0x02c
(bank 4 of the full build) back to back and compares both rows with the
model afterwards. It checks the rows that result, not the cycle in which
the second lookup enters D0.

6.19 No cancel behind a second pass (``no_cancel_behind_second_pass``
and ``no_cancel_loses_lines``, pipe_three_sets). Set 0 holds line 0, and
sets 0 and 2 share bank 0. Lookups of line 1 (set 1), line 2 (set 2) and
line 0 (set 0) are accepted in consecutive cycles, and the row of line 1
needs a second D2 pass. Without the cancel of rule 5.27 the line 2 lookup
holds in D1, and the D0 read of set 0 replaces the macro output of bank
0. The line 2 lookup registers the row of set 0 in the next cycle. Failed
check: decision on a stale row. With that check also taken out
(``no_cancel_loses_lines``), the line 2 lookup finds line 0 in the row,
demotes it into the victim entry and writes line 2 into set 2, so line 0
is in its way and in the victim entry. Failed check: no line held twice.
This is case B2 of the design review. ``dir_vic_stall`` offers a
corrected row with a lookup of another set right behind it, requires the
cancel event, and checks both results and the rows afterwards.
``dir_bank_b2_corrected`` (and its layout-build run) sends three lookups
right behind a corrected row, all in its bank, all in other banks, and
mixed, and compares the rows with the testbench's model afterwards.

6.20 Cancelled operation sent again at once (``cancel_sent_again_at_once``,
pipe_three_sets). Lookups of lines 0 and 1 (sets 0 and 1) are accepted in
consecutive cycles. The row of the first needs a second D2 pass in the
cycle in which a lookup of line 2 (set 2) is accepted. The cancelled
lookup goes back to D0 at once, beside the lookup just accepted. Failed
check: one operation per stage. With two sets three operations on
distinct sets cannot be in flight, so this case needs the configuration
with three sets. The directory testbench reports any operation accepted
while a cancelled one waits, in every directory test.

6.21 Core takes UC after a CleanUnique sent from I
(``drop_upgrade_installs``, msg_drop). Core 0 reads line 0, which gives
it E and EX(0). It drops the line without an Evict and sends CleanUnique
from I. The entry still lists it by a pointer, so it gets Comp UC without
data. If the core then
took the line to UC, it would hold data that it never received. Failed
check: cached copies hold the last write. ``top_cu_after_drop`` sends
such a CleanUnique to SH2 of the core and a sharer, and requires Comp UC
without data, the line kept in I, EX of the core, and a later ReadShared
from another core served from memory.

6.22 Declined write stash keeps EX(t) (``stash_decline_keeps_entry``,
msg_stash_write). Core 0 reads line 0 and gets E, and core 1 reads it,
which leaves both cores in S under a COARSE entry. The I/O requester sends
WriteUniqueFullStash naming core 0, and core 0 then sends CleanUnique,
which waits behind it. The stash writes EX(0), invalidates both cores and
takes its data. Software clears the stash enable bit before the commit,
so the offer is not sent, and the data is written to memory. Without rule
5.29 the stash completes with EX(0) left in the way, and the CleanUnique
finds EX(0), which lists core 0 by a pointer, and gets Comp UC without
data while core 0 holds I. Failed check: a core received Comp for
CleanUnique without a copy. An earlier run of this variant, on a text of
msg_stash_write without the toggle of the enable bit, reached the same
failure through a decline of core 0, whose CleanUnique was outstanding,
as in review finding S1. ``top_stash_decline_cleanunique`` drives both
forms and checks with the scoreboard the data that core 0 writes back.

6.23 Write stash does not snoop its target (``stash_target_not_snooped``,
msg_stash_write). Core 0 reads line 0 and holds it in E with EX(0). The
I/O requester sends WriteUniqueFullStash naming core 0, and without rule
5.28 its lookup snoops no core, because the entry lists only the target.
The write is made while core 0 still holds its copy. Failed check: cached
copies hold the last write.

6.24 Target accepts with a request outstanding
(``stash_accept_during_request``, msg_stash_write, with the check that an
accepted stash is its core's one transaction taken out). Core 0 sends
ReadShared, which waits behind a WriteUniqueFullStash naming core 0.
Without rule 5.30 core 0 accepts the offer and receives the line in M.
Its ReadShared then finds EX(0), is served from memory, which the stash
did not write, and core 0 replaces its line with stale data. Failed check:
cached copies hold the last write.

6.25 Target accepts after it was marked offline
(``stash_offline_unfenced``, msg_stash_offline). The I/O requester sends
StashOnceUnique naming core 0, which holds nothing, and the tracker sends
its Comp and its offer. Without rule 5.32 core 0 is marked offline before
the offer arrives and accepts it. The accept is served as a ReadUnique of
core 0, which installs the line in E while offline. Failed check: offline
core holds no line. Review finding S2 has a write stash, and the model
reached the same failure with a StashOnce first.

6.26 Accept dropped after the enable bit is cleared
(``stash_accept_dropped``, msg_stash_offline). The I/O requester sends
StashOnceUnique naming core 0, core 0 accepts the offer, and software
clears the stash enable bit before the accept reaches home. Without rule
5.31 the tracker reads the bit again, treats the accept as a decline and
completes, and core 0 waits for a CompData that never comes. Failed check:
an accepted stash is served. This is review finding S3.

7. Limits of the models
=======================

The message model leaves out the items below, because each would exceed
the time limit or is outside the protocol.

* One configuration with every request type, more than two requests in
  flight (three in msg_chain), more than one in msg_victim, and more than
  three trackers.
* The liveness check in msg_upgrade, msg_io, msg_atomic, msg_retry,
  msg_victim, msg_chain, msg_purge and msg_purge_drain. Its backward pass
  dominated the run time on the shared host, and msg_victim with liveness
  stopped at the time limit in that pass after 70,000 states. These
  configurations still check every invariant, a stranded parked tracker
  included, and deadlock. Liveness is checked only with the victim
  directory disabled (msg_ack, msg_ack_chain and msg_purge_ack).
* Evict and WriteBackFull in msg_drop, msg_drop_lines, msg_ack,
  msg_chain, msg_ack_chain and msg_purge_drain. Pending writebacks answering back-invalidation snoops
  are checked in msg_retry and msg_victim.
* Lines above 0 used by cores 1, 2 and the I/O requester, and in
  msg_chain and msg_drop_lines ReadShared, stores and silent drops on
  line 1 (section 2.5).
* The CompAck table in msg_drop_lines, msg_io, msg_atomic, msg_retry,
  msg_victim, msg_chain, msg_purge and msg_purge_drain. The table is
  checked with the upgrades (msg_upgrade), with silent drops on one line
  (msg_drop and msg_drop_evict), with retry and in-place back-invalidation
  (msg_ack), with chains of three holders (msg_ack_chain) and with the
  purge (msg_purge_ack), always with one entry. The victim enable toggle
  is not checked together with the table, and neither is a full table
  beside a free one.
* More than one back-invalidation slot. A second back-invalidation can be
  wanted in msg_victim (a draining victim entry with the victim enable bit
  cleared) and in msg_purge_drain, and its tracker then parks until the
  slot frees. The ordering of a replay against the other parked trackers
  and against new lookups is not modelled, so any parked tracker may
  replay first.
* The clear operation through the pipeline. In the message model the
  freed location becomes free, and is kept for its owner, when the last
  snoop response arrives.
* AtomicStore, AtomicSwap and AtomicCompare, which differ from AtomicLoad
  only in the final response. Operand values and the ALU are not
  modelled.
* Silent drops of S and E copies together with I/O requests, atomics,
  the victim enable toggle or chains of three holders, silent drops in one
  run with both an eviction and an upgrade, and silent drops with two
  lines together with the CompAck table, MakeUnique, Evict or
  WriteBackFull (section 2.5). Silent drops are checked in msg_drop and
  msg_drop_evict (one line, two trackers, the CompAck table), in
  msg_drop_lines (two lines, one tracker, the victim directory and retry)
  and by the offline core in msg_purge and msg_purge_ack. A core drops a
  line only while it has no request for that line pending.
* More than one write per ownership. A second store in M changes nothing
  in the freshness abstraction.
* In the purge: SH3, more than one offline core, a core brought back
  online, the cancelling of owed and granted credits (the core goes
  offline only with none), the purge registers with the refusal of a
  start, the walk over more than one set, and the share of the directory
  port that bounds the purge time. The purge operation is one step that
  never waits, so "the purge ends" holds by construction in the model and
  says nothing about that bound. Upgrades, I/O requests, atomics and the
  victim enable toggle are not checked together with the purge. Silent
  drops are checked with the purge only at one tracker and one request
  (msg_purge and msg_purge_ack), and a draining entry only without silent
  drops (msg_purge_drain).
* PLRU choice, retired ways, ECC, scrub, field-check errors, AXI error
  responses, data-buffer reservation and the write-ID order in the AXI
  unit. A memory write takes effect when it is entered
  in the outstanding-write table, and a CompAck entry is claimed in the
  same step as the response that names it.

In the stash configurations the message model leaves out the items
below.

* A stash target other than core 0, and more than one stash target in a
  run.
* Atomics, plain I/O requests beside the stash requests, and several
  requests outstanding from the I/O requester, which has one slot.
* Write stashes together with StashOnce from a core, StashOnce from the
  I/O requester together with upgrades, and stashes with three cores on
  one line, with two sharer pointers or with CleanUnique from I after a
  silent drop.
* The victim directory enabled with two trackers, the CompAck table
  with the victim directory enabled, the purge with two lines, and the
  liveness check in msg_stash_write, msg_stash_once and msg_stash_victim.
  Liveness is checked in msg_stash_offline and msg_stash_binv.
* The room at the target (a core may always decline), unexpected and
  error answers, the counters, the field checks and memory errors. The
  order of the SnpStash and the Comp at the ports is not modelled,
  because the model sends both in one step and the network keeps no
  order.
* A SnpStash presented before every snoop response of a write stash is
  in. Rule 5.28 keeps the order, and the other order was not run.

The pipeline model leaves out the protocol flows, the ordering of replays
against new lookups (a cancelled operation is modelled ahead of new ones),
more than one victim entry (and with it the second candidate of rule 5.12,
so every taken choice is answered with a replay, and the choice of another
entry when the PLRU entry is matched in D1), back-invalidation slots (a
choice of a taken slot is not modelled), more than two sets and two
lookups, a port closed for any reason other than a corrected row or a
cancelled operation (the reset scrub, uncorrectable entries waiting to be
reported and the purge share), uncorrectable entries, a macro output that a
write changes (the macro keeps its output on a write), more than one
CompAck entry, the victim enable bit with its in-place back-invalidation and
pinned ways, the uncorrectable way under a CompAck lock, and the purge.
The ordering of a purge operation against a promotion in D1 to D4 is
therefore checked only at the message level, where each directory step is
atomic. The model keeps the rule that closes the port from the second D2
pass until the decision, which in the slice bounds the uncorrectable
entries waiting to be reported. Whether any check of the model depends on
it was not run.
