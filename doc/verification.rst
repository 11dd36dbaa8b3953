=============================
Malkoha-HN verification
=============================

1 Proofs
========

The properties that simulation misses most easily are proved with
SymbiYosys on the proof build (``MHN_CFG_PROOF``: 4 sets of 2 ways in 2 banks
of 2 rows, 4 victim entries, 4 trackers, 2 back-invalidation slots, 2
CompAck entries). Each proof is a ``.sby`` file in ``formal/`` with a small
harness module beside it. The harness holds the unit under proof, drives its
inputs as the specification lets its neighbours drive them, and states each
property as an immediate assertion, because the Yosys front end takes no
implication or sequence. The same properties are written as concurrent
assertions in the bound checkers named in the table, so that every
simulation run checks them as well.

A proof is full when k-induction closes at the stated depth. Every assertion
of a harness is part of the induction, so the strengthening invariants that
let it close are proved with the properties they support. Every proof file
also has a reach task of cover statements, which shows that the harness
reaches the states that the proof is about.

The proofs are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Kind
     - Simulation form
   * - ``mhn_dir_inv``
     - ``mhn_dir`` with ``mhn_vic``
     - Invariant 1 of the requirements: a line is in at most one of the two
       directories, in exactly one while a core may hold it, and its entry
       covers every such core. An EX entry names the only core that may hold
       the line. A back-invalidation snoops every holder of its line. A slot
       is started only while free, and an answer reaches only a tracker or
       slot that waits for one. At most three tracker grants pass a waiting
       purge. A write stash to the ghost core keeps the entry EX(t) until
       its offer is answered, and the second operation of a declined write
       stash is answered DONE or REPLAY.
     - full (k-induction, depth 3, with the invariants of section 2.1)
     - ``mhn_dir_prop``, ``mhn_dir_chk``
   * - ``mhn_dir_move``
     - ``mhn_dir`` with ``mhn_vic``, the harness of ``mhn_dir_inv`` cut
     - Reach of the five moves of the ghost line between the two directories,
       and of the second operation of a write stash after a purge of its
       target (section 2.1). A bounded run of every assertion of
       ``mhn_dir_inv`` to 29 cycles on the cut harness is kept outside CI.
     - reach, every move within 28 cycles and the stash cover within 18;
       bounded, 29 cycles (``make formal-deep``)
     - none (cover statements)
   * - ``mhn_binv_own``
     - ``mhn_binv``
     - A back-invalidation slot is busy exactly from its start to its
       CLEARED, so it is neither lost nor given to a second start, and it
       sends one clear per start.
     - full (k-induction, depth 4)
     - ``mhn_trk_chk``
   * - ``mhn_trk_alloc_own``
     - ``mhn_req_in``
     - An allocation names a free tracker. The intake never counts more
       trackers free than there are, and counts a finished tracker from the
       next cycle.
     - full (k-induction, depth 4)
     - ``mhn_trk_chk``
   * - ``mhn_trk_ack_own``
     - ``mhn_trk_ack``
     - A CompAck entry is offered only while free, leaves FREE only by a
       claim and frees only after its CompAck. An entry that owes nothing is
       free within LOST_WATCH + 1 cycles of the last uncorrectable report.
     - full (k-induction, depth 4)
     - ``mhn_trk_ack_chk``
   * - ``mhn_trk_wake_own``
     - ``mhn_trk_lookup``
     - A tracker whose lookup waits at the port after a wake event is passed
       by at most NUM_TRK - 1 lookups of other trackers.
     - full (k-induction, depth 4)
     - ``mhn_trk_chk``
   * - ``mhn_haz_order``
     - ``mhn_haz``
     - Same-line lookups start in arrival order, with at most one tracker
       head per line. Only a waiting tracker is woken. A waiting tracker
       always has a holder of its line ahead of it, so its wake-up is not
       lost.
     - full (k-induction, depth 3)
     - ``mhn_haz_prop``
   * - ``mhn_dat_lines_own``
     - ``mhn_dat_lines``
     - A buffer line is reserved for one owner at a time, and only once its
       sends and memory write are out. The unit's record of owners and uses
       matches the owners. One memory write per buffer line at a time. An
       idle line is always offered, so no line leaks.
     - full (k-induction, depth 4)
     - ``mhn_dat_prop``

The wake-up bound is split between simulation and proof. The bound checker
of ``mhn_trk`` checks that a parked or waiting tracker asks for the port in
the cycle after its wake event (a wake event for PARK, the CLEARED of its
slot for WAIT, the CLEARED that names it for a slot owner), and keeps asking
until it is accepted. ``mhn_trk_wake_own`` proves that such a request is
then passed by at most NUM_TRK - 1 lookups of other trackers. Clears and
CompAck re-installs go ahead of tracker lookups and are not counted, and the
port itself may be closed by the directory.

2 Harnesses
===========

2.1 Directory
-------------

The directory proof follows one ghost line and one ghost core, both free
constants of the trace. Lines differ in the set and the two low tag bits,
because the directory compares tags for equality only. The harness holds the
following abstractions of the rest of the slice:

* Two abstract trackers send lookups and replays. A new lookup carries any
  opcode and requester of its class, or WriteUniqueFullStash or
  WriteUniquePtlStash with a core as requester, as a write stash that goes
  ahead is looked up with its target t. The ghost core sends ReadShared and
  ReadUnique only while it holds no copy. A new lookup whose line another
  tracker or a slot holds, or a slot starts in that cycle, is cancelled by
  ``trk_dir_kill`` in the next cycle, as a chained request is.
* A tracker answered DONE holds its location as its lock from the next cycle
  until it completes, at any later cycle. PARK, WAIT and REPLAY send it back
  to the port at any later cycle. PARK with ``binv_owner`` waits for the
  CLEARED answer that names it, whose location it then holds as its lock.
* A write stash answered DONE keeps its lock until the answer to its offer,
  which comes at any later cycle and is an accept or a decline at will. After
  an accept the tracker completes at any later cycle, as a read does. After
  a decline, which also stands for an offer that is not sent, the same
  tracker sends its second operation, a lookup with opcode Evict and the
  same line and requester, with its lock still held. It is sent again after
  REPLAY like any lookup, and the tracker completes at any later cycle after
  its DONE. A write stash that is sent again after PARK, WAIT or REPLAY may
  go as its plain write from any I/O node, and a plain write never goes
  back to the stash.
* Two abstract back-invalidation slots take every start, show busy and their
  pin from the next cycle, and send their clear at any later cycle. They free
  at the CLEARED answer.
* A purge request holds until it is accepted and never names the ghost core,
  because software takes a core offline only once it holds no line.
* The victim enable bit changes at will. The CompAck entries and trackers 2
  and 3 hold no lock, and no row error is injected.

The ghost core holds the ghost line from a DONE answer that grants it a copy
(``flow.grant`` other than I), or from the accept of a write stash to it,
until a DONE answer to another requester carries an invalidating snoop
(SnpUnique, SnpInvalidate or SnpUniqueFwd), its own request ends with no
copy, or a back-invalidation of the line sends its clear. A write stash to
the ghost core is its own request with no grant, so the ghost core holds
nothing after its DONE, as after the snoops of the plain write. Only the
accept gives it the line, and a write stash that sends its second operation
has had none. The directory is read as the row array with the pending D4
write laid over it, and the victim entries, which commit at the end of D3.

The k-induction (task ``prove``) adds the strengthening invariants below as
assertions of the harness (``MHN_FV_STRENGTHEN``), so each is proved with
the properties that it supports. It closes at depth 3 with bitwuzla on the
model with the row array mapped to flip-flops.

* Every stored way carries the check bits of its entry and a defined format,
  and the rows of D3 and D4 and every valid victim entry hold defined
  formats. No victim entry is in the undefined state.
* No row read in D2 finds a check error, no second pass is under way, no
  way is retired and the report queue of uncorrectable entries is empty.
* While the reset scrub runs, the pipeline, the trackers, the slots and the
  victim entries are idle, and every row that the scrub has passed holds
  invalid entries with good check bits. Without this an induction start in
  the middle of the scrub holds any rows at all once the scrub ends.
* Every operation in D0 to D3 belongs to a tracker that waits for its
  answer, to a slot that waits for its CLEARED, or to the purge, and no
  tracker or slot has two operations in the pipeline. Each carries the line,
  opcode and requester of its tracker, or the line, location and owner of
  its slot. No purge, waiting or in the pipeline, names the ghost core.
  Every active tracker holds a request that the rules above allow, a
  tracker waiting for its offer answer holds a write stash, and one on its
  second operation holds an Evict.
* No two operations in D0 to D4 share a set, and D0 and D4 never share a
  bank. The row read in D1, the row of D2 and the row of D3 equal the stored
  row of their set. The decision inputs of D3 agree with that row, the slots
  and the victim entries: the way hit and its prior state, the free way, the
  eviction way (never locked, pinned or, when no way is free, invalid), the
  pinned ways, the miss allocation of the opcode, and the victim hit, free
  entry and refill entry, unless the commit ahead took the victim entry. No
  replay flag is set without a cancel, and a purge in D0 carries its flag.
* Every line is in at most one place, not the ghost line alone: no two
  valid ways of a set share a tag, no two victim entries in use share a
  line, and no victim entry in use holds a line that is valid in its set.
  The victim match is kept as an index and relies on this.
* A busy slot names a valid location that still holds its line (a valid way
  with the line's tag, or a victim entry of the line marked draining), no
  two busy slots name one location, and every draining entry is the
  location of a busy slot. A slot that keeps its location for an owner has
  that tracker parked on it, and every parked owner has exactly such a
  slot. The ghost core holds no copy once the clear of its line is sent.
* Every line in the directory, the trackers and the slots is one of the 16
  lines that the harness sends.
* No two active trackers hold one line, except an arrival that
  ``trk_dir_kill`` cancels in that cycle.
* From the DONE of a write stash of the ghost line to the answer of its
  second operation, the line is located at the lock of the tracker alone,
  as EX of its target, or nowhere once a purge of the target has removed it
  (never when the target is the ghost core). No slot holds the line, the
  tracker is never parked on a slot, and the lock masks of every other
  operation in D2 and D3 hold the lock, so that operation takes the locked
  way or entry for no eviction, back-invalidation, refill or free entry.

The invariants that name check bits, retired ways, the report queue, the
fields of trackers and slots or the 16 lines hold only under the rules of
the harness (no row errors, two trackers, no CompAck entry), so they stay in
the harness. Those that hold for any traffic are concurrent assertions of
the bound checkers of ``mhn_dir`` as well: no two valid ways of the row in
D3 share a tag, no two busy slots pin one location, and the pipeline is
empty and the victim directory unused during the reset scrub (added with
this proof), and no two victim entries share a line, no line is in its set
and an entry at once, every draining entry is pinned and no set is read
while an earlier operation on it is unwritten (already in
``mhn_vic_chk`` and ``mhn_dir_chk``). The two invariants of the write
stashes name the phases of the abstract trackers, so they stay in the
harness, and no bound checker checks them.

The reach task runs 15 cycles from reset and covers a DONE answer, a ghost
holder and a purge at 8 and 9 cycles. It also covers the DONE of a write
stash (8), an accept that gives the ghost core the line (9), a write stash
to the ghost core while it holds the line (13), and the DONE of a second
operation (14). The moves of the ghost line between the two
directories lie deeper, and each cycle of the full harness is too costly
for a reach run to get there within the time of ``make formal``. They are
covered by ``mhn_dir_move``, which runs the same harness with
``MHN_FV_CUT``. The cut keeps every assertion, and its parts are listed in
the table below with what each leaves out.

.. list-table::
   :header-rows: 1

   * - Cut
     - Left out
   * - The SECDED encoder and decoder are replaced by formal stand-ins
       (``formal/mhn_secded_enc_cut.sv``, ``formal/mhn_secded_dec_cut.sv``).
       The encoder gives constant check bits, and the decoder passes the
       entry through and reports no error.
     - The check bits and the second pass of D2. The harness injects no row
       error, so the real decoder finds none either. The SECDED cells have
       their own unit test.
   * - Registers without reset in the directory and the line, opcode and
       requester records of the abstract trackers start at zero
       (``setundef -zero -init`` in the proof file).
     - A read of such a register before its first load. The row array is
       scrubbed before the port opens. The full harness starts these
       registers at arbitrary values.
   * - The ghost line is in set 0.
     - Nothing that the directory can tell apart, because sets differ only
       in their bank and row, and every row is scrubbed before the first
       check. Other lookups and purges still go to all four sets.
   * - Requesters are cores 0 to 7 and I/O nodes 64 to 71, and the ghost
       core and every purged core are among cores 0 to 7.
     - Cores 8 to 63, and with them coarse groups 2 to 15.

The reach task of ``mhn_dir_move`` adds the move covers (``MHN_FV_DEEP``
and ``MHN_FV_CROSS``) and a reach guide (``MHN_FV_GUIDE``). The guide lets
the new lookups follow one of three scripts on the ghost set, with their
timing left free: the ghost line, two other lines and then an Evict of one
of them (demotion, refill, and a purge of the set across the refill), a
ReadShared of the ghost line by another core (demotion and swap), or
nothing more with the victim directory disabled (back-invalidation in
place). A trace under the guide is a trace of the cut harness, and it is also one
of the full harness, because the stand-ins agree with the SECDED cells on
rows without errors and zero is one of the start values that the full
harness allows. Each move is therefore reached by the harness of the proof
at the depth given. Reset and the scrub take the first three cycles,
and each operation on the ghost set five more (D0 to D3, and the D4 write
ahead of the next read of the set). The moves are reached at the cycles in
the table below.

.. list-table::
   :header-rows: 1

   * - Cover
     - Cycle
     - Operations on the ghost set before the move
   * - ``c_demoted``
     - 18
     - 2 installs, then the demoting miss
   * - ``c_swapped``
     - 23
     - 3, then the lookup that swaps
   * - ``c_refilled``
     - 23
     - 3, then the Evict that frees a way
   * - ``c_cleared``
     - 23
     - 3 (the third starts the back-invalidation), then the clear
   * - ``c_purge_crossed``
     - 28
     - 4 (the fourth is the refill), then the purge

An unguided reach run of the cut harness found ``c_demoted`` at cycle 18
as well, and was stopped at cycle 21 after six minutes, so 18 is the least
depth of the demotion and the other depths are those of the guided traces.

The task ``reach_stash`` of ``mhn_dir_move`` covers the second operation
that finds its entry already removed by a purge of the target
(``c_stash_purged``), which the reach task of ``mhn_dir_inv`` does not get
to in its time. It runs the cut harness under a stash guide
(``MHN_FV_STASH_GUIDE``): every new lookup is a WriteUniqueFullStash of the
ghost line to the ghost core or to one other core, and every purge names
that other core on the ghost set. The cover is reached at cycle 18, after
the stash lookup, the purge and the second operation. The other covers of
the harness are reached in the same run, within 14 cycles.

Two further tasks run outside CI, in ``make formal-deep``. The task
``deep_moves`` of ``mhn_dir_inv`` reaches the first four moves on the full
harness, at 18 and 23 cycles, under narrower rules (``MHN_FV_ONE_SET``:
ghost line 0 and ghost core 0, lines of set 0, requesters 0 and 1, the
opcodes ReadShared, ReadUnique and Evict, and purges of core 1 on set 0).
The task ``deep_bounded`` of ``mhn_dir_move`` checks every assertion of
the harness, without the strengthening invariants, bounded to 29 cycles on
the cut harness with ``abc bmc3`` after ABC's sequential clean-up
(``scleanup``, ``scorr``, ``dc2``). It was the bounded form of the claim
before the k-induction closed, and it caught three faults planted by hand
in a copy of ``mhn_dir_update.sv`` at cycles 19 to 24, none of them within
the 14 cycles of the earlier bounded run: a demoted entry that loses its
sharers, a swap that drops the evicted line, and a refill that leaves the
victim entry valid.

2.2 Slots, trackers and CompAck entries
---------------------------------------

``mhn_binv_own`` drives ``mhn_binv`` as the directory does: a start names a
slot that shows free, which the directory proof shows, and a CLEARED answers
each accepted clear once. Snoop completions, data events and ready signals
come at will. The slot phase and the clear in flight are tied to the busy
bit as strengthening assertions.

``mhn_trk_alloc_own`` drives ``mhn_req_in`` with abstract trackers, each busy
from the cycle after its allocation until it finishes at any later cycle.
Requests come from three cores and one I/O node, so that the proof need not
follow the credits of all 72 requesters. The induction closes with the
assertions that every reservation is a credit held by a requester, that the
reservations never exceed the trackers counted free, and that no requester
outside the four holds a credit or is owed one.

``mhn_trk_ack_own`` drives ``mhn_trk_ack`` as the trackers and the directory
do: a claim takes the offered entry and a tracker holds one claim at a time,
a hand-over names a claimed entry, and the directory answers only a
re-install in flight, one answer a cycle. CompAcks, purges, uncorrectable
reports and wake events come at will.

``mhn_trk_wake_own`` drives ``mhn_trk_lookup`` with free requests, under the
rule that a woken request is held until it is accepted, which the bound
checker of ``mhn_trk`` checks in simulation. The count of lookups that may
still pass a waiting tracker (those between the arbiter pointer and the
tracker, going round) is part of the proved bound.

2.3 Hazard chains
-----------------

Arrivals come from idle trackers, on two lines. A head releases at any time,
and a slot starts on a line that no busy slot holds and clears at any later
cycle. Hand-over to the CompAck table is not driven. The order properties
close by induction together with invariants of the chains: every waiting
tracker is the successor of exactly one tracker or slot of its line, a
successor arrived after its predecessor, arrival order is a strict total
order, and the tail of a line is its latest arrival.

2.4 Data buffer lines
---------------------

Reservations, frees, sends, memory writes and buffer events come at will,
with the trackers' limits: a tracker frees or sends only a line it owns, keeps
at most three sends of a line pending and enters at most one memory write per
reservation.

3 Running
=========

``make formal`` runs every task of ``formal/`` whose name does not start
with ``deep_``, two at a time, through ``scripts/run_formal.py``, which
prints one line per task with its verdict, time and kind, and for a reach
task the cycle at which each cover was first reached. It fails on a failed,
undecided (UNKNOWN), timed-out or erroneous task, a line it cannot parse, or
a missing tool. A task is stopped after 600 s. ``make formal-deep`` runs the
``deep_`` tasks outside CI, with a limit of two hours per task: the reach
of four moves on the full harness (``mhn_dir_inv`` deep_moves) and the
bounded run of the cut harness (``mhn_dir_move`` deep_bounded). With the
write stash operations in the harnesses, one ``make formal-deep`` run
(``FORMAL_JOBS=2``, on four cores of the eight-core machine) passed both:
deep_moves reached every cover within 24 cycles in 69 s, and deep_bounded
held every assertion for 29 cycles from reset in 164 s.

The results below are those of one ``make formal`` run (``FORMAL_JOBS=2``)
on the eight-core machine with the write stash operations in the harness,
which took 130 s of wall time for the 16 tasks while simulations of other
work held the load average between 12 and 31. The k-induction took 103 s
of wall time and as much processor time. An earlier ``make formal`` run of
the same harness under a load average between 40 and 67 took 228 s, and
its k-induction 207 s of wall time and 124 s of processor time. On the
same machine, under a load average between 3 and 14, the harness before
the write stashes was proved in 85 s of wall time by ``make formal`` on
``mhn_dir_inv`` alone. Continuous integration measures the step on two
cores (section 9). There the k-induction took 340 s before the write
stashes were added, more than half the 600 s limit of a task, so a machine
of half that speed would fail the step. The step has not been measured
there with the write stashes.

.. list-table::
   :header-rows: 1

   * - Task
     - Verdict
     - Wall time (s)
   * - ``mhn_dir_inv`` prove
     - PASS, full (k-induction, depth 3)
     - 103
   * - ``mhn_dir_inv`` reach
     - PASS, reached at 8 (DONE answer, purge, write stash), 9 (ghost
       holder, accept), 13 (write stash to the ghost core while it holds
       the line) and 14 (second operation)
     - 62
   * - ``mhn_dir_move`` reach
     - PASS, reached at 18 (demotion), 23 (swap, refill, back-
       invalidation completed) and 28 (purge across a promotion)
     - 52
   * - ``mhn_dir_move`` reach_stash
     - PASS, reached at 18 (second operation after a purge of the
       target), the other covers within 14
     - 13
   * - ``mhn_binv_own`` prove
     - PASS, full
     - 1
   * - ``mhn_binv_own`` reach
     - PASS, every cover within 8 cycles
     - 1
   * - ``mhn_trk_alloc_own`` prove
     - PASS, full
     - 6
   * - ``mhn_trk_alloc_own`` reach
     - PASS, reached at 7 and 8
     - 8
   * - ``mhn_trk_ack_own`` prove
     - PASS, full
     - 1
   * - ``mhn_trk_ack_own`` reach
     - PASS, reached at 5 and 11
     - 2
   * - ``mhn_trk_wake_own`` prove
     - PASS, full
     - 1
   * - ``mhn_trk_wake_own`` reach
     - PASS, reached at 5
     - 1
   * - ``mhn_haz_order`` prove
     - PASS, full
     - 6
   * - ``mhn_haz_order`` reach
     - PASS, reached at 3
     - 2
   * - ``mhn_dat_lines_own`` prove
     - PASS, full
     - 1
   * - ``mhn_dat_lines_own`` reach
     - PASS, reached at 6 and 11
     - 2

The k-induction was developed by hand on the same machine, each run in a
copy of the proof file under ``build/`` with the depth and engine changed. Every
counterexample to induction was read from the trace of the induction step,
and each start state was unreachable. Its missing invariant was added to
the harness (section 2.1), so the next run began from the current list. The
base case passed in every run. The runs are listed below.

.. list-table::
   :header-rows: 1

   * - Depth, engine
     - Result
     - Start state of the counterexample, and the invariant added
   * - 8, bitwuzla (as found)
     - counterexample on ``a_slot_owner_parked``, 6 minutes
     - In the reset scrub, where the properties are not checked: scrub
       invariants
   * - 3, bitwuzla
     - counterexample on ``a_stages_single``, 1 minute
     - The same
   * - 4, bitwuzla
     - counterexamples on ``a_owner_slot``, ``a_entries_apart`` and
       ``a_slot_located``, 2 to 5 minutes each
     - An operation whose CompAck flag or line differs from its tracker, a
       row in D3 that differs from its stored row, a slot with an invalid
       location, two slots on one way: operation fields, stored rows, slot
       locations
   * - 4, yices with the row array mapped to flip-flops
     - counterexample on ``a_holder_tracked``, 1 minute
     - A ghost holder while the clear of its line is in flight
   * - 4, yices; 6, yices; 4, bitwuzla; ``abc pdr``
     - undecided after 13, 8, 7 and 14 minutes (``abc pdr`` had proved 11
       assertions)
     - None
   * - 2 and 3, yices
     - counterexamples on ``a_report_idle``, ``a_no_retire``,
       ``a_stages_owned``, ``a_stages_match``, ``a_slot_located``,
       ``a_keys_small``, ``a_rows_legal`` and ``a_matches_current``, under
       2 minutes each
     - Registers of D0, D2 and D3 that no operation leaves (a report of an
       uncorrectable way, a replay flag, a retired way, a pin, free or
       eviction way or prior state that disagrees with the row), a waiting
       purge of the ghost core during the scrub: pipeline invariants
   * - 2, yices, with every invariant of section 2.1
     - undecided after 22 minutes, when it was stopped
     - None
   * - 3, bitwuzla, with every invariant of section 2.1
     - proved, 185 s of wall time and 145 s of processor time
     - None

A bounded run of the strengthened harness under the rules of the
``deep_moves`` task (``MHN_FV_STRENGTHEN`` with ``MHN_FV_ONE_SET``, yices) found no failure of any
assertion within 22 cycles of reset, which passes the four moves, when it
was stopped after 19 minutes. It checks that the invariants themselves hold
along the moves. It was run by hand and is not a task of the proof file,
and it was made before the write stash operations and their invariants
were added.

The write stash operations were added to the harness in the same way, each
run at depth 3 with bitwuzla in a copy of the proof file under ``build/``,
while simulations of other work loaded the eight-core machine (load
average between 3 and 26). The base case passed in every run. The runs are
listed below.

.. list-table::
   :header-rows: 1

   * - Harness
     - Result
     - Start state of the counterexample, and the invariant added
   * - Write stash lookups, their resend as the plain write and the second
       operation, with no accept that gives the ghost core the line
     - counterexample on ``a_trackers_legal``, 50 s
     - A tracker that waits for its offer answer but holds another opcode,
       and then sends an Evict from an I/O node: the opcode of each stash
       phase
   * - The same
     - proved, 61 s
     - None
   * - The accept to the ghost core, ``a_stash_target``,
       ``a_second_answer`` and the stash invariant of section 2.1
     - counterexample on ``a_stash_kept``, 85 s
     - A second operation parked as the owner of a slot: a held write stash
       is never parked
   * - The same
     - counterexample on ``a_stash_kept``, about 2 minutes
     - Two trackers with lookups of the ghost line at once:
       ``a_trackers_apart``
   * - The same
     - proved, 97 s
     - None

4 Bound checkers
================

The simulation forms of the properties are the files below, bound to their
units in every testbench that holds them.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Checks
   * - ``dv/chk/mhn_dir_prop.sv``
     - ``mhn_dir``
     - At every D3 decision, for the line of the operation: at most one
       location, exactly one while a core may hold the line, an entry that
       covers every such core, and no holder beside an EX owner. Every
       back-invalidation start covers the holders of its line. Holders are
       followed for every line from the DONE answers as in section 2.1, and
       dropped for the lines of a set with an uncorrectable way.
   * - ``dv/chk/mhn_haz_prop.sv``
     - ``mhn_haz``
     - Arrival order, one head per line, wake-up of waiting trackers only,
       and no waiting tracker without a holder ahead (a CompAck entry of the
       line counts as a holder).
   * - ``dv/chk/mhn_dat_prop.sv``
     - ``mhn_dat_lines``
     - Reservation of unowned idle lines only, frees by owners only, one
       memory write per line at a time, and no leak of idle lines.

Home-side stashing added the assertions below to the checkers of the units
and of the top level. Each is bound in every testbench that holds its unit,
the two top-level benches included.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Stash checks
   * - ``dv/chk/mhn_trk_chk.sv``
     - ``mhn_trk``
     - An offer is held until the snoop engine takes it, is made only after
       the Comp of its requester has been sent, and names the target and
       line of its tracker's stash. A tracker has at most one offer open,
       and an answer comes only to an open offer. The second operation of a
       write stash is an Evict of t, made while the tracker holds its lock,
       and it is the only Evict that a tracker makes for another request. A
       write stash goes ahead only by a lookup from t, and a StashOnce looks
       up only after its accept.
   * - ``dv/chk/mhn_snp_chk.sv``
     - ``mhn_snp``
     - An offer is held until it is taken, and a tracker has one offer at a
       time. A SnpStash goes once to the target of its offer, and the offer
       counter pulses in the cycle after each SnpStash is sent. An answer
       comes only to an owed offer, an accept only after its SnpStash has
       left, and the accept and decline pulses go with answers of sent
       offers only. A tracker with an open offer has no snoop job.
   * - ``dv/chk/mhn_top_chk.sv``
     - ``mhn_top``
     - A SnpStash carries a tracker index as TxnID and zero forwarding
       fields. ``pass_dirty`` of DAT out is set when Resp is UD and only
       then.
   * - ``dv/chk/mhn_csr_chk.sv``
     - ``mhn_csr``
     - STASH_EN is clear in reset and changes only in the cycle after a CTRL
       write with byte strobe 0.
   * - ``dv/chk/mhn_req_in_chk.sv``
     - ``mhn_req_in``
     - A write stash is allocated only for an I/O requester.

No assertion checks that every offer is answered. At the end of a
top-level test the requester checker reports an offer that a core never
answered, and the drain and the cycle watchdog of the testbench catch an
accept that the slice never serves (section 10.1).

The assertions below hold the timing of the ports after reset, as section
12 of the Malkoha-HN Interface Specification gives it. A unit's checker
counts cycles from the unit's own reset, which the synchronizer releases at
the second rising edge with ``rst_n`` high, so the first cycle with that
reset high is the first cycle after reset. The top-level checker counts
them from ``rst_n`` at the port.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Reset checks
   * - ``dv/chk/mhn_csr_chk.sv``
     - ``mhn_csr``
     - PREADY is low in reset and in the first cycle after reset
       (``a_no_ready_in_reset``, ``a_no_ready_first_cycle``), and high in
       every access phase from the second (``a_ready_in_access``). An access
       phase of the first cycle after reset therefore takes one wait state,
       and it completes in the second cycle (``a_wait_ends``).
   * - ``dv/chk/mhn_top_chk.sv``
     - ``mhn_top``
     - PREADY, ``rsp_in_ready``, ``dat_in_ready`` and RREADY are low in the
       first cycle after reset (``a_first_cycle_readies``). PREADY is high
       in every access phase from the second (``a_apb_pready``), where an
       access phase of the first cycle completes (``a_apb_wait_ends``).
   * - ``dv/chk/mhn_trk_chk.sv``
     - ``mhn_trk``
     - ``rsp_in_ready`` is low in the first cycle after reset and high from
       the second.
   * - ``dv/chk/mhn_dat_chk.sv``
     - ``mhn_dat``
     - ``dat_in_ready`` is low in the first cycle after reset and high from
       the second, and RREADY is low in the first.
   * - ``dv/chk/mhn_rst_sync_chk.sv``
     - ``mhn_rst_sync``
     - The output falls with ``rst_n`` and rises at exactly the last stage's
       rising edge with ``rst_n`` high (``a_release_on_time``).

The AXI checker (``dv/chk/mhn_axi_chk.sv``) also requires BREADY to be low
in the first cycle after reset and high from the second. The specification
lets BREADY be low at any time, so these two assertions check the design of
the unit and not the specification.

5 Limits
========

The open points of the proofs are listed below.

* Invariant 1 is proved in full, across promotion and demotion, for the
  proof build and under the rules of the harness (section 2.1). The proof
  closes only at depth 3 with bitwuzla: yices found no answer in 22
  minutes at depth 2 with the same invariants, and with earlier lists none
  in 13 minutes at depth 4 or 8 minutes at depth 6 (section 3). A change of
  the directory or the harness can therefore turn the proof undecided
  before it turns it false, and ``make formal`` then fails on the UNKNOWN
  verdict or the 600 s limit.
* The directory harness drives two of the four trackers, no CompAck entry,
  no re-install and no row error. Lines differ only in the set and two tag
  bits. The full build is not proved. Some strengthening invariants hold only under these rules (with
  errors injected a row can be retired and a second pass can run), so they
  stay in the harness (section 2.1). The bound checker of ``mhn_dir``
  checks invariant 1 itself in every simulation.
* Of home-side stashing the directory harness drives the lookup of a write
  stash that goes ahead, its resend as the plain write, and the second
  operation of a declined one. The accept and the decline are free choices
  of the harness, not the answers of a modelled core, and only an accept
  of a write stash to the ghost core gives the ghost core the line. A
  StashOnce makes no directory operation before its accept, and its
  lookup after the accept is a ReadShared or ReadUnique from t, which the
  harness drives as a request of t. A purge of the target during a write
  stash is driven only for cores other than the ghost core, because no
  purge names the ghost core. The enable bit, the offline mask, the offer
  and its order after the Comp are not inputs of the directory and are not
  modelled. ``a_stash_target``, ``a_second_answer`` and the stash
  invariant name the ghost line and ghost core, which are free constants,
  so they hold for every line and core. The ghost core counts as
  invalidated at the DONE of a write stash to it, as its own request that
  ends with no copy. That the snoops of the write stash reach t is the
  decision of ``flow_decode`` (SnpInvalidate or SnpUnique to every holder,
  with t as requester), and this proof does not check it.
* The ``deep_bounded`` task of ``make formal-deep`` drives the write stash
  operations as well, and it was not run again after they were added.
  The ``deep_moves`` task keeps to ReadShared, ReadUnique and Evict.
* The moves of the ghost line are reached in ``make formal`` only on the
  cut harness of ``mhn_dir_move`` under its reach guide (section 2.1). Only
  the demotion was also reached without the guide, at the same cycle, so
  the other cover depths are those of the guided traces and not shown to
  be the least. The strengthening invariants were checked along the moves
  only by a bounded run by hand to 22 cycles, which does not reach the
  purge across a promotion at 28.
* The tracker allocation proof takes requests from three cores and one I/O
  node, and its trackers are abstract. The CompAck proof takes hand-overs of
  claimed entries and directory answers to re-installs in flight as given,
  and the wake-up proof takes a woken request that is held until it is
  accepted as given. The bound checkers of ``mhn_trk`` and ``mhn_trk_ack``
  check each of these rules in simulation.
* The wake-up bound counts lookups of other trackers. Clears and CompAck
  re-installs go first and are not counted, and no bound in cycles is
  proved, because the directory may hold its port closed (same set or bank
  in flight, a waiting purge, a second pass).
* The hand-over of a tracker's CompAck to a CompAck entry and the end of a
  tracker's flow are not proved. A tracker that never finishes its flow is
  caught only by the cycle watchdog of the testbench.
* The purge bound is proved as a grant count, not as progress of a whole
  purge.

6 Mutant proofs
===============

A deliberate test bug of ``dv/mutants.tsv`` that no test can catch is proved
equivalent by a miter, a harness that holds the unit and its mutated copy
side by side. ``scripts/mutant_sby.py`` applies the row to a copy of the RTL
under ``build/``, renames the modules of the unit in the copy
(``mhn_gate_dir``, ``mhn_gate_snp`` and so on) and runs the unit's harness
in ``formal/mutants/`` with SymbiYosys. Both copies get the same inputs in
every cycle. The harness asserts that the outputs agree and that every
register pair agrees wherever the logic reads it. Each proof closes by
k-induction of depth 1 with bitwuzla, so it holds for every input sequence
from reset that the harness allows.

The outputs are compared as the port tables define them. A valid, ready or
pulse output is compared in every cycle, and a payload while its valid is
high. The five harnesses are listed below.

.. list-table::
   :header-rows: 1

   * - Harness
     - Build
     - Inputs
     - Registers compared, and invariants proved with them
   * - ``mhn_dir_miter.sv`` (``mhn_dir`` with ``mhn_vic`` and the other
       blocks of the directory)
     - Proof build
     - Every input free, or the slot rules of row M039
     - Control registers in every cycle, a stage payload while its stage
       holds an operation, the victim choices while D3 holds one, the row
       array once the reset scrub has written the row. Invariants: operations
       enter only after the reset scrub, a cancelled operation waits only
       while D3 is empty, a read in D0 never meets the D4 write of its bank,
       and a dropped victim entry is always a written one.
   * - ``mhn_snp_miter.sv`` (``mhn_snp`` with its offer block
       ``mhn_snp_offer``)
     - Full build
     - Every input free
     - Every reset register in every cycle, the held offer, its state, the
       turn register and the open offer bits included. The snoop flit, the
       done record and the offer answer have no reset and are compared as
       outputs while valid.
   * - ``mhn_binv_miter.sv`` (``mhn_binv``)
     - Full build
     - Free, except that the directory starts only a slot whose busy output
       is low, the rule of its port table, which the directory proof of
       section 1 checks
     - Phases, arbiter pointers, locations and owner flags in every cycle.
       The dirty flag and the fields loaded by a start while the slot is
       busy. The buffer line in WRITE and FREE, and in JOB and SNOOP for an
       owner state. Invariant: busy equals a phase other than IDLE.
   * - ``mhn_dat_lines_miter.sv`` (``mhn_dat_lines``, the line state of
       ``mhn_dat``)
     - Full build
     - Every input free
     - Every register in every cycle, as every register of the block is
       reset
   * - ``mhn_dat_amo_miter.sv`` (``mhn_dat_amo``, the atomic unit of
       ``mhn_dat``, with the shared ``mhn_amo``)
     - Full build
     - Every input free
     - State, ready, done record and ALU stage valids in every cycle. The
       arrival flag of the old beat and the held run while a run is in
       flight. The old window in RUN and WRITE_OPERAND, and in READ_OPERAND
       once loaded. The new window in the two write states, and the ALU
       stage while valid. Invariant: ready is high only in IDLE.

A block proved with every input free is equivalent in any surrounding
logic, so the proof of ``mhn_dat_lines`` holds for ``mhn_dat``, and the
fault of row M038 in ``mhn_vic`` is proved through the directory that holds
it. The rows proved in this way are listed below.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Harness and inputs
     - Outputs compared
   * - M015
     - The D3 operation registers load in every cycle, not only when D2
       advances
     - Directory, every input free
     - All
   * - M024
     - The D3 row load runs one way past the array
     - Directory, every input free
     - All
   * - M025
     - The live cores of a snoop group are computed one member past the
       group
     - Snoop engine, every input free
     - All
   * - M027
     - The scrub row is built one way past the array
     - Directory, every input free
     - All
   * - M034
     - The dirty flag of a back-invalidation slot resets to 1
     - Back-invalidation slots, starts only on slots that are not busy
     - All
   * - M035
     - The default of the clear request is all ones, which changes only
       the fields that the slots do not assign (``src_id`` and ``state``)
     - Two parts, both needed: the back-invalidation slots as for M034,
       and two unmodified copies of the directory with every input free,
       where a clear reaches the second copy with free values in those
       fields
     - Slots: all, except those fields of the clear request. Directory: all
   * - M038
     - The index of the dropped victim entry resets to all ones
     - Directory, every input free
     - All
   * - M039
     - The slot of a hit on a victim entry defaults to all ones
     - Directory, with back-invalidation slots as in the table of
       microarchitecture section 3.1: busy and pinned from the cycle after
       the start to the cycle after the CLEARED response, one clear per slot
       with the location of its start. Other requests are lookups and
       re-installs with free fields. Proved in the same induction: every
       draining victim entry is named by the pin of a busy slot, and every
       clear in the pipeline is the only one of its slot and carries its
       location.
     - All
   * - M042
     - The line-state register load runs one line past the buffer
     - Buffer line state, every input free
     - All
   * - M051
     - The slot of a directory response defaults to all ones
     - Directory, every input free
     - All, except the slot of a DONE or REPLAY answer, which the results
       table of microarchitecture section 3 leaves undefined
   * - M053
     - The queue of uncorrectable entries is updated one slot past its
       depth
     - Directory, every input free
     - All
   * - M058
     - The arrival flag of the old beat resets to 1, so the old window loads
       from the store output in the first cycle after reset
     - Buffer atomic unit, every input free
     - All (the operand slot while a run is in flight)

The fault of row M058 loads the old window only while the unit is idle, in
a cycle where ready is still low. The window is read in RUN and
WRITE_OPERAND, and every run loads it again in the cycle after its old-beat
read. Because the proof holds with every input free, it holds inside
``mhn_dat`` as well.

The fault of row M035 is not in the directory, but it reaches the directory
only through the fields of a clear that the slots leave at zero. The
directory stores the slot, location and owner flag of a clear in the field
that carries the requester and state of other operations, so it never reads
the requester or state of a clear. The proof of that row therefore has two
parts. The slot harness, with the define ``MHN_MITER_CLEAR_ASSIGNED``,
compares every output except those fields. The directory harness, with the
define ``MHN_MITER_CLEAR_FREE``, holds two copies of the unmodified
directory and gives the second copy free values in every request field
other than ``op``, ``trk``, ``opcode``, ``line``, ``slot``, ``loc``,
``owner_valid`` and ``client_ack`` whenever the operation is a clear. The
row counts as equivalent only when both parts pass in the same run.

The directory proofs hold for the proof build only. Their faults and the
logic that reads them are the same at every size, but the full build is not
proved. The other four harnesses run on the full build.

``make mutant-proofs`` runs the proofs of the twelve rows one after the
other, and ``make mutants`` runs the proof of each row after its test, so such a row is
counted as equivalent only when its proof passed in that run. A proof that
fails, is undecided within 600 s or cannot start (a missing tool, a row whose
line is gone) fails the step. Every row must end killed, proved equivalent
in the run or waived. A row that survives its test with no waiver fails the
step, listed as ``SURVIVED``, or as ``ARGUED`` when its reason claims
equivalence but it has no miter. At most two rows are waived
(``MAX_WAIVED`` in ``scripts/mutants.py``), each with its reason in the
table, and a third waiver fails the step.

``make mutant-proofs`` passed all eleven rows in 374 s of wall time and 369
s of processor time on the shared eight-core machine. The directory proofs
took 37 to 46 s each, the snoop, back-invalidation and buffer-line proofs
14, 13 and 1 s, and the two parts of M035 14 and 42 s. ``make mutants`` with
``JOBS=2`` took 461 s of wall time and 857 s of processor time, the proofs
included, and passed with 30 rows killed, 11 equivalent and 2 waived of 43.
Row M035 survived ``trk_flows`` there and was counted as equivalent after
both parts of its proof passed in 74 s. Neither run was timed on a quiet
machine of two cores. Both runs predate row M058, whose proof alone
(``scripts/mutant_sby.py M058``) passed in 15 and 21 s in two runs on the
shared machine. The row survived ``dat_buffer`` and was counted as
equivalent in a run of that row alone (``scripts/mutants.py run dat --ids
M058 --jobs 2``), where the proof took 19 s of 23 s of wall time. In the ``make mutants`` step of the continuous integration run of section 9
every row ran, M054 to M059 included, and the step passed with 35 rows
killed, 12 equivalent and 2 waived of 49, the proof of M058 taking 11 s. Rows M054 to M059 were drawn by ``scripts/mutants.py draw --since`` over
the lines of the data buffer and its register-file wrapper that the line
store added or changed, three in control logic and three in data, and the
table was committed before they first ran. No earlier row lost its line in
that change. The line of M040 moved, and ``scripts/mutants.py renumber``
followed it.

Home-side stashing moved the lines of fourteen rows and removed none. The
text of a row can occur on several lines of its file, and the nearest line of
the same text was the wrong one for three rows: M003 (another reset branch of
the registers), M020 (the first of the two priority loops of the credit
grant) and M047 (the snoop-data branch of the same case). ``scripts/mutants.py
renumber --since`` therefore follows each line through the diff since the
given revision, and falls back to the nearest line of the same text only for
a line that the diff does not place, which it lists for checking. Every moved
row was checked against the diff of its file, and the lines around it are
the same before and after the change. The moved rows are listed below.

.. list-table::
   :header-rows: 1

   * - File
     - Rows, line before and after
   * - ``rtl/req_in/mhn_req_in.sv``
     - M001 368 to 373, M009 425 to 430, M020 433 to 438, M022 477 to 482,
       M031 319 to 323
   * - ``rtl/csr/mhn_csr.sv``
     - M003 357 to 380
   * - ``rtl/trk/mhn_trk_rsp_in.sv``
     - M005 64 to 66
   * - ``rtl/trk/mhn_trk_entry.sv``
     - M016 260 to 320, M017 599 to 595, M028 673 to 682, M047 589 to 585,
       M062 359 to 364 and M064 427 to 432 (the later moves after the split of
       the re-install and phase logic into modules of their own)
   * - ``rtl/snp/mhn_snp.sv``
     - M021 399 to 457, M025 96 to 106, M030 503 to 561, M060 359 to 361
       and M067 312 to 314 (the later moves after the job slots took a flag
       for snoops that allow data)

Rows M060 to M069 were drawn once by ``scripts/mutants.py draw --since`` over
the lines that home-side stashing added or changed in the trackers, the snoop
engine, the intake, the registers and the send path of the data buffer, five
in control logic and five in data. The generated register package has no
line that an operator of the list changes. The new rows are listed below
with their tests and results.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - M060
     - ``mhn_snp.sv`` 361
     - The SnpStash flit is never loaded, so an offer sends the previous flit
       again
     - ``snp_stash``
     - Killed
   * - M061
     - ``mhn_trk_stash.sv`` 88
     - A decline is taken only while no offer is open
     - ``trk_stash``
     - Killed
   * - M062
     - ``mhn_trk_entry.sv`` 364
     - A flow finishes only while the stash holds it back
     - ``trk_stash``
     - Killed
   * - M063
     - ``mhn_trk_offer.sv`` 54
     - In a cycle without a load every tracker sees its offer taken
     - ``trk_stash``
     - Killed
   * - M064
     - ``mhn_trk_entry.sv`` 432
     - A location is freed for parked trackers only when the flow finishes
       and the lock moves in the same cycle
     - ``trk_flows``
     - Survived ``trk_stash``, killed by ``trk_flows``
   * - M065
     - ``mhn_trk_lookup.sv`` 125
     - Only a StashOnce takes the fast lookup path
     - ``trk_stash``
     - Killed
   * - M066
     - ``mhn_snp_offer.sv`` 188
     - The answer to a dropped offer carries TxnID all ones
     - ``snp_stash``
     - Killed
   * - M067
     - ``mhn_snp.sv`` 314
     - An offer keeps the turn on SNP out after it loads
     - ``snp_stash``
     - Killed, after the turn check was added
   * - M068
     - ``mhn_snp_offer.sv`` 110
     - Offer ready resets high
     - ``snp_stash``
     - Killed
   * - M069
     - ``mhn_trk_offer.sv`` 82
     - Every tracker but the one named sees an answer in every cycle
     - ``trk_stash``
     - Killed

Row M064 survived ``trk_stash``, and its test column now names
``trk_flows``, which kills it on a parked tracker that is never retried. Row
M067 survived the first form of ``snp_stash``. With the fault a job snoop that
waited behind one offer also waits behind the next when SNP out stalls in the
cycle between them, and the bench then checked the turn only while SNP out was
always ready. The stash test of the snoop bench now also feeds offers back to
back beside a waiting job with one-cycle stalls after each SnpStash, checks
from the flits at SNP out that a job snoop follows every SnpStash while a job
waits, and kills the row. The six snoop rows M021, M030, M060, M066, M067 and
M068 were run again against the new bench, and all six were killed.

The snoop harness was checked again after the offer block was added. Bounded
runs of 10 cycles from reset (``scripts/mutant_sby.py M060 --like M025 --bmc
--depth 10``) fail on rows M060, M066, M067 and M068, on the snoop flit, the
offer answer, the turn register and offer ready, at cycles 1 to 4.

The mutants step (``scripts/mutants.py run`` with the arguments of ``make
mutants`` and a work folder of its own) ran every row of the table after
home-side stashing, with four jobs on the shared eight-core machine while
other builds ran. Every test named passed unmutated in the same run, and the
step passed in 247 s of wall time with 44 rows killed, 12 equivalent, 1
survivor (M067, killed since by the bench change above) and 2 waived of 59. ``make mutant-proofs`` passed all twelve
rows in a separate run of 321 s of summed proof time, with the directory
proofs taking 21 to 64 s each and the snoop proof 11 s. Neither figure was
measured on a quiet machine.

That run accepted M067, whose reason then began with ``survives:``, and the
step no longer accepts such a row. ``make mutants`` with ``JOBS=2`` under the
present rule ran every row again, with the baselines of its tests, and
passed in 332 s of wall time and 478 processor seconds with 45 rows killed,
12 equivalent by proofs of 2 to 49 s and 2 waived of 59. Other work loaded
the shared machine heavily during the run.

The miters were checked against faults that tests catch, and against the
framing of each proof. With the directory harness of M015 the induction does
not close for row M052 (every way pinned), which fails the assertion on the
response, nor for row M051, which fails it once the slot of every answer is
compared. With every input free it does not close for row M039, which fails
the assertion on the drain slot, so the pin invariant is what that proof
rests on. A failed induction is not a trace from reset. A bounded run from
reset (``scripts/mutant_sby.py M051 --like M015 --bmc --depth 10``) found
the M051 failure at cycle 7. The same run for M039 with every input free
found none within 12 cycles, because a draining entry needs a full victim
directory first. Bounded runs of 8 cycles from reset of the other three
harnesses, on the full build, fail on rows that tests kill: the snoop harness on M021 and M030
(``scripts/mutant_sby.py M021 --like M025 --bmc --depth 8``), the
back-invalidation harness on M032 and M035, and the buffer-line harness on a
fault outside the table that keeps an allocated line unowned. Without the
start rule the back-invalidation harness fails a bounded run of 12 cycles on
the proof build, on the buffer-line register, which has no reset and can then be read
without having been loaded, so that proof rests on the rule. The directory
part of M035 does not close when the second copy takes free values in those
fields for every operation instead of for clears alone, as the assertion on
the D0 operation fails, since a lookup carries its requester down the
pipeline.

The atomic-unit harness was checked on five faults outside the table, each
one operator on a line of ``mhn_dat_amo.sv``: the arrival flag also set by
the operand grant, the old window loaded in every cycle, the bytewise result
never loaded, the done pulse on any write ready, and ready inverted. Bounded
runs of 10 cycles from reset (``scripts/mutant_sby.py ID --like M058 --bmc
--depth 10`` on a table of those rows) fail on each of them, at cycles 2 to
5, on the assertions of the arrival flag, the old window, the new window,
done and ready. With the register pairs taken out of a copy of the harness,
the first three still fail on the write data at cycle 5, and the induction
of row M058 no longer closes, as the assertion on the read slot fails, so
that proof rests on the register pairs. Row M054, which drops the reset
branch of the unit, is no check of this harness, because read_slang refuses
an edge on the reset without a reset branch.


7 Test lists and regression
===========================

Every test is one line of a test list: name, file list, top module, seed,
plusargs and an optional ``xfail`` mark for a test that measures a missed
target. The tests are split over two lists of that format, and a name may
be in only one of them. The mark names the one error message that the test
prints for its miss, as ``xfail="overflow ratio above the target"``, and a
mark without a message is refused. The runner gives a marked test one of
the verdicts in the table below.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Run
     - Counted as
   * - ``XFAIL``
     - The simulator exits with an error, and the only error lines of the
       log are the marked message and the testbench's closing count of
       errors, which equals the number of marked lines
     - A known issue, listed in the runner's summary
   * - ``FAIL``
     - Any other failure: an error or assertion beside the marked message,
       a failure without it, a time-out, a crash or a run that ends before
       the closing count
     - A failed test
   * - ``XPASS``
     - The run passes
     - An unexpected pass, printed with the test and counted in the
       runner's summary, without failing the run

``dv/tests.list`` is run by ``make test`` and by continuous integration. It
holds the following tests:

* every unit test, at one seed;
* every directed top-level test in the full build, and many of them also in
  the layout build (names ending in ``_pnr``);
* every test that measures a target: the zero-load latency
  (``top_latency``, ``top_latency_pnr``), the throughput with paced and with
  random arrivals at one seed each (``top_throughput_455``,
  ``top_throughput_poisson_455``) and the overflow ratio on placement 0 of
  its lines (``top_ovf_ratio``);
* one seed of each random test.

The overflow ratio misses its target of 0.2. Over placement 0 and the ten
placements of the regression list it has a median of 0.258 (48 against
186) and runs from 0.089 (12 against 135) to 0.353 (78 against 221), with
0.206 (35 against 170) on placement 0, by make test and make regress.

Of its 307 tests, 84 run a unit bench, 148 the full top-level bench and 75
the layout one. Home-side stashing added 21 of them: ``snp_stash``,
``trk_stash`` and the 19 top-level tests ``top_stash_*`` of section 10.

``dv/regress.list`` holds 63 tests: further seeds of 21 unit tests, the
more seeds of the random top-level tests, the long victim directory
churns (``top_vic_random_2``, ``top_vic_random_3``), the overflow test on
placements 1 to 10 of its lines (``top_ovf_ratio_p1`` to
``top_ovf_ratio_p10``, marked as ``top_ovf_ratio``), the long stash mixes
(``top_stash_random_long``, ``top_stash_random_long_vic_off``,
``top_stash_random_long_pnr``) and the throughput runs at other seeds and
offered rates. ``make regress`` runs both lists, and ``make test-times``
runs both and rewrites ``scripts/test_times.tsv``, the processor seconds of
each test, by which the runner starts the longest tests first.

With home-side stashing both lists were run on the committed sources on the
eight-core machine, the first two runs in clean copies while other work ran
and the third in the working copy alone. The results are listed in the
table below.

.. list-table::
   :header-rows: 1

   * - Make target
     - Sources
     - Result
     - Wall time
     - Processor time (s)
   * - ``make test``
     - commit 11adde4
     - 296 passed, 0 failed, ``top_ovf_ratio`` a known issue
     - 5 min 15 s
     - about 2,260
   * - ``make test-times`` (both lists)
     - commit 267a815
     - 349 passed, 0 failed, ``top_ovf_ratio`` a known issue
     - 8 min 38 s
     - about 3,600
   * - ``make test-times`` (both lists)
     - commit 160bd65, with the line kinds of the data buffer and the data
       answers of the snoop engine
     - 359 passed, 0 failed, ten known issues (``top_ovf_ratio`` and nine
       of its placements), one unexpected pass (``top_ovf_ratio_p5``)
     - 7 min
     - about 3,300

The later commit changes the RTL of the intake (a registered slice index for
the address check) and of the trackers (the Evict request of a re-install
taken from registered state). ``make test`` was not run alone on it, and its
tests passed there as part of ``make test-times``. ``scripts/test_times.tsv``
was rewritten from the ``make test-times`` run and committed.

The overflow test on eleven placements was run with ``make regress JOBS=3
TESTS="top_ovf_ratio top_ovf_ratio_p1 ... top_ovf_ratio_p10"``: 0 passed,
0 failed, ten known issues and one unexpected pass (``top_ovf_ratio_p5``,
ratio 0.089), each run 33 to 54 s of wall time. Its figures are given in
section 7.3 of the implementation document. ``make test-times`` on the ten
new tests then recorded their times (31 to 36 processor seconds, 131 for
the one that compiled the bench) and gave the same counts in every
placement.

The xfail marks were checked with ``make test TESTS=top_ovf_ratio`` in two
copies of the tree, each with a planted fault, which were not committed.
With the test's check of CNT_BINV_OTHER under VIC_EN inverted, the run
printed that error beside the ratio message and ended FAIL. With the fault
of mutant row M050 in the directory, bound assertions of ``mhn_vic_chk``
failed and the run ended FAIL. Make test exited with an error in both
cases, where the runner before the change reported every failure of a
marked test as a known issue.

``make test`` also writes the verdict of each test it ran to
``build/tests/results.tsv``, headed by a SHA-1 hash of ``rtl/``, ``dv/``,
``sw/`` and the simulator hook. ``make mutants`` takes a pass recorded there
as the baseline of a mutant's test (the test must pass on the unchanged RTL)
while the hash still matches the sources, and runs the baseline itself
otherwise.

7.1 Tests of the first cycles after reset
-----------------------------------------

The top-level tests below drive accesses and flits around the release of
``rst_n``. The reset task of the testbench releases ``rst_n`` at a falling
edge of the clock. At the default time precision of the testbench the half
period of the clock is one time step, so the falling edge is the only
point between rising edges where the release can be placed.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``top_reg_first_cycle``, ``top_reg_first_cycle_idle``
     - Resets in mid-traffic with registers away from their reset values
       (idle resets from a random start state with ``+idle``), then a read
       and a purge start with the setup phase in the first cycle after
       reset
     - No wait state, CTRL or ID at its reset value, the purge start
       refused, and every register at its reset value during the scrub
   * - ``top_spec_reset_async``, ``top_spec_reset_async_pnr``
     - Reset asserted between clock edges in traffic, and stray RSP and DAT
       flits offered from the release on
     - Every output low before the next rising edge, RSP in, DAT in and R
       not ready before and in the first cycle after reset, RSP in and DAT
       in ready in the second, the strays dropped as unexpected, and the
       registers at reset during the scrub
   * - ``top_reg_reset_wait``, ``top_reg_reset_wait_pnr``
     - Four resets. A read of ID and a write of PURGE_TARGET each have
       their setup phase in the cycle after the first rising edge with
       ``rst_n`` high, so their access phase is the first cycle after reset.
       A read of ID and a write of IRQ_ENABLE each have their setup phase in
       the cycle of the release, driven once ``rst_n`` is high.
     - PREADY, ``rsp_in_ready``, ``dat_in_ready`` and RREADY low at the
       first three rising edges after the release and high at the fourth,
       one wait state for an access phase in the first cycle after reset and
       two for a setup phase in the release cycle, ID 0x4D484E11, PSLVERR
       low, and the written values read back

7.2 Stray data at a read's buffer line
--------------------------------------

A data flit that matches no buffer line reserved for its kind is dropped as
unexpected and changes no transaction (interface specification, sections 7.1
and 9.4). The tests of ``dv/tests/mhn_tests_stray.svh`` send such flits to a
ReadUnique that waits in its buffer line. Cores 10 and 11 read a line of
slice 0 with ReadShared, so the entry is SH2(10, 11), and hold the
SnpInvalidate of core 12's ReadUnique unanswered. The tracker n of the read
is taken from the TxnID of the held snoops and checked against the ARID. A
ReadUnique of core 22 to another line, whose snoops are held as well, takes
a tracker first. It held tracker 0 and n was 1 in every run, so n differed
from the DBID field of the stray snoop data, which is 0. The stray flits
enter through the injection port of the testbench mesh, which passes the
requester checker by, so they are the only flits of the run that the checker
does not see. Sent by a core, the same flits break rule 4 or rule 2 of
section 5.2 of the interface specification, and the checker reports a data
answer to SnpInvalidate or SnpUniqueFwd as well. Each test runs in the full
build at seed 1 and in the layout build at seed 2. The tests are listed in
the table below.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``top_stray_write_data``, ``top_stray_write_data_pnr``
     - Two cycles after the last R beat of ARID n, both flits of
       NonCopyBackWrData from node 40 with ``dbid`` n, random data and no
       DBIDResp. The sharers answer SnpResp I 60 cycles after their snoops
       arrived.
     - UNEXP_COUNT 2, and UNEXP_INFO logs NonCopyBackWrData with TxnID 0x5A
       from node 40
   * - ``top_stray_snoop_data``, ``top_stray_snoop_data_pnr``
     - As above, with both flits of SnpRespData (``resp`` I,
       ``pass_dirty`` 1) from node 40 with ``txn_id`` n
     - UNEXP_COUNT 2, UNEXP_INFO logs SnpRespData with TxnID n from node 40,
       and the model counts one stray message
   * - ``top_snoop_inv_data``, ``top_snoop_inv_data_pnr``
     - Each sharer answers its SnpInvalidate with both flits of SnpRespData
       (``resp`` I) as the snoop arrives, and with SnpResp I 12 cycles later
     - UNEXP_COUNT 4, UNEXP_INFO logs the SnpRespData of the sharer that
       answered first, and the model counts two stray messages

Every test checks the read and the registers as follows:

* The ReadUnique gets exactly one CompData of two flits, after both SnpResp
  at the slice port, granting UC and carrying the line as the scoreboard
  holds it. It completes with CompAck, the entry becomes EX(12), both
  sharers hold I, and memory is not written.
* UNEXP_COUNT counts one for each dropped flit, UNEXP_INFO logs the first
  of them as a DAT flit, and IRQ_STATUS reads UNEXP alone.
* Snoop data that is due is still taken. The reader stores the line (UD),
  an I/O ReadOnce gets it through SnpOnce and SnpRespData, and an I/O
  WriteUniquePtl merges its bytes, sent after DBIDResp, over the dirty
  SnpRespData of a SnpUnique. Core 10 then reads the merged line, and the
  three registers are unchanged.

The reference model counts a snoop data message, both flits from one source
with one TxnID, as an answer only while its tracker or slot has an open
SnpOnce, SnpSharedFwd or SnpUnique. Other snoop data leaves the snoop open
and counts as a stray, which a test must allow, and the test compares the
model's stray count with the messages it sent. The model also checks that
the first CompData flit of a ReadShared, ReadUnique or CleanUnique leaves
after every snoop that its tracker sent for it has been answered.

Legal snoop data and write data are also covered by ``top_io_flows``
(ReadOnce of a clean and a dirty owner's line, WriteUniquePtl of a dirty
owner's line, and every I/O write after its DBIDResp, full build only) and
``top_amo_from_sharer`` (atomics of a core that owns the line dirty, which
take its data through SnpUnique).

8 Coverage
==========

8.1 Measurement
---------------

Line and branch coverage is measured in Verilator, because the simulator of
the test lists counts none. ``scripts/coverage.py`` builds each testbench
once with line and user coverage (``dv/coverage.vlt`` leaves the testbench
out and keeps the cover properties of the bound checkers), runs each test of
its scope, merges the data and tallies the lines and branches of ``rtl/`` per
unit. The generated C++ is compiled at ``-O0``, because with optimization one of
the two compile units of the top-level bench had not finished after 1,380
processor seconds, against about 430 for the whole bench unoptimized. The
unoptimized runs take three to four times as long as optimized ones. The
compiler is clang 19 where it is installed, and g++ otherwise. clang compiled
one compile unit of the top-level bench in 75 processor seconds against 147
for g++ 12, and in ``bash .ci/run`` the full and the layout top-level benches
took 353 and 279 processor seconds against 441 and 368 with g++ in an earlier
run. The per-test hits of two top-level tests were the same from both
compilers. The coverage log names the compiler on its first line.
Builds start as soon as a job is free, so that the single-threaded
conversion of one bench overlaps the compile of another.

Every register starts at zero in these runs. Verilator has two states, so a
reset driven low at time zero may have no edge, and from a random start the
asynchronously reset flops would keep their random values until the first
clock. The random start states are run by ``make test``. A test's seed is
passed to Verilator plus one, because seed 0 lets it draw its own. The tests
marked ``xfail`` are left out (``--skip-xfail``). Without that option a
marked test runs with ``+verilator+error+limit+100``, because Verilator
otherwise stops at the first ``$error``, and gets its verdict as in section
7. Such a run writes no coverage data, because the closing ``$fatal`` stops
Verilator before it writes. ``make coverage COVERAGE_SCOPE=test
COVERAGE_OPTIONS= TESTS=top_ovf_ratio`` ran the test that way to its
closing count and reported it as XFAIL, and the step then failed for want of
coverage data (726 s of wall time, the build included).

``make coverage`` fails in each of the following cases:

* the line or the branch figure is below 90 % of the RTL;
* a cover point is not hit and not listed in ``dv/coverage_exclusions.txt``;
* a test fails under Verilator, or a build fails or passes its time limit;
* a section of the report is missing: no line or branch point of the RTL, no
  cover point, or no point of a folder of ``rtl/`` that holds procedural
  code;
* an exclusion matches nothing (unless tests are named on the command line),
  a line of an input file does not parse, or a tool is missing.

The full-configuration directory bench (``dv/unit/dir/tb_mhn_dir.f``) is left
out of every scope by a test exclusion. With coverage, Verilator turned it
into 526 MB of C++, and a later attempt used more than 7 GB of memory and
had not finished writing the C++ after 250 processor seconds. Its tests run
in ``make test``, and the same RTL is covered by the layout-build directory
bench (outside the CI scope) and every top-level test.

The simulation models of the RAM and register-file macros (``rtl/macros``)
are left out by a line exclusion, because synthesis reads only their ports
and the library cells replace them. The register-file wrapper
(``rtl/common/mhn_rf_ram.sv``) holds no procedural code, so Verilator gives it
no line or branch point, as it gives none to the top level. The wrapper and
the line store of the data buffer are measured by the cover points of
``mhn_cov_rf_ram`` and ``mhn_cov_dat``, bound to ``mhn_rf_ram`` and
``mhn_dat`` in the data buffer bench and in both top-level benches. These
points are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
   * - ``mhn_cov_dat.c_r_behind_in``
     - An R beat for a buffer line waits at the head of the R skid buffer
       while DAT in takes the write port
   * - ``mhn_cov_dat.c_amo_write_behind_in``
     - An atomic result write is held while DAT in takes the write port
   * - ``mhn_cov_dat.c_amo_write_behind_r``
     - An atomic result write is held while an R beat is written into a
       buffer line
   * - ``mhn_cov_dat.c_read_three_readers``
     - AXI W, DAT out and the atomic unit ask for the read port in one cycle
   * - ``mhn_cov_dat.c_w_beat_held``
     - A W beat is shown from its hold register after WREADY was low
   * - ``mhn_cov_dat.c_out_beat_held``
     - A buffer beat is shown from the DAT out hold register after DAT out
       refused it
   * - ``mhn_cov_dat.c_run_waits``
     - A run request waits with ready low while a run is in flight
   * - ``mhn_cov_dat.c_run_next_window``
     - A run is taken in the cycle of the done pulse of the run before, the
       first cycle in which ready is high again
   * - ``mhn_cov_rf_ram.c_write_full_mask``
     - A write with every mask bit set
   * - ``mhn_cov_rf_ram.c_write_part_mask``
     - A write with some but not all mask bits set
   * - ``mhn_cov_rf_ram.c_read_with_write``
     - A read and a write of different rows in one cycle

Home-side stashing adds the 22 port cover points of ``mhn_cov_stash``, bound
to ``mhn_top`` in both top-level benches and listed in section 10.3, and the
point ``mhn_cov_req.c_err_class_write_stash``, a write stash from a core that
fails the class check.

8.2 Scopes
----------

``COVERAGE_SCOPE`` selects the tests of a run, as listed in the table below.

.. list-table::
   :header-rows: 1

   * - Scope
     - Tests
     - Use
   * - ``ci`` (default)
     - The tests of ``dv/tests.list`` named in ``dv/coverage_ci.txt``
     - Continuous integration
   * - ``test``
     - Every test of ``dv/tests.list``
     - On demand
   * - ``regress``
     - Every test of both lists
     - With the regression

The CI scope is the part of the CI list named in ``dv/coverage_ci.txt``,
chosen so that coverage fits the time of continuous integration. It holds 33
tests. The first 26 were picked from the coverage data of each test of an earlier, wider
scope of 72 tests (the directed top-level tests of the full build under about
12 processor seconds in the simulator, six tests of the layout build and the
atomic ALU and intake benches), one at a time by the lines, branches and
cover points that a test adds per processor second, until every line, branch
and cover point that the 72 tests reached was reached. The main tests of the
atomic ALU bench and of the request types were then added for margin, and
``dat_buffer`` was added with the line store in register files. Seven
top-level stash tests were added with home-side stashing, for every stash
request with accept, decline and no offer, the error answers, the changes of
STASH_EN and of the offline mask against open offers, the forwarded
StashOnce and the class check of write stashes. They were named for these
cases, not picked from coverage data. The tests are listed in the table
below.

.. list-table::
   :header-rows: 1

   * - Bench
     - Tests
   * - Top level, full build
     - ``top_req_types``, ``top_field_err``, ``top_axi_err``,
       ``top_cu_lost``, ``top_wb_binv_race``, ``top_unexp_snoop_together``,
       ``top_promote_free_way``, ``top_victim_waits``,
       ``top_vic_reset_mid``, ``top_ack_reinstall_park``,
       ``top_amo_mem_err``, ``top_core_swaps``, ``top_reg_header_fields``,
       ``top_ecc_report_queue``, ``top_ecc_inflight``,
       ``top_ecc_retire_full``, ``top_purge_regs``,
       ``top_purge_victim_locked``
   * - Top level, home-side stashing
     - ``top_stash_requests``, ``top_stash_no_offer``,
       ``top_stash_err_answer``, ``top_stash_accept_after_disable``,
       ``top_stash_offline_fence``, ``top_stash_once_forward``,
       ``top_stash_field_checks``
   * - Top level, layout build
     - ``top_vic_all_pinned_pnr``, ``top_vic_purge_draining_race``,
       ``top_purge_meets_promotion_pnr``, ``top_ecc_traffic_pnr``
   * - Atomic ALU
     - ``amo_unit``, ``amo_short_reset``
   * - Intake
     - ``req_in_unit``
   * - Data buffer
     - ``dat_buffer``

The layout build stays in the scope because only there does the sweep of
victim hits around a purge (``c_purge_after_promotion``,
``c_promotion_after_purge``) fit the time of a short test. The same sweep in
the full build took about 130 processor seconds in the simulator, and more
than 140 in Verilator before it was stopped. The layout build's victim
directory (16 entries for 8 back-invalidation slots) also fills with every
slot draining in a few seconds, which the full build reaches only in
``top_vic_all_pinned`` and ``top_vic_all_pinned_idle_slots`` at about 25
processor seconds each in Verilator. The intake bench alone reaches the clean-up of offline cores and a refused
credited request, and the atomic ALU bench every operation and size.

``dat_buffer`` was chosen from one run of 38 tests (``make coverage
COVERAGE_SCOPE=test`` with the 25 earlier tests, the five tests of the data
buffer bench and the eight top-level line store tests ``top_store_*`` named in
``TESTS``). The 25 earlier tests missed four lines, six branches and five
cover points, all of them in the atomic unit of the data buffer or in the
cover points of the line store. ``dat_buffer`` alone reached every one of
them. ``dat_amo_pairs`` missed an atomic write held behind an R beat, and the
eight top-level tests together missed an old-beat read of an atomic that waits
more than one cycle for the read port and a new-value write held for the write
port, which only the data buffer bench reaches. ``dat_buffer`` runs in under a
second, and its bench adds one build of 165 and 176 processor seconds with g++
in the two runs.

A change of the RTL or of a test can move coverage, and ``make coverage`` then
fails on the figure or on an unhit cover point until the scope is widened. The
long random tests, the target measurements, the other top-level and unit tests
run in ``make test`` only. The layout-build directory bench is left out of the
CI scope because its build with coverage had used 254 processor seconds to
write the C++ and more than 970 to compile one unit of it, at 6 GB of memory,
when it was stopped unfinished. Every test of the CI scope also runs in the
simulator in ``make test``, so each CI test keeps its verdict from the
simulator, and the coverage step adds the Verilator verdict of the tests it
runs.

One ``make coverage`` run of the CI scope with home-side stashing, on the
committed sources (commit 11adde4) in a clean copy on the eight-core machine
while other work ran, passed with 98.3 % of lines (1,414 of 1,438) and
95.8 % of branches (914 of 954). Every cover point was hit or excluded, the
22 of ``mhn_cov_stash`` included, and all 33 tests passed in Verilator. The
run took 950 processor seconds (builds 740, runs 209) and 267 s of wall
time. The coverage step of the CI run of section 9, on the RTL of release
1.1 (commit 267a815, which registered the slice index in the top level and
changed one input of the trackers' Evict request), gave 98.3 % of lines
(1,415 of 1,439) and 95.8 % of branches (916 of 956), with the one line and
two branches of the top level added and every other unit as below. With the
line kinds of the data buffer and the data answers of the snoop engine
(commit 18f68cb) the CI run gave 98.3 % of lines (1,417 of 1,441) and 95.8 %
of branches (916 of 956). The lines
and branches of each unit of the first run are listed in the table below, in
percent.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines (%)
     - Branches (%)
   * - ``rtl/amo``
     - 100.0
     - 100.0
   * - ``rtl/axi``
     - 100.0
     - 93.3
   * - ``rtl/binv``
     - 97.4
     - 94.1
   * - ``rtl/common``
     - 100.0
     - 100.0
   * - ``rtl/csr``
     - 99.3
     - 93.8
   * - ``rtl/dat``
     - 98.9
     - 100.0
   * - ``rtl/dir``
     - 100.0
     - 99.1
   * - ``rtl/haz``
     - 100.0
     - 100.0
   * - ``rtl/req_in``
     - 100.0
     - 100.0
   * - ``rtl/snp``
     - 97.2
     - 91.5
   * - ``rtl/trk``
     - 95.2
     - 92.8
   * - ``rtl/vic``
     - 100.0
     - 100.0
   * - Total
     - 98.3 (1,414 of 1,438)
     - 95.8 (914 of 954)

The run before stashing, of the 26 earlier tests with g++ 12 at three jobs,
passed with 98.4 % of 1,353 lines and 96.9 % of 864 branches in 1,620
processor seconds (builds 1,318, runs 301) and 575 s of wall time. Against
it the branch figure fell most in ``rtl/snp`` (95.2 to 91.5 %) and
``rtl/trk`` (94.2 to 92.8 %), the units that hold the offers and the stash
flows. The lines and branches that the stash run missed in these units
were not reviewed. In the run before stashing the two lines of ``rtl/dat``
that no test reached were the ``default`` arms of two ``unique case``
statements of the atomic unit (the run state and the operand size), which
no encoded state or size takes. The run of 38 tests, which did not yet hold
the three cover points of ``mhn_cov_rf_ram``, reached the same lines and
branches and the same other cover points as that run.

8.3 Whole regression
--------------------

``make coverage COVERAGE_SCOPE=regress`` has not been run with home-side
stashing, so no figure of the whole regression holds the stash RTL or the
stash tests. The last run covered both lists as they stood before the top-level tests of the flows, errors and registers of the
specification (``top_flows_*``, ``top_spec_*``) were added: 254 tests, of
which the 53 of the two directory benches are excluded and ``top_ovf_ratio``
is left out as a known issue. The other 201 passed in Verilator. The run also
predates the line store in register files, so its ``rtl/common`` and
``rtl/dat`` rows are those of the earlier data buffer. The run took 7,580
processor seconds (builds 1,782, runs 5,794) and 6,712 s of wall time at three
jobs on the shared machine. Every cover point was hit but the excluded one,
and the lines and branches of each unit are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rtl/amo``
     - 100/100 (100.0 %)
     - 24/24 (100.0 %)
   * - ``rtl/axi``
     - 21/21 (100.0 %)
     - 28/30 (93.3 %)
   * - ``rtl/binv``
     - 38/39 (97.4 %)
     - 33/34 (97.1 %)
   * - ``rtl/common``
     - 56/56 (100.0 %)
     - 48/48 (100.0 %)
   * - ``rtl/csr``
     - 126/127 (99.2 %)
     - 48/48 (100.0 %)
   * - ``rtl/dat``
     - 117/117 (100.0 %)
     - 104/104 (100.0 %)
   * - ``rtl/dir``
     - 259/259 (100.0 %)
     - 113/114 (99.1 %)
   * - ``rtl/haz``
     - 29/29 (100.0 %)
     - 22/22 (100.0 %)
   * - ``rtl/req_in``
     - 112/112 (100.0 %)
     - 44/44 (100.0 %)
   * - ``rtl/snp``
     - 104/105 (99.0 %)
     - 61/62 (98.4 %)
   * - ``rtl/trk``
     - 295/299 (98.7 %)
     - 274/278 (98.6 %)
   * - ``rtl/vic``
     - 36/36 (100.0 %)
     - 26/26 (100.0 %)
   * - Total
     - 1,293/1,300 (99.5 %)
     - 825/834 (98.9 %)

9 Continuous integration
========================

``bash .ci/run`` installs the packages it uses (clang 19 among them, for the
coverage builds), checks that the tools are on the path and runs the steps
in the table below, each under a time limit. Lint, elaboration and the tests
run one after the other. The formal step then starts in the background, and
the coverage and mutant steps run one after the other beside it at niceness
10. The longest proof holds one core for most of the formal step, and the
lower priority lets the two other steps take the core that the proofs leave
without slowing the proofs. Each step runs in a subshell of its own and
records its own exit status, wall seconds and processor seconds (those of
every process it waited for), so the time of a step that runs beside another
is not counted twice. The run ends with one ``N passed, N failed`` line, in
which each test of ``make test`` counts once and each other step counts as
one. The install and the step limits add up to 115 minutes, under the 120
minutes within which a run must finish, and they hold as well when the
steps run one after the other.

.. list-table::
   :header-rows: 1

   * - Step
     - Make target
     - Limit (s)
   * - Install
     - (apt packages)
     - 300
   * - Lint
     - ``make lint``
     - 300
   * - Elaboration
     - ``make elab``
     - 300
   * - Tests of ``dv/tests.list``
     - ``make test``
     - 2,400
   * - Coverage, CI scope
     - ``make coverage``
     - 1,800
   * - Formal proofs
     - ``make formal``
     - 900
   * - Mutants
     - ``make mutants``
     - 900

The run time was measured by ``bash .ci/run`` on a clean clone of commit
18f68cb pinned to two cores (``taskset -c 0,1``) of an eight-core machine,
with nothing else running. The run installed clang 19 itself. The formal
step ran beside the coverage and mutant steps, so its wall time is part of
theirs. The results are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall (s)
     - Processor (s)
     - Result
   * - Install
     - 13
     - (not recorded)
     - clang 19 and its packages
   * - Lint
     - 14
     - 19
     - PASS
   * - Elaboration
     - 1
     - 1
     - PASS
   * - Tests
     - 458
     - 909
     - 306 passed, 0 failed, ``top_ovf_ratio`` a known issue
   * - Coverage, CI scope
     - 466
     - 652 (builds 487, runs 165)
     - PASS, 98.3 % of lines (1,417 of 1,441) and 95.8 % of branches (916
       of 956) over the 33 tests of the CI scope, every cover point hit but
       the excluded one
   * - Formal proofs (beside coverage and mutants)
     - 203
     - 203
     - PASS, 16 tasks, the k-induction of ``mhn_dir_inv`` in 171 s
   * - Mutants
     - 166
     - 328
     - PASS, 45 killed, 12 equivalent by proof, 2 waived of 59
   * - Whole run
     - 1,118
     - 2,128
     - 311 passed, 0 failed

The run took 19 minutes of wall time, within the 45 minutes required and the
half hour aimed at. The run before it, on the RTL of release 1.1 as first
signed off (commit 267a815, 301 steps and tests), took 1,382 s of wall time
and 2,641 processor seconds (tests 591 s and 1,173, coverage 566 s and 797,
formal 249 s with the k-induction in 212 s, mutants 190 s and 374) with a
short ``make formal-deep`` run on four other cores at its start. The machine
was quieter than in the runs before stashing, which is most of the
difference from them, because the processor seconds of the unchanged test
step vary by about half with the load of the machine.

Before stashing, with the register-file line store, the same run took 2,098 s
of wall time and 3,801 processor seconds (tests 895 s with 275 tests,
coverage 875 s over 26 tests, formal 349 s with the k-induction in 340 s,
mutants 296 s over 49 rows) while other work ran on the other six cores, and
a second run of the same sources took 2,375 s and 4,549 processor seconds.

An earlier run of the same steps on the slice with the line store in
flip-flops took 2,287 s of wall time and 4,210 processor seconds (tests
2,168, coverage 1,039 over 25 tests, mutants 656 over 43 rows), with
``make test-times`` on the other six cores for its first 25 minutes.

Before the changes of sections 7 to 9 that concern the CI time (a coverage
scope of 72 tests compiled with g++ one bench at a time, the mutant
baselines run a second time and the formal step after coverage), the same
run took 2,574 s of wall time and 4,847 processor seconds, with coverage at
1,521 processor seconds (builds 897, runs 621) and mutants at 757. The
processor seconds of the unchanged test step vary with the load of the
machine (1,528 on a quieter machine, 2,424 in that run, and 1,718 and 1,768
in the two runs of these changes), so the changes are best judged by the steps whose
work changed. A first run of the same changes, in which the mutant step
also ran at niceness 10 after the proofs had ended, took 2,606 s and 3,618
processor seconds (coverage 856 s and 1,057, mutants 514 s and 662).

10 Home-side stashing tests
===========================

10.1 Environment
----------------

The stash flows are tested at the top level in the environment of the other
top-level tests (``dv/env``), and in the benches of the trackers, the snoop
engine, the intake, the registers and the data buffer.

Each requester model answers every SnpStash it receives by the rules for
stash targets (interface specification, section 14.5). A core declines when
it holds the line in any state, has a request of the line open (a request
refused with RetryAck and not yet resent, an Evict or WriteBackFull, its own
StashOnce before the Comp, or an accepted stash), has no room for the line,
or is being taken offline. Otherwise it accepts or declines by the policy
that the test sets: always accept, always decline, or accept at the rate of
``+stash_accept``. An accept opens a transaction under a new TxnID, which
holds the line and a place in the cache until its CompAck. In random traffic
the cores send StashOnceUnique and StashOnceShared, and the I/O requesters
any of the four stash requests, at the rate of ``+stash_pct``, naming a
random core.

The reference model follows CTRL.STASH_EN and the offline mask from the APB
writes that the slice takes, from the cycle after their access phase. It
decides for each write stash whether it went ahead, and checks its Comp
against that decision: Comp OK before the write response for one that went
ahead, and after the BRESP with the write error in it for one that did not.
It predicts the entry after each stash (EX(t) after an accept, INV after a
declined write stash, unchanged after a declined StashOnce), checks the
CompData of an accept as the read by t, and counts the offers, accepts,
declines, error answers and unsent offers of each slice. The scoreboard
checks the data of every stash CompData as a read of the line by t.

The requester checker (``mhn_req_check``) follows the flits of the mesh
alone and checks rules 12 to 16. Every delivered offer gets one answer with
Resp I, err OK and no PassDirty, and a decline carries DBID 0. A core does
not accept while it may hold the line, has a transaction of the line open,
or is being taken offline, and the TxnID of an accept is not in use. The
CompAck of an accepted stash returns the DBID of its CompData. On the slice
side it checks that a SnpStash is not presented before the Comp of its stash
has been presented, that one slice has at most one offer of a line open at a
core, and that CompData under a TxnID that no request of the core holds
follows an accept that the slice has taken, with PassDirty only on UD.

The stash tests add a port monitor that logs every snoop, answer, CompData,
Comp, CompAck, request and memory access of both slices. Each test compares
CNT_STASH_OFFER, CNT_STASH_ACCEPT and CNT_STASH_DECLINE of each slice with
the counts of this log. The cycle watchdog of the environment stops a test
when no port of either slice transfers for 20,000 cycles, and the drain at
the end of a test waits for every open transaction, so an offer that is
never answered or an accept that is never served ends the test.

10.2 Tests
----------

The top-level stash tests are in ``dv/tests/mhn_tests_stash.svh``. Each is
listed in the table below with what it drives and what it checks beyond the
checks of the environment. ``top_stash_requests``,
``top_stash_decline_cleanunique``, ``top_stash_ack_table`` and
``top_stash_random`` also run in the layout build (``_pnr``).

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``top_stash_requests``
     - Each of the four requests, accepted and declined, from the I/O
       requester and from a core, and StashOnce with and without a sharer of
       the line
     - One SnpStash to t with the tracker index as TxnID and zero forwarding
       fields, the Comp of the requester no later than the offer, the answer,
       both CompData flits with one DBID and the granted state (UD with
       PassDirty, UC or SC), the CompAck with that DBID, the state at t, the
       entry in the slice and in the model, the memory reads and writes (an
       accepted WriteUniquePtlStash reads after the BRESP of its write), and
       a later ReadShared of another core
   * - ``top_stash_target_holder``
     - Write stashes of both kinds to a target that holds the line in M, E
       or S, accepted and declined, a StashOnceUnique to the owner, and a
       write stash and a StashOnce after a silent drop by t
     - One snoop of t before the offer (SnpInvalidate, or SnpUnique for a
       WriteUniquePtlStash to an owner), memory and the data of t holding
       the old line merged with the write, the state and entry after the
       answer, and a later ReadUnique served by t or by memory. The owner
       declines the StashOnce and keeps EX(t) with no memory read.
   * - ``top_stash_decline_cleanunique``
     - Cores 0 and 1 share the line. The SnpInvalidate of a
       WriteUniqueFullStash for core 0 is held at core 0 until its
       CleanUnique has been taken, and core 0 declines. A second case clears
       STASH_EN before the offer instead.
     - One offer declined (none in the second case), one memory write, the
       CleanUnique granted CompData UC, core 0 in E, the entry EX(0), and a
       later WriteBackFull of core 0 checked against the I/O data
   * - ``top_stash_busy_target``
     - A ReadShared of t behind a WriteUniqueFullStash for t whose write
       data is held on the mesh, a StashOnceUnique behind an Evict of t
       whose Comp is held, and a StashOnceUnique naming its own requester
       with either the Comp or the offer held
     - t declines while its request is open, the ReadShared completes after
       the offer and gets UC from memory after the write, the decline
       precedes the Comp of the Evict, and no CompData follows a decline.
       The requester that gets its Comp first accepts and gets UC with the
       entry EX(t).
   * - ``top_stash_offline_fence``
     - An accepted StashOnce whose CompData is held on the mesh, then three
       offers held on the mesh. t begins to decline, completes its accept,
       evicts and is marked offline in both slices. A purge of t with
       STASH_EN set and a StashOnce to t follow.
     - Three offers open at the offline mark, each declined after it, the
       entries INV, the memory writes of the write stashes, no CompData
       after the fence, and no offer to the purged core
   * - ``top_stash_accept_after_disable``
     - StashOnceUnique, WriteUniqueFullStash and StashOnceShared whose
       accept t holds while STASH_EN is cleared or t is marked offline in
       the slice only
     - The accept is served: CompData in UC or UD, CompAck, t in E or M and
       the entry EX(t)
   * - ``top_stash_once_forward``
     - StashOnce of both kinds to a line owned clean or dirty by another
       core, from the I/O requester, from a core and from the owner itself
     - One SnpSharedFwd or SnpUniqueFwd to the owner after the offer, with
       the tracker index as TxnID, FwdNID t and FwdTxnID u, no CompData from
       the slice, the CompAck with the tracker index, and the states and
       entry after it
   * - ``top_stash_no_offer``
     - Each request with STASH_EN clear and with t offline, and write
       stashes whose STASH_EN or offline bit changes between the lookup and
       the offer, with the snoop of a sharer held to place the change
     - No offer, the write stash served as the plain write with its Comp
       after the BRESP, one memory write, the entry INV, no CompData, no
       memory read for a StashOnce, and all three counters at zero
   * - ``top_stash_ack_table``
     - Accepted stashes of each kind while the CompAck table is full of
       reads whose CompAck is held, and again after it drains
     - The DBID of the CompData is the tracker index with the table full and
       a table entry otherwise
   * - ``top_stash_mem_err``
     - Read errors (SLVERR, DECERR) for an accepted WriteUniquePtlStash and
       StashOnce, and write errors for declined write stashes of both kinds
     - DERR or NDERR in both CompData flits with the entry EX(t), and for a
       write error Comp OK, IRQ_STATUS.MEM_WERR, WERR_ADDR_LO and
       WERR_ADDR_HI with the address and BRESP, and the entry INV
   * - ``top_stash_err_answer``
     - Answers with an error, SnpResp and SnpRespFwded to an open offer,
       answers with no offer open, and snoop data to an open offer, each
       sent by another core
     - UNEXP_COUNT, UNEXP_INFO and IRQ_STATUS.UNEXP, one decline counted,
       no CompData, the later decline of t logged as unexpected and not
       counted again, and the offer left open by snoop data
   * - ``top_stash_field_checks``
     - Write stashes from a core, the undefined codes 0x0e, 0x0f, 0x14 and
       0x17, and StashOnce from the I/O requester for cores 0, 31 and 63
     - Comp NDERR, REQERR_SEEN and REQERR_INFO, no offer and CNT_REQ
       unchanged for the refused requests, and no error for the StashOnce
   * - ``top_stash_regs``
     - ID, CTRL writes with and without byte strobe 0, two accepts, two
       declines, a stash not offered, one offer left open, counter writes
       and a reset
     - ID 0x4D484E11, CTRL with STASH_EN, exact counter values on both
       slices, five stash requests in CNT_REQ, counters cleared by any write,
       and CTRL back to 0x00000001 after reset
   * - ``top_stash_reset_mid``
     - A random mix with 40 % stash requests, reset twice while an offer is
       open and a stash CompData is on the mesh
     - ID, CTRL and the counters in the first cycle after reset, and the
       counters against the port log after more traffic
   * - ``top_stash_random``
     - A random mix with 25 % stash requests and 70 % accepts, in the full
       build with VIC_EN clear and in the layout build with victim entries
     - The counters against the port log, offers equal to accepts plus
       declines, and at least one accept and one decline
   * - ``top_stash_random_long`` (``dv/regress.list``)
     - The same mix with 30 % stash requests and 60 % accepts at three more
       seeds, longer, on the full build with and without VIC_EN and on the
       layout build
     - As ``top_stash_random``

The unit benches test the stash logic of their units as listed in the table
below.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``snp_stash`` (``dv/unit/snp``)
     - Offers with accept and decline, offers dropped by STASH_EN and by the
       offline bit of the target, answers with errors and snoop responses,
       snoop data to an open offer, answers to no open offer, a dropped
       offer meeting a run of answers, offers beside a long fan-out, back
       to back offers against waiting jobs with one-cycle stalls of SNP out,
       reset with offers open, and mixed traffic with changing enables
     - The SnpStash fields, the enable and offline bits read when the offer
       is loaded and not at intake, the answer routed to its tracker, the
       counter pulses, and the turn at SNP out: a job snoop follows every
       SnpStash while a job waits, and a held offer waits behind at most one
       job snoop
   * - ``trk_stash`` (``dv/unit/trk/tb_mhn_trk_stash.sv``)
     - Directed write stashes of both kinds, accepted and declined, write
       stashes that do not go ahead, StashOnce accepted and declined, a
       lookup that waits for the directory port, a REPLAY of a write stash
       and of its Evict, and a StashOnce behind a write stash of its line
       with the offer port held
     - The lookup from t, Comp before the offer, the memory write of a
       WriteUniquePtlStash before its Comp and none for an accepted
       WriteUniqueFullStash, the CompData state and source, the Evict of t
       and the memory write after a decline, the plain lookup and BRESP of
       a write stash that does not go ahead, no lookup of a StashOnce before
       its accept, and the entry after each flow
   * - ``req_in_unit``
     - The four stash opcodes from cores and I/O requesters with targets
       from 0 to 63, from an offline core, and the undefined codes 0x0f and 0x14
     - The class check of write stashes, no check of the target bits, and
       the target of the allocation equal to bits 6:1 of the request
   * - ``csr_unit``
     - CTRL writes with STASH_EN and strobes, offer, accept and decline
       pulses alone and together, counter writes in the cycle of a pulse,
       and counter wrap
     - STASH_EN from the cycle after the access phase, the three counters,
       clearing by any write whatever its strobes, and the event lost only
       by the counter written
   * - ``dat_buffer`` and the other data buffer tests
     - CompData in UD, from memory and from the buffer
     - ``pass_dirty`` set with UD and clear otherwise

10.3 Cover points
-----------------

The port cover points of ``dv/chk/mhn_cov_stash.sv``, bound to ``mhn_top``,
are listed in the table below. The module follows the stash requests from
REQ in to their Comp, and the offers and answers by tracker index.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
   * - ``c_full_accept``, ``c_ptl_accept``, ``c_once_unique_accept``,
       ``c_once_shared_accept``
     - An accept without error to the offer of each request
   * - ``c_full_decline``, ``c_ptl_decline``, ``c_once_unique_decline``,
       ``c_once_shared_decline``
     - A decline without error to the offer of each request
   * - ``c_full_no_offer``, ``c_ptl_no_offer``, ``c_once_unique_no_offer``,
       ``c_once_shared_no_offer``
     - The Comp of each request while STASH_EN is clear or t is offline
   * - ``c_accept_with_error``, ``c_decline_with_error``
     - An answer to an open offer with err other than OK
   * - ``c_snoop_response_to_offer``
     - A SnpResp or SnpRespFwded to an open offer
   * - ``c_answer_without_offer``
     - An accept or decline with no offer open
   * - ``c_snoop_data_to_offer``
     - Snoop data to a tracker with an open offer
   * - ``c_stash_en_change_with_offer_open``
     - A CTRL write that changes STASH_EN while an offer is open
   * - ``c_offline_between_offer_and_answer``
     - A write that sets the offline bit of a core with an offer open
   * - ``c_comp_data_ud_pass_dirty``
     - CompData UD with PassDirty
   * - ``c_forwarded_stash_once``
     - A forwarding snoop on behalf of an accepting target, with its FwdNID
       and FwdTxnID
   * - ``c_two_offers_open``
     - An offer sent while another is open

10.4 Planted faults
-------------------

Two deliberate faults were planted by hand in copies of the RTL and run
against the top-level stash tests. They are not rows of the mutant table and
no make target runs them. Both were caught, as the table below gives.

.. list-table::
   :header-rows: 1

   * - Fault
     - Caught by
     - How
   * - The second directory operation of a declined write stash removed
     - ``top_stash_decline_cleanunique``
     - The reference model saw a dataless Comp to the CleanUnique
   * - An accept dropped when STASH_EN was cleared or the target was
       offline
     - ``top_stash_accept_after_disable``
     - The cycle watchdog, no transfer for 20,000 cycles

10.5 Limits
-----------

The weaknesses of the stash tests are listed below.

* An accepted WriteUniquePtlStash whose memory write fails is not tested.
* That the Comp of a WriteUniquePtlStash follows the entry of its memory
  write is not checked at the ports. Only ``trk_stash`` checks it, on the
  tracker alone.
* A target with a request refused by RetryAck and not yet resent, which must
  decline by rule 12, is reached only in the random mixes.
* ``mhn_cov_stash`` links an offer to the last stash request that named the
  same target, and it takes STASH_EN and the offline mask from the APB
  writes for its no-offer points rather than from the slice.
* The requester checker keeps only the latest stash Comp of each line for
  its check that the Comp precedes the offer. It infers from the flits
  whether a core may hold a line, and it cannot check that a core has room.
  Its slice-side checks were not shown to fire on a planted fault.
* The open-loop traffic of the throughput tests sends no stash request.
* ``trk_stash`` is directed only, and drives no purge, lost way or
  back-invalidation during a stash.
* No assertion checks that every offer gets an answer. Only the end-of-test
  check of the requester checker, the drain and the cycle watchdog catch a
  missing one.
* The check of the snoop bench that an offer waits behind at most one job
  snoop was not shown to fail on a fault.
* The coverage of the whole regression was not measured with stashing
  (section 8.3).
