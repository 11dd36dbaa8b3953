=====================================
Malkoha-HN Protocol Models
=====================================

1. Design
=========

The coherence protocol of the slice is checked with two Murphi models,
which are run by the rumur model checker. ``model/mhn_msg.m`` models the
messages between the requesters and the home node, with the home-side
serialization, the directory formats, the victim directory,
back-invalidation, retry and credit grant. ``model/mhn_pipe.m`` models the
directory pipeline cycle by cycle from D0 to D4, with the single port,
the same-set stall and the victim edits decided in D3.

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

The home node holds the trackers, the same-line chains, one directory set
of one way, one victim entry, one back-invalidation slot, the owed-credit
counts, the reserved-tracker count and the round-robin grant pointer. Each
request makes one atomic lookup and update of the directory, and the flows
follow the flow table of the architecture. A lookup that hits a pinned way
or a draining entry waits for the back-invalidation and replays. A lookup
that needs a victim entry and finds none starts a back-invalidation and
parks, and the freed way or entry is reserved for it. In msg_victim
software may clear and set the victim enable bit at any time.

A line is released at the points of the release table, and the successor
in the chain then does its lookup. A message that the receiving state does
not expect stops the run with an error, and so does a response for a
tracker that is free or that holds another line.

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

The checks below run in every state of every configuration.

================================== =============================================================
Check                              Meaning
================================== =============================================================
exclusive ownership                A line in E or M at one core is invalid at every other core
cached copies hold the last write  Every valid cache line is fresh
the last write is never lost       Memory is fresh, or a fresh dirty copy exists in a cache,
                                   pending writeback, message or tracker, or a full-line write
                                   of the line is in progress
directory superset                 Every valid copy is listed by the entry of its line, or an
                                   invalidating snoop to that core is in flight
one directory per line             No line is held in the way and the victim entry at once
tracker locations hold their lines A tracker's recorded way or victim entry holds its line
one operation per line             At most one tracker or back-invalidation works on a line
reserved trackers are free         The reserved count never exceeds the free trackers
requester waits for its eviction   No core has a request and an eviction pending on one line
no message to a reused tracker     Checked on receipt, as an error
deadlock                           Checked by the model checker (stuttering detection)
every request completes            From every state a state with no message, request, busy
                                   tracker or back-invalidation is reachable (liveness)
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
promotion and back-invalidation of line 0.

============ ===== ======== ========= ===================================================
Name         Lines Trackers Requests  Request mix
============ ===== ======== ========= ===================================================
msg_upgrade  1     2        2         ReadShared, ReadUnique, CleanUnique, MakeUnique,
                                      Evict, WriteBackFull, store
msg_io       1     2        2         core reads, Evict, WriteBackFull, store, and
                                      ReadOnce, WriteUniqueFull, WriteUniquePtl
msg_atomic   1     2        2         core reads, Evict, WriteBackFull, store, AtomicLoad
msg_retry    2     1        2         core reads, Evict, WriteBackFull, store
msg_victim   2     1        2         core reads, Evict, WriteBackFull, store, victim
                                      enable toggled
msg_chain    2     3        3         ReadShared, ReadUnique, store, victim disabled
                                      from reset
============ ===== ======== ========= ===================================================

"Requests" is the limit on requests outstanding across all requesters.
RetryAck and CreditGrant occur in msg_retry and msg_chain.

3. Pipeline model
=================

The pipeline model has two sets of one way, one victim entry, four lines
(two per set) and three operations in flight, one of which may be the
clear that ends a back-invalidation. An operation is a lookup that leaves
its line valid or invalid. Each clock the port takes the pending D4 write,
or else one read of a set that is not stalled. Every stage works from the
state at the start of the cycle, and the row write and its victim edits
take effect at the end of it. The row is registered from the read, the
victim compare is registered in D1, and D3 decides on the registered row
and on the victim state with the edits of operations in D4 applied. A
finished lookup keeps its way or victim entry locked until it is
released, and an entry matched by an operation in D1 to D3 counts as
locked.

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
============================== ===========================================================

4. Results
==========

The table below was measured with ``scripts/run_models.sh``, the script
that ``make model`` runs, on an 8-thread host. Run times include the
liveness pass and exclude the compile, which takes one to two minutes per
model.

============ ====== ========= ========
Run          Result States    Time (s)
============ ====== ========= ========
msg_upgrade  pass   1,086,231 69
msg_io       pass   1,324,670 84
msg_atomic   pass     967,598 52
msg_retry    pass     862,524 94
msg_victim   pass   1,917,240 188
msg_chain    pass   2,052,621 170
pipe         pass   1,790,697 11
============ ====== ========= ========

Every variant of section 6 reproduced its failure within 11 s. The
multi-threaded search can reach a different failing check first, so the
state count of a variant differs between runs. A configuration of the
message model with two trackers, two lines and the victim toggle stopped
at the time limit after 10.9 million states, so msg_victim uses one
tracker.

5. Rules for the specification
==============================

Each rule below was needed by the models, or is a decision that the
models had to make. Rules 5.1 to 5.5 and 5.12 fail without the rule, as
section 6 shows.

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

5.13 A parked tracker replays only when its lookup would no longer park
with nothing changed, that is when a back-invalidation slot frees or a
lock is released.

6. Counterexamples
==================

Each counterexample below was found by running the model with one rule
taken out. The script applies the change to a copy and requires the
named check to fail. Each becomes a directed test, as the table below
shows. Two of them need back-invalidation or the victim directory, which
are not built, so their tests are not written yet.

=================================== ==========================================
Counterexample                      Directed test
=================================== ==========================================
6.1 CleanUnique on a COARSE entry   ``top_cu_lost``
6.2 ReadOnce crossing a writeback   ``top_readonce_wb_race``
6.3 I/O write completing early      ``top_io_write_snoop_wait``
6.4 Two chain heads                 not written (back-invalidation)
6.5 Eviction overtaken by a re-read ``top_evict_retry_order`` and the
                                    testbench's requester checker
6.6 Same-set stall removed          ``dir_directed`` (same-set requests back
                                    to back)
6.7 Victim edits hidden from D3     not written (victim directory)
=================================== ==========================================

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

A probe that counted the D1 match as locked only from D2 onward found no
failure in the pipeline model, because D3 decides on the victim state
with pending edits applied (rule 5.12). The lock from D1 is kept as the
architecture states it.

7. Limits of the models
=======================

The models leave out the items below, because each would exceed the time
limit or is outside the protocol.

* One configuration with every request type, more than two requests in
  flight in the configurations other than msg_chain, and more than three
  trackers.
* Line 1 used by cores 1, 2 and the I/O requester.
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
  in the outstanding-write table.
* In the pipeline model, the protocol flows, the ECC extra cycle in D3,
  replays ahead of new lookups, and more than one victim entry.
